// Host read flag of ib_afb_coef against mutant M088, which sets it unless the request writes.
module ib_mutant_eq_m088_fv
  import ib_pkg::*;
#(
    // As ib_afb_coef declares them
    localparam int unsigned BANKS = 2 * TAPS,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned COEF_AW = PROTO_AW - BANK_W
) (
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

    // DATAPATH READ
    input logic ctl_coef_rd_en_s2,
    input logic ctl_coef_tbl_s2,
    input logic [BANKS-1:0][COEF_AW-1:0] ctl_coef_rd_addr_s2,
    input logic ctl_coef_tbl_s3,
    input logic [BANKS-1:0][BANK_W-1:0] ctl_coef_sel_s3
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

  // The table's answer to control is left free, so only the request path
  // from control into the table is real.
  /* verilator lint_off UNUSEDSIGNAL */
  ib_tbl_rsp_t table_rsp;
  logic signed [BANKS-1:0][COEF_W-1:0] coef_lane_coef_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_afb_coef u_coef (
      .afb_ctrl_tbl_rsp(table_rsp),
      .*
  );

  // MUTANT FLAG
  // The mutant's flag and its second stage, loaded by the design's own take.
  logic rd_mutant_h1;
  logic rd_mutant_h2;

  always_ff @(posedge clk) begin
    if (u_coef.host_take) begin
      rd_mutant_h1 <= ctrl_tbl_req.rd || !ctrl_tbl_req.wr;
    end
    rd_mutant_h2 <= rd_mutant_h1;
  end

  // AGREEMENT
  // Control loads rd and wr from one bit and clears them together, so it
  // never raises both. A take needs one of them, and with exactly one set
  // both forms of the flag agree. The first stage is read only under
  // host_valid_h1 (through host_hit) and the second only under host_valid_h2.
  always_comb begin
    a_m088_pair : assert (!(ctrl_tbl_req.rd && ctrl_tbl_req.wr));
    if (u_coef.host_valid_h1) begin
      a_m088_first : assert (rd_mutant_h1 == u_coef.host_rd_h1);
    end
    if (u_coef.host_valid_h2) begin
      a_m088_second : assert (rd_mutant_h2 == u_coef.host_rd_h2);
    end
  end

endmodule
