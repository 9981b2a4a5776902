// Walk geometry and first-word slot positions of one mode entry.
module ib_bwe_mode
  import ib_pkg::*;
  import ib_bwe_pkg::*;
(
    input  logic                       clk,
    input  logic          [NCNT_W-1:0] n_elem,
    input  logic          [KLOG_W-1:0] k_log2,
    input  logic          [MCNT_W-1:0] m_beams,
    output ib_bwe_geom_t               geom,
    output ib_bwe_slots_t              first
);

  // The mode entry of a generation is written long before its first frame
  // reaches the engine, so these registers need no reset or enable.

  localparam int unsigned GROUPS = MACS / 2 + 1;  // values of j div N, 0 to MACS / 2
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // Divisions by N and M of the constants up to MACS are picked from the
  // one-hot decode of the mode field, so no divider is built.

  // STAGE 1
  logic [NCNT_W-1:0] n_s1_q;
  logic [MCNT_W-1:0] m_s1_q;
  logic [KLOG_W-1:0] k_log2_s1_q;
  logic [7:0] mn_s1_q;
  logic [GROUP_W-1:0] per_elem_s1_q;  // MACS div N
  logic [ELEM_W-1:0] step_n_s1_q;  // MACS mod N
  logic [MACS-1:0][ELEM_W-1:0] slot_n_s1_q;  // j mod N
  logic [MACS-1:0][GROUP_W-1:0] slot_group_s1_q;  // j div N

  always_ff @(posedge clk) begin
    n_s1_q <= n_elem;
    m_s1_q <= m_beams;
    k_log2_s1_q <= k_log2;
    mn_s1_q <= 8'(n_elem) * 8'(m_beams);
    per_elem_s1_q <= '0;
    step_n_s1_q <= '0;
    slot_n_s1_q <= '0;
    slot_group_s1_q <= '0;
    for (int count = 2; count <= ELEM_MAX; count++) begin
      if (n_elem == NCNT_W'(count)) begin
        per_elem_s1_q <= GROUP_W'(MACS / count);
        step_n_s1_q   <= ELEM_W'(MACS % count);
        for (int j = 0; j < MACS; j++) begin
          slot_n_s1_q[j] <= ELEM_W'(j % count);
          slot_group_s1_q[j] <= GROUP_W'(j / count);
        end
      end
    end
  end

  // STAGE 2
  // A group of N products is one beam of one bin, so group g is beam g mod M
  // of bin g div M.
  logic [GROUPS-1:0][BEAM_W-1:0] group_beam;
  logic [GROUPS-1:0][GROUP_W-1:0] group_bin;
  logic [GROUP_W-1:0] per_bin;  // MACS div MN

  always_comb begin
    group_beam = '0;
    group_bin  = '0;
    for (int count = 1; count <= BEAM_MAX; count++) begin
      if (m_s1_q == MCNT_W'(count)) begin
        for (int g = 0; g < GROUPS; g++) begin
          group_beam[g] = BEAM_W'(g % count);
          group_bin[g]  = GROUP_W'(g / count);
        end
      end
    end
  end

  assign per_bin = group_bin[per_elem_s1_q];

  always_ff @(posedge clk) begin
    geom.n_elem <= n_s1_q;
    geom.m_beams <= m_s1_q;
    geom.step_n <= step_n_s1_q;
    geom.step_b <= group_beam[per_elem_s1_q];
    geom.step_s0 <= PTR_W'(8'(per_bin) * 8'(n_s1_q));
    geom.step_s1 <= PTR_W'((8'(per_bin) + 8'd1) * 8'(n_s1_q));
    geom.step_odd <= per_bin[0];
    geom.total <= TOTAL_W'(16'(mn_s1_q) << k_log2_s1_q);
    geom.span <= PTR_W'(16'(n_s1_q) << k_log2_s1_q);
    for (int j = 0; j < MACS; j++) begin
      logic [GROUP_W-1:0] bin;
      bin = group_bin[slot_group_s1_q[j]];
      first[j].n <= slot_n_s1_q[j];
      first[j].b <= group_beam[slot_group_s1_q[j]];
      first[j].odd <= bin[0];
      first[j].start <= PTR_W'(8'(bin) * 8'(n_s1_q));
    end
  end

endmodule
