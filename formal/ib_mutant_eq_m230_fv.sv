// Low imaginary partial product of ib_sgr_pe_stream against the narrowed register of mutant M230.
module ib_mutant_eq_m230_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    // Widths as ib_sgr_pe_stream declares them
    localparam int unsigned HALF = SGR_X_W / 2,
    localparam int unsigned PART_W = SGR_X_W + HALF + 1,
    localparam int unsigned PROD_SUM_W = 2 * SGR_X_W + 2
) (
    input logic clk,

    input ib_sgr_x_t x_source,
    input ib_u_t     u_word
);

  logic signed [PART_W-1:0] ii_low_gold;
  logic signed [PART_W-2:0] ii_low_mutant;

  assign ii_low_gold   = x_source.im * $signed({1'b0, u_word.im[HALF-1:0]});
  assign ii_low_mutant = x_source.im * $signed({1'b0, u_word.im[HALF-1:0]});

  // The low u part is below 2^12, so the product stays within
  // [-(2^35 - 2^23), 2^35 - 2^23) and fits 36 signed bits.
  always_comb begin
    a_m230_equal : assert (PROD_SUM_W'(ii_low_gold) == PROD_SUM_W'(ii_low_mutant));
  end

endmodule
