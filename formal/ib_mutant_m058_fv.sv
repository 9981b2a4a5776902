// Solver miter of mutant M58 with the bin count that control allows.
module ib_mutant_m058_fv
  import ib_pkg::*;
(
    input logic [KLOG_W-1:0] sgr_slv_k_log2
);

  // The range is proved by mutant_m058_ctrl_prove on control and the
  // training array. Every other miter input is left free.
  always_comb begin
    assume (sgr_slv_k_log2 >= KLOG_W'(KLOG_MIN) && sgr_slv_k_log2 <= KLOG_W'(KLOG_MAX));
  end

  equiv u_equiv (.sgr_slv_k_log2(sgr_slv_k_log2));

endmodule
