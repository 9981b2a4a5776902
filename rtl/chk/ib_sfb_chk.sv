// Buffer bounds, lockstep and ordering checks for ib_sfb.
module ib_sfb_chk
  import ib_pkg::*;
#(
    parameter int unsigned RING_AW = 7,
    parameter int unsigned OUTQ_DEPTH = 856,
    parameter int unsigned OUTQ_CW = 11
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,
    input logic tbl_take,
    input logic tbl_ack,
    input logic bwe_sfb_valid,
    input ib_bpr_t bwe_sfb_beat,
    input logic sfb_egr_valid,
    input logic sfb_egr_gen,
    input ib_out_t [BEAM_MAX-1:0] sfb_egr_data,
    input logic [RING_AW:0] ring_wr_ptr_q,
    input logic [RING_AW:0] ring_rd_ptr_q,
    input logic frame_queue_ready,
    input logic [BEAM_MAX-1:0] eng_fft_valid,
    input logic [BEAM_MAX-1:0] eng_fft_first,
    input logic [BEAM_MAX-1:0][1:0] eng_fft_side,
    input logic outq_push,
    input ib_osm_t outq_push_tag,
    input logic [OUTQ_CW-1:0] outq_count,
    input logic outq_pop,
    input ib_osm_t queue_head_beat,
    input logic skid_pop,
    input logic skid_ready,
    input logic flush_arm,
    input logic flush_armed_q,
    input logic flush_gen_q,
    input logic flush_valid_f3,
    input logic valid_s4,
    input logic gen_s4,
    input logic valid_s1,
    input logic tbl_sel_s1,
    input logic host_valid_q,
    input logic host_bank_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctrl_dp_clear);

  logic [BEAM_MAX-1:0] out_beams;
  logic [PAIR_W:0] pair_next_q;

  always_comb begin
    for (int beam = 0; beam < BEAM_MAX; beam++) begin
      out_beams[beam] = MCNT_W'(beam) < ctrl_mode[sfb_egr_gen].m_beams;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_next_q <= '0;
    end else if (ctrl_dp_clear) begin
      pair_next_q <= '0;
    end else if (bwe_sfb_valid) begin
      pair_next_q <= bwe_sfb_beat.last ? '0 : (PAIR_W + 1)'(bwe_sfb_beat.pair) + 1'b1;
    end
  end

  // INPUT
  a_pair_order :
  assert property (bwe_sfb_valid |-> (PAIR_W + 1)'(bwe_sfb_beat.pair) == pair_next_q);
  a_sof_on_pair0 :
  assert property (bwe_sfb_valid |-> bwe_sfb_beat.tag.sof == (bwe_sfb_beat.pair == '0));
  a_ring_room :
  assert property (bwe_sfb_valid |-> (ring_wr_ptr_q - ring_rd_ptr_q) < (RING_AW + 1)'(1 << RING_AW));
  a_frame_queue_room :
  assert property (bwe_sfb_valid && bwe_sfb_beat.last |-> frame_queue_ready);

  // ENGINES
  a_lockstep :
  assert property (eng_fft_valid == {BEAM_MAX{eng_fft_valid[0]}}
                   && (!eng_fft_valid[0] || (eng_fft_first == {BEAM_MAX{eng_fft_first[0]}}
                   && eng_fft_side == {BEAM_MAX{eng_fft_side[0]}})));

  // OUTPUT QUEUE AND FLUSH
  a_outq_room :
  assert property (outq_push |-> outq_count < OUTQ_CW'(OUTQ_DEPTH));
  a_flush_skid_room :
  assert property (flush_valid_f3 |-> skid_ready);
  a_one_flush :
  assert property (flush_arm |-> !flush_armed_q);
  a_flush_own_banks :
  assert property (flush_armed_q && valid_s4 |-> gen_s4 != flush_gen_q);
  a_one_source :
  assert property (!(outq_pop && skid_pop));
  for (genvar beam = 0; beam < BEAM_MAX; beam++) begin : g_mask
    a_beam_zero :
    assert property (sfb_egr_valid && !out_beams[beam] |-> sfb_egr_data[beam] == '0);
  end

  // QUEUE TAG SHADOW
  // The queue RAM holds no tags, so the checker keeps the tag of every queued
  // sample and compares it with the one rebuilt at the head.
  localparam int unsigned SHADOW = OUTQ_DEPTH + 4;
  localparam int unsigned SHADOW_AW = $clog2(SHADOW);

  ib_osm_t tag_shadow[SHADOW];
  logic [SHADOW_AW-1:0] shadow_wr_q;
  logic [SHADOW_AW-1:0] shadow_rd_q;

  function automatic logic [SHADOW_AW-1:0] shadow_next(input logic [SHADOW_AW-1:0] ptr);
    shadow_next = (ptr == SHADOW_AW'(SHADOW - 1)) ? '0 : ptr + SHADOW_AW'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr_q <= '0;
      shadow_rd_q <= '0;
    end else if (ctrl_dp_clear) begin
      shadow_wr_q <= '0;
      shadow_rd_q <= '0;
    end else begin
      if (outq_push) begin
        shadow_wr_q <= shadow_next(shadow_wr_q);
      end
      if (outq_pop) begin
        shadow_rd_q <= shadow_next(shadow_rd_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (outq_push) begin
      tag_shadow[shadow_wr_q] <= outq_push_tag;
    end
  end

  a_queue_tag :
  assert property (outq_pop |-> queue_head_beat == tag_shadow[shadow_rd_q]);

  // TABLE PORT
  a_tbl_ack :
  assert property (tbl_take |-> ##3 tbl_ack);
  a_tbl_no_stray_ack :
  assert property (tbl_ack |-> $past(tbl_take, 3));
  a_tbl_no_collision :
  assert property (host_valid_q |-> !(valid_s1 && tbl_sel_s1 == host_bank_q));

endmodule

bind ib_sfb ib_sfb_chk #(
    .RING_AW(RING_AW),
    .OUTQ_DEPTH(OUTQ_DEPTH),
    .OUTQ_CW(OUTQ_CW)
) u_ib_sfb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .ctrl_mode(ctrl_mode),
    .tbl_take(tbl_take),
    .tbl_ack(sfb_ctrl_tbl_rsp.ack),
    .bwe_sfb_valid(bwe_sfb_valid),
    .bwe_sfb_beat(bwe_sfb_beat),
    .sfb_egr_valid(sfb_egr_valid),
    .sfb_egr_gen(sfb_egr_beat.gen),
    .sfb_egr_data(sfb_egr_data),
    .ring_wr_ptr_q(ring_wr_ptr_q),
    .ring_rd_ptr_q(ring_rd_ptr_q),
    .frame_queue_ready(frame_queue_ready),
    .eng_fft_valid(eng_fft_valid),
    .eng_fft_first(eng_fft_first),
    .eng_fft_side(eng_fft_side),
    .outq_push(outq_push),
    .outq_push_tag({ctl_s[STAGES].pair == '0, ctl_s[STAGES].gen}),
    .outq_count(outq_count),
    .outq_pop(outq_pop),
    .queue_head_beat(queue_head_beat),
    .skid_pop(skid_pop),
    .skid_ready(skid_ready),
    .flush_arm(flush_arm),
    .flush_armed_q(flush_armed_q),
    .flush_gen_q(flush_gen_q),
    .flush_valid_f3(flush_valid_f[3]),
    .valid_s4(valid_s[4]),
    .gen_s4(ctl_s[4].gen),
    .valid_s1(valid_s[1]),
    .tbl_sel_s1(ctl_s[1].tbl_sel),
    .host_valid_q(host_valid_q),
    .host_bank_q(host_bank_q)
);
