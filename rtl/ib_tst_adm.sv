// Block exponent and trace table of one chain, with the admission pipeline.
module ib_tst_adm
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CBIN_MAX-1:0] swept,

    input  logic        adm_valid,
    input  ib_adm_req_t adm_req,
    output ib_adm_t     adm_rsp,
    output logic        adm_done,

    input  logic        [ CBIN_W-1:0] tbl_bin,
    output logic signed [  EXP_W-1:0] tbl_exp,
    output logic        [SGR_D_W-1:0] tbl_trace,

    input  logic        [ CBIN_W-1:0] slv_bin,
    output logic signed [  EXP_W-1:0] slv_exp,   // the clock after slv_bin, swept reads as zero
    output logic        [SGR_D_W-1:0] slv_trace
);

  localparam int unsigned TLEN_W = $clog2(SGR_D_W + 1);
  localparam int unsigned ELEN_W = $clog2(NRG_W + 1);
  localparam int unsigned TOP_W = 7;  // bit lengths up to NRG_W - EXP_MIN
  localparam int unsigned GROW_W = 9;  // e + top - SGR_HEAD, signed
  localparam int unsigned SPLIT = SGR_D_W / 2;  // trace half multiplied by lambda
  localparam int unsigned HIGH_W = LAMBDA_W + SGR_D_W - SPLIT;
  localparam int unsigned LOW_W = LAMBDA_W + SPLIT + 1;
  localparam int unsigned SUM_W = SGR_D_W + 2;

  localparam logic signed [GROW_W-1:0] GROW_MAX = GROW_W'(EXP_MAX);
  localparam logic signed [GROW_W-1:0] GROW_MIN = GROW_W'(EXP_MIN);
  localparam logic [LOW_W-1:0] ROUND_HALF = LOW_W'(1) << (LAMBDA_W - 1);
  localparam logic [SGR_D_W:0] ENERGY_CAP = (SGR_D_W + 1)'(1) << SGR_D_W;

  // TABLE
  logic [CBIN_MAX-1:0][  EXP_W-1:0] exp_q;
  logic [CBIN_MAX-1:0][SGR_D_W-1:0] trace_q;

  assign tbl_exp   = exp_q[tbl_bin];
  assign tbl_trace = trace_q[tbl_bin];

  always_ff @(posedge clk) begin
    slv_exp   <= swept[slv_bin] ? '0 : exp_q[slv_bin];
    slv_trace <= swept[slv_bin] ? '0 : trace_q[slv_bin];
  end

  // REQUEST: SWEPT READ AND BIT LENGTHS
  logic                      req_swept;
  logic signed [  EXP_W-1:0] req_exp;
  logic        [SGR_D_W-1:0] req_trace;
  logic        [ TLEN_W-1:0] req_trace_len;
  logic        [ ELEN_W-1:0] req_energy_len;
  logic signed [ GROW_W-1:0] req_energy_top;
  logic        [  TOP_W-1:0] req_energy_bits;

  assign req_swept = swept[adm_req.bin];
  assign req_exp   = req_swept ? '0 : exp_q[adm_req.bin];
  assign req_trace = req_swept ? '0 : trace_q[adm_req.bin];

  ib_tst_lod #(
      .WIDTH(SGR_D_W)
  ) u_trace_lod (
      .value (req_trace),
      .length(req_trace_len)
  );

  ib_tst_lod #(
      .WIDTH(NRG_W)
  ) u_energy_lod (
      .value (adm_req.energy),
      .length(req_energy_len)
  );

  assign req_energy_top = $signed(GROW_W'(req_energy_len)) - GROW_W'(req_exp);
  assign req_energy_bits = (req_energy_len != '0 && req_energy_top > 0) ? TOP_W'(req_energy_top)
      : '0;

  logic                       valid_s1_q;
  logic        [  CBIN_W-1:0] bin_s1_q;
  logic        [LAMBDA_W-1:0] lambda_s1_q;
  logic        [   NRG_W-1:0] energy_s1_q;
  logic        [  ELEN_W-1:0] energy_len_s1_q;
  logic        [   TOP_W-1:0] energy_bits_s1_q;
  logic signed [   EXP_W-1:0] exp_s1_q;
  logic        [ SGR_D_W-1:0] trace_s1_q;
  logic        [  TLEN_W-1:0] trace_len_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= adm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (adm_valid) begin
      bin_s1_q         <= adm_req.bin;
      lambda_s1_q      <= adm_req.lambda;
      energy_s1_q      <= adm_req.energy;
      energy_len_s1_q  <= req_energy_len;
      energy_bits_s1_q <= req_energy_bits;
      exp_s1_q         <= req_exp;
      trace_s1_q       <= req_trace;
      trace_len_s1_q   <= req_trace_len;
    end
  end

  // STAGE 2: SHIFT AND SHIFTED TRACE
  // The new exponent is e + top - SGR_HEAD clamped to the exponent range on
  // the side the shift goes, and the shift is its distance from e.
  logic        [  TOP_W-1:0] top_s1;
  logic signed [ GROW_W-1:0] grow_s1;
  logic                      down_s1;
  logic                      up_s1;
  logic signed [  EXP_W-1:0] exp_next_s1;
  logic signed [SHIFT_W-1:0] shift_s1;
  logic        [SHIFT_W-2:0] up_amount_s1;
  logic        [  SGR_D_W:0] trace_down_s1;
  logic        [SGR_D_W-1:0] trace_up_s1;
  logic                      trace_sat_s1;

  assign top_s1 = (TOP_W'(trace_len_s1_q) > energy_bits_s1_q) ? TOP_W'(trace_len_s1_q)
      : energy_bits_s1_q;
  assign grow_s1 = GROW_W'(exp_s1_q) + $signed(GROW_W'(top_s1)) - GROW_W'(SGR_HEAD);
  assign down_s1 = top_s1 > TOP_W'(SGR_HEAD);
  assign up_s1 = (trace_len_s1_q != '0 || energy_len_s1_q != '0)
      && top_s1 < TOP_W'(SGR_HEAD - SGR_UP_GAP);

  always_comb begin
    exp_next_s1 = exp_s1_q;
    if (down_s1) begin
      exp_next_s1 = (grow_s1 > GROW_MAX) ? EXP_W'(EXP_MAX) : grow_s1[EXP_W-1:0];
    end else if (up_s1) begin
      exp_next_s1 = (grow_s1 < GROW_MIN) ? EXP_W'(EXP_MIN) : grow_s1[EXP_W-1:0];
    end
  end

  assign shift_s1 = SHIFT_W'(exp_next_s1) - SHIFT_W'(exp_s1_q);
  assign up_amount_s1 = (SHIFT_W - 1)'(-shift_s1);
  assign trace_down_s1 = {trace_s1_q, 1'b0} >> shift_s1[SHIFT_W-2:0];
  assign trace_up_s1 = trace_s1_q << up_amount_s1;
  assign trace_sat_s1 = trace_len_s1_q != '0
      && (TOP_W'(trace_len_s1_q) + TOP_W'(up_amount_s1)) > TOP_W'(SGR_D_W);

  logic                       valid_s2_q;
  logic        [  CBIN_W-1:0] bin_s2_q;
  logic        [LAMBDA_W-1:0] lambda_s2_q;
  logic        [   NRG_W-1:0] energy_s2_q;
  logic        [  ELEN_W-1:0] energy_len_s2_q;
  logic signed [ SHIFT_W-1:0] shift_s2_q;
  logic signed [   EXP_W-1:0] exp_s2_q;
  logic        [ SGR_D_W-1:0] trace_scaled_s2_q;  // before the rounding bit
  logic                       trace_round_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      bin_s2_q        <= bin_s1_q;
      lambda_s2_q     <= lambda_s1_q;
      energy_s2_q     <= energy_s1_q;
      energy_len_s2_q <= energy_len_s1_q;
      shift_s2_q      <= shift_s1;
      exp_s2_q        <= exp_next_s1;
      if (shift_s1 > 0) begin
        trace_scaled_s2_q <= trace_down_s1[SGR_D_W:1];
        trace_round_s2_q  <= trace_down_s1[0];
      end else begin
        trace_scaled_s2_q <= trace_sat_s1 ? '1 : trace_up_s1;
        trace_round_s2_q  <= 1'b0;
      end
    end
  end

  // STAGE 3: LAMBDA PRODUCTS AND SCALED ENERGY
  // The rounding bit of the shifted trace and the half LSB of lam() ride the
  // low product as addends, so no carry chain sits in front of the multiply.
  logic [ HIGH_W-1:0] prod_high_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  LOW_W-1:0] prod_low_s2;  // bits below LAMBDA_W only carry upward
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SHIFT_W-2:0] energy_amount_s2;
  logic [    NRG_W:0] energy_down_s2;
  logic [SGR_D_W-1:0] energy_up_s2;
  logic               energy_big_s2;
  logic [SGR_D_W-1:0] energy_part_s2;

  assign prod_high_s2 = HIGH_W'(lambda_s2_q) * HIGH_W'(trace_scaled_s2_q[SGR_D_W-1:SPLIT]);
  assign prod_low_s2 = LOW_W'(lambda_s2_q) * LOW_W'(trace_scaled_s2_q[SPLIT-1:0])
      + (trace_round_s2_q ? LOW_W'(lambda_s2_q) : '0) + ROUND_HALF;

  assign energy_amount_s2 = (SHIFT_W - 1)'(-exp_s2_q);
  assign energy_down_s2 = {energy_s2_q, 1'b0} >> exp_s2_q[EXP_W-2:0];
  assign energy_up_s2 = SGR_D_W'(energy_s2_q << energy_amount_s2);

  always_comb begin
    if (exp_s2_q > 0) begin
      energy_part_s2 = energy_down_s2[SGR_D_W:1];
      energy_big_s2  = energy_down_s2[NRG_W:SGR_D_W+1] != '0;
    end else begin
      energy_part_s2 = energy_up_s2;
      energy_big_s2 = energy_len_s2_q != '0
          && (TOP_W'(energy_len_s2_q) + TOP_W'(energy_amount_s2)) > TOP_W'(SGR_D_W);
    end
  end

  logic                           valid_s3_q;
  logic        [      CBIN_W-1:0] bin_s3_q;
  logic signed [     SHIFT_W-1:0] shift_s3_q;
  logic signed [       EXP_W-1:0] exp_s3_q;
  logic        [      HIGH_W-1:0] prod_high_s3_q;
  logic        [LOW_W-1:LAMBDA_W] prod_low_s3_q;  // lam() needs the bits above the half LSB
  logic        [       SGR_D_W:0] energy_scaled_s3_q;  // capped at 2^SGR_D_W
  logic                           energy_round_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
      shift_s3_q <= '0;
      exp_s3_q   <= '0;
    end else begin
      valid_s3_q <= valid_s2_q;
      if (valid_s2_q) begin
        shift_s3_q <= shift_s2_q;
        exp_s3_q   <= exp_s2_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      bin_s3_q       <= bin_s2_q;
      prod_high_s3_q <= prod_high_s2;
      prod_low_s3_q  <= prod_low_s2[LOW_W-1:LAMBDA_W];
      if (energy_big_s2) begin
        energy_scaled_s3_q <= ENERGY_CAP;
        energy_round_s3_q  <= 1'b0;
      end else begin
        energy_scaled_s3_q <= (SGR_D_W + 1)'(energy_part_s2);
        energy_round_s3_q  <= (exp_s2_q > 0) && energy_down_s2[0];
      end
    end
  end

  assign adm_rsp.shift = shift_s3_q;
  assign adm_rsp.exp   = exp_s3_q;
  assign adm_done      = valid_s3_q;

  // STAGE 4: NEW TRACE AND TABLE WRITE
  logic [  SUM_W-1:0] trace_sum_s3;
  logic [SGR_D_W-1:0] trace_next_s3;

  assign trace_sum_s3 = (SUM_W'(prod_high_s3_q) << (SPLIT - LAMBDA_W))
      + SUM_W'(prod_low_s3_q) + SUM_W'(energy_scaled_s3_q)
      + SUM_W'(energy_round_s3_q);
  assign trace_next_s3 = (trace_sum_s3[SUM_W-1:SGR_D_W] != '0) ? '1 : trace_sum_s3[SGR_D_W-1:0];

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      exp_q[bin_s3_q]   <= exp_s3_q;
      trace_q[bin_s3_q] <= trace_next_s3;
    end
  end

endmodule
