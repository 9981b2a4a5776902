// Visit scheduling and state port checks for ib_sgr_pe.
module ib_sgr_pe_chk
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input ib_sgr_pe_cfg_t              cfg,
    input logic                        back_phase,
    input logic                        back_q,
    input logic           [RETIRE_AT:1] scalar_valid,
    input logic                        pop_active,
    input logic                        update_valid_d1,
    input logic                        pick,
    input logic                        pick_b,
    input logic           [NCNT_W-1:0] wait_q,
    input logic           [NCNT_W-1:0] u_left_q,
    input logic           [NCNT_W-1:0] pop_left_q,
    input logic                        f_pop,
    input logic                        b_pop,
    input logic                        f_visit_valid,
    input logic                        b_visit_valid,
    input logic                        b_ready,
    input logic                        f_ready,
    input logic                        update_start,
    input logic           [NCNT_W-1:0] update_read_left,
    input logic                        d_write,
    input logic                        u_wr_en,
    input logic                        retire_valid,
    input logic                        gain_stage,
    input logic                        gain_ready,
    input logic                        q_stage,
    input logic                        q_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // SCHEDULING
  // A visit never starts while the previous one still issues reads, so the
  // banks see one read and one write per clock.
  a_pick_after_reads :
  assert property (pick |-> u_left_q == '0);
  a_pick_waits :
  assert property (wait_q != '0 |-> !pick);
  a_backward_first :
  assert property (pick && b_ready |-> pick_b);
  a_pick_active :
  assert property (pick |-> (pick_b ? cfg.active_b : cfg.active_f));
  a_one_pop :
  assert property (!(f_pop && b_pop));
  a_update_after_reads :
  assert property (update_start |-> update_read_left == '0);
  a_pops_in_order :
  assert property (pick |=> ##(READ_LEAD-1) pop_left_q != '0);

  // PHASE
  // The PE copies the phase a clock late, and in that clock it must hold no
  // visit in its scalar path, no pop and no u update read, because each of
  // them reads the phase.
  a_phase_idle :
  assert property (back_phase != back_q |-> scalar_valid == '0 && !pop_active
      && update_read_left == '0 && !update_valid_d1);

  // The reciprocals deliver in the stage the scalar pipeline reads them.
  a_gain_in_step :
  assert property (gain_stage |-> gain_ready);
  a_q_in_step :
  assert property (q_stage |-> q_ready);

  // Only PE 0 retires rows, and only its backward visit ends one.
  a_retire_final :
  assert property (retire_valid |-> cfg.final_b);

endmodule

bind ib_sgr_pe ib_sgr_pe_chk u_ib_sgr_pe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .cfg(cfg),
    .back_phase(back_phase),
    .back_q(back_q),
    .scalar_valid(u_scalar.valid_q),
    .pop_active(pop_active),
    .update_valid_d1(u_update.valid_d1_q),
    .pick(pick),
    .pick_b(pick_b),
    .wait_q(wait_q),
    .u_left_q(u_read.u_left_q),
    .pop_left_q(pop_left_q),
    .f_pop(f_pop),
    .b_pop(b_pop),
    .f_visit_valid(f_visit_valid),
    .b_visit_valid(b_visit_valid),
    .b_ready(b_ready),
    .f_ready(f_ready),
    .update_start(update_start),
    .update_read_left(u_update.read_left_q),
    .d_write(d_write),
    .u_wr_en(u_wr_en),
    .retire_valid(retire_valid),
    .gain_stage(u_scalar.valid_q[13]),
    .gain_ready(u_scalar.gain_ready),
    .q_stage(u_scalar.valid_q[D_WRITE_AT]),
    .q_ready(u_scalar.q_ready)
);
