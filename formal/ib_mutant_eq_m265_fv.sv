// Two copies of ib_slv_values from reset, the second with the M265 reset value.
module ib_mutant_eq_m265_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned GROUP_W = 1,
    // Clocks after reset by which the extra item has left the VALUE_LAT + 1
    // value stages and the RCP_LAT + 1 reciprocal stages, with one to spare
    parameter int unsigned SETTLE = 16,
    localparam int unsigned AGE_W = $clog2(SETTLE + 1)
) (
    input logic clk,

    // SEQUENCER
    input logic                                  idle,
    input logic                                  stopping,
    input logic                                  hold,
    input logic       [    EPS_W-1:0]            eps,
    input logic       [  FLOOR_W-1:0]            floor,
    input logic       [   NCNT_W-1:0]            n_elem,
    input logic       [SLOT_WC_W-1:0]            slot_last,
    input logic                                  setup_issue,
    input logic                                  values_start,
    input logic       [  GROUP_W-1:0]            values_group,
    input logic       [SLOT_WC_W-1:0]            offer_slot,
    input logic       [   BEAM_W-1:0]            offer_beam,
    input logic                                  scan,
    input logic       [  GROUP_W-1:0]            group,
    input logic       [   CHAINS-1:0][DIR_W-1:0] retire_index,
    input logic                                  ctrl_dp_clear,

    // TRAINING ARRAY AND STATE STORE
    input ib_sgr_pf_t                              sgr_slv_rcp_value,
    input logic        [CHAINS-1:0]               sgr_slv_retire,
    input logic        [CHAINS-1:0][  CBIN_W-1:0] sgr_slv_retire_bin,
    input ib_sgr_row_t [CHAINS-1:0]               sgr_slv_retire_row,
    input ib_sgr_w_t   [CHAINS-1:0]               sgr_slv_retire_weight,
    input logic        [CHAINS-1:0][   EXP_W-1:0] tst_slv_exp,
    input logic        [CHAINS-1:0][ SGR_D_W-1:0] tst_slv_trace
);

  // RESET AND AGE
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  logic [AGE_W-1:0] age_q = '0;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    if (!start_q && age_q != AGE_W'(SETTLE)) age_q <= age_q + AGE_W'(1);
  end

  assign rst_n = !start_q;

  always_comb begin
    a_age : assert (age_q <= AGE_W'(SETTLE) && (!start_q || age_q == '0));
  end

  // SEQUENCER AFTER RESET
  // ib_slv resets into ST_IDLE and its first edge can at most move it to
  // ST_DRAIN, so idle holds for the first two clocks. Rows are taken only in
  // ST_LOAD, after the 1/N answer and the values of a group, so no forward
  // row retires under the hold while the extra item is in flight.
  always_comb begin
    if (start_q || age_q < AGE_W'(2)) begin
      assume (idle);
    end
    if (age_q < AGE_W'(SETTLE)) begin
      assume (!hold || sgr_slv_retire == '0);
    end
  end

  // COPIES
  logic rn_done_gold, rn_done_mutant;
  logic values_done_gold, values_done_mutant;
  logic values_quiet_gold, values_quiet_mutant;
  logic recip_idle_gold, recip_idle_mutant;
  ib_sgr_w_t [CHAINS-1:0] offer_w0_gold, offer_w0_mutant;
  ib_sgr_pf_t [CHAINS-1:0] offer_r_gold, offer_r_mutant;
  ib_sgr_pf_t rcp_value_gold, rcp_value_mutant;
  logic [CBIN_W-1:0] tst_bin_gold, tst_bin_mutant;
  logic scn_valid_gold, scn_valid_mutant;
  ib_scn_res_t scn_res_gold, scn_res_mutant;

  ib_slv_values #(
      .GROUP_W(GROUP_W)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .idle(idle),
      .stopping(stopping),
      .hold(hold),
      .eps(eps),
      .floor(floor),
      .n_elem(n_elem),
      .slot_last(slot_last),
      .setup_issue(setup_issue),
      .values_start(values_start),
      .values_group(values_group),
      .offer_slot(offer_slot),
      .offer_beam(offer_beam),
      .scan(scan),
      .group(group),
      .retire_index(retire_index),
      .rn_done(rn_done_gold),
      .values_done(values_done_gold),
      .values_quiet(values_quiet_gold),
      .recip_idle(recip_idle_gold),
      .offer_w0(offer_w0_gold),
      .offer_r(offer_r_gold),
      .slv_sgr_rcp_value(rcp_value_gold),
      .sgr_slv_rcp_value(sgr_slv_rcp_value),
      .sgr_slv_retire(sgr_slv_retire),
      .sgr_slv_retire_bin(sgr_slv_retire_bin),
      .sgr_slv_retire_row(sgr_slv_retire_row),
      .sgr_slv_retire_weight(sgr_slv_retire_weight),
      .slv_tst_bin(tst_bin_gold),
      .tst_slv_exp(tst_slv_exp),
      .tst_slv_trace(tst_slv_trace),
      .slv_scn_valid(scn_valid_gold),
      .slv_scn_res(scn_res_gold)
  );

  ib_slv_values #(
      .GROUP_W(GROUP_W)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .idle(idle),
      .stopping(stopping),
      .hold(hold),
      .eps(eps),
      .floor(floor),
      .n_elem(n_elem),
      .slot_last(slot_last),
      .setup_issue(setup_issue),
      .values_start(values_start),
      .values_group(values_group),
      .offer_slot(offer_slot),
      .offer_beam(offer_beam),
      .scan(scan),
      .group(group),
      .retire_index(retire_index),
      .rn_done(rn_done_mutant),
      .values_done(values_done_mutant),
      .values_quiet(values_quiet_mutant),
      .recip_idle(recip_idle_mutant),
      .offer_w0(offer_w0_mutant),
      .offer_r(offer_r_mutant),
      .slv_sgr_rcp_value(rcp_value_mutant),
      .sgr_slv_rcp_value(sgr_slv_rcp_value),
      .sgr_slv_retire(sgr_slv_retire),
      .sgr_slv_retire_bin(sgr_slv_retire_bin),
      .sgr_slv_retire_row(sgr_slv_retire_row),
      .sgr_slv_retire_weight(sgr_slv_retire_weight),
      .slv_tst_bin(tst_bin_mutant),
      .tst_slv_exp(tst_slv_exp),
      .tst_slv_trace(tst_slv_trace),
      .slv_scn_valid(scn_valid_mutant),
      .slv_scn_res(scn_res_mutant)
  );

  // OUTPUTS
  // The sequencer's handshakes agree in every clock. The quiet and idle
  // flags, which only gate the ends of a stop or a scan group, agree once
  // the extra item has left.
  always_comb begin
    if (!start_q) begin
      a_rn_done : assert (rn_done_gold == rn_done_mutant);
      a_values_done : assert (values_done_gold == values_done_mutant);
      a_tst_bin : assert (tst_bin_gold == tst_bin_mutant);
      a_scn_valid : assert (scn_valid_gold == scn_valid_mutant);
    end
    if (age_q == AGE_W'(SETTLE)) begin
      a_values_quiet : assert (values_quiet_gold == values_quiet_mutant);
      a_recip_idle : assert (recip_idle_gold == recip_idle_mutant);
    end
  end

  // EXTRA ITEM
  // Its only reciprocal answer is a w0 of item 0, and it comes before the
  // first w0 of any group, which writes item 0 again before values_done.
  localparam logic [1:0] W0 = 2'd1;  // RCP_W0 of ib_slv_values

  logic w0_done_gold;
  logic w0_done_mutant;
  // verilator lint_off PROCASSINIT
  logic w0_seen_q = 1'b0;
  // verilator lint_on PROCASSINIT

  assign w0_done_gold = u_gold.rcp_done && u_gold.rcp_kind_q[RCP_LAT] == W0;
  assign w0_done_mutant = u_mutant.rcp_done && u_mutant.rcp_kind_q[RCP_LAT] == W0;

  always_ff @(posedge clk) begin
    if (!start_q && w0_done_gold) w0_seen_q <= 1'b1;
  end

  always_comb begin
    if (!start_q && w0_done_mutant != w0_done_gold) begin
      a_extra_item : assert (w0_done_mutant && u_mutant.rcp_tag_q[RCP_LAT] == '0 && !w0_seen_q
          && age_q < AGE_W'(SETTLE));
    end
  end

  // WALK STATE
  // From SETTLE on, the walk and both valid pipelines match. Their next state
  // depends only on themselves, the inputs and the r queue counts, so the
  // match holds in every later clock.
  always_comb begin
    if (age_q == AGE_W'(SETTLE)) begin
      a_run : assert (u_gold.values_run_q == u_mutant.values_run_q);
      a_item : assert (u_gold.item_q == u_mutant.item_q);
      a_done : assert (u_gold.values_done_q == u_mutant.values_done_q);
      a_group : assert (u_gold.values_group_q == u_mutant.values_group_q);
      a_value_valid : assert (u_gold.value_valid_q == u_mutant.value_valid_q);
      a_rcp_valid : assert (u_gold.rcp_valid_q == u_mutant.rcp_valid_q);
      a_r0_count : assert (u_gold.g_r[0].u_r.count_q == u_mutant.g_r[0].u_r.count_q);
      a_r1_count : assert (u_gold.g_r[1].u_r.count_q == u_mutant.g_r[1].u_r.count_q);
      for (int stage = 0; stage <= 5; stage++) begin
        assert (u_gold.value_item_q[stage] == u_mutant.value_item_q[stage]);
      end
      for (int stage = 0; stage <= RCP_LAT; stage++) begin
        assert (u_gold.rcp_kind_q[stage] == u_mutant.rcp_kind_q[stage]);
        if (u_gold.rcp_valid_q[stage] && u_gold.rcp_kind_q[stage] == W0) begin
          assert (u_gold.rcp_tag_q[stage] == u_mutant.rcp_tag_q[stage]);
        end
      end
    end
  end

endmodule
