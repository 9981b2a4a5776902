// Destinations of a training array chain against the room select that mutant M212 cuts short.
module ib_mutant_eq_m212_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    localparam int unsigned PE_COUNT = CHAIN_PES,
    localparam int unsigned LAST = PE_COUNT - 1
) (
    input logic clk,

    input logic                               free_rst_n,
    input logic                               clear,
    input logic         [         NCNT_W-1:0] n_elem,
    input logic         [         KLOG_W-1:0] k_log2,
    input logic                               admit_enable,
    input logic         [       LAMBDA_W-1:0] lambda,
    input ib_sgr_pf_t                         linv,
    input logic                               solve_mode,
    input logic                               back_phase,
    input ib_sgr_row_t                        solve_row,
    input ib_sgr_w_t                          solve_weight,
    input ib_sgr_x_t                          solve_x,
    input logic         [       CBIN_MAX-1:0] avail,
    input ib_trn_elem_t                       rd_data,
    input ib_adm_t                            adm,
    input ib_dq_t       [       PE_COUNT-1:0] d_rd_data,
    input ib_u_t        [       PE_COUNT-1:0] u_rd_data
);

  // RESET
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // The chain takes N from the validated mode register.
  always_comb begin
    m_m212_n : assume (n_elem >= NCNT_W'(2) && n_elem <= NCNT_W'(ELEM_MAX));
  end

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  logic result_valid;
  ib_sgr_x_t result_data;
  logic take;
  logic [CBIN_W-1:0] take_bin;
  logic rd_en;
  logic [CBIN_W-1:0] rd_bin;
  logic [ELEM_W-1:0] rd_elem;
  logic adm_valid;
  ib_adm_req_t adm_req;
  logic [PE_COUNT-1:0] d_rd_en;
  logic [PE_COUNT-1:0][TST_DAW-1:0] d_rd_addr;
  logic [PE_COUNT-1:0] d_wr_en;
  logic [PE_COUNT-1:0][TST_DAW-1:0] d_wr_addr;
  ib_dq_t [PE_COUNT-1:0] d_wr_data;
  logic [PE_COUNT-1:0] u_rd_en;
  logic [PE_COUNT-1:0][UADDR_W-1:0] u_rd_addr;
  logic [PE_COUNT-1:0][CBIN_W-1:0] u_rd_bin;
  logic [PE_COUNT-1:0] u_wr_en;
  logic [PE_COUNT-1:0][UADDR_W-1:0] u_wr_addr;
  ib_u_t [PE_COUNT-1:0] u_wr_data;
  logic retire;
  logic [CBIN_W-1:0] retire_bin;
  ib_sgr_row_t retire_row;
  ib_sgr_w_t retire_weight;
  logic idle;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_sgr_chain #(
      .PE_COUNT(PE_COUNT)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .n_elem(n_elem),
      .k_log2(k_log2),
      .admit_enable(admit_enable),
      .lambda(lambda),
      .linv(linv),
      .solve_mode(solve_mode),
      .back_phase(back_phase),
      .solve_row(solve_row),
      .solve_weight(solve_weight),
      .solve_x(solve_x),
      .result_valid(result_valid),
      .result_data(result_data),
      .avail(avail),
      .take(take),
      .take_bin(take_bin),
      .rd_en(rd_en),
      .rd_bin(rd_bin),
      .rd_elem(rd_elem),
      .rd_data(rd_data),
      .adm_valid(adm_valid),
      .adm_req(adm_req),
      .adm(adm),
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
      .retire(retire),
      .retire_bin(retire_bin),
      .retire_row(retire_row),
      .retire_weight(retire_weight),
      .idle(idle)
  );

  // LAST PE
  // The PE reads next_room only for a forward visit sent to PE i + 1. The
  // last PE never sends one, so the value the mutant leaves there is never
  // chosen, and the other PEs see the same rooms in both forms.
  always_comb begin
    a_m212_dest : assert (u_chain.cfg_q[LAST].dest_f != DEST_NEXT);
  end

endmodule
