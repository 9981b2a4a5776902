// Stamp count of the ib_ctrl_job commit state against the narrower cast of mutant M134.
module ib_mutant_eq_m134_fv
  import ib_pkg::*;
#(
    localparam int unsigned STAMP_W = 8,
    localparam int unsigned CNT_W = 32,
    localparam logic [2:0] JOB_COMMIT = 3'd4  // job_e of ib_ctrl_job
) (
    input logic clk,
    input logic rst_n,

    input logic [   EPS_W-1:0] regs_eps,
    input logic [ FLOOR_W-1:0] regs_floor,
    input logic [  FCFS_W-1:0] regs_fc_fs,
    input logic [BEAM_MAX-1:0] core_eff_freeze,
    input logic [BEAM_MAX-1:0] core_eff_override,
    input logic [  MCNT_W-1:0] core_m_beams,
    input logic                core_mode_idle,
    input logic                core_abort,
    input logic                core_delay_busy,
    input logic                core_scan_hold,
    input logic                core_wdump_busy,
    input logic                core_commit_ack,
    input logic [ STAMP_W-1:0] core_stamp_cnt,
    input logic                wst_ctrl_commit_seen,
    input logic [BEAM_MAX-1:0] wst_ctrl_locked,
    input logic                wst_ctrl_slv_busy,
    input logic                trn_ctrl_boundary,
    input logic                slv_ctrl_busy,
    input logic                slv_ctrl_done
);

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  logic ctrl_slv_start;
  logic [BEAM_MAX-1:0] ctrl_slv_beams;
  logic [EPS_W-1:0] ctrl_slv_eps;
  logic [FLOOR_W-1:0] ctrl_slv_floor;
  logic [FCFS_W-1:0] ctrl_stg_fc_fs;
  logic job_commit_req;
  logic job_mask_hold;
  logic job_refresh_busy;
  logic job_skip;
  logic job_done;
  logic [CNT_W-1:0] job_refresh_cycles;
  logic job_boundary;
  logic job_take;
  logic job_commit_effect;
  logic job_commit_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_ctrl_job #(
      .STAMP_W(STAMP_W),
      .CNT_W  (CNT_W)
  ) u_job (
      .*
  );

  // COMMIT STATE
  // The changed line is the only assignment of the commit state, and the
  // state is free here, so every stamp count and commit seen is covered. The
  // 7-bit cast of 1 takes the 8-bit width of the sum and stays 1.
  logic [STAMP_W-1:0] stamps_mutant;

  assign stamps_mutant = core_stamp_cnt + (STAMP_W - 1)'(1) - STAMP_W'(wst_ctrl_commit_seen);

  always_comb begin
    if (u_job.job_q == JOB_COMMIT && core_commit_ack) begin
      a_m134_stamps : assert (u_job.stamps_d == stamps_mutant);
    end
  end

endmodule
