// Complex products and segmented reduction of one 32-product word.
module ib_bwe_sum
  import ib_pkg::*;
  import ib_bwe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                     in_valid,
    input ib_dp_t        [MACS-1:0] in_x,
    input ib_wgt_t       [MACS-1:0] in_weight,
    input logic          [MACS-1:0] in_zero,
    input logic          [MACS-1:0] in_head,
    input ib_bwe_shape_t            in_shape,

    output logic              out_valid,
    output logic   [ZOUT-1:0] out_mask,   // two groups of ZHALF, each filled from its first lane
    output ib_dp_t [ZOUT-1:0] out_data
);

  localparam int unsigned RND_W = ACC_W - BWE_SHIFT;
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;
  localparam int unsigned SCAN = 3;  // stage of the scan input
  localparam int unsigned PICK = SCAN + LEVELS;  // stage of the finished half-word scans
  localparam int unsigned STAGES = PICK + 4;

  if (ELEM_MAX > HALF) begin : g_half_check
    $error("a segment must fit in half a word");
  end

  // STAGE VALIDS
  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // WORD SHAPE ALONG THE PIPE
  ib_bwe_shape_t [PICK:0] shape_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      shape_q[0] <= in_shape;
    end
    for (int s = 1; s <= PICK; s++) begin
      if (valid_q[s-1]) begin
        shape_q[s] <= shape_q[s-1];
      end
    end
  end

  // OPERANDS
  // conj(m) x takes three products: k1 = xr (mr - mi), k2 = mr (xi - xr) and
  // k3 = mi (xr + xi), so that re = k1 + k3 and im = k1 + k2.
  logic signed [MACS-1:0][  WGT_M_W-1:0] wr_q;
  logic signed [MACS-1:0][  WGT_M_W-1:0] wi_q;
  logic signed [MACS-1:0][    WGT_M_W:0] wd_q;
  logic        [MACS-1:0][WGT_EXP_W-1:0] exp_q;
  logic signed [MACS-1:0][     DP_W-1:0] xr_q;
  logic signed [MACS-1:0][       DP_W:0] xs_q;
  logic signed [MACS-1:0][       DP_W:0] xd_q;
  logic        [MACS-1:0]                head_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int j = 0; j < MACS; j++) begin
        ib_wgt_t weight;
        weight = in_zero[j] ? '0 : in_weight[j];
        wr_q[j]  <= weight.re;
        wi_q[j]  <= weight.im;
        wd_q[j]  <= $signed(weight.re) - $signed(weight.im);
        exp_q[j] <= weight.exp;
        xr_q[j]  <= in_x[j].re;
        xs_q[j]  <= $signed(in_x[j].re) + $signed(in_x[j].im);
        xd_q[j]  <= $signed(in_x[j].im) - $signed(in_x[j].re);
      end
      head_q <= in_head;
    end
  end

  // PRODUCTS
  // Every product fits MUL_W bits, the corner mi = -2^13 with xr + xi = -2^20
  // included.
  logic signed [MACS-1:0][    MUL_W-1:0] k1_q;
  logic signed [MACS-1:0][    MUL_W-1:0] k2_q;
  logic signed [MACS-1:0][    MUL_W-1:0] k3_q;
  logic        [MACS-1:0][WGT_EXP_W-1:0] exp_k_q;
  logic        [MACS-1:0]                open_in_q;  // slot is not a segment head

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int j = 0; j < MACS; j++) begin
        k1_q[j] <= $signed(xr_q[j]) * $signed(wd_q[j]);
        k2_q[j] <= $signed(wr_q[j]) * $signed(xd_q[j]);
        k3_q[j] <= $signed(wi_q[j]) * $signed(xs_q[j]);
      end
      exp_k_q   <= exp_q;
      open_in_q <= ~head_q;
    end
  end

  // COMPLEX PRODUCTS
  // The parts are registered before their 2^EXP shift, because the add and
  // the shift together do not fit one clock.
  logic [MACS-1:0][   PROD_W-1:0] part_re_q;
  logic [MACS-1:0][   PROD_W-1:0] part_im_q;
  logic [MACS-1:0][WGT_EXP_W-1:0] exp_part_q;
  logic [MACS-1:0]                open_part_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int j = 0; j < MACS; j++) begin
        part_re_q[j] <= $signed(k1_q[j]) + $signed(k3_q[j]);
        part_im_q[j] <= $signed(k1_q[j]) + $signed(k2_q[j]);
      end
      exp_part_q  <= exp_k_q;
      open_part_q <= open_in_q;
    end
  end

  // SEGMENTED SCAN
  // Sklansky prefix inside each half-word: at level d the upper half of every
  // 2^(d+1) block adds the last sum of the lower half unless a head lies
  // between them. Level 0 scales each complex product by its own 2^EXP, and
  // each level after it widens by one bit.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_scan
    localparam int unsigned W = SCALED_W + level;
    logic [MACS-1:0][W-1:0] re_q;
    logic [MACS-1:0][W-1:0] im_q;

    if (level == 0) begin : g_input
      always_ff @(posedge clk) begin
        if (valid_q[SCAN-1]) begin
          for (int j = 0; j < MACS; j++) begin
            re_q[j] <= W'($signed(part_re_q[j])) << exp_part_q[j];
            im_q[j] <= W'($signed(part_im_q[j])) << exp_part_q[j];
          end
        end
      end
    end else begin : g_add
      always_ff @(posedge clk) begin
        if (valid_q[SCAN+level-1]) begin
          for (int j = 0; j < MACS; j++) begin
            re_q[j] <= W'($signed(g_scan[level-1].re_q[j]));
            im_q[j] <= W'($signed(g_scan[level-1].im_q[j]));
            if (((j >> (level - 1)) & 1) == 1) begin
              logic [SLOT_AW-1:0] k;
              k = SLOT_AW'(((j >> (level - 1)) << (level - 1)) - 1);
              if (g_scan[level-1].g_flags.open_q[j]) begin
                re_q[j] <= $signed(g_scan[level-1].re_q[j]) + $signed(g_scan[level-1].re_q[k]);
                im_q[j] <= $signed(g_scan[level-1].im_q[j]) + $signed(g_scan[level-1].im_q[k]);
              end
            end
          end
        end
      end
    end

    // The last level needs no flags.
    if (level < LEVELS) begin : g_flags
      logic [MACS-1:0] open_q;  // no segment head at or before the slot in its block

      if (level == 0) begin : g_first
        always_ff @(posedge clk) begin
          if (valid_q[SCAN-1]) begin
            open_q <= open_part_q;
          end
        end
      end else begin : g_next
        always_ff @(posedge clk) begin
          if (valid_q[SCAN+level-1]) begin
            for (int j = 0; j < MACS; j++) begin
              logic [SLOT_AW-1:0] k;
              k = SLOT_AW'(((j >> (level - 1)) << (level - 1)) - 1);
              open_q[j] <= g_scan[level-1].g_flags.open_q[j];
              if (((j >> (level - 1)) & 1) == 1) begin
                open_q[j] <= g_scan[level-1].g_flags.open_q[j] && g_scan[level-1].g_flags.open_q[k];
              end
            end
          end
        end
      end
    end
  end

  // COMPACTION
  // Segment ends sit every N slots from the first end of each half, so a
  // shift and a stride pick them. A half always holds a head and an end, so
  // only the first output of a half can continue a segment from before it,
  // from the word before or from the lower half. That add is split into two
  // halves over this stage and the next to keep the carry chain short.
  logic [MACS-1:0][ACC_W-1:0] top_re;
  logic [MACS-1:0][ACC_W-1:0] top_im;
  logic [1:0][HALF-1:0][ACC_W-1:0] shifted_re;
  logic [1:0][HALF-1:0][ACC_W-1:0] shifted_im;
  logic [1:0][ACC_W-1:0] addend_re;  // open tail that the first output of a half continues
  logic [1:0][ACC_W-1:0] addend_im;
  ib_bwe_shape_t pick_shape;
  logic [ZOUT-1:0][ACC_W-1:0] pick_re_q;
  logic [ZOUT-1:0][ACC_W-1:0] pick_im_q;
  logic [ZOUT-1:0] pick_mask_q;
  logic [1:0][LOW_W-1:0] low_re_q;  // low part of the first output of a half
  logic [1:0][LOW_W-1:0] low_im_q;
  logic [1:0] low_re_carry_q;
  logic [1:0] low_im_carry_q;
  logic [1:0][HIGH_W-1:0] addend_re_q;  // high part of the addend
  logic [1:0][HIGH_W-1:0] addend_im_q;
  logic [ACC_W-1:0] tail_re_q;  // open tail of the word
  logic [ACC_W-1:0] tail_im_q;

  always_comb begin
    for (int j = 0; j < MACS; j++) begin
      top_re[j] = ACC_W'($signed(g_scan[LEVELS].re_q[j]));
      top_im[j] = ACC_W'($signed(g_scan[LEVELS].im_q[j]));
    end
  end
  assign pick_shape   = shape_q[PICK];
  assign addend_re[0] = pick_shape.open[0] ? tail_re_q : '0;
  assign addend_im[0] = pick_shape.open[0] ? tail_im_q : '0;
  assign addend_re[1] = pick_shape.open[1] ? top_re[HALF-1] : '0;
  assign addend_im[1] = pick_shape.open[1] ? top_im[HALF-1] : '0;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int i = 0; i < HALF; i++) begin
        logic [HALF_AW:0] src;
        src = (HALF_AW + 1)'(i) + (HALF_AW + 1)'(pick_shape.first_end[half]);
        shifted_re[half][i] = '0;
        shifted_im[half][i] = '0;
        if (src < (HALF_AW + 1)'(HALF)) begin
          shifted_re[half][i] = top_re[half*HALF+int'(src)];
          shifted_im[half][i] = top_im[half*HALF+int'(src)];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[PICK]) begin
      for (int half = 0; half < 2; half++) begin
        for (int k = 0; k < ZHALF; k++) begin
          pick_re_q[half*ZHALF+k]   <= '0;
          pick_im_q[half*ZHALF+k]   <= '0;
          pick_mask_q[half*ZHALF+k] <= 1'b0;
          for (int stride = 2; stride <= ELEM_MAX; stride++) begin
            if (pick_shape.n_elem == NCNT_W'(stride) && k * stride < HALF) begin
              pick_re_q[half*ZHALF+k] <= shifted_re[half][k*stride];
              pick_im_q[half*ZHALF+k] <= shifted_im[half][k*stride];
              pick_mask_q[half*ZHALF+k] <= int'(pick_shape.first_end[half]) + k * stride < HALF
                  && half * HALF + k * stride + int'(pick_shape.first_end[half])
                  < int'(pick_shape.count);
            end
          end
        end
        {low_re_carry_q[half], low_re_q[half]} <= (LOW_W + 1)'(shifted_re[half][0][LOW_W-1:0])
            + (LOW_W + 1)'(addend_re[half][LOW_W-1:0]);
        {low_im_carry_q[half], low_im_q[half]} <= (LOW_W + 1)'(shifted_im[half][0][LOW_W-1:0])
            + (LOW_W + 1)'(addend_im[half][LOW_W-1:0]);
        addend_re_q[half] <= addend_re[half][ACC_W-1:LOW_W];
        addend_im_q[half] <= addend_im[half][ACC_W-1:LOW_W];
      end
      tail_re_q <= top_re[MACS-1];
      tail_im_q <= top_im[MACS-1];
    end
  end

  // CARRIED SUMS
  logic [ZOUT-1:0][ACC_W-1:0] sum_re_q;
  logic [ZOUT-1:0][ACC_W-1:0] sum_im_q;
  logic [ZOUT-1:0] sum_mask_q;

  always_ff @(posedge clk) begin
    if (valid_q[PICK+1]) begin
      sum_re_q <= pick_re_q;
      sum_im_q <= pick_im_q;
      for (int half = 0; half < 2; half++) begin
        sum_re_q[half*ZHALF] <= {
          pick_re_q[half*ZHALF][ACC_W-1:LOW_W] + addend_re_q[half] + HIGH_W'(low_re_carry_q[half]),
          low_re_q[half]
        };
        sum_im_q[half*ZHALF] <= {
          pick_im_q[half*ZHALF][ACC_W-1:LOW_W] + addend_im_q[half] + HIGH_W'(low_im_carry_q[half]),
          low_im_q[half]
        };
      end
      sum_mask_q <= pick_mask_q;
    end
  end

  // ROUND AND SATURATE
  function automatic logic [DP_W-1:0] round_sat(input logic [ACC_W-1:0] value);
    logic [RND_W-1:0] scaled;
    scaled = RND_W'((value + ACC_W'(1 << (BWE_SHIFT - 1))) >> BWE_SHIFT);
    if (scaled[RND_W-1:DP_W-1] == '0 || scaled[RND_W-1:DP_W-1] == '1) begin
      return scaled[DP_W-1:0];
    end
    return {scaled[RND_W-1], {(DP_W - 1) {!scaled[RND_W-1]}}};
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[PICK+2]) begin
      for (int k = 0; k < ZOUT; k++) begin
        out_data[k].re <= round_sat(sum_re_q[k]);
        out_data[k].im <= round_sat(sum_im_q[k]);
      end
      out_mask <= sum_mask_q;
    end
  end

  assign out_valid = valid_q[PICK+3];

endmodule
