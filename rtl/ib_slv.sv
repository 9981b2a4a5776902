// Solver sequencer: refreshes, scan groups and the dump hold on the training array.
module ib_slv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    // CONTROL
    input  logic                ctrl_slv_start,
    input  logic [BEAM_MAX-1:0] ctrl_slv_beams,
    input  logic                ctrl_slv_abort,
    input  logic [   EPS_W-1:0] ctrl_slv_eps,
    input  logic [ FLOOR_W-1:0] ctrl_slv_floor,
    output logic                slv_ctrl_busy,
    output logic                slv_ctrl_done,
    input  logic                ctrl_slv_scan_start,
    input  logic [   DIR_W-1:0] ctrl_slv_scan_last_dir,
    input  logic                ctrl_slv_scan_stop,
    input  logic                ctrl_slv_hold,
    input  logic                ctrl_slv_gen,            // generation of the active mode
    output logic                slv_ctrl_scan_busy,
    output logic                slv_ctrl_scan_done,
    output logic                slv_ctrl_held,

    // TRAINING DECIMATOR
    output logic slv_trn_hold,
    output logic slv_trn_mark,
    input  logic trn_slv_early,
    input  logic trn_slv_gen_valid,
    input  logic trn_slv_gen,

    // TRAINING ARRAY
    output logic                                   slv_sgr_hold,
    output logic                                   slv_sgr_back,
    output logic        [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail,
    output ib_sgr_row_t [CHAINS-1:0]               slv_sgr_row,
    output ib_sgr_w_t   [CHAINS-1:0]               slv_sgr_weight,
    output ib_sgr_x_t   [CHAINS-1:0]               slv_sgr_rd_data,
    output ib_sgr_pf_t                             slv_sgr_rcp_value,
    input  ib_sgr_pf_t                             sgr_slv_rcp_value,
    input  logic        [CHAINS-1:0]               sgr_slv_take,
    input  logic        [CHAINS-1:0]               sgr_slv_rd_en,
    input  logic        [CHAINS-1:0][  ELEM_W-1:0] sgr_trn_rd_elem,
    input  logic        [CHAINS-1:0]               sgr_slv_retire,
    input  logic        [CHAINS-1:0][  CBIN_W-1:0] sgr_slv_retire_bin,
    input  ib_sgr_row_t [CHAINS-1:0]               sgr_slv_retire_row,
    input  ib_sgr_w_t   [CHAINS-1:0]               sgr_slv_retire_weight,
    input  logic        [CHAINS-1:0]               sgr_slv_result_valid,
    input  ib_sgr_x_t   [CHAINS-1:0]               sgr_slv_result_data,
    input  logic        [NCNT_W-1:0]               sgr_slv_n_elem,
    input  logic        [KLOG_W-1:0]               sgr_slv_k_log2,
    input  logic                                   sgr_tst_idle,
    input  logic                                   sgr_tst_gen,
    input  logic                                   sgr_slv_settled,

    // STATE STORE
    output logic [CBIN_W-1:0]              slv_tst_bin,
    input  logic [CHAINS-1:0][  EXP_W-1:0] tst_slv_exp,
    input  logic [CHAINS-1:0][SGR_D_W-1:0] tst_slv_trace,

    // STEERING
    output logic                     slv_stg_req_valid,
    output ib_stg_req_t              slv_stg_req,
    input  logic                     stg_slv_valid,
    input  ib_stg_t     [CHAINS-1:0] stg_slv_a,

    // WEIGHT STORE
    output logic                   slv_wst_wr_valid,
    output logic    [  BEAM_W-1:0] slv_wst_wr_beam,
    output logic    [   BIN_W-1:0] slv_wst_wr_bin,
    output logic    [  ELEM_W-1:0] slv_wst_wr_elem,
    output ib_wgt_t                slv_wst_wr_data,
    input  logic                   wst_slv_wr_ready,
    output logic                   slv_wst_done,
    output logic    [BEAM_MAX-1:0] slv_wst_done_mask,

    // SCAN UNIT
    output logic        slv_scn_valid,
    output ib_scn_res_t slv_scn_res,
    input  logic        scn_slv_credit
);

  localparam int unsigned GROUPS_MAX = CBIN_MAX / SLOTS_WC;
  localparam int unsigned GROUP_W = (GROUPS_MAX > 1) ? $clog2(GROUPS_MAX) : 1;
  // A chain's backward solves of a group give more weights than the port
  // takes meanwhile. The rest, up to about 200 at N = 16 and M = 4, drains
  // during the next group's loading.
  localparam int unsigned OUT_DEPTH = 256;  // per chain
  localparam int unsigned FLIGHT_W = ROW_W + 2;
  localparam logic [LAMBDA_W:0] L_ONE = (LAMBDA_W + 1)'(1) << LAMBDA_W;
  // The decimator may register the mark, so early is trusted only this many
  // clocks after it.
  localparam int unsigned MARK_SETTLE = 4;
  localparam int unsigned SETTLE_W = $clog2(MARK_SETTLE + 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DRAIN,  // earlier rows still train
    ST_SETUP,  // 1/N
    ST_VALUES,  // waiting for s_k and w0 of the group
    ST_LOAD,
    ST_FORWARD,
    ST_FORWARD_WAIT,  // last forward rows and their r = 1/s
    ST_BACK,
    ST_BACK_WAIT,
    ST_FINISH,
    ST_STOP,  // abort or scan stop, waiting for the array to empty
    ST_SCAN,  // scan steps of the group
    ST_SCAN_WAIT,  // last scan rows and their results, then release
    ST_HELD  // array held empty for the state dump
  } state_e;

  typedef enum logic [1:0] {
    JOB_REFRESH,
    JOB_SCAN,
    JOB_HOLD
  } job_e;

  function automatic logic [BEAM_W-1:0] first_beam(input logic [BEAM_MAX-1:0] beams);
    first_beam = '0;
    for (int beam = BEAM_MAX - 1; beam >= 0; beam--) begin
      if (beams[beam]) first_beam = BEAM_W'(beam);
    end
  endfunction

  // REFRESH STATE
  state_e state_q;
  state_e state_next;
  job_e job_q;
  job_e job_next;
  logic fetch_scan_q;  // job_q == JOB_SCAN, a copy for the steering requests
  logic [BEAM_MAX-1:0] beams_q;
  logic [EPS_W-1:0] eps_q;
  logic [FLOOR_W-1:0] floor_q;
  logic [NCNT_W-1:0] n_elem_q;
  logic [KLOG_W-1:0] k_log2_q;
  logic [GROUP_W-1:0] group_q;
  logic [GROUP_W-1:0] group_last_q;
  logic [SLOT_WC_W-1:0] slot_last_q;  // last slot of a group
  logic stop;
  logic scan_stop;
  logic early_q;
  logic [CHAINS-1:0][FLIGHT_W-1:0] flight_q;  // rows taken and not retired
  logic array_empty;

  assign scan_stop = ctrl_slv_scan_stop && job_q == JOB_SCAN;
  assign stop = (ctrl_slv_abort || scan_stop) && state_q != ST_IDLE && state_q != ST_STOP;
  assign array_empty = flight_q[0] == '0 && flight_q[1] == '0;

  // JOBS AND SCAN WALK
  logic refresh_want;
  logic refresh_take;
  logic refresh_latched;
  logic hold_want;
  logic [GROUP_W-1:0] scan_group;
  logic [DIR_W-1:0] scan_dir;
  logic [SLOT_WC_W-1:0] scan_slot;
  logic [DIR_W-1:0] scan_last_dir;
  logic scan_steps_done;
  logic scan_last_step;
  logic credits_ok_next;
  logic refresh_latched_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIR_W-1:0] scan_dir_next;  // a scan row carries it modulo the beam field
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_WC_W-1:0] scan_slot_next;
  logic scan_started_q;  // the step on offer was offered in an earlier clock
  logic scan_started_next;
  logic [CHAINS-1:0][DIR_W-1:0] retire_index;
  logic wait_done;
  logic scan_group_end;  // the group's last result handed over
  logic scan_end;
  logic [SETTLE_W-1:0] drain_settle_q;
  logic forward_offer_q;  // a take in this clock is a forward row
  logic [DIR_W-1:0] offer_dir_q;  // direction on offer in the clock before

  assign slv_ctrl_held = state_q == ST_HELD;

  // ROW WALK
  // Every chain is offered the same step: the loading row n of each bin of
  // the group in turn, then a forward and a backward solve per (beam, bin).
  // A step moves on once both chains have taken it. Loading runs from the
  // last pivot down, so every later pivot is loaded already and no loading
  // row is absorbed after its own pivot.
  logic [SLOT_WC_W-1:0] slot_q;
  logic [NCNT_W-1:0] pivot_q;
  logic [BEAM_W-1:0] beam_q;
  logic [CHAINS-1:0] taken_q;
  logic [GROUP_W-1:0] group_next;
  logic [SLOT_WC_W-1:0] slot_next;
  logic [NCNT_W-1:0] pivot_next;
  logic [BEAM_W-1:0] beam_next;
  logic [CHAINS-1:0] taken_next;
  logic offer;
  logic step_done;
  logic last_slot;
  logic [BEAM_MAX-1:0] beams_after;
  logic last_beam;
  logic [BEAM_W-1:0] next_beam;

  assign last_slot = slot_q == slot_last_q;
  assign beams_after = beams_q & ~((BEAM_MAX'(2) << beam_q) - BEAM_MAX'(1));
  assign last_beam = beams_after == '0;
  assign next_beam = first_beam(beams_after);
  assign step_done = (state_q == ST_LOAD || state_q == ST_FORWARD || state_q == ST_BACK
      || state_q == ST_SCAN) && ((taken_q | sgr_slv_take) == {CHAINS{1'b1}});

  // JOBS, SCAN WALK AND CREDITS
  ib_slv_scan #(
      .GROUP_W(GROUP_W)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_slv_start(ctrl_slv_start),
      .ctrl_slv_abort(ctrl_slv_abort),
      .ctrl_slv_scan_start(ctrl_slv_scan_start),
      .ctrl_slv_scan_last_dir(ctrl_slv_scan_last_dir),
      .ctrl_slv_scan_stop(ctrl_slv_scan_stop),
      .ctrl_slv_hold(ctrl_slv_hold),
      .scn_slv_credit(scn_slv_credit),
      .refresh_running(job_q == JOB_REFRESH && state_q != ST_IDLE),
      .scan_running(job_q == JOB_SCAN && state_q != ST_IDLE),
      .refresh_take(refresh_take),
      .scan_job(job_q == JOB_SCAN),
      .scan_step(step_done && state_q == ST_SCAN),
      .scan_group_end(scan_group_end),
      .scan_end(scan_end),
      .slot_last(slot_last_q),
      .refresh_busy(slv_ctrl_busy),
      .refresh_want(refresh_want),
      .refresh_latched(refresh_latched),
      .refresh_latched_next(refresh_latched_next),
      .scan_busy(slv_ctrl_scan_busy),
      .hold_want(hold_want),
      .scan_group(scan_group),
      .scan_dir(scan_dir),
      .scan_slot(scan_slot),
      .scan_dir_next(scan_dir_next),
      .scan_slot_next(scan_slot_next),
      .scan_last_dir(scan_last_dir),
      .scan_steps_done(scan_steps_done),
      .scan_last_step(scan_last_step),
      .credits_ok_next(credits_ok_next),
      .sgr_slv_take(sgr_slv_take),
      .forward_offer(forward_offer_q),
      .offer_dir(offer_dir_q),
      .sgr_slv_retire_row(sgr_slv_retire_row),
      .retire_index(retire_index)
  );

  // LOADING VALUES AND RECIPROCALS
  // The values of the next group are formed while the backward solves of
  // this one run.
  logic rn_done;
  logic values_start;
  logic values_done;
  logic values_quiet;
  logic recip_idle;
  logic setup_issue_q;
  logic [GROUP_W-1:0] values_group;
  ib_sgr_w_t [CHAINS-1:0] offer_w0;
  ib_sgr_pf_t [CHAINS-1:0] offer_r;
  logic [CHAINS-1:0][FLIGHT_W-1:0] forward_left_q;  // forward rows of the group not retired

  ib_slv_values #(
      .GROUP_W(GROUP_W)
  ) u_values (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .idle(state_q == ST_IDLE || state_q == ST_DRAIN),
      .stopping(state_q == ST_STOP || state_q == ST_SCAN_WAIT),
      .hold(slv_sgr_hold),
      .eps((job_q == JOB_SCAN) ? ctrl_slv_eps : eps_q),
      .floor((job_q == JOB_SCAN) ? ctrl_slv_floor : floor_q),
      .n_elem(n_elem_q),
      .slot_last(slot_last_q),
      .setup_issue(setup_issue_q),
      .values_start(values_start),
      .values_group(values_group),
      .offer_slot(slot_next),
      .offer_beam(beam_next),
      .scan(job_q == JOB_SCAN),
      .group(group_q),
      .retire_index(retire_index),
      .rn_done(rn_done),
      .values_done(values_done),
      .values_quiet(values_quiet),
      .recip_idle(recip_idle),
      .offer_w0(offer_w0),
      .offer_r(offer_r),
      .slv_sgr_rcp_value(slv_sgr_rcp_value),
      .sgr_slv_rcp_value(sgr_slv_rcp_value),
      .sgr_slv_retire(sgr_slv_retire),
      .sgr_slv_retire_bin(sgr_slv_retire_bin),
      .sgr_slv_retire_row(sgr_slv_retire_row),
      .sgr_slv_retire_weight(sgr_slv_retire_weight),
      .slv_tst_bin(slv_tst_bin),
      .tst_slv_exp(tst_slv_exp),
      .tst_slv_trace(tst_slv_trace),
      .slv_scn_valid(slv_scn_valid),
      .slv_scn_res(slv_scn_res)
  );

  // ROW DATA AND STEERING
  logic forward_ready_next;
  logic fetch_quiet;

  ib_slv_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .restart(ctrl_dp_clear || state_q == ST_IDLE || state_q == ST_DRAIN || state_q == ST_SETUP),
      .active(slv_sgr_hold && state_q != ST_STOP && state_q != ST_SETUP && state_q != ST_FINISH
              && state_q != ST_SCAN_WAIT && state_q != ST_HELD),
      .quiet(fetch_quiet),
      .beams(beams_q),
      .n_elem(n_elem_q),
      .k_log2(k_log2_q),
      .group_last(group_last_q),
      .slot_last(slot_last_q),
      .scan(fetch_scan_q),
      .scan_group(scan_group),
      .scan_first_dir(scan_dir),
      .scan_first_slot(scan_slot),
      .scan_last_dir(scan_last_dir),
      .forward_ready_next(forward_ready_next),
      .forward_step(step_done && (state_q == ST_FORWARD || state_q == ST_SCAN)),
      .take(sgr_slv_take),
      .take_load(state_q == ST_LOAD),
      .take_pivot(pivot_q),
      .rd_en(sgr_slv_rd_en),
      .rd_elem(sgr_trn_rd_elem),
      .rd_data(slv_sgr_rd_data),
      .slv_stg_req_valid(slv_stg_req_valid),
      .slv_stg_req(slv_stg_req),
      .stg_slv_valid(stg_slv_valid),
      .stg_slv_a(stg_slv_a)
  );

  // OFFERS
  // The offer, its row and its weight are registered from the next state, so
  // each clock they equal a decode of that clock's state. The queue room of a
  // backward row is applied after the register, because ib_slv_out registers
  // it itself. A take answers the offer of the clock before, so the row
  // fields keep the stopped phase through ST_STOP for the checkers that read
  // them at the take.
  logic offer_q;  // a row is on offer, queue room aside
  logic back_offer_q;
  logic [CHAINS-1:0][CBIN_MAX-1:0] avail_q;
  ib_sgr_row_t [CHAINS-1:0] row_q;
  ib_sgr_w_t [CHAINS-1:0] weight_q;
  logic offer_next;
  logic [CBIN_W-1:0] offer_bin_next;
  logic [NCNT_W-1:0] n_elem_next;
  logic back_room;
  logic room_ok;
  state_e row_state_next;
  state_e stopped_state_q;
  state_e stopped_state_next;

  always_comb begin
    case (state_next)
      ST_LOAD: offer_next = 1'b1;
      ST_FORWARD: offer_next = forward_ready_next;
      ST_BACK: offer_next = 1'b1;
      // A refresh waits until the step on offer has been taken by both chains.
      ST_SCAN:
      offer_next = forward_ready_next && credits_ok_next
          && (scan_started_next || !refresh_latched_next);
      default: offer_next = 1'b0;
    endcase
  end

  assign offer_bin_next = CBIN_W'({group_next, (state_next == ST_SCAN) ? scan_slot_next : slot_next});
  assign row_state_next = (state_next == ST_STOP) ? stopped_state_next : state_next;
  assign room_ok = !back_offer_q || back_room;
  assign offer = offer_q && room_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      back_offer_q <= 1'b0;
      avail_q <= '0;
    end else begin
      offer_q <= offer_next;
      back_offer_q <= state_next == ST_BACK;
      for (int chain = 0; chain < CHAINS; chain++) begin
        avail_q[chain] <= '0;
        if (offer_next && !taken_next[chain]) avail_q[chain][offer_bin_next] <= 1'b1;
      end
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_offer
    ib_sgr_row_t row_next;
    ib_sgr_w_t   weight_next;

    always_comb begin
      row_next = '{
          kind: KIND_LOAD,
          stored: pivot_next == n_elem_next - NCNT_W'(1),
          beam: beam_next,
          lambda: L_ONE,
          linv: PF_ONE,
          shift: '0,
          exp: '0
      };
      weight_next = offer_w0[chain];
      if (row_state_next == ST_SCAN) begin
        row_next.kind = KIND_FORWARD;
        row_next.stored = 1'b0;
        row_next.beam = scan_dir_next[BEAM_W-1:0];
        weight_next = '{absorbed: 1'b0, value: PF_ZERO};
      end else if (row_state_next == ST_FORWARD) begin
        row_next.kind = KIND_FORWARD;
        row_next.stored = 1'b0;
        weight_next = '{absorbed: 1'b0, value: PF_ZERO};
      end else if (row_state_next == ST_BACK) begin
        row_next.kind = KIND_BACK;
        row_next.stored = 1'b0;
        row_next.linv = offer_r[chain];
        weight_next = '{absorbed: 1'b0, value: PF_ZERO};
      end
    end

    always_ff @(posedge clk) begin
      row_q[chain] <= row_next;
      weight_q[chain] <= weight_next;
    end

    assign slv_sgr_avail[chain] = room_ok ? avail_q[chain] : '0;
  end

  assign slv_sgr_row = row_q;
  assign slv_sgr_weight = weight_q;

  // WEIGHT OUTPUT
  logic [CHAINS-1:0] out_room;
  logic writes_idle;

  ib_slv_out #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .restart(ctrl_dp_clear || state_q == ST_IDLE),
      .drop(ctrl_dp_clear || state_q == ST_STOP || stop),
      .n_elem(n_elem_q),
      .group(group_q),
      .take(sgr_slv_take & {CHAINS{state_q == ST_BACK}}),
      .take_slot(slot_q),
      .take_beam(beam_q),
      .result_valid(sgr_slv_result_valid),
      .result_data(sgr_slv_result_data),
      .room(out_room),
      .idle(writes_idle),
      .slv_wst_wr_valid(slv_wst_wr_valid),
      .slv_wst_wr_beam(slv_wst_wr_beam),
      .slv_wst_wr_bin(slv_wst_wr_bin),
      .slv_wst_wr_elem(slv_wst_wr_elem),
      .slv_wst_wr_data(slv_wst_wr_data),
      .wst_slv_wr_ready(wst_slv_wr_ready)
  );

  // A backward row is offered once every chain that has not taken it has
  // room for its weights.
  assign back_room = (out_room | taken_q) == {CHAINS{1'b1}};

  // SEQUENCE
  logic [1:0] settle_q;  // clocks in ST_STOP or ST_SCAN_WAIT, so a take of the last offer is counted
  logic [1:0] settle_next;
  logic [SETTLE_W-1:0] drain_settle_next;
  logic trn_hold_next;
  logic trn_mark_next;
  logic sgr_hold_next;
  logic sgr_back_next;
  logic ctrl_done_next;
  logic scan_done_next;
  logic wst_done_next;
  logic setup_issue_next;
  logic early_next;
  logic drained;
  logic sgr_change_wanted;
  logic store_ready;

  assign drained = drain_settle_q == '0 && !early_q && !trn_slv_early && sgr_tst_idle;

  // The array takes a generation change that the decimator names in the
  // clock after it, unless the array is held. That wait is formed here from
  // our own hold flop rather than in the array, to keep it off a path through
  // both units.
  assign sgr_change_wanted = !slv_sgr_hold && trn_slv_gen_valid && trn_slv_gen != sgr_tst_gen;

  // Every job waits until the store has swept into the active mode, because
  // control sizes scans, dumps and weight writes from that mode while the
  // rows and the state table follow the store.
  assign store_ready = sgr_tst_gen == ctrl_slv_gen && sgr_slv_settled && !sgr_change_wanted;
  assign wait_done = settle_q == 2'd3 && array_empty && recip_idle && values_quiet && fetch_quiet
      && !slv_scn_valid && forward_left_q[0] == '0 && forward_left_q[1] == '0;
  assign scan_group_end = state_q == ST_SCAN_WAIT && wait_done && !stop && scan_steps_done;
  assign scan_end = scan_group_end && group_q == group_last_q;

  always_comb begin
    refresh_take = 1'b0;
    if (refresh_want && !ctrl_slv_abort) begin
      case (state_q)
        ST_IDLE: refresh_take = 1'b1;
        ST_DRAIN: refresh_take = job_q != JOB_REFRESH;
        ST_SCAN_WAIT: refresh_take = wait_done && !stop;
        ST_STOP: refresh_take = wait_done;
        ST_HELD: refresh_take = !ctrl_slv_hold;
        default: refresh_take = 1'b0;
      endcase
    end
  end

  always_comb begin
    state_next = state_q;
    job_next = job_q;
    trn_hold_next = slv_trn_hold;
    trn_mark_next = 1'b0;
    sgr_hold_next = slv_sgr_hold;
    sgr_back_next = slv_sgr_back;
    ctrl_done_next = 1'b0;
    scan_done_next = 1'b0;
    wst_done_next = 1'b0;
    setup_issue_next = 1'b0;
    early_next = 1'b1;
    settle_next = '0;
    drain_settle_next = '0;
    stopped_state_next = stopped_state_q;
    if (ctrl_dp_clear) begin
      state_next = ST_IDLE;
      job_next = JOB_REFRESH;
      trn_hold_next = 1'b0;
      sgr_hold_next = 1'b0;
      sgr_back_next = 1'b0;
      stopped_state_next = ST_IDLE;
    end else begin
      scan_done_next = scan_end;
      early_next = trn_slv_early || !sgr_tst_idle;
      settle_next = (settle_q != 2'd3) ? settle_q + 2'd1 : settle_q;
      if (drain_settle_q != '0) drain_settle_next = drain_settle_q - SETTLE_W'(1);
      if (stop) begin
        state_next = ST_STOP;
        stopped_state_next = state_q;
        settle_next = '0;
      end else if (refresh_take) begin
        // From a scan group, a stopped job or a dump the training hold stays
        // up, so the frames that waited behind it train before the refresh
        // takes the array.
        job_next = JOB_REFRESH;
        state_next = ST_DRAIN;
        trn_hold_next = 1'b1;
        sgr_hold_next = 1'b0;
        sgr_back_next = 1'b0;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (!ctrl_slv_abort && (hold_want || slv_ctrl_scan_busy)) begin
              job_next = hold_want ? JOB_HOLD : JOB_SCAN;
              state_next = ST_DRAIN;
              trn_hold_next = 1'b1;
              trn_mark_next = 1'b1;
              drain_settle_next = SETTLE_W'(MARK_SETTLE);
            end
          end
          ST_DRAIN: begin
            if (job_q == JOB_HOLD && !ctrl_slv_hold) begin
              trn_hold_next = 1'b0;
              state_next = ST_IDLE;
            end else if (drained && store_ready) begin
              sgr_hold_next = 1'b1;
              case (job_q)
                JOB_HOLD: state_next = ST_HELD;
                JOB_SCAN: state_next = ST_SETUP;
                default:  state_next = (beams_q == '0) ? ST_FINISH : ST_SETUP;
              endcase
              setup_issue_next = job_q != JOB_HOLD;
            end
          end
          ST_SETUP: begin
            if (job_q == JOB_SCAN && refresh_latched) begin
              state_next = ST_SCAN_WAIT;
              settle_next = '0;
            end else if (rn_done) begin
              state_next = ST_VALUES;
            end
          end
          ST_VALUES: begin
            if (job_q == JOB_SCAN && refresh_latched) begin
              state_next = ST_SCAN_WAIT;
              settle_next = '0;
            end else if (values_done) begin
              state_next = ST_LOAD;
            end
          end
          ST_LOAD: begin
            if (job_q == JOB_SCAN && refresh_latched) begin
              state_next = ST_SCAN_WAIT;
              settle_next = '0;
            end else if (step_done && last_slot && pivot_q == '0) begin
              state_next = (job_q == JOB_SCAN) ? ST_SCAN : ST_FORWARD;
            end
          end
          ST_SCAN: begin
            if ((step_done && scan_last_step)
                || (refresh_latched && !scan_started_q && !offer)) begin
              state_next = ST_SCAN_WAIT;
              settle_next = '0;
            end
          end
          ST_SCAN_WAIT: begin
            if (wait_done) begin
              trn_hold_next = 1'b0;
              sgr_hold_next = 1'b0;
              state_next = ST_IDLE;
            end
          end
          ST_HELD: begin
            if (!ctrl_slv_hold) begin
              trn_hold_next = 1'b0;
              sgr_hold_next = 1'b0;
              state_next = ST_IDLE;
            end
          end
          ST_FORWARD: begin
            if (step_done && last_slot && last_beam) state_next = ST_FORWARD_WAIT;
          end
          ST_FORWARD_WAIT: begin
            if (forward_left_q[0] == '0 && forward_left_q[1] == '0 && array_empty
                && recip_idle) begin
              sgr_back_next = 1'b1;
              state_next = ST_BACK;
            end
          end
          ST_BACK: begin
            if (step_done && last_slot && last_beam) state_next = ST_BACK_WAIT;
          end
          ST_BACK_WAIT: begin
            if (array_empty) begin
              sgr_back_next = 1'b0;
              if (group_q == group_last_q) begin
                state_next = ST_FINISH;
              end else begin
                state_next = values_done ? ST_LOAD : ST_VALUES;
              end
            end
          end
          ST_FINISH: begin
            if (writes_idle && array_empty && !slv_sgr_back) begin
              ctrl_done_next = 1'b1;
              wst_done_next = 1'b1;
              trn_hold_next = 1'b0;
              sgr_hold_next = 1'b0;
              state_next = ST_IDLE;
            end
          end
          ST_STOP: begin
            if (wait_done) begin
              trn_hold_next = 1'b0;
              sgr_hold_next = 1'b0;
              sgr_back_next = 1'b0;
              state_next = ST_IDLE;
            end
          end
          default: state_next = ST_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      job_q <= JOB_REFRESH;
      fetch_scan_q <= 1'b0;
      slv_trn_hold <= 1'b0;
      slv_trn_mark <= 1'b0;
      slv_sgr_hold <= 1'b0;
      slv_sgr_back <= 1'b0;
      slv_ctrl_done <= 1'b0;
      slv_ctrl_scan_done <= 1'b0;
      slv_wst_done <= 1'b0;
      setup_issue_q <= 1'b0;
      early_q <= 1'b1;
      settle_q <= '0;
      drain_settle_q <= '0;
      stopped_state_q <= ST_IDLE;
    end else begin
      state_q <= state_next;
      job_q <= job_next;
      fetch_scan_q <= job_next == JOB_SCAN;
      slv_trn_hold <= trn_hold_next;
      slv_trn_mark <= trn_mark_next;
      slv_sgr_hold <= sgr_hold_next;
      slv_sgr_back <= sgr_back_next;
      slv_ctrl_done <= ctrl_done_next;
      slv_ctrl_scan_done <= scan_done_next;
      slv_wst_done <= wst_done_next;
      setup_issue_q <= setup_issue_next;
      early_q <= early_next;
      settle_q <= settle_next;
      drain_settle_q <= drain_settle_next;
      stopped_state_q <= stopped_state_next;
    end
  end

  assign scan_started_next = state_q == ST_SCAN && !step_done && (scan_started_q || offer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_started_q <= 1'b0;
    end else begin
      scan_started_q <= scan_started_next;
    end
  end

  // WALK COUNTERS
  // The datapath clear arrives late, so it is applied at the registers and
  // stays off the value reads at the next slot and beam.
  logic [GROUP_W-1:0] group_first;
  logic [NCNT_W-1:0] pivot_first;
  logic [BEAM_W-1:0] beam_first;

  assign group_first = (job_q == JOB_SCAN) ? scan_group : '0;
  assign pivot_first = sgr_slv_n_elem - NCNT_W'(1);
  assign beam_first  = first_beam(beams_q);

  always_comb begin
    group_next = group_q;
    slot_next  = slot_q;
    pivot_next = pivot_q;
    beam_next  = beam_q;
    taken_next = step_done ? '0 : taken_q | sgr_slv_take;
    if (state_q == ST_IDLE || state_q == ST_DRAIN) begin
      group_next = group_first;
      slot_next  = '0;
      pivot_next = pivot_first;
      beam_next  = beam_first;
      taken_next = '0;
    end else begin
      if (step_done && state_q != ST_SCAN) begin
        slot_next = last_slot ? '0 : slot_q + SLOT_WC_W'(1);
        if (last_slot) begin
          if (state_q == ST_LOAD) begin
            pivot_next = (pivot_q == '0) ? n_elem_q - NCNT_W'(1) : pivot_q - NCNT_W'(1);
          end else begin
            beam_next = last_beam ? first_beam(beams_q) : next_beam;
          end
        end
      end
      if (state_q == ST_BACK_WAIT && array_empty) begin
        group_next = group_q + GROUP_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
      slot_q  <= '0;
      pivot_q <= '0;
      beam_q  <= '0;
      taken_q <= '0;
    end else if (ctrl_dp_clear) begin
      group_q <= group_first;
      slot_q  <= '0;
      pivot_q <= pivot_first;
      beam_q  <= beam_first;
      taken_q <= '0;
    end else begin
      group_q <= group_next;
      slot_q  <= slot_next;
      pivot_q <= pivot_next;
      beam_q  <= beam_next;
      taken_q <= taken_next;
    end
  end

  // VALUES WALK
  // Group 0 of a refresh and every scan group start after 1/N, every later
  // refresh group with the backward solves of the group before.
  assign values_start = (state_q == ST_SETUP && rn_done)
      || (state_q == ST_FORWARD_WAIT && slv_sgr_back == 1'b0 && forward_left_q[0] == '0
          && forward_left_q[1] == '0 && array_empty && recip_idle
          && group_q != group_last_q && !stop);
  assign values_group = (state_q == ST_SETUP) ? group_q : group_q + GROUP_W'(1);

  // REFRESH PARAMETERS
  always_ff @(posedge clk) begin
    if (ctrl_slv_start && !slv_ctrl_busy) begin
      beams_q <= ctrl_slv_beams;
      eps_q   <= ctrl_slv_eps;
      floor_q <= ctrl_slv_floor;
    end
    if (state_q == ST_DRAIN) begin
      k_log2_q <= sgr_slv_k_log2;
      if (sgr_slv_k_log2 - KLOG_W'(1) > KLOG_W'(SLOT_WC_W)) begin
        group_last_q <= GROUP_W'((1 << (sgr_slv_k_log2 - KLOG_W'(1) - KLOG_W'(SLOT_WC_W))) - 1);
        slot_last_q  <= SLOT_WC_W'(SLOTS_WC - 1);
      end else begin
        group_last_q <= '0;
        slot_last_q  <= SLOT_WC_W'((1 << (sgr_slv_k_log2 - KLOG_W'(1))) - 1);
      end
    end
  end

  // N is loaded before every job, yet it has a reset, because the room of the
  // weight queues reads it from the first clock and a netlist started from X
  // would carry the unknown into the room flags.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_elem_q <= '0;
    end else begin
      n_elem_q <= n_elem_next;
    end
  end

  assign n_elem_next = (state_q == ST_DRAIN) ? sgr_slv_n_elem : n_elem_q;
  assign slv_wst_done_mask = beams_q;

  // ROWS IN FLIGHT

  // A take answers the offer of the clock before, which may have been a
  // forward row even when a stop has just ended the offers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_offer_q <= 1'b0;
    end else begin
      forward_offer_q <= state_q == ST_FORWARD || state_q == ST_SCAN;
    end
  end

  always_ff @(posedge clk) begin
    offer_dir_q <= scan_dir;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
      forward_left_q <= '0;
    end else if (ctrl_dp_clear) begin
      flight_q <= '0;
      forward_left_q <= '0;
    end else begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        flight_q[chain] <= flight_q[chain] + FLIGHT_W'(sgr_slv_take[chain])
            - FLIGHT_W'(sgr_slv_retire[chain] && slv_sgr_hold);
        forward_left_q[chain] <= forward_left_q[chain]
            + FLIGHT_W'(sgr_slv_take[chain] && forward_offer_q)
            - FLIGHT_W'(sgr_slv_retire[chain] && slv_sgr_hold
                        && sgr_slv_retire_row[chain].kind == KIND_FORWARD);
      end
    end
  end

endmodule
