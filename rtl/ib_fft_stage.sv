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
    input  logic                  in_first,
    input  logic     [KLOG_W-1:0] in_k_log2,   // read with in_first
    input  ib_pair_t              in_data,
    output logic                  out_valid,
    output logic                  out_first,
    output logic     [KLOG_W-1:0] out_k_log2,  // valid with out_first
    output ib_pair_t              out_data
);

  localparam int unsigned SPAN = HALF_MAX >> STAGE;  // butterfly span
  localparam int unsigned SPAN_BIT = $clog2(SPAN);
  localparam int unsigned FIRST_K_LOG2 = KLOG_MAX - STAGE;  // blocks of this size start here
  localparam int unsigned DELAY = (STAGE == 0) ? 0 : SPAN;  // commutator delay
  localparam int unsigned PIPE = 5;  // commutator output to stage output
  localparam int unsigned HALF_MIN = HALF_MAX >> (KLOG_MAX - KLOG_MIN);  // beats of the smallest block
  localparam int unsigned BEAT_W = (SPAN_BIT > 0) ? SPAN_BIT : 1;
  // Blocks are at least HALF_MIN beats long, so a push finds at most
  // (DELAY + PIPE) / HALF_MIN older blocks in the size queue.
  localparam int unsigned SIZE_DEPTH = (DELAY + PIPE) / HALF_MIN + 1;
  localparam int unsigned SIZE_CW = $clog2(SIZE_DEPTH + 1);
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
  logic                com_first;
  logic   [KLOG_W-1:0] com_k_log2;
  ib_dp_t              com_upper;
  ib_dp_t              com_lower;
  logic   [KLOG_W-1:0] size_head;

  if (STAGE == 0) begin : g_direct
    assign com_valid  = in_valid;
    assign com_first  = in_first;
    assign com_k_log2 = in_k_log2;
    assign com_upper  = in_data[0];
    assign com_lower  = in_data[1];
  end else begin : g_commutator
    logic   [SPAN_BIT:0] in_beat_q;
    logic                in_reorder_q;
    logic   [SPAN_BIT:0] in_beat;
    logic                in_reorder;
    logic                swap;

    logic   [ DELAY-1:0] valid_delay_q;
    logic   [ DELAY-1:0] first_delay_q;
    ib_dp_t              upper_delay_q [DELAY];
    ib_dp_t              lower_delay_q [DELAY];
    ib_dp_t              upper_mid;

    // The swap follows the beat entering the upper delay. Blocks that start at
    // this stage or a later one pass with no swap, which makes the commutator a
    // plain delay.
    assign in_beat    = in_first ? '0 : in_beat_q;
    assign in_reorder = in_first ? in_k_log2 > KLOG_W'(FIRST_K_LOG2) : in_reorder_q;
    assign swap       = in_valid && in_reorder && in_beat[SPAN_BIT];
    assign upper_mid  = swap ? lower_delay_q[DELAY-1] : in_data[0];

    always_ff @(posedge clk) begin
      if (in_valid) begin
        in_beat_q    <= in_beat + 1'b1;
        in_reorder_q <= in_reorder;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_delay_q <= '0;
      end else if (clear) begin
        valid_delay_q <= '0;
      end else begin
        valid_delay_q <= DELAY'({valid_delay_q, in_valid});
      end
    end

    // The first flags are not reset because com_first is gated by the valid
    // delay, which is.
    always_ff @(posedge clk) begin
      first_delay_q    <= DELAY'({first_delay_q, in_first});
      upper_delay_q[0] <= upper_mid;
      lower_delay_q[0] <= in_data[1];
      for (int tap = 1; tap < DELAY; tap++) begin
        upper_delay_q[tap] <= upper_delay_q[tap-1];
        lower_delay_q[tap] <= lower_delay_q[tap-1];
      end
    end

    assign com_valid  = valid_delay_q[DELAY-1];
    assign com_first  = com_valid && first_delay_q[DELAY-1];
    assign com_k_log2 = size_head;
    assign com_upper  = upper_delay_q[DELAY-1];
    assign com_lower  = swap ? in_data[0] : lower_delay_q[DELAY-1];
  end

  // BLOCK SIZES
  // The size of every block between the input and the output is queued once.
  // A block leaves the stage at least HALF_MIN clocks before the next one reaches
  // the commutator output, so the head there is always the current block.
  logic               size_push;
  logic               size_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic               size_ready;
  logic               size_valid;
  logic [SIZE_CW-1:0] size_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign size_push = in_valid && in_first;
  assign size_pop  = out_valid && out_first;

  ib_fifo #(
      .WIDTH(KLOG_W),
      .DEPTH(SIZE_DEPTH)
  ) u_size_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(size_push),
      .in_ready(size_ready),
      .in_data(in_k_log2),
      .out_valid(size_valid),
      .out_ready(size_pop),
      .out_data(size_head),
      .count(size_count)
  );

  // BEAT COUNT
  logic [BEAT_W-1:0] com_beat_q;
  logic              com_active_q;
  logic [BEAT_W-1:0] com_beat;
  logic              active;

  assign com_beat = com_first ? '0 : com_beat_q;
  assign active   = com_first ? com_k_log2 >= KLOG_W'(FIRST_K_LOG2) : com_active_q;

  always_ff @(posedge clk) begin
    if (com_valid) begin
      com_beat_q   <= com_beat + 1'b1;
      com_active_q <= active;
    end
  end

  // TWIDDLE LOOKUP
  logic        [PAIR_W-1:0] tw_index;
  logic signed [  TW_W-1:0] tw_re;
  logic signed [  TW_W-1:0] tw_im;

  // The cut to PAIR_W bits keeps the beat modulo the span before the shift.
  assign tw_index = active ? PAIR_W'(32'(com_beat) << STAGE) : '0;

  ib_fft_twiddle u_twiddle (
      .index((TW_LOG2 - 1)'(tw_index) << (TW_LOG2 - KLOG_MAX)),
      .tw_re(tw_re),
      .tw_im(tw_im)
  );

  // S1 SUM AND DIFFERENCE
  // A block that starts at a later stage passes through the butterfly with unit
  // twiddle. Its inputs are doubled in the forward direction to cancel the halving.
  logic                    valid_s1;
  logic                    first_s1;
  logic signed [SUM_W-1:0] sum_re_s1;
  logic signed [SUM_W-1:0] sum_im_s1;
  logic signed [SUM_W-1:0] diff_re_s1;
  logic signed [SUM_W-1:0] diff_im_s1;
  logic signed [ TW_W-1:0] tw_re_s1;
  logic signed [ TW_W-1:0] tw_im_s1;

  always_ff @(posedge clk) begin
    if (com_valid) begin
      first_s1 <= com_first;
      tw_re_s1 <= tw_re;
      tw_im_s1 <= tw_im;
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
  logic                     first_s2;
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
      first_s2   <= first_s1;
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
  logic                     first_s3;
  ib_dp_t                   upper_s3;
  logic signed [HIGH_W-1:0] re_high_s3;
  logic signed [ LOW_W-1:0] re_low_s3;
  logic signed [HIGH_W-1:0] im_high_s3;
  logic signed [ LOW_W-1:0] im_low_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      first_s3 <= first_s2;
      upper_s3 <= upper_s2;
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
  logic                     first_s4;
  ib_dp_t                   upper_s4;
  logic signed [FULL_W-1:0] re_s4;
  logic signed [FULL_W-1:0] im_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      first_s4 <= first_s3;
      upper_s4 <= upper_s3;
      re_s4    <= (FULL_W'(re_high_s3) <<< BYTE_W) + FULL_W'(re_low_s3);
      im_s4    <= (FULL_W'(im_high_s3) <<< BYTE_W) + FULL_W'(im_low_s3);
    end
  end

  // S5 ROUND AND SATURATE
  logic     valid_s5;
  logic     first_s5;
  ib_pair_t data_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      first_s5      <= first_s4;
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
  assign out_first  = valid_s5 && first_s5;
  assign out_k_log2 = size_head;
  assign out_data   = data_s5;

endmodule
