// Run-time-sized two-path pipelined FFT with a natural-order output.
module ib_fft
  import ib_pkg::*;
#(
    parameter bit          INVERSE = 1'b0,
    parameter int unsigned SIDE_W  = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  in_valid,
    input  logic                  in_first,
    input  logic     [KLOG_W-1:0] in_k_log2,
    input  ib_pair_t              in_data,
    input  logic     [SIDE_W-1:0] in_side,
    output logic                  out_valid,
    output logic                  out_first,
    output logic                  out_last,
    output ib_pair_t              out_data,
    output logic     [SIDE_W-1:0] out_side
);

  localparam int unsigned STAGES = KLOG_MAX;
  // A block is read out only once it is complete, while the next block is written
  // behind it. Two K = 128 blocks therefore set the reorder buffer size.
  localparam int unsigned ROB_DEPTH = 2 * HALF_MAX;  // pairs
  localparam int unsigned ROB_AW = $clog2(ROB_DEPTH);
  localparam int unsigned TAG_DEPTH = 24;  // blocks from input to readout, 21 at most
  localparam int unsigned TAG_W = SIDE_W + KLOG_W;
  localparam int unsigned TAG_CW = $clog2(TAG_DEPTH + 1);

  // The tag queue is in flops, so a wide side band must go to a RAM queue instead.
  if (TAG_DEPTH * TAG_W > 4096) begin : g_side_too_wide
    $error("ib_fft: SIDE_W %0d is too wide for the flop tag queue", SIDE_W);
  end

  function automatic logic [PAIR_W-1:0] last_pair(input logic [KLOG_W-1:0] k_log2);
    last_pair = PAIR_W'((HALF_MAX >> (KLOG_W'(KLOG_MAX) - k_log2)) - 1);
  endfunction

  function automatic logic [PAIR_W-1:0] bit_reverse(input logic [PAIR_W-1:0] value);
    for (int bit_index = 0; bit_index < PAIR_W; bit_index++) begin
      bit_reverse[bit_index] = value[PAIR_W-1-bit_index];
    end
  endfunction

  // INPUT
  // Beats outside a block are dropped, which also discards the tail of a block cut
  // short by clear.
  logic              in_open_q;  // inside a block
  logic [PAIR_W-1:0] in_beat_q;
  logic [KLOG_W-1:0] in_k_log2_q;
  logic              in_accept;
  logic [PAIR_W-1:0] in_beat;
  logic [KLOG_W-1:0] in_k_log2_beat;
  logic              in_last;

  assign in_accept      = in_valid && !clear && (in_first || in_open_q);
  assign in_beat        = in_first ? '0 : in_beat_q;
  assign in_k_log2_beat = in_first ? in_k_log2 : in_k_log2_q;
  assign in_last        = in_beat == last_pair(in_k_log2_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
    end else if (clear) begin
      in_open_q <= 1'b0;
    end else if (in_accept) begin
      in_open_q <= !in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      in_beat_q   <= in_beat + PAIR_W'(1);
      in_k_log2_q <= in_k_log2_beat;
    end
  end

  // INPUT REGISTER
  logic                  valid_s0;
  logic                  first_s0;
  logic     [KLOG_W-1:0] k_log2_s0;
  ib_pair_t              data_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= in_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      first_s0  <= in_first;
      k_log2_s0 <= in_k_log2;
      data_s0   <= in_data;
    end
  end

  // STAGES
  logic     [  STAGES:0] stage_valid;
  logic     [  STAGES:0] stage_first;
  logic     [KLOG_W-1:0] stage_k_log2[STAGES+1];
  ib_pair_t              stage_data  [STAGES+1];

  assign stage_valid[0]  = valid_s0;
  assign stage_first[0]  = valid_s0 && first_s0;
  assign stage_k_log2[0] = k_log2_s0;
  assign stage_data[0]   = data_s0;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    ib_fft_stage #(
        .STAGE  (stage),
        .INVERSE(INVERSE)
    ) u_stage (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear),
        .in_valid(stage_valid[stage]),
        .in_first(stage_first[stage]),
        .in_k_log2(stage_k_log2[stage]),
        .in_data(stage_data[stage]),
        .out_valid(stage_valid[stage+1]),
        .out_first(stage_first[stage+1]),
        .out_k_log2(stage_k_log2[stage+1]),
        .out_data(stage_data[stage+1])
    );
  end

  // REORDER WRITE
  // Beat t of the last stage holds pair bitrev(t), so the pairs of a block are
  // written at the block base plus the reversed beat.
  logic                  wr_valid;
  logic                  wr_first;
  logic     [PAIR_W-1:0] wr_beat_q;
  logic     [KLOG_W-1:0] wr_k_log2_q;
  logic     [PAIR_W-1:0] wr_beat;
  logic     [KLOG_W-1:0] wr_k_log2;
  logic                  wr_last;
  logic     [PAIR_W-1:0] wr_pair;
  logic     [ROB_AW-1:0] wr_base_q;
  logic                  rob_wr_en_q;
  logic                  rob_wr_last_q;
  logic     [ROB_AW-1:0] rob_wr_addr_q;
  ib_pair_t              rob_wr_data_q;

  assign wr_valid  = stage_valid[STAGES];
  assign wr_first  = stage_first[STAGES];
  assign wr_beat   = wr_first ? '0 : wr_beat_q;
  assign wr_k_log2 = wr_first ? stage_k_log2[STAGES] : wr_k_log2_q;
  assign wr_last   = wr_beat == last_pair(wr_k_log2);
  assign wr_pair   = bit_reverse(wr_beat) >> (KLOG_W'(KLOG_MAX) - wr_k_log2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_base_q     <= '0;
      rob_wr_en_q   <= 1'b0;
      rob_wr_last_q <= 1'b0;
    end else if (clear) begin
      wr_base_q     <= '0;
      rob_wr_en_q   <= 1'b0;
      rob_wr_last_q <= 1'b0;
    end else begin
      rob_wr_en_q   <= wr_valid;
      rob_wr_last_q <= wr_valid && wr_last;
      if (wr_valid && wr_last) begin
        wr_base_q <= wr_base_q + ROB_AW'(last_pair(wr_k_log2)) + ROB_AW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wr_beat_q     <= wr_beat + PAIR_W'(1);
      wr_k_log2_q   <= wr_k_log2;
      rob_wr_addr_q <= wr_base_q + ROB_AW'(wr_pair);
      rob_wr_data_q <= stage_data[STAGES];
    end
  end

  // BLOCK TAGS
  logic              tag_push;
  logic [ TAG_W-1:0] tag_head;
  logic              rd_start;

  // The queue is sized for the worst backlog, so only the checker reads
  // its flags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic              tag_ready;
  logic              tag_valid;
  logic [TAG_CW-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tag_push = in_accept && in_first;

  ib_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(tag_push),
      .in_ready(tag_ready),
      .in_data({in_side, in_k_log2}),
      .out_valid(tag_valid),
      .out_ready(rd_start),
      .out_data(tag_head),
      .count(tag_count)
  );

  // REORDER READ
  // A block is read once every pair is written, and blocks are read back to back
  // in stream order, so the read address is a plain counter.
  logic [TAG_CW-1:0] rob_full_blocks_q;  // written, not yet started
  logic              rd_active_q;
  logic [PAIR_W-1:0] rd_beat_q;
  logic [KLOG_W-1:0] rd_k_log2_q;
  logic [SIDE_W-1:0] rd_side_q;
  logic [ROB_AW-1:0] rd_addr_q;
  logic              rd_last;
  logic              rob_done;

  assign rd_last  = rd_beat_q == last_pair(rd_k_log2_q);
  assign rd_start = rob_full_blocks_q != '0 && (!rd_active_q || rd_last);
  assign rob_done = rob_wr_en_q && rob_wr_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_full_blocks_q <= '0;
      rd_active_q       <= 1'b0;
      rd_addr_q         <= '0;
    end else if (clear) begin
      rob_full_blocks_q <= '0;
      rd_active_q       <= 1'b0;
      rd_addr_q         <= '0;
    end else begin
      if (rob_done != rd_start) begin
        rob_full_blocks_q <= rob_done ? rob_full_blocks_q + TAG_CW'(1)
                                      : rob_full_blocks_q - TAG_CW'(1);
      end
      if (rd_start) begin
        rd_active_q <= 1'b1;
      end else if (rd_last) begin
        rd_active_q <= 1'b0;
      end
      if (rd_active_q) begin
        rd_addr_q <= rd_addr_q + ROB_AW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_start) begin
      rd_beat_q   <= '0;
      rd_k_log2_q <= tag_head[KLOG_W-1:0];
      rd_side_q   <= tag_head[TAG_W-1:KLOG_W];
    end else if (rd_active_q) begin
      rd_beat_q <= rd_beat_q + PAIR_W'(1);
    end
  end

  // REORDER BUFFER
  ib_pair_t rob_rd_data;

  ib_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH($bits(ib_pair_t))
  ) u_rob (
      .clk(clk),
      .wr_en(rob_wr_en_q),
      .wr_addr(rob_wr_addr_q),
      .wr_data(rob_wr_data_q),
      .rd_en(rd_active_q),
      .rd_addr(rd_addr_q),
      .rd_data(rob_rd_data)
  );

  // OUTPUT
  logic                  rob_valid_q;
  logic                  rob_first_q;
  logic                  rob_last_q;
  logic     [SIDE_W-1:0] rob_side_q;
  logic                  out_valid_q;
  logic                  out_first_q;
  logic                  out_last_q;
  logic     [SIDE_W-1:0] out_side_q;
  ib_pair_t              out_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (clear) begin
      rob_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      rob_valid_q <= rd_active_q;
      out_valid_q <= rob_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_active_q) begin
      rob_first_q <= rd_beat_q == '0;
      rob_last_q  <= rd_last;
      rob_side_q  <= rd_side_q;
    end
    if (rob_valid_q) begin
      out_first_q <= rob_first_q;
      out_last_q  <= rob_last_q;
      out_side_q  <= rob_side_q;
      out_data_q  <= rob_rd_data;
    end
  end

  assign out_valid = out_valid_q;
  assign out_first = out_valid_q && out_first_q;
  assign out_last  = out_valid_q && out_last_q;
  assign out_data  = out_data_q;
  assign out_side  = out_side_q;

endmodule
