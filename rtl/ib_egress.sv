// Egress: output sample beats to four 64-bit AXI4-Stream lanes.
module ib_egress
  import ib_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          ctrl_dp_hold,
    input  logic                          ctrl_dp_clear,
    input  ib_mode_t [         1:0]       ctrl_mode,
    input  logic                          sfb_egr_valid,
    input  ib_osm_t                       sfb_egr_beat,
    input  ib_out_t  [BEAM_MAX-1:0]       sfb_egr_data,
    output logic     [   LANES-1:0]       tx_tvalid,
    input  logic     [   LANES-1:0]       tx_tready,
    output logic     [   LANES-1:0][63:0] tx_tdata,
    output logic     [   LANES-1:0][ 7:0] tx_tkeep,
    output logic     [   LANES-1:0]       tx_tuser,
    output logic                          egr_ctrl_quiet,
    output logic                          egr_ctrl_sof,
    output logic                          egr_ctrl_gen,
    output logic     [   LANES-1:0]       egr_ctrl_drop
);

  localparam int unsigned LANE_DEPTH = 64;

  typedef struct packed {
    logic    sof;
    logic    upper;  // beam e + 4 is present
    ib_out_t beam_upper;
    ib_out_t beam_lower;
  } entry_t;

  // LANES
  logic [MCNT_W-1:0] m_beams;

  assign m_beams = ctrl_mode[sfb_egr_beat.gen].m_beams;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic active;
    entry_t entry_in;
    entry_t entry_out;

    // Occupancy is read by the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(LANE_DEPTH+1)-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign active = MCNT_W'(lane) < m_beams;
    assign entry_in.sof = sfb_egr_beat.sof;
    if (lane + LANES < BEAM_MAX) begin : g_upper
      assign entry_in.upper = MCNT_W'(lane + LANES) < m_beams;
      assign entry_in.beam_upper = entry_in.upper ? sfb_egr_data[lane+LANES] : '0;
    end else begin : g_no_upper
      assign entry_in.upper = 1'b0;
      assign entry_in.beam_upper = '0;
    end
    assign entry_in.beam_lower = sfb_egr_data[lane];

    ib_egress_lane #(
        .WIDTH ($bits(entry_t)),
        .DEPTH (LANE_DEPTH),
        .FLAG_W($bits(entry_t) - 2 * $bits(ib_out_t))
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .clear(ctrl_dp_clear),
        .hold(ctrl_dp_hold),
        .in_valid(sfb_egr_valid && active),
        .in_data(entry_in),
        .drop(egr_ctrl_drop[lane]),
        .count(count),
        .out_valid(tx_tvalid[lane]),
        .out_ready(tx_tready[lane]),
        .out_data(entry_out)
    );

    assign tx_tdata[lane] = {entry_out.beam_upper, entry_out.beam_lower};
    assign tx_tkeep[lane] = {{4{entry_out.upper}}, 4'hF};
    assign tx_tuser[lane] = entry_out.sof;
  end

  // CONTROL
  // The first sample of a frame is reported as it arrives, so a stalled sink
  // never delays a mode change.
  assign egr_ctrl_quiet = tx_tvalid == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_ctrl_sof <= 1'b0;
      egr_ctrl_gen <= 1'b0;
    end else if (ctrl_dp_clear) begin
      egr_ctrl_sof <= 1'b0;
    end else begin
      egr_ctrl_sof <= sfb_egr_valid && sfb_egr_beat.sof;
      if (sfb_egr_valid && sfb_egr_beat.sof) begin
        egr_ctrl_gen <= sfb_egr_beat.gen;
      end
    end
  end

endmodule
