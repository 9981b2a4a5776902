module ib_conserve_fv
  import ib_pkg::*;
#(
    parameter int unsigned N_MAX = 8,  // elements of the widest mode tried
    parameter int unsigned DRAIN_CLOCKS = 48,  // input idle time after which nothing is left inside
    parameter int unsigned FRAMES_IN_FLIGHT = 4,
    parameter bit DATA_CHECK = 1'b1,  // calibrated samples coded by position
    parameter int unsigned DATA_LANE = 3  // lane whose engine beats are checked
) (
    input logic clk,

    // FREE CHOICES
    input logic                 free_go,
    input logic                 free_flip,
    input logic                 free_commit,
    input logic                 free_rot,
    input ib_pair_t [LANES-1:0] free_data,
    input logic     [      3:0] free_n0,
    input logic     [      3:0] free_n1,
    input logic     [      1:0] free_tbl,
    input logic                 free_gen
);

  localparam int unsigned HALF = 8;  // K = 16 in both modes
  localparam int unsigned FRAME_W = $clog2(FRAMES_IN_FLIGHT);
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CLOCKS + 1);

  // RESET AND MODES
  // The proof starts from this initial value, as nothing above the harness
  // can reset it.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT

  // The units reset on rst_n asynchronously and the harness synchronously.
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  function automatic ib_mode_t legal_mode(input logic [3:0] n_code, input logic tbl);
    logic [NCNT_W-1:0] n_elem;
    n_elem = NCNT_W'(n_code) + 1'b1;
    if (n_elem < NCNT_W'(2)) n_elem = NCNT_W'(2);
    if (n_elem > NCNT_W'(N_MAX)) n_elem = NCNT_W'(N_MAX);
    legal_mode = '0;
    legal_mode.n_elem = n_elem;
    legal_mode.k_log2 = KLOG_W'(4);
    legal_mode.m_beams = MCNT_W'(1);
    legal_mode.p_period = PERIOD_W'(slots_of(n_elem));
    legal_mode.r_decim = PERIOD_W'(1);
    legal_mode.tbl_sel = tbl;
  endfunction

  ib_mode_t [1:0] mode_q;
  ib_mode_t [1:0] ctrl_mode;

  always_ff @(posedge clk) if (start_q) mode_q <= ctrl_mode;

  always_comb begin
    ctrl_mode = mode_q;
    if (start_q) begin
      ctrl_mode[0] = legal_mode(free_n0, free_tbl[0]);
      ctrl_mode[1] = legal_mode(free_n1, free_tbl[1]);
    end
  end

  // FFT OUTPUT SOURCE
  // Blocks of eight consecutive beats in slot order, any gap between blocks,
  // at most one generation change.
  logic src_busy_q;
  logic [PAIR_W-1:0] src_beat_q;
  logic [SLOT_W-1:0] src_slot_q;
  logic src_gen_q;
  logic src_flipped_q;
  ib_blk_t src_blk_q;
  logic src_start;
  logic src_new_gen;
  logic [PAIR_W-1:0] src_beat;
  logic src_end;
  ib_blk_t src_blk;

  logic fft_cal_valid;
  logic fft_cal_first;
  ib_blk_t fft_cal_blk;

  assign src_start = rst_n && free_go && !src_busy_q;
  assign src_new_gen = src_gen_q ^ (free_flip && !src_flipped_q);
  assign src_beat = src_start ? '0 : src_beat_q;
  assign src_end = fft_cal_valid && src_beat == PAIR_W'(HALF - 1);

  always_comb begin
    src_blk = src_blk_q;
    if (src_slot_q == '0) begin
      src_blk.tag.sof = 1'b1;
      src_blk.tag.gen = src_new_gen;
      src_blk.tag.commit = free_commit;
      src_blk.tag.rot = free_rot;
    end else begin
      src_blk.tag.sof = 1'b0;
    end
    src_blk.slot = src_slot_q;
    src_blk.lane_en = lanes_of(ctrl_mode[src_blk.tag.gen].n_elem, src_slot_q);
  end

  assign fft_cal_valid = src_start || src_busy_q;
  assign fft_cal_first = src_start;
  assign fft_cal_blk   = src_start ? src_blk : src_blk_q;

  always_ff @(posedge clk)
    if (!rst_n) begin
      src_busy_q <= 1'b0;
      src_beat_q <= '0;
      src_slot_q <= '0;
      src_gen_q <= free_gen;
      src_flipped_q <= 1'b0;
      src_blk_q <= '0;
    end else if (fft_cal_valid) begin
      src_busy_q <= !src_end;
      src_beat_q <= src_beat + 1'b1;
      if (src_start) begin
        src_blk_q <= src_blk;
        if (src_slot_q == '0) begin
          src_gen_q <= src_new_gen;
          src_flipped_q <= src_flipped_q || src_new_gen != src_gen_q;
        end
      end
      if (src_end)
        src_slot_q <= NCNT_W'(fft_cal_blk.slot) + 1'b1 == slots_of(
            ctrl_mode[fft_cal_blk.tag.gen].n_elem
        ) ? '0 : fft_cal_blk.slot + 1'b1;
    end

  // UNITS
  logic cal_ctn_valid;
  logic cal_ctn_first;
  ib_blk_t cal_ctn_blk;
  ib_pair_t [LANES-1:0] cal_ctn_data;
  // verilator lint_off UNUSEDSIGNAL
  ib_tbl_rsp_t cal_ctrl_tbl_rsp;
  // verilator lint_on UNUSEDSIGNAL

  logic ctn_bwe_valid;
  ib_ctb_t ctn_bwe_beat;
  // Only the lane under check is read.
  // verilator lint_off UNUSEDSIGNAL
  ib_pair_t [LANES-1:0] ctn_bwe_data;
  // verilator lint_on UNUSEDSIGNAL

  ib_cal u_cal (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(1'b0),
      .ctrl_mode(ctrl_mode),
      .ctrl_tbl_req('0),
      .cal_ctrl_tbl_rsp(cal_ctrl_tbl_rsp),
      .fft_cal_valid(fft_cal_valid),
      .fft_cal_first(fft_cal_first),
      .fft_cal_blk(fft_cal_blk),
      .fft_cal_data(free_data),
      .cal_ctn_valid(cal_ctn_valid),
      .cal_ctn_first(cal_ctn_first),
      .cal_ctn_blk(cal_ctn_blk),
      .cal_ctn_data(cal_ctn_data)
  );

  ib_ctn u_ctn (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(1'b0),
      .ctrl_mode(ctrl_mode),
      .cal_ctn_valid(cal_ctn_valid),
      .cal_ctn_first(cal_ctn_first),
      .cal_ctn_blk(cal_ctn_blk),
      .cal_ctn_data(cal_ctn_data),
      .ctn_bwe_valid(ctn_bwe_valid),
      .ctn_bwe_beat(ctn_bwe_beat),
      .ctn_bwe_data(ctn_bwe_data)
  );

  // BLOCKS THROUGH CALIBRATION
  ib_blk_t blk_side_q[FRAMES_IN_FLIGHT];
  logic [FRAME_W-1:0] blk_wr_q;
  logic [FRAME_W-1:0] blk_rd_q;
  logic [FRAME_W:0] blk_count_q;
  logic [PAIR_W:0] cal_beat_q;  // beats of the open output block, zero when none is open
  logic [PAIR_W:0] cal_beat;

  assign cal_beat = cal_ctn_first ? '0 : cal_beat_q;

  always_ff @(posedge clk)
    if (!rst_n) begin
      blk_wr_q <= '0;
      blk_rd_q <= '0;
      blk_count_q <= '0;
      cal_beat_q <= '0;
    end else begin
      if (fft_cal_valid && fft_cal_first) blk_side_q[blk_wr_q] <= fft_cal_blk;
      blk_wr_q <= blk_wr_q + FRAME_W'(fft_cal_valid && fft_cal_first);
      blk_rd_q <= blk_rd_q + FRAME_W'(cal_ctn_valid && cal_ctn_first);
      blk_count_q <= blk_count_q + (FRAME_W + 1)'(fft_cal_valid && fft_cal_first) -
          (FRAME_W + 1)'(cal_ctn_valid && cal_ctn_first);
      if (cal_ctn_valid)
        cal_beat_q <= cal_beat + 1'b1 == (PAIR_W + 1)'(HALF) ? '0 : cal_beat + 1'b1;
    end

  always_ff @(posedge clk) begin
    a_cal_no_stray_beat : assert (!rst_n || !(cal_ctn_valid && !cal_ctn_first && cal_beat_q == '0));
    a_cal_consecutive :
    assert (!rst_n || !(cal_beat_q != '0 && !(cal_ctn_valid && !cal_ctn_first)));
    a_cal_block_known : assert (!rst_n || !(cal_ctn_valid && cal_ctn_first && blk_count_q == '0));
    a_cal_block_side :
    assert (!rst_n || !(cal_ctn_valid && cal_ctn_first && cal_ctn_blk != blk_side_q[blk_rd_q]));
    a_cal_block_room :
    assert (!rst_n || !(blk_count_q == (FRAME_W + 1)'(FRAMES_IN_FLIGHT) && fft_cal_valid && fft_cal_first));
  end

  // FRAMES INTO THE ENGINE
  ib_tag_t frame_tag_q[FRAMES_IN_FLIGHT];
  logic [FRAME_W-1:0] frame_wr_q;
  logic [FRAME_W-1:0] frame_rd_q;
  logic [FRAME_W:0] frame_count_q;
  logic frame_push;
  logic frame_pop;

  assign frame_push = fft_cal_valid && fft_cal_first && fft_cal_blk.tag.sof;
  assign frame_pop  = ctn_bwe_valid && ctn_bwe_beat.tag.sof;

  always_ff @(posedge clk)
    if (!rst_n) begin
      frame_wr_q <= '0;
      frame_rd_q <= '0;
      frame_count_q <= '0;
    end else begin
      if (frame_push) frame_tag_q[frame_wr_q] <= fft_cal_blk.tag;
      frame_wr_q <= frame_wr_q + FRAME_W'(frame_push);
      frame_rd_q <= frame_rd_q + FRAME_W'(frame_pop);
      frame_count_q <= frame_count_q + (FRAME_W + 1)'(frame_push) - (FRAME_W + 1)'(frame_pop);
    end

  // ENGINE INPUT ORDER
  logic [PAIR_W-1:0] order_pair_q;
  logic [SLOT_W-1:0] order_slot_q;
  logic order_gen_q;
  logic order_gen;
  logic order_pair_end;

  assign order_gen = ctn_bwe_beat.tag.sof ? ctn_bwe_beat.tag.gen : order_gen_q;
  assign order_pair_end = NCNT_W'(order_slot_q) + 1'b1 == slots_of(ctrl_mode[order_gen].n_elem);

  always_ff @(posedge clk)
    if (!rst_n) begin
      order_pair_q <= '0;
      order_slot_q <= '0;
      order_gen_q  <= 1'b0;
    end else if (ctn_bwe_valid) begin
      order_gen_q  <= order_gen;
      order_slot_q <= order_pair_end ? '0 : order_slot_q + 1'b1;
      if (order_pair_end)
        order_pair_q <= order_pair_q == PAIR_W'(HALF - 1) ? '0 : order_pair_q + 1'b1;
    end

  always_ff @(posedge clk) begin
    a_ctn_pair : assert (!rst_n || !ctn_bwe_valid || ctn_bwe_beat.pair == order_pair_q);
    a_ctn_column : assert (!rst_n || !ctn_bwe_valid || ctn_bwe_beat.slot == order_slot_q);
    a_ctn_sof :
    assert (!rst_n || !ctn_bwe_valid ||
        ctn_bwe_beat.tag.sof == (order_pair_q == '0 && order_slot_q == '0));
    a_ctn_last : assert (!rst_n || !ctn_bwe_valid || ctn_bwe_beat.last == order_pair_end);
    a_ctn_gen : assert (!rst_n || !ctn_bwe_valid || ctn_bwe_beat.tag.gen == order_gen);
    a_ctn_lanes :
    assert (!rst_n || !ctn_bwe_valid || ctn_bwe_beat.lane_en == lanes_of(
        ctrl_mode[order_gen].n_elem, order_slot_q
    ));
    a_frame_known : assert (!rst_n || !(frame_pop && frame_count_q == '0));
    a_frame_tag : assert (!rst_n || !(frame_pop && ctn_bwe_beat.tag != frame_tag_q[frame_rd_q]));
    a_frame_room :
    assert (!rst_n || !(frame_push && !frame_pop && frame_count_q == (FRAME_W + 1)'(FRAMES_IN_FLIGHT)));
  end

  // NOTHING LEFT BEHIND
  // Beats in at the FFT output and out at the engine input must balance once
  // the source has been idle for DRAIN_CLOCKS.
  logic [9:0] pending_q;
  logic [DRAIN_W-1:0] idle_q;

  always_ff @(posedge clk)
    if (!rst_n) begin
      pending_q <= '0;
      idle_q <= '0;
    end else begin
      pending_q <= pending_q + 10'(fft_cal_valid) - 10'(ctn_bwe_valid);
      idle_q <= fft_cal_valid ? '0 : idle_q == DRAIN_W'(DRAIN_CLOCKS) ? idle_q : idle_q + 1'b1;
    end

  always_ff @(posedge clk) begin
    a_no_extra_beat : assert (!rst_n || !(ctn_bwe_valid && pending_q == '0 && !fft_cal_valid));
    a_drained : assert (!rst_n || idle_q != DRAIN_W'(DRAIN_CLOCKS) || pending_q == '0);
  end

  // CORNER TURN DATA
  // Every calibrated sample carries its own frame (modulo four), column, pair
  // and lane, so each engine beat shows where its data came from.
  logic [1:0] cal_frame_q;
  logic [1:0] cal_frame;
  logic [SLOT_W-1:0] cal_slot_q;
  logic [SLOT_W-1:0] cal_slot;
  logic [1:0] out_frame_q;
  logic [1:0] out_frame;

  assign cal_frame = cal_ctn_first && cal_ctn_blk.tag.sof ? cal_frame_q + 1'b1 : cal_frame_q;
  assign cal_slot  = cal_ctn_first ? cal_ctn_blk.slot : cal_slot_q;
  assign out_frame = ctn_bwe_beat.tag.sof ? out_frame_q + 1'b1 : out_frame_q;

  always_ff @(posedge clk)
    if (!rst_n) begin
      cal_frame_q <= '1;
      cal_slot_q  <= '0;
      out_frame_q <= '1;
    end else begin
      if (cal_ctn_valid) begin
        cal_frame_q <= cal_frame;
        cal_slot_q  <= cal_slot;
      end
      if (ctn_bwe_valid) out_frame_q <= out_frame;
    end

  function automatic ib_pair_t sample_code(input logic [1:0] frame, input logic [SLOT_W-1:0] slot,
                                           input logic [PAIR_W-1:0] pair,
                                           input logic [LANE_W-1:0] lane);
    sample_code = '0;
    sample_code[0].re = DP_W'({1'b1, frame, slot, pair, lane});
    sample_code[1].re = DP_W'({1'b1, ~frame, slot, pair, lane});
  endfunction

  if (DATA_CHECK) begin : g_code
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      always_comb
        u_coded :
        assume (!cal_ctn_valid || cal_ctn_data[lane] == sample_code(
            cal_frame, cal_slot, cal_beat[PAIR_W-1:0], lane
        ));

      if (lane == DATA_LANE) begin : g_check
        always_ff @(posedge clk)
          a_coded :
          assert (!rst_n || !ctn_bwe_valid || !ctn_bwe_beat.lane_en[lane] ||
              ctn_bwe_data[lane] == sample_code(
              out_frame, ctn_bwe_beat.slot, ctn_bwe_beat.pair, lane
          ));
      end
    end
  end

  // REACH
  always_ff @(posedge clk) begin
    c_two_columns_out :
    cover (rst_n && ctn_bwe_valid && ctn_bwe_beat.last && ctn_bwe_beat.slot == SLOT_W'(1) &&
        ctn_bwe_beat.pair == PAIR_W'(HALF - 1));
    c_second_frame_out : cover (rst_n && frame_pop && out_frame == 2'd1);
    c_new_gen_out :
    cover (rst_n && frame_pop && out_frame == 2'd1 && ctn_bwe_beat.tag.gen != order_gen_q);
    c_third_two_column_frame_out :
    cover (rst_n && frame_pop && out_frame == 2'd2 && slots_of(
        ctrl_mode[ctn_bwe_beat.tag.gen].n_elem
    ) == NCNT_W'(2));
  end

endmodule
