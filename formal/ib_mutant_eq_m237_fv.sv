// Exponent of the q r operand in ib_sgr_pe_y against the narrowed cast of mutant M237.
module ib_mutant_eq_m237_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,

    input ib_pf_t start_q
);

  ib_sgr_pf_t mul_a_gold;
  ib_sgr_pf_t mul_a_mutant;

  assign mul_a_gold.man = start_q.man;
  assign mul_a_gold.exp = PFX_W'(start_q.exp);
  assign mul_a_mutant.man = start_q.man;
  assign mul_a_mutant.exp = (PFX_W - 1)'(start_q.exp);

  // The 8-bit q exponent is signed, and so is an 11-bit cast of it, which
  // the 12-bit field sign-extends again.
  always_comb begin
    a_m237_equal : assert (mul_a_gold == mul_a_mutant);
  end

endmodule
