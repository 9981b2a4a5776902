// Netlist of ib_scn started from X: every control output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_scn;
  import ib_pkg::*;
  import ib_sgr_pkg::*;
  import ib_axw_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 100;
  localparam int unsigned SCAN_LIMIT = 3000;  // clocks
  localparam int unsigned K_LOG2 = 4;
  localparam int unsigned BINS = 1 << K_LOG2;
  localparam int unsigned DIRECTIONS = 4;
  localparam int unsigned DONE_DELAY = 3;

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;

  logic ctrl_scn_start;
  ib_scn_cfg_t ctrl_scn_cfg;
  logic ctrl_job_clear;
  logic ctrl_dp_clear;
  logic scn_ctrl_busy;
  logic scn_ctrl_done;
  logic scn_ctrl_error;
  logic slv_scn_valid;
  ib_scn_res_t slv_scn_res;
  logic scn_slv_credit;
  logic scn_dmp_req_valid;
  logic dmp_scn_req_ready;
  ib_axw_job_t scn_dmp_req;
  logic scn_dmp_data_valid;
  logic dmp_scn_data_ready;
  logic [AXI_DATA_W-1:0] scn_dmp_data;
  logic dmp_scn_done;
  logic dmp_scn_error;

  always #(PERIOD / 2) clk = ~clk;

  ib_scn u_scn (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_scn_start(ctrl_scn_start),
      .ctrl_scn_cfg(ctrl_scn_cfg),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_dp_clear(ctrl_dp_clear),
      .scn_ctrl_busy(scn_ctrl_busy),
      .scn_ctrl_done(scn_ctrl_done),
      .scn_ctrl_error(scn_ctrl_error),
      .slv_scn_valid(slv_scn_valid),
      .slv_scn_res(slv_scn_res),
      .scn_slv_credit(scn_slv_credit),
      .scn_dmp_req_valid(scn_dmp_req_valid),
      .dmp_scn_req_ready(dmp_scn_req_ready),
      .scn_dmp_req(scn_dmp_req),
      .scn_dmp_data_valid(scn_dmp_data_valid),
      .dmp_scn_data_ready(dmp_scn_data_ready),
      .scn_dmp_data(scn_dmp_data),
      .dmp_scn_done(dmp_scn_done),
      .dmp_scn_error(dmp_scn_error)
  );

  // INPUT DRIVE
  // Control holds the scan configuration at zero in reset. The solver's
  // result is X whenever slv_scn_valid is low.
  task automatic drive_inputs(input logic unknown);
    logic low;
    low = unknown ? 1'bx : 1'b0;
    ctrl_scn_start = low;
    ctrl_scn_cfg = {$bits(ib_scn_cfg_t) {low}};
    ctrl_job_clear = low;
    ctrl_dp_clear = low;
    slv_scn_valid = low;
    slv_scn_res = 'x;
    dmp_scn_req_ready = low;
    dmp_scn_data_ready = low;
    dmp_scn_done = low;
    dmp_scn_error = low;
  endtask

  // OUTPUT CHECK
  // The job fields are checked while scn_dmp_req_valid is high and the beat
  // while scn_dmp_data_valid is high, because the result buffer and the job
  // address flops hold no reset.
  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(scn_ctrl_busy)
      `IB_KNOWN(scn_ctrl_done)
      `IB_KNOWN(scn_ctrl_error)
      `IB_KNOWN(scn_slv_credit)
      `IB_KNOWN(scn_dmp_req_valid)
      `IB_KNOWN(scn_dmp_data_valid)
      if (scn_dmp_req_valid === 1'b1) begin
        `IB_KNOWN(scn_dmp_req)
      end
      if (scn_dmp_data_valid === 1'b1) begin
        `IB_KNOWN(scn_dmp_data)
      end
    end
  end

  // SOLVER AND WRITER
  // The solver hands over one result a clock while it holds a credit, in
  // direction order with the two chains' bins side by side. The writer takes
  // one job at a time and answers done a few clocks after its last beat.
  // Handshakes are noted a quarter clock after the inputs change.
  logic solver_on = 1'b0;
  int unsigned credits = 0;
  int unsigned results_sent = 0;
  int unsigned results_due = 0;
  int unsigned credits_back = 0;
  int unsigned jobs_taken = 0;
  int unsigned beats_taken = 0;
  int unsigned job_beats_left = 0;
  int unsigned error_job = 0;  // job number answered with an error, 0 for none
  int done_wait = -1;
  int unsigned scans_done = 0;
  int unsigned scans_failed = 0;
  int unsigned clock_count = 0;
  logic req_fire = 1'b0;
  logic data_fire = 1'b0;
  logic credit_seen = 1'b0;

  function automatic ib_scn_res_t result_of(input int unsigned index);
    ib_scn_res_t result;
    int unsigned direction;
    int unsigned bin;
    direction = index / BINS;
    bin = index % BINS;
    result.bin = BIN_W'(bin);
    result.dir = DIR_W'(direction);
    result.zero = (index % 7) == 3;
    result.exp = EXP_W'(index % 5);
    result.r = {PFX_W'(-int'(index % 3)), 1'b1, (PF_M_W - 1)'(index * 977)};
    return result;
  endfunction

  always @(negedge clk) begin
    clock_count++;

    if (credit_seen) credits++;
    if (credit_seen) credits_back++;
    if (solver_on && results_sent < results_due && credits > 0) begin
      slv_scn_valid = 1'b1;
      slv_scn_res   = result_of(results_sent);
      results_sent++;
      credits--;
    end else begin
      slv_scn_valid = 1'b0;
      slv_scn_res   = 'x;
    end

    dmp_scn_done  = 1'b0;
    dmp_scn_error = 1'b0;
    if (req_fire) begin
      jobs_taken++;
      job_beats_left = scn_dmp_req.beats;
    end
    if (data_fire) begin
      beats_taken++;
      job_beats_left--;
      if (job_beats_left == 0) done_wait = DONE_DELAY;
    end
    if (done_wait == 0) begin
      dmp_scn_done  = 1'b1;
      dmp_scn_error = jobs_taken == error_job;
    end
    if (done_wait >= 0) done_wait--;
    if (rst_n === 1'b1) begin
      dmp_scn_req_ready  = job_beats_left == 0 && done_wait < 0 && !dmp_scn_done;
      dmp_scn_data_ready = job_beats_left != 0 && (clock_count % 4) != 1;
    end
    if (scn_ctrl_done === 1'b1) scans_done++;
    if (scn_ctrl_error === 1'b1) scans_failed++;

    #(PERIOD / 4);
    req_fire = scn_dmp_req_valid === 1'b1 && dmp_scn_req_ready === 1'b1;
    data_fire = scn_dmp_data_valid === 1'b1 && dmp_scn_data_ready === 1'b1;
    credit_seen = scn_slv_credit === 1'b1;
  end

  task automatic run_scan(input logic sum_bins, input int unsigned failing_job);
    int unsigned done_before;
    done_before = scans_done;
    error_job = failing_job == 0 ? 0 : jobs_taken + failing_job;
    ctrl_scn_start = 1'b1;
    ctrl_scn_cfg.k_log2 = KLOG_W'(K_LOG2);
    ctrl_scn_cfg.last_dir = DIR_W'(DIRECTIONS - 1);
    ctrl_scn_cfg.sum_bins = sum_bins;
    ctrl_scn_cfg.base = JOB_AW'(28'h000_1000);
    credits = SCN_CREDITS;
    results_sent = 0;
    results_due = BINS * DIRECTIONS;
    solver_on = 1'b1;
    @(negedge clk);
    ctrl_scn_start = 1'b0;
    for (int clock = 0; clock < SCAN_LIMIT && scans_done == done_before; clock++) begin
      @(negedge clk);
    end
    if (scans_done == done_before) begin
      errors++;
      $display("%0t: scan did not end, %0d results sent, %0d jobs", $time, results_sent,
               jobs_taken);
    end
    solver_on = 1'b0;
    repeat (20) @(negedge clk);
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

    // Per-bin scan, summed scan, and a scan whose job fails
    run_scan(1'b0, 0);
    run_scan(1'b1, 0);
    run_scan(1'b0, 1);
    if (scans_failed != 1) begin
      errors++;
      $display("%0d scans reported an error, expected 1", scans_failed);
    end

    // Clear in the middle of a scan
    ctrl_scn_start = 1'b1;
    ctrl_scn_cfg.sum_bins = 1'b0;
    credits = SCN_CREDITS;
    results_sent = 0;
    solver_on = 1'b1;
    @(negedge clk);
    ctrl_scn_start = 1'b0;
    repeat (20) @(negedge clk);
    solver_on = 1'b0;
    ctrl_job_clear = 1'b1;
    @(negedge clk);
    ctrl_job_clear = 1'b0;
    repeat (IDLE_CLOCKS) @(negedge clk);
    if (scn_ctrl_busy !== 1'b0) begin
      errors++;
      $display("scan unit busy after the clear");
    end

    $display(
        "ib_scn netlist: %0d scans, %0d with error, %0d jobs, %0d beats, %0d credits back, %0d unknown or wrong outputs",
        scans_done, scans_failed, jobs_taken, beats_taken, credits_back, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
