// Stage 0 of the forward FFT in ib_fft, with its instance parameters.
module ib_part_fft_stage0
  import ib_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  in_valid,
    input  logic                  in_first,
    input  logic     [KLOG_W-1:0] in_k_log2,
    input  ib_pair_t              in_data,
    output logic                  out_valid,
    output logic                  out_first,
    output logic     [KLOG_W-1:0] out_k_log2,
    output ib_pair_t              out_data
);

  ib_fft_stage #(
      .STAGE  (0),
      .INVERSE(1'b0)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_k_log2(in_k_log2),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_k_log2(out_k_log2),
      .out_data(out_data)
  );

endmodule
