// PE float multiply in two stages, with an exponent offset applied in the second.
module ib_sgr_pfmul
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input ib_sgr_pf_t in_a,
    input ib_sgr_pf_t in_b,
    input logic signed [PFX_W-1:0] adjust_s1,  // sh() after the product, one clock after the operands

    output ib_sgr_pf_t out_value  // two clocks after the operands
);

  localparam int unsigned HALF = PF_M_W / 2;
  localparam int unsigned PART_W = PF_M_W + HALF;

  // STAGE 1: PARTIAL PRODUCTS
  logic valid_s1_q;
  logic zero_s1_q;
  logic signed [PFX_W-1:0] exp_s1_q;
  logic [PART_W-1:0] high_s1_q;
  logic [PART_W-1:0] low_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      zero_s1_q <= in_a.man == '0 || in_b.man == '0;
      exp_s1_q  <= in_a.exp + in_b.exp;
      high_s1_q <= PART_W'(in_a.man) * PART_W'(in_b.man[PF_M_W-1:HALF]);
      low_s1_q  <= PART_W'(in_a.man) * PART_W'(in_b.man[HALF-1:0]);
    end
  end

  // STAGE 2: SUM AND NORMALIZE
  logic [PROD_W-1:0] product;

  assign product = (PROD_W'(high_s1_q) << HALF) + PROD_W'(low_s1_q);

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      out_value <= zero_s1_q ? PF_ZERO : pf_norm_product(product, exp_s1_q + adjust_s1);
    end
  end

endmodule
