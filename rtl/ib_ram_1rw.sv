// Single-port RAM wrapper with a registered read.
module ib_ram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             wr,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en && wr) begin
      mem[addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !wr) begin
      rd_data <= mem[addr];
    end
  end

endmodule
