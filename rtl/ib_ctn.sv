// Corner turn from element blocks to bin-pair columns through a ring buffer.
module ib_ctn
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,

    input logic                 cal_ctn_valid,
    input logic                 cal_ctn_first,
    input ib_blk_t              cal_ctn_blk,
    input ib_pair_t [LANES-1:0] cal_ctn_data,

    output logic                 ctn_bwe_valid,
    output ib_ctb_t              ctn_bwe_beat,
    output ib_pair_t [LANES-1:0] ctn_bwe_data
);

  // The ring holds two frames of the largest size. A frame is released for
  // reading when its last slot starts, and its space returns to the writer
  // once its last beat has been read.
  localparam int unsigned RING_DEPTH = 2 * SLOTS * HALF_MAX;  // 512 beats
  localparam int unsigned RING_AW = $clog2(RING_DEPTH);
  localparam int unsigned PTR_W = RING_AW + 1;  // with the wrap bit
  localparam int unsigned HLOG_W = 3;  // log2 of K/2, 3..6
  localparam int unsigned QUEUE_DEPTH = 32;  // frames released and not yet read

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct packed {
    ptr_t              base;
    logic [SLOT_W-1:0] slots_m1;      // S - 1
    logic [HLOG_W-1:0] half_log;      // log2 of K/2
    ib_tag_t           tag;
    logic [LANES-1:0]  lane_en_last;  // lanes of column S - 1
  } frame_t;

  // INPUT REGISTER
  logic                  valid_s1_q;
  logic                  first_s1_q;
  ib_blk_t               blk_s1_q;
  logic     [SLOT_W-1:0] slots_m1_s1_q;
  logic     [HLOG_W-1:0] half_log_s1_q;
  ib_pair_t [ LANES-1:0] data_s1_q;
  logic     [NCNT_W-1:0] in_n_elem;
  logic     [KLOG_W-1:0] in_k_log2;

  assign in_n_elem = ctrl_mode[cal_ctn_blk.tag.gen].n_elem;
  assign in_k_log2 = ctrl_mode[cal_ctn_blk.tag.gen].k_log2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= cal_ctn_valid && !ctrl_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (cal_ctn_valid) begin
      first_s1_q    <= cal_ctn_first;
      blk_s1_q      <= cal_ctn_blk;
      slots_m1_s1_q <= SLOT_W'(slots_of(in_n_elem) - NCNT_W'(1));
      half_log_s1_q <= HLOG_W'(in_k_log2 - KLOG_W'(1));
      data_s1_q     <= cal_ctn_data;
    end
  end

  // WRITE SIDE
  ptr_t    wr_ptr_q;
  ptr_t    frame_base_q;
  ib_tag_t frame_tag_q;
  logic    wr_frame_start;
  logic    wr_release;
  frame_t  wr_frame;

  assign wr_frame_start = valid_s1_q && first_s1_q && blk_s1_q.tag.sof;
  assign wr_release = valid_s1_q && first_s1_q && blk_s1_q.slot == slots_m1_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (ctrl_dp_clear) begin
      wr_ptr_q <= '0;
    end else if (valid_s1_q) begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_frame_start) begin
      frame_base_q <= wr_ptr_q;
      frame_tag_q  <= blk_s1_q.tag;
    end
  end

  always_comb begin
    wr_frame.base         = wr_frame_start ? wr_ptr_q : frame_base_q;
    wr_frame.slots_m1     = slots_m1_s1_q;
    wr_frame.half_log     = half_log_s1_q;
    wr_frame.tag          = wr_frame_start ? blk_s1_q.tag : frame_tag_q;
    wr_frame.lane_en_last = blk_s1_q.lane_en;
  end

  // FRAME QUEUE
  // The ready and count outputs are watched by the bound checker only,
  // because the writer has no way to wait.
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_valid;
  logic queue_pop;
  frame_t queue_head;

  ib_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_dp_clear),
      .in_valid(wr_release),
      .in_ready(queue_in_ready),
      .in_data(wr_frame),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_head),
      .count(queue_count)
  );

  // READ SIDE
  logic                  rd_active_q;
  logic    [ SLOT_W-1:0] rd_slots_m1_q;
  logic    [ HLOG_W-1:0] rd_half_log_q;
  ib_tag_t               rd_tag_q;
  logic    [  LANES-1:0] rd_lane_en_last_q;
  ptr_t                  rd_end_q;
  logic    [ PAIR_W-1:0] rd_pair_q;
  logic    [ SLOT_W-1:0] rd_slot_q;
  logic    [RING_AW-1:0] rd_pair_addr_q;
  logic    [RING_AW-1:0] rd_addr_q;
  /* verilator lint_off UNUSEDSIGNAL */
  ptr_t                  free_ptr_q;  // start of the oldest unread frame, for the checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  rd_col_last;
  logic                  rd_frame_last;
  logic    [RING_AW-1:0] rd_half;
  logic    [ PAIR_W-1:0] rd_pair_last;
  ptr_t                  head_size;

  assign rd_half       = RING_AW'(1) << rd_half_log_q;
  assign rd_pair_last  = PAIR_W'(rd_half - RING_AW'(1));
  assign rd_col_last   = rd_slot_q == rd_slots_m1_q;
  assign rd_frame_last = rd_active_q && rd_col_last && rd_pair_q == rd_pair_last;
  assign queue_pop     = queue_valid && (!rd_active_q || rd_frame_last) && !ctrl_dp_clear;
  assign head_size     = PTR_W'({1'b0, queue_head.slots_m1} + 3'd1) << queue_head.half_log;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      free_ptr_q  <= '0;
    end else if (ctrl_dp_clear) begin
      rd_active_q <= 1'b0;
      free_ptr_q  <= '0;
    end else begin
      if (queue_pop) begin
        rd_active_q <= 1'b1;
      end else if (rd_frame_last) begin
        rd_active_q <= 1'b0;
      end
      if (rd_frame_last) begin
        free_ptr_q <= rd_end_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      rd_slots_m1_q     <= queue_head.slots_m1;
      rd_half_log_q     <= queue_head.half_log;
      rd_tag_q          <= queue_head.tag;
      rd_lane_en_last_q <= queue_head.lane_en_last;
      rd_end_q          <= queue_head.base + head_size;
      rd_pair_q         <= '0;
      rd_slot_q         <= '0;
      rd_pair_addr_q    <= queue_head.base[RING_AW-1:0];
      rd_addr_q         <= queue_head.base[RING_AW-1:0];
    end else if (rd_active_q) begin
      if (rd_col_last) begin
        rd_pair_q      <= rd_pair_q + PAIR_W'(1);
        rd_slot_q      <= '0;
        rd_pair_addr_q <= rd_pair_addr_q + RING_AW'(1);
        rd_addr_q      <= rd_pair_addr_q + RING_AW'(1);
      end else begin
        rd_slot_q <= rd_slot_q + SLOT_W'(1);
        rd_addr_q <= rd_addr_q + rd_half;
      end
    end
  end

  // RING RAM
  // Every lane and half of a beat shares one address, so the ring is one RAM
  // of 320-bit words. Eight RAMs of 40 bits would leave 24 bits of every
  // 64-bit macro word unused and take 32 macros instead of 20.
  ib_pair_t [LANES-1:0] ring_rd_data;

  ib_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH($bits(ib_pair_t) * LANES)
  ) u_ram (
      .clk(clk),
      .wr_en(valid_s1_q),
      .wr_addr(wr_ptr_q[RING_AW-1:0]),
      .wr_data(data_s1_q),
      .rd_en(rd_active_q),
      .rd_addr(rd_addr_q),
      .rd_data(ring_rd_data)
  );

  // READ PIPELINE
  logic    rd_valid_s1_q;
  ib_ctb_t rd_beat_s1_q;
  ib_ctb_t rd_beat;

  always_comb begin
    rd_beat.tag     = rd_tag_q;
    rd_beat.tag.sof = rd_pair_q == '0 && rd_slot_q == '0;
    rd_beat.pair    = rd_pair_q;
    rd_beat.slot    = rd_slot_q;
    rd_beat.last    = rd_col_last;
    rd_beat.lane_en = rd_col_last ? rd_lane_en_last_q : '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1_q <= 1'b0;
    end else begin
      rd_valid_s1_q <= rd_active_q && !ctrl_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_active_q) begin
      rd_beat_s1_q <= rd_beat;
    end
  end

  // OUTPUT REGISTER
  logic                 out_valid_q;
  ib_ctb_t              out_beat_q;
  ib_pair_t [LANES-1:0] out_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= rd_valid_s1_q && !ctrl_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_s1_q) begin
      out_beat_q <= rd_beat_s1_q;
      out_data_q <= ring_rd_data;
    end
  end

  assign ctn_bwe_valid = out_valid_q;
  assign ctn_bwe_beat  = out_beat_q;
  assign ctn_bwe_data  = out_data_q;

endmodule
