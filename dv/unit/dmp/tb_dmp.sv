`timescale 1ns / 1ps

module tb_dmp;
  import ib_pkg::*;
  import ib_axw_pkg::*;

  localparam longint WATCHDOG = 4000000;
  localparam longint SCAN_REGION = 64'h100_0000;  // beat addresses of each source
  localparam longint WEIGHT_REGION = 64'h200_0000;
  localparam longint STATE_REGION = 64'h400_0000;
  localparam longint REGION_SPAN = 64'h100_0000;
  localparam int unsigned WGT_PER_BEAT = AXI_DATA_W / $bits(ib_wgt_t);
  localparam int unsigned TBL_WORD_W = 2;
  localparam int unsigned TBL_COL_LSB = TBL_WORD_W;
  localparam int unsigned TBL_ROW_LSB = TBL_WORD_W + ELEM_W;
  localparam int unsigned TBL_BIN_LSB = TBL_WORD_W + 2 * ELEM_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  logic ctrl_job_clear;
  logic clear_level = 1'b0;
  logic clear_at_done = 1'b0;  // a clear in the clock of a writer done
  ib_mode_t ctrl_dmp_mode = '0;
  logic ctrl_dmp_wdump_start = 1'b0;
  logic [JOB_AW-1:0] ctrl_dmp_wdump_base = '0;
  logic ctrl_dmp_sdump_start = 1'b0;
  logic [JOB_AW-1:0] ctrl_dmp_sdump_base = '0;
  logic dmp_ctrl_wdump_busy;
  logic dmp_ctrl_wdump_done;
  logic dmp_ctrl_sdump_busy;
  logic dmp_ctrl_sdump_done;
  logic dmp_ctrl_dump_error;
  ib_tbl_req_t ctrl_tbl_req = '0;
  ib_tbl_rsp_t dmp_ctrl_tbl_rsp;
  ib_tbl_req_t dmp_tst_tbl_req;
  ib_tbl_rsp_t tst_dmp_tbl_rsp = '0;
  logic bwe_wst_rd_en = 1'b0;
  logic [WORD_AW-1:0] bwe_wst_rd_addr = '0;
  logic [MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam = '0;
  ib_wgt_t [MACS-1:0] wst_bwe_rd_data = '0;
  logic [BEAM_MAX-1:0] wst_bwe_valid = '0;
  logic scn_dmp_req_valid;
  logic dmp_scn_req_ready;
  ib_axw_job_t scn_dmp_req;
  logic scn_dmp_data_valid;
  logic dmp_scn_data_ready;
  logic [AXI_DATA_W-1:0] scn_dmp_data;
  logic dmp_scn_done;
  logic dmp_scn_error;
  logic job_axw_req_valid;
  logic axw_job_req_ready = 1'b0;
  ib_axw_job_t job_axw_req;
  logic job_axw_data_valid;
  logic axw_job_data_ready = 1'b0;
  logic [AXI_DATA_W-1:0] job_axw_data;
  logic axw_job_done = 1'b0;
  logic axw_job_error = 1'b0;

  assign ctrl_job_clear = clear_level || clear_at_done;

  ib_dmp u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_dmp_mode(ctrl_dmp_mode),
      .ctrl_dmp_wdump_start(ctrl_dmp_wdump_start),
      .ctrl_dmp_wdump_base(ctrl_dmp_wdump_base),
      .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
      .ctrl_dmp_sdump_base(ctrl_dmp_sdump_base),
      .dmp_ctrl_wdump_busy(dmp_ctrl_wdump_busy),
      .dmp_ctrl_wdump_done(dmp_ctrl_wdump_done),
      .dmp_ctrl_sdump_busy(dmp_ctrl_sdump_busy),
      .dmp_ctrl_sdump_done(dmp_ctrl_sdump_done),
      .dmp_ctrl_dump_error(dmp_ctrl_dump_error),
      .ctrl_tbl_req(ctrl_tbl_req),
      .dmp_ctrl_tbl_rsp(dmp_ctrl_tbl_rsp),
      .dmp_tst_tbl_req(dmp_tst_tbl_req),
      .tst_dmp_tbl_rsp(tst_dmp_tbl_rsp),
      .bwe_wst_rd_en(bwe_wst_rd_en),
      .bwe_wst_rd_addr(bwe_wst_rd_addr),
      .bwe_wst_rd_beam(bwe_wst_rd_beam),
      .wst_bwe_rd_data(wst_bwe_rd_data),
      .wst_bwe_valid(wst_bwe_valid),
      .scn_dmp_req_valid(scn_dmp_req_valid),
      .dmp_scn_req_ready(dmp_scn_req_ready),
      .scn_dmp_req(scn_dmp_req),
      .scn_dmp_data_valid(scn_dmp_data_valid),
      .dmp_scn_data_ready(dmp_scn_data_ready),
      .scn_dmp_data(scn_dmp_data),
      .dmp_scn_done(dmp_scn_done),
      .dmp_scn_error(dmp_scn_error),
      .job_axw_req_valid(job_axw_req_valid),
      .axw_job_req_ready(axw_job_req_ready),
      .job_axw_req(job_axw_req),
      .job_axw_data_valid(job_axw_data_valid),
      .axw_job_data_ready(axw_job_data_ready),
      .job_axw_data(job_axw_data),
      .axw_job_done(axw_job_done),
      .axw_job_error(axw_job_error)
  );

  // COMMON
  int errors = 0;
  longint cycle = 0;  // index of the clock that ends at the current edge
  string test_name;
  int seed = 1;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    if (errors < 20) begin
      $display("%0d tb: %s", cycle, text);
    end
    errors++;
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic logic [31:0] mix(logic [31:0] a, logic [31:0] b);
    logic [31:0] h;
    h = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15);
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA6B;
    return h ^ (h >> 13);
  endfunction

  longint state_region = STATE_REGION;  // +state_region moves the state dumps

  function automatic int region_of(longint addr);
    if (addr >= state_region) return 2;
    if (addr >= WEIGHT_REGION) return 1;
    return 0;
  endfunction

  // MODE
  int mode_n = 4;
  int mode_k = 16;
  int mode_m = 1;

  task automatic pick_mode(bit state_legal);
    int n;
    int k_log2;
    int m;
    do begin
      n = $urandom_range(ELEM_MAX, 2);
      k_log2 = $urandom_range(KLOG_MAX, KLOG_MIN);
      m = $urandom_range(BEAM_MAX, 1);
    end while ((1 << k_log2) * n * m > WEIGHTS_PER_BANK ||
               (state_legal && (1 << k_log2) * n * (n + 1) / 2 > STATE_ENTRIES_MAX));
    mode_n = n;
    mode_k = 1 << k_log2;
    mode_m = m;
    ctrl_dmp_mode <= '0;
    ctrl_dmp_mode.n_elem <= NCNT_W'(n);
    ctrl_dmp_mode.k_log2 <= KLOG_W'(k_log2);
    ctrl_dmp_mode.m_beams <= MCNT_W'(m);
    ctrl_dmp_mode.train_en <= 1'b1;
    ctrl_dmp_mode.p_period <= PERIOD_W'(1);
    ctrl_dmp_mode.r_decim <= PERIOD_W'(1);
  endtask

  // WEIGHT STORE AND ENGINE
  // The engine walks the words of every frame in order with random gaps. At
  // the end of a frame beams flip bank and valid flags at random, and some
  // words are rewritten, so every frame can read other weights.
  ib_wgt_t bank[2][WORDS_PER_BANK][MACS];
  logic [BEAM_MAX-1:0] gen_flags = '0;
  int eng_read_pct = 85;
  int eng_gap_min = 0;
  int eng_gap_max = 10;
  int eng_n = 4;
  int eng_m = 1;
  int eng_total = 64;
  int eng_words = 2;
  bit eng_in_frame = 1'b0;
  int eng_word = 0;
  int eng_gap = 0;
  bit eng_flip = 1'b0;
  longint eng_frame = 0;
  bit pipe_valid[WST_RD_LAT-1];
  ib_wgt_t [MACS-1:0] pipe_data[WST_RD_LAT-1];

  typedef struct {
    longint cycle;
    longint frame;
    int word;
    ib_wgt_t [MACS-1:0] data;  // what the engine multiplies with
  } read_t;

  read_t read_log[$];
  bit log_on = 1'b0;
  longint log_from = 0;

  initial begin
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < WORDS_PER_BANK; w++) begin
        for (int j = 0; j < MACS; j++) begin
          bank[b][w][j] = $urandom;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bwe_wst_rd_en <= 1'b0;
      for (int stage = 0; stage < WST_RD_LAT - 1; stage++) begin
        pipe_valid[stage] = 1'b0;
      end
    end else begin
      // Data lands WST_RD_LAT clocks after the read, and garbage otherwise.
      if (pipe_valid[WST_RD_LAT-2]) begin
        wst_bwe_rd_data <= pipe_data[WST_RD_LAT-2];
      end else begin
        for (int j = 0; j < MACS; j++) begin
          wst_bwe_rd_data[j] <= $urandom;
        end
      end
      for (int stage = WST_RD_LAT - 2; stage > 0; stage--) begin
        pipe_valid[stage] = pipe_valid[stage-1];
        pipe_data[stage]  = pipe_data[stage-1];
      end
      pipe_valid[0] = bwe_wst_rd_en;
      if (bwe_wst_rd_en) begin
        read_t entry;
        for (int j = 0; j < MACS; j++) begin
          pipe_data[0][j] = bank[gen_flags[bwe_wst_rd_beam[j]]][bwe_wst_rd_addr][j];
          entry.data[j] = (32 * int'(bwe_wst_rd_addr) + j < eng_total &&
              wst_bwe_valid[bwe_wst_rd_beam[j]]) ? pipe_data[0][j] : '0;
        end
        entry.cycle = cycle;
        entry.frame = eng_frame;
        entry.word  = int'(bwe_wst_rd_addr);
        if (log_on && cycle > log_from) begin
          read_log.push_back(entry);
        end
      end

      // The flags change at the edge that ends the frame's last read.
      if (eng_flip) begin
        eng_flip = 1'b0;
        eng_frame++;
        for (int b = 0; b < BEAM_MAX; b++) begin
          if (chance(30)) gen_flags[b] = !gen_flags[b];
          if (chance(15)) wst_bwe_valid[b] <= !wst_bwe_valid[b];
        end
        for (int i = 0; i < 4; i++) begin
          bank[$urandom_range(1)][$urandom_range(WORDS_PER_BANK-1)][$urandom_range(MACS-1)] =
              $urandom;
        end
      end

      // Next read
      bwe_wst_rd_en <= 1'b0;
      if (!eng_in_frame) begin
        if (eng_gap > 0) begin
          eng_gap--;
        end else begin
          eng_in_frame = 1'b1;
          eng_word = 0;
          eng_n = mode_n;
          eng_m = mode_m;
          eng_total = mode_k * mode_n * mode_m;
          eng_words = (eng_total + MACS - 1) / MACS;
        end
      end
      if (eng_in_frame && chance(eng_read_pct)) begin
        bwe_wst_rd_en   <= 1'b1;
        bwe_wst_rd_addr <= WORD_AW'(eng_word);
        for (int j = 0; j < MACS; j++) begin
          int index;
          index = MACS * eng_word + j;
          bwe_wst_rd_beam[j] <= index < eng_total ? BEAM_W'((index / eng_n) % eng_m) :
              BEAM_W'($urandom_range(
              BEAM_MAX - 1
          ));
        end
        eng_word++;
        if (eng_word == eng_words) begin
          eng_in_frame = 1'b0;
          eng_flip = 1'b1;
          eng_gap = $urandom_range(eng_gap_max, eng_gap_min);
        end
      end
    end
  end

  // STATE STORE TABLE PORT
  // Answers state reads after 1 to 7 clocks with a value drawn from the
  // address and the current training seed, and checks that a request is
  // held through its ack and rests for a clock after it.
  logic [31:0] table_seed = 32'h1234_5678;
  bit tst_busy = 1'b0;
  bit tst_rest = 1'b0;
  int tst_wait = 0;
  ib_tbl_req_t tst_req;
  int tst_reads = 0;
  logic [31:0] tst_answer_seed;

  function automatic logic [31:0] table_value(logic [31:0] seed_value, logic [TBL_AW-1:0] addr);
    return mix(seed_value, 32'(addr));
  endfunction

  always @(posedge clk) begin
    logic hit;
    hit = (dmp_tst_tbl_req.rd || dmp_tst_tbl_req.wr) && dmp_tst_tbl_req.id == TBL_STATE;
    tst_dmp_tbl_rsp <= '0;
    if (!rst_n) begin
      tst_busy = 1'b0;
      tst_rest = 1'b0;
    end else if (tst_busy) begin
      if (!hit || dmp_tst_tbl_req != tst_req) begin
        fail("table request dropped or changed before its ack");
      end
      if (tst_dmp_tbl_rsp.ack) begin
        tst_busy = 1'b0;
        tst_rest = 1'b1;
      end else if (tst_wait > 0) begin
        tst_wait--;
      end
    end else if (tst_rest) begin
      // The store stays busy until the request drops, so a request that
      // lingers after its ack is not taken again.
      if (hit && dmp_tst_tbl_req != tst_req) begin
        fail("new table request with no rest after an ack");
      end
      tst_rest = hit;
    end else if (hit) begin
      if (dmp_tst_tbl_req.wr) begin
        fail("state table write");
      end
      tst_busy = 1'b1;
      tst_req  = dmp_tst_tbl_req;
      tst_wait = $urandom_range(6);
      tst_reads++;
    end
    if (tst_busy && !tst_dmp_tbl_rsp.ack && tst_wait == 0) begin
      tst_dmp_tbl_rsp.ack  <= 1'b1;
      tst_dmp_tbl_rsp.data <= table_value(table_seed, tst_req.addr);
      tst_answer_seed = table_seed;
    end
  end

  // CONTROL TABLE ACCESSES
  // Host reads of the state table outside a dump, as control forwards them.
  bit ctl_on = 1'b0;
  bit ctl_wait = 1'b0;
  bit ctl_rest = 1'b0;
  longint ctl_since = 0;
  int ctl_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_wait = 1'b0;
      ctrl_tbl_req <= '0;
    end else begin
      if (dmp_ctrl_tbl_rsp.ack && !ctl_wait) begin
        fail("table ack to control with no request");
      end
      if (ctl_wait && dmp_ctrl_tbl_rsp.ack) begin
        if (dmp_ctrl_tbl_rsp.err || dmp_ctrl_tbl_rsp.data != table_value(
                tst_answer_seed, ctrl_tbl_req.addr
            )) begin
          fail($sformatf("control read of %h: %h", ctrl_tbl_req.addr, dmp_ctrl_tbl_rsp.data));
        end
        ctl_wait = 1'b0;
        ctl_rest = 1'b1;
        ctl_reads++;
        ctrl_tbl_req <= '0;
      end else if (ctl_wait && cycle - ctl_since > 40) begin
        fail("control read not answered");
        ctl_wait = 1'b0;
        ctrl_tbl_req <= '0;
      end else if (ctl_rest) begin
        ctl_rest = 1'b0;
      end else if (!ctl_wait && ctl_on && !dmp_ctrl_sdump_busy && !ctrl_dmp_sdump_start && chance(
              5
          )) begin
        ctl_wait  = 1'b1;
        ctl_since = cycle;
        ctrl_tbl_req.rd   <= 1'b1;
        ctrl_tbl_req.id   <= TBL_STATE;
        ctrl_tbl_req.addr <= TBL_AW'($urandom);
      end
    end
  end

  // WRITER
  // Takes one job at a time with random ready, random beat backpressure and
  // a done 0 to 10 clocks after the last beat, failed at a set rate. A clear
  // drops the job without a done and closes the port while it drains.
  logic [AXI_DATA_W-1:0] mem[longint];
  int job_beats[longint];
  bit job_failed[longint];
  int wr_ready_pct = 70;
  int wr_data_pct = 75;
  int wr_error_pct = 0;
  bit wr_active = 1'b0;
  longint wr_addr;
  int wr_beats;
  int wr_count;
  bit wr_error;
  int wr_tail;
  int wr_drain = 0;
  int jobs_written = 0;
  bit [2:0] expect_done = '0;
  bit expect_error = 1'b0;
  int jobs_dropped = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_active = 1'b0;
      axw_job_req_ready <= 1'b0;
      axw_job_data_ready <= 1'b0;
      axw_job_done <= 1'b0;
      axw_job_error <= 1'b0;
    end else begin
      // A writer done reaches exactly the owner of its job, one clock later.
      bit [2:0] seen;
      seen = {dmp_ctrl_sdump_done, dmp_ctrl_wdump_done, dmp_scn_done};
      if (seen != expect_done) begin
        fail($sformatf("done routing %b, expected %b", seen, expect_done));
      end
      if ((dmp_ctrl_wdump_done || dmp_ctrl_sdump_done) && dmp_ctrl_dump_error != expect_error) begin
        fail("dump error not routed");
      end
      if (!(dmp_ctrl_wdump_done || dmp_ctrl_sdump_done) && dmp_ctrl_dump_error) begin
        fail("dump error without done");
      end
      expect_done  = '0;
      expect_error = axw_job_error;
      if (axw_job_done && !ctrl_job_clear && wr_active) begin
        expect_done[region_of(wr_addr)] = 1'b1;
      end

      // This clock's handshakes
      if (job_axw_data_valid && axw_job_data_ready) begin
        if (!wr_active || wr_count >= wr_beats) begin
          fail("beat taken with no room in the job");
        end else begin
          mem[wr_addr+wr_count] = job_axw_data;
          wr_count++;
        end
      end
      if (axw_job_done) begin
        wr_active = 1'b0;
        if (!ctrl_job_clear) begin
          jobs_written++;
        end
      end
      if (job_axw_req_valid && axw_job_req_ready) begin
        wr_active = 1'b1;
        wr_addr = longint'(job_axw_req.addr);
        wr_beats = int'(job_axw_req.beats);
        wr_count = 0;
        wr_error = chance(wr_error_pct);
        wr_tail = $urandom_range(10);
        job_beats[wr_addr] = wr_beats;
        job_failed[wr_addr] = wr_error;
      end
      if (ctrl_job_clear) begin
        if (wr_active) begin
          jobs_dropped++;
        end
        wr_active = 1'b0;
        wr_drain  = $urandom_range(8);
      end else if (wr_drain > 0) begin
        wr_drain--;
      end

      // Next clock
      axw_job_done  <= 1'b0;
      axw_job_error <= 1'b0;
      clear_at_done <= 1'b0;
      if (wr_active && wr_count == wr_beats) begin
        if (wr_tail == 0) begin
          axw_job_done  <= 1'b1;
          axw_job_error <= wr_error;
          clear_at_done <= clear_on && chance(5);
        end else begin
          wr_tail--;
        end
      end
      axw_job_req_ready  <= !wr_active && wr_drain == 0 && chance(wr_ready_pct);
      axw_job_data_ready <= wr_active && wr_count < wr_beats && chance(wr_data_pct);
    end
  end

  // SCAN SOURCE
  // Streams jobs of random length at the writer through the arbiter. It may
  // offer its next job before the previous one is done, as the job port
  // allows, and a clear drops everything it has not seen completed.
  logic scan_dmp_req_valid = 1'b0;
  ib_axw_job_t scan_dmp_req = '0;
  logic scan_dmp_data_valid = 1'b0;
  logic [AXI_DATA_W-1:0] scan_dmp_data = '0;
  assign scn_dmp_req_valid = scan_dmp_req_valid;
  assign scn_dmp_req = scan_dmp_req;
  assign scn_dmp_data_valid = scan_dmp_data_valid;
  assign scn_dmp_data = scan_dmp_data;

  bit scan_on = 1'b0;
  longint scan_next_addr = SCAN_REGION;
  longint scan_open[$];  // taken, waiting for done
  longint scan_addr;
  int scan_beats;
  int scan_beat;
  int scan_state = 0;  // 0 idle, 1 request, 2 data
  int scan_done_count = 0;
  int scan_fail_count = 0;

  function automatic logic [AXI_DATA_W-1:0] scan_value(longint addr, int beat);
    logic [AXI_DATA_W-1:0] value;
    for (int word = 0; word < AXI_DATA_W / 32; word++) begin
      value[word*32+:32] = mix(32'(addr) + 32'(beat), 32'(word) + 32'hABCD);
    end
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_state = 0;
      scan_dmp_req_valid  <= 1'b0;
      scan_dmp_data_valid <= 1'b0;
    end else if (ctrl_job_clear) begin
      scan_state = 0;
      scan_open.delete();
      scan_dmp_req_valid  <= 1'b0;
      scan_dmp_data_valid <= 1'b0;
    end else begin
      bit held;
      held = 1'b0;
      if (dmp_scn_done) begin
        if (scan_open.size() == 0) begin
          fail("scan done with no job open");
        end else begin
          longint addr;
          addr = scan_open.pop_front();
          check_scan(addr, dmp_scn_error);
        end
      end else if (dmp_scn_error) begin
        fail("scan error without done");
      end
      if (scan_state == 1 && scn_dmp_req_valid && dmp_scn_req_ready) begin
        scan_dmp_req_valid <= 1'b0;
        scan_open.push_back(scan_addr);
        scan_beat  = 0;
        scan_state = 2;
      end else if (scan_state == 2) begin
        if (scn_dmp_data_valid && dmp_scn_data_ready) begin
          scan_beat++;
          if (scan_beat == scan_beats) begin
            scan_state = 0;
          end
        end else if (scn_dmp_data_valid) begin
          held = 1'b1;
        end
      end
      if (scan_state == 2 && !held) begin
        scan_dmp_data_valid <= chance(80);
        scan_dmp_data <= scan_value(scan_addr, scan_beat);
      end else if (scan_state != 2) begin
        scan_dmp_data_valid <= 1'b0;
      end
      if (scan_state == 0 && scan_on && scan_open.size() < 2 && chance(20)) begin
        scan_addr  = scan_next_addr;
        scan_beats = $urandom_range(40, 1);
        scan_next_addr += 64;
        scan_dmp_req_valid <= 1'b1;
        scan_dmp_req.addr  <= AXW_BEAT_AW'(scan_addr);
        scan_dmp_req.beats <= AXW_LEN_W'(scan_beats);
        scan_state = 1;
      end
    end
  end

  task automatic check_scan(longint addr, bit error_flag);
    if (!job_beats.exists(addr)) begin
      fail($sformatf("scan job %h done but never taken", addr));
      return;
    end
    for (int beat = 0; beat < job_beats[addr]; beat++) begin
      if (!mem.exists(addr + beat) || mem[addr+beat] != scan_value(addr, beat)) begin
        fail($sformatf("scan job %h beat %0d", addr, beat));
        break;
      end
    end
    if (error_flag != job_failed[addr]) begin
      fail($sformatf("scan job %h error %0d, writer said %0d", addr, error_flag, job_failed[addr]));
    end
    scan_done_count++;
    if (error_flag) begin
      scan_fail_count++;
    end
  endtask

  // WEIGHT DUMPS
  // A dumped word must be one the engine read after the start, in word
  // order, with invalid beams as zero.
  bit wd_open = 1'b0;  // started, done not yet seen
  longint wd_base;
  longint wd_start;
  longint wd_start_frame;
  longint wd_end_frame;
  int wd_total;
  int wd_words;
  int wd_checked = 0;
  int wd_aborted = 0;
  bit wd_result_seen = 1'b0;

  task automatic start_weight_dump();
    wd_base  = WEIGHT_REGION + longint'(wd_checked + wd_aborted) * 2048;
    wd_total = mode_k * mode_n * mode_m;
    wd_words = (wd_total + MACS - 1) / MACS;
    ctrl_dmp_wdump_base  <= JOB_AW'(wd_base);
    ctrl_dmp_wdump_start <= 1'b1;
    read_log.delete();
    log_from = cycle;
    log_on = 1'b1;
    wd_open = 1'b1;
    wd_result_seen = 1'b0;
    wd_start = cycle;
    wd_start_frame = eng_frame;
    @(posedge clk);
    ctrl_dmp_wdump_start <= 1'b0;
  endtask

  task automatic check_weight_dump(bit error_flag);
    int from;
    if (!job_beats.exists(wd_base) || job_beats[wd_base] != wd_total / WGT_PER_BEAT) begin
      fail($sformatf("weight dump job at %h has the wrong length", wd_base));
      return;
    end
    if (error_flag != job_failed[wd_base]) begin
      fail("weight dump error flag");
    end
    from = 0;
    for (int w = 0; w < wd_words; w++) begin
      int found;
      found = -1;
      for (int r = from; r < read_log.size() && found < 0; r++) begin
        bit same;
        if (read_log[r].word != w) continue;
        same = 1'b1;
        for (int j = 0; j < MACS && MACS * w + j < wd_total; j++) begin
          logic [AXI_DATA_W-1:0] beat;
          beat = mem[wd_base+(MACS*w+j)/WGT_PER_BEAT];
          if (beat[32*((MACS*w+j)%WGT_PER_BEAT)+:32] != read_log[r].data[j]) begin
            same = 1'b0;
          end
        end
        if (same) found = r;
      end
      if (found < 0) begin
        fail($sformatf(
             "weight dump word %0d of %0d matches no engine read after word %0d", w, wd_words, w - 1
             ));
        return;
      end
      from = found + 1;
    end
    wd_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (dmp_ctrl_wdump_done && !wd_open) begin
        fail("weight dump done with no dump open");
      end
      if (ctrl_job_clear && wd_open) begin
        wd_open = 1'b0;
        wd_aborted++;
        log_on = 1'b0;
      end else if (dmp_ctrl_wdump_done) begin
        wd_open = 1'b0;
        log_on = 1'b0;
        wd_end_frame = eng_frame;
        check_weight_dump(dmp_ctrl_dump_error);
        wd_result_seen = 1'b1;
      end
    end
  end

  // STATE DUMPS
  // The expected beats follow the entry order of the interface: per bin the
  // exponent and trace entry, then rows 0 to N - 1 from the diagonal out.
  bit sd_open = 1'b0;
  longint sd_base;
  int sd_n;
  int sd_k;
  int sd_checked = 0;
  int sd_aborted = 0;

  function automatic logic [TBL_AW-1:0] table_addr(int bin, int row, int col, int word);
    logic [TBL_AW-1:0] addr;
    addr = '0;
    addr[TBL_WORD_W-1:0] = TBL_WORD_W'(word);
    addr[TBL_COL_LSB+:ELEM_W] = ELEM_W'(col);
    addr[TBL_ROW_LSB+:ELEM_W] = ELEM_W'(row);
    addr[TBL_BIN_LSB+:BIN_W] = BIN_W'(bin);
    return addr;
  endfunction

  task automatic start_state_dump();
    sd_base = state_region + longint'(sd_checked + sd_aborted) * 32'h8000;
    sd_n = mode_n;
    sd_k = mode_k;
    table_seed <= $urandom;
    ctrl_dmp_sdump_base <= JOB_AW'(sd_base);
    ctrl_dmp_sdump_start <= 1'b1;
    sd_open = 1'b1;
    @(posedge clk);
    ctrl_dmp_sdump_start <= 1'b0;
  endtask

  task automatic check_state_dump(bit error_flag);
    int beat;
    int per_bin;
    per_bin = 1 + sd_n * (sd_n + 1) / 2;
    if (!job_beats.exists(sd_base) || job_beats[sd_base] != sd_k * per_bin) begin
      fail($sformatf("state dump job at %h has the wrong length", sd_base));
      return;
    end
    if (error_flag != job_failed[sd_base]) begin
      fail("state dump error flag");
    end
    beat = 0;
    for (int bin = 0; bin < sd_k; bin++) begin
      for (int entry = -1; entry < sd_n * (sd_n + 1) / 2; entry++) begin
        int row;
        int col;
        logic [AXI_DATA_W-1:0] want;
        if (entry < 0) begin
          row = 1;
          col = 0;
        end else begin
          int left;
          left = entry;
          row  = 0;
          while (left >= sd_n - row) begin
            left -= sd_n - row;
            row++;
          end
          col = row + left;
        end
        for (int word = 0; word < 4; word++) begin
          want[32*word+:32] = table_value(table_seed, table_addr(bin, row, col, word));
        end
        if (mem[sd_base+beat] !== want) begin
          fail($sformatf("state dump beat %0d (bin %0d row %0d col %0d)", beat, bin, row, col));
          return;
        end
        beat++;
      end
    end
    sd_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (dmp_ctrl_sdump_done && !sd_open) begin
        fail("state dump done with no dump open");
      end
      if (ctrl_job_clear && sd_open) begin
        sd_open = 1'b0;
        sd_aborted++;
      end else if (dmp_ctrl_sdump_done) begin
        sd_open = 1'b0;
        check_state_dump(dmp_ctrl_dump_error);
      end
    end
  end

  // CLEARS
  bit clear_on = 1'b0;
  int clears = 0;

  always @(posedge clk) begin
    if (rst_n && clear_on && !ctrl_job_clear && chance(1) && chance(10)) begin
      int hold;
      hold = chance(50) ? 1 : $urandom_range(30, 2);
      clears++;
      clear_level <= 1'b1;
      repeat (hold) @(posedge clk);
      clear_level <= 1'b0;
    end
  end

  bit clear_prev = 1'b0;

  always @(posedge clk) begin
    clear_prev <= ctrl_job_clear;
    if (rst_n && clear_prev) begin
      if (dmp_ctrl_wdump_busy) begin
        fail("weight dump busy after a clear");
      end
      if (job_axw_req_valid) begin
        fail("job offered in the clock after a clear");
      end
    end
  end

  // TEST SEQUENCES
  task automatic wait_idle();
    while (wd_open || sd_open || dmp_ctrl_wdump_busy || dmp_ctrl_sdump_busy) @(posedge clk);
  endtask

  task automatic settle_mode(bit state_legal);
    longint frame;
    wait_idle();
    pick_mode(state_legal);
    @(posedge clk);
    frame = eng_frame;
    while (eng_frame < frame + 2) @(posedge clk);
  endtask

  task automatic run_weight();
    for (int round = 0; round < 12; round++) begin
      longint frames;
      settle_mode(1'b0);
      wr_data_pct  = (round % 3 == 0) ? 100 : $urandom_range(95, 30);
      wr_ready_pct = (round % 3 == 0) ? 100 : 60;
      eng_gap_min  = (round % 3 == 0) ? 8 : 0;
      eng_gap_max  = $urandom_range(20, eng_gap_min);
      eng_read_pct = (round % 2 == 0) ? 100 : $urandom_range(95, 50);
      start_weight_dump();
      while (wd_open) @(posedge clk);
      // With the writer always ready the dump needs at most one frame a word,
      // and the frame in progress at the start may be of no use.
      frames = wd_end_frame - wd_start_frame;
      if (round % 3 == 0 && frames > wd_words + 1) begin
        fail($sformatf("weight dump of %0d words took %0d frames", wd_words, frames));
      end
      $display("weight dump N %0d K %0d M %0d: %0d words over %0d frames", mode_n, mode_k, mode_m,
               wd_words, frames);
    end
  endtask

  task automatic run_state();
    ctl_on = 1'b1;
    for (int round = 0; round < 8; round++) begin
      settle_mode(1'b1);
      wr_data_pct = $urandom_range(100, 40);
      repeat ($urandom_range(200)) @(posedge clk);
      start_state_dump();
      while (sd_open) @(posedge clk);
      $display("state dump N %0d K %0d: %0d beats", sd_n, sd_k, sd_k * (1 + sd_n * (sd_n + 1) / 2));
    end
    repeat (200) @(posedge clk);
    if (ctl_reads < 20) begin
      fail($sformatf("only %0d control reads", ctl_reads));
    end
  endtask

  // Scan jobs run all the time while both dumps start at random points of
  // each round, with failed jobs and optionally clears.
  task automatic run_mixed(int rounds);
    scan_on = 1'b1;
    ctl_on = 1'b1;
    wr_error_pct = 15;
    for (int round = 0; round < rounds; round++) begin
      settle_mode(1'b1);
      wr_data_pct = $urandom_range(100, 50);
      fork
        begin
          repeat ($urandom_range(300)) @(posedge clk);
          if (!dmp_ctrl_wdump_busy) start_weight_dump();
        end
        begin
          repeat ($urandom_range(300)) @(posedge clk);
          if (!dmp_ctrl_sdump_busy) start_state_dump();
        end
      join
      while (wd_open || sd_open) @(posedge clk);
    end
    scan_on = 1'b0;
    while (scan_open.size() != 0 || scan_state != 0) @(posedge clk);
    repeat (100) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "weight";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("state_region=%h", state_region));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    case (test_name)
      "weight": run_weight();
      "state":  run_state();
      "mixed":  run_mixed(10);
      "clear": begin
        clear_on = 1'b1;
        run_mixed(40);
        clear_on = 1'b0;
        // Dumps after the last clear must still come out whole.
        run_mixed(3);
        if (clears < 5 || wd_aborted + sd_aborted < 2) begin
          fail($sformatf("only %0d clears and %0d aborted dumps", clears, wd_aborted + sd_aborted));
        end
      end
      default:  fail({"unknown test ", test_name});
    endcase
    $display(
        "weight dumps %0d (%0d aborted), state dumps %0d (%0d aborted), scan jobs %0d (%0d failed), writer jobs %0d (%0d dropped), control reads %0d, clears %0d",
        wd_checked, wd_aborted, sd_checked, sd_aborted, scan_done_count, scan_fail_count,
        jobs_written, jobs_dropped, ctl_reads, clears);
    if (test_name != "state" && wd_checked == 0) fail("no weight dump checked");
    if (test_name != "weight" && sd_checked == 0) fail("no state dump checked");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
