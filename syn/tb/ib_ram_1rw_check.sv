// Random traffic on one single-port RAM, checked against a reference.
module ib_ram_1rw_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    output int unsigned mismatches
);

  logic                    en;
  logic                    wr;
  logic        [   AW-1:0] addr;
  logic        [WIDTH-1:0] wr_data;
  logic        [WIDTH-1:0] rd_data;

  logic        [WIDTH-1:0] ref_mem        [DEPTH];
  logic        [WIDTH-1:0] ref_rd_data;
  logic                    ref_valid;
  int unsigned             fill_count;
  int unsigned             mismatch_count;

  assign mismatches = mismatch_count;

  // The port starts idle, because the first edge comes before the first
  // stimulus and random initial values would read a word never written.
  initial begin
    en = 1'b0;
    ref_valid = 1'b0;
    fill_count = 0;
    mismatch_count = 0;
  end

  ib_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .en(en),
      .wr(wr),
      .addr(addr),
      .wr_data(wr_data),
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
  // Every word is written once before the first read.
  always @(negedge clk) begin
    wr_data <= random_word();
    if (fill_count < DEPTH) begin
      en <= 1'b1;
      wr <= 1'b1;
      addr <= AW'(fill_count);
      fill_count <= fill_count + 1;
    end else begin
      en   <= ($urandom % 4) != 0;
      wr   <= ($urandom % 2) == 0;
      addr <= AW'($urandom % DEPTH);
    end
  end

  // REFERENCE
  always @(posedge clk) begin
    if (en && wr) begin
      ref_mem[addr] <= wr_data;
    end
    if (en && !wr) begin
      ref_rd_data <= ref_mem[addr];
      ref_valid   <= 1'b1;
    end
  end

  // CHECK
  always @(negedge clk) begin
    if (ref_valid && rd_data !== ref_rd_data) begin
      if (mismatch_count < 5) begin
        $display("mismatch 1rw %0dx%0d: seen %h expected %h", DEPTH, WIDTH, rd_data, ref_rd_data);
      end
      mismatch_count <= mismatch_count + 1;
    end
  end

endmodule
