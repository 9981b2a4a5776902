// Event counter update of ib_ctrl_regs against the extra loop pass of mutant M144.
module ib_mutant_eq_m144_fv
  import ib_pkg::*;
#(
    // Sizes as ib_ctrl_regs declares them
    localparam int unsigned CNT_W = 32,
    localparam int unsigned CNT_NUM = 8 + LANES,
    localparam int unsigned STEP_W = $clog2(CHAINS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:2] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic core_cmd_done,
    input logic core_tbl_refuse,
    input logic core_tbl_done,
    input logic core_tbl_err,
    input logic [TBL_DW-1:0] core_tbl_rdata,
    input logic core_scan_refuse,
    input logic core_sdump_refuse,
    input logic [CNT_W-1:0] core_scan_cycles,
    input logic [8:0] core_status,
    input logic [3:0] core_reason,
    input ib_mode_t core_active_mode,
    input logic [4:0] core_job_status,
    input logic [CNT_W-1:0] core_refresh_cycles,
    input logic [BEAM_MAX-1:0] core_eff_freeze,
    input logic [BEAM_MAX-1:0] core_eff_override,
    input logic [BEAM_MAX-1:0] wst_ctrl_ready,
    input logic [BEAM_MAX-1:0] wst_ctrl_valid,
    input logic [BEAM_MAX-1:0] wst_ctrl_gen,
    input logic core_cfg_reject,
    input logic core_mode_done,
    input logic core_srst_done,
    input logic wst_ctrl_commit_seen,
    input logic ing_ctrl_sync_err,
    input logic ing_ctrl_frame,
    input logic egr_ctrl_sof,
    input logic [LANES-1:0] egr_ctrl_drop,
    input logic trn_ctrl_skip,
    input logic [CHAINS-1:0] sgr_ctrl_row,
    input logic job_skip,
    input logic job_done,
    input logic core_scan_done,
    input logic core_scan_error,
    input logic core_dump_done,
    input logic axw_ctrl_error_irq
);

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  ib_mode_t regs_shadow_mode;
  logic [MODE_N_FIELD_W-1:0] regs_shadow_n_field;
  logic [MODE_M_FIELD_W-1:0] regs_shadow_m_field;
  logic [BEAM_MAX-1:0] regs_freeze;
  logic [BEAM_MAX-1:0] regs_override;
  logic regs_enable;
  logic regs_srst_start;
  logic regs_train_enable;
  logic [LAMBDA_W-1:0] regs_lambda;
  logic [UPD_W-1:0] regs_update_period;
  logic [EPS_W-1:0] regs_eps;
  logic [FLOOR_W-1:0] regs_floor;
  logic [FCFS_W-1:0] regs_fc_fs;
  logic regs_cmd_start;
  logic [2:0] regs_cmd;
  logic regs_wcommit;
  logic [BEAM_MAX-1:0] regs_wcommit_mask;
  logic regs_tbl_start;
  logic regs_tbl_wr;
  logic [2:0] regs_tbl_id;
  logic [TBL_AW-1:0] regs_tbl_addr;
  logic [TBL_DW-1:0] regs_tbl_wdata;
  logic regs_scan_start;
  logic regs_scan_sum;
  logic [DIR_W-1:0] regs_scan_last_dir;
  logic [SCN_PERIOD_W-1:0] regs_scan_period;
  logic regs_scan_period_change;
  logic [JOB_AW-1:0] regs_scan_base;
  logic regs_wdump_enable;
  logic regs_sdump_request;
  logic [JOB_AW-1:0] regs_wdump_base;
  logic [JOB_AW-1:0] regs_sdump_base;
  logic regs_axw_error_clear;
  logic regs_reject;
  logic [3:0] regs_reject_code;
  logic irq;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_ctrl_regs #(
      .CNT_W(CNT_W)
  ) u_regs (
      .*
  );

  // COUNTER UPDATE
  // The mutant's loop runs once more, at idx = CNT_NUM. That pass reads past
  // the end of the counter arrays and writes past the end of cnt_next and
  // cnt_load, and an out-of-range write changes nothing.
  logic [CNT_NUM-1:0][STEP_W-1:0] step;
  logic [CNT_NUM-1:0] clear;
  logic [CNT_NUM-1:0][CNT_W-1:0] count;
  logic [CNT_NUM-1:0][CNT_W-1:0] next_mutant;
  logic [CNT_NUM-1:0] load_mutant;

  assign step  = u_regs.cnt_step;
  assign clear = u_regs.cnt_clear;
  assign count = u_regs.cnt_q;

  always_comb begin
    for (int idx = 0; idx <= CNT_NUM; idx++) begin
      logic [CNT_W-1:0] base;
      logic [  CNT_W:0] sum;
      base = clear[idx] ? '0 : count[idx];
      sum = {1'b0, base} + (CNT_W + 1)'(step[idx]);
      next_mutant[idx] = sum[CNT_W] ? '1 : sum[CNT_W-1:0];
      load_mutant[idx] = clear[idx] || (step[idx] != '0);
    end
  end

  always_comb begin
    a_m144_next : assert (u_regs.cnt_next == next_mutant);
    a_m144_load : assert (u_regs.cnt_load == load_mutant);
  end

endmodule
