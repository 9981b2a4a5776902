// Synthesis datapath of one beam: input ring, inverse FFT and transposed polyphase sum.
module ib_sfb_engine
  import ib_pkg::*;
#(
    parameter int unsigned RING_DEPTH = 2 * HALF_MAX,
    parameter int unsigned SIDE_W = 2,
    localparam int unsigned RING_AW = $clog2(RING_DEPTH),
    localparam int unsigned BANKS = SYN_FRAMES - 1,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned PROD_W = COEF_W + DP_W,
    localparam int unsigned ACC_W = PROD_W + $clog2(SYN_FRAMES)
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
    input logic [6:1] stage_valid,  // beat valid in stages s1 to s6
    input logic swap_s0,
    input logic [SYN_FRAMES-1:0][COEF_W-1:0] coef_s3,
    input logic gen_s3,
    input logic [PAIR_W-1:0] addr_s3,
    input logic gen_s6,
    input logic [PAIR_W-1:0] addr_s6,
    output ib_out_t y_s7,

    // FLUSH READ
    input  logic                 flush_rd_en,
    input  logic                 flush_gen,
    input  logic    [BANK_W-1:0] flush_bank,
    input  logic    [PAIR_W-1:0] flush_addr,
    input  logic                 flush_valid_f1,
    input  logic                 flush_valid_f2,
    output ib_out_t              y_flush_f3
);

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } acc_t;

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
  ib_dp_t z_lo_s1;
  ib_dp_t z_hi_s1;
  ib_dp_t z_lo_s2;
  ib_dp_t z_hi_s2;
  ib_dp_t z_lo_s3;
  ib_dp_t z_hi_s3;

  always_ff @(posedge clk) begin
    if (fft_out_valid) begin
      z_lo_s1 <= swap_s0 ? fft_out_data[1] : fft_out_data[0];
      z_hi_s1 <= swap_s0 ? fft_out_data[0] : fft_out_data[1];
    end
    if (stage_valid[1]) begin
      z_lo_s2 <= z_lo_s1;
      z_hi_s2 <= z_hi_s1;
    end
    if (stage_valid[2]) begin
      z_lo_s3 <= z_lo_s2;
      z_hi_s3 <= z_hi_s2;
    end
  end

  // SPLIT MULTIPLY
  // The 16 x 20 products are formed as two narrow products and merged a
  // stage later, because a single 16 x 20 multiply does not close in one clock.
  logic signed [COEF_W+HI_W-1:0] prod_re_hi_s4[SYN_FRAMES];
  logic signed [COEF_W+HI_W-1:0] prod_im_hi_s4[SYN_FRAMES];
  logic signed [COEF_W+SPLIT:0] prod_re_lo_s4[SYN_FRAMES];
  logic signed [COEF_W+SPLIT:0] prod_im_lo_s4[SYN_FRAMES];
  logic signed [PROD_W-1:0] prod_re_s5[SYN_FRAMES];
  logic signed [PROD_W-1:0] prod_im_s5[SYN_FRAMES];

  for (genvar lane = 0; lane < SYN_FRAMES; lane++) begin : g_mul
    ib_dp_t z_s3;
    logic signed [COEF_W-1:0] coef;

    assign z_s3 = (lane % 2 == 0) ? z_hi_s3 : z_lo_s3;
    assign coef = coef_s3[lane];

    always_ff @(posedge clk) begin
      if (stage_valid[3]) begin
        prod_re_hi_s4[lane] <= coef * $signed(z_s3.re[DP_W-1:SPLIT]);
        prod_im_hi_s4[lane] <= coef * $signed(z_s3.im[DP_W-1:SPLIT]);
        prod_re_lo_s4[lane] <= coef * $signed({1'b0, z_s3.re[SPLIT-1:0]});
        prod_im_lo_s4[lane] <= coef * $signed({1'b0, z_s3.im[SPLIT-1:0]});
      end
      if (stage_valid[4]) begin
        prod_re_s5[lane] <= (PROD_W'(prod_re_hi_s4[lane]) <<< SPLIT) + PROD_W'(prod_re_lo_s4[lane]);
        prod_im_s5[lane] <= (PROD_W'(prod_im_hi_s4[lane]) <<< SPLIT) + PROD_W'(prod_im_lo_s4[lane]);
      end
    end
  end

  // PARTIAL SUM BANKS
  // Bank a of generation g holds block m - a after frame m. Lane a + 1 reads
  // it three clocks before lane a writes it, and the next frame comes back to
  // the same address at least eight clocks later.
  acc_t [1:0][BANKS-1:0] bank_rd_data;
  acc_t [SYN_FRAMES-1:0] sum_s6;

  for (genvar gen = 0; gen < 2; gen++) begin : g_gen
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic engine_rd;
      logic flush_rd;

      assign engine_rd = stage_valid[3] && gen_s3 == gen[0];
      assign flush_rd  = flush_rd_en && flush_gen == gen[0] && flush_bank == BANK_W'(bank);

      ib_ram_1r1w #(
          .DEPTH(HALF_MAX),
          .WIDTH($bits(acc_t))
      ) u_bank (
          .clk(clk),
          .wr_en(stage_valid[6] && gen_s6 == gen[0]),
          .wr_addr(addr_s6),
          .wr_data(sum_s6[bank]),
          .rd_en(engine_rd || flush_rd),
          .rd_addr(engine_rd ? addr_s3 : flush_addr),
          .rd_data(bank_rd_data[gen][bank])
      );
    end
  end

  // ACCUMULATE
  logic gen_s4;
  acc_t [SYN_FRAMES-1:1] acc_s5;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      gen_s4 <= gen_s3;
    end
  end

  for (genvar lane = 0; lane < SYN_FRAMES; lane++) begin : g_acc
    if (lane == 0) begin : g_first
      always_ff @(posedge clk) begin
        if (stage_valid[5]) begin
          sum_s6[lane].re <= ACC_W'(prod_re_s5[lane]);
          sum_s6[lane].im <= ACC_W'(prod_im_s5[lane]);
        end
      end
    end else begin : g_rest
      always_ff @(posedge clk) begin
        if (stage_valid[4]) begin
          acc_s5[lane] <= bank_rd_data[gen_s4][lane-1];
        end
        if (stage_valid[5]) begin
          sum_s6[lane].re <= acc_s5[lane].re + ACC_W'(prod_re_s5[lane]);
          sum_s6[lane].im <= acc_s5[lane].im + ACC_W'(prod_im_s5[lane]);
        end
      end
    end
  end

  // OUTPUT ROUNDING
  function automatic logic signed [OUT_W-1:0] round_out(input logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-SFB_SHIFT:0] shifted;
    shifted = (ACC_W - SFB_SHIFT + 1)'((value + (ACC_W'(1) <<< (SFB_SHIFT - 1))) >>> SFB_SHIFT);
    if (shifted > (ACC_W - SFB_SHIFT + 1)'(2 ** (OUT_W - 1) - 1)) begin
      round_out = OUT_W'(2 ** (OUT_W - 1) - 1);
    end else if (shifted < -(ACC_W - SFB_SHIFT + 1)'(2 ** (OUT_W - 1))) begin
      round_out = OUT_W'(-(2 ** (OUT_W - 1)));
    end else begin
      round_out = OUT_W'(shifted);
    end
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      y_s7.re <= round_out(sum_s6[SYN_FRAMES-1].re);
      y_s7.im <= round_out(sum_s6[SYN_FRAMES-1].im);
    end
  end

  // FLUSH READ
  logic flush_gen_f1;
  logic [BANK_W-1:0] flush_bank_f1;
  acc_t flush_raw_f2;

  always_ff @(posedge clk) begin
    if (flush_rd_en) begin
      flush_gen_f1  <= flush_gen;
      flush_bank_f1 <= flush_bank;
    end
    if (flush_valid_f1) begin
      flush_raw_f2 <= bank_rd_data[flush_gen_f1][flush_bank_f1];
    end
    if (flush_valid_f2) begin
      y_flush_f3.re <= round_out(flush_raw_f2.re);
      y_flush_f3.im <= round_out(flush_raw_f2.im);
    end
  end

endmodule
