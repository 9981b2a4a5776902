// Refresh scheduler: update boundaries, solver start and commit tracking.
module ib_ctrl_job
  import ib_pkg::*;
#(
    parameter int unsigned STAMP_W = 8,
    parameter int unsigned CNT_W   = 32
) (
    input logic clk,
    input logic rst_n,

    // REGISTERS AND CONTROL STATE
    input logic [   EPS_W-1:0] regs_eps,
    input logic [ FLOOR_W-1:0] regs_floor,
    input logic [  FCFS_W-1:0] regs_fc_fs,
    input logic [BEAM_MAX-1:0] core_eff_freeze,
    input logic [BEAM_MAX-1:0] core_eff_override,
    input logic [  MCNT_W-1:0] core_m_beams,       // M of the mode in use
    input logic                core_mode_idle,     // no mode change pending and no soft reset
    input logic                core_abort,         // mode command accepted or soft reset started
    input logic                core_delay_busy,    // a delay table access is in flight
    input logic                core_scan_hold,     // a scan holds the loading and steering values
    input logic                core_wdump_busy,    // the last refresh's weight dump has not ended

    // COMMIT TRACKING
    input logic                core_commit_ack,
    input logic [ STAMP_W-1:0] core_stamp_cnt,
    input logic                wst_ctrl_commit_seen,
    input logic [BEAM_MAX-1:0] wst_ctrl_locked,
    input logic                wst_ctrl_slv_busy,

    // TRAINING, SOLVER AND STEERING
    input  logic                trn_ctrl_boundary,
    output logic                ctrl_slv_start,
    output logic [BEAM_MAX-1:0] ctrl_slv_beams,
    output logic [   EPS_W-1:0] ctrl_slv_eps,
    output logic [ FLOOR_W-1:0] ctrl_slv_floor,
    output logic [  FCFS_W-1:0] ctrl_stg_fc_fs,
    input  logic                slv_ctrl_busy,
    input  logic                slv_ctrl_done,

    // TO THE CONTROL CORE AND REGISTERS
    output logic             job_commit_req,      // raise a weight commit, as WCOMMIT does
    output logic             job_mask_hold,
    output logic             job_refresh_busy,
    output logic             job_skip,
    output logic             job_done,
    output logic [CNT_W-1:0] job_refresh_cycles,
    output logic             job_boundary,        // a boundary that control decides on
    output logic             job_take,            // a boundary that starts or latches a refresh
    output logic             job_commit_effect,   // the refresh's flips have passed the engine
    output logic             job_commit_wait      // commit requested, not yet in effect
);

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_ARM,     // boundary taken, a delay table access still in flight
    JOB_SOLVE,
    JOB_LOAD,    // done, the store still lands writes or sets ready flags
    JOB_COMMIT,  // commit requested, waiting for the ingress
    JOB_RIDE,    // commit stamped on a frame, waiting for the store to see it
    JOB_FLIP     // flips passing the engine's read stage
  } job_e;

  job_e job_q;
  job_e job_d;
  logic [BEAM_MAX-1:0] beams_q;
  logic [STAMP_W-1:0] stamps_q;  // stamped commits up to and including the refresh's own
  logic [STAMP_W-1:0] stamps_d;
  logic start_q;
  logic [EPS_W-1:0] eps_q;
  logic [FLOOR_W-1:0] floor_q;
  logic [FCFS_W-1:0] fc_fs_q;
  logic [CNT_W-1:0] cycles_q;

  // BOUNDARY DECISION
  // A boundary during a mode change or a soft reset starts nothing and is not
  // counted, because the store refuses solver writes until the change is done.
  logic [BEAM_MAX-1:0] beam_limit;
  logic [BEAM_MAX-1:0] solve_set;
  logic boundary;
  logic occupied;
  logic take;
  logic running;

  always_comb begin
    for (int beam = 0; beam < BEAM_MAX; beam++) begin
      beam_limit[beam] = MCNT_W'(beam) < core_m_beams;
    end
  end

  assign solve_set = beam_limit & ~core_eff_freeze & ~core_eff_override;
  assign boundary = trn_ctrl_boundary && core_mode_idle && !core_abort;
  assign occupied = (job_q != JOB_IDLE) || slv_ctrl_busy || core_wdump_busy;
  assign take = boundary && !occupied && (solve_set != '0);
  assign job_skip = boundary && occupied;
  assign running = (job_q == JOB_ARM) || (job_q == JOB_SOLVE);

  // STATE
  always_comb begin
    job_d = job_q;
    stamps_d = stamps_q;
    job_commit_req = 1'b0;

    unique case (job_q)
      JOB_IDLE: begin
        if (take) begin
          job_d = JOB_ARM;
        end
      end
      JOB_ARM: begin
        if (!core_delay_busy) begin
          job_d = JOB_SOLVE;
        end
      end
      JOB_SOLVE: begin
        if (slv_ctrl_done) begin
          job_d = JOB_LOAD;
        end
      end
      // The store shows its busy flag from the clock after the done pulse, so
      // the commit waits until the solver's beams are ready and will flip.
      JOB_LOAD: begin
        if (!wst_ctrl_slv_busy) begin
          job_commit_req = 1'b1;
          job_d = JOB_COMMIT;
        end
      end
      JOB_COMMIT: begin
        if (core_commit_ack) begin
          stamps_d = core_stamp_cnt + STAMP_W'(1) - STAMP_W'(wst_ctrl_commit_seen);
          job_d = JOB_RIDE;
        end
      end
      JOB_RIDE: begin
        if (wst_ctrl_commit_seen) begin
          stamps_d = stamps_q - STAMP_W'(1);
          if (stamps_q == STAMP_W'(1)) begin
            job_d = JOB_FLIP;
          end
        end
      end
      JOB_FLIP: begin
        if ((wst_ctrl_locked & beams_q) == '0) begin
          job_d = JOB_IDLE;
        end
      end
      default: job_d = JOB_IDLE;
    endcase

    if (core_abort) begin
      job_d = JOB_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= JOB_IDLE;
      beams_q <= '0;
      stamps_q <= '0;
      start_q <= 1'b0;
    end else begin
      job_q <= job_d;
      stamps_q <= stamps_d;
      start_q <= (job_q == JOB_ARM) && (job_d == JOB_SOLVE);
      if (take) begin
        beams_q <= solve_set;
      end
    end
  end

  // HELD PARAMETERS
  // The solver and the steering generator see one set of values for the
  // whole refresh or scan.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eps_q   <= '0;
      floor_q <= '0;
      fc_fs_q <= '0;
    end else if (!take && !running && !core_scan_hold) begin
      eps_q   <= regs_eps;
      floor_q <= regs_floor;
      fc_fs_q <= regs_fc_fs;
    end
  end

  // REFRESH CYCLES
  // Counts from the boundary clock up to the clock of the done pulse, and
  // stops at an abort.
  logic [CNT_W:0] cycles_sum;

  assign cycles_sum = {1'b0, cycles_q} + (CNT_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (take) begin
      cycles_q <= CNT_W'(1);
    end else if (running && !core_abort && !slv_ctrl_done && !cycles_sum[CNT_W]) begin
      cycles_q <= cycles_sum[CNT_W-1:0];
    end
  end

  // OUTPUTS
  assign ctrl_slv_start = start_q;
  assign ctrl_slv_beams = beams_q;
  assign ctrl_slv_eps = eps_q;
  assign ctrl_slv_floor = floor_q;
  assign ctrl_stg_fc_fs = fc_fs_q;
  assign job_mask_hold = take || (job_q != JOB_IDLE);
  assign job_refresh_busy = running || slv_ctrl_busy;
  assign job_done = (job_q == JOB_SOLVE) && slv_ctrl_done;
  assign job_refresh_cycles = cycles_q;
  assign job_boundary = boundary;
  assign job_take = take;
  assign job_commit_effect = (job_q == JOB_FLIP) && (job_d == JOB_IDLE) && !core_abort;
  assign job_commit_wait = (job_q == JOB_COMMIT) || (job_q == JOB_RIDE) || (job_q == JOB_FLIP);

endmodule
