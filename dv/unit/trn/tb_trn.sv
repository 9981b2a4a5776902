`timescale 1ns / 1ps

module tb_trn;
  import ib_pkg::*;

  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned OFFER_LAT = 7;  // last beat to rows on offer
  localparam int unsigned SKIP_LAT = 2;  // first beat to skip pulse
  localparam int unsigned ROWS_IN_FLIGHT = 3;  // rows the array model reads at once per chain
  localparam int unsigned DRAIN_MAX = 40_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  logic                                   ctrl_dp_clear = 1'b0;
  logic          [ UPD_W-1:0]             ctrl_trn_period = '0;
  logic                                   trn_ctrl_boundary;
  ib_mode_t      [       1:0]             ctrl_mode;
  logic                                   ctrl_trn_enable = 1'b0;
  logic                                   cal_ctn_valid = 1'b0;
  logic                                   cal_ctn_first = 1'b0;
  ib_blk_t                                cal_ctn_blk = '0;
  ib_pair_t      [ LANES-1:0]             cal_ctn_data = '0;
  ib_trn_offer_t [CHAINS-1:0]             trn_sgr_offer;
  logic          [CHAINS-1:0]             sgr_trn_take = '0;
  logic          [CHAINS-1:0][CBIN_W-1:0] sgr_trn_take_bin = '0;
  logic          [CHAINS-1:0]             sgr_trn_rd_en = '0;
  logic          [CHAINS-1:0][CBIN_W-1:0] sgr_trn_rd_bin = '0;
  logic          [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem = '0;
  ib_trn_elem_t  [CHAINS-1:0]             trn_sgr_rd_data;
  logic                                   trn_sgr_gen_valid;
  logic                                   trn_sgr_gen;
  logic                                   trn_ctrl_skip;
  logic                                   trn_ctrl_busy;
  logic                                   slv_trn_hold = 1'b0;
  logic                                   slv_trn_mark = 1'b0;
  logic                                   ctrl_trn_take = 1'b0;
  logic                                   take_hold_q = 1'b0;
  logic                                   trn_slv_early;

  ib_trn u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_trn_enable(ctrl_trn_enable),
      .ctrl_trn_period(ctrl_trn_period),
      .slv_trn_hold(slv_trn_hold),
      .slv_trn_mark(slv_trn_mark),
      .cal_ctn_valid(cal_ctn_valid),
      .cal_ctn_first(cal_ctn_first),
      .cal_ctn_blk(cal_ctn_blk),
      .cal_ctn_data(cal_ctn_data),
      .trn_sgr_offer(trn_sgr_offer),
      .sgr_trn_take(sgr_trn_take),
      .sgr_trn_take_bin(sgr_trn_take_bin),
      .sgr_trn_rd_en(sgr_trn_rd_en),
      .sgr_trn_rd_bin(sgr_trn_rd_bin),
      .sgr_trn_rd_elem(sgr_trn_rd_elem),
      .trn_sgr_rd_data(trn_sgr_rd_data),
      .trn_sgr_gen_valid(trn_sgr_gen_valid),
      .trn_sgr_gen(trn_sgr_gen),
      .trn_ctrl_skip(trn_ctrl_skip),
      .trn_ctrl_busy(trn_ctrl_busy),
      .trn_ctrl_boundary(trn_ctrl_boundary),
      .ctrl_trn_take(ctrl_trn_take),
      .trn_slv_early(trn_slv_early)
  );

  // RESULTS
  string build;
  int    errors = 0;
  int    now = 0;
  int    frames_selected = 0;
  int    frames_copied = 0;
  int    frames_skipped = 0;
  int    frames_dropped = 0;
  int    frames_finished = 0;
  int    rows_taken = 0;
  int    reads_checked = 0;
  int    skips_seen = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 12) begin
      $display("MISMATCH clock %0d: %s", now, text);
    end
  endtask

  // UPDATE BOUNDARIES
  // Frames of a training mode are counted from the mode's start or the last
  // boundary, and a boundary is due the clock after the first beat of the
  // frame at which the count reaches the period.
  int boundaries_seen = 0;
  int boundaries_due = 0;
  bit boundary_next = 0;
  bit counting = 0;
  bit count_gen = 0;
  int since = 0;

  always @(posedge clk) begin
    if (!rst_n || ctrl_dp_clear) begin
      counting = 0;
      boundary_next = 0;
    end else begin
      if (trn_ctrl_boundary != boundary_next) begin
        fail($sformatf("boundary pulse %0d, expected %0d", trn_ctrl_boundary, boundary_next));
      end
      if (trn_ctrl_boundary) boundaries_seen++;
      boundary_next = 0;
      if (cal_ctn_valid && cal_ctn_first && cal_ctn_blk.tag.sof) begin
        if (!counting || cal_ctn_blk.tag.gen != count_gen) since = 0;
        counting  = 1;
        count_gen = cal_ctn_blk.tag.gen;
        if (ctrl_mode[count_gen].train_en && ctrl_trn_period != 0 && since == int'(ctrl_trn_period)) begin
          boundary_next = 1;
          boundaries_due++;
          since = 1;
        end else if (!ctrl_mode[count_gen].train_en) begin
          since = 1;
        end else begin
          since++;
        end
      end
    end
  end

  // EXPECTED ROWS
  logic [NRG_W-1:0] row_energy[int];
  ib_dp_t row_sample[int];

  function automatic int row_key(input int frame, input int bin);
    return frame * K_MAX + bin;
  endfunction

  task automatic load_rows();
    int fd;
    string line;
    int frame, bin, n_elem, offset, used;
    logic [63:0] energy;
    int re, im;
    fd = $fopen({build, "/rows.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no rows.txt");
      $finish;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2) begin
        continue;
      end
      void'($sscanf(line, "R %d %d %d %h", frame, bin, n_elem, energy));
      row_energy[row_key(frame, bin)] = NRG_W'(energy);
      offset = 0;
      for (int field = 0; field < 5; field++) begin
        while (line[offset] != " ") offset++;
        offset++;
      end
      for (int elem = 0; elem < n_elem; elem++) begin
        void'($sscanf(line.substr(offset, line.len() - 1), "%h %h", re, im));
        row_sample[row_key(frame, bin)*ELEM_MAX+elem] = '{re: DP_W'(re), im: DP_W'(im)};
        for (int skip = 0; skip < 2; skip++) begin
          while (offset < line.len() && line[offset] != " ") offset++;
          offset++;
        end
      end
    end
    $fclose(fd);
  endtask

  // BUFFER MODEL
  // Buffers in the order they were given frames. A buffer is released two
  // clocks after the take, read or drop that leaves it with no row to offer
  // and no element read due, and the next one is offered from then.
  typedef struct {
    int frame;
    int started;  // clock of the first beat
    bit gen;
    int n_elem;
    int k_log2;
    int full_at;  // first clock of the offer, 0 while copying
    int free_at;  // first clock it is free, 0 while held
    bit dropped;
    bit late;  // filled at or after the last boundary
    bit taken[K_MAX];
    int reads_due;
  } buffer_t;

  buffer_t buffers[$];
  bit sel_gen = 1'b0;
  int skip_due[$];

  function automatic bit releasable(input buffer_t buffer);
    if (buffer.full_at == 0 || now < buffer.full_at) begin
      return buffer.dropped;
    end
    if (buffer.reads_due != 0) begin
      return 1'b0;
    end
    if (buffer.dropped) begin
      return 1'b1;
    end
    for (int bin = 0; bin < (1 << buffer.k_log2); bin++) begin
      if (!buffer.taken[bin]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic update_release();
    foreach (buffers[i]) begin
      if (buffers[i].free_at == 0 && releasable(buffers[i])) begin
        buffers[i].free_at = now + 2;
      end
    end
  endtask

  function automatic int head();
    foreach (buffers[i]) begin
      if (buffers[i].free_at == 0 || now < buffers[i].free_at) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic retire_free();
    while (buffers.size() > 0 && buffers[0].free_at != 0 && now >= buffers[0].free_at) begin
      if (buffers[0].dropped) begin
        frames_dropped++;
      end else begin
        frames_finished++;
      end
      void'(buffers.pop_front());
    end
  endtask

  function automatic logic [CBIN_MAX-1:0] expected_avail(input int chain);
    int index;
    logic [CBIN_MAX-1:0] avail;
    avail = '0;
    index = head();
    if (index < 0 || buffers[index].full_at == 0 || now < buffers[index].full_at
        || buffers[index].dropped || (slv_trn_hold && buffers[index].late)) begin
      return avail;
    end
    for (int local_bin = 0; local_bin < (1 << (buffers[index].k_log2 - 1)); local_bin++) begin
      avail[local_bin] = !buffers[index].taken[2*local_bin+chain];
    end
    return avail;
  endfunction

  // A selected frame of another generation drops the old rows first. Then it
  // needs a buffer that is free after this clock's takes and reads. A buffer
  // freeing in the next clock keeps its release time, because the older full
  // buffer goes on offer then whether or not a frame starts, unless a take
  // chosen in this clock arrives there first.
  task automatic frame_start(input int frame, input bit gen, input int n_elem, input int k_log2);
    int held = 0;
    frames_selected++;
    if (gen != sel_gen) begin
      foreach (buffers[i]) begin
        if (buffers[i].gen != gen) begin
          buffers[i].dropped = 1'b1;
        end
      end
    end
    sel_gen = gen;
    update_release();
    foreach (buffers[i]) begin
      if (buffers[i].free_at == 0 || buffers[i].free_at > now + 2
          || claimed(buffers[i].frame)) begin
        held++;
      end
    end
    if (held >= 2) begin
      frames_skipped++;
      skip_due.push_back(now + SKIP_LAT);
    end else begin
      buffer_t fresh;
      fresh.frame = frame;
      fresh.started = now;
      fresh.gen = gen;
      fresh.n_elem = n_elem;
      fresh.k_log2 = k_log2;
      fresh.full_at = 0;
      fresh.free_at = 0;
      fresh.dropped = 1'b0;
      fresh.late = 1'b1;
      fresh.reads_due = 0;
      foreach (fresh.taken[bin]) fresh.taken[bin] = 1'b0;
      buffers.push_back(fresh);
      frames_copied++;
    end
  endtask

  task automatic frame_end(input int frame);
    foreach (buffers[i]) begin
      if (buffers[i].frame == frame && buffers[i].full_at == 0) begin
        buffers[i].full_at = now + OFFER_LAT;
      end
    end
  endtask

  // ARRAY MODEL
  // Each chain takes offered rows and reads their elements in random order,
  // at a pace set by the stimulus. A take is chosen from the offer of one
  // clock and driven in the next, as the array registers it.
  typedef struct {
    int frame;
    int bin;
    int n_elem;
    int taken_at;
    int left[$];
  } row_t;

  typedef struct {
    int due;
    int chain;
    int frame;
    int bin;
    int elem;
  } read_t;

  typedef struct {
    bit valid;
    int frame;
    int pick;
  } choice_t;

  row_t rows[CHAINS][$];
  read_t reads[$];
  choice_t chosen[CHAINS];
  real take_rate = 0.5;
  real read_rate = 1.0;
  bit take_at_change = 1'b0;
  int takes_at_change = 0;  // rows taken from a buffer already dropped

  function automatic bit chance(input real rate);
    return real'($urandom_range(0, 999_999)) < rate * 1_000_000.0;
  endfunction

  function automatic bit claimed(input int frame);
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (chosen[chain].valid && chosen[chain].frame == frame) return 1'b1;
    end
    return 1'b0;
  endfunction

  // With +take_at_change, every chain with a row on offer chooses one in the
  // clock a frame of another generation starts.
  function automatic bit change_starts(input string line);
    int frame, first, sof, gen, index;
    if (line.substr(0, 0) != "B") return 1'b0;
    void'($sscanf(line, "B %d %d %d %d", frame, first, sof, gen));
    index = head();
    return first != 0 && sof != 0 && index >= 0 && buffers[index].gen != 1'(gen);
  endfunction

  task automatic take_chosen(input int chain);
    int index;
    row_t row;
    index = -1;
    foreach (buffers[i]) begin
      if (buffers[i].frame == chosen[chain].frame) index = i;
    end
    chosen[chain].valid = 1'b0;
    if (index < 0 || index != head()) begin
      fail($sformatf("chain %0d: frame %0d left the offer before its take", chain,
                     chosen[chain].frame));
      return;
    end
    sgr_trn_take[chain] = 1'b1;
    sgr_trn_take_bin[chain] = CBIN_W'(chosen[chain].pick);
    row.frame = buffers[index].frame;
    row.bin = 2 * chosen[chain].pick + chain;
    row.n_elem = buffers[index].n_elem;
    row.taken_at = now;
    row.left.delete();
    for (int elem = 0; elem < row.n_elem; elem++) begin
      row.left.push_back(elem);
    end
    row.left.shuffle();
    rows[chain].push_back(row);
    buffers[index].taken[row.bin] = 1'b1;
    buffers[index].reads_due += row.n_elem;
    // A release due in the next clock waits for this row's reads.
    buffers[index].free_at = 0;
    rows_taken++;
    if (buffers[index].dropped) takes_at_change++;
  endtask

  task automatic array_step(input logic [CHAINS-1:0][CBIN_MAX-1:0] avail, input bit change);
    int index;
    index = head();
    sgr_trn_take = '0;
    sgr_trn_rd_en = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      logic [CBIN_MAX-1:0] open;
      sgr_trn_take_bin[chain] = CBIN_W'($urandom);
      sgr_trn_rd_bin[chain]   = CBIN_W'($urandom);
      sgr_trn_rd_elem[chain]  = ELEM_W'($urandom);
      if (chosen[chain].valid) begin
        take_chosen(chain);
      end

      // rows still on offer that no take has claimed
      open = '0;
      if (index >= 0) begin
        for (int pick = 0; pick < CBIN_MAX; pick++) begin
          open[pick] = avail[chain][pick] && !buffers[index].taken[2*pick+chain];
        end
      end
      if (open != '0 && rows[chain].size() < ROWS_IN_FLIGHT
          && (chance(take_rate) || (take_at_change && change))) begin
        int pick;
        do begin
          pick = $urandom_range(0, CBIN_MAX - 1);
        end while (!open[pick]);
        chosen[chain] = '{valid: 1'b1, frame: buffers[index].frame, pick: pick};
      end

      if (chance(read_rate)) begin
        int ready[$];
        foreach (rows[chain][r]) begin
          if (rows[chain][r].taken_at < now && rows[chain][r].left.size() > 0) begin
            ready.push_back(r);
          end
        end
        if (ready.size() > 0) begin
          int r;
          int elem;
          r = ready[$urandom_range(0, ready.size()-1)];
          elem = rows[chain][r].left.pop_front();
          sgr_trn_rd_en[chain] = 1'b1;
          sgr_trn_rd_bin[chain] = CBIN_W'(rows[chain][r].bin >> 1);
          sgr_trn_rd_elem[chain] = ELEM_W'(elem);
          reads.push_back('{due: now + TRN_RD_LAT, chain: chain, frame: rows[chain][r].frame,
                          bin: rows[chain][r].bin, elem: elem});
          foreach (buffers[i]) begin
            if (buffers[i].frame == rows[chain][r].frame) begin
              buffers[i].reads_due--;
            end
          end
          if (rows[chain][r].left.size() == 0) begin
            rows[chain].delete(r);
          end
        end
      end
    end
  endtask

  task automatic check_reads();
    while (reads.size() > 0 && reads[0].due == now) begin
      read_t item;
      ib_trn_elem_t wanted;
      int key;
      item = reads.pop_front();
      key  = row_key(item.frame, item.bin);
      if (!row_energy.exists(key)) begin
        fail($sformatf("read of frame %0d bin %0d, which has no expected row", item.frame, item.bin
             ));
        continue;
      end
      wanted.energy = row_energy[key];
      wanted.x = row_sample[key*ELEM_MAX+item.elem];
      if (trn_sgr_rd_data[item.chain] != wanted) begin
        fail($sformatf(
             "chain %0d frame %0d bin %0d element %0d: %h, expected %h",
             item.chain,
             item.frame,
             item.bin,
             item.elem,
             trn_sgr_rd_data[item.chain],
             wanted
             ));
      end
      reads_checked++;
    end
  endtask

  task automatic check_offer(output logic [CHAINS-1:0][CBIN_MAX-1:0] avail);
    int index;
    index = head();
    for (int chain = 0; chain < CHAINS; chain++) begin
      avail[chain] = expected_avail(chain);
      if (trn_sgr_offer[chain].avail != avail[chain]) begin
        fail($sformatf(
             "chain %0d offer %h, expected %h", chain, trn_sgr_offer[chain].avail, avail[chain]));
      end
      if (avail[chain] != '0 && trn_sgr_offer[chain].gen != buffers[index].gen) begin
        fail($sformatf(
             "chain %0d offer of generation %0d, expected %0d",
             chain,
             trn_sgr_offer[chain].gen,
             buffers[index].gen
             ));
      end
    end
  endtask

  // TRAINING GENERATION
  // The generation named to the array is that of the oldest buffer still
  // held, follows the last frame once no buffer is held, and moves at most
  // once for every generation change at the input. A buffer of the old mode
  // still being filled or with element reads due therefore keeps the old
  // generation until it is released.
  int  gen_changes_in = 0;
  int  gen_changes_out = 0;
  bit  gen_seen_in = 1'b0;
  bit  gen_last_in = 1'b0;
  bit  gen_seen_out = 1'b0;
  bit  gen_last_out = 1'b0;
  bit  frame_seen = 1'b0;  // a frame started since reset or the last clear
  int  empty_run = 0;

  task automatic check_gen(input logic [CHAINS-1:0][CBIN_MAX-1:0] avail);
    int index;
    index = head();
    if (trn_sgr_gen_valid) begin
      if (gen_seen_out && trn_sgr_gen != gen_last_out) gen_changes_out++;
      gen_seen_out = 1'b1;
      gen_last_out = trn_sgr_gen;
    end
    if (gen_changes_out > gen_changes_in) begin
      fail($sformatf("array generation moved %0d times for %0d changes at the input",
                     gen_changes_out, gen_changes_in));
      gen_changes_out = gen_changes_in;
    end
    if ((avail[0] != '0 || avail[1] != '0)
        && (!trn_sgr_gen_valid || trn_sgr_gen != buffers[index].gen)) begin
      fail($sformatf("rows of generation %0d on offer while the array is sent to %0d (valid %0d)",
                     buffers[index].gen, trn_sgr_gen, trn_sgr_gen_valid));
    end
    if (index >= 0 && (!trn_sgr_gen_valid || trn_sgr_gen != buffers[index].gen)) begin
      fail($sformatf("frame %0d of generation %0d held while the array is sent to %0d (valid %0d)",
                     buffers[index].frame, buffers[index].gen, trn_sgr_gen, trn_sgr_gen_valid));
    end
    empty_run = (buffers.size() == 0) ? empty_run + 1 : 0;
    if (empty_run >= 3 && frame_seen && (!trn_sgr_gen_valid || trn_sgr_gen != gen_last_in)) begin
      fail($sformatf("no buffer held: array generation %0d (valid %0d), last frame %0d",
                     trn_sgr_gen, trn_sgr_gen_valid, gen_last_in));
    end
    if (empty_run >= 3 && !frame_seen && trn_sgr_gen_valid) begin
      fail("array generation valid with no frame since the clear");
    end
  endtask

  // Busy follows the buffers within a clock or two of the model.
  int busy_run = 0;
  bit busy_last = 1'b0;

  task automatic check_busy();
    bit busy;
    busy = buffers.size() > 0;
    busy_run = (busy == busy_last) ? busy_run + 1 : 0;
    busy_last = busy;
    if (busy_run >= 3 && trn_ctrl_busy != busy) begin
      fail($sformatf("busy %0d, expected %0d", trn_ctrl_busy, busy));
    end
  endtask

  task automatic check_skip();
    bit wanted;
    wanted = skip_due.size() > 0 && skip_due[0] == now;
    if (wanted) begin
      void'(skip_due.pop_front());
    end
    if (trn_ctrl_skip != wanted) begin
      fail($sformatf("skip %0d, expected %0d", trn_ctrl_skip, wanted));
    end
    skips_seen += int'(trn_ctrl_skip);
  endtask

  // SOLVER HOLD
  // With +hold, a refresh starts one to four clocks after every boundary that
  // finds the hold low. The model solver takes the array once early is low and
  // no row is in flight, and gives it back after a random time.
  localparam int unsigned HOLD_WAIT_MAX = 20_000;  // hold rise to array taken

  bit hold_on = 1'b0;
  bit mark_on = 1'b0;
  bit take_in_hold = 1'b0;  // control takes every boundary, also inside a hold
  int takes_on_waiting = 0;  // takes that found a full late buffer waiting on the hold
  bit mark_hold = 1'b0;  // the hold was raised with a mark
  int ask_at = 200;  // clock of the next scan group's mark
  int hold_rise_at = 0;  // clock the pending hold rises, 0 when none
  int hold_since = 0;
  int release_at = 0;
  bit array_held = 1'b0;
  int last_first_frame = -1;
  int refreshes = 0;
  int held_full_clocks = 0;  // clocks a full late buffer waited on the hold
  int released_waiting = 0;  // hold falls with a full late buffer at the head
  int early_run = 0;
  bit early_last = 1'b0;

  function automatic bit model_early();
    foreach (buffers[i]) begin
      if (!buffers[i].late) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit rows_in_flight();
    return rows[0].size() != 0 || rows[1].size() != 0 || reads.size() != 0
        || chosen[0].valid || chosen[1].valid;
  endfunction

  function automatic bit head_late_full();
    int index;
    index = head();
    return index >= 0 && buffers[index].late && !buffers[index].dropped
        && buffers[index].full_at != 0 && now >= buffers[index].full_at;
  endfunction

  // Early follows the buffers within a clock or two of the model, like busy.
  task automatic check_early();
    bit early;
    early = model_early();
    early_run = (early == early_last) ? early_run + 1 : 0;
    early_last = early;
    if (early_run >= 3 && trn_slv_early != early) begin
      fail($sformatf("early %0d, expected %0d", trn_slv_early, early));
    end
  endtask

  // CONTROL'S TAKE
  // Control takes a boundary outside a hold, or the first one in a hold
  // raised with a mark, which is the rule these tests were written for. The
  // take comes from a register in the clock after the pulse, as from control.
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_dp_clear) begin
      take_hold_q <= 1'b0;
      ctrl_trn_take <= 1'b0;
    end else begin
      ctrl_trn_take <= trn_ctrl_boundary && (!slv_trn_hold || take_hold_q || take_in_hold);
      if (slv_trn_mark) begin
        take_hold_q <= 1'b1;
      end else if (!slv_trn_hold || trn_ctrl_boundary) begin
        take_hold_q <= 1'b0;
      end
    end
  end

  // The take register samples the pulse with the hold driven in the same
  // clock, so this runs after the solver step. The decimator marks in the
  // clock after the pulse, and the boundary frame's own buffer stays late.
  bit take_due = 1'b0;
  int take_keep_frame = -1;

  task automatic solver_boundary();
    if (take_due) begin
      if (slv_trn_hold && head_late_full()) takes_on_waiting++;
      foreach (buffers[i]) begin
        if (buffers[i].frame != take_keep_frame) buffers[i].late = 1'b0;
      end
      take_due = 1'b0;
    end
    if (!trn_ctrl_boundary || (slv_trn_hold && !mark_hold && !take_in_hold)) return;
    take_due = 1'b1;
    take_keep_frame = last_first_frame;
    if (!slv_trn_mark) mark_hold = 1'b0;
    if (hold_on && hold_rise_at == 0) begin
      hold_rise_at = now + $urandom_range(1, 4);
    end
  endtask

  task automatic solver_step();
    if (slv_trn_hold && head_late_full()) held_full_clocks++;
    if (hold_rise_at != 0 && now >= hold_rise_at) begin
      slv_trn_hold = 1'b1;
      hold_rise_at = 0;
      hold_since   = now;
    end else if (slv_trn_hold && !array_held) begin
      if (!trn_slv_early && !rows_in_flight()) begin
        foreach (buffers[i]) begin
          if (!buffers[i].late) begin
            fail($sformatf(
                 "array taken while frame %0d from before the boundary holds rows", buffers[i].frame
                 ));
          end
        end
        array_held = 1'b1;
        release_at = now + $urandom_range(50, 400);
        refreshes++;
      end else if (now - hold_since > HOLD_WAIT_MAX) begin
        fail("array never taken after the hold rose");
        slv_trn_hold = 1'b0;
      end
    end else if (array_held && now >= release_at) begin
      if (head_late_full()) released_waiting++;
      slv_trn_hold = 1'b0;
      array_held   = 1'b0;
    end
  endtask

  // With +mark, scan groups ask for the array at random times instead. Each
  // ask raises the hold with a one-clock mark, which records the buffers as a
  // boundary does. A buffer allocated in the clock the mark is sampled stays
  // late, which is any frame whose first beat came one clock before it.
  task automatic scan_step();
    slv_trn_mark = 1'b0;
    if (slv_trn_hold && head_late_full()) held_full_clocks++;
    if (!slv_trn_hold) begin
      if (now >= ask_at) begin
        slv_trn_mark = 1'b1;
        slv_trn_hold = 1'b1;
        mark_hold = 1'b1;
        hold_since = now;
        foreach (buffers[i]) begin
          if (buffers[i].started <= now - 2) buffers[i].late = 1'b0;
        end
      end
    end else if (!array_held) begin
      if (!trn_slv_early && !rows_in_flight()) begin
        foreach (buffers[i]) begin
          if (!buffers[i].late) begin
            fail($sformatf(
                 "array taken while frame %0d from before the mark holds rows", buffers[i].frame));
          end
        end
        array_held = 1'b1;
        release_at = now + $urandom_range(50, 400);
        refreshes++;
      end else if (now - hold_since > HOLD_WAIT_MAX) begin
        fail("array never taken after the mark");
        slv_trn_hold = 1'b0;
      end
    end else if (now >= release_at) begin
      if (head_late_full()) released_waiting++;
      slv_trn_hold = 1'b0;
      array_held = 1'b0;
      mark_hold = 1'b0;
      ask_at = now + $urandom_range(1, 600);
    end
  endtask

  // STIMULUS
  int stim_fd;
  int frame_beats[int];
  int beats_of_frame = 0;

  // Applies setting lines and returns with the next clock's line, or "" at the end.
  task automatic next_clock_line(output string line);
    int gen, n_elem, k_log2, r_decim, train, value;
    real take, read;
    line = "";
    while ($fgets(
        line, stim_fd
    ) != 0) begin
      if (line.substr(0, 0) == "M") begin
        void'($sscanf(line, "M %d %d %d %d %d", gen, n_elem, k_log2, r_decim, train));
        ctrl_mode[gen].n_elem   = NCNT_W'(n_elem);
        ctrl_mode[gen].k_log2   = KLOG_W'(k_log2);
        ctrl_mode[gen].r_decim  = PERIOD_W'(r_decim);
        ctrl_mode[gen].train_en = 1'(train);
      end else if (line.substr(0, 0) == "E") begin
        void'($sscanf(line, "E %d", value));
        ctrl_trn_enable = 1'(value);
      end else if (line.substr(0, 0) == "A") begin
        void'($sscanf(line, "A %f %f", take, read));
        take_rate = take;
        read_rate = read;
      end else begin
        return;
      end
    end
    line = "";
  endtask

  task automatic drive_line(input string line);
    int frame, first, sof, gen, slot, lane_en, sel;
    int words[16];
    cal_ctn_valid = 1'b0;
    ctrl_dp_clear = 1'b0;
    cal_ctn_data  = {LANES{{$urandom, $urandom, $urandom}}};
    if (line.substr(0, 0) == "X") begin
      ctrl_dp_clear = 1'b1;
      buffers.delete();
      skip_due.delete();
      reads.delete();
      for (int chain = 0; chain < CHAINS; chain++) begin
        rows[chain].delete();
        chosen[chain].valid = 1'b0;
      end
      sgr_trn_take = '0;
      sgr_trn_rd_en = '0;
      sel_gen = 1'b0;
      slv_trn_hold = 1'b0;
      slv_trn_mark = 1'b0;
      mark_hold = 1'b0;
      array_held = 1'b0;
      hold_rise_at = 0;
      take_due = 1'b0;
      frame_seen = 1'b0;
    end else if (line.substr(0, 0) == "B") begin
      void'($sscanf(
          line,
          "B %d %d %d %d %d %h %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          frame,
          first,
          sof,
          gen,
          slot,
          lane_en,
          sel,
          words[0],
          words[1],
          words[2],
          words[3],
          words[4],
          words[5],
          words[6],
          words[7],
          words[8],
          words[9],
          words[10],
          words[11],
          words[12],
          words[13],
          words[14],
          words[15]
      ));
      cal_ctn_valid = 1'b1;
      cal_ctn_first = 1'(first);
      cal_ctn_blk.tag.sof = 1'(sof);
      cal_ctn_blk.tag.gen = 1'(gen);
      cal_ctn_blk.tag.commit = 1'($urandom);
      cal_ctn_blk.tag.rot = 1'($urandom);
      cal_ctn_blk.slot = SLOT_W'(slot);
      cal_ctn_blk.lane_en = LANES'(lane_en);
      for (int lane = 0; lane < LANES; lane++) begin
        for (int half = 0; half < 2; half++) begin
          if (lane_en[lane]) begin
            cal_ctn_data[lane][half].re = DP_W'(words[4*lane+2*half]);
            cal_ctn_data[lane][half].im = DP_W'(words[4*lane+2*half+1]);
          end
        end
      end
      if (first != 0 && sof != 0) begin
        int n_elem, k_log2;
        last_first_frame = frame;
        if (gen_seen_in && 1'(gen) != gen_last_in) gen_changes_in++;
        gen_seen_in = 1'b1;
        gen_last_in = 1'(gen);
        frame_seen = 1'b1;
        n_elem = int'(ctrl_mode[gen].n_elem);
        k_log2 = int'(ctrl_mode[gen].k_log2);
        frame_beats[frame] = ((n_elem + 3) / 4) << (k_log2 - 1);
        // A frame of another generation drops the old rows, selected or not.
        foreach (buffers[i]) begin
          if (buffers[i].gen != 1'(gen)) buffers[i].dropped = 1'b1;
        end
        if (sel != 0) begin
          frame_start(frame, 1'(gen), n_elem, k_log2);
        end
      end
      frame_beats[frame]--;
      if (frame_beats[frame] == 0) begin
        frame_end(frame);
      end
    end
  endtask

  // CLOCK LOOP
  // Inputs are driven half a clock after each edge, once the outputs of the
  // new clock have settled.
  initial begin
    string line;
    logic [CHAINS-1:0][CBIN_MAX-1:0] avail;
    int drained = 0;
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    begin
      int period;
      if ($value$plusargs("period=%d", period)) ctrl_trn_period = UPD_W'(period);
      if ($test$plusargs("hold")) hold_on = 1'b1;
      if ($test$plusargs("mark")) mark_on = 1'b1;
      if ($test$plusargs("take_in_hold")) take_in_hold = 1'b1;
      if ($test$plusargs("take_at_change")) take_at_change = 1'b1;
    end
    load_rows();
    stim_fd = $fopen({build, "/stim.txt"}, "r");
    if (stim_fd == 0) begin
      $display("TEST FAILED: no stim.txt");
      $finish;
    end
    for (int gen = 0; gen < 2; gen++) begin
      ctrl_mode[gen] = '0;
      ctrl_mode[gen].n_elem = NCNT_W'(4);
      ctrl_mode[gen].k_log2 = KLOG_W'(4);
      ctrl_mode[gen].r_decim = PERIOD_W'(1);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    forever begin
      @(posedge clk);
      #0.5;
      now++;
      if (now > WATCHDOG) begin
        fail("watchdog");
        break;
      end
      retire_free();
      check_reads();
      check_offer(avail);
      check_skip();
      check_busy();
      check_early();
      check_gen(avail);
      next_clock_line(line);
      if (line == "") begin
        cal_ctn_valid = 1'b0;
        ctrl_dp_clear = 1'b0;
        drained++;
        if ((buffers.size() == 0 && reads.size() == 0 && skip_due.size() == 0 && !slv_trn_hold
             && hold_rise_at == 0) || drained > DRAIN_MAX) begin
          slv_trn_mark = 1'b0;
          break;
        end
      end
      if (line.substr(0, 0) != "X" && !array_held) begin
        array_step(avail, change_starts(line));
      end
      if (hold_on) solver_step();
      if (mark_on) scan_step();
      solver_boundary();
      drive_line(line);
      update_release();
    end

    if (buffers.size() != 0 || reads.size() != 0) begin
      fail($sformatf("%0d buffers and %0d reads left at the end", buffers.size(), reads.size()));
    end
    $display("%0d frames selected: %0d copied, %0d skipped (%0d pulses), %0d dropped, %0d read out",
             frames_selected, frames_copied, frames_skipped, skips_seen, frames_dropped,
             frames_finished);
    $display("%0d rows taken, %0d elements checked, %0d rows taken after their frame was dropped",
             rows_taken, reads_checked, takes_at_change);
    if (take_at_change && takes_at_change == 0) fail("no row was taken as its frame was dropped");
    $display("%0d update boundaries seen, %0d due", boundaries_seen, boundaries_due);
    $display("%0d generation changes at the input, %0d of the array's generation", gen_changes_in,
             gen_changes_out);
    if (ctrl_trn_period != '0 && boundaries_due == 0) fail("no update boundary was due");
    if (take_in_hold) begin
      $display("%0d takes found a full late buffer waiting on the hold", takes_on_waiting);
      if (takes_on_waiting == 0) fail("no take came while a full late buffer waited");
    end
    if (hold_on || mark_on) begin
      $display("%0d holds, %0d clocks a full late buffer waited, %0d released on the hold's fall",
               refreshes, held_full_clocks, released_waiting);
      if (refreshes == 0 || held_full_clocks == 0 || released_waiting == 0) begin
        fail("the hold was not exercised against a full late buffer");
      end
    end
    if (errors == 0 && reads_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
