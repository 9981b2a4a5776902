// Netlist of ib_axw started from X: every control output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_axw;
  import ib_pkg::*;
  import ib_axw_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 100;
  localparam int unsigned JOB_LIMIT = 2000;  // clocks
  localparam int unsigned RESPONSE_DELAY = 3;

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;

  // JOB PORT
  logic job_axw_req_valid;
  logic axw_job_req_ready;
  ib_axw_job_t job_axw_req;
  logic job_axw_data_valid;
  logic axw_job_data_ready;
  logic [AXI_DATA_W-1:0] job_axw_data;
  logic axw_job_done;
  logic axw_job_error;

  // CONTROL
  logic ctrl_axw_clear;
  logic ctrl_axw_error_clear;
  logic axw_ctrl_idle;
  logic axw_ctrl_error;
  logic axw_ctrl_error_irq;

  // AXI4
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;

  always #(PERIOD / 2) clk = ~clk;

  ib_axw u_axw (
      .clk(clk),
      .rst_n(rst_n),
      .job_axw_req_valid(job_axw_req_valid),
      .axw_job_req_ready(axw_job_req_ready),
      .job_axw_req(job_axw_req),
      .job_axw_data_valid(job_axw_data_valid),
      .axw_job_data_ready(axw_job_data_ready),
      .job_axw_data(job_axw_data),
      .axw_job_done(axw_job_done),
      .axw_job_error(axw_job_error),
      .ctrl_axw_clear(ctrl_axw_clear),
      .ctrl_axw_error_clear(ctrl_axw_error_clear),
      .axw_ctrl_idle(axw_ctrl_idle),
      .axw_ctrl_error(axw_ctrl_error),
      .axw_ctrl_error_irq(axw_ctrl_error_irq),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock(axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready)
  );

  // INPUT DRIVE
  // The dump unit and control hold their valids and clears low in reset.
  // Job fields and data are X whenever their valid is low.
  task automatic drive_inputs(input logic unknown);
    logic low;
    low = unknown ? 1'bx : 1'b0;
    job_axw_req_valid = low;
    job_axw_req = 'x;
    job_axw_data_valid = low;
    job_axw_data = 'x;
    ctrl_axw_clear = low;
    ctrl_axw_error_clear = low;
    axi_awready = low;
    axi_wready = low;
    axi_bvalid = low;
    axi_bid = 'x;
    axi_bresp = 'x;
  endtask

  // OUTPUT CHECK
  // AW fields are checked while axi_awvalid is high and W fields while
  // axi_wvalid is high, because they come from the burst buffer and its
  // address flops, which hold no reset.
  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(axw_job_req_ready)
      `IB_KNOWN(axw_job_data_ready)
      `IB_KNOWN(axw_job_done)
      `IB_KNOWN(axw_job_error)
      `IB_KNOWN(axw_ctrl_idle)
      `IB_KNOWN(axw_ctrl_error)
      `IB_KNOWN(axw_ctrl_error_irq)
      `IB_KNOWN(axi_awid)
      `IB_KNOWN(axi_awsize)
      `IB_KNOWN(axi_awburst)
      `IB_KNOWN(axi_awlock)
      `IB_KNOWN(axi_awcache)
      `IB_KNOWN(axi_awprot)
      `IB_KNOWN(axi_awvalid)
      `IB_KNOWN(axi_wvalid)
      `IB_KNOWN(axi_bready)
      if (axi_awvalid === 1'b1) begin
        `IB_KNOWN(axi_awaddr)
        `IB_KNOWN(axi_awlen)
      end
      if (axi_wvalid === 1'b1) begin
        `IB_KNOWN(axi_wdata)
        `IB_KNOWN(axi_wstrb)
        `IB_KNOWN(axi_wlast)
      end
    end
  end

  // JOB SOURCE AND AXI4 MEMORY
  // Inputs change at the falling edge. A quarter clock later the handshakes
  // that the next rising edge will take are noted, so the testbench never
  // reads a flop output in the clock edge that moves it.
  logic source_on = 1'b0;
  logic memory_on = 1'b0;
  int unsigned job_beats = 0;
  int unsigned beats_sent = 0;
  int unsigned bursts_taken = 0;
  int unsigned beats_taken = 0;
  int unsigned responses = 0;
  int unsigned error_burst = 0;  // burst number answered with SLVERR, 0 for none
  int unsigned jobs_done = 0;
  int unsigned jobs_failed = 0;
  int unsigned clock_count = 0;
  logic req_fire = 1'b0;
  logic data_fire = 1'b0;
  logic aw_fire = 1'b0;
  logic w_last_fire = 1'b0;
  logic w_fire = 1'b0;
  logic b_fire = 1'b0;
  int unsigned response_wait[$];

  always @(negedge clk) begin
    clock_count++;

    // Job port
    if (source_on) begin
      if (req_fire) begin
        job_axw_req_valid = 1'b0;
        job_axw_req = 'x;
      end
      if (data_fire) beats_sent++;
      if (job_axw_data_valid !== 1'b1 || data_fire) begin
        job_axw_data_valid = !job_axw_req_valid && beats_sent < job_beats && (clock_count % 5) != 0;
      end
      if (beats_sent >= job_beats) job_axw_data_valid = 1'b0;
      if (job_axw_data_valid) job_axw_data = {4{32'(beats_sent) ^ 32'hA5C3_0000}};
      else job_axw_data = 'x;
    end
    if (axw_job_done === 1'b1) jobs_done++;
    if (axw_job_error === 1'b1) jobs_failed++;

    // Write address and data
    if (memory_on) begin
      if (aw_fire) bursts_taken++;
      if (w_fire) beats_taken++;
      if (w_last_fire) response_wait.push_back(RESPONSE_DELAY);
      if (b_fire) begin
        void'(response_wait.pop_front());
        responses++;
      end
      foreach (response_wait[index]) if (response_wait[index] > 0) response_wait[index]--;
      axi_awready = (clock_count % 3) != 1;
      axi_wready  = (clock_count % 4) != 2;
      axi_bvalid  = response_wait.size() > 0 && response_wait[0] == 0;
      axi_bid     = axi_bvalid ? AXW_ID : 'x;
      if (!axi_bvalid) axi_bresp = 'x;
      else if (responses + 1 == error_burst) axi_bresp = 2'b10;
      else axi_bresp = 2'b00;
    end

    #(PERIOD / 4);
    req_fire = job_axw_req_valid === 1'b1 && axw_job_req_ready === 1'b1;
    data_fire = job_axw_data_valid === 1'b1 && axw_job_data_ready === 1'b1;
    aw_fire = axi_awvalid === 1'b1 && axi_awready === 1'b1;
    w_fire = axi_wvalid === 1'b1 && axi_wready === 1'b1;
    w_last_fire = w_fire && axi_wlast === 1'b1;
    b_fire = axi_bvalid === 1'b1 && axi_bready === 1'b1;
  end

  // Offer one job and wait for its done pulse, or for the clock limit.
  task automatic run_job(input logic [AXW_BEAT_AW-1:0] address, input int unsigned beats);
    int unsigned done_before;
    done_before = jobs_done;
    job_beats = beats;
    beats_sent = 0;
    job_axw_req.addr = address;
    job_axw_req.beats = AXW_LEN_W'(beats);
    job_axw_req_valid = 1'b1;
    for (int clock = 0; clock < JOB_LIMIT && jobs_done == done_before; clock++) @(negedge clk);
    if (jobs_done == done_before) begin
      errors++;
      $display("%0t: job of %0d beats at %h did not finish", $time, beats, address);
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
    if (axw_ctrl_idle !== 1'b1 || axw_job_req_ready !== 1'b1) begin
      errors++;
      $display("%0t: writer not idle and ready after reset", $time);
    end

    // Clean job over three bursts, split at the 16-beat chunk
    @(negedge clk);
    source_on = 1'b1;
    memory_on = 1'b1;
    run_job(AXW_BEAT_AW'(28'h000_000C), 24);
    if (bursts_taken != 3 || beats_taken != 24 || jobs_failed != 0) begin
      errors++;
      $display("%0t: clean job took %0d bursts and %0d beats", $time, bursts_taken, beats_taken);
    end
    repeat (20) @(negedge clk);

    // SLVERR on the first burst, then the error clear
    error_burst = responses + 1;
    run_job(AXW_BEAT_AW'(28'h000_0100), 20);
    repeat (10) @(negedge clk);
    if (jobs_failed != 1 || axw_ctrl_error !== 1'b1) begin
      errors++;
      $display("%0t: SLVERR not reported, %0d failed jobs", $time, jobs_failed);
    end
    ctrl_axw_error_clear = 1'b1;
    @(negedge clk);
    ctrl_axw_error_clear = 1'b0;
    repeat (10) @(negedge clk);
    if (axw_ctrl_error !== 1'b0) begin
      errors++;
      $display("%0t: error status held after the clear", $time);
    end
    error_burst = 0;

    // Clear in the middle of a long job
    job_beats = 48;
    beats_sent = 0;
    job_axw_req.addr = AXW_BEAT_AW'(28'h000_0200);
    job_axw_req.beats = AXW_LEN_W'(48);
    job_axw_req_valid = 1'b1;
    while (beats_sent < 20) @(negedge clk);
    ctrl_axw_clear = 1'b1;
    @(negedge clk);
    ctrl_axw_clear = 1'b0;
    job_beats = 0;
    for (int clock = 0; clock < JOB_LIMIT && axw_ctrl_idle !== 1'b1; clock++) @(negedge clk);
    if (axw_ctrl_idle !== 1'b1) begin
      errors++;
      $display("%0t: writer not idle after the clear", $time);
    end
    repeat (20) @(negedge clk);

    // One more clean job after the clear
    run_job(AXW_BEAT_AW'(28'h000_0400), 5);
    repeat (IDLE_CLOCKS) @(negedge clk);

    $display(
        "ib_axw netlist: %0d jobs done, %0d with error, %0d bursts, %0d beats, %0d unknown or wrong outputs",
        jobs_done, jobs_failed, bursts_taken, beats_taken, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
