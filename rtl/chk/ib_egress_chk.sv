// AXI4-Stream, FIFO and drop checks for one egress lane.
module ib_egress_chk #(
    parameter int unsigned WIDTH = 66,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             hold,
    input logic             in_valid,
    input logic             push,
    input logic             drop,
    input logic [   CW-1:0] count,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // AXI4-STREAM
  a_valid_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !out_valid);
  a_valid_held :
  assert property (out_valid && !out_ready |=> out_valid);
  a_data_stable :
  assert property (out_valid && !out_ready |=> $stable(out_data));

  // HOLD
  a_hold_no_load :
  assert property (hold && (!out_valid || out_ready) |=> !out_valid);

  // FIFO AND DROP
  a_count_range :
  assert property (count <= CW'(DEPTH));
  a_push_room :
  assert property (push |-> count < CW'(DEPTH));
  a_drop_only_full :
  assert property (!clear && in_valid && count < CW'(DEPTH) |=> !drop);
  a_drop_when_full :
  assert property (!clear && in_valid && count == CW'(DEPTH) |=> drop);
  a_clear_empties :
  assert property (clear |=> count == '0);

endmodule

bind ib_egress_lane ib_egress_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ib_egress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .hold(hold),
    .in_valid(in_valid),
    .push(push),
    .drop(drop),
    .count(count),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
);
