// Netlist of ib_trn started from X: every control output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_trn;
  import ib_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 100;
  localparam int unsigned ELEMENTS = 4;
  localparam int unsigned K_LOG2 = 4;
  localparam int unsigned PAIRS = (1 << K_LOG2) / 2;
  localparam int unsigned LOCAL_BINS = (1 << K_LOG2) / CHAINS;
  localparam int unsigned UPDATE_PERIOD = 2;
  localparam int unsigned SPACED_FRAMES = 5;
  localparam int unsigned FRAME_GAP = 80;  // clocks, room for the array to take a buffer
  localparam int unsigned CLOSE_FRAMES = 4;

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;

  logic ctrl_dp_clear;
  ib_mode_t [1:0] ctrl_mode;
  logic ctrl_trn_enable;
  logic [UPD_W-1:0] ctrl_trn_period;
  logic slv_trn_hold;
  logic slv_trn_mark;
  logic cal_ctn_valid;
  logic cal_ctn_first;
  ib_blk_t cal_ctn_blk;
  ib_pair_t [LANES-1:0] cal_ctn_data;
  ib_trn_offer_t [CHAINS-1:0] trn_sgr_offer;
  logic [CHAINS-1:0] sgr_trn_take;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_trn_take_bin;
  logic [CHAINS-1:0] sgr_trn_rd_en;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_trn_rd_bin;
  logic [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem;
  ib_trn_elem_t [CHAINS-1:0] trn_sgr_rd_data;
  logic trn_sgr_gen_valid;
  logic trn_sgr_gen;
  logic trn_ctrl_skip;
  logic trn_ctrl_busy;
  logic trn_ctrl_boundary;
  logic ctrl_trn_take;
  logic trn_slv_early;

  always #(PERIOD / 2) clk = ~clk;

  ib_trn u_trn (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_trn_enable(ctrl_trn_enable),
      .ctrl_trn_period(ctrl_trn_period),
      .slv_trn_hold(slv_trn_hold),
      .slv_trn_mark(slv_trn_mark),
      .cal_ctn_valid(cal_ctn_valid),
      .cal_ctn_first(cal_ctn_first),
      .cal_ctn_blk(cal_ctn_blk),
      .cal_ctn_data(cal_ctn_data),
      .trn_sgr_offer(trn_sgr_offer),
      .sgr_trn_take(sgr_trn_take),
      .sgr_trn_take_bin(sgr_trn_take_bin),
      .sgr_trn_rd_en(sgr_trn_rd_en),
      .sgr_trn_rd_bin(sgr_trn_rd_bin),
      .sgr_trn_rd_elem(sgr_trn_rd_elem),
      .trn_sgr_rd_data(trn_sgr_rd_data),
      .trn_sgr_gen_valid(trn_sgr_gen_valid),
      .trn_sgr_gen(trn_sgr_gen),
      .trn_ctrl_skip(trn_ctrl_skip),
      .trn_ctrl_busy(trn_ctrl_busy),
      .trn_ctrl_boundary(trn_ctrl_boundary),
      .ctrl_trn_take(ctrl_trn_take),
      .trn_slv_early(trn_slv_early)
  );

  function automatic ib_mode_t test_mode(input logic train);
    ib_mode_t mode;
    mode.train_en = train;
    mode.r_decim  = PERIOD_W'(1);
    mode.p_period = PERIOD_W'(1);
    mode.m_beams  = MCNT_W'(1);
    mode.k_log2   = KLOG_W'(K_LOG2);
    mode.n_elem   = NCNT_W'(ELEMENTS);
    mode.tbl_sel  = 1'b0;
    return mode;
  endfunction

  // INPUT DRIVE
  // Control holds its reset mode, which does not train, with training off
  // and no update period. Calibration's tag and pairs are X while
  // cal_ctn_valid is low, and the array's bins and elements while its take
  // and read enables are low.
  task automatic drive_inputs(input logic unknown);
    logic low;
    low = unknown ? 1'bx : 1'b0;
    ctrl_dp_clear = low;
    ctrl_mode = unknown ? {$bits(ctrl_mode) {1'bx}} : {test_mode(1'b0), test_mode(1'b0)};
    ctrl_trn_enable = low;
    ctrl_trn_period = {UPD_W{low}};
    ctrl_trn_take = low;
    slv_trn_hold = low;
    slv_trn_mark = low;
    cal_ctn_valid = low;
    cal_ctn_first = 'x;
    cal_ctn_blk = 'x;
    cal_ctn_data = 'x;
    sgr_trn_take = {CHAINS{low}};
    sgr_trn_take_bin = 'x;
    sgr_trn_rd_en = {CHAINS{low}};
    sgr_trn_rd_bin = 'x;
    sgr_trn_rd_elem = 'x;
  endtask

  // OUTPUT CHECK
  // The offer's generation is checked while its avail bits are not all zero,
  // and the row read data by the array model two clocks after each read,
  // because the buffer modes and RAMs hold no reset.
  int unsigned boundaries = 0;
  int unsigned skips = 0;

  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(trn_ctrl_skip)
      `IB_KNOWN(trn_ctrl_busy)
      `IB_KNOWN(trn_ctrl_boundary)
      `IB_KNOWN(trn_slv_early)
      `IB_KNOWN(trn_sgr_gen_valid)
      `IB_KNOWN(trn_sgr_gen)
      for (int chain = 0; chain < CHAINS; chain++) begin
        `IB_KNOWN(trn_sgr_offer[chain].avail)
        if (trn_sgr_offer[chain].avail !== '0) begin
          `IB_KNOWN(trn_sgr_offer[chain].gen)
        end
      end
      if (trn_ctrl_boundary === 1'b1) boundaries++;
      if (trn_ctrl_skip === 1'b1) skips++;
    end
  end

  // ARRAY AND CONTROL
  // Each chain takes the lowest bin on offer once it has seen it for two
  // clocks, then reads the row's elements one a clock. Control takes every
  // boundary in its own clock. Inputs change at the falling edge.
  logic array_on = 1'b0;
  logic [CHAINS-1:0][CBIN_MAX-1:0] avail_before = '0;
  int unsigned reads_left[CHAINS];
  int unsigned row_bin[CHAINS];
  logic [CHAINS-1:0] read_pipe[TRN_RD_LAT];
  int unsigned rows_taken = 0;
  int unsigned elements_checked = 0;

  initial begin
    for (int chain = 0; chain < CHAINS; chain++) reads_left[chain] = 0;
    for (int stage = 0; stage < TRN_RD_LAT; stage++) read_pipe[stage] = '0;
  end

  always @(negedge clk) begin
    // row data two clocks after the read
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (read_pipe[TRN_RD_LAT-1][chain]) begin
        `IB_KNOWN(trn_sgr_rd_data[chain])
        elements_checked++;
      end
    end
    for (int stage = TRN_RD_LAT - 1; stage > 0; stage--) read_pipe[stage] = read_pipe[stage-1];
    read_pipe[0] = sgr_trn_rd_en;

    if (array_on) begin
      ctrl_trn_take = trn_ctrl_boundary === 1'b1;
      for (int chain = 0; chain < CHAINS; chain++) begin
        logic [CBIN_MAX-1:0] seen;
        sgr_trn_take[chain] = 1'b0;
        sgr_trn_take_bin[chain] = 'x;
        sgr_trn_rd_en[chain] = 1'b0;
        sgr_trn_rd_bin[chain] = 'x;
        sgr_trn_rd_elem[chain] = 'x;
        seen = trn_sgr_offer[chain].avail & avail_before[chain];
        if (reads_left[chain] != 0) begin
          sgr_trn_rd_en[chain]   = 1'b1;
          sgr_trn_rd_bin[chain]  = CBIN_W'(row_bin[chain]);
          sgr_trn_rd_elem[chain] = ELEM_W'(ELEMENTS - reads_left[chain]);
          reads_left[chain]--;
        end else if (seen != '0) begin
          for (int bin = CBIN_MAX - 1; bin >= 0; bin--) if (seen[bin]) row_bin[chain] = bin;
          sgr_trn_take[chain] = 1'b1;
          sgr_trn_take_bin[chain] = CBIN_W'(row_bin[chain]);
          reads_left[chain] = ELEMENTS;
          rows_taken++;
        end
        avail_before[chain] = sgr_trn_take[chain] ? '0 : trn_sgr_offer[chain].avail;
      end
    end
  end

  // SOURCE
  // One column block of K/2 pairs a frame, as calibration sends it at N = 4.
  task automatic send_frame(input int unsigned frame, input logic gen);
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      cal_ctn_valid = 1'b1;
      cal_ctn_first = pair == 0;
      cal_ctn_blk.tag.sof = 1'b1;
      cal_ctn_blk.tag.gen = gen;
      cal_ctn_blk.tag.commit = 1'b0;
      cal_ctn_blk.tag.rot = frame[0];
      cal_ctn_blk.slot = '0;
      cal_ctn_blk.lane_en = '1;
      for (int lane = 0; lane < LANES; lane++) begin
        cal_ctn_data[lane] = {4{20'(frame * 256 + pair * 4 + lane + 1)}};
      end
      @(negedge clk);
    end
    cal_ctn_valid = 1'b0;
    cal_ctn_first = 'x;
    cal_ctn_blk   = 'x;
    cal_ctn_data  = 'x;
  endtask

  // SEQUENCE
  initial begin
    int unsigned frame;
    frame = 0;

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

    // A frame that does not train, then training with an update period of 2
    send_frame(frame++, 1'b0);
    repeat (FRAME_GAP) @(negedge clk);
    ctrl_mode = {test_mode(1'b1), test_mode(1'b1)};
    ctrl_trn_enable = 1'b1;
    ctrl_trn_period = UPD_W'(UPDATE_PERIOD);
    array_on = 1'b1;
    repeat (4) @(negedge clk);
    for (int index = 0; index < SPACED_FRAMES; index++) begin
      send_frame(frame++, 1'b0);
      repeat (FRAME_GAP) @(negedge clk);
    end

    // Frames back to back while the solver holds, so buffers fill and skip
    slv_trn_hold = 1'b1;
    for (int index = 0; index < CLOSE_FRAMES; index++) begin
      send_frame(frame++, 1'b0);
      repeat (2) @(negedge clk);
    end
    repeat (FRAME_GAP) @(negedge clk);
    slv_trn_mark = 1'b1;
    @(negedge clk);
    slv_trn_mark = 1'b0;
    slv_trn_hold = 1'b0;
    repeat (FRAME_GAP * 2) @(negedge clk);

    // A frame of the other generation, then a clear while a buffer fills
    ctrl_mode[1] = test_mode(1'b1);
    send_frame(frame++, 1'b1);
    repeat (FRAME_GAP) @(negedge clk);
    fork
      send_frame(frame++, 1'b1);
      begin
        repeat (PAIRS / 2) @(negedge clk);
        ctrl_dp_clear = 1'b1;
        @(negedge clk);
        ctrl_dp_clear = 1'b0;
      end
    join
    repeat (IDLE_CLOCKS) @(negedge clk);
    array_on = 1'b0;
    repeat (20) @(negedge clk);

    if (rows_taken == 0 || boundaries == 0 || skips == 0) begin
      errors++;
      $display("%0d rows taken, %0d boundaries, %0d skips", rows_taken, boundaries, skips);
    end
    if (trn_ctrl_busy !== 1'b0) begin
      errors++;
      $display("decimator busy after the clear");
    end
    $display(
        "ib_trn netlist: %0d frames, %0d rows taken, %0d elements read, %0d boundaries, %0d skips, %0d unknown or wrong outputs",
        frame, rows_taken, elements_checked, boundaries, skips, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
