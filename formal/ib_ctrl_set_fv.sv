// Solve set of every refresh start that the refresh scheduler gives.
module ib_ctrl_set_fv
  import ib_pkg::*;
(
    input logic clk,

    // FREE CHOICES
    input logic [   EPS_W-1:0] free_eps,
    input logic [ FLOOR_W-1:0] free_floor,
    input logic [  FCFS_W-1:0] free_fc_fs,
    input logic [BEAM_MAX-1:0] free_freeze,
    input logic [BEAM_MAX-1:0] free_override,
    input logic [  MCNT_W-1:0] free_m_beams,
    input logic                free_mode_idle,
    input logic                free_abort,
    input logic                free_delay_busy,
    input logic                free_scan_hold,
    input logic                free_wdump_busy,
    input logic                free_ack,
    input logic [         7:0] free_stamp_cnt,
    input logic                free_seen,
    input logic [BEAM_MAX-1:0] free_locked,
    input logic                free_store_busy,
    input logic                free_boundary,
    input logic                free_slv_busy,
    input logic                free_slv_done
);

  // RESET
  // The proof starts from this initial value, as nothing above the harness
  // can reset it.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT

  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // SCHEDULER
  logic ctrl_slv_start;
  logic [BEAM_MAX-1:0] ctrl_slv_beams;
  logic job_take;
  // verilator lint_off UNUSEDSIGNAL
  logic [EPS_W-1:0] ctrl_slv_eps;
  logic [FLOOR_W-1:0] ctrl_slv_floor;
  logic [FCFS_W-1:0] ctrl_stg_fc_fs;
  logic job_commit_req;
  logic job_mask_hold;
  logic job_refresh_busy;
  logic job_skip;
  logic job_done;
  logic [31:0] job_refresh_cycles;
  logic job_boundary;
  logic job_commit_effect;
  logic job_commit_wait;
  // verilator lint_on UNUSEDSIGNAL

  ib_ctrl_job #(
      .STAMP_W(8),
      .CNT_W  (32)
  ) u_job (
      .clk(clk),
      .rst_n(rst_n),
      .regs_eps(free_eps),
      .regs_floor(free_floor),
      .regs_fc_fs(free_fc_fs),
      .core_eff_freeze(free_freeze),
      .core_eff_override(free_override),
      .core_m_beams(free_m_beams),
      .core_mode_idle(free_mode_idle),
      .core_abort(free_abort),
      .core_delay_busy(free_delay_busy),
      .core_scan_hold(free_scan_hold),
      .core_wdump_busy(free_wdump_busy),
      .core_commit_ack(free_ack),
      .core_stamp_cnt(free_stamp_cnt),
      .wst_ctrl_commit_seen(free_seen),
      .wst_ctrl_locked(free_locked),
      .wst_ctrl_slv_busy(free_store_busy),
      .trn_ctrl_boundary(free_boundary),
      .ctrl_slv_start(ctrl_slv_start),
      .ctrl_slv_beams(ctrl_slv_beams),
      .ctrl_slv_eps(ctrl_slv_eps),
      .ctrl_slv_floor(ctrl_slv_floor),
      .ctrl_stg_fc_fs(ctrl_stg_fc_fs),
      .slv_ctrl_busy(free_slv_busy),
      .slv_ctrl_done(free_slv_done),
      .job_commit_req(job_commit_req),
      .job_mask_hold(job_mask_hold),
      .job_refresh_busy(job_refresh_busy),
      .job_skip(job_skip),
      .job_done(job_done),
      .job_refresh_cycles(job_refresh_cycles),
      .job_boundary(job_boundary),
      .job_take(job_take),
      .job_commit_effect(job_commit_effect),
      .job_commit_wait(job_commit_wait)
  );

  // SET AT THE TAKE
  // The beams below M that are neither frozen nor overridden in the clock of
  // the take, and whether any take has happened yet.
  logic [BEAM_MAX-1:0] allowed_q;
  logic taken_q;
  logic [BEAM_MAX-1:0] allowed;

  always_comb begin
    for (int beam = 0; beam < BEAM_MAX; beam++) begin
      allowed[beam] = MCNT_W'(beam) < free_m_beams && !free_freeze[beam] && !free_override[beam];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allowed_q <= '0;
      taken_q   <= 1'b0;
    end else if (job_take) begin
      allowed_q <= allowed;
      taken_q   <= 1'b1;
    end
  end

  // START SET
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_start_set : assert (!ctrl_slv_start || ctrl_slv_beams != '0);
      a_start_allowed : assert (!ctrl_slv_start || (ctrl_slv_beams & ~allowed_q) == '0);
      a_start_taken : assert (!ctrl_slv_start || taken_q);
      a_busy_set : assert (u_job.job_q == '0 || (ctrl_slv_beams != '0 && taken_q));
      a_beams_taken :
      assert (ctrl_slv_beams == '0 || (taken_q && (ctrl_slv_beams & ~allowed_q) == '0));
      a_start_solve : assert (!ctrl_slv_start || u_job.job_q == 3'd2);
    end
  end

endmodule
