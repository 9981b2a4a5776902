// Training decimator: frame selection and the double-buffered row store.
module ib_trn
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 ctrl_dp_clear,
    input ib_mode_t [      1:0] ctrl_mode,
    input logic                 ctrl_trn_enable,
    input logic     [UPD_W-1:0] ctrl_trn_period,
    input logic                 slv_trn_hold,
    input logic                 slv_trn_mark,

    input logic                 cal_ctn_valid,
    input logic                 cal_ctn_first,
    input ib_blk_t              cal_ctn_blk,
    input ib_pair_t [LANES-1:0] cal_ctn_data,

    output ib_trn_offer_t [CHAINS-1:0]             trn_sgr_offer,
    input  logic          [CHAINS-1:0]             sgr_trn_take,
    input  logic          [CHAINS-1:0][CBIN_W-1:0] sgr_trn_take_bin,
    input  logic          [CHAINS-1:0]             sgr_trn_rd_en,
    input  logic          [CHAINS-1:0][CBIN_W-1:0] sgr_trn_rd_bin,
    input  logic          [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem,
    output ib_trn_elem_t  [CHAINS-1:0]             trn_sgr_rd_data,
    output logic                                   trn_sgr_gen_valid,
    output logic                                   trn_sgr_gen,        // generation to train in

    output logic trn_ctrl_skip,
    output logic trn_ctrl_busy,
    output logic trn_ctrl_boundary,
    input  logic ctrl_trn_take,  // the boundary of the clock before started or latched a refresh
    output logic trn_slv_early  // a buffer filled before the last boundary or mark still holds rows
);

  // BUFFER SIZE
  // A beat of four lanes and one bin pair is one word of a chain's sample
  // RAM, because both bins of a pair have the parity of p. A buffer holds
  // S K/4 words per chain, largest over the modes that may train.
  function automatic int unsigned buffer_words();
    int unsigned most = 0;
    for (int unsigned n_elem = 2; n_elem <= ELEM_MAX; n_elem++) begin
      for (int unsigned k_log2 = KLOG_MIN; k_log2 <= KLOG_MAX; k_log2++) begin
        int unsigned words = ((n_elem + LANES - 1) / LANES) * ((1 << k_log2) / (2 * CHAINS));
        if ((n_elem << k_log2) <= TRN_ROWS_MAX && words > most) begin
          most = words;
        end
      end
    end
    return most;
  endfunction

  localparam int unsigned HALVES = 2;
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BUF_WORDS = buffer_words();
  localparam int unsigned BUF_AW = $clog2(BUF_WORDS);
  localparam int unsigned SAMPLE_DEPTH = BUFFERS * BUF_WORDS;
  localparam int unsigned SAMPLE_AW = BUF_AW + 1;
  localparam int unsigned WORD_W = LANES * $bits(ib_pair_t);
  localparam int unsigned FIT_W = BUF_AW + 3;
  localparam int unsigned OWED_W = $clog2(CHAINS * BUF_WORDS * LANES * HALVES + 1);

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_FULL
  } buf_state_e;

  typedef struct packed {
    logic              gen;
    logic [KLOG_W-1:0] k_log2;
    logic [NCNT_W-1:0] n_elem;
  } buf_mode_t;

  function automatic logic [CBIN_MAX-1:0] bins_of(input logic [KLOG_W-1:0] k_log2);
    return ~({CBIN_MAX{1'b1}} << (8'd1 << (k_log2 - KLOG_W'(1))));
  endfunction

  // FRAME SELECTION
  // Frames are numbered from the first frame after a reset or a change of
  // generation. A selected frame of a new generation drops the rows of the
  // old one before the array can take another.
  logic                started_q;
  logic                frame_gen_q;
  logic [PERIOD_W-1:0] phase_q;
  logic                sel_gen_q;
  logic [  PAIR_W-1:0] pair_count_q;
  logic                in_train;
  logic [PERIOD_W-1:0] in_r_decim;
  logic [  KLOG_W-1:0] in_k_log2;
  logic [  NCNT_W-1:0] in_n_elem;
  logic                in_frame;
  logic                in_new_mode;
  logic [PERIOD_W-1:0] in_phase;
  logic [PERIOD_W-1:0] in_phase_next;
  logic [   FIT_W-1:0] in_words;
  logic                in_fits;
  logic                in_pick;
  logic [  PAIR_W-1:0] in_pair;

  assign in_train = ctrl_mode[cal_ctn_blk.tag.gen].train_en;
  assign in_r_decim = ctrl_mode[cal_ctn_blk.tag.gen].r_decim;
  assign in_k_log2 = ctrl_mode[cal_ctn_blk.tag.gen].k_log2;
  assign in_n_elem = ctrl_mode[cal_ctn_blk.tag.gen].n_elem;
  assign in_frame = cal_ctn_valid && cal_ctn_first && cal_ctn_blk.tag.sof && !ctrl_dp_clear;
  assign in_new_mode = !started_q || cal_ctn_blk.tag.gen != frame_gen_q;
  assign in_phase = in_new_mode ? '0 : phase_q;
  assign in_phase_next = (in_phase + PERIOD_W'(1) == in_r_decim) ? '0 : in_phase + PERIOD_W'(1);
  assign in_words = FIT_W'(slots_of(in_n_elem)) << (in_k_log2 - KLOG_W'(2));
  assign in_fits = in_k_log2 >= KLOG_W'(KLOG_MIN) && in_words <= FIT_W'(BUF_WORDS);
  assign in_pick = in_frame && in_phase == '0 && in_train && ctrl_trn_enable && in_fits;
  assign in_pair = cal_ctn_first ? '0 : pair_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q    <= 1'b0;
      frame_gen_q  <= 1'b0;
      phase_q      <= '0;
      sel_gen_q    <= 1'b0;
      pair_count_q <= '0;
    end else if (ctrl_dp_clear) begin
      started_q    <= 1'b0;
      frame_gen_q  <= 1'b0;
      phase_q      <= '0;
      sel_gen_q    <= 1'b0;
      pair_count_q <= '0;
    end else begin
      if (cal_ctn_valid) begin
        pair_count_q <= in_pair + PAIR_W'(1);
      end
      if (in_frame) begin
        started_q   <= 1'b1;
        frame_gen_q <= cal_ctn_blk.tag.gen;
        phase_q     <= in_phase_next;
      end
      if (in_pick) begin
        sel_gen_q <= cal_ctn_blk.tag.gen;
      end
    end
  end

  // UPDATE BOUNDARY
  // Frames of a training mode are counted from its start or the last
  // boundary, and the frame at which the count reaches the period is a
  // boundary. The pulse comes the clock after the frame's first beat.
  // The count is compared with the period ahead of the frame's tag, which
  // arrives late and only selects the result. A new mode starts from zero,
  // which never reaches a period above zero. The period is registered first,
  // because the compare is a carry chain behind a unit input.
  logic [UPD_W-1:0] period_q;
  logic [UPD_W-1:0] since_q;
  logic [UPD_W-1:0] since_step;
  logic since_reached;
  logic in_boundary;
  logic boundary_q;

  assign since_step = (since_q != '1) ? since_q + UPD_W'(1) : since_q;
  assign since_reached = period_q != '0 && since_q >= period_q;
  assign in_boundary = in_frame && in_train && !in_new_mode && since_reached;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= '0;
    end else begin
      period_q <= ctrl_trn_period;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '0;
      boundary_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      since_q <= '0;
      boundary_q <= 1'b0;
    end else begin
      boundary_q <= in_boundary;
      if (in_frame) begin
        if (in_boundary || !in_train || in_new_mode) begin
          since_q <= UPD_W'(1);
        end else begin
          since_q <= since_step;
        end
      end
    end
  end

  assign trn_ctrl_boundary = boundary_q;

  // STAGE 1: INPUT REGISTER
  logic                  valid_s1_q;
  logic                  frame_s1_q;
  logic                  pick_s1_q;
  logic                  gen_s1_q;
  logic     [SLOT_W-1:0] slot_s1_q;
  logic     [PAIR_W-1:0] pair_s1_q;
  logic     [KLOG_W-1:0] k_log2_s1_q;
  logic     [NCNT_W-1:0] n_elem_s1_q;
  logic     [SLOT_W-1:0] slots_m1_s1_q;
  ib_pair_t [ LANES-1:0] data_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      frame_s1_q <= 1'b0;
      pick_s1_q  <= 1'b0;
    end else begin
      valid_s1_q <= cal_ctn_valid && !ctrl_dp_clear;
      frame_s1_q <= in_frame;
      pick_s1_q  <= in_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (cal_ctn_valid) begin
      gen_s1_q      <= cal_ctn_blk.tag.gen;
      slot_s1_q     <= cal_ctn_blk.slot;
      pair_s1_q     <= in_pair;
      k_log2_s1_q   <= in_k_log2;
      n_elem_s1_q   <= in_n_elem;
      slots_m1_s1_q <= SLOT_W'(slots_of(in_n_elem) - NCNT_W'(1));
      for (int lane = 0; lane < LANES; lane++) begin
        data_s1_q[lane] <= cal_ctn_blk.lane_en[lane] ? cal_ctn_data[lane] : '0;
      end
    end
  end

  // BUFFER STATE
  buf_state_e [BUFFERS-1:0] state_q;
  buf_mode_t [BUFFERS-1:0] buf_mode_q;
  logic [BUFFERS-1:0][CHAINS-1:0][CBIN_MAX-1:0] avail_q;
  logic [BUFFERS-1:0][OWED_W-1:0] owed_q;  // element reads of taken rows still due
  logic older_q;  // buffer filled first, the one offered
  logic [BUFFERS-1:0] late_q;  // filled at or after the last boundary
  logic copy_q;
  logic copy_buf_q;
  logic skip_q;
  logic [BUFFERS-1:0] copying;
  logic [BUFFERS-1:0] release_now;
  logic [BUFFERS-1:0] drop_now;
  logic [BUFFERS-1:0] free_now;
  logic alloc_en;
  logic alloc_buf;
  logic frame_done;
  logic frame_done_buf;
  logic take_any;
  logic in_sof;
  logic [BUFFERS-1:0] rows_stale;

  // A take arrives the clock after the offer it was chosen from, and a frame
  // of another generation can clear that offer in between. The buffer on
  // offer is kept through a clock with a take, so the row's reads reach
  // owed_q before the buffer can be released.
  assign take_any = sgr_trn_take != '0;

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_free
    assign copying[buffer] = copy_q && copy_buf_q == 1'(buffer);
    assign release_now[buffer] = state_q[buffer] == BUF_FULL && avail_q[buffer] == '0
        && owed_q[buffer] == '0 && !(take_any && older_q == 1'(buffer));
    assign drop_now[buffer] = state_q[buffer] == BUF_FILL && frame_s1_q
        && (copying[buffer] || buf_mode_q[buffer].gen != sel_gen_q
        || buf_mode_q[buffer].gen != frame_gen_q);
    assign free_now[buffer] = state_q[buffer] == BUF_FREE || release_now[buffer]
        || drop_now[buffer];
  end

  // Rows of an older mode are dropped once a frame of another generation
  // arrives, selected or not, so they cannot outlive a mode that trains
  // nothing and alias the generation after it. The clear has priority over
  // the drop, so the frame start is taken here without it, which keeps the
  // block-wide clear off the drop logic.
  assign in_sof = cal_ctn_valid && cal_ctn_first && cal_ctn_blk.tag.sof;

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_stale
    assign rows_stale[buffer] = (in_sof && cal_ctn_blk.tag.gen != buf_mode_q[buffer].gen)
        || (started_q && frame_gen_q != buf_mode_q[buffer].gen);
  end

  assign alloc_en  = pick_s1_q && free_now != '0;
  assign alloc_buf = !free_now[0];

  // COPY
  logic                 copy_write;
  logic                 copy_buf;
  logic                 slot_first_s1;
  logic                 slot_last_s1;
  logic                 frame_last_s1;
  logic [   PAIR_W-1:0] pair_last_s1;
  logic [   BUF_AW-1:0] wr_word_s1;
  logic [SAMPLE_AW-1:0] wr_addr_s1;

  assign copy_write = valid_s1_q && (alloc_en || (copy_q && !frame_s1_q));
  assign copy_buf = alloc_en ? alloc_buf : copy_buf_q;
  assign pair_last_s1 = PAIR_W'((8'd1 << (k_log2_s1_q - KLOG_W'(1))) - 8'd1);
  assign slot_first_s1 = slot_s1_q == '0;
  assign slot_last_s1 = slot_s1_q == slots_m1_s1_q;
  assign frame_last_s1 = slot_last_s1 && pair_s1_q == pair_last_s1;
  assign wr_word_s1    = (BUF_AW'(slot_s1_q) << (k_log2_s1_q - KLOG_W'(2)))
      | BUF_AW'(pair_s1_q[PAIR_W-1:1]);
  assign wr_addr_s1 = {wr_word_s1, copy_buf};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q     <= 1'b0;
      copy_buf_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      copy_q     <= 1'b0;
      copy_buf_q <= 1'b0;
    end else if (alloc_en) begin
      copy_q     <= 1'b1;
      copy_buf_q <= alloc_buf;
    end else if (frame_s1_q || (copy_write && frame_last_s1)) begin
      copy_q <= 1'b0;
    end
  end

  // ROW ENERGIES
  logic [CHAINS-1:0]            nrg_wr_en;
  logic [PAIR_W-1:0]            nrg_wr_addr;
  logic [HALVES-1:0][NRG_W-1:0] nrg_wr_data;

  ib_trn_nrg u_nrg (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .beat_valid(copy_write),
      .beat_data(data_s1_q),
      .beat_pair(pair_s1_q),
      .beat_buf(copy_buf),
      .beat_slot_first(slot_first_s1),
      .beat_slot_last(slot_last_s1),
      .beat_frame_last(frame_last_s1),
      .nrg_wr_en(nrg_wr_en),
      .nrg_wr_addr(nrg_wr_addr),
      .nrg_wr_data(nrg_wr_data),
      .frame_done(frame_done),
      .frame_done_buf(frame_done_buf)
  );

  // TAKES, READS AND BUFFER STATES
  // A buffer becomes full when the energies of its last pair are written,
  // unless it was dropped or given to a newer frame since. Takes and reads
  // always belong to the buffer on offer.
  logic       [        1:0] take_count;
  logic       [        1:0] read_count;
  logic       [ OWED_W-1:0] take_elems;
  buf_state_e [BUFFERS-1:0] state_next;

  assign take_count = 2'(sgr_trn_take[0]) + 2'(sgr_trn_take[1]);
  assign read_count = 2'(sgr_trn_rd_en[0]) + 2'(sgr_trn_rd_en[1]);
  assign take_elems = OWED_W'(take_count) * OWED_W'(buf_mode_q[older_q].n_elem);

  always_comb begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      state_next[buffer] = state_q[buffer];
      if (alloc_en && alloc_buf == 1'(buffer)) begin
        state_next[buffer] = BUF_FILL;
      end else if (free_now[buffer]) begin
        state_next[buffer] = BUF_FREE;
      end else if (frame_done && frame_done_buf == 1'(buffer) && state_q[buffer] == BUF_FILL
                   && !copying[buffer]) begin
        state_next[buffer] = BUF_FULL;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {BUFFERS{BUF_FREE}};
      avail_q <= '0;
      owed_q  <= '0;
      older_q <= 1'b0;
      skip_q  <= 1'b0;
    end else if (ctrl_dp_clear) begin
      state_q <= {BUFFERS{BUF_FREE}};
      avail_q <= '0;
      owed_q  <= '0;
      older_q <= 1'b0;
      skip_q  <= 1'b0;
    end else begin
      state_q <= state_next;
      skip_q  <= pick_s1_q && free_now == '0;

      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (rows_stale[buffer] || state_next[buffer] != BUF_FULL) begin
          avail_q[buffer] <= '0;
        end else if (state_q[buffer] != BUF_FULL) begin
          for (int chain = 0; chain < CHAINS; chain++) begin
            avail_q[buffer][chain] <= bins_of(buf_mode_q[buffer].k_log2);
          end
        end else if (older_q == 1'(buffer)) begin
          for (int chain = 0; chain < CHAINS; chain++) begin
            if (sgr_trn_take[chain]) begin
              avail_q[buffer][chain][sgr_trn_take_bin[chain]] <= 1'b0;
            end
          end
        end
        if (state_next[buffer] == BUF_FREE || state_q[buffer] == BUF_FREE) begin
          owed_q[buffer] <= '0;
        end else if (older_q == 1'(buffer)) begin
          owed_q[buffer] <= owed_q[buffer] + take_elems - OWED_W'(read_count);
        end
      end

      if (state_next[older_q] == BUF_FREE || (alloc_en && alloc_buf == older_q)) begin
        older_q <= (state_next[!older_q] != BUF_FREE) ? !older_q : older_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_en) begin
      buf_mode_q[alloc_buf] <= '{gen: gen_s1_q, k_log2: k_log2_s1_q, n_elem: n_elem_s1_q};
    end
  end

  // HOLD FOR THE SOLVER
  // Only a boundary that control takes marks. One that control skips, for
  // example during a refresh hold or before the last commit has taken effect,
  // clears nothing, so the refresh that a later boundary latches still solves
  // on the frames selected before it. A scan group or a dump hold asks with a
  // mark. The take comes from a flop in the clock after the pulse, so it
  // spares the buffer that the boundary frame was given in the pulse clock.
  logic [BUFFERS-1:0] alloc_mask;
  logic [BUFFERS-1:0] alloc_last_q;  // allocated in the clock before
  logic [BUFFERS-1:0] mark_clear;

  assign alloc_mask = alloc_en ? BUFFERS'(1) << alloc_buf : '0;
  assign mark_clear = ({BUFFERS{slv_trn_mark}} | ({BUFFERS{ctrl_trn_take}} & ~alloc_last_q))
      & ~alloc_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_last_q <= '0;
    end else begin
      alloc_last_q <= alloc_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
    end else if (ctrl_dp_clear) begin
      late_q <= '0;
    end else begin
      late_q <= (late_q | alloc_mask) & ~mark_clear;
    end
  end

  assign trn_ctrl_skip = skip_q;
  assign trn_slv_early = (state_q[0] != BUF_FREE && !late_q[0])
      || (state_q[1] != BUF_FREE && !late_q[1]);
  // A picked frame counts as busy before its buffer is allocated, to avoid a
  // one-clock low when it follows the release of the last full buffer.
  assign trn_ctrl_busy = state_q[0] != BUF_FREE || state_q[1] != BUF_FREE || pick_s1_q;

  // OFFER
  // Late buffers are masked with the hold of the clock before, so no path
  // runs from the solver through here into the array's admission. In the
  // clock the hold rises the offer is still that of the clock before. This
  // admits nothing late, because the array takes a bin only after seeing it
  // on offer for two clocks, and the hold rises either with a mark, which
  // clears the flags at the same edge, or a few clocks after a boundary,
  // long before the boundary frame's buffer is full.
  logic hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= slv_trn_hold;
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_offer
    assign trn_sgr_offer[chain].gen = buf_mode_q[older_q].gen;
    assign trn_sgr_offer[chain].avail =
        (state_q[older_q] == BUF_FULL && !(hold_q && late_q[older_q]))
        ? avail_q[older_q][chain] : '0;
  end

  // TRAINING GENERATION
  // The older buffer that holds rows decides first, so an old frame whose
  // copy is still finishing keeps the array in its mode until it is offered
  // and released. With both buffers free the last frame at the input decides.
  logic held;

  assign held = state_q[older_q] != BUF_FREE;
  assign trn_sgr_gen_valid = held || started_q;
  assign trn_sgr_gen = held ? buf_mode_q[older_q].gen : frame_gen_q;

  // SAMPLE AND ENERGY RAMS, ONE SET PER CHAIN
  logic [KLOG_W-1:0] rd_half_log;

  assign rd_half_log = buf_mode_q[older_q].k_log2 - KLOG_W'(2);

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    logic         [CBIN_W-1:0]            rd_pair_half;  // p div 2 of the bin read
    logic                                 rd_high;  // the bin read is p + K/2
    logic         [BUF_AW-1:0]            rd_word;
    ib_pair_t     [ LANES-1:0]            sample_rd_data;
    logic         [HALVES-1:0][NRG_W-1:0] nrg_rd_data;
    logic                                 rd_s1_q;
    logic         [LANE_W-1:0]            rd_lane_s1_q;
    logic                                 rd_high_s1_q;
    ib_trn_elem_t                         rd_out_q;

    assign rd_pair_half = sgr_trn_rd_bin[chain] & ~({CBIN_W{1'b1}} << rd_half_log);
    assign rd_high = sgr_trn_rd_bin[chain][$clog2(CBIN_W)'(rd_half_log)];
    assign rd_word = (BUF_AW'(sgr_trn_rd_elem[chain][ELEM_W-1:LANE_W]) << rd_half_log)
        | BUF_AW'(rd_pair_half);

    ib_ram_1r1w #(
        .DEPTH(SAMPLE_DEPTH),
        .WIDTH(WORD_W)
    ) u_sample (
        .clk(clk),
        .wr_en(copy_write && pair_s1_q[0] == 1'(chain)),
        .wr_addr(wr_addr_s1),
        .wr_data(data_s1_q),
        .rd_en(sgr_trn_rd_en[chain]),
        .rd_addr({rd_word, older_q}),
        .rd_data(sample_rd_data)
    );

    ib_ram_1r1w #(
        .DEPTH(HALF_MAX),
        .WIDTH(HALVES * NRG_W)
    ) u_energy (
        .clk(clk),
        .wr_en(nrg_wr_en[chain]),
        .wr_addr(nrg_wr_addr),
        .wr_data(nrg_wr_data),
        .rd_en(sgr_trn_rd_en[chain]),
        .rd_addr({rd_pair_half[PAIR_W-2:0], older_q}),
        .rd_data(nrg_rd_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_s1_q <= 1'b0;
      end else begin
        rd_s1_q <= sgr_trn_rd_en[chain];
      end
    end

    always_ff @(posedge clk) begin
      if (sgr_trn_rd_en[chain]) begin
        rd_lane_s1_q <= sgr_trn_rd_elem[chain][LANE_W-1:0];
        rd_high_s1_q <= rd_high;
      end
      if (rd_s1_q) begin
        rd_out_q.energy <= nrg_rd_data[rd_high_s1_q];
        rd_out_q.x      <= sample_rd_data[rd_lane_s1_q][rd_high_s1_q];
      end
    end

    assign trn_sgr_rd_data[chain] = rd_out_q;
  end

endmodule
