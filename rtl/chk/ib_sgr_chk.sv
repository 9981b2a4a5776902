// Row hazard, take, retire, sweep and state port checks for ib_sgr.
module ib_sgr_chk
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned RETIRE_MAX = 150,  // admission to retire, the limit at N = 16
    parameter int unsigned SOLVE_RETIRE_MAX = 320  // a solve row, with the backward solve's delay
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    ctrl_dp_clear,
    input ib_trn_offer_t [CHAINS-1:0]              trn_sgr_offer,
    input logic          [CHAINS-1:0]              sgr_trn_take,
    input logic          [CHAINS-1:0][ CBIN_W-1:0] sgr_trn_take_bin,
    input logic          [CHAINS-1:0]              sgr_trn_rd_en,
    input logic          [CHAINS-1:0]              sgr_tst_adm_valid,
    input logic          [   PES-1:0]              sgr_tst_d_rd_en,
    input logic          [   PES-1:0][TST_DAW-1:0] sgr_tst_d_rd_addr,
    input logic          [   PES-1:0]              sgr_tst_d_wr_en,
    input logic          [   PES-1:0][TST_DAW-1:0] sgr_tst_d_wr_addr,
    input logic          [   PES-1:0]              sgr_tst_u_rd_en,
    input logic          [   PES-1:0][TST_UAW-1:0] sgr_tst_u_rd_addr,
    input logic          [   PES-1:0][ CBIN_W-1:0] sgr_tst_u_rd_bin,
    input logic          [   PES-1:0]              sgr_tst_u_wr_en,
    input logic          [   PES-1:0][TST_UAW-1:0] sgr_tst_u_wr_addr,
    input logic          [CHAINS-1:0]              sgr_tst_retire,
    input logic          [CHAINS-1:0][ CBIN_W-1:0] sgr_tst_retire_bin,
    input logic                                    sgr_tst_sweep,
    input logic                                    sgr_tst_gen,
    input logic                                    sgr_tst_idle,
    input logic                                    slv_sgr_hold,
    input logic                                    slv_sgr_back,
    input logic          [CHAINS-1:0]              sgr_slv_take,
    input ib_sgr_row_t   [CHAINS-1:0]              slv_sgr_row,
    input logic          [CHAINS-1:0]              sgr_slv_retire,
    input logic          [CHAINS-1:0][ CBIN_W-1:0] sgr_slv_retire_bin,
    input ib_sgr_row_t   [CHAINS-1:0]              sgr_slv_retire_row,
    input logic          [NCNT_W-1:0]              n_elem_q,
    input logic          [KLOG_W-1:0]              k_log2_q
);

  localparam int unsigned AGE_W = $clog2(SOLVE_RETIRE_MAX + 1);
  localparam int unsigned ADM_AT = TRN_RD_LAT + 2;  // take to admission request

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ROWS IN FLIGHT
  // A shadow of the busy flags from the take and retire pulses alone, for
  // training and loading rows. Forward and backward solve rows only need an
  // idle bin, and several of one bin may be in flight, so they are counted
  // per chain. A clear drops every row in flight.
  logic [CHAINS-1:0][CBIN_MAX-1:0] busy_q;
  logic [CHAINS-1:0][CBIN_MAX-1:0] solve_q;  // the row in flight is a loading row
  logic [AGE_W-1:0] age_q[CHAINS][CBIN_MAX];
  logic [CHAINS-1:0] any_take;
  logic [CHAINS-1:0] any_retire;
  logic [CHAINS-1:0] shared_take;
  logic [CHAINS-1:0] shared_retire;
  logic [CHAINS-1:0][ROW_W:0] shared_q;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_shared
    assign shared_take[chain] = sgr_slv_take[chain] && (slv_sgr_row[chain].kind == KIND_FORWARD
        || slv_sgr_row[chain].kind == KIND_BACK);
    assign shared_retire[chain] = sgr_slv_retire[chain]
        && (sgr_slv_retire_row[chain].kind == KIND_FORWARD
        || sgr_slv_retire_row[chain].kind == KIND_BACK);
  end

  assign any_take   = (sgr_trn_take | sgr_slv_take) & ~shared_take;
  assign any_retire = sgr_slv_retire & ~shared_retire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_q <= '0;
    end else if (ctrl_dp_clear) begin
      shared_q <= '0;
    end else begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        shared_q[chain] <= shared_q[chain] + (ROW_W + 1)'(shared_take[chain])
            - (ROW_W + 1)'(shared_retire[chain]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= '0;
      solve_q <= '0;
    end else if (ctrl_dp_clear) begin
      busy_q  <= '0;
      solve_q <= '0;
    end else begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        if (any_retire[chain]) busy_q[chain][sgr_slv_retire_bin[chain]] <= 1'b0;
        if (any_take[chain]) begin
          busy_q[chain][sgr_trn_take_bin[chain]]  <= 1'b1;
          solve_q[chain][sgr_trn_take_bin[chain]] <= sgr_slv_take[chain];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      for (int bin = 0; bin < CBIN_MAX; bin++) begin
        if (any_take[chain] && sgr_trn_take_bin[chain] == CBIN_W'(bin)) begin
          age_q[chain][bin] <= '0;
        end else if (busy_q[chain][bin] && age_q[chain][bin] != AGE_W'(SOLVE_RETIRE_MAX)) begin
          age_q[chain][bin] <= age_q[chain][bin] + AGE_W'(1);
        end
      end
    end
  end

  ib_trn_offer_t [CHAINS-1:0] offer_q;

  always_ff @(posedge clk) begin
    offer_q <= trn_sgr_offer;
  end

  // Each take is followed by one admission request at a fixed distance.
  logic [CHAINS-1:0][ADM_AT-1:0] admission_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admission_due_q <= '0;
    end else if (ctrl_dp_clear) begin
      admission_due_q <= '0;
    end else begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        admission_due_q[chain] <= {admission_due_q[chain][ADM_AT-2:0], sgr_trn_take[chain]};
      end
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    // no row hazard: a bin is taken only while no row of it is in flight
    a_take_idle_bin :
    assert property (sgr_trn_take[chain] || sgr_slv_take[chain]
        |-> !busy_q[chain][sgr_trn_take_bin[chain]]);
    a_shared_rows :
    assert property (shared_q[chain] <= (ROW_W + 1)'(ROWS));
    a_shared_retire :
    assert property (shared_retire[chain] |-> shared_q[chain] != '0);
    // rows come from the buffer or the solver, never both
    a_take_source :
    assert property (sgr_trn_take[chain] |-> !slv_sgr_hold);
    a_solve_take_held :
    assert property (sgr_slv_take[chain] |-> slv_sgr_hold);
    a_solve_retire_busy :
    assert property (any_retire[chain] |-> busy_q[chain][sgr_slv_retire_bin[chain]]);
    // The take is registered, so it names a bin on offer in the clock before.
    a_take_offered :
    assert property (sgr_trn_take[chain] |-> offer_q[chain].avail[sgr_trn_take_bin[chain]]);
    a_take_generation :
    assert property (sgr_trn_take[chain] |-> offer_q[chain].gen == sgr_tst_gen);
    a_take_in_mode :
    assert property (sgr_trn_take[chain] |->
        (32'(sgr_trn_take_bin[chain]) >> (k_log2_q - KLOG_W'(1))) == 0);
    a_retire_busy :
    assert property (sgr_tst_retire[chain] |-> busy_q[chain][sgr_tst_retire_bin[chain]]);
    // A clear in the clock of the take drops the row before its first read.
    a_reads_after_take :
    assert property (sgr_trn_take[chain] && !ctrl_dp_clear |=> sgr_trn_rd_en[chain]);
    a_admission_due :
    assert property (admission_due_q[chain][ADM_AT-1] && !ctrl_dp_clear |-> sgr_tst_adm_valid[chain]);
    a_admission_expected :
    assert property (sgr_tst_adm_valid[chain] |-> admission_due_q[chain][ADM_AT-1]);

    for (genvar bin = 0; bin < CBIN_MAX; bin++) begin : g_bin
      a_retire_bound :
      assert property (busy_q[chain][bin] && !solve_q[chain][bin]
          |-> age_q[chain][bin] < AGE_W'(RETIRE_MAX));
      a_solve_retire_bound :
      assert property (busy_q[chain][bin] && solve_q[chain][bin]
          |-> age_q[chain][bin] < AGE_W'(SOLVE_RETIRE_MAX));
    end
  end

  // MEASURED FIGURES
  // The largest take-to-retire latency and the shortest take interval of a
  // chain, per N, printed at the end of a run.
  int latency_max[ELEM_MAX+1];
  int interval_min[ELEM_MAX+1];
  longint cycle_q;
  longint last_take_q[CHAINS];

  initial begin
    for (int n = 0; n <= ELEM_MAX; n++) begin
      latency_max[n]  = 0;
      interval_min[n] = 0;
    end
    for (int chain = 0; chain < CHAINS; chain++) last_take_q[chain] = -1;
    cycle_q = 0;
  end

  always @(posedge clk) begin
    cycle_q <= cycle_q + 1;
    if (rst_n && !ctrl_dp_clear) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        if (sgr_tst_retire[chain] && busy_q[chain][sgr_tst_retire_bin[chain]]
            && !solve_q[chain][sgr_tst_retire_bin[chain]]
            && 32'(age_q[chain][sgr_tst_retire_bin[chain]]) + 1 > latency_max[n_elem_q]) begin
          latency_max[n_elem_q] = 32'(age_q[chain][sgr_tst_retire_bin[chain]]) + 1;
        end
        if (sgr_trn_take[chain]) begin
          if (last_take_q[chain] >= 0 && (interval_min[n_elem_q] == 0
              || cycle_q - last_take_q[chain] < longint'(interval_min[n_elem_q]))) begin
            interval_min[n_elem_q] = int'(cycle_q - last_take_q[chain]);
          end
          last_take_q[chain] = cycle_q;
        end
      end
    end else begin
      for (int chain = 0; chain < CHAINS; chain++) last_take_q[chain] = -1;
    end
  end

  final begin
    for (int n = 2; n <= ELEM_MAX; n++) begin
      if (latency_max[n] != 0) begin
        $display(
            "ib_sgr N = %0d: shortest take interval %0d clocks, largest retire latency %0d clocks",
            n, interval_min[n], latency_max[n]);
      end
    end
  end

  // SWEEP AND GENERATION
  a_sweep_idle :
  assert property (sgr_tst_sweep |-> busy_q == '0 && sgr_tst_idle);
  a_sweep_pulse :
  assert property (sgr_tst_sweep |=> !sgr_tst_sweep);
  a_generation_at_sweep :
  assert property (!$stable(sgr_tst_gen) |-> sgr_tst_sweep);
  a_idle_empty :
  assert property (sgr_tst_idle |-> busy_q == '0);
  a_generation_held :
  assert property (slv_sgr_hold |-> $stable(sgr_tst_gen));

  // SOLVER
  // The stored state is only read while the solver holds the array, and the
  // hold and the backward phase change only with no row in flight.
  a_solve_no_state_write :
  assert property (slv_sgr_hold |-> sgr_tst_d_wr_en == '0 && sgr_tst_u_wr_en == '0
      && sgr_tst_adm_valid == '0);
  a_hold_empty :
  assert property (!$stable(slv_sgr_hold) |-> busy_q == '0 && shared_q == '0);
  a_back_empty :
  assert property (!$stable(slv_sgr_back) |-> busy_q == '0 && shared_q == '0);
  a_back_held :
  assert property (slv_sgr_back |-> slv_sgr_hold);

  // STATE PORTS
  // One read and one write per bank and clock is built in; the addresses must
  // stay inside the mode's part of each bank.
  logic [TST_DAW:0] d_limit;
  logic [TST_UAW:0] u_limit;

  assign d_limit = (TST_DAW + 1)'(1) << k_log2_q;
  assign u_limit = (TST_UAW + 1)'((32'(1) << (k_log2_q - KLOG_W'(1))) * 32'(n_elem_q - NCNT_W'(1)));

  for (genvar pe = 0; pe < PES; pe++) begin : g_pe
    a_d_read_range :
    assert property (sgr_tst_d_rd_en[pe] |-> (TST_DAW + 1)'(sgr_tst_d_rd_addr[pe]) < d_limit);
    a_d_write_range :
    assert property (sgr_tst_d_wr_en[pe] |-> (TST_DAW + 1)'(sgr_tst_d_wr_addr[pe]) < d_limit);
    a_u_read_range :
    assert property (sgr_tst_u_rd_en[pe] |-> (TST_UAW + 1)'(sgr_tst_u_rd_addr[pe]) < u_limit);
    a_u_write_range :
    assert property (sgr_tst_u_wr_en[pe] |-> (TST_UAW + 1)'(sgr_tst_u_wr_addr[pe]) < u_limit);
    a_u_read_bin :
    assert property (sgr_tst_u_rd_en[pe] |->
        busy_q[pe/CHAIN_PES][sgr_tst_u_rd_bin[pe]] || ctrl_dp_clear);
  end

endmodule

bind ib_sgr ib_sgr_chk u_ib_sgr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .trn_sgr_offer(trn_sgr_offer),
    .sgr_trn_take(sgr_trn_take),
    .sgr_trn_take_bin(sgr_trn_take_bin),
    .sgr_trn_rd_en(sgr_trn_rd_en),
    .sgr_tst_adm_valid(sgr_tst_adm_valid),
    .sgr_tst_d_rd_en(sgr_tst_d_rd_en),
    .sgr_tst_d_rd_addr(sgr_tst_d_rd_addr),
    .sgr_tst_d_wr_en(sgr_tst_d_wr_en),
    .sgr_tst_d_wr_addr(sgr_tst_d_wr_addr),
    .sgr_tst_u_rd_en(sgr_tst_u_rd_en),
    .sgr_tst_u_rd_addr(sgr_tst_u_rd_addr),
    .sgr_tst_u_rd_bin(sgr_tst_u_rd_bin),
    .sgr_tst_u_wr_en(sgr_tst_u_wr_en),
    .sgr_tst_u_wr_addr(sgr_tst_u_wr_addr),
    .sgr_tst_retire(sgr_tst_retire),
    .sgr_tst_retire_bin(sgr_tst_retire_bin),
    .sgr_tst_sweep(sgr_tst_sweep),
    .sgr_tst_gen(sgr_tst_gen),
    .sgr_tst_idle(sgr_tst_idle),
    .slv_sgr_hold(slv_sgr_hold),
    .slv_sgr_back(slv_sgr_back),
    .sgr_slv_take(sgr_slv_take),
    .slv_sgr_row(slv_sgr_row),
    .sgr_slv_retire(sgr_slv_retire),
    .sgr_slv_retire_bin(sgr_slv_retire_bin),
    .sgr_slv_retire_row(sgr_slv_retire_row),
    .n_elem_q(n_elem_q),
    .k_log2_q(k_log2_q)
);
