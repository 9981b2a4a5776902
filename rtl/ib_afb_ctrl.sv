// Analysis block scheduler: issues blocks back to back and forms every bank address.
module ib_afb_ctrl
  import ib_pkg::*;
#(
    parameter int unsigned HIST_DEPTH = 512,
    parameter int unsigned QUEUE_DEPTH = 64,
    localparam int unsigned BANKS = 2 * TAPS,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned HIST_AW = $clog2(HIST_DEPTH),
    localparam int unsigned COEF_AW = PROTO_AW - BANK_W
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    // BLOCK RELEASE
    input logic                  wr_ctl_push_s2,
    input ib_tag_t               wr_ctl_tag_s2,
    input logic    [ SLOT_W-1:0] wr_ctl_slot_s2,
    input logic    [  LANES-1:0] wr_ctl_lane_en_s2,
    input logic    [ KLOG_W-1:0] wr_ctl_k_log2_s2,
    input logic                  wr_ctl_tbl_sel_s2,
    input logic    [ BANK_W-1:0] wr_ctl_bank_s2,
    input logic    [ BANK_W-1:0] wr_ctl_age_s2,
    input logic    [HIST_AW-1:1] wr_ctl_base_s2,

    // HISTORY READ
    output logic [LANES-1:0]                   ctl_lane_rd_en_s2,
    output logic [BANKS-1:0][HIST_AW-1:1]      ctl_lane_rd_addr_s2,
    output logic [LANES-1:0][  BANKS-1:0][1:0] ctl_lane_take_s3,

    // COEFFICIENT READ
    output logic                          ctl_coef_rd_en_s2,
    output logic                          ctl_coef_tbl_s2,
    output logic [BANKS-1:0][COEF_AW-1:0] ctl_coef_rd_addr_s2,
    output logic                          ctl_coef_tbl_s3,
    output logic [BANKS-1:0][ BANK_W-1:0] ctl_coef_sel_s3,

    // BLOCK OUTPUT SIDEBAND
    output logic    afb_fft_valid,
    output logic    afb_fft_first,
    output ib_blk_t afb_fft_blk
);

  localparam int unsigned OUT_STAGE = 10;

  // BLOCK QUEUE
  typedef struct packed {
    ib_tag_t            tag;
    logic [SLOT_W-1:0]  slot;
    logic [LANES-1:0]   lane_en;
    logic [KLOG_W-1:0]  k_log2;
    logic               tbl_sel;
    logic [BANK_W-1:0]  bank;
    logic [BANK_W-1:0]  age;
    logic [HIST_AW-1:1] base;
  } desc_t;

  desc_t queue_in;
  desc_t queue_out;
  logic queue_out_valid;
  logic queue_pop;

  // The queue holds the worst backlog of any mode sequence, so nothing here
  // reads its full flag or count. The checker does.
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_in = '{
          tag: wr_ctl_tag_s2,
          slot: wr_ctl_slot_s2,
          lane_en: wr_ctl_lane_en_s2,
          k_log2: wr_ctl_k_log2_s2,
          tbl_sel: wr_ctl_tbl_sel_s2,
          bank: wr_ctl_bank_s2,
          age: wr_ctl_age_s2,
          base: wr_ctl_base_s2
      };

  ib_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_dp_clear),
      .in_valid(wr_ctl_push_s2),
      .in_ready(queue_in_ready),
      .in_data(queue_in),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data(queue_out),
      .count(queue_count)
  );

  // ISSUE
  // The next block loads on the last beat of the current one, so blocks
  // follow each other without a bubble at full load.
  typedef struct packed {
    ib_tag_t           tag;
    logic [SLOT_W-1:0] slot;
    logic [LANES-1:0]  lane_en;
    logic [KLOG_W-1:0] k_log2;
    logic              tbl_sel;
    logic [BANK_W-1:0] bank;
    logic [BANK_W-1:0] age;
  } block_t;

  logic active_s1;
  block_t desc_s1;
  logic [PAIR_W-1:0] beat_s1;
  logic last_beat_s1;
  logic [HIST_AW-1:1] rbase_q[BANKS];

  assign last_beat_s1 = beat_s1 == PAIR_W'((HALF_MAX - 1) >> (KLOG_W'(KLOG_MAX) - desc_s1.k_log2));
  assign queue_pop = queue_out_valid && (!active_s1 || last_beat_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_s1 <= 1'b0;
      beat_s1   <= '0;
    end else if (ctrl_dp_clear) begin
      active_s1 <= 1'b0;
      beat_s1   <= '0;
    end else if (queue_pop) begin
      active_s1 <= 1'b1;
      beat_s1   <= '0;
    end else if (active_s1 && last_beat_s1) begin
      active_s1 <= 1'b0;
    end else if (active_s1) begin
      beat_s1 <= beat_s1 + PAIR_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      desc_s1 <= '{
          tag: queue_out.tag,
          slot: queue_out.slot,
          lane_en: queue_out.lane_en,
          k_log2: queue_out.k_log2,
          tbl_sel: queue_out.tbl_sel,
          bank: queue_out.bank,
          age: queue_out.age
      };
    end
  end

  // FRAME BASES
  // Each bank keeps the base of the newest frame it holds. A frame's first
  // block replaces its own bank's entry when it is issued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        rbase_q[bank] <= '0;
      end
    end else if (ctrl_dp_clear) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        rbase_q[bank] <= '0;
      end
    end else if (queue_pop && queue_out.tag.sof) begin
      rbase_q[queue_out.bank] <= queue_out.base;
    end
  end

  // BANK ADDRESSES
  logic [BANK_W-1:0] pbank_s1;
  logic [HIST_AW-1:1] row_offset_s1;
  logic [1:0] rotate_s1;
  logic [BANKS-1:0][HIST_AW-1:1] hist_addr;
  logic [BANKS-1:0] gate;
  logic [BANKS-1:0][BANK_W-1:0] coef_sel;
  logic [BANKS-1:0][COEF_AW-1:0] coef_addr;

  function automatic logic [BANK_W-1:0] rotl(input logic [BANK_W-1:0] value,
                                             input logic [1:0] amount);
    rotl = (value << amount) | (value >> (BANK_W'(BANK_W) - BANK_W'(amount)));
  endfunction

  function automatic logic [BANK_W-1:0] rotr(input logic [BANK_W-1:0] value,
                                             input logic [1:0] amount);
    rotr = (value >> amount) | (value << (BANK_W'(BANK_W) - BANK_W'(amount)));
  endfunction

  assign pbank_s1 = BANK_W'(beat_s1[PAIR_W-1:PLOW_W]);
  assign row_offset_s1 = ((HIST_AW - 1)'(desc_s1.slot) << (desc_s1.k_log2 - KLOG_W'(2))) |
      (HIST_AW - 1)'(beat_s1[PAIR_W-1:1]);
  assign rotate_s1 = 2'(desc_s1.k_log2 - KLOG_W'(KLOG_MIN));

  // Bank b holds the frame d = (bank - b) mod 16 frames older, which is
  // branch q = 15 - d of the window. Frames older than the mode read zero.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [BANK_W-1:0] distance;
      logic [BANK_W-1:0] branch;
      distance = desc_s1.bank - BANK_W'(bank);
      branch = ~distance;
      hist_addr[bank] = rbase_q[bank] + row_offset_s1;
      gate[bank] = distance > desc_s1.age;
      coef_sel[bank] = pbank_s1 ^ rotl(branch, rotate_s1);
    end
  end

  // Coefficient j = p + qD sits in bank {j6, j5^j9, j4^j8, j3^j7} at word
  // {j9:7, j2:0}. The 16 branches of a beat then hit 16 distinct banks at
  // every K, and the host loads a table without knowing the K that reads it.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [BANK_W-1:0] branch;
      logic [PHIGH_W-1:0] upper;
      branch = rotr(BANK_W'(bank) ^ pbank_s1, rotate_s1);
      upper = PHIGH_W'(branch >> (KLOG_W'(PHIGH_LSB + 1) - desc_s1.k_log2));
      coef_addr[bank] = {upper, beat_s1[PLOW_W-1:0]};
    end
  end

  logic [BANKS-1:0] gate_s2;
  logic [BANKS-1:0][BANK_W-1:0] coef_sel_s2;
  logic [LANES-1:0][1:0] take_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_lane_rd_en_s2 <= '0;
      ctl_coef_rd_en_s2 <= 1'b0;
    end else if (ctrl_dp_clear) begin
      ctl_lane_rd_en_s2 <= '0;
      ctl_coef_rd_en_s2 <= 1'b0;
    end else begin
      ctl_lane_rd_en_s2 <= active_s1 ? desc_s1.lane_en : '0;
      ctl_coef_rd_en_s2 <= active_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (active_s1) begin
      ctl_lane_rd_addr_s2 <= hist_addr;
      ctl_coef_rd_addr_s2 <= coef_addr;
      ctl_coef_tbl_s2     <= desc_s1.tbl_sel;
      gate_s2             <= gate;
      coef_sel_s2         <= coef_sel;
    end
  end

  // SAMPLE SELECT
  // Each lane gets its own select flops, so one drives the 32 bits of one bank
  // in one lane. An idle lane takes neither sample and reads zero.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      take_s2[lane] <= (active_s1 && desc_s1.lane_en[lane]) ? {beat_s1[0], !beat_s1[0]} : 2'b00;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        ctl_lane_take_s3[lane][bank] <= gate_s2[bank] ? 2'b00 : take_s2[lane];
      end
    end
    ctl_coef_sel_s3 <= coef_sel_s2;
    ctl_coef_tbl_s3 <= ctl_coef_tbl_s2;
  end

  // SIDEBAND PIPELINE
  logic [OUT_STAGE:2] valid_pipe;
  logic [OUT_STAGE:2] first_pipe;
  ib_blk_t blk_pipe[OUT_STAGE:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else if (ctrl_dp_clear) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[OUT_STAGE-1:2], active_s1};
    end
  end

  always_ff @(posedge clk) begin
    first_pipe  <= {first_pipe[OUT_STAGE-1:2], beat_s1 == '0};
    blk_pipe[2] <= '{tag: desc_s1.tag, slot: desc_s1.slot, lane_en: desc_s1.lane_en};
    for (int stage = 3; stage <= OUT_STAGE; stage++) begin
      blk_pipe[stage] <= blk_pipe[stage-1];
    end
  end

  assign afb_fft_valid = valid_pipe[OUT_STAGE];
  assign afb_fft_first = valid_pipe[OUT_STAGE] && first_pipe[OUT_STAGE];
  assign afb_fft_blk   = blk_pipe[OUT_STAGE];

endmodule
