// Weight table port of ib_wst against mutant M301, which resets the busy flag high.
module ib_mutant_eq_m301_fv
  import ib_pkg::*;
(
    input logic clk,
    input logic free_rst_n,

    // CONTROL INPUTS
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [2:0] apb_pprot,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic ing_ctrl_mode_ack,
    input logic ing_ctrl_commit_ack,
    input logic ing_ctrl_gen,
    input logic ing_ctrl_locked,
    input logic ing_ctrl_sync_err,
    input logic ing_ctrl_frame,
    input ib_tbl_rsp_t afb_ctrl_tbl_rsp,
    input ib_tbl_rsp_t sfb_ctrl_tbl_rsp,
    input ib_tbl_rsp_t cal_ctrl_tbl_rsp,
    input ib_tbl_rsp_t wst_ctrl_tbl_rsp,
    input ib_tbl_rsp_t tst_ctrl_tbl_rsp,
    input ib_tbl_rsp_t stg_ctrl_tbl_rsp,
    input logic [BEAM_MAX-1:0] wst_ctrl_ready,
    input logic [BEAM_MAX-1:0] wst_ctrl_valid,
    input logic [BEAM_MAX-1:0] wst_ctrl_gen,
    input logic wst_ctrl_layout_ready,
    input logic wst_ctrl_commit_seen,
    input logic [BEAM_MAX-1:0] wst_ctrl_locked,
    input logic wst_ctrl_slv_busy,
    input logic egr_ctrl_quiet,
    input logic egr_ctrl_sof,
    input logic egr_ctrl_gen,
    input logic [LANES-1:0] egr_ctrl_drop,
    input logic trn_ctrl_skip,
    input logic trn_ctrl_busy,
    input logic sgr_tst_idle,
    input logic [CHAINS-1:0] sgr_ctrl_row,
    input logic trn_ctrl_boundary,
    input logic slv_ctrl_busy,
    input logic slv_ctrl_done,
    input logic slv_ctrl_scan_busy,
    input logic slv_ctrl_scan_done,
    input logic slv_ctrl_held,
    input logic scn_ctrl_busy,
    input logic scn_ctrl_done,
    input logic scn_ctrl_error,
    input logic dmp_ctrl_wdump_busy,
    input logic dmp_ctrl_wdump_done,
    input logic dmp_ctrl_sdump_busy,
    input logic dmp_ctrl_sdump_done,
    input logic dmp_ctrl_dump_error,
    input logic axw_ctrl_idle,
    input logic axw_ctrl_error,
    input logic axw_ctrl_error_irq,

    // WEIGHT STORE INPUTS
    input logic slv_wst_wr_valid,
    input logic [BEAM_W-1:0] slv_wst_wr_beam,
    input logic [BIN_W-1:0] slv_wst_wr_bin,
    input logic [ELEM_W-1:0] slv_wst_wr_elem,
    input ib_wgt_t slv_wst_wr_data,
    input logic slv_wst_done,
    input logic [BEAM_MAX-1:0] slv_wst_done_mask,
    input logic bwe_wst_rd_en,
    input logic [WORD_AW-1:0] bwe_wst_rd_addr,
    input logic [MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam,
    input logic bwe_wst_frame,
    input logic bwe_wst_commit,
    input logic bwe_wst_mode_change
);

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // Control and the store share it, as in ib_top.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // The mutant's busy flag differs from the design's while this flag is set:
  // in reset and in the first clock after it.
  logic differ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q <= 1'b1;
    end else begin
      differ_q <= 1'b0;
    end
  end

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  ib_mode_t [1:0] ctrl_mode;
  logic ctrl_dp_hold;
  logic ctrl_dp_clear;
  logic ctrl_ing_mode_req;
  logic ctrl_ing_commit_req;
  ib_tbl_req_t ctrl_tbl_req;
  logic ctrl_wst_prepare;
  logic ctrl_wst_commit;
  logic [BEAM_MAX-1:0] ctrl_wst_commit_mask;
  ib_mode_t ctrl_wst_layout;
  logic [BEAM_MAX-1:0] ctrl_wst_freeze;
  logic [BEAM_MAX-1:0] ctrl_wst_override;
  logic ctrl_wst_abort;
  logic ctrl_wst_first_new;
  logic ctrl_trn_enable;
  logic [LAMBDA_W-1:0] ctrl_sgr_lambda;
  logic [UPD_W-1:0] ctrl_trn_period;
  logic ctrl_trn_take;
  logic ctrl_slv_start;
  logic [BEAM_MAX-1:0] ctrl_slv_beams;
  logic ctrl_slv_abort;
  logic [EPS_W-1:0] ctrl_slv_eps;
  logic [FLOOR_W-1:0] ctrl_slv_floor;
  logic [FCFS_W-1:0] ctrl_stg_fc_fs;
  logic ctrl_stg_take;
  logic ctrl_slv_scan_start;
  logic [DIR_W-1:0] ctrl_slv_scan_last_dir;
  logic ctrl_slv_scan_stop;
  logic ctrl_slv_hold;
  logic ctrl_slv_gen;
  logic ctrl_scn_start;
  ib_scn_cfg_t ctrl_scn_cfg;
  logic ctrl_dmp_wdump_start;
  logic [JOB_AW-1:0] ctrl_dmp_wdump_base;
  logic ctrl_dmp_sdump_start;
  logic [JOB_AW-1:0] ctrl_dmp_sdump_base;
  ib_mode_t ctrl_dmp_mode;
  logic ctrl_job_clear;
  logic ctrl_axw_error_clear;
  logic irq;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_ctrl u_ctrl (.*);

  // The store's answers to control are left free, so only the request path
  // from control into the store is real.
  /* verilator lint_off UNUSEDSIGNAL */
  ib_tbl_rsp_t store_tbl_rsp;
  logic [BEAM_MAX-1:0] store_ready;
  logic [BEAM_MAX-1:0] store_valid;
  logic [BEAM_MAX-1:0] store_gen;
  logic store_layout_ready;
  logic store_commit_seen;
  logic [BEAM_MAX-1:0] store_locked;
  logic store_slv_busy;
  logic wst_slv_wr_ready;
  ib_wgt_t [MACS-1:0] wst_bwe_rd_data;
  logic [BEAM_MAX-1:0] wst_bwe_gen;
  logic [BEAM_MAX-1:0] wst_bwe_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_wst u_wst (
      .wst_ctrl_tbl_rsp(store_tbl_rsp),
      .wst_ctrl_ready(store_ready),
      .wst_ctrl_valid(store_valid),
      .wst_ctrl_gen(store_gen),
      .wst_ctrl_layout_ready(store_layout_ready),
      .wst_ctrl_commit_seen(store_commit_seen),
      .wst_ctrl_locked(store_locked),
      .wst_ctrl_slv_busy(store_slv_busy),
      .*
  );

  // MUTANT FLAG
  // The mutant's busy flag, stepped by the design's own terms.
  logic busy_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_mutant_q <= 1'b1;
    end else if (ctrl_dp_clear) begin
      busy_mutant_q <= 1'b0;
    end else if (u_wst.tbl_hit && !busy_mutant_q) begin
      busy_mutant_q <= 1'b1;
    end else if (busy_mutant_q && !u_wst.tbl_hit && !u_wst.tbl_s1_q && !u_wst.tbl_s2_q
                 && !u_wst.tbl_s3_q) begin
      busy_mutant_q <= 1'b0;
    end
  end

  // FIRST CLOCK
  // Control resets its request register low, so the store sees no request
  // in the first clock and neither form takes one. The mutant's flag then
  // falls at the first edge and both forms hold the same port state.
  always_comb begin
    if (rst_n && differ_q) begin
      a_m301_request : assert (!ctrl_tbl_req.rd && !ctrl_tbl_req.wr);
      a_m301_hit : assert (!u_wst.tbl_hit);
      a_m301_stages : assert (!u_wst.tbl_s1_q && !u_wst.tbl_s2_q && !u_wst.tbl_s3_q);
    end
    if (rst_n && !differ_q) begin
      a_m301_same : assert (busy_mutant_q == u_wst.tbl_busy_q);
    end
  end

endmodule
