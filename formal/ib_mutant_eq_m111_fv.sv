// Bin start step of the beam-weighting engine against mutant M111, which drops the top bit of step_s1.
module ib_mutant_eq_m111_fv
  import ib_pkg::*;
  import ib_bwe_pkg::*;
(
    input logic clk,
    input logic free_rst_n,
    input logic ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,
    input logic ctn_bwe_valid,
    input ib_ctb_t ctn_bwe_beat,
    input ib_pair_t [LANES-1:0] ctn_bwe_data,
    input ib_wgt_t [MACS-1:0] wst_bwe_rd_data,
    input logic [BEAM_MAX-1:0] wst_bwe_valid
);

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  logic [1:0] age_q = '0;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // The mode registers have no reset and hold the field of any mode from
  // the third clock on.
  always_ff @(posedge clk) begin
    if (age_q != 2'd3) age_q <= age_q + 2'd1;
  end

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  logic bwe_wst_rd_en;
  logic [WORD_AW-1:0] bwe_wst_rd_addr;
  logic [MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam;
  logic bwe_wst_frame;
  logic bwe_wst_commit;
  logic bwe_wst_mode_change;
  logic bwe_sfb_valid;
  ib_bpr_t bwe_sfb_beat;
  ib_pair_t [BEAM_MAX-1:0] bwe_sfb_data;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_bwe u_bwe (.*);

  // FIELD VALUE
  // The carry step (32 div MN + 1) N is at most 48 over the legal modes, and
  // a count out of range decodes as 32 div MN = 0, so the step is then N.
  // The top bit of the 7-bit field is clear for every mode field.
  always_comb begin
    if (age_q >= 2'd2) begin
      a_m111_gen0 : assert (!u_bwe.geom[0].step_s1[PTR_W-1]);
      a_m111_gen1 : assert (!u_bwe.geom[1].step_s1[PTR_W-1]);
    end
  end

  // READER
  // The step is read only into the next slot positions, which are used only
  // on an issue. No issue comes before the third clock.
  always_comb begin
    if (u_bwe.iss_go) begin
      a_m111_read : assert (!u_bwe.iss_step_s1[PTR_W-1]);
    end
  end

endmodule
