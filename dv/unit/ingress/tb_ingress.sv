// Ingress testbench with a lane source model and a column scoreboard.
module tb_ingress;
  import ib_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT NETS
  logic     [LANES-1:0]       rx_tvalid;
  logic     [LANES-1:0]       rx_tready;
  logic     [LANES-1:0][31:0] rx_tdata;
  logic     [LANES-1:0]       rx_tuser;
  ib_mode_t [      1:0]       ctrl_mode;
  logic                       ctrl_dp_hold;
  logic                       ctrl_dp_clear;
  logic                       ctrl_ing_mode_req;
  logic                       ctrl_ing_commit_req;
  logic                       ing_ctrl_mode_ack;
  logic                       ing_ctrl_commit_ack;
  logic                       ing_ctrl_gen;
  logic                       ing_ctrl_locked;
  logic                       ing_ctrl_sync_err;
  logic                       ing_ctrl_frame;
  logic                       ing_afb_valid;
  ib_col_t                    ing_afb_col;
  ib_in_t   [LANES-1:0]       ing_afb_data;

  ib_ingress u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_tvalid(rx_tvalid),
      .rx_tready(rx_tready),
      .rx_tdata(rx_tdata),
      .rx_tuser(rx_tuser),
      .ctrl_mode(ctrl_mode),
      .ctrl_dp_hold(ctrl_dp_hold),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_ing_mode_req(ctrl_ing_mode_req),
      .ctrl_ing_commit_req(ctrl_ing_commit_req),
      .ing_ctrl_mode_ack(ing_ctrl_mode_ack),
      .ing_ctrl_commit_ack(ing_ctrl_commit_ack),
      .ing_ctrl_gen(ing_ctrl_gen),
      .ing_ctrl_locked(ing_ctrl_locked),
      .ing_ctrl_sync_err(ing_ctrl_sync_err),
      .ing_ctrl_frame(ing_ctrl_frame),
      .ing_afb_valid(ing_afb_valid),
      .ing_afb_col(ing_afb_col),
      .ing_afb_data(ing_afb_data)
  );

  // RESULTS
  int errors = 0;
  int cycle = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 12) begin
      $display("MISMATCH cycle %0d: %s", cycle, text);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // SOURCE MODEL
  // A beat carries its snapshot number in [31:16], its element in [15:12]
  // and its own tuser in bit 11, so the scoreboard can tell where it came from.
  logic [32:0] lane_queue          [LANES][$];
  int          snapshot_count = 0;
  int          gap_percent = 0;
  int          lane_gap            [LANES] = '{default: 0};  // added to gap_percent on each lane
  logic        source_pause = 1'b0;
  int          source_limit        [LANES] = '{default: 1 << 30};  // first snapshot not offered
  logic        source_flush = 1'b0;
  logic        stall_all = 1'b0;
  logic [LANES-1:0] stall_lanes = '0;
  logic [LANES-1:0] source_valid;

  // The lockstep source withholds every lane while any lane it drives is not
  // ready, so its tvalid follows tready in the same clock.
  assign rx_tvalid = stall_all ? source_valid & {LANES{&(rx_tready | ~stall_lanes)}} : source_valid;

  function automatic logic [31:0] beat_word(input int snapshot, input int element,
                                            input logic user);
    return {16'(snapshot), 4'(element), user, 11'($urandom)};
  endfunction

  // Kinds: 0 clean, 1 sync one snapshot late, 2 lane 2 drops the sync,
  // 3 and 4 first frame three or five snapshots long, so later syncs fall
  // off the grid until the two add up to a whole frame at K = 16.
  task automatic send_frames(input int frames, input int n_elem, input int k_log2, input int kind);
    int slots;
    int snaps;
    slots = (n_elem + 3) / 4;
    for (int frame = 0; frame < frames; frame++) begin
      snaps = 1 << (k_log2 - 1);
      if (kind == 3 && frame == 0) begin
        snaps += 3;
      end
      if (kind == 4 && frame == 0) begin
        snaps += 5;
      end
      for (int snap = 0; snap < snaps; snap++) begin
        for (int slot = 0; slot < slots; slot++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            logic user;
            if (4 * slot + lane >= n_elem) begin
              continue;
            end
            user = slot == 0 && snap == ((kind == 1 && frame == 0) ? 1 : 0);
            if (kind == 2 && frame == 0 && lane == 2) begin
              user = 1'b0;
            end
            lane_queue[lane].push_back({user, beat_word(snapshot_count, 4 * slot + lane, user)});
          end
        end
        snapshot_count++;
      end
    end
  endtask

  function automatic bit source_idle();
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_queue[lane].size() != 0 || source_valid[lane]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic keep;
      logic taken;
      taken = rx_tvalid[lane] && rx_tready[lane];
      keep  = source_valid[lane] && !taken && !source_flush;
      if (taken) begin
        void'(lane_queue[lane].pop_front());
      end
      if (!keep) begin
        if (lane_queue[lane].size() != 0 && !source_pause
            && int'(lane_queue[lane][0][31:16]) < source_limit[lane]
            && ($urandom % 100) >= gap_percent + lane_gap[lane]) begin
          source_valid[lane] <= 1'b1;
          {rx_tuser[lane], rx_tdata[lane]} <= lane_queue[lane][0];
        end else begin
          source_valid[lane] <= 1'b0;
          rx_tdata[lane]  <= $urandom;
          rx_tuser[lane]  <= 1'($urandom);
        end
      end
    end
  end

  // Only the head beat may be popped above, so a valid lane always shows it.
  // tready may follow hold a clock late.
  logic hold_before = 1'b0;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (cycle > 0 && (!rst_n || !u_dut.run_q) && rx_tready[lane]) begin
        fail($sformatf("lane %0d ready in reset or the clock after", lane));
      end
      if (ctrl_dp_hold && hold_before && rx_tready[lane]) begin
        fail($sformatf("lane %0d ready during hold", lane));
      end
    end
    hold_before <= ctrl_dp_hold;
  end

  int throttled = 0;

  always @(posedge clk) begin
    if (rst_n && !ctrl_dp_hold) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (rx_tvalid[lane] && !rx_tready[lane] && u_dut.lane_active[lane]) begin
          throttled++;
        end
      end
    end
  end

  // Newest snapshot taken on each lane, and the beats taken at or after limit_from.
  int taken_snapshot[LANES] = '{default: -1};
  int limit_from = 1 << 30;
  int limit_taken[LANES] = '{default: 0};

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rx_tvalid[lane] && rx_tready[lane]) begin
        taken_snapshot[lane] <= int'(rx_tdata[lane][31:16]);
        if (int'(rx_tdata[lane][31:16]) >= limit_from) begin
          limit_taken[lane] <= limit_taken[lane] + 1;
        end
      end
    end
  end

  // SCOREBOARD
  ib_mode_t [1:0] mode_tb;
  logic gen_exp = 1'b0;
  logic mode_pending = 1'b0;
  logic commit_pending = 1'b0;
  int mode_req_cycle = 0;
  int commit_req_cycle = 0;
  logic mode_due;
  logic commit_due;
  int live_changes = 0;
  logic commit_seen = 1'b0;
  logic mode_seen = 1'b0;
  logic epoch_locked = 1'b0;
  int exp_slot = 0;
  int exp_snap = 0;
  int frame_index = 0;
  int last_snapshot = 0;
  int last_col0_cycle = 0;
  int columns = 0;
  int sync_err_expected = 0;
  int sync_err_seen = 0;
  int locks = 0;
  int lock_snapshot = -1;
  int min_spacing = 1 << 30;
  ib_mode_t mode_col;

  function automatic logic [LANES-1:0] lanes_exp(input int n_elem, input int slot);
    logic [LANES-1:0] lanes;
    for (int lane = 0; lane < LANES; lane++) begin
      lanes[lane] = 4 * slot + lane < n_elem;
    end
    return lanes;
  endfunction

  // W, the snapshots a locked lane may run ahead of its siblings
  function automatic int skew_window(input int n_elem);
    int fit;
    fit = 8 / ((n_elem + 3) / 4);
    return (fit < 4 ? fit : 4) - 1;
  endfunction

  function automatic int lane_beats(input int n_elem, input int lane);
    return lane < n_elem ? (n_elem - lane + 3) / 4 : 0;
  endfunction

  function automatic int newest_taken();
    int newest;
    newest = -1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (taken_snapshot[lane] > newest) begin
        newest = taken_snapshot[lane];
      end
    end
    return newest;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_exp = 1'b0;
    end
    if (!rst_n || ctrl_dp_clear) begin
      epoch_locked <= 1'b0;
      exp_slot     <= 0;
      exp_snap     <= 0;
    end else if (ing_afb_valid) begin
      logic sof_exp;
      logic err_exp;
      logic first_col;
      logic gen_col;
      int   snapshot;
      int   slots;
      int   spacing;
      columns++;
      sof_exp = exp_snap == 0 && exp_slot == 0;
      first_col = !epoch_locked;
      gen_col = gen_exp;

      // A request rides a frame whose first column leaves three or more
      // clocks after the request rose, which the monitor sees four edges on.
      mode_due = sof_exp && mode_pending && cycle >= mode_req_cycle + 4;
      commit_due = sof_exp && commit_pending && cycle >= commit_req_cycle + 4;
      if (mode_due) begin
        gen_col = !gen_exp;
      end
      mode_col = mode_tb[gen_col];
      slots = (int'(mode_col.n_elem) + 3) / 4;

      // position and tag
      if (int'(ing_afb_col.slot) != exp_slot || ing_afb_col.tag.sof != sof_exp) begin
        fail($sformatf(
             "column slot %0d sof %0d, expected slot %0d sof %0d",
             ing_afb_col.slot,
             ing_afb_col.tag.sof,
             exp_slot,
             sof_exp
             ));
      end
      if (ing_afb_col.last != (exp_slot == slots - 1)) begin
        fail("last flag");
      end
      if (ing_afb_col.lane_en != lanes_exp(mode_col.n_elem, exp_slot)) begin
        fail($sformatf(
             "lane_en %b for N %0d slot %0d", ing_afb_col.lane_en, mode_col.n_elem, exp_slot));
      end
      if (ing_afb_col.tag.gen != gen_col) begin
        fail($sformatf("gen %0d expected %0d", ing_afb_col.tag.gen, gen_col));
      end

      // element identity
      snapshot = int'(ing_afb_data[0].im);
      err_exp  = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (ing_afb_col.lane_en[lane]) begin
          if (int'(ing_afb_data[lane].im) != snapshot) begin
            fail($sformatf(
                 "lane %0d snapshot %0d, lane 0 has %0d",
                 lane,
                 int'(ing_afb_data[lane].im),
                 snapshot
                 ));
          end
          if (int'(ing_afb_data[lane].re[15:12]) != 4 * exp_slot + lane) begin
            fail($sformatf(
                 "lane %0d slot %0d carries element %0d",
                 lane,
                 exp_slot,
                 ing_afb_data[lane].re[15:12]
                 ));
          end
          if (ing_afb_data[lane].re[11] != sof_exp) begin
            err_exp = 1'b1;
          end
          if (first_col && !ing_afb_data[lane].re[11]) begin
            fail($sformatf("locked on lane %0d without a sync", lane));
          end
        end else if (ing_afb_data[lane] != '0) begin
          fail($sformatf("idle lane %0d not zero", lane));
        end
      end
      if (first_col) begin
        locks++;
        lock_snapshot = snapshot;
        err_exp = 1'b0;
      end else if (exp_slot == 0 && snapshot != last_snapshot + 1) begin
        fail($sformatf("snapshot %0d follows %0d", snapshot, last_snapshot));
      end else if (exp_slot != 0 && snapshot != last_snapshot) begin
        fail($sformatf("snapshot %0d inside snapshot %0d", snapshot, last_snapshot));
      end
      last_snapshot = snapshot;

      // sync errors
      if (err_exp) begin
        sync_err_expected++;
      end
      if (ing_ctrl_sync_err != err_exp) begin
        fail($sformatf(
             "sync_err %0d expected %0d at snapshot %0d slot %0d",
             ing_ctrl_sync_err,
             err_exp,
             snapshot,
             exp_slot
             ));
      end

      // pacing
      if (exp_slot == 0) begin
        if (!first_col) begin
          spacing = cycle - last_col0_cycle;
          if (spacing < min_spacing) begin
            min_spacing = spacing;
          end
          if (spacing < int'(mode_tb[gen_exp].p_period)) begin
            fail($sformatf("column 0 after %0d clocks, P %0d", spacing, mode_tb[gen_exp].p_period));
          end
        end
        last_col0_cycle = cycle;
      end

      // frame events
      if (sof_exp) begin
        if (first_col || mode_due) begin
          frame_index = 0;
        end else begin
          frame_index++;
        end
        if (ing_afb_col.tag.rot != (frame_index % 2 == 0)) begin
          fail($sformatf("rot %0d at frame %0d", ing_afb_col.tag.rot, frame_index));
        end
        if (ing_ctrl_mode_ack != mode_due) begin
          fail($sformatf(
               "mode ack %0d, request rose %0d edges before",
               ing_ctrl_mode_ack,
               cycle - mode_req_cycle
               ));
        end
        if (mode_due) begin
          mode_seen = 1'b1;
          gen_exp = !gen_exp;
          mode_pending = 1'b0;
        end
        if (ing_afb_col.tag.commit != commit_due || ing_ctrl_commit_ack != commit_due) begin
          fail($sformatf(
               "commit tag %0d ack %0d expected %0d",
               ing_afb_col.tag.commit,
               ing_ctrl_commit_ack,
               commit_due
               ));
        end
        if (commit_due) begin
          commit_seen = 1'b1;
          commit_pending = 1'b0;
        end
        if (!ing_ctrl_frame) begin
          fail("frame pulse missing");
        end
      end else begin
        if (ing_afb_col.tag.commit || ing_ctrl_commit_ack || ing_ctrl_mode_ack || ing_ctrl_frame)
            begin
          fail("frame event off the frame start");
        end
      end

      // grid advance
      epoch_locked <= 1'b1;
      if (exp_slot == slots - 1) begin
        exp_slot <= 0;
        exp_snap <= (exp_snap == (1 << (mode_col.k_log2 - 1)) - 1) ? 0 : exp_snap + 1;
      end else begin
        exp_slot <= exp_slot + 1;
      end
    end
    if (rst_n && ing_ctrl_sync_err) begin
      sync_err_seen++;
    end
    if (rst_n && !ing_afb_valid && (ing_ctrl_sync_err || ing_ctrl_mode_ack || ing_ctrl_frame)) begin
      fail("status pulse without a column");
    end
  end

  // CONTROL HELPERS
  task automatic set_mode(input logic gen, input int n_elem, input int k_log2, input int period);
    ib_mode_t mode;
    mode = '0;
    mode.n_elem = NCNT_W'(n_elem);
    mode.k_log2 = KLOG_W'(k_log2);
    mode.p_period = PERIOD_W'(period);
    mode.m_beams = MCNT_W'(1);
    mode.r_decim = PERIOD_W'(1);
    ctrl_mode[gen] <= mode;
    mode_tb[gen] = mode;
  endtask

  task automatic wait_idle();
    while (!source_idle()) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // Pauses the source at a frame boundary, raises the requests and resumes
  // three clocks later, so the next frame start is the first one they can ride.
  task automatic change_mode(input bit mode, input bit commit, input int n_elem, input int k_log2,
                             input int period);
    wait_idle();
    if (mode) begin
      set_mode(!gen_exp, n_elem, k_log2, period);
      ctrl_ing_mode_req <= 1'b1;
      mode_pending   = 1'b1;
      mode_req_cycle = cycle;
      fork
        begin
          @(posedge clk iff ing_ctrl_mode_ack);
          ctrl_ing_mode_req <= 1'b0;
        end
      join_none
    end
    if (commit) begin
      ctrl_ing_commit_req <= 1'b1;
      commit_pending   = 1'b1;
      commit_req_cycle = cycle;
      fork
        begin
          @(posedge clk iff ing_ctrl_commit_ack);
          ctrl_ing_commit_req <= 1'b0;
        end
      join_none
    end
    @(posedge clk);
  endtask

  // Raises a mode change and a commit near the next frame start while the
  // source streams on at full pace, offset by skew clocks from the latest
  // clock that still rides it. The new mode differs only in P, so the source
  // need not know which frame the change rides.
  task automatic change_live(input int period, input int skew);
    int frame_clocks;
    @(posedge clk iff ing_ctrl_frame);
    frame_clocks = int'(mode_tb[gen_exp].p_period) << (mode_tb[gen_exp].k_log2 - 1);
    repeat (frame_clocks - 4 + skew) @(posedge clk);
    set_mode(!gen_exp, int'(mode_tb[gen_exp].n_elem), int'(mode_tb[gen_exp].k_log2), period);
    ctrl_ing_mode_req   <= 1'b1;
    ctrl_ing_commit_req <= 1'b1;
    mode_pending = 1'b1;
    commit_pending = 1'b1;
    mode_req_cycle = cycle;
    commit_req_cycle = cycle;
    @(posedge clk iff ing_ctrl_mode_ack);
    ctrl_ing_mode_req   <= 1'b0;
    ctrl_ing_commit_req <= 1'b0;
    live_changes++;
  endtask

  // Returns as soon as the lane's next beat is the given element of a
  // snapshot at or after the given one.
  task automatic wait_head(input int lane, input int element, input int snapshot);
    forever begin
      @(posedge clk);
      if (lane_queue[lane].size() != 0 && int'(lane_queue[lane][0][15:12]) == element
          && int'(lane_queue[lane][0][31:16]) >= snapshot) begin
        break;
      end
    end
  endtask

  // Bounded, so a source that never drains fails the test rather than the
  // watchdog.
  task automatic drain_source(input string after, input int settle);
    int waited = 0;
    while (!source_idle() && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!source_idle()) begin
      fail($sformatf("source still busy after %s", after));
    end
    repeat (settle) @(posedge clk);
  endtask

  task automatic run_until_empty();
    while (!source_idle()) begin
      @(posedge clk);
    end
    repeat (300) @(posedge clk);
  endtask

  // Holds the block in reset and drops every beat the source still has.
  task automatic flush_source(input int clocks);
    rst_n <= 1'b0;
    source_flush = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_queue[lane].delete();
    end
    repeat (clocks) @(posedge clk);
    source_flush = 1'b0;
  endtask

  // rst_n for three clocks, or a hold and a clear pulse with the hold left
  // raised for the caller to drop
  task automatic clear_ingress(input bit hard);
    if (hard) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      ctrl_dp_hold <= 1'b1;
      repeat (3) @(posedge clk);
      ctrl_dp_clear <= 1'b1;
      @(posedge clk);
      ctrl_dp_clear <= 1'b0;
    end
  endtask

  task automatic finish_run();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  endtask

  // SEARCH AFTER A CLEAR
  // Lane 0 has taken the sync beat of snapshot 320 (frame 5 at K = 128) and
  // lane 1 only snapshot 319 when ingress is cleared. The source runs on, so
  // the lanes stay one beat apart and must both lock on snapshot 384.
  task automatic search_after_clear(input string kind);
    int waited;
    set_mode(1'b0, 2, 7, 3);
    stall_lanes = lanes_exp(2, 0);
    stall_all = kind == "stall";
    gap_percent = 0;
    source_limit[0] = 321;
    source_limit[1] = 320;
    send_frames(8, 2, 7, 0);
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;

    while (lane_queue[0].size() == 0 || lane_queue[1].size() == 0
           || int'(lane_queue[0][0][31:16]) != 321 || int'(lane_queue[1][0][31:16]) != 320) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (locks != 1 || !ing_ctrl_locked) begin
      fail("not locked before the clear");
    end

    // clear with the source still offering
    if (kind == "rst") begin
      rst_n <= 1'b0;
      source_limit = '{default: 1 << 30};
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      // tready follows hold a clock late, so the source goes on from there
      ctrl_dp_hold <= 1'b1;
      @(posedge clk);
      source_limit = '{default: 1 << 30};
      repeat (2) @(posedge clk);
      ctrl_dp_clear <= 1'b1;
      @(posedge clk);
      ctrl_dp_clear <= 1'b0;
      if (kind == "enable") begin
        repeat (40) @(posedge clk);
      end
      ctrl_dp_hold <= 1'b0;
    end

    waited = 0;
    while (locks < 2 && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (locks < 2) begin
      fail($sformatf("no lock within %0d clocks of the %s clear", waited, kind));
    end else begin
      if (lock_snapshot != 384) begin
        fail($sformatf("locked at snapshot %0d, expected 384", lock_snapshot));
      end
      drain_source("the lock", 300);
    end
    $display("%s clear: %0d locks, last at snapshot %0d, %0d columns", kind, locks, lock_snapshot,
             columns);
  endtask

  // Locks with the source running one lane lead snapshots ahead of the others,
  // clears at a random point of the stream, and checks the lock against the
  // first frame whose sync the leading lane has not yet taken. Ingress lets
  // the lane get at most W snapshots ahead.
  task automatic search_lead(input int n_elem, input int k_log2, input int lead, input int leader,
                             input bit stall);
    int half;
    int frame_base;
    int base;
    int expected;
    int waited;
    int reach;
    half = 1 << (k_log2 - 1);
    reach = lead < skew_window(n_elem) ? lead : skew_window(n_elem);
    rst_n <= 1'b0;
    set_mode(1'b0, n_elem, k_log2, (n_elem + 3) / 4 + 2);
    stall_lanes = lanes_exp(n_elem, 0);
    stall_all = stall;
    gap_percent = 0;
    frame_base = snapshot_count;
    base = frame_base + half + 1 + int'($urandom % (2 * half));
    source_limit = '{default: base};
    source_limit[leader] = base + lead;
    send_frames(6, n_elem, k_log2, 0);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    waited = 0;
    while (waited < 20000) begin
      bit placed;
      placed = 1'b1;
      for (int lane = 0; lane < LANES && lane < n_elem; lane++) begin
        if (lane_queue[lane].size() == 0
            || int'(lane_queue[lane][0][31:16]) != base + (lane == leader ? reach : 0)) begin
          placed = 1'b0;
        end
      end
      if (placed) begin
        break;
      end
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);

    ctrl_dp_hold <= 1'b1;
    @(posedge clk);
    source_limit = '{default: 1 << 30};
    repeat (2) @(posedge clk);
    ctrl_dp_clear <= 1'b1;
    @(posedge clk);
    ctrl_dp_clear <= 1'b0;
    ctrl_dp_hold  <= 1'b0;

    expected = frame_base + ((base + reach - frame_base + half - 1) / half) * half;
    lock_snapshot = -1;
    waited = 0;
    while (lock_snapshot < 0 && waited < 8000) begin
      @(posedge clk);
      waited++;
    end
    $display("N %0d K %0d lane %0d leads by %0d%s: lock at %0d, frame %0d", n_elem, 1 << k_log2,
             leader, lead, stall ? " (lockstep)" : "", lock_snapshot, expected);
    if (lock_snapshot != expected) begin
      fail($sformatf("lane %0d %0d ahead: locked at snapshot %0d, expected %0d", leader, lead,
                     lock_snapshot, expected));
    end

    // drop what is left, in step or not
    flush_source(4);
  endtask

  // Leads of up to six beats and less than half a frame.
  task automatic search_leads();
    int modes[5][2] = '{'{2, 5}, '{4, 4}, '{5, 5}, '{7, 7}, '{16, 4}};
    for (int mode = 0; mode < 5; mode++) begin
      for (int stall = 0; stall < 2; stall++) begin
        for (int lead = 0; lead <= 6; lead++) begin
          int n_elem;
          int leader;
          int beats;
          n_elem = modes[mode][0];
          leader = int'($urandom % 4) % n_elem;
          beats  = lead * ((n_elem - leader + 3) / 4);
          if (stall && n_elem % 4 != 0 && n_elem > 4) begin
            continue;
          end
          if (lead >= 1 << (modes[mode][1] - 2) || beats > 6) begin
            continue;
          end
          search_lead(n_elem, modes[mode][1], lead, leader, stall[0]);
        end
      end
    end
  endtask

  // ALIGNED SOURCE ACROSS A CLEAR
  // A lane without gaps offers its next beat as soon as the last is taken, so
  // a lane that carries fewer beats a snapshot runs ahead of its siblings until
  // the lane limit stops it. Each clear comes at a random point of locked
  // traffic with the source running on, and every lane must then lock on the
  // first frame whose sync no lane had taken before the clear.
  task automatic clear_aligned(input int n_elem, input int k_log2, input int period,
                               input string kind, input int clears);
    int    half;
    int    frame_clocks;
    int    frame_base;
    int    newest;
    int    expected;
    int    waited;
    string clear_kind;
    half = 1 << (k_log2 - 1);
    frame_clocks = half * period;
    set_mode(1'b0, n_elem, k_log2, period);
    stall_all = 1'b0;
    gap_percent = 0;
    frame_base = snapshot_count;
    send_frames(8 * clears + 4, n_elem, k_log2, 0);
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;

    for (int clear = 0; clear < clears; clear++) begin
      clear_kind = kind == "both" ? (clear % 2 == 0 ? "srst" : "rst") : kind;

      // locked traffic for two to four frames
      waited = 0;
      while (locks <= clear && waited < 8 * frame_clocks) begin
        @(posedge clk);
        waited++;
      end
      repeat (2 * frame_clocks + int'($urandom % (2 * frame_clocks))) @(posedge clk);
      if (!ing_ctrl_locked || source_idle()) begin
        fail($sformatf("clear %0d: not locked or source dry before the clear", clear));
        break;
      end

      // clear with the source still offering
      clear_ingress(clear_kind == "rst");
      newest = newest_taken();
      ctrl_dp_hold <= 1'b0;

      expected = frame_base + ((newest - frame_base) / half + 1) * half;
      lock_snapshot = -1;
      waited = 0;
      while (lock_snapshot < 0 && waited < 8 * frame_clocks) begin
        @(posedge clk);
        waited++;
      end
      $display("N %0d K %0d P %0d %s clear %0d: newest %0d, lock at %0d, frame %0d", n_elem,
               1 << k_log2, period, clear_kind, clear, newest, lock_snapshot, expected);
      if (lock_snapshot != expected) begin
        fail($sformatf("%s clear %0d: locked at snapshot %0d, expected %0d", clear_kind, clear,
                       lock_snapshot, expected));
      end
    end

    waited = 0;
    while (!source_idle() && waited < 100 * frame_clocks) begin
      @(posedge clk);
      waited++;
    end
    if (!source_idle()) begin
      fail("source still busy after the last clear");
    end
    repeat (300) @(posedge clk);
    $display("%0d columns, %0d locks, %0d sync errors", columns, locks, sync_err_seen);
  endtask

  // LANE LIMIT
  // One lane stops at a snapshot in locked traffic, so the columns stop there,
  // and every other lane must take exactly W S_l beats of that snapshot and
  // later ones and then hold tready low against a source that still offers.
  task automatic lane_limit(input int n_elem, input int k_log2, input int stalled);
    int half;
    int frame_base;
    int window;
    int quiet;
    int waited;
    half = 1 << (k_log2 - 1);
    window = skew_window(n_elem);
    rst_n <= 1'b0;
    set_mode(1'b0, n_elem, k_log2, (n_elem + 3) / 4 + 1);
    stall_all = 1'b0;
    gap_percent = 0;
    frame_base = snapshot_count;
    send_frames(6, n_elem, k_log2, 0);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    waited = 0;
    while (!(ing_ctrl_locked && last_snapshot >= frame_base + half) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!ing_ctrl_locked) begin
      fail($sformatf("N %0d K %0d: no lock", n_elem, 1 << k_log2));
    end

    // Stop the lane after the newest snapshot that any lane offers, so that no
    // lane has yet taken a beat past it, and wait until no lane takes.
    @(negedge clk);
    limit_from = 0;
    for (int lane = 0; lane < LANES && lane < n_elem; lane++) begin
      if (int'(lane_queue[lane][0][31:16]) >= limit_from) begin
        limit_from = int'(lane_queue[lane][0][31:16]) + 1;
      end
    end
    limit_taken = '{default: 0};
    source_limit[stalled] = limit_from;
    quiet = 0;
    waited = 0;
    while (quiet < 100 && waited < 20000) begin
      @(negedge clk);
      quiet = |(rx_tvalid & rx_tready) ? 0 : quiet + 1;
      waited++;
    end

    for (int lane = 0; lane < LANES && lane < n_elem; lane++) begin
      if (lane != stalled && limit_taken[lane] != window * lane_beats(n_elem, lane)) begin
        fail($sformatf("N %0d K %0d lane %0d took %0d beats past the stalled lane %0d, limit %0d",
                       n_elem, 1 << k_log2, lane, limit_taken[lane], stalled,
                       window * lane_beats(n_elem, lane)));
      end
    end
    repeat (50) begin
      @(negedge clk);
      for (int lane = 0; lane < LANES && lane < n_elem; lane++) begin
        if (lane != stalled && (!rx_tvalid[lane] || rx_tready[lane])) begin
          fail($sformatf("N %0d K %0d lane %0d not held at its limit", n_elem, 1 << k_log2,
                         lane));
        end
      end
    end
    $display("N %0d K %0d lane %0d stalled: W %0d, beats taken past it %0d %0d %0d %0d", n_elem,
             1 << k_log2, stalled, window, limit_taken[0], limit_taken[1], limit_taken[2],
             limit_taken[3]);

    // release the lane, and the columns must go on from where they stopped
    source_limit = '{default: 1 << 30};
    limit_from = 1 << 30;
    drain_source("the release", 100);
    if (last_snapshot != snapshot_count - 1) begin
      fail($sformatf("last column of snapshot %0d, sent %0d", last_snapshot, snapshot_count));
    end
  endtask

  // Both ends of every row of the W table, each with lane 0 and the last
  // active lane stalled in turn.
  task automatic lane_limits();
    int modes[8][2] = '{'{3, 4}, '{2, 5}, '{4, 7}, '{6, 4}, '{8, 5}, '{11, 4}, '{13, 5}, '{16, 4}};
    for (int mode = 0; mode < 8; mode++) begin
      for (int turn = 0; turn < 2; turn++) begin
        int n_elem;
        n_elem = modes[mode][0];
        lane_limit(n_elem, modes[mode][1], turn == 0 ? 0 : (n_elem < LANES ? n_elem : LANES) - 1);
      end
    end
  endtask

  // CLEAR AFTER A MODE CHANGE
  // Every lane but the leader stops at the last snapshot of mode A while the
  // leader runs on into the first frame of mode B, with the request raised
  // before the leader gets there or after it has stopped. The held lanes then
  // resume, at full pace or with gaps, the grid takes the change, and a clear
  // follows some clocks after the change. Every lane must then lock on the
  // first frame of B whose sync no lane had taken before the clear.
  task automatic mode_clear(input int n_a, input int k_a, input int n_b, input int k_b,
                            input int leader, input bit late_request, input int resume_gap,
                            input int delay);
    int half_a;
    int half_b;
    int b_start;
    int newest;
    int lowest;
    int expected;
    int waited;
    int quiet;
    half_a = 1 << (k_a - 1);
    half_b = 1 << (k_b - 1);
    flush_source(2);
    snapshot_count = 0;
    taken_snapshot = '{default: -1};
    last_snapshot = -1;
    stall_all = 1'b0;
    gap_percent = 0;
    lane_gap = '{default: 0};
    set_mode(1'b0, n_a, k_a, (n_a + 3) / 4 + 1);
    send_frames(3, n_a, k_a, 0);
    b_start = snapshot_count;
    send_frames(6, n_b, k_b, 0);
    source_limit = '{default: b_start};
    source_limit[leader] = 1 << 30;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    // request during the last frame of A, or once the leader has stopped
    waited = 0;
    while (!(ing_ctrl_locked && last_snapshot >= b_start - half_a) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (late_request) begin
      quiet = 0;
      while (quiet < 20 && waited < 20000) begin
        @(posedge clk);
        quiet = rx_tvalid[leader] && rx_tready[leader] ? 0 : quiet + 1;
        waited++;
      end
    end
    set_mode(1'b1, n_b, k_b, (n_b + 3) / 4 + 2);
    ctrl_ing_mode_req <= 1'b1;
    mode_pending   = 1'b1;
    mode_req_cycle = cycle;
    repeat (40) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      lane_gap[lane] = lane == leader ? 0 : resume_gap;
    end
    source_limit = '{default: 1 << 30};

    // clear some clocks after the change
    waited = 0;
    while (mode_pending && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    ctrl_ing_mode_req <= 1'b0;
    if (mode_pending) begin
      fail("mode change not taken");
      mode_pending = 1'b0;
    end
    repeat (delay) @(posedge clk);
    ctrl_dp_hold <= 1'b1;
    repeat (3) @(posedge clk);
    ctrl_dp_clear <= 1'b1;
    @(posedge clk);
    ctrl_dp_clear <= 1'b0;
    ctrl_dp_hold  <= 1'b0;

    // lanes of both modes at most W of B apart
    newest = newest_taken();
    lowest = newest;
    for (int lane = 0; lane < LANES && lane < n_a && lane < n_b; lane++) begin
      if (taken_snapshot[lane] < lowest) begin
        lowest = taken_snapshot[lane];
      end
    end
    if (newest - lowest > skew_window(n_b)) begin
      fail($sformatf("N %0d K %0d to N %0d K %0d: lanes %0d snapshots apart at the clear, W %0d",
                     n_a, 1 << k_a, n_b, 1 << k_b, newest - lowest, skew_window(n_b)));
    end

    expected = b_start + ((newest - b_start) / half_b + 1) * half_b;
    lock_snapshot = -1;
    waited = 0;
    while (lock_snapshot < 0 && waited < 16 * half_b * ((n_b + 3) / 4 + 2)) begin
      @(posedge clk);
      waited++;
    end
    $display("%s%s", $sformatf("N %0d K %0d to N %0d K %0d, lane %0d leads, %s request, ", n_a,
                               1 << k_a, n_b, 1 << k_b, leader, late_request ? "late" : "early"),
             $sformatf("%0d%% gaps, clear %0d after: lanes at %0d to %0d, lock at %0d, frame %0d",
                       resume_gap, delay, lowest, newest, lock_snapshot, expected));
    if (lock_snapshot != expected) begin
      fail($sformatf("N %0d K %0d to N %0d K %0d: locked at snapshot %0d, expected %0d", n_a,
                     1 << k_a, n_b, 1 << k_b, lock_snapshot, expected));
    end
  endtask

  // Pairs that lower W, change S or the active lanes, and one that raises W,
  // each with the first and the last lane of both modes leading.
  task automatic mode_clears();
    int pairs[10][4] = '{
        '{4, 5, 4, 4},
        '{2, 6, 16, 4},
        '{4, 7, 9, 4},
        '{5, 5, 9, 5},
        '{8, 6, 13, 4},
        '{3, 5, 12, 6},
        '{2, 5, 6, 4},
        '{6, 5, 2, 4},
        '{7, 7, 11, 4},
        '{16, 4, 4, 4}
    };
    for (int pair = 0; pair < 10; pair++) begin
      int common;
      common = pairs[pair][0] < pairs[pair][2] ? pairs[pair][0] : pairs[pair][2];
      common = common < LANES ? common : LANES;
      for (int turn = 0; turn < 8; turn++) begin
        mode_clear(pairs[pair][0], pairs[pair][1], pairs[pair][2], pairs[pair][3],
                   turn % 2 == 0 ? 0 : common - 1, turn % 4 >= 2, turn >= 4 ? 75 : 0,
                   turn >= 4 ? int'($urandom % 24) : 0);
      end
    end
  endtask

  // COMMIT AFTER A CLEAR
  // The other lanes stop in the last frame of mode A, either halfway or just
  // before its sync beat, and the leader runs on as far as the lane limits let
  // it. After the clear (a hold and a clear pulse, or rst_n) the change to
  // mode B, with the same N, is requested before the source offers the held
  // lanes again. Every lane must lock on the first frame of B, whose sync
  // beat no lane had taken before the clear.
  task automatic commit_clear(input int n_elem, input int k_a, input int k_b, input int leader,
                              input bit at_sync, input bit hard);
    int half_a;
    int b_start;
    int hold_at;
    int newest;
    int lowest;
    int quiet;
    int waited;
    half_a = 1 << (k_a - 1);
    flush_source(2);
    snapshot_count = 0;
    taken_snapshot = '{default: -1};
    last_snapshot = -1;
    lock_snapshot = -1;
    stall_all = 1'b0;
    gap_percent = 0;
    lane_gap = '{default: 0};
    mode_pending = 1'b0;
    set_mode(1'b0, n_elem, k_a, (n_elem + 3) / 4 + 1);
    send_frames(3, n_elem, k_a, 0);
    b_start = snapshot_count;
    send_frames(4, n_elem, k_b, 0);
    hold_at = at_sync ? b_start - half_a : b_start - half_a / 2 - 1;
    source_limit = '{default: hold_at};
    source_limit[leader] = 1 << 30;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    // the held lanes at their stop, the leader at its limit
    waited = 0;
    quiet = 0;
    while (quiet < 40 && waited < 20000) begin
      @(posedge clk);
      waited++;
      quiet = ing_ctrl_locked && last_snapshot == hold_at - 1
          && !(rx_tvalid[leader] && rx_tready[leader]) ? quiet + 1 : 0;
    end
    if (quiet < 40) begin
      fail($sformatf("N %0d K %0d: lanes not settled before the clear", n_elem, 1 << k_a));
    end
    newest = newest_taken();
    lowest = hold_at - 1;

    clear_ingress(hard);
    repeat (4) @(posedge clk);
    lock_snapshot = -1;
    set_mode(!gen_exp, n_elem, k_b, (n_elem + 3) / 4 + 2);
    ctrl_ing_mode_req <= 1'b1;
    mode_pending   = 1'b1;
    mode_req_cycle = cycle;
    repeat (8) @(posedge clk);
    ctrl_dp_hold <= 1'b0;
    source_limit = '{default: 1 << 30};

    waited = 0;
    while (lock_snapshot < 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
      if (ing_ctrl_mode_ack) begin
        ctrl_ing_mode_req <= 1'b0;
      end
    end
    ctrl_ing_mode_req <= 1'b0;
    drain_source("the lock", 100);
    $display("N %0d K %0d to K %0d, lane %0d leads %s, %s: lanes at %0d to %0d, lock at %0d, frame %0d",
             n_elem, 1 << k_a, 1 << k_b, leader, at_sync ? "into the last frame" : "inside it",
             hard ? "rst_n" : "clear", lowest, newest, lock_snapshot, b_start);
    if (newest - lowest > skew_window(n_elem)) begin
      fail($sformatf("N %0d K %0d: lanes %0d snapshots apart at the clear, W %0d", n_elem,
                     1 << k_a, newest - lowest, skew_window(n_elem)));
    end
    if (lock_snapshot != b_start) begin
      fail($sformatf("N %0d K %0d to K %0d: locked at snapshot %0d, expected %0d", n_elem,
                     1 << k_a, 1 << k_b, lock_snapshot, b_start));
    end
    if (mode_pending) begin
      fail("change not taken at the lock");
      mode_pending = 1'b0;
    end
  endtask

  // Pairs that lower and raise K at S = 1, 2 and 4, each with the first and
  // the last lane leading, both stops and both kinds of clear.
  task automatic commit_clears();
    int pairs[6][3] = '{'{4, 5, 4}, '{2, 7, 4}, '{4, 4, 6}, '{3, 4, 7}, '{6, 6, 4}, '{16, 4, 5}};
    for (int pair = 0; pair < 6; pair++) begin
      int last;
      last = (pairs[pair][0] < LANES ? pairs[pair][0] : LANES) - 1;
      for (int turn = 0; turn < 8; turn++) begin
        commit_clear(pairs[pair][0], pairs[pair][1], pairs[pair][2], turn % 2 == 0 ? 0 : last,
                     turn % 4 >= 2, turn >= 4);
      end
    end
  endtask

  // SEQUENCE
  initial begin
    int errors_before;
    int throttled_before;
    int base;
    string search_kind;
    source_valid        = '0;
    rx_tdata            = '0;
    rx_tuser            = '0;
    ctrl_mode           = '0;
    ctrl_dp_hold        = 1'b0;
    ctrl_dp_clear       = 1'b0;
    ctrl_ing_mode_req   = 1'b0;
    ctrl_ing_commit_req = 1'b0;

    if ($value$plusargs("aligned=%s", search_kind) || $test$plusargs("limit")) begin
      int seed;
      int n_elem;
      int k_log2;
      int period;
      int gap_lanes;
      if ($value$plusargs("seed=%d", seed)) begin
        void'($urandom(seed));
      end
      if ($test$plusargs("limit")) begin
        lane_limits();
      end else begin
        n_elem = 6;
        k_log2 = 4;
        period = 6;
        gap_lanes = 0;
        void'($value$plusargs("n=%d", n_elem));
        void'($value$plusargs("klog=%d", k_log2));
        void'($value$plusargs("p=%d", period));
        void'($value$plusargs("gap_lanes=%d", gap_lanes));
        for (int lane = 0; lane < LANES; lane++) begin
          lane_gap[lane] = gap_lanes[lane] ? 20 : 0;
        end
        clear_aligned(n_elem, k_log2, period, search_kind, 4);
      end
      finish_run();
    end

    if ($test$plusargs("commit_clear")) begin
      commit_clears();
      finish_run();
    end

    if ($test$plusargs("mode_clear")) begin
      int seed;
      if ($value$plusargs("seed=%d", seed)) begin
        void'($urandom(seed));
      end
      mode_clears();
      finish_run();
    end

    if ($value$plusargs("search=%s", search_kind)) begin
      if (search_kind == "lead") begin
        search_leads();
      end else begin
        search_after_clear(search_kind);
      end
      finish_run();
    end

    // reset with a source that offers beats from the start
    set_mode(1'b0, 5, 4, 3);
    gap_percent = 0;
    send_frames(2, 5, 4, 0);
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    gap_percent = 30;
    send_frames(4, 5, 4, 0);
    run_until_empty();
    if (locks != 1) begin
      fail($sformatf("%0d locks after reset", locks));
    end
    $display("reset and lock: %0d columns, %0d errors", columns, errors);

    // mode change with commit, wider array and longer frames
    change_mode(1, 1, 16, 5, 4);
    gap_percent = 10;
    send_frames(4, 16, 5, 0);
    run_until_empty();
    if (!mode_seen || !commit_seen) begin
      fail("mode change or commit not seen");
    end

    // commit alone
    commit_seen = 1'b0;
    change_mode(0, 1, 16, 5, 4);
    send_frames(2, 16, 5, 0);
    run_until_empty();
    if (!commit_seen) begin
      fail("commit not seen");
    end

    // throttling at a long period, source never idle
    change_mode(1, 0, 2, 4, 37);
    gap_percent = 0;
    throttled_before = throttled;
    min_spacing = 1 << 30;
    send_frames(3, 2, 4, 0);
    run_until_empty();
    if (min_spacing != 37 || throttled - throttled_before < 100) begin
      fail($sformatf(
           "throttle: spacing %0d, %0d stalled clocks", min_spacing, throttled - throttled_before));
    end
    $display("throttled: column 0 spacing %0d clocks, %0d stalled lane clocks", min_spacing,
             throttled - throttled_before);

    // full rate and lane skew
    change_mode(1, 0, 8, 4, 2);
    gap_percent = 40;
    send_frames(6, 8, 4, 0);
    run_until_empty();

    // sync errors: late sync, lane disagreement, long frame
    errors_before = sync_err_expected;
    send_frames(2, 8, 4, 1);
    send_frames(2, 8, 4, 2);
    send_frames(3, 8, 4, 3);
    send_frames(2, 8, 4, 4);
    run_until_empty();
    if (sync_err_expected - errors_before < 5) begin
      fail($sformatf("only %0d sync errors exercised", sync_err_expected - errors_before));
    end
    $display("sync errors: %0d expected, %0d seen", sync_err_expected, sync_err_seen);

    // soft clear while the source holds slot 2 of a snapshot
    change_mode(1, 0, 16, 4, 4);
    gap_percent = 10;
    base = snapshot_count;
    send_frames(5, 16, 4, 0);
    wait_head(0, 8, base + 13);
    ctrl_dp_hold <= 1'b1;
    repeat (3) @(posedge clk);
    ctrl_dp_clear <= 1'b1;
    @(posedge clk);
    ctrl_dp_clear <= 1'b0;
    repeat (2) @(posedge clk);
    ctrl_dp_hold <= 1'b0;
    run_until_empty();
    if (locks != 2) begin
      fail($sformatf("%0d locks after the clear, expected 2", locks));
    end

    // reset in mid-traffic while the source holds slot 1
    set_mode(1'b0, 16, 4, 4);
    base = snapshot_count;
    send_frames(5, 16, 4, 0);
    wait_head(1, 5, base + 11);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run_until_empty();
    if (locks != 3) begin
      fail($sformatf("%0d locks after the reset, expected 3", locks));
    end

    // requests at random clocks against a running source
    gap_percent = 0;
    send_frames(60, 16, 4, 0);
    for (int change = 0; change < 12; change++) begin
      change_live(4 + change % 3, change % 4 - 1);
    end
    run_until_empty();

    // narrow array after a wide one, then back
    change_mode(1, 1, 3, 5, 1);
    gap_percent = 20;
    send_frames(3, 3, 5, 0);
    run_until_empty();
    change_mode(1, 0, 13, 4, 4);
    send_frames(3, 13, 4, 0);
    run_until_empty();

    if (sync_err_seen != sync_err_expected) begin
      fail($sformatf("sync errors seen %0d expected %0d", sync_err_seen, sync_err_expected));
    end
    $display("%0d columns, %0d locks, %0d sync errors", columns, locks, sync_err_seen);
    finish_run();
  end

endmodule
