// Ring occupancy, block order and output order checks for ib_ctn.
module ib_ctn_chk
  import ib_pkg::*;
#(
    parameter int unsigned RING_DEPTH = 512,
    parameter int unsigned PTR_W = 10,
    parameter int unsigned HLOG_W = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ctrl_dp_clear,
    input logic                 valid_s1_q,
    input logic                 first_s1_q,
    input logic                 blk_sof_s1,
    input logic    [SLOT_W-1:0] blk_slot_s1,
    input logic    [SLOT_W-1:0] slots_m1_s1_q,
    input logic    [HLOG_W-1:0] half_log_s1_q,
    input logic    [ PTR_W-1:0] wr_ptr_q,
    input logic    [ PTR_W-1:0] free_ptr_q,
    input logic                 wr_release,
    input logic                 queue_in_ready,
    input logic                 ctn_bwe_valid,
    input ib_ctb_t              ctn_bwe_beat
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INPUT BLOCKS
  logic              in_block_q;
  logic [PAIR_W-1:0] in_left_q;
  logic [SLOT_W-1:0] in_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
      in_left_q  <= '0;
      in_slot_q  <= '0;
    end else if (ctrl_dp_clear) begin
      in_block_q <= 1'b0;
      in_left_q  <= '0;
      in_slot_q  <= '0;
    end else if (valid_s1_q) begin
      if (first_s1_q) begin
        in_left_q  <= PAIR_W'((1 << half_log_s1_q) - 1);
        in_block_q <= half_log_s1_q != '0;
        in_slot_q  <= blk_slot_s1;
      end else begin
        in_left_q  <= in_left_q - PAIR_W'(1);
        in_block_q <= in_left_q != PAIR_W'(1);
      end
    end
  end

  a_block_whole :
  assert property (in_block_q && !ctrl_dp_clear |-> valid_s1_q && !first_s1_q);
  a_block_start :
  assert property (valid_s1_q && !in_block_q |-> first_s1_q);
  a_frame_slot0 :
  assert property (valid_s1_q && first_s1_q && blk_sof_s1 |-> blk_slot_s1 == '0);
  a_slot_order :
  assert property (
      valid_s1_q && first_s1_q && !blk_sof_s1 |-> blk_slot_s1 == in_slot_q + SLOT_W'(1));
  a_slot_range :
  assert property (valid_s1_q |-> blk_slot_s1 <= slots_m1_s1_q);

  // RING
  a_ring_no_overwrite :
  assert property (valid_s1_q |-> PTR_W'(wr_ptr_q - free_ptr_q) < PTR_W'(RING_DEPTH));
  a_queue_room :
  assert property (wr_release |-> queue_in_ready);

  // OUTPUT
  a_out_sof :
  assert property (
      ctn_bwe_valid && ctn_bwe_beat.tag.sof |-> ctn_bwe_beat.pair == '0 && ctn_bwe_beat.slot == '0);
  a_out_lanes :
  assert property (ctn_bwe_valid && !ctn_bwe_beat.last |-> &ctn_bwe_beat.lane_en);

endmodule

bind ib_ctn ib_ctn_chk #(
    .RING_DEPTH(RING_DEPTH),
    .PTR_W(PTR_W),
    .HLOG_W(HLOG_W)
) u_ib_ctn_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .valid_s1_q(valid_s1_q),
    .first_s1_q(first_s1_q),
    .blk_sof_s1(blk_s1_q.tag.sof),
    .blk_slot_s1(blk_s1_q.slot),
    .slots_m1_s1_q(slots_m1_s1_q),
    .half_log_s1_q(half_log_s1_q),
    .wr_ptr_q(wr_ptr_q),
    .free_ptr_q(free_ptr_q),
    .wr_release(wr_release),
    .queue_in_ready(queue_in_ready),
    .ctn_bwe_valid(ctn_bwe_valid),
    .ctn_bwe_beat(ctn_bwe_beat)
);
