// Changed lines of two drawn mutants against their originals, for every input value.
module ib_mutant_eq_fv
  import ib_pkg::*;
#(
    // Widths as ib_sgr_rcp and ib_sgr_pe declare them
    localparam int unsigned RCP_Y1_F = 19,
    localparam int unsigned RCP_Y1_W = RCP_Y1_F + 1,
    localparam int unsigned RCP_MY_W = PF_M_W + RCP_Y1_W,
    localparam int unsigned RCP_SPLIT = RCP_Y1_W / 2,
    localparam int unsigned PE_PR_W = 2 * SGR_X_W + 2 - SGR_U_FRAC
) (
    input logic clk,

    // RECIPROCAL ERROR TERM (M42)
    input logic [RCP_MY_W-RCP_SPLIT-1:0] my_high_s3_q,
    input logic [PF_M_W+RCP_SPLIT-1:0]   my_low_s3_q,

    // STREAM DIFFERENCE (M44)
    input logic signed [SGR_X_W-1:0] element_im,
    input logic signed [PE_PR_W-1:0] product_im_s3_q
);

  logic signed [RCP_MY_W:0] error_gold;
  logic signed [RCP_MY_W:0] error_mutant;
  logic signed [PE_PR_W:0] diff_gold;
  logic signed [PE_PR_W:0] diff_mutant;

  assign error_gold = (RCP_MY_W + 1)'(longint'(1) << (PF_M_W + RCP_Y1_F))
      - (((RCP_MY_W + 1)'(my_high_s3_q) << RCP_SPLIT) + (RCP_MY_W + 1)'(my_low_s3_q));
  assign error_mutant = (RCP_MY_W + 1)'(longint'(1) << (PF_M_W + RCP_Y1_F))
      - (((RCP_MY_W - 1)'(my_high_s3_q) << RCP_SPLIT) + (RCP_MY_W + 1)'(my_low_s3_q));

  assign diff_gold = (PE_PR_W + 1)'(element_im) - (PE_PR_W + 1)'(product_im_s3_q);
  assign diff_mutant = (PE_PR_W - 1)'(element_im) - (PE_PR_W + 1)'(product_im_s3_q);

  always_comb begin
    a_m42_equal : assert (error_gold == error_mutant);
    a_m44_equal : assert (diff_gold == diff_mutant);
  end

endmodule
