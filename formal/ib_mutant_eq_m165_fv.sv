// Twiddle imaginary part of ib_fft_stage against the copy one bit narrower.
module ib_mutant_eq_m165_fv
  import ib_pkg::*;
(
    input logic [TW_LOG2-2:0] index
);

  // BOTH FORMS
  // The stage reads the ROM into a signed net and stores it in the signed
  // S1 register, so the narrow form comes back sign-extended.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [TW_W-1:0] tw_re_gold;
  logic signed [TW_W-1:0] tw_re_mutant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [TW_W-1:0] tw_im_gold;
  logic signed [TW_W-2:0] tw_im_mutant;
  logic signed [TW_W-1:0] tw_im_s1_gold;
  logic signed [TW_W-1:0] tw_im_s1_mutant;

  ib_fft_twiddle u_gold (
      .index(index),
      .tw_re(tw_re_gold),
      .tw_im(tw_im_gold)
  );

  // The width mismatches below are the mutant itself.
  /* verilator lint_off WIDTHEXPAND */
  ib_fft_twiddle u_mutant (
      .index(index),
      .tw_re(tw_re_mutant),
      .tw_im(tw_im_mutant)
  );

  assign tw_im_s1_gold   = tw_im_gold;
  assign tw_im_s1_mutant = tw_im_mutant;
  /* verilator lint_on WIDTHEXPAND */

  // Every entry lies in -2^14..0, so its top two bits agree.
  always_comb begin
    a_m165_range : assert (tw_im_gold <= 0 && tw_im_gold >= -(1 <<< (TW_W - 2)));
    a_m165_same : assert (tw_im_s1_gold == tw_im_s1_mutant);
  end

endmodule
