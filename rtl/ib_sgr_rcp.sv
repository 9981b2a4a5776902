// PE float reciprocal, exact floor(2^35 / m), one result a clock.
module ib_sgr_rcp
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       in_valid,
    input ib_sgr_pf_t in_value,

    output logic       out_valid,
    output ib_sgr_pf_t out_value
);

  // SEED AND STEP WIDTHS
  // A 64-entry seed of 1/f and its square, a first Newton step
  // y1 = 2 y0 - f y0^2 on 14 bits of f, a second step y2 = y1 + y1 (1 - f y1)
  // on the full mantissa, and a remainder test that adds the last unit. Every
  // step truncates, so y2 never exceeds 1/f and is at most one unit short over
  // all 2^17 mantissas. The widths are the narrowest that pass that run.
  localparam int unsigned IDX_W = 6;
  localparam int unsigned SEEDS = 2 ** IDX_W;
  localparam int unsigned Y0_F = 8;  // seed fraction bits
  localparam int unsigned Y0_W = Y0_F + 1;
  localparam int unsigned YSQ_F = 14;
  localparam int unsigned YSQ_W = YSQ_F + 2;
  localparam int unsigned F1_W = 14;  // mantissa bits of the first step
  localparam int unsigned ACC_W = F1_W + YSQ_F + 2;
  localparam int unsigned Y1_F = 14;
  localparam int unsigned Y1_W = Y1_F + 1;
  localparam int unsigned MY_W = PF_M_W + Y1_W;  // f y1 at 2^-(PF_M_W + Y1_F)
  localparam int unsigned SPLIT = Y1_W / 2;
  localparam int unsigned E_F = 18;  // second step error, floor
  localparam int unsigned E_W = 6;
  localparam int unsigned Y1H_F = 10;  // y1 fraction bits in the second product
  localparam int unsigned Y1H_W = Y1H_F + 1;
  localparam int unsigned SECOND_W = Y1_W + E_F + Y1H_F - Y1_F + 2;
  localparam int unsigned Q_W = PF_M_W + 1;  // floor(2^35 / m) reaches 2^18
  localparam int unsigned HALF_M = PF_M_W / 2;
  localparam int unsigned CHECK_W = Q_W + PF_M_W;
  localparam int unsigned STAGES = 7;

  typedef logic [Y0_W+YSQ_W-1:0] seed_t;

  function automatic seed_t seed_entry(input int unsigned index);
    longint unsigned denominator;
    longint unsigned numerator;
    longint unsigned y0;
    denominator = (longint'(1) << (IDX_W + 1)) + 2 * longint'(index) + 1;
    numerator = longint'(1) << (Y0_F + IDX_W + 2);
    y0 = (2 * numerator + denominator) / (2 * denominator);
    seed_entry = {
      Y0_W'(y0), YSQ_W'((y0 * y0 + (longint'(1) << (2 * Y0_F - YSQ_F - 1))) >> (2 * Y0_F - YSQ_F))
    };
  endfunction

  seed_t seed_table[SEEDS];

  for (genvar index = 0; index < SEEDS; index++) begin : g_seed
    assign seed_table[index] = seed_entry(index);
  end

  // VALID AND SIDE PIPELINE
  // The side lines shift every clock, and a stage is read only under its
  // valid.
  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] zero_q;
  logic signed [PFX_W-1:0] exp_q[STAGES];
  logic [PF_M_W-1:0] man_q[STAGES-2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      zero_q[0] <= in_value.man == '0;
      exp_q[0]  <= PFX_W'(1 - 2 * PF_M_W) - in_value.exp;
      man_q[0]  <= in_value.man;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      zero_q[stage] <= zero_q[stage-1];
      exp_q[stage]  <= exp_q[stage-1];
    end
    for (int stage = 1; stage < STAGES - 2; stage++) begin
      man_q[stage] <= man_q[stage-1];
    end
  end

  // STAGE 1: SEED
  logic [Y0_W-1:0] y0_s1_q;
  logic [YSQ_W-1:0] square_s1_q;
  seed_t seed;

  assign seed = seed_table[in_value.man[PF_M_W-2-:IDX_W]];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      {y0_s1_q, square_s1_q} <= seed;
    end
  end

  // STAGE 2: FIRST STEP
  logic [ Y1_W-1:0] y1_s2_q;
  logic [ACC_W-1:0] acc;

  assign acc = (ACC_W'(y0_s1_q) << (F1_W + YSQ_F - Y0_F + 1))
      - ACC_W'(man_q[0][PF_M_W-1-:F1_W]) * ACC_W'(square_s1_q);

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      y1_s2_q <= Y1_W'(acc >> (F1_W + YSQ_F - Y1_F));
    end
  end

  // STAGES 3 AND 4: ERROR OF THE FIRST STEP
  logic [MY_W-SPLIT-1:0] my_high_s3_q;
  logic [PF_M_W+SPLIT-1:0] my_low_s3_q;
  logic [Y1_W-1:0] y1_s3_q;
  logic signed [E_W-1:0] error_s4_q;
  logic [Y1_W-1:0] y1_s4_q;
  logic signed [MY_W:0] error_full;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      my_high_s3_q <= (MY_W - SPLIT)'(man_q[1]) * (MY_W - SPLIT)'(y1_s2_q[Y1_W-1:SPLIT]);
      my_low_s3_q  <= (PF_M_W + SPLIT)'(man_q[1]) * (PF_M_W + SPLIT)'(y1_s2_q[SPLIT-1:0]);
      y1_s3_q      <= y1_s2_q;
    end
  end

  assign error_full = (MY_W + 1)'(longint'(1) << (PF_M_W + Y1_F))
      - (((MY_W + 1)'(my_high_s3_q) << SPLIT) + (MY_W + 1)'(my_low_s3_q));

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      error_s4_q <= E_W'(error_full >>> (PF_M_W + Y1_F - E_F));
      y1_s4_q    <= y1_s3_q;
    end
  end

  // STAGE 5: SECOND STEP
  logic [PF_M_W-1:0] estimate_s5_q;
  logic signed [Y1H_W+E_W:0] step;
  logic signed [SECOND_W-1:0] second;

  assign step   = $signed({1'b0, y1_s4_q[Y1_W-1-:Y1H_W]}) * error_s4_q;
  assign second = $signed(SECOND_W'(y1_s4_q) << (E_F + Y1H_F - Y1_F)) + SECOND_W'(step);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      estimate_s5_q <= PF_M_W'(second >>> (Y1H_F + E_F - (PF_M_W - 1)));
    end
  end

  // STAGES 6 AND 7: REMAINDER TEST
  // The next integer is the answer when (estimate + 1) m still fits in 2^35.
  logic [Q_W-1:0] next_s5;
  logic [Q_W+HALF_M-1:0] check_high_s6_q;
  logic [Q_W+HALF_M-1:0] check_low_s6_q;
  logic [PF_M_W-1:0] estimate_s6_q;
  logic [CHECK_W-1:0] check;
  logic [Q_W-1:0] quotient;

  assign next_s5 = Q_W'(estimate_s5_q) + Q_W'(1);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      check_high_s6_q <= (Q_W + HALF_M)'(next_s5) * (Q_W + HALF_M)'(man_q[4][PF_M_W-1:HALF_M]);
      check_low_s6_q  <= (Q_W + HALF_M)'(next_s5) * (Q_W + HALF_M)'(man_q[4][HALF_M-1:0]);
      estimate_s6_q   <= estimate_s5_q;
    end
  end

  assign check = (CHECK_W'(check_high_s6_q) << HALF_M) + CHECK_W'(check_low_s6_q);
  assign quotient = Q_W'(estimate_s6_q) + Q_W'(check <= (CHECK_W'(1) << (2 * PF_M_W - 1)));

  // OUTPUT
  // Only m = 2^17 gives 2^18, which renormalizes to 2^17 one exponent up.
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      if (zero_q[5]) begin
        out_value <= PF_ZERO;
      end else if (quotient[Q_W-1]) begin
        out_value.man <= PF_M_W'(1) << (PF_M_W - 1);
        out_value.exp <= exp_q[5] + PFX_W'(1);
      end else begin
        out_value.man <= quotient[PF_M_W-1:0];
        out_value.exp <= exp_q[5];
      end
    end
  end

  assign out_valid = valid_q[6];

endmodule
