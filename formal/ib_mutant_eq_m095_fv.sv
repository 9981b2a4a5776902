// Frame table select of ib_afb_wr against the copy that a clear sets high.
module ib_mutant_eq_m095_fv (
    input logic clk,
    input logic free_clear,
    input logic free_valid,
    input logic free_sof,
    input logic free_tbl_sel
);

  // RESET
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // FRAME STATE
  // The column valid, start flag and mode select are left free. The clear
  // takes priority over a frame start, as in the RTL.
  logic frame_start;
  logic accept;
  logic started_q;
  logic tbl_sel_gold_q;
  logic tbl_sel_mutant_q;

  assign frame_start = free_valid && free_sof;
  assign accept = free_valid && (started_q || free_sof);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      tbl_sel_gold_q <= 1'b0;
      tbl_sel_mutant_q <= 1'b0;
    end else if (free_clear) begin
      started_q <= 1'b0;
      tbl_sel_gold_q <= 1'b0;
      tbl_sel_mutant_q <= 1'b1;
    end else if (frame_start) begin
      started_q <= 1'b1;
      tbl_sel_gold_q <= free_tbl_sel;
      tbl_sel_mutant_q <= free_tbl_sel;
    end
  end

  // BLOCK RELEASE SELECT
  // The register is read only into the descriptor on an accept.
  logic release_gold;
  logic release_mutant;

  assign release_gold   = frame_start ? free_tbl_sel : tbl_sel_gold_q;
  assign release_mutant = frame_start ? free_tbl_sel : tbl_sel_mutant_q;

  // Without a frame since the clear, only a frame start is accepted, and it
  // takes the mode's select. Every frame start loads both forms alike.
  always_comb begin
    if (accept) begin
      a_m095_release : assert (release_gold == release_mutant);
    end
    if (started_q) begin
      a_m095_same : assert (tbl_sel_gold_q == tbl_sel_mutant_q);
    end
  end

endmodule
