module ib_sgr_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned PE_COUNT = 2,  // PEs 0 and 1 serve every N up to 4
    parameter int unsigned N_MAX = 4,
    parameter int unsigned RETIRE_BOUND = 48,  // take to retire, in clocks
    parameter bit BOUND_CHECK = 1'b1,
    parameter bit FULL_OFFER = 1'b0  // every bin on offer, no drop and no clear
) (
    input logic clk,

    // FREE CHOICES
    input logic [     1:0] free_n,
    input logic [CBIN_W-1:0] free_offer_bin,
    input logic            free_offer,  // a bin is put on offer
    input logic            free_drop,  // the buffer on offer is dropped
    input logic            free_admit,  // admission allowed by the array top
    input logic            free_clear,
    input logic            free_watch  // the row taken now is the one timed
);

  localparam int unsigned K_LOG2 = KLOG_MIN;
  localparam int unsigned BINS = (2 ** K_LOG2) / CHAINS;
  localparam int unsigned AGE_W = $clog2(RETIRE_BOUND + 1);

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
  logic clear;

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

  assign clear = rst_n && free_clear && !FULL_OFFER;

  // TRAINING BUFFER OFFER
  // Bins come on offer at any time, a take clears its bit the next clock, and
  // the whole offer can be dropped, as a new generation does. A full offer
  // puts every bin back at once, which admits rows as fast as the chain
  // allows.
  logic [CBIN_MAX-1:0] avail_q;
  logic [CBIN_MAX-1:0] avail_past_q;
  logic take;
  logic [CBIN_W-1:0] take_bin;

  always_ff @(posedge clk) begin
    if (FULL_OFFER) begin
      avail_q <= CBIN_MAX'((1 << BINS) - 1);
    end else if (!rst_n || clear || free_drop) begin
      avail_q <= '0;
    end else begin
      if (take) avail_q[take_bin] <= 1'b0;
      if (free_offer && free_offer_bin < CBIN_W'(BINS)) avail_q[free_offer_bin] <= 1'b1;
    end
    avail_past_q <= avail_q;
  end

  // CHAIN
  // Data inputs are tied off, as the schedule never depends on them, and the
  // solver inputs are held low, so every row is a training row.
  logic rd_en;
  logic adm_valid;
  logic retire;
  logic [CBIN_W-1:0] retire_bin;
  logic idle;
  logic [PE_COUNT-1:0] d_rd_en;
  logic [PE_COUNT-1:0] d_wr_en;
  logic [PE_COUNT-1:0] u_rd_en;
  logic [PE_COUNT-1:0] u_wr_en;
  // Addresses and data are not checked here.
  // verilator lint_off UNUSEDSIGNAL
  logic [CBIN_W-1:0] rd_bin;
  logic [ELEM_W-1:0] rd_elem;
  ib_adm_req_t adm_req;
  logic [PE_COUNT-1:0][TST_DAW-1:0] d_rd_addr;
  logic [PE_COUNT-1:0][TST_DAW-1:0] d_wr_addr;
  ib_dq_t [PE_COUNT-1:0] d_wr_data;
  logic [PE_COUNT-1:0][UADDR_W-1:0] u_rd_addr;
  logic [PE_COUNT-1:0][CBIN_W-1:0] u_rd_bin;
  logic [PE_COUNT-1:0][UADDR_W-1:0] u_wr_addr;
  ib_u_t [PE_COUNT-1:0] u_wr_data;
  logic result_valid;
  ib_sgr_x_t result_data;
  ib_sgr_row_t retire_row;
  ib_sgr_w_t retire_weight;
  // verilator lint_on UNUSEDSIGNAL

  ib_sgr_chain #(
      .PE_COUNT(PE_COUNT),
      .N_LIMIT (N_MAX)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .n_elem(n_q),
      .k_log2(KLOG_W'(K_LOG2)),
      .admit_enable(free_admit),
      .lambda(LAMBDA_W'(16'hFF00)),
      .linv(PF_ZERO),
      .solve_mode(1'b0),
      .back_phase(1'b0),
      .solve_row('0),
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
  // Busy flags from the take and retire pulses, and the age of one row,
  // chosen freely among the takes, which the bound is checked on.
  logic [BINS-1:0] busy_q;
  logic watching_q;
  logic [CBIN_W-1:0] watch_bin_q;
  logic [AGE_W-1:0] watch_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_q <= '0;
      watching_q <= 1'b0;
      watch_age_q <= '0;
    end else begin
      if (retire && retire_bin < CBIN_W'(BINS)) busy_q[retire_bin] <= 1'b0;
      if (take && take_bin < CBIN_W'(BINS)) busy_q[take_bin] <= 1'b1;
      if (!watching_q && take && free_watch) begin
        watching_q  <= 1'b1;
        watch_bin_q <= take_bin;
        watch_age_q <= '0;
      end else if (watching_q && retire && retire_bin == watch_bin_q) begin
        watching_q <= 1'b0;
      end else if (watching_q && watch_age_q != AGE_W'(RETIRE_BOUND)) begin
        watch_age_q <= watch_age_q + AGE_W'(1);
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    // no row hazard: a bin is taken only while none of its rows is in flight
    a_no_row_hazard : assert (!rst_n || !(take && busy_q[take_bin]));
    a_take_offered : assert (!rst_n || !(take && !avail_past_q[take_bin]));
    a_take_in_mode : assert (!rst_n || !(take && take_bin >= CBIN_W'(BINS)));
    a_retire_busy : assert (!rst_n || !(retire && !busy_q[retire_bin]));
    a_idle_empty : assert (!rst_n || !(idle && busy_q != '0));
    // no state access after a clear until a new row is admitted
    a_no_stale_write : assert (!rst_n || clear || busy_q != '0 || (d_wr_en == '0 && u_wr_en == '0));
    a_no_stale_read : assert (!rst_n || clear || busy_q != '0 || take || (d_rd_en == '0 && u_rd_en == '0));
  end

  // Every admitted row retires within the bound, so no chain deadlocks.
  if (BOUND_CHECK) begin : g_bound
    always_ff @(posedge clk) begin
      a_retire_bound : assert (!rst_n || !watching_q || watch_age_q < AGE_W'(RETIRE_BOUND));
    end
  end

  always_ff @(posedge clk) begin
    c_retire_n4 : cover (rst_n && retire && n_q == NCNT_W'(N_MAX));
    c_busy_wait : cover (rst_n && avail_q[0] && busy_q[0] && free_admit && !take);
    c_two_in_flight : cover (rst_n && busy_q[0] && busy_q[1] && n_q == NCNT_W'(N_MAX));
    c_retire_after_wait : cover (rst_n && retire && retire_bin == '0 && avail_q[0] && busy_q[1]);
  end

endmodule
