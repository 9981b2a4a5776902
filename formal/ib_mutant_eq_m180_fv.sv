// Coefficient RAM of ib_cal from macros against the behavioural model that mutant M180 builds instead.
module ib_mutant_eq_m180_fv #(
    localparam int unsigned DEPTH = 256,  // COEF_DEPTH of ib_cal
    localparam int unsigned WIDTH = 32,  // TBL_DW
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic clk,

    input logic             en,
    input logic             wr,
    input logic [   AW-1:0] addr,
    input logic [WIDTH-1:0] wr_data
);

  // DESIGN
  logic [WIDTH-1:0] rd_data;

  ib_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .en(en),
      .wr(wr),
      .addr(addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  // MUTANT FORM
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] model_rd_data;

  always_ff @(posedge clk) begin
    if (en && wr) begin
      mem[addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !wr) begin
      model_rd_data <= mem[addr];
    end
  end

  // WRITTEN WORDS
  // The two arrays start with unrelated contents, so only a read of a word
  // written since the start is compared, and it stays compared while held.
  // verilator lint_off PROCASSINIT
  logic [DEPTH-1:0] written = '0;
  logic checked_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) begin
    if (en && wr) begin
      written[addr] <= 1'b1;
    end
    if (en && !wr) begin
      checked_q <= written[addr];
    end
  end

  always_comb begin
    if (checked_q) begin
      a_m180_read : assert (rd_data == model_rd_data);
    end
  end

endmodule
