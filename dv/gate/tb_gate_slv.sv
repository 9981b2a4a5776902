// Netlist of ib_slv started from X: every control output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_slv;
  import ib_pkg::*;
  import ib_sgr_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 100;
  localparam int unsigned JOB_LIMIT = 40000;  // clocks
  localparam int unsigned ELEMENTS = 4;
  localparam int unsigned K_LOG2 = 4;
  localparam int unsigned LAST_DIR = 3;
  localparam int unsigned RESULT_AT = 20;  // take to the first result of a backward row
  localparam int unsigned CREDIT_DELAY = 4;
  localparam int unsigned EVENTS = 64;  // clocks of look-ahead in the array model

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;

  // CONTROL
  logic ctrl_dp_clear;
  logic ctrl_slv_start;
  logic [BEAM_MAX-1:0] ctrl_slv_beams;
  logic ctrl_slv_abort;
  logic [EPS_W-1:0] ctrl_slv_eps;
  logic [FLOOR_W-1:0] ctrl_slv_floor;
  logic slv_ctrl_busy;
  logic slv_ctrl_done;
  logic ctrl_slv_scan_start;
  logic [DIR_W-1:0] ctrl_slv_scan_last_dir;
  logic ctrl_slv_scan_stop;
  logic ctrl_slv_hold;
  logic ctrl_slv_gen;
  logic slv_ctrl_scan_busy;
  logic slv_ctrl_scan_done;
  logic slv_ctrl_held;

  // DECIMATOR AND ARRAY
  logic slv_trn_hold;
  logic slv_trn_mark;
  logic trn_slv_early;
  logic trn_slv_gen_valid;
  logic trn_slv_gen;
  logic slv_sgr_hold;
  logic slv_sgr_back;
  logic [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail;
  ib_sgr_row_t [CHAINS-1:0] slv_sgr_row;
  ib_sgr_w_t [CHAINS-1:0] slv_sgr_weight;
  ib_sgr_x_t [CHAINS-1:0] slv_sgr_rd_data;
  ib_sgr_pf_t slv_sgr_rcp_value;
  ib_sgr_pf_t sgr_slv_rcp_value;
  logic [CHAINS-1:0] sgr_slv_take;
  logic [CHAINS-1:0] sgr_slv_rd_en;
  logic [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem;
  logic [CHAINS-1:0] sgr_slv_retire;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_slv_retire_bin;
  ib_sgr_row_t [CHAINS-1:0] sgr_slv_retire_row;
  ib_sgr_w_t [CHAINS-1:0] sgr_slv_retire_weight;
  logic [CHAINS-1:0] sgr_slv_result_valid;
  ib_sgr_x_t [CHAINS-1:0] sgr_slv_result_data;
  logic [NCNT_W-1:0] sgr_slv_n_elem;
  logic [KLOG_W-1:0] sgr_slv_k_log2;
  logic sgr_tst_idle;
  logic sgr_tst_gen;
  logic sgr_slv_settled;

  // STATE STORE, STEERING, WEIGHT STORE AND SCAN UNIT
  logic [CBIN_W-1:0] slv_tst_bin;
  logic [CHAINS-1:0][EXP_W-1:0] tst_slv_exp;
  logic [CHAINS-1:0][SGR_D_W-1:0] tst_slv_trace;
  logic slv_stg_req_valid;
  ib_stg_req_t slv_stg_req;
  logic stg_slv_valid;
  ib_stg_t [CHAINS-1:0] stg_slv_a;
  logic slv_wst_wr_valid;
  logic [BEAM_W-1:0] slv_wst_wr_beam;
  logic [BIN_W-1:0] slv_wst_wr_bin;
  logic [ELEM_W-1:0] slv_wst_wr_elem;
  ib_wgt_t slv_wst_wr_data;
  logic wst_slv_wr_ready;
  logic slv_wst_done;
  logic [BEAM_MAX-1:0] slv_wst_done_mask;
  logic slv_scn_valid;
  ib_scn_res_t slv_scn_res;
  logic scn_slv_credit;

  always #(PERIOD / 2) clk = ~clk;

  ib_slv u_slv (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_slv_start(ctrl_slv_start),
      .ctrl_slv_beams(ctrl_slv_beams),
      .ctrl_slv_abort(ctrl_slv_abort),
      .ctrl_slv_eps(ctrl_slv_eps),
      .ctrl_slv_floor(ctrl_slv_floor),
      .slv_ctrl_busy(slv_ctrl_busy),
      .slv_ctrl_done(slv_ctrl_done),
      .ctrl_slv_scan_start(ctrl_slv_scan_start),
      .ctrl_slv_scan_last_dir(ctrl_slv_scan_last_dir),
      .ctrl_slv_scan_stop(ctrl_slv_scan_stop),
      .ctrl_slv_hold(ctrl_slv_hold),
      .ctrl_slv_gen(ctrl_slv_gen),
      .slv_ctrl_scan_busy(slv_ctrl_scan_busy),
      .slv_ctrl_scan_done(slv_ctrl_scan_done),
      .slv_ctrl_held(slv_ctrl_held),
      .slv_trn_hold(slv_trn_hold),
      .slv_trn_mark(slv_trn_mark),
      .trn_slv_early(trn_slv_early),
      .trn_slv_gen_valid(trn_slv_gen_valid),
      .trn_slv_gen(trn_slv_gen),
      .slv_sgr_hold(slv_sgr_hold),
      .slv_sgr_back(slv_sgr_back),
      .slv_sgr_avail(slv_sgr_avail),
      .slv_sgr_row(slv_sgr_row),
      .slv_sgr_weight(slv_sgr_weight),
      .slv_sgr_rd_data(slv_sgr_rd_data),
      .slv_sgr_rcp_value(slv_sgr_rcp_value),
      .sgr_slv_rcp_value(sgr_slv_rcp_value),
      .sgr_slv_take(sgr_slv_take),
      .sgr_slv_rd_en(sgr_slv_rd_en),
      .sgr_trn_rd_elem(sgr_trn_rd_elem),
      .sgr_slv_retire(sgr_slv_retire),
      .sgr_slv_retire_bin(sgr_slv_retire_bin),
      .sgr_slv_retire_row(sgr_slv_retire_row),
      .sgr_slv_retire_weight(sgr_slv_retire_weight),
      .sgr_slv_result_valid(sgr_slv_result_valid),
      .sgr_slv_result_data(sgr_slv_result_data),
      .sgr_slv_n_elem(sgr_slv_n_elem),
      .sgr_slv_k_log2(sgr_slv_k_log2),
      .sgr_tst_idle(sgr_tst_idle),
      .sgr_tst_gen(sgr_tst_gen),
      .sgr_slv_settled(sgr_slv_settled),
      .slv_tst_bin(slv_tst_bin),
      .tst_slv_exp(tst_slv_exp),
      .tst_slv_trace(tst_slv_trace),
      .slv_stg_req_valid(slv_stg_req_valid),
      .slv_stg_req(slv_stg_req),
      .stg_slv_valid(stg_slv_valid),
      .stg_slv_a(stg_slv_a),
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

  // INPUT DRIVE
  // Control holds no job and zero loading in reset. The decimator holds no
  // early buffer, the array its reset mode (N = 2, K = 16) and no settle,
  // the weight store no ready and the scan unit no credit. Array rows,
  // results, the reciprocal answer, the store's exponents and traces and
  // the steering values are X while nothing qualifies them.
  task automatic drive_inputs(input logic unknown);
    logic low;
    logic high;
    low = unknown ? 1'bx : 1'b0;
    high = unknown ? 1'bx : 1'b1;
    ctrl_dp_clear = low;
    ctrl_slv_start = low;
    ctrl_slv_beams = {BEAM_MAX{low}};
    ctrl_slv_abort = low;
    ctrl_slv_eps = {EPS_W{low}};
    ctrl_slv_floor = {FLOOR_W{low}};
    ctrl_slv_scan_start = low;
    ctrl_slv_scan_last_dir = {DIR_W{low}};
    ctrl_slv_scan_stop = low;
    ctrl_slv_hold = low;
    ctrl_slv_gen = low;
    trn_slv_early = low;
    trn_slv_gen_valid = low;
    trn_slv_gen = low;
    sgr_slv_rcp_value = 'x;
    sgr_slv_take = {CHAINS{low}};
    sgr_slv_rd_en = {CHAINS{low}};
    sgr_trn_rd_elem = 'x;
    sgr_slv_retire = {CHAINS{low}};
    sgr_slv_retire_bin = 'x;
    sgr_slv_retire_row = 'x;
    sgr_slv_retire_weight = 'x;
    sgr_slv_result_valid = {CHAINS{low}};
    sgr_slv_result_data = 'x;
    sgr_slv_n_elem = unknown ? 'x : NCNT_W'(2);
    sgr_slv_k_log2 = unknown ? 'x : KLOG_W'(KLOG_MIN);
    sgr_tst_idle = high;
    sgr_tst_gen = low;
    sgr_slv_settled = low;
    tst_slv_exp = 'x;
    tst_slv_trace = 'x;
    stg_slv_valid = low;
    stg_slv_a = 'x;
    wst_slv_wr_ready = low;
    scn_slv_credit = low;
  endtask

  // OUTPUT CHECK
  // Row fields and weights are checked while the chain's avail is not zero,
  // the steering request, weight write and scan result while their valids
  // are high, and the done mask with slv_wst_done, because they come from
  // flops without reset. The row data are checked by the array model two
  // clocks after each read.
  int unsigned writes = 0;
  int unsigned results_out = 0;
  int unsigned refreshes = 0;
  int unsigned scans = 0;

  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(slv_ctrl_busy)
      `IB_KNOWN(slv_ctrl_done)
      `IB_KNOWN(slv_ctrl_scan_busy)
      `IB_KNOWN(slv_ctrl_scan_done)
      `IB_KNOWN(slv_ctrl_held)
      `IB_KNOWN(slv_trn_hold)
      `IB_KNOWN(slv_trn_mark)
      `IB_KNOWN(slv_sgr_hold)
      `IB_KNOWN(slv_sgr_back)
      `IB_KNOWN(slv_sgr_avail)
      `IB_KNOWN(slv_sgr_rcp_value)
      `IB_KNOWN(slv_tst_bin)
      `IB_KNOWN(slv_stg_req_valid)
      `IB_KNOWN(slv_wst_wr_valid)
      `IB_KNOWN(slv_wst_done)
      `IB_KNOWN(slv_scn_valid)
      for (int chain = 0; chain < CHAINS; chain++) begin
        if (slv_sgr_avail[chain] !== '0) begin
          `IB_KNOWN(slv_sgr_row[chain])
          `IB_KNOWN(slv_sgr_weight[chain])
        end
      end
      if (slv_stg_req_valid === 1'b1) begin
        `IB_KNOWN(slv_stg_req)
      end
      if (slv_wst_wr_valid === 1'b1) begin
        `IB_KNOWN(slv_wst_wr_beam)
        `IB_KNOWN(slv_wst_wr_bin)
        `IB_KNOWN(slv_wst_wr_elem)
        `IB_KNOWN(slv_wst_wr_data)
      end
      if (slv_wst_done === 1'b1) begin
        `IB_KNOWN(slv_wst_done_mask)
      end
      if (slv_scn_valid === 1'b1) begin
        `IB_KNOWN(slv_scn_res)
      end
      if (slv_wst_wr_valid === 1'b1 && wst_slv_wr_ready === 1'b1) writes++;
      if (slv_scn_valid === 1'b1) results_out++;
      if (slv_ctrl_done === 1'b1) refreshes++;
      if (slv_ctrl_scan_done === 1'b1) scans++;
    end
  end

  // NEIGHBOUR MODELS
  // Every model changes its inputs at the falling edge from what the solver
  // showed in the clock just ending, and keeps the latency of the unit it
  // stands for. Values are arbitrary but known, and none is checked.
  logic models_on = 1'b0;
  int unsigned clock_count = 0;

  // array reciprocal, exact floor(2^35 / m) with the exponent moved
  ib_sgr_pf_t rcp_pipe[RCP_LAT+1];

  function automatic ib_sgr_pf_t reciprocal(input ib_sgr_pf_t value);
    ib_sgr_pf_t result;
    logic [PF_M_W:0] quotient;
    if (value.man == '0) return PF_ZERO;
    quotient = (PF_M_W + 1)'((64'd1 << 35) / value.man);
    if (quotient[PF_M_W]) begin
      result.man = quotient[PF_M_W:1];
      result.exp = -value.exp - PFX_W'(34);
    end else begin
      result.man = quotient[PF_M_W-1:0];
      result.exp = -value.exp - PFX_W'(35);
    end
    return result;
  endfunction

  // state store and steering pipelines
  logic [CBIN_W-1:0] store_bin[TST_RD_LAT+1];
  logic [STG_LAT:0] steer_pipe = '0;
  int unsigned credit_wait[$];

  // array chains
  // Retires and results are scheduled in rings of future clocks, one of
  // each per chain.
  logic retire_due[CHAINS][EVENTS];
  logic [CBIN_W-1:0] retire_bin[CHAINS][EVENTS];
  ib_sgr_row_t retire_row[CHAINS][EVENTS];
  ib_sgr_w_t retire_weight[CHAINS][EVENTS];
  logic result_due[CHAINS][EVENTS];
  ib_sgr_x_t result_data[CHAINS][EVENTS];
  logic [CHAINS-1:0][CBIN_MAX-1:0] avail_before = '0;
  logic [CHAINS-1:0][CBIN_MAX-1:0] avail_now = '0;
  int unsigned reads_left[CHAINS];
  int unsigned rest_left[CHAINS];
  logic [CHAINS-1:0] read_pipe[TRN_RD_LAT];
  logic hold_before = 1'b0;
  int unsigned rows_taken = 0;
  int unsigned elements_read = 0;

  initial begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      reads_left[chain] = 0;
      rest_left[chain]  = 0;
    end
    for (int stage = 0; stage < TRN_RD_LAT; stage++) read_pipe[stage] = '0;
    for (int stage = 0; stage <= RCP_LAT; stage++) rcp_pipe[stage] = 'x;
    for (int stage = 0; stage <= TST_RD_LAT; stage++) store_bin[stage] = 'x;
    for (int chain = 0; chain < CHAINS; chain++) begin
      for (int slot = 0; slot < EVENTS; slot++) begin
        retire_due[chain][slot] = 1'b0;
        result_due[chain][slot] = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    clock_count++;

    // row data two clocks after each read
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (read_pipe[TRN_RD_LAT-1][chain]) begin
        `IB_KNOWN(slv_sgr_rd_data[chain])
        elements_read++;
      end
    end
    for (int stage = TRN_RD_LAT - 1; stage > 0; stage--) read_pipe[stage] = read_pipe[stage-1];
    read_pipe[0] = sgr_slv_rd_en;

    if (models_on) begin
      // reciprocal
      for (int stage = RCP_LAT; stage > 0; stage--) rcp_pipe[stage] = rcp_pipe[stage-1];
      rcp_pipe[0] = reciprocal(slv_sgr_rcp_value);
      sgr_slv_rcp_value = rcp_pipe[RCP_LAT];

      // state store
      for (int stage = TST_RD_LAT; stage > 0; stage--) store_bin[stage] = store_bin[stage-1];
      store_bin[0] = slv_tst_bin;
      for (int chain = 0; chain < CHAINS; chain++) begin
        tst_slv_exp[chain]   = EXP_W'(int'(store_bin[TST_RD_LAT]) % 5 - 2);
        tst_slv_trace[chain] = SGR_D_W'(38'h10_0000_0000 + 38'(store_bin[TST_RD_LAT]) * 977);
      end

      // steering generator
      steer_pipe = {steer_pipe[STG_LAT-1:0], slv_stg_req_valid === 1'b1};
      stg_slv_valid = steer_pipe[STG_LAT];
      for (int chain = 0; chain < CHAINS; chain++) begin
        stg_slv_a[chain] = stg_slv_valid ? {18'(clock_count * 3 + chain), 18'(40000 - clock_count)} : 'x;
      end

      // weight store and scan unit
      wst_slv_wr_ready = (clock_count % 5) != 0;
      if (slv_scn_valid === 1'b1) credit_wait.push_back(CREDIT_DELAY);
      scn_slv_credit = credit_wait.size() > 0 && credit_wait[0] == 0;
      if (scn_slv_credit) void'(credit_wait.pop_front());
      foreach (credit_wait[index]) if (credit_wait[index] > 0) credit_wait[index]--;

      // array: takes, reads, results and retires
      for (int chain = 0; chain < CHAINS; chain++) begin
        logic [CBIN_MAX-1:0] seen;
        int unsigned now;
        int unsigned bin;
        ib_sgr_row_t row;
        ib_sgr_w_t weight;
        now = clock_count % EVENTS;
        sgr_slv_take[chain] = 1'b0;
        sgr_slv_rd_en[chain] = 1'b0;
        sgr_trn_rd_elem[chain] = 'x;

        avail_before[chain] = avail_now[chain];
        avail_now[chain] = (slv_sgr_hold === 1'b1) ? slv_sgr_avail[chain] : '0;
        seen = avail_now[chain] & avail_before[chain];

        if (reads_left[chain] != 0) begin
          sgr_slv_rd_en[chain]   = 1'b1;
          sgr_trn_rd_elem[chain] = ELEM_W'(ELEMENTS - reads_left[chain]);
          reads_left[chain]--;
        end else if (rest_left[chain] != 0) begin
          rest_left[chain]--;
        end else if (seen != '0 && hold_before && slv_sgr_hold === 1'b1) begin
          sgr_slv_take[chain] = 1'b1;
          reads_left[chain] = ELEMENTS;
          rest_left[chain] = SOLVE_GAP;
          rows_taken++;
          bin = 0;
          for (int index = CBIN_MAX - 1; index >= 0; index--) if (seen[index]) bin = index;
          row = slv_sgr_row[chain];
          weight = slv_sgr_weight[chain];
          if (row.kind == KIND_FORWARD) begin
            weight.absorbed = 1'b0;
            weight.value = {PFX_W'(-8 - int'(bin % 3)), 1'b1, (PF_M_W - 1)'(bin * 311)};
          end
          if (row.kind == KIND_BACK) begin
            for (int element = 0; element < ELEMENTS; element++) begin
              result_due[chain][(clock_count+RESULT_AT+element)%EVENTS] = 1'b1;
              result_data[chain][(clock_count+RESULT_AT+element)%EVENTS] = {
                24'(bin * 64 + element), 24'(4096 - element)
              };
            end
          end
          retire_due[chain][(clock_count+RETIRE_AT)%EVENTS] = 1'b1;
          retire_bin[chain][(clock_count+RETIRE_AT)%EVENTS] = CBIN_W'(bin);
          retire_row[chain][(clock_count+RETIRE_AT)%EVENTS] = row;
          retire_weight[chain][(clock_count+RETIRE_AT)%EVENTS] = weight;
        end

        sgr_slv_retire[chain] = retire_due[chain][now];
        sgr_slv_retire_bin[chain] = retire_due[chain][now] ? retire_bin[chain][now] : 'x;
        sgr_slv_retire_row[chain] = retire_due[chain][now] ? retire_row[chain][now] : 'x;
        sgr_slv_retire_weight[chain] = retire_due[chain][now] ? retire_weight[chain][now] : 'x;
        sgr_slv_result_valid[chain] = result_due[chain][now];
        sgr_slv_result_data[chain] = result_due[chain][now] ? result_data[chain][now] : 'x;
        retire_due[chain][now] = 1'b0;
        result_due[chain][now] = 1'b0;
      end
      hold_before = slv_sgr_hold === 1'b1;
    end
  end

  task automatic wait_job(input string job_name, input logic scan_job);
    int unsigned count_before;
    count_before = scan_job ? scans : refreshes;
    for (
        int clock = 0; clock < JOB_LIMIT && (scan_job ? scans : refreshes) == count_before; clock++
    ) begin
      @(negedge clk);
    end
    if ((scan_job ? scans : refreshes) == count_before) begin
      errors++;
      $display("%0t: %s did not finish, %0d rows taken", $time, job_name, rows_taken);
    end
  endtask

  // SEQUENCE
  initial begin
    rst_n = 1'bx;
    drive_inputs(1'b1);
    repeat (4) @(negedge clk);

    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    drive_inputs(1'b0);
    #(PERIOD / 4);
    checking = 1'b1;
    repeat (RESET_CLOCKS) @(negedge clk);

    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    sgr_slv_n_elem = NCNT_W'(ELEMENTS);
    sgr_slv_k_log2 = KLOG_W'(K_LOG2);
    sgr_slv_settled = 1'b1;
    ctrl_slv_eps = EPS_W'(16'h0010);
    ctrl_slv_floor = FLOOR_W'(1);
    models_on = 1'b1;
    repeat (IDLE_CLOCKS) @(negedge clk);

    // Refresh of beams 0 and 1
    ctrl_slv_beams = BEAM_MAX'(2'b11);
    ctrl_slv_start = 1'b1;
    @(negedge clk);
    ctrl_slv_start = 1'b0;
    wait_job("first refresh", 1'b0);
    repeat (20) @(negedge clk);

    // Scan of four directions
    ctrl_slv_scan_last_dir = DIR_W'(LAST_DIR);
    ctrl_slv_scan_start = 1'b1;
    @(negedge clk);
    ctrl_slv_scan_start = 1'b0;
    wait_job("scan", 1'b1);
    repeat (20) @(negedge clk);

    // Hold for a state dump, then release
    ctrl_slv_hold = 1'b1;
    for (int clock = 0; clock < 2000 && slv_ctrl_held !== 1'b1; clock++) @(negedge clk);
    if (slv_ctrl_held !== 1'b1) begin
      errors++;
      $display("%0t: solver did not hold", $time);
    end
    repeat (20) @(negedge clk);
    ctrl_slv_hold = 1'b0;
    repeat (40) @(negedge clk);

    // Refresh cut by an abort, then a datapath clear
    ctrl_slv_start = 1'b1;
    @(negedge clk);
    ctrl_slv_start = 1'b0;
    repeat (300) @(negedge clk);
    ctrl_slv_abort = 1'b1;
    @(negedge clk);
    ctrl_slv_abort = 1'b0;
    for (int clock = 0; clock < 2000 && slv_ctrl_busy !== 1'b0; clock++) @(negedge clk);
    ctrl_dp_clear = 1'b1;
    @(negedge clk);
    ctrl_dp_clear = 1'b0;
    repeat (IDLE_CLOCKS) @(negedge clk);
    if (slv_ctrl_busy !== 1'b0 || slv_sgr_hold !== 1'b0) begin
      errors++;
      $display("%0t: solver busy or holding after the abort", $time);
    end

    $display(
        "ib_slv netlist: %0d refreshes, %0d scans, %0d rows taken, %0d elements read, %0d weight writes, %0d scan results, %0d unknown or wrong outputs",
        refreshes, scans, rows_taken, elements_read, writes, results_out, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
