// Handshake, pacing and column order checks for ib_ingress.
module ib_ingress_chk
  import ib_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      run_q,
    input logic     [LANES-1:0]      rx_tready,
    input logic     [LANES-1:0]      lane_active,
    input logic     [LANES-1:0]      head_valid,
    input logic     [LANES-1:0]      lane_pop,
    input logic     [LANES-1:0][3:0] fifo_count,
    input ib_mode_t [      1:0]      ctrl_mode,
    input logic                      ctrl_dp_hold,
    input logic                      ctrl_dp_clear,
    input logic                      mode_switch,
    input logic                      ing_ctrl_gen,
    input logic                      ing_ctrl_locked,
    input logic                      ing_ctrl_mode_ack,
    input logic                      ing_ctrl_commit_ack,
    input logic                      ing_ctrl_frame,
    input logic                      ing_ctrl_sync_err,
    input logic                      ing_afb_valid,
    input ib_col_t                   ing_afb_col,
    input ib_in_t   [LANES-1:0]      ing_afb_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INPUT HANDSHAKE
  a_ready_run :
  assert property (!run_q |-> rx_tready == '0);
  a_ready_hold :
  assert property (ctrl_dp_hold || ctrl_dp_clear |=> rx_tready == '0);
  a_clear_held :
  assert property (ctrl_dp_clear |-> $past(ctrl_dp_hold));
  a_ready_lanes :
  assert property ((rx_tready & ~lane_active) == '0);
  a_pop_head :
  assert property ((lane_pop & ~head_valid) == '0);

  // LANE LIMIT WHILE LOCKED
  // Lane l holds at most W S_l beats, W = min(4, floor(8/S)) - 1. Ingress
  // decodes its mode banks a clock ahead, so the limit is taken from the
  // modes of the clock before.
  logic [1:0][NCNT_W-1:0] n_elem_q;
  logic      [NCNT_W-1:0] room_n_elem;

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      n_elem_q[bank] <= ctrl_mode[bank].n_elem;
    end
  end

  assign room_n_elem = n_elem_q[ing_ctrl_gen^mode_switch];

  // S_l, the columns c with 4c + l < N
  function automatic int lane_slots(input logic [NCNT_W-1:0] n_elem, input int lane);
    int slots;
    slots = 0;
    for (int column = 0; column < SLOTS; column++) begin
      if (4 * column + lane < int'(n_elem)) begin
        slots++;
      end
    end
    return slots;
  endfunction

  function automatic int lock_room(input logic [NCNT_W-1:0] n_elem, input int lane);
    int slots;
    int window;
    slots = (int'(n_elem) + 3) / 4;
    window = 4;
    if (slots != 0 && 8 / slots < window) begin
      window = 8 / slots;
    end
    return (window - 1) * lane_slots(n_elem, lane);
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_room
    a_ready_room :
    assert property (rx_tready[lane] |-> fifo_count[lane] < 4'd8);
    a_ready_locked :
    assert property (
        ing_ctrl_locked && rx_tready[lane] |->
        int'(fifo_count[lane]) < lock_room(room_n_elem, lane));
  end

  // NEXT FRAME LIMIT WHILE LOCKED
  // Lane l takes at most A_l beats past its last beat of the frame being
  // released. The checker counts the released columns at the output, a clock
  // after their release, so the check looks back one clock.
  localparam int AHEAD_ROOM[LANES] = '{3, 2, 2, 2};
  int frame_left[LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_left <= '{default: 0};
    end else if (ing_afb_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (ing_afb_col.tag.sof) begin
          frame_left[lane] <= frame_beats(
              ctrl_mode[ing_afb_col.tag.gen].n_elem, ctrl_mode[ing_afb_col.tag.gen].k_log2, lane
          ) - int'(ing_afb_col.lane_en[lane]);
        end else begin
          frame_left[lane] <= frame_left[lane] - int'(ing_afb_col.lane_en[lane]);
        end
      end
    end
  end

  function automatic int frame_beats(input logic [NCNT_W-1:0] n_elem,
                                     input logic [KLOG_W-1:0] k_log2, input int lane);
    return lane_slots(n_elem, lane) << (int'(k_log2) - 1);
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_ahead
    a_ready_ahead :
    assert property (
        ing_ctrl_locked && rx_tready[lane] |=>
        int'($past(fifo_count[lane])) < frame_left[lane] + AHEAD_ROOM[lane]);
  end

  // COLUMN ORDER
  logic                col_seen_q;
  logic                col_last_q;
  logic [  SLOT_W-1:0] col_slot_q;
  logic [PERIOD_W+1:0] col0_age_q;
  logic [PERIOD_W-1:0] col0_period_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_seen_q    <= 1'b0;
      col_last_q    <= 1'b1;
      col_slot_q    <= '0;
      col0_age_q    <= '0;
      col0_period_q <= '0;
    end else if (ctrl_dp_clear) begin
      col_seen_q <= 1'b0;
      col_last_q <= 1'b1;
      col_slot_q <= '0;
      col0_age_q <= '0;
    end else begin
      if (col0_age_q != '1) begin
        col0_age_q <= col0_age_q + 1'b1;
      end
      if (ing_afb_valid) begin
        col_seen_q <= 1'b1;
        col_last_q <= ing_afb_col.last;
        col_slot_q <= ing_afb_col.slot;
        if (ing_afb_col.slot == '0) begin
          col0_age_q    <= (PERIOD_W + 2)'(1);
          col0_period_q <= ctrl_mode[ing_afb_col.tag.gen].p_period;
        end
      end
    end
  end

  a_slot_next :
  assert property (
      ing_afb_valid && col_seen_q |->
      ing_afb_col.slot == (col_last_q ? '0 : col_slot_q + SLOT_W'(1)));
  a_col0_pacing :
  assert property (
      ing_afb_valid && col_seen_q && ing_afb_col.slot == '0 |->
      col0_age_q >= (PERIOD_W + 2)'(col0_period_q));
  a_lane_en :
  assert property (ing_afb_valid |-> ing_afb_col.lane_en == lanes_of(
      ctrl_mode[ing_afb_col.tag.gen].n_elem, ing_afb_col.slot
  ));
  a_sof_slot :
  assert property (ing_afb_valid && ing_afb_col.tag.sof |-> ing_afb_col.slot == '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_idle_lane_zero :
    assert property (ing_afb_valid && !ing_afb_col.lane_en[lane] |-> ing_afb_data[lane] == '0);
  end

  // FRAME EVENTS
  a_frame_pulse :
  assert property (ing_ctrl_frame == (ing_afb_valid && ing_afb_col.tag.sof));
  a_mode_ack_sof :
  assert property (ing_ctrl_mode_ack |-> ing_ctrl_frame);
  a_mode_ack_rot :
  assert property (ing_ctrl_mode_ack |-> ing_afb_col.tag.rot);
  a_commit_tag :
  assert property (ing_ctrl_commit_ack == (ing_afb_valid && ing_afb_col.tag.commit));
  a_commit_sof :
  assert property (ing_ctrl_commit_ack |-> ing_ctrl_frame);
  a_sync_err_col :
  assert property (ing_ctrl_sync_err |-> ing_afb_valid);

endmodule

bind ib_ingress ib_ingress_chk u_ib_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run_q(run_q),
    .rx_tready(rx_tready),
    .lane_active(lane_active),
    .head_valid(head_valid),
    .lane_pop(lane_pop),
    .fifo_count(fifo_count),
    .ctrl_mode(ctrl_mode),
    .ctrl_dp_hold(ctrl_dp_hold),
    .ctrl_dp_clear(ctrl_dp_clear),
    .mode_switch(mode_switch),
    .ing_ctrl_gen(ing_ctrl_gen),
    .ing_ctrl_locked(ing_ctrl_locked),
    .ing_ctrl_mode_ack(ing_ctrl_mode_ack),
    .ing_ctrl_commit_ack(ing_ctrl_commit_ack),
    .ing_ctrl_frame(ing_ctrl_frame),
    .ing_ctrl_sync_err(ing_ctrl_sync_err),
    .ing_afb_valid(ing_afb_valid),
    .ing_afb_col(ing_afb_col),
    .ing_afb_data(ing_afb_data)
);
