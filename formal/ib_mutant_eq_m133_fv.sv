// Legality checker reset against mutant M133, which resets the triangle product high.
module ib_mutant_eq_m133_fv
  import ib_pkg::*;
(
    input logic clk,

    input logic                      free_rst_n,
    input logic [MODE_N_FIELD_W-1:0] regs_check_n_elem,
    input logic [        KLOG_W-1:0] regs_check_k_log2,
    input logic [MODE_M_FIELD_W-1:0] regs_check_m_beams,
    input logic [      PERIOD_W-1:0] regs_check_p_period,
    input logic [      PERIOD_W-1:0] regs_check_r_decim,
    input logic                      regs_check_train_en
);

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // The mutant's tri_s1 differs from the design's while this flag is set: in
  // reset and in the first clock after it. Both forms load the same product
  // at every edge out of reset.
  logic differ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q <= 1'b1;
    end else begin
      differ_q <= 1'b0;
    end
  end

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] check_reason_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_ctrl_check u_check (.*);

  // TRIANGLE PRODUCT
  // tri_s1 is read only by rule 9, which also needs train_s1. That flag
  // resets low too, so rule 9 holds in both forms and every other rule and
  // the reason register are the same.
  always_comb begin
    if (differ_q) begin
      a_m133_tri : assert (u_check.tri_s1 == '0);
      a_m133_train : assert (!u_check.train_s1);
      a_m133_rule9 : assert (!u_check.fail[9]);
    end
  end

endmodule
