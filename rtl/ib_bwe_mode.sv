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

  // STAGE 1
  logic [NCNT_W-1:0] n_s1_q;
  logic [MCNT_W-1:0] m_s1_q;
  logic [KLOG_W-1:0] k_log2_s1_q;
  logic [7:0] mn_s1_q;
  logic [5:0] per_elem_s1_q;  // 32 div N
  logic [5:0] slot_seg_s1_q[MACS];  // j div N

  always_ff @(posedge clk) begin
    n_s1_q <= n_elem;
    m_s1_q <= m_beams;
    k_log2_s1_q <= k_log2;
    mn_s1_q <= 8'(n_elem) * 8'(m_beams);
    per_elem_s1_q <= quot(8'd32, 8'(n_elem));
    for (int j = 0; j < MACS; j++) begin
      slot_seg_s1_q[j] <= quot(8'(j), 8'(n_elem));
    end
  end

  // STAGE 2
  logic [5:0] per_bin;  // 32 div MN

  assign per_bin = quot(8'd32, mn_s1_q);

  always_ff @(posedge clk) begin
    geom.n_elem <= n_s1_q;
    geom.m_beams <= m_s1_q;
    geom.step_n <= ELEM_W'(8'd32 - 8'(per_elem_s1_q) * 8'(n_s1_q));
    geom.step_b <= BEAM_W'(8'(per_elem_s1_q) - 8'(per_bin) * 8'(m_s1_q));
    geom.step_s0 <= PTR_W'(8'(per_bin) * 8'(n_s1_q));
    geom.step_s1 <= PTR_W'((8'(per_bin) + 8'd1) * 8'(n_s1_q));
    geom.step_odd <= per_bin[0];
    geom.total <= TOTAL_W'(16'(mn_s1_q) << k_log2_s1_q);
    geom.span <= PTR_W'(16'(n_s1_q) << k_log2_s1_q);
    for (int j = 0; j < MACS; j++) begin
      logic [5:0] bin;
      bin = quot(8'(j), mn_s1_q);
      first[j].n <= ELEM_W'(8'(j) - 8'(slot_seg_s1_q[j]) * 8'(n_s1_q));
      first[j].b <= BEAM_W'(8'(slot_seg_s1_q[j]) - 8'(bin) * 8'(m_s1_q));
      first[j].odd <= bin[0];
      first[j].start <= PTR_W'(8'(bin) * 8'(n_s1_q));
    end
  end

endmodule
