module tb_sfb;
  import ib_pkg::*;

  localparam int unsigned FIELDS = 3 + 4 * BEAM_MAX;  // sof, gen, flag, y and x of every beam
  localparam int unsigned RECON_BOUND = 16;  // LSB of 2^-15
  localparam longint WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctrl_dp_clear = 1'b0;
  ib_mode_t [1:0] ctrl_mode;
  ib_tbl_req_t ctrl_tbl_req;
  ib_tbl_rsp_t sfb_ctrl_tbl_rsp;
  logic bwe_sfb_valid = 1'b0;
  ib_bpr_t bwe_sfb_beat;
  ib_pair_t [BEAM_MAX-1:0] bwe_sfb_data;
  logic sfb_egr_valid;
  ib_osm_t sfb_egr_beat;
  ib_out_t [BEAM_MAX-1:0] sfb_egr_data;

  always #1 clk = ~clk;

  ib_sfb dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_tbl_req(ctrl_tbl_req),
      .sfb_ctrl_tbl_rsp(sfb_ctrl_tbl_rsp),
      .bwe_sfb_valid(bwe_sfb_valid),
      .bwe_sfb_beat(bwe_sfb_beat),
      .bwe_sfb_data(bwe_sfb_data),
      .sfb_egr_valid(sfb_egr_valid),
      .sfb_egr_beat(sfb_egr_beat),
      .sfb_egr_data(sfb_egr_data)
  );

  string build;
  bit full_rate;
  longint cycle = 0;
  int errors = 0;
  int expect_words[$];
  int expected_count;
  int received = 0;
  int recon_max = 0;
  int recon_checked = 0;
  int outq_peak = 0;
  int bubbles = 0;
  int frames_in = 0;
  longint frame15_end = -1;
  longint first_out = -1;
  bit current_gen;
  bit current_seen;
  int table_shadow[2][PROTO_MAX];

  task automatic fail(string text);
    errors++;
    if (errors <= 10) $display("MISMATCH at cycle %0d: %s", cycle, text);
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d of %0d outputs seen", cycle, received,
               expected_count);
      $finish;
    end
  end

  // OUTPUT MONITOR
  always @(posedge clk) begin
    if (rst_n && int'(dut.outq_count) > outq_peak) outq_peak = int'(dut.outq_count);
    if (rst_n && !sfb_egr_valid && !ctrl_dp_clear && int'(dut.outq_count) > 3) bubbles++;
    if (rst_n && bwe_sfb_valid && bwe_sfb_beat.last) begin
      if (frames_in == 2 * TAPS - 1) frame15_end = cycle;
      frames_in++;
    end
    if (rst_n && sfb_egr_valid && first_out < 0) first_out = cycle;
    if (rst_n && sfb_egr_valid) begin
      if (received >= expected_count) begin
        fail($sformatf("unexpected output %0d", received));
      end else begin
        int base;
        base = received * FIELDS;
        if (sfb_egr_beat.sof !== expect_words[base][0] || sfb_egr_beat.gen !== expect_words[base+1][0])
          fail($sformatf(
               "sample %0d sof/gen %0d/%0d expected %0d/%0d",
               received,
               sfb_egr_beat.sof,
               sfb_egr_beat.gen,
               expect_words[base],
               expect_words[base+1]
               ));
        for (int beam = 0; beam < BEAM_MAX; beam++) begin
          int want_re, want_im;
          want_re = expect_words[base+3+2*beam];
          want_im = expect_words[base+4+2*beam];
          if (int'(sfb_egr_data[beam].re) != want_re || int'(sfb_egr_data[beam].im) != want_im)
            fail($sformatf(
                 "sample %0d beam %0d y (%0d,%0d) expected (%0d,%0d)",
                 received,
                 beam,
                 int'(sfb_egr_data[beam].re),
                 int'(sfb_egr_data[beam].im),
                 want_re,
                 want_im
                 ));
          if (expect_words[base+2] != 0) begin
            int x_re, x_im, diff;
            x_re = expect_words[base+3+2*BEAM_MAX+2*beam];
            x_im = expect_words[base+4+2*BEAM_MAX+2*beam];
            diff = x_re - int'(sfb_egr_data[beam].re);
            if (diff < 0) diff = -diff;
            if (diff > recon_max) recon_max = diff;
            diff = x_im - int'(sfb_egr_data[beam].im);
            if (diff < 0) diff = -diff;
            if (diff > recon_max) recon_max = diff;
          end
        end
        if (expect_words[base+2] != 0) recon_checked++;
      end
      if (sfb_egr_beat.gen == current_gen) current_seen = 1'b1;
      received++;
    end
  end

  // TABLE PORT
  // Requests are held until the ack, as the control unit does.
  task automatic table_access(bit write, bit bank, int index, int data, output int rdata);
    int wait_count;
    @(negedge clk);
    ctrl_tbl_req = '0;
    ctrl_tbl_req.wr = write;
    ctrl_tbl_req.rd = !write;
    ctrl_tbl_req.id = TBL_SFB_PROTO;
    ctrl_tbl_req.bank = bank;
    ctrl_tbl_req.addr = TBL_AW'(index);
    ctrl_tbl_req.data = TBL_DW'(data);
    wait_count = 0;
    do begin
      @(posedge clk);
      wait_count++;
    end while (!sfb_ctrl_tbl_rsp.ack && wait_count < 8);
    if (!sfb_ctrl_tbl_rsp.ack || wait_count > 4)
      fail($sformatf("table access %0d took %0d clocks", index, wait_count));
    rdata = int'(sfb_ctrl_tbl_rsp.data);
    if (sfb_ctrl_tbl_rsp.err) fail("table access returned err");
    @(negedge clk);
    ctrl_tbl_req = '0;
    @(posedge clk);
    if (sfb_ctrl_tbl_rsp.ack) fail("second ack for one request");
  endtask

  task automatic foreign_request(int index);
    @(negedge clk);
    ctrl_tbl_req = '0;
    ctrl_tbl_req.wr = 1'b1;
    ctrl_tbl_req.id = (index % 2 == 0) ? TBL_AFB_PROTO : TBL_CAL;
    ctrl_tbl_req.addr = TBL_AW'(index);
    ctrl_tbl_req.data = 32'hDEAD;
    repeat (5) begin
      @(posedge clk);
      if (sfb_ctrl_tbl_rsp.ack) fail("acknowledged another table's request");
    end
    @(negedge clk);
    ctrl_tbl_req = '0;
  endtask

  bit load_busy = 1'b0;
  bit load_bank;
  int load_k_log2;

  always begin
    wait (load_busy);
    begin
      int fd, value, rdata, size;
      fd = $fopen($sformatf("%s/g_%0d.txt", build, load_k_log2), "r");
      if (fd == 0) begin
        $display("TEST FAILED: cannot open table file");
        $finish;
      end
      size = 8 << load_k_log2;
      for (int index = 0; index < size; index++) begin
        void'($fscanf(fd, "%d", value));
        table_shadow[load_bank][index] = value;
        table_access(1'b1, load_bank, index, value, rdata);
        if (index % 97 == 13) foreign_request(index);
      end
      $fclose(fd);
    end
    load_busy = 1'b0;
  end

  // STIMULUS
  task automatic idle_clock();
    @(negedge clk);
    bwe_sfb_valid = 1'b0;
  endtask

  initial begin
    int fd, value, code, pair;
    string kind;
    if (!$value$plusargs("build=%s", build)) build = ".";
    full_rate = $test$plusargs("full_rate");

    fd = $fopen({build, "/expect.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no expect.txt");
      $finish;
    end
    while ($fscanf(fd, "%d", value) == 1) expect_words.push_back(value);
    $fclose(fd);
    expected_count = expect_words.size() / FIELDS;

    ctrl_mode = '0;
    for (int gen = 0; gen < 2; gen++) begin
      ctrl_mode[gen].n_elem   = 5'd2;
      ctrl_mode[gen].k_log2   = 3'd4;
      ctrl_mode[gen].m_beams  = 4'd8;
      ctrl_mode[gen].p_period = 13'd1;
      ctrl_mode[gen].r_decim  = 13'd1;
    end
    ctrl_tbl_req = '0;
    bwe_sfb_beat = '0;
    bwe_sfb_data = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    fd   = $fopen({build, "/stim.txt"}, "r");
    pair = 0;
    while (1) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      case (kind)
        "T": begin
          int bank;
          void'($fscanf(fd, "%d %d", bank, load_k_log2));
          load_bank = bank[0];
          load_busy = 1'b1;
        end
        "L": begin
          idle_clock();
          while (load_busy) idle_clock();
        end
        "V": begin
          int bank, index, rdata;
          void'($fscanf(fd, "%d %d", bank, index));
          idle_clock();
          table_access(1'b0, bank[0], index, 0, rdata);
          if (rdata != table_shadow[bank[0]][index])
            fail($sformatf(
                 "table read bank %0d index %0d gave %0d expected %0d",
                 bank,
                 index,
                 rdata,
                 table_shadow[bank[0]][index]
                 ));
        end
        "M": begin
          int gen, k_log2, beams, bank;
          void'($fscanf(fd, "%d %d %d %d", gen, k_log2, beams, bank));
          ctrl_mode[gen].k_log2 = KLOG_W'(k_log2);
          ctrl_mode[gen].m_beams = MCNT_W'(beams);
          ctrl_mode[gen].tbl_sel = bank[0];
          current_gen = gen[0];
          current_seen = 1'b0;
        end
        "B": begin
          int gap, gen, rot, last;
          void'($fscanf(fd, "%d %d %d %d", gap, gen, rot, last));
          repeat (gap) idle_clock();
          @(negedge clk);
          bwe_sfb_valid = 1'b1;
          bwe_sfb_beat = '0;
          bwe_sfb_beat.tag.sof = pair == 0;
          bwe_sfb_beat.tag.gen = gen[0];
          bwe_sfb_beat.tag.rot = rot[0];
          bwe_sfb_beat.pair = PAIR_W'(pair);
          bwe_sfb_beat.last = last[0];
          for (int beam = 0; beam < BEAM_MAX; beam++) begin
            for (int half = 0; half < 2; half++) begin
              int re, im;
              void'($fscanf(fd, "%d %d", re, im));
              bwe_sfb_data[beam][half].re = DP_W'(re);
              bwe_sfb_data[beam][half].im = DP_W'(im);
            end
          end
          pair = last ? 0 : pair + 1;
        end
        "R": begin
          int waited;
          waited = 0;
          idle_clock();
          while (!current_seen) begin
            idle_clock();
            waited++;
          end
          if (full_rate && waited != 0)
            fail($sformatf("mode change waited %0d clocks for rule 11 at full rate", waited));
        end
        "W": begin
          int count;
          void'($fscanf(fd, "%d", count));
          idle_clock();
          while (received < count) idle_clock();
          repeat (200) idle_clock();
        end
        "C": begin
          @(negedge clk);
          bwe_sfb_valid = 1'b0;
          ctrl_dp_clear = 1'b1;
          @(negedge clk);
          ctrl_dp_clear = 1'b0;
          repeat (3) idle_clock();
        end
        "E": break;
        default: begin
          $display("TEST FAILED: bad stimulus token %s", kind);
          $finish;
        end
      endcase
    end
    $fclose(fd);
    repeat (3000) idle_clock();

    if (received != expected_count)
      fail($sformatf("%0d outputs, expected %0d", received, expected_count));
    if (recon_max > RECON_BOUND) fail($sformatf("reconstruction error %0d LSB", recon_max));
    $display("outputs %0d, reconstruction checked on %0d samples, max error %0d LSB", received,
             recon_checked, recon_max);
    $display("peak output queue occupancy %0d", outq_peak);
    $display("latency from the last beat of frame 15 to sample 0: %0d clocks",
             first_out - frame15_end);
    $display("clocks without output while samples were queued: %0d", bubbles);
    if (full_rate && bubbles > 16) fail("output fell behind one sample a clock");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
