// Simple dual-port RAM tiled from ASAP7 register-file macros.
module ib_ram_1r1w_macro #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned MASK_W = WIDTH,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned GROUPS = WIDTH / MASK_W
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [    AW-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [GROUPS-1:0] wr_mask,
    input  logic              rd_en,
    input  logic [    AW-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // MACRO CHOICE
  // The cost is the footprint in um^2 with the 2 um placement halo, because
  // the halo makes many small macros dearer than a few large ones.
  localparam int unsigned KINDS = 3;
  localparam int unsigned KIND_DEPTH[KINDS] = '{32, 64, 128};
  localparam int unsigned KIND_WIDTH[KINDS] = '{46, 64, 64};
  localparam int unsigned KIND_COST[KINDS] = '{210, 396, 465};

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
  logic [ROW_W+MACRO_AW-1:0] wr_index;
  logic [ROW_W+MACRO_AW-1:0] rd_index;
  logic [COLS*BITS-1:0] wr_wide;
  logic [COLS*BITS-1:0] wr_bits;  // bit mask of the macro columns
  logic [ROWS-1:0][COLS*BITS-1:0] rd_wide;
  logic [ROW_W-1:0] rd_row_q;

  always_comb begin
    wr_index = '0;
    rd_index = '0;
    wr_wide = '0;
    wr_bits = '0;
    wr_index[AW-1:0] = wr_addr;
    rd_index[AW-1:0] = rd_addr;
    wr_wide[WIDTH-1:0] = wr_data;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      wr_bits[bit_index] = wr_mask[bit_index/MASK_W];
    end
  end

  // READ ROW
  // The macros hold their output while not read, so a held row select keeps
  // rd_data stable between reads as the behavioural model does.
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_row_q <= rd_index[MACRO_AW+:ROW_W];
    end
  end

  assign rd_data = rd_wide[rd_row_q][WIDTH-1:0];

  // MACRO ARRAY
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic wr_sel;
    logic rd_sel;

    assign wr_sel = wr_en && (wr_index[MACRO_AW+:ROW_W] == ROW_W'(unsigned'(row)));
    assign rd_sel = rd_en && (rd_index[MACRO_AW+:ROW_W] == ROW_W'(unsigned'(row)));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (KIND == 0) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk(clk),
            .ren_in(rd_sel),
            .raddr_in(rd_index[MACRO_AW-1:0]),
            .rdata_out(rd_wide[row][col*BITS+:BITS]),
            .wclk(clk),
            .wen_in(wr_sel),
            .waddr_in(wr_index[MACRO_AW-1:0]),
            .wdata_in(wr_wide[col*BITS+:BITS]),
            .wmask_in(wr_bits[col*BITS+:BITS])
        );
      end else if (KIND == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .ren_in(rd_sel),
            .raddr_in(rd_index[MACRO_AW-1:0]),
            .rdata_out(rd_wide[row][col*BITS+:BITS]),
            .wclk(clk),
            .wen_in(wr_sel),
            .waddr_in(wr_index[MACRO_AW-1:0]),
            .wdata_in(wr_wide[col*BITS+:BITS]),
            .wmask_in(wr_bits[col*BITS+:BITS])
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(rd_sel),
            .raddr_in(rd_index[MACRO_AW-1:0]),
            .rdata_out(rd_wide[row][col*BITS+:BITS]),
            .wclk(clk),
            .wen_in(wr_sel),
            .waddr_in(wr_index[MACRO_AW-1:0]),
            .wdata_in(wr_wide[col*BITS+:BITS]),
            .wmask_in(wr_bits[col*BITS+:BITS])
        );
      end
    end
  end

endmodule
