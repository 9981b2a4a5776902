// Single-port RAM tiled from ASAP7 SRAM macros.
module ib_ram_1rw_macro #(
    parameter int unsigned DEPTH = 256,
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

  // MACRO CHOICE
  // The cost is the footprint in um^2 with the 2 um placement halo, because
  // the halo makes many small macros dearer than a few large ones.
  localparam int unsigned KINDS = 4;
  localparam int unsigned KIND_DEPTH[KINDS] = '{128, 256, 256, 2048};
  localparam int unsigned KIND_WIDTH[KINDS] = '{64, 32, 256, 39};
  localparam int unsigned KIND_COST[KINDS] = '{530, 569, 3278, 4151};

  function automatic int unsigned tiles(int unsigned words, int unsigned bits);
    return ((DEPTH + words - 1) / words) * ((WIDTH + bits - 1) / bits);
  endfunction

  function automatic int unsigned cheapest();
    int unsigned best = 0;
    int unsigned best_cost = tiles(KIND_DEPTH[0], KIND_WIDTH[0]) * KIND_COST[0];
    for (int unsigned kind = 1; kind < KINDS; kind++) begin
      int unsigned cost = tiles(KIND_DEPTH[kind], KIND_WIDTH[kind]) * KIND_COST[kind];
      if (cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = cheapest();
  localparam int unsigned WORDS = KIND_DEPTH[KIND];  // words per macro
  localparam int unsigned BITS = KIND_WIDTH[KIND];  // bits per macro word
  localparam int unsigned ROWS = (DEPTH + WORDS - 1) / WORDS;
  localparam int unsigned COLS = (WIDTH + BITS - 1) / BITS;
  localparam int unsigned MACRO_AW = $clog2(WORDS);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ADDRESS AND DATA SPLIT
  logic [ROW_W+MACRO_AW-1:0] index;
  logic [COLS*BITS-1:0] wr_wide;
  logic [ROWS-1:0][COLS*BITS-1:0] rd_wide;
  logic [ROW_W-1:0] rd_row_q;

  always_comb begin
    index = '0;
    wr_wide = '0;
    index[AW-1:0] = addr;
    wr_wide[WIDTH-1:0] = wr_data;
  end

  // READ ROW
  // The macros hold their output on a write and while idle, so a held row
  // select keeps rd_data stable between reads as the behavioural model does.
  always_ff @(posedge clk) begin
    if (en && !wr) begin
      rd_row_q <= index[MACRO_AW+:ROW_W];
    end
  end

  assign rd_data = rd_wide[rd_row_q][WIDTH-1:0];

  // MACRO ARRAY
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic sel;

    assign sel = en && (index[MACRO_AW+:ROW_W] == ROW_W'(unsigned'(row)));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (KIND == 0) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk(clk),
            .ce_in(sel),
            .we_in(wr),
            .addr_in(index[MACRO_AW-1:0]),
            .wd_in(wr_wide[col*BITS+:BITS]),
            .rd_out(rd_wide[row][col*BITS+:BITS])
        );
      end else if (KIND == 1) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(sel),
            .we_in(wr),
            .addr_in(index[MACRO_AW-1:0]),
            .wd_in(wr_wide[col*BITS+:BITS]),
            .rd_out(rd_wide[row][col*BITS+:BITS])
        );
      end else if (KIND == 2) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(sel),
            .we_in(wr),
            .addr_in(index[MACRO_AW-1:0]),
            .wd_in(wr_wide[col*BITS+:BITS]),
            .rd_out(rd_wide[row][col*BITS+:BITS])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk(clk),
            .ce_in(sel),
            .we_in(wr),
            .addr_in(index[MACRO_AW-1:0]),
            .wd_in(wr_wide[col*BITS+:BITS]),
            .rd_out(rd_wide[row][col*BITS+:BITS])
        );
      end
    end
  end

endmodule
