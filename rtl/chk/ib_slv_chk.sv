// Handshake, hold, scan credit and abort checks for ib_slv.
module ib_slv_chk
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 256,
    parameter int unsigned OUT_CW = 9,
    parameter int unsigned ABORT_MAX = 400,  // abort to release, with a backward solve in flight
    parameter int unsigned SETUP_MAX = RCP_LAT + 2,  // clocks of ST_SETUP, the 1/N reciprocal
    parameter int unsigned VALUES_MAX = 2 * SLOTS_WC + RCP_LAT + 10  // clocks of ST_VALUES
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    input logic ctrl_slv_start,
    input logic ctrl_slv_abort,
    input logic slv_ctrl_busy,
    input logic slv_ctrl_done,
    input logic ctrl_slv_scan_start,
    input logic ctrl_slv_scan_stop,
    input logic ctrl_slv_hold,
    input logic slv_ctrl_scan_busy,
    input logic slv_ctrl_scan_done,
    input logic slv_ctrl_held,
    input logic hold_busy,
    input logic slv_trn_hold,
    input logic slv_trn_mark,
    input logic slv_sgr_hold,
    input logic ctrl_slv_gen,
    input logic sgr_tst_gen,
    input logic sgr_slv_settled,
    input logic slv_sgr_back,
    input logic [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail,
    input ib_sgr_row_t [CHAINS-1:0] slv_sgr_row,
    input ib_sgr_w_t [CHAINS-1:0] slv_sgr_weight,
    input logic slv_stg_req_valid,
    input logic stg_slv_valid,
    input logic slv_wst_wr_valid,
    input logic [BEAM_W-1:0] slv_wst_wr_beam,
    input logic [BIN_W-1:0] slv_wst_wr_bin,
    input logic [ELEM_W-1:0] slv_wst_wr_elem,
    input ib_wgt_t slv_wst_wr_data,
    input logic wst_slv_wr_ready,
    input logic slv_wst_done,
    input logic [CHAINS-1:0] out_push,
    input logic [CHAINS-1:0][OUT_CW-1:0] out_count,
    input logic [CHAINS-1:0] r_push,
    input logic [CHAINS-1:0] r_room,
    input logic array_empty,
    input logic slv_scn_valid,
    input logic scan_offer,
    input logic scan_step_new,  // first clock a scan step is offered
    input logic refresh_latched,
    input logic [$clog2(SCN_CREDITS+1)-1:0] credits,
    input logic [3:0] state,

    // WALK STATE, decoded here as the offer registers must give it
    input logic [CHAINS-1:0] taken,
    input logic [CBIN_W-1:0] walk_bin,
    input logic forward_in,  // the next forward row is in
    input logic scan_started,
    input logic back_room,
    input logic [3:0] row_state,
    input logic row_stored,
    input logic [BEAM_W-1:0] walk_beam,
    input logic [BEAM_W-1:0] scan_beam,
    input ib_sgr_pf_t [CHAINS-1:0] walk_r,
    input ib_sgr_w_t [CHAINS-1:0] walk_w0
);

  localparam int unsigned ABORT_W = $clog2(ABORT_MAX + 1);
  localparam int unsigned WGT_EXP_TOP = SLV_V_W + 1 - WGT_M_W - (SLV_V_FRAC - WGT_BIAS);
  localparam int signed WGT_HALF = 2 ** (WGT_M_W - 2);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctrl_dp_clear);

  // WEIGHT PORT
  // A write holds its fields until the store takes it, and done follows the
  // last taken write.
  a_write_held :
  assert property (slv_wst_wr_valid && !wst_slv_wr_ready |=> slv_wst_wr_valid && $stable(
      slv_wst_wr_beam
  ) && $stable(
      slv_wst_wr_bin
  ) && $stable(
      slv_wst_wr_elem
  ) && $stable(
      slv_wst_wr_data
  ));
  // A weight above EXP 0 would not fit one exponent lower, so one of its
  // parts is at least half the mantissa range.
  a_weight_exp :
  assert property (slv_wst_wr_valid |-> slv_wst_wr_data.exp <= WGT_EXP_W'(WGT_EXP_TOP));
  a_weight_least_exp :
  assert property (slv_wst_wr_valid && slv_wst_wr_data.exp != '0 |->
      slv_wst_wr_data.re >= WGT_M_W'(WGT_HALF) || slv_wst_wr_data.re <= -WGT_M_W'(WGT_HALF)
      || slv_wst_wr_data.im >= WGT_M_W'(WGT_HALF) || slv_wst_wr_data.im <= -WGT_M_W'(WGT_HALF));
  a_done_pulse :
  assert property (slv_ctrl_done |=> !slv_ctrl_done);
  a_done_together :
  assert property (slv_ctrl_done == slv_wst_done);
  a_done_after_writes :
  assert property (slv_ctrl_done |-> !slv_wst_wr_valid);
  a_done_busy :
  assert property (slv_ctrl_done |-> $past(slv_ctrl_busy) && !slv_ctrl_busy);

  // HOLDS
  logic job_busy;

  assign job_busy = slv_ctrl_busy || slv_ctrl_scan_busy || hold_busy;

  a_array_held :
  assert property (slv_sgr_hold |-> slv_trn_hold && job_busy);
  a_back_held :
  assert property (slv_sgr_back |-> slv_sgr_hold && slv_ctrl_busy);
  a_trn_held :
  assert property (slv_trn_hold |-> job_busy);
  a_released_idle :
  assert property (!job_busy |-> !slv_trn_hold && !slv_sgr_hold && !slv_sgr_back);

  // Marks come with the hold of a scan group or a dump, never of a refresh.
  a_mark_pulse :
  assert property (slv_trn_mark |=> !slv_trn_mark);
  a_mark_job :
  assert property (slv_trn_mark |-> slv_trn_hold && !slv_sgr_hold && !slv_ctrl_busy);

  // DUMP HOLD
  a_held_empty :
  assert property (slv_ctrl_held |-> slv_sgr_hold && slv_trn_hold && array_empty
                   && slv_sgr_avail == '0 && !slv_stg_req_valid && !slv_scn_valid);
  a_held_asked :
  assert property ($rose(slv_ctrl_held) |-> $past(ctrl_slv_hold) && !refresh_latched);
  a_held_kept :
  assert property (slv_ctrl_held && ctrl_slv_hold && !ctrl_slv_abort |=> slv_ctrl_held);

  // SCAN
  // A step is offered only with a credit for each chain's result, and no new
  // step starts once a refresh waits.
  a_scan_credit :
  assert property (scan_offer |-> 32'(credits) >= CHAINS);
  a_credit_range :
  assert property (32'(credits) <= SCN_CREDITS);
  a_scan_yield :
  assert property (scan_step_new |-> !refresh_latched);
  a_scan_done_pulse :
  assert property (slv_ctrl_scan_done |=> !slv_ctrl_scan_done);
  a_scan_done_busy :
  assert property (slv_ctrl_scan_done |-> $past(slv_ctrl_scan_busy) && !slv_ctrl_scan_busy);
  a_scan_result_busy :
  assert property (slv_scn_valid |-> slv_ctrl_scan_busy);
  a_scan_start_idle :
  assert property (ctrl_slv_scan_start && !slv_ctrl_scan_busy |=> slv_ctrl_scan_busy);

  // OFFERS AND STEERING
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    a_offer_one :
    assert property ($onehot0(slv_sgr_avail[chain]));
    a_offer_held :
    assert property (slv_sgr_avail[chain] != '0 |-> slv_sgr_hold);
    a_out_room :
    assert property (out_count[chain] <= OUT_CW'(OUT_DEPTH));
    a_out_push_room :
    assert property (out_push[chain] |-> out_count[chain] < OUT_CW'(OUT_DEPTH));
    a_r_room :
    assert property (r_push[chain] |-> r_room[chain]);
  end

  // OFFER REGISTERS
  // The offer, row and weight leave from registers loaded from the next
  // state. Each clock they must show what a decode of that clock's walk
  // state gives, so a take still answers the offer of the clock before.
  localparam logic [3:0] ST_LOAD = 4'd4;
  localparam logic [3:0] ST_FORWARD = 4'd5;
  localparam logic [3:0] ST_BACK = 4'd7;
  localparam logic [3:0] ST_SCAN = 4'd11;

  localparam ib_sgr_w_t NO_WEIGHT = '{absorbed: 1'b0, value: PF_ZERO};

  logic walk_offer;
  logic row_forward;
  logic row_back;

  assign walk_offer = state == ST_LOAD || (state == ST_FORWARD && forward_in)
      || (state == ST_BACK && back_room)
      || (state == ST_SCAN && forward_in && 32'(credits) >= CHAINS
          && (scan_started || !refresh_latched));
  assign row_forward = row_state == ST_FORWARD || row_state == ST_SCAN;
  assign row_back = row_state == ST_BACK;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_walk
    a_offer_walk :
    assert property (slv_sgr_avail[chain]
        == ((walk_offer && !taken[chain]) ? CBIN_MAX'(1) << walk_bin : '0));
    a_row_kind :
    assert property (slv_sgr_row[chain].kind
        == (row_back ? KIND_BACK : row_forward ? KIND_FORWARD : KIND_LOAD));
    a_row_fields :
    assert property (slv_sgr_avail[chain] != '0 |->
        slv_sgr_row[chain].stored == (row_stored && !row_forward && !row_back)
        && slv_sgr_row[chain].beam == ((row_state == ST_SCAN) ? scan_beam : walk_beam)
        && slv_sgr_row[chain].linv == (row_back ? walk_r[chain] : PF_ONE)
        && slv_sgr_weight[chain] == ((row_forward || row_back)
            ? NO_WEIGHT : walk_w0[chain]));
  end

  a_steer_held :
  assert property (slv_stg_req_valid |-> slv_sgr_hold);
  a_steer_answer :
  assert property (slv_stg_req_valid |-> ##STG_LAT stg_slv_valid);

  // ABORT
  // No write leaves after an abort, and the array is released within a
  // bound.
  logic aborted_q;
  logic [ABORT_W-1:0] abort_age_q;
  logic scan_ended_q;  // aborted or stopped
  logic [ABORT_W-1:0] scan_end_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q   <= 1'b0;
      abort_age_q <= '0;
    end else if (ctrl_dp_clear) begin
      aborted_q   <= 1'b0;
      abort_age_q <= '0;
    end else if (ctrl_slv_abort && (slv_trn_hold || slv_sgr_hold)) begin
      aborted_q <= 1'b1;
    end else if (!slv_trn_hold && !slv_sgr_hold) begin
      aborted_q   <= 1'b0;
      abort_age_q <= '0;
    end else if (aborted_q && abort_age_q != '1) begin
      abort_age_q <= abort_age_q + ABORT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_ended_q   <= 1'b0;
      scan_end_age_q <= '0;
    end else if (ctrl_dp_clear || !slv_ctrl_scan_busy) begin
      scan_ended_q   <= 1'b0;
      scan_end_age_q <= '0;
    end else begin
      if (ctrl_slv_abort || ctrl_slv_scan_stop) scan_ended_q <= 1'b1;
      if (scan_ended_q && scan_end_age_q != '1) scan_end_age_q <= scan_end_age_q + ABORT_W'(1);
    end
  end

  a_abort_quiet :
  assert property (aborted_q |-> !slv_wst_wr_valid && !slv_ctrl_done);
  a_abort_bound :
  assert property (aborted_q |-> abort_age_q < ABORT_W'(ABORT_MAX));
  a_scan_end_quiet :
  assert property (scan_ended_q |-> !scan_offer && !slv_ctrl_scan_done);
  a_scan_end_bound :
  assert property (scan_ended_q |-> scan_end_age_q < ABORT_W'(ABORT_MAX));
  a_start_taken :
  assert property (ctrl_slv_start && !slv_ctrl_busy && !ctrl_slv_abort |=> slv_ctrl_busy);
  a_start_idle :
  assert property (ctrl_slv_start && !job_busy && !ctrl_slv_abort |=> slv_trn_hold);

  // STEP BOUNDS
  // Setup and the loading values depend on the reciprocal pipeline and the
  // group's 16 items only, so they are bounded in every mode.
  localparam logic [3:0] ST_SETUP = 4'd2;
  localparam logic [3:0] ST_VALUES = 4'd3;

  logic [3:0] last_state_q;
  logic [5:0] state_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_state_q <= '0;
      state_age_q  <= '0;
    end else begin
      last_state_q <= state;
      state_age_q  <= (state != last_state_q) ? 6'd1 : (state_age_q != '1) ? state_age_q + 6'd1
          : state_age_q;
    end
  end

  a_setup_bound :
  assert property (state == ST_SETUP && state == last_state_q |-> 32'(state_age_q) < SETUP_MAX);
  a_values_bound :
  assert property (state == ST_VALUES && state == last_state_q |-> 32'(state_age_q) < VALUES_MAX);

  // STORE MODE
  // Every job takes the array in the active mode, after the store has swept.
  a_take_store_mode :
  assert property ($rose(slv_sgr_hold) |-> $past(sgr_tst_gen == ctrl_slv_gen && sgr_slv_settled));

endmodule

bind ib_slv ib_slv_chk #(
    .OUT_DEPTH(OUT_DEPTH),
    .OUT_CW($clog2(OUT_DEPTH + 3))
) u_ib_slv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .ctrl_slv_start(ctrl_slv_start),
    .ctrl_slv_abort(ctrl_slv_abort),
    .slv_ctrl_busy(slv_ctrl_busy),
    .slv_ctrl_done(slv_ctrl_done),
    .ctrl_slv_scan_start(ctrl_slv_scan_start),
    .ctrl_slv_scan_stop(ctrl_slv_scan_stop),
    .ctrl_slv_hold(ctrl_slv_hold),
    .slv_ctrl_scan_busy(slv_ctrl_scan_busy),
    .slv_ctrl_scan_done(slv_ctrl_scan_done),
    .slv_ctrl_held(slv_ctrl_held),
    .hold_busy(job_q == JOB_HOLD && state_q != ST_IDLE),
    .slv_trn_hold(slv_trn_hold),
    .slv_trn_mark(slv_trn_mark),
    .slv_sgr_hold(slv_sgr_hold),
    .ctrl_slv_gen(ctrl_slv_gen),
    .sgr_tst_gen(sgr_tst_gen),
    .sgr_slv_settled(sgr_slv_settled),
    .slv_sgr_back(slv_sgr_back),
    .slv_sgr_avail(slv_sgr_avail),
    .slv_stg_req_valid(slv_stg_req_valid),
    .stg_slv_valid(stg_slv_valid),
    .slv_wst_wr_valid(slv_wst_wr_valid),
    .slv_wst_wr_beam(slv_wst_wr_beam),
    .slv_wst_wr_bin(slv_wst_wr_bin),
    .slv_wst_wr_elem(slv_wst_wr_elem),
    .slv_wst_wr_data(slv_wst_wr_data),
    .wst_slv_wr_ready(wst_slv_wr_ready),
    .slv_wst_done(slv_wst_done),
    .out_push(u_out.out_push),
    .out_count(u_out.out_count),
    .r_push(u_values.r_push),
    .r_room(u_values.r_room),
    .array_empty(array_empty),
    .slv_scn_valid(slv_scn_valid),
    .scan_offer(state_q == ST_SCAN && offer),
    .scan_step_new(state_q == ST_SCAN && offer && !scan_started_q),
    .refresh_latched(refresh_latched),
    .credits(u_scan.credits_q),
    .state(state_q),
    .slv_sgr_row(slv_sgr_row),
    .slv_sgr_weight(slv_sgr_weight),
    .taken(taken_q),
    .walk_bin(CBIN_W'({group_q, (state_q == ST_SCAN) ? scan_slot : slot_q})),
    .forward_in(u_fetch.arrived_q > u_fetch.offered_q),
    .scan_started(scan_started_q),
    .back_room(back_room),
    .row_state((state_q == ST_STOP) ? stopped_state_q : state_q),
    .row_stored(pivot_q == n_elem_q - NCNT_W'(1)),
    .walk_beam(beam_q),
    .scan_beam(scan_dir[BEAM_W-1:0]),
    .walk_r({u_values.r_q[1][slot_q][beam_q], u_values.r_q[0][slot_q][beam_q]}),
    .walk_w0({u_values.w0_q[1][slot_q], u_values.w0_q[0][slot_q]})
);
