// Step bounds of the refresh, scan and dump schedulers of control against abstract neighbours.
module ib_sched_fv
  import ib_pkg::*;
#(
    parameter int unsigned DELAY_GAP = 9,  // clocks a delay table access keeps the table busy
    parameter int unsigned SOLVE_BOUND = 4096,  // start to done of a refresh in the solver
    parameter int unsigned LOAD_GAP = 64,  // done to the store's solver busy falling
    parameter int unsigned ACK_GAP = 64,  // commit request to its acknowledge
    parameter int unsigned SEEN_GAP = 64,  // clocks between commits seen while one is stamped
    parameter int unsigned STAMPS_MAX = 3,  // commits stamped and not yet seen
    parameter int unsigned FLIP_GAP = 64,  // clocks a beam of the refresh stays locked
    parameter int unsigned SCAN_FREE_GAP = 512,  // clocks the solver may still show a scan after its end
    parameter int unsigned SCN_BOUND = 4096,  // scan unit start to done
    parameter int unsigned HELD_GAP = 4096,  // hold request to the array held empty
    parameter int unsigned DUMP_GAP = 4096  // dump start to done
) (
    input logic clk,

    // FREE CHOICES
    input logic [       EPS_W-1:0] free_eps,
    input logic [     FLOOR_W-1:0] free_floor,
    input logic [      FCFS_W-1:0] free_fc_fs,
    input logic [    BEAM_MAX-1:0] free_freeze,
    input logic [    BEAM_MAX-1:0] free_override,
    input logic [      MCNT_W-1:0] free_m_beams,
    input logic                    free_mode_idle,
    input logic                    free_abort,
    input logic                    free_access,
    input logic                    free_access_end,
    input logic                    free_scan_hold,
    input logic                    free_wdump_busy,
    input logic                    free_boundary,
    input logic                    free_done,
    input logic                    free_store_busy,
    input logic                    free_ack,
    input logic                    free_other_commit,
    input logic                    free_seen,
    input logic [    BEAM_MAX-1:0] free_locked,
    input logic                    free_scan_start,
    input logic                    free_scan_sum,
    input logic [       DIR_W-1:0] free_last_dir,
    input logic [SCN_PERIOD_W-1:0] free_period,
    input logic [      JOB_AW-1:0] free_base,
    input logic                    free_wdump_enable,
    input logic                    free_sdump_request,
    input logic [      KLOG_W-1:0] free_k_log2,
    input logic                    free_train_en,
    input logic                    free_slv_scan_end,
    input logic                    free_scn_done,
    input logic                    free_scn_error,
    input logic                    free_held,
    input logic                    free_dump_done,
    input logic                    free_dump_error
);

  localparam int unsigned STAMP_W = 8;
  localparam int unsigned AGE_MAX = 16383;
  localparam int unsigned AGE_W = $clog2(AGE_MAX + 1);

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

  // SCHEDULERS
  logic core_abort;
  logic core_delay_busy;
  logic core_commit_ack;
  logic [STAMP_W-1:0] core_stamp_cnt;
  logic wst_ctrl_commit_seen;
  logic [BEAM_MAX-1:0] wst_ctrl_locked;
  logic wst_ctrl_slv_busy;
  logic ctrl_slv_start;
  logic slv_ctrl_busy;
  logic slv_ctrl_done;
  logic job_commit_req;
  logic job_refresh_busy;
  logic job_boundary;
  logic job_commit_effect;
  logic job_commit_wait;
  logic ctrl_slv_scan_start;
  logic ctrl_slv_hold;
  logic slv_ctrl_scan_busy;
  logic slv_ctrl_held;
  logic ctrl_scn_start;
  logic scn_ctrl_busy;
  logic scn_ctrl_done;
  logic ctrl_dmp_wdump_start;
  logic ctrl_dmp_sdump_start;
  logic dmp_ctrl_wdump_busy;
  logic dmp_ctrl_wdump_done;
  logic dmp_ctrl_sdump_busy;
  logic dmp_ctrl_sdump_done;
  logic scan_table_busy;
  logic scan_param_hold;
  logic wdump_busy;
  // Parameters, counts and flags that no bound depends on
  // verilator lint_off UNUSEDSIGNAL
  logic [BEAM_MAX-1:0] ctrl_slv_beams;
  logic [EPS_W-1:0] ctrl_slv_eps;
  logic [FLOOR_W-1:0] ctrl_slv_floor;
  logic [FCFS_W-1:0] ctrl_stg_fc_fs;
  logic job_mask_hold;
  logic job_skip;
  logic job_done;
  logic [31:0] job_refresh_cycles;
  logic job_take;
  logic [DIR_W-1:0] ctrl_slv_scan_last_dir;
  logic ctrl_slv_scan_stop;
  ib_scn_cfg_t ctrl_scn_cfg;
  logic [JOB_AW-1:0] ctrl_dmp_wdump_base;
  logic [JOB_AW-1:0] ctrl_dmp_sdump_base;
  logic scan_busy;
  logic scan_refuse;
  logic sdump_busy;
  logic sdump_refuse;
  logic scan_done;
  logic scan_error;
  logic dump_done;
  logic [31:0] scan_cycles;
  // verilator lint_on UNUSEDSIGNAL

  ib_ctrl_job #(
      .STAMP_W(STAMP_W),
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
      .core_abort(core_abort),
      .core_delay_busy(core_delay_busy),
      .core_scan_hold(free_scan_hold || scan_param_hold),
      .core_wdump_busy(free_wdump_busy || wdump_busy),
      .core_commit_ack(core_commit_ack),
      .core_stamp_cnt(core_stamp_cnt),
      .wst_ctrl_commit_seen(wst_ctrl_commit_seen),
      .wst_ctrl_locked(wst_ctrl_locked),
      .wst_ctrl_slv_busy(wst_ctrl_slv_busy),
      .trn_ctrl_boundary(free_boundary),
      .ctrl_slv_start(ctrl_slv_start),
      .ctrl_slv_beams(ctrl_slv_beams),
      .ctrl_slv_eps(ctrl_slv_eps),
      .ctrl_slv_floor(ctrl_slv_floor),
      .ctrl_stg_fc_fs(ctrl_stg_fc_fs),
      .slv_ctrl_busy(slv_ctrl_busy),
      .slv_ctrl_done(slv_ctrl_done),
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

  ib_ctrl_scan #(
      .CNT_W(32)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .regs_scan_start(free_scan_start),
      .regs_scan_sum(free_scan_sum),
      .regs_scan_last_dir(free_last_dir),
      .regs_scan_period(free_period),
      .regs_scan_base(free_base),
      .regs_wdump_enable(free_wdump_enable),
      .regs_wdump_base(free_base),
      .regs_sdump_request(free_sdump_request),
      .regs_sdump_base(free_base),
      .core_k_log2(free_k_log2),
      .core_train_en(free_train_en),
      .core_mode_idle(free_mode_idle),
      .core_abort(core_abort),
      .core_delay_busy(core_delay_busy),
      .job_boundary(job_boundary),
      .job_commit_effect(job_commit_effect),
      .job_commit_wait(job_commit_wait),
      .ctrl_slv_scan_start(ctrl_slv_scan_start),
      .ctrl_slv_scan_last_dir(ctrl_slv_scan_last_dir),
      .ctrl_slv_scan_stop(ctrl_slv_scan_stop),
      .ctrl_slv_hold(ctrl_slv_hold),
      .slv_ctrl_scan_busy(slv_ctrl_scan_busy),
      .slv_ctrl_held(slv_ctrl_held),
      .ctrl_scn_start(ctrl_scn_start),
      .ctrl_scn_cfg(ctrl_scn_cfg),
      .scn_ctrl_busy(scn_ctrl_busy),
      .scn_ctrl_done(scn_ctrl_done),
      .scn_ctrl_error(free_scn_error),
      .ctrl_dmp_wdump_start(ctrl_dmp_wdump_start),
      .ctrl_dmp_wdump_base(ctrl_dmp_wdump_base),
      .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
      .ctrl_dmp_sdump_base(ctrl_dmp_sdump_base),
      .dmp_ctrl_wdump_busy(dmp_ctrl_wdump_busy),
      .dmp_ctrl_wdump_done(dmp_ctrl_wdump_done),
      .dmp_ctrl_sdump_busy(dmp_ctrl_sdump_busy),
      .dmp_ctrl_sdump_done(dmp_ctrl_sdump_done),
      .dmp_ctrl_dump_error(free_dump_error),
      .scan_param_hold(scan_param_hold),
      .scan_busy(scan_busy),
      .scan_table_busy(scan_table_busy),
      .scan_refuse(scan_refuse),
      .sdump_busy(sdump_busy),
      .sdump_refuse(sdump_refuse),
      .wdump_busy(wdump_busy),
      .scan_done(scan_done),
      .scan_error(scan_error),
      .dump_done(dump_done),
      .scan_cycles(scan_cycles)
  );

  // ABORTS
  // A mode command or a soft reset gives one abort pulse, and the next one
  // is at least three clocks later.
  logic [1:0] abort_gap_q;

  assign core_abort = free_abort && abort_gap_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_gap_q <= '0;
    end else if (core_abort) begin
      abort_gap_q <= 2'd3;
    end else if (abort_gap_q != '0) begin
      abort_gap_q <= abort_gap_q - 2'd1;
    end
  end

  // DELAY TABLE
  // The host is refused the table while a refresh or a scan holds it, so an
  // access starts only outside them and ends within DELAY_GAP clocks.
  logic [AGE_W-1:0] access_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_delay_busy <= 1'b0;
      access_age_q <= '0;
    end else if (core_delay_busy) begin
      if (free_access_end || access_age_q == AGE_W'(DELAY_GAP - 1)) core_delay_busy <= 1'b0;
      access_age_q <= access_age_q + AGE_W'(1);
    end else begin
      core_delay_busy <= free_access && !scan_table_busy && !job_refresh_busy;
      access_age_q <= '0;
    end
  end

  // SOLVER
  // A refresh start is taken when the solver is free and ends with a done
  // pulse within SOLVE_BOUND clocks. A scan ends within SCN_BOUND clocks of
  // its start and may still show busy for SCAN_FREE_GAP clocks after a stop
  // or an abort. A hold is answered within HELD_GAP clocks and released in
  // the clock after it falls.
  logic [AGE_W-1:0] solve_age_q;
  logic [AGE_W-1:0] slv_scan_age_q;
  logic [AGE_W-1:0] held_age_q;

  assign slv_ctrl_done = slv_ctrl_busy && (free_done || solve_age_q == AGE_W'(SOLVE_BOUND - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slv_ctrl_busy <= 1'b0;
      solve_age_q   <= '0;
    end else if (slv_ctrl_busy) begin
      slv_ctrl_busy <= !slv_ctrl_done;
      solve_age_q   <= solve_age_q + AGE_W'(1);
    end else begin
      slv_ctrl_busy <= ctrl_slv_start;
      solve_age_q   <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slv_ctrl_scan_busy <= 1'b0;
      slv_scan_age_q <= '0;
    end else if (slv_ctrl_scan_busy) begin
      if (free_slv_scan_end || slv_scan_age_q == AGE_W'(SCN_BOUND + SCAN_FREE_GAP - 1)) begin
        slv_ctrl_scan_busy <= 1'b0;
      end
      slv_scan_age_q <= slv_scan_age_q + AGE_W'(1);
    end else begin
      slv_ctrl_scan_busy <= ctrl_slv_scan_start;
      slv_scan_age_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slv_ctrl_held <= 1'b0;
      held_age_q <= '0;
    end else if (!ctrl_slv_hold) begin
      slv_ctrl_held <= 1'b0;
      held_age_q <= '0;
    end else if (free_held || held_age_q == AGE_W'(HELD_GAP - 1)) begin
      slv_ctrl_held <= 1'b1;
    end else if (!slv_ctrl_held) begin
      held_age_q <= held_age_q + AGE_W'(1);
    end
  end

  // SCAN UNIT
  logic [AGE_W-1:0] scn_age_q;

  assign scn_ctrl_done = scn_ctrl_busy && (free_scn_done || scn_age_q == AGE_W'(SCN_BOUND - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scn_ctrl_busy <= 1'b0;
      scn_age_q <= '0;
    end else if (scn_ctrl_busy) begin
      scn_ctrl_busy <= !scn_ctrl_done;
      scn_age_q <= scn_age_q + AGE_W'(1);
    end else begin
      scn_ctrl_busy <= ctrl_scn_start;
      scn_age_q <= '0;
    end
  end

  // DUMPS
  // A dump ends within DUMP_GAP clocks of its start.
  logic [AGE_W-1:0] sdump_age_q;
  logic [AGE_W-1:0] wdump_age_q;

  assign dmp_ctrl_sdump_done = dmp_ctrl_sdump_busy
      && (free_dump_done || sdump_age_q == AGE_W'(DUMP_GAP - 1));
  assign dmp_ctrl_wdump_done = dmp_ctrl_wdump_busy
      && (free_dump_done || wdump_age_q == AGE_W'(DUMP_GAP - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dmp_ctrl_sdump_busy <= 1'b0;
      sdump_age_q <= '0;
      dmp_ctrl_wdump_busy <= 1'b0;
      wdump_age_q <= '0;
    end else begin
      if (ctrl_dmp_sdump_start || !dmp_ctrl_sdump_busy) begin
        dmp_ctrl_sdump_busy <= ctrl_dmp_sdump_start;
        sdump_age_q <= '0;
      end else begin
        dmp_ctrl_sdump_busy <= !dmp_ctrl_sdump_done;
        sdump_age_q <= sdump_age_q + AGE_W'(1);
      end
      if (ctrl_dmp_wdump_start || !dmp_ctrl_wdump_busy) begin
        dmp_ctrl_wdump_busy <= ctrl_dmp_wdump_start;
        wdump_age_q <= '0;
      end else begin
        dmp_ctrl_wdump_busy <= !dmp_ctrl_wdump_done;
        wdump_age_q <= wdump_age_q + AGE_W'(1);
      end
    end
  end

  // WEIGHT STORE AND INGRESS
  // The store drops its solver busy within LOAD_GAP clocks. At most
  // STAMPS_MAX commits are stamped and not yet seen by the store, and while
  // any is the store sees one at least every SEEN_GAP clocks. The ingress
  // acknowledges a commit request within ACK_GAP clocks once there is room
  // for its stamp, and no other commit is stamped meanwhile. A beam of
  // the refresh stays locked for less than FLIP_GAP clocks.
  logic [AGE_W-1:0] store_age_q;
  logic ack_wait_q;
  logic [AGE_W-1:0] ack_age_q;
  logic [STAMP_W-1:0] stamps_q;
  logic [AGE_W-1:0] seen_age_q;
  logic [AGE_W-1:0] lock_age_q;
  logic other_commit;

  assign wst_ctrl_slv_busy = free_store_busy && store_age_q != AGE_W'(LOAD_GAP - 1);
  assign core_commit_ack = ack_wait_q && 32'(stamps_q) < STAMPS_MAX
      && (free_ack || ack_age_q >= AGE_W'(ACK_GAP - 1));
  assign core_stamp_cnt = stamps_q;
  assign wst_ctrl_commit_seen = stamps_q != '0 && (free_seen || seen_age_q == AGE_W'(SEEN_GAP - 1));
  assign wst_ctrl_locked = (lock_age_q == AGE_W'(FLIP_GAP - 1)) ? '0 : free_locked;
  assign other_commit = free_other_commit && !ack_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_age_q <= '0;
      ack_wait_q <= 1'b0;
      ack_age_q <= '0;
      stamps_q <= '0;
      seen_age_q <= '0;
      lock_age_q <= '0;
    end else begin
      store_age_q <= wst_ctrl_slv_busy ? store_age_q + AGE_W'(1) : '0;

      if (core_commit_ack || core_abort) begin
        ack_wait_q <= 1'b0;
      end else if (job_commit_req) begin
        ack_wait_q <= 1'b1;
      end
      ack_age_q <= (ack_wait_q && !core_commit_ack) ? ack_age_q + AGE_W'(1) : '0;

      stamps_q <= stamps_q + STAMP_W'(core_commit_ack)
          + STAMP_W'(other_commit && 32'(stamps_q) < STAMPS_MAX)
          - STAMP_W'(wst_ctrl_commit_seen);
      seen_age_q <= (stamps_q != '0 && !wst_ctrl_commit_seen) ? seen_age_q + AGE_W'(1) : '0;

      lock_age_q <= (wst_ctrl_locked != '0) ? lock_age_q + AGE_W'(1) : '0;
    end
  end

  // STEP AGES
  logic [AGE_W-1:0] job_age_q;
  logic [AGE_W-1:0] scan_age_q;
  logic [AGE_W-1:0] sdump_step_q;
  logic [AGE_W-1:0] wdump_step_q;
  logic [2:0] job_last_q;
  logic [1:0] scan_last_q;
  logic [1:0] sdump_last_q;
  logic wdump_last_q;
  logic [AGE_W-1:0] job_age;
  logic [AGE_W-1:0] scan_age;
  logic [AGE_W-1:0] sdump_age;
  logic [AGE_W-1:0] wdump_age;
  logic [2:0] job_state;
  logic [1:0] scan_state;
  logic [1:0] sdump_state;

  assign job_state = 3'(u_job.job_q);
  assign scan_state = 2'(u_scan.scan_q);
  assign sdump_state = 2'(u_scan.sdump_q);
  assign job_age = (job_state != job_last_q) ? '0 : job_age_q;
  assign scan_age = (scan_state != scan_last_q) ? '0 : scan_age_q;
  assign sdump_age = (sdump_state != sdump_last_q) ? '0 : sdump_step_q;
  assign wdump_age = (u_scan.wdump_q != wdump_last_q) ? '0 : wdump_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_last_q <= '0;
      scan_last_q <= '0;
      sdump_last_q <= '0;
      wdump_last_q <= 1'b0;
      job_age_q <= '0;
      scan_age_q <= '0;
      sdump_step_q <= '0;
      wdump_step_q <= '0;
    end else begin
      job_last_q <= job_state;
      scan_last_q <= scan_state;
      sdump_last_q <= sdump_state;
      wdump_last_q <= u_scan.wdump_q;
      job_age_q <= (job_age == AGE_W'(AGE_MAX)) ? job_age : job_age + AGE_W'(1);
      scan_age_q <= (scan_age == AGE_W'(AGE_MAX)) ? scan_age : scan_age + AGE_W'(1);
      sdump_step_q <= (sdump_age == AGE_W'(AGE_MAX)) ? sdump_age : sdump_age + AGE_W'(1);
      wdump_step_q <= (wdump_age == AGE_W'(AGE_MAX)) ? wdump_age : wdump_age + AGE_W'(1);
    end
  end

  // STEP BOUNDS
  localparam int unsigned B_ARM = DELAY_GAP + 1;
  localparam int unsigned B_SOLVE = SOLVE_BOUND + 2;
  localparam int unsigned B_LOAD = LOAD_GAP;
  localparam int unsigned B_COMMIT = ACK_GAP + SEEN_GAP + 1;
  localparam int unsigned B_RIDE = STAMPS_MAX * SEEN_GAP;
  localparam int unsigned B_FLIP = FLIP_GAP;
  localparam int unsigned B_SCAN_ARM = SCN_BOUND + SCAN_FREE_GAP + 1;
  localparam int unsigned B_SCAN_RUN = SCN_BOUND + 1;
  localparam int unsigned B_SDUMP_ASK = HELD_GAP + 1;
  localparam int unsigned B_SDUMP_RUN = DUMP_GAP + 2;
  localparam int unsigned B_SDUMP_FREE = 3;
  localparam int unsigned B_WDUMP = DUMP_GAP + 2;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_job_arm : assert (job_state != 3'd1 || job_age < AGE_W'(B_ARM));
      a_job_solve : assert (job_state != 3'd2 || job_age < AGE_W'(B_SOLVE));
      a_job_load : assert (job_state != 3'd3 || job_age < AGE_W'(B_LOAD));
      a_job_commit : assert (job_state != 3'd4 || job_age < AGE_W'(B_COMMIT));
      a_job_ride : assert (job_state != 3'd5 || job_age < AGE_W'(B_RIDE));
      a_job_flip : assert (job_state != 3'd6 || job_age < AGE_W'(B_FLIP));
      a_scan_arm : assert (scan_state != 2'd1 || scan_age < AGE_W'(B_SCAN_ARM));
      a_scan_run : assert (scan_state != 2'd2 || scan_age < AGE_W'(B_SCAN_RUN));
      a_sdump_ask : assert (sdump_state != 2'd1 || sdump_age < AGE_W'(B_SDUMP_ASK));
      a_sdump_run : assert (sdump_state != 2'd2 || sdump_age < AGE_W'(B_SDUMP_RUN));
      a_sdump_free : assert (sdump_state != 2'd3 || sdump_age < AGE_W'(B_SDUMP_FREE));
      a_wdump : assert (!u_scan.wdump_q || wdump_age < AGE_W'(B_WDUMP));
    end
  end

  // HELPER INVARIANTS
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_access_gap : assert (!core_delay_busy || access_age_q < AGE_W'(DELAY_GAP));
      a_solve_gap : assert (!slv_ctrl_busy || solve_age_q < AGE_W'(SOLVE_BOUND));
      a_scan_gap :
      assert (!slv_ctrl_scan_busy || slv_scan_age_q < AGE_W'(SCN_BOUND + SCAN_FREE_GAP));
      a_scn_gap : assert (!scn_ctrl_busy || scn_age_q < AGE_W'(SCN_BOUND));
      a_held_gap : assert (held_age_q < AGE_W'(HELD_GAP));
      a_store_gap : assert (store_age_q < AGE_W'(LOAD_GAP));
      a_ack_gap :
      assert (ack_age_q < AGE_W'(ACK_GAP + SEEN_GAP) && (!ack_wait_q
          || 32'(stamps_q) < STAMPS_MAX || ack_age_q <= seen_age_q));
      a_seen_gap : assert (seen_age_q < AGE_W'(SEEN_GAP));
      a_lock_gap : assert (lock_age_q < AGE_W'(FLIP_GAP));
      a_dump_gaps :
      assert ((!dmp_ctrl_sdump_busy || sdump_age_q < AGE_W'(DUMP_GAP))
          && (!dmp_ctrl_wdump_busy || wdump_age_q < AGE_W'(DUMP_GAP)));
      a_stamps : assert (32'(stamps_q) <= STAMPS_MAX);

      a_arm_access : assert (job_state != 3'd1 || !core_delay_busy || job_age <= access_age_q);
      a_arm_free : assert (job_state != 3'd1 || (!slv_ctrl_busy && !u_job.start_q));
      a_solve_run :
      assert (job_state != 3'd2 || (u_job.start_q ? job_age == '0 && !slv_ctrl_busy
          : slv_ctrl_busy && job_age == solve_age_q + AGE_W'(1)));
      a_load_store : assert (job_state != 3'd3 || !wst_ctrl_slv_busy || job_age <= store_age_q);
      a_commit_ack :
      assert (ack_wait_q == (job_state == 3'd4) && (job_state != 3'd4 || job_age == ack_age_q));
      a_ride_stamps :
      assert (job_state != 3'd5 || (u_job.stamps_q != '0
          && u_job.stamps_q <= stamps_q && 32'(job_age)
          <= (STAMPS_MAX - 32'(u_job.stamps_q)) * SEEN_GAP + 32'(seen_age_q)));
      a_flip_lock :
      assert (job_state != 3'd6 || (wst_ctrl_locked & u_job.beams_q) == '0
          || job_age <= lock_age_q);

      a_scan_arm_access :
      assert (scan_state != 2'd1 || !core_delay_busy || scan_age <= access_age_q);
      a_scan_arm_slv :
      assert (scan_state != 2'd1 || !slv_ctrl_scan_busy || scan_age <= slv_scan_age_q);
      a_scan_arm_scn : assert (scan_state != 2'd1 || !scn_ctrl_busy || scan_age <= scn_age_q);
      a_scan_run_scn :
      assert (scan_state != 2'd2 || (u_scan.scan_start_q
          ? scan_age == '0 && !scn_ctrl_busy : scn_ctrl_busy && scan_age == scn_age_q + AGE_W'(1)));
      a_ask_held : assert (sdump_state != 2'd1 || sdump_age <= held_age_q + AGE_W'(slv_ctrl_held));
      a_sdump_run_dump :
      assert (sdump_state != 2'd2 || (u_scan.sdump_start_q ? sdump_age == '0
          : dmp_ctrl_sdump_busy && sdump_age <= sdump_age_q + AGE_W'(1)));
      a_free_held : assert (sdump_state != 2'd3 || sdump_age == '0 || !slv_ctrl_held);
      a_held_hold :
      assert (!slv_ctrl_held || ctrl_slv_hold || sdump_state == 2'd3 || sdump_state == 2'd0);
      a_wdump_dump :
      assert (!u_scan.wdump_q || (u_scan.wdump_start_q ? wdump_age == '0
          : dmp_ctrl_wdump_busy && wdump_age <= wdump_age_q + AGE_W'(1)));
      a_wdump_idle : assert (!u_scan.wdump_q || job_state == 3'd0);
    end
  end

endmodule
