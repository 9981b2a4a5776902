`timescale 1ns / 1ps

module tb_bwe;
  import ib_pkg::*;

  localparam int unsigned WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  logic ctrl_dp_clear = 1'b0;
  ib_mode_t [1:0] ctrl_mode;
  logic ctn_bwe_valid = 1'b0;
  ib_ctb_t ctn_bwe_beat;
  ib_pair_t [LANES-1:0] ctn_bwe_data;
  logic bwe_wst_rd_en;
  logic [WORD_AW-1:0] bwe_wst_rd_addr;
  logic [MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam;
  ib_wgt_t [MACS-1:0] wst_bwe_rd_data;
  logic bwe_wst_frame;
  logic bwe_wst_commit;
  logic bwe_wst_mode_change;
  logic [BEAM_MAX-1:0] wst_bwe_gen;
  logic [BEAM_MAX-1:0] wst_bwe_valid;
  logic bwe_sfb_valid;
  ib_bpr_t bwe_sfb_beat;
  ib_pair_t [BEAM_MAX-1:0] bwe_sfb_data;

  ib_bwe u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctn_bwe_valid(ctn_bwe_valid),
      .ctn_bwe_beat(ctn_bwe_beat),
      .ctn_bwe_data(ctn_bwe_data),
      .bwe_wst_rd_en(bwe_wst_rd_en),
      .bwe_wst_rd_addr(bwe_wst_rd_addr),
      .bwe_wst_rd_beam(bwe_wst_rd_beam),
      .wst_bwe_rd_data(wst_bwe_rd_data),
      .bwe_wst_frame(bwe_wst_frame),
      .bwe_wst_commit(bwe_wst_commit),
      .bwe_wst_mode_change(bwe_wst_mode_change),
      .wst_bwe_valid(wst_bwe_valid),
      .bwe_sfb_valid(bwe_sfb_valid),
      .bwe_sfb_beat(bwe_sfb_beat),
      .bwe_sfb_data(bwe_sfb_data)
  );

  // WEIGHTS
  // Either a plain two-bank memory whose flags follow the frame list, or the
  // weight store itself, loaded by back door and driven by commits.
  logic [31:0] bank0[WORDS_PER_BANK * MACS];
  logic [31:0] bank1[WORDS_PER_BANK * MACS];
  logic [7:0] flag_gen[$];
  logic [7:0] flag_valid[$];
  int flag_commit[$];
  int flag_change[$];
  int errors = 0;
  int frames_seen = 0;
  int reads_in_frame = 0;
  int words_expected = 0;
  logic [7:0] mode_words[2];
  int frame_gen_q[$];
  int flags_taken = 0;
  bit skip_count = 0;
  bit ignore_out = 0;

  logic [7:0] flag_next[$];
  logic [7:0] store_gen;
  logic [7:0] store_valid;
  logic [7:0] commit_mask = '0;
  logic ctrl_wst_commit = 1'b0;
  bit store_check = 0;
  bit first_commit = 0;  // commits the first mask once, ahead of the frames

`ifndef WITH_WST
  ib_wgt_t [MACS-1:0] rd_word_q;
  logic [BEAM_MAX-1:0] stand_gen = '0;
  logic [BEAM_MAX-1:0] stand_valid = '0;

  assign wst_bwe_gen   = stand_gen;
  assign wst_bwe_valid = stand_valid;

  always_ff @(posedge clk) begin
    for (int j = 0; j < MACS; j++) begin
      rd_word_q[j] <= wst_bwe_gen[bwe_wst_rd_beam[j]] ? bank1[int'(bwe_wst_rd_addr) * MACS + j]
                                                       : bank0[int'(bwe_wst_rd_addr) * MACS + j];
    end
    wst_bwe_rd_data <= rd_word_q;
  end
`else
  ib_tbl_rsp_t wst_ctrl_tbl_rsp;

  ib_wst u_wst (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_tbl_req('0),
      .wst_ctrl_tbl_rsp(wst_ctrl_tbl_rsp),
      .ctrl_wst_prepare(1'b0),
      .ctrl_wst_commit(ctrl_wst_commit),
      .ctrl_wst_commit_mask(commit_mask),
      .ctrl_wst_layout('0),
      .ctrl_wst_freeze('0),
      .ctrl_wst_override('1),
      .wst_ctrl_ready(),
      .wst_ctrl_valid(),
      .wst_ctrl_gen(),
      .wst_ctrl_layout_ready(),
      .wst_ctrl_commit_seen(),
      .slv_wst_wr_valid(1'b0),
      .slv_wst_wr_beam('0),
      .slv_wst_wr_bin('0),
      .slv_wst_wr_elem('0),
      .slv_wst_wr_data('0),
      .slv_wst_done(1'b0),
      .slv_wst_done_mask('0),
      .bwe_wst_rd_en(bwe_wst_rd_en),
      .bwe_wst_rd_addr(bwe_wst_rd_addr),
      .bwe_wst_rd_beam(bwe_wst_rd_beam),
      .wst_bwe_rd_data(wst_bwe_rd_data),
      .bwe_wst_frame(bwe_wst_frame),
      .bwe_wst_commit(bwe_wst_commit),
      .bwe_wst_mode_change(bwe_wst_mode_change),
      .wst_bwe_gen(wst_bwe_gen),
      .wst_bwe_valid(wst_bwe_valid)
  );

  // The store takes reset at the first rising edge, where its random write
  // enables can still write a whole word. Load after that edge, and check the
  // banks again when rst_n rises.
  for (genvar bank = 0; bank < 2; bank++) begin : g_load
    for (genvar slot = 0; slot < MACS; slot++) begin : g_slot
      initial begin
        @(posedge clk);
        @(negedge clk);
        for (int word = 0; word < WORDS_PER_BANK; word++) begin
          u_wst.g_bank[bank].g_pair[slot/2].u_ram.mem[word][slot%2*32+:32] =
              bank == 0 ? bank0[word * MACS + slot] : bank1[word * MACS + slot];
        end
      end

      initial begin
        @(posedge rst_n);
        for (int word = 0; word < WORDS_PER_BANK; word++) begin
          logic [31:0] loaded;
          loaded = bank == 0 ? bank0[word*MACS+slot] : bank1[word*MACS+slot];
          if (u_wst.g_bank[bank].g_pair[slot/2].u_ram.mem[word][slot%2*32+:32] !== loaded) begin
            if (errors < 10) begin
              $display("%t bank %0d word %0d slot %0d changed during reset", $time, bank, word,
                       slot);
            end
            errors++;
          end
        end
      end
    end
  end

`endif

  // READ AND FRAME PROTOCOL
  // A read in the clock of a frame pulse still belongs to the old frame. With
  // the weight store, the flags of a new frame are compared one clock after
  // its edge, and the commit for the next frame is marked then.
  always @(posedge clk) begin
    if (rst_n) begin
      ctrl_wst_commit <= store_check || first_commit;
      if (store_check) begin
        if (wst_bwe_gen != store_gen || wst_bwe_valid != store_valid) begin
          if (errors < 10) begin
            $display("%t store flags gen %02h valid %02h, expected %02h %02h", $time, wst_bwe_gen,
                     wst_bwe_valid, store_gen, store_valid);
          end
          errors++;
        end
        store_check = 0;
      end
      if (bwe_wst_rd_en) begin
        if (frames_seen == 0 || bwe_wst_rd_addr != WORD_AW'(reads_in_frame)) begin
          if (errors < 10) begin
            $display("%t read of word %0d, expected word %0d of frame %0d", $time, bwe_wst_rd_addr,
                     reads_in_frame, frames_seen - 1);
          end
          errors++;
        end
        reads_in_frame++;
      end
      if (bwe_wst_frame) begin
        if (frames_seen > 0 && !skip_count && reads_in_frame != words_expected) begin
          if (errors < 10) begin
            $display("%t frame %0d ended after %0d reads, expected %0d", $time, frames_seen - 1,
                     reads_in_frame, words_expected);
          end
          errors++;
        end
        if (flag_gen.size() == 0) begin
          $display("%t frame pulse with no frame left", $time);
          errors++;
        end else begin
          if (bwe_wst_commit != flag_commit[0][0] || bwe_wst_mode_change != flag_change[0][0]) begin
            if (errors < 10) begin
              $display("%t frame %0d commit %0b change %0b, expected %0d %0d", $time, frames_seen,
                       bwe_wst_commit, bwe_wst_mode_change, flag_commit[0], flag_change[0]);
            end
            errors++;
          end
`ifndef WITH_WST
          stand_gen   <= flag_gen.pop_front();
          stand_valid <= flag_valid.pop_front();
`else
          store_gen   = flag_gen.pop_front();
          store_valid = flag_valid.pop_front();
          commit_mask <= flag_next.pop_front();
          store_check = 1;
`endif
          void'(flag_commit.pop_front());
          void'(flag_change.pop_front());
          words_expected = frame_gen_q.pop_front();
          flags_taken++;
        end
        skip_count = 0;
        frames_seen++;
        reads_in_frame = 0;
      end
    end
  end

  // OUTPUT CHECK
  int exp_total;
  int exp_index = 0;
  int exp_fd;
  int cycles = 0;

  task automatic check_beat();
    int sof, gen, commit, rot, pair, last;
    int   value;
    logic mismatch;
    void'($fscanf(exp_fd, "%d %d %d %d %d %d", sof, gen, commit, rot, pair, last));
    mismatch = bwe_sfb_beat.tag.sof != 1'(sof) || bwe_sfb_beat.tag.gen != 1'(gen)
        || bwe_sfb_beat.tag.commit != 1'(commit) || bwe_sfb_beat.tag.rot != 1'(rot)
        || bwe_sfb_beat.pair != PAIR_W'(pair) || bwe_sfb_beat.last != 1'(last);
    if (mismatch && errors < 10) begin
      $display(
          "%t beat %0d tag/pair mismatch: seen sof %0b gen %0b commit %0b rot %0b pair %0d last %0b",
          $time, exp_index, bwe_sfb_beat.tag.sof, bwe_sfb_beat.tag.gen, bwe_sfb_beat.tag.commit,
          bwe_sfb_beat.tag.rot, bwe_sfb_beat.pair, bwe_sfb_beat.last);
    end
    for (int b = 0; b < BEAM_MAX; b++) begin
      for (int h = 0; h < 2; h++) begin
        int re, im;
        void'($fscanf(exp_fd, "%h %h", re, im));
        if (bwe_sfb_data[b][h].re != DP_W'(re) || bwe_sfb_data[b][h].im != DP_W'(im)) begin
          if (errors < 10 && !mismatch) begin
            $display("%t beat %0d (pair %0d) beam %0d half %0d: seen %05h %05h expected %05h %05h",
                     $time, exp_index, pair, b, h, bwe_sfb_data[b][h].re, bwe_sfb_data[b][h].im,
                     DP_W'(re), DP_W'(im));
          end
          mismatch = 1'b1;
        end
      end
    end
    if (mismatch) begin
      errors++;
    end
    exp_index++;
  endtask

  always @(posedge clk) begin
    cycles++;
    if (rst_n && bwe_sfb_valid && !ignore_out) begin
      if (exp_index >= exp_total) begin
        $display("%t unexpected beat after %0d", $time, exp_total);
        errors++;
      end else begin
        check_beat();
      end
    end
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog at %0d outputs of %0d", exp_index, exp_total);
      $finish;
    end
  end

  // STIMULUS
  string build;
  int stim_fd;
  int peak_fill = 0;
  int peak_zring = 0;
  int max_fill;

  always @(posedge clk) begin
    if (rst_n && int'(u_dut.in_count) > peak_fill) begin
      peak_fill = int'(u_dut.in_count);
    end
    if (rst_n) begin
      int zring_fill;
      zring_fill = (int'(u_dut.u_out.zr_wr_q) - int'(u_dut.u_out.zr_rd_q)) &
          ((1 << $bits(u_dut.u_out.zr_wr_q)) - 1);
      if (zring_fill > peak_zring) begin
        peak_zring = zring_fill;
      end
    end
  end

  task automatic drive();
    string kind;
    int gen, n_elem, k_log2, m_beams, wait_count, idle;
    int sof, commit, rot, pair, slot, last, lane_en;
    while (!$feof(
        stim_fd
    )) begin
      if ($fscanf(stim_fd, "%s", kind) != 1) begin
        break;
      end
      if (kind == "E") begin
        break;
      end else if (kind == "M") begin
        void'($fscanf(stim_fd, "%d %d %d %d %d", gen, n_elem, k_log2, m_beams, wait_count));
        if (exp_index < wait_count) begin
          ctn_bwe_valid <= 1'b0;
          while (exp_index < wait_count) begin
            @(posedge clk);
          end
        end
        ctrl_mode[gen].n_elem  <= NCNT_W'(n_elem);
        ctrl_mode[gen].k_log2  <= KLOG_W'(k_log2);
        ctrl_mode[gen].m_beams <= MCNT_W'(m_beams);
      end else if (kind == "W") begin
        void'($fscanf(stim_fd, "%d", wait_count));
        ctn_bwe_valid <= 1'b0;
        @(posedge clk);
        while (exp_index < wait_count) begin
          @(posedge clk);
        end
      end else if (kind == "P") begin
        ignore_out = 1;
      end else if (kind == "C" || kind == "R") begin
        // soft or hard reset, then drop the flags of the cut frame
        void'($fscanf(stim_fd, "%d", wait_count));
        ctn_bwe_valid <= 1'b0;
        repeat (6) @(posedge clk);
        if (kind == "C") begin
          ctrl_dp_clear <= 1'b1;
        end else begin
          rst_n <= 1'b0;
        end
        @(posedge clk);
        ctrl_dp_clear <= 1'b0;
        rst_n <= 1'b1;
        @(posedge clk);
        ignore_out = 0;
        skip_count = 1;
        while (flags_taken < wait_count) begin
          void'(flag_gen.pop_front());
          void'(flag_valid.pop_front());
          void'(flag_commit.pop_front());
          void'(flag_change.pop_front());
          void'(frame_gen_q.pop_front());
          flags_taken++;
        end
      end else if (kind == "I") begin
        void'($fscanf(stim_fd, "%d", idle));
        ctn_bwe_valid <= 1'b0;
        repeat (idle) @(posedge clk);
      end else begin
        void'($fscanf(
            stim_fd,
            "%d %d %d %d %d %d %d %d %d",
            idle,
            sof,
            gen,
            commit,
            rot,
            pair,
            slot,
            last,
            lane_en
        ));
        if (idle > 0) begin
          ctn_bwe_valid <= 1'b0;
          repeat (idle) @(posedge clk);
        end
        ctn_bwe_valid <= 1'b1;
        ctn_bwe_beat.tag.sof <= 1'(sof);
        ctn_bwe_beat.tag.gen <= 1'(gen);
        ctn_bwe_beat.tag.commit <= 1'(commit);
        ctn_bwe_beat.tag.rot <= 1'(rot);
        ctn_bwe_beat.pair <= PAIR_W'(pair);
        ctn_bwe_beat.slot <= SLOT_W'(slot);
        ctn_bwe_beat.last <= 1'(last);
        ctn_bwe_beat.lane_en <= LANES'(lane_en);
        for (int lane = 0; lane < LANES; lane++) begin
          for (int h = 0; h < 2; h++) begin
            int re, im;
            void'($fscanf(stim_fd, "%h %h", re, im));
            ctn_bwe_data[lane][h].re <= DP_W'(re);
            ctn_bwe_data[lane][h].im <= DP_W'(im);
          end
        end
        @(posedge clk);
      end
    end
    ctn_bwe_valid <= 1'b0;
  endtask

  // FRAME WORD COUNTS
  // Each frame reads ceil(K M N / 32) words. The counts follow the order of
  // the frames in the stimulus.
  task automatic load_frames();
    int fd;
    int gen_mask, valid_mask, commit, change, next_mask;
    int sfd;
    string kind;
    int gen, n_elem, k_log2, m_beams, wait_count;
    int mode_n[2], mode_k[2], mode_m[2];
    fd = $fopen({build, "/flags.txt"}, "r");
    while ($fscanf(
        fd, "%h %h %d %d %h", gen_mask, valid_mask, commit, change, next_mask
    ) == 5) begin
      flag_next.push_back(8'(next_mask));
      flag_gen.push_back(8'(gen_mask));
      flag_valid.push_back(8'(valid_mask));
      flag_commit.push_back(commit);
      flag_change.push_back(change);
    end
    $fclose(fd);
    sfd = $fopen({build, "/stim.txt"}, "r");
    while ($fscanf(
        sfd, "%s", kind
    ) == 1) begin
      if (kind == "M") begin
        void'($fscanf(sfd, "%d %d %d %d %d", gen, n_elem, k_log2, m_beams, wait_count));
        mode_n[gen] = n_elem;
        mode_k[gen] = k_log2;
        mode_m[gen] = m_beams;
      end else if (kind == "B") begin
        int idle, sof, tag_gen;
        string rest;
        void'($fscanf(sfd, "%d %d %d", idle, sof, tag_gen));
        if (sof == 1) begin
          frame_gen_q.push_back(((mode_n[tag_gen] * mode_m[tag_gen] << mode_k[tag_gen]) + 31) / 32);
        end
        void'($fgets(rest, sfd));
      end else if (kind != "E" && kind != "P") begin
        string rest;
        void'($fgets(rest, sfd));
      end
    end
    $fclose(sfd);
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    $readmemh({build, "/bank0.hex"}, bank0);
    $readmemh({build, "/bank1.hex"}, bank1);
    exp_fd = $fopen({build, "/expect.txt"}, "r");
    void'($fscanf(exp_fd, "%d", exp_total));
    load_frames();
    stim_fd   = $fopen({build, "/stim.txt"}, "r");
    ctrl_mode = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
`ifdef WITH_WST
    begin
      int fd;
      int mask;
      fd = $fopen({build, "/first_mask.txt"}, "r");
      void'($fscanf(fd, "%h", mask));
      $fclose(fd);
      @(negedge clk);
      commit_mask  = 8'(mask);
      first_commit = 1'b1;
      @(negedge clk);
      first_commit = 1'b0;
      repeat (2) @(posedge clk);
    end
`endif
    drive();
    while (exp_index < exp_total && errors < 10) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    $display("frames %0d, outputs %0d of %0d, peak input fill %0d, peak output ring fill %0d",
             frames_seen, exp_index, exp_total, peak_fill, peak_zring);
    if ($value$plusargs("max_fill=%d", max_fill) && peak_fill > max_fill) begin
      $display("input queue reached %0d beats, more than %0d at this load", peak_fill, max_fill);
      errors++;
    end
    if (reads_in_frame != words_expected) begin
      $display("last frame read %0d words, expected %0d", reads_in_frame, words_expected);
      errors++;
    end
    if (errors == 0 && exp_index == exp_total && flag_commit.size() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
