// Self-checking testbench for ib_fft in both directions.
module tb_fft;
  import ib_pkg::*;

  localparam int unsigned FWD_SIDE_W = $bits(ib_blk_t);
  localparam int unsigned INV_SIDE_W = 13;
  localparam int unsigned STIM_SIDE_W = INV_SIDE_W;
  localparam int unsigned DRAIN_CLOCKS = 600;
  localparam longint WATCHDOG_CLOCKS = 1_000_000;
  localparam int unsigned REPORT_LIMIT = 10;

  // BLOCK TABLES
  typedef struct {
    int gap;
    int clear_gap;
    int k_log2;
    int side;
    int clear_beat;
    int reset;  // the cut is a reset pulse, not a clear
    int offset;
  } block_t;

  block_t   blocks    [];
  ib_pair_t stim_data [];
  ib_pair_t expect_fwd[];
  ib_pair_t expect_inv[];

  function automatic int pairs_of(int k_log2);
    return 1 << (k_log2 - 1);
  endfunction

  function automatic ib_pair_t read_pair(int fd, string what);
    logic signed [DP_W-1:0] re0, im0, re1, im1;
    ib_pair_t pair;
    if ($fscanf(fd, "%d %d %d %d", re0, im0, re1, im1) != 4) begin
      $display("TEST FAILED: short %s file", what);
      $finish;
    end
    pair[0].re = re0;
    pair[0].im = im0;
    pair[1].re = re1;
    pair[1].im = im1;
    return pair;
  endfunction

  task automatic load_vectors(string dir);
    int stim_fd, fwd_fd, inv_fd, count, beats, total;
    stim_fd = $fopen({dir, "/stim.txt"}, "r");
    fwd_fd  = $fopen({dir, "/exp_fwd.txt"}, "r");
    inv_fd  = $fopen({dir, "/exp_inv.txt"}, "r");
    if (stim_fd == 0 || fwd_fd == 0 || inv_fd == 0) begin
      $display("TEST FAILED: vector files missing in %s", dir);
      $finish;
    end
    void'($fscanf(stim_fd, "%d %d", count, beats));
    blocks     = new[count];
    stim_data  = new[beats];
    expect_fwd = new[beats];
    expect_inv = new[beats];
    total      = 0;
    for (int b = 0; b < count; b++) begin
      if ($fscanf(
              stim_fd,
              "%d %d %d %d %d %d",
              blocks[b].gap,
              blocks[b].clear_gap,
              blocks[b].k_log2,
              blocks[b].side,
              blocks[b].clear_beat,
              blocks[b].reset
          ) != 6) begin
        $display("TEST FAILED: bad block header %0d", b);
        $finish;
      end
      blocks[b].offset = total;
      total += pairs_of(blocks[b].k_log2);
      for (int p = blocks[b].offset; p < total; p++) begin
        stim_data[p]  = read_pair(stim_fd, "stimulus");
        expect_fwd[p] = read_pair(fwd_fd, "forward");
        expect_inv[p] = read_pair(inv_fd, "inverse");
      end
    end
    $fclose(stim_fd);
    $fclose(fwd_fd);
    $fclose(inv_fd);
    $display("loaded %0d blocks, %0d beats", count, total);
  endtask

  function automatic string pair_text(ib_pair_t pair);
    return $sformatf(
        "(%0d %0d) (%0d %0d)",
        int'(pair[0].re),
        int'(pair[0].im),
        int'(pair[1].re),
        int'(pair[1].im)
    );
  endfunction

  // SCOREBOARD
  // The scoreboard class serves this testbench alone, so it stays in this file.
  // verilator lint_off DECLFILENAME
  class Scoreboard;
    string    name;
    int       side_mask;
    ib_pair_t golden            [];
    int       queue             [$ ];
    longint   start_time        [$ ];
    int       beat;
    int       errors;
    int       blocks_done;
    longint   beats_done;
    longint   max_latency       [8 ];
    int       clears;
    int       clears_in_flight;
    int       clears_mid_output;

    function new(string label, int side_w, ib_pair_t vectors[]);
      name      = label;
      side_mask = (1 << side_w) - 1;
      golden    = vectors;
      foreach (max_latency[k]) max_latency[k] = 0;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= REPORT_LIMIT) $display("%s mismatch: %s", name, text);
    endfunction

    function void push(int block, longint now);
      queue.push_back(block);
      start_time.push_back(now);
    endfunction

    function void flush();
      clears++;
      if (queue.size() != 0) clears_in_flight++;
      if (beat != 0) clears_mid_output++;
      queue.delete();
      start_time.delete();
      beat = 0;
    endfunction

    function void check(logic valid, logic first, logic last, ib_pair_t data, int side,
                        longint now);
      int block, size;
      if (!valid) begin
        if (beat != 0) fail($sformatf("gap after beat %0d of block %0d", beat, queue[0]));
        return;
      end
      if (queue.size() == 0) begin
        fail($sformatf("output beat at clock %0d with no block pending", now));
        return;
      end
      block = queue[0];
      size  = pairs_of(blocks[block].k_log2);
      if (first != (beat == 0) || last != (beat == size - 1)) begin
        fail($sformatf("block %0d beat %0d: first %0b last %0b", block, beat, first, last));
      end
      if (data !== golden[blocks[block].offset+beat]) begin
        fail($sformatf(
             "block %0d (K=%0d) beat %0d: expected %s, seen %s",
             block,
             2 * size,
             beat,
             pair_text(
                 golden[blocks[block].offset+beat]
             ),
             pair_text(
                 data
             )
             ));
      end
      if (side != (blocks[block].side & side_mask)) begin
        fail($sformatf(
             "block %0d beat %0d: side %0h, expected %0h",
             block,
             beat,
             side,
             blocks[block].side & side_mask
             ));
      end
      if (beat == 0 && now - start_time[0] > max_latency[blocks[block].k_log2]) begin
        max_latency[blocks[block].k_log2] = now - start_time[0];
      end
      beats_done++;
      beat++;
      if (beat == size) begin
        beat = 0;
        blocks_done++;
        void'(queue.pop_front());
        void'(start_time.pop_front());
      end
    endfunction
  endclass
  // verilator lint_on DECLFILENAME

  // DUTS
  logic                       clk;
  logic                       rst_n;
  logic                       clear;
  logic                       in_valid;
  logic                       in_first;
  logic     [     KLOG_W-1:0] in_k_log2;
  ib_pair_t                   in_data;
  logic     [STIM_SIDE_W-1:0] in_side;
  logic                       fwd_valid;
  logic                       fwd_first;
  logic                       fwd_last;
  ib_pair_t                   fwd_data;
  logic     [ FWD_SIDE_W-1:0] fwd_side;
  logic                       inv_valid;
  logic                       inv_first;
  logic                       inv_last;
  ib_pair_t                   inv_data;
  logic     [ INV_SIDE_W-1:0] inv_side;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  ib_fft #(
      .INVERSE(1'b0),
      .SIDE_W (FWD_SIDE_W)
  ) u_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_k_log2(in_k_log2),
      .in_data(in_data),
      .in_side(in_side[FWD_SIDE_W-1:0]),
      .out_valid(fwd_valid),
      .out_first(fwd_first),
      .out_last(fwd_last),
      .out_data(fwd_data),
      .out_side(fwd_side)
  );

  ib_fft #(
      .INVERSE(1'b1),
      .SIDE_W (INV_SIDE_W)
  ) u_inv (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_k_log2(in_k_log2),
      .in_data(in_data),
      .in_side(in_side[INV_SIDE_W-1:0]),
      .out_valid(inv_valid),
      .out_first(inv_first),
      .out_last(inv_last),
      .out_data(inv_data),
      .out_side(inv_side)
  );

  // MONITOR
  Scoreboard fwd_board;
  Scoreboard inv_board;
  longint    now;
  bit        checking;

  always @(posedge clk) begin
    now <= now + 1;
    if (checking && rst_n) begin
      if (clear) begin
        fwd_board.flush();
        inv_board.flush();
      end else begin
        fwd_board.check(fwd_valid, fwd_first, fwd_last, fwd_data, int'(fwd_side), now);
        inv_board.check(inv_valid, inv_first, inv_last, inv_data, int'(inv_side), now);
      end
    end
    if (now > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED: watchdog at clock %0d", now);
      $finish;
    end
  end

  // DRIVER
  task automatic idle(bit with_clear);
    in_valid = 1'b0;
    in_first = 1'b0;
    clear    = with_clear;
    @(negedge clk);
  endtask

  // Reset is asserted for one clock. The boards are flushed here because the
  // monitor does not look at the outputs while rst_n is low.
  task automatic reset_pulse();
    in_valid = 1'b0;
    in_first = 1'b0;
    clear    = 1'b0;
    rst_n    = 1'b0;
    fwd_board.flush();
    inv_board.flush();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic cut(int block);
    if (blocks[block].reset != 0) reset_pulse();
    else idle(1'b1);
  endtask

  task automatic send_block(int block);
    block_t info;
    int size;
    info = blocks[block];
    size = pairs_of(info.k_log2);
    for (int g = 0; g < info.gap; g++) begin
      if (g == info.clear_gap) cut(block);
      else idle(1'b0);
    end
    for (int p = 0; p < size; p++) begin
      if (p == info.clear_beat && info.reset != 0) begin
        reset_pulse();
        break;
      end
      in_valid  = 1'b1;
      in_first  = p == 0;
      in_k_log2 = p == 0 ? KLOG_W'(info.k_log2) : KLOG_W'($urandom);
      in_side   = p == 0 ? STIM_SIDE_W'(info.side) : STIM_SIDE_W'($urandom);
      in_data   = stim_data[info.offset+p];
      clear     = p == info.clear_beat;
      if (p == 0 && !clear) begin
        fwd_board.push(block, now);
        inv_board.push(block, now);
      end
      @(negedge clk);
      if (clear) break;
    end
    if (info.clear_beat == size) cut(block);
  endtask

  initial begin
    string dir;
    int errors;
    if (!$value$plusargs("build=%s", dir)) dir = ".";
    load_vectors(dir);
    fwd_board = new("forward", FWD_SIDE_W, expect_fwd);
    inv_board = new("inverse", INV_SIDE_W, expect_inv);
    now       = 0;
    checking  = 1'b0;
    rst_n     = 1'b0;
    clear     = 1'b0;
    in_valid  = 1'b0;
    in_first  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    checking = 1'b1;
    foreach (blocks[b]) send_block(b);
    repeat (DRAIN_CLOCKS) idle(1'b0);

    errors = fwd_board.errors + inv_board.errors;
    foreach (fwd_board.queue[i]) begin
      errors++;
      if (i < REPORT_LIMIT) $display("forward block %0d never came out", fwd_board.queue[i]);
    end
    foreach (inv_board.queue[i]) begin
      errors++;
      if (i < REPORT_LIMIT) $display("inverse block %0d never came out", inv_board.queue[i]);
    end
    for (int k = KLOG_MIN; k <= KLOG_MAX; k++) begin
      $display("K=%0d: worst latency in_first to out_first %0d clocks (forward), %0d (inverse)",
               1 << k, fwd_board.max_latency[k], inv_board.max_latency[k]);
    end
    $display("%0d clears or resets, %0d with blocks in flight, %0d inside an output block",
             fwd_board.clears, fwd_board.clears_in_flight, fwd_board.clears_mid_output);
    $display("checked %0d blocks, %0d beats forward, %0d blocks, %0d beats inverse",
             fwd_board.blocks_done, fwd_board.beats_done, inv_board.blocks_done,
             inv_board.beats_done);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
