// Frame table select of ib_afb_wr against mutant M095, which sets it on a clear.
module ib_mutant_m095_wr_fv
  import ib_pkg::*;
#(
    localparam int unsigned HIST_DEPTH = 512,
    localparam int unsigned BANKS = 2 * TAPS,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned HIST_AW = $clog2(HIST_DEPTH)
) (
    input logic clk,
    input logic free_rst_n,
    input logic ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,
    input logic ing_afb_valid,
    input ib_col_t ing_afb_col,
    input ib_in_t [LANES-1:0] ing_afb_data
);

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] wr_lane_en_s2;
  logic [BANKS-1:0] wr_lane_bank_s2;
  logic [HIST_AW-1:1] wr_lane_addr_s2;
  ib_in_t [LANES-1:0][1:0] wr_lane_data_s2;
  logic wr_ctl_push_s2;
  ib_tag_t wr_ctl_tag_s2;
  logic [SLOT_W-1:0] wr_ctl_slot_s2;
  logic [LANES-1:0] wr_ctl_lane_en_s2;
  logic [KLOG_W-1:0] wr_ctl_k_log2_s2;
  logic wr_ctl_tbl_sel_s2;
  logic [BANK_W-1:0] wr_ctl_bank_s2;
  logic [BANK_W-1:0] wr_ctl_age_s2;
  logic [HIST_AW-1:1] wr_ctl_base_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_afb_wr #(.HIST_DEPTH(HIST_DEPTH)) u_wr (.*);

  // MUTANT SELECT
  // The two forms hold different selects from a clear up to the next frame
  // start, which loads the mode's select into both. The clear wins over a
  // start in the same clock.
  logic differ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      differ_q <= 1'b1;
    end else if (u_wr.frame_start) begin
      differ_q <= 1'b0;
    end
  end

  // READER
  // The register is read only into the release descriptor, on an accept
  // that is not a frame start.
  always_comb begin
    if (differ_q) begin
      a_m095_started : assert (!u_wr.started_q);
      a_m095_read : assert (!(u_wr.accept && !u_wr.frame_start));
    end
  end

endmodule
