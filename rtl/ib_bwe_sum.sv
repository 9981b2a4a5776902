// Complex products and segmented reduction of one 32-product word.
module ib_bwe_sum
  import ib_pkg::*;
  import ib_bwe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                 in_valid,
    input ib_dp_t               in_x        [MACS],
    input ib_wgt_t [  MACS-1:0] in_weight,
    input logic    [  MACS-1:0] in_zero,
    input logic    [  MACS-1:0] in_head,
    input logic    [  MACS-1:0] in_end,
    input logic    [NCNT_W-1:0] in_n_elem,
    input logic    [ELEM_W-1:0] in_first_end,

    output logic              out_valid,
    output logic   [ZOUT-1:0] out_mask,
    output ib_dp_t [ZOUT-1:0] out_data
);

  localparam int unsigned LEVELS = SLOT_AW;
  localparam int unsigned RND_W = ACC_W - BWE_SHIFT;

  // STAGE VALIDS
  // Operands, products, word sums, five scan levels, compacted outputs,
  // carried sum and the rounded output.
  localparam int unsigned TOP = 2 + LEVELS;  // stage of the finished scan
  localparam int unsigned STAGES = TOP + 4;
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

  // OPERANDS
  ib_wgt_t weight_s4_q[MACS];
  ib_dp_t x_s4_q[MACS];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int j = 0; j < MACS; j++) begin
        weight_s4_q[j] <= in_zero[j] ? '0 : in_weight[j];
        x_s4_q[j] <= in_x[j];
      end
    end
  end

  // SEGMENT FLAGS ALONG THE PIPE
  logic [MACS-1:0] head_q[2];
  logic [MACS-1:0] end_q[TOP + 1];
  logic [NCNT_W-1:0] n_elem_q[TOP + 1];
  logic [ELEM_W-1:0] first_end_q[TOP + 1];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      head_q[0] <= in_head;
      end_q[0] <= in_end;
      n_elem_q[0] <= in_n_elem;
      first_end_q[0] <= in_first_end;
    end
    for (int s = 1; s <= TOP; s++) begin
      if (valid_q[s-1]) begin
        end_q[s] <= end_q[s-1];
        n_elem_q[s] <= n_elem_q[s-1];
        first_end_q[s] <= first_end_q[s-1];
      end
    end
    if (valid_q[0]) begin
      head_q[1] <= head_q[0];
    end
  end

  // PRODUCTS
  // conj(w) x = (wr xr + wi xi) + j (wr xi - wi xr)
  logic signed [WGT_W+DP_W-1:0] rr_s5_q[MACS];
  logic signed [WGT_W+DP_W-1:0] ii_s5_q[MACS];
  logic signed [WGT_W+DP_W-1:0] ri_s5_q[MACS];
  logic signed [WGT_W+DP_W-1:0] ir_s5_q[MACS];

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int j = 0; j < MACS; j++) begin
        rr_s5_q[j] <= weight_s4_q[j].re * x_s4_q[j].re;
        ii_s5_q[j] <= weight_s4_q[j].im * x_s4_q[j].im;
        ri_s5_q[j] <= weight_s4_q[j].re * x_s4_q[j].im;
        ir_s5_q[j] <= weight_s4_q[j].im * x_s4_q[j].re;
      end
    end
  end

  // SCAN INPUT
  function automatic logic signed [ACC_W-1:0] widen(input logic signed [WGT_W+DP_W-1:0] value);
    return {{(ACC_W - WGT_W - DP_W) {value[WGT_W+DP_W-1]}}, value};
  endfunction

  // Real and imaginary parts are kept in separate arrays from here on.
  logic signed [ACC_W-1:0] scan_re_q[LEVELS + 1][MACS];
  logic signed [ACC_W-1:0] scan_im_q[LEVELS + 1][MACS];
  logic [MACS-1:0] open_q[LEVELS + 1];  // no segment head at or before the slot

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int j = 0; j < MACS; j++) begin
        scan_re_q[0][j] <= widen(rr_s5_q[j]) + widen(ii_s5_q[j]);
        scan_im_q[0][j] <= widen(ri_s5_q[j]) - widen(ir_s5_q[j]);
      end
      open_q[0] <= ~head_q[1];
    end
  end

  // SEGMENTED SCAN
  // Sklansky prefix: at level d the upper half of every 2^(d+1) block adds
  // the last sum of the lower half unless a head lies between them.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    always_ff @(posedge clk) begin
      if (valid_q[2+level]) begin
        for (int j = 0; j < MACS; j++) begin
          if (((j >> level) & 1) == 1) begin
            logic [SLOT_AW-1:0] k;
            k = SLOT_AW'(((j >> level) << level) - 1);
            if (open_q[level][j]) begin
              scan_re_q[level+1][j] <= scan_re_q[level][j] + scan_re_q[level][k];
              scan_im_q[level+1][j] <= scan_im_q[level][j] + scan_im_q[level][k];
            end else begin
              scan_re_q[level+1][j] <= scan_re_q[level][j];
              scan_im_q[level+1][j] <= scan_im_q[level][j];
            end
            open_q[level+1][j] <= open_q[level][j] && open_q[level][k];
          end else begin
            scan_re_q[level+1][j] <= scan_re_q[level][j];
            scan_im_q[level+1][j] <= scan_im_q[level][j];
            open_q[level+1][j] <= open_q[level][j];
          end
        end
      end
    end
  end

  // COMPACTION AND CARRY
  // Segment ends sit every N slots from the first one, so a shift and a
  // stride pick them. Only the first output can continue a segment from
  // the word before.
  logic signed [ACC_W-1:0] carry_re_q;
  logic signed [ACC_W-1:0] carry_im_q;
  logic signed [ACC_W-1:0] carry_in_re_q;
  logic signed [ACC_W-1:0] carry_in_im_q;
  logic signed [ACC_W-1:0] pick_re_q[ZOUT];
  logic signed [ACC_W-1:0] pick_im_q[ZOUT];
  logic [ZOUT-1:0] pick_mask_q;
  logic pick_open_q;
  logic signed [ACC_W-1:0] shifted_re[MACS];
  logic signed [ACC_W-1:0] shifted_im[MACS];
  logic [MACS-1:0] shifted_end;
  logic shifted_open;

  always_comb begin
    for (int i = 0; i < MACS; i++) begin
      logic [SLOT_AW:0] src;
      src = (SLOT_AW + 1)'(i) + (SLOT_AW + 1)'(first_end_q[TOP]);
      if (src < (SLOT_AW + 1)'(MACS)) begin
        shifted_re[i]  = scan_re_q[LEVELS][src[SLOT_AW-1:0]];
        shifted_im[i]  = scan_im_q[LEVELS][src[SLOT_AW-1:0]];
        shifted_end[i] = end_q[TOP][src[SLOT_AW-1:0]];
      end else begin
        shifted_re[i]  = '0;
        shifted_im[i]  = '0;
        shifted_end[i] = 1'b0;
      end
    end
    shifted_open = open_q[LEVELS][SLOT_AW'(first_end_q[TOP])];
  end

  always_ff @(posedge clk) begin
    if (valid_q[TOP]) begin
      if (open_q[LEVELS][MACS-1]) begin
        carry_re_q <= scan_re_q[LEVELS][MACS-1] + carry_re_q;
        carry_im_q <= scan_im_q[LEVELS][MACS-1] + carry_im_q;
      end else begin
        carry_re_q <= scan_re_q[LEVELS][MACS-1];
        carry_im_q <= scan_im_q[LEVELS][MACS-1];
      end
      carry_in_re_q <= carry_re_q;
      carry_in_im_q <= carry_im_q;
      pick_open_q   <= shifted_open;
      for (int k = 0; k < ZOUT; k++) begin
        pick_re_q[k]   <= '0;
        pick_im_q[k]   <= '0;
        pick_mask_q[k] <= 1'b0;
        for (int stride = 2; stride <= ELEM_MAX; stride++) begin
          if (n_elem_q[TOP] == NCNT_W'(stride) && k * stride < MACS) begin
            pick_re_q[k]   <= shifted_re[k*stride];
            pick_im_q[k]   <= shifted_im[k*stride];
            pick_mask_q[k] <= shifted_end[k*stride];
          end
        end
      end
    end
  end

  // CARRIED SUM
  logic signed [ACC_W-1:0] sum_re_q[ZOUT];
  logic signed [ACC_W-1:0] sum_im_q[ZOUT];
  logic [ZOUT-1:0] sum_mask_q;

  always_ff @(posedge clk) begin
    if (valid_q[TOP+1]) begin
      sum_re_q <= pick_re_q;
      sum_im_q <= pick_im_q;
      if (pick_open_q) begin
        sum_re_q[0] <= pick_re_q[0] + carry_in_re_q;
        sum_im_q[0] <= pick_im_q[0] + carry_in_im_q;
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
    if (valid_q[TOP+2]) begin
      for (int k = 0; k < ZOUT; k++) begin
        out_data[k].re <= round_sat(sum_re_q[k]);
        out_data[k].im <= round_sat(sum_im_q[k]);
      end
      out_mask <= sum_mask_q;
    end
  end

  assign out_valid = valid_q[TOP+3];

endmodule
