// Training-early flag of ib_slv against mutant M252, which resets it low.
module ib_mutant_eq_m252_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic free_rst_n,
    input logic ctrl_dp_clear,
    input logic ctrl_slv_start,
    input logic [BEAM_MAX-1:0] ctrl_slv_beams,
    input logic ctrl_slv_abort,
    input logic [EPS_W-1:0] ctrl_slv_eps,
    input logic [FLOOR_W-1:0] ctrl_slv_floor,
    input logic ctrl_slv_scan_start,
    input logic [DIR_W-1:0] ctrl_slv_scan_last_dir,
    input logic ctrl_slv_scan_stop,
    input logic ctrl_slv_hold,
    input logic ctrl_slv_gen,
    input logic trn_slv_early,
    input logic trn_slv_gen_valid,
    input logic trn_slv_gen,
    input ib_sgr_pf_t sgr_slv_rcp_value,
    input logic [CHAINS-1:0] sgr_slv_take,
    input logic [CHAINS-1:0] sgr_slv_rd_en,
    input logic [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem,
    input logic [CHAINS-1:0] sgr_slv_retire,
    input logic [CHAINS-1:0][CBIN_W-1:0] sgr_slv_retire_bin,
    input ib_sgr_row_t [CHAINS-1:0] sgr_slv_retire_row,
    input ib_sgr_w_t [CHAINS-1:0] sgr_slv_retire_weight,
    input logic [CHAINS-1:0] sgr_slv_result_valid,
    input ib_sgr_x_t [CHAINS-1:0] sgr_slv_result_data,
    input logic [NCNT_W-1:0] sgr_slv_n_elem,
    input logic [KLOG_W-1:0] sgr_slv_k_log2,
    input logic sgr_tst_idle,
    input logic sgr_tst_gen,
    input logic sgr_slv_settled,
    input logic [CHAINS-1:0][EXP_W-1:0] tst_slv_exp,
    input logic [CHAINS-1:0][SGR_D_W-1:0] tst_slv_trace,
    input logic stg_slv_valid,
    input ib_stg_t [CHAINS-1:0] stg_slv_a,
    input logic wst_slv_wr_ready,
    input logic scn_slv_credit
);

  localparam logic [3:0] IDLE = 4'd0;  // ST_IDLE of ib_slv
  localparam logic [3:0] DRAIN = 4'd1;  // ST_DRAIN of ib_slv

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
  logic slv_ctrl_busy;
  logic slv_ctrl_done;
  logic slv_ctrl_scan_busy;
  logic slv_ctrl_scan_done;
  logic slv_ctrl_held;
  logic slv_trn_hold;
  logic slv_trn_mark;
  logic slv_sgr_hold;
  logic slv_sgr_back;
  logic [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail;
  ib_sgr_row_t [CHAINS-1:0] slv_sgr_row;
  ib_sgr_w_t [CHAINS-1:0] slv_sgr_weight;
  ib_sgr_x_t [CHAINS-1:0] slv_sgr_rd_data;
  ib_sgr_pf_t slv_sgr_rcp_value;
  logic [CBIN_W-1:0] slv_tst_bin;
  logic slv_stg_req_valid;
  ib_stg_req_t slv_stg_req;
  logic slv_wst_wr_valid;
  logic [BEAM_W-1:0] slv_wst_wr_beam;
  logic [BIN_W-1:0] slv_wst_wr_bin;
  logic [ELEM_W-1:0] slv_wst_wr_elem;
  ib_wgt_t slv_wst_wr_data;
  logic slv_wst_done;
  logic [BEAM_MAX-1:0] slv_wst_done_mask;
  logic slv_scn_valid;
  ib_scn_res_t slv_scn_res;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_slv u_slv (.*);

  // MUTANT FLAG
  // The mutant's register, stepped by the design's own terms. The flag is
  // read only by drained, and drained only in ST_DRAIN.
  logic early_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_mutant_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      early_mutant_q <= 1'b1;
    end else begin
      early_mutant_q <= trn_slv_early || !sgr_tst_idle;
    end
  end

  // AGREEMENT
  // The two flags differ only from reset up to the first clock out of it,
  // and the sequencer stays in ST_IDLE over that time.
  always_comb begin
    if (!start_q) begin
      a_idle : assert (early_mutant_q == u_slv.early_q || 4'(u_slv.state_q) == IDLE);
      a_drain : assert (4'(u_slv.state_q) != DRAIN || early_mutant_q == u_slv.early_q);
    end
  end

endmodule
