// Forward and backward x sums of ib_sgr_pe_stream against the narrowed cast of mutant M084.
module ib_mutant_m084_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    // Widths as ib_sgr_pe_stream declares them
    localparam int unsigned HALF = SGR_X_W / 2,
    localparam int unsigned PART_W = SGR_X_W + HALF + 1,
    localparam int unsigned PROD_SUM_W = 2 * SGR_X_W + 2,
    localparam int unsigned PR_W = PROD_SUM_W - SGR_U_FRAC,
    localparam int signed X_TOP = 2 ** (SGR_X_W - 1) - 1,
    localparam int signed X_BOTTOM = -(2 ** (SGR_X_W - 1))
) (
    input logic clk,

    // PRODUCT AND SUM OPERANDS
    input logic      back_phase,
    input ib_sgr_x_t x_source,
    input ib_sgr_x_t pop_head,
    input ib_u_t     u_word
);

  function automatic logic signed [SGR_X_W-1:0] sat_x(input logic signed [PR_W:0] value);
    if (value > (PR_W + 1)'(X_TOP)) begin
      sat_x = SGR_X_W'(X_TOP);
    end else if (value < (PR_W + 1)'(X_BOTTOM)) begin
      sat_x = SGR_X_W'(X_BOTTOM);
    end else begin
      sat_x = SGR_X_W'(value);
    end
  endfunction

  // PARTIAL PRODUCTS
  logic signed [PART_W-1:0] ri_high;
  logic signed [PART_W-1:0] ri_low;
  logic signed [PART_W-1:0] ir_high;
  logic signed [PART_W-1:0] ir_low;

  assign ri_high = x_source.re * $signed(u_word.im[SGR_U_W-1:HALF]);
  assign ri_low  = x_source.re * $signed({1'b0, u_word.im[HALF-1:0]});
  assign ir_high = x_source.im * $signed(u_word.re[SGR_U_W-1:HALF]);
  assign ir_low  = x_source.im * $signed({1'b0, u_word.re[HALF-1:0]});

  // IMAGINARY SUM
  logic invert;
  logic signed [PROD_SUM_W-1:0] invert_mask;
  logic signed [PROD_SUM_W-1:0] element_im;
  logic signed [PROD_SUM_W-1:0] sum_im;
  logic signed [PR_W-1:0] sum_im_s3_q;

  assign invert = !back_phase;
  assign invert_mask = {PROD_SUM_W{invert}};
  assign element_im = invert ? (PROD_SUM_W'(pop_head.im) <<< SGR_U_FRAC) : '0;
  assign sum_im = element_im
      + ~(PROD_SUM_W'(ri_high) <<< HALF) + ~PROD_SUM_W'(ri_low)
      + ((PROD_SUM_W'(ir_high) <<< HALF) ^ invert_mask)
      + (PROD_SUM_W'(ir_low) ^ invert_mask)
      + (PROD_SUM_W'(1) <<< (SGR_U_FRAC - 1)) + PROD_SUM_W'(2) + PROD_SUM_W'(invert);
  assign sum_im_s3_q = PR_W'(sum_im >>> SGR_U_FRAC);

  // Each product is below 2^47 in size and the element below 2^43, so the
  // sum after the shift stays inside 2^28 and its top two bits agree.
  always_comb begin
    a_m084_range : assert (sum_im_s3_q[PR_W-1] == sum_im_s3_q[PR_W-2]);
    a_m084_equal : assert (sat_x((PR_W + 1)'(sum_im_s3_q)) == sat_x((PR_W - 1)'(sum_im_s3_q)));
  end

endmodule
