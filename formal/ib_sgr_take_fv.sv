// Admission time of one chain against the rule the solver harness assumes.
module ib_sgr_take_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned N_ELEM   = 2,
    parameter int unsigned TAKE_GAP = 2   // clocks the solver harness lets an admissible row wait
) (
    input logic clk,

    // FREE CHOICES
    input logic         [ CBIN_MAX-1:0]            free_avail,
    input ib_sgr_row_t                             free_row,
    input ib_sgr_w_t                               free_weight,
    input ib_sgr_x_t                               free_x,
    input ib_trn_elem_t                            free_rd_data,
    input ib_adm_t                                 free_adm,
    input logic         [ LAMBDA_W-1:0]            free_lambda,
    input ib_sgr_pf_t                              free_linv,
    input logic         [CHAIN_PES-1:0]            free_w_valid,
    input logic         [CHAIN_PES-1:0][ROW_W-1:0] free_w_tag,
    input ib_sgr_w_t    [CHAIN_PES-1:0]            free_w_value
);

  localparam int unsigned PACE_W = NCNT_W + 1;
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned FLIGHT_W = ROW_W + 1;

  // RESET
  // The proof starts from this initial value, as nothing above the harness
  // can reset it.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT

  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // SOLVE OFFER
  // Forward rows of K = 16 at N = 2, with PE 0 always having room and no
  // row retiring, so only the bin choice and the pace can hold a take back.
  // An offer stays until its take shows, as the solver keeps it.
  logic [CBIN_MAX-1:0] avail;
  ib_sgr_row_t row;
  logic take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      avail <= '0;
    end else if (take || avail == '0) begin
      avail <= free_avail & CBIN_MAX'((1 << (16 / CHAINS)) - 1);
    end
  end

  always_comb begin
    row = free_row;
    row.kind = KIND_FORWARD;
  end

  // ADMISSION
  // verilator lint_off UNUSEDSIGNAL
  logic [CBIN_W-1:0] take_bin;
  logic rd_en;
  logic [CBIN_W-1:0] rd_bin;
  logic [ELEM_W-1:0] rd_elem;
  logic adm_valid;
  ib_adm_req_t adm_req;
  logic first_reserve_valid;
  logic [QCNT_W-1:0] first_reserve_count;
  logic first_announce_valid;
  logic [ROW_W-1:0] first_announce_tag;
  logic first_push_valid;
  ib_sgr_x_t first_push_data;
  logic [ROWS-1:0][CBIN_W-1:0] row_bins;
  logic [ROWS-1:0][UADDR_W-1:0] row_ubases;
  logic [ROWS-1:0][WC_UAW-1:0] row_cbases;
  ib_sgr_row_t [ROWS-1:0] rows;
  ib_sgr_w_t [ROWS-1:0] weights;
  logic retire;
  logic [CBIN_W-1:0] retire_bin;
  logic idle;
  // verilator lint_on UNUSEDSIGNAL

  ib_sgr_adm u_adm (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .n_elem(NCNT_W'(N_ELEM)),
      .k_log2(KLOG_W'(KLOG_MIN)),
      .admit_enable(1'b1),
      .lambda(free_lambda),
      .linv(free_linv),
      .solve_mode(1'b1),
      .solve_row(row),
      .solve_weight(free_weight),
      .solve_x(free_x),
      .avail(avail),
      .take(take),
      .take_bin(take_bin),
      .rd_en(rd_en),
      .rd_bin(rd_bin),
      .rd_elem(rd_elem),
      .rd_data(free_rd_data),
      .adm_valid(adm_valid),
      .adm_req(adm_req),
      .adm(free_adm),
      .first_room(QCNT_W'(2 * N_ELEM)),
      .first_reserve_valid(first_reserve_valid),
      .first_reserve_count(first_reserve_count),
      .first_announce_valid(first_announce_valid),
      .first_announce_tag(first_announce_tag),
      .first_push_valid(first_push_valid),
      .first_push_data(first_push_data),
      .row_bins(row_bins),
      .row_ubases(row_ubases),
      .row_cbases(row_cbases),
      .rows(rows),
      .weights(weights),
      .w_wr_valid(free_w_valid),
      .w_wr_tag(free_w_tag),
      .w_wr_value(free_w_value),
      .retire_valid(1'b0),
      .retire_tag('0),
      .retire(retire),
      .retire_bin(retire_bin),
      .idle(idle)
  );

  // RULE OF THE SOLVER HARNESS
  // The take shows in the clock after the admission, so the pace and the
  // wait restart on the take.
  logic [PACE_W-1:0] pace_q;
  logic [WAIT_W-1:0] wait_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic admissible;
  logic admitted;

  assign admissible = avail != '0 && pace_q == '0 && flight_q != FLIGHT_W'(ROWS);
  assign admitted   = u_adm.admit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pace_q   <= '0;
      wait_q   <= '0;
      flight_q <= '0;
    end else begin
      if (admitted) begin
        pace_q <= PACE_W'(N_ELEM + SOLVE_GAP - 1);
      end else if (pace_q != '0) begin
        pace_q <= pace_q - PACE_W'(1);
      end
      wait_q   <= (admitted || !admissible) ? '0 : wait_q + WAIT_W'(1);
      flight_q <= flight_q + FLIGHT_W'(take);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_take_gap : assert (!admissible || admitted || wait_q < WAIT_W'(TAKE_GAP - 1));
    end
  end

  // HELPER INVARIANTS
  logic [FLIGHT_W-1:0] used_count;

  always_comb begin
    used_count = '0;
    for (int tag = 0; tag < ROWS; tag++) used_count = used_count + FLIGHT_W'(u_adm.used_q[tag]);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_pace : assert (pace_q == u_adm.pace_q);
      a_used : assert (used_count == flight_q + FLIGHT_W'(take));
      a_idle_bins : assert (u_adm.busy_q == '0);
      a_take_pace : assert (!take || pace_q != '0);
      a_seen : assert (wait_q == '0 || u_adm.eligible_q == avail);
      a_chosen :
      assert (wait_q < WAIT_W'(2) || (u_adm.candidate_valid_q && avail[u_adm.candidate_q]));
    end
  end

endmodule
