// Scan start and last direction that ib_ctrl drives to the solver, the premise of mutant M261.
module ib_mutant_m261_ctrl_fv
  import ib_pkg::*;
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
    input logic axw_ctrl_error_irq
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

  // PREVIOUS CLOCK
  // verilator lint_off PROCASSINIT
  logic past_valid_q = 1'b0;
  // verilator lint_on PROCASSINIT
  logic past_rst_n_q;
  logic past_start_q;
  logic past_busy_q;
  logic [DIR_W-1:0] past_last_dir_q;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    past_rst_n_q <= rst_n;
    past_start_q <= ctrl_slv_scan_start;
    past_busy_q <= slv_ctrl_scan_busy;
    past_last_dir_q <= ctrl_slv_scan_last_dir;
  end

  // SOLVER PORTS
  // The assumptions of mutant_m261_prove, here proved on the real control
  // block with the solver's scan busy free.
  always_comb begin
    if (past_valid_q) begin
      a_last_dir : assert (!(rst_n && past_rst_n_q) || ctrl_slv_scan_last_dir == past_last_dir_q
          || ctrl_slv_scan_start);
      a_start : assert (!(rst_n && ctrl_slv_scan_start) || (!past_busy_q && !past_start_q));
    end
  end

endmodule
