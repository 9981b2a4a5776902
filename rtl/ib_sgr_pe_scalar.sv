// Per-visit scalar path of a PE: d, q, the row weight, the gain and kx.
module ib_sgr_pe_scalar
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic back_phase,

    // VISIT START (head pop)
    input logic                  start,
    input logic                  start_side,  // backward visit
    input logic      [ROW_W-1:0] start_tag,
    input ib_sgr_x_t             start_head,
    input ib_dq_t                start_dq,

    // ROW TABLE
    input  ib_sgr_row_t [ ROWS-1:0] rows,
    input  ib_sgr_w_t   [ ROWS-1:0] weights,
    output logic                    w_wr_valid,
    output logic        [ROW_W-1:0] w_wr_tag,
    output ib_sgr_w_t               w_wr_value,

    // STATE WRITE OF d AND q
    output logic               d_wr_valid,
    output logic   [ROW_W-1:0] d_wr_next_tag,  // row of the write a clock ahead
    output logic               d_wr_side,
    output ib_dq_t             d_wr_data,

    // GAIN FOR THE u UPDATE
    output logic                    upd_start,  // first delayed element is read now
    output logic                    upd_side,
    output logic        [ROW_W-1:0] upd_tag,
    output logic signed [ KX_W-1:0] kx_re,      // held from the clock after upd_start
    output logic signed [ KX_W-1:0] kx_im,
    output logic signed [PFX_W-1:0] kx_scale,

    // LAST STAGE
    output logic             done_valid,
    output logic             done_side,
    output logic [ROW_W-1:0] done_tag,

    // PRODUCTS LENT TO THE BACKWARD SOLVE y
    input  logic                           y_mul_valid,
    input  ib_sgr_pf_t                     y_mul_a,
    input  ib_sgr_pf_t                     y_mul_b,
    output ib_sgr_pf_t                     y_mul_product,  // two clocks after the operands
    input  logic                           y_part_valid,
    input  ib_sgr_x_t                      y_part_x,
    input  logic        [      PF_M_W-1:0] y_part_m,
    output logic signed [SGR_X_W+PF_M_W:0] y_part_re,      // two clocks after the operands
    output logic signed [SGR_X_W+PF_M_W:0] y_part_im
);

  localparam int unsigned LAST = RETIRE_AT;
  localparam int unsigned HALF = SGR_X_W / 2;
  localparam int unsigned HIGH_W = SGR_X_W - HALF;
  localparam int unsigned DS_HALF = SGR_D_W / 2;
  localparam int unsigned LAM_PART_W = LAMBDA_W + 1 + DS_HALF;
  localparam int unsigned LAM_W = LAMBDA_W + 1 + SGR_D_W;
  localparam int unsigned M_HALF = PF_M_W / 2;  // kx operand split of the mantissa
  localparam int unsigned KXP_W = SGR_X_W + M_HALF + 1;
  localparam int unsigned KXS_W = SGR_X_W + PF_M_W + 1;
  localparam int unsigned BITS_W = 5;
  localparam logic [SGR_D_W-1:0] D_MAX = '1;
  localparam int signed GAIN_SAT_EXP = SGR_D_W - PF_M_W + 1;  // m << x reaches 2^SGR_D_W

  // The next visit of a row reads the weight at W_AT, at least HOP clocks
  // after this one, and must see the value written at W_WRITE_AT.
  if (W_AT + HOP < W_WRITE_AT + 1) begin : g_weight_check
    $error("row weight read before the previous visit writes it");
  end
  if (W_AT + RCP_LAT != 13 || 17 + RCP_LAT != D_WRITE_AT) begin : g_rcp_check
    $error("reciprocal latency does not match the stage plan");
  end

  // VISIT PIPELINE
  // The delay lines shift every clock without an enable, which saves a
  // multiplexer per bit. A stage is read only under its own valid.
  logic [LAST:1] valid_q;
  logic [LAST:1] side_q;
  logic [ROW_W-1:0] tag_q[LAST+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST-1:1], start};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      side_q[1] <= start_side;
      tag_q[1]  <= start_tag;
    end
    for (int stage = 2; stage <= LAST; stage++) begin
      side_q[stage] <= side_q[stage-1];
      tag_q[stage]  <= tag_q[stage-1];
    end
  end

  // S0 SQUARES
  ib_sgr_x_t x_q[1:KX_AT];
  ib_dq_t dq_q[1:SHIFT_AT];
  logic signed [2*HIGH_W-1:0] sq_re_hh_s1_q;
  logic signed [SGR_X_W:0] sq_re_hl_s1_q;
  logic [2*HALF-1:0] sq_re_ll_s1_q;
  logic signed [2*HIGH_W-1:0] sq_im_hh_s1_q;
  logic signed [SGR_X_W:0] sq_im_hl_s1_q;
  logic [2*HALF-1:0] sq_im_ll_s1_q;

  always_ff @(posedge clk) begin
    if (start) begin
      x_q[1] <= start_head;
      dq_q[1] <= start_dq;
      sq_re_hh_s1_q <= $signed(
          start_head.re[SGR_X_W-1:HALF]
      ) * $signed(
          start_head.re[SGR_X_W-1:HALF]
      );
      sq_re_hl_s1_q <= $signed(
          start_head.re[SGR_X_W-1:HALF]
      ) * $signed(
          {1'b0, start_head.re[HALF-1:0]}
      );
      sq_re_ll_s1_q <= start_head.re[HALF-1:0] * start_head.re[HALF-1:0];
      sq_im_hh_s1_q <= $signed(
          start_head.im[SGR_X_W-1:HALF]
      ) * $signed(
          start_head.im[SGR_X_W-1:HALF]
      );
      sq_im_hl_s1_q <= $signed(
          start_head.im[SGR_X_W-1:HALF]
      ) * $signed(
          {1'b0, start_head.im[HALF-1:0]}
      );
      sq_im_ll_s1_q <= start_head.im[HALF-1:0] * start_head.im[HALF-1:0];
    end
    for (int stage = 2; stage <= KX_AT; stage++) begin
      x_q[stage] <= x_q[stage-1];
    end
    for (int stage = 2; stage <= SHIFT_AT; stage++) begin
      dq_q[stage] <= dq_q[stage-1];
    end
  end

  // S1 POWER AND SAMPLE BITS
  logic [POWER_W-1:0] power_s2_q;
  logic [BITS_W-1:0] bits_q[2:KX_AT+2];
  logic [POWER_W-1:0] power;
  logic [SGR_X_W-1:0] mag_re;
  logic [SGR_X_W-1:0] mag_im;

  // Each square is h^2 2^2b + 2 h l 2^b + l^2 for a part h 2^b + l, which
  // takes three quarters of the partial products of a full multiply. The sum
  // is exact modulo 2^54 with a true value in [0, 2^53].
  assign power = (POWER_W'(sq_re_hh_s1_q) << (2 * HALF)) + (POWER_W'(sq_re_hl_s1_q) << (HALF + 1))
      + POWER_W'(sq_re_ll_s1_q) + (POWER_W'(sq_im_hh_s1_q) << (2 * HALF))
      + (POWER_W'(sq_im_hl_s1_q) << (HALF + 1)) + POWER_W'(sq_im_ll_s1_q);
  assign mag_re = x_q[1].re[SGR_X_W-1] ? SGR_X_W'(-x_q[1].re) : SGR_X_W'(x_q[1].re);
  assign mag_im = x_q[1].im[SGR_X_W-1] ? SGR_X_W'(-x_q[1].im) : SGR_X_W'(x_q[1].im);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      power_s2_q <= power;
      bits_q[2]  <= bit_length((mag_re > mag_im) ? mag_re : mag_im);
    end
    for (int stage = 3; stage <= KX_AT + 2; stage++) begin
      bits_q[stage] <= bits_q[stage-1];
    end
  end

  // S2 pf(p)
  ib_sgr_pf_t power_pf_q[3:13];
  logic power_zero_q[3:15];

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      power_pf_q[3]   <= pf_of_power(power_s2_q);
      power_zero_q[3] <= power_s2_q == '0;
    end
    for (int stage = 4; stage <= 13; stage++) begin
      power_pf_q[stage] <= power_pf_q[stage-1];
    end
    for (int stage = 4; stage <= 15; stage++) begin
      power_zero_q[stage] <= power_zero_q[stage-1];
    end
  end

  // S3 TO S6 ROW WEIGHT TERM mul(mul(pf(p), q), linv)
  ib_sgr_pf_t stored_q;
  ib_sgr_pf_t term_first;
  ib_sgr_pf_t term;
  /* verilator lint_off UNUSEDSIGNAL */
  ib_sgr_row_t row_s4;  // the source and beam are the PE's concern
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LAMBDA_W:0] lambda_s5_q;
  logic frozen_q[5:W_WRITE_AT];  // forward solve row: plain sum, never absorbed
  ib_sgr_pf_t linv_s5_q;
  logic signed [SHIFT_W-1:0] shift_s5_q;
  logic [SGR_D_W-1:0] d_s5_q;
  logic signed [PFX_W-1:0] term_adjust_s6_q;
  logic signed [EXP_W-1:0] exp_q[5:D_WRITE_AT+1];

  assign stored_q.man = dq_q[3].q.man;
  assign stored_q.exp = PFX_W'(dq_q[3].q.exp);
  assign row_s4 = rows[tag_q[SHIFT_AT]];

  ib_sgr_pfmul u_term_first (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_q[3]),
      .in_a(power_pf_q[3]),
      .in_b(stored_q),
      .adjust_s1('0),
      .out_value(term_first)
  );

  always_ff @(posedge clk) begin
    if (valid_q[SHIFT_AT]) begin
      shift_s5_q <= row_s4.shift;
      d_s5_q <= dq_q[SHIFT_AT].d;
      lambda_s5_q <= row_s4.lambda;
      linv_s5_q <= row_s4.linv;
      exp_q[5] <= row_s4.exp;
      frozen_q[5] <= row_s4.kind == KIND_FORWARD;
    end
    if (valid_q[5]) begin
      term_adjust_s6_q <= PFX_W'(shift_s5_q) - PFX_W'(exp_q[5]);
    end
    for (int stage = 6; stage <= W_WRITE_AT; stage++) begin
      frozen_q[stage] <= frozen_q[stage-1];
    end
    for (int stage = 6; stage <= D_WRITE_AT + 1; stage++) begin
      exp_q[stage] <= exp_q[stage-1];
    end
  end

  ib_sgr_pfmul u_term (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_q[5]),
      .in_a(term_first),
      .in_b(linv_s5_q),
      .adjust_s1(term_adjust_s6_q),
      .out_value(term)
  );

  // S5 SHIFTED d, S6 AND S7 lam(ds)
  // ds = rnd(d, s) for s > 0, else d << -s saturated. The row fields are
  // registered as they leave the row table, so the shift waits a clock.
  logic [SGR_D_W-1:0] shifted_s6_q;
  logic shifted_zero_q[6:W_WRITE_AT];
  logic [LAMBDA_W:0] lambda_s6_q;
  logic [SGR_D_W-1:0] shifted;
  logic [SGR_D_W:0] round_sum;
  logic [2*SGR_D_W-1:0] left_wide;
  logic [SHIFT_W-1:0] left_amount;

  assign left_amount = SHIFT_W'(-shift_s5_q);
  assign round_sum = (SGR_D_W + 1)'(d_s5_q)
      + ((SGR_D_W + 1)'(1) << (SHIFT_W'(shift_s5_q) - SHIFT_W'(1)));
  assign left_wide = (2 * SGR_D_W)'(d_s5_q) << left_amount;

  always_comb begin
    if (shift_s5_q > 0) begin
      shifted = (shift_s5_q > SHIFT_W'(SGR_D_W)) ? '0 : SGR_D_W'(round_sum >> SHIFT_W'(shift_s5_q));
    end else if (d_s5_q == '0) begin
      shifted = '0;
    end else if (left_amount >= SHIFT_W'(SGR_D_W) || left_wide[2*SGR_D_W-1:SGR_D_W] != '0) begin
      shifted = D_MAX;
    end else begin
      shifted = left_wide[SGR_D_W-1:0];
    end
  end

  logic [LAM_PART_W-1:0] lam_high_s7_q;
  logic [LAM_PART_W-1:0] lam_low_s7_q;
  logic [SGR_D_W-1:0] lam_q[8:16];
  logic [LAM_W-1:0] lam_sum;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      shifted_s6_q <= shifted;
      shifted_zero_q[6] <= shifted == '0;
      lambda_s6_q <= lambda_s5_q;
    end
    for (int stage = 7; stage <= W_WRITE_AT; stage++) begin
      shifted_zero_q[stage] <= shifted_zero_q[stage-1];
    end
    if (valid_q[6]) begin
      lam_high_s7_q <= LAM_PART_W'(lambda_s6_q) * LAM_PART_W'(shifted_s6_q[SGR_D_W-1:DS_HALF]);
      lam_low_s7_q  <= LAM_PART_W'(lambda_s6_q) * LAM_PART_W'(shifted_s6_q[DS_HALF-1:0]);
    end
  end

  assign lam_sum = (LAM_W'(lam_high_s7_q) << DS_HALF) + LAM_W'(lam_low_s7_q)
      + (LAM_W'(1) << (LAMBDA_W - 1));

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      lam_q[8] <= SGR_D_W'(lam_sum >> LAMBDA_W);
    end
    for (int stage = 9; stage <= 16; stage++) begin
      lam_q[stage] <= lam_q[stage-1];
    end
  end

  // S6 ROW WEIGHT READ AND ITS RECIPROCAL
  ib_sgr_w_t weight_s6;
  ib_sgr_pf_t weight_s7_q;
  // Watched by the bound checker only, which expects them in step with the pipeline.
  /* verilator lint_off UNUSEDSIGNAL */
  logic gain_ready;
  logic q_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic absorbed_q[7:KX_AT];
  ib_sgr_pf_t gain_pf;

  assign weight_s6 = weights[tag_q[W_AT]];

  ib_sgr_rcp u_gain_rcp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_q[W_AT]),
      .in_value(weight_s6.value),
      .out_valid(gain_ready),
      .out_value(gain_pf)
  );

  always_ff @(posedge clk) begin
    if (valid_q[W_AT]) begin
      weight_s7_q   <= weight_s6.value;
      absorbed_q[7] <= weight_s6.absorbed;
    end
    for (int stage = 8; stage <= KX_AT; stage++) begin
      absorbed_q[stage] <= absorbed_q[stage-1];
    end
  end

  // S7 NEXT ROW WEIGHT add(w, term)
  // The alignment, the add and the normalization share one stage, so the
  // weight leaves from a register and still reaches the row table at
  // W_WRITE_AT.
  ib_sgr_pf_t summed_s8_q;
  logic summed_absorbed_s8_q;
  logic term_zero_s8_q;
  ib_sgr_pf_t larger;
  ib_sgr_pf_t smaller;
  logic signed [PFX_W-1:0] distance;
  logic [PF_M_W-1:0] aligned;
  logic signed [PFX_W-1:0] exp_up;
  logic [PF_M_W:0] total;

  // Only a forward solve row starts from a zero weight.
  always_comb begin
    if (weight_s7_q.exp >= term.exp && weight_s7_q.man != '0) begin
      larger  = weight_s7_q;
      smaller = term;
    end else begin
      larger  = term;
      smaller = weight_s7_q;
    end
    distance = larger.exp - smaller.exp;
  end

  assign aligned = (distance >= PFX_W'(PF_M_W)) ? '0 : smaller.man >> distance;
  assign exp_up  = larger.exp + PFX_W'(1);
  assign total   = (PF_M_W + 1)'(larger.man) + (PF_M_W + 1)'(aligned);

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      term_zero_s8_q <= term.man == '0;
      if (total[PF_M_W]) begin
        summed_s8_q.man <= total[PF_M_W:1];
        summed_s8_q.exp <= exp_up;
        summed_absorbed_s8_q <= exp_up >= PFX_W'(W_INF_EXP);
      end else begin
        summed_s8_q.man <= total[PF_M_W-1:0];
        summed_s8_q.exp <= larger.exp;
        summed_absorbed_s8_q <= larger.exp >= PFX_W'(W_INF_EXP);
      end
    end
  end

  // The weight only changes for a live row with power. It is absorbed when
  // the shifted d is zero or the sum reaches 2^PF_W_INF, and a zero term
  // (L = 0) leaves it as it is.
  logic weight_live;

  assign weight_live = valid_q[W_WRITE_AT] && !absorbed_q[W_WRITE_AT] && !power_zero_q[W_WRITE_AT];
  assign w_wr_tag = tag_q[W_WRITE_AT];

  always_comb begin
    w_wr_valid = weight_live && !term_zero_s8_q;
    w_wr_value.absorbed = summed_absorbed_s8_q && !frozen_q[W_WRITE_AT];
    w_wr_value.value = summed_s8_q;
    if (shifted_zero_q[W_WRITE_AT] && !frozen_q[W_WRITE_AT]) begin
      w_wr_valid = weight_live;
      w_wr_value.absorbed = 1'b1;
    end
  end

  // S13 TO S15 GAIN c = int(sh(mul(gam, pf(p)), -e))
  ib_sgr_pf_t gain_q[14:D_WRITE_AT];
  ib_sgr_pf_t gain_product;
  logic [CVAL_W:0] gain_s16_q;  // top bit saturates d'
  logic [CVAL_W:0] gain_int;
  logic [PFX_W-1:0] right_amount;
  logic [PF_M_W:0] rounded;

  ib_sgr_pfmul u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_q[13]),
      .in_a(gain_pf),
      .in_b(power_pf_q[13]),
      .adjust_s1(-PFX_W'(exp_q[14])),
      .out_value(gain_product)
  );

  always_ff @(posedge clk) begin
    if (valid_q[13]) begin
      gain_q[14] <= gain_pf;
    end
    for (int stage = 15; stage <= D_WRITE_AT; stage++) begin
      gain_q[stage] <= gain_q[stage-1];
    end
  end

  // int(): m << x for x >= 0, rnd(m, -x) otherwise. An exponent of
  // GAIN_SAT_EXP or more is at least 2^SGR_D_W and saturates d'.
  assign right_amount = -gain_product.exp;
  assign rounded = ((PF_M_W + 1)'(gain_product.man) + ((PF_M_W + 1)'(1) << (right_amount - 1)))
      >> right_amount;

  always_comb begin
    if (absorbed_q[15] || power_zero_q[15]) begin
      gain_int = '0;
    end else if (gain_product.exp >= PFX_W'(GAIN_SAT_EXP)) begin
      gain_int = {1'b1, SGR_D_W'(0)};
    end else if (gain_product.exp >= 0) begin
      gain_int = (CVAL_W + 1)'(gain_product.man) << gain_product.exp;
    end else if (right_amount > PFX_W'(PF_M_W)) begin
      gain_int = '0;
    end else begin
      gain_int = (CVAL_W + 1)'(rounded);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[15]) begin
      gain_s16_q <= gain_int;
    end
  end

  // S16 d' = min(lam(ds) + c, 2^38 - 1)
  logic [SGR_D_W-1:0] d_new_q[17:D_WRITE_AT];
  logic d_new_zero_q[18:KX_AT];
  logic [SGR_D_W+1:0] d_sum;

  assign d_sum = (SGR_D_W + 2)'(lam_q[16]) + (SGR_D_W + 2)'(gain_s16_q);

  always_ff @(posedge clk) begin
    if (valid_q[16]) begin
      d_new_q[17] <= (d_sum > (SGR_D_W + 2)'(D_MAX)) ? D_MAX : d_sum[SGR_D_W-1:0];
    end
    for (int stage = 18; stage <= D_WRITE_AT; stage++) begin
      d_new_q[stage] <= d_new_q[stage-1];
    end
    if (valid_q[17]) begin
      d_new_zero_q[18] <= d_new_q[17] == '0;
    end
    for (int stage = 19; stage <= KX_AT; stage++) begin
      d_new_zero_q[stage] <= d_new_zero_q[stage-1];
    end
  end

  // S17 TO S24 q' = rcp(pf(d')), WRITE OF d AND q
  ib_sgr_pf_t q_new;

  ib_sgr_rcp u_q_rcp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_q[17]),
      .in_value(pf_of48(PF_INT_W'(d_new_q[17]))),
      .out_valid(q_ready),
      .out_value(q_new)
  );

  assign d_wr_valid = valid_q[D_WRITE_AT];
  assign d_wr_next_tag = tag_q[D_WRITE_AT-1];
  assign d_wr_side = side_q[D_WRITE_AT];
  assign d_wr_data.d = d_new_q[D_WRITE_AT];
  assign d_wr_data.q.man = q_new.man;
  assign d_wr_data.q.exp = PF_E_W'(q_new.exp);

  // S24 TO S26 kap = sh(mul(gam, q'), -e)
  // A backward solve visit writes no state and needs no kx, so while the
  // array solves backwards the kap multiply and the kx products serve y.
  // The phase changes only while the array is empty.
  ib_sgr_pf_t kap_product;
  ib_sgr_pf_t kap_s26;

  ib_sgr_pfmul u_kap (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(back_phase ? y_mul_valid : valid_q[D_WRITE_AT]),
      .in_a(back_phase ? y_mul_a : gain_q[D_WRITE_AT]),
      .in_b(back_phase ? y_mul_b : q_new),
      .adjust_s1(back_phase ? '0 : -PFX_W'(exp_q[D_WRITE_AT+1])),
      .out_value(kap_product)
  );

  assign y_mul_product = kap_product;

  // A zero gain or zero d' leaves u as it is.
  always_comb begin
    kap_s26 = kap_product;
    if (absorbed_q[KX_AT] || d_new_zero_q[KX_AT]) begin
      kap_s26 = PF_ZERO;
    end
  end

  // S26 TO S28 kx = rnd(conj(x_j) kap.m, b)
  logic kx_part;
  ib_sgr_x_t kx_x;
  logic [PF_M_W-1:0] kx_m;
  logic kx_sum_q;
  logic signed [KXP_W-1:0] kx_re_high_s27_q;
  logic signed [KXP_W-1:0] kx_re_low_s27_q;
  logic signed [KXP_W-1:0] kx_im_high_s27_q;
  logic signed [KXP_W-1:0] kx_im_low_s27_q;
  logic signed [PFX_W-1:0] kap_exp_s27_q;
  logic signed [KXS_W-1:0] kx_re_s28_q;
  logic signed [KXS_W-1:0] kx_im_s28_q;  // conj() is applied after the register
  logic signed [PFX_W-1:0] kap_exp_s28_q;
  logic signed [KXS_W-1:0] kx_round;

  assign kx_part = back_phase ? y_part_valid : valid_q[KX_AT];
  assign kx_x = back_phase ? y_part_x : x_q[KX_AT];
  assign kx_m = back_phase ? y_part_m : kap_s26.man;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kx_sum_q <= 1'b0;
    end else if (clear) begin
      kx_sum_q <= 1'b0;
    end else begin
      kx_sum_q <= kx_part;
    end
  end

  always_ff @(posedge clk) begin
    if (kx_part) begin
      kx_re_high_s27_q <= kx_x.re * $signed({1'b0, kx_m[PF_M_W-1:M_HALF]});
      kx_re_low_s27_q  <= kx_x.re * $signed({1'b0, kx_m[M_HALF-1:0]});
      kx_im_high_s27_q <= kx_x.im * $signed({1'b0, kx_m[PF_M_W-1:M_HALF]});
      kx_im_low_s27_q  <= kx_x.im * $signed({1'b0, kx_m[M_HALF-1:0]});
    end
    if (valid_q[KX_AT]) begin
      kap_exp_s27_q <= kap_s26.exp;
    end
    if (kx_sum_q) begin
      kx_re_s28_q <= (KXS_W'(kx_re_high_s27_q) <<< M_HALF) + KXS_W'(kx_re_low_s27_q);
      kx_im_s28_q <= (KXS_W'(kx_im_high_s27_q) <<< M_HALF) + KXS_W'(kx_im_low_s27_q);
    end
    if (valid_q[KX_AT+1]) begin
      kap_exp_s28_q <= kap_exp_s27_q;
    end
  end

  assign y_part_re = kx_re_s28_q;
  assign y_part_im = kx_im_s28_q;

  assign kx_round  = (bits_q[KX_AT+2] == '0) ? '0 : (KXS_W'(1) <<< (bits_q[KX_AT+2] - 1'b1));

  always_ff @(posedge clk) begin
    if (valid_q[KX_AT+2]) begin
      kx_re <= KX_W'((kx_re_s28_q + kx_round) >>> bits_q[KX_AT+2]);
      kx_im <= KX_W'((kx_round - kx_im_s28_q) >>> bits_q[KX_AT+2]);
      kx_scale <= kap_exp_s28_q + PFX_W'(bits_q[KX_AT+2]) + PFX_W'(SGR_U_FRAC);
    end
  end

  assign upd_start = valid_q[KX_AT+2];
  assign upd_side = side_q[KX_AT+2];
  assign upd_tag = tag_q[KX_AT+2];

  assign done_valid = valid_q[LAST];
  assign done_side = side_q[LAST];
  assign done_tag = tag_q[LAST];

endmodule
