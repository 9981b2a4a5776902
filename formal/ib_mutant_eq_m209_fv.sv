// Row read count of ib_sgr_adm against mutant M209, which loads it with all ones on a clear.
module ib_mutant_eq_m209_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic free_rst_n,
    input logic clear,
    input logic [NCNT_W-1:0] n_elem,
    input logic [KLOG_W-1:0] k_log2,
    input logic admit_enable,
    input logic [LAMBDA_W-1:0] lambda,
    input ib_sgr_pf_t linv,
    input logic solve_mode,
    input ib_sgr_row_t solve_row,
    input ib_sgr_w_t solve_weight,
    input ib_sgr_x_t solve_x,
    input logic [CBIN_MAX-1:0] avail,
    input ib_trn_elem_t rd_data,
    input ib_adm_t adm,
    input logic [QCNT_W-1:0] first_room,
    input logic [CHAIN_PES-1:0] w_wr_valid,
    input logic [CHAIN_PES-1:0][ROW_W-1:0] w_wr_tag,
    input ib_sgr_w_t [CHAIN_PES-1:0] w_wr_value,
    input logic retire_valid,
    input logic [ROW_W-1:0] retire_tag
);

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
  logic take;
  logic [CBIN_W-1:0] take_bin;
  logic rd_en;
  logic [CBIN_W-1:0] rd_bin;
  logic [ELEM_W-1:0] rd_elem;
  logic adm_valid;
  ib_adm_req_t adm_req;
  logic first_reserve_valid;
  logic [QCNT_W-1:0] first_reserve_count;
  logic first_announce_valid;
  logic [ROW_W-1:0] first_announce_tag;
  logic first_push_valid;
  ib_sgr_x_t first_push_data;
  logic [ROWS-1:0][CBIN_W-1:0] row_bins;
  logic [ROWS-1:0][UADDR_W-1:0] row_ubases;
  logic [ROWS-1:0][WC_UAW-1:0] row_cbases;
  ib_sgr_row_t [ROWS-1:0] rows;
  ib_sgr_w_t [ROWS-1:0] weights;
  logic retire;
  logic [CBIN_W-1:0] retire_bin;
  logic idle;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_sgr_adm u_adm (.*);

  // MUTANT COUNT
  // The mutant's count register, stepped by the design's own terms. The
  // count is read only by its own next value and by the hold of the read
  // enable, so the two forms agree as long as the enable is low whenever
  // the counts differ.
  logic [NCNT_W-1:0] left_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_mutant_q <= '0;
    end else if (clear) begin
      left_mutant_q <= '1;
    end else if (u_adm.take && !u_adm.take_back_q) begin
      left_mutant_q <= n_elem - NCNT_W'(1);
    end else if (left_mutant_q != '0) begin
      left_mutant_q <= left_mutant_q - NCNT_W'(1);
    end
  end

  always_comb begin
    if (rst_n && left_mutant_q != u_adm.rd_left_q) begin
      a_m209_quiet : assert (!u_adm.rd_en);
    end
  end

endmodule
