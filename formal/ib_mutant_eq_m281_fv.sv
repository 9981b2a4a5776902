// Frame selection of ib_trn against mutant M281, which resets the started flag high.
module ib_mutant_eq_m281_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic free_rst_n,

    // DECIMATOR INPUTS
    input logic ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,
    input logic ctrl_trn_enable,
    input logic [UPD_W-1:0] ctrl_trn_period,
    input logic slv_trn_hold,
    input logic slv_trn_mark,
    input logic cal_ctn_valid,
    input logic cal_ctn_first,
    input ib_blk_t cal_ctn_blk,
    input ib_pair_t [LANES-1:0] cal_ctn_data,
    input logic [CHAINS-1:0] sgr_trn_take,
    input logic [CHAINS-1:0][CBIN_W-1:0] sgr_trn_take_bin,
    input logic [CHAINS-1:0] sgr_trn_rd_en,
    input logic [CHAINS-1:0][CBIN_W-1:0] sgr_trn_rd_bin,
    input logic [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem,
    input logic ctrl_trn_take,

    // ARRAY INPUTS
    input logic [LAMBDA_W-1:0] ctrl_sgr_lambda,
    input ib_adm_t [CHAINS-1:0] tst_sgr_adm,
    input ib_dq_t [PES-1:0] tst_sgr_d_rd_data,
    input ib_u_t [PES-1:0] tst_sgr_u_rd_data,
    input logic slv_sgr_hold,
    input logic slv_sgr_back,
    input logic [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail,
    input ib_sgr_row_t [CHAINS-1:0] slv_sgr_row,
    input ib_sgr_w_t [CHAINS-1:0] slv_sgr_weight,
    input ib_sgr_x_t [CHAINS-1:0] slv_sgr_rd_data,
    input ib_sgr_pf_t slv_sgr_rcp_value
);

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // The decimator and the array share it, as in ib_top.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // DECIMATOR
  /* verilator lint_off UNUSEDSIGNAL */
  ib_trn_offer_t [CHAINS-1:0] trn_sgr_offer;
  ib_trn_elem_t [CHAINS-1:0] trn_sgr_rd_data;
  logic trn_sgr_gen_valid;
  logic trn_sgr_gen;
  logic trn_ctrl_skip;
  logic trn_ctrl_busy;
  logic trn_ctrl_boundary;
  logic trn_slv_early;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_trn u_trn (.*);

  // ARRAY
  // The array takes the decimator's generation and offer. Its takes and
  // reads back into the decimator are left free.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHAINS-1:0] array_take;
  logic [CHAINS-1:0][CBIN_W-1:0] array_take_bin;
  logic [CHAINS-1:0] array_rd_en;
  logic [CHAINS-1:0][CBIN_W-1:0] array_rd_bin;
  logic [CHAINS-1:0][ELEM_W-1:0] array_rd_elem;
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

  ib_sgr u_sgr (
      .sgr_trn_take(array_take),
      .sgr_trn_take_bin(array_take_bin),
      .sgr_trn_rd_en(array_rd_en),
      .sgr_trn_rd_bin(array_rd_bin),
      .sgr_trn_rd_elem(array_rd_elem),
      .*
  );

  // MUTANT FLAG
  // The mutant's started flag, stepped by the design's own terms. The two
  // differ from reset up to the first frame or clear.
  logic started_mutant_q;
  logic differ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_mutant_q <= 1'b1;
    end else if (ctrl_dp_clear) begin
      started_mutant_q <= 1'b0;
    end else if (u_trn.in_frame) begin
      started_mutant_q <= 1'b1;
    end
  end

  assign differ = started_mutant_q != u_trn.started_q;

  // READERS
  // The flag is read in three places. The new-mode term only chooses
  // between zero and the phase and period counts, which are still zero.
  // The drop of older rows only clears the offer, which is still empty
  // with both buffers free and nothing picked. The generation valid goes
  // to the array's change term, where the mutant shows generation 0 while
  // the array is still in generation 0, so no change is wanted in either
  // form.
  always_comb begin
    if (rst_n && differ) begin
      a_m281_counts : assert (u_trn.phase_q == '0 && u_trn.since_q == '0);
      a_m281_free :
      assert (2'(u_trn.state_q[0]) == 2'd0 && 2'(u_trn.state_q[1]) == 2'd0 && !u_trn.pick_s1_q);
      a_m281_offer : assert (u_trn.avail_q == '0);
      a_m281_gen : assert (!trn_sgr_gen_valid && !trn_sgr_gen && !u_trn.frame_gen_q);
      a_m281_array : assert (!u_sgr.gen_q && !u_sgr.change_q);
    end
  end

endmodule
