// Commit, lock and table-port rules of the weight store.
module ib_wst_chk
  import ib_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                ctrl_dp_clear,
    input logic                ctrl_wst_prepare,
    input logic [BEAM_MAX-1:0] ctrl_wst_freeze,
    input logic                rsp_ack,
    input logic                rsp_err,
    input logic [BEAM_MAX-1:0] gen_q,
    input logic [BEAM_MAX-1:0] valid_q,
    input logic [BEAM_MAX-1:0] ready_q,
    input logic [BEAM_MAX-1:0] locked,
    input logic                gathering,
    input logic                layout_ready,
    input logic                bwe_wst_frame,
    input logic                bwe_wst_rd_en,
    input logic                host_we,
    input logic                gather_we,
    input logic                tbl_hit,
    input logic                tbl_busy_q,
    input logic                slv_push,
    input logic                slv_room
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
    .slv_room(u_slv_fifo.in_ready)
);
