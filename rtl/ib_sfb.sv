// Synthesis filter banks: eight beam engines in lockstep under one controller.
module ib_sfb
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,
    input ib_tbl_req_t ctrl_tbl_req,
    output ib_tbl_rsp_t sfb_ctrl_tbl_rsp,
    input logic bwe_sfb_valid,
    input ib_bpr_t bwe_sfb_beat,
    input ib_pair_t [BEAM_MAX-1:0] bwe_sfb_data,
    output logic sfb_egr_valid,
    output ib_osm_t sfb_egr_beat,
    output ib_out_t [BEAM_MAX-1:0] sfb_egr_data
);

  localparam int unsigned RING_DEPTH = 2 * HALF_MAX;
  localparam int unsigned RING_AW = $clog2(RING_DEPTH);
  localparam int unsigned FRAME_QUEUE = 16;  // smallest frames that fit the ring
  localparam int unsigned BANKS = SYN_FRAMES - 1;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned TAP_W = $clog2(SYN_FRAMES);
  localparam int unsigned ROWS = PROTO_MAX / SYN_FRAMES;  // rows of one table bank RAM
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned HALF_MIN = 1 << (KLOG_MIN - 1);
  // A K = 128 tail takes 15 x 64 clocks to flush, and a K = 16 run at P = 1
  // puts out a sample every clock from 15 x 8 clocks on, so 840 samples queue.
  localparam int unsigned OUTQ_NEED = BANKS * (HALF_MAX - HALF_MIN);
  localparam int unsigned OUTQ_DEPTH = OUTQ_NEED + 16;  // plus the head skid and pipeline
  localparam int unsigned FLUSH_SKID = 5;
  localparam int unsigned FLUSH_W = PROTO_AW;  // samples left in a flush, up to 15 x 64

  typedef struct packed {
    logic gen;
    logic rot;
  } side_t;

  typedef struct packed {
    ib_osm_t beat;
    ib_out_t [BEAM_MAX-1:0] data;
  } sample_t;

  typedef ib_out_t [BEAM_MAX-1:0] beams_t;

  typedef struct packed {
    logic              gen;
    logic              tbl_sel;
    logic [KLOG_W-1:0] k_log2;
    logic [PAIR_W-1:0] pair;
    logic              out_en;      // frame index 15 or later, so block m - 15 exists
    logic              end_run;     // first beat of a run that ends the previous run
    logic              old_gen;
    logic [TAP_W-1:0]  old_frames;  // frames of the ended run, saturated at 15
  } ctl_t;

  localparam int unsigned OUTQ_CW = $clog2(OUTQ_DEPTH + 3 + 1) + 1;
  localparam int unsigned STAGES = 8;

  function automatic logic [BEAM_MAX-1:0] beam_mask(input logic [MCNT_W-1:0] m_beams);
    for (int beam = 0; beam < BEAM_MAX; beam++) begin
      beam_mask[beam] = MCNT_W'(beam) < m_beams;
    end
  endfunction

  function automatic logic [BANK_W-1:0] proto_bank(input logic [PROTO_AW-1:PLOW_W] index);
    proto_bank = index[PHIGH_LSB-1:PLOW_W] ^ BANK_W'(index[PROTO_AW-1:PHIGH_LSB]);
  endfunction

  // INPUT RING
  logic [RING_AW:0] ring_wr_ptr_q;
  logic [RING_AW:0] ring_rd_ptr_q;
  logic frame_ready;
  side_t frame_side;
  logic feed_start;

  // The ring and frame queue cannot overflow at any legal rate, so their full
  // flags are read by the checker only. So are the tag bits that order implies.
  /* verilator lint_off UNUSEDSIGNAL */
  logic frame_queue_ready;
  logic [$clog2(FRAME_QUEUE+1)-1:0] frame_queue_count;
  ib_bpr_t beat_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_unused = bwe_sfb_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_ptr_q <= '0;
    end else if (ctrl_dp_clear) begin
      ring_wr_ptr_q <= '0;
    end else if (bwe_sfb_valid) begin
      ring_wr_ptr_q <= ring_wr_ptr_q + (RING_AW + 1)'(1);
    end
  end

  ib_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(FRAME_QUEUE)
  ) u_frames (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_dp_clear),
      .in_valid(bwe_sfb_valid && bwe_sfb_beat.last),
      .in_ready(frame_queue_ready),
      .in_data({bwe_sfb_beat.tag.gen, bwe_sfb_beat.tag.rot}),
      .out_valid(frame_ready),
      .out_ready(feed_start),
      .out_data(frame_side),
      .count(frame_queue_count)
  );

  // FFT FEED
  // A frame is fed only once complete, so its D beats reach the FFT on
  // consecutive clocks. The next frame follows without a gap.
  logic [PAIR_W:0] feed_left_q;
  logic feed_first_q;
  side_t feed_side_q;
  logic [KLOG_W-1:0] feed_k_log2_q;
  logic feed_issue;
  logic [KLOG_W-1:0] frame_k_log2;
  logic fft_in_valid_q;
  logic fft_in_first_q;
  side_t fft_in_side_q;
  logic [KLOG_W-1:0] fft_in_k_log2_q;

  assign frame_k_log2 = ctrl_mode[frame_side.gen].k_log2;
  assign feed_issue   = feed_left_q != '0;
  assign feed_start   = frame_ready && feed_left_q <= (PAIR_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_left_q <= '0;
      feed_first_q <= 1'b0;
      ring_rd_ptr_q <= '0;
      fft_in_valid_q <= 1'b0;
      fft_in_first_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      feed_left_q <= '0;
      feed_first_q <= 1'b0;
      ring_rd_ptr_q <= '0;
      fft_in_valid_q <= 1'b0;
      fft_in_first_q <= 1'b0;
    end else begin
      if (feed_start) begin
        feed_left_q  <= (PAIR_W + 1)'(1) << (frame_k_log2 - KLOG_W'(1));
        feed_first_q <= 1'b1;
      end else if (feed_issue) begin
        feed_left_q  <= feed_left_q - (PAIR_W + 1)'(1);
        feed_first_q <= 1'b0;
      end
      if (feed_issue) begin
        ring_rd_ptr_q <= ring_rd_ptr_q + (RING_AW + 1)'(1);
      end
      fft_in_valid_q <= feed_issue;
      fft_in_first_q <= feed_issue && feed_first_q;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_start) begin
      feed_side_q   <= frame_side;
      feed_k_log2_q <= frame_k_log2;
    end
    if (feed_issue) begin
      fft_in_side_q   <= feed_side_q;
      fft_in_k_log2_q <= feed_k_log2_q;
    end
  end

  // ENGINE NETS
  // The engines run in lockstep, so only engine 0's FFT sideband is read here.
  // The checker compares the others with it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEAM_MAX-1:0] eng_fft_valid;
  logic [BEAM_MAX-1:0] eng_fft_first;
  side_t [BEAM_MAX-1:0] eng_fft_side;
  logic skid_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  ib_out_t [BEAM_MAX-1:0] eng_y_s8;
  ib_out_t [BEAM_MAX-1:0] eng_y_flush_f3;
  logic [SYN_FRAMES-1:0][COEF_W-1:0] coef_s3;
  logic [STAGES:1] valid_s;
  ctl_t ctl_s[1:STAGES];
  logic flush_rd;
  logic flush_gen_q;
  logic [BANK_W-1:0] flush_bank_q;
  logic [PAIR_W-1:0] flush_addr_q;
  logic [3:1] flush_valid_f;

  // FRAME TRACKING
  // A run is the frames of one generation since the last clear. A frame of
  // the other generation ends the run and starts the flush of its tail.
  logic fft_valid_s0;
  logic fft_first_s0;
  side_t fft_side_s0;
  logic run_active_q;
  logic run_gen_q;
  logic [TAP_W-1:0] run_frames_q;
  logic [PAIR_W-1:0] beat_q;
  side_t frame_side_q;
  logic frame_out_en_q;
  logic new_run_s0;
  side_t side_s0;
  logic out_en_s0;
  ctl_t ctl_s0;

  assign fft_valid_s0 = eng_fft_valid[0];
  assign fft_first_s0 = eng_fft_first[0];
  assign fft_side_s0 = eng_fft_side[0];
  assign new_run_s0 = fft_first_s0 && (!run_active_q || fft_side_s0.gen != run_gen_q);
  assign side_s0 = fft_first_s0 ? fft_side_s0 : frame_side_q;
  assign out_en_s0 = fft_first_s0 ? !new_run_s0 && run_frames_q == TAP_W'(SYN_FRAMES - 1)
                                  : frame_out_en_q;

  always_comb begin
    ctl_s0.gen = side_s0.gen;
    ctl_s0.tbl_sel = ctrl_mode[side_s0.gen].tbl_sel;
    ctl_s0.k_log2 = ctrl_mode[side_s0.gen].k_log2;
    ctl_s0.pair = fft_first_s0 ? '0 : beat_q;
    ctl_s0.out_en = out_en_s0;
    ctl_s0.end_run = new_run_s0 && run_active_q;
    ctl_s0.old_gen = run_gen_q;
    ctl_s0.old_frames = run_frames_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_active_q <= 1'b0;
      run_gen_q <= 1'b0;
      run_frames_q <= '0;
    end else if (ctrl_dp_clear) begin
      run_active_q <= 1'b0;
      run_gen_q <= 1'b0;
      run_frames_q <= '0;
    end else if (fft_valid_s0 && fft_first_s0) begin
      run_active_q <= 1'b1;
      run_gen_q <= fft_side_s0.gen;
      if (new_run_s0) begin
        run_frames_q <= TAP_W'(1);
      end else if (run_frames_q != TAP_W'(SYN_FRAMES - 1)) begin
        run_frames_q <= run_frames_q + TAP_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fft_valid_s0) begin
      beat_q <= ctl_s0.pair + PAIR_W'(1);
      frame_side_q <= side_s0;
      frame_out_en_q <= out_en_s0;
    end
  end

  // CONTROL PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else if (ctrl_dp_clear) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[STAGES-1:1], fft_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (fft_valid_s0) begin
      ctl_s[1] <= ctl_s0;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_s[stage]) begin
        ctl_s[stage+1] <= ctl_s[stage];
      end
    end
  end

  // PROTOTYPE TABLE
  // Index i sits in bank i[6:3] ^ i[9:7], row {i[9:7], i[2:0]} at K_MAX = 128
  // (the PLOW, PBANK and PHIGH fields of ib_pkg), so the 16 coefficients
  // g[kD + p] of one beat fall in 16 different banks for every K.
  logic host_valid_q;
  logic host_wr_q;
  logic host_bank_q;
  logic [PROTO_AW-1:0] host_index_q;
  logic [COEF_W-1:0] host_data_q;
  logic host_rd_valid_q;
  logic [ROW_W-1:0] host_row;
  logic host_rd_bank_q;
  logic [BANK_W-1:0] host_rd_slot_q;
  logic [1:0][SYN_FRAMES-1:0][COEF_W-1:0] proto_rd_data;
  logic [SYN_FRAMES-1:0][BANK_W-1:0] tap_bank_s1;
  logic [SYN_FRAMES-1:0][ROW_W-1:0] tap_row_s1;
  logic [SYN_FRAMES-1:0][ROW_W-1:0] bank_row_s1;
  logic [SYN_FRAMES-1:0][BANK_W-1:0] tap_bank_s2;
  logic tbl_sel_s2;

  assign host_row = {host_index_q[PROTO_AW-1:PHIGH_LSB], host_index_q[PLOW_W-1:0]};

  always_comb begin
    for (int tap = 0; tap < SYN_FRAMES; tap++) begin
      logic [PROTO_AW-1:0] index;
      index = (PROTO_AW'(SYN_FRAMES - 1 - tap) << (ctl_s[1].k_log2 - KLOG_W'(1)))
            | PROTO_AW'(ctl_s[1].pair);
      tap_bank_s1[tap] = proto_bank(index[PROTO_AW-1:PLOW_W]);
      tap_row_s1[tap] = {index[PROTO_AW-1:PHIGH_LSB], index[PLOW_W-1:0]};
    end
    for (int bank = 0; bank < SYN_FRAMES; bank++) begin
      bank_row_s1[bank] = '0;
      for (int tap = 0; tap < SYN_FRAMES; tap++) begin
        if (tap_bank_s1[tap] == BANK_W'(bank)) begin
          bank_row_s1[bank] = bank_row_s1[bank] | tap_row_s1[tap];
        end
      end
    end
  end

  for (genvar tbl = 0; tbl < 2; tbl++) begin : g_tbl
    for (genvar bank = 0; bank < SYN_FRAMES; bank++) begin : g_bank
      logic host_hit;
      logic engine_rd;

      assign host_hit = host_valid_q && host_bank_q == tbl[0] && proto_bank(
          host_index_q[PROTO_AW-1:PLOW_W]
      ) == BANK_W'(bank);
      assign engine_rd = valid_s[1] && ctl_s[1].tbl_sel == tbl[0];

      ib_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(COEF_W)
      ) u_proto (
          .clk(clk),
          .wr_en(host_hit && host_wr_q),
          .wr_addr(host_row),
          .wr_data(host_data_q),
          .rd_en(engine_rd || (host_hit && !host_wr_q)),
          .rd_addr((host_hit && !host_wr_q) ? host_row : bank_row_s1[bank]),
          .rd_data(proto_rd_data[tbl][bank])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[1]) begin
      tap_bank_s2 <= tap_bank_s1;
      tbl_sel_s2  <= ctl_s[1].tbl_sel;
    end
    if (valid_s[2]) begin
      for (int tap = 0; tap < SYN_FRAMES; tap++) begin
        coef_s3[tap] <= proto_rd_data[tbl_sel_s2][tap_bank_s2[tap]];
      end
    end
  end

  // TABLE PORT
  // The requester holds a request until it sees the ack, so a request is
  // taken once and the port stays busy through the ack clock.
  logic tbl_hit;
  logic tbl_take;
  logic host_busy_q;

  assign tbl_hit  = (ctrl_tbl_req.wr || ctrl_tbl_req.rd) && ctrl_tbl_req.id == TBL_SFB_PROTO;
  assign tbl_take = tbl_hit && !host_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q <= 1'b0;
      host_valid_q <= 1'b0;
      host_rd_valid_q <= 1'b0;
      sfb_ctrl_tbl_rsp <= '0;
    end else begin
      if (tbl_take) begin
        host_busy_q <= 1'b1;
      end else if (sfb_ctrl_tbl_rsp.ack) begin
        host_busy_q <= 1'b0;
      end
      host_valid_q <= tbl_take;
      host_rd_valid_q <= host_valid_q;
      sfb_ctrl_tbl_rsp.ack <= host_rd_valid_q;
      sfb_ctrl_tbl_rsp.err <= 1'b0;
      sfb_ctrl_tbl_rsp.data <= '0;
      if (host_rd_valid_q && !host_wr_q) begin
        sfb_ctrl_tbl_rsp.data <= TBL_DW'(proto_rd_data[host_rd_bank_q][host_rd_slot_q]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_take) begin
      host_wr_q <= ctrl_tbl_req.wr;
      host_bank_q <= ctrl_tbl_req.bank;
      host_index_q <= ctrl_tbl_req.addr[PROTO_AW-1:0];
      host_data_q <= ctrl_tbl_req.data[COEF_W-1:0];
    end
    if (host_valid_q) begin
      host_rd_bank_q <= host_bank_q;
      host_rd_slot_q <= proto_bank(host_index_q[PROTO_AW-1:PLOW_W]);
    end
  end

  // BEAM ENGINES
  for (genvar beam = 0; beam < BEAM_MAX; beam++) begin : g_beam
    ib_sfb_engine #(
        .RING_DEPTH(RING_DEPTH),
        .SIDE_W($bits(side_t))
    ) u_engine (
        .clk(clk),
        .rst_n(rst_n),
        .ctrl_dp_clear(ctrl_dp_clear),
        .ring_wr_en(bwe_sfb_valid),
        .ring_wr_addr(ring_wr_ptr_q[RING_AW-1:0]),
        .ring_wr_data(bwe_sfb_data[beam]),
        .ring_rd_en(feed_issue),
        .ring_rd_addr(ring_rd_ptr_q[RING_AW-1:0]),
        .fft_in_valid(fft_in_valid_q),
        .fft_in_first(fft_in_first_q),
        .fft_in_k_log2(fft_in_k_log2_q),
        .fft_in_side(fft_in_side_q),
        .fft_out_valid(eng_fft_valid[beam]),
        .fft_out_first(eng_fft_first[beam]),
        .fft_out_side(eng_fft_side[beam]),
        .stage_valid(valid_s[STAGES-1:1]),
        .swap_s0(side_s0.rot),
        .coef_s3(coef_s3),
        .gen_s4(ctl_s[4].gen),
        .addr_s4(ctl_s[4].pair),
        .gen_s7(ctl_s[7].gen),
        .addr_s7(ctl_s[7].pair),
        .y_s8(eng_y_s8[beam]),
        .flush_rd_en(flush_rd),
        .flush_gen(flush_gen_q),
        .flush_bank(flush_bank_q),
        .flush_addr(flush_addr_q),
        .flush_valid_f1(flush_valid_f[1]),
        .flush_valid_f2(flush_valid_f[2]),
        .y_flush_f3(eng_y_flush_f3[beam])
    );
  end

  // NORMAL OUTPUT
  // Queued samples are whole output blocks, so sof and gen of the head are
  // rebuilt at the output and the RAM holds only the samples.
  logic outq_push;
  beams_t outq_in;
  logic outq_valid;
  logic outq_pop;
  beams_t outq_head;
  logic [OUTQ_CW-1:0] outq_count;
  logic [BEAM_MAX-1:0] outq_beams;

  assign outq_push  = valid_s[STAGES] && ctl_s[STAGES].out_en;
  assign outq_beams = beam_mask(ctrl_mode[ctl_s[STAGES].gen].m_beams);

  always_comb begin
    for (int beam = 0; beam < BEAM_MAX; beam++) begin
      outq_in[beam] = outq_beams[beam] ? eng_y_s8[beam] : '0;
    end
  end

  ib_sfb_outq #(
      .WIDTH($bits(beams_t)),
      .DEPTH(OUTQ_DEPTH)
  ) u_outq (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_dp_clear),
      .in_valid(outq_push),
      .in_data(outq_in),
      .out_valid(outq_valid),
      .out_ready(outq_pop),
      .out_data(outq_head),
      .count(outq_count)
  );

  // FLUSH
  // The tail of an ended run is read from its own generation's banks while
  // the new run fills the other set. Samples queued before the end go first.
  logic flush_armed_q;
  logic [FLUSH_W-1:0] flush_rd_left_q;
  logic [FLUSH_W-1:0] flush_out_left_q;
  logic [OUTQ_CW-1:0] old_left_q;
  logic [KLOG_W-1:0] flush_k_log2;
  logic [PAIR_W-1:0] flush_last_addr;
  logic flush_arm;
  logic [BANK_W-1:0] arm_bank;
  logic [FLUSH_W-1:0] arm_total;
  logic [3:1] flush_sof_f;
  logic [$clog2(FLUSH_SKID+1)-1:0] skid_count;
  logic [2:0] flush_inflight;
  sample_t skid_in;
  logic skid_valid;
  logic skid_pop;
  sample_t skid_head;

  assign flush_k_log2 = ctrl_mode[flush_gen_q].k_log2;
  assign flush_last_addr = PAIR_W'((PAIR_W + 1)'(1) << (flush_k_log2 - KLOG_W'(1))) - PAIR_W'(1);
  assign flush_arm = valid_s[STAGES] && ctl_s[STAGES].end_run;
  assign arm_bank = (ctl_s[STAGES].old_frames == TAP_W'(SYN_FRAMES - 1))
                  ? BANK_W'(BANKS - 1) : ctl_s[STAGES].old_frames - TAP_W'(1);
  assign arm_total = (FLUSH_W'(arm_bank) + FLUSH_W'(1))
                   << (ctrl_mode[ctl_s[STAGES].old_gen].k_log2 - KLOG_W'(1));
  assign flush_inflight = 3'(flush_valid_f[1]) + 3'(flush_valid_f[2]) + 3'(flush_valid_f[3]);
  assign flush_rd = flush_rd_left_q != '0 && 3'(skid_count) + flush_inflight < 3'(FLUSH_SKID);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_armed_q <= 1'b0;
      flush_rd_left_q <= '0;
      flush_out_left_q <= '0;
      old_left_q <= '0;
      flush_valid_f <= '0;
      flush_gen_q <= 1'b0;
      flush_bank_q <= '0;
      flush_addr_q <= '0;
    end else if (ctrl_dp_clear) begin
      flush_armed_q <= 1'b0;
      flush_rd_left_q <= '0;
      flush_out_left_q <= '0;
      old_left_q <= '0;
      flush_valid_f <= '0;
      flush_gen_q <= 1'b0;
      flush_bank_q <= '0;
      flush_addr_q <= '0;
    end else begin
      flush_valid_f <= {flush_valid_f[2:1], flush_rd};
      if (flush_arm) begin
        flush_armed_q <= 1'b1;
        flush_gen_q <= ctl_s[STAGES].old_gen;
        flush_bank_q <= arm_bank;
        flush_addr_q <= '0;
        flush_rd_left_q <= arm_total;
        flush_out_left_q <= arm_total;
        old_left_q <= outq_count - OUTQ_CW'(outq_pop);
      end else begin
        if (flush_rd) begin
          flush_rd_left_q <= flush_rd_left_q - FLUSH_W'(1);
          if (flush_addr_q == flush_last_addr) begin
            flush_addr_q <= '0;
            flush_bank_q <= flush_bank_q - BANK_W'(1);
          end else begin
            flush_addr_q <= flush_addr_q + PAIR_W'(1);
          end
        end
        if (outq_pop && old_left_q != '0) begin
          old_left_q <= old_left_q - OUTQ_CW'(1);
        end
        if (skid_pop) begin
          flush_out_left_q <= flush_out_left_q - FLUSH_W'(1);
          if (flush_out_left_q == FLUSH_W'(1)) begin
            flush_armed_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_rd) begin
      flush_sof_f[1] <= flush_addr_q == '0;
    end
    if (flush_valid_f[1]) begin
      flush_sof_f[2] <= flush_sof_f[1];
    end
    if (flush_valid_f[2]) begin
      flush_sof_f[3] <= flush_sof_f[2];
    end
  end

  logic [BEAM_MAX-1:0] flush_beams;

  assign flush_beams = beam_mask(ctrl_mode[flush_gen_q].m_beams);

  always_comb begin
    skid_in.beat.sof = flush_sof_f[3];
    skid_in.beat.gen = flush_gen_q;
    for (int beam = 0; beam < BEAM_MAX; beam++) begin
      skid_in.data[beam] = flush_beams[beam] ? eng_y_flush_f3[beam] : '0;
    end
  end

  ib_fifo #(
      .WIDTH($bits(sample_t)),
      .DEPTH(FLUSH_SKID)
  ) u_flush_skid (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_dp_clear),
      .in_valid(flush_valid_f[3]),
      .in_ready(skid_ready),
      .in_data(skid_in),
      .out_valid(skid_valid),
      .out_ready(skid_pop),
      .out_data(skid_head),
      .count(skid_count)
  );

  // QUEUE HEAD TAG
  // Samples queued before a flush is armed belong to the ended run and later
  // ones to the new run, so the head generation follows the flush state.
  logic queue_gen_q;
  logic [PAIR_W-1:0] queue_pair_q;
  logic queue_head_gen;
  logic [PAIR_W-1:0] queue_last_pair;
  ib_osm_t queue_head_beat;

  assign queue_head_gen = flush_armed_q ? flush_gen_q : queue_gen_q;
  assign queue_last_pair = PAIR_W'((PAIR_W + 1)'(1) << (ctrl_mode[queue_head_gen].k_log2 - KLOG_W'(1)))
                         - PAIR_W'(1);
  assign queue_head_beat.sof = queue_pair_q == '0;
  assign queue_head_beat.gen = queue_head_gen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_gen_q  <= 1'b0;
      queue_pair_q <= '0;
    end else if (ctrl_dp_clear) begin
      queue_gen_q  <= 1'b0;
      queue_pair_q <= '0;
    end else begin
      if (valid_s[STAGES]) begin
        queue_gen_q <= ctl_s[STAGES].gen;
      end
      if (outq_pop) begin
        queue_pair_q <= (queue_pair_q == queue_last_pair) ? '0 : queue_pair_q + PAIR_W'(1);
      end
    end
  end

  // OUTPUT SELECT
  assign outq_pop = outq_valid && (!flush_armed_q || old_left_q != '0);
  assign skid_pop = skid_valid && flush_armed_q && old_left_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_egr_valid <= 1'b0;
    end else if (ctrl_dp_clear) begin
      sfb_egr_valid <= 1'b0;
    end else begin
      sfb_egr_valid <= outq_pop || skid_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (outq_pop || skid_pop) begin
      sfb_egr_beat <= skid_pop ? skid_head.beat : queue_head_beat;
      sfb_egr_data <= skid_pop ? skid_head.data : outq_head;
    end
  end

endmodule
