`timescale 1ns / 1ps

module tb_wst;
  import ib_pkg::*;

  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned ENTRIES = WORDS_PER_BANK * MACS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  logic ctrl_dp_clear = 1'b0;
  ib_tbl_req_t ctrl_tbl_req = '0;
  ib_tbl_rsp_t wst_ctrl_tbl_rsp;
  logic ctrl_wst_prepare = 1'b0;
  logic ctrl_wst_commit = 1'b0;
  logic [BEAM_MAX-1:0] ctrl_wst_commit_mask = '0;
  ib_mode_t ctrl_wst_layout = '0;
  logic [BEAM_MAX-1:0] ctrl_wst_freeze = '0;
  logic [BEAM_MAX-1:0] ctrl_wst_override = '1;
  logic [BEAM_MAX-1:0] wst_ctrl_ready;
  logic [BEAM_MAX-1:0] wst_ctrl_valid;
  logic [BEAM_MAX-1:0] wst_ctrl_gen;
  logic wst_ctrl_layout_ready;
  logic wst_ctrl_commit_seen;
  logic bwe_wst_rd_en = 1'b0;
  logic [WORD_AW-1:0] bwe_wst_rd_addr = '0;
  logic [MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam = '0;
  ib_wgt_t [MACS-1:0] wst_bwe_rd_data;
  logic bwe_wst_frame = 1'b0;
  logic bwe_wst_commit = 1'b0;
  logic bwe_wst_mode_change = 1'b0;
  logic [BEAM_MAX-1:0] wst_bwe_gen;
  logic [BEAM_MAX-1:0] wst_bwe_valid;
  logic slv_wst_wr_valid = 1'b0;
  logic [BEAM_W-1:0] slv_wst_wr_beam = '0;
  logic [BIN_W-1:0] slv_wst_wr_bin = '0;
  logic [ELEM_W-1:0] slv_wst_wr_elem = '0;
  ib_wgt_t slv_wst_wr_data = '0;
  logic slv_wst_done = 1'b0;
  logic [BEAM_MAX-1:0] slv_wst_done_mask = '0;
  logic wst_slv_wr_ready;
  logic ctrl_wst_abort = 1'b0;
  logic ctrl_wst_first_new = 1'b1;  // a change flag on the engine's first frame is the new mode's
  logic [BEAM_MAX-1:0] wst_ctrl_locked;
  logic wst_ctrl_slv_busy;

  ib_wst u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_tbl_req(ctrl_tbl_req),
      .wst_ctrl_tbl_rsp(wst_ctrl_tbl_rsp),
      .ctrl_wst_prepare(ctrl_wst_prepare),
      .ctrl_wst_commit(ctrl_wst_commit),
      .ctrl_wst_commit_mask(ctrl_wst_commit_mask),
      .ctrl_wst_layout(ctrl_wst_layout),
      .ctrl_wst_freeze(ctrl_wst_freeze),
      .ctrl_wst_override(ctrl_wst_override),
      .wst_ctrl_ready(wst_ctrl_ready),
      .wst_ctrl_valid(wst_ctrl_valid),
      .wst_ctrl_gen(wst_ctrl_gen),
      .wst_ctrl_layout_ready(wst_ctrl_layout_ready),
      .wst_ctrl_commit_seen(wst_ctrl_commit_seen),
      .ctrl_wst_abort(ctrl_wst_abort),
      .ctrl_wst_first_new(ctrl_wst_first_new),
      .wst_ctrl_locked(wst_ctrl_locked),
      .wst_ctrl_slv_busy(wst_ctrl_slv_busy),
      .slv_wst_wr_valid(slv_wst_wr_valid),
      .wst_slv_wr_ready(wst_slv_wr_ready),
      .slv_wst_wr_beam(slv_wst_wr_beam),
      .slv_wst_wr_bin(slv_wst_wr_bin),
      .slv_wst_wr_elem(slv_wst_wr_elem),
      .slv_wst_wr_data(slv_wst_wr_data),
      .slv_wst_done(slv_wst_done),
      .slv_wst_done_mask(slv_wst_done_mask),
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

  // REFERENCE MODEL
  // Beam flags and both banks as the specification describes them. Host
  // writes are applied when they are answered without error.
  logic [31:0] mirror[2][ENTRIES];
  logic [BEAM_MAX-1:0] m_gen = '0;
  logic [BEAM_MAX-1:0] m_valid = '0;
  logic [BEAM_MAX-1:0] m_ready = '0;
  logic m_prepared = 1'b0;  // between PREPARE and the mode change
  logic m_layout_ready = 1'b0;
  logic m_target = 1'b0;
  int m_gather = 0;  // 0 none, 1 waiting for a frame, 2 copying, 3 copied
  logic [BEAM_MAX-1:0] m_slv_pending = '0;  // done mask waiting for the solver writes to land
  logic [BEAM_MAX-1:0] m_owned = '0;  // ready flags set by the solver
  logic m_block = 1'b0;  // aborted, no prepare or clear since
  logic m_seen = 1'b0;  // the engine has started a frame
  logic [BEAM_MAX-1:0] m_flip_age[2] = '{default: '0};
  int slv_flight_bank[$];  // accepted solver writes that may not have landed
  int slv_flight_index[$];
  int slv_taken = 0;
  int slv_stalls = 0;
  int errors = 0;
  int cycles = 0;
  int commit_seen_count = 0;
  int frames_with_commit = 0;

  // Layout of the frames the engine model reads (the mode in use).
  int read_n = 4;
  int read_k = 16;
  int read_m = 2;

  function automatic int beam_of(int index, int n_elem, int m_beams);
    return (index / n_elem) % m_beams;
  endfunction

  function automatic int flat_index(int beam, int bin, int elem, int n_elem, int k_bins,
                                    int m_beams);
    int half;
    half = k_bins / 2;
    return ((2 * (bin % half) + bin / half) * m_beams + beam) * n_elem + elem;
  endfunction

  task automatic fail(string text);
    if (errors < 10) begin
      $display("%t %s", $time, text);
    end
    errors++;
  endtask

  // ACK PER REQUEST
  // Under +ack_check every weight-table ack must follow a request within 8
  // clocks, from the first clock after reset on.
  bit ack_check = 1'b0;
  int since_request = 100;

  always @(posedge clk) begin
    if (ack_check && rst_n && wst_ctrl_tbl_rsp.ack && since_request > 8) begin
      fail("weight table ack without a request");
    end
    since_request = (ctrl_tbl_req.wr || ctrl_tbl_req.rd) ? 0 : since_request + 1;
  end

  // READ CHECK
  // Every slot of a valid beam must return that beam's weight from the bank
  // its generation names, two clocks after the read. A read in the clock of
  // the clear is not checked, because the clear empties the engine as well.
  logic [MACS-1:0][31:0] exp_word[$];
  logic [MACS-1:0] exp_mask[$];
  logic [WORD_AW-1:0] exp_addr[$];
  logic [2:0] rd_pipe = '0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
    if (rst_n) begin
      // data of the read two clocks ago
      if (rd_pipe[1]) begin
        logic [MACS-1:0][31:0] word;
        logic [MACS-1:0] mask;
        word = exp_word.pop_front();
        mask = exp_mask.pop_front();
        for (int j = 0; j < MACS; j++) begin
          if (mask[j] && wst_bwe_rd_data[j] != word[j]) begin
            fail($sformatf(
                 "word %0d slot %0d: seen %08h expected %08h",
                 exp_addr[0],
                 j,
                 wst_bwe_rd_data[j],
                 word[j]
                 ));
          end
        end
        void'(exp_addr.pop_front());
      end
      rd_pipe = {rd_pipe[1:0], bwe_wst_rd_en};

      // reads of this clock, with the flags before any frame edge
      if (bwe_wst_rd_en) begin
        logic [MACS-1:0][31:0] word;
        logic [MACS-1:0] mask;
        for (int j = 0; j < MACS; j++) begin
          int index;
          int beam;
          index   = int'(bwe_wst_rd_addr) * MACS + j;
          beam    = int'(bwe_wst_rd_beam[j]);
          word[j] = mirror[m_gen[beam]][index];
          mask[j] = 1'b0;
          if (index < read_n * read_k * read_m) begin
            if (beam != beam_of(index, read_n, read_m)) begin
              fail($sformatf("slot %0d of word %0d names beam %0d", j, bwe_wst_rd_addr, beam));
            end
            mask[j] = m_valid[beam] && !ctrl_dp_clear;
          end
          if (m_gather == 2) begin
            mirror[m_target][index] = mirror[m_gen[beam]][index];
          end
        end
        exp_word.push_back(word);
        exp_mask.push_back(mask);
        exp_addr.push_back(bwe_wst_rd_addr);
      end

      // frame edge, where a clear drops the commit but a mode change still
      // ends the old layout
      if (bwe_wst_frame && ctrl_dp_clear) begin
        if (bwe_wst_mode_change) begin
          m_valid = '0;
        end
      end else if (bwe_wst_frame) begin
        logic [BEAM_MAX-1:0] flip;
        logic change;
        change = bwe_wst_mode_change && (m_seen || !m_prepared || ctrl_wst_first_new);
        flip = bwe_wst_commit && !ctrl_wst_prepare && (!m_prepared || change) ?
            m_ready & ~ctrl_wst_freeze : '0;
        if (bwe_wst_commit) begin
          frames_with_commit++;
        end
        // The copy of a word read in this clock lands one clock later, so a
        // one-word frame moves a frame later.
        if (m_gather == 3 || (m_gather == 2 && !(bwe_wst_rd_en && bwe_wst_rd_addr == '0))) begin
          m_gen = {BEAM_MAX{m_target}};
          m_gather = 0;
          m_layout_ready = 1'b1;
        end else if (m_gather == 2) begin
          m_gather = 3;
        end else if (m_gather == 1) begin
          m_gather = 2;
        end
        m_gen = m_gen ^ flip;
        m_valid = change ? flip : m_valid | flip;
        m_ready = m_ready & ~flip;
        m_owned = m_owned & ~flip;
        m_flip_age[1] = m_flip_age[0];
        m_flip_age[0] = flip;
        if (change) begin
          m_prepared = 1'b0;
          m_layout_ready = 1'b0;
          m_gather = 0;
        end
      end
      if (bwe_wst_frame) begin
        m_seen = 1'b1;
      end

      if (!bwe_wst_frame) begin
        m_flip_age[1] = m_flip_age[0];
        m_flip_age[0] = '0;
      end

      // solver: a taken write goes to the beam's free bank unless the beam is
      // overridden, locked or blocked, and its done mask waits for the store
      if (slv_wst_wr_valid && wst_slv_wr_ready) begin
        int beam;
        beam = int'(slv_wst_wr_beam);
        slv_taken++;
        if (!ctrl_wst_override[beam] && !m_ready[beam] && !m_prepared && !m_block
            && int'(slv_wst_wr_elem) < int'(ctrl_wst_layout.n_elem)
            && int'(slv_wst_wr_bin) < (1 << ctrl_wst_layout.k_log2)
            && beam < int'(ctrl_wst_layout.m_beams)) begin
          int index;
          index = flat_index(
            beam,
            int'(slv_wst_wr_bin),
            int'(slv_wst_wr_elem),
            int'(ctrl_wst_layout.n_elem),
            1 << ctrl_wst_layout.k_log2,
            int'(ctrl_wst_layout.m_beams)
          );
          mirror[!m_gen[beam]][index] = slv_wst_wr_data;
          slv_flight_bank.push_back(int'(!m_gen[beam]));
          slv_flight_index.push_back(index);
        end
      end
      if (slv_wst_wr_valid && !wst_slv_wr_ready) begin
        slv_stalls++;
      end
      if (slv_wst_done && !m_prepared && !m_block) begin
        m_slv_pending = m_slv_pending | slv_wst_done_mask;
      end
      if (ctrl_wst_commit && !(m_prepared && !m_layout_ready)) begin
        m_ready = m_ready | (ctrl_wst_commit_mask & ctrl_wst_override);
      end
      if (ctrl_wst_prepare && !ctrl_dp_clear) begin
        logic in0;
        logic in1;
        m_ready = '0;
        m_prepared = 1'b1;
        in0 = |(m_valid & ~m_gen);
        in1 = |(m_valid & m_gen);
        if (in0 && in1) begin
          m_target = 1'b0;
          m_layout_ready = 1'b0;
          m_gather = 1;
        end else begin
          m_target = in1;
          m_gen = (m_gen & m_valid) | ({BEAM_MAX{in1}} & ~m_valid);
          m_layout_ready = 1'b1;
        end
      end
      // writes still queued at a flush may or may not land
      if (ctrl_wst_prepare || ctrl_wst_abort || ctrl_dp_clear) begin
        foreach (slv_flight_index[i]) begin
          mirror[slv_flight_bank[i]][slv_flight_index[i]] = 'x;
        end
        slv_flight_bank.delete();
        slv_flight_index.delete();
        m_slv_pending = '0;
      end
      if (ctrl_wst_abort) begin
        m_ready = m_ready & ~m_owned;
        m_owned = '0;
        m_block = 1'b1;
      end
      // a prepare ends its abort's block however late control sends it
      if (ctrl_wst_prepare) begin
        m_owned = '0;
        m_block = 1'b0;
      end
      if (ctrl_dp_clear) begin
        m_ready = '0;
        m_owned = '0;
        m_block = 1'b0;
        m_prepared = 1'b0;
        m_layout_ready = 1'b0;
        m_gather = 0;
        m_flip_age = '{default: '0};
      end
      if (wst_ctrl_commit_seen) begin
        commit_seen_count++;
      end
    end
  end

  // Flags are compared one clock after the model moved, when the DUT's
  // registers show the same edge.
  always @(negedge clk) begin
    if (rst_n) begin
      // the done mask takes effect in the clock the store's solver busy falls
      if (!wst_ctrl_slv_busy) begin
        slv_flight_bank.delete();
        slv_flight_index.delete();
        if (m_slv_pending != '0) begin
          m_ready = m_ready | (m_slv_pending & ~ctrl_wst_override);
          m_owned = m_owned | (m_slv_pending & ~ctrl_wst_override);
          m_slv_pending = '0;
        end
      end
      if (wst_ctrl_locked != (m_ready | m_flip_age[0] | m_flip_age[1])) begin
        fail($sformatf(
             "locked %02h, expected %02h", wst_ctrl_locked, m_ready | m_flip_age[0] | m_flip_age[1]
             ));
      end
      if (wst_ctrl_ready != m_ready || wst_ctrl_valid != m_valid || wst_ctrl_gen != m_gen
          || wst_ctrl_layout_ready != m_layout_ready) begin
        fail($sformatf(
             "flags ready %02h valid %02h gen %02h layout %0b, expected %02h %02h %02h %0b",
             wst_ctrl_ready,
             wst_ctrl_valid,
             wst_ctrl_gen,
             wst_ctrl_layout_ready,
             m_ready,
             m_valid,
             m_gen,
             m_layout_ready
             ));
      end
      if (wst_bwe_gen != wst_ctrl_gen || wst_bwe_valid != wst_ctrl_valid) begin
        fail("engine and control flags differ");
      end
    end
  end

  // HOST ACCESS
  // Holds the request until the answer, which must come within four clocks,
  // then checks the error against the expectation.
  task automatic host_write(int beam, int bin, int elem, logic [31:0] data, bit expect_err);
    int   wait_clocks;
    int   n_elem;
    int   k_bins;
    int   m_beams;
    logic bank;
    wait_clocks = 0;
    n_elem = int'(ctrl_wst_layout.n_elem);
    k_bins = 1 << ctrl_wst_layout.k_log2;
    m_beams = int'(ctrl_wst_layout.m_beams);
    bank = m_layout_ready ? !m_target : !m_gen[beam];
    ctrl_tbl_req.wr   <= 1'b1;
    ctrl_tbl_req.rd   <= 1'b0;
    ctrl_tbl_req.id   <= TBL_WEIGHT;
    ctrl_tbl_req.addr <= TBL_AW'((beam << 11) | (bin << 4) | elem);
    ctrl_tbl_req.data <= data;
    @(negedge clk);
    while (!wst_ctrl_tbl_rsp.ack) begin
      wait_clocks++;
      if (wait_clocks > 4) begin
        fail("no answer within four clocks");
        break;
      end
      @(negedge clk);
    end
    if (wst_ctrl_tbl_rsp.err != expect_err) begin
      fail($sformatf(
           "write beam %0d bin %0d elem %0d: err %0b, expected %0b",
           beam,
           bin,
           elem,
           wst_ctrl_tbl_rsp.err,
           expect_err
           ));
    end
    if (!wst_ctrl_tbl_rsp.err) begin
      mirror[bank][flat_index(beam, bin, elem, n_elem, k_bins, m_beams)] = data;
    end
    ctrl_tbl_req <= '0;
    @(negedge clk);
  endtask

  task automatic host_read(int beam, int bin, int elem);
    ctrl_tbl_req.wr   <= 1'b0;
    ctrl_tbl_req.rd   <= 1'b1;
    ctrl_tbl_req.id   <= TBL_WEIGHT;
    ctrl_tbl_req.addr <= TBL_AW'((beam << 11) | (bin << 4) | elem);
    @(negedge clk);
    repeat (5) begin
      if (wst_ctrl_tbl_rsp.ack) begin
        break;
      end
      @(negedge clk);
    end
    if (!wst_ctrl_tbl_rsp.ack || wst_ctrl_tbl_rsp.err || wst_ctrl_tbl_rsp.data != '0) begin
      fail("weight read must answer 0 without error");
    end
    ctrl_tbl_req <= '0;
    @(negedge clk);
  endtask

  task automatic fill_beam(int beam, int seed, int max_gap = 0);
    int n_elem;
    int k_bins;
    n_elem = int'(ctrl_wst_layout.n_elem);
    k_bins = 1 << ctrl_wst_layout.k_log2;
    for (int bin = 0; bin < k_bins; bin++) begin
      for (int elem = 0; elem < n_elem; elem++) begin
        host_write(beam, bin, elem, $urandom(seed * 65536 + bin * 16 + elem), 1'b0);
        repeat ($urandom_range(0, max_gap)) @(negedge clk);
      end
    end
  endtask

  task automatic commit(logic [BEAM_MAX-1:0] mask);
    ctrl_wst_commit_mask <= mask;
    ctrl_wst_commit <= 1'b1;
    @(negedge clk);
    ctrl_wst_commit <= 1'b0;
    @(negedge clk);
  endtask

  task automatic prepare();
    ctrl_wst_prepare <= 1'b1;
    @(negedge clk);
    ctrl_wst_prepare <= 1'b0;
    @(negedge clk);
  endtask

  task automatic soft_reset();
    ctrl_dp_clear <= 1'b1;
    @(negedge clk);
    ctrl_dp_clear <= 1'b0;
    @(negedge clk);
  endtask

  task automatic set_layout(int n_elem, int k_log2, int m_beams);
    ctrl_wst_layout.n_elem  <= NCNT_W'(n_elem);
    ctrl_wst_layout.k_log2  <= KLOG_W'(k_log2);
    ctrl_wst_layout.m_beams <= MCNT_W'(m_beams);
    @(negedge clk);
  endtask

  // ENGINE MODEL
  // Runs frames back to back. The next frame's pulse shares the clock of the
  // last read, as the engine does.
  task automatic frames(int count, bit first_commit, bit first_change);
    int words;
    words = (read_n * read_k * read_m + MACS - 1) / MACS;
    bwe_wst_frame <= 1'b1;
    bwe_wst_commit <= first_commit;
    bwe_wst_mode_change <= first_change;
    @(negedge clk);
    for (int frame = 0; frame < count; frame++) begin
      for (int word = 0; word < words; word++) begin
        logic [MACS-1:0][BEAM_W-1:0] beams;
        for (int j = 0; j < MACS; j++) begin
          int index;
          index = word * MACS + j;
          beams[j] = index < read_n * read_k * read_m ? BEAM_W'(beam_of(index, read_n, read_m)) :
              '0;
        end
        // one assignment per signal and clock
        bwe_wst_rd_en <= 1'b1;
        bwe_wst_rd_addr <= WORD_AW'(word);
        bwe_wst_rd_beam <= beams;
        bwe_wst_frame <= word == words - 1 && frame < count - 1;
        bwe_wst_commit <= 1'b0;
        bwe_wst_mode_change <= 1'b0;
        @(negedge clk);
      end
    end
    bwe_wst_rd_en <= 1'b0;
    bwe_wst_frame <= 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // SCENARIOS
  // A new mode's first frame in the clock of the clear leaves no beam valid.
  task automatic run_clear_change();
    load_two_beams();
    fill_beam(0, 5);
    commit(8'b0000_0001);
    bwe_wst_frame <= 1'b1;
    bwe_wst_commit <= 1'b1;
    bwe_wst_mode_change <= 1'b1;
    ctrl_dp_clear <= 1'b1;
    @(negedge clk);
    bwe_wst_frame <= 1'b0;
    bwe_wst_commit <= 1'b0;
    bwe_wst_mode_change <= 1'b0;
    ctrl_dp_clear <= 1'b0;
    @(negedge clk);
    if (wst_ctrl_valid != '0 || wst_ctrl_ready != '0) begin
      fail("a mode change at the clear must leave no beam valid or ready");
    end
    read_n = 2;
    read_m = 4;
    set_layout(2, 4, 4);
    frames(2, 1'b0, 1'b0);
    fill_beam(3, 6);
    commit(8'b0000_1000);
    frames(2, 1'b1, 1'b0);
    if (wst_ctrl_valid != 8'b0000_1000) begin
      fail("only beam 3 may be valid after its commit in the new mode");
    end
  endtask

  // A PREPARE before the engine's first frame holds through a frame of the
  // old mode, and a commit waits for the new mode's first frame.
  task automatic run_first_frame(bit first_new);
    prepare();
    if (!wst_ctrl_layout_ready) begin
      fail("an empty store must report the layout ready at once");
    end
    set_layout(2, 4, 4);
    fill_beam(2, 7);
    commit(8'b0000_0100);
    ctrl_wst_first_new <= first_new;
    if (first_new) begin
      read_n = 2;
      read_m = 4;
    end
    frames(2, 1'b1, 1'b1);
    if (!first_new) begin
      if (!wst_ctrl_layout_ready || wst_ctrl_valid != '0 || wst_ctrl_ready != 8'b0000_0100) begin
        fail("a frame of the old mode must not end the prepared state");
      end
      read_n = 2;
      read_m = 4;
      frames(2, 1'b1, 1'b1);
    end
    if (wst_ctrl_layout_ready || wst_ctrl_valid != 8'b0000_0100) begin
      fail("beam 2 must be valid from the new mode's first frame");
    end
  endtask

  task automatic load_two_beams();
    set_layout(4, 4, 2);
    fill_beam(0, 1);
    fill_beam(1, 2);
    commit(8'b0000_0011);
    frames(2, 1'b1, 1'b1);
  endtask

  // Commit at a frame boundary, lock, override and freeze.
  task automatic run_commit();
    load_two_beams();

    // the commit waits for a frame that carries it
    fill_beam(0, 3);
    commit(8'b0000_0001);
    frames(2, 1'b0, 1'b0);
    host_write(0, 0, 0, 32'h1234_5678, 1'b1);
    frames(3, 1'b1, 1'b0);

    // the released bank is locked while reads may still use it
    fill_beam(1, 4);
    commit(8'b0000_0010);
    fork
      frames(2, 1'b1, 1'b0);
      host_write(1, 3, 1, 32'h0bad_0bad, 1'b1);
    join
    host_write(1, 3, 1, 32'h0600_0600, 1'b0);
    frames(1, 1'b0, 1'b0);

    // override taken away while the commit is pending
    set_layout(4, 4, 4);
    read_m = 4;
    frames(1, 1'b0, 1'b1);
    fill_beam(2, 5);
    fill_beam(3, 6);
    commit(8'b0000_1100);
    ctrl_wst_override <= 8'b1111_0111;
    @(negedge clk);
    host_write(3, 0, 0, 32'h0, 1'b1);
    commit(8'b0000_1000);
    frames(2, 1'b1, 1'b0);
    host_write(3, 0, 0, 32'h0, 1'b1);
    commit(8'b0000_1000);
    ctrl_wst_override <= '1;
    @(negedge clk);

    // a frozen beam keeps its bank and stays ready
    fill_beam(2, 7);
    commit(8'b0000_0100);
    ctrl_wst_freeze <= 8'b0000_0100;
    @(negedge clk);
    frames(2, 1'b1, 1'b0);
    host_write(2, 1, 1, 32'h0, 1'b1);
    ctrl_wst_freeze <= '0;
    @(negedge clk);
    frames(2, 1'b1, 1'b0);
    host_write(2, 1, 1, 32'h0707_0707, 1'b0);
  endtask

  // Errors of the table port.
  task automatic run_errors();
    load_two_beams();
    host_write(0, 15, 3, 32'h1, 1'b0);
    host_write(0, 0, 4, 32'h1, 1'b1);
    host_write(0, 16, 0, 32'h1, 1'b1);
    host_write(2, 0, 0, 32'h1, 1'b1);
    host_write(7, 127, 15, 32'h1, 1'b1);
    ctrl_wst_override <= 8'b1111_1110;
    @(negedge clk);
    host_write(0, 1, 1, 32'h1, 1'b1);
    host_write(1, 1, 1, 32'h1, 1'b0);
    ctrl_wst_override <= '1;
    @(negedge clk);
    fill_beam(0, 11);
    commit(8'b0000_0001);
    host_write(0, 1, 1, 32'h1, 1'b1);
    host_read(0, 1, 1);
    host_read(7, 127, 15);
    frames(1, 1'b1, 1'b0);
    host_write(0, 1, 1, 32'h2, 1'b0);

    // a soft reset drops ready flags and keeps the rest
    commit(8'b0000_0010);
    soft_reset();
    host_write(1, 2, 2, 32'h3, 1'b0);
    frames(2, 1'b1, 1'b0);
  endtask

  // Mode change flags and the gather after PREPARE.
  task automatic run_modes();
    logic [31:0] beam1_live[ENTRIES];
    load_two_beams();

    // beam 0 back to bank 0, beam 1 stays in bank 1
    fill_beam(0, 8);
    commit(8'b0000_0001);
    frames(2, 1'b1, 1'b0);
    if (m_gen[1:0] != 2'b10) begin
      fail("setup must leave the beams in different banks");
    end
    for (int index = 0; index < ENTRIES; index++) begin
      beam1_live[index] = mirror[m_gen[1]][index];
    end

    // writes wait for the gather
    prepare();
    set_layout(8, 4, 2);
    host_write(0, 0, 0, 32'h1, 1'b1);
    frames(3, 1'b0, 1'b0);
    if (!m_layout_ready) begin
      fail("model expects the layout ready after the gather");
    end

    // new-layout weights for beam 0 while beam 1 keeps running
    fork
      fill_beam(0, 9);
      frames(300, 1'b0, 1'b0);
    join
    for (int index = 0; index < read_n * read_k * read_m; index++) begin
      if (beam_of(index, read_n, read_m) == 1 && mirror[m_gen[1]][index] != beam1_live[index]) begin
        fail($sformatf("beam 1 weight %0d changed during the gather", index));
      end
    end
    commit(8'b0000_0001);

    // the mode change keeps only the beam that flips with it
    read_n = 8;
    frames(2, 1'b1, 1'b1);
    if (m_valid != 8'b0000_0001) begin
      fail("only beam 0 may be valid after the mode change");
    end

    // all valid beams in one bank: layout ready at once
    prepare();
    @(negedge clk);
    set_layout(2, 5, 8);
    fill_beam(5, 10);
    commit(8'b0010_0000);
    read_n = 2;
    read_k = 32;
    read_m = 8;
    frames(2, 1'b1, 1'b1);
    if (m_valid != 8'b0010_0000) begin
      fail("only beam 5 may be valid after the second mode change");
    end
  endtask

  // Solver writes to its own beams, next to host writes to an overridden one.
  // A write is held until the store takes it.
  task automatic solver_write(int beam, int bin, int elem, logic [31:0] data);
    slv_wst_wr_valid = 1'b1;
    slv_wst_wr_beam  = BEAM_W'(beam);
    slv_wst_wr_bin   = BIN_W'(bin);
    slv_wst_wr_elem  = ELEM_W'(elem);
    slv_wst_wr_data  = data;
    #0.1;
    while (!wst_slv_wr_ready) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic solver_fill(int beam, int seed);
    for (int bin = 0; bin < 16; bin++) begin
      for (int elem = 0; elem < 5; elem++) begin
        solver_write(beam, bin, elem, $urandom(seed * 65536 + bin * 16 + elem));
      end
    end
    slv_wst_wr_valid = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  task automatic solver_done(logic [BEAM_MAX-1:0] mask);
    slv_wst_done_mask <= mask;
    slv_wst_done <= 1'b1;
    @(negedge clk);
    slv_wst_done <= 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic solver_repeat(int beam, int bin, int elem, int count);
    for (int i = 0; i < count; i++) begin
      solver_write(beam, bin, elem, 32'(i + 1));
    end
    slv_wst_wr_valid = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  task automatic run_solver();
    // with N = 3 and M = 2 the two beams share slot RAMs
    set_layout(3, 4, 2);
    read_n = 3;
    ctrl_wst_override <= 8'b0000_0001;
    @(negedge clk);
    host_write(1, 0, 0, 32'h1, 1'b1);
    fork
      fill_beam(0, 12);
      begin
        solver_fill(1, 13);
        solver_fill(0, 14);
      end
    join

    // beam 0 weight 36 and beam 1 weight 4 sit in slot 4 of bank 1, and both
    // writes reach the RAM in the same clock
    fork
      host_write(0, 3, 0, 32'hcafe_f00d, 1'b0);
      solver_repeat(1, 0, 1, 1);
    join
    solver_done(8'b0000_0011);
    commit(8'b0000_0001);
    frames(2, 1'b1, 1'b1);

    // a ready solver beam takes no more solver writes until its flip
    solver_fill(1, 15);
    solver_done(8'b0000_0010);
    solver_fill(1, 16);
    frames(2, 1'b1, 1'b0);
    solver_fill(1, 17);
    solver_done(8'b0000_0010);
    frames(2, 1'b1, 1'b0);
  endtask

  // Solver writes at full rate with random gaps, next to host writes into the
  // same bank, so the store must hold the solver back.
  task automatic solver_stream(int beam, int n_elem, int k_bins, int seed, bit gaps = 1'b1);
    for (int bin = 0; bin < k_bins; bin++) begin
      for (int elem = 0; elem < n_elem; elem++) begin
        if (gaps && $urandom_range(0, 7) == 0) begin
          slv_wst_wr_valid = 1'b0;
          @(negedge clk);
        end
        solver_write(beam, bin, elem, $urandom(seed * 65536 + bin * 16 + elem));
      end
    end
    slv_wst_wr_valid = 1'b0;
  endtask

  task automatic abort();
    ctrl_wst_abort <= 1'b1;
    @(negedge clk);
    ctrl_wst_abort <= 1'b0;
    @(negedge clk);
  endtask

  task automatic run_solver_flow();
    int stalls_before;
    // with N = 3 the beams share slot RAMs
    set_layout(3, 5, 4);
    read_n = 3;
    read_k = 32;
    read_m = 4;
    ctrl_wst_override <= 8'b0000_0011;
    @(negedge clk);

    // beams 0 and 1 from the host, 2 and 3 from the solver, all into bank 1
    stalls_before = slv_stalls;
    fork
      begin
        fill_beam(0, 20, 3);
        fill_beam(1, 21, 3);
      end
      begin
        for (int round = 0; round < 6; round++) begin
          solver_stream(2, 3, 32, 22 + round, 1'b0);
          solver_stream(3, 3, 32, 28 + round, 1'b0);
        end
      end
      frames(60, 1'b0, 1'b1);
    join
    if (slv_stalls == stalls_before) begin
      fail("the solver was never held back");
    end
    host_write(2, 0, 0, 32'h1, 1'b1);
    host_write(3, 31, 3, 32'h1, 1'b1);

    // done given behind writes still in flight
    fill_beam(0, 24);
    solver_stream(2, 3, 32, 40);
    slv_wst_done_mask = 8'b0000_1100;
    slv_wst_done = 1'b1;
    @(negedge clk);
    slv_wst_done = 1'b0;
    if (!wst_ctrl_slv_busy) begin
      fail("store not busy with a done mask pending");
    end
    repeat (8) @(negedge clk);
    commit(8'b0000_0011);
    host_write(2, 1, 1, 32'h1, 1'b1);
    frames(3, 1'b1, 1'b0);
    if (m_valid[3:0] != 4'b1111) begin
      fail("every beam must be valid after the commit");
    end
    frames(2, 1'b0, 1'b0);
  endtask

  // The last beam, at N = 2 and M = 8
  task automatic run_beam_last();
    set_layout(2, 4, 8);
    read_n = 2;
    read_k = 16;
    read_m = 8;
    frames(1, 1'b0, 1'b1);
    fill_beam(7, 50);
    commit(8'b1000_0000);
    frames(3, 1'b1, 1'b0);
    if (!m_valid[7]) begin
      fail("beam 7 must be valid after its commit");
    end
  endtask

  // Host weights at K = 128, where bins of the upper half walk past 64
  task automatic run_k128();
    set_layout(2, 7, 1);
    read_n = 2;
    read_k = 128;
    read_m = 1;
    frames(1, 1'b0, 1'b1);
    fill_beam(0, 60);
    commit(8'b0000_0001);
    frames(3, 1'b1, 1'b0);
    if (!m_valid[0]) begin
      fail("beam 0 must be valid after its commit");
    end
  endtask

  task automatic run_abort();
    set_layout(4, 4, 4);
    read_n = 4;
    read_k = 16;
    read_m = 4;
    ctrl_wst_override <= 8'b0000_0011;
    @(negedge clk);
    frames(1, 1'b0, 1'b1);

    // host beam 0 and solver beam 2 ready, solver weights for beam 3 landed
    fill_beam(0, 30);
    commit(8'b0000_0001);
    solver_stream(2, 4, 16, 31);
    solver_stream(3, 4, 16, 32);
    repeat (8) @(negedge clk);
    solver_done(8'b0000_0100);
    if (m_ready != 8'b0000_0101) begin
      fail("model expects beams 0 and 2 ready");
    end

    // a soft reset abort drops the solver's ready flag only
    abort();
    solver_stream(3, 4, 16, 33);
    solver_done(8'b0000_1000);
    repeat (8) @(negedge clk);
    frames(2, 1'b1, 1'b0);
    if (m_valid[3:0] != 4'b0001) begin
      fail("only the host beam may flip after the abort");
    end

    // beam 3 still holds the weights from before the abort
    soft_reset();
    ctrl_wst_override <= 8'b0000_1011;
    @(negedge clk);
    commit(8'b0000_1000);
    frames(3, 1'b1, 1'b0);
    if (m_valid[3:0] != 4'b1001) begin
      fail("beam 3 must flip for the host");
    end

    // the solver works again after the clear
    solver_stream(2, 4, 16, 34);
    repeat (8) @(negedge clk);
    solver_done(8'b0000_0100);
    frames(3, 1'b1, 1'b0);
    if (m_valid[3:0] != 4'b1101) begin
      fail("beam 2 must flip after the clear");
    end

    // an abort with a mode change drops every ready flag until the change
    solver_stream(2, 4, 16, 35);
    repeat (8) @(negedge clk);
    solver_done(8'b0000_0100);
    fill_beam(0, 36);
    commit(8'b0000_0001);
    ctrl_wst_prepare <= 1'b1;
    ctrl_wst_abort   <= 1'b1;
    @(negedge clk);
    ctrl_wst_prepare <= 1'b0;
    ctrl_wst_abort   <= 1'b0;
    @(negedge clk);
    solver_stream(2, 4, 16, 37);
    solver_done(8'b0000_0100);
    frames(2, 1'b0, 1'b0);
    if (m_ready != '0) begin
      fail("no beam may be ready while the change is prepared");
    end
    frames(2, 1'b1, 1'b1);
    solver_stream(2, 4, 16, 38);
    repeat (8) @(negedge clk);
    solver_done(8'b0000_0100);
    frames(3, 1'b1, 1'b0);
    if (m_valid[2] != 1'b1) begin
      fail("beam 2 must flip after the mode change");
    end
  endtask

  // HELD PREPARE
  // Control holds a prepare back until every frame carrying a commit has
  // reached the store, so it comes some clocks after its abort.
  task automatic refresh(logic [BEAM_MAX-1:0] beams, int seed);
    for (int beam = 0; beam < BEAM_MAX; beam++) begin
      if (beams[beam]) begin
        solver_stream(beam, read_n, read_k, seed + beam);
      end
    end
    repeat (8) @(negedge clk);
    solver_done(beams);
  endtask

  task automatic prepare_after_commit_seen();
    @(posedge wst_ctrl_commit_seen);
    @(negedge clk);
    prepare();
  endtask

  task automatic check_refresh(logic [BEAM_MAX-1:0] beams, string when);
    if (wst_ctrl_ready != beams) begin
      fail($sformatf("ready %02h after the refresh %s, expected %02h", wst_ctrl_ready, when, beams));
    end
    frames(2, 1'b1, 1'b0);
    if ((wst_ctrl_valid & beams) != beams) begin
      fail($sformatf("valid %02h after the commit %s", wst_ctrl_valid, when));
    end
  endtask

  task automatic held_setup();
    set_layout(3, 4, 2);
    read_n = 3;
    read_k = 16;
    read_m = 2;
    ctrl_wst_override <= '0;
    @(negedge clk);
    frames(1, 1'b0, 1'b1);
  endtask

  task automatic run_prepare_held();
    held_setup();
    refresh(8'b0000_0011, 70);
    check_refresh(8'b0000_0011, "before the change");

    // the abort drops the refresh whose commit rides a frame
    refresh(8'b0000_0011, 72);
    abort();
    if (wst_ctrl_ready != '0) begin
      fail("the abort must drop the ready flags of the refresh");
    end

    // a refresh before the prepare arrives is still dropped
    refresh(8'b0000_0001, 74);
    fork
      frames(4, 1'b1, 1'b0);
      prepare_after_commit_seen();
    join
    if (wst_ctrl_ready != '0 || wst_ctrl_valid[1:0] != 2'b11) begin
      fail("no beam may flip between the abort and the change");
    end

    // same mode again, then two refreshes in it
    frames(2, 1'b0, 1'b1);
    refresh(8'b0000_0011, 76);
    check_refresh(8'b0000_0011, "of the new mode");
    refresh(8'b0000_0011, 78);
    check_refresh(8'b0000_0011, "after the new mode's first");

    // host beam 1 keeps its ready flag to the commit frame, and the change
    // follows the prepare at the next frame
    ctrl_wst_override <= 8'b0000_0010;
    @(negedge clk);
    fill_beam(1, 80);
    commit(8'b0000_0010);
    refresh(8'b0000_0001, 81);
    abort();
    if (wst_ctrl_ready != 8'b0000_0010) begin
      fail("the abort must keep the host beam ready");
    end
    fork
      begin
        frames(1, 1'b1, 1'b0);
        frames(2, 1'b0, 1'b1);
      end
      prepare_after_commit_seen();
    join
    if (wst_ctrl_valid[1:0] != 2'b00) begin
      fail("no beam may stay valid after the change");
    end
    refresh(8'b0000_0001, 82);
    check_refresh(8'b0000_0001, "of the second new mode");
  endtask

  // A soft reset that aborts before the held prepare arrives, and a prepare
  // in the clock of the clear.
  task automatic run_prepare_held_clear();
    held_setup();
    refresh(8'b0000_0011, 90);
    check_refresh(8'b0000_0011, "before the change");

    // mode change abort, then the soft reset's
    refresh(8'b0000_0011, 92);
    abort();
    abort();
    fork
      frames(2, 1'b1, 1'b0);
      prepare_after_commit_seen();
    join
    refresh(8'b0000_0011, 94);
    if (wst_ctrl_ready != '0) begin
      fail("a refresh between the prepare and the clear must be dropped");
    end
    soft_reset();
    refresh(8'b0000_0011, 96);
    check_refresh(8'b0000_0011, "after the clear");

    // prepare and clear in one clock
    refresh(8'b0000_0011, 98);
    abort();
    fork
      frames(2, 1'b1, 1'b0);
      begin
        @(posedge wst_ctrl_commit_seen);
        @(negedge clk);
        ctrl_wst_prepare <= 1'b1;
        ctrl_dp_clear <= 1'b1;
        @(negedge clk);
        ctrl_wst_prepare <= 1'b0;
        ctrl_dp_clear <= 1'b0;
      end
    join
    if (wst_ctrl_layout_ready) begin
      fail("a prepare in the clock of the clear must be dropped");
    end
    refresh(8'b0000_0011, 100);
    check_refresh(8'b0000_0011, "after a prepare with the clear");
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "commit";
    end
    ack_check = $test$plusargs("ack_check");
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < ENTRIES; index++) begin
        mirror[bank][index] = 'x;
      end
    end
    ctrl_wst_layout.n_elem  <= NCNT_W'(4);
    ctrl_wst_layout.k_log2  <= KLOG_W'(4);
    ctrl_wst_layout.m_beams <= MCNT_W'(2);
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);
    case (test_name)
      "clear_change": run_clear_change();
      "first_frame": run_first_frame(1'b0);
      "first_frame_new": run_first_frame(1'b1);
      "commit": run_commit();
      "errors": run_errors();
      "modes": run_modes();
      "solver": run_solver();
      "solver_flow": run_solver_flow();
      "abort": run_abort();
      "prepare_held": run_prepare_held();
      "prepare_held_clear": run_prepare_held_clear();
      "beam_last": run_beam_last();
      "k128": run_k128();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (10) @(negedge clk);
    if (commit_seen_count != frames_with_commit) begin
      fail($sformatf(
           "%0d commit frames, %0d commit_seen pulses", frames_with_commit, commit_seen_count));
    end
    $display("%s: %0d frames with commit, final gen %02h valid %02h, %0d solver writes, %0d stalls",
             test_name, frames_with_commit, m_gen, m_valid, slv_taken, slv_stalls);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
