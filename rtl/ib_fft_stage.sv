// One radix-2 stage of the two-path delay commutator FFT.
module ib_fft_stage
  import ib_pkg::*;
#(
    parameter int unsigned STAGE   = 0,
    parameter bit          INVERSE = 1'b0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  in_valid,
    input  logic     [PAIR_W-1:0] in_beat,
    input  logic     [KLOG_W-1:0] in_k_log2,
    input  ib_pair_t              in_data,
    output logic                  out_valid,
    output logic     [PAIR_W-1:0] out_beat,
    output logic     [KLOG_W-1:0] out_k_log2,
    output ib_pair_t              out_data
);

  localparam int unsigned SPAN = HALF_MAX >> STAGE;  // butterfly span and commutator delay
  localparam int unsigned SPAN_BIT = $clog2(SPAN);
  localparam int unsigned FIRST_K_LOG2 = KLOG_MAX - STAGE;  // blocks of this size start here
  localparam int unsigned SUM_W = DP_W + 1;
  localparam int unsigned BYTE_W = TW_W / 2;
  localparam int unsigned PART_W = SUM_W + BYTE_W + 1;
  localparam int unsigned HIGH_W = PART_W + 1;
  localparam int unsigned LOW_W = PART_W + 2;
  localparam int unsigned FULL_W = SUM_W + TW_W + 1;
  localparam int unsigned SHIFT = INVERSE ? FFT_INV_SHIFT : FFT_FWD_SHIFT;
  localparam logic signed [LOW_W-1:0] ROUND = LOW_W'(1) <<< (SHIFT - 1);

  function automatic logic signed [DP_W-1:0] saturate(input logic signed [FULL_W-1:0] value);
    logic [FULL_W-DP_W:0] head;
    head = value[FULL_W-1:DP_W-1];
    if (head == '0 || head == '1) begin
      saturate = value[DP_W-1:0];
    end else begin
      saturate = value[FULL_W-1] ? {1'b1, {(DP_W - 1) {1'b0}}} : {1'b0, {(DP_W - 1) {1'b1}}};
    end
  endfunction

  // COMMUTATOR
  logic                com_valid;
  logic   [PAIR_W-1:0] com_beat;
  logic   [KLOG_W-1:0] com_k_log2;
  ib_dp_t              com_upper;
  ib_dp_t              com_lower;

  if (STAGE == 0) begin : g_direct
    assign com_valid  = in_valid;
    assign com_beat   = in_beat;
    assign com_k_log2 = in_k_log2;
    assign com_upper  = in_data[0];
    assign com_lower  = in_data[1];
  end else begin : g_commutator
    logic   [  SPAN-1:0] valid_delay_q;
    logic   [PAIR_W-1:0] beat_delay_q  [SPAN];
    logic   [KLOG_W-1:0] k_log2_delay_q[SPAN];
    ib_dp_t              upper_delay_q [SPAN];
    ib_dp_t              lower_delay_q [SPAN];
    logic                swap;
    ib_dp_t              upper_mid;

    // The swap follows the beat entering the upper delay. Blocks that start at or
    // before this stage pass with no swap, which makes the commutator a plain delay.
    assign swap = in_valid && in_k_log2 > KLOG_W'(FIRST_K_LOG2) && in_beat[SPAN_BIT];
    assign upper_mid = swap ? lower_delay_q[SPAN-1] : in_data[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_delay_q <= '0;
      end else if (clear) begin
        valid_delay_q <= '0;
      end else begin
        valid_delay_q <= SPAN'({valid_delay_q, in_valid});
      end
    end

    always_ff @(posedge clk) begin
      beat_delay_q[0]   <= in_beat;
      k_log2_delay_q[0] <= in_k_log2;
      upper_delay_q[0]  <= upper_mid;
      lower_delay_q[0]  <= in_data[1];
      for (int tap = 1; tap < SPAN; tap++) begin
        beat_delay_q[tap]   <= beat_delay_q[tap-1];
        k_log2_delay_q[tap] <= k_log2_delay_q[tap-1];
        upper_delay_q[tap]  <= upper_delay_q[tap-1];
        lower_delay_q[tap]  <= lower_delay_q[tap-1];
      end
    end

    assign com_valid  = valid_delay_q[SPAN-1];
    assign com_beat   = beat_delay_q[SPAN-1];
    assign com_k_log2 = k_log2_delay_q[SPAN-1];
    assign com_upper  = upper_delay_q[SPAN-1];
    assign com_lower  = swap ? in_data[0] : lower_delay_q[SPAN-1];
  end

  // TWIDDLE LOOKUP
  logic                   active;
  logic        [     5:0] tw_index;
  logic signed [TW_W-1:0] tw_re;
  logic signed [TW_W-1:0] tw_im;

  // The cut to six bits keeps the beat modulo the span before the shift.
  assign active   = com_k_log2 >= KLOG_W'(FIRST_K_LOG2);
  assign tw_index = active ? 6'(32'(com_beat) << STAGE) : '0;

  ib_fft_twiddle u_twiddle (
      .index(tw_index),
      .tw_re(tw_re),
      .tw_im(tw_im)
  );

  // S1 SUM AND DIFFERENCE
  // A block that starts at a later stage passes through the butterfly with unit
  // twiddle. Its inputs are doubled in the forward direction to cancel the halving.
  logic                     valid_s1;
  logic        [PAIR_W-1:0] beat_s1;
  logic        [KLOG_W-1:0] k_log2_s1;
  logic signed [ SUM_W-1:0] sum_re_s1;
  logic signed [ SUM_W-1:0] sum_im_s1;
  logic signed [ SUM_W-1:0] diff_re_s1;
  logic signed [ SUM_W-1:0] diff_im_s1;
  logic signed [  TW_W-1:0] tw_re_s1;
  logic signed [  TW_W-1:0] tw_im_s1;

  always_ff @(posedge clk) begin
    if (com_valid) begin
      beat_s1   <= com_beat;
      k_log2_s1 <= com_k_log2;
      tw_re_s1  <= tw_re;
      tw_im_s1  <= tw_im;
      if (active) begin
        sum_re_s1  <= SUM_W'(com_upper.re) + SUM_W'(com_lower.re);
        sum_im_s1  <= SUM_W'(com_upper.im) + SUM_W'(com_lower.im);
        diff_re_s1 <= SUM_W'(com_upper.re) - SUM_W'(com_lower.re);
        diff_im_s1 <= SUM_W'(com_upper.im) - SUM_W'(com_lower.im);
      end else if (INVERSE) begin
        sum_re_s1  <= SUM_W'(com_upper.re);
        sum_im_s1  <= SUM_W'(com_upper.im);
        diff_re_s1 <= SUM_W'(com_lower.re);
        diff_im_s1 <= SUM_W'(com_lower.im);
      end else begin
        sum_re_s1  <= {com_upper.re, 1'b0};
        sum_im_s1  <= {com_upper.im, 1'b0};
        diff_re_s1 <= {com_lower.re, 1'b0};
        diff_im_s1 <= {com_lower.im, 1'b0};
      end
    end
  end

  // S2 PARTIAL PRODUCTS
  // The twiddle is split into a signed high byte and an unsigned low byte so that
  // the 21x16 product takes two clocks.
  logic signed [BYTE_W-1:0] tw_re_high;
  logic signed [BYTE_W-1:0] tw_im_high;
  logic signed [  BYTE_W:0] tw_re_low;
  logic signed [  BYTE_W:0] tw_im_low;
  logic                     valid_s2;
  logic        [PAIR_W-1:0] beat_s2;
  logic        [KLOG_W-1:0] k_log2_s2;
  ib_dp_t                   upper_s2;
  logic signed [PART_W-1:0] rr_high_s2;
  logic signed [PART_W-1:0] rr_low_s2;
  logic signed [PART_W-1:0] ii_high_s2;
  logic signed [PART_W-1:0] ii_low_s2;
  logic signed [PART_W-1:0] ri_high_s2;
  logic signed [PART_W-1:0] ri_low_s2;
  logic signed [PART_W-1:0] ir_high_s2;
  logic signed [PART_W-1:0] ir_low_s2;

  assign tw_re_high = tw_re_s1[TW_W-1:BYTE_W];
  assign tw_im_high = tw_im_s1[TW_W-1:BYTE_W];
  assign tw_re_low  = {1'b0, tw_re_s1[BYTE_W-1:0]};
  assign tw_im_low  = {1'b0, tw_im_s1[BYTE_W-1:0]};

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      beat_s2    <= beat_s1;
      k_log2_s2  <= k_log2_s1;
      rr_high_s2 <= PART_W'(diff_re_s1) * PART_W'(tw_re_high);
      rr_low_s2  <= PART_W'(diff_re_s1) * PART_W'(tw_re_low);
      ii_high_s2 <= PART_W'(diff_im_s1) * PART_W'(tw_im_high);
      ii_low_s2  <= PART_W'(diff_im_s1) * PART_W'(tw_im_low);
      ri_high_s2 <= PART_W'(diff_re_s1) * PART_W'(tw_im_high);
      ri_low_s2  <= PART_W'(diff_re_s1) * PART_W'(tw_im_low);
      ir_high_s2 <= PART_W'(diff_im_s1) * PART_W'(tw_re_high);
      ir_low_s2  <= PART_W'(diff_im_s1) * PART_W'(tw_re_low);
      if (INVERSE) begin
        upper_s2.re <= saturate(FULL_W'(sum_re_s1));
        upper_s2.im <= saturate(FULL_W'(sum_im_s1));
      end else begin
        upper_s2.re <= saturate((FULL_W'(sum_re_s1) + FULL_W'(1)) >>> 1);
        upper_s2.im <= saturate((FULL_W'(sum_im_s1) + FULL_W'(1)) >>> 1);
      end
    end
  end

  // S3 CROSS TERMS
  logic                     valid_s3;
  logic        [PAIR_W-1:0] beat_s3;
  logic        [KLOG_W-1:0] k_log2_s3;
  ib_dp_t                   upper_s3;
  logic signed [HIGH_W-1:0] re_high_s3;
  logic signed [ LOW_W-1:0] re_low_s3;
  logic signed [HIGH_W-1:0] im_high_s3;
  logic signed [ LOW_W-1:0] im_low_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      beat_s3   <= beat_s2;
      k_log2_s3 <= k_log2_s2;
      upper_s3  <= upper_s2;
      if (INVERSE) begin
        re_high_s3 <= HIGH_W'(rr_high_s2) + HIGH_W'(ii_high_s2);
        re_low_s3  <= LOW_W'(rr_low_s2) + LOW_W'(ii_low_s2) + ROUND;
        im_high_s3 <= HIGH_W'(ir_high_s2) - HIGH_W'(ri_high_s2);
        im_low_s3  <= LOW_W'(ir_low_s2) - LOW_W'(ri_low_s2) + ROUND;
      end else begin
        re_high_s3 <= HIGH_W'(rr_high_s2) - HIGH_W'(ii_high_s2);
        re_low_s3  <= LOW_W'(rr_low_s2) - LOW_W'(ii_low_s2) + ROUND;
        im_high_s3 <= HIGH_W'(ri_high_s2) + HIGH_W'(ir_high_s2);
        im_low_s3  <= LOW_W'(ri_low_s2) + LOW_W'(ir_low_s2) + ROUND;
      end
    end
  end

  // S4 PRODUCT
  logic                     valid_s4;
  logic        [PAIR_W-1:0] beat_s4;
  logic        [KLOG_W-1:0] k_log2_s4;
  ib_dp_t                   upper_s4;
  logic signed [FULL_W-1:0] re_s4;
  logic signed [FULL_W-1:0] im_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      beat_s4   <= beat_s3;
      k_log2_s4 <= k_log2_s3;
      upper_s4  <= upper_s3;
      re_s4     <= (FULL_W'(re_high_s3) <<< BYTE_W) + FULL_W'(re_low_s3);
      im_s4     <= (FULL_W'(im_high_s3) <<< BYTE_W) + FULL_W'(im_low_s3);
    end
  end

  // S5 ROUND AND SATURATE
  logic                  valid_s5;
  logic     [PAIR_W-1:0] beat_s5;
  logic     [KLOG_W-1:0] k_log2_s5;
  ib_pair_t              data_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      beat_s5       <= beat_s4;
      k_log2_s5     <= k_log2_s4;
      data_s5[0]    <= upper_s4;
      data_s5[1].re <= saturate(re_s4 >>> SHIFT);
      data_s5[1].im <= saturate(im_s4 >>> SHIFT);
    end
  end

  // VALID PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= com_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  assign out_valid  = valid_s5;
  assign out_beat   = beat_s5;
  assign out_k_log2 = k_log2_s5;
  assign out_data   = data_s5;

endmodule
