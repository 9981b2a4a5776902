// Forward row total of ib_slv_fetch against mutant M256, which resets it high.
module ib_mutant_eq_m256_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    localparam int unsigned GROUPS_MAX = CBIN_MAX / SLOTS_WC,
    localparam int unsigned GROUP_W = (GROUPS_MAX > 1) ? $clog2(GROUPS_MAX) : 1,
    localparam int unsigned FETCH_W = GROUP_W + SLOT_WC_W + DIR_W + 1
) (
    input logic clk,
    input logic free_rst_n,
    input logic restart,
    input logic active,
    input logic [BEAM_MAX-1:0] beams,
    input logic [NCNT_W-1:0] n_elem,
    input logic [KLOG_W-1:0] k_log2,
    input logic [GROUP_W-1:0] group_last,
    input logic [SLOT_WC_W-1:0] slot_last,
    input logic scan,
    input logic [GROUP_W-1:0] scan_group,
    input logic [DIR_W-1:0] scan_first_dir,
    input logic [SLOT_WC_W-1:0] scan_first_slot,
    input logic [DIR_W-1:0] scan_last_dir,
    input logic forward_step,
    input logic [CHAINS-1:0] take,
    input logic take_load,
    input logic [NCNT_W-1:0] take_pivot,
    input logic [CHAINS-1:0] rd_en,
    input logic [CHAINS-1:0][ELEM_W-1:0] rd_elem,
    input logic stg_slv_valid,
    input ib_stg_t [CHAINS-1:0] stg_slv_a
);

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;
  logic fresh_q;  // no clock out of reset yet

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
    end else begin
      fresh_q <= 1'b0;
    end
  end

  // SEQUENCER AFTER RESET
  // ib_slv resets into ST_IDLE with the array hold low. Its first clock out
  // of reset therefore restarts the fetch and lets no request out.
  always_comb begin
    if (fresh_q) begin
      assume (!active);
      if (rst_n) assume (restart);
    end
  end

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  logic quiet;
  logic forward_ready_next;
  ib_sgr_x_t [CHAINS-1:0] rd_data;
  logic slv_stg_req_valid;
  ib_stg_req_t slv_stg_req;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_slv_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart),
      .active(active),
      .quiet(quiet),
      .beams(beams),
      .n_elem(n_elem),
      .k_log2(k_log2),
      .group_last(group_last),
      .slot_last(slot_last),
      .scan(scan),
      .scan_group(scan_group),
      .scan_first_dir(scan_first_dir),
      .scan_first_slot(scan_first_slot),
      .scan_last_dir(scan_last_dir),
      .forward_ready_next(forward_ready_next),
      .forward_step(forward_step),
      .take(take),
      .take_load(take_load),
      .take_pivot(take_pivot),
      .rd_en(rd_en),
      .rd_elem(rd_elem),
      .rd_data(rd_data),
      .slv_stg_req_valid(slv_stg_req_valid),
      .slv_stg_req(slv_stg_req),
      .stg_slv_valid(stg_slv_valid),
      .stg_slv_a(stg_slv_a)
  );

  // MUTANT TOTAL
  // The mutant's register, loaded by the design's own terms. The total is
  // read only by fetch_active, so the mutant stands for the design as long
  // as that term agrees.
  logic [FETCH_W-1:0] total_mutant_q;
  logic fetch_active_mutant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_mutant_q <= '1;
    end else if (restart && scan) begin
      total_mutant_q <= u_fetch.scan_total;
    end else if (restart) begin
      total_mutant_q <= FETCH_W'(u_fetch.beam_count) * FETCH_W'({group_last, slot_last} + 1'b1);
    end
  end

  assign fetch_active_mutant = active && u_fetch.fetched_q < total_mutant_q && u_fetch.fetch_room;

  // AGREEMENT
  always_comb begin
    if (!start_q) begin
      a_active : assert (fetch_active_mutant == u_fetch.fetch_active);
      a_total : assert (fresh_q || total_mutant_q == u_fetch.forward_total_q);
    end
  end

endmodule
