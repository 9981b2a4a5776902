// Bin count that control and the training array hand to the solver, the premise of mutant M58.
module ib_mutant_m058_ctrl_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic free_rst_n,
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

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // CONTROL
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

  // TRAINING ARRAY
  // The chains are black boxes. The mode comes from control as in ib_top.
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

  ib_ctrl u_ctrl (.*);
  ib_sgr u_sgr (.*);

  // BIN COUNT
  // Both mode table entries and the count the training array gives the
  // solver stay within the legal range of K_LOG2.
  always_comb begin
    a_mode0_k_log2 : assert (ctrl_mode[0].k_log2 >= KLOG_W'(KLOG_MIN)
        && ctrl_mode[0].k_log2 <= KLOG_W'(KLOG_MAX));
    a_mode1_k_log2 : assert (ctrl_mode[1].k_log2 >= KLOG_W'(KLOG_MIN)
        && ctrl_mode[1].k_log2 <= KLOG_W'(KLOG_MAX));
    a_sgr_k_log2 : assert (sgr_slv_k_log2 >= KLOG_W'(KLOG_MIN)
        && sgr_slv_k_log2 <= KLOG_W'(KLOG_MAX));
  end

endmodule
