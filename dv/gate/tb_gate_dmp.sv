// Netlist of ib_dmp started from X: every control output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_dmp;
  import ib_pkg::*;
  import ib_axw_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 100;
  localparam int unsigned JOB_LIMIT = 8000;  // clocks
  localparam int unsigned ELEMENTS = 4;
  localparam int unsigned K_LOG2 = 4;
  localparam int unsigned BEAMS = 2;
  localparam int unsigned STATE_BEATS = (1 << K_LOG2) * (1 + ELEMENTS * (ELEMENTS + 1) / 2);
  localparam int unsigned WEIGHT_BEATS = (1 << K_LOG2) * ELEMENTS * BEAMS / 4;
  localparam int unsigned WEIGHT_WORDS = WEIGHT_BEATS / 8;
  localparam int unsigned SCAN_BEATS = 6;
  localparam int unsigned DONE_DELAY = 3;

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;

  logic ctrl_job_clear;
  ib_mode_t ctrl_dmp_mode;
  logic ctrl_dmp_wdump_start;
  logic [JOB_AW-1:0] ctrl_dmp_wdump_base;
  logic ctrl_dmp_sdump_start;
  logic [JOB_AW-1:0] ctrl_dmp_sdump_base;
  logic dmp_ctrl_wdump_busy;
  logic dmp_ctrl_wdump_done;
  logic dmp_ctrl_sdump_busy;
  logic dmp_ctrl_sdump_done;
  logic dmp_ctrl_dump_error;
  ib_tbl_req_t ctrl_tbl_req;
  ib_tbl_rsp_t dmp_ctrl_tbl_rsp;
  ib_tbl_req_t dmp_tst_tbl_req;
  ib_tbl_rsp_t tst_dmp_tbl_rsp;
  logic bwe_wst_rd_en;
  logic [WORD_AW-1:0] bwe_wst_rd_addr;
  logic [MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam;
  ib_wgt_t [MACS-1:0] wst_bwe_rd_data;
  logic [BEAM_MAX-1:0] wst_bwe_valid;
  logic scn_dmp_req_valid;
  logic dmp_scn_req_ready;
  ib_axw_job_t scn_dmp_req;
  logic scn_dmp_data_valid;
  logic dmp_scn_data_ready;
  logic [AXI_DATA_W-1:0] scn_dmp_data;
  logic dmp_scn_done;
  logic dmp_scn_error;
  logic job_axw_req_valid;
  logic axw_job_req_ready;
  ib_axw_job_t job_axw_req;
  logic job_axw_data_valid;
  logic axw_job_data_ready;
  logic [AXI_DATA_W-1:0] job_axw_data;
  logic axw_job_done;
  logic axw_job_error;

  always #(PERIOD / 2) clk = ~clk;

  ib_dmp u_dmp (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_dmp_mode(ctrl_dmp_mode),
      .ctrl_dmp_wdump_start(ctrl_dmp_wdump_start),
      .ctrl_dmp_wdump_base(ctrl_dmp_wdump_base),
      .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
      .ctrl_dmp_sdump_base(ctrl_dmp_sdump_base),
      .dmp_ctrl_wdump_busy(dmp_ctrl_wdump_busy),
      .dmp_ctrl_wdump_done(dmp_ctrl_wdump_done),
      .dmp_ctrl_sdump_busy(dmp_ctrl_sdump_busy),
      .dmp_ctrl_sdump_done(dmp_ctrl_sdump_done),
      .dmp_ctrl_dump_error(dmp_ctrl_dump_error),
      .ctrl_tbl_req(ctrl_tbl_req),
      .dmp_ctrl_tbl_rsp(dmp_ctrl_tbl_rsp),
      .dmp_tst_tbl_req(dmp_tst_tbl_req),
      .tst_dmp_tbl_rsp(tst_dmp_tbl_rsp),
      .bwe_wst_rd_en(bwe_wst_rd_en),
      .bwe_wst_rd_addr(bwe_wst_rd_addr),
      .bwe_wst_rd_beam(bwe_wst_rd_beam),
      .wst_bwe_rd_data(wst_bwe_rd_data),
      .wst_bwe_valid(wst_bwe_valid),
      .scn_dmp_req_valid(scn_dmp_req_valid),
      .dmp_scn_req_ready(dmp_scn_req_ready),
      .scn_dmp_req(scn_dmp_req),
      .scn_dmp_data_valid(scn_dmp_data_valid),
      .dmp_scn_data_ready(dmp_scn_data_ready),
      .scn_dmp_data(scn_dmp_data),
      .dmp_scn_done(dmp_scn_done),
      .dmp_scn_error(dmp_scn_error),
      .job_axw_req_valid(job_axw_req_valid),
      .axw_job_req_ready(axw_job_req_ready),
      .job_axw_req(job_axw_req),
      .job_axw_data_valid(job_axw_data_valid),
      .axw_job_data_ready(axw_job_data_ready),
      .job_axw_data(job_axw_data),
      .axw_job_done(axw_job_done),
      .axw_job_error(axw_job_error)
  );

  // Mode that control holds after its own reset, with M changed for traffic
  function automatic ib_mode_t test_mode(input int unsigned beams);
    ib_mode_t mode;
    mode.train_en = 1'b0;
    mode.r_decim  = PERIOD_W'(1);
    mode.p_period = PERIOD_W'(1);
    mode.m_beams  = MCNT_W'(beams);
    mode.k_log2   = KLOG_W'(K_LOG2);
    mode.n_elem   = NCNT_W'(ELEMENTS);
    mode.tbl_sel  = 1'b0;
    return mode;
  endfunction

  function automatic ib_tbl_rsp_t table_answer(input logic ack, input logic [TBL_DW-1:0] data);
    ib_tbl_rsp_t answer;
    answer.ack  = ack;
    answer.err  = 1'b0;
    answer.data = data;
    return answer;
  endfunction

  // INPUT DRIVE
  // Control, the scan unit, the state store and the writer hold their
  // valids, starts and acks low in reset, and the weight store its valid
  // flags. Addresses, beats and read data are X whenever their valid is
  // low, as are the weight read data of the store, which has no reset.
  task automatic drive_inputs(input logic unknown);
    logic low;
    low = unknown ? 1'bx : 1'b0;
    ctrl_job_clear = low;
    ctrl_dmp_mode = unknown ? 'x : test_mode(1);
    ctrl_dmp_wdump_start = low;
    ctrl_dmp_wdump_base = {JOB_AW{low}};
    ctrl_dmp_sdump_start = low;
    ctrl_dmp_sdump_base = {JOB_AW{low}};
    ctrl_tbl_req = {$bits(ib_tbl_req_t) {low}};
    tst_dmp_tbl_rsp = unknown ? 'x : table_answer(1'b0, 'x);
    bwe_wst_rd_en = low;
    bwe_wst_rd_addr = 'x;
    bwe_wst_rd_beam = 'x;
    wst_bwe_rd_data = 'x;
    wst_bwe_valid = {BEAM_MAX{low}};
    scn_dmp_req_valid = low;
    scn_dmp_req = 'x;
    scn_dmp_data_valid = low;
    scn_dmp_data = 'x;
    axw_job_req_ready = low;
    axw_job_data_ready = low;
    axw_job_done = low;
    axw_job_error = low;
  endtask

  // OUTPUT CHECK
  // Table read data is checked while its ack is high, the writer job while
  // job_axw_req_valid is high and the beat while job_axw_data_valid is high,
  // because they pass through flops and queues that hold no reset.
  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(dmp_ctrl_wdump_busy)
      `IB_KNOWN(dmp_ctrl_wdump_done)
      `IB_KNOWN(dmp_ctrl_sdump_busy)
      `IB_KNOWN(dmp_ctrl_sdump_done)
      `IB_KNOWN(dmp_ctrl_dump_error)
      `IB_KNOWN(dmp_ctrl_tbl_rsp.ack)
      `IB_KNOWN(dmp_ctrl_tbl_rsp.err)
      `IB_KNOWN(dmp_tst_tbl_req.wr)
      `IB_KNOWN(dmp_tst_tbl_req.rd)
      `IB_KNOWN(dmp_scn_req_ready)
      `IB_KNOWN(dmp_scn_data_ready)
      `IB_KNOWN(dmp_scn_done)
      `IB_KNOWN(dmp_scn_error)
      `IB_KNOWN(job_axw_req_valid)
      `IB_KNOWN(job_axw_data_valid)
      if (dmp_ctrl_tbl_rsp.ack === 1'b1) begin
        `IB_KNOWN(dmp_ctrl_tbl_rsp.data)
      end
      if (dmp_tst_tbl_req.rd === 1'b1 || dmp_tst_tbl_req.wr === 1'b1) begin
        `IB_KNOWN(dmp_tst_tbl_req)
      end
      if (job_axw_req_valid === 1'b1) begin
        `IB_KNOWN(job_axw_req)
      end
      if (job_axw_data_valid === 1'b1) begin
        `IB_KNOWN(job_axw_data)
      end
    end
  end

  // STATE STORE, ENGINE, SCAN SOURCE AND WRITER
  // Every agent changes its inputs at the falling edge, and the handshakes
  // that the next rising edge takes are noted a quarter clock later.
  logic agents_on = 1'b0;
  logic engine_on = 1'b0;
  int unsigned clock_count = 0;

  // State store: one ack in the clock after a read is raised
  logic table_rd_seen = 1'b0;
  logic table_acked = 1'b0;
  int unsigned table_reads = 0;

  // Engine: reads the weight words of every beam in turn, data two clocks on
  int unsigned engine_address = 0;
  logic [WST_RD_LAT-1:0] engine_pipe = '0;

  // Scan source
  int unsigned scan_beats_left = 0;
  logic scan_req_fire = 1'b0;
  logic scan_data_fire = 1'b0;

  // Writer
  int unsigned writer_beats_left = 0;
  int done_wait = -1;
  logic writer_busy = 1'b0;
  logic fail_next_job = 1'b0;
  logic job_failing = 1'b0;
  logic writer_req_fire = 1'b0;
  logic writer_data_fire = 1'b0;
  int unsigned writer_jobs = 0;
  int unsigned writer_beats = 0;
  int unsigned scan_jobs_done = 0;
  int unsigned weight_dumps = 0;
  int unsigned state_dumps = 0;
  int unsigned dump_errors = 0;

  always @(negedge clk) begin
    clock_count++;

    if (agents_on) begin
      // state store
      if (table_acked) begin
        tst_dmp_tbl_rsp = table_answer(1'b0, 'x);
        table_acked = 1'b0;
      end else if (table_rd_seen) begin
        tst_dmp_tbl_rsp = table_answer(1'b1, 32'(table_reads * 3 + 1));
        table_acked = 1'b1;
        table_reads++;
      end

      // engine
      engine_pipe = {engine_pipe[WST_RD_LAT-2:0], bwe_wst_rd_en === 1'b1};
      if (engine_pipe[WST_RD_LAT-1]) begin
        for (int mac = 0; mac < MACS; mac++) wst_bwe_rd_data[mac] = 32'(clock_count * 64 + mac);
      end else begin
        wst_bwe_rd_data = 'x;
      end
      if (engine_on && (clock_count % 2) == 0) begin
        bwe_wst_rd_en   = 1'b1;
        bwe_wst_rd_addr = WORD_AW'(engine_address % WEIGHT_WORDS);
        for (int mac = 0; mac < MACS; mac++) bwe_wst_rd_beam[mac] = BEAM_W'(mac % BEAMS);
        engine_address++;
      end else begin
        bwe_wst_rd_en   = 1'b0;
        bwe_wst_rd_addr = 'x;
        bwe_wst_rd_beam = 'x;
      end

      // scan source
      if (scan_req_fire) begin
        scn_dmp_req_valid = 1'b0;
        scn_dmp_req = 'x;
      end
      if (scan_data_fire) scan_beats_left--;
      if (scn_dmp_data_valid !== 1'b1 || scan_data_fire) begin
        scn_dmp_data_valid = !scn_dmp_req_valid && scan_beats_left != 0;
      end
      if (scn_dmp_data_valid) scn_dmp_data = {4{32'(scan_beats_left) ^ 32'h5CA0_0000}};
      else scn_dmp_data = 'x;

      // writer
      axw_job_done  = 1'b0;
      axw_job_error = 1'b0;
      if (writer_req_fire) begin
        writer_busy = 1'b1;
        writer_jobs++;
        writer_beats_left = job_axw_req.beats;
        job_failing = fail_next_job;
        fail_next_job = 1'b0;
        if (writer_beats_left == 0) done_wait = DONE_DELAY;
      end
      if (writer_data_fire) begin
        writer_beats++;
        writer_beats_left--;
        if (writer_beats_left == 0) done_wait = DONE_DELAY;
      end
      if (done_wait == 0) begin
        axw_job_done  = 1'b1;
        axw_job_error = job_failing;
        writer_busy   = 1'b0;
      end
      if (done_wait >= 0) done_wait--;
      axw_job_req_ready  = !writer_busy;
      axw_job_data_ready = writer_beats_left != 0 && (clock_count % 4) != 1;

      if (dmp_scn_done === 1'b1) scan_jobs_done++;
      if (dmp_ctrl_wdump_done === 1'b1) weight_dumps++;
      if (dmp_ctrl_sdump_done === 1'b1) state_dumps++;
      if (dmp_ctrl_dump_error === 1'b1) dump_errors++;
    end

    #(PERIOD / 4);
    table_rd_seen = dmp_tst_tbl_req.rd === 1'b1 && !table_acked && tst_dmp_tbl_rsp.ack !== 1'b1;
    scan_req_fire = scn_dmp_req_valid === 1'b1 && dmp_scn_req_ready === 1'b1;
    scan_data_fire = scn_dmp_data_valid === 1'b1 && dmp_scn_data_ready === 1'b1;
    writer_req_fire = job_axw_req_valid === 1'b1 && axw_job_req_ready === 1'b1;
    writer_data_fire = job_axw_data_valid === 1'b1 && axw_job_data_ready === 1'b1;
  end

  typedef enum {
    SCAN_JOB,
    WEIGHT_DUMP,
    STATE_DUMP
  } event_e;

  function automatic int unsigned count_of(input event_e which);
    case (which)
      SCAN_JOB: return scan_jobs_done;
      WEIGHT_DUMP: return weight_dumps;
      default: return state_dumps;
    endcase
  endfunction

  task automatic wait_for(input string name, input event_e which, input int unsigned target);
    for (int clock = 0; clock < JOB_LIMIT && count_of(which) < target; clock++) @(negedge clk);
    if (count_of(which) < target) begin
      errors++;
      $display("%0t: %s did not finish", $time, name);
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
    repeat (IDLE_CLOCKS) @(negedge clk);
    agents_on = 1'b1;
    ctrl_dmp_mode = test_mode(BEAMS);
    wst_bwe_valid = BEAM_MAX'((1 << BEAMS) - 1);
    engine_on = 1'b1;

    // Host read of the state table, held until its answer as control does
    ctrl_tbl_req = '0;
    ctrl_tbl_req.rd = 1'b1;
    ctrl_tbl_req.id = TBL_STATE;
    ctrl_tbl_req.bank = 1'b1;
    ctrl_tbl_req.addr = TBL_AW'(20);
    for (int clock = 0; clock < 20 && dmp_ctrl_tbl_rsp.ack !== 1'b1; clock++) @(negedge clk);
    if (dmp_ctrl_tbl_rsp.ack !== 1'b1) begin
      errors++;
      $display("%0t: host table read not answered", $time);
    end
    @(negedge clk);
    ctrl_tbl_req = '0;
    repeat (10) @(negedge clk);

    // Scan job through the arbiter
    scn_dmp_req.beats = AXW_LEN_W'(SCAN_BEATS);
    scn_dmp_req.addr  = AXW_BEAT_AW'(28'h000_2000);
    scn_dmp_req_valid = 1'b1;
    scan_beats_left   = SCAN_BEATS;
    wait_for("scan job", SCAN_JOB, 1);
    repeat (10) @(negedge clk);

    // Both dumps at once, the state dump answered with an error
    ctrl_dmp_wdump_base  = JOB_AW'(28'h000_3000);
    ctrl_dmp_sdump_base  = JOB_AW'(28'h000_4000);
    ctrl_dmp_wdump_start = 1'b1;
    ctrl_dmp_sdump_start = 1'b1;
    @(negedge clk);
    ctrl_dmp_wdump_start = 1'b0;
    ctrl_dmp_sdump_start = 1'b0;
    wait_for("weight dump", WEIGHT_DUMP, 1);
    fail_next_job = !writer_busy;
    wait_for("state dump", STATE_DUMP, 1);
    if (dump_errors != 1) begin
      errors++;
      $display("%0t: %0d dump errors, expected 1", $time, dump_errors);
    end
    repeat (10) @(negedge clk);

    // State dump cut by a clear
    fail_next_job = 1'b0;
    ctrl_dmp_sdump_start = 1'b1;
    @(negedge clk);
    ctrl_dmp_sdump_start = 1'b0;
    repeat (300) @(negedge clk);
    ctrl_job_clear = 1'b1;
    @(negedge clk);
    ctrl_job_clear = 1'b0;
    for (int clock = 0; clock < 100 && (dmp_ctrl_sdump_busy !== 1'b0 || writer_busy); clock++) begin
      @(negedge clk);
    end
    engine_on = 1'b0;
    repeat (IDLE_CLOCKS) @(negedge clk);
    if (dmp_ctrl_sdump_busy !== 1'b0 || dmp_ctrl_wdump_busy !== 1'b0) begin
      errors++;
      $display("%0t: dump busy after the clear", $time);
    end

    $display(
        "ib_dmp netlist: %0d writer jobs, %0d beats, %0d table reads, %0d unknown or wrong outputs",
        writer_jobs, writer_beats, table_reads, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
