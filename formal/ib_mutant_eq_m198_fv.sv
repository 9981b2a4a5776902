// Output queue head generation of the synthesis bank against mutant M198, which sets it on a clear.
module ib_mutant_eq_m198_fv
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

  // MUTANT GENERATION
  // The mutant's register, stepped by the design's own terms.
  logic gen_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_mutant_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      gen_mutant_q <= 1'b1;
    end else if (u_sfb.valid_s[u_sfb.STAGES]) begin
      gen_mutant_q <= u_sfb.ctl_s[u_sfb.STAGES].gen;
    end
  end

  // READERS
  // The generation is read by the head tag and the pair wrap, both only when
  // a sample leaves the output queue. A clear empties the queue, and every
  // sample enters with a write of the generation in both forms.
  always_comb begin
    if (rst_n && gen_mutant_q != u_sfb.queue_gen_q) begin
      a_m198_empty : assert (u_sfb.outq_count == '0 && !u_sfb.outq_valid);
      a_m198_pop : assert (!u_sfb.outq_pop);
    end
  end

endmodule
