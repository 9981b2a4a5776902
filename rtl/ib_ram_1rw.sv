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

`ifdef IB_ASAP7_MACROS
  // MACRO MAPPING
  // The layout flow refuses inferred memories over 4,096 bits. Arrays of
  // exactly 4,096 bits are tiled from single-port SRAM macros too.
  localparam int unsigned MACRO_BITS_MIN = 4096;

  if (DEPTH * WIDTH >= MACRO_BITS_MIN) begin : g_macro
    ib_ram_1rw_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk(clk),
        .en(en),
        .wr(wr),
        .addr(addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end else begin : g_model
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
  end

`else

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

`endif

endmodule
