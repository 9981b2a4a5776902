// Netlist of ib_ingress started from X: every control output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_ingress;
  import ib_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 100;
  localparam int unsigned FRAMES = 6;
  localparam int unsigned ELEMENTS = 4;
  localparam int unsigned K_LOG2 = 4;
  localparam int unsigned SNAPSHOTS = (1 << K_LOG2) / 2;  // a frame of K/2 snapshots
  localparam int unsigned MIN_COLUMNS = (FRAMES - 1) * SNAPSHOTS;

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;
  int columns = 0;

  logic [LANES-1:0] rx_tvalid;
  logic [LANES-1:0] rx_tready;
  logic [LANES-1:0][31:0] rx_tdata;
  logic [LANES-1:0] rx_tuser;
  ib_mode_t [1:0] ctrl_mode;
  logic ctrl_dp_hold;
  logic ctrl_dp_clear;
  logic ctrl_ing_mode_req;
  logic ctrl_ing_commit_req;
  logic ing_ctrl_mode_ack;
  logic ing_ctrl_commit_ack;
  logic ing_ctrl_gen;
  logic ing_ctrl_locked;
  logic ing_ctrl_sync_err;
  logic ing_ctrl_frame;
  logic ing_afb_valid;
  ib_col_t ing_afb_col;
  ib_in_t [LANES-1:0] ing_afb_data;

  always #(PERIOD / 2) clk = ~clk;

  ib_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .rx_tvalid(rx_tvalid),
      .rx_tready(rx_tready),
      .rx_tdata(rx_tdata),
      .rx_tuser(rx_tuser),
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
      .ing_afb_valid(ing_afb_valid),
      .ing_afb_col(ing_afb_col),
      .ing_afb_data(ing_afb_data)
  );

  // Mode that control holds after its own reset, with N = 4 and K = 16
  function automatic ib_mode_t test_mode();
    ib_mode_t mode;
    mode.train_en = 1'b0;
    mode.r_decim  = PERIOD_W'(1);
    mode.p_period = PERIOD_W'(1);
    mode.m_beams  = MCNT_W'(1);
    mode.k_log2   = KLOG_W'(K_LOG2);
    mode.n_elem   = NCNT_W'(ELEMENTS);
    mode.tbl_sel  = 1'b0;
    return mode;
  endfunction

  task automatic drive_inputs(input logic unknown);
    logic low;
    low = unknown ? 1'bx : 1'b0;
    rx_tvalid = {LANES{low}};
    rx_tdata = {(LANES * 32) {low}};
    rx_tuser = {LANES{low}};
    ctrl_mode = unknown ? {$bits(ctrl_mode) {1'bx}} : {test_mode(), test_mode()};
    ctrl_dp_hold = unknown ? 1'bx : 1'b1;
    ctrl_dp_clear = low;
    ctrl_ing_mode_req = low;
    ctrl_ing_commit_req = low;
  endtask

  // OUTPUT CHECK
  // Sample data and its column tag are checked only where ing_afb_valid
  // qualifies them, because the alignment FIFOs hold no reset.
  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(rx_tready)
      `IB_KNOWN(ing_ctrl_mode_ack)
      `IB_KNOWN(ing_ctrl_commit_ack)
      `IB_KNOWN(ing_ctrl_gen)
      `IB_KNOWN(ing_ctrl_locked)
      `IB_KNOWN(ing_ctrl_sync_err)
      `IB_KNOWN(ing_ctrl_frame)
      `IB_KNOWN(ing_afb_valid)
      if (ing_afb_valid === 1'b1) begin
        `IB_KNOWN(ing_afb_col)
        `IB_KNOWN(ing_afb_data)
        columns++;
      end
    end
  end

  // SOURCE
  // One snapshot a clock on all four lanes, tuser on the first of each frame.
  // Inputs change at the falling edge, so the cell flops sample them without a race.
  task automatic send_frames();
    int unsigned sent;
    int unsigned beat;
    sent = 0;
    beat = 0;
    while (sent < FRAMES * SNAPSHOTS) begin
      for (int lane = 0; lane < LANES; lane++) begin
        rx_tvalid[lane] = 1'b1;
        rx_tuser[lane]  = (sent % SNAPSHOTS) == 0;
        rx_tdata[lane]  = {16'(sent * 4 + lane), 16'(~(sent * 4 + lane))};
      end
      @(posedge clk);
      if (&rx_tready) sent++;
      beat++;
      @(negedge clk);
      if (beat > 20 * FRAMES * SNAPSHOTS) begin
        errors++;
        $display("%0t: ingress took %0d of %0d snapshots", $time, sent, FRAMES * SNAPSHOTS);
        break;
      end
    end
    rx_tvalid = '0;
    rx_tuser  = '0;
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

    // Enable, lock on the first frame sync and stream
    ctrl_dp_hold = 1'b0;
    repeat (4) @(negedge clk);
    send_frames();
    repeat (IDLE_CLOCKS) @(negedge clk);

    if (ing_ctrl_locked !== 1'b1) begin
      errors++;
      $display("ingress did not lock");
    end
    if (columns < MIN_COLUMNS) begin
      errors++;
      $display("ingress released %0d columns, expected at least %0d", columns, MIN_COLUMNS);
    end
    $display("ib_ingress netlist: %0d columns released, %0d unknown or wrong outputs", columns,
             errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
