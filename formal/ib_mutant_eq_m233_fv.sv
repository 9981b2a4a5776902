// kx of ib_sgr_pe_scalar against the 19-bit kx_im port of ib_sgr_pe_update in mutant M233.
module ib_mutant_eq_m233_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    // Widths as ib_sgr_pe_scalar declares them
    localparam int unsigned HALF = SGR_X_W / 2,
    localparam int unsigned KXP_W = SGR_X_W + HALF + 1,
    localparam int unsigned KXS_W = SGR_X_W + PF_M_W + 1,
    localparam int unsigned BITS_W = 5
) (
    input logic clk,

    input ib_sgr_x_t         head,  // x_q[1], and x_q[KX_AT] of the same visit
    input logic [PF_M_W-1:0] kap_m
);

  // SAMPLE BITS
  logic [SGR_X_W-1:0] mag_re;
  logic [SGR_X_W-1:0] mag_im;
  logic [BITS_W-1:0] bits;

  assign mag_re = head.re[SGR_X_W-1] ? SGR_X_W'(-head.re) : SGR_X_W'(head.re);
  assign mag_im = head.im[SGR_X_W-1] ? SGR_X_W'(-head.im) : SGR_X_W'(head.im);
  assign bits = bit_length24((mag_re > mag_im) ? mag_re : mag_im);

  // kx = rnd(conj(x) kap.m, b)
  logic signed [KXP_W-1:0] im_high;
  logic signed [KXP_W-1:0] im_low;
  logic signed [KXS_W-1:0] im_sum;
  logic signed [KXS_W-1:0] kx_round;
  logic signed [KX_W-1:0] kx_im;
  logic signed [KX_W-2:0] kx_im_port;

  assign im_high = head.im * $signed({1'b0, kap_m[PF_M_W-1:HALF]});
  assign im_low = head.im * $signed({1'b0, kap_m[HALF-1:0]});
  assign im_sum = (KXS_W'(im_high) <<< HALF) + KXS_W'(im_low);
  assign kx_round = (bits == '0) ? '0 : (KXS_W'(1) <<< (bits - 1'b1));
  assign kx_im = KX_W'((kx_round - im_sum) >>> bits);
  assign kx_im_port = kx_im;

  // Every |x.im| is below 2^b and kap.m below 2^18, so kx_im stays within
  // +-(2^18 - 1) and the narrow port passes it whole.
  always_comb begin
    a_m233_equal : assert (KX_W'(kx_im_port) == kx_im);
    a_m233_range : assert (kx_im <= KX_W'(2 ** PF_M_W - 1) && kx_im >= -KX_W'(2 ** PF_M_W - 1));
  end

endmodule
