// Commit, lock and table-port rules of the weight store.
module ib_wst_chk
  import ib_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ctrl_dp_clear,
    input logic                    ctrl_wst_prepare,
    input logic [    BEAM_MAX-1:0] ctrl_wst_freeze,
    input logic                    rsp_ack,
    input logic                    rsp_err,
    input logic [    BEAM_MAX-1:0] gen_q,
    input logic [    BEAM_MAX-1:0] valid_q,
    input logic [    BEAM_MAX-1:0] ready_q,
    input logic [    BEAM_MAX-1:0] locked,
    input logic                    gathering,
    input logic                    layout_ready,
    input logic                    bwe_wst_frame,
    input logic                    bwe_wst_rd_en,
    input logic                    host_we,
    input logic                    gather_we,
    input logic                    tbl_hit,
    input logic                    tbl_busy_q,
    input logic                    slv_push,
    input logic                    slv_room,
    input logic                    ctrl_wst_abort,
    input logic [    BEAM_MAX-1:0] owned_q,
    input logic                    slv_idle,
    input logic [    BEAM_MAX-1:0] slv_done_q,
    input logic                    slv_block_q,
    input logic                    slv_head_we,
    input logic                    slv_head_bank,
    input logic [$clog2(MACS)-1:0] slv_head_slot,
    input logic                    host_bank,
    input logic [$clog2(MACS)-1:0] host_slot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctrl_dp_clear);

  // TABLE PORT
  a_ack_pulse :
  assert property (rsp_ack |=> !rsp_ack);
  a_err_with_ack :
  assert property (rsp_err |-> rsp_ack);
  a_answer_in_time :
  assert property (tbl_hit && !tbl_busy_q |-> ##4 rsp_ack);
  a_one_writer :
  assert property (!(host_we && gather_we));

  // FLAGS MOVE ONLY AT FRAME EDGES OR PREPARE
  a_gen_edge :
  assert property (gen_q != $past(gen_q) |-> $past(bwe_wst_frame || ctrl_wst_prepare));
  a_valid_edge :
  assert property (valid_q != $past(valid_q) |-> $past(bwe_wst_frame));

  // FROZEN READY BEAMS DO NOT FLIP
  a_freeze :
  assert property (bwe_wst_frame && !gathering && !ctrl_wst_prepare |=> ((gen_q ^ $past(
      gen_q
  )) & $past(
      ctrl_wst_freeze & ready_q
  )) == '0);

  // READY BEAMS ARE LOCKED
  a_ready_locked :
  assert property ((ready_q & ~locked) == '0);

  // ONE BANK ONCE PREPARED
  a_one_bank :
  assert property (layout_ready |-> (valid_q & gen_q) == '0 || (valid_q & ~gen_q) == '0);

  // SOLVER QUEUE
  a_slv_room :
  assert property (slv_push |-> slv_room);
  a_slv_one_writer :
  assert property (!(slv_head_we && host_we && slv_head_bank == host_bank &&
      slv_head_slot == host_slot));

  // SOLVER OWNERSHIP AND ABORT
  a_owned_ready :
  assert property ((owned_q & ~ready_q) == '0);
  a_owned_after_writes :
  assert property ((owned_q & ~$past(owned_q)) != '0 |-> $past(slv_idle));
  a_abort_flush :
  assert property (ctrl_wst_abort |=> slv_idle && slv_done_q == '0);
  a_abort_drops_solver :
  assert property (ctrl_wst_abort |=> (ready_q & $past(owned_q)) == '0 && owned_q == '0);
  a_block_no_write :
  assert property (slv_block_q |-> !slv_push && !slv_head_we);
  a_abort_blocks :
  assert property (ctrl_wst_abort && !ctrl_wst_prepare |=> slv_block_q);
  a_prepare_unblocks :
  assert property (ctrl_wst_prepare |=> !slv_block_q);

  // GATHER ONLY WITH READS
  a_gather_read :
  assert property (gather_we |-> $past(bwe_wst_rd_en));

endmodule

bind ib_wst ib_wst_chk u_ib_wst_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .ctrl_wst_prepare(ctrl_wst_prepare),
    .ctrl_wst_freeze(ctrl_wst_freeze),
    .rsp_ack(wst_ctrl_tbl_rsp.ack),
    .rsp_err(wst_ctrl_tbl_rsp.err),
    .gen_q(gen_q),
    .valid_q(valid_q),
    .ready_q(ready_q),
    .locked(locked),
    .gathering(gathering),
    .layout_ready(wst_ctrl_layout_ready),
    .bwe_wst_frame(bwe_wst_frame),
    .bwe_wst_rd_en(bwe_wst_rd_en),
    .host_we(host_we),
    .gather_we(gather_s1_q),
    .tbl_hit(tbl_hit),
    .tbl_busy_q(tbl_busy_q),
    .slv_push(slv_push),
    .slv_room(u_slv_fifo.in_ready),
    .ctrl_wst_abort(ctrl_wst_abort),
    .owned_q(owned_q),
    .slv_idle(slv_idle),
    .slv_done_q(slv_done_q),
    .slv_block_q(slv_block_q),
    .slv_head_we(slv_head_we),
    .slv_head_bank(slv_head_bank),
    .slv_head_slot(slv_head_slot),
    .host_bank(tbl_bank_s3_q),
    .host_slot(host_slot)
);
