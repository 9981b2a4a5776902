// Weight queue of one chain: a RAM ring with a two-entry show-ahead output.
module ib_slv_outq #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH + 3)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             in_valid,   // the writer keeps count, so a push always has room
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [   CW-1:0] count       // every entry held, in the ring and at the output
);

  localparam int unsigned OUT_DEPTH = 2;

  if (2 ** AW != DEPTH) begin : g_depth_check
    $error("the ring pointers wrap at a power of two");
  end

  logic [AW-1:0] wr_ptr_q;
  logic [AW-1:0] rd_ptr_q;
  logic [CW-1:0] unread_q;  // in the ring, not yet read
  logic fetch_q;  // a ring read returns this clock
  logic fetch;
  logic [WIDTH-1:0] ring_data;
  logic [1:0] staged;
  logic pop;

  assign pop   = out_valid && out_ready;

  // A ring word is read only when the output can take it, so the one-clock
  // read needs no stall.
  assign fetch = unread_q != '0 && 2'(staged) + 2'(fetch_q) - 2'(pop) < 2'(OUT_DEPTH);

  ib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ring (
      .clk(clk),
      .wr_en(in_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data),
      .rd_en(fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(ring_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      unread_q <= '0;
      fetch_q  <= 1'b0;
    end else if (clear) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      unread_q <= '0;
      fetch_q  <= 1'b0;
    end else begin
      fetch_q <= fetch;
      if (in_valid) wr_ptr_q <= wr_ptr_q + AW'(1);
      if (fetch) rd_ptr_q <= rd_ptr_q + AW'(1);
      unread_q <= unread_q + CW'(in_valid) - CW'(fetch);
    end
  end

  // OUTPUT
  // The output is never offered more than it can take.
  /* verilator lint_off PINCONNECTEMPTY */
  ib_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(fetch_q),
      .in_ready(),
      .in_data(ring_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(staged)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign count = unread_q + CW'(fetch_q) + CW'(staged);

endmodule
