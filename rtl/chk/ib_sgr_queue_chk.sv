// Overflow, underflow and reservation checks for ib_sgr_queue.
module ib_sgr_queue_chk
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned DEPTH = ELEM_MAX
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              reserve_valid,
    input logic [QCNT_W-1:0] reserve_count,
    input logic [QCNT_W-1:0] room,
    input logic              announce_valid,
    input logic              push_valid,
    input logic              visit_valid,
    input logic              visit_take,
    input logic              pop,
    input logic [QCNT_W-1:0] count,
    input logic [QCNT_W-1:0] visits_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // ELEMENTS
  a_no_overflow :
  assert property (push_valid && !pop |-> count < QCNT_W'(DEPTH));
  a_no_underflow :
  assert property (pop |-> count != '0 || push_valid);
  a_pop_present :
  assert property (pop |-> count != '0);

  // RESERVATIONS
  // Room counts the slots no producer holds, so it never exceeds what is
  // free and a producer only reserves what is there.
  a_reserve_fits :
  assert property (reserve_valid |-> reserve_count <= room);
  a_room_bound :
  assert property (32'(room) + 32'(count) <= DEPTH);
  a_push_reserved :
  assert property (push_valid |-> 32'(room) + 32'(count) < DEPTH);

  // VISITS
  a_visit_overflow :
  assert property (announce_valid && !visit_take |-> visits_q < QCNT_W'(DEPTH));
  a_visit_take :
  assert property (visit_take |-> visit_valid);

endmodule

bind ib_sgr_queue ib_sgr_queue_chk #(
    .DEPTH(DEPTH)
) u_ib_sgr_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .reserve_valid(reserve_valid),
    .reserve_count(reserve_count),
    .room(room),
    .announce_valid(announce_valid),
    .push_valid(push_valid),
    .visit_valid(visit_valid),
    .visit_take(visit_take),
    .pop(pop),
    .count(count),
    .visits_q(visits_q)
);
