// Buffer bounds and beat rules of the beam-weighting engine.
module ib_bwe_chk
  import ib_pkg::*;
  import ib_bwe_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              ctrl_dp_clear,
    input logic                              ctn_bwe_valid,
    input logic    [   IN_AW:0]              in_count,
    input logic    [ PTR_W-1:0]              ring_fill,
    input logic                              frame_push,
    input logic                              frame_room,
    input logic                              out_frame_push,
    input logic                              out_frame_room,
    input logic                              zring_write,
    input logic    [ZPTR_W-1:0]              zring_fill,
    input logic    [ZPTR_W-1:0]              zring_count,
    input logic                              iss_go,
    input logic                              iss_active,
    input logic    [NCNT_W-1:0]              iss_n_elem,
    input logic    [MCNT_W-1:0]              iss_m_beams,
    input ib_bwe_slot_t                      iss_last_slot,
    input ib_bwe_slot_t                      iss_ahead,
    input logic    [PACE_W-1:0]              pace,
    input logic    [ PTR_W-1:0]              iss_need,
    input logic                              rd_valid,
    input logic    [  MACS-1:0]              rd_ok,
    input logic    [  MACS-1:0][SLOT_AW-1:0] rd_off,
    input logic                              bwe_sfb_valid,
    input ib_bpr_t                           bwe_sfb_beat
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctrl_dp_clear);

  // BUFFER BOUNDS
  a_in_room :
  assert property (ctn_bwe_valid |-> in_count < (IN_AW + 1)'(IN_DEPTH));
  a_ring_fill :
  assert property (ring_fill <= PTR_W'(RING));
  a_frame_room :
  assert property (frame_push |-> frame_room);
  a_out_frame_room :
  assert property (out_frame_push |-> out_frame_room);
  a_zring_room :
  assert property (zring_write |-> zring_fill + zring_count <= ZPTR_W'(ZRING));

  // WORD WINDOW
  logic [MACS-1:0] off_far;

  always_comb begin
    for (int j = 0; j < MACS; j++) begin
      off_far[j] = rd_ok[j] && int'(rd_off[j]) > int'(reach(j));
    end
  end

  a_need_range :
  assert property (iss_go |-> iss_need != '0 && iss_need <= PTR_W'(RING));
  a_slot_reach :
  assert property (rd_valid |-> off_far == '0);

  // LOOK-AHEAD SLOT
  // The slot held for the next word's slot 0 is one product past the last slot.
  ib_bwe_slot_t after_last;

  always_comb begin
    after_last = iss_last_slot;
    if (NCNT_W'(iss_last_slot.n) + 1'b1 != iss_n_elem) begin
      after_last.n = iss_last_slot.n + 1'b1;
    end else begin
      after_last.n = '0;
      if (MCNT_W'(iss_last_slot.b) + 1'b1 != iss_m_beams) begin
        after_last.b = iss_last_slot.b + 1'b1;
      end else begin
        after_last.b = '0;
        after_last.odd = !iss_last_slot.odd;
        after_last.start = iss_last_slot.start + PTR_W'(iss_n_elem);
      end
    end
  end

  a_ahead_slot :
  assert property (iss_active |-> iss_ahead == after_last);

  // OUTPUT PACE
  a_pace_range :
  assert property (pace <= PACE_W'(PACE_AHEAD + MACS / 4));

  // OUTPUT BEATS
  a_sof_pair0 :
  assert property (bwe_sfb_valid |-> bwe_sfb_beat.tag.sof == (bwe_sfb_beat.pair == '0));
  a_last_next_sof :
  assert property (bwe_sfb_valid && !bwe_sfb_beat.last |-> ##1
                                    !bwe_sfb_valid || !bwe_sfb_beat.tag.sof);

endmodule

bind ib_bwe ib_bwe_chk u_ib_bwe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .ctn_bwe_valid(ctn_bwe_valid),
    .in_count(in_count),
    .ring_fill(ring_wr_q - ring_rd),
    .frame_push(in_pop && in_head.beat.tag.sof),
    .frame_room(u_frm_fifo.in_ready),
    .out_frame_push(iss_start),
    .out_frame_room(u_out.u_frame_fifo.in_ready),
    .zring_write(u_out.in_valid),
    .zring_fill(u_out.zr_wr_q - u_out.zr_rd_q),
    .zring_count(ZPTR_W'(u_out.in_count)),
    .iss_go(iss_go),
    .iss_active(iss_active_q),
    .iss_n_elem(iss_n_elem),
    .iss_m_beams(iss_m_beams),
    .iss_last_slot(slot_q[MACS-1]),
    .iss_ahead(ahead_q),
    .pace(pace_q),
    .iss_need(iss_need),
    .rd_valid(rd_valid_s1_q),
    .rd_ok(rd_ok_s1_q),
    .rd_off(rd_off_s1_q),
    .bwe_sfb_valid(bwe_sfb_valid),
    .bwe_sfb_beat(bwe_sfb_beat)
);
