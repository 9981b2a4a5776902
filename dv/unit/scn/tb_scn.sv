`timescale 1ns / 1ps

module tb_scn;
  import ib_pkg::*;
  import ib_sgr_pkg::*;
  import ib_axw_pkg::*;

  localparam longint SCAN_LIMIT = 600000;  // clocks a scan may take
  localparam int unsigned STEP_SLOTS = SCN_GROUP_BINS / CHAINS;
  localparam int unsigned RELOAD_MAX = 150;  // clocks between groups, for the solver's reload
  localparam int unsigned DONE_DELAY_MAX = 30;  // last beat to the writer's done

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  logic ctrl_scn_start = 1'b0;
  ib_scn_cfg_t ctrl_scn_cfg = '0;
  logic ctrl_job_clear = 1'b0;
  logic ctrl_dp_clear = 1'b0;
  logic scn_ctrl_busy;
  logic scn_ctrl_done;
  logic scn_ctrl_error;
  logic slv_scn_valid = 1'b0;
  ib_scn_res_t slv_scn_res = '0;
  logic scn_slv_credit;
  logic scn_dmp_req_valid;
  logic dmp_scn_req_ready = 1'b0;
  ib_axw_job_t scn_dmp_req;
  logic scn_dmp_data_valid;
  logic dmp_scn_data_ready = 1'b0;
  logic [AXI_DATA_W-1:0] scn_dmp_data;
  logic dmp_scn_done = 1'b0;
  logic dmp_scn_error = 1'b0;

  ib_scn u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_scn_start(ctrl_scn_start),
      .ctrl_scn_cfg(ctrl_scn_cfg),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_dp_clear(ctrl_dp_clear),
      .scn_ctrl_busy(scn_ctrl_busy),
      .scn_ctrl_done(scn_ctrl_done),
      .scn_ctrl_error(scn_ctrl_error),
      .slv_scn_valid(slv_scn_valid),
      .slv_scn_res(slv_scn_res),
      .scn_slv_credit(scn_slv_credit),
      .scn_dmp_req_valid(scn_dmp_req_valid),
      .dmp_scn_req_ready(dmp_scn_req_ready),
      .scn_dmp_req(scn_dmp_req),
      .scn_dmp_data_valid(scn_dmp_data_valid),
      .dmp_scn_data_ready(dmp_scn_data_ready),
      .scn_dmp_data(scn_dmp_data),
      .dmp_scn_done(dmp_scn_done),
      .dmp_scn_error(dmp_scn_error)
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

  // SCAN DESCRIPTION
  // One scan of the file: its results by direction and bin, and the jobs
  // and beats the model expects.
  int k_log2;
  int bin_count;
  int dir_count;
  int summed;
  longint base;
  int action;
  int action_arg;
  bit res_zero[];
  int res_exp[];
  int res_rexp[];
  int res_man[];
  longint job_addr[$];
  int job_beats[$];
  logic [AXI_DATA_W-1:0] beat_data[$];

  // Knobs of the whole test
  int idle_results;
  int req_pct;
  int data_pct;
  int offer_pct;
  int lat_min;
  int lat_max;

  // SOLVER MODEL
  // Offers steps of two results while it holds two credits, and hands the
  // results over after a random latency. A result is handed over only while
  // no result two directions older is still in flight, and a group starts
  // once the previous group's results are all out.
  typedef struct {
    int d;
    int k;
    int seq;
    longint due;
  } flight_t;

  flight_t flight[$];
  bit slv_run = 1'b0;
  int slv_credits = 0;
  int slv_group;
  int slv_dir;
  int slv_slot;
  longint slv_gate = 0;
  int results_sent = 0;
  int credits_seen = 0;
  bit idle_send = 1'b0;

  function automatic ib_scn_res_t result_of(int d, int k);
    ib_scn_res_t res;
    int index;
    index = d * bin_count + k;
    res.bin = BIN_W'(k);
    res.dir = DIR_W'(d);
    res.zero = res_zero[index];
    res.exp = EXP_W'(res_exp[index]);
    res.r.exp = PFX_W'(res_rexp[index]);
    res.r.man = PF_M_W'(res_man[index]);
    return res;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int pick;
      int oldest;
      int eligible[$];

      if (scn_slv_credit) begin
        credits_seen++;
        slv_credits++;
        if (slv_credits > int'(SCN_CREDITS)) begin
          fail($sformatf("solver holds %0d credits", slv_credits));
        end
      end

      // hand over
      oldest = 1 << 30;
      foreach (flight[i]) begin
        if (flight[i].seq < oldest) oldest = flight[i].seq;
      end
      eligible.delete();
      foreach (flight[i]) begin
        if (flight[i].due <= cycle && flight[i].seq <= oldest + 1) eligible.push_back(i);
      end
      if (eligible.size() > 0) begin
        pick = eligible[$urandom_range(eligible.size()-1)];
        slv_scn_valid <= 1'b1;
        slv_scn_res   <= result_of(flight[pick].d, flight[pick].k);
        flight.delete(pick);
        results_sent++;
      end else if (idle_send && chance(50)) begin
        logic [$bits(ib_scn_res_t)-1:0] raw;
        raw = {$urandom, $urandom};
        slv_scn_valid <= 1'b1;
        slv_scn_res   <= raw;
        results_sent++;
      end else begin
        slv_scn_valid <= 1'b0;
      end

      // offer
      if (slv_run && slv_gate >= 0 && cycle >= slv_gate && slv_credits >= int'(CHAINS) && chance(
              offer_pct
          )) begin
        for (int chain = 0; chain < int'(CHAINS); chain++) begin
          flight_t item;
          item.d   = slv_dir;
          item.k   = slv_group * int'(SCN_GROUP_BINS) + slv_slot * int'(CHAINS) + chain;
          item.seq = slv_group * dir_count + slv_dir;
          item.due = cycle + longint'($urandom_range(lat_max, lat_min));
          flight.push_back(item);
        end
        slv_credits -= int'(CHAINS);
        slv_slot++;
        if (slv_slot == int'(STEP_SLOTS)) begin
          slv_slot = 0;
          slv_dir++;
          if (slv_dir == dir_count) begin
            slv_dir = 0;
            slv_group++;
            slv_gate = -1;  // until the group is out
            if (slv_group == bin_count / int'(SCN_GROUP_BINS)) slv_run = 1'b0;
          end
        end
      end
      if (slv_gate < 0 && flight.size() == 0) begin
        slv_gate = cycle + longint'($urandom_range(RELOAD_MAX));
      end
    end
  end

  // WRITER MODEL
  // A job port with the writer's rules: ready low while a job runs, every
  // beat taken before done, done after a random delay, error on one job.
  bit wr_active = 1'b0;
  int wr_job = 0;  // jobs taken in this scan
  int wr_beat = 0;
  int wr_beats = 0;
  int wr_first = 0;  // index of the job's first beat
  int wr_delay = -1;
  int error_job = -1;
  int beats_taken = 0;
  longint last_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dmp_scn_req_ready <= 1'b0;
      dmp_scn_data_ready <= 1'b0;
      dmp_scn_done <= 1'b0;
      dmp_scn_error <= 1'b0;
    end else if (ctrl_job_clear || ctrl_dp_clear) begin
      wr_active = 1'b0;
      wr_delay  = -1;
      dmp_scn_req_ready <= 1'b0;
      dmp_scn_data_ready <= 1'b0;
      dmp_scn_done <= 1'b0;
      dmp_scn_error <= 1'b0;
    end else begin
      dmp_scn_done  <= 1'b0;
      dmp_scn_error <= 1'b0;
      if (dmp_scn_done) begin
        wr_active = 1'b0;
      end
      if (!wr_active && scn_dmp_req_valid && dmp_scn_req_ready) begin
        if (wr_job >= job_addr.size()) begin
          fail($sformatf("job %0d requested, %0d expected", wr_job + 1, job_addr.size()));
        end else if (longint'(scn_dmp_req.addr) != job_addr[wr_job] ||
                     int'(scn_dmp_req.beats) != job_beats[wr_job]) begin
          fail($sformatf(
               "job %0d at %h of %0d beats, expected %h of %0d",
               wr_job,
               scn_dmp_req.addr,
               scn_dmp_req.beats,
               job_addr[wr_job],
               job_beats[wr_job]
               ));
        end
        wr_active = 1'b1;
        wr_beats  = int'(scn_dmp_req.beats);
        wr_beat   = 0;
        wr_first  = 0;
        for (int job = 0; job < wr_job && job < job_beats.size(); job++) wr_first += job_beats[job];
        wr_job++;
        dmp_scn_req_ready <= 1'b0;
      end else if (!wr_active && !dmp_scn_done) begin
        dmp_scn_req_ready <= chance(req_pct);
      end else begin
        dmp_scn_req_ready <= 1'b0;
      end
      if (wr_active && scn_dmp_data_valid && dmp_scn_data_ready) begin
        if (wr_first + wr_beat >= beat_data.size()) begin
          fail($sformatf("beat %0d of job %0d has no expected value", wr_beat, wr_job - 1));
        end else if (scn_dmp_data != beat_data[wr_first+wr_beat]) begin
          fail($sformatf(
               "job %0d beat %0d: %h, expected %h",
               wr_job - 1,
               wr_beat,
               scn_dmp_data,
               beat_data[wr_first+wr_beat]
               ));
        end
        wr_beat++;
        beats_taken++;
        if (wr_beat == wr_beats) wr_delay = int'($urandom_range(DONE_DELAY_MAX));
      end else if (!wr_active && scn_dmp_data_valid) begin
        fail("beat offered with no job");
      end
      dmp_scn_data_ready <= wr_active && wr_beat < wr_beats && chance(data_pct);
      if (wr_delay == 0) begin
        dmp_scn_done  <= 1'b1;
        dmp_scn_error <= wr_job - 1 == error_job;
        last_done = cycle;
      end
      if (wr_delay >= 0) wr_delay--;
    end
  end

  // SCAN SEQUENCE
  int fd;
  bit scan_done_seen;
  bit scan_error_seen;
  int done_count;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && scn_ctrl_done) begin
      done_count++;
      scan_done_seen  = 1'b1;
      scan_error_seen = scn_ctrl_error;
    end
    if (rst_n && scn_ctrl_error && !scn_ctrl_done) fail("error without done");
  end

  task automatic read_scan(output bit more);
    string tag;
    int code;
    code = $fscanf(fd, "%s", tag);
    if (code != 1 || tag == "E") begin
      more = 1'b0;
      return;
    end
    if (tag != "S") $fatal(1, "scan line expected, found %s", tag);
    code = $fscanf(fd, "%d %d %d %h %d %d", k_log2, dir_count, summed, base, action, action_arg);
    dir_count++;
    bin_count = 1 << k_log2;
    res_zero  = new[dir_count * bin_count];
    res_exp   = new[dir_count * bin_count];
    res_rexp  = new[dir_count * bin_count];
    res_man   = new[dir_count * bin_count];
    for (int index = 0; index < dir_count * bin_count; index++) begin
      int zero;
      code =
          $fscanf(fd, "%s %d %d %d %h", tag, zero, res_exp[index], res_rexp[index], res_man[index]);
      res_zero[index] = zero != 0;
    end
    job_addr.delete();
    job_beats.delete();
    beat_data.delete();
    for (
        int job = 0; job < bin_count / int'(SCN_GROUP_BINS) || (summed != 0 && job < 1); job++
    ) begin
      longint addr;
      int beats;
      code = $fscanf(fd, "%s %h %d", tag, addr, beats);
      job_addr.push_back(addr);
      job_beats.push_back(beats);
      for (int beat = 0; beat < beats; beat++) begin
        logic [AXI_DATA_W-1:0] data;
        code = $fscanf(fd, "%s %h", tag, data);
        beat_data.push_back(data);
      end
      if (summed != 0) break;
    end
    more = 1'b1;
  endtask

  task automatic clear_pulse();
    repeat ($urandom_range(2, 0)) @(posedge clk);
    ctrl_job_clear <= 1'b1;
    ctrl_dp_clear  <= chance(30);
    repeat ($urandom_range(3, 1)) @(posedge clk);
    ctrl_job_clear <= 1'b0;
    ctrl_dp_clear  <= 1'b0;
  endtask

  task automatic settle(string what);
    longint start;
    start = cycle;
    while (scn_ctrl_busy || flight.size() != 0 || slv_run || slv_scn_valid || scn_slv_credit) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("%s: unit or solver did not settle", what));
        break;
      end
    end
  endtask

  task automatic run_scan(int index);
    longint start;
    int sent_at_start;
    int credits_at_start;
    int sent_at_end;
    int credits_at_end;
    bit cleared;
    settle($sformatf("before scan %0d", index));
    wr_job = 0;
    error_job = (action == 3) ? action_arg : -1;
    scan_done_seen = 1'b0;
    scan_error_seen = 1'b0;
    done_count = 0;
    beats_taken = 0;
    cleared = 1'b0;
    sent_at_start = results_sent;
    credits_at_start = credits_seen;

    @(posedge clk);
    ctrl_scn_start <= 1'b1;
    ctrl_scn_cfg   <= {KLOG_W'(k_log2), DIR_W'(dir_count - 1), summed != 0, JOB_AW'(base)};
    slv_credits = int'(SCN_CREDITS);
    slv_group = 0;
    slv_dir = 0;
    slv_slot = 0;
    slv_gate = 0;
    slv_run = 1'b1;
    start = cycle;
    @(posedge clk);
    ctrl_scn_start <= 1'b0;

    while (!scan_done_seen && !cleared) begin
      @(posedge clk);
      if (action == 1 && results_sent - sent_at_start >= action_arg) cleared = 1'b1;
      if (action == 2 && beats_taken >= action_arg) cleared = 1'b1;
      if (cleared) begin
        // The control aborts the solver with the clear, and its rows in
        // flight still hand over their results.
        slv_run = 1'b0;
        clear_pulse();
      end
      if (cycle - start > SCAN_LIMIT) begin
        fail($sformatf("scan %0d did not end", index));
        break;
      end
    end

    if (scan_done_seen && scan_error_seen) begin
      // Control stops the solver when the unit reports the failed job.
      slv_run = 1'b0;
    end
    sent_at_end = results_sent;
    credits_at_end = credits_seen;
    settle($sformatf("after scan %0d", index));

    if (action == 0) begin
      if (!scan_done_seen || scan_error_seen) fail($sformatf("scan %0d: no clean done", index));
      if (wr_job != job_addr.size()) begin
        fail($sformatf("scan %0d: %0d jobs, expected %0d", index, wr_job, job_addr.size()));
      end
      if (wr_active || wr_beat != wr_beats) fail($sformatf("scan %0d: last job open", index));
      if (slv_credits != int'(SCN_CREDITS)) begin
        fail($sformatf("scan %0d: %0d credits back at the solver", index, slv_credits));
      end
      if (results_sent - sent_at_start != dir_count * bin_count) begin
        fail($sformatf("scan %0d: solver sent %0d results", index, results_sent - sent_at_start));
      end
    end else if (action == 3) begin
      if (!scan_done_seen || !scan_error_seen) begin
        fail($sformatf("scan %0d: no done with error", index));
      end
      if (wr_job != action_arg + 1) begin
        fail($sformatf("scan %0d: %0d jobs after an error on job %0d", index, wr_job, action_arg));
      end
      // Every result handed over after the end comes back as a credit.
      if (credits_seen - credits_at_end < results_sent - sent_at_end) begin
        fail($sformatf(
             "scan %0d: %0d results dropped after the end, %0d credits",
             index,
             results_sent - sent_at_end,
             credits_seen - credits_at_end
             ));
      end
    end else begin
      if (scan_done_seen) fail($sformatf("scan %0d: done after a clear", index));
      if (credits_seen - credits_at_end < results_sent - sent_at_end) begin
        fail($sformatf(
             "scan %0d: %0d results dropped after the clear, %0d credits",
             index,
             results_sent - sent_at_end,
             credits_seen - credits_at_end
             ));
      end
    end
    if (done_count > 1) fail($sformatf("scan %0d: %0d done pulses", index, done_count));
    if (credits_seen - credits_at_start > results_sent - sent_at_start) begin
      fail($sformatf("scan %0d: more credits than results", index));
    end
    $display("scan %0d: K = %0d D = %0d %s, action %0d, %0d jobs, %0d clocks", index, bin_count,
             dir_count, summed != 0 ? "summed" : "per bin", action, wr_job, cycle - start);
  endtask

  initial begin
    string path;
    string tag;
    int code;
    bit more;
    int index;
    if (!$value$plusargs("build=%s", path)) path = ".";
    fd = $fopen({path, "/scan.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no scan.txt in %s", path);
      $finish;
    end
    code = $fscanf(
        fd,
        "%s %d %d %d %d %d %d",
        tag,
        idle_results,
        req_pct,
        data_pct,
        offer_pct,
        lat_min,
        lat_max
    );

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Results while idle are dropped, and each gives its credit back.
    if (idle_results > 0) begin
      int sent;
      int credits;
      sent = results_sent;
      credits = credits_seen;
      idle_send = 1'b1;
      while (results_sent - sent < idle_results) @(posedge clk);
      idle_send = 1'b0;
      settle("idle results");
      if (credits_seen - credits != results_sent - sent) begin
        fail($sformatf("%0d idle results, %0d credits", results_sent - sent, credits_seen - credits
             ));
      end
    end

    index = 0;
    forever begin
      read_scan(more);
      if (!more) break;
      run_scan(index);
      index++;
    end
    if (scn_dmp_req_valid || scn_dmp_data_valid) fail("job port busy at the end");
    if (index == 0) fail("no scan in the file");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
