// Random traffic on one simple dual-port RAM, checked against a reference.
module ib_ram_1r1w_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned MASK_W = WIDTH,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned GROUPS = WIDTH / MASK_W
) (
    input  logic        clk,
    output int unsigned mismatches
);

  logic                     wr_en;
  logic        [    AW-1:0] wr_addr;
  logic        [ WIDTH-1:0] wr_data;
  logic        [GROUPS-1:0] wr_mask;
  logic                     rd_en;
  logic        [    AW-1:0] rd_addr;
  logic        [ WIDTH-1:0] rd_data;

  logic        [ WIDTH-1:0] ref_mem        [DEPTH];
  logic        [ WIDTH-1:0] ref_rd_data;
  logic                     ref_valid;
  int unsigned              fill_count;
  int unsigned              mismatch_count;

  assign mismatches = mismatch_count;

  // Both ports start idle, because the first edge comes before the first
  // stimulus and random initial values would read a word never written.
  initial begin
    wr_en = 1'b0;
    rd_en = 1'b0;
    ref_valid = 1'b0;
    fill_count = 0;
    mismatch_count = 0;
  end

  ib_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .MASK_W(MASK_W)
  ) u_dut (
      .clk(clk),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // STIMULUS
  // Every word is written once before the first read, and then a quarter of
  // the reads hit the address written in the same clock. Masked writes start
  // after the fill, and back-to-back writes often hit one word.
  always @(negedge clk) begin
    logic [AW-1:0] address;
    address = AW'($urandom % DEPTH);
    wr_data <= random_word();
    if (fill_count < DEPTH) begin
      wr_en <= 1'b1;
      wr_mask <= '1;
      wr_addr <= AW'(fill_count);
      rd_en <= 1'b0;
      rd_addr <= '0;
      fill_count <= fill_count + 1;
    end else begin
      wr_en   <= ($urandom % 2) == 0;
      wr_mask <= GROUPS'($urandom);
      wr_addr <= (($urandom % 4) == 0) ? wr_addr : address;
      rd_en   <= ($urandom % 3) != 0;
      rd_addr <= (($urandom % 4) == 0) ? address : AW'($urandom % DEPTH);
    end
  end

  // REFERENCE
  always @(posedge clk) begin
    if (rd_en) begin
      ref_rd_data <= ref_mem[rd_addr];
      ref_valid   <= 1'b1;
    end
    for (int group = 0; group < GROUPS; group++) begin
      if (wr_en && wr_mask[group]) begin
        ref_mem[wr_addr][group*MASK_W+:MASK_W] <= wr_data[group*MASK_W+:MASK_W];
      end
    end
  end

  // CHECK
  always @(negedge clk) begin
    if (ref_valid && rd_data !== ref_rd_data) begin
      if (mismatch_count < 5) begin
        $display("mismatch 1r1w %0dx%0d: seen %h expected %h", DEPTH, WIDTH, rd_data, ref_rd_data);
      end
      mismatch_count <= mismatch_count + 1;
    end
  end

endmodule
