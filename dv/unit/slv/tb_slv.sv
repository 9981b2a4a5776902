// Weight solver testbench: training array, state store and solver against float64 weights and model scans.
module tb_slv;
  import ib_pkg::*;
  import ib_sgr_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned REFRESH_LIMIT = 100_000;
  localparam int unsigned ABORT_BOUND = RETIRE_AT + 2 * ELEM_MAX + 160;  // clocks to release
  localparam int unsigned SCAN_LIMIT = 2_000_000;
  localparam int unsigned HOLD_LIMIT = 200_000;
  localparam real GAIN_DB = 0.05;
  localparam real ERROR_SHARE = 0.01;  // of the largest weight, plus LSB_SLACK
  localparam real LSB_SLACK = 2.0;  // LSBs at the weight's own exponent
  localparam real V_RANGE = 2.0 ** (SLV_V_W - 1 - SLV_V_FRAC);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT NETS
  logic                                       ctrl_dp_clear = 1'b0;
  ib_mode_t      [         1:0]               ctrl_mode;
  logic          [LAMBDA_W-1:0]               ctrl_sgr_lambda;
  ib_trn_offer_t [  CHAINS-1:0]               trn_sgr_offer;
  logic          [  CHAINS-1:0]               sgr_trn_take;
  logic          [  CHAINS-1:0][  CBIN_W-1:0] sgr_trn_take_bin;
  logic          [  CHAINS-1:0]               sgr_trn_rd_en;
  logic          [  CHAINS-1:0][  CBIN_W-1:0] sgr_trn_rd_bin;
  logic          [  CHAINS-1:0][  ELEM_W-1:0] sgr_trn_rd_elem;
  ib_trn_elem_t  [  CHAINS-1:0]               trn_sgr_rd_data;
  logic          [  CHAINS-1:0]               sgr_tst_adm_valid;
  ib_adm_req_t   [  CHAINS-1:0]               sgr_tst_adm_req;
  ib_adm_t       [  CHAINS-1:0]               tst_sgr_adm;
  logic          [     PES-1:0]               sgr_tst_d_rd_en;
  logic          [     PES-1:0][ TST_DAW-1:0] sgr_tst_d_rd_addr;
  ib_dq_t        [     PES-1:0]               tst_sgr_d_rd_data;
  logic          [     PES-1:0]               sgr_tst_d_wr_en;
  logic          [     PES-1:0][ TST_DAW-1:0] sgr_tst_d_wr_addr;
  ib_dq_t        [     PES-1:0]               sgr_tst_d_wr_data;
  logic          [     PES-1:0]               sgr_tst_u_rd_en;
  logic          [     PES-1:0][ TST_UAW-1:0] sgr_tst_u_rd_addr;
  logic          [     PES-1:0][  CBIN_W-1:0] sgr_tst_u_rd_bin;
  ib_u_t         [     PES-1:0]               tst_sgr_u_rd_data;
  logic          [     PES-1:0]               sgr_tst_u_wr_en;
  logic          [     PES-1:0][ TST_UAW-1:0] sgr_tst_u_wr_addr;
  ib_u_t         [     PES-1:0]               sgr_tst_u_wr_data;
  logic          [  CHAINS-1:0]               sgr_tst_retire;
  logic          [  CHAINS-1:0][  CBIN_W-1:0] sgr_tst_retire_bin;
  logic                                       sgr_tst_sweep;
  logic                                       sgr_tst_gen;
  logic                                       sgr_tst_idle;
  logic                                       sgr_slv_settled;
  logic          [  CHAINS-1:0]               sgr_ctrl_row;
  ib_tbl_req_t                                ctrl_tbl_req = '0;
  ib_tbl_rsp_t                                tst_ctrl_tbl_rsp;

  logic                                       ctrl_slv_start = 1'b0;
  logic          [BEAM_MAX-1:0]               ctrl_slv_beams = '0;
  logic                                       ctrl_slv_abort = 1'b0;
  logic          [   EPS_W-1:0]               ctrl_slv_eps = '0;
  logic          [ FLOOR_W-1:0]               ctrl_slv_floor = '0;
  logic                                       slv_ctrl_busy;
  logic                                       slv_ctrl_done;
  logic                                       ctrl_slv_scan_start = 1'b0;
  logic          [   DIR_W-1:0]               ctrl_slv_scan_last_dir = '0;
  logic                                       ctrl_slv_scan_stop = 1'b0;
  logic                                       ctrl_slv_hold = 1'b0;
  logic                                       slv_ctrl_scan_busy;
  logic                                       slv_ctrl_scan_done;
  logic                                       slv_ctrl_held;
  logic                                       slv_trn_mark;
  logic                                       slv_scn_valid;
  ib_scn_res_t                                slv_scn_res;
  logic                                       scn_slv_credit = 1'b0;
  logic                                       slv_trn_hold;
  logic                                       trn_slv_early;
  logic                                       slv_sgr_hold;
  logic                                       slv_sgr_back;
  logic          [  CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail;
  ib_sgr_row_t   [  CHAINS-1:0]               slv_sgr_row;
  ib_sgr_w_t     [  CHAINS-1:0]               slv_sgr_weight;
  ib_sgr_x_t     [  CHAINS-1:0]               slv_sgr_rd_data;
  ib_sgr_pf_t                                 slv_sgr_rcp_value;
  ib_sgr_pf_t                                 sgr_slv_rcp_value;
  logic          [  CHAINS-1:0]               sgr_slv_take;
  logic          [  CHAINS-1:0]               sgr_slv_rd_en;
  logic          [  CHAINS-1:0]               sgr_slv_retire;
  logic          [  CHAINS-1:0][  CBIN_W-1:0] sgr_slv_retire_bin;
  ib_sgr_row_t   [  CHAINS-1:0]               sgr_slv_retire_row;
  ib_sgr_w_t     [  CHAINS-1:0]               sgr_slv_retire_weight;
  logic          [  CHAINS-1:0]               sgr_slv_result_valid;
  ib_sgr_x_t     [  CHAINS-1:0]               sgr_slv_result_data;
  logic          [  NCNT_W-1:0]               sgr_slv_n_elem;
  logic          [  KLOG_W-1:0]               sgr_slv_k_log2;
  logic          [  CBIN_W-1:0]               slv_tst_bin;
  logic          [  CHAINS-1:0][   EXP_W-1:0] tst_slv_exp;
  logic          [  CHAINS-1:0][ SGR_D_W-1:0] tst_slv_trace;
  logic                                       slv_stg_req_valid;
  ib_stg_req_t                                slv_stg_req;
  logic                                       stg_slv_valid;
  ib_stg_t       [  CHAINS-1:0]               stg_slv_a;
  logic                                       slv_wst_wr_valid;
  logic          [  BEAM_W-1:0]               slv_wst_wr_beam;
  logic          [   BIN_W-1:0]               slv_wst_wr_bin;
  logic          [  ELEM_W-1:0]               slv_wst_wr_elem;
  ib_wgt_t                                    slv_wst_wr_data;
  logic                                       wst_slv_wr_ready;
  logic                                       slv_wst_done;
  logic          [BEAM_MAX-1:0]               slv_wst_done_mask;

  ib_sgr u_sgr (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_sgr_lambda(ctrl_sgr_lambda),
      .trn_sgr_offer(trn_sgr_offer),
      .sgr_trn_take(sgr_trn_take),
      .sgr_trn_take_bin(sgr_trn_take_bin),
      .sgr_trn_rd_en(sgr_trn_rd_en),
      .sgr_trn_rd_bin(sgr_trn_rd_bin),
      .sgr_trn_rd_elem(sgr_trn_rd_elem),
      .trn_sgr_rd_data(trn_sgr_rd_data),
      .trn_sgr_gen_valid(1'b1),
      .trn_sgr_gen(1'b0),
      .sgr_tst_adm_valid(sgr_tst_adm_valid),
      .sgr_tst_adm_req(sgr_tst_adm_req),
      .tst_sgr_adm(tst_sgr_adm),
      .sgr_tst_d_rd_en(sgr_tst_d_rd_en),
      .sgr_tst_d_rd_addr(sgr_tst_d_rd_addr),
      .tst_sgr_d_rd_data(tst_sgr_d_rd_data),
      .sgr_tst_d_wr_en(sgr_tst_d_wr_en),
      .sgr_tst_d_wr_addr(sgr_tst_d_wr_addr),
      .sgr_tst_d_wr_data(sgr_tst_d_wr_data),
      .sgr_tst_u_rd_en(sgr_tst_u_rd_en),
      .sgr_tst_u_rd_addr(sgr_tst_u_rd_addr),
      .sgr_tst_u_rd_bin(sgr_tst_u_rd_bin),
      .tst_sgr_u_rd_data(tst_sgr_u_rd_data),
      .sgr_tst_u_wr_en(sgr_tst_u_wr_en),
      .sgr_tst_u_wr_addr(sgr_tst_u_wr_addr),
      .sgr_tst_u_wr_data(sgr_tst_u_wr_data),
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
      .sgr_slv_retire(sgr_slv_retire),
      .sgr_slv_retire_bin(sgr_slv_retire_bin),
      .sgr_slv_retire_row(sgr_slv_retire_row),
      .sgr_slv_retire_weight(sgr_slv_retire_weight),
      .sgr_slv_result_valid(sgr_slv_result_valid),
      .sgr_slv_result_data(sgr_slv_result_data),
      .sgr_slv_n_elem(sgr_slv_n_elem),
      .sgr_slv_k_log2(sgr_slv_k_log2),
      .sgr_tst_retire(sgr_tst_retire),
      .sgr_tst_retire_bin(sgr_tst_retire_bin),
      .sgr_tst_sweep(sgr_tst_sweep),
      .sgr_tst_gen(sgr_tst_gen),
      .sgr_tst_idle(sgr_tst_idle),
      .sgr_slv_settled(sgr_slv_settled),
      .sgr_ctrl_row(sgr_ctrl_row)
  );

  ib_tst u_tst (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_tbl_req(ctrl_tbl_req),
      .tst_ctrl_tbl_rsp(tst_ctrl_tbl_rsp),
      .sgr_tst_adm_valid(sgr_tst_adm_valid),
      .sgr_tst_adm_req(sgr_tst_adm_req),
      .tst_sgr_adm(tst_sgr_adm),
      .sgr_tst_d_rd_en(sgr_tst_d_rd_en),
      .sgr_tst_d_rd_addr(sgr_tst_d_rd_addr),
      .tst_sgr_d_rd_data(tst_sgr_d_rd_data),
      .sgr_tst_d_wr_en(sgr_tst_d_wr_en),
      .sgr_tst_d_wr_addr(sgr_tst_d_wr_addr),
      .sgr_tst_d_wr_data(sgr_tst_d_wr_data),
      .sgr_tst_u_rd_en(sgr_tst_u_rd_en),
      .sgr_tst_u_rd_addr(sgr_tst_u_rd_addr),
      .sgr_tst_u_rd_bin(sgr_tst_u_rd_bin),
      .tst_sgr_u_rd_data(tst_sgr_u_rd_data),
      .sgr_tst_u_wr_en(sgr_tst_u_wr_en),
      .sgr_tst_u_wr_addr(sgr_tst_u_wr_addr),
      .sgr_tst_u_wr_data(sgr_tst_u_wr_data),
      .sgr_tst_retire(sgr_tst_retire),
      .sgr_tst_retire_bin(sgr_tst_retire_bin),
      .sgr_tst_sweep(sgr_tst_sweep),
      .sgr_tst_gen(sgr_tst_gen),
      .sgr_tst_idle(sgr_tst_idle),
      .slv_tst_bin(slv_tst_bin),
      .tst_slv_exp(tst_slv_exp),
      .tst_slv_trace(tst_slv_trace)
  );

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
      .ctrl_slv_gen(1'b0),
      .slv_ctrl_scan_busy(slv_ctrl_scan_busy),
      .slv_ctrl_scan_done(slv_ctrl_scan_done),
      .slv_ctrl_held(slv_ctrl_held),
      .slv_trn_hold(slv_trn_hold),
      .slv_trn_mark(slv_trn_mark),
      .trn_slv_early(trn_slv_early),
      .trn_slv_gen_valid(1'b1),
      .trn_slv_gen(1'b0),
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

  // RESULTS
  string build;
  int failures = 0;
  int cycle = 0;

  function automatic void fail(input string message);
    failures++;
    if (failures <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // TRAINING BUFFER
  // Frames are offered whole, one after another, as the decimator would.
  typedef struct {
    int rows;
    int done;
    bit present[K_MAX];
    bit taken[K_MAX];
    int reads[K_MAX];
  } frame_t;

  ib_dp_t frame_x[$][K_MAX][ELEM_MAX];
  frame_t frames[$];
  int n_elem = 2;
  int k_count = 16;
  ib_trn_elem_t rd_pipe[CHAINS][TRN_RD_LAT];

  always @(posedge clk) begin
    ib_trn_elem_t beat;
    for (int c = 0; c < CHAINS; c++) begin
      beat = '0;
      if (rst_n && sgr_trn_take[c]) begin
        int k;
        k = 2 * int'(sgr_trn_take_bin[c]) + c;
        if (frames.size() == 0 || !frames[0].present[k] || frames[0].taken[k]) begin
          fail($sformatf("take of bin %0d, which is not on offer", k));
        end else begin
          frames[0].taken[k] = 1;
        end
      end
      if (rst_n && sgr_trn_rd_en[c]) begin
        int k;
        int elem;
        k = 2 * int'(sgr_trn_rd_bin[c]) + c;
        elem = int'(sgr_trn_rd_elem[c]);
        if (frames.size() == 0 || !frames[0].taken[k]) begin
          fail($sformatf("read of bin %0d, which is not taken", k));
        end else begin
          beat.x = frame_x[0][k][elem];
          for (int n = 0; n < n_elem; n++) begin
            longint re;
            longint im;
            re = longint'(frame_x[0][k][n].re);
            im = longint'(frame_x[0][k][n].im);
            beat.energy += NRG_W'(re * re + im * im);
          end
          frames[0].reads[k]++;
          if (frames[0].reads[k] == n_elem) frames[0].done++;
        end
      end
      rd_pipe[c][0] <= beat;
      for (int stage = 1; stage < TRN_RD_LAT; stage++) begin
        rd_pipe[c][stage] <= rd_pipe[c][stage-1];
      end
    end
    if (frames.size() > 0 && frames[0].done == frames[0].rows) begin
      void'(frames.pop_front());
      void'(frame_x.pop_front());
    end
    for (int c = 0; c < CHAINS; c++) begin
      ib_trn_offer_t offer;
      offer = '0;
      if (frames.size() > 0) begin
        for (int b = 0; b < CBIN_MAX; b++) begin
          offer.avail[b] = frames[0].present[2*b+c] && !frames[0].taken[2*b+c];
        end
      end
      trn_sgr_offer[c] <= offer;
    end
  end

  for (genvar c = 0; c < CHAINS; c++) begin : g_rd
    assign trn_sgr_rd_data[c] = rd_pipe[c][TRN_RD_LAT-1];
  end

  // Every frame of the stimulus was selected before the boundary.
  assign trn_slv_early = frames.size() != 0;

  // STEERING GENERATOR
  ib_stg_t steer[DELAY_ROWS][K_MAX][ELEM_MAX];
  logic [STG_LAT:1] stg_valid_q = '0;
  ib_stg_t [CHAINS-1:0] stg_data_q[STG_LAT+1];
  int stg_requests = 0;

  always @(posedge clk) begin
    ib_stg_t [CHAINS-1:0] value;
    for (int c = 0; c < CHAINS; c++) begin
      value[c] = steer[slv_stg_req.row][2*slv_stg_req.bin+c][slv_stg_req.elem];
    end
    if (rst_n && slv_stg_req_valid) begin
      stg_requests++;
      if (int'(slv_stg_req.k_log2) != $clog2(k_count)) fail("steering request of another K");
    end
    stg_valid_q   <= {stg_valid_q[STG_LAT-1:1], slv_stg_req_valid};
    stg_data_q[1] <= value;
    for (int stage = 2; stage <= STG_LAT; stage++) begin
      stg_data_q[stage] <= stg_data_q[stage-1];
    end
  end

  assign stg_slv_valid = stg_valid_q[STG_LAT];
  assign stg_slv_a = stg_data_q[STG_LAT];

  // WEIGHT STORE
  ib_wgt_t weight[BEAM_MAX][K_MAX][ELEM_MAX];
  bit written[BEAM_MAX][K_MAX][ELEM_MAX];
  int writes = 0;
  int last_write = 0;
  int done_seen = 0;
  logic [BEAM_MAX-1:0] beams_now = '0;
  bit aborted = 0;
  int abort_cycle = 0;
  int ready_share = 75;  // percent of clocks the store takes a write
  int clock_limit = 0;  // refresh clocks allowed, start to last weight, when set

  always @(posedge clk) begin
    wst_slv_wr_ready <= $urandom_range(99) < ready_share;
    if (rst_n && slv_wst_wr_valid && wst_slv_wr_ready) begin
      int b;
      int k;
      int n;
      b = int'(slv_wst_wr_beam);
      k = int'(slv_wst_wr_bin);
      n = int'(slv_wst_wr_elem);
      if (aborted) fail("weight written after an abort");
      if (!beams_now[b] || k >= k_count || n >= n_elem) begin
        fail($sformatf("write of beam %0d bin %0d element %0d outside the solve", b, k, n));
      end else if (written[b][k][n]) begin
        fail($sformatf("second write of beam %0d bin %0d element %0d", b, k, n));
      end else begin
        written[b][k][n] = 1;
        weight[b][k][n]  = slv_wst_wr_data;
      end
      writes++;
      last_write = cycle;
    end
    if (rst_n && (slv_wst_done || slv_ctrl_done)) begin
      done_seen++;
      if (slv_wst_done != slv_ctrl_done) fail("done pulses apart");
      if (slv_wst_done_mask != beams_now) fail("done mask differs from the solve set");
      if (slv_wst_wr_valid) fail("done with a write pending");
      if (aborted) fail("done after an abort");
    end
  end

  // TRACE
  bit trace_on = 0;

  always @(posedge clk) begin
    if (trace_on && u_slv.state_q != $past(u_slv.state_q)) begin
      $display("%0d: solver state %s", cycle, u_slv.state_q.name());
    end
    if (trace_on && (sgr_slv_take != '0 || sgr_slv_retire != '0 || sgr_slv_result_valid != '0)) begin
      $display("%0d: take %b retire %b kind %0d %0d result %b", cycle, sgr_slv_take, sgr_slv_retire,
               sgr_slv_retire_row[0].kind, sgr_slv_retire_row[1].kind, sgr_slv_result_valid);
    end
  end

  // The array holds no training row while the solver has it.
  always @(posedge clk) begin
    if (rst_n && slv_sgr_hold && (sgr_trn_take != '0 || sgr_tst_d_wr_en != '0
        || sgr_tst_u_wr_en != '0 || sgr_tst_adm_valid != '0)) begin
      fail("stored state touched while the solver holds the array");
    end
  end

  // SCAN UNIT
  // Results are held and freed at random, with stalls of up to 200 clocks, and
  // every freed result returns one credit.
  typedef struct packed {
    logic                    zero;
    logic signed [EXP_W-1:0] exp;
    ib_sgr_pf_t              r;
  } scan_value_t;

  scan_value_t scan_expect[SCAN_DIRS][K_MAX];
  bit scan_known[SCAN_DIRS][K_MAX];
  bit scan_got[SCAN_DIRS][K_MAX];
  int scan_last_dir = 0;
  int scan_results = 0;
  int scan_compared = 0;
  int scan_held = 0;  // results the scan unit has not freed
  int credit_share = 30;  // percent of clocks a held result is freed
  int credit_stall = 0;
  int scan_start_cycle = 0;
  int scan_done_cycle = 0;
  int scan_dones = 0;
  int marks = 0;
  bit scan_running = 0;
  logic trn_hold_before = 1'b0;
  logic sgr_hold_before = 1'b0;
  logic hold_asked_before = 1'b0;

  always @(posedge clk) begin
    trn_hold_before   <= slv_trn_hold;
    sgr_hold_before   <= slv_sgr_hold;
    hold_asked_before <= ctrl_slv_hold;
  end

  always @(posedge clk) begin
    scn_slv_credit <= 1'b0;
    if (credit_stall > 0) begin
      credit_stall--;
    end else if (scan_held > 0 && $urandom_range(999) < 20 && credit_share < 100) begin
      credit_stall = $urandom_range(200);
    end else if (scan_held > 0 && $urandom_range(99) < credit_share) begin
      scn_slv_credit <= 1'b1;
      scan_held--;
    end
    if (rst_n && slv_scn_valid) begin
      int d;
      int k;
      scan_value_t value;
      d = int'(slv_scn_res.dir);
      k = int'(slv_scn_res.bin);
      value = '{zero: slv_scn_res.zero, exp: slv_scn_res.exp, r: slv_scn_res.r};
      scan_results++;
      scan_held++;
      if (scan_held > SCN_CREDITS) fail("scan result without a credit");
      if (!slv_ctrl_scan_busy || !scan_running) fail("scan result outside a scan");
      if (d > scan_last_dir || k >= k_count) begin
        fail($sformatf("scan result of direction %0d bin %0d outside the scan", d, k));
      end else if (scan_got[d][k]) begin
        fail($sformatf("second scan result of direction %0d bin %0d", d, k));
      end else begin
        scan_got[d][k] = 1;
        if (scan_known[d][k]) begin
          scan_compared++;
          if (value != scan_expect[d][k]) begin
            fail($sformatf(
                 "direction %0d bin %0d: zero %0d e %0d r %h 2^%0d, model zero %0d e %0d r %h 2^%0d",
                 d,
                 k,
                 value.zero,
                 value.exp,
                 value.r.man,
                 value.r.exp,
                 scan_expect[d][k].zero,
                 scan_expect[d][k].exp,
                 scan_expect[d][k].r.man,
                 scan_expect[d][k].r.exp
                 ));
          end
        end
      end
    end
    if (rst_n && slv_ctrl_scan_done) begin
      scan_dones++;
      scan_done_cycle = cycle;
    end
    if (rst_n && slv_trn_mark) begin
      marks++;
      if (slv_ctrl_busy) fail("training mark for a refresh");
      if (!slv_trn_hold || trn_hold_before) fail("training mark apart from a new hold");
    end
    if (rst_n && slv_sgr_hold && !sgr_hold_before && trn_slv_early) begin
      fail("array taken while earlier frames still train");
    end
  end

  // A latched refresh keeps training held, also when a dump hold ends.
  always @(posedge clk) begin
    if (rst_n && u_slv.refresh_latched && trn_hold_before && !slv_trn_hold) begin
      fail("training hold fell while a refresh waited for the array");
    end
  end

  // While the dump holds the array nothing runs on it.
  always @(posedge clk) begin
    if (rst_n && slv_ctrl_held) begin
      if (!ctrl_slv_hold && !hold_asked_before) fail("held without a request");
      if (sgr_slv_take != '0 || slv_sgr_avail != '0 || !sgr_tst_idle || slv_scn_valid) begin
        fail("array in use while held for a dump");
      end
    end
  end

  task automatic scan_start(input int last_dir, input int eps, input int floor);
    while (scan_held > 0 || slv_ctrl_scan_busy) @(posedge clk);
    foreach (scan_got[d, k]) scan_got[d][k] = 0;
    scan_last_dir = last_dir;
    scan_dones = 0;
    @(posedge clk);
    ctrl_slv_scan_last_dir <= DIR_W'(last_dir);
    ctrl_slv_eps <= EPS_W'(eps);
    ctrl_slv_floor <= FLOOR_W'(floor);
    ctrl_slv_scan_start <= 1'b1;
    scan_running = 1;
    scan_start_cycle = cycle;
    @(posedge clk);
    ctrl_slv_scan_start <= 1'b0;
    @(posedge clk);
  endtask

  // Waits for the end of the scan. A scan that ran to its end must have
  // handed over every result exactly once.
  task automatic scan_wait(input bit complete);
    int waited = 0;
    int received = 0;
    int marks_before;
    marks_before = marks;
    while (slv_ctrl_scan_busy) begin
      @(posedge clk);
      waited++;
      if (waited > SCAN_LIMIT) begin
        fail("scan did not finish");
        break;
      end
    end
    repeat (4) @(posedge clk);
    scan_running = 0;
    foreach (scan_got[d, k]) received += int'(scan_got[d][k]);
    if (complete) begin
      if (scan_dones != 1) fail($sformatf("%0d scan done pulses", scan_dones));
      for (int d = 0; d <= scan_last_dir; d++) begin
        for (int k = 0; k < k_count; k++) begin
          if (!scan_got[d][k]) fail($sformatf("no scan result of direction %0d bin %0d", d, k));
        end
      end
      $display("scan of %0d directions: %0d clocks from the start to done, %0d results",
               scan_last_dir + 1, scan_done_cycle - scan_start_cycle, received);
    end else begin
      if (scan_dones != 0) fail("scan done after a stop or an abort");
      $display("scan ended early with %0d results", received);
    end
    $display("%0d scan results compared with the model so far, %0d marks", scan_compared, marks);
  endtask

  task automatic end_bound(input string what);
    int start;
    start = cycle;
    while (slv_ctrl_scan_busy || slv_ctrl_busy || slv_sgr_hold) begin
      @(posedge clk);
      if (cycle - start > ABORT_BOUND) begin
        fail({what, " did not release the array"});
        break;
      end
    end
    $display("%s released the array after %0d clocks", what, cycle - start);
  endtask

  // A dump hold: held must come, stay while asked for and fall after.
  int holds = 0;

  task automatic hold(input int clocks);
    int waited = 0;
    @(posedge clk);
    ctrl_slv_hold <= 1'b1;
    while (!slv_ctrl_held) begin
      @(posedge clk);
      waited++;
      if (waited > HOLD_LIMIT) begin
        fail("hold not granted");
        break;
      end
    end
    $display("%0d: hold granted after %0d clocks", cycle, waited);
    repeat (clocks) begin
      @(posedge clk);
      if (!slv_ctrl_held) fail("held fell while asked for");
    end
    ctrl_slv_hold <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (slv_ctrl_held) fail("held after the request fell");
    holds++;
  endtask

  // STIMULUS
  int  stim_fd;
  real expect_w[BEAM_MAX][K_MAX] [ELEM_MAX][2];
  bit  expected[BEAM_MAX][K_MAX];

  function automatic real fabs(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic read_frame(input int rows);
    frame_t frame;
    ib_dp_t x[K_MAX][ELEM_MAX];
    frame.rows = rows;
    frame.done = 0;
    for (int k = 0; k < K_MAX; k++) begin
      frame.present[k] = 0;
      frame.taken[k]   = 0;
      frame.reads[k]   = 0;
    end
    for (int row = 0; row < rows; row++) begin
      int k;
      void'($fscanf(stim_fd, " B %d", k));
      for (int n = 0; n < n_elem; n++) begin
        int re;
        int im;
        void'($fscanf(stim_fd, " %h %h", re, im));
        x[k][n].re = DP_W'(re);
        x[k][n].im = DP_W'(im);
      end
      frame.present[k] = 1;
    end
    while (frames.size() >= 2) @(posedge clk);
    frame_x.push_back(x);
    frames.push_back(frame);
  endtask

  // BIT-EXACT WEIGHTS
  // When the stimulus gives the reference model's weights (X lines before a
  // refresh), every weight of the refresh must equal them.
  ib_wgt_t exact_w[BEAM_MAX][K_MAX][ELEM_MAX];
  bit exact[BEAM_MAX][K_MAX];
  int exact_checked = 0;

  // CHECKS
  int refreshes = 0;
  int worst_clocks = 0;

  function automatic real weight_lsb(input ib_wgt_t w);
    return $pow(2.0, real'(int'(w.exp) - int'(WGT_BIAS)));
  endfunction

  function automatic real weight_re(input ib_wgt_t w);
    return real'(w.re) * weight_lsb(w);
  endfunction

  function automatic real weight_im(input ib_wgt_t w);
    return real'(w.im) * weight_lsb(w);
  endfunction

  task automatic check_weights(input logic [BEAM_MAX-1:0] beams);
    real worst_gain = 0.0;
    real worst_error = 0.0;
    int  saturated = 0;
    for (int b = 0; b < BEAM_MAX; b++) begin
      if (!beams[b]) continue;
      for (int k = 0; k < k_count; k++) begin
        real gain_re = 0.0;
        real gain_im = 0.0;
        real peak = 0.0;
        real gain_db;
        for (int n = 0; n < n_elem; n++) begin
          real w_re;
          real w_im;
          real a_re;
          real a_im;
          if (!written[b][k][n]) begin
            fail($sformatf("beam %0d bin %0d element %0d not written", b, k, n));
            continue;
          end
          w_re = weight_re(weight[b][k][n]);
          w_im = weight_im(weight[b][k][n]);
          a_re = real'(steer[b][k][n].re) / 65536.0;
          a_im = real'(steer[b][k][n].im) / 65536.0;
          gain_re += w_re * a_re + w_im * a_im;
          gain_im += w_re * a_im - w_im * a_re;
          if (fabs(expect_w[b][k][n][0]) > peak) peak = fabs(expect_w[b][k][n][0]);
          if (fabs(expect_w[b][k][n][1]) > peak) peak = fabs(expect_w[b][k][n][1]);
        end
        // A bin whose float64 weights leave the range of v saturates, so its
        // gain is not checked.
        gain_db = 10.0 * $log10(gain_re * gain_re + gain_im * gain_im);
        if (peak >= V_RANGE) begin
          saturated++;
          continue;
        end
        if (fabs(gain_db) > fabs(worst_gain)) worst_gain = gain_db;
        if (fabs(gain_db) > GAIN_DB && trace_on) $display("bad gain beam %0d bin %0d", b, k);
        if (fabs(gain_db) > GAIN_DB) begin
          fail($sformatf(
               "beam %0d bin %0d: w^H a = %f, %f j, %f dB", b, k, gain_re, gain_im, gain_db));
        end
        if (!expected[b][k]) continue;
        for (int n = 0; n < n_elem; n++) begin
          real error;
          real lsb;
          lsb   = weight_lsb(weight[b][k][n]);
          error = fabs(weight_re(weight[b][k][n]) - expect_w[b][k][n][0]);
          if (fabs(weight_im(weight[b][k][n]) - expect_w[b][k][n][1]) > error) begin
            error = fabs(weight_im(weight[b][k][n]) - expect_w[b][k][n][1]);
          end
          if (error / (peak + lsb) > worst_error) worst_error = error / (peak + lsb);
          if (error > ERROR_SHARE * peak + LSB_SLACK * lsb) begin
            fail($sformatf(
                 "beam %0d bin %0d element %0d: (%0d, %0d j) 2^%0d, float64 %g, %g j",
                 b,
                 k,
                 n,
                 int'(weight[b][k][n].re),
                 int'(weight[b][k][n].im),
                 int'(weight[b][k][n].exp) - int'(WGT_BIAS),
                 expect_w[b][k][n][0],
                 expect_w[b][k][n][1]
                 ));
          end
        end
      end
    end
    for (int b = 0; b < BEAM_MAX; b++) begin
      for (int k = 0; k < K_MAX; k++) begin
        if (!beams[b] || !exact[b][k]) continue;
        for (int n = 0; n < n_elem; n++) begin
          exact_checked++;
          if (weight[b][k][n] != exact_w[b][k][n]) begin
            fail($sformatf(
                 "beam %0d bin %0d element %0d: %h, model %h", b, k, n, weight[b][k][n],
                 exact_w[b][k][n]
                 ));
          end
        end
        exact[b][k] = 0;
      end
    end
    if (exact_checked > 0) begin
      $display("refresh %0d: %0d weights compared with the bit-exact model", refreshes,
               exact_checked);
    end
    $display(
        "refresh %0d: worst |w^H a| %.4f dB, worst error %.5f of the peak weight, %0d bins saturate",
        refreshes, worst_gain, worst_error, saturated);
  endtask

  task automatic refresh(input logic [BEAM_MAX-1:0] beams, input int eps, input int floor,
                         input int abort_at);
    int start;
    int waited = 0;
    foreach (written[b, k, n]) written[b][k][n] = 0;
    beams_now = beams;
    aborted   = 0;
    done_seen = 0;
    @(posedge clk);
    ctrl_slv_beams <= beams;
    ctrl_slv_eps   <= EPS_W'(eps);
    ctrl_slv_floor <= FLOOR_W'(floor);
    ctrl_slv_start <= 1'b1;
    start = cycle;
    $display("%0d: refresh asked for with the solver in %s, scan busy %0d, held %0d", cycle,
             u_slv.state_q.name(), slv_ctrl_scan_busy, slv_ctrl_held);
    @(posedge clk);
    ctrl_slv_start <= 1'b0;
    if (abort_at > 0) begin
      repeat (abort_at) @(posedge clk);
      ctrl_slv_abort <= 1'b1;
      @(posedge clk);
      ctrl_slv_abort <= 1'b0;
      aborted = 1;
      abort_cycle = cycle;
      while (slv_ctrl_busy || slv_sgr_hold || slv_trn_hold) begin
        @(posedge clk);
        if (cycle - abort_cycle > ABORT_BOUND) begin
          fail("solver still busy after an abort");
          break;
        end
      end
      $display("abort released the array after %0d clocks", cycle - abort_cycle);
      if (!sgr_tst_idle) fail("array not idle after an abort");
      repeat (20) @(posedge clk);
      return;
    end
    while (done_seen == 0) begin
      @(posedge clk);
      waited++;
      if (waited > REFRESH_LIMIT) begin
        fail("refresh did not finish");
        return;
      end
    end
    refreshes++;
    if (last_write - start > worst_clocks) worst_clocks = last_write - start;
    if (clock_limit > 0 && last_write - start > clock_limit) begin
      fail($sformatf(
           "last weight %0d clocks after the start, above %0d", last_write - start, clock_limit));
    end
    begin
      int fd;
      fd = $fopen($sformatf("%s/weights_%0d.txt", build, refreshes), "w");
      for (int b = 0; b < BEAM_MAX; b++) begin
        if (!beams[b]) continue;
        for (int k = 0; k < k_count; k++) begin
          for (int n = 0; n < n_elem; n++) begin
            $fdisplay(fd, "%0d %0d %0d %0d %0d %0d", b, k, n, int'(weight[b][k][n].re),
                      int'(weight[b][k][n].im), int'(weight[b][k][n].exp));
          end
        end
      end
      $fclose(fd);
    end
    $display("refresh %0d: %0d writes, last weight %0d clocks after the start, %0d requests",
             refreshes, writes, last_write - start, stg_requests);
    @(posedge clk);
    if (slv_ctrl_busy) fail("solver busy after done");
    if (!slv_ctrl_scan_busy && !ctrl_slv_hold && (slv_sgr_hold || slv_trn_hold)) begin
      fail("solver holds on after done");
    end
    check_weights(beams);
  endtask

  initial begin
    string command;
    int lambda;
    int klog;
    int value;
    int beams;
    int eps;
    int floor;
    int abort_at;
    if (!$value$plusargs("build=%s", build)) build = ".";
    trace_on = $test$plusargs("trace");
    if (!$value$plusargs("ready=%d", ready_share)) ready_share = 75;
    if (!$value$plusargs("limit=%d", clock_limit)) clock_limit = 0;
    if (!$value$plusargs("credit=%d", credit_share)) credit_share = 30;
    stim_fd = $fopen({build, "/stim.txt"}, "r");
    if (stim_fd == 0) begin
      $display("TEST FAILED: no stim.txt");
      $finish;
    end
    ctrl_mode = '0;
    ctrl_sgr_lambda = 16'hFF00;
    foreach (trn_sgr_offer[c]) trn_sgr_offer[c] = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    while ($fscanf(
        stim_fd, " %s", command
    ) == 1) begin
      case (command)
        "M": begin
          void'($fscanf(stim_fd, " %d %d", n_elem, klog));
          k_count = 1 << klog;
          ctrl_mode[0].n_elem   <= NCNT_W'(n_elem);
          ctrl_mode[0].k_log2   <= KLOG_W'(klog);
          ctrl_mode[0].train_en <= 1'b1;
          ctrl_mode[1].n_elem   <= NCNT_W'(n_elem);
          ctrl_mode[1].k_log2   <= KLOG_W'(klog);
          repeat (8) @(posedge clk);
        end
        "L": begin
          void'($fscanf(stim_fd, " %h", lambda));
          ctrl_sgr_lambda <= LAMBDA_W'(lambda);
          repeat (12) @(posedge clk);
        end
        "F": begin
          void'($fscanf(stim_fd, " %d", value));
          read_frame(value);
        end
        "X": begin
          // bit-exact weights of the reference model for the refresh that follows
          int beam;
          int bin;
          void'($fscanf(stim_fd, " %d %d", beam, bin));
          exact[beam][bin] = 1;
          for (int n = 0; n < n_elem; n++) begin
            int word;
            void'($fscanf(stim_fd, " %h", word));
            exact_w[beam][bin][n] = ib_wgt_t'(word);
          end
        end
        "R": begin
          void'($fscanf(stim_fd, " %h %h %h %d", beams, eps, floor, abort_at));
          foreach (expected[b, k]) expected[b][k] = 0;
          // steering, then the expected weights, per beam and bin
          for (int b = 0; b < BEAM_MAX; b++) begin
            if (!beams[b]) continue;
            for (int k = 0; k < k_count; k++) begin
              int beam;
              int bin;
              void'($fscanf(stim_fd, " A %d %d", beam, bin));
              for (int n = 0; n < n_elem; n++) begin
                int re;
                int im;
                void'($fscanf(stim_fd, " %h %h", re, im));
                steer[beam][bin][n].re = STG_W'(re);
                steer[beam][bin][n].im = STG_W'(im);
              end
              if (abort_at == 0) begin
                void'($fscanf(stim_fd, " E %d %d", beam, bin));
                expected[beam][bin] = 1;
                for (int n = 0; n < n_elem; n++) begin
                  void'($fscanf(stim_fd, " %f %f", expect_w[beam][bin][n][0],
                                expect_w[beam][bin][n][1]));
                end
              end
            end
          end
          refresh(BEAM_MAX'(beams), eps, floor, abort_at);
        end
        "D": begin
          // steering of a scan direction, delay row BEAM_MAX + d
          int d;
          int bin;
          void'($fscanf(stim_fd, " %d %d", d, bin));
          for (int n = 0; n < n_elem; n++) begin
            int re;
            int im;
            void'($fscanf(stim_fd, " %h %h", re, im));
            steer[BEAM_MAX+d][bin][n].re = STG_W'(re);
            steer[BEAM_MAX+d][bin][n].im = STG_W'(im);
          end
        end
        "P": begin
          // model result of a scan: zero flag, e_k and r
          int d;
          int bin;
          int zero;
          int e;
          int man;
          int r_exp;
          void'($fscanf(stim_fd, " %d %d %d %d %h %d", d, bin, zero, e, man, r_exp));
          scan_known[d][bin] = 1;
          scan_expect[d][bin] = '{
              zero: zero[0],
              exp: EXP_W'(e),
              r: '{exp: PFX_W'(r_exp), man: PF_M_W'(man)}
          };
        end
        "C": begin
          int last_dir;
          void'($fscanf(stim_fd, " %d %h %h", last_dir, eps, floor));
          scan_start(last_dir, eps, floor);
        end
        "Y": begin
          void'($fscanf(stim_fd, " %d", value));
          scan_wait(value != 0);
        end
        "T": begin
          void'($fscanf(stim_fd, " %d", value));
          repeat (value) @(posedge clk);
        end
        "W": begin
          // until the scan walk has reached a direction
          void'($fscanf(stim_fd, " %d", value));
          wait (int'(u_slv.scan_dir) >= value);
          @(posedge clk);
        end
        "S": begin
          @(posedge clk);
          ctrl_slv_scan_stop <= 1'b1;
          @(posedge clk);
          ctrl_slv_scan_stop <= 1'b0;
          end_bound("scan stop");
        end
        "K": begin
          // a stop whose drain the next command runs into
          @(posedge clk);
          ctrl_slv_scan_stop <= 1'b1;
          @(posedge clk);
          ctrl_slv_scan_stop <= 1'b0;
        end
        "A": begin
          @(posedge clk);
          ctrl_slv_abort <= 1'b1;
          @(posedge clk);
          ctrl_slv_abort <= 1'b0;
          end_bound("abort");
        end
        "H": begin
          void'($fscanf(stim_fd, " %d", value));
          fork
            hold(value);
          join_none
          @(posedge clk);
        end
        "Q": begin
          wait (ctrl_slv_hold == 1'b0 && !slv_ctrl_held);
          @(posedge clk);
        end
        "G": begin
          wait (slv_ctrl_held);
          @(posedge clk);
        end
        default: begin
          fail({"unknown stimulus command ", command});
        end
      endcase
    end

    repeat (50) @(posedge clk);
    if (refreshes == 0 && scan_compared == 0) fail("no refresh or scan finished");
    $display("worst refresh: %0d clocks from the start to the last weight", worst_clocks);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", failures);
    end
    $finish;
  end

endmodule
