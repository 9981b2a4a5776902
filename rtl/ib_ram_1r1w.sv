// Simple dual-port RAM wrapper with a registered read port.
module ib_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned MASK_W = WIDTH,  // bits under one write enable
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned GROUPS = WIDTH / MASK_W
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [    AW-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    // A RAM written only whole leaves the mask unconnected.
    input  logic [GROUPS-1:0] wr_mask = '1,
    input  logic              rd_en,
    input  logic [    AW-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef IB_ASAP7_MACROS
  // MACRO MAPPING
  // The layout flow refuses inferred memories over 4,096 bits. Arrays of
  // exactly 4,096 bits are tiled from macros too, because the weight banks
  // are that size and would otherwise cost a quarter of a million flops.
  localparam int unsigned MACRO_BITS_MIN = 4096;

  if (DEPTH * WIDTH >= MACRO_BITS_MIN) begin : g_macro
    ib_ram_1r1w_macro #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .MASK_W(MASK_W)
    ) u_macro (
        .clk(clk),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .wr_mask(wr_mask),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_model
    // BEHAVIOURAL MODEL
    // A read of the address written in the same cycle returns the old word.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (wr_en && wr_mask[group]) begin
          mem[wr_addr][group*MASK_W+:MASK_W] <= wr_data[group*MASK_W+:MASK_W];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end

`else

  // BEHAVIOURAL MODEL
  // A read of the address written in the same cycle returns the old word.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (wr_en && wr_mask[group]) begin
        mem[wr_addr][group*MASK_W+:MASK_W] <= wr_data[group*MASK_W+:MASK_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

`endif

endmodule
