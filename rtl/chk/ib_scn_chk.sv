// Handshake, credit and buffer checks for the scan unit.
module ib_scn_chk
  import ib_pkg::*;
  import ib_sgr_pkg::*;
  import ib_axw_pkg::*;
#(
    localparam int unsigned CREDIT_W = $clog2(SCN_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic                         ctrl_scn_start,
    input logic        [    KLOG_W-1:0] ctrl_scn_k_log2,
    input logic                         ctrl_job_clear,
    input logic                         ctrl_dp_clear,
    input logic                         scn_ctrl_busy,
    input logic                         scn_ctrl_done,
    input logic                         scn_ctrl_error,
    input logic                         slv_scn_valid,
    input logic        [     DIR_W-1:0] slv_scn_dir,
    input logic                         scn_slv_credit,
    input logic                         scn_dmp_req_valid,
    input logic                         dmp_scn_req_ready,
    input ib_axw_job_t                  scn_dmp_req,
    input logic                         scn_dmp_data_valid,
    input logic                         dmp_scn_data_ready,
    input logic        [AXI_DATA_W-1:0] scn_dmp_data,
    input logic                         dmp_scn_done,
    input logic                         dmp_scn_error,

    // INTERNAL
    input logic                   active_q,
    input logic                   sum_q,
    input logic [      DIR_W-1:0] last_dir_q,
    input logic                   in_valid_q,
    input logic [SCN_CREDITS-1:0] full_q,
    input logic [SCN_CREDITS-1:0] full_set,
    input logic [SCN_CREDITS-1:0] full_clear,
    input logic [   CREDIT_W-1:0] pending_q,
    input logic                   credit_q,
    input logic                   add_issue,
    input logic                   add_chained,
    input logic                   job_data,
    input logic                   job_fed_q,
    input logic                   beat_valid_q,
    input logic                   finish
);

  localparam int unsigned COUNT_W = 24;  // results of a whole scan, with room
  localparam int unsigned WORD_W = $clog2(AXI_DATA_W / F32_W);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic clear;
  logic [COUNT_W-1:0] taken_q;
  logic [COUNT_W-1:0] returned_q;
  logic [COUNT_W-1:0] held;
  logic [AXW_LEN_W-1:0] beats_expected;

  assign clear = ctrl_job_clear || ctrl_dp_clear;

  // RESULT BOOKKEEPING
  // Results taken since the start, less credits given back, must equal what
  // the unit holds: the input register, the buffer and the credits owed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      returned_q <= '0;
    end else if (ctrl_scn_start) begin
      taken_q <= '0;
      returned_q <= '0;
    end else begin
      taken_q <= taken_q + COUNT_W'(slv_scn_valid);
      returned_q <= returned_q + COUNT_W'(scn_slv_credit);
    end
  end

  assign held = COUNT_W'(in_valid_q) + COUNT_W'($countones(
      full_q
  )) + COUNT_W'(pending_q) + COUNT_W'(credit_q);

  // CONTROL
  a_start_idle :
  assert property (ctrl_scn_start |-> !scn_ctrl_busy);
  a_start_k_min :
  assert property (ctrl_scn_start |-> ctrl_scn_k_log2 >= KLOG_W'(KLOG_MIN));
  if (2 ** KLOG_W - 1 > KLOG_MAX) begin : g_k_max
    a_start_k_max :
    assert property (ctrl_scn_start |-> ctrl_scn_k_log2 <= KLOG_W'(KLOG_MAX));
  end
  a_done_pulse :
  assert property (scn_ctrl_done |=> !scn_ctrl_done);
  a_error_with_done :
  assert property (scn_ctrl_error |-> scn_ctrl_done);
  a_done_after_busy :
  assert property (scn_ctrl_done |-> $past(active_q));
  a_normal_end_empty :
  assert property (finish && !dmp_scn_error |-> full_q == '0 && !in_valid_q);

  // SOLVER PORT AND CREDITS
  a_no_result_at_start :
  assert property (ctrl_scn_start |-> !slv_scn_valid);
  a_result_direction :
  assert property (slv_scn_valid && active_q && !clear |-> slv_scn_dir <= last_dir_q);
  a_pending_range :
  assert property (pending_q <= CREDIT_W'(SCN_CREDITS));
  a_credit_balance :
  assert property (active_q && !clear |-> taken_q - returned_q == held);
  a_credit_window :
  assert property (active_q && !clear |-> taken_q - returned_q <= COUNT_W'(SCN_CREDITS));

  // BUFFER
  a_store_into_free :
  assert property ((full_set & full_q) == '0);
  a_read_held :
  assert property ((full_clear & ~full_q) == '0);
  // An addition that continues a running sum waits for the previous sum to
  // leave the adder.
  a_chain_spacing :
  assert property (add_issue && add_chained |-> !$past(add_issue) && !$past(add_issue, 2));

  // JOB PORT
  always_comb begin
    if (sum_q) begin
      beats_expected = AXW_LEN_W'(last_dir_q >> WORD_W) + AXW_LEN_W'(1);
    end else begin
      beats_expected = (AXW_LEN_W'(last_dir_q) + AXW_LEN_W'(1)) << WORD_W;
    end
  end

  a_req_held :
  assert property (scn_dmp_req_valid && !dmp_scn_req_ready && !clear |=> scn_dmp_req_valid);
  a_req_stable :
  assert property (scn_dmp_req_valid && !dmp_scn_req_ready && !clear |=> $stable(scn_dmp_req));
  a_req_beats :
  assert property (scn_dmp_req_valid |-> scn_dmp_req.beats == beats_expected);
  a_data_held :
  assert property (scn_dmp_data_valid && !dmp_scn_data_ready && !clear |=> scn_dmp_data_valid);
  a_data_stable :
  assert property (scn_dmp_data_valid && !dmp_scn_data_ready && !clear |=> $stable(scn_dmp_data));
  a_data_in_job :
  assert property (scn_dmp_data_valid |-> job_data);
  a_idle_quiet :
  assert property (!active_q |-> !scn_dmp_req_valid && !scn_dmp_data_valid);
  a_writer_done_after_beats :
  assert property (dmp_scn_done && active_q |-> job_data && job_fed_q && !beat_valid_q);
  a_writer_error_with_done :
  assert property (dmp_scn_error |-> dmp_scn_done);

endmodule

bind ib_scn ib_scn_chk u_ib_scn_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_scn_start(ctrl_scn_start),
    .ctrl_scn_k_log2(ctrl_scn_cfg.k_log2),
    .ctrl_job_clear(ctrl_job_clear),
    .ctrl_dp_clear(ctrl_dp_clear),
    .scn_ctrl_busy(scn_ctrl_busy),
    .scn_ctrl_done(scn_ctrl_done),
    .scn_ctrl_error(scn_ctrl_error),
    .slv_scn_valid(slv_scn_valid),
    .slv_scn_dir(slv_scn_res.dir),
    .scn_slv_credit(scn_slv_credit),
    .scn_dmp_req_valid(scn_dmp_req_valid),
    .dmp_scn_req_ready(dmp_scn_req_ready),
    .scn_dmp_req(scn_dmp_req),
    .scn_dmp_data_valid(scn_dmp_data_valid),
    .dmp_scn_data_ready(dmp_scn_data_ready),
    .scn_dmp_data(scn_dmp_data),
    .dmp_scn_done(dmp_scn_done),
    .dmp_scn_error(dmp_scn_error),
    .active_q(active_q),
    .sum_q(sum_q),
    .last_dir_q(last_dir_q),
    .in_valid_q(in_valid_q),
    .full_q(full_q),
    .full_set(full_set),
    .full_clear(full_clear),
    .pending_q(pending_q),
    .credit_q(credit_q),
    .add_issue(add_issue),
    .add_chained(add_chained),
    .job_data(job_q == JOB_DATA),
    .job_fed_q(job_fed_q),
    .beat_valid_q(beat_valid_q),
    .finish(finish)
);
