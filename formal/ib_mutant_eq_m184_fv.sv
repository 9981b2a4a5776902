// Scan group pointer of ib_scn against mutant M184, which resets it high.
module ib_mutant_eq_m184_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
  import ib_axw_pkg::*;
(
    input logic clk,
    input logic free_rst_n,
    input logic ctrl_scn_start,
    input ib_scn_cfg_t ctrl_scn_cfg,
    input logic ctrl_job_clear,
    input logic ctrl_dp_clear,
    input logic slv_scn_valid,
    input ib_scn_res_t slv_scn_res,
    input logic dmp_scn_req_ready,
    input logic dmp_scn_data_ready,
    input logic dmp_scn_done,
    input logic dmp_scn_error
);

  localparam int unsigned GROUP_BIN_W = $clog2(SCN_GROUP_BINS);
  localparam int unsigned GROUP_W = (BIN_W > GROUP_BIN_W) ? BIN_W - GROUP_BIN_W : 1;

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // The two forms hold different group pointers from reset up to the first
  // start, which loads zero in both.
  logic differ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q <= 1'b1;
    end else if (ctrl_scn_start) begin
      differ_q <= 1'b0;
    end
  end

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  logic scn_ctrl_busy;
  logic scn_ctrl_done;
  logic scn_ctrl_error;
  logic scn_slv_credit;
  logic scn_dmp_req_valid;
  ib_axw_job_t scn_dmp_req;
  logic scn_dmp_data_valid;
  logic [AXI_DATA_W-1:0] scn_dmp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_scn u_scn (.*);

  // MUTANT POINTER
  // The mutant's register, stepped by the design's own terms. It stands for
  // the mutant as long as the terms that read the pointer are quiet while
  // the two differ.
  logic [GROUP_W-1:0] group_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_mutant_q <= '1;
    end else if (ctrl_scn_start) begin
      group_mutant_q <= '0;
    end else if (u_scn.tx_step && u_scn.tx_bin_last && u_scn.tx_dir_last) begin
      group_mutant_q <= group_mutant_q + GROUP_W'(1);
    end
  end

  // READERS
  // The pointer is read by the step terms (next pointer and end flag) and
  // by the sum terms (chain select, zero start, sum read), and every one of
  // them is gated by the issue of a fetch or an addition.
  always_comb begin
    if (rst_n && differ_q) begin
      a_m184_idle : assert (!u_scn.active_q);
      a_m184_fetch : assert (!u_scn.fetch);
      a_m184_add : assert (!u_scn.add_issue);
      a_m184_step : assert (!u_scn.tx_step);
    end
    if (rst_n && !differ_q) begin
      a_m184_same : assert (group_mutant_q == u_scn.tx_group_q);
    end
  end

endmodule
