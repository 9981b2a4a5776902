module tb_ctrl;
  import ib_pkg::*;

  // REGISTER OFFSETS
  localparam logic [15:0] A_ID = 16'h000;
  localparam logic [15:0] A_VERSION = 16'h004;
  localparam logic [15:0] A_CTRL = 16'h008;
  localparam logic [15:0] A_STATUS = 16'h00C;
  localparam logic [15:0] A_MODE0 = 16'h010;
  localparam logic [15:0] A_MODE1 = 16'h014;
  localparam logic [15:0] A_MODE_CMD = 16'h018;
  localparam logic [15:0] A_MODE_STATUS = 16'h01C;
  localparam logic [15:0] A_ACTIVE0 = 16'h020;
  localparam logic [15:0] A_ACTIVE1 = 16'h024;
  localparam logic [15:0] A_WCOMMIT = 16'h028;
  localparam logic [15:0] A_WSTATUS = 16'h02C;
  localparam logic [15:0] A_FREEZE = 16'h030;
  localparam logic [15:0] A_OVERRIDE = 16'h034;
  localparam logic [15:0] A_EFFECTIVE = 16'h038;
  localparam logic [15:0] A_TBL_SEL = 16'h040;
  localparam logic [15:0] A_TBL_ADDR = 16'h044;
  localparam logic [15:0] A_TBL_DATA = 16'h048;
  localparam logic [15:0] A_IRQ_STATUS = 16'h050;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h054;
  localparam logic [15:0] A_SYNC_ERR_CNT = 16'h060;
  localparam logic [15:0] A_IN_FRAME_CNT = 16'h064;
  localparam logic [15:0] A_OUT_FRAME_CNT = 16'h068;
  localparam logic [15:0] A_DROP_CNT = 16'h070;
  localparam logic [15:0] A_UPDATE_PERIOD = 16'h080;
  localparam logic [15:0] A_LAMBDA = 16'h084;
  localparam logic [15:0] A_EPS = 16'h088;
  localparam logic [15:0] A_S_FLOOR = 16'h08C;
  localparam logic [15:0] A_FC_FS = 16'h090;
  localparam logic [15:0] A_JOB_STATUS = 16'h0A4;
  localparam logic [15:0] A_REFRESH_SKIP_CNT = 16'h0A8;
  localparam logic [15:0] A_TRAIN_SKIP_CNT = 16'h0AC;
  localparam logic [15:0] A_TRAIN_ROW_CNT = 16'h0B0;
  localparam logic [15:0] A_REFRESH_CNT = 16'h0B4;
  localparam logic [15:0] A_REFRESH_CYCLES = 16'h0B8;
  localparam logic [15:0] A_SCAN_CTRL = 16'h094;
  localparam logic [15:0] A_SCAN_BASE = 16'h098;
  localparam logic [15:0] A_DUMP_CTRL = 16'h09C;
  localparam logic [15:0] A_WDUMP_BASE = 16'h0A0;
  localparam logic [15:0] A_SDUMP_BASE = 16'h0BC;
  localparam logic [15:0] A_SCAN_CNT = 16'h0C0;
  localparam logic [15:0] A_SCAN_CYCLES = 16'h0C4;

  // FIELDS
  localparam logic [31:0] ST_MODE_BUSY = 32'h001;
  localparam logic [31:0] ST_PREPARED = 32'h002;
  localparam logic [31:0] ST_SRST_BUSY = 32'h004;
  localparam logic [31:0] ST_LOCKED = 32'h008;
  localparam logic [31:0] ST_LAYOUT_READY = 32'h010;
  localparam logic [31:0] ST_TRAIN_BUSY = 32'h020;
  localparam logic [31:0] ST_GEN = 32'h100;
  localparam logic [31:0] CMD_PREPARE = 32'h1;
  localparam logic [31:0] CMD_COMMIT = 32'h2;
  localparam logic [31:0] CMD_SWAP = 32'h4;
  localparam int IRQ_CFG_REJECT = 0;
  localparam int IRQ_SYNC_ERR = 1;
  localparam int IRQ_EGRESS_DROP = 2;
  localparam int IRQ_MODE_DONE = 3;
  localparam int IRQ_COMMIT_DONE = 4;
  localparam int IRQ_SRST_DONE = 5;
  localparam int IRQ_TRAIN_SKIP = 12;
  localparam logic [31:0] IRQ_REFRESH_DONE = 32'h100;
  localparam logic [31:0] IRQ_REFRESH_SKIP = 32'h200;
  localparam logic [31:0] JOB_REFRESH_BUSY = 32'h1;
  localparam logic [31:0] JOB_SCAN_BUSY = 32'h2;
  localparam logic [31:0] JOB_AXI_ERROR = 32'h4;
  localparam logic [31:0] JOB_WDUMP_BUSY = 32'h8;
  localparam logic [31:0] JOB_SDUMP_BUSY = 32'h10;
  localparam logic [31:0] IRQ_SCAN_DONE = 32'h400;
  localparam logic [31:0] IRQ_AXI_ERROR = 32'h800;
  localparam logic [31:0] IRQ_SCAN_ERROR = 32'h2000;
  localparam logic [31:0] IRQ_DUMP_DONE = 32'h4000;
  localparam logic [3:0] REASON_BASE = 4'd12;
  localparam logic [3:0] REASON_JOB = 4'd13;
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_SOFT_RESET = 32'h2;
  localparam logic [31:0] CTRL_TRAIN_EN = 32'h4;
  localparam logic [31:0] MODE0_FIELDS = 32'h010F_071F;
  localparam logic [31:0] MODE1_FIELDS = 32'h1FFF_1FFF;
  localparam logic [31:0] RESET_MODE0 = 32'h0001_0404;
  localparam logic [31:0] RESET_MODE1 = 32'h0001_0001;

  localparam int EGR_LAT = 40;  // ingress frame start to egress sof
  localparam int WST_LAT = 20;  // ingress frame start to commit seen
  localparam int TBL_UNITS = 6;  // one responder per table id
  localparam int TBL_STG = 4;
  localparam int TBL_TST = 5;
  localparam int CNT_TRAIN_SKIP = 7;  // counter index in ib_ctrl_regs
  localparam int CNT_TRAIN_ROW = 8;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;

  always #1 clk = !clk;
  always @(posedge clk) cyc <= cyc + 1;

  // DUT NETS
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [15:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  ib_mode_t [1:0] ctrl_mode;
  logic ctrl_dp_hold;
  logic ctrl_dp_clear;
  logic ctrl_ing_mode_req;
  logic ctrl_ing_commit_req;
  logic ing_ctrl_mode_ack;
  logic ing_ctrl_commit_ack;
  logic ing_ctrl_gen;
  logic ing_ctrl_locked = 1'b0;
  logic ing_ctrl_sync_err = 1'b0;
  logic ing_ctrl_frame;
  ib_tbl_req_t ctrl_tbl_req;
  ib_tbl_rsp_t tbl_rsp[TBL_UNITS];
  logic ctrl_wst_prepare;
  logic ctrl_wst_commit;
  logic [BEAM_MAX-1:0] ctrl_wst_commit_mask;
  ib_mode_t ctrl_wst_layout;
  logic [BEAM_MAX-1:0] ctrl_wst_freeze;
  logic [BEAM_MAX-1:0] ctrl_wst_override;
  logic [BEAM_MAX-1:0] wst_ctrl_ready;
  logic [BEAM_MAX-1:0] wst_ctrl_valid;
  logic [BEAM_MAX-1:0] wst_ctrl_gen;
  logic wst_ctrl_layout_ready;
  logic wst_ctrl_commit_seen;
  logic egr_ctrl_quiet;
  logic egr_ctrl_sof;
  logic egr_ctrl_gen;
  logic [LANES-1:0] egr_ctrl_drop = '0;
  logic ctrl_trn_enable;
  logic [LAMBDA_W-1:0] ctrl_sgr_lambda;
  logic trn_ctrl_skip = 1'b0;
  logic trn_ctrl_busy = 1'b0;
  logic sgr_tst_idle = 1'b1;
  logic [CHAINS-1:0] sgr_ctrl_row = '0;
  logic irq;
  logic ctrl_wst_abort;
  logic ctrl_wst_first_new;
  logic [BEAM_MAX-1:0] wst_ctrl_locked;
  logic wst_ctrl_slv_busy;
  logic [UPD_W-1:0] ctrl_trn_period;
  logic trn_ctrl_boundary = 1'b0;
  logic ctrl_slv_start;
  logic [BEAM_MAX-1:0] ctrl_slv_beams;
  logic ctrl_slv_abort;
  logic [EPS_W-1:0] ctrl_slv_eps;
  logic [FLOOR_W-1:0] ctrl_slv_floor;
  logic slv_ctrl_busy;
  logic slv_ctrl_done;
  logic [FCFS_W-1:0] ctrl_stg_fc_fs;
  logic ctrl_stg_take;
  logic ctrl_slv_scan_start;
  logic [DIR_W-1:0] ctrl_slv_scan_last_dir;
  logic ctrl_slv_scan_stop;
  logic ctrl_slv_hold;
  logic ctrl_slv_gen;
  logic slv_ctrl_scan_busy;
  logic slv_ctrl_scan_done;
  logic slv_ctrl_held;
  logic ctrl_scn_start;
  ib_scn_cfg_t ctrl_scn_cfg;
  logic scn_ctrl_busy;
  logic scn_ctrl_done;
  logic scn_ctrl_error;
  logic ctrl_dmp_wdump_start;
  logic [JOB_AW-1:0] ctrl_dmp_wdump_base;
  logic ctrl_dmp_sdump_start;
  logic [JOB_AW-1:0] ctrl_dmp_sdump_base;
  ib_mode_t ctrl_dmp_mode;
  logic dmp_ctrl_wdump_busy;
  logic dmp_ctrl_wdump_done;
  logic dmp_ctrl_sdump_busy;
  logic dmp_ctrl_sdump_done;
  logic dmp_ctrl_dump_error;
  logic ctrl_job_clear;
  logic ctrl_axw_error_clear;
  logic axw_ctrl_idle;
  logic axw_ctrl_error;
  logic axw_ctrl_error_irq;

  ib_ctrl dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .ctrl_mode(ctrl_mode),
      .ctrl_dp_hold(ctrl_dp_hold),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_ing_mode_req(ctrl_ing_mode_req),
      .ctrl_ing_commit_req(ctrl_ing_commit_req),
      .ing_ctrl_mode_ack(ing_ctrl_mode_ack),
      .ing_ctrl_commit_ack(ing_ctrl_commit_ack),
      .ing_ctrl_gen(ing_ctrl_gen),
      .ing_ctrl_locked(ing_ctrl_locked),
      .ing_ctrl_sync_err(ing_ctrl_sync_err),
      .ing_ctrl_frame(ing_ctrl_frame),
      .ctrl_tbl_req(ctrl_tbl_req),
      .afb_ctrl_tbl_rsp(tbl_rsp[0]),
      .sfb_ctrl_tbl_rsp(tbl_rsp[1]),
      .cal_ctrl_tbl_rsp(tbl_rsp[2]),
      .wst_ctrl_tbl_rsp(tbl_rsp[3]),
      .tst_ctrl_tbl_rsp(tbl_rsp[TBL_TST]),
      .stg_ctrl_tbl_rsp(tbl_rsp[TBL_STG]),
      .ctrl_wst_prepare(ctrl_wst_prepare),
      .ctrl_wst_commit(ctrl_wst_commit),
      .ctrl_wst_commit_mask(ctrl_wst_commit_mask),
      .ctrl_wst_layout(ctrl_wst_layout),
      .ctrl_wst_freeze(ctrl_wst_freeze),
      .ctrl_wst_override(ctrl_wst_override),
      .wst_ctrl_ready(wst_ctrl_ready),
      .wst_ctrl_valid(wst_ctrl_valid),
      .wst_ctrl_gen(wst_ctrl_gen),
      .wst_ctrl_layout_ready(wst_ctrl_layout_ready),
      .wst_ctrl_commit_seen(wst_ctrl_commit_seen),
      .ctrl_wst_abort(ctrl_wst_abort),
      .ctrl_wst_first_new(ctrl_wst_first_new),
      .wst_ctrl_locked(wst_ctrl_locked),
      .wst_ctrl_slv_busy(wst_ctrl_slv_busy),
      .egr_ctrl_quiet(egr_ctrl_quiet),
      .egr_ctrl_sof(egr_ctrl_sof),
      .egr_ctrl_gen(egr_ctrl_gen),
      .egr_ctrl_drop(egr_ctrl_drop),
      .ctrl_trn_enable(ctrl_trn_enable),
      .ctrl_sgr_lambda(ctrl_sgr_lambda),
      .trn_ctrl_skip(trn_ctrl_skip),
      .trn_ctrl_busy(trn_ctrl_busy),
      .sgr_tst_idle(sgr_tst_idle),
      .sgr_ctrl_row(sgr_ctrl_row),
      .ctrl_trn_period(ctrl_trn_period),
      .trn_ctrl_boundary(trn_ctrl_boundary),
      .ctrl_slv_start(ctrl_slv_start),
      .ctrl_slv_beams(ctrl_slv_beams),
      .ctrl_slv_abort(ctrl_slv_abort),
      .ctrl_slv_eps(ctrl_slv_eps),
      .ctrl_slv_floor(ctrl_slv_floor),
      .slv_ctrl_busy(slv_ctrl_busy),
      .slv_ctrl_done(slv_ctrl_done),
      .ctrl_stg_fc_fs(ctrl_stg_fc_fs),
      .ctrl_stg_take(ctrl_stg_take),
      .ctrl_slv_scan_start(ctrl_slv_scan_start),
      .ctrl_slv_scan_last_dir(ctrl_slv_scan_last_dir),
      .ctrl_slv_scan_stop(ctrl_slv_scan_stop),
      .ctrl_slv_hold(ctrl_slv_hold),
      .ctrl_slv_gen(ctrl_slv_gen),
      .slv_ctrl_scan_busy(slv_ctrl_scan_busy),
      .slv_ctrl_scan_done(slv_ctrl_scan_done),
      .slv_ctrl_held(slv_ctrl_held),
      .ctrl_scn_start(ctrl_scn_start),
      .ctrl_scn_cfg(ctrl_scn_cfg),
      .scn_ctrl_busy(scn_ctrl_busy),
      .scn_ctrl_done(scn_ctrl_done),
      .scn_ctrl_error(scn_ctrl_error),
      .ctrl_dmp_wdump_start(ctrl_dmp_wdump_start),
      .ctrl_dmp_wdump_base(ctrl_dmp_wdump_base),
      .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
      .ctrl_dmp_sdump_base(ctrl_dmp_sdump_base),
      .ctrl_dmp_mode(ctrl_dmp_mode),
      .dmp_ctrl_wdump_busy(dmp_ctrl_wdump_busy),
      .dmp_ctrl_wdump_done(dmp_ctrl_wdump_done),
      .dmp_ctrl_sdump_busy(dmp_ctrl_sdump_busy),
      .dmp_ctrl_sdump_done(dmp_ctrl_sdump_done),
      .dmp_ctrl_dump_error(dmp_ctrl_dump_error),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_axw_error_clear(ctrl_axw_error_clear),
      .axw_ctrl_idle(axw_ctrl_idle),
      .axw_ctrl_error(axw_ctrl_error),
      .axw_ctrl_error_irq(axw_ctrl_error_irq),
      .irq(irq)
  );

  // RESULTS
  // Checks live in a class so that Verilator keeps them out of line.
  class tb_ctrl_log;
    int errors = 0;

    function void fail(input string text);
      if (errors < 20) $display("MISMATCH at %0t: %s", $time, text);
      errors++;
    endfunction

    function void check(input string what, input logic [31:0] seen, input logic [31:0] expected);
      if (seen !== expected) fail($sformatf("%s seen %08h expected %08h", what, seen, expected));
    endfunction
  endclass

  tb_ctrl_log log = new();

  function automatic void fail(input string text);
    log.fail(text);
  endfunction

  function automatic void check(input string what, input logic [31:0] seen,
                                input logic [31:0] expected);
    log.check(what, seen, expected);
  endfunction

  // TABLE RESPONDERS
  // The state store stand-in refuses writes, and reads while the array is
  // busy, and keeps one bank.
  int tbl_delay[TBL_UNITS] = '{1, 1, 1, 1, 1, 1};  // ack in request clock delay + 1
  bit tbl_mute[TBL_UNITS] = '{0, 0, 0, 0, 0, 0};
  bit tbl_err_next[TBL_UNITS] = '{0, 0, 0, 0, 0, 0};
  int tbl_seen[TBL_UNITS] = '{0, 0, 0, 0, 0, 0};
  int tbl_age = 0;
  int tbl_run = 0;
  int tbl_run_max = 0;
  ib_tbl_req_t tbl_last;
  logic [31:0] tbl_mem[TBL_UNITS][2][1<<TBL_AW];
  logic tbl_on;
  logic [TBL_UNITS-1:0] tbl_refuse;

  assign tbl_on = ctrl_tbl_req.wr || ctrl_tbl_req.rd;

  always_comb begin
    for (int unit = 0; unit < TBL_UNITS; unit++) begin
      tbl_refuse[unit] = tbl_err_next[unit] ||
          ((unit == TBL_TST) && (ctrl_tbl_req.wr || !sgr_tst_idle));
      tbl_rsp[unit].ack = tbl_on && (int'(ctrl_tbl_req.id) == unit) && !tbl_mute[unit] &&
          (tbl_age == tbl_delay[unit]);
      tbl_rsp[unit].err = tbl_rsp[unit].ack ? tbl_refuse[unit] : 1'b1;
      if (tbl_rsp[unit].ack && ctrl_tbl_req.rd && !tbl_refuse[unit]) begin
        if (unit == 3) tbl_rsp[unit].data = '0;
        else if (unit == TBL_TST) tbl_rsp[unit].data = tbl_mem[unit][0][ctrl_tbl_req.addr];
        else tbl_rsp[unit].data = tbl_mem[unit][ctrl_tbl_req.bank][ctrl_tbl_req.addr];
      end else begin
        tbl_rsp[unit].data = 32'hDEAD_0000 | 32'(unit);
      end
    end
  end

  always @(posedge clk) begin
    if (tbl_on) begin
      if (tbl_age == 0) begin
        tbl_seen[ctrl_tbl_req.id] <= tbl_seen[ctrl_tbl_req.id] + 1;
        tbl_last <= ctrl_tbl_req;
      end
      if (tbl_rsp[ctrl_tbl_req.id].ack) begin
        if (ctrl_tbl_req.wr && !tbl_refuse[ctrl_tbl_req.id]) begin
          tbl_mem[ctrl_tbl_req.id][ctrl_tbl_req.bank][ctrl_tbl_req.addr] <= ctrl_tbl_req.data;
        end
        tbl_err_next[ctrl_tbl_req.id] <= 1'b0;
      end
      tbl_age <= tbl_age + 1;
      tbl_run <= tbl_run + 1;
      if (tbl_run + 1 > tbl_run_max) tbl_run_max <= tbl_run + 1;
    end else begin
      tbl_age <= 0;
      tbl_run <= 0;
    end
  end

  function automatic int tbl_total();
    return tbl_seen.sum();
  endfunction

  // INGRESS STAND-IN
  // Frames start every frame_len clocks while hold is low. Requests are
  // taken at a frame start, where the generation flips. With ing_late_commit
  // set, commit acks come from late_commit_ack alone, as a test drives it.
  bit   ing_run = 1'b1;
  bit   ing_hold_req = 1'b0;  // frames run but requests are not taken
  bit   ing_late_commit = 1'b0;
  logic late_commit_ack = 1'b0;
  int   frame_len = 24;
  int   frame_timer = 0;
  logic ing_gen_q = 1'b0;
  logic frame_start;

  assign frame_start = rst_n && ing_run && !ctrl_dp_hold && (frame_timer == frame_len - 1);
  assign ing_ctrl_frame = frame_start;
  assign ing_ctrl_mode_ack = frame_start && ctrl_ing_mode_req && !ing_hold_req;
  assign ing_ctrl_commit_ack = ing_late_commit ? late_commit_ack :
      frame_start && ctrl_ing_commit_req && !ing_hold_req;
  assign ing_ctrl_gen = ing_gen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_timer <= 0;
      ing_gen_q   <= 1'b0;
    end else begin
      if (ctrl_dp_clear) begin
        frame_timer <= 0;
      end else if (ing_run && !ctrl_dp_hold) begin
        frame_timer <= (frame_timer >= frame_len - 1) ? 0 : frame_timer + 1;
      end
      if (ing_ctrl_mode_ack) ing_gen_q <= !ing_gen_q;
    end
  end

  // EGRESS STAND-IN
  int quiet_delay = 3;
  int hold_age = 0;
  logic [EGR_LAT-1:0] egr_pipe_valid = '0;
  logic [EGR_LAT-1:0] egr_pipe_gen = '0;
  logic frame_gen;

  assign frame_gen = ing_ctrl_mode_ack ? !ing_gen_q : ing_gen_q;
  assign egr_ctrl_sof = egr_pipe_valid[EGR_LAT-1];
  assign egr_ctrl_gen = egr_pipe_gen[EGR_LAT-1];
  assign egr_ctrl_quiet = ctrl_dp_hold && (hold_age >= quiet_delay);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_pipe_valid <= '0;
      egr_pipe_gen <= '0;
      hold_age <= 0;
    end else begin
      if (ctrl_dp_clear) begin
        egr_pipe_valid <= '0;
      end else begin
        egr_pipe_valid <= {egr_pipe_valid[EGR_LAT-2:0], frame_start};
        egr_pipe_gen   <= {egr_pipe_gen[EGR_LAT-2:0], frame_gen};
      end
      hold_age <= ctrl_dp_hold ? hold_age + 1 : 0;
    end
  end

  // SOLVER STAND-IN
  // A started refresh runs solve_len clocks and ends with done, and an
  // aborted one stops abort_tail clocks later without done.
  typedef enum {
    SOLVER_IDLE,
    SOLVER_RUN,
    SOLVER_STOP
  } solver_e;

  int solve_len = 100;
  int abort_tail = 3;
  int land_delay = 5;  // clocks the store takes to land the last writes
  solver_e solver_state = SOLVER_IDLE;
  int solver_timer = 0;
  logic [BEAM_MAX-1:0] solver_beams = '0;
  logic solver_done_q = 1'b0;

  assign slv_ctrl_busy = solver_state != SOLVER_IDLE;
  assign slv_ctrl_done = solver_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solver_state  <= SOLVER_IDLE;
      solver_timer  <= 0;
      solver_done_q <= 1'b0;
    end else begin
      solver_done_q <= 1'b0;
      case (solver_state)
        SOLVER_IDLE: begin
          if (ctrl_slv_start) begin
            solver_state <= SOLVER_RUN;
            solver_timer <= solve_len;
            solver_beams <= ctrl_slv_beams;
          end
        end
        SOLVER_RUN: begin
          if (ctrl_slv_abort) begin
            solver_state <= SOLVER_STOP;
            solver_timer <= abort_tail;
          end else if (solver_timer <= 1) begin
            solver_state  <= SOLVER_IDLE;
            solver_done_q <= 1'b1;
          end else begin
            solver_timer <= solver_timer - 1;
          end
        end
        default: begin
          if (solver_timer <= 1) solver_state <= SOLVER_IDLE;
          else solver_timer <= solver_timer - 1;
        end
      endcase
    end
  end

  // SCAN SOLVER STAND-IN
  // A scan runs scan_len clocks and ends with the solver's done. A stop or
  // an abort ends it scan_tail clocks later without done. The hold raises
  // held hold_delay clocks after the request and drops it release_delay
  // clocks after the request falls.
  int scan_len = 200;
  int scan_tail = 4;
  int hold_delay = 10;
  int release_delay = 2;
  solver_e scan_state = SOLVER_IDLE;
  int scan_timer = 0;
  logic scan_done_q = 1'b0;
  int hold_timer = 0;
  logic held_q = 1'b0;

  assign slv_ctrl_scan_busy = scan_state != SOLVER_IDLE;
  assign slv_ctrl_scan_done = scan_done_q;
  assign slv_ctrl_held = held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_state  <= SOLVER_IDLE;
      scan_timer  <= 0;
      scan_done_q <= 1'b0;
      hold_timer  <= 0;
      held_q      <= 1'b0;
    end else begin
      scan_done_q <= 1'b0;
      case (scan_state)
        SOLVER_IDLE: begin
          if (ctrl_slv_scan_start) begin
            scan_state <= SOLVER_RUN;
            scan_timer <= scan_len;
          end
        end
        SOLVER_RUN: begin
          if (ctrl_slv_abort || ctrl_slv_scan_stop) begin
            scan_state <= SOLVER_STOP;
            scan_timer <= scan_tail;
          end else if (scan_timer <= 1) begin
            scan_state  <= SOLVER_IDLE;
            scan_done_q <= 1'b1;
          end else begin
            scan_timer <= scan_timer - 1;
          end
        end
        default: begin
          if (scan_timer <= 1) scan_state <= SOLVER_IDLE;
          else scan_timer <= scan_timer - 1;
        end
      endcase
      if (ctrl_slv_hold && !ctrl_slv_abort) begin
        if (!held_q) begin
          if (hold_timer >= hold_delay - 1) begin
            held_q <= 1'b1;
            hold_timer <= 0;
          end else begin
            hold_timer <= hold_timer + 1;
          end
        end
      end else if (held_q) begin
        if (hold_timer >= release_delay - 1) begin
          held_q <= 1'b0;
          hold_timer <= 0;
        end else begin
          hold_timer <= hold_timer + 1;
        end
      end else begin
        hold_timer <= 0;
      end
    end
  end

  // SCAN UNIT STAND-IN
  // The unit ends scn_tail clocks after the solver's last result. With
  // scn_fail set it fails a job and ends with an error scn_tail clocks after
  // the start instead. A clear drops the scan at once.
  int scn_tail = 30;
  bit scn_fail = 1'b0;
  int scn_timer = 0;
  logic scn_busy_q = 1'b0;
  logic scn_solved_q = 1'b0;
  logic scn_done_q = 1'b0;
  logic scn_error_q = 1'b0;
  ib_scn_cfg_t scn_cfg_seen;

  assign scn_ctrl_busy  = scn_busy_q;
  assign scn_ctrl_done  = scn_done_q;
  assign scn_ctrl_error = scn_done_q && scn_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scn_busy_q   <= 1'b0;
      scn_solved_q <= 1'b0;
      scn_done_q   <= 1'b0;
      scn_error_q  <= 1'b0;
      scn_timer    <= 0;
    end else begin
      scn_done_q <= 1'b0;
      if (ctrl_job_clear) begin
        scn_busy_q   <= 1'b0;
        scn_solved_q <= 1'b0;
      end else if (ctrl_scn_start) begin
        scn_busy_q   <= 1'b1;
        scn_solved_q <= scn_fail;
        scn_timer    <= scn_tail;
        scn_cfg_seen <= ctrl_scn_cfg;
      end else if (scn_busy_q) begin
        if (slv_ctrl_scan_done && !scn_solved_q) begin
          scn_solved_q <= 1'b1;
          scn_timer <= scn_tail;
        end else if (scn_solved_q) begin
          if (scn_timer <= 1) begin
            scn_busy_q   <= 1'b0;
            scn_solved_q <= 1'b0;
            scn_done_q   <= 1'b1;
            scn_error_q  <= scn_fail;
          end else begin
            scn_timer <= scn_timer - 1;
          end
        end
      end
    end
  end

  // DUMP STAND-IN
  // Each dump ends with done after its length, with an error when
  // dump_fail is set, and a clear drops both at once.
  int wdump_len = 120;
  int sdump_len = 90;
  bit dump_fail = 1'b0;
  int wdump_timer = 0;
  int sdump_timer = 0;
  logic wdump_busy_q = 1'b0;
  logic sdump_busy_q = 1'b0;
  logic wdump_done_q = 1'b0;
  logic sdump_done_q = 1'b0;
  logic dump_error_q = 1'b0;
  logic [JOB_AW-1:0] wdump_base_seen = '0;
  logic [JOB_AW-1:0] sdump_base_seen = '0;
  ib_mode_t wdump_mode_seen;
  int wdump_starts = 0;
  int sdump_starts = 0;
  int sdump_start_cycle = 0;

  assign dmp_ctrl_wdump_busy = wdump_busy_q;
  assign dmp_ctrl_sdump_busy = sdump_busy_q;
  assign dmp_ctrl_wdump_done = wdump_done_q;
  assign dmp_ctrl_sdump_done = sdump_done_q;
  assign dmp_ctrl_dump_error = (wdump_done_q || sdump_done_q) && dump_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdump_busy_q <= 1'b0;
      sdump_busy_q <= 1'b0;
      wdump_done_q <= 1'b0;
      sdump_done_q <= 1'b0;
      dump_error_q <= 1'b0;
    end else begin
      wdump_done_q <= 1'b0;
      sdump_done_q <= 1'b0;
      if (ctrl_job_clear) begin
        wdump_busy_q <= 1'b0;
        sdump_busy_q <= 1'b0;
      end else begin
        if (ctrl_dmp_wdump_start) begin
          wdump_busy_q <= 1'b1;
          wdump_timer <= wdump_len;
          wdump_base_seen <= ctrl_dmp_wdump_base;
          wdump_mode_seen <= ctrl_dmp_mode;
          wdump_starts <= wdump_starts + 1;
        end else if (wdump_busy_q) begin
          if (wdump_timer <= 1) begin
            wdump_busy_q <= 1'b0;
            wdump_done_q <= 1'b1;
            dump_error_q <= dump_fail;
          end else begin
            wdump_timer <= wdump_timer - 1;
          end
        end
        if (ctrl_dmp_sdump_start) begin
          sdump_busy_q <= 1'b1;
          sdump_timer <= sdump_len;
          sdump_base_seen <= ctrl_dmp_sdump_base;
          sdump_starts <= sdump_starts + 1;
          sdump_start_cycle <= cyc;
        end else if (sdump_busy_q && !(wdump_busy_q && wdump_timer <= 1)) begin
          if (sdump_timer <= 1) begin
            sdump_busy_q <= 1'b0;
            sdump_done_q <= 1'b1;
            dump_error_q <= dump_fail;
          end else begin
            sdump_timer <= sdump_timer - 1;
          end
        end
      end
    end
  end

  // WRITER STAND-IN
  // After a clear the writer stays busy for axw_drain clocks, as if that
  // many clocks of offered bursts were still outstanding. An error pulse
  // sets the sticky flag and gives the interrupt pulse in the next clock.
  int axw_drain = 0;
  int axw_left = 0;
  bit axw_active = 1'b0;  // a job in progress when a clear comes
  logic axw_clear_prev = 1'b0;
  logic axw_error_q = 1'b0;
  logic axw_irq_q = 1'b0;
  bit axw_error_event = 1'b0;
  int axw_idle_cycle = 0;
  int job_clear_rise = 0;
  int job_clear_pulses = 0;
  int error_clear_pulses = 0;

  assign axw_ctrl_idle = (axw_left == 0) && !axw_active;
  assign axw_ctrl_error = axw_error_q;
  assign axw_ctrl_error_irq = axw_irq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axw_left <= 0;
      axw_error_q <= 1'b0;
      axw_irq_q <= 1'b0;
      axw_clear_prev <= 1'b0;
    end else begin
      axw_clear_prev <= ctrl_job_clear;
      if (ctrl_job_clear && !axw_clear_prev) begin
        job_clear_rise <= cyc;
        job_clear_pulses <= job_clear_pulses + 1;
      end
      if (ctrl_job_clear && axw_active) begin
        axw_left <= axw_drain;
        axw_active <= 1'b0;
      end else if (axw_left > 0) begin
        axw_left <= axw_left - 1;
        if (axw_left == 1) axw_idle_cycle <= cyc + 1;
      end
      if (ctrl_axw_error_clear) error_clear_pulses <= error_clear_pulses + 1;
      axw_irq_q <= axw_error_event;
      if (axw_error_event) axw_error_q <= 1'b1;
      else if (ctrl_axw_error_clear) axw_error_q <= 1'b0;
    end
  end

  // WEIGHT STORE STAND-IN
  // Layout ready is high only from a prepare, after layout_delay clocks,
  // until the new mode reaches the store. A solver done mask sets its beams
  // ready land_delay clocks later, and an abort drops the solver's ready
  // flags that have not flipped.
  int layout_delay = 6;
  int layout_timer = 0;
  logic [WST_LAT-1:0] wst_pipe = '0;
  logic [WST_LAT-1:0] wst_mode_pipe = '0;
  logic [BEAM_MAX-1:0] wst_ready_q = '0;
  logic [BEAM_MAX-1:0] wst_valid_q = '0;
  logic [BEAM_MAX-1:0] wst_gen_q = '0;
  logic wst_layout_q = 1'b0;
  logic [BEAM_MAX-1:0] wst_flip;
  logic [BEAM_MAX-1:0] wst_owned_q = '0;
  logic [BEAM_MAX-1:0] wst_pending_q = '0;
  logic [BEAM_MAX-1:0] wst_flip_hist[2] = '{default: '0};
  int land_timer = 0;

  assign wst_ctrl_slv_busy = wst_pending_q != '0;
  assign wst_ctrl_locked = wst_ready_q | wst_flip_hist[0] | wst_flip_hist[1];

  assign wst_ctrl_ready = wst_ready_q;
  assign wst_ctrl_valid = wst_valid_q;
  assign wst_ctrl_gen = wst_gen_q;
  assign wst_ctrl_layout_ready = wst_layout_q;
  assign wst_ctrl_commit_seen = wst_pipe[WST_LAT-1];
  assign wst_flip = wst_ctrl_commit_seen ? (wst_ready_q & ~ctrl_wst_freeze) : '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_pipe <= '0;
      wst_mode_pipe <= '0;
      wst_ready_q <= '0;
      wst_valid_q <= '0;
      wst_gen_q <= '0;
      wst_layout_q <= 1'b0;
      layout_timer <= 0;
      wst_owned_q <= '0;
      wst_pending_q <= '0;
      wst_flip_hist <= '{default: '0};
    end else if (ctrl_dp_clear) begin
      wst_pipe <= '0;
      wst_mode_pipe <= '0;
      wst_ready_q <= '0;
      wst_layout_q <= 1'b0;
      layout_timer <= 0;
      wst_owned_q <= '0;
      wst_pending_q <= '0;
      wst_flip_hist <= '{default: '0};
    end else begin
      logic [BEAM_MAX-1:0] landed;
      landed = (wst_pending_q != '0 && land_timer <= 1) ? wst_pending_q & ~ctrl_wst_override : '0;
      if (slv_ctrl_done) begin
        wst_pending_q <= solver_beams;
        land_timer <= land_delay;
      end else if (wst_pending_q != '0) begin
        if (land_timer <= 1) wst_pending_q <= '0;
        else land_timer <= land_timer - 1;
      end
      wst_flip_hist <= '{wst_flip, wst_flip_hist[0]};
      if (ctrl_wst_abort) begin
        wst_owned_q   <= '0;
        wst_pending_q <= '0;
      end else begin
        wst_owned_q <= (wst_owned_q | landed) & ~wst_flip;
      end
      wst_pipe <= {wst_pipe[WST_LAT-2:0], ing_ctrl_commit_ack};
      wst_mode_pipe <= {wst_mode_pipe[WST_LAT-2:0], ing_ctrl_mode_ack};
      wst_gen_q <= wst_gen_q ^ wst_flip;
      wst_valid_q <= wst_valid_q | wst_flip;
      if (ctrl_wst_prepare) begin
        wst_ready_q  <= '0;
        wst_layout_q <= 1'b0;
        layout_timer <= layout_delay;
      end else begin
        wst_ready_q <= ((wst_ready_q & ~wst_flip) | (ctrl_wst_commit ? ctrl_wst_commit_mask : '0) |
            landed) & ~(ctrl_wst_abort ? wst_owned_q | landed : '0);
        if (wst_mode_pipe[WST_LAT-1]) begin
          wst_layout_q <= 1'b0;
          layout_timer <= 0;
        end else if (layout_timer > 0) begin
          layout_timer <= layout_timer - 1;
          if (layout_timer == 1) wst_layout_q <= 1'b1;
        end
      end
    end
  end

  // MONITORS
  int prepare_pulses = 0;
  int commit_pulses = 0;
  logic [BEAM_MAX-1:0] commit_last_mask;
  int clear_pulses = 0;
  int clear_cycle = 0;
  int hold_rise_cycle = 0;
  int quiet_rise_cycle = 0;
  int mode_req_rise = -1;
  int commit_req_rise = -1;
  int mode_acks = 0;
  int commit_acks = 0;
  int frames_in = 0;
  int sofs_out = 0;
  int seen_pulses = 0;
  int commit_req_last = -1;  // last clock with the commit request high
  int commit_ack_cycle = -1;
  int seen_cycle = -1;
  int prepare_cycle = -1;
  logic hold_prev = 1'b1;
  logic quiet_prev = 1'b0;
  logic mode_req_prev = 1'b0;
  logic commit_req_prev = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctrl_wst_prepare) begin
        prepare_pulses <= prepare_pulses + 1;
        prepare_cycle  <= cyc;
      end
      if (ctrl_wst_commit) begin
        commit_pulses <= commit_pulses + 1;
        commit_last_mask <= ctrl_wst_commit_mask;
      end
      if (ctrl_dp_clear) begin
        clear_pulses <= clear_pulses + 1;
        clear_cycle  <= cyc;
      end
      if (ctrl_dp_hold && !hold_prev) hold_rise_cycle <= cyc;
      if (egr_ctrl_quiet && !quiet_prev) quiet_rise_cycle <= cyc;
      if (ctrl_ing_mode_req && !mode_req_prev) mode_req_rise <= cyc;
      if (ctrl_ing_commit_req && !commit_req_prev) commit_req_rise <= cyc;
      if (ing_ctrl_mode_ack) mode_acks <= mode_acks + 1;
      if (ctrl_ing_commit_req) commit_req_last <= cyc;
      if (ing_ctrl_commit_ack) begin
        commit_acks <= commit_acks + 1;
        commit_ack_cycle <= cyc;
      end
      if (ing_ctrl_frame) frames_in <= frames_in + 1;
      if (egr_ctrl_sof) sofs_out <= sofs_out + 1;
      if (wst_ctrl_commit_seen) begin
        seen_pulses <= seen_pulses + 1;
        seen_cycle  <= cyc;
      end
    end
    hold_prev <= ctrl_dp_hold;
    quiet_prev <= egr_ctrl_quiet;
    mode_req_prev <= ctrl_ing_mode_req;
    commit_req_prev <= ctrl_ing_commit_req;
  end

  // APB HOST
  // One process drives the bus and the tasks only hand it a transfer. This
  // keeps the inlined task bodies small.
  bit sync_at_setup = 1'b0;  // pulse a sync error in the setup clock of the next transfer
  bit skip_at_setup = 1'b0;
  bit boundary_at_setup = 1'b0;
  logic [CHAINS-1:0] rows_at_setup = '0;
  bit host_busy = 1'b0;
  bit host_write;
  logic [15:0] host_addr;
  logic [31:0] host_wdata;
  logic [3:0] host_strb;
  logic [31:0] host_rdata;
  bit host_err;
  int host_waits;
  logic host_irq;  // irq in the clock the transfer completes

  always begin
    wait (host_busy);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = host_write;
    apb_paddr = host_addr;
    apb_pwdata = host_write ? host_wdata : $urandom;
    apb_pstrb = host_write ? host_strb : 4'h0;
    apb_pprot = 3'($urandom);
    if (sync_at_setup) ing_ctrl_sync_err = 1'b1;
    if (skip_at_setup) trn_ctrl_skip = 1'b1;
    if (boundary_at_setup) trn_ctrl_boundary = 1'b1;
    if (rows_at_setup != '0) sgr_ctrl_row = rows_at_setup;
    @(negedge clk);
    apb_penable = 1'b1;
    if (sync_at_setup) begin
      ing_ctrl_sync_err = 1'b0;
      sync_at_setup = 1'b0;
    end
    if (skip_at_setup) begin
      trn_ctrl_skip = 1'b0;
      skip_at_setup = 1'b0;
    end
    if (boundary_at_setup) begin
      trn_ctrl_boundary = 1'b0;
      boundary_at_setup = 1'b0;
    end
    if (rows_at_setup != '0) begin
      sgr_ctrl_row  = '0;
      rows_at_setup = '0;
    end
    host_waits = 0;
    while (!apb_pready) begin
      @(negedge clk);
      host_waits++;
      if (host_waits > 100) begin
        fail($sformatf("pready stuck at %03h", host_addr));
        break;
      end
    end
    host_rdata = apb_prdata;
    host_err   = apb_pslverr;
    host_irq   = irq;
    @(posedge clk);
    #0.2;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    host_busy = 1'b0;
  end

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    host_write = write;
    host_addr  = addr;
    host_wdata = data;
    host_strb  = strb;
    host_busy  = 1'b1;
    wait (!host_busy);
    rdata = host_rdata;
    err   = host_err;
    waits = host_waits;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, addr, data, 4'hF, rdata, err, waits);
    if (err) fail($sformatf("write %03h got PSLVERR", addr));
  endtask

  task automatic wr_err(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, addr, data, strb, rdata, err, waits);
    if (!err) fail($sformatf("write %03h strb %h expected PSLVERR", addr, strb));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    int waits;
    apb(1'b0, addr, '0, 4'h0, data, err, waits);
    if (err) fail($sformatf("read %03h got PSLVERR", addr));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask = '1);
    logic [31:0] data;
    rd(addr, data);
    check($sformatf("read %03h", addr), data & mask, expected & mask);
  endtask

  task automatic poll(input logic [15:0] addr, input logic [31:0] expected, input logic [31:0] mask,
                      input int max_reads = 400);
    logic [31:0] data;
    for (int tries = 0; tries < max_reads; tries++) begin
      rd(addr, data);
      if ((data & mask) == (expected & mask)) return;
    end
    fail($sformatf("poll %03h for %08h/%08h, last %08h", addr, expected, mask, data));
  endtask

  task automatic command(input logic [31:0] cmd, input logic [3:0] reason);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, A_MODE_CMD, cmd, 4'hF, rdata, err, waits);
    if (err) fail("MODE_CMD got PSLVERR");
    check("MODE_CMD wait states", waits, 2);
    rd_check(A_MODE_STATUS, 32'(reason));
  endtask

  task automatic set_mode(input logic [31:0] mode0, input logic [31:0] mode1);
    wr(A_MODE0, mode0);
    wr(A_MODE1, mode1);
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Wait for the change in flight
  task automatic settle();
    poll(A_STATUS, 0, ST_MODE_BUSY | ST_PREPARED | ST_SRST_BUSY);
  endtask

  task automatic soft_reset();
    logic [31:0] ctrl;
    rd(A_CTRL, ctrl);
    wr(A_CTRL, (ctrl & 32'h1) | 32'h2);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    rd_check(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
  endtask

  function automatic logic [31:0] mode0_of(input ib_mode_t mode);
    return {
      mode.tbl_sel, 6'd0, mode.train_en, 4'd0, mode.m_beams, 5'd0, mode.k_log2, 3'd0, mode.n_elem
    };
  endfunction

  function automatic logic [31:0] mode1_of(input ib_mode_t mode);
    return {3'd0, mode.r_decim, 3'd0, mode.p_period};
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // RESET
  task automatic reset_dut();
    rst_n = 1'b0;
    idle(4);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // TESTS
  string build = ".";

  // REGISTER MAP
  typedef struct {
    string name;
    logic [15:0] offset;
    string access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_entry_t;

  reg_entry_t reg_map[$];

  task automatic load_map();
    int fd;
    reg_entry_t entry;
    logic [31:0] offset;
    fd = $fopen({build, "/regs.txt"}, "r");
    if (fd == 0) begin
      fail("regs.txt missing");
      return;
    end
    while ($fscanf(
        fd, "%s %h %s %h %h", entry.name, offset, entry.access, entry.reset, entry.mask
    ) == 5) begin
      entry.offset = offset[15:0];
      reg_map.push_back(entry);
    end
    $fclose(fd);
    if (reg_map.size() != 45) fail($sformatf("regs.txt has %0d entries", reg_map.size()));
  endtask

  task automatic test_regs();
    localparam logic [31:0] EPS_MIN = 32'h0010;  // a write leaving less is refused
    logic [31:0] data;
    logic [31:0] previous;
    logic [31:0] expected;
    logic [31:0] candidate;
    bit refused;
    logic [3:0] strb;
    bit err;
    int waits;
    bit mapped[64];
    int count;
    logic [15:0] aliases[5] = '{16'h0184, 16'h0100, 16'h1010, 16'h8010, 16'hFFFC};

    load_map();

    // Reset values, zero wait states
    foreach (reg_map[i]) begin
      mapped[reg_map[i].offset[7:2]] = 1'b1;
      if (reg_map[i].access == "TBL") continue;
      apb(1'b0, reg_map[i].offset, '0, '0, data, err, waits);
      check({reg_map[i].name, " reset"}, data, reg_map[i].reset);
      check({reg_map[i].name, " read error"}, 32'(err), 0);
      check({reg_map[i].name, " read wait states"}, waits, 0);
    end

    // Unmapped words
    for (int word = 0; word < 64; word++) begin
      if (mapped[word]) continue;
      apb(1'b0, 16'(word * 4), '0, '0, data, err, waits);
      check($sformatf("unmapped read %03h error", word * 4), 32'(err), 1);
      check($sformatf("unmapped read %03h data", word * 4), data, 0);
      apb(1'b1, 16'(word * 4), $urandom, 4'hF, data, err, waits);
      check($sformatf("unmapped write %03h error", word * 4), 32'(err), 1);
    end
    foreach (aliases[i]) begin
      apb(1'b0, aliases[i], '0, '0, data, err, waits);
      check($sformatf("alias read %04h error", aliases[i]), 32'(err), 1);
      apb(1'b1, aliases[i], 32'h0000_0203, 4'hF, data, err, waits);
      check($sformatf("alias write %04h error", aliases[i]), 32'(err), 1);
    end
    rd_check(A_MODE0, RESET_MODE0);

    // Address bits 1:0 are ignored
    rd_check(16'h0003, 32'h4942_4D56);
    wr(16'h0016, 32'h0002_0003);
    rd_check(A_MODE1, 32'h0002_0003);
    wr(A_MODE1, RESET_MODE1);

    // RW registers honour pstrb per byte. Job control registers are written
    // without their trigger bits and bases aligned, and the scan test covers
    // the rest.
    foreach (reg_map[i]) begin
      if (reg_map[i].access != "RW" && reg_map[i].access != "RWT" && reg_map[i].access != "BASE")
        continue;
      expected = reg_map[i].reset;
      for (int round = 0; round < 24; round++) begin
        data = $urandom;
        strb = (round == 0) ? 4'hF : 4'($urandom);
        if (reg_map[i].access != "RW") data &= reg_map[i].mask;
        apb(1'b1, reg_map[i].offset, data, strb, previous, err, waits);
        candidate = ((expected & ~strobe_mask(strb)) | (data & strobe_mask(strb))) & reg_map[i].mask;
        refused = reg_map[i].name == "EPS" && candidate < EPS_MIN;
        check({reg_map[i].name, " write error"}, 32'(err), 32'(refused));
        check({reg_map[i].name, " write wait states"}, waits, 0);
        if (!refused) expected = candidate;
        rd_check(reg_map[i].offset, expected);
      end
      wr(reg_map[i].offset, reg_map[i].reset);
    end

    // Effective masks follow the shadow while no commit is in flight
    wr(A_FREEZE, 32'hA5);
    wr(A_OVERRIDE, 32'h3C);
    idle(2);
    rd_check(A_EFFECTIVE, 32'h3CA5);
    check("ctrl_wst_freeze", 32'(ctrl_wst_freeze), 32'hA5);
    check("ctrl_wst_override", 32'(ctrl_wst_override), 32'h3C);
    wr(A_FREEZE, 32'h00);
    wr(A_OVERRIDE, 32'hFF);
    idle(2);
    rd_check(A_EFFECTIVE, 32'hFF00);

    // Read-only registers ignore writes
    foreach (reg_map[i]) begin
      if (reg_map[i].access != "RO") continue;
      rd(reg_map[i].offset, previous);
      apb(1'b1, reg_map[i].offset, ~previous, 4'hF, data, err, waits);
      check({reg_map[i].name, " RO write error"}, 32'(err), 0);
      rd_check(reg_map[i].offset, previous);
    end

    // Full strobes needed on MODE_CMD, WCOMMIT and TBL_DATA writes
    count = prepare_pulses;
    wr_err(A_MODE_CMD, CMD_PREPARE, 4'h7);
    wr_err(A_MODE_CMD, CMD_COMMIT, 4'h1);
    wr_err(A_MODE_CMD, CMD_PREPARE, 4'h0);
    idle(4);
    check("prepare after bad strobe", prepare_pulses, count);
    rd_check(A_STATUS, 0, ST_PREPARED | ST_MODE_BUSY);
    rd_check(A_IRQ_STATUS, 0);
    check("mode request after bad strobe", 32'(ctrl_ing_mode_req), 0);

    count = commit_pulses;
    wr_err(A_WCOMMIT, 32'hFF, 4'hE);
    idle(4);
    check("commit after bad strobe", commit_pulses, count);
    check("commit request after bad strobe", 32'(ctrl_ing_commit_req), 0);

    count = tbl_total();
    wr(A_TBL_ADDR, 32'h0123);
    wr_err(A_TBL_DATA, 32'h5555_AAAA, 4'hB);
    check("table request after bad strobe", tbl_total(), count);
    rd_check(A_TBL_ADDR, 32'h0124);
    apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
    check("table read error", 32'(err), 0);
    check("table read forwarded", tbl_total(), count + 1);
    wr(A_TBL_ADDR, 0);

    // An empty WCOMMIT does nothing
    count = commit_pulses;
    wr(A_WCOMMIT, 32'h0000_FF00);
    idle(4);
    check("empty commit pulse", commit_pulses, count);
    check("empty commit request", 32'(ctrl_ing_commit_req), 0);

    // Write-only registers read zero
    count = commit_pulses;
    wr(A_WCOMMIT, 32'h0000_0011);
    rd_check(A_WCOMMIT, 0);
    check("WCOMMIT pulse", commit_pulses, count + 1);
    check("WCOMMIT mask", 32'(commit_last_mask), 32'h11);
    command(32'h0, 4'd0);
    rd_check(A_MODE_CMD, 0);
    rd_check(A_STATUS, 0, ST_PREPARED | ST_MODE_BUSY);
    command(CMD_PREPARE, 4'd0);
    rd_check(A_STATUS, ST_PREPARED, ST_PREPARED | ST_MODE_BUSY);
  endtask

  // TABLE PORT
  task automatic test_table();
    logic [31:0] data;
    logic [31:0] value;
    logic [13:0] addr;
    bit err;
    int waits;
    int count;

    // Every owner and every ack delay
    for (int id = 0; id < 4; id++) begin
      wr(A_TBL_SEL, 32'(id));
      for (int delay = 0; delay < 8; delay++) begin
        tbl_delay[id] = delay;
        addr = 14'($urandom);
        value = $urandom;
        wr(A_TBL_ADDR, 32'(addr));
        count = tbl_seen[id];
        apb(1'b1, A_TBL_DATA, value, 4'hF, data, err, waits);
        check($sformatf("tbl %0d write error", id), 32'(err), 0);
        check($sformatf("tbl %0d delay %0d write waits", id, delay), waits, delay + 1);
        check($sformatf("tbl %0d requests", id), tbl_seen[id], count + 1);
        check("request kind", {30'd0, tbl_last.wr, tbl_last.rd}, 32'h2);
        check("request id", 32'(tbl_last.id), 32'(id));
        check("request bank", 32'(tbl_last.bank), 1);
        check("request addr", 32'(tbl_last.addr), 32'(addr));
        check("request data", tbl_last.data, value);
        check("stored entry", tbl_mem[id][1][addr], value);
        rd_check(A_TBL_ADDR, 32'(addr + 14'd1));

        wr(A_TBL_ADDR, 32'(addr));
        apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
        check($sformatf("tbl %0d read error", id), 32'(err), 0);
        check($sformatf("tbl %0d delay %0d read waits", id, delay), waits, delay + 1);
        check($sformatf("tbl %0d read data", id), data, (id == 3) ? 0 : value);
        check("read kind", {30'd0, tbl_last.wr, tbl_last.rd}, 32'h1);
        check("read bank", 32'(tbl_last.bank), 1);
        rd_check(A_TBL_ADDR, 32'(addr + 14'd1));
      end
      tbl_delay[id] = 1;
    end

    // Error from the owner
    wr(A_TBL_SEL, 2);
    tbl_delay[2] = 2;
    wr(A_TBL_ADDR, 32'h0200);
    tbl_mem[2][1][14'h0200] = 32'h1111_2222;
    tbl_err_next[2] = 1'b1;
    apb(1'b1, A_TBL_DATA, 32'h3333_4444, 4'hF, data, err, waits);
    check("owner error", 32'(err), 1);
    check("owner error waits", waits, 3);
    check("entry kept after error", tbl_mem[2][1][14'h0200], 32'h1111_2222);
    rd_check(A_TBL_ADDR, 32'h0201);
    wr(A_TBL_ADDR, 32'h0200);
    tbl_err_next[2] = 1'b1;
    apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
    check("owner read error", 32'(err), 1);
    check("owner read error data", data, 0);
    rd_check(A_TBL_ADDR, 32'h0201);
    tbl_delay[2] = 1;

    // Time-out after eight clocks
    wr(A_TBL_SEL, 1);
    wr(A_TBL_ADDR, 32'h0010);
    tbl_mute[1] = 1'b1;
    tbl_run_max = 0;
    apb(1'b1, A_TBL_DATA, 32'h7777, 4'hF, data, err, waits);
    check("time-out error", 32'(err), 1);
    check("time-out waits", waits, 8);
    check("time-out request length", tbl_run_max, 8);
    apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
    check("time-out read error", 32'(err), 1);
    check("time-out read waits", waits, 8);
    rd_check(A_TBL_ADDR, 32'h0012);
    tbl_mute[1] = 1'b0;
    rd_check(A_TBL_DATA, tbl_mem[1][1][14'h0012]);

    // Tables not built
    for (int id = 4; id < 8; id++) begin
      if (id == TBL_TST || id == TBL_STG) continue;
      wr(A_TBL_SEL, 32'(id));
      wr(A_TBL_ADDR, 32'h0040);
      count = tbl_total();
      apb(1'b1, A_TBL_DATA, $urandom, 4'hF, data, err, waits);
      check($sformatf("id %0d write error", id), 32'(err), 1);
      check($sformatf("id %0d write waits", id), waits, 0);
      apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
      check($sformatf("id %0d read error", id), 32'(err), 1);
      check($sformatf("id %0d read waits", id), waits, 0);
      check($sformatf("id %0d read data", id), data, 0);
      check($sformatf("id %0d not forwarded", id), tbl_total(), count);
      rd_check(A_TBL_ADDR, 32'h0042);
    end

    // Address carries
    wr(A_TBL_SEL, 0);
    wr(A_TBL_ADDR, 32'h000F);
    wr(A_TBL_DATA, 32'h1);
    check("carry address used", 32'(tbl_last.addr), 32'h000F);
    rd_check(A_TBL_ADDR, 32'h0010);
    wr(A_TBL_ADDR, 32'h07FF);
    wr(A_TBL_DATA, 32'h2);
    rd_check(A_TBL_ADDR, 32'h0800);
    wr(A_TBL_ADDR, 32'h3FFF);
    wr(A_TBL_DATA, 32'h3);
    rd_check(A_TBL_ADDR, 32'h0000);

    // Streams
    wr(A_TBL_ADDR, 32'h0100);
    for (int idx = 0; idx < 16; idx++) wr(A_TBL_DATA, 32'hCAFE_0000 + idx);
    rd_check(A_TBL_ADDR, 32'h0110);
    wr(A_TBL_ADDR, 32'h0100);
    for (int idx = 0; idx < 16; idx++) rd_check(A_TBL_DATA, 32'hCAFE_0000 + idx);

    // Bank selection across TABLE_SWAP
    wr(A_CTRL, 1);
    ing_run = 1'b0;
    set_mode(32'h0002_0508, 32'h0001_0002);
    command(CMD_COMMIT | CMD_SWAP, 4'd0);
    rd_check(A_ACTIVE0, 32'h8002_0508);
    rd_check(A_STATUS, ST_MODE_BUSY, ST_MODE_BUSY);
    for (int id = 0; id < 3; id++) begin
      wr(A_TBL_SEL, 32'(id));
      wr(A_TBL_ADDR, 32'h0020);
      count = tbl_total();
      apb(1'b1, A_TBL_DATA, $urandom, 4'hF, data, err, waits);
      check($sformatf("in-flight write %0d error", id), 32'(err), 1);
      check($sformatf("in-flight write %0d waits", id), waits, 0);
      apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
      check($sformatf("in-flight read %0d error", id), 32'(err), 1);
      check($sformatf("in-flight %0d not forwarded", id), tbl_total(), count);
      rd_check(A_TBL_ADDR, 32'h0022);
    end
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
    wr(A_TBL_SEL, 3);
    wr(A_TBL_DATA, 32'h0101_0202);
    check("weight bank while requested", 32'(tbl_last.bank), 0);
    ing_run = 1'b1;
    settle();
    rd_check(A_ACTIVE0, 32'h8002_0508);
    wr(A_TBL_SEL, 0);
    wr(A_TBL_DATA, 32'h0);
    check("bank after swap", 32'(tbl_last.bank), 0);

    set_mode(32'h0001_0404, 32'h0001_0001);
    command(CMD_COMMIT, 4'd0);
    settle();
    rd_check(A_ACTIVE0, 32'h8001_0404);
    wr(A_TBL_DATA, 32'h0);
    check("bank after commit without swap", 32'(tbl_last.bank), 0);

    command(CMD_PREPARE | CMD_SWAP, 4'd0);
    command(CMD_COMMIT, 4'd0);
    settle();
    rd_check(A_ACTIVE0, 32'h8001_0404);

    command(CMD_PREPARE, 4'd0);
    command(CMD_COMMIT | CMD_SWAP, 4'd0);
    settle();
    rd_check(A_ACTIVE0, 32'h0001_0404);
    wr(A_TBL_DATA, 32'h0);
    check("bank after second swap", 32'(tbl_last.bank), 1);

    // Weight table between PREPARE and LAYOUT_READY
    layout_delay = 40;
    command(CMD_PREPARE, 4'd0);
    rd_check(A_STATUS, 0, ST_LAYOUT_READY);
    wr(A_TBL_SEL, 3);
    count = tbl_total();
    apb(1'b1, A_TBL_DATA, 32'h1234, 4'hF, data, err, waits);
    check("weight write before layout ready", 32'(err), 1);
    check("weight write before layout waits", waits, 0);
    check("weight write not forwarded", tbl_total(), count);
    apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
    check("weight read before layout ready", 32'(err), 0);
    check("weight read data", data, 0);
    check("weight read forwarded", tbl_total(), count + 1);
    wr(A_TBL_SEL, 1);
    wr(A_TBL_DATA, 32'h5678);
    check("prototype while prepared", tbl_total(), count + 2);
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
    wr(A_TBL_SEL, 3);
    wr(A_TBL_DATA, 32'h1234);
    check("weight write after layout ready", tbl_total(), count + 3);
    soft_reset();
    layout_delay = 6;
  endtask

  // MODE CHANGE HANDSHAKES
  task automatic check_mode(input string what, input ib_mode_t seen, input logic [31:0] mode0,
                            input logic [31:0] mode1, input bit tbl_sel);
    check({what, " mode0"}, mode0_of(seen), (mode0 & 32'h010F_071F) | {tbl_sel, 31'd0});
    check({what, " mode1"}, mode1_of(seen), mode1 & 32'h1FFF_1FFF);
  endtask

  task automatic test_mode();
    logic [31:0] mode_a0 = 32'h0003_0606;  // N 6, K 64, M 3
    logic [31:0] mode_a1 = 32'h0005_0002;  // P 2, R 5
    logic [31:0] mode_b0 = 32'h0008_0410;  // N 16, K 16, M 8
    logic [31:0] mode_b1 = 32'h0001_0008;
    logic [31:0] mode_c0 = 32'h0001_0702;
    logic [31:0] mode_c1 = 32'h0001_0001;
    logic [31:0] data;
    int prepares;
    int commits;
    int acks;
    int stamps;
    int rise;

    wr(A_CTRL, 1);
    check("hold after enable", 32'(ctrl_dp_hold), 0);

    // Prepare
    prepares = prepare_pulses;
    set_mode(mode_a0, mode_a1);
    command(CMD_PREPARE, 4'd0);
    check("prepare pulse", prepare_pulses, prepares + 1);
    rd_check(A_STATUS, ST_PREPARED, ST_PREPARED | ST_MODE_BUSY);
    check_mode("layout while prepared", ctrl_wst_layout, mode_a0, mode_a1, 1'b0);
    rd_check(A_ACTIVE0, RESET_MODE0);
    rd_check(A_ACTIVE1, RESET_MODE1);
    check_mode("entry in use", ctrl_mode[ing_ctrl_gen], RESET_MODE0, RESET_MODE1, 1'b0);
    check("no mode request while prepared", 32'(ctrl_ing_mode_req), 0);

    command(CMD_PREPARE, 4'd11);
    rd_check(A_IRQ_STATUS, 32'h1, 32'h1);
    wr(A_IRQ_STATUS, 32'h3F);
    rd_check(A_STATUS, ST_PREPARED, ST_PREPARED);
    check("no prepare on refusal", prepare_pulses, prepares + 1);

    // A weight commit waits for the mode
    commits = commit_pulses;
    acks = commit_acks;
    rise = commit_req_rise;
    wr(A_WCOMMIT, 32'h05);
    idle(2);
    check("commit pulse", commit_pulses, commits + 1);
    check("commit mask", 32'(commit_last_mask), 32'h05);
    idle(3 * frame_len);
    check("commit request held back", commit_req_rise, rise);
    check("no commit stamped while prepared", commit_acks, acks);

    // Commit
    ing_hold_req = 1'b1;
    command(CMD_COMMIT, 4'd0);
    check("no prepare pulse after prepare", prepare_pulses, prepares + 1);
    check("mode request", 32'(ctrl_ing_mode_req), 1);
    check("commit request", 32'(ctrl_ing_commit_req), 1);
    check("requests rise together", mode_req_rise, commit_req_rise);
    check_mode("new entry", ctrl_mode[!ing_ctrl_gen], mode_a0, mode_a1, 1'b0);
    check_mode("old entry", ctrl_mode[ing_ctrl_gen], RESET_MODE0, RESET_MODE1, 1'b0);
    rd_check(A_ACTIVE0, mode_a0);
    rd_check(A_ACTIVE1, mode_a1);
    rd_check(A_STATUS, ST_MODE_BUSY | ST_PREPARED, ST_MODE_BUSY | ST_PREPARED | ST_GEN);
    check_mode("layout while requested", ctrl_wst_layout, mode_a0, mode_a1, 1'b0);

    // Busy refusal, and the shadow is locked while requested
    command(CMD_COMMIT, 4'd11);
    command(CMD_PREPARE, 4'd11);
    wr_err(A_MODE0, 32'h0003_0601, 4'hF);
    wr_err(A_MODE1, mode_b1, 4'h3);
    rd_check(A_MODE0, mode_a0);
    rd_check(A_MODE1, mode_a1);
    command(CMD_COMMIT, 4'd11);
    idle(50);
    check("mode request held", 32'(ctrl_ing_mode_req), 1);
    check("commit request held", 32'(ctrl_ing_commit_req), 1);
    check("no prepare on busy", prepare_pulses, prepares + 1);
    wr(A_IRQ_STATUS, 32'h3F);

    // Ingress takes the mode and the commit at one frame
    acks = mode_acks;
    stamps = commit_acks;
    ing_hold_req = 1'b0;
    while (mode_acks == acks) @(posedge clk);
    check("commit rides the first frame", commit_acks, stamps + 1);
    @(negedge clk);
    check("mode request drops", 32'(ctrl_ing_mode_req), 0);
    check("commit request drops", 32'(ctrl_ing_commit_req), 0);
    rd_check(A_STATUS, ST_MODE_BUSY | ST_GEN | ST_LAYOUT_READY,
             ST_MODE_BUSY | ST_PREPARED | ST_GEN | ST_LAYOUT_READY);
    rd_check(A_IRQ_STATUS, 32'h08, 32'h08);
    command(CMD_COMMIT, 4'd11);

    // Old frames leaving the egress do not end the change
    do @(negedge clk); while (!(egr_ctrl_sof && !egr_ctrl_gen));
    rd_check(A_STATUS, ST_MODE_BUSY, ST_MODE_BUSY);
    command(CMD_PREPARE, 4'd11);
    poll(A_STATUS, 0, ST_MODE_BUSY);
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
    rd_check(A_IRQ_STATUS, 32'h10, 32'h10);
    rd_check(A_WSTATUS, 32'h0005_0500);
    rd_check(A_ACTIVE0, mode_a0);
    check_mode("active entry", ctrl_mode[ing_ctrl_gen], mode_a0, mode_a1, 1'b0);
    check_mode("layout after change", ctrl_wst_layout, mode_a0, mode_a1, 1'b0);

    // COMMIT without PREPARE drops a pending commit
    ing_run = 1'b0;
    wr(A_WCOMMIT, 32'h02);
    idle(2);
    check("commit request when idle", 32'(ctrl_ing_commit_req), 1);
    prepares = prepare_pulses;
    stamps   = commit_acks;
    set_mode(mode_b0, mode_b1);
    command(CMD_COMMIT, 4'd0);
    // The withdrawn request can still be acked for three clocks.
    idle(3);
    check("prepare pulse with commit", prepare_pulses, prepares + 1);
    check("pending commit dropped", 32'(ctrl_ing_commit_req), 0);
    check("mode requested", 32'(ctrl_ing_mode_req), 1);
    check_mode("layout on commit", ctrl_wst_layout, mode_b0, mode_b1, 1'b0);

    // A commit written while requested rides the first frame too
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
    wr(A_WCOMMIT, 32'h40);
    idle(2);
    check("commit request while requested", 32'(ctrl_ing_commit_req), 1);
    acks = mode_acks;
    ing_run = 1'b1;
    while (mode_acks == acks) @(posedge clk);
    check("late commit rides the first frame", commit_acks, stamps + 1);
    settle();
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
    rd_check(A_ACTIVE0, mode_b0);
    rd_check(A_ACTIVE1, mode_b1);
    check_mode("entry after second change", ctrl_mode[ing_ctrl_gen], mode_b0, mode_b1, 1'b0);
    rd_check(A_STATUS, 0, ST_GEN);

    // Effective masks hold while a commit is in flight
    ing_run = 1'b0;
    rd_check(A_EFFECTIVE, 32'hFF00);
    wr(A_WCOMMIT, 32'h80);
    wr(A_FREEZE, 32'h0F);
    wr(A_OVERRIDE, 32'hF0);
    idle(10);
    rd_check(A_EFFECTIVE, 32'hFF00);
    check("held freeze", 32'(ctrl_wst_freeze), 0);
    ing_run = 1'b1;
    poll(A_EFFECTIVE, 32'hF00F, 32'hFFFF);
    check("freeze follows", 32'(ctrl_wst_freeze), 32'h0F);
    check("override follows", 32'(ctrl_wst_override), 32'hF0);

    // A stamped commit holds the masks even with no beam ready
    acks = commit_acks;
    wr(A_WCOMMIT, 32'h01);
    while (commit_acks == acks) @(posedge clk);
    wr(A_FREEZE, 32'h33);
    idle(2);
    rd_check(A_EFFECTIVE, 32'hF00F);
    poll(A_EFFECTIVE, 32'hF033, 32'hFFFF);

    // A frozen ready beam does not hold the masks
    wr(A_WCOMMIT, 32'h01);
    poll(A_IRQ_STATUS, 32'h10, 32'h10);
    wr(A_IRQ_STATUS, 32'h10);
    poll(A_IRQ_STATUS, 32'h10, 32'h10);
    rd_check(A_WSTATUS, 32'h01, 32'h01);
    wr(A_FREEZE, 32'h00);
    poll(A_EFFECTIVE, 32'hF000, 32'hFFFF);
    wr(A_WCOMMIT, 32'h01);
    poll(A_WSTATUS, 32'h0000_0100, 32'h0001_01FF);

    // A stamped commit in flight keeps LAYOUT_READY low after PREPARE, and
    // the store is not prepared until the stamped frame has reached it
    layout_delay = 1;
    acks = commit_acks;
    wr(A_WCOMMIT, 32'h02);
    while (commit_acks == acks) @(posedge clk);
    stamps = seen_pulses;
    command(CMD_PREPARE, 4'd0);
    rd_check(A_STATUS, 0, ST_LAYOUT_READY);
    check("store prepare held", 32'(wst_ctrl_layout_ready), 0);
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
    check("ready after the stamped commit", seen_pulses, stamps + 1);

    // COMMIT with PREPARE prepares again and drops waiting commits
    wr(A_WCOMMIT, 32'h04);
    prepares = prepare_pulses;
    ing_hold_req = 1'b1;
    command(CMD_COMMIT | CMD_PREPARE, 4'd0);
    check("prepare pulse again", prepare_pulses, prepares + 1);
    check("waiting commit dropped", 32'(ctrl_ing_commit_req), 0);
    check("mode requested again", 32'(ctrl_ing_mode_req), 1);
    ing_hold_req = 1'b0;
    settle();
    layout_delay = 6;

    // A commit written in the clock its predecessor is taken
    ing_hold_req = 1'b1;
    wr(A_WCOMMIT, 32'h01);
    do @(negedge clk); while (frame_timer != frame_len - 2);
    ing_hold_req = 1'b0;
    acks = commit_acks;
    wr(A_WCOMMIT, 32'h08);
    check("first commit taken with the write", commit_acks, acks + 1);
    while (commit_acks == acks + 1) @(posedge clk);
    check("second commit taken", commit_acks, acks + 2);
    poll(A_WSTATUS, 32'h0000_0800, 32'h0000_08FF);

    // Soft reset from the prepared state
    set_mode(mode_c0, mode_c1);
    command(CMD_PREPARE, 4'd0);
    check_mode("layout prepared", ctrl_wst_layout, mode_c0, mode_c1, 1'b0);
    soft_reset();
    rd_check(A_STATUS, 0, ST_PREPARED | ST_MODE_BUSY);
    idle(2);
    check_mode("layout after soft reset", ctrl_wst_layout, mode_b0, mode_b1, 1'b0);
    rd_check(A_ACTIVE0, mode_b0);
    command(CMD_COMMIT, 4'd0);
    settle();
    rd_check(A_ACTIVE0, mode_c0);
    rd(A_WSTATUS, data);
    check("WSTATUS mirrors", data, {8'd0, wst_ctrl_gen, wst_ctrl_valid, wst_ctrl_ready});

    // A change committed before the layout was ready ends the wait
    layout_delay = 400;
    set_mode(mode_a0, mode_a1);
    command(CMD_PREPARE, 4'd0);
    command(CMD_COMMIT, 4'd0);
    rd_check(A_STATUS, 0, ST_LAYOUT_READY);
    settle();
    rd_check(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
    check("store layout still low", 32'(wst_ctrl_layout_ready), 0);
    wr(A_TBL_SEL, 3);
    rd_check(A_TBL_DATA, 0);
    layout_delay = 6;
  endtask

  // LEGALITY RULES
  task automatic test_legal();
    int fd;
    logic [31:0] mode0;
    logic [31:0] mode1;
    int reason;
    int index = 0;
    logic [31:0] active0;
    logic [31:0] active1;

    wr(A_CTRL, 1);
    frame_len = 12;
    fd = $fopen({build, "/legal.txt"}, "r");
    if (fd == 0) begin
      fail("legal.txt missing");
      return;
    end
    rd(A_ACTIVE0, active0);
    rd(A_ACTIVE1, active1);
    while ($fscanf(
        fd, "%h %h %d", mode0, mode1, reason
    ) == 3) begin
      bit use_commit = (index % 4) == 3;
      set_mode(mode0, mode1);
      command(use_commit ? CMD_COMMIT : CMD_PREPARE, 4'(reason));
      rd_check(A_IRQ_STATUS, (reason != 0) ? 32'h1 : 32'h0, 32'h1);
      wr(A_IRQ_STATUS, 32'h1);
      if (reason != 0) begin
        rd_check(A_STATUS, 0, ST_PREPARED | ST_MODE_BUSY);
      end else if (use_commit) begin
        settle();
        active0 = mode0 & 32'h010F_071F;
        active1 = mode1 & 32'h1FFF_1FFF;
      end else begin
        rd_check(A_STATUS, ST_PREPARED, ST_PREPARED | ST_MODE_BUSY);
        idle(1);
        check_mode($sformatf("vector %0d layout", index), ctrl_wst_layout, mode0, mode1, 1'b0);
        if (index % 2 == 0) begin
          soft_reset();
        end else begin
          command(CMD_COMMIT, 4'd0);
          settle();
          active0 = mode0 & 32'h010F_071F;
          active1 = mode1 & 32'h1FFF_1FFF;
        end
      end
      rd_check(A_ACTIVE0, active0);
      rd_check(A_ACTIVE1, active1);
      index++;
    end
    $fclose(fd);
    if (index < 400) fail($sformatf("only %0d legality vectors", index));
    $display("legality vectors: %0d", index);
  endtask

  // INTERRUPTS AND COUNTERS
  int sync_count = 0;
  int drop_count[4] = '{0, 0, 0, 0};

  always @(posedge clk) begin
    if (rst_n) begin
      if (ing_ctrl_sync_err) sync_count <= sync_count + 1;
      for (int lane = 0; lane < 4; lane++) begin
        if (egr_ctrl_drop[lane]) drop_count[lane] <= drop_count[lane] + 1;
      end
    end
  end

  task automatic pulse_sync(input int count);
    repeat (count) begin
      @(negedge clk);
      ing_ctrl_sync_err = 1'b1;
      @(negedge clk);
      ing_ctrl_sync_err = 1'b0;
    end
  endtask

  task automatic test_irq_counters();
    int frames_base = frames_in;
    int sofs_base = sofs_out;
    int sync_base = sync_count;
    int drop_base[4] = drop_count;

    // Counting
    wr(A_CTRL, 1);
    frame_len = 10;
    for (int step = 0; step < 600; step++) begin
      @(negedge clk);
      ing_ctrl_sync_err = ($urandom % 3) == 0;
      egr_ctrl_drop = 4'($urandom);
    end
    @(negedge clk);
    ing_ctrl_sync_err = 1'b0;
    egr_ctrl_drop = '0;
    ing_run = 1'b0;
    idle(EGR_LAT + 4);
    rd_check(A_SYNC_ERR_CNT, sync_count - sync_base);
    rd_check(A_IN_FRAME_CNT, frames_in - frames_base);
    rd_check(A_OUT_FRAME_CNT, sofs_out - sofs_base);
    for (int lane = 0; lane < 4; lane++) begin
      rd_check(A_DROP_CNT + 16'(4 * lane), drop_count[lane] - drop_base[lane]);
    end
    if (frames_in - frames_base < 50 || sofs_out - sofs_base < 50 || sync_count - sync_base < 100)
      fail("too few events counted");
    rd_check(A_IRQ_STATUS, 32'h06);
    check("irq masked", 32'(irq), 0);

    // A read does not clear
    rd_check(A_SYNC_ERR_CNT, sync_count - sync_base);
    rd_check(A_DROP_CNT + 16'h4, drop_count[1] - drop_base[1]);

    // Any write clears, whatever the strobes
    begin
      logic [31:0] rdata;
      bit err;
      int waits;
      apb(1'b1, A_SYNC_ERR_CNT, 32'h1234, 4'h0, rdata, err, waits);
      check("counter clear error", 32'(err), 0);
    end
    rd_check(A_SYNC_ERR_CNT, 0);
    for (int step = 0; step < 5; step++) begin
      @(negedge clk);
      egr_ctrl_drop = 4'b0110;
      @(negedge clk);
      egr_ctrl_drop = 4'b0000;
    end
    wr(A_DROP_CNT + 16'h8, 32'hFFFF_FFFF);
    rd_check(A_DROP_CNT + 16'h8, 0);
    rd_check(A_DROP_CNT + 16'h4, drop_count[1] - drop_base[1]);
    rd_check(A_DROP_CNT + 16'h0, drop_count[0] - drop_base[0]);
    rd_check(A_OUT_FRAME_CNT, sofs_out - sofs_base);

    // An event in the clearing clock is counted
    sync_at_setup = 1'b1;
    wr(A_SYNC_ERR_CNT, 0);
    rd_check(A_SYNC_ERR_CNT, 1);

    // Saturation
    @(negedge clk);
    dut.u_regs.cnt_q[0] = 32'hFFFF_FFFD;
    dut.u_regs.cnt_q[6] = 32'hFFFF_FFFE;
    pulse_sync(5);
    repeat (3) begin
      @(negedge clk);
      egr_ctrl_drop = 4'h8;
      @(negedge clk);
      egr_ctrl_drop = 4'h0;
    end
    rd_check(A_SYNC_ERR_CNT, 32'hFFFF_FFFF);
    rd_check(A_DROP_CNT + 16'hC, 32'hFFFF_FFFF);
    pulse_sync(1);
    rd_check(A_SYNC_ERR_CNT, 32'hFFFF_FFFF);
    wr(A_SYNC_ERR_CNT, 0);
    rd_check(A_SYNC_ERR_CNT, 0);
    pulse_sync(1);
    rd_check(A_SYNC_ERR_CNT, 1);

    // W1C honours pstrb
    begin
      logic [31:0] rdata;
      bit err;
      int waits;
      apb(1'b1, A_IRQ_STATUS, 32'h3F, 4'hE, rdata, err, waits);
    end
    rd_check(A_IRQ_STATUS, 32'h06);
    wr(A_IRQ_STATUS, 32'h02);
    rd_check(A_IRQ_STATUS, 32'h04);
    wr(A_IRQ_STATUS, 32'h3F);
    rd_check(A_IRQ_STATUS, 32'h00);

    // Level, enable and the register stage
    pulse_sync(1);
    rd_check(A_IRQ_STATUS, 32'h02);
    check("irq with enable clear", 32'(irq), 0);
    wr(A_IRQ_ENABLE, 32'h02);
    check("irq in the write clock", 32'(host_irq), 0);
    check("irq after enable", 32'(irq), 1);
    wr(A_IRQ_ENABLE, 32'h3D);
    check("irq in the second write clock", 32'(host_irq), 1);
    check("irq after other enables", 32'(irq), 0);
    wr(A_IRQ_ENABLE, 32'h3F);
    idle(2);
    check("irq all enabled", 32'(irq), 1);
    sync_at_setup = 1'b1;
    wr(A_IRQ_STATUS, 32'h02);
    rd_check(A_IRQ_STATUS, 32'h02);
    idle(2);
    check("irq kept by new event", 32'(irq), 1);
    wr(A_IRQ_STATUS, 32'h02);
    check("irq in the clearing clock", 32'(host_irq), 1);
    check("irq after clear", 32'(irq), 0);

    // Every source
    for (int lane = 0; lane < 4; lane++) begin
      @(negedge clk);
      egr_ctrl_drop = 4'(1 << lane);
      @(negedge clk);
      egr_ctrl_drop = '0;
      rd_check(A_IRQ_STATUS, 32'h04);
      wr(A_IRQ_STATUS, 32'h04);
    end
    set_mode(32'h0001_0401, RESET_MODE1);
    command(CMD_PREPARE, 4'd1);
    rd_check(A_IRQ_STATUS, 32'h01);
    wr(A_IRQ_STATUS, 32'h01);
    set_mode(RESET_MODE0, RESET_MODE1);
    ing_run = 1'b1;
    command(CMD_COMMIT, 4'd0);
    poll(A_IRQ_STATUS, 32'h08, 32'h08);
    settle();
    rd_check(A_IRQ_STATUS, 32'h08);
    wr(A_IRQ_STATUS, 32'h08);
    wr(A_WCOMMIT, 32'h01);
    poll(A_IRQ_STATUS, 32'h10, 32'h10);
    rd_check(A_IRQ_STATUS, 32'h10);
    wr(A_IRQ_STATUS, 32'h10);
    soft_reset();
    rd_check(A_IRQ_STATUS, 32'h20);
    idle(2);
    check("irq for soft reset", 32'(irq), 1);
    wr(A_IRQ_STATUS, 32'h20);
    idle(2);
    check("irq idle", 32'(irq), 0);
  endtask

  // SOFT RESET AND ENABLE
  task automatic test_srst();
    int clears;
    logic [31:0] mode_a0 = 32'h0002_0508;
    logic [31:0] mode_a1 = 32'h0003_0002;

    rd_check(A_CTRL, 0);
    check("hold out of reset", 32'(ctrl_dp_hold), 1);
    wr(A_CTRL, 1);
    check("hold after enable", 32'(ctrl_dp_hold), 0);

    // Pending requests
    quiet_delay = 20;
    ing_run = 1'b0;
    set_mode(mode_a0, mode_a1);
    command(CMD_COMMIT, 4'd0);
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
    wr(A_WCOMMIT, 32'h03);
    idle(2);
    check("mode request pending", 32'(ctrl_ing_mode_req), 1);
    check("commit request pending", 32'(ctrl_ing_commit_req), 1);
    wr(A_TBL_ADDR, 32'h0123);
    wr(A_FREEZE, 32'h11);
    wr(A_IRQ_ENABLE, 32'h20);

    // Soft reset
    clears = clear_pulses;
    wr(A_CTRL, 3);
    check("hold at once", 32'(ctrl_dp_hold), 1);
    rd_check(A_STATUS, ST_SRST_BUSY, ST_SRST_BUSY);
    rd_check(A_CTRL, 3);
    check("no clear before quiet", clear_pulses, clears);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    check("one clear", clear_pulses, clears + 1);
    check("clear waits for quiet", clear_cycle - hold_rise_cycle, quiet_delay + 1);
    check("clear after quiet", clear_cycle - quiet_rise_cycle, 1);
    rd_check(A_CTRL, 1);
    check("hold drops with enable", 32'(ctrl_dp_hold), 0);
    check("mode request dropped", 32'(ctrl_ing_mode_req), 0);
    check("commit request dropped", 32'(ctrl_ing_commit_req), 0);
    rd_check(A_STATUS, 0, ST_MODE_BUSY | ST_PREPARED);
    rd_check(A_IRQ_STATUS, 32'h20);
    rd_check(A_ACTIVE0, RESET_MODE0);
    rd_check(A_MODE0, mode_a0);
    rd_check(A_TBL_ADDR, 32'h0123);
    rd_check(A_FREEZE, 32'h11);
    check("irq after soft reset", 32'(irq), 1);
    wr(A_IRQ_STATUS, 32'h3F);
    ing_run = 1'b1;
    idle(100);
    check("dropped mode never taken", 32'(ing_ctrl_gen), 0);
    command(CMD_COMMIT, 4'd0);
    settle();
    rd_check(A_ACTIVE0, mode_a0);

    // Clearing ENABLE runs the same sequence and keeps hold
    clears = clear_pulses;
    wr(A_CTRL, 0);
    check("hold on disable", 32'(ctrl_dp_hold), 1);
    rd_check(A_CTRL, 2);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    check("clear on disable", clear_pulses, clears + 1);
    rd_check(A_CTRL, 0);
    idle(5);
    check("hold while disabled", 32'(ctrl_dp_hold), 1);
    rd_check(A_IRQ_STATUS, 32'h20, 32'h20);
    wr(A_IRQ_STATUS, 32'h3F);

    // No sequence when ENABLE stays 0, none when it is set
    wr(A_CTRL, 0);
    rd_check(A_STATUS, 0, ST_SRST_BUSY);
    idle(40);
    check("no clear on repeated disable", clear_pulses, clears + 1);
    wr(A_CTRL, 1);
    check("hold drops on enable", 32'(ctrl_dp_hold), 0);
    idle(40);
    check("no clear on enable", clear_pulses, clears + 1);

    // Soft reset while disabled
    wr(A_CTRL, 0);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    wr(A_CTRL, 2);
    rd_check(A_CTRL, 2);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    check("clears while disabled", clear_pulses, clears + 3);
    check("hold after soft reset while disabled", 32'(ctrl_dp_hold), 1);

    // Commands refused while the sequence runs, a failing rule first
    quiet_delay = 60;
    wr(A_CTRL, 3);
    set_mode(32'h0001_0401, RESET_MODE1);
    command(CMD_COMMIT, 4'd1);
    set_mode(RESET_MODE0, RESET_MODE1);
    command(CMD_PREPARE, 4'd11);
    command(CMD_COMMIT, 4'd11);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    command(CMD_PREPARE, 4'd0);
    soft_reset();
    rd_check(A_STATUS, 0, ST_PREPARED);

    // Quiet already high when hold rises
    quiet_delay = 0;
    clears = clear_pulses;
    wr(A_CTRL, 3);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    check("clear with early quiet", clear_pulses, clears + 1);
    check("clear two clocks into hold", clear_cycle - hold_rise_cycle, 2);
  endtask

  // FIRST CLOCK AFTER RESET
  task automatic first_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              output logic [31:0] rdata, output bit err, output int waits);
    // Reset ends at this negedge and the setup phase starts with it.
    @(negedge clk);
    rst_n = 1'b1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    waits = 0;
    while (!apb_pready && waits < 20) begin
      @(negedge clk);
      waits++;
    end
    rdata = apb_prdata;
    err   = apb_pslverr;
    @(posedge clk);
    #0.2;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic test_first_clock();
    logic [31:0] data;
    bit err;
    int waits;

    // Read and write in the first clock
    rst_n = 1'b0;
    idle(3);
    first_access(1'b0, A_ID, '0, data, err, waits);
    check("first read data", data, 32'h4942_4D56);
    check("first read waits", waits, 0);
    check("first read error", 32'(err), 0);
    rst_n = 1'b0;
    idle(3);
    first_access(1'b1, A_MODE0, 32'h0002_0508, data, err, waits);
    check("first write waits", waits, 0);
    check("first write error", 32'(err), 0);
    rd_check(A_MODE0, 32'h0002_0508);

    // An access phase held through reset is answered after it
    @(negedge clk);
    rst_n = 1'b0;
    apb_psel = 1'b1;
    apb_pwrite = 1'b0;
    apb_paddr = A_VERSION;
    @(negedge clk);
    apb_penable = 1'b1;
    for (int step = 0; step < 4; step++) begin
      check("pready in reset", 32'(apb_pready), 0);
      check("aborts in reset", 32'({ctrl_slv_abort, ctrl_wst_abort, ctrl_job_clear}), 0);
      @(negedge clk);
    end
    rst_n = 1'b1;
    check("aborts in the first clock", 32'({ctrl_slv_abort, ctrl_wst_abort, ctrl_job_clear}), 0);
    waits = 0;
    while (!apb_pready && waits < 20) begin
      @(negedge clk);
      waits++;
    end
    check("held access waits", waits, 1);
    check("held access data", apb_prdata, 32'h0001_0000);
    @(posedge clk);
    #0.2;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    rd_check(A_MODE0, RESET_MODE0);

    // Reset in mid-traffic
    wr(A_CTRL, 1);
    ing_run = 1'b0;
    set_mode(32'h0002_0508, 32'h0001_0002);
    command(CMD_COMMIT, 4'd0);
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
    wr(A_TBL_SEL, 3);
    wr(A_TBL_ADDR, 32'h0077);
    tbl_mute[3] = 1'b1;
    @(negedge clk);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = A_TBL_DATA;
    apb_pwdata = 32'h1;
    apb_pstrb  = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    idle(3);
    @(negedge clk);
    check("table request before reset", 32'(ctrl_tbl_req.wr), 1);
    rst_n = 1'b0;
    #0.2;
    check("pready in mid-traffic reset", 32'(apb_pready), 0);
    check("table request in reset", 32'(ctrl_tbl_req.wr), 0);
    check("mode request in reset", 32'(ctrl_ing_mode_req), 0);
    check("hold in reset", 32'(ctrl_dp_hold), 1);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    tbl_mute[3] = 1'b0;
    idle(3);
    first_access(1'b0, A_TBL_ADDR, '0, data, err, waits);
    check("TBL_ADDR after reset", data, 0);
    check("access after mid-traffic reset waits", waits, 0);
    rd_check(A_MODE0, RESET_MODE0);
    rd_check(A_ACTIVE0, RESET_MODE0);
    rd_check(A_STATUS, 32'h10);
    check_mode("entry 0 after reset", ctrl_mode[0], RESET_MODE0, RESET_MODE1, 1'b0);
    check_mode("entry 1 after reset", ctrl_mode[1], RESET_MODE0, RESET_MODE1, 1'b0);
  endtask

  // COMMAND IN THE FIRST CLOCK
  task automatic test_first_cmd();
    logic [31:0] data;
    logic [31:0] status;
    bit first_err;
    bit err;
    int waits;

    rst_n = 1'b0;
    idle(3);
    first_access(1'b1, A_MODE_CMD, CMD_COMMIT, data, first_err, waits);
    check("first MODE_CMD waits", waits, 2);
    rd(A_MODE_STATUS, status);

    // The same command well after reset ends alike
    rst_n = 1'b0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    idle(10);
    apb(1'b1, A_MODE_CMD, CMD_COMMIT, 4'hF, data, err, waits);
    check("later MODE_CMD waits", waits, 2);
    check("first MODE_CMD error", 32'(first_err), 32'(err));
    rd_check(A_MODE_STATUS, status);
  endtask

  // TRAINING REGISTERS
  int skip_count = 0;
  int row_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (trn_ctrl_skip) skip_count <= skip_count + 1;
      row_count <= row_count + $countones(sgr_ctrl_row);
    end
  end

  task automatic drive_train(input bit skip, input logic [CHAINS-1:0] rows);
    @(negedge clk);
    trn_ctrl_skip = skip;
    sgr_ctrl_row  = rows;
  endtask

  task automatic test_counts();
    int fd;
    int which;
    logic [31:0] preset;
    logic [31:0] expected;
    string pattern;
    int cases = 0;
    logic [15:0] addr;
    int step;

    fd = $fopen({build, "/counts.txt"}, "r");
    if (fd == 0) begin
      fail("counts.txt missing");
      return;
    end
    while ($fscanf(
        fd, "%d %h %h %s", which, preset, expected, pattern
    ) == 4) begin
      addr = (which == 0) ? A_TRAIN_SKIP_CNT : A_TRAIN_ROW_CNT;
      @(negedge clk);
      if (which == 0) dut.u_regs.cnt_q[CNT_TRAIN_SKIP] = preset;
      else dut.u_regs.cnt_q[CNT_TRAIN_ROW] = preset;
      for (int idx = 0; idx < pattern.len(); idx++) begin
        step = pattern.substr(idx, idx).atohex();
        if (which == 0) drive_train(step[0], '0);
        else drive_train(1'b0, CHAINS'(step));
      end
      drive_train(1'b0, '0);
      rd_check(addr, expected);
      cases++;
    end
    $fclose(fd);
    if (cases < 20) fail($sformatf("only %0d counter cases", cases));
  endtask

  task automatic test_addresses();
    int fd;
    int sel;
    logic [31:0] start;
    logic [31:0] expected;
    logic [31:0] data;
    bit err;
    int waits;
    int count;
    int cases = 0;

    fd = $fopen({build, "/addr.txt"}, "r");
    if (fd == 0) begin
      fail("addr.txt missing");
      return;
    end
    while ($fscanf(
        fd, "%d %h %h", sel, start, expected
    ) == 3) begin
      wr(A_TBL_SEL, 32'(sel));
      wr(A_TBL_ADDR, start);
      count = tbl_total();
      apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
      check($sformatf("table %0d at %05h forwarded", sel, start), tbl_total(), count + 1);
      check($sformatf("table %0d request address", sel), 32'(tbl_last.addr), start);
      rd_check(A_TBL_ADDR, expected);
      cases++;
    end
    $fclose(fd);
    if (cases < 60) fail($sformatf("only %0d address cases", cases));
  endtask

  task automatic test_train();
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] lambda;
    logic [TBL_AW-1:0] addr;
    logic [3:0] strb;
    bit err;
    int waits;
    int count;
    int clears;
    int skips;
    int rows;

    // TRAIN_EN
    rd_check(A_CTRL, 0);
    check("train enable out of reset", 32'(ctrl_trn_enable), 0);
    wr(A_CTRL, CTRL_ENABLE | CTRL_TRAIN_EN);
    check("train enable follows the write", 32'(ctrl_trn_enable), 1);
    rd_check(A_CTRL, CTRL_ENABLE | CTRL_TRAIN_EN);
    apb(1'b1, A_CTRL, CTRL_ENABLE, 4'hE, data, err, waits);
    check("CTRL without byte 0 error", 32'(err), 0);
    rd_check(A_CTRL, CTRL_ENABLE | CTRL_TRAIN_EN);
    clears = clear_pulses;
    wr(A_CTRL, CTRL_ENABLE);
    check("train enable cleared", 32'(ctrl_trn_enable), 0);
    rd_check(A_STATUS, 0, ST_SRST_BUSY);
    wr(A_CTRL, CTRL_ENABLE | CTRL_TRAIN_EN);
    idle(10);
    check("no drain from TRAIN_EN", clear_pulses, clears);
    check("hold stays low", 32'(ctrl_dp_hold), 0);

    // Soft reset and disable keep TRAIN_EN
    wr(A_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET | CTRL_TRAIN_EN);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    rd_check(A_CTRL, CTRL_ENABLE | CTRL_TRAIN_EN);
    wr(A_CTRL, CTRL_TRAIN_EN);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    rd_check(A_CTRL, CTRL_TRAIN_EN);
    check("train enable while disabled", 32'(ctrl_trn_enable), 1);
    check("drains", clear_pulses, clears + 2);
    wr(A_CTRL, CTRL_ENABLE | CTRL_TRAIN_EN);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // LAMBDA drives the array
    lambda = 32'hFF00;
    check("lambda out of reset", 32'(ctrl_sgr_lambda), lambda);
    for (int round = 0; round < 16; round++) begin
      value = $urandom;
      strb  = (round == 0) ? 4'h0 : 4'($urandom);
      apb(1'b1, A_LAMBDA, value, strb, data, err, waits);
      check("LAMBDA write error", 32'(err), 0);
      lambda = ((lambda & ~strobe_mask(strb)) | (value & strobe_mask(strb))) & 32'hFFFF;
      check("lambda port", 32'(ctrl_sgr_lambda), lambda);
      rd_check(A_LAMBDA, lambda);
    end

    // TRAIN_BUSY
    for (int combo = 0; combo < 4; combo++) begin
      @(negedge clk);
      trn_ctrl_busy = combo[0];
      sgr_tst_idle  = combo[1];
      rd_check(A_STATUS, (combo[0] || !combo[1]) ? ST_TRAIN_BUSY : 0, ST_TRAIN_BUSY);
    end
    @(negedge clk);
    trn_ctrl_busy = 1'b0;

    // Counter saturation against the reference
    test_counts();
    wr(A_TRAIN_SKIP_CNT, 0);
    wr(A_TRAIN_ROW_CNT, 0);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // Random traffic
    skips = skip_count;
    rows  = row_count;
    for (int step = 0; step < 400; step++) begin
      drive_train(($urandom % 5) == 0, CHAINS'($urandom));
    end
    drive_train(1'b0, '0);
    rd_check(A_TRAIN_SKIP_CNT, skip_count - skips);
    rd_check(A_TRAIN_ROW_CNT, row_count - rows);
    if (skip_count - skips < 40 || row_count - rows < 300) fail("too few training events");
    rd_check(A_IRQ_STATUS, 32'h1000);

    // Any write clears, and events in the clearing clock count
    apb(1'b1, A_TRAIN_ROW_CNT, 32'h55, 4'h0, data, err, waits);
    check("row counter clear error", 32'(err), 0);
    rd_check(A_TRAIN_ROW_CNT, 0);
    rd_check(A_TRAIN_SKIP_CNT, skip_count - skips);
    rows_at_setup = '1;
    wr(A_TRAIN_ROW_CNT, 0);
    rd_check(A_TRAIN_ROW_CNT, CHAINS);
    skip_at_setup = 1'b1;
    wr(A_TRAIN_SKIP_CNT, 0);
    rd_check(A_TRAIN_SKIP_CNT, 1);
    drive_train(1'b0, 2'b01);
    drive_train(1'b0, 2'b10);
    drive_train(1'b0, '0);
    rd_check(A_TRAIN_ROW_CNT, CHAINS + 2);

    // TRAIN_SKIP interrupt, its byte lane and its enable
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    rd_check(A_IRQ_STATUS, 0);
    drive_train(1'b1, '0);
    drive_train(1'b0, '0);
    rd_check(A_IRQ_STATUS, 32'h1000);
    idle(2);
    check("irq with TRAIN_SKIP masked", 32'(irq), 0);
    apb(1'b1, A_IRQ_ENABLE, 32'h1000, 4'h1, data, err, waits);
    rd_check(A_IRQ_ENABLE, 0);
    check("irq without byte 1", 32'(irq), 0);
    apb(1'b1, A_IRQ_ENABLE, 32'hFFFF_FFFF, 4'h2, data, err, waits);
    rd_check(A_IRQ_ENABLE, 32'h7F00);
    check("irq with TRAIN_SKIP enabled", 32'(irq), 1);
    apb(1'b1, A_IRQ_STATUS, 32'h1000, 4'h1, data, err, waits);
    rd_check(A_IRQ_STATUS, 32'h1000);
    skip_at_setup = 1'b1;
    wr(A_IRQ_STATUS, 32'h1000);
    rd_check(A_IRQ_STATUS, 32'h1000);
    apb(1'b1, A_IRQ_STATUS, 32'h1000, 4'h2, data, err, waits);
    rd_check(A_IRQ_STATUS, 0);
    check("irq after TRAIN_SKIP clear", 32'(irq), 0);
    wr(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    rd_check(A_IRQ_ENABLE, 32'h7F3F);
    wr(A_IRQ_ENABLE, 0);

    // State table reads at every ack delay
    wr(A_TBL_SEL, TBL_TST);
    rd_check(A_TBL_SEL, TBL_TST);
    for (int delay = 0; delay < 8; delay++) begin
      tbl_delay[TBL_TST] = delay;
      addr = TBL_AW'($urandom);
      addr[TBL_AW-1] = delay[0];
      value = $urandom;
      tbl_mem[TBL_TST][0][addr] = value;
      wr(A_TBL_ADDR, 32'(addr));
      count = tbl_seen[TBL_TST];
      apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
      check($sformatf("state read delay %0d error", delay), 32'(err), 0);
      check($sformatf("state read delay %0d waits", delay), waits, delay + 1);
      check("state read data", data, value);
      check("state request count", tbl_seen[TBL_TST], count + 1);
      check("state request kind", {30'd0, tbl_last.wr, tbl_last.rd}, 32'h1);
      check("state request id", 32'(tbl_last.id), TBL_TST);
      check("state request addr", 32'(tbl_last.addr), 32'(addr));
      rd_check(A_TBL_ADDR, 32'(addr + 1'b1));
    end
    tbl_delay[TBL_TST] = 3;

    // Error answers from the store are passed on
    wr(A_TBL_ADDR, 32'h1_2340);
    tbl_mem[TBL_TST][0][17'h1_2340] = 32'h600D_0001;
    tbl_mem[TBL_TST][0][17'h1_2341] = 32'h600D_0002;
    count = tbl_seen[TBL_TST];
    @(negedge clk);
    sgr_tst_idle = 1'b0;
    apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
    check("state read while training error", 32'(err), 1);
    check("state read while training data", data, 0);
    check("state read while training waits", waits, 4);
    @(negedge clk);
    sgr_tst_idle = 1'b1;
    value = $urandom;
    apb(1'b1, A_TBL_DATA, value, 4'hF, data, err, waits);
    check("state write error", 32'(err), 1);
    check("state write waits", waits, 4);
    check("state write kind", {30'd0, tbl_last.wr, tbl_last.rd}, 32'h2);
    check("state write data", tbl_last.data, value);
    check("state accesses forwarded", tbl_seen[TBL_TST], count + 2);
    check("entry kept after state write", tbl_mem[TBL_TST][0][17'h1_2341], 32'h600D_0002);
    rd_check(A_TBL_ADDR, 32'h1_2342);
    tbl_err_next[TBL_TST] = 1'b1;
    apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
    check("state owner error", 32'(err), 1);
    tbl_mute[TBL_TST] = 1'b1;
    apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
    check("state time-out error", 32'(err), 1);
    check("state time-out waits", waits, 8);
    tbl_mute[TBL_TST] = 1'b0;
    rd_check(A_TBL_ADDR, 32'h1_2344);
    wr(A_TBL_ADDR, 32'h1_2340);
    rd_check(A_TBL_DATA, 32'h600D_0001);

    // A mode change in flight does not block the state table
    ing_run = 1'b0;
    set_mode(32'h0002_0508, 32'h0001_0002);
    command(CMD_COMMIT, 4'd0);
    rd_check(A_STATUS, ST_MODE_BUSY, ST_MODE_BUSY);
    wr(A_TBL_ADDR, 32'h1_2341);
    rd_check(A_TBL_DATA, 32'h600D_0002);
    ing_run = 1'b1;
    settle();
    tbl_delay[TBL_TST] = 1;

    // Address increments against the reference
    test_addresses();
  endtask

  // MODE SHADOW WHILE PREPARED
  task automatic test_shadow();
    logic [31:0] mode_a0 = 32'h0003_0606;
    logic [31:0] mode_a1 = 32'h0005_0002;
    logic [31:0] mode_b0 = 32'h0008_0410;
    logic [31:0] mode_b1 = 32'h0001_0008;
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] expected0;
    logic [31:0] expected1;
    string op;
    int code;
    int fd;
    int acks;
    int steps = 0;
    bit err;
    int waits;

    wr(A_CTRL, CTRL_ENABLE);
    ing_hold_req = 1'b1;

    // Host script from the reference
    fd = $fopen({build, "/shadow.txt"}, "r");
    if (fd == 0) begin
      fail("shadow.txt missing");
      return;
    end
    while ($fscanf(
        fd, "%s", op
    ) == 1) begin
      case (op)
        "w0", "w1": begin
          logic [3:0] strb;
          int expected_err;
          void'($fscanf(fd, "%h %h %d", value, strb, expected_err));
          apb(1'b1, (op == "w0") ? A_MODE0 : A_MODE1, value, strb, data, err, waits);
          check($sformatf("step %0d %s error", steps, op), 32'(err), 32'(expected_err));
        end
        "r0", "r1": begin
          void'($fscanf(fd, "%h", expected0));
          rd_check((op == "r0") ? A_MODE0 : A_MODE1, expected0);
        end
        "cmd": begin
          void'($fscanf(fd, "%h %d", value, code));
          command(value, 4'(code));
        end
        "take": begin
          ing_hold_req = 1'b0;
          settle();
          ing_hold_req = 1'b1;
        end
        "srst":  soft_reset();
        "st": begin
          void'($fscanf(fd, "%d %h %h", code, expected0, expected1));
          rd_check(A_STATUS, (code != 0) ? ST_PREPARED : 0, ST_PREPARED);
          rd_check(A_ACTIVE0, expected0, MODE0_FIELDS);
          rd_check(A_ACTIVE1, expected1);
        end
        default: fail({"shadow.txt step ", op});
      endcase
      steps++;
    end
    $fclose(fd);
    if (steps < 250) fail($sformatf("only %0d shadow steps", steps));
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // Writes are dropped with PSLVERR from PREPARE on
    set_mode(mode_a0, mode_a1);
    command(CMD_PREPARE, 4'd0);
    for (int strobes = 0; strobes < 16; strobes++) begin
      apb(1'b1, A_MODE0, mode_b0, 4'(strobes), data, err, waits);
      check($sformatf("MODE0 strobes %h error", strobes), 32'(err), 1);
      check("MODE0 refusal waits", waits, 0);
      apb(1'b1, A_MODE1, mode_b1, 4'(strobes), data, err, waits);
      check($sformatf("MODE1 strobes %h error", strobes), 32'(err), 1);
    end
    apb(1'b0, A_MODE0, '0, '0, data, err, waits);
    check("MODE0 read while prepared error", 32'(err), 0);
    check("MODE0 kept", data, mode_a0);
    rd_check(A_MODE1, mode_a1);
    rd_check(A_IRQ_STATUS, 0, 32'h1);
    check_mode("prepared layout", ctrl_wst_layout, mode_a0, mode_a1, 1'b0);

    // And while the commit waits for the ingress
    command(CMD_COMMIT, 4'd0);
    wr_err(A_MODE0, mode_b0, 4'hF);
    wr_err(A_MODE1, mode_b1, 4'hF);
    check_mode("committed entry", ctrl_mode[!ing_ctrl_gen], mode_a0, mode_a1, 1'b0);

    // The ingress takes the mode: PREPARED falls, MODE_BUSY stays
    acks = mode_acks;
    ing_hold_req = 1'b0;
    while (mode_acks == acks) @(posedge clk);
    ing_hold_req = 1'b1;
    wr(A_MODE0, mode_b0);
    rd_check(A_STATUS, ST_MODE_BUSY, ST_MODE_BUSY | ST_PREPARED);
    rd_check(A_MODE0, mode_b0);
    settle();
    rd_check(A_ACTIVE0, mode_a0, MODE0_FIELDS);
    rd_check(A_ACTIVE1, mode_a1);

    // A soft reset ends the prepared state
    wr(A_MODE1, mode_b1);
    command(CMD_PREPARE, 4'd0);
    wr_err(A_MODE1, mode_a1, 4'hF);
    soft_reset();
    wr(A_MODE1, mode_a1);
    rd_check(A_MODE1, mode_a1);

    ing_hold_req = 1'b0;
  endtask

  // REFRESH JOBS
  int starts = 0;
  int aborts = 0;
  int dones = 0;
  int start_cycle = 0;
  int done_cycle = 0;
  int boundary_cycle = 0;
  logic [BEAM_MAX-1:0] start_beams = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctrl_slv_start) begin
        starts <= starts + 1;
        start_cycle <= cyc;
        start_beams <= ctrl_slv_beams;
      end
      if (ctrl_slv_abort) aborts <= aborts + 1;
      if (slv_ctrl_done) begin
        dones <= dones + 1;
        done_cycle <= cyc;
      end
      if (trn_ctrl_boundary) boundary_cycle <= cyc;
    end
  end

  task automatic boundary();
    @(negedge clk);
    trn_ctrl_boundary = 1'b1;
    @(negedge clk);
    trn_ctrl_boundary = 1'b0;
  endtask

  task automatic wait_done(input int count);
    int clocks = 0;
    while (dones < count && clocks < 5000) begin
      @(posedge clk);
      clocks++;
    end
    if (dones < count) fail("solver done never came");
    @(negedge clk);
  endtask

  // N = 4, K = 16, M = 4, beams 2 and 3 left to the solver
  task automatic refresh_mode(input logic [31:0] mode0);
    wr(A_CTRL, CTRL_ENABLE);
    set_mode(mode0, RESET_MODE1);
    command(CMD_COMMIT, 4'd0);
    settle();
    wr(A_FREEZE, 32'h00);
    wr(A_OVERRIDE, 32'hF3);
    poll(A_EFFECTIVE, 32'hF300, 32'hFFFF);
  endtask

  task automatic test_refresh();
    logic [31:0] data;
    logic [BEAM_MAX-1:0] gen_before;
    bit err;
    int waits;
    int count;
    int base_starts;
    int base_aborts;
    int base_dones;
    int refresh_boundary;

    // Registers and their outputs
    idle(2);
    check("period out of reset", 32'(ctrl_trn_period), 0);
    check("eps out of reset", 32'(ctrl_slv_eps), 32'h10);
    check("floor out of reset", 32'(ctrl_slv_floor), 1);
    wr(A_UPDATE_PERIOD, 32'hABCD_0005);
    rd_check(A_UPDATE_PERIOD, 32'h0005);
    check("period port", 32'(ctrl_trn_period), 5);
    wr(A_EPS, 32'h0123);
    wr(A_S_FLOOR, 32'h0456);
    wr(A_FC_FS, 32'h89AB_CDEF);
    idle(2);
    check("eps port", 32'(ctrl_slv_eps), 32'h0123);
    check("floor port", 32'(ctrl_slv_floor), 32'h0456);
    check("fc_fs port", 32'(ctrl_stg_fc_fs), 32'h89AB_CDEF);
    rd_check(A_JOB_STATUS, 0);

    // Delay table while idle
    wr(A_TBL_SEL, TBL_STG);
    wr(A_TBL_ADDR, 32'h0083);
    count = tbl_seen[TBL_STG];
    wr(A_TBL_DATA, 32'h00AB_CDEF);
    check("delay write forwarded", tbl_seen[TBL_STG], count + 1);
    check("delay write address", 32'(tbl_last.addr), 32'h0083);
    check("delay write data", tbl_last.data, 32'h00AB_CDEF);
    wr(A_TBL_ADDR, 32'h0083);
    rd_check(A_TBL_DATA, 32'h00AB_CDEF);
    rd_check(A_TBL_ADDR, 32'h0084);

    // Start
    refresh_mode(32'h0004_0404);
    solve_len   = 300;
    base_starts = starts;
    base_dones  = dones;
    boundary();
    idle(4);
    check("one start", starts, base_starts + 1);
    check("solve set", 32'(start_beams), 32'h0C);
    check("start two clocks after the boundary", start_cycle - boundary_cycle, 2);
    refresh_boundary = boundary_cycle;
    rd_check(A_JOB_STATUS, JOB_REFRESH_BUSY);

    // Parameters and masks are held while it runs
    wr(A_EPS, 32'h0777);
    wr(A_FC_FS, 32'h0000_0001);
    wr(A_FREEZE, 32'h04);
    idle(2);
    check("eps held", 32'(ctrl_slv_eps), 32'h0123);
    check("fc_fs held", 32'(ctrl_stg_fc_fs), 32'h89AB_CDEF);
    rd_check(A_EFFECTIVE, 32'hF300);

    // Delay table refused while it runs
    wr(A_TBL_ADDR, 32'h0105);
    count = tbl_total();
    apb(1'b1, A_TBL_DATA, 32'h0012_3456, 4'hF, data, err, waits);
    check("delay write while busy error", 32'(err), 1);
    check("delay write while busy waits", waits, 0);
    apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
    check("delay read while busy error", 32'(err), 1);
    check("delay read while busy data", data, 0);
    check("delay access not forwarded", tbl_total(), count);
    rd_check(A_TBL_ADDR, 32'h0107);

    // Beam-set rows go to their shadow and are never refused
    wr(A_TBL_ADDR, 32'h0075);
    count = tbl_total();
    apb(1'b1, A_TBL_DATA, 32'h0012_3456, 4'hF, data, err, waits);
    check("beam delay write while busy error", 32'(err), 0);
    apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
    check("beam delay read while busy error", 32'(err), 0);
    check("beam delay accesses forwarded", tbl_total(), count + 2);

    // A boundary while it runs is skipped
    boundary();
    idle(4);
    check("no start on a running refresh", starts, base_starts + 1);
    rd_check(A_REFRESH_SKIP_CNT, 1);
    rd_check(A_IRQ_STATUS, IRQ_REFRESH_SKIP, IRQ_REFRESH_SKIP | IRQ_REFRESH_DONE);

    // Done, with the commit held at the ingress
    ing_hold_req = 1'b1;
    wait_done(base_dones + 1);
    idle(1);
    check("no commit before the beams are ready", 32'(ctrl_ing_commit_req), 0);
    rd_check(A_REFRESH_CNT, 1);
    rd_check(A_REFRESH_CYCLES, 32'(done_cycle - refresh_boundary));
    rd_check(A_IRQ_STATUS, IRQ_REFRESH_DONE, IRQ_REFRESH_DONE);
    rd_check(A_JOB_STATUS, 0);
    check("eps follows after done", 32'(ctrl_slv_eps), 32'h0777);
    check("fc_fs follows after done", 32'(ctrl_stg_fc_fs), 1);
    idle(land_delay + 2);
    check("commit requested", 32'(ctrl_ing_commit_req), 1);
    rd_check(A_WSTATUS, 32'h0000_000C);

    // Not yet committed: a boundary is skipped and the freeze stays held
    boundary();
    idle(4);
    check("no start on an uncommitted refresh", starts, base_starts + 1);
    rd_check(A_REFRESH_SKIP_CNT, 2);
    rd_check(A_EFFECTIVE, 32'hF300);

    // The commit rides a frame, both beams flip, then the freeze applies
    ing_hold_req = 1'b0;
    poll(A_WSTATUS, 32'h000C_0C00, 32'h00FF_FFFF);
    poll(A_EFFECTIVE, 32'hF304, 32'hFFFF);
    boundary();
    idle(4);
    check("start after the commit", starts, base_starts + 2);
    check("frozen beam left out", 32'(start_beams), 32'h08);
    wait_done(base_dones + 2);
    poll(A_WSTATUS, 32'h0004_0C00, 32'h00FF_FFFF);
    rd_check(A_REFRESH_CNT, 2);
    rd_check(A_REFRESH_SKIP_CNT, 2);

    // Empty solve set: nothing starts and nothing is counted
    wr(A_OVERRIDE, 32'hFB);
    poll(A_EFFECTIVE, 32'hFB04, 32'hFFFF);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    boundary();
    idle(4);
    check("no start on an empty set", starts, base_starts + 2);
    rd_check(A_REFRESH_SKIP_CNT, 2);
    rd_check(A_IRQ_STATUS, 0);

    // Counters clear on any write, REFRESH_CYCLES ignores writes
    apb(1'b1, A_REFRESH_SKIP_CNT, 32'h5, 4'h0, data, err, waits);
    check("skip counter clear error", 32'(err), 0);
    rd_check(A_REFRESH_SKIP_CNT, 0);
    wr(A_REFRESH_CNT, 32'hFFFF_FFFF);
    rd_check(A_REFRESH_CNT, 0);
    rd(A_REFRESH_CYCLES, data);
    wr(A_REFRESH_CYCLES, ~data);
    rd_check(A_REFRESH_CYCLES, data);

    // Abort on PREPARE while the solver runs
    wr(A_FREEZE, 32'h00);
    wr(A_OVERRIDE, 32'hF3);
    poll(A_EFFECTIVE, 32'hF300, 32'hFFFF);
    solve_len   = 400;
    base_starts = starts;
    base_aborts = aborts;
    base_dones  = dones;
    boundary();
    idle(4);
    check("start before the prepare", starts, base_starts + 1);
    wr(A_IRQ_ENABLE, IRQ_REFRESH_SKIP);
    boundary();
    idle(3);
    check("irq on a skip", 32'(irq), 1);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    set_mode(32'h0004_0502, RESET_MODE1);
    command(CMD_PREPARE, 4'd0);
    check("abort on PREPARE", aborts, base_aborts + 1);
    idle(abort_tail + 2);
    rd_check(A_JOB_STATUS, 0);
    boundary();
    idle(4);
    check("no start while prepared", starts, base_starts + 1);
    rd_check(A_REFRESH_SKIP_CNT, 1);
    wr(A_FREEZE, 32'h08);
    poll(A_EFFECTIVE, 32'hF308, 32'hFFFF);
    wr(A_FREEZE, 32'h00);
    poll(A_EFFECTIVE, 32'hF300, 32'hFFFF);
    idle(solve_len);
    check("no done after the abort", dones, base_dones);
    rd_check(A_REFRESH_CNT, 0);
    command(CMD_COMMIT, 4'd0);
    settle();
    check("no abort on COMMIT after PREPARE", aborts, base_aborts + 1);
    boundary();
    idle(4);
    check("start in the new mode", starts, base_starts + 2);
    check("solve set in the new mode", 32'(start_beams), 32'h0C);
    wait_done(base_dones + 1);
    rd_check(A_REFRESH_CNT, 1);
    idle(3 * frame_len + WST_LAT);

    // Abort on a soft reset while the commit waits
    wr(A_IRQ_ENABLE, IRQ_REFRESH_DONE);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    ing_hold_req = 1'b1;
    solve_len = 50;
    boundary();
    idle(4);
    check("start before the soft reset", starts, base_starts + 3);
    @(negedge clk);
    dut.u_job.cycles_q = 32'hFFFF_FFF0;
    wait_done(base_dones + 2);
    idle(land_delay + 2);
    check("irq on done", 32'(irq), 1);
    rd_check(A_REFRESH_CYCLES, 32'hFFFF_FFFF);
    check("commit waits", 32'(ctrl_ing_commit_req), 1);
    check("solver beams ready", 32'(wst_ctrl_ready & 8'h0C), 32'h0C);
    gen_before  = wst_ctrl_gen;
    base_aborts = aborts;
    soft_reset();
    check("abort on soft reset", aborts, base_aborts + 1);
    check("solver beams dropped", 32'(wst_ctrl_ready & 8'h0C), 0);
    ing_hold_req = 1'b0;
    idle(3 * frame_len + WST_LAT);
    check("no flip after the abort", 32'(wst_ctrl_gen), 32'(gen_before));
    boundary();
    idle(4);
    check("start after the soft reset", starts, base_starts + 4);
    wait_done(base_dones + 3);
    poll(A_WSTATUS, {8'(gen_before ^ 8'h0C), 16'h0}, 32'h00FF_0000);

    // A delay access in flight holds the start back
    wr(A_IRQ_ENABLE, 0);
    idle(3 * frame_len + WST_LAT);
    wr(A_TBL_SEL, TBL_STG);
    wr(A_TBL_ADDR, 32'h0203);
    tbl_delay[TBL_STG] = 7;
    fork
      wr(A_TBL_DATA, 32'h0012_3456);
      begin
        wait (ctrl_tbl_req.wr);
        @(negedge clk);
        trn_ctrl_boundary = 1'b1;
        @(negedge clk);
        trn_ctrl_boundary = 1'b0;
      end
    join
    idle(4);
    check("start behind the delay access", starts, base_starts + 5);
    if (start_cycle - boundary_cycle < 7) fail("start did not wait for the delay access");
    check("delay write landed", tbl_last.data, 32'h0012_3456);
    tbl_delay[TBL_STG] = 1;
    wait_done(base_dones + 4);
  endtask

  // SCAN AND DUMP JOBS
  int scan_starts = 0;
  int scan_stops = 0;
  int scan_start_cycle = 0;
  int scn_done_cycle = 0;
  int setup_cycle = 0;
  int held_rise_cycle = 0;
  int clear_gap = 0;  // drain clocks with the job clear low
  logic held_prev = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctrl_slv_scan_start) begin
        scan_starts <= scan_starts + 1;
        scan_start_cycle <= cyc;
      end
      if (ctrl_slv_scan_stop) scan_stops <= scan_stops + 1;
      if (scn_ctrl_done) scn_done_cycle <= cyc;
      if (apb_psel && !apb_penable) setup_cycle <= cyc;
      if (slv_ctrl_held && !held_prev) held_rise_cycle <= cyc;
      if (dut.srst_busy_q && !ctrl_job_clear) clear_gap <= clear_gap + 1;
    end
    held_prev <= slv_ctrl_held;
  end

  // N = 4, K = 16, M = 4, training with R = 12
  task automatic train_mode();
    wr(A_CTRL, CTRL_ENABLE);
    set_mode(32'h0104_0404, 32'h000C_0001);
    command(CMD_COMMIT, 4'd0);
    settle();
  endtask

  task automatic wait_irq(input logic [31:0] bits, input int clocks = 5000);
    logic [31:0] data;
    for (int tries = 0; tries < clocks / 4; tries++) begin
      rd(A_IRQ_STATUS, data);
      if ((data & bits) != 0) return;
    end
    fail($sformatf("interrupt %08h never came", bits));
  endtask

  task automatic refused(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] code);
    logic [31:0] rdata;
    bit err;
    int waits;
    wr(A_IRQ_STATUS, 32'h1);
    apb(1'b1, addr, data, 4'hF, rdata, err, waits);
    check($sformatf("refused write %03h error", addr), 32'(err), 1);
    check($sformatf("refused write %03h waits", addr), waits, 0);
    rd_check(A_MODE_STATUS, 32'(code));
    rd_check(A_IRQ_STATUS, 32'h1, 32'h1);
    wr(A_IRQ_STATUS, 32'h1);
  endtask

  task automatic test_scan();
    logic [31:0] data;
    logic [15:0] bases[3] = '{A_SCAN_BASE, A_WDUMP_BASE, A_SDUMP_BASE};
    bit err;
    int waits;
    int count;
    int first;
    int write_cycle;
    int cycles;

    // Fields, START reads 0
    rd_check(A_SCAN_CTRL, 0);
    wr(A_SCAN_CTRL, 32'hFF12_3402);
    rd_check(A_SCAN_CTRL, 32'h0012_3402);

    // A misaligned base is refused whole with code 12
    foreach (bases[i]) begin
      wr(bases[i], 32'h1234_5670);
      refused(bases[i], 32'h8765_4328, REASON_BASE);
      rd_check(bases[i], 32'h1234_5670);
      apb(1'b1, bases[i], 32'hAB00_0001, 4'h8, data, err, waits);
      check("base write without byte 0", 32'(err), 0);
      rd_check(bases[i], 32'hAB34_5670);
      wr(bases[i], 32'hFFFF_FFFF & ~32'hF);
      rd_check(bases[i], 32'hFFFF_FFF0);
    end

    // START refused while the mode in use does not train, other fields taken
    count = scan_starts;
    refused(A_SCAN_CTRL, 32'h0005_0703, REASON_JOB);
    rd_check(A_SCAN_CTRL, 32'h0005_0702);
    idle(4);
    check("no start without training", scan_starts, count);
    rd_check(A_JOB_STATUS, 0);

    // A host START samples its fields and the base
    train_mode();
    rd_check(A_MODE_STATUS, 0);
    wr(A_SCAN_BASE, 32'h8000_1000);
    wr(A_EPS, 32'h0222);
    wr(A_S_FLOOR, 32'h0007);
    wr(A_FC_FS, 32'h0101_0101);
    scan_len = 300;
    first = scan_starts;
    wr(A_SCAN_CTRL, 32'h0000_B403);
    write_cycle = setup_cycle;
    idle(3);
    check("one scan start", scan_starts, first + 1);
    check("start two clocks after the write", scan_start_cycle - write_cycle, 2);
    check("cfg k_log2", 32'(scn_cfg_seen.k_log2), 4);
    check("cfg last_dir", 32'(scn_cfg_seen.last_dir), 32'hB4);
    check("cfg sum", 32'(scn_cfg_seen.sum_bins), 1);
    check("cfg base", 32'(scn_cfg_seen.base), 32'h0800_0100);
    check("solver last_dir", 32'(ctrl_slv_scan_last_dir), 32'hB4);
    rd_check(A_SCAN_CTRL, 32'h0000_B402);
    rd_check(A_JOB_STATUS, JOB_SCAN_BUSY);

    // Refused while it runs: START with code 13, and the delay table
    refused(A_SCAN_CTRL, 32'h0000_1001, REASON_JOB);
    rd_check(A_SCAN_CTRL, 32'h0000_1000);
    wr(A_TBL_SEL, TBL_STG);
    wr(A_TBL_ADDR, 32'h0105);
    count = tbl_total();
    apb(1'b1, A_TBL_DATA, 32'h0012_3456, 4'hF, data, err, waits);
    check("delay write during a scan", 32'(err), 1);
    check("delay access not forwarded", tbl_total(), count);
    wr(A_TBL_ADDR, 32'h0042);
    apb(1'b1, A_TBL_DATA, 32'h0012_3456, 4'hF, data, err, waits);
    check("beam delay write during a scan", 32'(err), 0);
    check("beam delay access forwarded", tbl_total(), count + 1);

    // Loading and steering values held
    wr(A_EPS, 32'h0333);
    wr(A_S_FLOOR, 32'h0009);
    wr(A_FC_FS, 32'h0202_0202);
    idle(2);
    check("eps held", 32'(ctrl_slv_eps), 32'h0222);
    check("floor held", 32'(ctrl_slv_floor), 32'h0007);
    check("fc_fs held", 32'(ctrl_stg_fc_fs), 32'h0101_0101);

    // The end: count, cycles, interrupt
    wait_irq(IRQ_SCAN_DONE);
    rd_check(A_SCAN_CNT, 1);
    cycles = scn_done_cycle - write_cycle;
    rd_check(A_SCAN_CYCLES, 32'(cycles));
    rd_check(A_IRQ_STATUS, IRQ_SCAN_DONE, IRQ_SCAN_DONE | IRQ_SCAN_ERROR);
    rd_check(A_JOB_STATUS, 0);
    check("eps follows", 32'(ctrl_slv_eps), 32'h0333);
    check("floor follows", 32'(ctrl_slv_floor), 32'h0009);
    check("fc_fs follows", 32'(ctrl_stg_fc_fs), 32'h0202_0202);
    check("one start in all", scan_starts, first + 1);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // A failed job stops the solver and counts nothing
    count = scan_starts;
    scn_fail = 1'b1;
    scan_tail = 40;
    wr(A_IRQ_ENABLE, IRQ_SCAN_ERROR);
    wr(A_SCAN_CTRL, 32'h0000_1001);
    wait_irq(IRQ_SCAN_ERROR);
    check("stop after a failed job", scan_stops, 1);
    check("irq on scan error", 32'(irq), 1);
    rd_check(A_IRQ_STATUS, IRQ_SCAN_ERROR, IRQ_SCAN_ERROR | IRQ_SCAN_DONE);
    rd_check(A_SCAN_CNT, 1);
    rd_check(A_SCAN_CYCLES, 32'(cycles));
    check("one start for the failed scan", scan_starts, count + 1);

    // The scan is over for the host while the solver still stops. The delay
    // table stays refused, and a new START waits for the solver.
    rd_check(A_JOB_STATUS, 0);
    check("solver still stopping", 32'(slv_ctrl_scan_busy), 1);
    wr(A_TBL_SEL, TBL_STG);
    wr(A_TBL_ADDR, 32'h0105);
    apb(1'b1, A_TBL_DATA, 32'h0012_3456, 4'hF, data, err, waits);
    check("delay write while the solver stops", 32'(err), 1);
    scn_fail = 1'b0;
    wr(A_IRQ_ENABLE, 0);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(A_SCAN_CTRL, 32'h0000_1001);
    rd_check(A_JOB_STATUS, JOB_SCAN_BUSY);
    check("no start while the solver stops", scan_starts, count + 1);
    wait (!slv_ctrl_scan_busy);
    idle(3);
    check("start once the solver has stopped", scan_starts, count + 2);
    wait_irq(IRQ_SCAN_DONE);
    rd_check(A_SCAN_CNT, 2);
    scan_tail = 4;
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // Scheduled scans at every third decided boundary
    scan_len = 30;
    scn_tail = 5;
    count = scan_starts;
    wr(A_SCAN_CTRL, 32'h0003_0200);
    boundary();
    boundary();
    idle(4);
    check("no scan before the third boundary", scan_starts, count);
    boundary();
    idle(4);
    check("scan at the third boundary", scan_starts, count + 1);
    check("scheduled start two clocks after the boundary", scan_start_cycle - boundary_cycle, 2);
    check("scheduled last_dir", 32'(scn_cfg_seen.last_dir), 2);
    check("scheduled sum", 32'(scn_cfg_seen.sum_bins), 0);
    wait_irq(IRQ_SCAN_DONE);
    rd_check(A_SCAN_CNT, 3);

    // A scheduled start finding a scan busy is dropped
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    scan_len = 600;
    repeat (3) boundary();
    idle(4);
    check("second scheduled scan", scan_starts, count + 2);
    repeat (3) boundary();
    idle(4);
    check("dropped while busy", scan_starts, count + 2);
    wait_irq(IRQ_SCAN_DONE);
    rd_check(A_SCAN_CNT, 4);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // Boundaries during a mode command are not counted
    scan_len = 30;
    wr(A_SCAN_CTRL, 32'h0002_0000);
    boundary();
    idle(4);
    count = scan_starts;
    command(CMD_PREPARE, 4'd0);
    refused(A_SCAN_CTRL, 32'h0002_0001, REASON_JOB);
    repeat (3) boundary();
    idle(4);
    check("no scan while prepared", scan_starts, count);
    command(CMD_COMMIT, 4'd0);
    refused(A_SCAN_CTRL, 32'h0002_0001, REASON_JOB);
    settle();
    boundary();
    idle(4);
    check("count kept across the change", scan_starts, count + 1);
    wait_irq(IRQ_SCAN_DONE);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // A scheduled start waits for a delay access in flight
    wr(A_SCAN_CTRL, 32'h0001_0000);
    wr(A_TBL_SEL, TBL_STG);
    wr(A_TBL_ADDR, 32'h0203);
    tbl_delay[TBL_STG] = 7;
    count = scan_starts;
    fork
      wr(A_TBL_DATA, 32'h0012_3456);
      begin
        wait (ctrl_tbl_req.wr);
        @(negedge clk);
        trn_ctrl_boundary = 1'b1;
        @(negedge clk);
        trn_ctrl_boundary = 1'b0;
      end
    join
    idle(4);
    check("scan behind the delay access", scan_starts, count + 1);
    if (scan_start_cycle - boundary_cycle < 7) fail("scan did not wait for the delay access");
    check("delay write landed", tbl_last.data, 32'h0012_3456);
    tbl_delay[TBL_STG] = 1;
    wait_irq(IRQ_SCAN_DONE);
    wr(A_SCAN_CTRL, 0);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // Refused while a soft reset drains
    quiet_delay = 60;
    wr(A_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    refused(A_SCAN_CTRL, 32'h0000_0001, REASON_JOB);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    quiet_delay = 3;
    count = scan_starts;
    wr(A_SCAN_CTRL, 32'h0000_0001);
    idle(4);
    check("start after the soft reset", scan_starts, count + 1);
    rd_check(A_MODE_STATUS, REASON_JOB);
    wait_irq(IRQ_SCAN_DONE);
    rd_check(A_SCAN_CNT, 7);
    wr(A_SCAN_CNT, 0);
    rd_check(A_SCAN_CNT, 0);
  endtask

  // PERIOD counts past 128
  task automatic test_scan_period();
    logic [31:0] data;
    bit err;
    int waits;
    int count;
    train_mode();
    scan_len = 30;
    count = scan_starts;
    wr(A_SCAN_CTRL, 32'h0081_0000);
    repeat (128) boundary();
    idle(4);
    check("no scan before boundary 129", scan_starts, count);
    boundary();
    idle(4);
    check("scan at boundary 129", scan_starts, count + 1);
    wait_irq(IRQ_SCAN_DONE);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    wr(A_SCAN_CTRL, 32'h00FF_0000);
    repeat (254) boundary();
    idle(4);
    check("no scan before boundary 255", scan_starts, count + 1);
    boundary();
    idle(4);
    check("scan at boundary 255", scan_starts, count + 2);
    wait_irq(IRQ_SCAN_DONE);
    rd_check(A_SCAN_CNT, 2);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // Same PERIOD keeps the count
    count = scan_starts;
    wr(A_SCAN_CTRL, 32'h0003_0000);
    repeat (2) boundary();
    wr(A_SCAN_CTRL, 32'h0003_0500);
    boundary();
    idle(4);
    check("same PERIOD keeps the count", scan_starts, count + 1);
    wait_irq(IRQ_SCAN_DONE);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // New PERIOD restarts it
    repeat (2) boundary();
    wr(A_SCAN_CTRL, 32'h0002_0000);
    boundary();
    idle(4);
    check("lower PERIOD restarts the count", scan_starts, count + 1);
    boundary();
    idle(4);
    check("scan at the new PERIOD", scan_starts, count + 2);
    wait_irq(IRQ_SCAN_DONE);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // Byte 2 not written
    boundary();
    apb(1'b1, A_SCAN_CTRL, 32'h0009_0000, 4'b0011, data, err, waits);
    check("write without byte 2", 32'(err), 0);
    boundary();
    idle(4);
    check("write without byte 2 keeps the count", scan_starts, count + 3);
    wait_irq(IRQ_SCAN_DONE);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // Soft reset
    boundary();
    soft_reset();
    boundary();
    idle(4);
    check("soft reset restarts the count", scan_starts, count + 3);
    boundary();
    idle(4);
    check("scan after the soft reset", scan_starts, count + 4);
    wait_irq(IRQ_SCAN_DONE);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // Boundary in the setup clock of the write
    wr(A_SCAN_CTRL, 32'h0001_0000);
    boundary_at_setup = 1'b1;
    wr(A_SCAN_CTRL, 32'h0002_0000);
    idle(4);
    check("no scan from the setup clock", scan_starts, count + 4);
    boundary();
    idle(4);
    check("setup clock boundary not counted", scan_starts, count + 4);
    boundary();
    idle(4);
    check("scan at the second boundary after the write", scan_starts, count + 5);
    wait_irq(IRQ_SCAN_DONE);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(A_SCAN_CTRL, 0);
  endtask

  task automatic test_dump();
    logic [31:0] data;
    bit err;
    int waits;
    int count;
    int base_starts;
    int base_dones;

    // STATE refused while the mode in use does not train, WEIGHTS taken
    refused(A_DUMP_CTRL, 32'h0000_0003, REASON_JOB);
    rd_check(A_DUMP_CTRL, 1);
    wr(A_DUMP_CTRL, 0);
    check("no hold without training", 32'(ctrl_slv_hold), 0);

    // A state request holds the array and starts the dump once held
    train_mode();
    wr(A_SDUMP_BASE, 32'h4000_0010);
    hold_delay = 20;
    count = sdump_starts;
    wr(A_DUMP_CTRL, 32'h2);
    rd_check(A_DUMP_CTRL, 0);
    check("hold raised", 32'(ctrl_slv_hold), 1);
    rd_check(A_JOB_STATUS, JOB_SDUMP_BUSY);
    check("no dump before held", sdump_starts, count);
    refused(A_DUMP_CTRL, 32'h0000_0002, REASON_JOB);

    // Host state table refused from the request on
    wr(A_TBL_SEL, TBL_TST);
    count = tbl_total();
    apb(1'b0, A_TBL_DATA, '0, '0, data, err, waits);
    check("state read during a dump", 32'(err), 1);
    check("state read during a dump waits", waits, 0);
    check("state read not forwarded", tbl_total(), count);

    wait (sdump_starts == 1);
    @(negedge clk);
    check("dump one clock after held", sdump_start_cycle - held_rise_cycle, 1);
    check("state base", 32'(sdump_base_seen), 32'h0400_0001);
    wait_irq(IRQ_DUMP_DONE);
    check("hold dropped at done", 32'(ctrl_slv_hold), 0);
    rd_check(A_JOB_STATUS, 0);
    rd_check(A_TBL_DATA, 0, 0);
    check("state read forwarded again", tbl_total(), count + 1);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // A request while the solver still shows held waits for it to let go
    release_delay = 30;
    hold_delay = 5;
    wr(A_DUMP_CTRL, 32'h2);
    wait_irq(IRQ_DUMP_DONE);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    check("held still shown", 32'(slv_ctrl_held), 1);
    wr(A_DUMP_CTRL, 32'h2);
    rd_check(A_JOB_STATUS, JOB_SDUMP_BUSY);
    check("no hold before the release", 32'(ctrl_slv_hold), 0);
    wait (!slv_ctrl_held);
    idle(2);
    check("hold raised after the release", 32'(ctrl_slv_hold), 1);
    wait (sdump_starts == 3);
    wait_irq(IRQ_DUMP_DONE);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    release_delay = 2;

    // A failed dump ends without DUMP_DONE
    dump_fail = 1'b1;
    wr(A_DUMP_CTRL, 32'h2);
    wait (sdump_starts == 4);
    poll(A_JOB_STATUS, 0, JOB_SDUMP_BUSY);
    idle(4);
    rd_check(A_IRQ_STATUS, 0, IRQ_DUMP_DONE);
    check("hold dropped after the failed dump", 32'(ctrl_slv_hold), 0);
    dump_fail = 1'b0;

    // A weight dump follows a refresh once its commit has taken effect
    refresh_mode(32'h0004_0404);
    wr(A_WDUMP_BASE, 32'h0001_2340);
    wr(A_DUMP_CTRL, 32'h1);
    solve_len = 100;
    wdump_len = 600;
    base_starts = starts;
    base_dones = dones;
    count = wdump_starts;
    ing_hold_req = 1'b1;
    boundary();
    wait_done(base_dones + 1);
    rd_check(A_JOB_STATUS, 0, JOB_WDUMP_BUSY);
    idle(land_delay + 4);
    check("commit requested", 32'(ctrl_ing_commit_req), 1);
    rd_check(A_JOB_STATUS, JOB_WDUMP_BUSY);
    idle(3 * frame_len);
    check("no dump before the commit takes effect", wdump_starts, count);
    ing_hold_req = 1'b0;
    wait (wdump_starts == count + 1);
    check("flips passed at the dump", 32'(wst_ctrl_locked & 8'h0C), 0);
    check("flipped beams", 32'(wst_ctrl_gen & 8'h0C), 32'h0C);
    check("weight base", 32'(wdump_base_seen), 32'h0000_1234);
    check("dump mode N", 32'(wdump_mode_seen.n_elem), 4);
    check("dump mode M", 32'(wdump_mode_seen.m_beams), 4);
    rd_check(A_JOB_STATUS, JOB_WDUMP_BUSY);

    // Boundaries are skipped while it runs
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(A_REFRESH_SKIP_CNT, 0);
    boundary();
    idle(4);
    check("no refresh under the dump", starts, base_starts + 1);
    rd_check(A_REFRESH_SKIP_CNT, 1);
    rd_check(A_IRQ_STATUS, IRQ_REFRESH_SKIP, IRQ_REFRESH_SKIP);
    wait_irq(IRQ_DUMP_DONE);
    rd_check(A_JOB_STATUS, 0);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    boundary();
    idle(4);
    check("refresh after the dump", starts, base_starts + 2);
    wait_done(base_dones + 2);
    wait (wdump_starts == count + 2);

    // With WEIGHTS clear no dump follows
    wr(A_DUMP_CTRL, 32'h0);
    wait_irq(IRQ_DUMP_DONE, 8000);
    boundary();
    wait_done(base_dones + 3);
    idle(6 * frame_len + WST_LAT);
    check("no dump with WEIGHTS clear", wdump_starts, count + 2);

    // No dump for a refresh aborted before its commit
    wr(A_DUMP_CTRL, 32'h1);
    ing_hold_req = 1'b1;
    boundary();
    wait_done(base_dones + 4);
    idle(land_delay + 4);
    soft_reset();
    ing_hold_req = 1'b0;
    idle(6 * frame_len + WST_LAT);
    check("no dump for an aborted refresh", wdump_starts, count + 2);
  endtask

  task automatic test_jobs_abort();
    int count;
    int clears;
    int base_aborts;

    // PREPARE aborts a scan: solver abort, one clear pulse, SCAN_ERROR
    train_mode();
    scan_len = 500;
    scan_tail = 40;
    wr(A_SCAN_CTRL, 32'h0000_0001);
    idle(20);
    base_aborts = aborts;
    clears = job_clear_pulses;
    command(CMD_PREPARE, 4'd0);
    check("solver abort", aborts, base_aborts + 1);
    check("one clear pulse", job_clear_pulses, clears + 1);
    check("clear is one clock", 32'(ctrl_job_clear), 0);
    check("scan unit dropped", 32'(scn_ctrl_busy), 0);
    rd_check(A_IRQ_STATUS, IRQ_SCAN_ERROR, IRQ_SCAN_ERROR | IRQ_SCAN_DONE);
    rd_check(A_JOB_STATUS, 0);
    check("solver drains after the abort", 32'(slv_ctrl_scan_busy), 1);
    wait (!slv_ctrl_scan_busy);
    rd_check(A_SCAN_CNT, 0);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    command(CMD_COMMIT, 4'd0);
    settle();
    check("no clear for COMMIT after PREPARE", job_clear_pulses, clears + 1);
    rd_check(A_IRQ_STATUS, 0, IRQ_SCAN_ERROR);

    // COMMIT without PREPARE aborts a scan and a state dump
    hold_delay = 400;
    wr(A_SCAN_CTRL, 32'h0000_0001);
    wr(A_DUMP_CTRL, 32'h2);
    idle(10);
    rd_check(A_JOB_STATUS, JOB_SCAN_BUSY | JOB_SDUMP_BUSY);
    clears = job_clear_pulses;
    command(CMD_COMMIT, 4'd0);
    check("clear on COMMIT", job_clear_pulses, clears + 1);
    check("hold dropped", 32'(ctrl_slv_hold), 0);
    rd_check(A_JOB_STATUS, 0, JOB_SCAN_BUSY | JOB_SDUMP_BUSY);
    rd_check(A_IRQ_STATUS, IRQ_SCAN_ERROR, IRQ_SCAN_ERROR | IRQ_DUMP_DONE);
    settle();
    poll(A_JOB_STATUS, 0, 32'h1F);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    hold_delay = 10;

    // A state dump in progress, aborted by PREPARE
    count = sdump_starts;
    wr(A_DUMP_CTRL, 32'h2);
    wait (sdump_starts == count + 1);
    command(CMD_PREPARE, 4'd0);
    check("hold dropped by PREPARE", 32'(ctrl_slv_hold), 0);
    poll(A_JOB_STATUS, 0, JOB_SDUMP_BUSY);
    idle(sdump_len + 10);
    rd_check(A_IRQ_STATUS, 0, IRQ_DUMP_DONE);
    soft_reset();
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // A soft reset holds the clear until the writer is idle
    wr(A_SCAN_CTRL, 32'h0000_0001);
    idle(20);
    axw_active = 1'b1;
    axw_drain = 50;
    quiet_delay = 3;
    clear_gap = 0;
    clears = clear_pulses;
    wr(A_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    idle(20);
    rd_check(A_STATUS, ST_SRST_BUSY, ST_SRST_BUSY);
    check("clear held", 32'(ctrl_job_clear), 1);
    check("no datapath clear yet", clear_pulses, clears);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    check("one datapath clear", clear_pulses, clears + 1);
    check("datapath clear after the writer", clear_cycle - axw_idle_cycle, 1);
    check("job clear held through the drain", clear_gap, 0);
    rd_check(A_IRQ_STATUS, IRQ_SCAN_ERROR | 32'h20, IRQ_SCAN_ERROR | IRQ_SCAN_DONE | 32'h20);
    idle(2);
    check("job clear released", 32'(ctrl_job_clear), 0);
    poll(A_JOB_STATUS, 0, JOB_SCAN_BUSY);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // A writer already idle does not delay the clear
    axw_drain = 0;
    clears = clear_pulses;
    wr(A_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    check("clear with an idle writer", clear_cycle - hold_rise_cycle, quiet_delay + 1);

    // AXI_ERROR: sticky, interrupt, write 1 to clear
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    @(negedge clk);
    axw_error_event = 1'b1;
    @(negedge clk);
    axw_error_event = 1'b0;
    idle(2);
    rd_check(A_JOB_STATUS, JOB_AXI_ERROR);
    rd_check(A_IRQ_STATUS, IRQ_AXI_ERROR);
    count = error_clear_pulses;
    wr(A_JOB_STATUS, 32'h0000_0000);
    begin
      logic [31:0] rdata;
      bit err;
      int waits;
      apb(1'b1, A_JOB_STATUS, 32'h4, 4'hE, rdata, err, waits);
      check("JOB_STATUS write error", 32'(err), 0);
    end
    check("no clear without the bit or its strobe", error_clear_pulses, count);
    rd_check(A_JOB_STATUS, JOB_AXI_ERROR);
    wr(A_JOB_STATUS, 32'h4);
    check("one error clear", error_clear_pulses, count + 1);
    rd_check(A_JOB_STATUS, 0);
    rd_check(A_IRQ_STATUS, IRQ_AXI_ERROR);
    wr(A_IRQ_STATUS, IRQ_AXI_ERROR);
    rd_check(A_IRQ_STATUS, 0);
  endtask

  // EVERY TEST IN ONE RUN
  task automatic restart();
    ing_run = 1'b1;
    ing_hold_req = 1'b0;
    ing_late_commit = 1'b0;
    late_commit_ack = 1'b0;
    frame_len = 24;
    quiet_delay = 3;
    layout_delay = 6;
    tbl_delay = '{1, 1, 1, 1, 1, 1};
    tbl_mute = '{0, 0, 0, 0, 0, 0};
    ing_ctrl_sync_err = 1'b0;
    egr_ctrl_drop = '0;
    trn_ctrl_skip = 1'b0;
    trn_ctrl_busy = 1'b0;
    sgr_tst_idle = 1'b1;
    sgr_ctrl_row = '0;
    trn_ctrl_boundary = 1'b0;
    solve_len = 100;
    scan_len = 200;
    scan_tail = 4;
    hold_delay = 10;
    release_delay = 2;
    scn_tail = 30;
    scn_fail = 1'b0;
    wdump_len = 120;
    sdump_len = 90;
    dump_fail = 1'b0;
    axw_drain = 0;
    axw_active = 1'b0;
    idle(4);
    reset_dut();
  endtask

  // N, K_LOG2 and M beyond the build's limits are refused from their whole
  // fields, and MODE0 reads back what was written.
  task automatic test_field_range();
    logic [31:0] mode1 = 32'h0001_0008;  // P 8, R 1
    logic [31:0] modes[$];
    logic [3:0] reasons[$];
    for (int n = ELEM_MAX + 1; n < 32; n++) begin
      modes.push_back(32'h0001_0400 | 32'(n));
      reasons.push_back(4'd1);
    end
    for (int k = KLOG_MAX + 1; k < 8; k++) begin
      modes.push_back(32'h0001_0004 | 32'(k << 8));
      reasons.push_back(4'd2);
    end
    for (int m = BEAM_MAX + 1; m < 16; m++) begin
      modes.push_back(32'h0000_0404 | 32'(m << 16));
      reasons.push_back(4'd3);
    end
    foreach (modes[i]) begin
      set_mode(modes[i], mode1);
      rd_check(A_MODE0, modes[i]);
      command(CMD_PREPARE, reasons[i]);
      rd_check(A_STATUS, 0, ST_PREPARED);
      rd_check(A_IRQ_STATUS, 32'h1, 32'h1);
      wr(A_IRQ_STATUS, 32'h1);
    end
    set_mode(32'(ELEM_MAX) | 32'(KLOG_MIN << 8) | 32'(BEAM_MAX << 16), mode1);
    command(CMD_PREPARE, 4'd0);
    rd_check(A_STATUS, ST_PREPARED, ST_PREPARED);
  endtask

  // The store is told whether the engine's first frame after rst_n or a clear
  // can be the new mode's, which holds only if no frame entered before it.
  task automatic first_new_at_ack(input string what, input logic expected);
    while (!ing_ctrl_mode_ack) @(negedge clk);
    @(negedge clk);
    check({what, " first frame flag"}, 32'(ctrl_wst_first_new), 32'(expected));
    settle();
    check({what, " flag after the change"}, 32'(ctrl_wst_first_new), 0);
  endtask

  task automatic test_first_new();
    set_mode(32'h0001_0402, RESET_MODE1);
    command(CMD_COMMIT, 4'd0);
    idle(4);
    check("flag before ingress takes the change", 32'(ctrl_wst_first_new), 0);
    wr(A_CTRL, 1);
    first_new_at_ack("change before any frame", 1'b1);
    set_mode(RESET_MODE0, RESET_MODE1);
    command(CMD_COMMIT, 4'd0);
    first_new_at_ack("change behind frames", 1'b0);
    wr(A_CTRL, 0);
    poll(A_STATUS, 0, ST_SRST_BUSY);
    set_mode(32'h0001_0402, RESET_MODE1);
    command(CMD_COMMIT, 4'd0);
    wr(A_CTRL, 1);
    first_new_at_ack("change after a clear", 1'b1);
  endtask

  // A WCOMMIT between an accepted PREPARE and LAYOUT_READY answers PSLVERR and
  // commits nothing. A commit already riding a frame still flips.
  task automatic test_prepare_commit();
    logic [31:0] mode_a0 = 32'h0002_0404;  // N 4, K 16, M 2
    logic [31:0] mode_a1 = 32'h0001_0001;
    int prepares;
    int commits;
    int acks;
    int seen;

    wr(A_CTRL, 1);
    set_mode(mode_a0, mode_a1);

    // Before the store takes the prepare
    layout_delay = 1;
    wr(A_IRQ_STATUS, 32'h10);
    acks = commit_acks;
    wr(A_WCOMMIT, 32'h01);
    while (commit_acks == acks) @(posedge clk);
    prepares = prepare_pulses;
    command(CMD_PREPARE, 4'd0);
    commits = commit_pulses;
    wr_err(A_WCOMMIT, 32'h02, 4'hF);
    check("store prepare still held", prepare_pulses, prepares);
    idle(2);
    check("refused commit reaches no store", commit_pulses, commits);
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);
    check("store prepared after the stamped frame", prepare_pulses, prepares + 1);
    rd_check(A_WSTATUS, 32'h0000_0100, 32'h0000_03FF);
    rd_check(A_IRQ_STATUS, 32'h10, 32'h10);

    // A commit cut by a clear leaves no count behind, or the next prepare
    // would wait for it
    soft_reset();
    wr(A_IRQ_STATUS, 32'h10);
    acks = commit_acks;
    wr(A_WCOMMIT, 32'h04);
    while (commit_acks == acks) @(posedge clk);
    seen = seen_pulses;
    soft_reset();
    idle(2 * WST_LAT);
    check("no frame seen after the clear", seen_pulses, seen);
    rd_check(A_IRQ_STATUS, 0, 32'h10);

    // While the store gathers
    layout_delay = 200;
    prepares = prepare_pulses;
    command(CMD_PREPARE, 4'd0);
    check("prepare pulse", prepare_pulses, prepares + 1);
    rd_check(A_STATUS, 0, ST_LAYOUT_READY);
    commits = commit_pulses;
    wr_err(A_WCOMMIT, 32'h02, 4'hF);
    wr_err(A_WCOMMIT, 32'h00, 4'hF);
    idle(2);
    check("refused commits reach no store", commit_pulses, commits);
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY);

    // Nothing waits for the new mode
    acks = commit_acks;
    command(CMD_COMMIT, 4'd0);
    settle();
    idle(3 * frame_len);
    check("no commit rides the new mode", commit_acks, acks);
    rd_check(A_WSTATUS, 0, 32'h0000_00FF);

    // Accepted again once the layout is ready
    commits = commit_pulses;
    wr(A_WCOMMIT, 32'h02);
    idle(2);
    check("commit after ready", commit_pulses, commits + 1);
    layout_delay = 6;
  endtask

  // WITHDRAWN COMMIT REQUESTS
  // The last clock of a commit request withdrawn by a command is the
  // command's accept clock, two clocks after its setup clock. The ack comes
  // delay clocks after that.
  task automatic ack_after_command(input int delay);
    @(posedge clk);
    while (!(apb_psel && apb_pwrite && apb_paddr == A_MODE_CMD)) @(posedge clk);
    repeat (delay + 1) @(posedge clk);
    @(negedge clk);
    late_commit_ack = 1'b1;
    @(negedge clk);
    late_commit_ack = 1'b0;
  endtask

  // The acked frame is counted, and the store is prepared only after it has
  // seen that frame.
  task automatic check_withdrawn(input string what, input int delay, input int acks,
                                 input int prepares, input int seen);
    int clocks = 0;
    while (seen_pulses == seen && clocks < 4 * WST_LAT) begin
      @(posedge clk);
      clocks++;
    end
    check({what, " ack"}, commit_acks, acks + 1);
    check({what, " ack clock"}, commit_ack_cycle - commit_req_last, delay);
    check({what, " frame seen"}, seen_pulses, seen + 1);
    idle(2);
    check({what, " one store prepare"}, prepare_pulses, prepares + 1);
    check({what, " prepare after the frame"}, 32'(prepare_cycle > seen_cycle), 1);
    check({what, " count back to zero"}, 32'(dut.stamp_cnt_q), 0);
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY, 40);
    rd_check(A_IRQ_STATUS, 32'h10, 32'h10);
  endtask

  // A later PREPARE of the mode in use must not wait for a lost frame
  task automatic prepare_again(input string what);
    int begin_cycle;
    begin_cycle = cyc;
    command(CMD_PREPARE, 4'd0);
    poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY, 40);
    check({what, " second PREPARE ready within three frames"},
          32'(cyc - begin_cycle <= 3 * frame_len), 1);
    command(CMD_COMMIT, 4'd0);
    settle();
  endtask

  task automatic test_commit_withdrawn();
    logic [31:0] cmds[2] = '{CMD_PREPARE, CMD_COMMIT};
    int acks;
    int prepares;
    int seen;
    string what;

    wr(A_CTRL, CTRL_ENABLE);
    foreach (cmds[i]) begin
      for (int delay = 0; delay < 4; delay++) begin
        what = $sformatf("%s ack %0d", (cmds[i] == CMD_PREPARE) ? "PREPARE" : "COMMIT", delay);
        wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
        ing_late_commit = 1'b1;
        acks = commit_acks;
        prepares = prepare_pulses;
        seen = seen_pulses;
        wr(A_WCOMMIT, 32'h01);
        idle(2);
        check({what, " request pending"}, 32'(ctrl_ing_commit_req), 1);
        fork
          ack_after_command(delay);
        join_none
        command(cmds[i], 4'd0);
        check_withdrawn(what, delay, acks, prepares, seen);
        ing_late_commit = 1'b0;
        if (cmds[i] == CMD_PREPARE) command(CMD_COMMIT, 4'd0);
        settle();
        prepare_again(what);
      end
    end
  endtask

  // The refresh job's own commit, withdrawn by a PREPARE. The late ack comes
  // with the job already idle and must leave it there.
  task automatic test_refresh_withdrawn();
    int acks;
    int prepares;
    int seen;
    int base_dones;
    int clocks;
    string what;

    refresh_mode(32'h0004_0404);
    for (int delay = 0; delay < 4; delay++) begin
      what = $sformatf("refresh ack %0d", delay);
      wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
      ing_late_commit = 1'b1;
      base_dones = dones;
      boundary();
      wait_done(base_dones + 1);
      clocks = 0;
      while (!ctrl_ing_commit_req && clocks < 100) begin
        @(negedge clk);
        clocks++;
      end
      check({what, " request pending"}, 32'(ctrl_ing_commit_req), 1);
      idle(2);
      acks = commit_acks;
      prepares = prepare_pulses;
      seen = seen_pulses;
      fork
        ack_after_command(delay);
      join_none
      command(CMD_PREPARE, 4'd0);
      check({what, " job aborted"}, 32'(dut.u_job.job_q), 0);
      check_withdrawn(what, delay, acks, prepares, seen);
      check({what, " job still idle"}, 32'(dut.u_job.job_q), 0);
      rd_check(A_JOB_STATUS, 0);
      ing_late_commit = 1'b0;
      command(CMD_COMMIT, 4'd0);
      settle();

      // The next refresh runs through its commit
      acks = commit_acks;
      boundary();
      wait_done(base_dones + 2);
      clocks = 0;
      while (dut.u_job.job_q != 0 && clocks < 20 * frame_len) begin
        @(negedge clk);
        clocks++;
      end
      check({what, " next refresh committed"}, commit_acks, acks + 1);
      check({what, " next refresh ended"}, 32'(dut.u_job.job_q), 0);
      prepare_again(what);
    end
  endtask

  // A refresh commit raised in the clock a PREPARE is accepted is aborted
  // with the refresh and never rides a frame later.
  int abort_commit_hits = 0;

  always @(posedge clk) begin
    if (rst_n && dut.abort && dut.u_job.job_q == 3'd3 && !wst_ctrl_slv_busy) begin
      abort_commit_hits <= abort_commit_hits + 1;
    end
  end

  task automatic test_refresh_commit_abort();
    int acks;
    int base_dones;
    int mark;
    string what;

    refresh_mode(32'h0004_0404);
    for (int offset = 0; offset < 12; offset++) begin
      what = $sformatf("offset %0d", offset);
      base_dones = dones;
      ing_hold_req = 1'b1;
      boundary();
      wait_done(base_dones + 1);
      idle(offset);
      command(CMD_PREPARE, 4'd0);
      mark = cyc;
      acks = commit_acks;
      ing_hold_req = 1'b0;
      poll(A_STATUS, ST_LAYOUT_READY, ST_LAYOUT_READY, 40);
      command(CMD_COMMIT, 4'd0);
      settle();
      idle(2 * frame_len);
      check({what, " no commit request after the PREPARE"}, 32'(commit_req_rise < mark), 1);
      check({what, " no commit ack after the PREPARE"}, commit_acks, acks);
      check({what, " job idle"}, 32'(dut.u_job.job_q), 0);
    end
    check("a commit met the abort clock", 32'(abort_commit_hits > 0), 1);
  endtask

  // EPS MINIMUM
  // A write that would leave EPS below 0x0010, after its byte strobes, is
  // refused and changes nothing.
  task automatic eps_write(input logic [31:0] data, input logic [3:0] strb, input bit refused,
                           input logic [31:0] expected);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, A_EPS, data, strb, rdata, err, waits);
    check($sformatf("EPS write %08h strb %h error", data, strb), 32'(err), 32'(refused));
    check($sformatf("EPS write %08h strb %h wait states", data, strb), waits, 0);
    rd_check(A_EPS, expected);
    idle(2);
    check($sformatf("EPS write %08h strb %h port", data, strb), 32'(ctrl_slv_eps), expected);
  endtask

  task automatic test_eps_min();
    rd_check(A_EPS, 32'h0010);
    wr(A_EPS, 32'h0123);
    eps_write(32'h0000_0000, 4'hF, 1'b1, 32'h0123);
    eps_write(32'h0000_0001, 4'hF, 1'b1, 32'h0123);
    eps_write(32'h0000_000F, 4'hF, 1'b1, 32'h0123);
    eps_write(32'hABCD_000F, 4'hF, 1'b1, 32'h0123);
    eps_write(32'h0000_0010, 4'hF, 1'b0, 32'h0010);
    eps_write(32'h0000_FFFF, 4'hF, 1'b0, 32'hFFFF);
    eps_write(32'h0001_0010, 4'hF, 1'b0, 32'h0010);

    // Byte strobes on each side of the limit
    wr(A_EPS, 32'h0110);
    eps_write(32'h0000_0000, 4'h2, 1'b0, 32'h0010);
    eps_write(32'h0000_0005, 4'h1, 1'b1, 32'h0010);
    eps_write(32'h0000_0000, 4'h0, 1'b0, 32'h0010);
    wr(A_EPS, 32'h0110);
    eps_write(32'h0000_0005, 4'h1, 1'b0, 32'h0105);
    eps_write(32'h0000_0000, 4'h2, 1'b1, 32'h0105);
    eps_write(32'h0000_0000, 4'hC, 1'b0, 32'h0105);
    eps_write(32'h0000_1200, 4'h2, 1'b0, 32'h1205);

    // A refused write raises no event
    rd_check(A_IRQ_STATUS, 0);
    rd_check(A_MODE_STATUS, 0);
  endtask

  // The delay table copy is taken with every refresh start and nothing else.
  always @(posedge clk) begin
    if (rst_n && ctrl_stg_take !== ctrl_slv_start) fail("delay table take apart from a start");
  end

  // TEST SEQUENCE
  // Every test runs from an initial block of its own and the blocks take
  // turns. Verilator inlines each task into its caller, and gcc took about
  // 13 minutes over one coroutine that held every test.
  string test_name = "all";
  int turn = 0;
  bit ran = 1'b0;

  function automatic bit chosen(input string name, input bit in_all);
    return test_name == name || (in_all && test_name == "all");
  endfunction

  initial begin
    void'($value$plusargs("build=%s", build));
    void'($value$plusargs("test=%s", test_name));
    if (!(test_name == "all" || test_name == "regs" || test_name == "table" || test_name == "mode" || test_name == "legal" || test_name == "field_range" || test_name == "first_new" || test_name == "irq" || test_name == "srst" || test_name == "first" || test_name == "train" || test_name == "shadow" || test_name == "refresh" || test_name == "scan" || test_name == "dump" || test_name == "jobs_abort" || test_name == "prepare_commit"
        || test_name == "first_cmd" || test_name == "scan_period" || test_name == "commit_withdrawn"
        || test_name == "refresh_withdrawn" || test_name == "refresh_commit_abort"
        || test_name == "eps_min")) begin
      fail({"unknown test ", test_name});
    end
    reset_dut();
    turn = 1;
    wait (turn == 23);
    idle(10);
    if (log.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d mismatches)", log.errors);
    $finish;
  end

  initial begin
    wait (turn == 1);
    if (chosen("regs", 1'b1)) begin
      if (ran) restart();
      test_regs();
      ran = 1'b1;
    end
    turn = 2;
  end

  initial begin
    wait (turn == 2);
    if (chosen("table", 1'b1)) begin
      if (ran) restart();
      test_table();
      ran = 1'b1;
    end
    turn = 3;
  end

  initial begin
    wait (turn == 3);
    if (chosen("mode", 1'b1)) begin
      if (ran) restart();
      test_mode();
      ran = 1'b1;
    end
    turn = 4;
  end

  initial begin
    wait (turn == 4);
    if (chosen("legal", 1'b1)) begin
      if (ran) restart();
      test_legal();
      ran = 1'b1;
    end
    turn = 5;
  end

  initial begin
    wait (turn == 5);
    if (chosen("irq", 1'b1)) begin
      if (ran) restart();
      test_irq_counters();
      ran = 1'b1;
    end
    turn = 6;
  end

  initial begin
    wait (turn == 6);
    if (chosen("srst", 1'b1)) begin
      if (ran) restart();
      test_srst();
      ran = 1'b1;
    end
    turn = 7;
  end

  initial begin
    wait (turn == 7);
    if (chosen("first", 1'b1)) begin
      if (ran) restart();
      test_first_clock();
      ran = 1'b1;
    end
    turn = 8;
  end

  initial begin
    wait (turn == 8);
    if (chosen("train", 1'b1)) begin
      if (ran) restart();
      test_train();
      ran = 1'b1;
    end
    turn = 9;
  end

  initial begin
    wait (turn == 9);
    if (chosen("shadow", 1'b1)) begin
      if (ran) restart();
      test_shadow();
      ran = 1'b1;
    end
    turn = 10;
  end

  initial begin
    wait (turn == 10);
    if (chosen("refresh", 1'b1)) begin
      if (ran) restart();
      test_refresh();
      ran = 1'b1;
    end
    turn = 11;
  end

  initial begin
    wait (turn == 11);
    if (chosen("scan", 1'b1)) begin
      if (ran) restart();
      test_scan();
      ran = 1'b1;
    end
    turn = 12;
  end

  initial begin
    wait (turn == 12);
    if (chosen("dump", 1'b1)) begin
      if (ran) restart();
      test_dump();
      ran = 1'b1;
    end
    turn = 13;
  end

  initial begin
    wait (turn == 13);
    if (chosen("jobs_abort", 1'b1)) begin
      if (ran) restart();
      test_jobs_abort();
      ran = 1'b1;
    end
    turn = 14;
  end

  initial begin
    wait (turn == 14);
    if (chosen("field_range", 1'b0)) begin
      if (ran) restart();
      test_field_range();
      ran = 1'b1;
    end
    turn = 15;
  end

  initial begin
    wait (turn == 15);
    if (chosen("first_new", 1'b0)) begin
      if (ran) restart();
      test_first_new();
      ran = 1'b1;
    end
    turn = 16;
  end

  initial begin
    wait (turn == 16);
    if (chosen("prepare_commit", 1'b0)) begin
      if (ran) restart();
      test_prepare_commit();
      ran = 1'b1;
    end
    turn = 17;
  end

  initial begin
    wait (turn == 17);
    if (chosen("first_cmd", 1'b0)) begin
      if (ran) restart();
      test_first_cmd();
      ran = 1'b1;
    end
    turn = 18;
  end

  initial begin
    wait (turn == 18);
    if (chosen("scan_period", 1'b0)) begin
      if (ran) restart();
      test_scan_period();
      ran = 1'b1;
    end
    turn = 19;
  end

  initial begin
    wait (turn == 19);
    if (chosen("commit_withdrawn", 1'b0)) begin
      if (ran) restart();
      test_commit_withdrawn();
      ran = 1'b1;
    end
    turn = 20;
  end

  initial begin
    wait (turn == 20);
    if (chosen("refresh_withdrawn", 1'b0)) begin
      if (ran) restart();
      test_refresh_withdrawn();
      ran = 1'b1;
    end
    turn = 21;
  end

  initial begin
    wait (turn == 21);
    if (chosen("refresh_commit_abort", 1'b0)) begin
      if (ran) restart();
      test_refresh_commit_abort();
      ran = 1'b1;
    end
    turn = 22;
  end

  initial begin
    wait (turn == 22);
    if (chosen("eps_min", 1'b0)) begin
      if (ran) restart();
      test_eps_min();
      ran = 1'b1;
    end
    turn = 23;
  end

  // WATCHDOG
  initial begin
    repeat (400000) @(posedge clk);
    $display("TEST FAILED watchdog at cycle %0d", cyc);
    $finish;
  end

endmodule
