// Stream of a training array PE against the one bit narrower x' cast of mutant M084.
module ib_mutant_eq_m084_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    localparam int unsigned PR_W = SGR_X_W + SGR_U_W + 2 - SGR_U_FRAC
) (
    input logic clk,

    input logic         free_rst_n,
    input logic         clear,
    input logic         back_phase,
    input logic         pop_active,
    input logic         pop_first,
    input logic         pop_last,
    input logic         pop_phantom,
    input ib_sgr_x_t    pop_head,
    input ib_sgr_dest_e pop_dest,
    input logic         pop_result,
    input ib_u_t        u_word,
    input ib_pf_t       q,
    input ib_sgr_pf_t   linv,
    input ib_sgr_x_t    zv,
    input ib_sgr_pf_t   y_mul_product,
    input logic signed [SGR_X_W+PF_M_W:0] y_part_re,
    input logic signed [SGR_X_W+PF_M_W:0] y_part_im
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
  ib_sgr_dest_e out_push_dest;
  ib_sgr_x_t out_push_data;
  logic result_valid;
  ib_sgr_x_t result_data;
  logic element_valid;
  ib_sgr_x_t element_x;
  ib_u_t element_u;
  logic y_mul_valid;
  ib_sgr_pf_t y_mul_a;
  ib_sgr_pf_t y_mul_b;
  logic y_part_valid;
  ib_sgr_x_t y_part_x;
  logic [PF_M_W-1:0] y_part_m;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_sgr_pe_stream u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .back_phase(back_phase),
      .pop_active(pop_active),
      .pop_first(pop_first),
      .pop_last(pop_last),
      .pop_phantom(pop_phantom),
      .pop_head(pop_head),
      .pop_dest(pop_dest),
      .pop_result(pop_result),
      .u_word(u_word),
      .q(q),
      .linv(linv),
      .zv(zv),
      .out_push_dest(out_push_dest),
      .out_push_data(out_push_data),
      .result_valid(result_valid),
      .result_data(result_data),
      .element_valid(element_valid),
      .element_x(element_x),
      .element_u(element_u),
      .y_mul_valid(y_mul_valid),
      .y_mul_a(y_mul_a),
      .y_mul_b(y_mul_b),
      .y_mul_product(y_mul_product),
      .y_part_valid(y_part_valid),
      .y_part_x(y_part_x),
      .y_part_m(y_part_m),
      .y_part_re(y_part_re),
      .y_part_im(y_part_im)
  );

  // READS OF x_next.im
  // x_next leaves as element_x while element_valid is set, and as
  // out_push_data while the forward path gives it a destination. The mutant
  // drops the top bit of sum_im_s3_q, which changes nothing while the top
  // two bits agree.
  logic x_next_read;

  assign x_next_read = element_valid
      || (!u_stream.line_valid_q[BACK_DELAY] && out_push_dest != DEST_NONE);

  always_comb begin
    if (x_next_read) begin
      a_m084_sign : assert (u_stream.sum_im_s3_q[PR_W-1] == u_stream.sum_im_s3_q[PR_W-2]);
    end
  end

endmodule
