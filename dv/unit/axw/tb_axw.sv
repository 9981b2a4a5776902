`timescale 1ns / 1ps

module tb_axw;
  import ib_pkg::*;
  import ib_axw_pkg::*;

  localparam longint WATCHDOG = 400000;
  localparam longint PAGE_BEATS = 4096 / AXI_STRB_W;
  localparam longint ADDR_BEATS = 64'd1 << AXW_BEAT_AW;
  localparam int unsigned WAIT_LIMIT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // block reset before the synchronizer
  logic dut_rst_n;

  // The synchronizer flops start random, so the reset needs an edge.
  initial #0.2 rst_n = 1'b0;

  // Flops behind the synchronizer get no edge when its output starts low and
  // keep their random values until the first rising edge, so the checkers are
  // held off over two edges.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  always #1 clk = !clk;

  ib_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(dut_rst_n)
  );

  // DUT
  logic job_axw_req_valid = 1'b0;
  logic axw_job_req_ready;
  ib_axw_job_t job_axw_req = '0;
  logic job_axw_data_valid = 1'b0;
  logic axw_job_data_ready;
  logic [AXI_DATA_W-1:0] job_axw_data = '0;
  logic axw_job_done;
  logic axw_job_error;
  logic ctrl_axw_clear = 1'b0;
  logic ctrl_axw_error_clear = 1'b0;
  logic axw_ctrl_idle;
  logic axw_ctrl_error;
  logic axw_ctrl_error_irq;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;

  ib_axw u_dut (
      .clk(clk),
      .rst_n(dut_rst_n),
      .job_axw_req_valid(job_axw_req_valid),
      .axw_job_req_ready(axw_job_req_ready),
      .job_axw_req(job_axw_req),
      .job_axw_data_valid(job_axw_data_valid),
      .axw_job_data_ready(axw_job_data_ready),
      .job_axw_data(job_axw_data),
      .axw_job_done(axw_job_done),
      .axw_job_error(axw_job_error),
      .ctrl_axw_clear(ctrl_axw_clear),
      .ctrl_axw_error_clear(ctrl_axw_error_clear),
      .axw_ctrl_idle(axw_ctrl_idle),
      .axw_ctrl_error(axw_ctrl_error),
      .axw_ctrl_error_irq(axw_ctrl_error_irq),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock(axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready)
  );

  // The interconnect shares the block reset.
  tb_axw_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string text);
    if (errors < 20) begin
      $display("%t tb: %s", $time, text);
    end
    errors++;
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // JOB SOURCE
  // Presents queued jobs in order and streams each job's data with random
  // gaps. It is cleared with the block reset or when a test drops the job.
  typedef struct {
    longint addr;  // beat address
    int beats;
    int gap_pct;
  } job_t;

  typedef enum {
    SRC_IDLE,
    SRC_REQ,
    SRC_DATA
  } src_state_e;

  job_t src_q[$];
  job_t src_job;
  src_state_e src_state = SRC_IDLE;
  logic [AXI_DATA_W-1:0] src_data[$];
  int src_beat = 0;
  bit src_abort = 1'b0;

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] beat;
    for (int word = 0; word < AXI_DATA_W / 32; word++) begin
      beat[word*32+:32] = $urandom;
    end
    return beat;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || src_abort) begin
      src_state = SRC_IDLE;
      job_axw_req_valid  <= 1'b0;
      job_axw_data_valid <= 1'b0;
      if (src_abort) begin
        src_abort = 1'b0;
      end
    end else begin
      logic data_held;
      data_held = 1'b0;
      if (src_state == SRC_REQ && job_axw_req_valid && axw_job_req_ready) begin
        job_axw_req_valid <= 1'b0;
        src_beat  = 0;
        src_state = (src_job.beats == 0) ? SRC_IDLE : SRC_DATA;
      end else if (src_state == SRC_DATA) begin
        if (job_axw_data_valid && axw_job_data_ready) begin
          src_beat++;
          if (src_beat == src_job.beats) begin
            src_state = SRC_IDLE;
          end
        end else if (job_axw_data_valid) begin
          data_held = 1'b1;
        end
        if (src_state == SRC_DATA && !data_held) begin
          job_axw_data_valid <= chance(100 - src_job.gap_pct);
          job_axw_data <= src_data[src_beat];
        end else if (src_state != SRC_DATA) begin
          job_axw_data_valid <= 1'b0;
        end
      end
      if (src_state == SRC_IDLE && src_q.size() > 0 && !job_axw_req_valid) begin
        src_job = src_q.pop_front();
        src_data.delete();
        for (int beat = 0; beat < src_job.beats; beat++) begin
          src_data.push_back(random_beat());
        end
        job_axw_req_valid <= 1'b1;
        job_axw_req.addr  <= AXW_BEAT_AW'(src_job.addr);
        job_axw_req.beats <= AXW_LEN_W'(src_job.beats);
        src_state = SRC_REQ;
      end
    end
  end

  // SCOREBOARD
  // The job the writer holds, the beats it wrote and the bursts it offered.
  bit cur_active = 1'b0;
  job_t cur_job;
  logic [AXI_DATA_W-1:0] cur_data[$];
  int cur_seen[$];
  bit cur_err_seen = 1'b0;
  longint cur_err_cycle = 0;
  bit cur_dropped = 1'b0;
  longint clear_cycle = 0;
  int cur_offers = 0;
  int cur_resps = 0;
  int offers_total = 0;
  int resps_total = 0;
  int in_flight_max = 0;
  int jobs_taken = 0;
  int jobs_done = 0;
  int jobs_failed = 0;
  int jobs_dropped = 0;
  int error_resps = 0;
  int irq_pulses = 0;
  int strays = 0;
  longint take_cycle = 0;
  longint done_cycle = -10;
  bit aw_wait = 1'b0;
  bit sticky_model = 1'b0;
  bit irq_model = 1'b0;
  bit clear_seen = 1'b0;
  longint w_beats = 0;
  longint w_first_cycle = 0;
  longint w_last_cycle = 0;
  int jobs_reset = 0;
  bit req_at_done = 1'b0;  // a request was waiting when the last job completed
  int back_to_back = 0;
  bit clear_prev = 1'b0;
  bit dut_rst_prev = 1'b0;
  longint reset_end_cycle = 0;
  bit req_at_reset_end = 1'b0;
  int first_clock_jobs = 0;

  // Checks that the beats written so far are whole bursts from the start of
  // the job, as an error or a clear leaves them.
  task automatic check_prefix(string what);
    int written;
    written = 0;
    while (written < cur_job.beats && cur_seen[written] == 1) begin
      written++;
    end
    for (int beat = written; beat < cur_job.beats; beat++) begin
      if (cur_seen[beat] != 0) begin
        fail($sformatf("%s: beat %0d written after a gap at %0d", what, beat, written));
        break;
      end
    end
    if (written != 0 && written != cur_job.beats &&
        (cur_job.addr + written) % AXW_BURST_MAX != 0) begin
      fail($sformatf("%s: written part ends inside a burst at beat %0d", what, written));
    end
  endtask

  task automatic close_job(string what, bit expect_all);
    if (expect_all) begin
      for (int beat = 0; beat < cur_job.beats; beat++) begin
        if (cur_seen[beat] != 1) begin
          fail($sformatf(
               "%s: beat %0d of %0d written %0d times", what, beat, cur_job.beats, cur_seen[beat]));
          break;
        end
        if (u_mem.mem[cur_job.addr+beat] != cur_data[beat]) begin
          fail($sformatf("%s: memory at beat %0d differs", what, beat));
          break;
        end
      end
    end else begin
      check_prefix(what);
    end
    if (cur_offers != cur_resps) begin
      fail($sformatf("%s: %0d bursts offered, %0d answered", what, cur_offers, cur_resps));
    end
    cur_active = 1'b0;
  endtask

  // Beats reach the memory log at the clock edge and are checked half a clock later.
  always @(negedge clk) begin
    if (!rst_n) begin
      u_mem.log_addr.delete();
      u_mem.log_data.delete();
    end
    while (u_mem.log_addr.size() > 0) begin
      longint addr;
      logic [AXI_DATA_W-1:0] data;
      longint index;
      addr  = u_mem.log_addr.pop_front();
      data  = u_mem.log_data.pop_front();
      index = addr - cur_job.addr;
      if (!cur_active) begin
        fail($sformatf("beat address %h written with no job", addr));
      end else if (index < 0 || index >= cur_job.beats) begin
        fail($sformatf(
             "beat address %h outside the job at %h of %0d beats", addr, cur_job.addr, cur_job.beats
             ));
      end else begin
        if (data != cur_data[index]) begin
          fail($sformatf("beat %0d at %h: %h, expected %h", index, addr, data, cur_data[index]));
        end
        cur_seen[index]++;
        if (cur_seen[index] > 1) begin
          fail($sformatf("beat %0d at %h written twice", index, addr));
        end
      end
    end
    if (!dut_rst_n && (axi_awvalid || axi_wvalid || axi_bready || axw_job_req_ready)) begin
      fail("AXI4 or job port live in reset");
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (!rst_n || !dut_rst_n) begin
      // The first edge is skipped like the checkers, because the flops behind
      // the synchronizer can still hold their power-up values there.
      if (cycle > 1 && (axi_awvalid || axi_wvalid || axi_bready || axw_job_req_ready)) begin
        fail("AXI4 or job port live in reset");
      end
      if (cur_active) begin
        jobs_reset++;
      end
      aw_wait = 1'b0;
      cur_active = 1'b0;
      req_at_done = 1'b0;
      clear_prev = 1'b0;
      dut_rst_prev = 1'b0;
      cur_dropped = 1'b0;
      sticky_model = 1'b0;
      irq_model = 1'b0;
      offers_total = 0;
      resps_total = 0;
      clear_seen = 1'b0;
    end else begin
      bit aw_new;
      bit b_take;
      bit b_error;
      bit first_after_clear;
      bit first_after_reset;
      first_after_clear = clear_prev && !ctrl_axw_clear;
      first_after_reset = !dut_rst_prev;
      clear_prev = ctrl_axw_clear;
      dut_rst_prev = 1'b1;
      if (first_after_reset) begin
        reset_end_cycle  = cycle;
        req_at_reset_end = job_axw_req_valid;
      end
      aw_new  = axi_awvalid && !aw_wait;
      b_take  = axi_bvalid && axi_bready && !u_mem.stray_on;
      b_error = b_take && axi_bresp[1];

      // status and interrupt, as of the previous clock
      if (axw_ctrl_error != sticky_model) begin
        fail($sformatf("sticky error %0d, expected %0d", axw_ctrl_error, sticky_model));
      end
      if (axw_ctrl_error_irq != irq_model) begin
        fail($sformatf("error interrupt %0d, expected %0d", axw_ctrl_error_irq, irq_model));
      end
      irq_pulses += int'(axw_ctrl_error_irq);
      irq_model = b_error;
      if (b_error) begin
        sticky_model = 1'b1;
      end else if (ctrl_axw_error_clear) begin
        sticky_model = 1'b0;
      end

      // bursts
      if (aw_new) begin
        offers_total++;
        cur_offers++;
        if (!cur_active) begin
          fail("burst offered with no job");
        end
        if (cur_err_seen && cycle > cur_err_cycle) begin
          fail("burst offered after an error response");
        end
        if (clear_seen && cycle > clear_cycle) begin
          fail("burst offered after the clear");
        end
      end
      aw_wait = axi_awvalid && !axi_awready;
      if (b_take) begin
        resps_total++;
        cur_resps++;
        if (b_error) begin
          error_resps++;
          if (!cur_err_seen) begin
            cur_err_cycle = cycle;
          end
          cur_err_seen = 1'b1;
        end
      end
      if (offers_total - resps_total > in_flight_max) begin
        in_flight_max = offers_total - resps_total;
      end
      if (offers_total - resps_total > AXW_OUTSTANDING) begin
        fail($sformatf("%0d bursts outstanding", offers_total - resps_total));
      end
      if (axi_wvalid && axi_wready) begin
        if (w_beats == 0) begin
          w_first_cycle = cycle;
        end
        w_beats++;
        w_last_cycle = cycle;
      end

      // clear
      if (ctrl_axw_clear && !clear_seen) begin
        clear_seen  = 1'b1;
        clear_cycle = cycle;
        if (cur_active && !axw_job_done) begin
          cur_dropped = 1'b1;
        end
      end else if (!ctrl_axw_clear) begin
        clear_seen = 1'b0;
      end

      // completion
      if (axw_job_done) begin
        done_cycle  = cycle;
        req_at_done = job_axw_req_valid && !ctrl_axw_clear;
        if (!cur_active) begin
          fail("completion with no job");
        end else if (cur_dropped) begin
          fail("completion of a dropped job");
        end else begin
          if (axw_job_error != cur_err_seen) begin
            fail($sformatf("job error flag %0d, expected %0d", axw_job_error, cur_err_seen));
          end
          close_job("completed job", !cur_err_seen);
          jobs_done++;
          jobs_failed += int'(axw_job_error);
        end
      end
      if (axw_ctrl_idle && offers_total != resps_total) begin
        fail($sformatf("idle with %0d bursts outstanding", offers_total - resps_total));
      end
      if (axw_ctrl_idle && cur_active && cur_dropped) begin
        close_job("dropped job", 1'b0);
        cur_dropped = 1'b0;
        jobs_dropped++;
      end

      // The first clock after a clear takes a waiting job. After a reset the
      // port opens one clock later.
      if (first_after_clear && job_axw_req_valid && !axw_job_req_ready) begin
        fail("job refused in the first clock after the clear");
      end
      if (req_at_reset_end && cycle == reset_end_cycle + 1 && !axw_job_req_ready) begin
        fail("job refused in the second clock after reset");
      end

      // A job waiting at a completion is taken in the next clock.
      if (req_at_done && cycle == done_cycle + 1) begin
        if (job_axw_req_valid && axw_job_req_ready) begin
          back_to_back++;
        end else if (!ctrl_axw_clear) begin
          fail("waiting job not taken in the clock after the completion");
        end
        req_at_done = 1'b0;
      end

      // a new job
      if (job_axw_req_valid && axw_job_req_ready) begin
        if (cur_active) begin
          fail("job taken while another is active");
        end
        if (first_after_clear) begin
          first_clock_jobs++;
        end
        if (req_at_reset_end && cycle == reset_end_cycle + 1) begin
          first_clock_jobs++;
        end
        cur_active = 1'b1;
        cur_job = src_job;
        cur_data = src_data;
        cur_seen.delete();
        for (int beat = 0; beat < src_job.beats; beat++) begin
          cur_seen.push_back(0);
        end
        cur_err_seen = 1'b0;
        cur_dropped = ctrl_axw_clear;  // taken in a clear, so dropped at once
        cur_offers = 0;
        cur_resps = 0;
        take_cycle = cycle;
        jobs_taken++;
      end
    end
  end

  // TEST HELPERS
  function automatic job_t make_job(longint addr, int beats, int gap_pct);
    job_t job;
    if (beats > AXW_BEATS_MAX) begin
      fail($sformatf("job of %0d beats is over the limit", beats));
    end
    job.addr = addr;
    job.beats = beats;
    job.gap_pct = gap_pct;
    return job;
  endfunction

  function automatic longint random_page();
    return longint'($urandom_range(32'hFFFF, 1)) * PAGE_BEATS;
  endfunction

  task automatic knobs(int aw_pct, int w_pct, int b_min, int b_max);
    u_mem.aw_ready_pct = aw_pct;
    u_mem.w_ready_pct = w_pct;
    u_mem.b_delay_min = b_min;
    u_mem.b_delay_max = b_max;
    u_mem.aw_stall = 1'b0;
    u_mem.w_stall = 1'b0;
    u_mem.b_stall = 1'b0;
  endtask

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_done(int count);
    int waited;
    waited = 0;
    while (jobs_done < count && waited < 50 * WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (jobs_done < count) begin
      fail($sformatf("%0d jobs completed, expected %0d", jobs_done, count));
    end
  endtask

  task automatic wait_signal(ref logic signal, input string what);
    int waited;
    waited = 0;
    while (!signal && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!signal) begin
      fail($sformatf("timed out waiting for %s", what));
    end
  endtask

  // Asserts rst_n between clock edges, as an asynchronous reset arrives.
  task automatic block_reset(int low_clocks);
    @(negedge clk);
    #0.3 rst_n = 1'b0;
    clocks(low_clocks);
    @(negedge clk);
    #0.3 rst_n = 1'b1;
  endtask

  // Queues a job so that its request is first valid in the first clock after
  // the synchronizer releases the writer. That clock ends at the third edge
  // after rst_n rises.
  task automatic job_after_reset(job_t job);
    @(posedge clk);
    @(negedge clk);
    src_q.push_back(job);
  endtask

  // The control holds the clear until it sees idle, drops it, and a job
  // request is valid in the first clock without the clear. The source is
  // cleared a clock after the writer, as the soft reset reaches it later.
  task automatic clear_until_idle(int hold_min, job_t next);
    int waited;
    int taken_before;
    @(posedge clk);
    ctrl_axw_clear <= 1'b1;
    @(posedge clk);
    src_abort = 1'b1;
    clocks(hold_min);
    waited = 0;
    while (!axw_ctrl_idle && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!axw_ctrl_idle) begin
      fail("no idle after the clear");
    end
    @(negedge clk);
    src_q.push_back(next);
    taken_before = jobs_taken;
    @(posedge clk);
    ctrl_axw_clear <= 1'b0;
    clocks(2);
    if (jobs_taken != taken_before + 1) begin
      fail("no job taken after the clear");
    end
  endtask

  // SCENARIOS
  task automatic test_jobs();
    int offsets[] = '{0, 1, 7, 15, 16, 17, 240, 241, 247, 255};
    int lengths[] = '{1, 2, 3, 15, 16, 17, 31, 32, 33, 47, 255, 256, 257};
    int expect_jobs;
    knobs(60, 70, 0, 12);
    foreach (offsets[i]) begin
      for (int pick = 0; pick < 3; pick++) begin
        int beats;
        beats = lengths[$urandom_range(lengths.size()-1)];
        src_q.push_back(make_job(random_page() + offsets[i], beats, 30 * pick));
      end
    end
    src_q.push_back(make_job(random_page() + 3, 0, 0));
    src_q.push_back(make_job(ADDR_BEATS - 20, 20, 0));
    src_q.push_back(make_job(random_page() + 250, 100, 10));
    expect_jobs = src_q.size();
    wait_done(expect_jobs);

    knobs(100, 100, 1, 8);
    src_q.push_back(make_job(random_page() + 9, AXW_BEATS_MAX, 0));
    src_q.push_back(make_job(random_page() + 255, 1, 0));
    expect_jobs += 2;
    wait_done(expect_jobs);
    if (jobs_failed != 0) begin
      fail($sformatf("%0d jobs failed with no error injected", jobs_failed));
    end
  endtask

  task automatic test_errors();
    longint base;
    int expect_jobs;
    int expect_failed;
    knobs(70, 70, 2, 30);
    expect_jobs = 0;

    // SLVERR in the middle of a job
    base = random_page() + 5;
    u_mem.inject[base+59] = 2'b10;
    src_q.push_back(make_job(base, 120, 0));
    src_q.push_back(make_job(random_page() + 1, 40, 20));

    // DECERR on the first and on the last burst
    base = random_page() + 250;
    u_mem.inject[base] = 2'b11;
    src_q.push_back(make_job(base, 70, 0));
    base = random_page() + 16;
    u_mem.inject[base+64] = 2'b11;
    src_q.push_back(make_job(base, 70, 0));

    // two bursts in flight both fail
    base = random_page();
    u_mem.inject[base+32] = 2'b10;
    u_mem.inject[base+48] = 2'b11;
    src_q.push_back(make_job(base, 200, 0));
    expect_jobs   = 5;
    expect_failed = 4;
    wait_done(expect_jobs);

    // a slow source runs to its last beat after the error
    base = random_page() + 8;
    u_mem.inject[base+8] = 2'b10;
    src_q.push_back(make_job(base, 150, 80));
    expect_jobs++;
    expect_failed++;
    wait_done(expect_jobs);

    // error with the data port stalled behind it
    knobs(100, 100, 40, 40);
    base = random_page();
    u_mem.inject[base] = 2'b10;
    src_q.push_back(make_job(base, 96, 0));
    clocks(30);
    u_mem.w_stall = 1'b1;
    clocks(60);
    u_mem.w_stall = 1'b0;
    expect_jobs++;
    expect_failed++;
    wait_done(expect_jobs);

    // an error response wins over a status clear in the same clock
    knobs(100, 100, 3, 3);
    base = random_page() + 4;
    u_mem.inject[base+12] = 2'b11;
    @(posedge clk);
    ctrl_axw_error_clear <= 1'b1;
    src_q.push_back(make_job(base, 30, 0));
    expect_jobs++;
    expect_failed++;
    wait_done(expect_jobs);
    @(posedge clk);
    ctrl_axw_error_clear <= 1'b0;

    if (jobs_failed != expect_failed) begin
      fail($sformatf("%0d jobs failed, expected %0d", jobs_failed, expect_failed));
    end
    if (irq_pulses != error_resps || error_resps < expect_failed) begin
      fail($sformatf("%0d interrupts for %0d error responses", irq_pulses, error_resps));
    end

    // clear the sticky status, then a clean job
    knobs(70, 70, 2, 30);
    u_mem.inject[base+12] = 2'b10;
    src_q.push_back(make_job(base, 30, 0));
    expect_jobs++;
    expect_failed++;
    wait_done(expect_jobs);
    clocks(2);
    if (!axw_ctrl_error) begin
      fail("sticky error not set");
    end
    @(posedge clk);
    ctrl_axw_error_clear <= 1'b1;
    @(posedge clk);
    ctrl_axw_error_clear <= 1'b0;
    clocks(2);
    if (axw_ctrl_error) begin
      fail("sticky error not cleared");
    end
    src_q.push_back(make_job(random_page() + 3, 60, 0));
    expect_jobs++;
    wait_done(expect_jobs);
    if (jobs_failed != expect_failed || axw_ctrl_error) begin
      fail("clean job after the errors failed");
    end
  endtask

  task automatic test_clear();
    int expect_done;
    int taken;
    int dropped;

    // address stalled with bursts accepted before it
    knobs(100, 50, 1, 5);
    src_q.push_back(make_job(random_page() + 3, 200, 0));
    wait (u_mem.aw_count >= 2);
    u_mem.aw_stall = 1'b1;
    wait_signal(axi_awvalid, "a burst on the stalled address channel");
    clocks(10);
    fork
      begin
        clocks(30);
        if (axw_ctrl_idle) begin
          fail("idle with the address channel stalled");
        end
        u_mem.aw_stall = 1'b0;
      end
      clear_until_idle(1, make_job(random_page() + 17, 50, 0));
    join
    expect_done = 1;
    wait_done(expect_done);

    // the clear meets the clock in which the address channel frees, with a
    // full burst waiting behind the one on offer
    knobs(100, 100, 1, 5);
    u_mem.aw_stall = 1'b1;
    src_q.push_back(make_job(random_page() + 16, 200, 0));
    clocks(60);
    @(negedge clk);
    u_mem.aw_stall = 1'b0;
    clear_until_idle(1, make_job(random_page() + 31, 2, 0));
    expect_done++;
    wait_done(expect_done);

    // data stalled behind accepted addresses
    knobs(100, 100, 1, 5);
    u_mem.w_stall = 1'b1;
    src_q.push_back(make_job(random_page() + 240, 150, 0));
    clocks(60);
    fork
      begin
        clocks(40);
        if (axw_ctrl_idle) begin
          fail("idle with the data channel stalled");
        end
        u_mem.w_stall = 1'b0;
      end
      clear_until_idle(1, make_job(random_page() + 1, 33, 0));
    join
    expect_done++;
    wait_done(expect_done);

    // responses held with every outstanding burst sent
    knobs(100, 100, 1, 5);
    u_mem.b_stall = 1'b1;
    src_q.push_back(make_job(random_page(), 300, 0));
    clocks(120);
    if (offers_total - resps_total != AXW_OUTSTANDING) begin
      fail($sformatf("%0d bursts outstanding behind held responses", offers_total - resps_total));
    end
    fork
      begin
        clocks(30);
        if (axw_ctrl_idle) begin
          fail("idle with responses held");
        end
        u_mem.b_stall = 1'b0;
      end
      clear_until_idle(1, make_job(random_page() + 100, 16, 0));
    join
    expect_done++;
    wait_done(expect_done);

    // nothing offered yet
    knobs(100, 100, 1, 5);
    src_q.push_back(make_job(random_page() + 2, 100, 95));
    clocks(10);
    if (offers_total != resps_total || axi_awvalid) begin
      fail("slow source already offered a burst");
    end
    clear_until_idle(1, make_job(random_page() + 5, 20, 0));
    expect_done++;
    wait_done(expect_done);

    // a job taken during a clear is dropped without a write
    clocks(5);
    dropped = jobs_dropped;
    @(posedge clk);
    ctrl_axw_clear <= 1'b1;
    src_q.push_back(make_job(random_page() + 7, 9, 0));
    clocks(10);
    if (jobs_dropped != dropped + 1 || !axw_ctrl_idle) begin
      fail("job taken during a clear not dropped");
    end
    src_abort = 1'b1;
    clocks(2);
    taken = jobs_taken;
    @(negedge clk);
    src_q.push_back(make_job(random_page() + 7, 9, 0));
    @(posedge clk);
    ctrl_axw_clear <= 1'b0;
    clocks(2);
    if (jobs_taken != taken + 1) begin
      fail("job not taken after the clear");
    end
    expect_done++;
    wait_done(expect_done);

    // random clears, held to idle or a single clock
    for (int round = 0; round < 12; round++) begin
      int start;
      knobs($urandom_range(100, 30), $urandom_range(100, 30), $urandom_range(3), $urandom_range(
            40, 3));
      start = jobs_taken;
      src_q.push_back(
          make_job(
          random_page() + $urandom_range(255), $urandom_range(400, 1), $urandom_range(3) * 20));
      while (jobs_taken == start) @(posedge clk);
      clocks($urandom_range(150, 1));
      if (round % 3 == 2) begin
        @(posedge clk);
        ctrl_axw_clear <= 1'b1;
        @(posedge clk);
        ctrl_axw_clear <= 1'b0;
        src_abort = 1'b1;
        wait_signal(axw_ctrl_idle, "idle after a clear pulse");
      end else begin
        clear_until_idle($urandom_range(4, 1), make_job(random_page(), $urandom_range(40, 1), 0));
      end
      clocks(2);
      while (!axw_ctrl_idle || src_state != SRC_IDLE || src_q.size() != 0) @(posedge clk);
    end
    clocks(20);
    if (jobs_dropped < 12) begin
      fail($sformatf("only %0d jobs dropped", jobs_dropped));
    end
  endtask

  task automatic test_reset();
    int done_before;
    for (int round = 0; round < 10; round++) begin
      knobs($urandom_range(100, 40), $urandom_range(100, 40), $urandom_range(3), $urandom_range(
            30, 3));
      src_q.push_back(make_job(random_page() + $urandom_range(255), $urandom_range(500, 100), 0));

      // into the middle of a burst
      while (!(axi_wvalid && axi_wready && !axi_wlast && u_mem.beat_in_burst > 0)) @(posedge clk);
      clocks($urandom_range(round % 2 == 0 ? 0 : 40));
      block_reset($urandom_range(4, 1));
      src_q.delete();
      done_before = jobs_done;
      job_after_reset(make_job(random_page() + $urandom_range(255), $urandom_range(100, 1), 0));
      wait_done(done_before + 1);
    end

    // reset while idle, then while a clear runs
    block_reset(2);
    done_before = jobs_done;
    job_after_reset(make_job(random_page(), 17, 0));
    wait_done(done_before + 1);
    knobs(100, 100, 1, 5);
    u_mem.b_stall = 1'b1;
    src_q.push_back(make_job(random_page() + 8, 64, 0));
    clocks(60);
    @(posedge clk);
    ctrl_axw_clear <= 1'b1;
    clocks(5);
    @(negedge clk);
    #0.3 rst_n = 1'b0;
    u_mem.b_stall = 1'b0;
    clocks(3);
    ctrl_axw_clear <= 1'b0;
    @(negedge clk);
    #0.3 rst_n = 1'b1;
    done_before = jobs_done;
    job_after_reset(make_job(random_page() + 250, 40, 0));
    wait_done(done_before + 1);
    if (first_clock_jobs != 12) begin
      fail($sformatf("%0d of 12 jobs waited in the first clock after reset", first_clock_jobs));
    end
  endtask

  // A response with no burst outstanding breaks AXI4, so the assertions are
  // off for the clock it is taken. Verilator switches every assertion, not
  // only those of the port.
  task automatic stray_response();
    if (!axw_ctrl_idle || offers_total != resps_total) begin
      fail("stray response sent with the writer busy");
    end
    @(negedge clk);
    u_mem.stray = 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (!axi_bvalid || !axi_bready) begin
      fail("stray response not on the port");
    end
    $assertoff;
    @(negedge clk);
    $asserton;
    strays++;
  endtask

  task automatic test_stray();
    int expect_done;

    // a stray response at idle, then traffic up to the outstanding limit
    clocks(5);
    stray_response();
    knobs(100, 100, 20, 40);
    src_q.push_back(make_job(random_page() + 9, 300, 0));
    src_q.push_back(make_job(random_page(), 64, 20));
    expect_done = 2;
    wait_done(expect_done);

    // a soft reset with every outstanding response held
    knobs(100, 100, 1, 5);
    u_mem.b_stall = 1'b1;
    src_q.push_back(make_job(random_page(), 300, 0));
    clocks(120);
    fork
      begin
        clocks(30);
        u_mem.b_stall = 1'b0;
      end
      clear_until_idle(1, make_job(random_page() + 100, 40, 0));
    join
    expect_done++;
    wait_done(expect_done);

    // another stray after the soft reset, then random traffic
    clocks(5);
    stray_response();
    for (int round = 0; round < 6; round++) begin
      knobs($urandom_range(100, 30), $urandom_range(100, 30), $urandom_range(3), $urandom_range(
            60, 3));
      src_q.push_back(
          make_job(random_page() + $urandom_range(255), $urandom_range(400, 1), $urandom_range(3) * 20));
      expect_done++;
      wait_done(expect_done);
    end
    if (strays != 2) begin
      fail($sformatf("%0d stray responses sent, expected 2", strays));
    end
  endtask

  // Beats per clock over one long job, with a fixed response latency.
  task automatic measure_rate(int latency, longint addr, int beats);
    real rate;
    int  done_before;
    knobs(100, 100, latency, latency);
    in_flight_max = 0;
    w_beats = 0;
    done_before = jobs_done;
    src_q.push_back(make_job(addr, beats, 0));
    wait_done(done_before + 1);
    rate = real'(w_beats) / real'(w_last_cycle - w_first_cycle + 1);
    $display("rate: %0d beats at response latency %0d: %.3f beats per clock, %0d bursts in flight",
             beats, latency, rate, in_flight_max);
    if (latency <= 40 && rate < 0.99) begin
      fail($sformatf("%.3f beats per clock at response latency %0d", rate, latency));
    end
    if (latency > 40 && in_flight_max != AXW_OUTSTANDING) begin
      fail($sformatf("%0d bursts in flight at response latency %0d", in_flight_max, latency));
    end
  endtask

  task automatic test_rate();
    int beats;
    beats = (AXW_BEATS_MAX < 4096) ? AXW_BEATS_MAX : 4096;
    measure_rate(1, random_page(), beats);
    measure_rate(40, random_page(), beats);
    measure_rate(40, random_page() + 5, beats - 5);
    measure_rate(100, random_page(), beats);
  endtask

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) begin
      test = "jobs";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    clocks(3);
    #0.3 rst_n = 1'b1;
    clocks(4);
    case (test)
      "jobs":   test_jobs();
      "errors": test_errors();
      "clear":  test_clear();
      "reset":  test_reset();
      "rate":   test_rate();
      "stray":  test_stray();
      default:  fail($sformatf("unknown test %s", test));
    endcase
    clocks(50);
    if (!axw_ctrl_idle || cur_active) begin
      fail("writer not idle at the end");
    end
    if (jobs_taken != jobs_done + jobs_dropped + jobs_reset) begin
      fail($sformatf("%0d jobs taken, %0d ended", jobs_taken, jobs_done + jobs_dropped + jobs_reset
           ));
    end
    errors += u_mem.errors;
    $display("%0d jobs taken, %0d completed (%0d failed), %0d dropped, %0d cut by reset",
             jobs_taken, jobs_done, jobs_failed, jobs_dropped, jobs_reset);
    $display("%0d error responses, %0d taken back to back, %0d taken first after a reset or clear",
             error_resps, back_to_back, first_clock_jobs);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
