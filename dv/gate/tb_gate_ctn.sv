// Netlist of ib_ctn started from X: every control output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_ctn;
  import ib_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 100;
  localparam int unsigned ELEMENTS = 7;  // two columns, three lanes in the second
  localparam int unsigned K_LOG2 = 4;
  localparam int unsigned FRAMES = 6;
  localparam int unsigned COLUMNS = (ELEMENTS + LANES - 1) / LANES;
  localparam int unsigned PAIRS = (1 << K_LOG2) / 2;
  localparam int unsigned FRAME_BEATS = COLUMNS * PAIRS;

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;

  logic ctrl_dp_clear;
  ib_mode_t [1:0] ctrl_mode;
  logic cal_ctn_valid;
  logic cal_ctn_first;
  ib_blk_t cal_ctn_blk;
  ib_pair_t [LANES-1:0] cal_ctn_data;
  logic ctn_bwe_valid;
  ib_ctb_t ctn_bwe_beat;
  ib_pair_t [LANES-1:0] ctn_bwe_data;

  always #(PERIOD / 2) clk = ~clk;

  ib_ctn u_ctn (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .cal_ctn_valid(cal_ctn_valid),
      .cal_ctn_first(cal_ctn_first),
      .cal_ctn_blk(cal_ctn_blk),
      .cal_ctn_data(cal_ctn_data),
      .ctn_bwe_valid(ctn_bwe_valid),
      .ctn_bwe_beat(ctn_bwe_beat),
      .ctn_bwe_data(ctn_bwe_data)
  );

  function automatic ib_mode_t test_mode(input int unsigned elements);
    ib_mode_t mode;
    mode.train_en = 1'b0;
    mode.r_decim  = PERIOD_W'(1);
    mode.p_period = PERIOD_W'(1);
    mode.m_beams  = MCNT_W'(1);
    mode.k_log2   = KLOG_W'(K_LOG2);
    mode.n_elem   = NCNT_W'(elements);
    mode.tbl_sel  = 1'b0;
    return mode;
  endfunction

  // INPUT DRIVE
  // Control holds its reset mode (N = 4, K = 16). Calibration holds its
  // block tag and pairs without reset, so they are X whenever cal_ctn_valid
  // is low.
  task automatic drive_inputs(input logic unknown);
    logic low;
    low = unknown ? 1'bx : 1'b0;
    ctrl_dp_clear = low;
    ctrl_mode = unknown ? {$bits(ctrl_mode) {1'bx}} : {test_mode(4), test_mode(4)};
    cal_ctn_valid = low;
    cal_ctn_first = 'x;
    cal_ctn_blk = 'x;
    cal_ctn_data = 'x;
  endtask

  // OUTPUT CHECK
  // The beat tag and the pairs are checked only while ctn_bwe_valid is high,
  // because the ring RAM and the output register hold no reset.
  int unsigned beats_out = 0;
  int unsigned frames_out = 0;
  int unsigned beats_total = 0;

  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(ctn_bwe_valid)
      if (ctn_bwe_valid === 1'b1) begin
        `IB_KNOWN(ctn_bwe_beat)
        `IB_KNOWN(ctn_bwe_data)
        beats_out++;
        beats_total++;
        if (ctn_bwe_beat.tag.sof === 1'b1) frames_out++;
      end
    end
  end

  // SOURCE
  // Column blocks of K/2 pairs in slot order, a gap of a few clocks between
  // frames, as calibration sends them. The clear empties calibration in the
  // same clock, so the source stops with it.
  logic source_cut = 1'b0;

  task automatic source_idle();
    cal_ctn_valid = 1'b0;
    cal_ctn_first = 'x;
    cal_ctn_blk   = 'x;
    cal_ctn_data  = 'x;
  endtask

  task automatic send_frames(input int unsigned count);
    for (int unsigned frame = 0; frame < count; frame++) begin
      for (int unsigned column = 0; column < COLUMNS; column++) begin
        for (int unsigned pair = 0; pair < PAIRS; pair++) begin
          if (source_cut) begin
            source_idle();
            return;
          end
          cal_ctn_valid = 1'b1;
          cal_ctn_first = pair == 0;
          cal_ctn_blk.tag.sof = column == 0;
          cal_ctn_blk.tag.gen = 1'b0;
          cal_ctn_blk.tag.commit = 1'b0;
          cal_ctn_blk.tag.rot = frame[0];
          cal_ctn_blk.slot = SLOT_W'(column);
          cal_ctn_blk.lane_en = lanes_of(NCNT_W'(ELEMENTS), SLOT_W'(column));
          for (int lane = 0; lane < LANES; lane++) begin
            cal_ctn_data[lane] = {4{20'(frame * 256 + column * 64 + pair * 4 + lane)}};
          end
          @(negedge clk);
        end
      end
      source_idle();
      repeat (3) @(negedge clk);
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

    // Frames at N = 7, then a clear in the middle of a frame
    ctrl_mode = {test_mode(ELEMENTS), test_mode(ELEMENTS)};
    repeat (4) @(negedge clk);
    send_frames(FRAMES);
    repeat (IDLE_CLOCKS) @(negedge clk);
    if (beats_out != FRAMES * FRAME_BEATS || frames_out != FRAMES) begin
      errors++;
      $display("%0d beats and %0d frames out, expected %0d and %0d", beats_out, frames_out,
               FRAMES * FRAME_BEATS, FRAMES);
    end

    fork
      send_frames(2);
      begin
        repeat (FRAME_BEATS + 6) @(negedge clk);
        ctrl_dp_clear = 1'b1;
        source_cut = 1'b1;
        @(negedge clk);
        ctrl_dp_clear = 1'b0;
      end
    join
    source_cut = 1'b0;
    repeat (IDLE_CLOCKS) @(negedge clk);
    if (ctn_bwe_valid !== 1'b0) begin
      errors++;
      $display("corner turn still sending after the clear");
    end

    // Two whole frames after the clear
    beats_out  = 0;
    frames_out = 0;
    send_frames(2);
    repeat (IDLE_CLOCKS) @(negedge clk);
    if (beats_out != 2 * FRAME_BEATS || frames_out != 2) begin
      errors++;
      $display("%0d beats and %0d frames out after the clear", beats_out, frames_out);
    end

    $display("ib_ctn netlist: %0d beats out, %0d unknown or wrong outputs", beats_total, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
