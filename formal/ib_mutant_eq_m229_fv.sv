// Stream saturation of ib_sgr_pe_stream against the narrowed lower bound of mutant M229.
module ib_mutant_eq_m229_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    // Widths as ib_sgr_pe_stream declares them
    localparam int unsigned PROD_SUM_W = 2 * SGR_X_W + 2,
    localparam int unsigned PR_W = PROD_SUM_W - SGR_U_FRAC,
    localparam int signed X_TOP = 2 ** (SGR_X_W - 1) - 1,
    localparam int signed X_BOTTOM = -(2 ** (SGR_X_W - 1))
) (
    input logic clk,

    input logic signed [PR_W:0] value
);

  function automatic logic signed [SGR_X_W-1:0] sat_gold(input logic signed [PR_W:0] value);
    if (value > (PR_W + 1)'(X_TOP)) begin
      sat_gold = SGR_X_W'(X_TOP);
    end else if (value < (PR_W + 1)'(X_BOTTOM)) begin
      sat_gold = SGR_X_W'(X_BOTTOM);
    end else begin
      sat_gold = SGR_X_W'(value);
    end
  endfunction

  function automatic logic signed [SGR_X_W-1:0] sat_mutant(input logic signed [PR_W:0] value);
    if (value > (PR_W + 1)'(X_TOP)) begin
      sat_mutant = SGR_X_W'(X_TOP);
    end else if (value < (PR_W - 1)'(X_BOTTOM)) begin
      sat_mutant = SGR_X_W'(X_BOTTOM);
    end else begin
      sat_mutant = SGR_X_W'(value);
    end
  endfunction

  // A size cast keeps the sign, so the 29-bit bound is -2^23 again once it
  // is extended for the 31-bit compare.
  always_comb begin
    a_m229_equal : assert (sat_gold(value) == sat_mutant(value));
    a_m229_bound : assert ((PR_W - 1)'(X_BOTTOM) == (PR_W + 1)'(X_BOTTOM));
  end

endmodule
