// Three-stage binary32 adder for +0, positive normal and +Inf operands.
module ib_scn_add
  import ib_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic             in_valid,
    // Operands are never negative, so the sign bits are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [F32_W-1:0] in_a,
    input logic [F32_W-1:0] in_b,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TAG_W-1:0] in_tag,

    output logic             out_valid,
    output logic [F32_W-1:0] out_sum,    // holds until the next result
    output logic [TAG_W-1:0] out_tag,
    output logic             busy
);

  localparam int unsigned FRAC_W = 23;
  localparam int unsigned BEXP_W = 8;
  localparam int unsigned MAN_W = FRAC_W + 1;
  localparam int unsigned ALIGN_W = MAN_W + 3;  // guard, round and sticky below the mantissa
  localparam int unsigned SUM_W = ALIGN_W + 1;
  localparam int unsigned SHIFT_BITS = $clog2(MAN_W + 3);
  localparam int unsigned SHIFT_MAX = MAN_W + 2;  // every bit of the smaller operand is sticky
  localparam int unsigned EXT_W = MAN_W + SHIFT_MAX;
  localparam logic [BEXP_W-1:0] BEXP_INF = '1;
  localparam logic [F32_W-1:0] F32_INF = {1'b0, BEXP_INF, FRAC_W'(0)};

  // ALIGN
  logic [BEXP_W-1:0] a_exp;
  logic [BEXP_W-1:0] b_exp;
  logic a_larger;
  logic [BEXP_W-1:0] big_exp;
  logic [BEXP_W-1:0] exp_gap;
  logic [SHIFT_BITS-1:0] shift;
  logic [MAN_W-1:0] big_man;
  logic [MAN_W-1:0] small_man;
  logic [EXT_W-1:0] small_ext;
  logic [ALIGN_W-1:0] small_aligned;

  logic s1_valid_q;
  logic s1_inf_q;
  logic [BEXP_W-1:0] s1_exp_q;
  logic [MAN_W-1:0] s1_big_q;
  logic [ALIGN_W-1:0] s1_small_q;
  logic [TAG_W-1:0] s1_tag_q;

  assign a_exp = in_a[F32_W-2-:BEXP_W];
  assign b_exp = in_b[F32_W-2-:BEXP_W];
  assign a_larger = a_exp >= b_exp;
  assign big_exp = a_larger ? a_exp : b_exp;
  assign exp_gap = a_larger ? a_exp - b_exp : b_exp - a_exp;
  assign shift = (exp_gap > BEXP_W'(SHIFT_MAX)) ? SHIFT_BITS'(SHIFT_MAX) : SHIFT_BITS'(exp_gap);

  // A zero exponent is +0, because no operand is subnormal.
  assign big_man = a_larger ? {a_exp != '0, in_a[FRAC_W-1:0]} : {b_exp != '0, in_b[FRAC_W-1:0]};
  assign small_man = a_larger ? {b_exp != '0, in_b[FRAC_W-1:0]} : {a_exp != '0, in_a[FRAC_W-1:0]};
  assign small_ext = {small_man, SHIFT_MAX'(0)} >> shift;
  assign small_aligned = {small_ext[EXT_W-1-:ALIGN_W-1], |small_ext[EXT_W-ALIGN_W:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_inf_q   <= big_exp == BEXP_INF;
      s1_exp_q   <= big_exp;
      s1_big_q   <= big_man;
      s1_small_q <= small_aligned;
      s1_tag_q   <= in_tag;
    end
  end

  // ADD
  logic [SUM_W-1:0] total;
  logic carry;
  logic [MAN_W-1:0] total_man;
  logic guard;
  logic sticky;

  logic s2_valid_q;
  logic s2_inf_q;
  logic [BEXP_W:0] s2_exp_q;
  logic [MAN_W-1:0] s2_man_q;
  logic s2_round_q;
  logic [TAG_W-1:0] s2_tag_q;

  assign total = {1'b0, s1_big_q, 3'b000} + {1'b0, s1_small_q};
  assign carry = total[SUM_W-1];
  assign total_man = carry ? total[SUM_W-1-:MAN_W] : total[SUM_W-2-:MAN_W];
  assign guard = carry ? total[3] : total[2];
  assign sticky = carry ? |total[2:0] : |total[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_inf_q   <= s1_inf_q;
      s2_exp_q   <= {1'b0, s1_exp_q} + (BEXP_W + 1)'(carry);
      s2_man_q   <= total_man;
      s2_round_q <= guard && (sticky || total_man[0]);
      s2_tag_q   <= s1_tag_q;
    end
  end

  // ROUND AND PACK
  logic [MAN_W:0] rounded;
  logic round_carry;
  logic [BEXP_W:0] final_exp;
  logic overflow;

  assign rounded = {1'b0, s2_man_q} + (MAN_W + 1)'(s2_round_q);
  assign round_carry = rounded[MAN_W];
  assign final_exp = s2_exp_q + (BEXP_W + 1)'(round_carry);
  assign overflow = s2_inf_q || final_exp >= (BEXP_W + 1)'(BEXP_INF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid_q && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      out_tag <= s2_tag_q;
      if (overflow) begin
        out_sum <= F32_INF;
      end else begin
        out_sum <= {1'b0, final_exp[BEXP_W-1:0], round_carry ? FRAC_W'(0) : rounded[FRAC_W-1:0]};
      end
    end
  end

  assign busy = s1_valid_q || s2_valid_q || out_valid;

endmodule
