// Calibration and corner turn testbench against the Python reference.
module tb_ctn;
  import ib_pkg::*;

  localparam int unsigned WATCHDOG = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT NETS
  ib_mode_t    [      1:0] ctrl_mode;
  logic                    ctrl_dp_clear;
  ib_tbl_req_t             ctrl_tbl_req;
  ib_tbl_rsp_t             cal_ctrl_tbl_rsp;
  logic                    fft_cal_valid;
  logic                    fft_cal_first;
  ib_blk_t                 fft_cal_blk;
  ib_pair_t    [LANES-1:0] fft_cal_data;
  logic                    cal_ctn_valid;
  logic                    cal_ctn_first;
  ib_blk_t                 cal_ctn_blk;
  ib_pair_t    [LANES-1:0] cal_ctn_data;
  logic                    ctn_bwe_valid;
  ib_ctb_t                 ctn_bwe_beat;
  ib_pair_t    [LANES-1:0] ctn_bwe_data;

  ib_cal u_cal (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_tbl_req(ctrl_tbl_req),
      .cal_ctrl_tbl_rsp(cal_ctrl_tbl_rsp),
      .fft_cal_valid(fft_cal_valid),
      .fft_cal_first(fft_cal_first),
      .fft_cal_blk(fft_cal_blk),
      .fft_cal_data(fft_cal_data),
      .cal_ctn_valid(cal_ctn_valid),
      .cal_ctn_first(cal_ctn_first),
      .cal_ctn_blk(cal_ctn_blk),
      .cal_ctn_data(cal_ctn_data)
  );

  ib_ctn u_ctn (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .cal_ctn_valid(cal_ctn_valid),
      .cal_ctn_first(cal_ctn_first),
      .cal_ctn_blk(cal_ctn_blk),
      .cal_ctn_data(cal_ctn_data),
      .ctn_bwe_valid(ctn_bwe_valid),
      .ctn_bwe_beat(ctn_bwe_beat),
      .ctn_bwe_data(ctn_bwe_data)
  );

  // RESULTS
  string build;
  int    errors = 0;
  int    cycle = 0;
  int    beats_seen = 0;
  int    beats_expected = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) begin
      $display("MISMATCH %0d: %s", cycle, text);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d of %0d beats seen", cycle, beats_seen,
               beats_expected);
      $finish;
    end
  end

  function automatic logic signed [DP_W-1:0] field(input logic [31:0] word);
    return word[DP_W-1:0];
  endfunction

  // TABLE PORT
  task automatic tbl_access(input logic write, input logic bank, input logic [TBL_AW-1:0] addr,
                            input logic [TBL_DW-1:0] data, output logic [TBL_DW-1:0] rdata,
                            output logic err);
    int waited = 0;
    ctrl_tbl_req.wr   <= write;
    ctrl_tbl_req.rd   <= !write;
    ctrl_tbl_req.id   <= TBL_CAL;
    ctrl_tbl_req.bank <= bank;
    ctrl_tbl_req.addr <= addr;
    ctrl_tbl_req.data <= data;
    do begin
      @(posedge clk);
      waited++;
    end while (!cal_ctrl_tbl_rsp.ack);
    if (waited > 4) begin
      fail($sformatf("table ack after %0d clocks", waited));
    end
    rdata = cal_ctrl_tbl_rsp.data;
    err   = cal_ctrl_tbl_rsp.err;
    ctrl_tbl_req.wr <= 1'b0;
    ctrl_tbl_req.rd <= 1'b0;
    @(posedge clk);
  endtask

  logic [TBL_DW-1:0] tbl_mem[int];
  bit probe_run = 0;
  int probe_other_ok = 0;
  int probe_busy_err = 0;

  // Reads the bank the datapath uses and the other one while traffic runs.
  // The first is refused whenever the datapath reads that bank in the same
  // clock, the second must return the loaded word.
  task automatic probe_tables();
    logic [TBL_DW-1:0] rdata;
    logic err;
    logic bank_used;
    logic [TBL_AW-1:0] addr;
    while (probe_run) begin
      repeat (61) @(posedge clk);
      if (!fft_cal_valid) begin
        continue;
      end
      bank_used = ctrl_mode[fft_cal_blk.tag.gen].tbl_sel;
      addr = {3'b0, 7'($urandom), 4'($urandom)};
      tbl_access(1'b0, !bank_used, addr, '0, rdata, err);
      if (err || rdata != tbl_mem[int'(!bank_used)*16384+int'(addr)]) begin
        fail($sformatf(
             "table read of idle bank %0d addr %h: err %0d data %h expected %h",
             !bank_used,
             addr,
             err,
             rdata,
             tbl_mem[int'(!bank_used)*16384+int'(addr)]
             ));
      end else begin
        probe_other_ok++;
      end
      if (!fft_cal_valid) begin
        continue;
      end
      bank_used = ctrl_mode[fft_cal_blk.tag.gen].tbl_sel;
      tbl_access(1'b0, bank_used, addr, '0, rdata, err);
      if (err) begin
        probe_busy_err++;
      end
    end
  endtask

  task automatic load_tables();
    int fd;
    int bank;
    int addr;
    int word;
    int count = 0;
    logic [TBL_DW-1:0] rdata;
    logic err;
    fd = $fopen({build, "/tbl.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no tbl.txt");
      $finish;
    end
    while ($fscanf(
        fd, "%d %h %h", bank, addr, word
    ) == 3) begin
      tbl_mem[bank*16384+addr] = word;
      tbl_access(1'b1, 1'(bank), TBL_AW'(addr), word, rdata, err);
      if (err) begin
        fail("table write refused");
      end
    end
    $fclose(fd);

    // read back a sample of entries
    fd = $fopen({build, "/tbl.txt"}, "r");
    while ($fscanf(
        fd, "%d %h %h", bank, addr, word
    ) == 3) begin
      count++;
      if (count % 29 == 0) begin
        tbl_access(1'b0, 1'(bank), TBL_AW'(addr), '0, rdata, err);
        if (err || rdata != word) begin
          fail($sformatf(
               "table read bank %0d addr %h: expected %h seen %h err %0d",
               bank,
               addr,
               word,
               rdata,
               err
               ));
        end
      end
    end
    $fclose(fd);
  endtask

  // INPUT DRIVER
  task automatic drive();
    int fd;
    string line;
    int gap, first, sof, gen, commit, rot, slot, lane_en;
    int n_elem, k_log2, tbl;
    int words[16];
    fd = $fopen({build, "/stim.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no stim.txt");
      $finish;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.substr(0, 0) == "M") begin
        void'($sscanf(line, "M %d %d %d %d", gen, n_elem, k_log2, tbl));
        ctrl_mode[gen].n_elem  <= NCNT_W'(n_elem);
        ctrl_mode[gen].k_log2  <= KLOG_W'(k_log2);
        ctrl_mode[gen].tbl_sel <= 1'(tbl);
      end else if (line.substr(0, 0) == "D") begin
        void'($sscanf(
            line,
            "D %d %d %d %d %d %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            gap,
            first,
            sof,
            gen,
            commit,
            rot,
            slot,
            lane_en,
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
        repeat (gap) begin
          fft_cal_valid <= 1'b0;
          fft_cal_data  <= {LANES{{$urandom, $urandom, $urandom}}};
          @(posedge clk);
        end
        fft_cal_valid          <= 1'b1;
        fft_cal_first          <= 1'(first);
        fft_cal_blk.tag.sof    <= 1'(sof);
        fft_cal_blk.tag.gen    <= 1'(gen);
        fft_cal_blk.tag.commit <= 1'(commit);
        fft_cal_blk.tag.rot    <= 1'(rot);
        fft_cal_blk.slot       <= SLOT_W'(slot);
        fft_cal_blk.lane_en    <= LANES'(lane_en);
        for (int lane = 0; lane < LANES; lane++) begin
          for (int half = 0; half < 2; half++) begin
            if (lane_en[lane]) begin
              fft_cal_data[lane][half].re <= field(words[4*lane+2*half]);
              fft_cal_data[lane][half].im <= field(words[4*lane+2*half+1]);
            end else begin
              fft_cal_data[lane][half].re <= DP_W'($urandom);
              fft_cal_data[lane][half].im <= DP_W'($urandom);
            end
          end
        end
        @(posedge clk);
      end
    end
    fft_cal_valid <= 1'b0;
    $fclose(fd);
  endtask

  // RING HIGH-WATER MARKS
  int ring_max = 0;
  int queue_max = 0;

  always @(posedge clk) begin
    int used;
    used = int'(10'(u_ctn.wr_ptr_q - u_ctn.free_ptr_q));
    if (rst_n && used > ring_max) begin
      ring_max = used;
    end
    if (rst_n && int'(u_ctn.queue_count) > queue_max) begin
      queue_max = int'(u_ctn.queue_count);
    end
  end

  // OUTPUT MONITOR
  int exp_fd;
  int last_segment = -1;
  int last_beat_cycle = 0;
  int bubbles = 0;
  int frame_in_cycle[$];
  int latency_max[int];
  int latency_min[int];

  always @(posedge clk) begin
    if (rst_n && fft_cal_valid && fft_cal_first && fft_cal_blk.tag.sof) begin
      frame_in_cycle.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    int segment, full, sof, gen, commit, rot, pair, slot, last, lane_en;
    int words[16];
    ib_ctb_t beat;
    ib_pair_t [LANES-1:0] data;
    if (rst_n && ctn_bwe_valid) begin
      if ($fscanf(
              exp_fd,
              "%d %d %d %d %d %d %d %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              segment,
              full,
              sof,
              gen,
              commit,
              rot,
              pair,
              slot,
              last,
              lane_en,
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
          ) != 26) begin
        fail("output beat beyond the expected list");
      end else begin
        beat.tag.sof    = 1'(sof);
        beat.tag.gen    = 1'(gen);
        beat.tag.commit = 1'(commit);
        beat.tag.rot    = 1'(rot);
        beat.pair       = PAIR_W'(pair);
        beat.slot       = SLOT_W'(slot);
        beat.last       = 1'(last);
        beat.lane_en    = LANES'(lane_en);
        for (int lane = 0; lane < LANES; lane++) begin
          for (int half = 0; half < 2; half++) begin
            data[lane][half].re = field(words[4*lane+2*half]);
            data[lane][half].im = field(words[4*lane+2*half+1]);
          end
        end
        if (ctn_bwe_beat != beat) begin
          fail($sformatf("beat %0d: expected side %h seen %h", beats_seen, beat, ctn_bwe_beat));
        end
        if (ctn_bwe_data != data) begin
          fail($sformatf(
               "beat %0d pair %0d slot %0d: expected data %h seen %h",
               beats_seen,
               pair,
               slot,
               data,
               ctn_bwe_data
               ));
        end
        if (full != 0 && segment == last_segment && cycle != last_beat_cycle + 1) begin
          bubbles++;
          fail($sformatf(
               "bubble of %0d clocks in full-rate segment %0d", cycle - last_beat_cycle - 1, segment
               ));
        end
        if (sof != 0) begin
          int latency;
          latency = cycle - frame_in_cycle.pop_front();
          if (!latency_max.exists(segment) || latency > latency_max[segment]) begin
            latency_max[segment] = latency;
          end
          if (!latency_min.exists(segment) || latency < latency_min[segment]) begin
            latency_min[segment] = latency;
          end
        end
        last_segment = segment;
        last_beat_cycle = cycle;
      end
      beats_seen++;
    end
  end

  // SEQUENCE
  initial begin
    int fd;
    string line;
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    fd = $fopen({build, "/exp.txt"}, "r");
    while ($fgets(
        line, fd
    ) != 0) begin
      beats_expected++;
    end
    $fclose(fd);
    exp_fd        = $fopen({build, "/exp.txt"}, "r");

    ctrl_mode     = '0;
    ctrl_dp_clear = 1'b0;
    ctrl_tbl_req  = '0;
    fft_cal_valid = 1'b0;
    fft_cal_first = 1'b0;
    fft_cal_blk   = '0;
    fft_cal_data  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    load_tables();
    probe_run = 1;
    fork
      probe_tables();
    join_none
    drive();
    probe_run = 0;
    while (beats_seen < beats_expected) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);

    foreach (latency_max[segment]) begin
      $display("segment %0d: first-beat latency %0d to %0d clocks", segment, latency_min[segment],
               latency_max[segment]);
    end
    $display(
        "%0d beats checked, %0d bubbles, ring high-water %0d beats, queue high-water %0d frames",
        beats_seen, bubbles, ring_max, queue_max);
    $display("table probes: %0d idle-bank reads correct, %0d busy-bank reads refused",
             probe_other_ok, probe_busy_err);
    if (probe_other_ok == 0 || probe_busy_err == 0) begin
      fail("table probes did not run");
    end
    if (errors == 0 && beats_seen == beats_expected) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d of %0d beats", errors, beats_seen, beats_expected);
    end
    $finish;
  end

endmodule
