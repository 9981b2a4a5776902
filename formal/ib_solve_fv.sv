// Progress of every row kind through one chain, with the solver's modes chosen freely.
module ib_solve_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned PE_COUNT = 2,  // PEs 0 and 1 serve every N up to 4
    parameter int unsigned N_MAX = 4,
    parameter int unsigned RETIRE_GAP = 64,  // clocks with rows in flight and no retire
    parameter bit BOUND_CHECK = 1'b1,
    parameter bit ORDER_CHECK = 1'b1,
    parameter bit FULL_OFFER = 1'b0  // every bin on offer, no drop
) (
    input logic clk,

    // FREE CHOICES
    input logic [       1:0] free_n,
    input logic [CBIN_W-1:0] free_offer_bin,
    input logic              free_offer,      // a bin is put on offer
    input logic              free_drop,       // the offer is withdrawn
    input logic              free_admit,      // admission allowed by the array top
    input logic              free_solve,      // the solver holds the array from the next idle clock
    input logic              free_back,       // backward phase from the next idle clock
    input logic              free_forward,    // a frozen row rather than a loading row
    input logic              free_stored,     // a loading row reads the stored state
    input logic              free_watch       // the row taken now is the one watched
);

  localparam int unsigned K_LOG2 = KLOG_MIN;
  localparam int unsigned BINS = (2 ** K_LOG2) / CHAINS;
  localparam int unsigned GAP_W = $clog2(RETIRE_GAP + 1);
  localparam int unsigned COUNT_W = ROW_W + 1;

  // RESET AND MODE
  // The proof starts from this initial value, as nothing above the harness
  // can reset it.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT

  // The units reset on rst_n asynchronously and the harness synchronously.
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  logic [NCNT_W-1:0] n_q;
  logic [NCNT_W-1:0] n_elem;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  always_ff @(posedge clk) if (start_q) n_q <= n_elem;

  always_comb begin
    n_elem = n_q;
    if (start_q) begin
      n_elem = NCNT_W'(free_n) + NCNT_W'(2);
      if (n_elem > NCNT_W'(N_MAX)) n_elem = NCNT_W'(N_MAX);
    end
  end

  // SOLVER PHASES
  // The sequencer raises and lowers the hold and the backward phase only
  // while no row is in flight and none is being admitted, so the harness
  // changes them only in an idle clock with admission off.
  logic idle;
  logic solve_q;
  logic back_q;
  ib_sgr_row_t solve_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solve_q <= 1'b0;
      back_q  <= 1'b0;
    end else if (idle && !free_admit) begin
      solve_q <= free_solve;
      back_q  <= free_solve && free_back;
    end
  end

  always_comb begin
    solve_row = '0;
    if (back_q) begin
      solve_row.kind = KIND_BACK;
    end else if (free_forward) begin
      solve_row.kind = KIND_FORWARD;
    end else begin
      solve_row.kind   = KIND_LOAD;
      solve_row.stored = free_stored;
    end
  end

  // OFFER
  logic [CBIN_MAX-1:0] avail_q;
  logic take;
  logic [CBIN_W-1:0] take_bin;

  always_ff @(posedge clk) begin
    if (FULL_OFFER) begin
      avail_q <= CBIN_MAX'((1 << BINS) - 1);
    end else if (!rst_n || free_drop) begin
      avail_q <= '0;
    end else begin
      if (take) avail_q[take_bin] <= 1'b0;
      if (free_offer && free_offer_bin < CBIN_W'(BINS)) avail_q[free_offer_bin] <= 1'b1;
    end
  end

  // CHAIN
  // Data inputs are tied off, as the schedule never depends on them.
  logic retire;
  logic [CBIN_W-1:0] retire_bin;
  logic result_valid;
  // Addresses and data are not checked here, and of the row only its kind.
  // verilator lint_off UNUSEDSIGNAL
  ib_sgr_row_t retire_row;
  logic rd_en;
  logic [CBIN_W-1:0] rd_bin;
  logic [ELEM_W-1:0] rd_elem;
  logic adm_valid;
  ib_adm_req_t adm_req;
  ib_sgr_x_t result_data;
  ib_sgr_w_t retire_weight;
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
  // verilator lint_on UNUSEDSIGNAL

  ib_sgr_chain #(
      .PE_COUNT(PE_COUNT),
      .N_LIMIT (N_MAX)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .n_elem(n_q),
      .k_log2(KLOG_W'(K_LOG2)),
      .admit_enable(free_admit),
      .lambda(LAMBDA_W'(16'hFF00)),
      .linv(PF_ZERO),
      .solve_mode(solve_q),
      .back_phase(back_q),
      .solve_row(solve_row),
      .solve_weight('0),
      .solve_x('0),
      .result_valid(result_valid),
      .result_data(result_data),
      .avail(avail_q),
      .take(take),
      .take_bin(take_bin),
      .rd_en(rd_en),
      .rd_bin(rd_bin),
      .rd_elem(rd_elem),
      .rd_data('0),
      .adm_valid(adm_valid),
      .adm_req(adm_req),
      .adm('0),
      .d_rd_en(d_rd_en),
      .d_rd_addr(d_rd_addr),
      .d_rd_data('0),
      .d_wr_en(d_wr_en),
      .d_wr_addr(d_wr_addr),
      .d_wr_data(d_wr_data),
      .u_rd_en(u_rd_en),
      .u_rd_addr(u_rd_addr),
      .u_rd_bin(u_rd_bin),
      .u_rd_data('0),
      .u_wr_en(u_wr_en),
      .u_wr_addr(u_wr_addr),
      .u_wr_data(u_wr_data),
      .retire(retire),
      .retire_bin(retire_bin),
      .retire_row(retire_row),
      .retire_weight(retire_weight),
      .idle(idle)
  );

  // ROWS IN FLIGHT
  // The row kind is sampled at admission, a clock before the take.
  ib_sgr_kind_e taken_kind_q;

  always_ff @(posedge clk) taken_kind_q <= solve_row.kind;

  // Every row follows the same queues, so rows retire in the order they
  // were taken. The watched row is the one taken with free_watch set, and
  // it retires with the retire that finds no older row ahead of it.
  logic [COUNT_W-1:0] flight_q;
  logic watching_q;
  logic [CBIN_W-1:0] watch_bin_q;
  ib_sgr_kind_e watch_kind_q;
  logic [COUNT_W-1:0] ahead_q;
  logic watch_retire;
  logic [GAP_W-1:0] gap_q;

  assign watch_retire = watching_q && retire && ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
      watching_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      flight_q <= flight_q + COUNT_W'(take) - COUNT_W'(retire);
      if (!watching_q && take && free_watch) begin
        watching_q   <= 1'b1;
        watch_bin_q  <= take_bin;
        watch_kind_q <= solve_q ? taken_kind_q : KIND_TRAIN;
        ahead_q      <= flight_q - COUNT_W'(retire);
      end else if (watch_retire) begin
        watching_q <= 1'b0;
      end else if (watching_q && retire) begin
        ahead_q <= ahead_q - COUNT_W'(1);
      end
    end
  end

  // Clocks since the last retire while a row is admitted or in flight
  always_ff @(posedge clk) begin
    if (!rst_n || idle || retire) begin
      gap_q <= '0;
    end else if (gap_q != GAP_W'(RETIRE_GAP)) begin
      gap_q <= gap_q + GAP_W'(1);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    a_take_in_mode : assert (!rst_n || !(take && take_bin >= CBIN_W'(BINS)));
  end

  // The order and flight checks need far more effort from the solvers than
  // the retire gap, so each proof can leave them out.
  if (ORDER_CHECK) begin : g_order
    always_ff @(posedge clk) begin
      a_retire_in_flight : assert (!rst_n || !(retire && flight_q == '0));
      a_flight_rows : assert (!rst_n || flight_q <= COUNT_W'(ROWS));
      a_idle_empty : assert (!rst_n || idle == (flight_q == '0 && !take));
      a_retire_order : assert (!rst_n || !watch_retire || retire_bin == watch_bin_q);
      a_retire_kind : assert (!rst_n || !watch_retire || retire_row.kind == watch_kind_q);
      a_result_back : assert (!rst_n || !result_valid || back_q);
      a_no_stale_write : assert (!rst_n || flight_q != '0 || (d_wr_en == '0 && u_wr_en == '0));
      // the stored state is only read while the solver holds the array
      a_solve_no_store_write : assert (!rst_n || !solve_q || (d_wr_en == '0 && u_wr_en == '0));
    end
  end

  // A retire comes at least every RETIRE_GAP clocks while rows are in
  // flight. With in-order retire and at most ROWS rows in flight, every
  // admitted row retires within ROWS * RETIRE_GAP clocks, and a row taken
  // into an idle chain within RETIRE_GAP, so no chain deadlocks.
  if (BOUND_CHECK) begin : g_bound
    always_ff @(posedge clk) begin
      a_retire_gap : assert (!rst_n || gap_q < GAP_W'(RETIRE_GAP));
    end
  end

  always_ff @(posedge clk) begin
    c_back_retire :
    cover (rst_n && retire && retire_row.kind == KIND_BACK && n_q == NCNT_W'(N_MAX));
    c_back_result : cover (rst_n && result_valid && n_q == NCNT_W'(N_MAX));
    c_forward_retire : cover (rst_n && retire && retire_row.kind == KIND_FORWARD);
    c_load_retire : cover (rst_n && retire && retire_row.kind == KIND_LOAD);
    c_back_two_in_flight : cover (rst_n && back_q && flight_q == COUNT_W'(2));
  end

endmodule
