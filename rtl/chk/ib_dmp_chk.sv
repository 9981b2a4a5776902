// Job port, ownership, beat count and table checks for the dumps and arbiter.
module ib_dmp_chk
  import ib_pkg::*;
  import ib_axw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctrl_job_clear,
    input logic ctrl_dmp_wdump_start,
    input logic ctrl_dmp_sdump_start,
    input logic dmp_ctrl_wdump_busy,
    input logic dmp_ctrl_wdump_done,
    input logic dmp_ctrl_sdump_busy,
    input logic dmp_ctrl_sdump_done,
    input logic dmp_ctrl_dump_error,

    input ib_tbl_req_t ctrl_tbl_req,
    input ib_tbl_rsp_t dmp_ctrl_tbl_rsp,
    input ib_tbl_req_t dmp_tst_tbl_req,
    input ib_tbl_rsp_t tst_dmp_tbl_rsp,
    input ib_tbl_req_t state_tbl_req,
    input logic        state_tbl_own,

    input logic                         scn_dmp_req_valid,
    input logic                         dmp_scn_req_ready,
    input ib_axw_job_t                  scn_dmp_req,
    input logic                         scn_dmp_data_valid,
    input logic                         dmp_scn_data_ready,
    input logic        [AXI_DATA_W-1:0] scn_dmp_data,
    input logic                         dmp_scn_done,
    input logic                         dmp_scn_error,

    input logic                         job_axw_req_valid,
    input logic                         axw_job_req_ready,
    input ib_axw_job_t                  job_axw_req,
    input logic                         job_axw_data_valid,
    input logic                         axw_job_data_ready,
    input logic        [AXI_DATA_W-1:0] job_axw_data,
    input logic                         axw_job_done,
    input logic                         axw_job_error,

    input logic [1:0] grant_q,
    input logic       arb_weight_req_ready,
    input logic       arb_state_req_ready,
    input logic       arb_weight_data_ready,
    input logic       arb_state_data_ready
);

  localparam logic [1:0] GRANT_NONE = 2'd0;
  localparam int unsigned TBL_WAIT_MAX = 8;
  localparam int unsigned WAIT_W = $clog2(TBL_WAIT_MAX + 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // JOB BOOKKEEPING
  // The job the writer holds, its owner and the beats taken so far.
  logic job_take;
  logic beat_take;
  logic taken_q;
  logic [1:0] owner_q;
  logic [AXW_LEN_W-1:0] beats_q;
  logic [AXW_LEN_W-1:0] fed_q;
  logic [WAIT_W-1:0] tbl_wait_q;

  assign job_take  = job_axw_req_valid && axw_job_req_ready;
  assign beat_take = job_axw_data_valid && axw_job_data_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      owner_q <= GRANT_NONE;
      beats_q <= '0;
      fed_q   <= '0;
    end else if (ctrl_job_clear) begin
      taken_q <= 1'b0;
      fed_q   <= '0;
    end else if (job_take) begin
      taken_q <= 1'b1;
      owner_q <= grant_q;
      beats_q <= job_axw_req.beats;
      fed_q   <= '0;
    end else begin
      if (axw_job_done) begin
        taken_q <= 1'b0;
      end
      if (beat_take) begin
        fed_q <= fed_q + AXW_LEN_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_wait_q <= '0;
    end else if (state_tbl_req.rd && !tst_dmp_tbl_rsp.ack) begin
      tbl_wait_q <= tbl_wait_q + WAIT_W'(1);
    end else begin
      tbl_wait_q <= '0;
    end
  end

  // WRITER JOB PORT
  a_req_held :
  assert property (job_axw_req_valid && !axw_job_req_ready && !ctrl_job_clear |=>
      job_axw_req_valid);
  a_req_stable :
  assert property (job_axw_req_valid && !axw_job_req_ready && !ctrl_job_clear |=> $stable(
      job_axw_req
  ));
  a_data_held :
  assert property (job_axw_data_valid && !axw_job_data_ready && !ctrl_job_clear |=>
      job_axw_data_valid);
  a_data_stable :
  assert property (job_axw_data_valid && !axw_job_data_ready && !ctrl_job_clear |=> $stable(
      job_axw_data
  ));

  // SCAN JOB PORT
  a_scan_req_held :
  assert property (scn_dmp_req_valid && !dmp_scn_req_ready && !ctrl_job_clear |=>
      scn_dmp_req_valid && $stable(
      scn_dmp_req
  ));
  a_scan_data_held :
  assert property (scn_dmp_data_valid && !dmp_scn_data_ready && !ctrl_job_clear |=>
      scn_dmp_data_valid && $stable(
      scn_dmp_data
  ));
  a_scan_error_with_done :
  assert property (dmp_scn_error |-> dmp_scn_done);
  a_writer_error_with_done :
  assert property (axw_job_error |-> axw_job_done);

  // ONE OWNER
  a_req_granted :
  assert property (job_axw_req_valid |-> grant_q != GRANT_NONE);
  a_one_req_ready :
  assert property ($onehot0({dmp_scn_req_ready, arb_weight_req_ready, arb_state_req_ready}));
  a_one_data_ready :
  assert property ($onehot0({dmp_scn_data_ready, arb_weight_data_ready, arb_state_data_ready}));
  a_grant_held :
  assert property (taken_q && !axw_job_done && !ctrl_job_clear |=> grant_q == owner_q);
  a_done_owned :
  assert property (axw_job_done && !ctrl_job_clear |-> taken_q && grant_q == owner_q);
  a_one_done :
  assert property ($onehot0({dmp_scn_done, dmp_ctrl_wdump_done, dmp_ctrl_sdump_done}));

  // BEAT COUNTS
  a_beat_in_job :
  assert property (beat_take && !ctrl_job_clear |-> taken_q && fed_q < beats_q);
  a_beats_at_done :
  assert property (axw_job_done && !ctrl_job_clear |-> fed_q == beats_q);

  // DUMPS
  a_wdump_start_idle :
  assert property (ctrl_dmp_wdump_start |-> !dmp_ctrl_wdump_busy);
  a_sdump_start_idle :
  assert property (ctrl_dmp_sdump_start |-> !dmp_ctrl_sdump_busy);
  a_wdump_done_busy :
  assert property (dmp_ctrl_wdump_done |-> dmp_ctrl_wdump_busy);
  a_sdump_done_busy :
  assert property (dmp_ctrl_sdump_done |-> dmp_ctrl_sdump_busy);
  a_dump_error_with_done :
  assert property (dmp_ctrl_dump_error |-> dmp_ctrl_wdump_done || dmp_ctrl_sdump_done);

  // TABLE PORT
  // The store answers a dump read without err, because the solver holds the
  // array empty for the whole dump. A read cut by a job clear is answered
  // after the hold falls, but before the array can admit a training row.
  a_dump_read_ok :
  assert property (state_tbl_req.rd && tst_dmp_tbl_rsp.ack |-> !tst_dmp_tbl_rsp.err);
  a_dump_read_held :
  assert property (state_tbl_req.rd && !tst_dmp_tbl_rsp.ack |=> state_tbl_req.rd && $stable(
      state_tbl_req.addr
  ));
  a_dump_read_rests :
  assert property (state_tbl_req.rd && tst_dmp_tbl_rsp.ack |=> !state_tbl_req.rd);
  a_dump_read_answered :
  assert property (tbl_wait_q < WAIT_W'(TBL_WAIT_MAX));
  a_dump_read_owned :
  assert property (state_tbl_req.rd |-> state_tbl_own && dmp_tst_tbl_req == state_tbl_req);
  a_dump_ack_kept :
  assert property (state_tbl_req.rd |=> dmp_ctrl_tbl_rsp == '0);
  a_passthrough :
  assert property (!state_tbl_own |-> dmp_tst_tbl_req == $past(ctrl_tbl_req));
  a_passthrough_rsp :
  assert property (!state_tbl_req.rd |=> dmp_ctrl_tbl_rsp == $past(tst_dmp_tbl_rsp));

endmodule

bind ib_dmp ib_dmp_chk u_ib_dmp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_job_clear(ctrl_job_clear),
    .ctrl_dmp_wdump_start(ctrl_dmp_wdump_start),
    .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
    .dmp_ctrl_wdump_busy(dmp_ctrl_wdump_busy),
    .dmp_ctrl_wdump_done(dmp_ctrl_wdump_done),
    .dmp_ctrl_sdump_busy(dmp_ctrl_sdump_busy),
    .dmp_ctrl_sdump_done(dmp_ctrl_sdump_done),
    .dmp_ctrl_dump_error(dmp_ctrl_dump_error),
    .ctrl_tbl_req(ctrl_tbl_req),
    .dmp_ctrl_tbl_rsp(dmp_ctrl_tbl_rsp),
    .dmp_tst_tbl_req(dmp_tst_tbl_req),
    .tst_dmp_tbl_rsp(tst_dmp_tbl_rsp),
    .state_tbl_req(state_tbl_req),
    .state_tbl_own(state_tbl_own),
    .scn_dmp_req_valid(scn_dmp_req_valid),
    .dmp_scn_req_ready(dmp_scn_req_ready),
    .scn_dmp_req(scn_dmp_req),
    .scn_dmp_data_valid(scn_dmp_data_valid),
    .dmp_scn_data_ready(dmp_scn_data_ready),
    .scn_dmp_data(scn_dmp_data),
    .dmp_scn_done(dmp_scn_done),
    .dmp_scn_error(dmp_scn_error),
    .job_axw_req_valid(job_axw_req_valid),
    .axw_job_req_ready(axw_job_req_ready),
    .job_axw_req(job_axw_req),
    .job_axw_data_valid(job_axw_data_valid),
    .axw_job_data_ready(axw_job_data_ready),
    .job_axw_data(job_axw_data),
    .axw_job_done(axw_job_done),
    .axw_job_error(axw_job_error),
    .grant_q(grant_q),
    .arb_weight_req_ready(arb_weight_req_ready),
    .arb_state_req_ready(arb_state_req_ready),
    .arb_weight_data_ready(arb_weight_data_ready),
    .arb_state_data_ready(arb_state_data_ready)
);
