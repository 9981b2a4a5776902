module ib_commit_fv
  import ib_pkg::*;
#(
    parameter int unsigned N_LIMIT = 3,  // modes tried: N up to this, M up to M_LIMIT, K = 16
    parameter int unsigned M_LIMIT = 2,
    parameter int unsigned KLOG_LIMIT = KLOG_MIN,
    parameter int unsigned QUIET_CLOCKS = 8,  // solver silence before the masks may move
    parameter bit BANK_CHECK = 1'b1,
    parameter bit WRITE_CHECK = 1'b1,
    parameter bit LOCK_CHECK = 1'b1,
    parameter bit FLIP_CHECK = 1'b1
) (
    input logic clk,

    // FREE CHOICES
    input logic [NCNT_W-1:0] free_n,
    input logic free_klog,
    input logic [MCNT_W-1:0] free_m,
    input logic free_prepare,
    input logic free_mode_commit,
    input logic free_clear,
    input logic free_abort,
    input logic free_keep_change,  // a committed change survives the clear
    input logic free_frame,
    input logic free_commit,
    input logic free_commit_ack,
    input logic free_change,
    input logic free_read,
    input logic [MACS-1:0][BEAM_W-1:0] free_spare_beam,  // beams named by unused slots
    input logic free_host,
    input logic free_host_wr,
    input logic [TBL_AW-1:0] free_host_addr,
    input logic [TBL_DW-1:0] free_host_data,
    input logic free_wcommit,
    input logic [BEAM_MAX-1:0] free_wcommit_mask,
    input logic free_masks,
    input logic [BEAM_MAX-1:0] free_freeze,
    input logic [BEAM_MAX-1:0] free_override,
    input logic free_slv_wr,
    input logic [BEAM_W-1:0] free_slv_beam,
    input logic [BIN_W-1:0] free_slv_bin,
    input logic [ELEM_W-1:0] free_slv_elem,
    input ib_wgt_t free_slv_data,
    input logic free_slv_done,
    input logic [BEAM_MAX-1:0] free_slv_done_mask,
    input logic [BEAM_W-1:0] free_beam,
    input logic [BEAM_W-1:0] free_other_beam,
    input logic [WORD_AW-1:0] free_word,
    input logic [$clog2(MACS)-1:0] free_slot
);

  localparam int unsigned SLOT_AW = $clog2(MACS);
  localparam int unsigned LEFT_W = WIDX_W + 1;  // weights left in a frame, up to a full bank
  localparam int unsigned QUIET_W = $clog2(QUIET_CLOCKS + 1);

  // RESET AND SYMBOLS
  // The proof starts from this initial value, as nothing above the harness
  // can reset it.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT

  // The store resets on rst_n asynchronously and the harness synchronously.
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  logic [BEAM_W-1:0] beam_q;  // tracked beam
  logic [BEAM_W-1:0] other_q;  // beam that keeps reading in the cover
  logic [WORD_AW-1:0] word_q;  // tracked word
  logic [SLOT_AW-1:0] slot_q;  // tracked slot of that word

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  always_ff @(posedge clk) begin
    if (start_q) begin
      beam_q  <= free_beam;
      other_q <= free_other_beam;
      word_q  <= free_word;
      slot_q  <= free_slot;
    end
  end

  // MODES
  // No command is taken before the engine's first frame, which the engine
  // flags as a mode change, so a PREPARE kept through that frame is not
  // tried here.
  function automatic ib_mode_t legal_mode(input logic [NCNT_W-1:0] n_code, input logic k_code,
                                          input logic [MCNT_W-1:0] m_code);
    legal_mode = '0;
    legal_mode.n_elem = n_code;
    if (n_code < NCNT_W'(2)) legal_mode.n_elem = NCNT_W'(2);
    if (n_code > NCNT_W'(N_LIMIT)) legal_mode.n_elem = NCNT_W'(N_LIMIT);
    legal_mode.k_log2 = KLOG_W'(KLOG_MIN) + KLOG_W'(k_code);
    if (legal_mode.k_log2 > KLOG_W'(KLOG_LIMIT)) legal_mode.k_log2 = KLOG_W'(KLOG_LIMIT);
    legal_mode.m_beams = m_code;
    if (m_code < MCNT_W'(1)) legal_mode.m_beams = MCNT_W'(1);
    if (m_code > MCNT_W'(M_LIMIT)) legal_mode.m_beams = MCNT_W'(M_LIMIT);
    if ((32'(1) << legal_mode.k_log2) * 32'(legal_mode.n_elem) * 32'(legal_mode.m_beams)
        > 32'(WEIGHTS_PER_BANK)) begin
      legal_mode.m_beams = MCNT_W'(1);
    end
    legal_mode.p_period = PERIOD_W'(1);
    legal_mode.r_decim  = PERIOD_W'(1);
  endfunction

  ib_mode_t free_mode;
  ib_mode_t frame_mode_q;  // mode of the frames the engine reads
  ib_mode_t layout_q;  // newest mode, which host and solver writes use
  ib_mode_t layout;
  logic prepared_q;
  logic committed_q;  // the prepared change rides a coming frame
  logic must_change_q;  // the next frame is a mode change
  logic clear;
  logic abort;  // a prepare or the start of a soft reset stops the solver
  logic prepare;
  logic mode_commit;
  logic host_busy;  // a table request is held
  logic wcommit;
  logic layout_wait_q;  // weight accesses refused after a prepare
  logic [1:0] stamps_q;  // commits taken that have not reached the engine
  logic late_q;  // a commit taken behind a pending mode change
  logic slv_done;

  assign free_mode = legal_mode(free_n, free_klog, free_m);
  assign clear = rst_n && free_clear;
  assign prepare = rst_n && free_prepare && !committed_q && !clear && !host_busy && !must_change_q;
  assign mode_commit = rst_n && free_mode_commit && (prepared_q || prepare) && !clear && !host_busy;
  assign abort = prepare || (rst_n && free_abort);
  assign layout = prepare && !prepared_q ? free_mode : layout_q;

  // ENGINE READ STAGE
  // Each frame reads its words in order, at most one a clock and with any
  // gaps. The frame pulse comes in the clock of the previous frame's last read
  // or later, and before the frame's first read.
  logic frame_open_q;
  logic [WORD_AW-1:0] rd_word_q;
  logic [LEFT_W-1:0] rd_left_q;
  logic [ELEM_W-1:0] map_elem_q;  // element and beam of slot 0 of the next word
  logic [BEAM_W-1:0] map_beam_q;
  logic rd_en;
  logic rd_last;
  logic frame;
  logic frame_commit;
  logic change;
  ib_mode_t next_frame_mode;
  logic [MACS-1:0][BEAM_W-1:0] rd_beam;
  logic [MACS-1:0] rd_used;  // slot holds a weight of the frame
  logic [ELEM_W-1:0] map_elem_next;
  logic [BEAM_W-1:0] map_beam_next;
  logic [LEFT_W-1:0] frame_weights;

  assign rd_en = rst_n && free_read && frame_open_q;
  assign rd_last = rd_left_q <= LEFT_W'(MACS);
  assign frame = rst_n && free_frame && (!frame_open_q || (rd_en && rd_last));
  assign change = frame && (must_change_q || (committed_q && free_change));
  assign next_frame_mode = change && committed_q ? layout_q : frame_mode_q;
  assign frame_weights = LEFT_W'((32'(1) << next_frame_mode.k_log2)
      * 32'(next_frame_mode.n_elem) * 32'(next_frame_mode.m_beams));

  always_comb begin
    logic [ELEM_W-1:0] elem;
    logic [BEAM_W-1:0] beam;
    elem = map_elem_q;
    beam = map_beam_q;
    for (int j = 0; j < MACS; j++) begin
      rd_used[j] = rd_left_q > LEFT_W'(j);
      rd_beam[j] = rd_used[j] ? beam : free_spare_beam[j];
      if (NCNT_W'(elem) + NCNT_W'(1) == frame_mode_q.n_elem) begin
        elem = '0;
        beam = MCNT_W'(beam) + MCNT_W'(1) == frame_mode_q.m_beams ? '0 : beam + BEAM_W'(1);
      end else begin
        elem = elem + ELEM_W'(1);
      end
    end
    map_elem_next = elem;
    map_beam_next = beam;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      frame_mode_q <= free_mode;
      layout_q <= free_mode;
      prepared_q <= 1'b0;
      committed_q <= 1'b0;
      must_change_q <= 1'b1;
    end else begin
      if (rd_en) begin
        frame_open_q <= !rd_last;
        rd_word_q <= rd_word_q + WORD_AW'(1);
        rd_left_q <= rd_left_q - LEFT_W'(MACS);
        map_elem_q <= map_elem_next;
        map_beam_q <= map_beam_next;
      end
      if (frame) begin
        frame_open_q <= 1'b1;
        frame_mode_q <= next_frame_mode;
        rd_word_q <= '0;
        rd_left_q <= frame_weights;
        map_elem_q <= '0;
        map_beam_q <= '0;
      end
      layout_q <= layout;
      if (prepare) prepared_q <= 1'b1;
      if (mode_commit) committed_q <= 1'b1;
      if (frame) must_change_q <= 1'b0;
      if (change && committed_q) begin
        prepared_q  <= 1'b0;
        committed_q <= 1'b0;
      end

      // A soft reset cuts the frame being read and drops a prepared change.
      // A change that ingress has already taken is kept, and its first frame
      // is the next one.
      if (clear) begin
        frame_open_q <= 1'b0;
        if (committed_q && !change && free_keep_change) begin
          must_change_q <= 1'b1;
        end else begin
          layout_q <= next_frame_mode;
          prepared_q <= 1'b0;
          committed_q <= 1'b0;
        end
      end
    end
  end

  // HOST WRITER
  // A request is held through its ack clock and stays low for a clock after.
  // APB accesses are serial, so a table request never overlaps a command or
  // a commit.
  ib_tbl_req_t host_req_q;
  ib_tbl_rsp_t tbl_rsp;
  logic host_gap_q;

  assign host_busy = host_req_q.wr || host_req_q.rd;
  assign wcommit   = rst_n && free_wcommit && free_wcommit_mask != '0 && !host_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_req_q <= '0;
      host_gap_q <= 1'b0;
    end else begin
      host_gap_q <= 1'b0;
      if (host_req_q.wr || host_req_q.rd) begin
        if (tbl_rsp.ack) begin
          host_req_q.wr <= 1'b0;
          host_req_q.rd <= 1'b0;
          host_gap_q <= 1'b1;
        end
      end else if (free_host && !host_gap_q && !layout_wait_q && !prepare && !mode_commit
          && !wcommit) begin
        host_req_q.wr   <= free_host_wr;
        host_req_q.rd   <= !free_host_wr;
        host_req_q.id   <= TBL_WEIGHT;
        host_req_q.bank <= 1'b0;
        host_req_q.addr <= free_host_addr;
        host_req_q.data <= free_host_data;
      end
    end
  end

  // SOLVER WRITER
  // The solver offers a write in any clock, and the store takes it when it is
  // ready.
  logic slv_wr;
  logic slv_ready;
  logic slv_take;
  logic [QUIET_W-1:0] slv_quiet_q;  // clocks since the last solver write or done

  assign slv_wr   = rst_n && free_slv_wr;
  assign slv_take = slv_wr && slv_ready;
  assign slv_done = rst_n && free_slv_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slv_quiet_q <= QUIET_W'(QUIET_CLOCKS);
    end else if (slv_take || slv_done) begin
      slv_quiet_q <= '0;
    end else if (slv_quiet_q != QUIET_W'(QUIET_CLOCKS)) begin
      slv_quiet_q <= slv_quiet_q + QUIET_W'(1);
    end
  end

  // LAYOUT WAIT
  // Control refuses weight accesses from a prepare until the store shows the
  // layout ready with no commit in flight, and at the latest once the change
  // has reached the engine.
  logic [1:0] layout_blank_q;
  logic wst_layout_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layout_wait_q  <= 1'b0;
      layout_blank_q <= '0;
    end else begin
      layout_blank_q <= {layout_blank_q[0], prepare};
      if (layout_wait_q && layout_blank_q == '0 && wst_layout_ready && stamps_q == '0 && !late_q) begin
        layout_wait_q <= 1'b0;
      end
      if (change || clear) layout_wait_q <= 1'b0;
      if (prepare) layout_wait_q <= 1'b1;
    end
  end

  // COMMIT PATH
  // Control keeps a commit request pending until ingress takes it, holds it
  // back while a change is prepared but not committed, and drops it at a
  // prepare or a clear. Each commit taken rides one later frame. A commit
  // taken after the mode request cannot ride a frame ahead of the change.
  logic commit_pend_q;
  logic commit_ack;
  logic late_go;

  assign commit_ack = rst_n && commit_pend_q && !(prepared_q && !committed_q) && free_commit_ack
      && stamps_q != 2'd3 && !(committed_q && late_q);
  assign late_go = change && late_q;
  assign frame_commit = frame && free_commit && (stamps_q != '0 || late_go);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_pend_q <= 1'b0;
      stamps_q <= '0;
      late_q <= 1'b0;
    end else begin
      if (commit_ack) commit_pend_q <= 1'b0;
      if (prepare) commit_pend_q <= 1'b0;
      if (wcommit || slv_done) commit_pend_q <= 1'b1;
      stamps_q <= stamps_q + 2'(commit_ack && !committed_q) + 2'(late_go) - 2'(frame_commit);
      if (commit_ack && committed_q) late_q <= 1'b1;
      if (late_go) late_q <= 1'b0;
      if (clear) begin
        commit_pend_q <= 1'b0;
        stamps_q <= '0;
        late_q <= 1'b0;
      end
    end
  end

  // EFFECTIVE MASKS
  // The masks move only with no unfrozen ready beam, no commit pending or in
  // flight and a quiet solver, as control and the refresh hold keep them.
  logic [BEAM_MAX-1:0] freeze_q;
  logic [BEAM_MAX-1:0] override_q;
  logic [BEAM_MAX-1:0] wst_ready;
  logic mask_free;

  assign mask_free = !(|(wst_ready & ~freeze_q)) && stamps_q == '0 && !late_q && !commit_pend_q
      && slv_quiet_q == QUIET_W'(QUIET_CLOCKS) && !slv_take && !slv_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_q   <= '0;
      override_q <= '1;
    end else if (free_masks && mask_free) begin
      freeze_q   <= free_freeze;
      override_q <= free_override;
    end
  end

  // WEIGHT STORE
  logic [BEAM_MAX-1:0] wst_gen;
  logic [BEAM_MAX-1:0] wst_valid;
  ib_wgt_t [MACS-1:0] wst_rd_data;
  // Only the engine-side outputs are checked.
  // verilator lint_off UNUSEDSIGNAL
  logic [BEAM_MAX-1:0] wst_ctrl_valid;
  logic [BEAM_MAX-1:0] wst_ctrl_gen;
  logic wst_commit_seen;
  logic [BEAM_MAX-1:0] wst_locked;
  logic wst_slv_busy;
  // verilator lint_on UNUSEDSIGNAL

  ib_wst u_wst (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(clear),
      .ctrl_tbl_req(host_req_q),
      .wst_ctrl_tbl_rsp(tbl_rsp),
      .ctrl_wst_prepare(prepare),
      .ctrl_wst_commit(wcommit),
      .ctrl_wst_commit_mask(free_wcommit_mask),
      .ctrl_wst_layout(layout),
      .ctrl_wst_freeze(freeze_q),
      .ctrl_wst_override(override_q),
      .ctrl_wst_abort(abort),
      .ctrl_wst_first_new(committed_q),  // a flagged change is the new mode's first frame
      .wst_ctrl_locked(wst_locked),
      .wst_ctrl_slv_busy(wst_slv_busy),
      .wst_ctrl_ready(wst_ready),
      .wst_ctrl_valid(wst_ctrl_valid),
      .wst_ctrl_gen(wst_ctrl_gen),
      .wst_ctrl_layout_ready(wst_layout_ready),
      .wst_ctrl_commit_seen(wst_commit_seen),
      .slv_wst_wr_valid(slv_wr),
      .wst_slv_wr_ready(slv_ready),
      .slv_wst_wr_beam(free_slv_beam),
      .slv_wst_wr_bin(free_slv_bin),
      .slv_wst_wr_elem(free_slv_elem),
      .slv_wst_wr_data(free_slv_data),
      .slv_wst_done(slv_done),
      .slv_wst_done_mask(free_slv_done_mask),
      .bwe_wst_rd_en(rd_en),
      .bwe_wst_rd_addr(rd_word_q),
      .bwe_wst_rd_beam(rd_beam),
      .wst_bwe_rd_data(wst_rd_data),
      .bwe_wst_frame(frame),
      .bwe_wst_commit(frame_commit),
      .bwe_wst_mode_change(change),
      .wst_bwe_gen(wst_gen),
      .wst_bwe_valid(wst_valid)
  );

  // RAM PORTS
  // Every RAM read and write is observed at the macro wrapper. Slots 2i and
  // 2i + 1 share a RAM, so a slot's write is its half of the write mask, and
  // the bank a slot reads is the store's own choice, as the shared RAM of the
  // other bank may read for the neighbour slot. The read data is cut in the
  // script, so it is a fresh free value in every clock.
  logic [1:0][MACS-1:0] ram_rd_en;
  logic [1:0][MACS-1:0][WORD_AW-1:0] ram_rd_addr;
  logic [1:0][MACS-1:0] ram_wr_en;
  logic [1:0][MACS-1:0][WORD_AW-1:0] ram_wr_addr;
  ib_wgt_t [1:0][MACS-1:0] ram_rd_data;
  logic [MACS-1:0] slot_bank;  // bank the store reads for each slot
  logic gather_we_s1;
  logic gather_bank;

  for (genvar bank = 0; bank < 2; bank++) begin : g_ram_bank
    for (genvar slot = 0; slot < MACS; slot++) begin : g_ram_slot
      assign ram_rd_en[bank][slot]   = u_wst.g_bank[bank].g_pair[slot/2].u_ram.rd_en;
      assign ram_rd_addr[bank][slot] = u_wst.g_bank[bank].g_pair[slot/2].u_ram.rd_addr;
      assign ram_wr_en[bank][slot]   = u_wst.g_bank[bank].g_pair[slot/2].u_ram.wr_en
          && u_wst.g_bank[bank].g_pair[slot/2].u_ram.wr_mask[slot%2];
      assign ram_wr_addr[bank][slot] = u_wst.g_bank[bank].g_pair[slot/2].u_ram.wr_addr;
      assign ram_rd_data[bank][slot] =
          u_wst.g_bank[bank].g_pair[slot/2].u_ram.rd_data[(slot%2)*$bits(ib_wgt_t)+:$bits(ib_wgt_t)];
    end
  end

  assign slot_bank = u_wst.rd_sel;

  // Gather copies are left out of the write checks. A gather rewrites the
  // word just read for beams already in the target bank and fills it for the
  // others before they move.
  assign gather_we_s1 = u_wst.gather_s1_q;
  assign gather_bank  = u_wst.target_q;

  // TRACKED BEAM
  // For the tracked beam, the bank of every read in a frame is the bank of
  // its first read, and after that first read no host or solver write may
  // land in the tracked word of that bank until the frame reads it.
  logic [MACS-1:0] rd_mine;  // slot read for the tracked beam while it is valid
  logic [MACS-1:0] rd_bank;  // bank whose RAM the slot read
  logic [MACS-1:0] rd_enabled;
  logic [MACS-1:0] rd_addr_ok;
  logic rd_any;
  logic rd_first_bank;
  logic seen_q;
  logic seen;
  logic bank_q;
  logic bank;
  logic tracked_write;
  logic hit_q;
  logic word_read;

  always_comb begin
    rd_any = 1'b0;
    rd_first_bank = 1'b0;
    for (int j = MACS - 1; j >= 0; j--) begin
      rd_mine[j] = rd_en && rd_used[j] && rd_beam[j] == beam_q && wst_valid[beam_q];
      rd_bank[j] = slot_bank[j];
      rd_enabled[j] = ram_rd_en[rd_bank[j]][j];
      rd_addr_ok[j] = ram_rd_addr[rd_bank[j]][j] == rd_word_q;
      if (rd_mine[j]) begin
        rd_any = 1'b1;
        rd_first_bank = rd_bank[j];
      end
    end
  end

  assign seen = seen_q || rd_any;
  assign bank = seen_q ? bank_q : rd_first_bank;
  assign tracked_write = ram_wr_en[bank][slot_q] && ram_wr_addr[bank][slot_q] == word_q
      && !(gather_we_s1 && gather_bank == bank);
  assign word_read = rd_mine[slot_q] && rd_word_q == word_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || frame) begin
      seen_q <= 1'b0;
      hit_q  <= 1'b0;
    end else begin
      seen_q <= seen;
      if (rd_any && !seen_q) bank_q <= rd_first_bank;
      if (seen && tracked_write) hit_q <= 1'b1;
    end
  end

  // READ DATA
  // The word of the tracked slot returns from the RAM of the bank it was read
  // from.
  logic data_s1_q;
  logic data_s2_q;
  logic data_bank_s1_q;
  ib_wgt_t data_expect_s2_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      data_s1_q <= 1'b0;
      data_s2_q <= 1'b0;
    end else begin
      data_s1_q <= rd_mine[slot_q];
      data_s2_q <= data_s1_q;
    end
    if (rd_mine[slot_q]) data_bank_s1_q <= rd_bank[slot_q];
    if (data_s1_q) data_expect_s2_q <= ram_rd_data[data_bank_s1_q][slot_q];
  end

  // OWNED BANKS
  // No host or solver write lands in the bank a valid beam reads, and from
  // the commit until the flip none lands in a ready beam's free bank. The
  // owner of the tracked word is taken from the layout that host and solver
  // writes use. A write landing in the clock of a prepare was placed with the
  // layout before it, so the registered layout is used.
  logic [WIDX_W:0] lay_index;
  logic lay_owned;
  logic [1:0] owned_write;  // by bank, a write into the tracked word of the tracked beam
  logic active_write;
  logic frozen_write;

  assign lay_index = (WIDX_W + 1)'(word_q) * (WIDX_W + 1)'(MACS) + (WIDX_W + 1)'(slot_q);

  always_comb begin
    lay_owned = 1'b0;
    for (int n = 2; n <= N_LIMIT; n++) begin
      for (int m = 1; m <= M_LIMIT; m++) begin
        for (int k = KLOG_MIN; k <= KLOG_LIMIT; k++) begin
          if (layout_q.n_elem == NCNT_W'(n) && layout_q.m_beams == MCNT_W'(m)
              && layout_q.k_log2 == KLOG_W'(k) && int'(lay_index) < (n * m << k)) begin
            lay_owned = BEAM_W'((int'(lay_index) / n) % m) == beam_q;
          end
        end
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      owned_write[bank] = lay_owned && ram_wr_en[bank][slot_q]
          && ram_wr_addr[bank][slot_q] == word_q && !(gather_we_s1 && gather_bank == 1'(bank));
    end
  end

  assign active_write = wst_valid[beam_q] && owned_write[wst_gen[beam_q]];
  assign frozen_write = wst_ready[beam_q] && owned_write[!wst_gen[beam_q]];

  // FLIPS
  // A valid beam changes bank only at a frame edge that carries a commit or a
  // mode change, or while a change is prepared.
  logic [BEAM_MAX-1:0] gen_past_q;
  logic [BEAM_MAX-1:0] valid_past_q;
  logic flip_ok_q;

  always_ff @(posedge clk) begin
    gen_past_q <= wst_gen;
    valid_past_q <= wst_valid;
    flip_ok_q <= frame && !clear && (frame_commit || change || prepared_q);
  end

  // PROPERTIES
  logic [MACS-1:0] rd_wrong;
  logic [BEAM_MAX-1:0] flip_seen;

  always_comb begin
    for (int j = 0; j < MACS; j++) begin
      rd_wrong[j] = rd_mine[j] && !(rd_enabled[j] && rd_addr_ok[j] && rd_bank[j] == bank);
    end
    flip_seen = valid_past_q & wst_valid & (wst_gen ^ gen_past_q);
  end

  if (BANK_CHECK) begin : g_bank_check
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_frame_bank : assert (rd_wrong == '0);
        a_read_data : assert (!data_s2_q || wst_rd_data[slot_q] == data_expect_s2_q);
      end
    end
  end

  if (WRITE_CHECK) begin : g_write_check
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_no_write_in_frame : assert (!(word_read && hit_q));
      end
    end
  end

  if (LOCK_CHECK) begin : g_lock_check
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_active_untouched : assert (!active_write);
        a_commit_frozen : assert (!frozen_write);
      end
    end
  end

  if (FLIP_CHECK) begin : g_flip_check
    always_ff @(posedge clk) begin
      if (rst_n && !start_q) begin
        a_flip_at_commit : assert (flip_seen == '0 || flip_ok_q);
      end
    end
  end

  // COVER
  // A commit flips the tracked beam while the other beam keeps its bank, and
  // both are read in the frame after it.
  logic [MACS-1:0] rd_other;
  logic other_any;
  logic other_bank;
  logic other_seen_q;
  logic cover_armed_q;
  logic mine_bank_q;
  logic other_bank_q;

  always_comb begin
    other_any  = 1'b0;
    other_bank = 1'b0;
    for (int j = MACS - 1; j >= 0; j--) begin
      rd_other[j] = rd_en && rd_used[j] && rd_beam[j] == other_q && wst_valid[other_q];
      if (rd_other[j]) begin
        other_any  = 1'b1;
        other_bank = rd_bank[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      other_seen_q  <= 1'b0;
      cover_armed_q <= 1'b0;
    end else if (frame) begin
      other_seen_q  <= 1'b0;
      cover_armed_q <= frame_commit && !change && seen && (other_seen_q || other_any);
      mine_bank_q   <= bank;
      other_bank_q  <= other_seen_q ? other_bank_q : other_bank;
    end else begin
      if (other_any) other_seen_q <= 1'b1;
      if (other_any && !other_seen_q) other_bank_q <= other_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_flip_beside_reader :
      cover (cover_armed_q && beam_q != other_q && rd_any && other_any
          && rd_first_bank != mine_bank_q && other_bank == other_bank_q);
    end
  end

endmodule
