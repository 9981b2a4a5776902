// Output sample queue of the synthesis bank: RAM body with a flop skid at the head.
module ib_sfb_outq #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 856,
    localparam int unsigned SKID = 3,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH + SKID + 1) + 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [   CW-1:0] count
);

  logic [AW-1:0] wr_ptr_q;
  logic [AW-1:0] rd_ptr_q;
  logic [CW-1:0] ram_count_q;
  logic fetch;
  logic fetch_q;
  logic [WIDTH-1:0] ram_rd_data;
  logic [$clog2(SKID+1)-1:0] skid_count;

  // A fetch is issued only into a free skid entry.
  /* verilator lint_off UNUSEDSIGNAL */
  logic skid_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // BODY
  ib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .wr_en(in_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data),
      .rd_en(fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  // PREFETCH
  // One fetch may be in flight, so the skid keeps a free entry for it.
  assign fetch = ram_count_q != '0 && CW'(skid_count) + CW'(fetch_q) < CW'(SKID);

  function automatic logic [AW-1:0] next_ptr(input logic [AW-1:0] ptr);
    next_ptr = (ptr == AW'(DEPTH - 1)) ? '0 : ptr + AW'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      fetch_q <= 1'b0;
    end else if (clear) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      fetch_q <= 1'b0;
    end else begin
      if (in_valid) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (fetch) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (in_valid != fetch) begin
        ram_count_q <= in_valid ? ram_count_q + CW'(1) : ram_count_q - CW'(1);
      end
      fetch_q <= fetch;
    end
  end

  // HEAD
  ib_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(SKID)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(fetch_q),
      .in_ready(skid_ready),
      .in_data(ram_rd_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(skid_count)
  );

  assign count = ram_count_q + CW'(fetch_q) + CW'(skid_count);

endmodule
