// Reset of a training array PE against the backward phase copy that mutant M216 resets high.
module ib_mutant_eq_m216_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    // PE 0 of a full chain, which has the deepest queues
    localparam int unsigned F_DEPTH = 2 * ELEM_MAX,
    localparam int unsigned F_EXTRA = ELEM_MAX,
    localparam int unsigned B_DEPTH = ELEM_MAX - 1,
    localparam int unsigned B_TRAIN_DEPTH = 1
) (
    input logic clk,

    input logic free_rst_n,
    input logic clear,
    input ib_sgr_pe_cfg_t cfg,
    input logic solve_mode,
    input logic back_phase,
    input logic f_reserve_valid,
    input logic [QCNT_W-1:0] f_reserve_count,
    input logic f_announce_valid,
    input logic [ROW_W-1:0] f_announce_tag,
    input logic f_push_valid,
    input ib_sgr_x_t f_push_data,
    input logic b_reserve_valid,
    input logic [QCNT_W-1:0] b_reserve_count,
    input logic b_announce_valid,
    input logic [ROW_W-1:0] b_announce_tag,
    input logic b_push_valid,
    input ib_sgr_x_t b_push_data,
    input logic [QCNT_W-1:0] next_room,
    input logic [QCNT_W-1:0] prev_room,
    input logic [ROWS-1:0][CBIN_W-1:0] row_bins,
    input logic [ROWS-1:0][UADDR_W-1:0] row_ubases,
    input logic [ROWS-1:0][WC_UAW-1:0] row_cbases,
    input ib_sgr_row_t [ROWS-1:0] rows,
    input ib_sgr_w_t [ROWS-1:0] weights,
    input ib_dq_t d_rd_data,
    input ib_u_t u_rd_data
);

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // The mutant's copy of back_phase differs from the design's while this
  // flag is set: in reset and in the first clock after it.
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
  logic [QCNT_W-1:0] f_room;
  logic [QCNT_W-1:0] b_room;
  ib_sgr_dest_e out_reserve_dest;
  logic [QCNT_W-1:0] out_reserve_count;
  ib_sgr_dest_e out_announce_dest;
  logic [ROW_W-1:0] out_announce_tag;
  ib_sgr_dest_e out_push_dest;
  ib_sgr_x_t out_push_data;
  logic w_wr_valid;
  logic [ROW_W-1:0] w_wr_tag;
  ib_sgr_w_t w_wr_value;
  logic d_rd_en;
  logic [TST_DAW-1:0] d_rd_addr;
  logic d_wr_en;
  logic [TST_DAW-1:0] d_wr_addr;
  ib_dq_t d_wr_data;
  logic u_rd_en;
  logic [UADDR_W-1:0] u_rd_addr;
  logic [CBIN_W-1:0] u_rd_bin;
  logic u_wr_en;
  logic [UADDR_W-1:0] u_wr_addr;
  ib_u_t u_wr_data;
  logic retire_valid;
  logic [ROW_W-1:0] retire_tag;
  logic result_valid;
  ib_sgr_x_t result_data;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_sgr_pe #(
      .F_DEPTH(F_DEPTH),
      .F_EXTRA(F_EXTRA),
      .B_DEPTH(B_DEPTH),
      .B_TRAIN_DEPTH(B_TRAIN_DEPTH)
  ) u_pe (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .cfg(cfg),
      .solve_mode(solve_mode),
      .back_phase(back_phase),
      .f_reserve_valid(f_reserve_valid),
      .f_reserve_count(f_reserve_count),
      .f_room(f_room),
      .f_announce_valid(f_announce_valid),
      .f_announce_tag(f_announce_tag),
      .f_push_valid(f_push_valid),
      .f_push_data(f_push_data),
      .b_reserve_valid(b_reserve_valid),
      .b_reserve_count(b_reserve_count),
      .b_room(b_room),
      .b_announce_valid(b_announce_valid),
      .b_announce_tag(b_announce_tag),
      .b_push_valid(b_push_valid),
      .b_push_data(b_push_data),
      .next_room(next_room),
      .prev_room(prev_room),
      .out_reserve_dest(out_reserve_dest),
      .out_reserve_count(out_reserve_count),
      .out_announce_dest(out_announce_dest),
      .out_announce_tag(out_announce_tag),
      .out_push_dest(out_push_dest),
      .out_push_data(out_push_data),
      .row_bins(row_bins),
      .row_ubases(row_ubases),
      .row_cbases(row_cbases),
      .rows(rows),
      .weights(weights),
      .w_wr_valid(w_wr_valid),
      .w_wr_tag(w_wr_tag),
      .w_wr_value(w_wr_value),
      .d_rd_en(d_rd_en),
      .d_rd_addr(d_rd_addr),
      .d_rd_data(d_rd_data),
      .d_wr_en(d_wr_en),
      .d_wr_addr(d_wr_addr),
      .d_wr_data(d_wr_data),
      .u_rd_en(u_rd_en),
      .u_rd_addr(u_rd_addr),
      .u_rd_bin(u_rd_bin),
      .u_rd_data(u_rd_data),
      .u_wr_en(u_wr_en),
      .u_wr_addr(u_wr_addr),
      .u_wr_data(u_wr_data),
      .retire_valid(retire_valid),
      .retire_tag(retire_tag),
      .result_valid(result_valid),
      .result_data(result_data)
  );

  // GATES OF back_q
  // Every use of the copy is qualified by one of these terms: the choice
  // (lengths, sides, u addresses, issue result), the pops (phantom, x
  // source), the stream products (sum inversion, forward flag, backward
  // sum and output line), the reads (z read, u direction), the scalar
  // visit line (u update start, kap operands, kx parts) and the y line.
  // The one plain use selects the next announce, whose tag is not read
  // while its destination is none.
  always_comb begin
    if (differ_q) begin
      a_m216_pick : assert (!u_pe.pick);
      a_m216_pop : assert (!u_pe.pop_active);
      a_m216_issue : assert (u_pe.issue_valid_q == '0);
      a_m216_announce : assert (u_pe.announce_dest_q == {BACK_DELAY{DEST_NONE}});
      a_m216_read : assert (!u_pe.u_read.read_q);
      a_m216_product : assert (!u_pe.u_stream.product_s2_q && !u_pe.u_stream.product_s3_q);
      a_m216_phantom : assert (!u_pe.u_stream.phantom_s3_q);
      a_m216_visit : assert (u_pe.u_scalar.valid_q == '0);
      a_m216_y : assert (u_pe.u_stream.u_y.valid_q == '0);
    end
  end

  // The announce register shows the differing tag in the clock after, with
  // no destination.
  logic after_q;

  always_ff @(posedge clk) after_q <= differ_q;

  always_comb begin
    if (after_q && rst_n) begin
      a_m216_tag : assert (out_announce_dest == DEST_NONE);
    end
  end

endmodule
