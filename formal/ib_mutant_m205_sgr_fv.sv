// Generation change flag of ib_sgr against mutant M205, which sets it on a clear.
module ib_mutant_m205_sgr_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic free_rst_n,

    input logic                    ctrl_dp_clear,
    input ib_mode_t [         1:0] ctrl_mode,
    input logic     [LAMBDA_W-1:0] ctrl_sgr_lambda,

    input ib_trn_offer_t [CHAINS-1:0] trn_sgr_offer,
    input logic                       trn_sgr_gen_valid,
    input logic                       trn_sgr_gen,
    input ib_trn_elem_t  [CHAINS-1:0] trn_sgr_rd_data,
    input ib_adm_t       [CHAINS-1:0] tst_sgr_adm,
    input ib_dq_t        [   PES-1:0] tst_sgr_d_rd_data,
    input ib_u_t         [   PES-1:0] tst_sgr_u_rd_data,

    input logic                                   slv_sgr_hold,
    input logic                                   slv_sgr_back,
    input logic        [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail,
    input ib_sgr_row_t [CHAINS-1:0]               slv_sgr_row,
    input ib_sgr_w_t   [CHAINS-1:0]               slv_sgr_weight,
    input ib_sgr_x_t   [CHAINS-1:0]               slv_sgr_rd_data,
    input ib_sgr_pf_t                             slv_sgr_rcp_value
);

  localparam int unsigned SETTLE = 3;  // as ib_sgr
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // DESIGN
  // The chains are black boxes, so their idle flags and row ports are free.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHAINS-1:0] sgr_trn_take;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_trn_take_bin;
  logic [CHAINS-1:0] sgr_trn_rd_en;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_trn_rd_bin;
  logic [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem;
  logic [CHAINS-1:0] sgr_tst_adm_valid;
  ib_adm_req_t [CHAINS-1:0] sgr_tst_adm_req;
  logic [PES-1:0] sgr_tst_d_rd_en;
  logic [PES-1:0][TST_DAW-1:0] sgr_tst_d_rd_addr;
  logic [PES-1:0] sgr_tst_d_wr_en;
  logic [PES-1:0][TST_DAW-1:0] sgr_tst_d_wr_addr;
  ib_dq_t [PES-1:0] sgr_tst_d_wr_data;
  logic [PES-1:0] sgr_tst_u_rd_en;
  logic [PES-1:0][TST_UAW-1:0] sgr_tst_u_rd_addr;
  logic [PES-1:0][CBIN_W-1:0] sgr_tst_u_rd_bin;
  logic [PES-1:0] sgr_tst_u_wr_en;
  logic [PES-1:0][TST_UAW-1:0] sgr_tst_u_wr_addr;
  ib_u_t [PES-1:0] sgr_tst_u_wr_data;
  ib_sgr_pf_t sgr_slv_rcp_value;
  logic [CHAINS-1:0] sgr_slv_take;
  logic [CHAINS-1:0] sgr_slv_rd_en;
  logic [CHAINS-1:0] sgr_slv_retire;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_slv_retire_bin;
  ib_sgr_row_t [CHAINS-1:0] sgr_slv_retire_row;
  ib_sgr_w_t [CHAINS-1:0] sgr_slv_retire_weight;
  logic [CHAINS-1:0] sgr_slv_result_valid;
  ib_sgr_x_t [CHAINS-1:0] sgr_slv_result_data;
  logic [NCNT_W-1:0] sgr_slv_n_elem;
  logic [KLOG_W-1:0] sgr_slv_k_log2;
  logic [CHAINS-1:0] sgr_tst_retire;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_tst_retire_bin;
  logic sgr_tst_sweep;
  logic sgr_tst_gen;
  logic sgr_tst_idle;
  logic sgr_slv_settled;
  logic [CHAINS-1:0] sgr_ctrl_row;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_sgr u_sgr (.*);

  // MUTANT FLAG
  // A clear sets the mutant's flag and clears the design's. At any other
  // edge out of reset both load the change request, which reads only the
  // generation, and that stays alike while the flip term does.
  logic differ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q <= 1'b0;
    end else begin
      differ_q <= ctrl_dp_clear;
    end
  end

  // READERS
  // The flag is read by the flip, admission and settled terms, and each of
  // them also needs a zero settle count.
  always_comb begin
    if (differ_q) begin
      a_m205_design : assert (!u_sgr.change_q);
      a_m205_settle : assert (u_sgr.settle_q == SETTLE_W'(SETTLE));
    end
  end

endmodule
