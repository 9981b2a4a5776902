// Beam-weighting engine with 32 complex MACs on the flat product list.
module ib_bwe
  import ib_pkg::*;
  import ib_bwe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,

    input logic                 ctn_bwe_valid,
    input ib_ctb_t              ctn_bwe_beat,
    input ib_pair_t [LANES-1:0] ctn_bwe_data,

    output logic                               bwe_wst_rd_en,
    output logic    [ WORD_AW-1:0]             bwe_wst_rd_addr,
    output logic    [    MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam,
    input  ib_wgt_t [    MACS-1:0]             wst_bwe_rd_data,
    output logic                               bwe_wst_frame,
    output logic                               bwe_wst_commit,
    output logic                               bwe_wst_mode_change,
    input  logic    [BEAM_MAX-1:0]             wst_bwe_valid,

    output logic                    bwe_sfb_valid,
    output ib_bpr_t                 bwe_sfb_beat,
    output ib_pair_t [BEAM_MAX-1:0] bwe_sfb_data
);

  // MODE GEOMETRY
  ib_bwe_geom_t  [1:0] geom;
  ib_bwe_slots_t [1:0] first;

  for (genvar gen = 0; gen < 2; gen++) begin : g_mode
    ib_bwe_mode u_mode (
        .clk(clk),
        .n_elem(ctrl_mode[gen].n_elem),
        .k_log2(ctrl_mode[gen].k_log2),
        .m_beams(ctrl_mode[gen].m_beams),
        .geom(geom[gen]),
        .first(first[gen])
    );
  end

  // INPUT FIFO
  // Corner-turn beats wait here while the engine works through a burst. The
  // RAM's own read register is the head of the queue.
  logic [IN_AW:0] in_wr_ptr_q;
  logic [IN_AW:0] in_rd_ptr_q;
  logic [IN_AW:0] in_count;
  logic in_head_valid_q;
  logic in_rd_en;
  logic in_pop;
  ib_bwe_beat_t in_wr_entry;
  ib_bwe_beat_t in_head;

  assign in_count = in_wr_ptr_q - in_rd_ptr_q;
  assign in_rd_en = in_count != '0 && (!in_head_valid_q || in_pop);
  assign in_wr_entry.beat = ctn_bwe_beat;
  assign in_wr_entry.data = ctn_bwe_data;

  ib_ram_1r1w #(
      .DEPTH(IN_DEPTH),
      .WIDTH($bits(ib_bwe_beat_t))
  ) u_in_ram (
      .clk(clk),
      .wr_en(ctn_bwe_valid),
      .wr_addr(in_wr_ptr_q[IN_AW-1:0]),
      .wr_data(in_wr_entry),
      .rd_en(in_rd_en),
      .rd_addr(in_rd_ptr_q[IN_AW-1:0]),
      .rd_data(in_head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wr_ptr_q <= '0;
      in_rd_ptr_q <= '0;
      in_head_valid_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      in_wr_ptr_q <= '0;
      in_rd_ptr_q <= '0;
      in_head_valid_q <= 1'b0;
    end else begin
      if (ctn_bwe_valid) begin
        in_wr_ptr_q <= in_wr_ptr_q + 1'b1;
      end
      if (in_rd_en) begin
        in_rd_ptr_q <= in_rd_ptr_q + 1'b1;
      end
      if (in_rd_en) begin
        in_head_valid_q <= 1'b1;
      end else if (in_pop) begin
        in_head_valid_q <= 1'b0;
      end
    end
  end

  // SAMPLE RING
  // Samples sit in flat order q N + n, so pair p is bin 2p then bin 2p + 1.
  // A word never needs more than 60 samples, so a pair that a word waits for
  // always fits. Position t sits in bank t mod MACS, so the MACS samples from
  // the lowest one a word needs come from different banks.
  // A beat is written one clock after it is taken, so its room is counted
  // from the lowest sample needed after this clock's issue. The word issued
  // in this clock reads the ring before the write lands. Counting from the
  // word that waits would cost a clock at every pair that nearly fills the
  // ring, which at P = S is never won back.
  ib_dp_t [RING_ROWS-1:0][MACS-1:0] ring_q;
  logic [PTR_W-1:0] ring_wr_q;
  logic [PTR_W-1:0] ring_rd;  // lowest sample the current word needs
  logic [PTR_W-1:0] ring_rd_next;  // the same after this clock's issue
  logic ring_room;
  logic [NCNT_W-1:0] in_n_elem;
  logic [NCNT_W-1:0] in_col_end;  // elements up to and including this column
  logic [NCNT_W-1:0] in_col_next;
  logic [LANES-1:0] in_lanes;
  logic [RING_AW-1:0] in_lo_pos;  // position of lane 0 in the first bin of the pair
  logic [RING_AW-1:0] in_hi_pos;
  ib_dp_t [LANES-1:0] lo_rot;
  ib_dp_t [LANES-1:0] hi_rot;
  ib_bwe_frame_t frm_push;

  // Row of bank b among the MACS positions from base on
  function automatic logic [RING_AW-SLOT_AW-1:0] ring_row(input logic [RING_AW-1:0] base,
                                                          input logic [SLOT_AW-1:0] bank);
    return base[RING_AW-1:SLOT_AW] + (RING_AW - SLOT_AW)'(bank < base[SLOT_AW-1:0]);
  endfunction

  // The element count is taken from the engine's own copy of the mode, because
  // ctrl_mode arrives late in the clock and this count sets the pop.
  assign in_n_elem = geom[in_head.beat.tag.gen].n_elem;

  // A beat only needs room up to its own column of the second bin. Asking for
  // the whole pair on every beat stalls the queue for a clock whenever a word
  // waits at the end of a pair, and at P = S that clock is never won back.
  assign in_col_next = NCNT_W'({in_head.beat.slot, LANE_W'(0)}) + NCNT_W'(LANES);
  assign in_col_end = in_col_next < in_n_elem ? in_col_next : in_n_elem;
  assign ring_room = PTR_W'(ring_wr_q - ring_rd_next) + PTR_W'(in_n_elem) + PTR_W'(in_col_end)
      <= PTR_W'(RING);
  assign in_pop = in_head_valid_q && ring_room;
  assign in_lanes = lanes_of(in_n_elem, in_head.beat.slot);
  assign in_lo_pos = ring_wr_q[RING_AW-1:0] + RING_AW'({in_head.beat.slot, LANE_W'(0)});
  assign in_hi_pos = in_lo_pos + RING_AW'(in_n_elem);
  assign frm_push.tag = in_head.beat.tag;
  assign frm_push.base = ring_wr_q;

  // The four lanes of a bin land in four neighbouring banks, so bank b takes
  // lane (b - position) mod 4 of one of the two bins.
  always_comb begin
    for (int r = 0; r < LANES; r++) begin
      lo_rot[r] = in_head.data[LANE_W'(r)-in_lo_pos[LANE_W-1:0]][0];
      hi_rot[r] = in_head.data[LANE_W'(r)-in_hi_pos[LANE_W-1:0]][1];
    end
  end

  // RING WRITE
  logic wr_valid_q;
  logic [RING_AW-1:0] wr_lo_pos_q;
  logic [RING_AW-1:0] wr_hi_pos_q;
  logic [LANES-1:0] wr_lanes_q;
  ib_dp_t [LANES-1:0] wr_lo_q;
  ib_dp_t [LANES-1:0] wr_hi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= in_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (in_pop) begin
      wr_lo_pos_q <= in_lo_pos;
      wr_hi_pos_q <= in_hi_pos;
      wr_lanes_q  <= in_lanes;
      wr_lo_q     <= lo_rot;
      wr_hi_q     <= hi_rot;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid_q) begin
      for (int b = 0; b < MACS; b++) begin
        logic [SLOT_AW-1:0] lo_off;
        logic [SLOT_AW-1:0] hi_off;
        lo_off = SLOT_AW'(b) - wr_lo_pos_q[SLOT_AW-1:0];
        hi_off = SLOT_AW'(b) - wr_hi_pos_q[SLOT_AW-1:0];
        if (lo_off < SLOT_AW'(LANES) && wr_lanes_q[lo_off[LANE_W-1:0]]) begin
          ring_q[ring_row(wr_lo_pos_q, SLOT_AW'(b))][b] <= wr_lo_q[b%LANES];
        end else if (hi_off < SLOT_AW'(LANES) && wr_lanes_q[hi_off[LANE_W-1:0]]) begin
          ring_q[ring_row(wr_hi_pos_q, SLOT_AW'(b))][b] <= wr_hi_q[b%LANES];
        end
      end
    end
  end

  // A word may issue in the clock after its last beat is taken, because it
  // reads the ring a clock later still, after the write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q <= '0;
    end else if (ctrl_dp_clear) begin
      ring_wr_q <= '0;
    end else if (in_pop && in_head.beat.last) begin
      ring_wr_q <= ring_wr_q + PTR_W'({in_n_elem, 1'b0});
    end
  end

  // FRAME QUEUE
  logic frm_valid;
  logic frm_pop;
  ib_bwe_frame_t frm_head;

  // The ring holds at most three frames, so the queue never fills and its
  // ready is only watched by the checker.
  /* verilator lint_off PINCONNECTEMPTY */
  ib_fifo #(
      .WIDTH($bits(ib_bwe_frame_t)),
      .DEPTH(4)
  ) u_frm_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_dp_clear),
      .in_valid(in_pop && in_head.beat.tag.sof),
      .in_ready(),
      .in_data(frm_push),
      .out_valid(frm_valid),
      .out_ready(frm_pop),
      .out_data(frm_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ISSUE
  logic iss_active_q;
  logic iss_gen_q;
  logic [PTR_W-1:0] iss_base_q;
  logic [PTR_W-1:0] iss_end_q;
  logic [WORD_AW-1:0] iss_word_q;
  logic [TOTAL_W-1:0] iss_left_q;
  logic iss_seen_q;
  logic iss_last_gen_q;
  ib_bwe_slots_t slot_q;
  ib_bwe_slots_t slot_next;
  ib_bwe_slot_t ahead_q;  // slot 0 of the next word
  ib_bwe_slot_t ahead_next;
  logic [NCNT_W-1:0] iss_n_elem;
  logic [MCNT_W-1:0] iss_m_beams;
  logic [ELEM_W-1:0] iss_step_n;
  logic [BEAM_W-1:0] iss_step_b;
  logic [PTR_W-1:0] iss_step_s0;
  logic [PTR_W-1:0] iss_step_s1;
  logic iss_step_odd;
  logic iss_last;
  logic [PTR_W-1:0] iss_low;
  logic [PTR_W-1:0] iss_low_next;
  logic [PTR_W-1:0] iss_pair_end;
  logic [PTR_W-1:0] iss_need;
  logic [PTR_W-1:0] iss_have;
  logic iss_go;
  logic [PACE_W-1:0] pace_q;  // pairs issued ahead of one a clock
  logic [PACE_W-1:0] iss_pairs;  // pairs the current word finishes
  logic iss_start;
  logic [MACS-1:0] iss_slot_ok;

  assign iss_n_elem = geom[iss_gen_q].n_elem;
  assign iss_m_beams = geom[iss_gen_q].m_beams;
  assign iss_step_n = geom[iss_gen_q].step_n;
  assign iss_step_b = geom[iss_gen_q].step_b;
  assign iss_step_s0 = geom[iss_gen_q].step_s0;
  assign iss_step_s1 = geom[iss_gen_q].step_s1;
  assign iss_step_odd = geom[iss_gen_q].step_odd;
  assign iss_last = iss_left_q <= TOTAL_W'(MACS);
  assign iss_low = slot_q[0].start + ((slot_q[0].b == BEAM_W'(iss_m_beams - 1'b1)) ?
      PTR_W'(slot_q[0].n) : '0);
  assign ring_rd = iss_active_q ? iss_base_q + iss_low : iss_end_q;
  assign iss_low_next = ahead_q.start + ((ahead_q.b == BEAM_W'(iss_m_beams - 1'b1)) ?
      PTR_W'(ahead_q.n) : '0);

  // The first word of a frame starts at the frame base.
  always_comb begin
    if (iss_start) begin
      ring_rd_next = frm_head.base;
    end else if (iss_go && iss_last) begin
      ring_rd_next = iss_end_q;
    end else if (iss_go) begin
      ring_rd_next = iss_base_q + iss_low_next;
    end else begin
      ring_rd_next = ring_rd;
    end
  end
  assign iss_pair_end = slot_q[MACS-1].start + (slot_q[MACS-1].odd ? PTR_W'(iss_n_elem) :
      PTR_W'({iss_n_elem, 1'b0}));
  assign iss_need = iss_last ? iss_end_q - ring_rd : iss_pair_end - iss_low;
  assign iss_have = ring_wr_q - ring_rd;
  assign iss_go = iss_active_q && iss_have >= iss_need && pace_q <= PACE_W'(PACE_AHEAD);
  assign iss_start = frm_valid && (!iss_active_q || (iss_go && iss_last));
  assign frm_pop = iss_start;

  // SLOT STEP
  // Slot 0 of the next word is held a word ahead, so the lowest sample after an
  // issue comes from a register and not through a step.
  function automatic ib_bwe_slot_t step(input ib_bwe_slot_t slot, input logic [NCNT_W-1:0] n_elem,
                                        input logic [MCNT_W-1:0] m_beams,
                                        input logic [ELEM_W-1:0] step_n,
                                        input logic [BEAM_W-1:0] step_b,
                                        input logic [PTR_W-1:0] step_s0,
                                        input logic [PTR_W-1:0] step_s1, input logic step_odd);
    logic [NCNT_W-1:0] n_sum;
    logic [MCNT_W-1:0] b_sum;
    logic n_carry;
    logic b_carry;
    n_sum = NCNT_W'(slot.n) + NCNT_W'(step_n);
    n_carry = n_sum >= n_elem;
    b_sum = MCNT_W'(slot.b) + MCNT_W'(step_b) + MCNT_W'(n_carry);
    b_carry = b_sum >= m_beams;
    step.n = ELEM_W'(n_carry ? n_sum - n_elem : n_sum);
    step.b = BEAM_W'(b_carry ? b_sum - m_beams : b_sum);
    step.odd = slot.odd ^ step_odd ^ b_carry;
    step.start = slot.start + (b_carry ? step_s1 : step_s0);
  endfunction

  always_comb begin
    for (int j = 0; j < MACS; j++) begin
      iss_slot_ok[j] = iss_left_q > TOTAL_W'(j);
    end
    slot_next[0] = ahead_q;
    for (int j = 1; j < MACS; j++) begin
      slot_next[j] = step(slot_q[j], iss_n_elem, iss_m_beams, iss_step_n, iss_step_b, iss_step_s0,
                          iss_step_s1, iss_step_odd);
    end
    ahead_next = step(ahead_q, iss_n_elem, iss_m_beams, iss_step_n, iss_step_b, iss_step_s0,
                      iss_step_s1, iss_step_odd);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_active_q <= 1'b0;
      iss_gen_q <= 1'b0;
      iss_base_q <= '0;
      iss_end_q <= '0;
      iss_word_q <= '0;
      iss_left_q <= '0;
      iss_seen_q <= 1'b0;
      iss_last_gen_q <= 1'b0;
      slot_q <= '0;
      ahead_q <= '0;
    end else if (ctrl_dp_clear) begin
      // The generation of the last frame survives a soft reset together with
      // the weight flags, so kept weights stay valid.
      iss_active_q <= 1'b0;
      iss_base_q <= '0;
      iss_end_q <= '0;
      iss_word_q <= '0;
      iss_left_q <= '0;
    end else begin
      if (iss_start) begin
        iss_active_q <= 1'b1;
        iss_gen_q <= frm_head.tag.gen;
        iss_base_q <= frm_head.base;
        iss_end_q <= frm_head.base + geom[frm_head.tag.gen].span;
        iss_word_q <= '0;
        iss_left_q <= geom[frm_head.tag.gen].total;
        iss_seen_q <= 1'b1;
        iss_last_gen_q <= frm_head.tag.gen;
        slot_q <= first[frm_head.tag.gen];
        ahead_q.n <= geom[frm_head.tag.gen].step_n;
        ahead_q.b <= geom[frm_head.tag.gen].step_b;
        ahead_q.odd <= geom[frm_head.tag.gen].step_odd;
        ahead_q.start <= geom[frm_head.tag.gen].step_s0;
      end else if (iss_go) begin
        iss_active_q <= !iss_last;
        iss_word_q <= iss_word_q + 1'b1;
        iss_left_q <= iss_left_q - TOTAL_W'(MACS);
        slot_q <= slot_next;
        ahead_q <= ahead_next;
      end
    end
  end

  // OUTPUT PACE
  // The output sends one pair a clock. A word of a mode with fewer than MACS
  // products a pair finishes several pairs at once, so issue waits while more
  // than PACE_AHEAD pairs are ahead of that rate. Without it a backlog of such
  // words, built up behind a heavier mode, overruns the output ring.
  always_comb begin
    iss_pairs = '0;
    for (int j = 0; j < MACS; j++) begin
      if (iss_slot_ok[j] && slot_q[j].odd && NCNT_W'(slot_q[j].n) == iss_n_elem - 1'b1
          && MCNT_W'(slot_q[j].b) == iss_m_beams - 1'b1) begin
        iss_pairs = iss_pairs + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_q <= '0;
    end else if (ctrl_dp_clear) begin
      pace_q <= '0;
    end else begin
      pace_q <= pace_q - PACE_W'(pace_q != '0) + (iss_go ? iss_pairs : '0);
    end
  end

  // WEIGHT READ
  // The store picks each slot's bank from the beam's flags in the clock of the
  // read, because a frame edge in the clock before may change them.
  logic rd_valid_s1_q;
  logic [WORD_AW-1:0] rd_word_s1_q;
  logic [RING_AW-1:0] rd_base_s1_q;  // ring position of window entry 0
  logic [MACS-1:0][SLOT_AW-1:0] rd_off_s1_q;  // window entry of each slot
  logic [MACS-1:0][BEAM_W-1:0] rd_beam_s1_q;
  logic [MACS-1:0] rd_ok_s1_q;
  logic [MACS-1:0] rd_head_s1_q;
  ib_bwe_shape_t rd_shape_s1_q;
  logic frame_q;
  logic frame_commit_q;
  logic frame_change_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1_q <= 1'b0;
      frame_q <= 1'b0;
      frame_commit_q <= 1'b0;
      frame_change_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      rd_valid_s1_q <= 1'b0;
      frame_q <= 1'b0;
      frame_commit_q <= 1'b0;
      frame_change_q <= 1'b0;
    end else begin
      rd_valid_s1_q <= iss_go;
      frame_q <= iss_start;
      frame_commit_q <= iss_start && frm_head.tag.commit;
      frame_change_q <= iss_start && (!iss_seen_q || frm_head.tag.gen != iss_last_gen_q);
    end
  end

  always_ff @(posedge clk) begin
    if (iss_go) begin
      rd_word_s1_q <= iss_word_q;
      rd_base_s1_q <= ring_rd[RING_AW-1:0];
      rd_shape_s1_q.n_elem <= iss_n_elem;
      rd_shape_s1_q.count <= iss_last ? (SLOT_AW + 1)'(iss_left_q) : (SLOT_AW + 1)'(MACS);
      for (int half = 0; half < 2; half++) begin
        rd_shape_s1_q.first_end[half] <= HALF_AW'(iss_n_elem - 1'b1) - slot_q[half*HALF].n;
        rd_shape_s1_q.open[half] <= slot_q[half*HALF].n != '0;
      end
      for (int j = 0; j < MACS; j++) begin
        rd_off_s1_q[j]  <= SLOT_AW'(slot_q[j].start + PTR_W'(slot_q[j].n) - iss_low);
        rd_beam_s1_q[j] <= slot_q[j].b;
        rd_ok_s1_q[j]   <= iss_slot_ok[j];
        rd_head_s1_q[j] <= slot_q[j].n == '0;
      end
    end
  end

  assign bwe_wst_rd_en = rd_valid_s1_q;
  assign bwe_wst_rd_addr = rd_word_s1_q;
  assign bwe_wst_frame = frame_q;
  assign bwe_wst_commit = frame_commit_q;
  assign bwe_wst_mode_change = frame_change_q;

  assign bwe_wst_rd_beam = rd_beam_s1_q;

  // SAMPLE SELECT
  // The window holds the MACS samples from the lowest one the word needs, and
  // a slot can only reach the first reach(j) + 1 of them.
  logic valid_s2_q;
  logic valid_s3_q;
  ib_dp_t [MACS-1:0] bank_rd;
  ib_dp_t [MACS-1:0] window;
  ib_dp_t [MACS-1:0] window_s2_q;
  ib_dp_t [MACS-1:0] x_s3_q;
  logic [MACS-1:0][SLOT_AW-1:0] off_s2_q;
  logic [MACS-1:0] zero_s2_q;
  logic [MACS-1:0] zero_s3_q;
  logic [MACS-1:0] head_s2_q;
  logic [MACS-1:0] head_s3_q;
  ib_bwe_shape_t shape_s2_q;
  ib_bwe_shape_t shape_s3_q;

  always_comb begin
    for (int b = 0; b < MACS; b++) begin
      bank_rd[b] = ring_q[ring_row(rd_base_s1_q, SLOT_AW'(b))][b];
    end
    for (int k = 0; k < MACS; k++) begin
      window[k] = bank_rd[SLOT_AW'(rd_base_s1_q[SLOT_AW-1:0]+SLOT_AW'(k))];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s2_q <= rd_valid_s1_q;
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_s1_q) begin
      window_s2_q <= window;
      off_s2_q <= rd_off_s1_q;
      for (int j = 0; j < MACS; j++) begin
        zero_s2_q[j] <= !rd_ok_s1_q[j] || !wst_bwe_valid[rd_beam_s1_q[j]];
      end
      head_s2_q  <= rd_head_s1_q;
      shape_s2_q <= rd_shape_s1_q;
    end
    if (valid_s2_q) begin
      for (int j = 0; j < MACS; j++) begin
        ib_dp_t [MACS-1:0] reachable;
        for (int k = 0; k < MACS; k++) begin
          reachable[k] = k <= int'(reach(j)) ? window_s2_q[k] : '0;
        end
        x_s3_q[j] <= reachable[off_s2_q[j]];
      end
      zero_s3_q  <= zero_s2_q;
      head_s3_q  <= head_s2_q;
      shape_s3_q <= shape_s2_q;
    end
  end

  // PRODUCTS AND SEGMENTED SUM
  logic sum_valid;
  logic [ZOUT-1:0] sum_mask;
  ib_dp_t [ZOUT-1:0] sum_data;

  ib_bwe_sum u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_dp_clear),
      .in_valid(valid_s3_q),
      .in_x(x_s3_q),
      .in_weight(wst_bwe_rd_data),
      .in_zero(zero_s3_q),
      .in_head(head_s3_q),
      .in_shape(shape_s3_q),
      .out_valid(sum_valid),
      .out_mask(sum_mask),
      .out_data(sum_data)
  );

  // OUTPUT
  ib_bwe_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .frame_valid(iss_start),
      .frame_gen(frm_head.tag.gen),
      .frame_commit(frm_head.tag.commit),
      .frame_rot(frm_head.tag.rot),
      .in_valid(sum_valid),
      .in_mask(sum_mask),
      .in_data(sum_data),
      .bwe_sfb_valid(bwe_sfb_valid),
      .bwe_sfb_beat(bwe_sfb_beat),
      .bwe_sfb_data(bwe_sfb_data)
  );

endmodule
