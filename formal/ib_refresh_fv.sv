// Progress of refreshes and scans through ib_slv against an abstract training array.
module ib_refresh_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned N_MAX = 4,
    parameter int unsigned KLOG_TOP = KLOG_MIN + 1,  // K = 16 or 32, one or two groups
    parameter int unsigned BEAMS_FV = 2,  // beams that may join the solve set
    parameter int unsigned TAKE_GAP = 4,  // clocks an offer may wait with pace and a row tag free
    parameter int unsigned RETIRE_GAP = 16,  // clocks with rows in flight and no retire
    parameter int unsigned READY_GAP = 4,  // clocks the store may hold its ready low
    parameter int unsigned DRAIN_MAX = 16,  // clocks of training drain before the array is free
    parameter int unsigned CREDIT_GAP = 4,  // clocks the scan unit may hold a result's credit
    parameter int unsigned DIRS_FV = 2,  // directions a scan may have
    parameter int unsigned BOUND = 2048,  // clocks from a refresh start to its done
    parameter int unsigned SCAN_BOUND = 4096,  // clocks from a scan start to its done
    parameter int unsigned EVENT_GAP = 24,  // clocks a busy solver may go without an event
    parameter int unsigned STEP_GAP = 16,  // clocks a walk state may go without a step
    parameter int unsigned WAIT_GAP = 64,  // clocks any other state may last
    parameter bit SCAN = 1'b0,  // scans start freely, with at most one refresh during each
    parameter bit FIRST_START = 1'b0,  // one refresh, started in the first clock after reset
    parameter bit BOUND_CHECK = 1'b1,
    parameter bit GAP_CHECK = 1'b0,
    parameter bit WALK_CHECK = 1'b0,
    parameter bit PREEMPT_COVER = 1'b0,
    parameter bit FAST = 1'b0  // neighbours answer at once, for covers only
) (
    input logic clk,

    // FREE CHOICES
    input logic        [         1:0]              free_n,
    input logic                                    free_k,
    input logic                                    free_start,
    input logic                                    free_scan_start,
    input logic        [   DIR_W-1:0]              free_last_dir,
    input logic                                    free_credit,
    input logic        [BEAM_MAX-1:0]              free_beams,
    input logic        [   EPS_W-1:0]              free_eps,
    input logic        [ FLOOR_W-1:0]              free_floor,
    input logic                                    free_early,
    input logic                                    free_idle,
    input logic        [  CHAINS-1:0]              free_admit,
    input logic        [  CHAINS-1:0]              free_retire,
    input logic        [  CHAINS-1:0]              free_result,
    input logic                                    free_ready,
    input ib_sgr_pf_t                              free_rcp,
    input logic        [  CHAINS-1:0][ CBIN_W-1:0] free_retire_bin,
    input ib_sgr_row_t [  CHAINS-1:0]              free_retire_row,
    input ib_sgr_w_t   [  CHAINS-1:0]              free_retire_weight,
    input ib_sgr_x_t   [  CHAINS-1:0]              free_result_data,
    input logic        [  CHAINS-1:0][  EXP_W-1:0] free_exp,
    input logic        [  CHAINS-1:0][SGR_D_W-1:0] free_trace,
    input ib_stg_t     [  CHAINS-1:0]              free_steer
);

  localparam int unsigned FLIGHT_W = ROW_W + 1;
  localparam int unsigned RESULT_W = $clog2(ROWS * ELEM_MAX + 1);
  localparam int unsigned PACE_W = NCNT_W + 1;
  localparam int unsigned GAP_W = $clog2(RETIRE_GAP + 1);
  localparam int unsigned WAIT_W = $clog2(TAKE_GAP + 1);
  localparam int unsigned READY_W = $clog2(READY_GAP + 1);
  localparam int unsigned DRAIN_W = $clog2(DRAIN_MAX + 1);
  localparam int unsigned COUNT_W = $clog2(BOUND + 2);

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
  logic [KLOG_W-1:0] k_log2_q;

  logic first_q;
  logic refresh_start;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  always_ff @(posedge clk) first_q <= start_q;

  // Every refresh restarts the walk, the queues and the fetch from idle, so
  // the first refresh after reset stands for all of them in the bounded run.
  // In a scan run a second refresh waits for the next scan, so the scan's
  // own bound stays finite.
  logic scan_start;
  logic refresh_seen_q;
  logic slv_ctrl_scan_busy;

  assign scan_start = SCAN && free_scan_start;
  assign refresh_start = FIRST_START ? first_q : free_start && !(SCAN && refresh_seen_q);

  always_ff @(posedge clk) begin
    if (!rst_n || (scan_start && !slv_ctrl_scan_busy)) begin
      refresh_seen_q <= 1'b0;
    end else if (refresh_start) begin
      refresh_seen_q <= 1'b1;
    end
  end

  // The mode stays fixed, as the array keeps it while the solver holds it
  // and the refresh samples it when it takes the array.
  always_ff @(posedge clk) begin
    if (start_q) begin
      n_q <= (NCNT_W'(free_n) + NCNT_W'(2) > NCNT_W'(N_MAX)) ? NCNT_W'(N_MAX)
          : NCNT_W'(free_n) + NCNT_W'(2);
      k_log2_q <= (KLOG_TOP > KLOG_MIN && free_k) ? KLOG_W'(KLOG_TOP) : KLOG_W'(KLOG_MIN);
    end
  end

  // SOLVER
  logic slv_ctrl_busy;
  logic slv_ctrl_done;
  logic slv_ctrl_scan_done;
  logic slv_trn_hold;
  logic slv_scn_valid;
  logic scn_slv_credit;
  logic trn_slv_early;
  logic slv_sgr_hold;
  logic slv_sgr_back;
  logic [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail;
  ib_sgr_row_t [CHAINS-1:0] slv_sgr_row;
  logic [CHAINS-1:0] sgr_slv_take;
  logic [CHAINS-1:0] sgr_slv_rd_en;
  logic [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem;
  logic [CHAINS-1:0] sgr_slv_retire;
  ib_sgr_row_t [CHAINS-1:0] sgr_slv_retire_row;
  logic [CHAINS-1:0] sgr_slv_result_valid;
  logic sgr_tst_idle;
  logic slv_stg_req_valid;
  logic stg_slv_valid;
  logic slv_wst_wr_valid;
  logic wst_slv_wr_ready;
  logic slv_wst_done;
  // Data and tags are not checked here.
  // verilator lint_off UNUSEDSIGNAL
  ib_sgr_w_t [CHAINS-1:0] slv_sgr_weight;
  ib_sgr_x_t [CHAINS-1:0] slv_sgr_rd_data;
  ib_sgr_pf_t slv_sgr_rcp_value;
  logic [CBIN_W-1:0] slv_tst_bin;
  ib_stg_req_t slv_stg_req;
  logic [BEAM_W-1:0] slv_wst_wr_beam;
  logic [BIN_W-1:0] slv_wst_wr_bin;
  logic [ELEM_W-1:0] slv_wst_wr_elem;
  ib_wgt_t slv_wst_wr_data;
  logic [BEAM_MAX-1:0] slv_wst_done_mask;
  logic slv_ctrl_held;
  logic slv_trn_mark;
  ib_scn_res_t slv_scn_res;
  // verilator lint_on UNUSEDSIGNAL

  ib_slv u_slv (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(1'b0),
      .ctrl_slv_start(refresh_start),
      .ctrl_slv_beams(free_beams & BEAM_MAX'((1 << BEAMS_FV) - 1)),
      .ctrl_slv_abort(1'b0),
      .ctrl_slv_eps(free_eps),
      .ctrl_slv_floor(free_floor),
      .slv_ctrl_busy(slv_ctrl_busy),
      .slv_ctrl_done(slv_ctrl_done),
      .ctrl_slv_scan_start(scan_start),
      .ctrl_slv_scan_last_dir((free_last_dir >= DIR_W'(DIRS_FV)) ? DIR_W'(DIRS_FV - 1) : free_last_dir),
      .ctrl_slv_scan_stop(1'b0),
      .ctrl_slv_hold(1'b0),
      .ctrl_slv_gen(1'b0),
      .slv_ctrl_scan_busy(slv_ctrl_scan_busy),
      .slv_ctrl_scan_done(slv_ctrl_scan_done),
      .slv_ctrl_held(slv_ctrl_held),
      .slv_trn_hold(slv_trn_hold),
      .slv_trn_mark(slv_trn_mark),
      .trn_slv_early(trn_slv_early),
      .trn_slv_gen_valid(1'b0),
      .trn_slv_gen(1'b0),
      .slv_sgr_hold(slv_sgr_hold),
      .slv_sgr_back(slv_sgr_back),
      .slv_sgr_avail(slv_sgr_avail),
      .slv_sgr_row(slv_sgr_row),
      .slv_sgr_weight(slv_sgr_weight),
      .slv_sgr_rd_data(slv_sgr_rd_data),
      .slv_sgr_rcp_value(slv_sgr_rcp_value),
      .sgr_slv_rcp_value(free_rcp),
      .sgr_slv_take(sgr_slv_take),
      .sgr_slv_rd_en(sgr_slv_rd_en),
      .sgr_trn_rd_elem(sgr_trn_rd_elem),
      .sgr_slv_retire(sgr_slv_retire),
      .sgr_slv_retire_bin(free_retire_bin),
      .sgr_slv_retire_row(sgr_slv_retire_row),
      .sgr_slv_retire_weight(free_retire_weight),
      .sgr_slv_result_valid(sgr_slv_result_valid),
      .sgr_slv_result_data(free_result_data),
      .sgr_slv_n_elem(n_q),
      .sgr_slv_k_log2(k_log2_q),
      .sgr_tst_idle(sgr_tst_idle),
      .sgr_tst_gen(1'b0),
      .sgr_slv_settled(1'b1),
      .slv_tst_bin(slv_tst_bin),
      .tst_slv_exp(free_exp),
      .tst_slv_trace(free_trace),
      .slv_stg_req_valid(slv_stg_req_valid),
      .slv_stg_req(slv_stg_req),
      .stg_slv_valid(stg_slv_valid),
      .stg_slv_a(free_steer),
      .slv_wst_wr_valid(slv_wst_wr_valid),
      .slv_wst_wr_beam(slv_wst_wr_beam),
      .slv_wst_wr_bin(slv_wst_wr_bin),
      .slv_wst_wr_elem(slv_wst_wr_elem),
      .slv_wst_wr_data(slv_wst_wr_data),
      .wst_slv_wr_ready(wst_slv_wr_ready),
      .slv_wst_done(slv_wst_done),
      .slv_wst_done_mask(slv_wst_done_mask),
      .slv_scn_valid(slv_scn_valid),
      .slv_scn_res(slv_scn_res),
      .scn_slv_credit(scn_slv_credit)
  );

  // ENVIRONMENT CHOICES
  // A cover run may let the neighbours answer at once. The witness is then
  // found in minutes, and the solver itself is unchanged.
  logic [CHAINS-1:0] env_admit;
  logic [CHAINS-1:0] env_retire;
  logic [CHAINS-1:0] env_result;
  logic env_ready;
  logic env_early;
  logic env_idle;
  logic env_credit;

  assign env_admit  = FAST ? '1 : free_admit;
  assign env_retire = FAST ? '1 : free_retire;
  assign env_result = FAST ? '1 : free_result;
  assign env_ready  = FAST || free_ready;
  assign env_early  = !FAST && free_early;
  assign env_idle   = FAST || free_idle;
  assign env_credit = FAST || free_credit;

  // SCAN UNIT
  // Every result handed over gets its credit back within CREDIT_GAP clocks,
  // and no credit comes without a result.
  localparam int unsigned OWED_W = $clog2(SCN_CREDITS + 2);
  localparam int unsigned CREDIT_WAIT_W = $clog2(CREDIT_GAP + 1);

  logic [OWED_W-1:0] owed_q;
  logic [CREDIT_WAIT_W-1:0] credit_wait_q;

  assign scn_slv_credit = owed_q != '0
      && (env_credit || credit_wait_q == CREDIT_WAIT_W'(CREDIT_GAP - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(slv_scn_valid) - OWED_W'(scn_slv_credit);
    end
    if (!rst_n || scn_slv_credit || owed_q == '0) begin
      credit_wait_q <= '0;
    end else begin
      credit_wait_q <= credit_wait_q + CREDIT_WAIT_W'(1);
    end
  end

  // TRAINING DRAIN
  // Once the hold is up, the frames selected before it finish within
  // DRAIN_MAX clocks, and then the array stays idle.
  logic [DRAIN_W-1:0] drain_q;
  logic drained;

  always_ff @(posedge clk) begin
    if (!rst_n || !slv_trn_hold || slv_sgr_hold) begin
      drain_q <= '0;
    end else if (!drained) begin
      drain_q <= drain_q + DRAIN_W'(1);
    end
  end

  assign drained = drain_q == DRAIN_W'(DRAIN_MAX);
  assign trn_slv_early = env_early && !drained;
  assign sgr_tst_idle = env_idle || drained;

  // STEERING
  // Every request is answered exactly STG_LAT clocks later.
  logic [STG_LAT-1:0] steer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steer_q <= '0;
    end else begin
      steer_q <= {steer_q[STG_LAT-2:0], slv_stg_req_valid};
    end
  end

  assign stg_slv_valid = steer_q[STG_LAT-1];

  // WEIGHT STORE
  logic [READY_W-1:0] ready_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || wst_slv_wr_ready) begin
      ready_wait_q <= '0;
    end else begin
      ready_wait_q <= ready_wait_q + READY_W'(1);
    end
  end

  assign wst_slv_wr_ready = env_ready || ready_wait_q == READY_W'(READY_GAP - 1);

  // ARRAY
  // Each chain admits a row on offer at its own pace within TAKE_GAP clocks
  // once a row tag is free, reads its elements as ib_sgr_adm does, and
  // retires its rows in the order it took them, with at most RETIRE_GAP
  // clocks between retires while rows are in flight. A backward row returns
  // its N results before it retires.
  logic [CHAINS-1:0] retire_allowed;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    logic [PACE_W-1:0] pace_q;
    logic [WAIT_W-1:0] wait_q;
    logic admissible;
    logic admit;
    logic take_q;
    ib_sgr_kind_e take_kind_q;
    ib_sgr_kind_e kinds_q[ROWS];
    logic [ROW_W-1:0] head_q;
    logic [ROW_W-1:0] tail_q;
    logic [FLIGHT_W-1:0] flight_q;
    logic [FLIGHT_W-1:0] back_q;  // backward rows in flight
    logic [RESULT_W-1:0] results_q;  // results of backward rows in flight
    logic [GAP_W-1:0] gap_q;
    logic rd_en_q;
    logic [NCNT_W-1:0] rd_left_q;
    logic [ELEM_W-1:0] rd_elem_q;
    ib_sgr_kind_e head_kind;
    logic retire;
    logic result;

    assign admissible = slv_sgr_hold && slv_sgr_avail[chain] != '0 && pace_q == '0
        && flight_q != FLIGHT_W'(ROWS);
    assign admit = admissible && (env_admit[chain] || wait_q == WAIT_W'(TAKE_GAP - 1));
    assign head_kind = kinds_q[head_q];

    always_ff @(posedge clk) begin
      if (!rst_n || admit || !admissible) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + WAIT_W'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pace_q <= '0;
        take_q <= 1'b0;
      end else begin
        take_q <= admit;
        if (admit) begin
          pace_q <= PACE_W'(n_q) + PACE_W'(SOLVE_GAP - 1);
        end else if (pace_q != '0) begin
          pace_q <= pace_q - PACE_W'(1);
        end
      end
      if (admit) take_kind_q <= slv_sgr_row[chain].kind;
    end

    assign sgr_slv_take[chain] = take_q;

    assign retire_allowed[chain] = flight_q != '0
        && (head_kind != KIND_BACK || results_q >= RESULT_W'(n_q));
    // Retires are forced at the end of the gap, and results in the N_MAX + 1
    // clocks before it, so the array model needs no assumption.
    assign retire = retire_allowed[chain] && (env_retire[chain] || gap_q == GAP_W'(RETIRE_GAP - 1));
    assign result = slv_sgr_back && results_q < RESULT_W'(back_q) * RESULT_W'(n_q)
        && (env_result[chain] || 32'(gap_q) + N_MAX + 1 >= RETIRE_GAP);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_q <= '0;
        tail_q <= '0;
        flight_q <= '0;
        back_q <= '0;
        results_q <= '0;
      end else begin
        if (take_q) tail_q <= tail_q + ROW_W'(1);
        if (retire) head_q <= head_q + ROW_W'(1);
        flight_q <= flight_q + FLIGHT_W'(take_q) - FLIGHT_W'(retire);
        back_q <= back_q + FLIGHT_W'(take_q && take_kind_q == KIND_BACK)
            - FLIGHT_W'(retire && head_kind == KIND_BACK);
        results_q <= results_q + RESULT_W'(result)
            - ((retire && head_kind == KIND_BACK) ? RESULT_W'(n_q) : '0);
      end
      if (take_q) kinds_q[tail_q] <= take_kind_q;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || retire || flight_q == '0) begin
        gap_q <= '0;
      end else if (gap_q != GAP_W'(RETIRE_GAP)) begin
        gap_q <= gap_q + GAP_W'(1);
      end
    end

    assign sgr_slv_retire[chain] = retire;
    always_comb begin
      sgr_slv_retire_row[chain] = free_retire_row[chain];
      sgr_slv_retire_row[chain].kind = head_kind;
    end
    assign sgr_slv_result_valid[chain] = result;

    // Row reads, one element a clock from the clock after the take
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_en_q   <= 1'b0;
        rd_left_q <= '0;
      end else if (take_q && take_kind_q != KIND_BACK) begin
        rd_en_q   <= 1'b1;
        rd_left_q <= n_q - NCNT_W'(1);
      end else if (rd_left_q != '0) begin
        rd_left_q <= rd_left_q - NCNT_W'(1);
      end else begin
        rd_en_q <= 1'b0;
      end
      if (take_q) begin
        rd_elem_q <= '0;
      end else if (rd_en_q) begin
        rd_elem_q <= rd_elem_q + ELEM_W'(1);
      end
    end

    assign sgr_slv_rd_en[chain]   = rd_en_q && slv_sgr_hold;
    assign sgr_trn_rd_elem[chain] = rd_elem_q;
  end

  // PROGRESS
  localparam int unsigned SCAN_COUNT_W = $clog2(SCAN_BOUND + 2);

  logic [COUNT_W-1:0] busy_count_q;
  logic [SCAN_COUNT_W-1:0] scan_count_q;
  logic busy_q;
  logic scan_busy_q;
  logic preempted_q;  // the refresh in progress was started while a scan was busy

  always_ff @(posedge clk) begin
    if (!rst_n || !slv_ctrl_busy) begin
      busy_count_q <= '0;
    end else if (busy_count_q != COUNT_W'(BOUND + 1)) begin
      busy_count_q <= busy_count_q + COUNT_W'(1);
    end
    if (!rst_n || !slv_ctrl_scan_busy) begin
      scan_count_q <= '0;
    end else if (scan_count_q != SCAN_COUNT_W'(SCAN_BOUND + 1)) begin
      scan_count_q <= scan_count_q + SCAN_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      scan_busy_q <= 1'b0;
      preempted_q <= 1'b0;
    end else begin
      busy_q <= slv_ctrl_busy;
      scan_busy_q <= slv_ctrl_scan_busy;
      if (refresh_start && !slv_ctrl_busy) preempted_q <= slv_ctrl_scan_busy;
    end
  end

  // EVENTS
  // Every event below is bounded in number by the walk of a job: a take,
  // retire or result of a row, a write taken by the store, a scan result or
  // credit, a steering request or answer, a loading value, a reciprocal
  // operand, or a change of the sequencer state.
  localparam int unsigned EVENT_W = $clog2(EVENT_GAP + 1);

  logic [3:0] state_q;
  logic event_seen;
  logic [EVENT_W-1:0] event_gap_q;

  always_ff @(posedge clk) state_q <= 4'(u_slv.state_q);

  assign event_seen = sgr_slv_take != '0 || sgr_slv_retire != '0 || sgr_slv_result_valid != '0
      || (slv_wst_wr_valid && wst_slv_wr_ready) || slv_scn_valid || scn_slv_credit
      || slv_stg_req_valid || stg_slv_valid || u_slv.u_values.item_valid
      || u_slv.u_values.rcp_issue || 4'(u_slv.state_q) != state_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !(slv_ctrl_busy || slv_ctrl_scan_busy) || event_seen) begin
      event_gap_q <= '0;
    end else if (event_gap_q != EVENT_W'(EVENT_GAP)) begin
      event_gap_q <= event_gap_q + EVENT_W'(1);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_busy_ends_done : assert (!(busy_q && !slv_ctrl_busy) || slv_ctrl_done);
      a_scan_busy_ends_done : assert (!(scan_busy_q && !slv_ctrl_scan_busy) || slv_ctrl_scan_done);
      a_done_together : assert (slv_ctrl_done == slv_wst_done);
    end
  end

  if (BOUND_CHECK) begin : g_bound
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_refresh_bound : assert (busy_count_q < COUNT_W'(BOUND));
        a_scan_bound : assert (scan_count_q < SCAN_COUNT_W'(SCAN_BOUND));
      end
    end
  end

  // A walk state steps at least every STEP_GAP clocks and every other state
  // ends within WAIT_GAP clocks. Checked in the same run as the bound, they
  // are assumed at later clocks and split the run into short spans.
  if (WALK_CHECK) begin : g_walk
    localparam int unsigned WALK_W = $clog2(WAIT_GAP + 1);

    logic [WALK_W-1:0] walk_gap_q;
    logic stepping;

    // ST_LOAD, ST_FORWARD, ST_BACK and ST_SCAN of ib_slv
    assign stepping = state_q == 4'd4 || state_q == 4'd5 || state_q == 4'd7 || state_q == 4'd11;

    always_ff @(posedge clk) begin
      if (!rst_n || u_slv.step_done || 4'(u_slv.state_q) != state_q
          || !(slv_ctrl_busy || slv_ctrl_scan_busy)) begin
        walk_gap_q <= '0;
      end else if (walk_gap_q != WALK_W'(WAIT_GAP)) begin
        walk_gap_q <= walk_gap_q + WALK_W'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_step_gap : assert (!stepping || walk_gap_q < WALK_W'(STEP_GAP));
        a_wait_gap : assert (walk_gap_q < WALK_W'(WAIT_GAP));
      end
    end
  end

  if (GAP_CHECK) begin : g_gap
    always_ff @(posedge clk) begin
      if (rst_n) a_event_gap : assert (event_gap_q < EVENT_W'(EVENT_GAP));
    end
  end

  always_ff @(posedge clk) begin
    c_refresh_done :
    cover (rst_n && slv_ctrl_done && n_q == NCNT_W'(N_MAX)
        && k_log2_q == KLOG_W'(KLOG_TOP) && slv_wst_done_mask == BEAM_MAX'((1 << BEAMS_FV) - 1));
    if (SCAN) begin
      c_scan_done : cover (rst_n && slv_ctrl_scan_done && n_q == NCNT_W'(N_MAX));
    end
    if (SCAN && PREEMPT_COVER) begin
      c_preempt_done : cover (rst_n && slv_ctrl_done && preempted_q && slv_wst_done_mask != '0);
    end
  end

endmodule
