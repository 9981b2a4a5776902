// Row energies of a training frame, summed over lanes and slots while it is copied.
module ib_trn_nrg
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    input logic                  beat_valid,
    input ib_pair_t [ LANES-1:0] beat_data,
    input logic     [PAIR_W-1:0] beat_pair,
    input logic                  beat_buf,
    input logic                  beat_slot_first,
    input logic                  beat_slot_last,
    input logic                  beat_frame_last,

    output logic [CHAINS-1:0]            nrg_wr_en,
    output logic [PAIR_W-1:0]            nrg_wr_addr,
    output logic [       1:0][NRG_W-1:0] nrg_wr_data,
    output logic                         frame_done,
    output logic                         frame_done_buf
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned PARTS = 2;  // real and imaginary
  localparam int unsigned SPLIT = DP_W / 2;
  localparam int unsigned HI_W = DP_W - SPLIT + DP_W;
  localparam int unsigned LO_W = SPLIT + 1 + DP_W;
  localparam int unsigned SQ_W = 2 * DP_W - 1;
  localparam int unsigned POW_W = SQ_W + 1;
  localparam int unsigned TWO_W = POW_W + 1;
  localparam int unsigned FOUR_W = TWO_W + 1;

  typedef struct packed {
    logic [PAIR_W-1:0] pair;
    logic              buffer;
    logic              slot_first;
    logic              slot_last;
    logic              frame_last;
  } side_t;

  typedef struct packed {
    logic signed [HI_W-1:0] high;
    logic signed [LO_W-1:0] low;
  } split_t;

  side_t beat_side;

  assign beat_side = '{
          pair: beat_pair,
          buffer: beat_buf,
          slot_first: beat_slot_first,
          slot_last: beat_slot_last,
          frame_last: beat_frame_last
      };

  // STAGE 2: SPLIT PRODUCTS
  // x^2 is formed as (x[19:10] x) 2^10 + x[9:0] x, two products of about
  // 10 x 20 bits that each fit one clock.
  logic                                      valid_s2_q;
  side_t                                     side_s2_q;
  split_t [LANES-1:0][HALVES-1:0][PARTS-1:0] split_s2_q;

  function automatic split_t split_square(input logic signed [DP_W-1:0] value);
    logic signed [DP_W-SPLIT-1:0] high;
    logic signed [SPLIT:0] low;
    high = value[DP_W-1:SPLIT];
    low = {1'b0, value[SPLIT-1:0]};
    split_square.high = HI_W'(high * value);
    split_square.low = LO_W'(low * value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= beat_valid && !ctrl_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      side_s2_q <= beat_side;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int half = 0; half < HALVES; half++) begin
          split_s2_q[lane][half][0] <= split_square(beat_data[lane][half].re);
          split_s2_q[lane][half][1] <= split_square(beat_data[lane][half].im);
        end
      end
    end
  end

  // STAGE 3: SQUARES
  logic                                               valid_s3_q;
  side_t                                              side_s3_q;
  logic  [LANES-1:0][HALVES-1:0][PARTS-1:0][SQ_W-1:0] square_s3_q;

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
          for (int part = 0; part < PARTS; part++) begin
            square_s3_q[lane][half][part] <= SQ_W'(((SQ_W + 1)'(split_s2_q[lane][half][part].high)
                <<< SPLIT) + (SQ_W + 1)'(split_s2_q[lane][half][part].low));
          end
        end
      end
    end
  end

  // STAGE 4: SAMPLE POWERS
  logic                                     valid_s4_q;
  side_t                                    side_s4_q;
  logic  [LANES-1:0][HALVES-1:0][POW_W-1:0] power_s4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4_q <= 1'b0;
    end else begin
      valid_s4_q <= valid_s3_q && !ctrl_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      side_s4_q <= side_s3_q;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int half = 0; half < HALVES; half++) begin
          power_s4_q[lane][half] <= POW_W'(square_s3_q[lane][half][0])
              + POW_W'(square_s3_q[lane][half][1]);
        end
      end
    end
  end

  // STAGE 5: LANE PAIRS, ACCUMULATOR READ
  // The slot before this one left its partial sum of the pair in the
  // accumulator, which is read here and returns in the next clock.
  logic                                     valid_s5_q;
  side_t                                    side_s5_q;
  logic  [HALVES-1:0][      1:0][TWO_W-1:0] two_s5_q;
  logic  [HALVES-1:0][NRG_W-1:0]            acc_rd_data;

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
      for (int half = 0; half < HALVES; half++) begin
        two_s5_q[half][0] <= TWO_W'(power_s4_q[0][half]) + TWO_W'(power_s4_q[1][half]);
        two_s5_q[half][1] <= TWO_W'(power_s4_q[2][half]) + TWO_W'(power_s4_q[3][half]);
      end
    end
  end

  // STAGE 6: BIN PARTS AND PREVIOUS SLOTS
  logic                           valid_s6_q;
  /* verilator lint_off UNUSEDSIGNAL */
  side_t                          side_s6_q;  // the slot-first flag is spent in stage 5
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [HALVES-1:0][FOUR_W-1:0] part_s6_q;
  logic  [HALVES-1:0][ NRG_W-1:0] prev_s6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6_q <= 1'b0;
    end else begin
      valid_s6_q <= valid_s5_q && !ctrl_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5_q) begin
      side_s6_q <= side_s5_q;
      for (int half = 0; half < HALVES; half++) begin
        part_s6_q[half] <= FOUR_W'(two_s5_q[half][0]) + FOUR_W'(two_s5_q[half][1]);
        prev_s6_q[half] <= side_s5_q.slot_first ? '0 : acc_rd_data[half];
      end
    end
  end

  // ACCUMULATE AND WRITE
  // A partial sum goes back to the accumulator, and the sum of the last slot
  // goes to the energy RAM of the pair's chain.
  logic [HALVES-1:0][NRG_W-1:0] total_s6;

  for (genvar half = 0; half < HALVES; half++) begin : g_total
    assign total_s6[half] = prev_s6_q[half] + NRG_W'(part_s6_q[half]);
  end

  ib_ram_1r1w #(
      .DEPTH(HALF_MAX),
      .WIDTH(HALVES * NRG_W)
  ) u_acc (
      .clk(clk),
      .wr_en(valid_s6_q && !side_s6_q.slot_last),
      .wr_addr(side_s6_q.pair),
      .wr_data(total_s6),
      .rd_en(valid_s4_q && !side_s4_q.slot_first),
      .rd_addr(side_s4_q.pair),
      .rd_data(acc_rd_data)
  );

  always_comb begin
    nrg_wr_en = '0;
    nrg_wr_en[side_s6_q.pair[0]] = valid_s6_q && side_s6_q.slot_last;
  end

  assign nrg_wr_addr    = {side_s6_q.pair[PAIR_W-1:1], side_s6_q.buffer};
  assign nrg_wr_data    = total_s6;
  assign frame_done     = valid_s6_q && side_s6_q.frame_last;
  assign frame_done_buf = side_s6_q.buffer;

endmodule
