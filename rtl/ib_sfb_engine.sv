// Synthesis datapath of one beam: input ring, inverse FFT and transposed polyphase sum.
module ib_sfb_engine
  import ib_pkg::*;
#(
    parameter int unsigned RING_DEPTH = 2 * HALF_MAX,
    parameter int unsigned SIDE_W = 2,
    localparam int unsigned RING_AW = $clog2(RING_DEPTH),
    localparam int unsigned BANKS = SYN_FRAMES - 1,
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    // INPUT RING
    input logic                   ring_wr_en,
    input logic     [RING_AW-1:0] ring_wr_addr,
    input ib_pair_t               ring_wr_data,
    input logic                   ring_rd_en,
    input logic     [RING_AW-1:0] ring_rd_addr,

    // INVERSE FFT
    input  logic              fft_in_valid,
    input  logic              fft_in_first,
    input  logic [KLOG_W-1:0] fft_in_k_log2,
    input  logic [SIDE_W-1:0] fft_in_side,
    output logic              fft_out_valid,
    output logic              fft_out_first,
    output logic [SIDE_W-1:0] fft_out_side,

    // SYNTHESIS CONTROL
    input logic [7:1] stage_valid,  // beat valid in stages s1 to s7
    input logic swap_s0,
    input logic [SYN_FRAMES-1:0][COEF_W-1:0] coef_s3,
    input logic gen_s4,
    input logic [PAIR_W-1:0] addr_s4,
    input logic gen_s7,
    input logic [PAIR_W-1:0] addr_s7,
    output ib_out_t y_s8,

    // FLUSH READ
    input  logic                 flush_rd_en,
    input  logic                 flush_gen,
    input  logic    [BANK_W-1:0] flush_bank,
    input  logic    [PAIR_W-1:0] flush_addr,
    input  logic                 flush_valid_f1,
    input  logic                 flush_valid_f2,
    output ib_out_t              y_flush_f3
);

  // PARTIAL SUM FORMAT
  localparam int unsigned PROD_W = COEF_W + DP_W;
  localparam int unsigned OUT_SHIFT = PSUM_W - OUT_W - 1;  // partial sum LSB to output LSB
  localparam int unsigned PROD_SHIFT = SFB_SHIFT - OUT_SHIFT;  // product LSB to partial sum LSB
  localparam int unsigned HALF_W = PSUM_W + 2;  // product kept to half a partial sum LSB

  typedef struct packed {
    logic signed [PSUM_W-1:0] im;
    logic signed [PSUM_W-1:0] re;
  } psum_t;

  localparam int unsigned SPLIT = 10;  // low slice of the data word in the split multiply
  localparam int unsigned HI_W = DP_W - SPLIT;

  // INPUT RING
  ib_pair_t ring_rd_data;

  ib_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH($bits(ib_pair_t))
  ) u_ring (
      .clk(clk),
      .wr_en(ring_wr_en),
      .wr_addr(ring_wr_addr),
      .wr_data(ring_wr_data),
      .rd_en(ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data)
  );

  // INVERSE FFT
  // Block ends follow from the beat count kept by the controller.
  /* verilator lint_off UNUSEDSIGNAL */
  logic fft_out_last;
  /* verilator lint_on UNUSEDSIGNAL */
  ib_pair_t fft_out_data;

  ib_fft #(
      .INVERSE(1'b1),
      .SIDE_W (SIDE_W)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_dp_clear),
      .in_valid(fft_in_valid),
      .in_first(fft_in_first),
      .in_k_log2(fft_in_k_log2),
      .in_data(ring_rd_data),
      .in_side(fft_in_side),
      .out_valid(fft_out_valid),
      .out_first(fft_out_first),
      .out_last(fft_out_last),
      .out_data(fft_out_data),
      .out_side(fft_out_side)
  );

  // HALF SWAP
  // Odd lanes take z'[p] and even lanes z'[p + D].
  ib_dp_t z_lo_s[1:4];
  ib_dp_t z_hi_s[1:4];

  always_ff @(posedge clk) begin
    if (fft_out_valid) begin
      z_lo_s[1] <= swap_s0 ? fft_out_data[1] : fft_out_data[0];
      z_hi_s[1] <= swap_s0 ? fft_out_data[0] : fft_out_data[1];
    end
    for (int stage = 1; stage < 4; stage++) begin
      if (stage_valid[stage]) begin
        z_lo_s[stage+1] <= z_lo_s[stage];
        z_hi_s[stage+1] <= z_hi_s[stage];
      end
    end
  end

  // COEFFICIENT COPY
  // Each engine registers its own copy of the coefficients, so the register
  // in ib_sfb drives eight flops and not the multipliers of eight engines.
  logic [SYN_FRAMES-1:0][COEF_W-1:0] coef_s4;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      coef_s4 <= coef_s3;
    end
  end

  // SPLIT MULTIPLY
  // The 16 x 20 products are formed as two narrow products and merged a
  // stage later, because a single 16 x 20 multiply does not close in one clock.
  // The merge keeps one bit below the partial sum LSB for the rounding.
  logic signed [COEF_W+HI_W-1:0] prod_re_hi_s5[SYN_FRAMES];
  logic signed [COEF_W+HI_W-1:0] prod_im_hi_s5[SYN_FRAMES];
  logic signed [COEF_W+SPLIT:0] prod_re_lo_s5[SYN_FRAMES];
  logic signed [COEF_W+SPLIT:0] prod_im_lo_s5[SYN_FRAMES];
  logic signed [HALF_W-1:0] prod_re_s6[SYN_FRAMES];
  logic signed [HALF_W-1:0] prod_im_s6[SYN_FRAMES];

  function automatic logic signed [HALF_W-1:0] merge(input logic signed [COEF_W+HI_W-1:0] hi,
                                                     input logic signed [COEF_W+SPLIT:0] lo);
    logic signed [PROD_W-1:0] full;
    full  = (PROD_W'(hi) <<< SPLIT) + PROD_W'(lo);
    merge = HALF_W'(full >>> (PROD_SHIFT - 1));
  endfunction

  for (genvar lane = 0; lane < SYN_FRAMES; lane++) begin : g_mul
    ib_dp_t z_s4;
    logic signed [COEF_W-1:0] coef;

    assign z_s4 = (lane % 2 == 0) ? z_hi_s[4] : z_lo_s[4];
    assign coef = coef_s4[lane];

    always_ff @(posedge clk) begin
      if (stage_valid[4]) begin
        prod_re_hi_s5[lane] <= coef * $signed(z_s4.re[DP_W-1:SPLIT]);
        prod_im_hi_s5[lane] <= coef * $signed(z_s4.im[DP_W-1:SPLIT]);
        prod_re_lo_s5[lane] <= coef * $signed({1'b0, z_s4.re[SPLIT-1:0]});
        prod_im_lo_s5[lane] <= coef * $signed({1'b0, z_s4.im[SPLIT-1:0]});
      end
      if (stage_valid[5]) begin
        prod_re_s6[lane] <= merge(prod_re_hi_s5[lane], prod_re_lo_s5[lane]);
        prod_im_s6[lane] <= merge(prod_im_hi_s5[lane], prod_im_lo_s5[lane]);
      end
    end
  end

  // PARTIAL SUM SETS
  // One word holds the 15 banks of a generation at one pair address. Bank a
  // holds block m - a after frame m. The word is read three clocks before it
  // is written, and the next frame comes back to the address at least eight
  // clocks later.
  psum_t [1:0][BANKS-1:0] set_rd_data;
  psum_t [SYN_FRAMES-1:0] sum_s7;

  for (genvar gen = 0; gen < 2; gen++) begin : g_set
    logic engine_rd;
    logic flush_rd;

    assign engine_rd = stage_valid[4] && gen_s4 == gen[0];
    assign flush_rd  = flush_rd_en && flush_gen == gen[0];

    ib_ram_1r1w #(
        .DEPTH(HALF_MAX),
        .WIDTH(BANKS * $bits(psum_t))
    ) u_set (
        .clk(clk),
        .wr_en(stage_valid[7] && gen_s7 == gen[0]),
        .wr_addr(addr_s7),
        .wr_data(sum_s7[BANKS-1:0]),
        .rd_en(engine_rd || flush_rd),
        .rd_addr(engine_rd ? addr_s4 : flush_addr),
        .rd_data(set_rd_data[gen])
    );
  end

  // ACCUMULATE
  // Adding the product with its extra low bit to {sum, 1} and dropping the
  // low bit rounds the product half up in the same adder.
  function automatic logic signed [PSUM_W-1:0] sat_psum(input logic signed [PSUM_W+1:0] value);
    if (value > (PSUM_W + 2)'(2 ** (PSUM_W - 1) - 1)) begin
      sat_psum = PSUM_W'(2 ** (PSUM_W - 1) - 1);
    end else if (value < -(PSUM_W + 2)'(2 ** (PSUM_W - 1))) begin
      sat_psum = PSUM_W'(-(2 ** (PSUM_W - 1)));
    end else begin
      sat_psum = PSUM_W'(value);
    end
  endfunction

  function automatic logic signed [PSUM_W-1:0] add_part(input logic signed [PSUM_W-1:0] sum,
                                                        input logic signed [HALF_W-1:0] prod);
    logic signed [PSUM_W+2:0] total;
    total = (PSUM_W + 3)'($signed({sum, 1'b1})) + (PSUM_W + 3)'(prod);
    add_part = sat_psum((PSUM_W + 2)'(total >>> 1));
  endfunction

  logic gen_s5;
  psum_t [SYN_FRAMES-1:1] acc_s6;

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      gen_s5 <= gen_s4;
    end
    if (stage_valid[5]) begin
      acc_s6 <= set_rd_data[gen_s5];
    end
    if (stage_valid[6]) begin
      for (int lane = 0; lane < SYN_FRAMES; lane++) begin
        psum_t previous;
        previous = (lane == 0) ? '0 : acc_s6[lane];
        sum_s7[lane].re <= add_part(previous.re, prod_re_s6[lane]);
        sum_s7[lane].im <= add_part(previous.im, prod_im_s6[lane]);
      end
    end
  end

  // OUTPUT ROUNDING
  function automatic logic signed [OUT_W-1:0] round_out(input logic signed [PSUM_W-1:0] value);
    logic signed [PSUM_W-OUT_SHIFT:0] shifted;
    shifted = (PSUM_W - OUT_SHIFT + 1)'(((PSUM_W + 1)'(value) + (PSUM_W + 1)'(2 ** (OUT_SHIFT - 1)))
                                        >>> OUT_SHIFT);
    if (shifted > (PSUM_W - OUT_SHIFT + 1)'(2 ** (OUT_W - 1) - 1)) begin
      round_out = OUT_W'(2 ** (OUT_W - 1) - 1);
    end else if (shifted < -(PSUM_W - OUT_SHIFT + 1)'(2 ** (OUT_W - 1))) begin
      round_out = OUT_W'(-(2 ** (OUT_W - 1)));
    end else begin
      round_out = OUT_W'(shifted);
    end
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      y_s8.re <= round_out(sum_s7[SYN_FRAMES-1].re);
      y_s8.im <= round_out(sum_s7[SYN_FRAMES-1].im);
    end
  end

  // FLUSH READ
  logic flush_gen_f1;
  logic [BANK_W-1:0] flush_bank_f1;
  psum_t flush_raw_f2;

  always_ff @(posedge clk) begin
    if (flush_rd_en) begin
      flush_gen_f1  <= flush_gen;
      flush_bank_f1 <= flush_bank;
    end
    if (flush_valid_f1) begin
      flush_raw_f2 <= set_rd_data[flush_gen_f1][flush_bank_f1];
    end
    if (flush_valid_f2) begin
      y_flush_f3.re <= round_out(flush_raw_f2.re);
      y_flush_f3.im <= round_out(flush_raw_f2.im);
    end
  end

endmodule
