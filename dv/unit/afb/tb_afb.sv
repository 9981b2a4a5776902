// Analysis filter bank testbench against the reference model's vectors.
module tb_afb;
  import ib_pkg::*;

  localparam int unsigned DATA_W = LANES * $bits(ib_pair_t);
  localparam int unsigned MIN_LATENCY = 13;  // clocks from a block's last sample to its first beat
  localparam int unsigned LATE_LIMIT = 300;  // worst wait after the backlog of a mode change
  localparam int unsigned DRAIN = 3000;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned MAX_ERRORS = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  logic ctrl_dp_clear;
  ib_mode_t [1:0] ctrl_mode;
  ib_tbl_req_t ctrl_tbl_req;
  ib_tbl_rsp_t afb_ctrl_tbl_rsp;
  logic ing_afb_valid;
  ib_col_t ing_afb_col;
  ib_in_t [LANES-1:0] ing_afb_data;
  logic afb_fft_valid;
  logic afb_fft_first;
  ib_blk_t afb_fft_blk;
  ib_pair_t [LANES-1:0] afb_fft_data;

  ib_afb u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_tbl_req(ctrl_tbl_req),
      .afb_ctrl_tbl_rsp(afb_ctrl_tbl_rsp),
      .ing_afb_valid(ing_afb_valid),
      .ing_afb_col(ing_afb_col),
      .ing_afb_data(ing_afb_data),
      .afb_fft_valid(afb_fft_valid),
      .afb_fft_first(afb_fft_first),
      .afb_fft_blk(afb_fft_blk),
      .afb_fft_data(afb_fft_data)
  );

  // VECTORS
  typedef struct {
    logic valid;
    ib_col_t col;
    logic [LANES*$bits(ib_in_t)-1:0] data;
    logic clear;
    logic reset;
    logic mode_we;
    logic mode_gen;
    ib_mode_t mode;
  } stim_t;

  typedef struct {
    int seg;
    longint ready;
    logic first;
    ib_blk_t blk;
    logic [DATA_W-1:0] data;
  } beat_t;

  stim_t stim[$];
  beat_t expect_q[$];
  logic [COEF_W-1:0] table_q[2][PROTO_MAX];
  string build;
  int errors = 0;
  logic host_traffic;

  task automatic fail(input string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %0t: %s", $time, text);
  endtask

  task automatic load_vectors();
    int fd;
    int count;
    stim_t line;
    beat_t beat;
    logic [31:0] fields[4];
    logic [63:0] mode_bits;
    logic [15:0] value;

    fd = $fopen({build, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "no stim.txt in %s", build);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%h %h %h %h %h %h %h\n",
          fields[0],
          fields[1],
          line.data,
          fields[2],
          fields[3],
          line.mode_gen,
          mode_bits
      );
      if (count != 7) break;
      line.valid = fields[0][0];
      line.col = ib_col_t'(fields[1]);
      line.clear = fields[2][0];
      line.reset = fields[2][1];
      line.mode_we = fields[3][0];
      line.mode = ib_mode_t'(mode_bits);
      stim.push_back(line);
    end
    $fclose(fd);

    fd = $fopen({build, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "no expect.txt in %s", build);
    while (!$feof(
        fd
    )) begin
      count =
          $fscanf(fd, "%h %h %h %h %h\n", beat.seg, beat.ready, beat.first, fields[0], beat.data);
      if (count != 5) break;
      beat.blk = ib_blk_t'(fields[0]);
      expect_q.push_back(beat);
    end
    $fclose(fd);

    fd = $fopen({build, "/table.txt"}, "r");
    if (fd == 0) $fatal(1, "no table.txt in %s", build);
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < PROTO_MAX; index++) begin
        count = $fscanf(fd, "%h\n", value);
        table_q[bank][index] = value;
      end
    end
    $fclose(fd);
    $display("loaded %0d clocks, %0d beats", stim.size(), expect_q.size());
  endtask

  // TABLE PORT
  task automatic table_access(input logic write, input logic bank, input int index,
                              input logic [COEF_W-1:0] value, output logic [COEF_W-1:0] data);
    int wait_clocks;
    @(negedge clk);
    ctrl_tbl_req = '0;
    ctrl_tbl_req.wr = write;
    ctrl_tbl_req.rd = !write;
    ctrl_tbl_req.id = TBL_AFB_PROTO;
    ctrl_tbl_req.bank = bank;
    ctrl_tbl_req.addr = TBL_AW'(index);
    ctrl_tbl_req.data = TBL_DW'(value);
    @(negedge clk);
    ctrl_tbl_req = '0;
    wait_clocks  = 1;
    while (!afb_ctrl_tbl_rsp.ack) begin
      @(negedge clk);
      wait_clocks++;
      if (wait_clocks > 4) begin
        fail($sformatf("table access %0d:%0d not acknowledged within 4 clocks", bank, index));
        break;
      end
    end
    data = afb_ctrl_tbl_rsp.data[COEF_W-1:0];
    if (afb_ctrl_tbl_rsp.err) fail("table access answered with err");
  endtask

  task automatic load_table();
    logic [COEF_W-1:0] data;
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < PROTO_MAX; index++) begin
        table_access(1'b1, 1'(bank), index, table_q[bank][index], data);
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < PROTO_MAX; index += 7) begin
        table_access(1'b0, 1'(bank), index, '0, data);
        if (data !== table_q[bank][index]) begin
          fail($sformatf(
               "table readback bank %0d index %0d: expected %h seen %h",
               bank,
               index,
               table_q[bank][index],
               data
               ));
        end
      end
    end
  endtask

  // Bank 1 is never read by the modes of a test that asks for host traffic.
  task automatic shadow_traffic();
    logic [COEF_W-1:0] data;
    int index;
    logic [COEF_W-1:0] value;
    forever begin
      repeat ($urandom_range(5, 40)) @(negedge clk);
      index = $urandom_range(0, PROTO_MAX - 1);
      if ($urandom_range(0, 1) == 1) begin
        value = COEF_W'($urandom);
        table_access(1'b1, 1'b1, index, value, data);
        table_q[1][index] = value;
      end else begin
        table_access(1'b0, 1'b1, index, '0, data);
        if (data !== table_q[1][index]) begin
          fail($sformatf(
               "shadow read index %0d: expected %h seen %h", index, table_q[1][index], data));
        end
      end
    end
  endtask

  // STIMULUS AND CHECK
  longint cycle;
  int seg_cur;
  int next_beat;
  int beats_seen;
  logic valid_prev;
  longint late_max;
  longint block_start;
  bit running;

  task automatic skip_old();
    while (next_beat < expect_q.size() && expect_q[next_beat].seg < seg_cur) begin
      next_beat++;
    end
  endtask

  task automatic check_beat();
    beat_t want;
    skip_old();
    if (next_beat >= expect_q.size()) begin
      fail($sformatf("unexpected beat at cycle %0d blk %h", cycle, afb_fft_blk));
      return;
    end
    want = expect_q[next_beat];
    if (want.first) begin
      if (cycle < want.ready + MIN_LATENCY) begin
        fail($sformatf(
             "block %0d starts at cycle %0d, too soon after its input completes at %0d",
             next_beat,
             cycle,
             want.ready
             ));
      end
      if (cycle - want.ready > late_max) late_max = cycle - want.ready;
      if (cycle - want.ready > LATE_LIMIT) begin
        fail($sformatf("block %0d starts %0d clocks after its input", next_beat, cycle - want.ready
             ));
      end
    end else if (!valid_prev) begin
      fail($sformatf("gap inside a block at beat %0d, cycle %0d", next_beat, cycle));
    end
    if (afb_fft_first !== want.first || afb_fft_blk !== want.blk ||
        afb_fft_data !== want.data) begin
      fail($sformatf(
           "beat %0d cycle %0d: expected first %0d blk %h data %h, seen first %0d blk %h data %h",
           next_beat,
           cycle,
           want.first,
           want.blk,
           want.data,
           afb_fft_first,
           afb_fft_blk,
           afb_fft_data
           ));
    end
    next_beat++;
    beats_seen++;
  endtask

  task automatic check_clear();
    skip_old();
    for (
        int index = next_beat; index < expect_q.size() && expect_q[index].seg == seg_cur; index++
    ) begin
      if (expect_q[index].first && expect_q[index].ready + LATE_LIMIT + 20 < cycle) begin
        fail($sformatf(
             "block %0d (ready at %0d) missing at the clear in cycle %0d",
             index,
             expect_q[index].ready,
             cycle
             ));
        break;
      end
    end
    seg_cur++;
  endtask

  int queue_max = 0;

  always @(posedge clk) begin
    if (running && int'(u_dut.u_ctrl.queue_count) > queue_max) begin
      queue_max = int'(u_dut.u_ctrl.queue_count);
    end
  end

  always @(posedge clk) begin
    if (running) begin
      if (afb_fft_valid) check_beat();
      valid_prev <= afb_fft_valid;
      if (ctrl_dp_clear || !rst_n) begin
        check_clear();
        valid_prev <= 1'b0;
      end
      cycle <= cycle + 1;
    end
  end

  initial begin
    if (!$value$plusargs("build=%s", build)) build = ".";
    host_traffic = $test$plusargs("host_traffic");
    ctrl_dp_clear = 1'b0;
    ctrl_mode = '0;
    ctrl_tbl_req = '0;
    ing_afb_valid = 1'b0;
    ing_afb_col = '0;
    ing_afb_data = '0;
    running = 1'b0;
    cycle = 0;
    seg_cur = 0;
    next_beat = 0;
    beats_seen = 0;
    valid_prev = 1'b0;
    late_max = 0;
    load_vectors();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    load_table();

    fork
      if (host_traffic) shadow_traffic();
    join_none

    running = 1'b1;
    foreach (stim[index]) begin
      ing_afb_valid = stim[index].valid;
      ing_afb_col   = stim[index].col;
      ing_afb_data  = stim[index].data;
      ctrl_dp_clear = stim[index].clear;
      rst_n = !stim[index].reset;
      if (stim[index].mode_we) ctrl_mode[stim[index].mode_gen] = stim[index].mode;
      @(negedge clk);
    end
    ing_afb_valid = 1'b0;
    ing_afb_col   = '0;
    ing_afb_data  = '0;
    ctrl_dp_clear = 1'b0;
    for (int wait_clocks = 0; wait_clocks < DRAIN; wait_clocks++) begin
      skip_old();
      if (next_beat >= expect_q.size()) break;
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    skip_old();
    if (next_beat < expect_q.size()) begin
      fail($sformatf("%0d of %0d beats never came", expect_q.size() - next_beat, expect_q.size()));
    end
    $display("beats checked %0d, worst lateness %0d clocks, deepest queue %0d blocks", beats_seen,
             late_max, queue_max);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
