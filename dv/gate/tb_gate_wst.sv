// Netlist of ib_wst started from X: every control output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_wst;
  import ib_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 100;
  localparam int unsigned ELEMENTS = 4;
  localparam int unsigned K_LOG2 = 4;
  localparam int unsigned BEAMS = 2;
  localparam int unsigned BINS = 1 << K_LOG2;
  localparam int unsigned WEIGHTS = BINS * ELEMENTS * BEAMS;
  localparam int unsigned WORDS = WEIGHTS / MACS;
  localparam int unsigned FRAME_CLOCKS = 24;
  localparam int unsigned WAIT_LIMIT = 2000;  // clocks

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;

  logic ctrl_dp_clear;
  ib_tbl_req_t ctrl_tbl_req;
  ib_tbl_rsp_t wst_ctrl_tbl_rsp;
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
  logic ctrl_wst_abort;
  logic ctrl_wst_first_new;
  logic [BEAM_MAX-1:0] wst_ctrl_locked;
  logic wst_ctrl_slv_busy;
  logic slv_wst_wr_valid;
  logic wst_slv_wr_ready;
  logic [BEAM_W-1:0] slv_wst_wr_beam;
  logic [BIN_W-1:0] slv_wst_wr_bin;
  logic [ELEM_W-1:0] slv_wst_wr_elem;
  ib_wgt_t slv_wst_wr_data;
  logic slv_wst_done;
  logic [BEAM_MAX-1:0] slv_wst_done_mask;
  logic bwe_wst_rd_en;
  logic [WORD_AW-1:0] bwe_wst_rd_addr;
  logic [MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam;
  ib_wgt_t [MACS-1:0] wst_bwe_rd_data;
  logic bwe_wst_frame;
  logic bwe_wst_commit;
  logic bwe_wst_mode_change;
  logic [BEAM_MAX-1:0] wst_bwe_gen;
  logic [BEAM_MAX-1:0] wst_bwe_valid;

  always #(PERIOD / 2) clk = ~clk;

  ib_wst u_wst (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_tbl_req(ctrl_tbl_req),
      .wst_ctrl_tbl_rsp(wst_ctrl_tbl_rsp),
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
      .slv_wst_wr_valid(slv_wst_wr_valid),
      .wst_slv_wr_ready(wst_slv_wr_ready),
      .slv_wst_wr_beam(slv_wst_wr_beam),
      .slv_wst_wr_bin(slv_wst_wr_bin),
      .slv_wst_wr_elem(slv_wst_wr_elem),
      .slv_wst_wr_data(slv_wst_wr_data),
      .slv_wst_done(slv_wst_done),
      .slv_wst_done_mask(slv_wst_done_mask),
      .bwe_wst_rd_en(bwe_wst_rd_en),
      .bwe_wst_rd_addr(bwe_wst_rd_addr),
      .bwe_wst_rd_beam(bwe_wst_rd_beam),
      .wst_bwe_rd_data(wst_bwe_rd_data),
      .bwe_wst_frame(bwe_wst_frame),
      .bwe_wst_commit(bwe_wst_commit),
      .bwe_wst_mode_change(bwe_wst_mode_change),
      .wst_bwe_gen(wst_bwe_gen),
      .wst_bwe_valid(wst_bwe_valid)
  );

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

  // INPUT DRIVE
  // Control holds its reset layout, no freeze and every beam overridden.
  // The engine's frame flags come from reset flops, its read address and
  // beams are X while bwe_wst_rd_en is low. The solver's write fields are X
  // while slv_wst_wr_valid is low, and its done mask, which has no reset,
  // is X until the first write round.
  task automatic drive_inputs(input logic unknown);
    logic low;
    low = unknown ? 1'bx : 1'b0;
    ctrl_dp_clear = low;
    ctrl_tbl_req = {$bits(ib_tbl_req_t) {low}};
    ctrl_wst_prepare = low;
    ctrl_wst_commit = low;
    ctrl_wst_commit_mask = {BEAM_MAX{low}};
    ctrl_wst_layout = unknown ? 'x : test_mode(1);
    ctrl_wst_freeze = {BEAM_MAX{low}};
    ctrl_wst_override = unknown ? 'x : '1;
    ctrl_wst_abort = low;
    ctrl_wst_first_new = low;
    slv_wst_wr_valid = low;
    slv_wst_wr_beam = 'x;
    slv_wst_wr_bin = 'x;
    slv_wst_wr_elem = 'x;
    slv_wst_wr_data = 'x;
    slv_wst_done = low;
    slv_wst_done_mask = 'x;
    bwe_wst_rd_en = low;
    bwe_wst_rd_addr = 'x;
    bwe_wst_rd_beam = 'x;
    bwe_wst_frame = low;
    bwe_wst_commit = low;
    bwe_wst_mode_change = low;
  endtask

  // OUTPUT CHECK
  // The weight read data is checked by the engine below, two clocks after
  // each read and only in slots whose beam was valid at the read, because
  // the RAMs hold no reset and the engine zeroes the other slots.
  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(wst_ctrl_tbl_rsp)
      `IB_KNOWN(wst_ctrl_ready)
      `IB_KNOWN(wst_ctrl_valid)
      `IB_KNOWN(wst_ctrl_gen)
      `IB_KNOWN(wst_ctrl_layout_ready)
      `IB_KNOWN(wst_ctrl_commit_seen)
      `IB_KNOWN(wst_ctrl_locked)
      `IB_KNOWN(wst_ctrl_slv_busy)
      `IB_KNOWN(wst_slv_wr_ready)
      `IB_KNOWN(wst_bwe_gen)
      `IB_KNOWN(wst_bwe_valid)
    end
  end

  // ENGINE
  // A frame pulse every FRAME_CLOCKS, then a read of every word. Slot j of
  // a word holds element j mod N of beam (j / N) mod M. Inputs change at the
  // falling edge, and the read data land two edges after the read.
  logic engine_on = 1'b0;
  logic first_frame = 1'b1;
  logic commit_frames = 1'b0;
  logic change_next = 1'b0;
  int unsigned frame_clock = 0;
  int unsigned frames = 0;
  int unsigned words_read = 0;
  int unsigned slots_checked = 0;
  logic [MACS-1:0] slot_live[WST_RD_LAT];
  logic [WST_RD_LAT-1:0] read_pipe = '0;

  always @(negedge clk) begin
    // read data
    if (read_pipe[WST_RD_LAT-1]) begin
      for (int slot = 0; slot < MACS; slot++) begin
        if (slot_live[WST_RD_LAT-1][slot]) begin
          `IB_KNOWN(wst_bwe_rd_data[slot])
          slots_checked++;
        end
      end
      words_read++;
    end
    for (int stage = WST_RD_LAT - 1; stage > 0; stage--) slot_live[stage] = slot_live[stage-1];
    read_pipe = {read_pipe[WST_RD_LAT-2:0], bwe_wst_rd_en === 1'b1};

    bwe_wst_frame = 1'b0;
    bwe_wst_commit = 1'b0;
    bwe_wst_mode_change = 1'b0;
    bwe_wst_rd_en = 1'b0;
    bwe_wst_rd_addr = 'x;
    bwe_wst_rd_beam = 'x;
    if (engine_on) begin
      if (frame_clock == 0) begin
        bwe_wst_frame = 1'b1;
        bwe_wst_commit = commit_frames;
        bwe_wst_mode_change = first_frame || change_next;
        first_frame = 1'b0;
        change_next = 1'b0;
        frames++;
      end else if (frame_clock <= WORDS) begin
        bwe_wst_rd_en   = 1'b1;
        bwe_wst_rd_addr = WORD_AW'(frame_clock - 1);
        for (int slot = 0; slot < MACS; slot++) begin
          bwe_wst_rd_beam[slot] = BEAM_W'((slot / ELEMENTS) % BEAMS);
          slot_live[0][slot] = wst_bwe_valid[(slot/ELEMENTS)%BEAMS] === 1'b1;
        end
      end
      frame_clock = (frame_clock + 1) % FRAME_CLOCKS;
    end
  end

  // SOLVER
  // One weight write a clock while ready, every bin, element and beam, then
  // the done pulse with the beams written.
  task automatic solver_round(input logic [BEAM_MAX-1:0] beams, input int unsigned stop_after);
    int unsigned sent;
    sent = 0;
    for (int clock = 0; clock < WAIT_LIMIT && sent < WEIGHTS && sent < stop_after; clock++) begin
      slv_wst_wr_valid = 1'b1;
      slv_wst_wr_beam  = BEAM_W'((sent / ELEMENTS) % BEAMS);
      slv_wst_wr_elem  = ELEM_W'(sent % ELEMENTS);
      slv_wst_wr_bin   = BIN_W'(sent / (ELEMENTS * BEAMS));
      slv_wst_wr_data  = {4'(sent), 14'(sent * 3), 14'(sent * 5 + 1)};
      #(PERIOD / 4);
      if (wst_slv_wr_ready === 1'b1) sent++;
      @(negedge clk);
    end
    slv_wst_wr_valid = 1'b0;
    slv_wst_wr_beam  = 'x;
    slv_wst_wr_bin   = 'x;
    slv_wst_wr_elem  = 'x;
    slv_wst_wr_data  = 'x;
    if (sent < stop_after && sent < WEIGHTS) begin
      errors++;
      $display("%0t: solver wrote %0d of %0d weights", $time, sent, WEIGHTS);
    end
    if (sent == WEIGHTS) begin
      slv_wst_done = 1'b1;
      slv_wst_done_mask = beams;
      @(negedge clk);
      slv_wst_done = 1'b0;
    end
  endtask

  task automatic wait_valid(input logic [BEAM_MAX-1:0] beams, input string name);
    for (int clock = 0; clock < WAIT_LIMIT && (wst_ctrl_valid & beams) !== beams; clock++) begin
      @(negedge clk);
    end
    if ((wst_ctrl_valid & beams) !== beams) begin
      errors++;
      $display("%0t: %s did not make beams %b valid, valid %b", $time, name, beams, wst_ctrl_valid);
    end
  endtask

  // HOST TABLE ACCESS
  // The request is held until its answer and then dropped, as control does.
  task automatic table_access(input logic write, input int unsigned beam, input int unsigned bin,
                              input int unsigned element, input logic expect_err);
    ctrl_tbl_req = '0;
    ctrl_tbl_req.wr = write;
    ctrl_tbl_req.rd = !write;
    ctrl_tbl_req.id = TBL_WEIGHT;
    ctrl_tbl_req.addr = TBL_AW'((beam << (ELEM_W + BIN_W)) | (bin << ELEM_W) | element);
    ctrl_tbl_req.data = 32'h1234_0567;
    for (int clock = 0; clock < 20 && wst_ctrl_tbl_rsp.ack !== 1'b1; clock++) @(negedge clk);
    if (wst_ctrl_tbl_rsp.ack !== 1'b1 || wst_ctrl_tbl_rsp.err !== expect_err) begin
      errors++;
      $display("%0t: table access answered ack %b err %b", $time, wst_ctrl_tbl_rsp.ack,
               wst_ctrl_tbl_rsp.err);
    end
    ctrl_tbl_req = '0;
    repeat (4) @(negedge clk);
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

    // Two beams from the solver, committed on the engine's frames, twice so
    // that both banks hold every weight
    ctrl_wst_layout = test_mode(BEAMS);
    ctrl_wst_override = '0;
    engine_on = 1'b1;
    commit_frames = 1'b1;
    repeat (FRAME_CLOCKS * 2) @(negedge clk);
    solver_round(BEAM_MAX'(2'b11), WEIGHTS);
    wait_valid(BEAM_MAX'(2'b11), "first solver round");
    solver_round(BEAM_MAX'(2'b11), WEIGHTS);
    repeat (FRAME_CLOCKS * 3) @(negedge clk);
    if (wst_ctrl_gen[1:0] !== 2'b00 || wst_ctrl_ready !== '0) begin
      errors++;
      $display("%0t: second round left gen %b ready %b", $time, wst_ctrl_gen, wst_ctrl_ready);
    end

    // Host read, a refused write, then a host commit of beam 1
    table_access(1'b0, 0, 3, 1, 1'b0);
    table_access(1'b1, 0, 3, 1, 1'b1);
    ctrl_wst_override = BEAM_MAX'(2'b10);
    table_access(1'b1, 1, 5, 2, 1'b0);
    ctrl_wst_commit = 1'b1;
    ctrl_wst_commit_mask = BEAM_MAX'(2'b10);
    @(negedge clk);
    ctrl_wst_commit = 1'b0;
    ctrl_wst_commit_mask = '0;
    repeat (FRAME_CLOCKS * 3) @(negedge clk);
    if (wst_ctrl_gen[1:0] !== 2'b10) begin
      errors++;
      $display("%0t: host commit left gen %b", $time, wst_ctrl_gen);
    end
    ctrl_wst_override = '0;

    // Mode change with the beams split over both banks, so the store gathers
    commit_frames = 1'b0;
    ctrl_wst_prepare = 1'b1;
    @(negedge clk);
    ctrl_wst_prepare = 1'b0;
    for (int clock = 0; clock < WAIT_LIMIT && wst_ctrl_layout_ready !== 1'b1; clock++) begin
      @(negedge clk);
    end
    if (wst_ctrl_layout_ready !== 1'b1) begin
      errors++;
      $display("%0t: gather did not finish", $time);
    end
    while (frame_clock != FRAME_CLOCKS - 1) @(negedge clk);
    change_next = 1'b1;
    ctrl_wst_first_new = 1'b1;
    @(negedge clk);
    @(negedge clk);
    ctrl_wst_first_new = 1'b0;
    repeat (FRAME_CLOCKS) @(negedge clk);
    if (wst_ctrl_valid !== '0) begin
      errors++;
      $display("%0t: beams still valid after the mode change", $time);
    end

    // A solver round cut by an abort, then a datapath clear
    commit_frames = 1'b1;
    solver_round(BEAM_MAX'(2'b11), WEIGHTS / 2);
    ctrl_wst_abort = 1'b1;
    @(negedge clk);
    ctrl_wst_abort = 1'b0;
    repeat (FRAME_CLOCKS) @(negedge clk);
    ctrl_dp_clear = 1'b1;
    @(negedge clk);
    ctrl_dp_clear = 1'b0;
    repeat (FRAME_CLOCKS * 2) @(negedge clk);
    engine_on = 1'b0;
    repeat (IDLE_CLOCKS) @(negedge clk);
    if (wst_ctrl_slv_busy !== 1'b0) begin
      errors++;
      $display("%0t: store busy after the clear", $time);
    end

    $display(
        "ib_wst netlist: %0d frames, %0d words read, %0d live slots checked, %0d unknown or wrong outputs",
        frames, words_read, slots_checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
