// Weight dump source: copies the weight words the engine reads.
module ib_dmp_weight
  import ib_pkg::*;
  import ib_axw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_job_clear,

    input  logic                  ctrl_dmp_wdump_start,
    input  logic     [JOB_AW-1:0] ctrl_dmp_wdump_base,
    // Only N, K and M size the dump.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ib_mode_t              ctrl_dmp_mode,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  arb_weight_done,
    output logic                  weight_busy,

    input logic                               bwe_wst_rd_en,
    input logic    [ WORD_AW-1:0]             bwe_wst_rd_addr,
    input logic    [    MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam,
    input ib_wgt_t [    MACS-1:0]             wst_bwe_rd_data,
    input logic    [BEAM_MAX-1:0]             wst_bwe_valid,

    output logic                         weight_arb_req_valid,
    input  logic                         arb_weight_req_ready,
    output ib_axw_job_t                  weight_arb_req,
    output logic                         weight_arb_data_valid,
    input  logic                         arb_weight_data_ready,
    output logic        [AXI_DATA_W-1:0] weight_arb_data
);

  localparam int unsigned WORD_BITS = MACS * $bits(ib_wgt_t);
  localparam int unsigned WORD_BEATS = WORD_BITS / AXI_DATA_W;
  localparam int unsigned BEAT_W = $clog2(WORD_BEATS);
  localparam int unsigned WCNT_W = WORD_AW + 1;  // words of a dump, up to WORDS_PER_BANK
  localparam int unsigned NM_W = NCNT_W + MCNT_W;
  localparam int unsigned BEAT_LOG2 = $clog2(AXI_DATA_W / $bits(ib_wgt_t));
  localparam int unsigned TAP_LAST = WST_RD_LAT - 1;

  // JOB
  logic active_q;
  logic req_q;
  logic [JOB_AW-1:0] base_q;
  logic [AXW_LEN_W-1:0] beats_q;
  logic [WCNT_W-1:0] words_q;
  logic [BEAT_W-1:0] last_end_q;  // last beat of the final word
  logic [NM_W-1:0] start_nm;
  logic [AXW_LEN_W-1:0] start_beats;
  logic [AXW_LEN_W-1:0] start_beats_less;

  // K N M / 4 beats, with K = 2^k_log2 and k_log2 at least KLOG_MIN
  assign start_nm = NM_W'(ctrl_dmp_mode.n_elem) * NM_W'(ctrl_dmp_mode.m_beams);
  assign start_beats = AXW_LEN_W'(start_nm) << (ctrl_dmp_mode.k_log2 - KLOG_W'(BEAT_LOG2));
  assign start_beats_less = start_beats - AXW_LEN_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      req_q <= 1'b0;
    end else if (ctrl_job_clear) begin
      active_q <= 1'b0;
      req_q <= 1'b0;
    end else if (ctrl_dmp_wdump_start) begin
      active_q <= 1'b1;
      req_q <= 1'b1;
    end else begin
      if (req_q && arb_weight_req_ready) begin
        req_q <= 1'b0;
      end
      if (arb_weight_done) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_dmp_wdump_start) begin
      base_q <= ctrl_dmp_wdump_base;
      beats_q <= start_beats;
      words_q <= WCNT_W'(start_beats_less >> BEAT_W) + WCNT_W'(1);
      last_end_q <= start_beats_less[BEAT_W-1:0];
    end
  end

  assign weight_busy = active_q;
  assign weight_arb_req_valid = req_q;
  assign weight_arb_req.addr = base_q;
  assign weight_arb_req.beats = beats_q;

  // ENGINE TAP
  // The engine samples each slot's valid flag in the read clock, so the
  // flags are taken there and travel beside the read until its data lands.
  logic [WST_RD_LAT-1:0] tap_q;
  logic [WORD_AW-1:0] tap_addr_q[WST_RD_LAT];
  logic [MACS-1:0] tap_zero_q[WST_RD_LAT];
  logic [MACS-1:0] tap_zero;

  always_comb begin
    for (int j = 0; j < MACS; j++) begin
      tap_zero[j] = !wst_bwe_valid[bwe_wst_rd_beam[j]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_q <= '0;
    end else if (ctrl_job_clear) begin
      tap_q <= '0;
    end else begin
      tap_q[0] <= bwe_wst_rd_en && active_q;
      for (int stage = 1; stage < WST_RD_LAT; stage++) begin
        tap_q[stage] <= tap_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bwe_wst_rd_en) begin
      tap_addr_q[0] <= bwe_wst_rd_addr;
      tap_zero_q[0] <= tap_zero;
    end
    for (int stage = 1; stage < WST_RD_LAT; stage++) begin
      if (tap_q[stage-1]) begin
        tap_addr_q[stage] <= tap_addr_q[stage-1];
        tap_zero_q[stage] <= tap_zero_q[stage-1];
      end
    end
  end

  // WORD BUFFER
  // One word is enough for a word a frame, and the buffer shifts a beat down
  // on every take, so the job data comes straight from flops.
  logic [WCNT_W-1:0] next_q;  // next word to copy
  logic [WORD_BEATS-1:0][AXI_DATA_W-1:0] buf_q;
  logic buf_valid_q;
  logic [BEAT_W-1:0] buf_beat_q;
  logic [BEAT_W-1:0] buf_end_q;
  ib_wgt_t [MACS-1:0] tap_word;
  logic take;
  logic room;
  logic capture;

  always_comb begin
    for (int j = 0; j < MACS; j++) begin
      tap_word[j] = tap_zero_q[TAP_LAST][j] ? '0 : wst_bwe_rd_data[j];
    end
  end

  assign take = buf_valid_q && arb_weight_data_ready;
  assign room = !buf_valid_q || (take && buf_beat_q == buf_end_q);
  assign capture = tap_q[TAP_LAST] && active_q && next_q != words_q && room
      && tap_addr_q[TAP_LAST] == next_q[WORD_AW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
      buf_valid_q <= 1'b0;
      buf_beat_q <= '0;
      buf_end_q <= '0;
    end else if (ctrl_job_clear || ctrl_dmp_wdump_start) begin
      next_q <= '0;
      buf_valid_q <= 1'b0;
      buf_beat_q <= '0;
      buf_end_q <= '0;
    end else if (capture) begin
      next_q <= next_q + WCNT_W'(1);
      buf_valid_q <= 1'b1;
      buf_beat_q <= '0;
      buf_end_q <= (next_q == words_q - WCNT_W'(1)) ? last_end_q : '1;
    end else if (take) begin
      buf_valid_q <= buf_beat_q != buf_end_q;
      buf_beat_q  <= buf_beat_q + BEAT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      buf_q <= tap_word;
    end else if (take) begin
      for (int beat = 0; beat < WORD_BEATS - 1; beat++) begin
        buf_q[beat] <= buf_q[beat+1];
      end
    end
  end

  assign weight_arb_data_valid = buf_valid_q;
  assign weight_arb_data = buf_q[0];

endmodule
