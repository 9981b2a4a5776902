// Fed flag of the ib_scn job sequence against mutant M187, which resets it high.
module ib_mutant_eq_m187_fv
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

  // Encodings of job_state_e in ib_scn, which a hierarchical name cannot reach.
  localparam logic [1:0] JOB_REQ = 2'd1;
  localparam logic [1:0] JOB_DATA = 2'd2;

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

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

  // MUTANT FLAG
  // The mutant's register, stepped by the design's own terms.
  logic fed_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fed_mutant_q <= 1'b1;
    end else if (u_scn.clear) begin
      fed_mutant_q <= 1'b0;
    end else if (!ctrl_scn_start && !u_scn.finish) begin
      if (u_scn.job_q == JOB_REQ && dmp_scn_req_ready) begin
        fed_mutant_q <= 1'b0;
      end else if (u_scn.job_q == JOB_DATA && !dmp_scn_done &&
                   (u_scn.fetch_last || u_scn.out_last)) begin
        fed_mutant_q <= 1'b1;
      end
    end
  end

  // READERS
  // The flag is read by the fetch and the sum readout, and both need the
  // data state. The data state is entered only from the request state, on
  // the edge that clears the flag in both forms.
  always_comb begin
    if (rst_n) begin
      a_m187_encoding : assert ((u_scn.job_q == JOB_REQ) == scn_dmp_req_valid);
    end
    if (rst_n && fed_mutant_q != u_scn.job_fed_q) begin
      a_m187_state : assert (u_scn.job_q != JOB_DATA);
      a_m187_fetch : assert (!u_scn.fetch);
      a_m187_read : assert (!u_scn.out_read);
    end
  end

endmodule
