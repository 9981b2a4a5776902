// Flush address of the synthesis bank against mutant M197, which sets it on a clear.
module ib_mutant_eq_m197_fv
  import ib_pkg::*;
(
    input logic clk,
    input logic free_rst_n,
    input logic ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,
    input ib_tbl_req_t ctrl_tbl_req,
    input logic bwe_sfb_valid,
    input ib_bpr_t bwe_sfb_beat,
    input ib_pair_t [BEAM_MAX-1:0] bwe_sfb_data
);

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
  ib_tbl_rsp_t sfb_ctrl_tbl_rsp;
  logic sfb_egr_valid;
  ib_osm_t sfb_egr_beat;
  ib_out_t [BEAM_MAX-1:0] sfb_egr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_sfb u_sfb (.*);

  // MUTANT ADDRESS
  // The mutant's register, stepped by the design's own terms.
  logic [PAIR_W-1:0] addr_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_mutant_q <= '0;
    end else if (ctrl_dp_clear) begin
      addr_mutant_q <= '1;
    end else if (u_sfb.flush_arm) begin
      addr_mutant_q <= '0;
    end else if (u_sfb.flush_rd) begin
      addr_mutant_q <= (addr_mutant_q == u_sfb.flush_last_addr) ? '0 : addr_mutant_q + PAIR_W'(1);
    end
  end

  // READERS
  // The address is read by the bank step, the sof flag and the engines'
  // set RAMs, all under a flush read. A flush read needs samples left, a
  // clear drops them, and only an arm loads them, which zeroes the address
  // in both forms.
  always_comb begin
    if (rst_n && addr_mutant_q != u_sfb.flush_addr_q) begin
      a_m197_left : assert (u_sfb.flush_rd_left_q == '0);
      a_m197_read : assert (!u_sfb.flush_rd);
    end
  end

endmodule
