// Step bounds of the solver sequencer against an abstract array that retires within a stated gap.
module ib_slv_step_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned N_ELEM = 2,
    parameter int unsigned BEAMS_FV = 1,  // beams of every solve set
    parameter int unsigned TAKE_GAP = 3,  // clocks an offer may wait with pace and a row tag free, as sgr_take3_prove shows
    parameter int unsigned RETIRE_GAP = 64,  // the retire gap of solve_retire_bmc72
    parameter int unsigned READY_GAP = 2,  // clocks the store may hold its ready low
    parameter int unsigned DRAIN_MAX = 4,  // clocks of training drain before the array is free
    parameter int unsigned CREDIT_GAP = 4,  // clocks the scan unit may hold a result's credit
    parameter int unsigned DIRS_FV = 2,  // directions a scan may have
    parameter bit SCAN = 1'b0,  // scans start freely beside the refreshes
    parameter int unsigned RETIRE_SPACE = 1,  // least clocks between retires of a chain
    parameter bit ARRAY_ANSWERS = 1'b1  // cleared only to show that a silent array fails the bounds
) (
    input logic clk,

    // FREE CHOICES
    input logic                                   free_start,
    input logic                                   free_scan_start,
    input logic        [  DIR_W-1:0]              free_last_dir,
    input logic                                   free_credit,
    input logic        [  EPS_W-1:0]              free_eps,
    input logic        [FLOOR_W-1:0]              free_floor,
    input logic                                   free_early,
    input logic                                   free_idle,
    input logic        [ CHAINS-1:0]              free_admit,
    input logic        [ CHAINS-1:0]              free_retire,
    input logic        [ CHAINS-1:0]              free_result,
    input logic                                   free_ready,
    input ib_sgr_pf_t                             free_rcp,
    input logic        [ CHAINS-1:0][ CBIN_W-1:0] free_retire_bin,
    input ib_sgr_row_t [ CHAINS-1:0]              free_retire_row,
    input ib_sgr_w_t   [ CHAINS-1:0]              free_retire_weight,
    input ib_sgr_x_t   [ CHAINS-1:0]              free_result_data,
    input logic        [ CHAINS-1:0][  EXP_W-1:0] free_exp,
    input logic        [ CHAINS-1:0][SGR_D_W-1:0] free_trace,
    input ib_stg_t     [ CHAINS-1:0]              free_steer
);

  localparam int unsigned K_LOG2 = KLOG_MIN;  // one group of eight slots a chain
  localparam int unsigned FLIGHT_W = ROW_W + 1;
  localparam int unsigned RESULT_W = $clog2(ROWS * ELEM_MAX + 1);
  localparam int unsigned PACE_W = NCNT_W + 1;
  localparam int unsigned GAP_W = $clog2(RETIRE_GAP + 1);
  localparam int unsigned WAIT_W = $clog2(TAKE_GAP + 1);
  localparam int unsigned READY_W = $clog2(READY_GAP + 1);
  localparam int unsigned DRAIN_W = $clog2(DRAIN_MAX + 1);

  // RESET
  // The proof starts from this initial value, as nothing above the harness
  // can reset it.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT

  // The units reset on rst_n asynchronously and the harness synchronously.
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // SOLVER
  logic slv_ctrl_busy;
  logic slv_ctrl_done;
  logic slv_ctrl_scan_busy;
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

  logic refresh_start;
  logic scan_start;
  logic [$clog2(SCN_CREDITS + 2)-1:0] owed_q;

  assign refresh_start = free_start;
  // Control starts a scan only with the scan unit idle, so every credit of
  // the scan before has come back.
  assign scan_start = SCAN && free_scan_start && owed_q == '0;

  ib_slv u_slv (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(1'b0),
      .ctrl_slv_start(refresh_start),
      .ctrl_slv_beams(BEAM_MAX'((1 << BEAMS_FV) - 1)),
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
      .sgr_slv_n_elem(NCNT_W'(N_ELEM)),
      .sgr_slv_k_log2(KLOG_W'(K_LOG2)),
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

  // SCAN UNIT
  // Every result handed over gets its credit back within CREDIT_GAP clocks,
  // and no credit comes without a result.
  localparam int unsigned OWED_W = $clog2(SCN_CREDITS + 2);
  localparam int unsigned CREDIT_WAIT_W = $clog2(CREDIT_GAP + 1);

  logic [CREDIT_WAIT_W-1:0] credit_wait_q;

  assign scn_slv_credit = owed_q != '0
      && (free_credit || credit_wait_q == CREDIT_WAIT_W'(CREDIT_GAP - 1));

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
  assign trn_slv_early = free_early && !drained;
  assign sgr_tst_idle = free_idle || drained;

  // STEERING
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

  assign wst_slv_wr_ready = free_ready || ready_wait_q == READY_W'(READY_GAP - 1);

  // STEP AGE
  // A step is one take of the walk states (ST_LOAD, ST_FORWARD, ST_BACK and
  // ST_SCAN) or the whole stay in any other state. The age is the number of
  // clocks of the step before this one.
  localparam logic [3:0] S_IDLE = 4'd0;
  localparam logic [3:0] S_DRAIN = 4'd1;
  localparam logic [3:0] S_SETUP = 4'd2;
  localparam logic [3:0] S_VALUES = 4'd3;
  localparam logic [3:0] S_LOAD = 4'd4;
  localparam logic [3:0] S_FORWARD = 4'd5;
  localparam logic [3:0] S_FORWARD_WAIT = 4'd6;
  localparam logic [3:0] S_BACK = 4'd7;
  localparam logic [3:0] S_BACK_WAIT = 4'd8;
  localparam logic [3:0] S_FINISH = 4'd9;
  localparam logic [3:0] S_SCAN = 4'd11;
  localparam logic [3:0] S_SCAN_WAIT = 4'd12;

  localparam int unsigned AGE_MAX = 1023;
  localparam int unsigned AGE_W = $clog2(AGE_MAX + 1);

  logic [3:0] state;
  logic [3:0] last_state_q;
  logic last_step_q;
  logic fresh;
  logic [AGE_W-1:0] age_q;
  logic [AGE_W-1:0] age;
  logic walking;
  logic fetch_restarting;

  assign state = 4'(u_slv.state_q);
  assign fresh = state != last_state_q || last_step_q;
  assign age = fresh ? '0 : age_q;
  assign fetch_restarting = state == S_IDLE || state == S_DRAIN;
  assign walking = state == S_LOAD || state == S_FORWARD || state == S_BACK || state == S_SCAN;

  // Clocks of the step since both chains emptied
  logic emptying;
  logic array_idle;
  logic [AGE_W-1:0] empty_age_q;
  logic [AGE_W-1:0] empty_age;

  assign emptying   = state == S_FORWARD_WAIT || state == S_BACK_WAIT || state == S_SCAN_WAIT;
  assign array_idle = g_chain[0].idle && g_chain[1].idle;
  assign empty_age  = (fresh || !array_idle) ? '0 : empty_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      empty_age_q <= '0;
    end else begin
      empty_age_q <= (empty_age == AGE_W'(AGE_MAX)) ? empty_age : empty_age + AGE_W'(1);
    end
  end

  // Writes the store has taken in the current step
  localparam int unsigned WRITES_MAX = CHAINS * SLOTS_WC * N_ELEM * BEAMS_FV + 1;
  localparam int unsigned WRITES_W = $clog2(WRITES_MAX + 1);

  logic [WRITES_W-1:0] writes_q;
  logic [WRITES_W-1:0] writes;

  assign writes = fresh ? '0 : writes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else if (slv_wst_wr_valid && wst_slv_wr_ready && writes != WRITES_W'(WRITES_MAX)) begin
      writes_q <= writes + WRITES_W'(1);
    end else begin
      writes_q <= writes;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_state_q <= S_IDLE;
      last_step_q <= 1'b0;
      age_q <= '0;
    end else begin
      last_state_q <= state;
      last_step_q <= u_slv.step_done;
      age_q <= (age == AGE_W'(AGE_MAX)) ? age : age + AGE_W'(1);
    end
  end

  // ARRAY
  // A chain admits an offered row at its own pace within TAKE_GAP clocks
  // once a row tag is free, and retires its rows in take order. The retire
  // gap is counted as in ib_solve_fv, and the model forces a retire, and the
  // results of a backward row ahead of it, before the gap reaches
  // RETIRE_GAP.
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
    logic [3:0] space_q;
    logic idle;
    logic rd_en_q;
    logic [NCNT_W-1:0] rd_left_q;
    logic [ELEM_W-1:0] rd_elem_q;
    ib_sgr_kind_e rd_kind_q;
    ib_sgr_kind_e head_kind;
    logic retire_allowed;
    logic retire;
    logic result;

    assign admissible = slv_sgr_hold && slv_sgr_avail[chain] != '0 && pace_q == '0
        && flight_q != FLIGHT_W'(ROWS);
    assign admit = admissible && (free_admit[chain] || wait_q == WAIT_W'(TAKE_GAP - 1));
    assign head_kind = kinds_q[head_q];
    assign idle = flight_q == '0 && !take_q;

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
          pace_q <= PACE_W'(N_ELEM + SOLVE_GAP - 1);
        end else if (pace_q != '0) begin
          pace_q <= pace_q - PACE_W'(1);
        end
      end
      if (admit) take_kind_q <= slv_sgr_row[chain].kind;
    end

    assign sgr_slv_take[chain] = take_q;

    assign retire_allowed = flight_q != '0 && 32'(space_q) + 1 >= RETIRE_SPACE
        && (head_kind != KIND_BACK || results_q >= RESULT_W'(N_ELEM));
    assign retire = ARRAY_ANSWERS && retire_allowed
        && (free_retire[chain] || gap_q == GAP_W'(RETIRE_GAP - 1));
    assign result = ARRAY_ANSWERS && slv_sgr_back
        && results_q < RESULT_W'(back_q) * RESULT_W'(N_ELEM)
        && (free_result[chain] || 32'(gap_q) + N_ELEM + 1 >= RETIRE_GAP);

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
            - ((retire && head_kind == KIND_BACK) ? RESULT_W'(N_ELEM) : '0);
      end
      if (take_q) kinds_q[tail_q] <= take_kind_q;
    end

    // Clocks since the last retire, up to RETIRE_SPACE
    always_ff @(posedge clk) begin
      if (!rst_n || retire) begin
        space_q <= '0;
      end else if (32'(space_q) + 1 < RETIRE_SPACE) begin
        space_q <= space_q + 4'd1;
      end
    end

    // The retire gap in exactly the form solve_retire_bmc72 proves for a chain
    always_ff @(posedge clk) begin
      if (!rst_n || idle || retire) begin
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
        rd_left_q <= NCNT_W'(N_ELEM - 1);
        rd_kind_q <= take_kind_q;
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

    // Model invariants
    logic [ROWS-1:0] kinds_ok;
    logic [ROWS-1:0] forward_rows;
    logic [FLIGHT_W-1:0] forward_count;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign kinds_ok[row] = ROW_W'(ROW_W'(row) - head_q) >= ROW_W'(flight_q)
          && flight_q != FLIGHT_W'(ROWS)
          || (kinds_q[row] == KIND_BACK) == slv_sgr_back;
      assign forward_rows[row] = (ROW_W'(ROW_W'(row) - head_q) < ROW_W'(flight_q)
          || flight_q == FLIGHT_W'(ROWS)) && kinds_q[row] == KIND_FORWARD;
    end

    always_comb begin
      forward_count = '0;
      for (int row = 0; row < ROWS; row++) begin
        forward_count = forward_count + FLIGHT_W'(forward_rows[row]);
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_gap : assert (gap_q < GAP_W'(RETIRE_GAP));
        a_rows : assert (flight_q <= FLIGHT_W'(ROWS));
        a_ring : assert (ROW_W'(tail_q - head_q) == ROW_W'(flight_q));
        a_kinds : assert (kinds_ok == '1);
        a_take_kind : assert (!take_q || (take_kind_q == KIND_BACK) == slv_sgr_back);
        a_take_pace : assert (!take_q || pace_q == PACE_W'(N_ELEM + SOLVE_GAP - 1));
        a_back_rows : assert (back_q == (slv_sgr_back ? flight_q : '0));
        a_results : assert (results_q <= RESULT_W'(back_q) * RESULT_W'(N_ELEM));
        a_result_due :
        assert (!(flight_q != '0 && head_kind == KIND_BACK
            && results_q < RESULT_W'(N_ELEM))
            || 32'(gap_q) + N_ELEM - 32'(results_q) <= RETIRE_GAP - 1);
        a_released : assert (slv_sgr_hold || (flight_q == '0 && !take_q));
        a_flight : assert (u_slv.flight_q[chain] == (ROW_W + 2)'(flight_q));
        a_space :
        assert (32'(space_q) + 1 == RETIRE_SPACE || (32'(gap_q) <= 32'(space_q)
            && 32'(space_q) + 1 < RETIRE_SPACE));
        a_pace : assert (pace_q <= PACE_W'(N_ELEM + SOLVE_GAP - 1));
        a_tag_wait :
        assert (!walking || u_slv.taken_q[chain] || flight_q != FLIGHT_W'(ROWS)
            || age <= AGE_W'(gap_q));
        a_out_rows :
        assert (32'(u_slv.u_out.out_count[chain]) + 32'(u_slv.u_out.out_reserved_q[chain])
            <= N_ELEM * ((state == S_BACK) ? 32'(u_slv.slot_q) + 32'(u_slv.taken_q[chain])
                                             : SLOTS_WC * BEAMS_FV));
        a_read_left :
        assert (rd_en_q ? 32'(rd_elem_q) + 32'(rd_left_q) == N_ELEM - 1 : rd_left_q == '0);
        a_read_kind :
        assert (!rd_en_q || ((u_slv.u_fetch.rd_load_q[chain] == (rd_kind_q == KIND_LOAD)
            || state == S_SCAN_WAIT) && rd_kind_q != KIND_BACK));
        a_take_load :
        assert (!take_q || (take_kind_q == KIND_LOAD) == (state == S_LOAD) || state == S_SCAN_WAIT);
        a_read_rows :
        assert (fetch_restarting || state == S_SETUP || state == S_SCAN_WAIT
            || 32'(u_slv.u_fetch.read_q[chain]) + 32'(rd_en_q && rd_kind_q != KIND_LOAD)
            == 32'(u_slv.u_fetch.offered_q)
            + 32'((state == S_FORWARD || state == S_SCAN) && u_slv.taken_q[chain]));
        a_forward_left : assert (u_slv.forward_left_q[chain] == (ROW_W + 2)'(forward_count));
        a_finish_empty : assert (state != S_FINISH || idle);
        a_forward_none :
        assert (!(state == S_SETUP || state == S_VALUES || state == S_LOAD
            || state == S_DRAIN || state == S_IDLE) || forward_count == '0);
        a_take_forward : assert (!take_q || (take_kind_q == KIND_FORWARD) == u_slv.forward_offer_q);
        a_empty_rank :
        assert (!emptying || flight_q == '0
            || 32'(age) <= (ROWS - 32'(flight_q)) * RETIRE_GAP + 32'(gap_q) + 1);
        a_empty_take : assert (!emptying || !take_q || (state == S_SCAN_WAIT && age == '0));
        a_outq_staged :
        assert (2'(u_slv.u_out.g_result[chain].u_out.staged)
            + 2'(u_slv.u_out.g_result[chain].u_out.fetch_q) <= 2'd2
            && u_slv.u_out.g_result[chain].u_out.staged <= 2'd2);
        a_outq_unread :
        assert (32'(u_slv.u_out.g_result[chain].u_out.unread_q) <= SLOTS_WC * BEAMS_FV * N_ELEM);
        a_reserved :
        assert (32'(u_slv.u_out.out_reserved_q[chain]) == 32'(back_q) * N_ELEM - 32'(results_q));
        a_out_empty :
        assert (state == S_BACK || state == S_BACK_WAIT || state == S_FINISH
            || (u_slv.u_out.out_count[chain] == '0 && u_slv.u_out.out_reserved_q[chain] == '0));
      end
    end
  end

  // STEP BOUNDS
  // An r queue holds at most R_LIMIT entries, fewer once retires are
  // spaced, and the solver's own pipelines empty within TAIL_MAX clocks of
  // the array.
  localparam int unsigned R_LIMIT = (RETIRE_SPACE >= 4) ? 2 : 4;
  localparam int unsigned TAIL_MAX = 2 * R_LIMIT + RCP_LAT + 6;
  localparam int unsigned EMPTY_MAX = ROWS * RETIRE_GAP;  // a full chain empties
  localparam int unsigned TAKE_MAX = RETIRE_GAP + TAKE_GAP + N_ELEM + SOLVE_GAP + 2;
  localparam int unsigned B_DRAIN = DRAIN_MAX + 4;
  localparam int unsigned B_SETUP = RCP_LAT + 3;
  localparam int unsigned B_VALUES = 2 * SLOTS_WC + RCP_LAT + 12;
  localparam int unsigned B_LOAD = TAKE_MAX;
  localparam int unsigned B_FORWARD = TAKE_MAX + STG_LAT + 2 * N_ELEM + 8;
  localparam int unsigned B_FORWARD_WAIT = EMPTY_MAX + TAIL_MAX + 2;
  localparam int unsigned B_BACK = TAKE_MAX + 4;
  localparam int unsigned B_BACK_WAIT = EMPTY_MAX + 2;
  localparam int unsigned B_FINISH = WRITES_MAX * READY_GAP + 8;
  localparam int unsigned B_SCAN = TAKE_MAX + STG_LAT + 2 * N_ELEM + CREDIT_GAP + 8;
  localparam int unsigned B_SCAN_WAIT = EMPTY_MAX + TAIL_MAX + 2;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_drain : assert (state != S_DRAIN || age < AGE_W'(B_DRAIN));
      a_setup : assert (state != S_SETUP || age < AGE_W'(B_SETUP));
      a_values : assert (state != S_VALUES || age < AGE_W'(B_VALUES));
      a_load : assert (state != S_LOAD || age < AGE_W'(B_LOAD));
      a_forward : assert (state != S_FORWARD || age < AGE_W'(B_FORWARD));
      a_forward_wait : assert (state != S_FORWARD_WAIT || age < AGE_W'(B_FORWARD_WAIT));
      a_back : assert (state != S_BACK || age < AGE_W'(B_BACK));
      a_back_wait : assert (state != S_BACK_WAIT || age < AGE_W'(B_BACK_WAIT));
      a_finish : assert (state != S_FINISH || age < AGE_W'(B_FINISH));
      a_scan : assert (state != S_SCAN || age < AGE_W'(B_SCAN));
      a_scan_wait : assert (state != S_SCAN_WAIT || age < AGE_W'(B_SCAN_WAIT));
    end
  end

  // HELPER INVARIANTS
  int unsigned r_count;

  assign r_count = 32'(u_slv.u_values.g_r[0].u_r.count_q) + 32'(u_slv.u_values.g_r[1].u_r.count_q);

  int unsigned u_fetch_offered;
  int unsigned u_fetch_arrived;
  int unsigned u_fetch_fetched;
  int unsigned u_fetch_total;
  int unsigned u_fetch_limit;
  int unsigned u_fetch_read0;
  int unsigned u_fetch_read1;
  int unsigned u_fetch_read_least;
  int unsigned steer_count;

  assign u_fetch_offered = 32'(u_slv.u_fetch.offered_q);
  assign u_fetch_arrived = 32'(u_slv.u_fetch.arrived_q);
  assign u_fetch_fetched = 32'(u_slv.u_fetch.fetched_q);
  assign u_fetch_total = 32'(u_slv.u_fetch.forward_total_q);
  assign u_fetch_limit = 32'(u_slv.u_fetch.fetch_limit_q);
  assign u_fetch_read0 = 32'(u_slv.u_fetch.read_q[0]);
  assign u_fetch_read1 = 32'(u_slv.u_fetch.read_q[1]);
  assign u_fetch_read_least = (u_fetch_read0 < u_fetch_read1) ? u_fetch_read0 : u_fetch_read1;

  // OFFER REGISTERS
  // ib_slv registers its offer and row kind from the next state, so they
  // equal a decode of the state in every clock.
  logic fetch_ready;
  logic scan_credits_ok;
  logic walk_offer;
  logic [CBIN_W-1:0] walk_bin;
  ib_sgr_kind_e walk_kind;

  assign fetch_ready = u_fetch_arrived > u_fetch_offered;
  assign scan_credits_ok = 32'(u_slv.u_scan.credits_q) >= CHAINS;
  assign walk_offer = state == S_LOAD || state == S_BACK || (state == S_FORWARD && fetch_ready)
      || (state == S_SCAN && fetch_ready && scan_credits_ok
          && (u_slv.scan_started_q || !u_slv.u_scan.refresh_latched_q));
  assign walk_bin = CBIN_W'({u_slv.group_q,
                             (state == S_SCAN) ? u_slv.u_scan.scan_slot_q : u_slv.slot_q});
  assign walk_kind = (state == S_BACK) ? KIND_BACK
      : (state == S_FORWARD || state == S_SCAN) ? KIND_FORWARD : KIND_LOAD;

  int unsigned rn_age;  // latest age of ST_SETUP with 1/N where it is
  int unsigned rcp_n_count;
  int unsigned rcp_w0_count;
  int unsigned rcp_r_count;

  always_comb begin
    rn_age = 0;
    rcp_n_count = 0;
    rcp_w0_count = 0;
    rcp_r_count = 0;
    for (int stage = 0; stage <= RCP_LAT; stage++) begin
      rcp_r_count = rcp_r_count + 32'(u_slv.u_values.rcp_valid_q[stage]
          && u_slv.u_values.rcp_kind_q[stage][1]);
      if (u_slv.u_values.rcp_valid_q[stage] && u_slv.u_values.rcp_kind_q[stage] == 2'd0) begin
        rn_age = stage + 1;
      end
      rcp_n_count = rcp_n_count + 32'(u_slv.u_values.rcp_valid_q[stage]
          && u_slv.u_values.rcp_kind_q[stage] == 2'd0);
      rcp_w0_count = rcp_w0_count + 32'(u_slv.u_values.rcp_valid_q[stage]
          && u_slv.u_values.rcp_kind_q[stage] == 2'd1);
    end
  end

  // The loading values of the only group run on a fixed schedule from the
  // first clock of ST_VALUES, one item a clock.
  localparam int unsigned ITEMS = 2 * SLOTS_WC;
  localparam int unsigned VALUE_LAT = 5;

  logic values_timed;

  always_comb begin
    int unsigned item;
    values_timed = u_slv.u_values.values_run_q == (32'(age) <= ITEMS)
        && 32'(u_slv.u_values.item_q) == ((32'(age) < ITEMS) ? 32'(age) : ITEMS)
        && u_slv.u_values.values_done_q == (32'(age) >= ITEMS + VALUE_LAT + RCP_LAT + 2);
    for (int stage = 0; stage <= VALUE_LAT; stage++) begin
      item = 32'(age) - 1 - stage;
      if (u_slv.u_values.value_valid_q[stage] != (32'(age) >= stage + 1 && item < ITEMS)) begin
        values_timed = 1'b0;
      end
      if (u_slv.u_values.value_valid_q[stage]
          && 32'(u_slv.u_values.value_item_q[stage]) != item) begin
        values_timed = 1'b0;
      end
    end
    for (int stage = 0; stage <= RCP_LAT; stage++) begin
      item = 32'(age) - VALUE_LAT - 2 - stage;
      if ((u_slv.u_values.rcp_valid_q[stage] && u_slv.u_values.rcp_kind_q[stage] == 2'd1)
          != (32'(age) >= VALUE_LAT + 2 + stage && item < ITEMS)) begin
        values_timed = 1'b0;
      end
      if (u_slv.u_values.rcp_valid_q[stage] && u_slv.u_values.rcp_kind_q[stage] == 2'd1
          && 32'(u_slv.u_values.rcp_tag_q[stage][SLOT_WC_W:0]) != item) begin
        values_timed = 1'b0;
      end
    end
  end

  int unsigned tail_left;

  always_comb begin
    int unsigned left;
    tail_left = (u_slv.settle_q != 2'd3) ? 32'(2'd3 - u_slv.settle_q) : 0;
    if (r_count != 0) begin
      left = r_count + RCP_LAT + 3;
      if (left > tail_left) tail_left = left;
    end
    for (int stage = 0; stage <= RCP_LAT; stage++) begin
      left = RCP_LAT - stage + 3;
      if (u_slv.u_values.rcp_valid_q[stage] && left > tail_left) tail_left = left;
    end
    for (int stage = 0; stage < STG_LAT; stage++) begin
      left = STG_LAT - stage + 1;
      if (steer_q[stage] && left > tail_left) tail_left = left;
    end
    for (int stage = 0; stage <= VALUE_LAT; stage++) begin
      left = VALUE_LAT - stage + RCP_LAT + 4;
      if (u_slv.u_values.value_valid_q[stage] && left > tail_left) tail_left = left;
    end
    if (u_slv.u_values.values_run_q && VALUE_LAT + RCP_LAT + 5 > tail_left) begin
      tail_left = VALUE_LAT + RCP_LAT + 5;
    end
  end

  // Scan steps of the group not yet taken
  int unsigned scan_left;

  assign scan_left = u_slv.u_scan.scan_steps_done_q ? 0
      : (32'(u_slv.u_scan.scan_last_dir_q) - 32'(u_slv.u_scan.scan_dir_q)) * SLOTS_WC
        + SLOTS_WC - 32'(u_slv.u_scan.scan_slot_q);

  // Scan credits held, owed by the scan unit, or due with a result on its
  // way. The count saturates, so one credit is lost when a chain's result
  // comes back before the other chain has taken the same step while every
  // other credit is in. That can happen once a scan.
  int unsigned credit_sum;
  int unsigned rcp_scan_count;

  always_comb begin
    rcp_scan_count = 0;
    for (int stage = 0; stage <= RCP_LAT; stage++) begin
      rcp_scan_count = rcp_scan_count + 32'(u_slv.u_values.rcp_valid_q[stage]
          && u_slv.u_values.rcp_kind_q[stage] == 2'd3);
    end
    credit_sum = 32'(u_slv.u_scan.credits_q) + 32'(owed_q) + 32'(slv_scn_valid) + rcp_scan_count;
    if (u_slv.job_q == 2'd1) begin
      credit_sum = credit_sum + 32'(g_chain[0].forward_count) + 32'(g_chain[1].forward_count)
          + r_count - ((state == S_SCAN) ? 32'(u_slv.taken_q[0]) + 32'(u_slv.taken_q[1]) : 0);
    end
  end

  // Steering stage of the last element of the next forward row
  int unsigned row_due_stage;
  logic row_due_found;

  always_comb begin
    int unsigned seen;
    seen = 0;
    row_due_found = 1'b0;
    row_due_stage = 0;
    for (int stage = STG_LAT - 1; stage >= 0; stage--) begin
      if (steer_q[stage]) begin
        seen = seen + 1;
        if (!row_due_found && seen == N_ELEM - 32'(u_slv.u_fetch.arrive_elem_q)) begin
          row_due_found = 1'b1;
          row_due_stage = stage;
        end
      end
    end
  end

  always_comb begin
    steer_count = 0;
    for (int stage = 0; stage < STG_LAT; stage++) steer_count = steer_count + 32'(steer_q[stage]);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_mode_n : assert (state == S_IDLE || state == S_DRAIN || u_slv.n_elem_q == NCNT_W'(N_ELEM));
      a_mode_slot :
      assert (state == S_IDLE || state == S_DRAIN || u_slv.slot_last_q == SLOT_WC_W'(SLOTS_WC - 1));
      a_finish_rate : assert (state != S_FINISH || 32'(age) <= READY_GAP * 32'(writes) + 6);
      a_finish_left :
      assert (state != S_FINISH || 32'(writes) + 32'(u_slv.u_out.out_count[0])
          + 32'(u_slv.u_out.out_count[1]) + 32'(slv_wst_wr_valid) <= WRITES_MAX);
      a_sgr_hold : assert (slv_sgr_hold == (state != S_IDLE && state != S_DRAIN));
      a_trn_hold : assert (slv_trn_hold == (state != S_IDLE));
      a_taken_walk :
      assert (walking || state == S_SCAN_WAIT || fetch_restarting || u_slv.taken_q == '0);
      a_empty_age : assert (!emptying || !array_idle || 32'(age) <= EMPTY_MAX + 1 + 32'(empty_age));
      a_r_drain :
      assert (!emptying || !array_idle || r_count == 0 || 32'(empty_age) + r_count <= 8);
      a_values_quiet :
      assert (state == S_SETUP || state == S_VALUES || state == S_SCAN_WAIT
          || (u_slv.u_values.value_valid_q == '0 && !u_slv.u_values.values_run_q));
      a_states : assert (state <= S_FINISH || state == S_SCAN || state == S_SCAN_WAIT);
      a_job : assert (u_slv.job_q == 2'd0 || (SCAN && u_slv.job_q == 2'd1));
      a_offer_reg : assert (u_slv.offer_q == walk_offer && u_slv.back_offer_q == (state == S_BACK));
      a_avail_reg :
      assert (u_slv.avail_q[0] == ((walk_offer && !u_slv.taken_q[0]) ? CBIN_MAX'(1) << walk_bin : '0)
          && u_slv.avail_q[1] == ((walk_offer && !u_slv.taken_q[1]) ? CBIN_MAX'(1) << walk_bin : '0));
      a_row_reg :
      assert (u_slv.row_q[0].kind == walk_kind && u_slv.row_q[1].kind == walk_kind);
      a_job_refresh :
      assert (u_slv.job_q == 2'd0 || state <= S_LOAD || state == S_SCAN || state == S_SCAN_WAIT);
      a_job_scan : assert (u_slv.job_q == 2'd1 || (state != S_SCAN && state != S_SCAN_WAIT));
      a_scan_off : assert (SCAN || (!u_slv.u_scan.scan_active_q && !slv_ctrl_scan_busy));
      a_fetch_order :
      assert (fetch_restarting || (u_fetch_offered <= u_fetch_arrived
          && u_fetch_arrived <= u_fetch_fetched && u_fetch_fetched <= u_fetch_total
          && u_fetch_total <= 2 * SLOTS_WC));
      a_fetch_walk :
      assert ((!(state == S_LOAD || state == S_SETUP || state == S_VALUES)
          || u_fetch_offered == 0)
          && (state != S_FORWARD || u_fetch_offered == 32'(u_slv.slot_q))
          && (!(state == S_FORWARD_WAIT || state == S_BACK || state == S_BACK_WAIT
                || state == S_FINISH) || u_fetch_offered == SLOTS_WC * BEAMS_FV)
          && (fetch_restarting || state == S_SETUP || u_slv.job_q != 2'd0
              || u_fetch_total == SLOTS_WC * BEAMS_FV));
      a_fetch_limit : assert (u_fetch_limit == u_fetch_read_least + 2);
      a_fetch_room : assert (fetch_restarting || u_fetch_fetched <= u_fetch_limit);
      a_fetch_elems :
      assert (32'(u_slv.u_fetch.fetch_elem_q) < N_ELEM
          && 32'(u_slv.u_fetch.arrive_elem_q) < N_ELEM);
      a_fetch_flow :
      assert (N_ELEM * u_fetch_fetched + 32'(u_slv.u_fetch.fetch_elem_q)
          == N_ELEM * u_fetch_arrived + 32'(u_slv.u_fetch.arrive_elem_q) + steer_count);
      a_fetch_pending : assert (32'(u_slv.u_fetch.pending_q) == steer_count);
      a_rcp_n :
      assert (state == S_SETUP ? 32'(u_slv.setup_issue_q) + rcp_n_count == 1
          : !u_slv.setup_issue_q && (rcp_n_count == 0 || state == S_SCAN_WAIT));
      a_rcp_w0 :
      assert (state == S_VALUES || state == S_SCAN_WAIT || (rcp_w0_count == 0
          && u_slv.u_values.value_valid_q == '0 && !u_slv.u_values.values_run_q));
      a_values_timed : assert (state != S_VALUES || values_timed);
      a_setup_pipe : assert (state != S_SETUP || 32'(age) <= rn_age);
      a_r_depth :
      assert (u_slv.u_values.g_r[0].u_r.count_q <= 3'(R_LIMIT)
          && u_slv.u_values.g_r[1].u_r.count_q <= 3'(R_LIMIT));
      a_r_state :
      assert (state == S_FORWARD || state == S_FORWARD_WAIT || state == S_SCAN
          || state == S_SCAN_WAIT || (r_count == 0 && rcp_r_count == 0));
      a_values_fresh : assert (state != S_SETUP || !u_slv.u_values.values_done_q);
      a_fetch_wait :
      assert (!(state == S_FORWARD || state == S_SCAN) || fetch_ready
          || u_fetch_fetched != u_fetch_offered || age <= AGE_W'(u_slv.u_fetch.fetch_elem_q));
      a_arrive_wait :
      assert (!(state == S_FORWARD || state == S_SCAN) || fetch_ready
          || u_fetch_fetched == u_fetch_offered || (row_due_found
          && 32'(age) <= N_ELEM + row_due_stage));
      a_walk_start :
      assert (!(state == S_SETUP || state == S_VALUES)
          || (u_slv.slot_q == '0 && u_slv.pivot_q == NCNT_W'(N_ELEM - 1)));
      a_group : assert (u_slv.group_q == '0 || state == S_FINISH || fetch_restarting);
      a_out_room : assert (u_slv.u_out.room_q == '1);
      a_scan_walk :
      assert (!slv_ctrl_scan_busy || 32'(u_slv.u_scan.scan_last_dir_q) < DIRS_FV
          && u_slv.u_scan.scan_dir_q <= u_slv.u_scan.scan_last_dir_q
          && (!u_slv.u_scan.scan_steps_done_q || (u_slv.u_scan.scan_dir_q
              == u_slv.u_scan.scan_last_dir_q && u_slv.u_scan.scan_slot_q == SLOT_WC_W'(SLOTS_WC - 1))));
      a_scan_left :
      assert (!(state == S_SCAN || state == S_LOAD || state == S_VALUES)
          || u_slv.job_q != 2'd1 || u_fetch_total - u_fetch_offered == scan_left);
      a_values_alone :
      assert ((u_slv.u_values.value_valid_q == '0 && !u_slv.u_values.values_run_q)
          || (g_chain[0].forward_count == '0 && g_chain[1].forward_count == '0 && r_count == 0));
      a_tail : assert (!emptying || !array_idle || 32'(empty_age) + tail_left <= TAIL_MAX);
      a_scan_owed :
      assert (state != S_SCAN || scan_credits_ok
          || 32'(owed_q) + 32'(slv_scn_valid) + 32'(u_slv.u_scan.credits_q) >= CHAINS);
      a_scan_credits :
      assert (state != S_SCAN || scan_credits_ok
          || 32'(age) <= 32'(u_slv.u_scan.credits_q) * CREDIT_GAP + 32'(credit_wait_q) + 1);
      a_scan_todo :
      assert (!u_slv.u_scan.scan_steps_done_q || (state == S_SCAN_WAIT && u_slv.job_q == 2'd1));
      a_scan_group : assert (!u_slv.u_scan.scan_active_q || u_slv.u_scan.scan_group_q == '0);
      a_scan_wait_why :
      assert (state != S_SCAN_WAIT || u_slv.u_scan.scan_steps_done_q
          || u_slv.u_scan.refresh_latched_q);
      a_scan_started : assert (state != S_SCAN || u_slv.taken_q == '0 || u_slv.scan_started_q);
      a_credit_wait : assert (32'(credit_wait_q) < CREDIT_GAP);
      a_scan_results : assert (u_slv.job_q != 2'd0 || (rcp_scan_count == 0 && !slv_scn_valid));
      a_credit_sum :
      assert (credit_sum == SCN_CREDITS || credit_sum == SCN_CREDITS - 1
          || (credit_sum == 0 && !slv_ctrl_scan_busy));
      a_back_state : assert (slv_sgr_back == (state == S_BACK || state == S_BACK_WAIT));
      a_mode_group : assert (state == S_IDLE || state == S_DRAIN || u_slv.group_last_q == '0);
    end
  end

endmodule
