// Per-element, per-bin calibration multiply on the four lane pairs.
module ib_cal
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              ctrl_dp_clear,
    input  ib_mode_t    [1:0] ctrl_mode,
    input  ib_tbl_req_t       ctrl_tbl_req,
    output ib_tbl_rsp_t       cal_ctrl_tbl_rsp,

    input logic                 fft_cal_valid,
    input logic                 fft_cal_first,
    input ib_blk_t              fft_cal_blk,
    input ib_pair_t [LANES-1:0] fft_cal_data,

    output logic                 cal_ctn_valid,
    output logic                 cal_ctn_first,
    output ib_blk_t              cal_ctn_blk,
    output ib_pair_t [LANES-1:0] cal_ctn_data
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned COEF_DEPTH = SLOTS * HALF_MAX;  // 256 per bank
  localparam int unsigned COEF_AW = $clog2(COEF_DEPTH);
  localparam int unsigned LOW_W = DP_W / 2;  // low partial of the sample
  localparam int unsigned PART_W = LOW_W + CAL_W + 1;
  localparam int unsigned PROD_W = DP_W + CAL_W;
  localparam int unsigned SUM_W = PROD_W + 1;

  typedef logic [COEF_AW-1:0] coef_addr_t;

  // One partial product set of a real multiply: high part times c, low part times c.
  typedef struct packed {
    logic signed [PART_W-1:0] high;
    logic signed [PART_W-1:0] low;
  } partial_t;

  // Partials of the four real products of one complex multiply.
  typedef struct packed {
    partial_t re_re;
    partial_t im_im;
    partial_t re_im;
    partial_t im_re;
  } cpart_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] re_re;
    logic signed [PROD_W-1:0] im_im;
    logic signed [PROD_W-1:0] re_im;
    logic signed [PROD_W-1:0] im_re;
  } cprod_t;

  localparam int unsigned SHIFTED_W = SUM_W - CAL_SHIFT;

  typedef struct packed {
    logic signed [SHIFTED_W-1:0] im;
    logic signed [SHIFTED_W-1:0] re;
  } csum_t;

  typedef struct packed {
    logic    first;
    ib_blk_t blk;
  } side_t;

  // COEFFICIENT ADDRESS
  // Bin k of a RAM pair sits in the half given by the parity of k[6:3] at
  // address k[5:0]. Bins p and p + K/2 always differ in exactly one of those
  // bits, so the two bins of a beat never share a RAM and the table layout
  // does not depend on K.
  logic                    in_bank;
  logic       [KLOG_W-1:0] in_k_log2;
  logic       [PAIR_W-1:0] in_pair;
  logic       [PAIR_W-1:0] in_pair_high;
  logic       [PAIR_W-1:0] pair_count_q;
  logic                    in_swap;
  coef_addr_t [HALVES-1:0] in_addr;

  assign in_bank      = ctrl_mode[fft_cal_blk.tag.gen].tbl_sel;
  assign in_k_log2    = ctrl_mode[fft_cal_blk.tag.gen].k_log2;
  assign in_pair      = fft_cal_first ? '0 : pair_count_q;
  assign in_pair_high = in_pair | PAIR_W'(BIN_W'(1) << (in_k_log2 - KLOG_W'(1)));
  assign in_swap      = ^in_pair[PAIR_W-1:3];
  assign in_addr[0]   = in_swap ? {fft_cal_blk.slot, in_pair_high} : {fft_cal_blk.slot, in_pair};
  assign in_addr[1]   = in_swap ? {fft_cal_blk.slot, in_pair} : {fft_cal_blk.slot, in_pair_high};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_count_q <= '0;
    end else if (ctrl_dp_clear) begin
      pair_count_q <= '0;
    end else if (fft_cal_valid) begin
      pair_count_q <= in_pair + PAIR_W'(1);
    end
  end

  // TABLE PORT
  // A table access that meets a datapath read of the same bank is refused
  // with err, because the bank is in use by frames in flight.
  logic                    tbl_hit;
  logic                    tbl_busy_q;
  logic                    tbl_go_q;
  logic                    tbl_wr_q;
  logic                    tbl_bank_q;
  logic       [LANE_W-1:0] tbl_lane_q;
  logic                    tbl_half_q;
  coef_addr_t              tbl_addr_q;
  logic       [TBL_DW-1:0] tbl_data_q;
  logic                    tbl_conflict;
  logic                    tbl_access;
  logic                    tbl_read_s1_q;
  logic                    tbl_done_q;
  logic                    rsp_valid_q;
  logic                    rsp_err_q;
  logic                    tbl_err_q;
  logic       [TBL_DW-1:0] tbl_rdata_q;
  logic                    dp_bank;
  logic       [ BIN_W-1:0] tbl_bin;

  assign tbl_hit = (ctrl_tbl_req.wr || ctrl_tbl_req.rd) && ctrl_tbl_req.id == TBL_CAL;
  assign tbl_bin = ctrl_tbl_req.addr[ELEM_W+:BIN_W];
  assign dp_bank = in_bank;
  assign tbl_conflict = fft_cal_valid && dp_bank == tbl_bank_q;
  assign tbl_access = tbl_go_q && !tbl_conflict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy_q <= 1'b0;
      tbl_go_q   <= 1'b0;
    end else begin
      if (tbl_hit && !tbl_busy_q) begin
        tbl_busy_q <= 1'b1;
        tbl_go_q   <= 1'b1;
      end else begin
        tbl_go_q <= 1'b0;
        if (rsp_valid_q) begin
          tbl_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_hit && !tbl_busy_q) begin
      tbl_wr_q   <= ctrl_tbl_req.wr;
      tbl_bank_q <= ctrl_tbl_req.bank;
      tbl_lane_q <= ctrl_tbl_req.addr[LANE_W-1:0];
      tbl_half_q <= ^tbl_bin[BIN_W-1:3];
      tbl_addr_q <= {ctrl_tbl_req.addr[LANE_W+:SLOT_W], tbl_bin[PAIR_W-1:0]};
      tbl_data_q <= ctrl_tbl_req.data;
    end
  end

  // COEFFICIENT RAMS
  // One RAM per lane, half and bank. The datapath reads the bank of its mode
  // and the table port reaches the other one.
  logic [1:0][LANES-1:0][HALVES-1:0][TBL_DW-1:0] coef_rd_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      for (genvar half = 0; half < HALVES; half++) begin : g_half
        logic       ram_tbl;
        logic       ram_en;
        coef_addr_t ram_addr;

        assign ram_tbl = tbl_access && tbl_bank_q == 1'(bank) && tbl_lane_q == LANE_W'(lane)
            && tbl_half_q == 1'(half);
        assign ram_en = ram_tbl || (fft_cal_valid && dp_bank == 1'(bank));
        assign ram_addr = ram_tbl ? tbl_addr_q : in_addr[half];

        ib_ram_1rw #(
            .DEPTH(COEF_DEPTH),
            .WIDTH(TBL_DW)
        ) u_ram (
            .clk(clk),
            .en(ram_en),
            .wr(ram_tbl && tbl_wr_q),
            .addr(ram_addr),
            .wr_data(tbl_data_q),
            .rd_data(coef_rd_data[bank][lane][half])
        );
      end
    end
  end

  // TABLE RESPONSE
  logic tbl_bank_s1_q;
  logic [LANE_W-1:0] tbl_lane_s1_q;
  logic tbl_half_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_read_s1_q <= 1'b0;
      tbl_done_q    <= 1'b0;
      tbl_err_q     <= 1'b0;
    end else begin
      tbl_read_s1_q <= tbl_access && !tbl_wr_q;
      tbl_done_q    <= tbl_go_q;
      tbl_err_q     <= tbl_go_q && tbl_conflict;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_go_q) begin
      tbl_bank_s1_q <= tbl_bank_q;
      tbl_lane_s1_q <= tbl_lane_q;
      tbl_half_s1_q <= tbl_half_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
    end else begin
      rsp_valid_q <= tbl_done_q;
      rsp_err_q   <= tbl_err_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_done_q) begin
      tbl_rdata_q <= tbl_read_s1_q ? coef_rd_data[tbl_bank_s1_q][tbl_lane_s1_q][tbl_half_s1_q] : '0;
    end
  end

  assign cal_ctrl_tbl_rsp.ack  = rsp_valid_q;
  assign cal_ctrl_tbl_rsp.err  = rsp_err_q;
  assign cal_ctrl_tbl_rsp.data = tbl_rdata_q;

  // STAGE 1: SAMPLE AND COEFFICIENT
  logic                 valid_s1_q;
  side_t                side_s1_q;
  logic                 swap_s1_q;
  logic                 bank_s1_q;
  ib_pair_t [LANES-1:0] data_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= fft_cal_valid && !ctrl_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_cal_valid) begin
      side_s1_q <= '{first: fft_cal_first, blk: fft_cal_blk};
      swap_s1_q <= in_swap;
      bank_s1_q <= dp_bank;
      for (int lane = 0; lane < LANES; lane++) begin
        data_s1_q[lane] <= fft_cal_blk.lane_en[lane] ? fft_cal_data[lane] : '0;
      end
    end
  end

  // STAGE 2: PARTIAL PRODUCTS
  // The 20-bit sample is split into a signed high and an unsigned low half so
  // every multiplier stays near 10 x 16 and fits one clock.
  logic                           valid_s2_q;
  side_t                          side_s2_q;
  cpart_t [LANES-1:0][HALVES-1:0] part_s2_q;

  function automatic partial_t split_mul(input logic signed [DP_W-1:0] sample,
                                         input logic signed [CAL_W-1:0] coef);
    logic signed [LOW_W-1:0] high;
    logic signed [  LOW_W:0] low;
    high = sample[DP_W-1:LOW_W];
    low = {1'b0, sample[LOW_W-1:0]};
    split_mul.high = PART_W'(high * coef);
    split_mul.low = PART_W'(low * coef);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q && !ctrl_dp_clear;
    end
  end

  ib_cal_t [LANES-1:0][HALVES-1:0] coef_s1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int half = 0; half < HALVES; half++) begin
        coef_s1[lane][half] = coef_rd_data[bank_s1_q][lane][half^int'(swap_s1_q)];
        if (!side_s1_q.blk.lane_en[lane]) begin
          coef_s1[lane][half] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      side_s2_q <= side_s1_q;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int half = 0; half < HALVES; half++) begin
          part_s2_q[lane][half].re_re <= split_mul(
              data_s1_q[lane][half].re, coef_s1[lane][half].re
          );
          part_s2_q[lane][half].im_im <= split_mul(
              data_s1_q[lane][half].im, coef_s1[lane][half].im
          );
          part_s2_q[lane][half].re_im <= split_mul(
              data_s1_q[lane][half].re, coef_s1[lane][half].im
          );
          part_s2_q[lane][half].im_re <= split_mul(
              data_s1_q[lane][half].im, coef_s1[lane][half].re
          );
        end
      end
    end
  end

  // STAGE 3: REAL PRODUCTS
  logic                           valid_s3_q;
  side_t                          side_s3_q;
  cprod_t [LANES-1:0][HALVES-1:0] prod_s3_q;

  function automatic logic signed [PROD_W-1:0] join_mul(input partial_t part);
    join_mul = (PROD_W'(part.high) <<< LOW_W) + PROD_W'(part.low);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q && !ctrl_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      side_s3_q <= side_s2_q;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int half = 0; half < HALVES; half++) begin
          prod_s3_q[lane][half].re_re <= join_mul(part_s2_q[lane][half].re_re);
          prod_s3_q[lane][half].im_im <= join_mul(part_s2_q[lane][half].im_im);
          prod_s3_q[lane][half].re_im <= join_mul(part_s2_q[lane][half].re_im);
          prod_s3_q[lane][half].im_re <= join_mul(part_s2_q[lane][half].im_re);
        end
      end
    end
  end

  // STAGE 4: COMPLEX SUM AND ROUNDING
  logic                          valid_s4_q;
  side_t                         side_s4_q;
  csum_t [LANES-1:0][HALVES-1:0] sum_s4_q;

  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (CAL_SHIFT - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4_q <= 1'b0;
    end else begin
      valid_s4_q <= valid_s3_q && !ctrl_dp_clear;
    end
  end

  logic signed [LANES-1:0][HALVES-1:0][SUM_W-1:0] sum_re_s3;
  logic signed [LANES-1:0][HALVES-1:0][SUM_W-1:0] sum_im_s3;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int half = 0; half < HALVES; half++) begin
        sum_re_s3[lane][half] = SUM_W'(prod_s3_q[lane][half].re_re)
            - SUM_W'(prod_s3_q[lane][half].im_im) + ROUND_HALF;
        sum_im_s3[lane][half] = SUM_W'(prod_s3_q[lane][half].re_im)
            + SUM_W'(prod_s3_q[lane][half].im_re) + ROUND_HALF;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      side_s4_q <= side_s3_q;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int half = 0; half < HALVES; half++) begin
          sum_s4_q[lane][half].re <= sum_re_s3[lane][half][SUM_W-1:CAL_SHIFT];
          sum_s4_q[lane][half].im <= sum_im_s3[lane][half][SUM_W-1:CAL_SHIFT];
        end
      end
    end
  end

  // STAGE 5: SATURATE
  logic                 valid_s5_q;
  side_t                side_s5_q;
  ib_pair_t [LANES-1:0] data_s5_q;

  localparam logic signed [SHIFTED_W-1:0] SAT_HIGH = SHIFTED_W'((1 << (DP_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] SAT_LOW = -SHIFTED_W'(1 << (DP_W - 1));

  function automatic logic signed [DP_W-1:0] saturate(input logic signed [SHIFTED_W-1:0] value);
    if (value > SAT_HIGH) begin
      saturate = SAT_HIGH[DP_W-1:0];
    end else if (value < SAT_LOW) begin
      saturate = SAT_LOW[DP_W-1:0];
    end else begin
      saturate = value[DP_W-1:0];
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5_q <= 1'b0;
    end else begin
      valid_s5_q <= valid_s4_q && !ctrl_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      side_s5_q <= side_s4_q;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int half = 0; half < HALVES; half++) begin
          data_s5_q[lane][half].re <= saturate(sum_s4_q[lane][half].re);
          data_s5_q[lane][half].im <= saturate(sum_s4_q[lane][half].im);
        end
      end
    end
  end

  // OUTPUT
  assign cal_ctn_valid = valid_s5_q;
  assign cal_ctn_first = side_s5_q.first;
  assign cal_ctn_blk   = side_s5_q.blk;
  assign cal_ctn_data  = data_s5_q;

endmodule
