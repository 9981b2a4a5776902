// Netlist of ib_egress started from X: every control output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_egress;
  import ib_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 100;
  localparam int unsigned BEAMS = 6;
  localparam int unsigned FRAME_SAMPLES = 8;
  localparam int unsigned SAMPLES = 48;
  localparam int unsigned STALL_SAMPLES = 80;  // more than a lane holds
  localparam int unsigned STALLED_LANE = 3;

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;

  logic ctrl_dp_hold;
  logic ctrl_dp_clear;
  ib_mode_t [1:0] ctrl_mode;
  logic sfb_egr_valid;
  ib_osm_t sfb_egr_beat;
  ib_out_t [BEAM_MAX-1:0] sfb_egr_data;
  logic [LANES-1:0] tx_tvalid;
  logic [LANES-1:0] tx_tready;
  logic [LANES-1:0][63:0] tx_tdata;
  logic [LANES-1:0][7:0] tx_tkeep;
  logic [LANES-1:0] tx_tuser;
  logic egr_ctrl_quiet;
  logic egr_ctrl_sof;
  logic egr_ctrl_gen;
  logic [LANES-1:0] egr_ctrl_drop;

  always #(PERIOD / 2) clk = ~clk;

  ib_egress u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_hold(ctrl_dp_hold),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .sfb_egr_valid(sfb_egr_valid),
      .sfb_egr_beat(sfb_egr_beat),
      .sfb_egr_data(sfb_egr_data),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_tdata(tx_tdata),
      .tx_tkeep(tx_tkeep),
      .tx_tuser(tx_tuser),
      .egr_ctrl_quiet(egr_ctrl_quiet),
      .egr_ctrl_sof(egr_ctrl_sof),
      .egr_ctrl_gen(egr_ctrl_gen),
      .egr_ctrl_drop(egr_ctrl_drop)
  );

  // Mode that control holds after its own reset, with M changed for traffic
  function automatic ib_mode_t test_mode(input int unsigned beams);
    ib_mode_t mode;
    mode.train_en = 1'b0;
    mode.r_decim  = PERIOD_W'(1);
    mode.p_period = PERIOD_W'(1);
    mode.m_beams  = MCNT_W'(beams);
    mode.k_log2   = KLOG_W'(KLOG_MIN);
    mode.n_elem   = NCNT_W'(4);
    mode.tbl_sel  = 1'b0;
    return mode;
  endfunction

  // INPUT DRIVE
  // The synthesis filter bank holds its beat and samples without reset, so
  // they are X whenever sfb_egr_valid is low.
  task automatic drive_inputs(input logic unknown);
    logic low;
    low = unknown ? 1'bx : 1'b0;
    ctrl_dp_hold = unknown ? 1'bx : 1'b1;
    ctrl_dp_clear = low;
    ctrl_mode = unknown ? {$bits(ctrl_mode) {1'bx}} : {test_mode(1), test_mode(1)};
    sfb_egr_valid = low;
    sfb_egr_beat = 'x;
    sfb_egr_data = 'x;
    tx_tready = {LANES{low}};
  endtask

  // OUTPUT CHECK
  // Lane data, keep and user bits are checked only while their lane's
  // tx_tvalid is high, because the lane FIFOs hold no reset.
  int unsigned lane_beats[LANES];
  int unsigned sof_seen = 0;
  int unsigned drops_seen = 0;

  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(tx_tvalid)
      `IB_KNOWN(egr_ctrl_quiet)
      `IB_KNOWN(egr_ctrl_sof)
      `IB_KNOWN(egr_ctrl_gen)
      `IB_KNOWN(egr_ctrl_drop)
      for (int lane = 0; lane < LANES; lane++) begin
        if (tx_tvalid[lane] === 1'b1) begin
          `IB_KNOWN(tx_tdata[lane])
          `IB_KNOWN(tx_tkeep[lane])
          `IB_KNOWN(tx_tuser[lane])
        end
      end
      if (egr_ctrl_sof === 1'b1) sof_seen++;
      if (egr_ctrl_drop !== '0) drops_seen++;
    end
  end

  // SINK
  // Ready follows a fixed pattern per lane. The beats that the next rising
  // edge takes are counted a quarter clock after the inputs change.
  logic sink_on = 1'b0;
  logic [LANES-1:0] stalled = '0;
  int unsigned clock_count = 0;

  always @(negedge clk) begin
    clock_count++;
    if (sink_on) begin
      for (int lane = 0; lane < LANES; lane++) begin
        tx_tready[lane] = !stalled[lane] && ((clock_count + lane) % 3) != 0;
      end
    end
    #(PERIOD / 4);
    for (int lane = 0; lane < LANES; lane++) begin
      if (tx_tvalid[lane] === 1'b1 && tx_tready[lane] === 1'b1) lane_beats[lane]++;
    end
  end

  // SOURCE
  // One output sample of every beam a clock, with gaps, sof on the first
  // sample of each frame.
  task automatic send_samples(input int unsigned count);
    for (int unsigned sample = 0; sample < count; sample ++) begin
      sfb_egr_valid = 1'b1;
      sfb_egr_beat.sof = (sample % FRAME_SAMPLES) == 0;
      sfb_egr_beat.gen = 1'b0;
      for (int beam = 0; beam < BEAM_MAX; beam++) begin
        sfb_egr_data[beam] = {~16'(sample * 16 + beam), 16'(sample * 16 + beam)};
      end
      @(negedge clk);
      sfb_egr_valid = 1'b0;
      sfb_egr_beat  = 'x;
      sfb_egr_data  = 'x;
      if (sample % 4 == 3) @(negedge clk);
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned expected;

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

    // Six beams, so lanes 0 and 1 carry two
    ctrl_mode = {test_mode(1), test_mode(BEAMS)};
    ctrl_dp_hold = 1'b0;
    sink_on = 1'b1;
    repeat (4) @(negedge clk);
    send_samples(SAMPLES);
    repeat (IDLE_CLOCKS) @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_beats[lane] != SAMPLES) begin
        errors++;
        $display("lane %0d sent %0d of %0d samples", lane, lane_beats[lane], SAMPLES);
      end
    end
    if (egr_ctrl_quiet !== 1'b1 || sof_seen != SAMPLES / FRAME_SAMPLES) begin
      errors++;
      $display("egress not quiet or %0d frame starts seen", sof_seen);
    end

    // One lane stalled past its depth, then a datapath clear
    stalled[STALLED_LANE] = 1'b1;
    send_samples(STALL_SAMPLES);
    for (int clock = 0; clock < 200 && (tx_tvalid & ~stalled) != '0; clock++) @(negedge clk);
    if (drops_seen == 0) begin
      errors++;
      $display("stalled lane reported no drop");
    end
    ctrl_dp_clear = 1'b1;
    @(negedge clk);
    ctrl_dp_clear = 1'b0;
    stalled = '0;
    repeat (IDLE_CLOCKS) @(negedge clk);
    if (egr_ctrl_quiet !== 1'b1) begin
      errors++;
      $display("egress not quiet after the clear");
    end
    expected = SAMPLES + STALL_SAMPLES;
    if (lane_beats[0] != expected) begin
      errors++;
      $display("lane 0 sent %0d of %0d samples", lane_beats[0], expected);
    end

    $display(
        "ib_egress netlist: %0d samples a lane, %0d frame starts, %0d clocks with a drop, %0d unknown or wrong outputs",
        lane_beats[0], sof_seen, drops_seen, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
