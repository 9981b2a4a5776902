// Analysis lane datapath: banked history, 16 real-by-complex products and two 8-tap sums.
module ib_afb_lane
  import ib_pkg::*;
#(
    parameter int unsigned HIST_DEPTH = 512,
    localparam int unsigned BANKS = 2 * TAPS,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned HIST_AW = $clog2(HIST_DEPTH)
) (
    input logic clk,

    // HISTORY WRITE
    input logic                 wr_lane_en_s2,
    input logic   [ BANK_W-1:0] wr_lane_bank_s2,
    input logic   [HIST_AW-1:0] wr_lane_addr_s2,
    input ib_in_t               wr_lane_data_s2,

    // HISTORY READ
    input logic                          ctl_lane_rd_en_s2,
    input logic [BANKS-1:0][HIST_AW-1:0] ctl_lane_rd_addr_s2,
    input logic [BANKS-1:0]              ctl_lane_gate_s3,
    input logic                          ctl_lane_keep_s9,

    // COEFFICIENTS
    input logic signed [BANKS-1:0][COEF_W-1:0] coef_lane_coef_s4,

    output ib_pair_t lane_fft_pair_s10
);

  localparam int unsigned PROD_W = IN_W + COEF_W;
  localparam int unsigned SUM_W = PROD_W + $clog2(TAPS);
  localparam int unsigned RND_W = SUM_W - AFB_SHIFT;
  localparam int unsigned HALVES = 2;
  localparam int unsigned GROUPS = TAPS / 2;

  // HISTORY BANKS
  ib_in_t [BANKS-1:0] hist_s3;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    ib_ram_1r1w #(
        .DEPTH(HIST_DEPTH),
        .WIDTH($bits(ib_in_t))
    ) u_ram (
        .clk(clk),
        .wr_en(wr_lane_en_s2 && (wr_lane_bank_s2 == BANK_W'(bank))),
        .wr_addr(wr_lane_addr_s2),
        .wr_data(wr_lane_data_s2),
        .rd_en(ctl_lane_rd_en_s2),
        .rd_addr(ctl_lane_rd_addr_s2[bank]),
        .rd_data(hist_s3[bank])
    );
  end

  // ZERO GATE
  // Banks whose frame predates the mode read zero, whatever the RAM holds.
  ib_in_t [BANKS-1:0] hist_s4;

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      hist_s4[bank] <= ctl_lane_gate_s3[bank] ? '0 : hist_s3[bank];
    end
  end

  // PRODUCTS
  logic signed [PROD_W-1:0] prod_re_s5[BANKS];
  logic signed [PROD_W-1:0] prod_im_s5[BANKS];

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      prod_re_s5[bank] <= PROD_W'(hist_s4[bank].re) * PROD_W'($signed(coef_lane_coef_s4[bank]));
      prod_im_s5[bank] <= PROD_W'(hist_s4[bank].im) * PROD_W'($signed(coef_lane_coef_s4[bank]));
    end
  end

  // ADDER TREES
  // Even banks sum into the first member of the pair, odd banks into the
  // second, on every frame.
  logic signed [PROD_W:0] sum2_re_s6[HALVES][GROUPS];
  logic signed [PROD_W:0] sum2_im_s6[HALVES][GROUPS];
  logic signed [PROD_W+1:0] sum4_re_s7[HALVES][2];
  logic signed [PROD_W+1:0] sum4_im_s7[HALVES][2];
  logic signed [SUM_W-1:0] sum8_re_s8[HALVES];
  logic signed [SUM_W-1:0] sum8_im_s8[HALVES];

  always_ff @(posedge clk) begin
    for (int half = 0; half < HALVES; half++) begin
      for (int group = 0; group < GROUPS; group++) begin
        sum2_re_s6[half][group] <= (PROD_W + 1)'(prod_re_s5[4*group+half]) +
            (PROD_W + 1)'(prod_re_s5[4*group+2+half]);
        sum2_im_s6[half][group] <= (PROD_W + 1)'(prod_im_s5[4*group+half]) +
            (PROD_W + 1)'(prod_im_s5[4*group+2+half]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < HALVES; half++) begin
      for (int pair = 0; pair < 2; pair++) begin
        sum4_re_s7[half][pair] <= (PROD_W + 2)'(sum2_re_s6[half][2*pair]) +
            (PROD_W + 2)'(sum2_re_s6[half][2*pair+1]);
        sum4_im_s7[half][pair] <= (PROD_W + 2)'(sum2_im_s6[half][2*pair]) +
            (PROD_W + 2)'(sum2_im_s6[half][2*pair+1]);
      end
      sum8_re_s8[half] <= SUM_W'(sum4_re_s7[half][0]) + SUM_W'(sum4_re_s7[half][1]);
      sum8_im_s8[half] <= SUM_W'(sum4_im_s7[half][0]) + SUM_W'(sum4_im_s7[half][1]);
    end
  end

  // ROUND
  logic signed [RND_W-1:0] rnd_re_s9[HALVES];
  logic signed [RND_W-1:0] rnd_im_s9[HALVES];

  function automatic logic signed [RND_W-1:0] round(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] biased;
    biased = value + SUM_W'(1 << (AFB_SHIFT - 1));
    round  = RND_W'(biased >>> AFB_SHIFT);
  endfunction

  always_ff @(posedge clk) begin
    for (int half = 0; half < HALVES; half++) begin
      rnd_re_s9[half] <= round(sum8_re_s8[half]);
      rnd_im_s9[half] <= round(sum8_im_s8[half]);
    end
  end

  // SATURATE
  function automatic logic signed [DP_W-1:0] saturate(input logic signed [RND_W-1:0] value);
    if (value > RND_W'(signed'((1 << (DP_W - 1)) - 1))) begin
      saturate = {1'b0, {(DP_W - 1) {1'b1}}};
    end else if (value < -RND_W'(signed'(1 << (DP_W - 1)))) begin
      saturate = {1'b1, {(DP_W - 1) {1'b0}}};
    end else begin
      saturate = DP_W'(value);
    end
  endfunction

  always_ff @(posedge clk) begin
    for (int half = 0; half < HALVES; half++) begin
      lane_fft_pair_s10[half].re <= ctl_lane_keep_s9 ? saturate(rnd_re_s9[half]) : '0;
      lane_fft_pair_s10[half].im <= ctl_lane_keep_s9 ? saturate(rnd_im_s9[half]) : '0;
    end
  end

endmodule
