// Group walk limits of ib_slv against the M58 mutant, for every legal K.
module ib_mutant_eq_m58_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    // Widths as ib_slv declares them
    localparam int unsigned GROUPS_MAX = CBIN_MAX / SLOTS_WC,
    localparam int unsigned GROUP_W = (GROUPS_MAX > 1) ? $clog2(GROUPS_MAX) : 1
) (
    input logic clk,
    input logic [KLOG_W-1:0] k_log2
);

  // LEGAL K
  // The array takes K from the mode table, which resets to KLOG_MIN and is
  // written only by a mode that passed range rule 2 of ib_ctrl_check. The
  // reduced build has the same KLOG_W and SLOT_WC_W and a K range inside
  // this one, so the full build covers it.
  always_comb begin
    assume (k_log2 >= KLOG_W'(KLOG_MIN) && k_log2 <= KLOG_W'(KLOG_MAX));
  end

  // LIMITS
  logic [GROUP_W-1:0] group_last_gold;
  logic [SLOT_WC_W-1:0] slot_last_gold;
  logic [GROUP_W-1:0] group_last_mutant;
  logic [SLOT_WC_W-1:0] slot_last_mutant;

  always_comb begin
    if (k_log2 - KLOG_W'(1) > KLOG_W'(SLOT_WC_W)) begin
      group_last_gold = GROUP_W'((1 << (k_log2 - KLOG_W'(1) - KLOG_W'(SLOT_WC_W))) - 1);
      slot_last_gold  = SLOT_WC_W'(SLOTS_WC - 1);
    end else begin
      group_last_gold = '0;
      slot_last_gold  = SLOT_WC_W'((1 << (k_log2 - KLOG_W'(1))) - 1);
    end
  end

  always_comb begin
    if (k_log2 - KLOG_W'(1) > KLOG_W'(SLOT_WC_W)) begin
      group_last_mutant = GROUP_W'((1 << (k_log2 - KLOG_W'(1) - KLOG_W'(SLOT_WC_W))) - 1);
      slot_last_mutant  = SLOT_WC_W'(SLOTS_WC - 1);
    end else begin
      group_last_mutant = '0;
      slot_last_mutant  = SLOT_WC_W'((1 << (k_log2 + KLOG_W'(1))) - 1);
    end
  end

  always_comb begin
    a_m58_group : assert (group_last_gold == group_last_mutant);
    a_m58_slot : assert (slot_last_gold == slot_last_mutant);
  end

  // A chain solves K / 2 bins in groups of SLOTS_WC, and the changed branch is
  // the one of a single group.
  always_comb begin
    a_m58_bins : assert ((32'(group_last_gold) + 1) * (32'(slot_last_gold) + 1)
        == (32'(1) << k_log2) / CHAINS);
  end

endmodule
