// kx of a training array PE against the one bit narrower kx_im port of mutant M233.
module ib_mutant_eq_m233_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    // PE 0 of a full chain, which has the deepest queues
    localparam int unsigned F_DEPTH = 2 * ELEM_MAX,
    localparam int unsigned F_EXTRA = ELEM_MAX,
    localparam int unsigned B_DEPTH = ELEM_MAX - 1,
    localparam int unsigned B_TRAIN_DEPTH = 1,
    localparam int unsigned KXS_W = SGR_X_W + PF_M_W + 1,
    localparam int signed KX_TOP = 2 ** PF_M_W - 1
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
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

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

  // PHASE CHANGES
  // The harness changes the phase only while this PE has no visit in its
  // scalar path, no pop and no u update read. On the chain this is
  // a_phase_idle of formal/ib_solve_fv.sv, proved by solve_order_prove
  // with the solver's rule that the phase changes only with no row in flight
  // and none admitted, and checked in simulation by ib_sgr_pe_chk.
  logic idle;

  assign idle = u_pe.u_scalar.valid_q == '0 && !u_pe.pop_active
      && u_pe.u_update.read_left_q == '0 && !u_pe.u_update.valid_d1_q;

  always_comb begin
    if (rst_n && back_phase != u_pe.back_q) begin
      m_m233_phase : assume (idle);
    end
  end

  // SAMPLE BITS ALONG THE VISIT
  // Every stage from 2 to KX_AT holds the bit length of its own head.
  function automatic logic [4:0] head_bits(input ib_sgr_x_t head);
    logic [SGR_X_W-1:0] mag_re;
    logic [SGR_X_W-1:0] mag_im;
    mag_re = head.re[SGR_X_W-1] ? SGR_X_W'(-head.re) : SGR_X_W'(head.re);
    mag_im = head.im[SGR_X_W-1] ? SGR_X_W'(-head.im) : SGR_X_W'(head.im);
    head_bits = bit_length((mag_re > mag_im) ? mag_re : mag_im);
  endfunction

  for (genvar stage = 2; stage <= KX_AT; stage++) begin : g_bits
    always_comb begin
      if (u_pe.u_scalar.valid_q[stage]) begin
        a_m233_bits : assert (u_pe.u_scalar.bits_q[stage] == head_bits(u_pe.u_scalar.x_q[stage]));
      end
    end
  end

  // RANGE OF kx_im
  // With |x.im| below 2^b and kap.m below 2^18, the product is at most
  // (2^b - 1)(2^18 - 1), written with shifts to keep the solver linear, and
  // kx_im lands within +-(2^18 - 1).
  function automatic logic signed [KXS_W:0] product_limit(input logic [4:0] bits);
    product_limit = ((KXS_W + 1)'(1) <<< (bits + PF_M_W)) - ((KXS_W + 1)'(1) <<< bits)
        - (KXS_W + 1)'(KX_TOP);
  endfunction

  logic signed [KXS_W:0] forward_product;
  logic signed [KXS_W:0] forward_limit;
  logic kx_read;

  assign forward_product = (KXS_W + 1)'(u_pe.u_scalar.kx_im_s28_q);
  assign forward_limit = product_limit(u_pe.u_scalar.bits_q[KX_AT+2]);
  assign kx_read = u_pe.u_update.read_left_q != '0 || u_pe.u_update.valid_d1_q;

  always_comb begin
    if (rst_n) begin
      a_m233_back : assert (!(u_pe.back_q && kx_read));
    end
    if (u_pe.u_scalar.valid_q[KX_AT+2] && !u_pe.back_q) begin
      a_m233_product : assert (forward_product <= forward_limit && forward_product >= -forward_limit);
    end
    if (kx_read) begin
      a_m233_range : assert (u_pe.kx_im <= KX_W'(KX_TOP) && u_pe.kx_im >= -KX_W'(KX_TOP));
    end
  end

endmodule
