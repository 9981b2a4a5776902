// Analysis lane datapath: banked history, 16 real-by-complex products and two 8-tap sums.
module ib_afb_lane
  import ib_pkg::*;
#(
    parameter int unsigned HIST_DEPTH = 512,
    localparam int unsigned BANKS = 2 * TAPS,
    localparam int unsigned HIST_AW = $clog2(HIST_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    // HISTORY WRITE
    input logic                 wr_lane_en_s2,
    input logic   [  BANKS-1:0] wr_lane_bank_s2,
    input logic   [HIST_AW-1:1] wr_lane_addr_s2,
    input ib_in_t [        1:0] wr_lane_data_s2,

    // HISTORY READ
    input logic                          ctl_lane_rd_en_s2,
    input logic [BANKS-1:0][HIST_AW-1:1] ctl_lane_rd_addr_s2,
    input logic [BANKS-1:0][        1:0] ctl_lane_take_s3,

    // COEFFICIENTS
    input logic signed [BANKS-1:0][COEF_W-1:0] coef_lane_coef_s4,

    output ib_pair_t lane_fft_pair_s10
);

  localparam int unsigned PROD_W = IN_W + COEF_W;
  localparam int unsigned SUM_W = PROD_W + $clog2(TAPS);
  localparam int unsigned RND_W = SUM_W - AFB_SHIFT;
  localparam int unsigned HALVES = 2;
  localparam int unsigned GROUPS = TAPS / 2;

  // WRITE PORT COPY
  // Every lane registers its own write port, so one flop drives the 32 macros
  // of one lane rather than all 128. The keep attribute stops synthesis from
  // merging the four address copies back into one register.
  logic [BANKS-1:0] wr_en_s3;
  logic [HIST_AW-1:1] wr_addr_s3;
  ib_in_t [1:0] wr_data_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_s3 <= '0;
    end else if (ctrl_dp_clear) begin
      wr_en_s3 <= '0;
    end else begin
      wr_en_s3 <= wr_lane_en_s2 ? wr_lane_bank_s2 : '0;
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    wr_addr_s3 <= wr_lane_addr_s2;
    wr_data_s3 <= wr_lane_data_s2;
  end

  // HISTORY BANKS
  // A word holds two consecutive samples of one slot, the even one in half 0.
  ib_in_t [BANKS-1:0][1:0] hist_s3;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    ib_ram_1r1w #(
        .DEPTH(HIST_DEPTH / 2),
        .WIDTH(2 * $bits(ib_in_t))
    ) u_ram (
        .clk(clk),
        .wr_en(wr_en_s3[bank]),
        .wr_addr(wr_addr_s3),
        .wr_data(wr_data_s3),
        .rd_en(ctl_lane_rd_en_s2),
        .rd_addr(ctl_lane_rd_addr_s2[bank]),
        .rd_data(hist_s3[bank])
    );
  end

  // SAMPLE SELECT
  // Each bank passes the sample of the beat from its word. Banks whose frame
  // predates the mode, and every bank of an idle lane, pass zero whatever the
  // RAM holds.
  ib_in_t [BANKS-1:0] hist_s4;

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      case (ctl_lane_take_s3[bank])
        2'b01:   hist_s4[bank] <= hist_s3[bank][0];
        2'b10:   hist_s4[bank] <= hist_s3[bank][1];
        default: hist_s4[bank] <= '0;
      endcase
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

  // An idle lane reads zero history, so it puts out zero here as well.
  always_ff @(posedge clk) begin
    for (int half = 0; half < HALVES; half++) begin
      lane_fft_pair_s10[half].re <= saturate(rnd_re_s9[half]);
      lane_fft_pair_s10[half].im <= saturate(rnd_im_s9[half]);
    end
  end

endmodule
