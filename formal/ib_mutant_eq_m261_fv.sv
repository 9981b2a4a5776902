// Scan last-direction register of ib_slv against mutant M261, which loads it in every clock but the start.
module ib_mutant_eq_m261_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic free_rst_n,
    input logic ctrl_dp_clear,
    input logic ctrl_slv_start,
    input logic [BEAM_MAX-1:0] ctrl_slv_beams,
    input logic ctrl_slv_abort,
    input logic [EPS_W-1:0] ctrl_slv_eps,
    input logic [FLOOR_W-1:0] ctrl_slv_floor,
    input logic ctrl_slv_scan_start,
    input logic [DIR_W-1:0] ctrl_slv_scan_last_dir,
    input logic ctrl_slv_scan_stop,
    input logic ctrl_slv_hold,
    input logic ctrl_slv_gen,
    input logic trn_slv_early,
    input logic trn_slv_gen_valid,
    input logic trn_slv_gen,
    input ib_sgr_pf_t sgr_slv_rcp_value,
    input logic [CHAINS-1:0] sgr_slv_take,
    input logic [CHAINS-1:0] sgr_slv_rd_en,
    input logic [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem,
    input logic [CHAINS-1:0] sgr_slv_retire,
    input logic [CHAINS-1:0][CBIN_W-1:0] sgr_slv_retire_bin,
    input ib_sgr_row_t [CHAINS-1:0] sgr_slv_retire_row,
    input ib_sgr_w_t [CHAINS-1:0] sgr_slv_retire_weight,
    input logic [CHAINS-1:0] sgr_slv_result_valid,
    input ib_sgr_x_t [CHAINS-1:0] sgr_slv_result_data,
    input logic [NCNT_W-1:0] sgr_slv_n_elem,
    input logic [KLOG_W-1:0] sgr_slv_k_log2,
    input logic sgr_tst_idle,
    input logic sgr_tst_gen,
    input logic sgr_slv_settled,
    input logic [CHAINS-1:0][EXP_W-1:0] tst_slv_exp,
    input logic [CHAINS-1:0][SGR_D_W-1:0] tst_slv_trace,
    input logic stg_slv_valid,
    input ib_stg_t [CHAINS-1:0] stg_slv_a,
    input logic wst_slv_wr_ready,
    input logic scn_slv_credit
);

  localparam logic [3:0] IDLE = 4'd0;  // ST_IDLE of ib_slv
  localparam logic [3:0] DRAIN = 4'd1;  // ST_DRAIN of ib_slv
  localparam logic [3:0] SCAN = 4'd11;  // ST_SCAN of ib_slv
  localparam logic [3:0] HELD = 4'd13;  // ST_HELD of ib_slv, the last state
  localparam logic [1:0] SCAN_JOB = 2'd1;  // JOB_SCAN of ib_slv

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
  logic slv_ctrl_busy;
  logic slv_ctrl_done;
  logic slv_ctrl_scan_busy;
  logic slv_ctrl_scan_done;
  logic slv_ctrl_held;
  logic slv_trn_hold;
  logic slv_trn_mark;
  logic slv_sgr_hold;
  logic slv_sgr_back;
  logic [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail;
  ib_sgr_row_t [CHAINS-1:0] slv_sgr_row;
  ib_sgr_w_t [CHAINS-1:0] slv_sgr_weight;
  ib_sgr_x_t [CHAINS-1:0] slv_sgr_rd_data;
  ib_sgr_pf_t slv_sgr_rcp_value;
  logic [CBIN_W-1:0] slv_tst_bin;
  logic slv_stg_req_valid;
  ib_stg_req_t slv_stg_req;
  logic slv_wst_wr_valid;
  logic [BEAM_W-1:0] slv_wst_wr_beam;
  logic [BIN_W-1:0] slv_wst_wr_bin;
  logic [ELEM_W-1:0] slv_wst_wr_elem;
  ib_wgt_t slv_wst_wr_data;
  logic slv_wst_done;
  logic [BEAM_MAX-1:0] slv_wst_done_mask;
  logic slv_scn_valid;
  ib_scn_res_t slv_scn_res;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_slv u_slv (.*);

  // PREVIOUS CLOCK
  // verilator lint_off PROCASSINIT
  logic past_valid_q = 1'b0;
  // verilator lint_on PROCASSINIT
  logic past_rst_n_q;
  logic past_start_q;
  logic past_busy_q;
  logic past_begin_q;
  logic [DIR_W-1:0] past_last_dir_q;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    past_rst_n_q <= rst_n;
    past_start_q <= ctrl_slv_scan_start;
    past_busy_q <= slv_ctrl_scan_busy;
    past_begin_q <= u_slv.u_scan.scan_begin;
    past_last_dir_q <= ctrl_slv_scan_last_dir;
  end

  // CONTROL
  // What ib_ctrl guarantees on these ports, proved by mutant_m261_ctrl_prove:
  // the last direction changes only into a start, and a start never follows
  // a start or a clock with the solver's scan busy.
  always_comb begin
    if (past_valid_q) begin
      m_last_dir : assume (!(rst_n && past_rst_n_q) || ctrl_slv_scan_last_dir == past_last_dir_q
          || ctrl_slv_scan_start);
      m_start : assume (!(rst_n && ctrl_slv_scan_start) || (!past_busy_q && !past_start_q));
    end
  end

  // DIFFERENCE
  // The mutant's register holds the input of the clock before unless that
  // clock began a scan. So it can differ from the design's only in the
  // clock after a begin, or where the design's register is not the input of
  // the clock before.
  logic differ;

  assign differ = !past_valid_q || past_begin_q
      || u_slv.u_scan.scan_last_dir_q != past_last_dir_q;

  // The fetch unit loads the scan's row total from the register in every
  // restart clock of a scan job. The flag follows the total.
  logic total_differ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_differ_q <= 1'b0;
    end else if (u_slv.u_fetch.restart && u_slv.u_fetch.scan) begin
      total_differ_q <= differ;
    end else if (u_slv.u_fetch.restart) begin
      total_differ_q <= 1'b0;
    end
  end

  // READERS
  // The walk compares the register only in ST_SCAN (the step and the last
  // step), and the total is read only by the fetch while it is active.
  logic [3:0] state;
  logic scan_running;

  assign state = 4'(u_slv.state_q);
  assign scan_running = 2'(u_slv.job_q) == SCAN_JOB && state != IDLE;

  always_comb begin
    if (!start_q) begin
      a_walk : assert (!differ || state != SCAN);
      a_total : assert (!total_differ_q || !u_slv.u_fetch.active);
    end
  end

  // INDUCTION
  // A scan job leaves ST_IDLE only while the scan is busy, and from then on
  // the register holds the input. A differing total is loaded only in
  // ST_IDLE, so it is loaded again in the next clock, before the array is
  // held.
  always_comb begin
    if (!start_q) begin
      a_past : assert (past_valid_q);
      a_state : assert (state <= HELD);
      a_job : assert (state != SCAN || 2'(u_slv.job_q) == SCAN_JOB);
      a_held : assert (!slv_ctrl_scan_busy
          || u_slv.u_scan.scan_last_dir_q == ctrl_slv_scan_last_dir);
      a_running : assert (!differ || !scan_running);
      a_total_state : assert (!total_differ_q || state == IDLE || state == DRAIN);
      a_idle_free : assert (!(state == IDLE || state == DRAIN) || !u_slv.slv_sgr_hold);
    end
  end

endmodule
