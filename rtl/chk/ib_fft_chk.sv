// Block framing and buffer bound checks for ib_fft.
module ib_fft_chk
  import ib_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 128,
    parameter int unsigned TAG_DEPTH = 32,
    localparam int unsigned TAG_CW = $clog2(TAG_DEPTH + 1),
    localparam int unsigned ROB_AW = $clog2(ROB_DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              in_valid,
    input logic              in_first,
    input logic [KLOG_W-1:0] in_k_log2,
    input logic              out_valid,
    input logic              out_first,
    input logic              out_last,
    input logic              tag_push,
    input logic              tag_ready,
    input logic              tag_valid,
    input logic [TAG_CW-1:0] tag_count,
    input logic              rd_start,
    input logic              wr_valid,
    input logic [PAIR_W-1:0] wr_beat,
    input logic [KLOG_W-1:0] wr_k_log2,
    input logic              rob_wr_en_q,
    input logic [ROB_AW-1:0] rob_wr_addr_q,
    input logic              rd_active_q,
    input logic [ROB_AW-1:0] rd_addr_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  function automatic int unsigned block_pairs(input logic [KLOG_W-1:0] k_log2);
    block_pairs = HALF_MAX >> (KLOG_MAX - int'(k_log2));
  endfunction

  // INPUT FRAMING
  logic [PAIR_W:0] in_left_q;  // beats still owed by the current input block

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_left_q <= '0;
    end else if (clear) begin
      in_left_q <= '0;
    end else if (in_valid && in_first) begin
      in_left_q <= (PAIR_W + 1)'(block_pairs(in_k_log2) - 1);
    end else if (in_valid && in_left_q != '0) begin
      in_left_q <= in_left_q - 1'b1;
    end
  end

  a_first_with_valid :
  assert property (in_first |-> in_valid);
  a_size_range :
  assert property (in_first |-> in_k_log2 >= KLOG_W'(KLOG_MIN));
  a_in_contiguous :
  assert property (in_left_q != '0 |-> in_valid && !in_first);
  a_in_inside_block :
  assert property (in_valid && !in_first |-> in_left_q != '0);

  // OUTPUT FRAMING
  // Each output block must have the size of the input block of the same rank.
  int unsigned            size_queue [$];
  logic        [PAIR_W:0] out_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_queue.delete();
      out_left_q <= '0;
    end else if (clear) begin
      size_queue.delete();
      out_left_q <= '0;
    end else begin
      if (in_valid && in_first) begin
        size_queue.push_back(block_pairs(in_k_log2));
      end
      if (out_valid && out_first) begin
        a_out_block_known :
        assert (size_queue.size() != 0)
        else $error("ib_fft_chk: output block with no input block");
        if (size_queue.size() != 0) begin
          out_left_q <= (PAIR_W + 1)'(size_queue.pop_front() - 1);
        end
      end else if (out_valid && out_left_q != '0) begin
        out_left_q <= out_left_q - 1'b1;
      end
    end
  end

  a_out_contiguous :
  assert property (out_left_q != '0 |-> out_valid && !out_first);
  a_out_inside_block :
  assert property (out_valid && !out_first |-> out_left_q != '0);
  a_out_last :
  assert property (out_valid |-> out_last == (!out_first && out_left_q == 1));

  // BEAT BALANCE
  longint unsigned in_beats_q;
  longint unsigned out_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beats_q  <= 0;
      out_beats_q <= 0;
    end else if (clear) begin
      in_beats_q  <= 0;
      out_beats_q <= 0;
    end else begin
      in_beats_q  <= in_beats_q + longint'(in_valid);
      out_beats_q <= out_beats_q + longint'(out_valid);
    end
  end

  a_out_not_ahead :
  assert property (out_beats_q + longint'(out_valid) <= in_beats_q);

  // TAG QUEUE
  a_tag_room :
  assert property (tag_push |-> tag_ready);
  a_tag_head :
  assert property (rd_start |-> tag_valid);
  a_tag_count :
  assert property (tag_count <= TAG_CW'(TAG_DEPTH));

  // STAGE SIZE QUEUES
  // The stages are reached by upward name, so they need no checker ports. A
  // push into a full queue would be dropped and shift every later size.
  for (genvar stage = 0; stage < KLOG_MAX; stage++) begin : g_stage_chk
    a_size_room :
    assert property (g_stage[stage].u_stage.size_push |-> g_stage[stage].u_stage.size_ready);
    a_size_out :
    assert property (g_stage[stage].u_stage.size_pop |-> g_stage[stage].u_stage.size_valid);
    if (stage > 0) begin : g_commutator_chk
      a_size_com :
      assert property (g_stage[stage].u_stage.com_first |-> g_stage[stage].u_stage.size_valid);
    end
  end

  // REORDER BUFFER ROOM
  // A write lands on data that is one buffer behind in stream order, which must
  // have been read at or before this clock.
  longint unsigned wr_end_q;  // stream end of the block being written
  longint unsigned rd_done_q;
  longint unsigned rd_reach;

  assign rd_reach = rd_done_q + longint'(rd_active_q) + longint'(ROB_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_end_q  <= 0;
      rd_done_q <= 0;
    end else if (clear) begin
      wr_end_q  <= 0;
      rd_done_q <= 0;
    end else begin
      if (wr_valid && wr_beat == '0) begin
        wr_end_q <= wr_end_q + longint'(block_pairs(wr_k_log2));
      end
      rd_done_q <= rd_done_q + longint'(rd_active_q);
    end
  end

  a_rob_room :
  assert property (rob_wr_en_q |-> wr_end_q <= rd_reach);

  // Every entry must be read before it is written again. A read and a write of
  // the same entry on one clock would rely on read-first RAM behaviour.
  logic [ROB_DEPTH-1:0] rob_unread_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_unread_q <= '0;
    end else if (clear) begin
      rob_unread_q <= '0;
    end else begin
      if (rd_active_q) begin
        rob_unread_q[rd_addr_q] <= 1'b0;
      end
      if (rob_wr_en_q) begin
        rob_unread_q[rob_wr_addr_q] <= 1'b1;
      end
    end
  end

  a_rob_read_before_write :
  assert property (rob_wr_en_q |-> !rob_unread_q[rob_wr_addr_q]);
  a_rob_read_unread :
  assert property (rd_active_q |-> rob_unread_q[rd_addr_q]);
  a_rob_no_collision :
  assert property (rob_wr_en_q && rd_active_q |-> rob_wr_addr_q != rd_addr_q);

endmodule

bind ib_fft ib_fft_chk #(
    .ROB_DEPTH(ROB_DEPTH),
    .TAG_DEPTH(TAG_DEPTH)
) u_ib_fft_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_first(in_first),
    .in_k_log2(in_k_log2),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last(out_last),
    .tag_push(tag_push),
    .tag_ready(tag_ready),
    .tag_valid(tag_valid),
    .tag_count(tag_count),
    .rd_start(rd_start),
    .wr_valid(wr_valid),
    .wr_beat(wr_beat),
    .wr_k_log2(wr_k_log2),
    .rob_wr_en_q(rob_wr_en_q),
    .rob_wr_addr_q(rob_wr_addr_q),
    .rd_active_q(rd_active_q),
    .rd_addr_q(rd_addr_q)
);
