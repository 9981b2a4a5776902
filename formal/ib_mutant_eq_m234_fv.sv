// Real part of the complex product in ib_sgr_pe_update against the narrowed cast of mutant M234.
module ib_mutant_eq_m234_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    // Widths as ib_sgr_pe_update declares them
    localparam int unsigned HALF = SGR_X_W / 2,
    localparam int unsigned PART_W = KX_W + HALF + 1,
    localparam int unsigned DU_W = KX_W + SGR_X_W + 1
) (
    input logic clk,

    input logic signed [PART_W-1:0] rr_high_d2_q,
    input logic signed [PART_W-1:0] rr_low_d2_q,
    input logic signed [PART_W-1:0] ii_high_d2_q,
    input logic signed [PART_W-1:0] ii_low_d2_q
);

  logic signed [DU_W-1:0] du_re_gold;
  logic signed [DU_W-1:0] du_re_mutant;

  assign du_re_gold = (DU_W'(rr_high_d2_q) <<< HALF) + DU_W'(rr_low_d2_q)
      - (DU_W'(ii_high_d2_q) <<< HALF) - DU_W'(ii_low_d2_q);
  assign du_re_mutant = ((DU_W - 1)'(rr_high_d2_q) <<< HALF) + DU_W'(rr_low_d2_q)
      - (DU_W'(ii_high_d2_q) <<< HALF) - DU_W'(ii_low_d2_q);

  // The shift operand takes the 45-bit width of the sum, and the signed
  // 44-bit cast is extended to it before the shift.
  always_comb begin
    a_m234_equal : assert (du_re_gold == du_re_mutant);
  end

endmodule
