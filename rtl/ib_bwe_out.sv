// Beam output queue that regroups finished outputs into bin pairs.
module ib_bwe_out
  import ib_pkg::*;
  import ib_bwe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input ib_mode_t [1:0] ctrl_mode,

    input logic frame_valid,
    input logic frame_gen,
    input logic frame_commit,
    input logic frame_rot,

    input logic              in_valid,
    input logic   [ZOUT-1:0] in_mask,
    input ib_dp_t [ZOUT-1:0] in_data,

    output logic                    bwe_sfb_valid,
    output ib_bpr_t                 bwe_sfb_beat,
    output ib_pair_t [BEAM_MAX-1:0] bwe_sfb_data
);

  localparam int unsigned ZBANK_AW = $clog2(ZOUT);
  localparam int unsigned ZLANE_AW = $clog2(ZHALF);

  // FRAME QUEUE
  // A frame needs at least one clock per pair at the output, so fewer than
  // FRAMES frames are ever between issue and output. The checker watches
  // the ready.
  typedef struct packed {
    logic gen;
    logic commit;
    logic rot;
  } frame_t;

  logic   out_frame_valid;
  logic   out_frame_pop;
  frame_t in_frame;
  frame_t out_tag;

  assign in_frame.gen = frame_gen;
  assign in_frame.commit = frame_commit;
  assign in_frame.rot = frame_rot;

  /* verilator lint_off PINCONNECTEMPTY */
  ib_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(FRAMES)
  ) u_frame_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(frame_valid),
      .in_ready(),
      .in_data(in_frame),
      .out_valid(out_frame_valid),
      .out_ready(out_frame_pop),
      .out_data(out_tag),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUT RING
  // Outputs arrive in walk order (q M + b), so a pair is 2M neighbours. Entry
  // t sits in bank t mod ZOUT, so a word's outputs and a pair's reads each
  // touch a bank at most once. The upper group of a word follows the lower.
  ib_dp_t [ZROWS-1:0][ZOUT-1:0] zring_q;
  logic [ZPTR_W-1:0] zr_wr_q;
  logic [ZPTR_W-1:0] zr_rd_q;
  logic [ZBANK_AW:0] low_count;
  logic [ZBANK_AW:0] in_count;
  logic [ZLANE_AW-1:0] high_shift;
  ib_dp_t [ZOUT-1:0] low_rot;
  ib_dp_t [ZOUT-1:0] high_rot;

  always_comb begin
    low_count = '0;
    in_count  = '0;
    for (int k = 0; k < ZOUT; k++) begin
      if (k < ZHALF) begin
        low_count = low_count + (ZBANK_AW + 1)'(in_mask[k]);
      end
      in_count = in_count + (ZBANK_AW + 1)'(in_mask[k]);
    end
  end

  assign high_shift = zr_wr_q[ZLANE_AW-1:0] + low_count[ZLANE_AW-1:0];

  // Row of bank b among the ZOUT positions from base on
  function automatic logic [ZRING_AW-ZBANK_AW-1:0] zring_row(input logic [ZRING_AW-1:0] base,
                                                             input logic [ZBANK_AW-1:0] bank);
    return base[ZRING_AW-1:ZBANK_AW] + (ZRING_AW - ZBANK_AW)'(bank < base[ZBANK_AW-1:0]);
  endfunction

  always_comb begin
    for (int b = 0; b < ZOUT; b++) begin
      logic [ZLANE_AW-1:0] low_lane;
      logic [ZLANE_AW-1:0] high_lane;
      low_lane = ZLANE_AW'(b) - zr_wr_q[ZLANE_AW-1:0];
      high_lane = ZLANE_AW'(b) - high_shift;
      low_rot[b] = in_data[low_lane];
      high_rot[b] = in_data[ZHALF+int'(high_lane)];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int b = 0; b < ZOUT; b++) begin
        logic [ZBANK_AW-1:0] offset;
        offset = ZBANK_AW'(b) - zr_wr_q[ZBANK_AW-1:0];
        if ({1'b0, offset} < in_count) begin
          zring_q[zring_row(zr_wr_q[ZRING_AW-1:0], ZBANK_AW'(b))][b] <= {1'b0, offset} < low_count ?
              low_rot[b] : high_rot[b];
        end
      end
    end
  end

  // MODE COPY
  // The mode entry of a frame's generation was written long before the frame
  // reached the engine, so a copy a clock late is read, away from the late
  // arrival of ctrl_mode.
  logic [1:0][MCNT_W-1:0] mode_m_q;
  logic [1:0][KLOG_W-1:0] mode_k_log2_q;

  always_ff @(posedge clk) begin
    for (int gen = 0; gen < 2; gen++) begin
      mode_m_q[gen] <= ctrl_mode[gen].m_beams;
      mode_k_log2_q[gen] <= ctrl_mode[gen].k_log2;
    end
  end

  // PAIR SELECT
  logic [MCNT_W-1:0] out_m;
  logic [PAIR_W-1:0] out_last_pair;
  logic [PAIR_W-1:0] out_pair_q;
  logic out_go;
  ib_dp_t [ZOUT-1:0] bank_rd;
  ib_dp_t [ZOUT-1:0] window;
  ib_pair_t [BEAM_MAX-1:0] out_data;

  assign out_m = mode_m_q[out_tag.gen];
  assign out_last_pair = PAIR_W'((8'd1 << (mode_k_log2_q[out_tag.gen] - 1'b1)) - 1'b1);
  assign out_go = out_frame_valid && ZPTR_W'(zr_wr_q - zr_rd_q) >= ZPTR_W'({out_m, 1'b0});
  assign out_frame_pop = out_go && out_pair_q == out_last_pair;

  always_comb begin
    for (int b = 0; b < ZOUT; b++) begin
      bank_rd[b] = zring_q[zring_row(zr_rd_q[ZRING_AW-1:0], ZBANK_AW'(b))][b];
    end
    for (int i = 0; i < ZOUT; i++) begin
      window[i] = bank_rd[ZBANK_AW'(zr_rd_q[ZBANK_AW-1:0]+ZBANK_AW'(i))];
    end
    for (int b = 0; b < BEAM_MAX; b++) begin
      out_data[b] = '0;
      if (MCNT_W'(b) < out_m) begin
        out_data[b][0] = window[b];
        out_data[b][1] = window[ZBANK_AW'(b)+ZBANK_AW'(out_m)];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zr_wr_q <= '0;
      zr_rd_q <= '0;
      out_pair_q <= '0;
      bwe_sfb_valid <= 1'b0;
    end else if (clear) begin
      zr_wr_q <= '0;
      zr_rd_q <= '0;
      out_pair_q <= '0;
      bwe_sfb_valid <= 1'b0;
    end else begin
      if (in_valid) begin
        zr_wr_q <= zr_wr_q + ZPTR_W'(in_count);
      end
      if (out_go) begin
        zr_rd_q <= zr_rd_q + ZPTR_W'({out_m, 1'b0});
        out_pair_q <= out_frame_pop ? '0 : out_pair_q + 1'b1;
      end
      bwe_sfb_valid <= out_go;
    end
  end

  always_ff @(posedge clk) begin
    if (out_go) begin
      bwe_sfb_beat.tag.sof <= out_pair_q == '0;
      bwe_sfb_beat.tag.gen <= out_tag.gen;
      bwe_sfb_beat.tag.commit <= out_tag.commit;
      bwe_sfb_beat.tag.rot <= out_tag.rot;
      bwe_sfb_beat.pair <= out_pair_q;
      bwe_sfb_beat.last <= out_frame_pop;
      bwe_sfb_data <= out_data;
    end
  end

endmodule
