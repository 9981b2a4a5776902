// Handshake and occupancy checks for ib_fifo.
module ib_fifo_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [   CW-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A count field with no spare codes cannot leave its range.
  if (2 ** CW - 1 > DEPTH) begin : g_range
    a_count_range :
    assert property (count <= CW'(DEPTH));
  end
  a_full_blocks :
  assert property (count == CW'(DEPTH) |-> !in_ready);
  a_empty_idle :
  assert property (count == '0 |-> !out_valid);
  a_head_stable :
  assert property (out_valid && !out_ready && !clear |=> out_valid && $stable(out_data));

endmodule

bind ib_fifo ib_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ib_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
