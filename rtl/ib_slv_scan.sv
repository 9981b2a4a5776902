// Job requests of the solver, the scan walk and its credits.
module ib_slv_scan
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned GROUP_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    // CONTROL
    input logic             ctrl_slv_start,
    input logic             ctrl_slv_abort,
    input logic             ctrl_slv_scan_start,
    input logic [DIR_W-1:0] ctrl_slv_scan_last_dir,
    input logic             ctrl_slv_scan_stop,
    input logic             ctrl_slv_hold,
    input logic             scn_slv_credit,

    // SEQUENCER
    input  logic                 refresh_running,
    input  logic                 scan_running,
    input  logic                 refresh_take,
    input  logic                 scan_job,         // the sequencer runs a scan group
    input  logic                 scan_step,        // both chains took the scan step on offer
    input  logic                 scan_group_end,
    input  logic                 scan_end,
    input  logic [SLOT_WC_W-1:0] slot_last,
    output logic                 refresh_busy,
    output logic                 refresh_want,
    output logic                 refresh_latched,
    output logic                 refresh_latched_next,
    output logic                 scan_busy,
    output logic                 hold_want,
    output logic [  GROUP_W-1:0] scan_group,
    output logic [    DIR_W-1:0] scan_dir,
    output logic [SLOT_WC_W-1:0] scan_slot,
    output logic [    DIR_W-1:0] scan_dir_next,
    output logic [SLOT_WC_W-1:0] scan_slot_next,
    output logic [    DIR_W-1:0] scan_last_dir,
    output logic                 scan_steps_done,  // every step of the group offered
    output logic                 scan_last_step,
    output logic                 credits_ok_next,  // two credits in the next clock

    // TAKES AND RETIRES
    input logic [CHAINS-1:0] sgr_slv_take,
    input logic forward_offer,  // a take now is a forward row
    input logic [DIR_W-1:0] offer_dir,  // direction offered a clock ago
    input ib_sgr_row_t [CHAINS-1:0] sgr_slv_retire_row,
    output logic [CHAINS-1:0][DIR_W-1:0] retire_index  // beam, or direction of a scan
);

  localparam int unsigned CREDIT_W = $clog2(SCN_CREDITS + 1);

  // JOB REQUESTS
  // A refresh is latched until it can run and goes ahead of everything else.
  // A hold level is ignored after an abort until it falls.
  logic refresh_latched_q;
  logic scan_active_q;
  logic hold_blocked_q;
  logic scan_begin;

  assign refresh_busy = refresh_latched_q || refresh_running;
  assign refresh_want = refresh_latched_q || (ctrl_slv_start && !refresh_busy);
  assign refresh_latched = refresh_latched_q;
  assign scan_busy = scan_active_q || scan_running;
  assign hold_want = ctrl_slv_hold && !hold_blocked_q;
  assign scan_begin = ctrl_slv_scan_start && !scan_busy;
  assign refresh_latched_next = !ctrl_dp_clear && !ctrl_slv_abort && !refresh_take
      && (refresh_latched_q || (ctrl_slv_start && !refresh_busy));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_latched_q <= 1'b0;
      scan_active_q <= 1'b0;
      hold_blocked_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      refresh_latched_q <= 1'b0;
      scan_active_q <= 1'b0;
      hold_blocked_q <= 1'b0;
    end else begin
      refresh_latched_q <= refresh_latched_next;

      if (ctrl_slv_abort || ctrl_slv_scan_stop || scan_end) begin
        scan_active_q <= 1'b0;
      end else if (scan_begin) begin
        scan_active_q <= 1'b1;
      end

      if (ctrl_slv_abort && ctrl_slv_hold) begin
        hold_blocked_q <= 1'b1;
      end else if (!ctrl_slv_hold) begin
        hold_blocked_q <= 1'b0;
      end
    end
  end

  // SCAN WALK
  // The step (direction, slot) to offer next. It survives a refresh, so a
  // preempted group is loaded again and resumes here.
  logic [GROUP_W-1:0] scan_group_q;
  logic [DIR_W-1:0] scan_dir_q;
  logic [SLOT_WC_W-1:0] scan_slot_q;
  logic [DIR_W-1:0] scan_last_dir_q;
  logic scan_steps_done_q;
  logic [GROUP_W-1:0] scan_group_next;
  logic scan_steps_done_next;

  assign scan_group = scan_group_q;
  assign scan_dir = scan_dir_q;
  assign scan_slot = scan_slot_q;
  assign scan_last_dir = scan_last_dir_q;
  assign scan_steps_done = scan_steps_done_q;
  assign scan_last_step = scan_slot_q == slot_last && scan_dir_q == scan_last_dir_q;

  always_comb begin
    scan_group_next = scan_group_q;
    scan_dir_next = scan_dir_q;
    scan_slot_next = scan_slot_q;
    scan_steps_done_next = scan_steps_done_q;
    if (ctrl_dp_clear || scan_begin || scan_group_end) begin
      scan_group_next = (scan_group_end && !scan_begin) ? scan_group_q + GROUP_W'(1) : '0;
      scan_dir_next = '0;
      scan_slot_next = '0;
      scan_steps_done_next = 1'b0;
    end else if (scan_step) begin
      if (scan_slot_q != slot_last) begin
        scan_slot_next = scan_slot_q + SLOT_WC_W'(1);
      end else if (scan_dir_q == scan_last_dir_q) begin
        scan_steps_done_next = 1'b1;
      end else begin
        scan_slot_next = '0;
        scan_dir_next  = scan_dir_q + DIR_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_group_q <= '0;
      scan_dir_q <= '0;
      scan_slot_q <= '0;
      scan_steps_done_q <= 1'b0;
    end else begin
      scan_group_q <= scan_group_next;
      scan_dir_q <= scan_dir_next;
      scan_slot_q <= scan_slot_next;
      scan_steps_done_q <= scan_steps_done_next;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_begin) scan_last_dir_q <= ctrl_slv_scan_last_dir;
  end

  // CREDITS
  // Two credits go with every step, one per chain's result, and the scan
  // unit returns one for every result it has freed. A credit that comes back
  // after the next start would overfill the count, so it saturates.
  logic [CREDIT_W-1:0] credits_q;
  logic [CREDIT_W-1:0] credits_next;

  always_comb begin
    credits_next = credits_q;
    if (ctrl_dp_clear) begin
      credits_next = '0;
    end else if (scan_begin) begin
      credits_next = CREDIT_W'(SCN_CREDITS);
    end else if (scan_step) begin
      credits_next = credits_q - CREDIT_W'(CHAINS) + CREDIT_W'(scn_slv_credit);
    end else if (scn_slv_credit && credits_q != CREDIT_W'(SCN_CREDITS)) begin
      credits_next = credits_q + CREDIT_W'(1);
    end
  end

  assign credits_ok_next = credits_next >= CREDIT_W'(CHAINS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits_next;
    end
  end

  // RETIRED DIRECTIONS
  // A scan row carries its direction modulo the beam field. The rows of a
  // chain in flight span at most two directions, so the full direction is
  // the latest taken one that matches.
  logic [CHAINS-1:0][DIR_W-1:0] taken_dir_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_dir_q <= '0;
    end else begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        if (sgr_slv_take[chain] && forward_offer) taken_dir_q[chain] <= offer_dir;
      end
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_retire
    logic [BEAM_W-1:0] back_steps;

    assign back_steps = taken_dir_q[chain][BEAM_W-1:0] - sgr_slv_retire_row[chain].beam;
    assign retire_index[chain] = scan_job
        ? taken_dir_q[chain] - DIR_W'(back_steps) : DIR_W'(sgr_slv_retire_row[chain].beam);
  end

endmodule
