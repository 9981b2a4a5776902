// Registered values that an equivalent mutant of the second campaign narrows.
module ib_mutant_seq_fv
  import ib_pkg::*;
  import ib_bwe_pkg::*;
(
    input logic clk,

    // MODE ENTRY (M111)
    input logic [NCNT_W-1:0] free_n_elem,
    input logic [KLOG_W-1:0] free_k_log2,
    input logic [MCNT_W-1:0] free_m_beams
);

  // STEPS
  // Every check below waits for the pipeline to fill from this initial value.
  // verilator lint_off PROCASSINIT
  logic [1:0] age_q = '0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) begin
    if (age_q != 2'd3) age_q <= age_q + 2'd1;
  end

  // MODE ENTRY
  // The mode field holds 2 to 16 elements and 1 to 8 beams.
  logic [NCNT_W-1:0] n_elem;
  logic [MCNT_W-1:0] m_beams;
  ib_bwe_geom_t geom;
  ib_bwe_slots_t first;

  always_comb begin
    n_elem = free_n_elem;
    if (free_n_elem < NCNT_W'(2)) n_elem = NCNT_W'(2);
    if (free_n_elem > NCNT_W'(ELEM_MAX)) n_elem = NCNT_W'(ELEM_MAX);
    m_beams = free_m_beams;
    if (free_m_beams < MCNT_W'(1)) m_beams = MCNT_W'(1);
    if (free_m_beams > MCNT_W'(BEAM_MAX)) m_beams = MCNT_W'(BEAM_MAX);
  end

  ib_bwe_mode u_mode (
      .clk(clk),
      .n_elem(n_elem),
      .k_log2(free_k_log2),
      .m_beams(m_beams),
      .geom(geom),
      .first(first)
  );

  // The carry step (32 div MN + 1) N never exceeds 48, so the field's top bit
  // is always clear and a field one bit narrower holds the same value.
  always_comb begin
    if (age_q >= 2'd2) begin
      a_m111_step_s1 : assert (geom.step_s1[PTR_W-1] == 1'b0);
    end
  end

endmodule
