// Low partial product of ib_sgr_pfmul against the narrowed operand cast of mutant M238.
module ib_mutant_eq_m238_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    // Widths as ib_sgr_pfmul declares them
    localparam int unsigned HALF = PF_M_W / 2,
    localparam int unsigned PART_W = PF_M_W + HALF
) (
    input logic clk,

    input ib_sgr_pf_t in_a,
    input ib_sgr_pf_t in_b
);

  logic [PART_W-1:0] low_gold;
  logic [PART_W-1:0] low_mutant;

  assign low_gold   = PART_W'(in_a.man) * PART_W'(in_b.man[HALF-1:0]);
  assign low_mutant = (PART_W - 1)'(in_a.man) * PART_W'(in_b.man[HALF-1:0]);

  // An 18-bit mantissa loses nothing in a 26-bit cast, and the product is
  // formed at the 27-bit width of the register.
  always_comb begin
    a_m238_equal : assert (low_gold == low_mutant);
  end

endmodule
