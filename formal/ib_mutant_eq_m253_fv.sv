// Pivot start of ib_slv against mutant M253, which sizes the constant 1 a bit narrower.
module ib_mutant_eq_m253_fv
  import ib_pkg::*;
#(
    localparam int unsigned WIDTH_MIN = 2,
    localparam int unsigned WIDTH_MAX = 8
) (
    input logic clk,
    input logic [WIDTH_MAX-1:0] n_elem
);

  // BUILD WIDTH
  // The operands of a subtraction are sized to its assignment, so the
  // narrower 1 is extended before it is used.
  logic [NCNT_W-1:0] pivot_gold;
  logic [NCNT_W-1:0] pivot_mutant;

  assign pivot_gold = n_elem[NCNT_W-1:0] - NCNT_W'(1);
  assign pivot_mutant = n_elem[NCNT_W-1:0] - (NCNT_W - 1)'(1);

  always_comb begin
    a_pivot : assert (pivot_gold == pivot_mutant);
  end

  // OTHER WIDTHS
  // The reduced build has NCNT_W = 4, and the check holds for any width.
  for (genvar width = WIDTH_MIN; width <= WIDTH_MAX; width++) begin : g_width
    logic [width-1:0] gold;
    logic [width-1:0] mutant;

    assign gold = n_elem[width-1:0] - width'(1);
    assign mutant = n_elem[width-1:0] - (width - 1)'(1);

    always_comb begin
      a_width : assert (gold == mutant);
    end
  end

endmodule
