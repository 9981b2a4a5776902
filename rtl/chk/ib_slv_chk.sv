// Handshake, hold and abort checks for ib_slv.
module ib_slv_chk
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 256,
    parameter int unsigned OUT_CW = 9,
    parameter int unsigned ABORT_MAX = 400  // abort to release, with a backward solve in flight
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    input logic                               ctrl_slv_start,
    input logic                               ctrl_slv_abort,
    input logic                               slv_ctrl_busy,
    input logic                               slv_ctrl_done,
    input logic                               slv_trn_hold,
    input logic                               slv_sgr_hold,
    input logic                               slv_sgr_back,
    input logic    [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail,
    input logic                               slv_stg_req_valid,
    input logic                               stg_slv_valid,
    input logic                               slv_wst_wr_valid,
    input logic    [BEAM_W-1:0]               slv_wst_wr_beam,
    input logic    [ BIN_W-1:0]               slv_wst_wr_bin,
    input logic    [ELEM_W-1:0]               slv_wst_wr_elem,
    input ib_wgt_t                            slv_wst_wr_data,
    input logic                               wst_slv_wr_ready,
    input logic                               slv_wst_done,
    input logic    [CHAINS-1:0]               out_push,
    input logic    [CHAINS-1:0][  OUT_CW-1:0] out_count,
    input logic    [CHAINS-1:0]               r_push,
    input logic    [CHAINS-1:0]               r_room
);

  localparam int unsigned ABORT_W = $clog2(ABORT_MAX + 1);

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
  a_done_pulse :
  assert property (slv_ctrl_done |=> !slv_ctrl_done);
  a_done_together :
  assert property (slv_ctrl_done == slv_wst_done);
  a_done_after_writes :
  assert property (slv_ctrl_done |-> !slv_wst_wr_valid);
  a_done_busy :
  assert property (slv_ctrl_done |-> $past(slv_ctrl_busy) && !slv_ctrl_busy);

  // HOLDS
  a_array_held :
  assert property (slv_sgr_hold |-> slv_trn_hold && slv_ctrl_busy);
  a_back_held :
  assert property (slv_sgr_back |-> slv_sgr_hold);
  a_trn_held :
  assert property (slv_trn_hold |-> slv_ctrl_busy);
  a_released_idle :
  assert property (!slv_ctrl_busy |-> !slv_trn_hold && !slv_sgr_hold && !slv_sgr_back);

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

  a_steer_held :
  assert property (slv_stg_req_valid |-> slv_sgr_hold);
  a_steer_answer :
  assert property (slv_stg_req_valid |-> ##STG_LAT stg_slv_valid);

  // ABORT
  // No write leaves after an abort, and the array is released within a
  // bound.
  logic aborted_q;
  logic [ABORT_W-1:0] abort_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q   <= 1'b0;
      abort_age_q <= '0;
    end else if (ctrl_dp_clear || !slv_ctrl_busy) begin
      aborted_q   <= 1'b0;
      abort_age_q <= '0;
    end else begin
      if (ctrl_slv_abort) aborted_q <= 1'b1;
      if (aborted_q && abort_age_q != '1) abort_age_q <= abort_age_q + ABORT_W'(1);
    end
  end

  a_abort_quiet :
  assert property (aborted_q |-> !slv_wst_wr_valid && !slv_ctrl_done);
  a_abort_bound :
  assert property (aborted_q |-> abort_age_q < ABORT_W'(ABORT_MAX));
  a_start_idle :
  assert property (ctrl_slv_start && !slv_ctrl_busy |=> slv_trn_hold);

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
    .slv_trn_hold(slv_trn_hold),
    .slv_sgr_hold(slv_sgr_hold),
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
    .r_room(u_values.r_room)
);
