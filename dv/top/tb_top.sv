module tb_top;

  import ib_pkg::*;
  import ib_top_tb_pkg::*;

  localparam int PERIOD = 2;  // ns, one rising edge at every odd ns
  localparam int FIFO_BEATS = 64;
  localparam int PREROLL_FRAME = -1000;  // first frame ahead of a scenario, as vectors.py numbers it
  localparam int STATUS_LAYOUT_READY = 4;
  localparam int RACE_DROPPED = 2;  // switch candidate of a race whose commit rides no frame
  localparam int AHEAD_WAIT = 2000;  // clocks for the lanes ahead to meet their limit

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  ib_top_if bus (.clk(clk));

  logic [  3:0] axi_awid;
  logic [ 31:0] axi_awaddr;
  logic [  7:0] axi_awlen;
  logic [  2:0] axi_awsize;
  logic [  1:0] axi_awburst;
  logic         axi_awlock;
  logic [  3:0] axi_awcache;
  logic [  2:0] axi_awprot;
  logic         axi_awvalid;
  logic         axi_awready;
  logic [127:0] axi_wdata;
  logic [ 15:0] axi_wstrb;
  logic         axi_wlast;
  logic         axi_wvalid;
  logic         axi_wready;
  logic [  3:0] axi_bid;
  logic [  1:0] axi_bresp;
  logic         axi_bvalid;
  logic         axi_bready;

  // ENGINE QUEUE PEAK
  // Read inside the engine, because no port shows the fill of its input queue.
  int engine_peak = 0;
  int engine_peak_max;

  always @(posedge clk)
    if (bus.rst_n && int'(u_dut.u_bwe.in_count) > engine_peak) engine_peak = int'(u_dut.u_bwe.in_count);

  ib_top u_dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .apb_psel(bus.psel),
      .apb_penable(bus.penable),
      .apb_pwrite(bus.pwrite),
      .apb_paddr(bus.paddr),
      .apb_pwdata(bus.pwdata),
      .apb_pstrb(bus.pstrb),
      .apb_pprot(bus.pprot),
      .apb_prdata(bus.prdata),
      .apb_pready(bus.pready),
      .apb_pslverr(bus.pslverr),
      .rx_tvalid(bus.rx_tvalid),
      .rx_tready(bus.rx_tready),
      .rx_tdata(bus.rx_tdata),
      .rx_tuser(bus.rx_tuser),
      .tx_tvalid(bus.tx_tvalid),
      .tx_tready(bus.tx_tready),
      .tx_tdata(bus.tx_tdata),
      .tx_tkeep(bus.tx_tkeep),
      .tx_tuser(bus.tx_tuser),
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
      .axi_bready(axi_bready),
      .irq(bus.irq)
  );

  ib_axi_mem u_mem (
      .clk(clk),
      .rst_n(bus.rst_n),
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

  // TEST STATE
  typedef struct {
    int first;
    int n;
    int k;
    int m;
    int p;
  } segment_t;

  string build_dir;
  string test_name;
  int seed;
  int stall_pct;
  int gap_pct;
  int stall_window;
  bit stall_given;
  bit recon;
  bit train_busy;
  bit refresh_busy;
  int reset_frame = -1;  // input frame after which a reset may come, ahead of the first pause
  bit prepare_clear;  // soft reset test: PREPARE the mode in use again after the clear
  logic [31:0] status_ignore;  // STATUS bits left out of the closing read
  longint watchdog_cycles;

  apb_host host;
  adc_source source[LANES];
  stream_sink sink[LANES];
  lane_scoreboard board[LANES];

  host_op_t ops[$];
  logic [31:0] variant_data[$];  // expected values of RV operations, one per skip count
  int next_op;
  int variant = -1;  // skip count read by SKIPS, less its lower limit
  logic [31:0] ctrl_shadow;  // CTRL as the host program last wrote it
  longint marks[int];
  bit found_any;
  logic [2:0] tbl_sel_shadow;
  logic [STATE_ADDR_W-1:0] tbl_addr_shadow;
  logic [31:0] state_seen[int];  // state table words read so far, by TBL_ADDR
  longint meta[string];
  bit sink_random;
  bit skip_frame_counts;
  segment_t segments[$];
  longint drops_total[LANES];  // DROP_CNT as last read
  longint quiet_from = NEVER;  // input handshakes are an error in this window
  longint quiet_until = NEVER;
  longint quiet_breach;
  bit stop_at_command;  // run_ops stops ahead of the first MODE_CMD write
  bit hold_commit;  // a COMMIT waits until the frames ahead of the scenario have entered
  bit preroll_late;  // the frames ahead of the scenario start at the COMMIT

  // REALIGNMENT
  int lane_lag;  // lanes 1 to 3 trail lane 0 by this many beats
  bit lockstep;  // the source stalls every lane while one lane waits
  int realign_frame = -1;  // the reset comes at this frame's sync beat
  tx_beat_t realigned[LANES][$];  // output from the frame after realign_frame on
  bit realign_free;  // the reset meets a source that runs on with no lane held
  logic [LANES-1:0] clear_syncs;  // lanes that take their sync beat of realign_frame before CLEAR
  int lane_rate;  // percent of clocks in which a paced lane starts its next beat
  logic [LANES-1:0] rate_lanes;  // lanes paced at lane_rate
  logic [31:0] rate_state[LANES];
  logic [LANES-1:0] offer_valid = '0;  // rx handshake signals at the last falling edge
  logic [LANES-1:0] offer_ready;
  logic [31:0] offer_data[LANES];
  logic [LANES-1:0] offer_user;
  longint offer_chances[LANES];  // clocks that began with no beat pending
  longint offers_started[LANES];  // and of those, the clocks with a new beat offered

  // SOFT RESET SWEEP
  int refreshes_before;  // refreshes completed in passes ahead of the last
  longint irq_rise = -1;  // $time of the newest rising edge of irq
  logic irq_last;

  // REFRESH CHECKS
  typedef struct {
    int refresh;
    int first_frame;  // the commit of variant j rides frame first_frame + j
    int variants;
    int first_beat[LANES];
    int beats[LANES];  // 0 where the lane carries no beat of the region
  } switch_t;

  switch_t switches[$];
  logic [63:0] switch_data[int][LANES][$];  // by switch, then variant-major beats
  int switch_chosen[int];  // candidate every changed beam matched, by switch number
  real powers[int];
  bit watch_request;
  bit watch_started;
  bit watch_on;
  bit watch_running;
  logic [31:0] watch_last;  // REFRESH_CNT as last read
  int watch_seen;
  longint watch_longest;
  int watch_limit;
  int watch_min;
  int watch_frame;  // boundary frame of the first refresh, or -1
  int free_from_frame;
  int axi_bdelay;
  longint refresh_span = -1;  // clocks from boundary frame to REFRESH_DONE, last timed

  // PREPARE MEETING A WEIGHT COMMIT
  typedef struct {
    int round;
    int frame;  // the WCOMMIT follows the sync beat of this frame on lane 0
    int offset;  // clocks from the WCOMMIT setup phase to the PREPARE setup phase
    bit rode;  // COMMIT_DONE once LAYOUT_READY is back
    longint layout_clocks;
  } race_t;

  race_t races[$];
  bit raced[int];  // switch numbers that check_races reports

  // SCAN AND MEMORY CHECKS
  longint scan_started = -1;  // clock of the last SCAN_CTRL write with START
  bit covered[longint];  // beats a memory check has accounted for
  int memory_checks;
  logic [31:0] row_mark;  // TRAIN_ROW_CNT just before a scan
  logic [31:0] row_base = 0;  // TRAIN_ROW_CNT ahead of the mode in use
  int group_trained[int];  // trained frames each scan group saw

  // WATCHDOG
  longint cycles;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (watchdog_cycles > 0 && cycles > watchdog_cycles) begin
      $display("%0t ERROR watchdog expired after %0d cycles in test %s", $time, cycles, test_name);
      $display("TEST FAILED");
      $finish;
    end
  end

  always @(negedge clk)
    if (|(bus.rx_tvalid & bus.rx_tready) && $time + PERIOD / 2 >= quiet_from &&
        $time + PERIOD / 2 < quiet_until && quiet_breach == 0)
      quiet_breach = $time + PERIOD / 2;

  // FILE READERS
  function automatic bit load_meta(string path);
    int fd;
    string line;
    string key;
    string word;
    longint value[5];
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s %s", key, word) != 2) continue;
      if (key == "sink") begin
        sink_random = word == "random";
      end else if (key.substr(0, 6) == "segment" && key != "segments") begin
        void'($sscanf(
            line, "%s %d %d %d %d %d", key, value[0], value[1], value[2], value[3], value[4]
        ));
        segments.push_back('{first: int'(value[0]), n: int'(value[1]), k: int'(value[2]),
                           m: int'(value[3]), p: int'(value[4])});
      end else if ($sscanf(line, "%s %d", key, value[0]) == 2) begin
        meta[key] = value[0];
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic void split_words(string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int index = 0; index < line.len(); index++) begin
      if (line[index] inside {" ", "\t", "\n", "\r"}) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[index])};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic bit load_host(string path);
    int fd;
    string line;
    string word;
    string words[$];
    logic [31:0] value;
    host_op_t op;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      op = '{
          kind: OP_IDLE,
          addr: '0,
          data: '0,
          mask: '1,
          high: '0,
          count: 0,
          first: 0,
          value: 0.0,
          low: 0.0,
          span: 0.0,
          label: ""
      };
      case (word)
        "W": begin
          op.kind = OP_W;
          void'($sscanf(line, "%s %h %h", word, op.addr, op.data));
        end
        "WE": begin
          op.kind = OP_WE;
          void'($sscanf(line, "%s %h %h", word, op.addr, op.data));
        end
        "R": begin
          op.kind = OP_R;
          void'($sscanf(line, "%s %h %h %h", word, op.addr, op.data, op.mask));
        end
        "RE": begin
          op.kind = OP_RE;
          void'($sscanf(line, "%s %h", word, op.addr));
        end
        "RR": begin
          op.kind = OP_RR;
          void'($sscanf(line, "%s %h %h %h", word, op.addr, op.data, op.high));
        end
        "RV": begin
          op.kind = OP_RV;
          split_words(line, words);
          void'($sscanf(words[1], "%h", op.addr));
          void'($sscanf(words[2], "%h", op.mask));
          op.first = variant_data.size();
          op.count = words.size() - 3;
          for (int index = 3; index < words.size(); index++) begin
            void'($sscanf(words[index], "%h", value));
            variant_data.push_back(value);
          end
        end
        "POLL": begin
          op.kind = OP_POLL;
          void'($sscanf(line, "%s %h %h %h %d", word, op.addr, op.data, op.mask, op.count));
        end
        "POLLGE": begin
          op.kind = OP_POLLGE;
          void'($sscanf(line, "%s %h %h %d", word, op.addr, op.data, op.count));
        end
        "SKIPS": begin
          op.kind = OP_SKIPS;
          void'($sscanf(line, "%s %d %d", word, op.data, op.high));
        end
        "ROWRATE": begin
          op.kind = OP_ROWRATE;
          void'($sscanf(line, "%s %d %d %d %d", word, op.data, op.high, op.count, op.first));
        end
        "TIME": begin
          op.kind = OP_TIME;
          void'($sscanf(line, "%s %d", word, op.count));
        end
        "FCHECK": op.kind = OP_FCHECK;
        "REFRESH": begin
          op.kind = OP_REFRESH;
          void'($sscanf(line, "%s %d %d %d", word, op.first, op.high, op.count));
        end
        "RCOUNT": begin
          op.kind = OP_RCOUNT;
          void'($sscanf(line, "%s %d %d %d", word, op.count, op.data, op.high));
        end
        "RWATCH": begin
          op.kind  = OP_RWATCH;
          op.first = -1;
          void'($sscanf(line, "%s %d %d %d", word, op.high, op.count, op.first));
        end
        "POWER": begin
          op.kind = OP_POWER;
          void'($sscanf(line, "%s %d %d %d %d", word, op.first, op.data, op.high, op.count));
        end
        "DB": begin
          op.kind = OP_DB;
          void'($sscanf(
              line, "%s %d %d %f %f %s", word, op.first, op.count, op.value, op.span, op.label
          ));
        end
        "FIG": begin
          op.kind = OP_FIG;
          void'($sscanf(line, "%s %s %f %f %f", word, op.label, op.value, op.low, op.span));
        end
        "POLLANY": begin
          op.kind = OP_POLLANY;
          void'($sscanf(line, "%s %h %h %d", word, op.addr, op.mask, op.count));
        end
        "SCANTIME": begin
          op.kind = OP_SCANTIME;
          void'($sscanf(line, "%s %d", word, op.count));
        end
        "ROWMARK": op.kind = OP_ROWMARK;
        "ROWBASE": begin
          op.kind = OP_ROWBASE;
          void'($sscanf(line, "%s %d", word, op.data));
        end
        "SCANGROUPS": begin
          op.kind = OP_SCANGROUPS;
          void'($sscanf(
              line,
              "%s %s %d %d %d %d %d",
              word,
              op.label,
              op.count,
              op.first,
              op.data,
              op.high,
              op.mask
          ));
        end
        "MEMCHECK": begin
          op.kind = OP_MEMCHECK;
          void'($sscanf(line, "%s %s", word, op.label));
        end
        "MEMCLEAR": op.kind = OP_MEMCLEAR;
        "AXIERR": begin
          op.kind = OP_AXIERR;
          void'($sscanf(line, "%s %h %h %d", word, op.data, op.high, op.count));
        end
        "AXIREADY": begin
          op.kind = OP_AXIREADY;
          void'($sscanf(line, "%s %d", word, op.count));
        end
        "WAITAXI": begin
          op.kind = OP_WAITAXI;
          void'($sscanf(line, "%s %d", word, op.count));
        end
        "SRSTWAIT": begin
          op.kind = OP_SRSTWAIT;
          void'($sscanf(line, "%s %d", word, op.count));
        end
        "HARDRESET": begin
          op.kind = OP_HARDRESET;
          void'($sscanf(line, "%s %d", word, op.count));
        end
        "AXIIDLE": begin
          op.kind = OP_AXIIDLE;
          void'($sscanf(line, "%s %d", word, op.count));
        end
        "PEAKS": begin
          op.kind = OP_PEAKS;
          void'($sscanf(
              line,
              "%s %h %d %d %d %d %d",
              word,
              op.data,
              op.first,
              op.count,
              op.mask,
              op.high,
              op.addr
          ));
        end
        "IRQPIN": begin
          op.kind = OP_IRQPIN;
          void'($sscanf(line, "%s %d", word, op.count));
        end
        "RESUME": op.kind = OP_RESUME;
        "SHOW": begin
          op.kind = OP_SHOW;
          void'($sscanf(line, "%s %h", word, op.addr));
        end
        "NEAREND": begin
          op.kind = OP_NEAREND;
          void'($sscanf(line, "%s %d %d", word, op.first, op.count));
        end
        "PRACE": begin
          op.kind = OP_PRACE;
          void'($sscanf(
              line, "%s %d %d %d %d %d %h", word, op.count, op.first, op.data, op.addr, op.high, op.mask
          ));
        end
        "AHEAD": begin
          int lead = -1;
          op.kind = OP_AHEAD;
          void'($sscanf(
              line, "%s %d %h %d %d %h", word, op.first, op.mask, op.count, lead, op.data
          ));
          op.high = lead;
        end
        "HOLD": begin
          op.kind = OP_HOLD;
          void'($sscanf(line, "%s %d %d %h %d", word, op.first, op.high, op.mask, op.count));
        end
        "CLEAR": begin
          op.kind = OP_CLEAR;
          void'($sscanf(line, "%s %h", word, op.mask));
        end
        "RELOCK": op.kind = OP_RELOCK;
        "AT": begin
          op.kind = OP_AT;
          void'($sscanf(line, "%s %d", word, op.count));
        end
        "IDLE": begin
          op.kind = OP_IDLE;
          void'($sscanf(line, "%s %d", word, op.count));
        end
        "END": op.kind = OP_END;
        default: begin
          tb_log::error($sformatf("host.txt: unknown operation '%s'", word));
          continue;
        end
      endcase
      ops.push_back(op);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic bit load_vectors();
    bit ok = 1'b1;
    ok &= load_meta({build_dir, "/meta.txt"});
    ok &= load_host({build_dir, "/host.txt"});
    for (int lane = 0; lane < LANES; lane++) begin
      ok &= source[lane].load($sformatf("%s/rx%0d.txt", build_dir, lane));
      ok &= board[lane].load($sformatf("%s/tx%0d.txt", build_dir, lane));
    end
    if (!ok) begin
      tb_log::error($sformatf("vector files missing in %s", build_dir));
      return 1'b0;
    end
    if (!load_switches()) return 1'b0;
    if (meta.exists("realign_frame")) begin
      realign_frame = int'(meta["realign_frame"]);
      for (int lane = 0; lane < LANES; lane++)
      if (!read_beats($sformatf("%s/rtx%0d.txt", build_dir, lane), realigned[lane])) begin
        tb_log::error($sformatf("rtx%0d.txt missing in %s", lane, build_dir));
        return 1'b0;
      end
    end
    if (realign_free && realign_frame < 0) begin
      tb_log::error("+realign_free needs a scenario with realign");
      return 1'b0;
    end
    if (lane_lag > 0 || lockstep) link_lanes();
    for (int lane = 0; lane < LANES; lane++) begin
      string key = $sformatf("tx%0d_count", lane);
      if (!meta.exists(key) || meta[key] != board[lane].expected.size())
        tb_log::error(
            $sformatf(
            "meta %s disagrees with tx%0d.txt (%0d beats)", key, lane, board[lane].expected.size()
            ));
    end
    return 1'b1;
  endfunction

  // HOST OPERATIONS
  // Every caller hands the operations to one process, because Verilator
  // expands a task at each of its calls and these expand to most of the model.
  bit ops_wanted;

  task automatic run_ops();
    ops_wanted = 1'b1;
    wait (!ops_wanted);
  endtask

  initial forever begin
    wait (ops_wanted);
    serve_ops();
    ops_wanted = 1'b0;
  end

  // Runs operations up to the next AT or END mark, which is left in place.
  task automatic serve_ops();
    bit found;
    while (next_op < ops.size() && ops[next_op].kind != OP_AT && ops[next_op].kind != OP_END) begin
      host_op_t op = ops[next_op];
      string where = $sformatf("(host.txt line %0d)", next_op + 1);
      if (stop_at_command && op.kind == OP_W && op.addr == REG_MODE_CMD) break;
      case (op.kind)
        OP_W: begin
          if (hold_commit && op.addr == REG_MODE_CMD && op.data[1]) begin
            if (preroll_late) set_pause(PREROLL_FRAME + int'(meta["preroll"]));
            preroll_late = 1'b0;
            while (!sources_paused()) @(posedge clk);
          end
          host.write(op.addr, op.data);
          mirror_write(op.addr, op.data);
        end
        OP_WE: begin
          host.write(op.addr, op.data, 1'b1);
          mirror_write(op.addr, op.data);
        end
        OP_R:
        if (!skipped_count(op.addr))
          check_read(op.addr, op.addr == REG_REFRESH_CNT ? op.data + refreshes_before : op.data,
                     op.addr == REG_STATUS ? op.mask & ~status_ignore : op.mask, where);
        OP_RE: check_error_read(op.addr, where);
        OP_RR: if (!skipped_count(op.addr)) check_range(op.addr, op.data, op.high, where);
        OP_RV: if (!skipped_count(op.addr)) check_variant(op, where);
        OP_FCHECK: float_check();
        OP_POLL: host.poll(op.addr, op.data, op.mask, op.count, found);
        OP_POLLGE: host.poll_at_least(op.addr, op.data, op.count);
        OP_SKIPS: read_skips(op.data, op.high);
        OP_ROWRATE: row_rate(op.data, op.high, op.count, op.first);
        OP_REFRESH: refresh_time(op.first, op.high, op.count);
        OP_RCOUNT: refresh_counts(op.count, op.data, op.high);
        OP_RWATCH: begin
          watch_request = 1'b1;
          watch_limit = int'(op.high);
          watch_min = op.count;
          watch_frame = op.first;
        end
        OP_POWER: output_power(op.first, op.data, op.high, op.count);
        OP_DB: compare_db(op.first, op.count, op.value, op.span, op.label);
        OP_FIG: check_figure(op.label, op.value, op.low, op.span);
        OP_TIME: marks[op.count] = cycles;
        OP_POLLANY: poll_any(op.addr, op.mask, op.count);
        OP_SCANTIME: scan_time(op.count);
        OP_ROWMARK: host.read(REG_TRAIN_ROW_CNT, row_mark);
        OP_ROWBASE: begin
          host.read(REG_TRAIN_ROW_CNT, row_base);
          row_base -= op.data;
        end
        OP_SCANGROUPS: scan_groups(op.label, op.count, op.first, op.data, op.high, op.mask);
        OP_MEMCHECK: memory_check(op.label);
        OP_MEMCLEAR: memory_clear();
        OP_AXIERR: begin
          u_mem.set_errors(op.count == 0 ? -1 : longint'(op.data), longint'(op.high), 2'(op.count));
          tb_log::note(
              $sformatf(
              "AXI4 memory answers resp %0d on beats %07h to %07h", op.count, op.data, op.high));
        end
        OP_AXIREADY: u_mem.always_ready = op.count != 0;
        OP_WAITAXI: wait_burst(op.count);
        OP_SRSTWAIT: soft_reset_drain(op.count);
        OP_HARDRESET: hard_reset_in_burst(op.count);
        OP_AXIIDLE: wait_axi_idle(op.count);
        OP_PEAKS: scan_peaks(op.data, op.first, op.count, op.mask, op.high, op.addr);
        OP_IRQPIN: begin
          @(negedge clk);
          if (bus.irq !== 1'(op.count))
            tb_log::error($sformatf("irq %b, expected %0d %s", bus.irq, op.count, where));
          @(posedge clk);
        end
        OP_RESUME: set_pause(pause_ahead());
        OP_SHOW: begin
          logic [31:0] rdata;
          host.read(op.addr, rdata);
          $display("SHOW %04h %08h at clock %0d %s", op.addr, rdata, cycles, where);
        end
        OP_NEAREND: near_refresh_end(op.first, op.count);
        OP_PRACE: prepare_race(op, where);
        OP_AHEAD: run_ahead(op.first, op.mask[LANES-1:0], op.count, int'(op.high), op.data);
        OP_HOLD: run_hold(op.first, int'(op.high), op.mask[LANES-1:0], op.count);
        OP_CLEAR: clear_from_program(op.mask[LANES-1:0]);
        OP_RELOCK: relock();
        OP_IDLE: repeat (op.count) @(posedge clk);
        default: ;
      endcase
      next_op++;
    end
  endtask

  // The frame and row counters keep counting through a soft reset.
  function automatic bit skipped_count(logic [15:0] addr);
    return skip_frame_counts &&
        (addr == REG_IN_FRAME_CNT || addr == REG_OUT_FRAME_CNT || addr == REG_TRAIN_ROW_CNT);
  endfunction

  // The testbench follows TBL_SEL and TBL_ADDR so that state words can be
  // collected for the float64 check.
  function automatic void mirror_write(logic [15:0] addr, logic [31:0] data);
    if (addr == REG_CTRL) ctrl_shadow = data & ~(32'h1 << CTRL_SOFT_RESET);
    if (addr == REG_SCAN_CTRL && data[SCAN_START]) scan_started = cycles;
    if (addr == REG_TBL_SEL) tbl_sel_shadow = data[2:0];
    if (addr == REG_TBL_ADDR) tbl_addr_shadow = data[STATE_ADDR_W-1:0];
    if (addr == REG_TBL_DATA) tbl_addr_shadow++;
  endfunction

  function automatic void mirror_read(logic [15:0] addr, logic [31:0] rdata);
    if (addr != REG_TBL_DATA) return;
    if (tbl_sel_shadow == 3'(TBL_STATE_SEL)) state_seen[int'(tbl_addr_shadow)] = rdata;
    tbl_addr_shadow++;
  endfunction

  task automatic check_read(logic [15:0] addr, logic [31:0] data, logic [31:0] mask, string where);
    logic [31:0] rdata;
    host.read(addr, rdata);
    mirror_read(addr, rdata);
    if ((rdata & mask) != (data & mask))
      tb_log::error(
          $sformatf(
          "read %03h %s: %08h, expected %08h under mask %08h", addr, where, rdata, data, mask));
  endtask

  task automatic check_error_read(logic [15:0] addr, string where);
    logic [31:0] rdata;
    host.read(addr, rdata, 1'b1);
    if (addr == REG_TBL_DATA) tbl_addr_shadow++;
    if (rdata != '0)
      tb_log::error($sformatf("read %03h %s answered PSLVERR with data %08h", addr, where, rdata));
  endtask

  task automatic check_range(logic [15:0] addr, logic [31:0] low, logic [31:0] high, string where);
    logic [31:0] rdata;
    host.read(addr, rdata);
    if (rdata < low || rdata > high)
      tb_log::error($sformatf(
                    "read %03h %s: %0d, expected %0d to %0d", addr, where, rdata, low, high));
  endtask

  // TRAIN_SKIP_CNT picks which of the model's skip variants the later reads expect.
  task automatic read_skips(logic [31:0] low, logic [31:0] high);
    logic [31:0] rdata;
    host.read(REG_TRAIN_SKIP_CNT, rdata);
    tb_log::note($sformatf("TRAIN_SKIP_CNT %0d, the scenario allows %0d to %0d", rdata, low, high));
    if (rdata < low || rdata > high) begin
      tb_log::error($sformatf("TRAIN_SKIP_CNT %0d outside %0d to %0d", rdata, low, high));
      variant = -1;
    end else begin
      variant = int'(rdata - low);
    end
  endtask

  task automatic check_variant(host_op_t op, string where);
    logic [31:0] rdata;
    logic [31:0] expected;
    host.read(op.addr, rdata);
    mirror_read(op.addr, rdata);
    if (variant < 0 || variant >= op.count) begin
      tb_log::error($sformatf(
                    "read %03h %s: no expected value for skip variant %0d", op.addr, where, variant
                    ));
      return;
    end
    expected = variant_data[op.first+variant];
    if ((rdata & op.mask) != (expected & op.mask))
      tb_log::error($sformatf(
                    "read %03h %s: %08h, expected %08h under mask %08h",
                    op.addr,
                    where,
                    rdata,
                    expected,
                    op.mask
                    ));
  endtask

  // Polls TRAIN_ROW_CNT while the array drains the paused frame's rows. The
  // rate runs from the first row of that frame to its last, and reads every two
  // clocks, so four clocks are allowed for sampling.
  task automatic row_rate(int target, int rows, int max_cycles, int t_row);
    logic [31:0] count;
    longint start = cycles;
    longint first_time = -1;
    int first_count;
    real per_row;
    do begin
      host.read(REG_TRAIN_ROW_CNT, count);
      if (first_time < 0 && count > target - rows) begin
        first_time  = cycles;
        first_count = count;
      end
      if (cycles - start > max_cycles) begin
        tb_log::error($sformatf("TRAIN_ROW_CNT stuck at %0d below %0d", count, target));
        return;
      end
    end while (count < target);
    if (count != target)
      tb_log::error($sformatf("TRAIN_ROW_CNT %0d passed the model's %0d", count, target));
    if (target - first_count < rows / 2) begin
      tb_log::error($sformatf("only %0d of %0d rows seen while draining", target - first_count, rows
                    ));
      return;
    end
    per_row = real'(cycles - first_time) / real'(target - first_count);
    $display(
        "TRAIN RATE N %0d K %0d: %0d rows drained at %0.2f clocks per row (T_row %0d); %0d rows in %0d clocks since ENABLE, %0.2f clocks per row",
        segments[$].n, segments[$].k, target - first_count, per_row, t_row, target,
        cycles - marks[0], real'(cycles - marks[0]) / real'(target));
    if (real'(cycles - first_time - 4) > real'(t_row * (target - first_count)))
      tb_log::error($sformatf(
                    "array drains at %0.2f clocks per row, slower than T_row %0d", per_row, t_row));
  endtask

  // FLOAT64 CHECK
  function automatic logic [31:0] state_word(int bin, int row, int column, int word);
    int addr = (bin << 10) | (row << 6) | (column << 2) | word;
    if (!state_seen.exists(addr)) begin
      tb_log::error($sformatf("float check needs state word %05h, which was never read", addr));
      return '0;
    end
    return state_seen[addr];
  endfunction

  // Rebuilds U^H D U 2^e of each checked bin from the words read back and
  // compares it with the float64 factor of float.txt in Frobenius norm.
  task automatic float_check();
    int fd;
    int bin;
    int n;
    int code;
    real bound;
    real want_re[ELEM_MAX][ELEM_MAX];
    real want_im[ELEM_MAX][ELEM_MAX];
    real u_re[ELEM_MAX][ELEM_MAX];
    real u_im[ELEM_MAX][ELEM_MAX];
    real d[ELEM_MAX];
    real scale;
    real sum_re;
    real sum_im;
    real error;
    int checked = 0;
    fd = $fopen({build_dir, "/float.txt"}, "r");
    if (fd == 0) begin
      tb_log::error("float.txt missing");
      return;
    end
    while ($fscanf(
        fd, "FLOAT %d %d %f\n", bin, n, bound
    ) == 3) begin
      for (int row = 0; row < n; row++)
      for (int column = 0; column < n; column++)
      code = $fscanf(fd, "%f %f\n", want_re[row][column], want_im[row][column]);
      scale = 2.0 ** $signed(state_word(bin, 1, 0, 0));
      for (int row = 0; row < n; row++) begin
        logic [31:0] low = state_word(bin, row, row, 0);
        logic [31:0] high = state_word(bin, row, row, 1);
        d[row] = (real'(high[7:0]) * 2.0 ** 32 + real'(low)) * scale;
        for (int column = 0; column < n; column++) begin
          u_re[row][column] = column == row ? 1.0 : 0.0;
          u_im[row][column] = 0.0;
          if (column > row) begin
            u_re[row][column] = real'($signed(state_word(bin, row, column, 0))) / 2.0 ** U_FRAC;
            u_im[row][column] = real'($signed(state_word(bin, row, column, 1))) / 2.0 ** U_FRAC;
          end
        end
      end
      error = 0.0;
      for (int a = 0; a < n; a++)
      for (int b = 0; b < n; b++) begin
        sum_re = 0.0;
        sum_im = 0.0;
        for (int j = 0; j < n; j++) begin
          sum_re += d[j] * (u_re[j][a] * u_re[j][b] + u_im[j][a] * u_im[j][b]);
          sum_im += d[j] * (u_re[j][a] * u_im[j][b] - u_im[j][a] * u_re[j][b]);
        end
        error += (sum_re - want_re[a][b]) ** 2 + (sum_im - want_im[a][b]) ** 2;
      end
      error = error ** 0.5;
      $display(
          "FLOAT CHECK bin %0d: distance %0.4g LSB from the float64 factor, bound %0.4g (%0.3f)",
          bin, error, bound, error / bound);
      if (error > bound)
        tb_log::error($sformatf(
                      "bin %0d: factor %0.4g LSB from float64, bound %0.4g", bin, error, bound));
      checked++;
    end
    $fclose(fd);
    if (checked == 0) tb_log::error("float.txt holds no bin to check");
  endtask

  // REFRESH FILES
  // switch.txt is optional. It lists candidate outputs of refreshes whose
  // commit frame depends on timing.
  function automatic bit load_switches();
    int fd;
    int lane;
    int first;
    int beats;
    string line;
    string word;
    switch_t entry;
    bit ok = 1'b1;
    bit open = 1'b0;
    fd = $fopen({build_dir, "/switch.txt"}, "r");
    if (fd == 0) return 1'b1;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "SWITCH") begin
        if (open) ok &= add_switch(entry);
        entry = '{
            refresh: 0,
            first_frame: 0,
            variants: 0,
            first_beat: '{default: 0},
            beats: '{default: 0}
        };
        void'($sscanf(line, "%s %d %d %d", word, entry.refresh, entry.first_frame, entry.variants));
        open = 1'b1;
      end else if (word == "REGION" && open) begin
        void'($sscanf(line, "%s %d %d %d", word, lane, first, beats));
        entry.first_beat[lane] = first;
        entry.beats[lane] = beats;
      end else if (word == "FREE") begin
        void'($sscanf(line, "%s %d %d %d", word, lane, first, beats));
        release_beats(lane, first, beats);
        tb_log::note($sformatf(
                     "tx%0d beats %0d to %0d are not compared", lane, first, first + beats - 1));
      end else begin
        tb_log::error($sformatf("switch.txt: unexpected line '%s'", line));
        ok = 1'b0;
      end
    end
    if (open) ok &= add_switch(entry);
    $fclose(fd);
    return ok;
  endfunction

  function automatic void release_beats(int lane, int first, int beats);
    for (int index = first; index < first + beats; index++) board[lane].care[index] = '0;
  endfunction

  function automatic bit add_switch(switch_t entry);
    int id = switches.size();
    int fd;
    int user;
    int lines;
    string line;
    logic [7:0] keep;
    logic [63:0] data;
    if (entry.variants < 1) begin
      tb_log::error($sformatf("switch.txt: refresh %0d has no variant", entry.refresh));
      return 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (entry.beats[lane] == 0) continue;
      for (int variant = 0; variant < entry.variants; variant++) begin
        string path = $sformatf("%s/sw%0d_%0d_tx%0d.txt", build_dir, entry.refresh, variant, lane);
        fd = $fopen(path, "r");
        if (fd == 0) begin
          tb_log::error($sformatf("%s missing", path));
          return 1'b0;
        end
        lines = 0;
        while ($fgets(
            line, fd
        )) begin
          if ($sscanf(line, "%d %h %h", user, keep, data) != 3) continue;
          switch_data[id][lane].push_back(data);
          lines++;
        end
        $fclose(fd);
        if (lines != entry.beats[lane]) begin
          tb_log::error($sformatf(
                        "%s holds %0d beats, the region %0d", path, lines, entry.beats[lane]));
          return 1'b0;
        end
      end
      release_beats(lane, entry.first_beat[lane], entry.beats[lane]);
    end
    switches.push_back(entry);
    return 1'b1;
  endfunction

  // Each beam a refresh changes must match one candidate over its whole region,
  // and all of them the same one, because a single commit flips them together.
  task automatic resolve_switches();
    foreach (switches[id]) begin
      switch_t entry = switches[id];
      bit common[] = new[entry.variants];
      int changed = 0;
      int chosen = -1;
      int agreeing = 0;
      bit unmatched = 1'b0;
      foreach (common[variant]) common[variant] = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        int first = entry.first_beat[lane];
        int beats = entry.beats[lane];
        if (beats == 0) continue;
        if (board[lane].received.size() < first + beats) begin
          tb_log::error($sformatf(
                        "refresh %0d: tx%0d ended at beat %0d, inside the region %0d to %0d",
                        entry.refresh,
                        lane,
                        board[lane].received.size(),
                        first,
                        first + beats - 1
                        ));
          continue;
        end
        for (int half = 0; half < 2; half++) begin
          int beam = lane + LANES * half;
          int run[] = new[entry.variants];
          bit differs = 1'b0;
          bit any = 1'b0;
          int best = 0;

          // Matching run per candidate
          for (int variant = 0; variant < entry.variants; variant++) begin
            run[variant] = beats;
            for (int index = 0; index < beats; index++) begin
              logic [31:0] got = board[lane].received[first+index].data[32*half+:32];
              logic [31:0] want = switch_data[id][lane][variant*beats+index][32*half+:32];
              if (want != switch_data[id][lane][index][32*half+:32]) differs = 1'b1;
              if (got != want) begin
                run[variant] = index;
                break;
              end
            end
            if (run[variant] == beats) any = 1'b1;
            if (run[variant] > run[best]) best = variant;
          end

          if (!any) begin
            int index = run[best];
            unmatched = 1'b1;
            tb_log::error($sformatf(
                          "refresh %0d: beam %0d matches no whole-frame commit at frames %0d to %0d; frame %0d differs first at beat %0d, expected %08h, seen %08h",
                          entry.refresh,
                          beam,
                          entry.first_frame,
                          entry.first_frame + entry.variants - 1,
                          entry.first_frame + best,
                          first + index,
                          switch_data[id][lane][best*beats+index][32*half+:32],
                          board[lane].received[first+index].data[32*half+:32]
                          ));
            continue;
          end
          if (!differs) continue;
          changed++;
          for (int variant = 0; variant < entry.variants; variant++)
          common[variant] &= run[variant] == beats;
        end
      end
      foreach (common[variant])
      if (common[variant]) begin
        if (chosen < 0) chosen = variant;
        agreeing++;
      end
      switch_chosen[entry.refresh] = changed > 0 && !unmatched ? chosen : -1;
      if (changed > 0 && chosen < 0)
        tb_log::error(
            $sformatf(
            "refresh %0d: its %0d beams switched at different frames", entry.refresh, changed));
      else if (changed > 0 && !raced.exists(entry.refresh))
        $display(
            "SWITCH refresh %0d: %0d beams switched at frame %0d (%0d of %0d candidates match)",
            entry.refresh,
            changed,
            entry.first_frame + chosen,
            agreeing,
            entry.variants
        );
    end
  endtask

  // REFRESH TIME
  // The count runs from the first input beat of the boundary frame, which
  // enters before the boundary is seen, so it bounds REFRESH_CYCLES from above.
  task automatic refresh_time(int frame, int limit, int max_cycles);
    logic [31:0] status;
    logic [31:0] counted;
    longint start = cycles;
    longint elapsed;
    if (!source[0].frame_time.exists(frame)) begin
      tb_log::error($sformatf("boundary frame %0d never entered", frame));
      return;
    end
    do begin
      host.read(REG_IRQ_STATUS, status);
      if (cycles - start > max_cycles) begin
        tb_log::error($sformatf("no REFRESH_DONE within %0d clocks of the pause", max_cycles));
        return;
      end
    end while (!status[IRQ_REFRESH_DONE]);
    elapsed = ($time - source[0].frame_time[frame]) / PERIOD;
    refresh_span = elapsed;
    host.read(REG_REFRESH_CYCLES, counted);
    $display(
        "REFRESH TIME boundary frame %0d: done %0d clocks after its first input beat, REFRESH_CYCLES %0d, limit %0d",
        frame, elapsed, counted, limit);
    if (elapsed > limit)
      tb_log::error($sformatf(
                    "refresh at frame %0d took %0d clocks, limit %0d", frame, elapsed, limit));
    if (counted == 0 || counted > limit || longint'(counted) > elapsed)
      tb_log::error($sformatf(
                    "REFRESH_CYCLES %0d outside 1 to %0d or above the testbench count %0d",
                    counted,
                    limit,
                    elapsed
                    ));
  endtask

  // A refresh of the same mode and state size takes as long as the last timed
  // one, so its end is predicted from that span.
  task automatic near_refresh_end(int frame, int lead);
    longint target;
    if (refresh_span < 0) begin
      tb_log::error("NEAREND before any refresh was timed");
      return;
    end
    if (!source[0].frame_time.exists(frame)) begin
      tb_log::error($sformatf("boundary frame %0d never entered", frame));
      return;
    end
    target = source[0].frame_time[frame] + (refresh_span - lead) * PERIOD;
    if ($time > target)
      tb_log::error($sformatf(
                    "NEAREND %0d clocks before the end of the refresh of frame %0d comes too late",
                    lead,
                    frame
                    ));
    while ($time < target) @(posedge clk);
    $display("NEAREND boundary frame %0d: %0d clocks before the predicted end, clock %0d",
             frame, lead, cycles);
  endtask

  task automatic refresh_counts(int boundaries, int min_refreshes, int min_skips);
    logic [31:0] done;
    logic [31:0] skipped;
    host.read(REG_REFRESH_CNT, done);
    host.read(REG_REFRESH_SKIP_CNT, skipped);
    $display("REFRESH COUNT: %0d refreshes and %0d skipped of %0d update boundaries", done,
             skipped, boundaries);
    if (longint'(done) + longint'(skipped) != longint'(boundaries))
      tb_log::error(
          $sformatf(
          "%0d refreshes and %0d skips do not add up to %0d boundaries", done, skipped, boundaries
          ));
    if (done < min_refreshes)
      tb_log::error($sformatf("%0d refreshes, at least %0d expected", done, min_refreshes));
    if (skipped < min_skips)
      tb_log::error($sformatf("%0d boundaries skipped, at least %0d expected", skipped, min_skips));
  endtask

  // PREPARE MEETING A WEIGHT COMMIT
  // The source runs on from the pause. The WCOMMIT follows the sync beat of the given frame on
  // lane 0 by a fixed number of clocks and the PREPARE follows the WCOMMIT by the round's offset,
  // so every round puts the PREPARE at another clock of the commit frame's release.
  task automatic prepare_race(host_op_t op, string where);
    race_t race = '{round: op.count, frame: op.first, offset: int'(op.data), rode: 1'b0,
                    layout_clocks: -1};
    logic [31:0] ahead;
    logic [31:0] status;
    logic [31:0] ready;
    logic [31:0] expected;
    logic [31:0] mask;
    logic [7:0] valid;
    logic [7:0] bank;
    longint written;
    longint prepared;

    raced[race.round] = 1'b1;
    host.read(REG_WSTATUS, ahead);
    valid = ahead[15:8];
    bank  = ahead[23:16] & valid;
    if (ahead[7:0] != '0 || valid == '0 || (bank != '0 && bank != valid))
      tb_log::error($sformatf(
                    "round %0d: WSTATUS %08h ahead of the race, expected valid beams in one bank",
                    race.round,
                    ahead
                    ));
    set_pause(pause_ahead());
    while (!source[0].frame_time.exists(race.frame)) @(posedge clk);
    repeat (int'(op.addr)) @(posedge clk);

    // WCOMMIT, then PREPARE at the offset
    written = cycles;
    host.write(REG_WCOMMIT, op.mask);
    while (cycles < written + race.offset) @(posedge clk);
    host.write(REG_MODE_CMD, 32'h1);
    prepared = cycles;
    host.check(REG_MODE_STATUS, 32'h0, 32'hF, $sformatf("after the PREPARE %s", where));

    do host.read(REG_STATUS, status);
    while (!status[STATUS_LAYOUT_READY] && cycles - prepared < longint'(op.high));
    if (!status[STATUS_LAYOUT_READY]) begin
      tb_log::error($sformatf("round %0d: LAYOUT_READY still low %0d clocks after the PREPARE",
                              race.round, cycles - prepared));
      races.push_back(race);
      return;
    end
    race.layout_clocks = cycles - prepared;

    // A commit that rode leaves valid beams in both banks, and the store then moves every beam to
    // bank 0. Otherwise the beams stay where they were.
    host.read(REG_IRQ_STATUS, status);
    race.rode = status[IRQ_COMMIT_DONE];
    host.read(REG_WSTATUS, ready);
    expected = {8'h0, race.rode ? 8'h0 : bank, valid, 8'h0};
    mask = {8'h0, valid, 8'hFF, 8'hFF};
    if ((ready & mask) != expected)
      tb_log::error($sformatf(
                    "round %0d: WSTATUS %08h with COMMIT_DONE %0d, expected %08h under mask %08h",
                    race.round,
                    ready,
                    race.rode,
                    expected,
                    mask
                    ));
    races.push_back(race);
  endtask

  // The output, COMMIT_DONE and the banks must agree on each round's outcome. The release of the
  // commit frame is not seen at the ports, so a PREPARE less than a frame period after the
  // WCOMMIT may find the commit dropped or riding, and both are accepted as long as the outcome
  // changes once over the sweep, from dropped to riding one and the same frame. A later PREPARE
  // must find it riding, because frames are released once a period and the first one released
  // four or more clocks after the WCOMMIT carries it.
  function automatic void check_races();
    int columns;
    int period;
    int ride = -1;
    int last_drop = -1;
    int first_ride = NEVER;
    longint slowest = 0;
    if (races.size() == 0) return;
    columns = (segments[0].n + 3) / 4;
    period  = segments[0].k / 2 * (segments[0].p > columns ? segments[0].p : columns);
    foreach (races[index]) begin
      race_t race = races[index];
      int chosen = switch_chosen.exists(race.round) ? switch_chosen[race.round] : -1;
      string outcome = chosen < 0 ? "no candidate matches" : chosen == RACE_DROPPED ?
          "commit dropped" : $sformatf("commit rode frame %0d", race.frame + chosen);
      $display(
          "PREPARE RACE round %0d: PREPARE %0d clocks after the WCOMMIT, %s, COMMIT_DONE %0d, LAYOUT_READY after %0d clocks",
          race.round, race.offset, outcome, race.rode, race.layout_clocks);
      if (race.layout_clocks > slowest) slowest = race.layout_clocks;
      if (chosen < 0) continue;
      if ((chosen != RACE_DROPPED) != race.rode)
        tb_log::error($sformatf(
                      "round %0d: the output shows the %s, but COMMIT_DONE reads %0d",
                      race.round,
                      outcome,
                      race.rode
                      ));
      if (chosen == RACE_DROPPED) begin
        if (race.offset > last_drop) last_drop = race.offset;
        if (race.offset >= period)
          tb_log::error($sformatf(
                        "round %0d: a PREPARE %0d clocks after the WCOMMIT dropped it, a frame period is %0d clocks",
                        race.round,
                        race.offset,
                        period
                        ));
      end else begin
        if (race.offset < first_ride) first_ride = race.offset;
        if (ride < 0) ride = chosen;
        else if (chosen != ride)
          tb_log::error($sformatf(
                        "round %0d: the commit rode frame %0d after the aligning one, earlier rounds %0d",
                        race.round,
                        chosen,
                        ride
                        ));
      end
    end
    if (last_drop > first_ride)
      tb_log::error($sformatf(
                    "the commit was dropped at a PREPARE %0d clocks after the WCOMMIT and rode at %0d",
                    last_drop,
                    first_ride
                    ));
    if (last_drop < 0 || first_ride == NEVER)
      tb_log::error("the offsets never crossed the release of the commit frame");
    else
      $display(
          "PREPARE RACE: the commit rides frame %0d after the aligning one from a PREPARE %0d clocks after the WCOMMIT on, dropped up to %0d, LAYOUT_READY within %0d clocks",
          ride, first_ride, last_drop, slowest);
  endfunction

  // REFRESH BOUND UNDER TRAFFIC
  // The watch stops while the host program runs at a pause and picks up the
  // count where it left off.
  task automatic refresh_watch();
    logic [31:0] count;
    logic [31:0] counted;
    if (!watch_started) begin
      host.read(REG_REFRESH_CNT, watch_last);
      watch_started = 1'b1;
    end
    while (watch_on) begin
      host.read(REG_REFRESH_CNT, count);
      if (count == watch_last) continue;
      host.read(REG_REFRESH_CYCLES, counted);
      if (count != watch_last + 1)
        tb_log::error($sformatf(
                      "REFRESH_CNT went from %0d to %0d between two reads", watch_last, count));
      if (watch_seen == 0 && watch_frame >= 0) report_first_refresh(counted);
      if (counted == 0 || counted > watch_limit)
        tb_log::error($sformatf(
                      "refresh %0d took %0d clocks, limit %0d", count, counted, watch_limit));
      if (counted > watch_longest) watch_longest = counted;
      watch_seen += int'(count - watch_last);
      watch_last = count;
    end
    watch_running = 1'b0;
  endtask

  task automatic finish_watch();
    stop_watch();
    if (!watch_started) return;
    $display(
        "REFRESH WATCH: %0d refreshes completed in traffic, longest REFRESH_CYCLES %0d, limit %0d",
        watch_seen, watch_longest, watch_limit);
    if (watch_seen < watch_min)
      tb_log::error(
          $sformatf(
          "%0d refreshes completed in traffic, at least %0d expected", watch_seen, watch_min));
  endtask

  function automatic void report_first_refresh(logic [31:0] counted);
    longint elapsed;
    if (!source[0].frame_time.exists(watch_frame)) begin
      tb_log::error($sformatf("boundary frame %0d never entered", watch_frame));
      return;
    end
    elapsed = ($time - source[0].frame_time[watch_frame]) / PERIOD;
    $display(
        "REFRESH TIME boundary frame %0d under traffic: done at most %0d clocks after its first input beat, REFRESH_CYCLES %0d, limit %0d",
        watch_frame, elapsed, counted, watch_limit);
    if (elapsed > watch_limit)
      tb_log::error(
          $sformatf(
          "refresh at frame %0d took %0d clocks, limit %0d", watch_frame, elapsed, watch_limit));
    if (longint'(counted) > elapsed)
      tb_log::error($sformatf("REFRESH_CYCLES %0d above the testbench count %0d", counted, elapsed
                    ));
  endfunction

  // Output block b depends on frames b to b + 15, so a commit at frame f or
  // later can change blocks from f - 15 on.
  function automatic void release_after_frame(int frame);
    int first;
    if (segments.size() != 1) begin
      tb_log::error("+free_from_frame needs a scenario of one segment");
      return;
    end
    first = (frame > SYN_FRAMES - 1 ? frame - (SYN_FRAMES - 1) : 0) * segments[0].k / 2;
    for (int lane = 0; lane < LANES; lane++)
    if (board[lane].expected.size() > first)
      release_beats(lane, first, board[lane].expected.size() - first);
    tb_log::note($sformatf("output data from beat %0d on are not compared", first));
  endfunction

  task automatic start_watch();
    if (!watch_request && !watch_started) return;
    watch_request = 1'b0;
    watch_on = 1'b1;
    watch_running = 1'b1;
    fork
      refresh_watch();
    join_none
  endtask

  task automatic stop_watch();
    watch_on = 1'b0;
    while (watch_running) @(posedge clk);
  endtask

  // OUTPUT POWER
  // Mean of I^2 + Q^2 in LSB^2 of the output format
  task automatic output_power(int id, int beam, int first, int count);
    int  lane = beam % LANES;
    int  half = beam / LANES;
    real sum = 0.0;
    if (beam < 0 || beam >= BEAM_MAX || first < 0 || count <= 0 ||
        first + count > board[lane].received.size()) begin
      tb_log::error($sformatf(
                    "POWER %0d: beats %0d to %0d of beam %0d, %0d received",
                    id,
                    first,
                    first + count - 1,
                    beam,
                    board[lane].received.size()
                    ));
      return;
    end
    for (int index = first; index < first + count; index++) begin
      logic [31:0] word = board[lane].received[index].data[32*half+:32];
      sum += real'($signed(word[15:0])) ** 2 + real'($signed(word[31:16])) ** 2;
    end
    powers[id] = sum / real'(count);
  endtask

  // A negative denominator compares the numerator's power itself, in dB of LSB^2.
  task automatic compare_db(int numerator, int denominator, real want, real tolerance,
                            string label);
    real ratio;
    real measured;
    if (!powers.exists(numerator) || (denominator >= 0 && !powers.exists(denominator))) begin
      tb_log::error($sformatf(
                    "DB %s: power %0d or %0d never measured", label, numerator, denominator));
      return;
    end
    ratio = powers[numerator] / (denominator >= 0 ? powers[denominator] : 1.0);
    if (ratio <= 0.0) begin
      tb_log::error($sformatf("DB %s: ratio %0g has no logarithm", label, ratio));
      return;
    end
    measured = 10.0 * $log10(ratio);
    $display("DB %s: %0.2f dB measured, %0.2f dB from float64, difference %0.2f dB, limit %0.2f",
             label, measured, want, measured - want, tolerance);
    if (measured - want > tolerance || want - measured > tolerance)
      tb_log::error($sformatf(
                    "%s: %0.2f dB, float64 %0.2f dB, more than %0.2f dB apart",
                    label,
                    measured,
                    want,
                    tolerance
                    ));
  endtask

  // The model computes these from its own weights, so they hold for the block
  // only where its outputs matched the model bit for bit.
  function automatic void check_figure(string label, real value, real low, real high);
    $display("FIGURE %s: %0.4f, allowed %0.4f to %0.4f", label, value, low, high);
    if (value < low || value > high)
      tb_log::error($sformatf("%s %0.4f outside %0.4f to %0.4f", label, value, low, high));
  endfunction

  // SCANS
  task automatic poll_any(logic [15:0] addr, logic [31:0] mask, int max_cycles);
    logic [31:0] seen;
    longint start = cycles;
    do begin
      host.read(addr, seen);
      if (cycles - start > max_cycles) begin
        tb_log::error($sformatf(
                      "poll %03h for any of %08h gave up after %0d clocks, last %08h",
                      addr,
                      mask,
                      max_cycles,
                      seen
                      ));
        return;
      end
    end while ((seen & mask) == '0);
  endtask

  // The START write takes effect at the edge that ends its setup phase, two
  // clocks before the testbench notes it.
  task automatic scan_time(int limit);
    logic [31:0] counted;
    longint elapsed = cycles - scan_started + 2;
    host.read(REG_SCAN_CYCLES, counted);
    $display("SCAN TIME: SCAN_CYCLES %0d, %0d clocks since the START write%s", counted, elapsed,
             limit > 0 ? $sformatf(", limit %0d", limit) : "");
    if (scan_started < 0) tb_log::error("SCAN_CYCLES read before any START");
    if (counted == 0 || longint'(counted) > elapsed)
      tb_log::error($sformatf(
                    "SCAN_CYCLES %0d outside 1 to the testbench count %0d", counted, elapsed));
    if (limit > 0 && counted > limit)
      tb_log::error($sformatf("scan took %0d clocks, limit %0d", counted, limit));
  endtask

  // MEMORY CHECKS
  // A memory file holds one beat a line: beat address, data and whether the
  // beat must have been written (1) or may have been (0).
  function automatic int load_image(string path, ref logic [127:0] data[longint],
                                    ref bit required[longint], ref logic [127:0] later[longint]);
    int fd;
    string line;
    longint beat;
    logic [127:0] value;
    logic [127:0] switched;
    int must;
    int count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%h %h %d", beat, value, must) != 3) continue;
      data[beat] = value;
      required[beat] = must != 0;
      if ($sscanf(line, "%h %h %d %h", beat, value, must, switched) == 4) later[beat] = switched;
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  task automatic memory_check(string name);
    logic [127:0] want[longint];
    bit required[longint];
    logic [127:0] later[longint];
    bit switched = 1'b0;
    int missing = 0;
    int wrong = 0;
    int optional_seen = 0;
    int must = 0;
    string path = $sformatf("%s/mem_%s.txt", build_dir, name);
    if (load_image(path, want, required, later) < 0) begin
      tb_log::error($sformatf("%s missing", path));
      return;
    end
    foreach (want[beat]) begin
      covered[beat] = 1'b1;
      if (required[beat]) must++;
      if (!u_mem.store.exists(beat)) begin
        if (required[beat]) begin
          missing++;
          if (missing <= 4)
            tb_log::error($sformatf("memory %s: beat %07h never written", name, beat));
        end
        continue;
      end
      if (!required[beat]) optional_seen++;
      // A beat with a second value may take it from one beat on, in address
      // order, because a host commit during a weight dump flips between words.
      if (later.exists(beat) && u_mem.store[beat] == later[beat]) switched = 1'b1;
      if (later.exists(beat) ? u_mem.store[beat] != (switched ? later[beat] : want[beat])
          : u_mem.store[beat] != want[beat]) begin
        wrong++;
        if (wrong <= 8)
          tb_log::error($sformatf(
                        "memory %s: beat %07h is %032h, expected %032h",
                        name,
                        beat,
                        u_mem.store[beat],
                        want[beat]
                        ));
      end
      if (u_mem.writes[beat] != 1)
        tb_log::error($sformatf(
                      "memory %s: beat %07h written %0d times", name, beat, u_mem.writes[beat]));
    end
    memory_checks++;
    $display(
        "MEMORY %s: %0d beats required, %0d optional of which %0d written, %0d missing, %0d wrong",
        name, must, want.size() - must, optional_seen, missing, wrong);
  endtask

  // Every beat written since the last clear must belong to a checked image.
  task automatic memory_clear();
    int stray = 0;
    foreach (u_mem.store[beat])
      if (!covered.exists(beat)) begin
        stray++;
        if (stray <= 4)
          tb_log::error(
              $sformatf(
              "beat %07h written outside every expected image: %032h", beat, u_mem.store[beat]));
      end
    if (stray > 4)
      tb_log::error($sformatf("%0d beats written outside every expected image", stray));
    u_mem.clear();
    covered.delete();
  endtask

  // Group g of a scan matches the image it gives after some number of trained
  // frames. The counts must not fall from group to group, and each group may
  // see at most step frames more than the one before it (or than had trained
  // when the scan started).
  task automatic scan_groups(string name, int groups, int low, int high, int bin_count,
                             int step_max);
    int previous = (int'(row_mark - row_base) + bin_count - 1) / bin_count;
    for (int group = 0; group < groups; group++) begin
      int chosen = -1;
      int closest = -1;
      int closest_diff = 0;
      for (int count = low; count <= high && chosen < 0; count++) begin
        logic [127:0] want[longint];
        bit required[longint];
        logic [127:0] later[longint];
        int diff = 0;
        string path = $sformatf("%s/mem_%s_g%0d_t%0d.txt", build_dir, name, group, count);
        if (load_image(path, want, required, later) < 0) begin
          tb_log::error($sformatf("%s missing", path));
          return;
        end
        foreach (want[beat]) begin
          covered[beat] = 1'b1;
          if (!u_mem.store.exists(
                  beat
              ) || u_mem.store[beat] != want[beat] || u_mem.writes[beat] != 1)
            diff++;
        end
        if (diff == 0) chosen = count;
        if (closest < 0 || diff < closest_diff) begin
          closest = count;
          closest_diff = diff;
        end
      end
      if (chosen < 0) begin
        tb_log::error($sformatf(
                      "scan %s group %0d matches no state after %0d to %0d trained frames (closest %0d, %0d beats differ)",
                      name,
                      group,
                      low,
                      high,
                      closest,
                      closest_diff
                      ));
        continue;
      end
      $display("SCAN GROUP %s %0d: state after %0d trained frames, %0d more than before", name,
               group, chosen, chosen - previous);
      if (chosen < previous - (group == 0 ? 1 : 0) || chosen - previous > step_max)
        tb_log::error($sformatf(
                      "scan %s group %0d saw %0d trained frames after %0d, at most %0d more",
                      name,
                      group,
                      chosen,
                      previous,
                      step_max
                      ));
      previous = chosen;
      group_trained[group] = chosen;
    end
  endtask

  task automatic finish_memory();
    memory_clear();
    if (u_mem.bursts > 0)
      $display(
          "AXI4: %0d bursts, %0d beats, %0d error responses, at most %0d outstanding",
          u_mem.bursts,
          u_mem.beats_taken,
          u_mem.error_bursts,
          u_mem.outstanding_max
      );
    if (u_mem.errors > 0)
      tb_log::error($sformatf("AXI4 memory found %0d protocol errors", u_mem.errors));
  endtask

  task automatic wait_axi_idle(int max_cycles);
    longint start = cycles;
    while (!u_mem.idle()) begin
      if (cycles - start > max_cycles) begin
        tb_log::error($sformatf("AXI4 bursts still open after %0d clocks", max_cycles));
        return;
      end
      @(posedge clk);
    end
  endtask

  // The two largest local maxima of one bin's spectrum in memory, one
  // direction a grid step, against the float64 peaks.
  task automatic scan_peaks(longint first_beat, int bin, int directions, int want_low,
                            int want_high, int tolerance);
    real value[$];
    int  found[$];
    int  low;
    int  high;
    for (int direction = 0; direction < directions; direction++) begin
      longint beat = first_beat + longint'(direction * SCAN_GROUP_BINS / 4 + bin / 4);
      logic [127:0] data = u_mem.store.exists(beat) ? u_mem.store[beat] : '0;
      value.push_back(real'($bitstoshortreal(data[32*(bin%4)+:32])));
    end
    for (int index = 0; index < directions; index++) begin
      real left = index > 0 ? value[index-1] : -1.0e300;
      real right = index + 1 < directions ? value[index+1] : -1.0e300;
      if (value[index] > left && value[index] >= right) found.push_back(index);
    end
    found.sort() with (-value[item]);
    if (found.size() < 2) begin
      tb_log::error($sformatf("scan spectrum of bin %0d has %0d peaks", bin, found.size()));
      return;
    end
    low  = found[0] < found[1] ? found[0] : found[1];
    high = found[0] < found[1] ? found[1] : found[0];
    $display(
        "SCAN PEAKS: %0d and %0d degrees in the block's spectrum, %0d and %0d in float64, tolerance %0d",
        low, high, want_low, want_high, tolerance);
    if (low - want_low > tolerance || want_low - low > tolerance || high - want_high > tolerance ||
        want_high - high > tolerance)
      tb_log::error($sformatf(
                    "scan peaks %0d and %0d, float64 %0d and %0d", low, high, want_low, want_high));
  endtask

  // AXI4 PORT UNDER RESET
  // Waits for a burst whose data has started and not ended, or at least one
  // whose address is out.
  task automatic wait_burst(int max_cycles);
    longint start = cycles;
    forever begin
      foreach (u_mem.open_bursts[index])
      if (u_mem.open_bursts[index].sent > 0 &&
          u_mem.open_bursts[index].sent < u_mem.open_bursts[index].beats) begin
        tb_log::note($sformatf(
                     "AXI4 burst at %07h in flight, %0d of %0d beats sent",
                     u_mem.open_bursts[index].beat,
                     u_mem.open_bursts[index].sent,
                     u_mem.open_bursts[index].beats
                     ));
        return;
      end
      if (cycles - start > max_cycles) break;
      @(posedge clk);
    end
    if (u_mem.busy()) tb_log::note("AXI4 burst open, no beat in flight");
    else tb_log::error($sformatf("no AXI4 burst within %0d clocks", max_cycles));
  endtask

  // Back-to-back reads of STATUS put an access in the first clock after the
  // clear. The writer must have finished every burst it offered by then.
  task automatic soft_reset_drain(int max_cycles);
    logic [31:0] status;
    longint start = cycles;
    int bursts;
    do begin
      host.read(REG_STATUS, status);
      if (cycles - start > max_cycles) begin
        tb_log::error($sformatf("SRST_BUSY still high after %0d clocks", max_cycles));
        return;
      end
    end while (status[STATUS_SRST_BUSY]);
    if (!u_mem.idle())
      tb_log::error($sformatf("%0d AXI4 bursts open when SRST_BUSY fell", u_mem.open_bursts.size()
                    ));
    tb_log::note($sformatf("soft reset done %0d clocks after its write", cycles - start));
    bursts = u_mem.bursts;
    repeat (200) @(posedge clk);
    if (u_mem.bursts != bursts) tb_log::error("AXI4 burst offered after the soft reset");
  endtask

  task automatic hard_reset_in_burst(int max_cycles);
    logic [31:0] rdata;
    bit err;
    if (max_cycles > 0) begin
      wait_burst(max_cycles);
      tb_log::note("rst_n asserted with the AXI4 port busy");
    end else begin
      tb_log::note("rst_n asserted");
    end
    assert_reset();
    repeat (3) begin
      @(negedge clk);
      check_quiet("in reset");
      if (axi_awvalid || axi_wvalid || axi_bready)
        tb_log::error(
            $sformatf(
            "AXI4 awvalid %b wvalid %b bready %b in reset", axi_awvalid, axi_wvalid, axi_bready));
    end
    bus.rst_n = 1'b1;
    @(negedge clk);
    check_quiet("in the second synchronizer clock");
    if (axi_awvalid || axi_wvalid || axi_bready)
      tb_log::error("AXI4 valid or bready high in the second synchronizer clock");
    @(posedge clk);
    fork
      begin
        repeat (2) @(negedge clk);
        if (!axi_bready) tb_log::error("bready low in the second clock after reset");
      end
    join_none
    host.setup(1'b0, REG_ID, 32'h0, 4'b0000);
    host.complete(rdata, err);
    if (rdata != 32'h4942_4D56 || err)
      tb_log::error($sformatf("ID read in the first clock after reset: %08h pslverr %0d", rdata, err
                    ));
  endtask

  function automatic int next_pause();
    return next_op < ops.size() && ops[next_op].kind == OP_AT ? ops[next_op].count : NEVER;
  endfunction

  // The pause that the next AT operation asks for, for a host program that
  // lets the source run while it goes on.
  function automatic int pause_ahead();
    for (int index = next_op; index < ops.size(); index++)
    if (ops[index].kind == OP_AT) return ops[index].count;
    return NEVER;
  endfunction

  function automatic void set_pause(int frame);
    for (int lane = 0; lane < LANES; lane++) source[lane].pause_frame = frame;
  endfunction

  // A paused source can leave the first beats of a frame in the alignment
  // FIFOs at large P, and a command written before that frame's column 0 is
  // released would ride it. Wait until ingress has released every beat it
  // took, unless it is stopped and releases nothing.
  function automatic bit sources_paused();
    for (int lane = 0; lane < LANES; lane++) if (!source[lane].paused()) return 1'b0;
    return !u_dut.u_ingress.lane_go || u_dut.u_ingress.fifo_count == '0;
  endfunction

  function automatic bit sources_done();
    for (int lane = 0; lane < LANES; lane++) if (!source[lane].done()) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit outputs_seen();
    for (int lane = 0; lane < LANES; lane++)
    if (board[lane].index < board[lane].expected.size()) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit sync_offered();
    for (int lane = 0; lane < LANES; lane++) if (source[lane].offering_sync()) return 1'b1;
    return 1'b0;
  endfunction

  // LANE COUPLING
  // Lane 0 carries every column that another lane carries, so each beat has a
  // lane 0 beat in the same snapshot and column. A beat's step is the index of
  // that beat, plus the lag on lanes 1 to 3.
  function automatic int frame_columns(int frame, int lane);
    int n = 0;
    foreach (segments[index]) if (segments[index].first <= frame) n = segments[index].n;
    return lane < n ? (n - lane + 3) / 4 : 0;
  endfunction

  function automatic void link_lanes();
    int lead_start[int];
    int start = 0;
    int offset;
    int columns;
    for (int beat = 0; beat < source[0].beat_data.size(); beat++)
    if (source[0].frame_start(beat)) lead_start[source[0].beat_frame[beat]] = beat;
    for (int lane = 0; lane < LANES; lane++) begin
      source[lane].lead.delete();
      for (int beat = 0; beat < source[lane].beat_data.size(); beat++) begin
        int frame = source[lane].beat_frame[beat];
        if (source[lane].frame_start(beat)) start = beat;
        if (frame < 0 || !lead_start.exists(frame)) begin
          source[lane].lead.push_back(beat);
          continue;
        end
        offset  = beat - start;
        columns = frame_columns(frame, lane);
        source[lane].lead.push_back(lead_start[frame] + (offset / columns) * frame_columns(frame, 0)
                                    + offset % columns);
      end
    end
  endfunction

  // Evaluated on the falling edge from the handshakes of that edge, so every
  // source sees the same decision at the next rising edge.
  function automatic void couple_lanes();
    int after[LANES];
    int step[LANES];
    int current = NEVER;
    for (int lane = 0; lane < LANES; lane++) begin
      after[lane] = source[lane].pos + int'(source[lane].offering && bus.rx_tready[lane]);
      step[lane]  = NEVER;
      if (after[lane] < source[lane].lead.size())
        step[lane] = source[lane].lead[after[lane]] + (lane == 0 ? 0 : lane_lag);
      if (step[lane] < current) current = step[lane];
    end
    for (int lane = 0; lane < LANES; lane++)
    source[lane].allowed = lockstep ? step[lane] == current : lane == 0 || after[0] >= step[lane];
  endfunction

  // SOURCE PACING
  // Each paced lane draws once a clock from its own generator, so the pattern
  // depends on the seed alone and not on the order in which processes run.
  function automatic bit rate_draw(int lane);
    logic [31:0] state = rate_state[lane];
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    rate_state[lane] = state;
    return state % 100 < lane_rate;
  endfunction

  function automatic void pace_lanes();
    for (int lane = 0; lane < LANES; lane++)
    if (rate_lanes[lane]) begin
      bit draw = rate_draw(lane);
      source[lane].allowed = (lane_lag > 0 || lockstep ? source[lane].allowed : 1'b1) && draw;
    end
  endfunction

  always @(negedge clk) begin
    if (lane_lag > 0 || lockstep) couple_lanes();
    if (rate_lanes != '0) pace_lanes();
  end

  // SOURCE RULES
  // A beat stays offered, unchanged, until it is taken, also through a reset
  // of the block. A clock that begins with no beat pending is a chance to
  // offer the next one, which a free-running lane takes every time.
  function automatic void watch_source();
    for (int lane = 0; lane < LANES; lane++) begin
      if (offer_valid[lane] && !offer_ready[lane] &&
          (!bus.rx_tvalid[lane] || bus.rx_tdata[lane] !== offer_data[lane] ||
           bus.rx_tuser[lane] !== offer_user[lane]))
        tb_log::error($sformatf("rx%0d: beat withdrawn or changed before it was taken", lane));
      if (realign_free && source[lane].accepted > 0 && (!offer_valid[lane] || offer_ready[lane]) &&
          source[lane].pos < source[lane].beat_data.size()) begin
        offer_chances[lane]++;
        if (bus.rx_tvalid[lane]) offers_started[lane]++;
      end
    end
  endfunction

  always @(negedge clk) begin
    if (realign_frame >= 0) watch_source();
    offer_valid = bus.rx_tvalid;
    offer_ready = bus.rx_tready;
    offer_user  = bus.rx_tuser;
    for (int lane = 0; lane < LANES; lane++) offer_data[lane] = bus.rx_tdata[lane];
  end

  function automatic void check_pacing();
    for (int lane = 0; lane < segments[0].n && lane < LANES; lane++) begin
      longint chances = offer_chances[lane];
      longint percent = chances > 0 ? 100 * offers_started[lane] / chances : 0;
      tb_log::note($sformatf("rx%0d offered its next beat in %0d of %0d clocks with none pending",
                             lane, offers_started[lane], chances));
      if (!rate_lanes[lane] && offers_started[lane] != chances)
        tb_log::error($sformatf("rx%0d is free-running but held back its next beat", lane));
      else if (rate_lanes[lane] && chances >= 500 && (percent < lane_rate - 6 ||
                                                      percent > lane_rate + 6))
        tb_log::error($sformatf("rx%0d offered in %0d%% of its chances, paced at %0d%%", lane,
                                percent, lane_rate));
    end
  endfunction

  // Stops lane 0 just after the sync beat of realign_frame and every other lane
  // just before its own, so the reset meets the lanes one frame apart.
  task automatic approach_realign();
    for (int lane = 0; lane < LANES; lane++)
    for (int beat = 0; beat < source[lane].beat_data.size(); beat++)
    if (source[lane].beat_frame[beat] == realign_frame) begin
      source[lane].hold_before = beat + int'(lane == 0);
      break;
    end
    for (int lane = 0; lane < LANES; lane++)
    while (source[lane].offering || source[lane].pos < source[lane].hold_before &&
           source[lane].pos < source[lane].beat_data.size())
      @(posedge clk);
    if (board[0].index == 0) tb_log::error("no output before the reset");
    tb_log::note($sformatf("lane 0 holds the sync beat of frame %0d, the other lanes do not",
                           realign_frame));
  endtask

  function automatic segment_t frame_segment(int frame);
    segment_t found = segments[0];
    foreach (segments[index]) if (segments[index].first <= frame) found = segments[index];
    return found;
  endfunction

  // Mode of realign_frame, which is the mode in use at the clear
  function automatic segment_t clear_segment();
    return frame_segment(realign_frame);
  endfunction

  // W, the skew in snapshots that the lane limit allows while locked
  function automatic int lane_window();
    segment_t mode = clear_segment();
    int columns = (mode.n + 3) / 4;
    int depth = 8 / columns < 4 ? 8 / columns : 4;
    return depth - 1;
  endfunction

  function automatic int sync_beat(int lane, int frame);
    for (int beat = 0; beat < source[lane].beat_data.size(); beat++)
    if (source[lane].beat_frame[beat] == frame) return beat;
    return -1;
  endfunction

  // Lets every lane run on until each active lane has had its sync beat of
  // realign_frame taken. The lanes ahead are then at most W snapshots into
  // that frame, short of the next sync beat.
  task automatic approach_free();
    int sync[LANES];
    bit behind;
    for (int lane = 0; lane < LANES; lane++) sync[lane] = sync_beat(lane, realign_frame);
    do begin
      @(posedge clk);
      behind = 1'b0;
      for (int lane = 0; lane < LANES; lane++)
      behind |= sync[lane] >= 0 && source[lane].pos <= sync[lane];
    end while (behind);
    if (board[0].index == 0) tb_log::error("no output before the reset");
    tb_log::note($sformatf("every lane has had its sync beat of frame %0d taken, tx0 beat %0d",
                           realign_frame, board[0].index));
  endtask

  // A locked lane holds at most W snapshots beyond those that ingress has
  // begun to release, so the snapshots begun on two lanes differ by W at
  // most. The output expected from here on starts at the frame after
  // realign_frame, so no lane may have taken that frame's sync beat yet.
  // Snapshots are counted from the first frame of the mode in use.
  function automatic void check_clear_lanes();
    int lowest = NEVER;
    int highest = -1;
    string where = "";
    for (int lane = 0; lane < LANES; lane++) begin
      int columns = frame_columns(realign_frame, lane);
      int next_sync = sync_beat(lane, realign_frame + 1);
      int taken;
      int begun;
      if (columns == 0) continue;
      taken = source[lane].pos - sync_beat(lane, clear_segment().first);
      begun = (taken + columns - 1) / columns;
      if (begun < lowest) lowest = begun;
      if (begun > highest) highest = begun;
      where = {where, $sformatf(" %0d.%0d", taken / columns, taken % columns)};
      if (next_sync >= 0 && source[lane].pos > next_sync)
        tb_log::error($sformatf("rx%0d: sync beat of frame %0d taken before the clear", lane,
                                realign_frame + 1));
    end
    tb_log::note({"lanes offer snapshot.column", where, " at the clear"});
    if (highest - lowest > lane_window())
      tb_log::error($sformatf("lanes %0d snapshots apart at the clear, W = %0d", highest - lowest,
                              lane_window()));
  endfunction

  function automatic void release_lanes();
    for (int lane = 0; lane < LANES; lane++) source[lane].hold_before = NEVER;
  endfunction

  function automatic void expect_realigned();
    for (int lane = 0; lane < LANES; lane++) begin
      board[lane].expected = realigned[lane];
      board[lane].restart();
    end
  endfunction

  // The search must end at the next frame sync of every lane. Lanes locked on
  // different frames leave beats that never enter, so the rest of the run gets
  // a watchdog of four times its frames.
  task automatic wait_locked();
    logic [31:0] status;
    longint start = cycles;
    segment_t mode = frame_segment(realign_frame + 1);
    int columns = (mode.n + 3) / 4;
    int frame_clocks = mode.k / 2 * (mode.p > columns ? mode.p : columns);
    int limit = 4 * frame_clocks + 2000;
    do host.read(REG_STATUS, status); while (!status[STATUS_LOCKED] && cycles - start < limit);
    if (!status[STATUS_LOCKED])
      tb_log::error($sformatf("ingress still searching for frame sync %0d clocks after the reset",
                              limit));
    else tb_log::note($sformatf("ingress locked %0d clocks after the reset", cycles - start));
    watchdog_cycles = cycles + 4 * (meta["frames"] - realign_frame) * frame_clocks +
        40 * (ops.size() - next_op) + 20000;
  endtask

  // CLEAR AFTER A MODE CHANGE
  // Holds the lanes outside the mask before the given snapshot of a frame and
  // lets the source run on from a pause. It gives the first held beat of each
  // lane and returns the lanes ahead that carry the frame.
  function automatic logic [LANES-1:0] run_on(int frame, int snapshot, logic [LANES-1:0] lanes,
                                              output int stop[LANES]);
    logic [LANES-1:0] ahead = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      int sync = sync_beat(lane, frame);
      stop[lane] = sync + snapshot * frame_columns(frame, lane);
      if (sync < 0) continue;
      if (lanes[lane]) ahead[lane] = 1'b1;
      else source[lane].hold_before = stop[lane];
    end
    set_pause(pause_ahead());
    return ahead;
  endfunction

  // Waits until each lane in the mask has had a beat on offer and not taken
  // for the given number of clocks in a row.
  task automatic wait_stalled(logic [LANES-1:0] lanes, int clocks, int frame);
    int stalled[LANES] = '{default: 0};
    longint start = cycles;
    bit waiting;
    do begin
      @(negedge clk);
      waiting = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (!lanes[lane]) continue;
        stalled[lane] = bus.rx_tvalid[lane] && !bus.rx_tready[lane] ? stalled[lane] + 1 : 0;
        waiting |= stalled[lane] < clocks;
      end
    end while (waiting && cycles - start < AHEAD_WAIT);
    @(posedge clk);
    if (waiting)
      tb_log::error($sformatf("lanes %b still take beats of frame %0d after %0d clocks", lanes,
                              frame, AHEAD_WAIT));
  endtask

  // Only the lanes in the mask go on into the given frame, and the others are
  // held before its sync beat. With a lead, the command is written to MODE_CMD
  // once lane 0 has that many beats left before its sync beat. Ingress then
  // waits for column 0 of the frame, so every beat in a lane's FIFO counts
  // towards A_l, and a lane ahead stops at A_l beats of the frame at most.
  task automatic run_ahead(int frame, logic [LANES-1:0] lanes, int clocks, int lead,
                           logic [31:0] command);
    int sync[LANES];
    logic [LANES-1:0] ahead;
    ahead = run_on(frame, 0, lanes, sync);

    if (lead >= 0) begin
      do @(negedge clk); while (source[0].pos < sync[0] - lead);
      @(posedge clk);
      tb_log::note($sformatf("MODE_CMD %08h written with %0d beats of rx0 left before frame %0d",
                             command, sync[0] - source[0].pos, frame));
      host.write(REG_MODE_CMD, command);
    end
    wait_stalled(ahead, clocks, frame);

    for (int lane = 0; lane < LANES; lane++) begin
      int limit = lane == 0 ? 3 : 2;  // A_l
      int taken = source[lane].pos - sync[lane];
      if (!ahead[lane]) continue;
      tb_log::note($sformatf("rx%0d took %0d beats of frame %0d ahead of the held lanes", lane,
                             taken, frame));
      if (taken > limit)
        tb_log::error($sformatf(
                      "rx%0d took %0d beats of frame %0d ahead of its column 0, A_l = %0d",
                      lane,
                      taken,
                      frame,
                      limit
                      ));
    end
  endtask

  // The lanes outside the mask stop before the given snapshot of a frame, and
  // the lanes in it run on until ingress throttles them.
  task automatic run_hold(int frame, int snapshot, logic [LANES-1:0] lanes, int clocks);
    int stop[LANES];
    logic [LANES-1:0] ahead;
    ahead = run_on(frame, snapshot, lanes, stop);
    wait_stalled(ahead, clocks, frame);
    for (int lane = 0; lane < LANES; lane++) begin
      int taken = source[lane].pos - stop[lane];
      if (!ahead[lane]) continue;
      tb_log::note($sformatf("rx%0d took %0d beats past snapshot %0d of frame %0d", lane, taken,
                             snapshot, frame));
      if (taken <= 0) tb_log::error($sformatf("rx%0d did not run ahead of the held lanes", lane));
    end
  endtask

  // The held lanes in clear_syncs take their sync beats of realign_frame and
  // are held again behind them, so the clear meets the lanes as far apart as
  // the lanes ahead have run. It returns at the edge at which the last sync
  // beat is taken, and a clear written from there has its setup phase in the
  // next clock. A clear whose setup phase ends at that edge can stop ingress
  // before column 0 of the frame is released, and the change is then dropped.
  task automatic approach_change();
    bit behind;
    @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      int sync = clear_syncs[lane] ? sync_beat(lane, realign_frame) : -1;
      if (sync >= 0 && source[lane].hold_before == sync) source[lane].hold_before = sync + 1;
    end
    do begin
      @(negedge clk);
      behind = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        int sync = clear_syncs[lane] ? sync_beat(lane, realign_frame) : -1;
        bit taking = source[lane].offering && bus.rx_tready[lane];
        if (sync >= 0 && source[lane].pos + int'(taking) <= sync) behind = 1'b1;
      end
    end while (behind);
    @(posedge clk);
    if (board[0].index == 0) tb_log::error("no output before the clear");
  endtask

  // Ingress must have taken the change, which needs column 0 of realign_frame.
  function automatic void check_syncs_taken();
    for (int lane = 0; lane < LANES; lane++) begin
      int sync = clear_syncs[lane] ? sync_beat(lane, realign_frame) : -1;
      if (sync >= 0 && source[lane].pos <= sync)
        tb_log::error($sformatf("rx%0d: sync beat of frame %0d not taken before the clear", lane,
                                realign_frame));
    end
  endfunction

  // A beat on offer stays offered until it is taken, and no lane starts another.
  function automatic void hold_lanes();
    for (int lane = 0; lane < LANES; lane++) source[lane].hold_before = source[lane].pos;
  endfunction

  // The clear of the test at its place in the host program, written once the
  // lanes in the mask have taken their sync beats of realign_frame. The source
  // then holds every lane until RELOCK, so that the operations in between come
  // before the lock.
  task automatic clear_from_program(logic [LANES-1:0] lanes);
    if (realign_frame < 0 ||
        (test_name != "soft_reset" && test_name != "disable" && test_name != "reset")) begin
      tb_log::error("CLEAR needs a realignment scenario and +test=soft_reset, disable or reset");
      return;
    end
    clear_syncs = lanes;
    skip_frame_counts = 1'b1;
    if (test_name == "reset") reset_held();
    else soft_reset_mid_traffic(test_name == "disable", 1'b1);
  endtask

  // The registers come back at their reset values, and the operations after
  // CLEAR set the block up again.
  task automatic reset_held();
    approach_change();
    hold_lanes();
    tb_log::note("rst_n asserted with the source held");
    assert_reset();
    check_clear_lanes();
    check_syncs_taken();
    expect_realigned();
    reset_cycle($urandom_range(2, 9));
  endtask

  task automatic relock();
    if (test_name != "soft_reset") host.write(REG_CTRL, ctrl_shadow | 32'h1);
    release_lanes();
    wait_locked();
  endtask

  function automatic bit program_clears();
    foreach (ops[index]) if (ops[index].kind == OP_CLEAR) return 1'b1;
    return 1'b0;
  endfunction

  // RESET
  // rst_n is asserted a quarter period after a rising edge and released on a
  // falling edge, so the two synchronizer edges follow at known times. The
  // sources sample tready at the falling edge, so one that saw it high just
  // before a reset asserted later would count a beat that the block never took.
  task automatic assert_reset();
    @(posedge clk);
    #(PERIOD / 4.0);
    bus.rst_n = 1'b0;
  endtask

  task automatic check_quiet(string when);
    if (bus.pready) tb_log::error($sformatf("apb_pready high %s", when));
    if (bus.rx_tready != '0) tb_log::error($sformatf("rx_tready %b %s", bus.rx_tready, when));
    if (bus.tx_tvalid != '0) tb_log::error($sformatf("tx_tvalid %b %s", bus.tx_tvalid, when));
  endtask

  // Holds reset, releases it and starts an APB read of ID, with an input beat
  // offered and every output lane ready, in the first clock after the two
  // synchronizer clocks.
  task automatic reset_cycle(int low_cycles);
    logic [31:0] rdata;
    bit err;
    int waits;
    for (int lane = 0; lane < LANES; lane++) sink[lane].force_high = 1'b1;
    repeat (low_cycles) begin
      @(negedge clk);
      check_quiet("in reset");
    end
    bus.rst_n = 1'b1;

    @(negedge clk);
    check_quiet("in the second synchronizer clock");
    @(posedge clk);
    host.setup(1'b0, REG_ID, 32'h0, 4'b0000);
    if (bus.rx_tvalid == '0) tb_log::error("no input beat offered in the first clock after reset");
    host.complete(rdata, err);
    waits = host.last_waits;
    if (rdata != 32'h4942_4D56 || err)
      tb_log::error($sformatf("ID read in the first clock after reset: %08h pslverr %0d", rdata, err
                    ));
    if (bus.rx_tready != '0) tb_log::error("rx_tready high after reset with ENABLE clear");
    for (int lane = 0; lane < LANES; lane++) sink[lane].force_high = 1'b0;

    // The access after reset must take no longer than any other.
    host.read(REG_ID, rdata);
    if (waits > host.last_waits)
      tb_log::error($sformatf(
                    "ID read after reset waited %0d clocks, later reads %0d", waits, host.last_waits
                    ));
  endtask

  task automatic power_on_reset();
    bus.rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    bus.rst_n = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // A row retiring shows that the array is in the middle of a frame's rows.
  // The wait is short because the source keeps streaming meanwhile and must
  // still be in mid-traffic afterwards.
  task automatic wait_row_retired();
    logic [31:0] start_count;
    logic [31:0] count;
    int waited = 0;
    host.read(REG_TRAIN_ROW_CNT, start_count);
    do begin
      host.read(REG_TRAIN_ROW_CNT, count);
      waited += 2;
    end while (count == start_count && waited < 1000);
    if (count == start_count) tb_log::error("no training row retired before the reset");
    else tb_log::note($sformatf("training row %0d retired", count));
  endtask

  task automatic wait_refresh_busy();
    logic [31:0] status;
    int waited = 0;
    do begin
      host.read(REG_JOB_STATUS, status);
      waited += 2;
    end while (!status[JOB_REFRESH_BUSY] && waited < 400000);
    if (!status[JOB_REFRESH_BUSY]) tb_log::error("no refresh started before the reset");
    else tb_log::note("refresh running");
  endtask

  // Waits until the stream is in mid-traffic and no lane offers the first beat
  // of a frame. Such a beat must stay offered through a reset and would lock
  // the restarted stream on the wrong frame.
  task automatic approach_mid_traffic();
    int goal = board[0].expected.size() / 3;
    if (refresh_busy) wait_refresh_busy();
    else if (reset_frame >= 0) begin
      while (source[0].pos < source[0].beat_frame.size() &&
             source[0].beat_frame[source[0].pos] <= reset_frame)
        @(posedge clk);
      while (board[0].index == 0) @(posedge clk);
    end else while (board[0].index < goal || board[0].index == 0) @(posedge clk);
    if (train_busy) wait_row_retired();
    for (int lane = 0; lane < LANES; lane++) source[lane].hold_sync = 1'b1;
    while (sync_offered()) @(posedge clk);
    repeat ($urandom_range(7)) @(posedge clk);
  endtask

  function automatic void restart_stream();
    for (int lane = 0; lane < LANES; lane++) begin
      source[lane].rewind = 1'b1;
      source[lane].hold_sync = 1'b0;
    end
  endfunction

  task automatic hard_reset_mid_traffic();
    int rerun_end;
    if (realign_free) approach_free();
    else if (realign_frame >= 0) approach_realign();
    else approach_mid_traffic();
    tb_log::note("rst_n asserted in mid-traffic");
    assert_reset();
    if (realign_frame >= 0) begin
      check_clear_lanes();
      release_lanes();
      expect_realigned();
    end else begin
      restart_stream();
      for (int lane = 0; lane < LANES; lane++) board[lane].restart();
    end
    reset_cycle($urandom_range(2, 9));

    // Registers are back at reset values, so the start-up operations run again.
    rerun_end = next_op;
    next_op   = 0;
    run_ops();
    if (next_op != rerun_end) tb_log::error("host.txt start-up sequence differs on the rerun");
    set_pause(next_pause());
    if (realign_frame >= 0) begin
      skip_frame_counts = 1'b1;
      wait_locked();
    end
  endtask

  // Clearing ENABLE clears the datapath as a soft reset does. A clear from the
  // host program leaves ENABLE and the lock to RELOCK.
  task automatic soft_reset_mid_traffic(bit via_enable, bit from_program = 1'b0);
    longint write_time;
    tx_beat_t held[LANES];
    bit held_valid[LANES];
    int taken_at_write[LANES];
    logic [31:0] rdata;
    bit any_held;
    bit window_closed;
    longint busy_seen;
    int busy_clocks;

    // A beat held on an output lane keeps the clear busy until the sink takes it.
    if (from_program) approach_change();
    else if (realign_free) approach_free();
    else if (realign_frame >= 0) approach_realign();
    else approach_mid_traffic();
    for (int lane = 0; lane < LANES; lane++) sink[lane].force_low = 1'b1;

    // The sinks drop tready only after the next edge, and a beat taken at that
    // edge may leave its lane empty, so tvalid is judged from the edge after.
    // The output can be idle at the input frame that a realignment needs. A
    // free-running source gets the write at once, because at K = 16 the lanes
    // ahead are only a few snapshots short of the next frame sync.
    if (!realign_free && !from_program) begin
      repeat (2) @(posedge clk);
      while (bus.tx_tvalid == '0 && realign_frame < 0) @(posedge clk);
      repeat ($urandom_range(1, 4)) @(posedge clk);
    end
    tb_log::note(
        via_enable ? "ENABLE cleared in mid-traffic" : "soft reset written in mid-traffic");
    host.write(REG_CTRL, via_enable ? ctrl_shadow & ~32'h1 : ctrl_shadow | 32'h3);
    write_time = $time;
    if (from_program) hold_lanes();
    quiet_from = write_time + 2 * PERIOD;
    if (realign_frame < 0) restart_stream();
    if (prepare_clear) for (int lane = 0; lane < LANES; lane++) source[lane].hold_sync = 1'b1;

    // Ingress stops one clock after the access phase at the latest.
    @(posedge clk);
    @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      held_valid[lane] = bus.tx_tvalid[lane];
      held[lane] = '{
          user: bus.tx_tuser[lane],
          keep: bus.tx_tkeep[lane],
          data: bus.tx_tdata[lane]
      };
      taken_at_write[lane] = board[lane].taken;
      any_held |= held_valid[lane];
    end
    if (realign_frame >= 0) check_clear_lanes();
    if (from_program) check_syncs_taken();
    tb_log::note($sformatf("output lanes holding a beat: %b", bus.tx_tvalid));
    @(posedge clk);

    // The source runs on from the second clock after the access phase.
    if (realign_frame >= 0 && !from_program) release_lanes();

    // The clear waits for every held beat. With none held it can end at once,
    // and the quiet window then closes a clock before the last read that still
    // saw the clear busy.
    if (any_held || realign_frame < 0) begin
      repeat (16) @(posedge clk);
      if (!any_held) tb_log::error("no output beat held at the soft reset");
      host.check(REG_STATUS, 32'h1 << STATUS_SRST_BUSY, 32'h1 << STATUS_SRST_BUSY,
                 "SRST_BUSY while output beats are held");
      if (!via_enable) host.check(REG_CTRL, 32'h3, 32'h3, "SOFT_RESET while output beats are held");
      quiet_until = $time;
      window_closed = 1'b1;
    end
    for (int lane = 0; lane < LANES; lane++) sink[lane].force_low = 1'b0;

    // Back-to-back polls put an APB access in the first clock after the clear,
    // while the sources keep offering beats and the sinks are ready.
    busy_clocks = 0;
    busy_seen = write_time;
    do begin
      host.read(via_enable ? REG_STATUS : REG_CTRL, rdata);
      busy_clocks += 2;
      if (rdata[via_enable?STATUS_SRST_BUSY : CTRL_SOFT_RESET]) busy_seen = $time - PERIOD;
    end while (rdata[via_enable?STATUS_SRST_BUSY : CTRL_SOFT_RESET] && busy_clocks < 4000);
    if (busy_clocks >= 4000) tb_log::error("datapath clear never finished");
    if (!window_closed) quiet_until = busy_seen;
    if (via_enable && !from_program) host.write(REG_CTRL, ctrl_shadow | 32'h1);
    host.check(REG_STATUS, 32'h0, 32'h1 << STATUS_SRST_BUSY, "SRST_BUSY after the clear");
    if (quiet_breach != 0 && quiet_breach < quiet_until)
      tb_log::error(
          $sformatf(
          "input beat accepted at %0t, after the soft reset write at %0t", quiet_breach, write_time
          ));
    for (int lane = 0; lane < LANES; lane++) begin
      int extra = board[lane].taken - taken_at_write[lane];
      if (extra != int'(held_valid[lane]))
        tb_log::error($sformatf(
                      "tx%0d: %0d beats left after the soft reset, %0d were offered",
                      lane,
                      extra,
                      held_valid[lane]
                      ));
      else if (held_valid[lane] && board[lane].last != held[lane])
        tb_log::error(
            $sformatf(
            "tx%0d: held beat %016h changed to %016h", lane, held[lane].data, board[lane].last.data
            ));
      board[lane].restart();
    end
    if (realign_frame >= 0) expect_realigned();

    host.check(REG_IRQ_STATUS, 32'h1 << IRQ_SRST_DONE, 32'h1 << IRQ_SRST_DONE, "SRST_DONE");
    host.write(REG_IRQ_STATUS, 32'h1 << IRQ_SRST_DONE);
    if (prepare_clear) prepare_after_clear();
    if (realign_frame >= 0 && !from_program) wait_locked();

    // Refresh aborted by the reset
    if (refresh_busy)
      host.check(REG_JOB_STATUS, 32'h0, 32'h1 << JOB_REFRESH_BUSY, "REFRESH_BUSY after the clear");
  endtask

  // The mode in use is prepared again after the clear, before the engine has
  // seen a frame of the replay (with a negative delay, before any beat enters).
  // That frame must not end the prepared state, so every beam stays valid and
  // the replay matches the first run. Nothing commits, and the closing STATUS
  // read leaves out MODE_BUSY and PREPARED.
  task automatic prepare_after_clear();
    int delay;
    int taken = source[0].accepted;
    if (!$value$plusargs("prepare_delay=%d", delay)) delay = -1;
    if (delay >= 0) begin
      for (int lane = 0; lane < LANES; lane++) source[lane].hold_sync = 1'b0;
      while (source[0].accepted == taken) @(posedge clk);
      repeat (delay) @(posedge clk);
    end
    host.write(REG_MODE_CMD, 32'h1);
    host.check(REG_MODE_STATUS, 32'h0, 32'hF, "PREPARE after the clear");
    for (int lane = 0; lane < LANES; lane++) source[lane].hold_sync = 1'b0;
    tb_log::note(delay < 0 ? "PREPARE after the clear, ahead of the replay" :
                 $sformatf("PREPARE %0d clocks after the first beat of the replay", delay));
    status_ignore = 32'h3;
  endtask

  // Holds every output lane long enough to overflow its FIFO.
  task automatic egress_overflow();
    while (board[0].index < board[0].expected.size() / 4 || board[0].index == 0) @(posedge clk);
    tb_log::note($sformatf("output lanes stalled for %0d clocks", stall_window));
    for (int lane = 0; lane < LANES; lane++) sink[lane].force_low = 1'b1;
    repeat (stall_window) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) sink[lane].force_low = 1'b0;
  endtask

  task automatic collect_drops();
    logic [31:0] count;
    for (int lane = 0; lane < LANES; lane++) begin
      host.read(REG_DROP_CNT + 16'(4 * lane), count);
      drops_total[lane] = count;
    end
  endtask

  function automatic bit lossy_complete();
    for (int lane = 0; lane < LANES; lane++)
    if (board[lane].seen + drops_total[lane] < board[lane].expected.size()) return 1'b0;
    return 1'b1;
  endfunction

  // DRAWN BENCH SETTINGS
  // A scenario drawn by random_scenario.py sets these knobs in meta.txt.
  task automatic drawn_bench();
    if (meta.exists("gap_pct"))
      for (int lane = 0; lane < LANES; lane++) source[lane].gap_pct = int'(meta["gap_pct"]);
    if (meta.exists("stall_pct")) begin
      stall_pct   = int'(meta["stall_pct"]);
      stall_given = 1'b1;
    end
    if (meta.exists("axi_ready")) u_mem.always_ready = meta["axi_ready"] != 0;
    if (meta.exists("axi_bdelay")) u_mem.b_delay_max = int'(meta["axi_bdelay"]);
    if (meta.exists("train_busy")) train_busy = 1'b1;
    if (meta.exists("refresh_busy")) refresh_busy = 1'b1;
    if (meta.exists("stall_window")) stall_window = int'(meta["stall_window"]);
    if (meta.exists("reset_frame")) reset_frame = int'(meta["reset_frame"]);
    if (meta.exists("reset_test"))
      case (meta["reset_test"])
        1: test_name = "reset";
        2: test_name = "soft_reset";
        3: test_name = "disable";
        default: test_name = "overflow";
      endcase
    if (meta.exists("stall_longest")) begin
      int stalls = meta.exists("stall_count") ? int'(meta["stall_count"]) : 0;
      for (int lane = 0; lane < LANES; lane++)
      sink[lane].start_stalls(int'(meta["stall_longest"]), int'(meta["stall_space"]), stalls);
    end
  endtask

  // RACES AFTER RESET
  // Frames ahead of the scenario are numbered from PREROLL_FRAME. The block
  // comes out of reset in its reset mode with no beam valid, so those frames
  // leave as zero samples on lane 0.
  task automatic prepare_after_reset();
    int frames = int'(meta["preroll"]);
    int delay;
    if (!$value$plusargs("prepare_delay=%d", delay)) delay = 0;
    stop_at_command = 1'b1;
    run_ops();
    stop_at_command = 1'b0;
    hold_commit = 1'b1;
    for (int beat = frames * 8 - 1; beat >= 0; beat--)
    board[0].expected.push_front('{user: beat % 8 == 0, keep: 8'h0F, data: '0});
    skip_frame_counts = 1'b1;
    host.write(REG_CTRL, 32'h1);

    // A negative delay holds the reset mode's frames back until the COMMIT, so
    // the PREPARE, the weights and WCOMMIT all come before the first frame.
    if (delay < 0) begin
      preroll_late = 1'b1;
      tb_log::note("PREPARE ahead of the first beat of the reset mode");
      return;
    end
    set_pause(PREROLL_FRAME + frames);
    while (source[0].accepted == 0) @(posedge clk);
    repeat (delay) @(posedge clk);
    tb_log::note($sformatf("PREPARE %0d clocks after the first beat of the reset mode", delay));
  endtask

  task automatic restart_race();
    assert_reset();
    for (int lane = 0; lane < LANES; lane++) begin
      source[lane].offering = 1'b0;
      source[lane].pos = 0;
      source[lane].hold_sync = 1'b0;
      source[lane].frame_time.delete();
      board[lane].restart();
    end
    set_pause(PREROLL_FRAME);
    repeat (5) @(posedge clk);
    @(negedge clk);
    bus.rst_n = 1'b1;
    repeat (3) @(posedge clk);
    next_op = 0;
    run_ops();
    set_pause(next_pause());
  endtask

  // The run ahead of the reset changes mode at race_frame, and the reset is
  // written so that its clear falls in a window of clocks around the one in
  // which that frame reaches the engine. The first pass finds that clock from
  // COMMIT_DONE, which the commit riding the frame raises there. Every pass
  // then writes the new layout's weights and checks the whole output after
  // the reset.
  task automatic srst_race();
    int marker = -1;
    int first_after[LANES];
    int race_frame = int'(meta["race_frame"]);
    int window;
    int passes;
    int frame;
    int waited;
    longint arrival = -1;
    longint entered;
    longint target;
    logic [31:0] rdata;
    if (!$value$plusargs("srst_window=%d", window)) window = 10;
    passes = 2 * window + 2;
    for (int index = 0; index < ops.size(); index++)
    if (ops[index].kind == OP_AT && ops[index].count == -1) marker = index;
    if (marker < 0) begin
      tb_log::error("srst_race needs an AT -1 operation after the run ahead of the reset");
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      first_after[lane] = source[lane].beat_frame.size();
      for (int index = source[lane].beat_frame.size() - 1; index >= 0; index--)
      if (source[lane].beat_frame[index] >= 0) first_after[lane] = index;
    end
    skip_frame_counts = 1'b1;
    watchdog_cycles += longint'(passes) * (meta["race_cycles"] * 3 + 20000);

    for (int pass = 0; pass < passes; pass++) begin
      if (pass > 0) restart_race();
      for (int lane = 0; lane < LANES; lane++) board[lane].ignore = 1'b1;

      // Run ahead to the new mode
      while (next_op < marker) begin
        frame = ops[next_op].count;
        next_op++;
        while (!sources_paused()) @(posedge clk);
        run_ops();
        if (frame == race_frame) begin
          host.write(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
          host.write(REG_IRQ_ENABLE, 32'h1 << IRQ_COMMIT_DONE);
        end
        repeat (16) @(posedge clk);
        set_pause(next_pause());
      end
      while (!source[0].frame_time.exists(race_frame)) @(posedge clk);
      entered = source[0].frame_time[race_frame];

      // Soft reset at the chosen clock
      if (pass == 0) begin
        waited = 0;
        while (!bus.irq && waited < 100000) begin
          @(posedge clk);
          waited++;
        end
        if (!bus.irq) begin
          tb_log::error("COMMIT_DONE never rose for the first frame of the new mode");
          return;
        end
        arrival = ($time - entered) / PERIOD;
      end else begin
        target = entered + (arrival + pass - 1 - window) * PERIOD;
        while ($time < target) @(posedge clk);
      end
      for (int lane = 0; lane < LANES; lane++) source[lane].hold_sync = 1'b1;
      while (sync_offered()) @(posedge clk);
      tb_log::note($sformatf(
                   "pass %0d: soft reset written %0d clocks after the first beat of frame %0d, COMMIT_DONE after %0d",
                   pass,
                   ($time - entered) / PERIOD,
                   race_frame,
                   arrival
                   ));
      host.write(REG_CTRL, ctrl_shadow | 32'h3);
      waited = 0;
      do begin
        host.read(REG_CTRL, rdata);
        waited += 2;
      end while (rdata[CTRL_SOFT_RESET] && waited < 4000);
      if (rdata[CTRL_SOFT_RESET]) tb_log::error("datapath clear never finished");
      host.write(REG_IRQ_ENABLE, 32'h0);
      host.write(REG_IRQ_STATUS, 32'hFFFF);

      // Stream after the reset, with the new layout's weights committed first
      for (int lane = 0; lane < LANES; lane++) begin
        waited = 0;
        while (source[lane].offering && waited < 1000) begin
          @(posedge clk);
          waited++;
        end
        if (source[lane].offering) tb_log::error($sformatf("rx%0d beat never taken after the clear", lane));
        source[lane].pos = first_after[lane];
        source[lane].hold_sync = 1'b0;
        board[lane].restart();
        board[lane].ignore = 1'b0;
      end
      next_op = marker + 1;
      run_ops();
      if (pass == passes - 1) break;
      set_pause(NEVER);
      while (!sources_done()) @(posedge clk);
      while (!outputs_seen()) @(posedge clk);
      repeat (200) @(posedge clk);
      for (int lane = 0; lane < LANES; lane++)
      if (board[lane].index != board[lane].expected.size())
        tb_log::error($sformatf(
                      "pass %0d tx%0d: %0d beats seen, %0d expected",
                      pass,
                      lane,
                      board[lane].index,
                      board[lane].expected.size()
                      ));
    end
    set_pause(next_pause());
  endtask

  always @(posedge clk) begin
    if (bus.irq === 1'b1 && irq_last !== 1'b1) irq_rise = $time;
    irq_last = bus.irq;
  end

  // The run pauses at its first AT frame, the frame after a refresh's
  // boundary, so the commit of that refresh waits for a frame while the array
  // trains the boundary frame. Each pass writes a soft reset at one offset from
  // the clock in which REFRESH_DONE shows on irq and then replays the stream
  // from frame 0 into the next pass. The first pass only measures where
  // REFRESH_DONE falls and takes the last offset. The final replay runs the
  // scenario to its end.
  task automatic srst_sweep();
    int first;
    int last;
    int fine;
    int step;
    int boundary = next_pause() - 1;
    int offsets[$];
    int offset;
    int waited;
    longint arrival = -1;
    longint entered;
    longint started;
    longint target;
    logic [31:0] status;
    logic [31:0] gen;
    int beams = (1 << segments[0].m) - 1;
    if (!$value$plusargs("srst_first=%d", first)) first = 0;
    if (!$value$plusargs("srst_last=%d", last)) last = 200;
    if (!$value$plusargs("srst_fine=%d", fine)) fine = last;
    if (!$value$plusargs("srst_step=%d", step)) step = 1;
    if (next_pause() == NEVER) begin
      tb_log::error("srst_sweep needs an AT operation at the frame after a refresh boundary");
      return;
    end
    offsets.push_back(last);
    for (offset = first; offset < last; offset += offset < fine ? 1 : step) offsets.push_back(offset);
    skip_frame_counts = 1'b1;
    watchdog_cycles += longint'(offsets.size()) * meta["cycles_max"];
    host.write(REG_IRQ_ENABLE, 32'h1 << IRQ_REFRESH_DONE);

    foreach (offsets[pass]) begin
      offset  = offsets[pass];
      started = $time;
      while (!sources_paused()) @(posedge clk);
      entered = source[0].frame_time[boundary];

      // Soft reset at the offset
      if (arrival < 0) begin
        waited = 0;
        while (irq_rise < started && waited < 400000) begin
          @(posedge clk);
          waited++;
        end
        if (irq_rise < started) begin
          tb_log::error($sformatf("no REFRESH_DONE for the boundary of frame %0d", boundary));
          return;
        end
        arrival = (irq_rise - entered) / PERIOD;
      end
      target = entered + (arrival + offset) * PERIOD;
      while ($time < target) @(posedge clk);
      if (irq_rise >= started)
        tb_log::note($sformatf(
                     "pass %0d: soft reset written %0d clocks after REFRESH_DONE showed on irq",
                     pass,
                     ($time - irq_rise) / PERIOD
                     ));
      else
        tb_log::note($sformatf("pass %0d: soft reset written ahead of REFRESH_DONE", pass));
      host.write(REG_CTRL, ctrl_shadow | 32'h3);
      soft_reset_drain(4000);

      // State after the clear
      host.read(REG_IRQ_STATUS, status);
      if (!status[IRQ_SRST_DONE]) tb_log::error($sformatf("pass %0d: SRST_DONE not set", pass));
      refreshes_before += int'(status[IRQ_REFRESH_DONE]);
      host.write(REG_IRQ_STATUS, 32'h1 << IRQ_SRST_DONE | 32'h1 << IRQ_REFRESH_DONE);
      host.check(REG_STATUS, 32'h0, 32'h0F, $sformatf("pass %0d: STATUS after the clear", pass));
      host.check(REG_JOB_STATUS, 32'h0, 32'h1F,
                 $sformatf("pass %0d: JOB_STATUS after the clear", pass));
      host.read(REG_WSTATUS, status);
      if (pass == 0) gen = status & 32'hFF_0000;
      if (status != (gen | beams << 8))
        tb_log::error($sformatf(
                      "pass %0d: WSTATUS %08h after the clear, expected %08h",
                      pass,
                      status,
                      gen | beams << 8
                      ));

      // Replay from frame 0
      for (int lane = 0; lane < LANES; lane++) begin
        source[lane].pos = 0;
        source[lane].frame_time.delete();
        board[lane].restart();
      end
    end
    host.write(REG_IRQ_ENABLE, 32'h0);
    tb_log::note($sformatf("%0d soft resets, %0d after REFRESH_DONE", offsets.size(),
                           refreshes_before));
  endtask

  // VECTOR RUN
  task automatic run_vectors();
    logic [31:0] rdata;
    int frame;

    if (!load_vectors()) return;
    drawn_bench();
    if (free_from_frame >= 0) release_after_frame(free_from_frame);
    if (meta.exists("cycles_max")) watchdog_cycles = meta["cycles_max"] * 3 + 20000;
    if (sink_random && !stall_given) stall_pct = 40;
    for (int lane = 0; lane < LANES; lane++) sink[lane].stall_pct = stall_pct;
    $display("sink stalls %0d%% of clocks", stall_pct);

    if (test_name == "prepare_first" || test_name == "srst_race") set_pause(PREROLL_FRAME);
    power_on_reset();
    if (test_name == "prepare_first") prepare_after_reset();
    run_ops();
    set_pause(next_pause());
    start_watch();
    if (test_name == "srst_race") srst_race();
    if (test_name == "srst_sweep") srst_sweep();

    if (test_name != "vectors" && test_name != "prepare_first" && test_name != "srst_race" &&
        test_name != "srst_sweep" && !program_clears()) begin
      // A drawn reset may come ahead of the first pause, and the replay then
      // reaches it as the first run would have.
      for (int index = next_op; index < ops.size(); index++)
      if (ops[index].kind == OP_AT && reset_frame < 0) begin
        tb_log::error("reset and overflow tests take a scenario without AT operations");
        return;
      end
      // The reset tasks use the APB host themselves.
      stop_watch();
      case (test_name)
        "reset": hard_reset_mid_traffic();
        "soft_reset", "disable": begin
          skip_frame_counts = 1'b1;
          soft_reset_mid_traffic(test_name == "disable");
        end
        "overflow": begin
          for (int lane = 0; lane < LANES; lane++) board[lane].lossy = 1'b1;
          egress_overflow();
        end
        default: tb_log::error($sformatf("unknown test '%s'", test_name));
      endcase
    end

    while (next_op < ops.size() && ops[next_op].kind == OP_AT) begin
      frame = ops[next_op].count;
      next_op++;
      while (!sources_paused()) @(posedge clk);
      stop_watch();
      run_ops();
      repeat (16) @(posedge clk);
      set_pause(next_pause());
      start_watch();
    end
    set_pause(NEVER);

    while (!sources_done()) @(posedge clk);
    if (test_name == "overflow") begin
      do begin
        repeat (256) @(posedge clk);
        collect_drops();
      end while (!lossy_complete());
    end else begin
      while (!outputs_seen()) @(posedge clk);
    end

    // The closing checks assume every beat was delivered, and the frame
    // counters keep counting through a soft reset.
    finish_watch();
    if (test_name != "overflow") resolve_switches();
    check_races();
    if (next_op < ops.size() && ops[next_op].kind == OP_END) next_op++;
    if (test_name == "soft_reset" || test_name == "disable") skip_frame_counts = 1'b1;
    if (prepare_clear)
      host.check(REG_STATUS, 32'h12, 32'h12, "PREPARED and LAYOUT_READY after the replay");
    if (test_name != "overflow") run_ops();
    if (realign_frame >= 0 && test_name == "reset") begin
      host.check(REG_IN_FRAME_CNT, meta["realign_in_frames"], '1, "IN_FRAME_CNT after the reset");
      host.check(REG_OUT_FRAME_CNT, meta["realign_out_frames"], '1,
                 "OUT_FRAME_CNT after the reset");
    end
    if (realign_free) check_pacing();
    repeat (4 * FIFO_BEATS + 200) @(posedge clk);

    // COUNTS AND DROPS
    for (int lane = 0; lane < LANES; lane++) begin
      if (test_name == "overflow") begin
        if (board[lane].seen + drops_total[lane] != board[lane].expected.size())
          tb_log::error($sformatf(
                        "tx%0d: %0d beats seen and %0d dropped, %0d expected",
                        lane,
                        board[lane].seen,
                        drops_total[lane],
                        board[lane].expected.size()
                        ));
        tb_log::note($sformatf(
                     "tx%0d: %0d beats seen, %0d dropped", lane, board[lane].seen, drops_total[lane]
                     ));
      end else if (board[lane].index != board[lane].expected.size()) begin
        tb_log::error($sformatf(
                      "tx%0d: %0d beats seen, %0d expected",
                      lane,
                      board[lane].index,
                      board[lane].expected.size()
                      ));
      end
    end

    if (test_name == "overflow") begin
      collect_drops();
      if (drops_total[0] == 0) tb_log::error("stall window dropped nothing on tx0");
      host.check(REG_IRQ_STATUS, 32'h1 << IRQ_EGRESS_DROP, 32'h1 << IRQ_EGRESS_DROP, "EGRESS_DROP");
    end else begin
      for (int lane = 0; lane < LANES; lane++)
      host.check(REG_DROP_CNT + 16'(4 * lane), 32'h0, '1, $sformatf("DROP_CNT[%0d]", lane));
      host.check(REG_IRQ_STATUS, 32'h0, 32'h1 << IRQ_EGRESS_DROP, "EGRESS_DROP");
    end
    report_reconstruction();
    $display("MODES %0d MODE CHANGES %0d", segments.size(), segments.size() - 1);
  endtask

  // RECONSTRUCTION
  // With unity weights and calibration, output sample n of beam b reproduces
  // input sample n of element b mod N.
  task automatic report_reconstruction();
    int elements;
    int columns;
    if (!recon) return;
    if (segments.size() != 1) begin
      tb_log::error("reconstruction needs a scenario of one segment");
      return;
    end
    elements = segments[0].n;
    columns  = (elements + LANES - 1) / LANES;
    for (int beam = 0; beam < segments[0].m; beam++) begin
      int  element = beam % elements;
      int  lane = element % LANES;
      int  per_snapshot = 0;
      int  ahead = 0;
      int  out_lane = beam % LANES;
      int  half = beam / LANES;
      int  compared = 0;
      real signal_power = 0.0;
      real error_power = 0.0;
      real peak = 0.0;

      for (int column = 0; column < columns; column++) begin
        if (LANES * column + lane < elements) per_snapshot++;
        if (LANES * column + lane < elements && column < element / LANES) ahead++;
      end

      for (int n = 0; n < board[out_lane].received.size(); n++) begin
        int beat = n * per_snapshot + ahead;
        logic [31:0] x;
        logic [31:0] y;
        real error_i;
        real error_q;
        if (beat >= source[lane].beat_data.size()) break;
        x = source[lane].beat_data[beat];
        y = board[out_lane].received[n].data[32*half+:32];
        error_i = real'($signed(x[15:0])) - real'($signed(y[15:0]));
        error_q = real'($signed(x[31:16])) - real'($signed(y[31:16]));
        signal_power += real'($signed(x[15:0])) ** 2 + real'($signed(x[31:16])) ** 2;
        error_power += error_i ** 2 + error_q ** 2;
        if (error_i < 0) error_i = -error_i;
        if (error_q < 0) error_q = -error_q;
        if (error_i > peak) peak = error_i;
        if (error_q > peak) peak = error_q;
        compared++;
      end

      if (compared == 0) tb_log::error($sformatf("no output sample to compare for beam %0d", beam));
      else
        $display(
            "RECONSTRUCTION beam %0d from element %0d: %0d samples, SNR %0.1f dB, peak error %0.0f LSB",
            beam,
            element,
            compared,
            10.0 * $log10(
                signal_power / (error_power + 1.0e-3)
            ),
            peak
        );
    end
  endtask

  // SMOKE TEST WITHOUT VECTORS
  typedef struct {
    logic [31:0] mode0;
    logic [31:0] mode1;
    int reason;
  } illegal_mode_t;

  task automatic check_reset_values();
    host.check(REG_ID, 32'h4942_4D56, '1, "ID");
    host.check(REG_VERSION, 32'h0001_0000, '1, "VERSION");
    host.check(REG_CTRL, 32'h0, 32'h3, "CTRL");
    host.check(REG_STATUS, 32'h10, 32'h11F, "STATUS");
    host.check(REG_MODE0, 32'h0001_0404, 32'h010F_071F, "MODE0");
    host.check(REG_MODE1, 32'h0001_0001, 32'h1FFF_1FFF, "MODE1");
    host.check(REG_MODE_STATUS, 32'h0, 32'hF, "MODE_STATUS");
    host.check(REG_ACTIVE0, 32'h0001_0404, 32'h810F_071F, "ACTIVE0");
    host.check(REG_ACTIVE1, 32'h0001_0001, 32'h1FFF_1FFF, "ACTIVE1");
    host.check(REG_WSTATUS, 32'h0, 32'hFF_FFFF, "WSTATUS");
    host.check(REG_FREEZE, 32'h0, 32'hFF, "FREEZE");
    host.check(REG_OVERRIDE, 32'hFF, 32'hFF, "OVERRIDE");
    host.check(REG_EFFECTIVE, 32'hFF00, 32'hFFFF, "EFFECTIVE");
    host.check(REG_TBL_SEL, 32'h0, 32'h7, "TBL_SEL");
    host.check(REG_TBL_ADDR, 32'h0, 32'h3FFF, "TBL_ADDR");
    host.check(REG_IRQ_STATUS, 32'h0, 32'h3F, "IRQ_STATUS");
    host.check(REG_IRQ_ENABLE, 32'h0, 32'h3F, "IRQ_ENABLE");
    host.check(REG_SYNC_ERR_CNT, 32'h0, '1, "SYNC_ERR_CNT");
    host.check(REG_IN_FRAME_CNT, 32'h0, '1, "IN_FRAME_CNT");
    host.check(REG_OUT_FRAME_CNT, 32'h0, '1, "OUT_FRAME_CNT");
    for (int lane = 0; lane < LANES; lane++)
      host.check(REG_DROP_CNT + 16'(4 * lane), 32'h0, '1, $sformatf("DROP_CNT[%0d]", lane));
  endtask

  task automatic check_illegal_modes();
    illegal_mode_t cases[$];
    logic [31:0] rdata;
    // N, K_LOG2, M, TRAIN in MODE0 and P, R in MODE1
    cases.push_back('{mode0: 32'h0001_0401, mode1: 32'h0001_0001, reason: 1});  // N = 1
    cases.push_back('{mode0: 32'h0001_0411, mode1: 32'h0001_0004, reason: 1});  // N = 17
    cases.push_back('{mode0: 32'h0000_0301, mode1: 32'h0000_0000, reason: 1
                    });  // lowest code wins
    cases.push_back('{mode0: 32'h0001_0304, mode1: 32'h0001_0001, reason: 2});  // K_LOG2 = 3
    cases.push_back('{mode0: 32'h0001_0004, mode1: 32'h0001_0001, reason: 2});  // K_LOG2 = 0
    cases.push_back('{mode0: 32'h0000_0404, mode1: 32'h0001_0001, reason: 3});  // M = 0
    cases.push_back('{mode0: 32'h0009_0404, mode1: 32'h0001_0001, reason: 3});  // M = 9
    cases.push_back('{mode0: 32'h0001_0404, mode1: 32'h0001_0000, reason: 4});  // P = 0
    cases.push_back('{mode0: 32'h0001_0404, mode1: 32'h0001_1001, reason: 4});  // P = 4097
    cases.push_back('{mode0: 32'h0001_0404, mode1: 32'h0000_0001, reason: 5});  // R = 0
    cases.push_back('{mode0: 32'h0001_0404, mode1: 32'h1001_0001, reason: 5});  // R = 4097
    cases.push_back('{mode0: 32'h0001_0410, mode1: 32'h0001_0003, reason: 6});  // N = 16, P = 3
    cases.push_back('{mode0: 32'h0001_0405, mode1: 32'h0001_0001, reason: 6});  // N = 5, P = 1
    cases.push_back('{mode0: 32'h0008_0410, mode1: 32'h0001_0004, reason: 7});  // 256 > 128
    cases.push_back('{mode0: 32'h0008_0710, mode1: 32'h0001_0008, reason: 8});  // K N M = 16384
    cases.push_back('{mode0: 32'h0101_0710, mode1: 32'h0100_0004, reason: 9});  // 17408 entries
    cases.push_back('{mode0: 32'h0101_0410, mode1: 32'h0001_0004, reason: 10});  // R P = 4 < 24
    cases.push_back('{mode0: 32'h0101_0410, mode1: 32'h0006_0003, reason: 6
                    });  // rules 6 and 10, lowest wins

    foreach (cases[index]) begin
      logic [31:0] command = index % 2 == 0 ? 32'h1 : 32'h2;
      host.write(REG_MODE0, cases[index].mode0);
      host.write(REG_MODE1, cases[index].mode1);
      host.write(REG_MODE_CMD, command);
      host.check(REG_MODE_STATUS, 32'(cases[index].reason), 32'hF, $sformatf(
                 "REASON for MODE0 %08h MODE1 %08h command %0d",
                 cases[index].mode0,
                 cases[index].mode1,
                 command
                 ));
      host.check(REG_IRQ_STATUS, 32'h1, 32'h1, "CFG_REJECT");
      host.check(REG_STATUS, 32'h0, 32'h3, "MODE_BUSY and PREPARED after a rejected command");
      host.check(REG_ACTIVE0, 32'h0001_0404, 32'h010F_071F, "ACTIVE0 after a rejected command");
      host.check(REG_ACTIVE1, 32'h0001_0001, 32'h1FFF_1FFF, "ACTIVE1 after a rejected command");
      if (index == 0) begin
        if (bus.irq) tb_log::error("irq high with IRQ_ENABLE clear");
        host.write(REG_IRQ_ENABLE, 32'h1);
        repeat (2) @(posedge clk);
        @(negedge clk);
        if (!bus.irq) tb_log::error("irq low two clocks after CFG_REJECT was enabled");
        @(posedge clk);
        host.write(REG_IRQ_STATUS, 32'h1);
        repeat (2) @(posedge clk);
        @(negedge clk);
        if (bus.irq) tb_log::error("irq high two clocks after CFG_REJECT was cleared");
        @(posedge clk);
        host.write(REG_IRQ_ENABLE, 32'h0);
      end
      host.write(REG_IRQ_STATUS, 32'h1);
    end
    host.check(REG_IRQ_STATUS, 32'h0, 32'h1, "CFG_REJECT after the last clear");

    // Partial strobes on MODE_CMD
    host.write(REG_MODE_CMD, 32'h1, 1'b1, 4'b0001);
    host.write(REG_MODE_CMD, 32'h2, 1'b1, 4'b0111);

    // Shadow back to the reset mode
    host.write(REG_MODE0, 32'h0001_0404);
    host.write(REG_MODE1, 32'h0001_0001);
  endtask

  task automatic check_register_access();
    logic [15:0] holes[$] = '{
        16'h03C,
        16'h04C,
        16'h058,
        16'h05C,
        16'h06C,
        16'h0C8,
        16'h100,
        16'hFFFC
    };
    logic [31:0] rdata;
    foreach (holes[index]) begin
      host.write(holes[index], $urandom, 1'b1);
      host.read(holes[index], rdata, 1'b1);
    end

    // Read-only registers ignore writes
    host.write(REG_ID, 32'h0);
    host.check(REG_ID, 32'h4942_4D56, '1, "ID after a write");
    host.write(REG_ACTIVE0, 32'hFFFF_FFFF);
    host.check(REG_ACTIVE0, 32'h0001_0404, 32'h010F_071F, "ACTIVE0 after a write");

    // Byte strobes
    host.write(REG_MODE1, 32'hFFFF_FFFF, 1'b0, 4'b0000);
    host.check(REG_MODE1, 32'h0001_0001, 32'h1FFF_1FFF, "MODE1 after a write without strobes");
    host.write(REG_MODE1, 32'h5A5A_5A2B, 1'b0, 4'b0001);
    host.check(REG_MODE1, 32'h0001_002B, 32'h1FFF_1FFF, "MODE1 after a byte 0 write");
    host.write(REG_MODE1, 32'h0A5A_5A5A, 1'b0, 4'b1000);
    host.check(REG_MODE1, 32'h0A01_002B, 32'h1FFF_1FFF, "MODE1 after a byte 3 write");
    host.write(REG_MODE1, 32'h0001_0001);
    host.write(REG_FREEZE, 32'hA5, 1'b0, 4'b1110);
    host.check(REG_FREEZE, 32'h0, 32'hFF, "FREEZE after a write without byte 0");
  endtask

  // Frames of the reset mode (N = 4, K = 16): one beat a lane a snapshot.
  function automatic void make_smoke_frames(int frames);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int frame = 0; frame < frames; frame++)
      for (int snapshot = 0; snapshot < 8; snapshot++) begin
        source[lane].beat_data.push_back($urandom);
        source[lane].beat_user.push_back(snapshot == 0);
        source[lane].beat_frame.push_back(frame);
      end
    end
  endfunction

  task automatic run_smoke();
    localparam int FRAMES = 20;
    localparam int SAMPLES = (FRAMES - 15) * 8;
    int accepted;

    watchdog_cycles = 60000;
    for (int lane = 0; lane < LANES; lane++) begin
      source[lane].pause_frame = NEVER;
      source[lane].gap_pct = gap_pct;
      sink[lane].stall_pct = 0;
    end

    // Beats are offered through reset and while ENABLE is clear.
    make_smoke_frames(FRAMES);
    bus.rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_quiet("in reset");
    end
    reset_cycle(2);

    check_reset_values();
    check_register_access();
    check_illegal_modes();
    for (int lane = 0; lane < LANES; lane++) accepted += source[lane].accepted;
    if (accepted != 0)
      tb_log::error($sformatf("%0d input beats taken with ENABLE clear", accepted));

    // Beams are not valid after reset, so every output sample is zero.
    for (int lane = 0; lane < LANES; lane++)
      for (int sample = 0; sample < (lane == 0 ? SAMPLES : 0); sample ++)
        board[lane].expected.push_back('{user: sample % 8 == 0, keep: 8'h0F, data: 64'h0});
    host.write(REG_CTRL, 32'h1);
    while (!sources_done() || !outputs_seen()) @(posedge clk);
    repeat (600) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++)
      if (board[lane].index != board[lane].expected.size())
        tb_log::error($sformatf(
                      "tx%0d: %0d beats seen, %0d expected",
                      lane,
                      board[lane].index,
                      board[lane].expected.size()
                      ));

    host.check(REG_STATUS, 32'h1 << STATUS_LOCKED, 32'h1 << STATUS_LOCKED, "LOCKED");
    host.check(REG_IN_FRAME_CNT, FRAMES, '1, "IN_FRAME_CNT");
    host.check(REG_IN_FRAME_CNT, FRAMES, '1, "IN_FRAME_CNT after a read");
    host.check(REG_OUT_FRAME_CNT, SAMPLES / 8, '1, "OUT_FRAME_CNT");
    host.write(REG_IN_FRAME_CNT, 32'h5A);
    host.check(REG_IN_FRAME_CNT, 0, '1, "IN_FRAME_CNT after a write");
    host.check(REG_OUT_FRAME_CNT, SAMPLES / 8, '1, "OUT_FRAME_CNT after a write elsewhere");
    host.check(REG_SYNC_ERR_CNT, 0, '1, "SYNC_ERR_CNT");
    host.check(REG_IRQ_STATUS, 32'h0, 32'h6, "SYNC_ERR and EGRESS_DROP");
    for (int lane = 0; lane < LANES; lane++)
      host.check(REG_DROP_CNT + 16'(4 * lane), 32'h0, '1, $sformatf("DROP_CNT[%0d]", lane));

    // A legal command clears the reason.
    host.write(REG_MODE0, 32'h0001_0409);
    host.write(REG_MODE_CMD, 32'h1);
    host.check(REG_MODE_STATUS, 32'h6, 32'hF, "REASON for N = 9, P = 1");
    host.write(REG_MODE0, 32'h0001_0404);
    host.write(REG_MODE_CMD, 32'h1);
    host.check(REG_MODE_STATUS, 32'h0, 32'hF, "REASON after a legal PREPARE");
  endtask

  // TRAINING REGISTERS WITHOUT VECTORS
  task automatic run_train_regs();
    logic [31:0] rdata;
    watchdog_cycles = 20000;
    power_on_reset();

    // Reset values
    host.check(REG_CTRL, 32'h0, 32'h7, "CTRL");
    host.check(REG_STATUS, 32'h10, 32'h3F, "STATUS");
    host.check(REG_LAMBDA, 32'hFF00, 32'hFFFF, "LAMBDA");
    host.check(REG_TRAIN_SKIP_CNT, 32'h0, '1, "TRAIN_SKIP_CNT");
    host.check(REG_TRAIN_ROW_CNT, 32'h0, '1, "TRAIN_ROW_CNT");
    host.check(REG_IRQ_STATUS, 32'h0, 32'h103F, "IRQ_STATUS");
    host.check(REG_IRQ_ENABLE, 32'h0, 32'h103F, "IRQ_ENABLE");

    // Read-write fields and strobes
    host.write(REG_LAMBDA, 32'h1234_5678, 1'b0, 4'b0001);
    host.check(REG_LAMBDA, 32'hFF78, 32'hFFFF, "LAMBDA after a byte 0 write");
    host.write(REG_LAMBDA, 32'h1234_5678, 1'b0, 4'b1110);
    host.check(REG_LAMBDA, 32'h5678, 32'hFFFF, "LAMBDA after a write of bytes 3 to 1");
    host.write(REG_CTRL, 32'h1 << CTRL_TRAIN_EN);
    host.check(REG_CTRL, 32'h1 << CTRL_TRAIN_EN, 32'h7, "CTRL.TRAIN_EN");
    host.check(REG_STATUS, 32'h0, 32'h1 << STATUS_TRAIN_BUSY, "TRAIN_BUSY with no input");
    host.write(REG_CTRL, 32'h0);
    host.write(REG_IRQ_ENABLE, 32'h1 << IRQ_TRAIN_SKIP);
    host.check(REG_IRQ_ENABLE, 32'h1 << IRQ_TRAIN_SKIP, 32'h103F, "IRQ_ENABLE.TRAIN_SKIP");
    if (bus.irq) tb_log::error("irq high with only TRAIN_SKIP enabled");
    host.write(REG_IRQ_ENABLE, 32'h0);
    host.write(REG_TRAIN_SKIP_CNT, 32'h0, 1'b0, 4'b0000);
    host.write(REG_TRAIN_ROW_CNT, 32'hFFFF_FFFF);
    host.check(REG_TRAIN_SKIP_CNT, 32'h0, '1, "TRAIN_SKIP_CNT after a write");
    host.check(REG_TRAIN_ROW_CNT, 32'h0, '1, "TRAIN_ROW_CNT after a write");

    // State table: swept after reset, read only, 17-bit address
    host.write(REG_TBL_SEL, 32'd5);
    host.check(REG_TBL_SEL, 32'd5, 32'h7, "TBL_SEL");
    host.write(REG_TBL_ADDR, 32'h1_FFFF);
    host.check(REG_TBL_ADDR, 32'h1_FFFF, 32'h1_FFFF, "TBL_ADDR");
    host.check(REG_TBL_DATA, 32'h0, '1, "state word past the last bin");
    host.check(REG_TBL_ADDR, 32'h0, 32'h1_FFFF, "TBL_ADDR after a state read at the top");
    for (int word = 0; word < 8; word++)
      host.check(REG_TBL_DATA, 32'h0, '1, $sformatf("swept state word %0d", word));
    host.write(REG_TBL_DATA, 32'h1234_5678, 1'b1);
    host.check(REG_TBL_ADDR, 32'd9, 32'h1_FFFF, "TBL_ADDR after a refused state write");
    host.write(REG_TBL_ADDR, 32'h0_03FF);
    host.check(REG_TBL_DATA, 32'h0, '1, "state word of bin 0, row 15, column 15");
    host.check(REG_TBL_ADDR, 32'h0_0400, 32'h1_FFFF, "TBL_ADDR carry into the bin");

    // Other tables count in bits 13:0 and keep bits 16:14
    host.write(REG_TBL_SEL, 32'd3);
    host.write(REG_TBL_ADDR, 32'h1_FFFF);
    host.read(REG_TBL_DATA, rdata);
    host.check(REG_TBL_ADDR, 32'h1_C000, 32'h1_FFFF, "TBL_ADDR after a weight read at the top");

    // The shadow mode is locked while a change is prepared
    host.write(REG_MODE_CMD, 32'h1);
    host.check(REG_STATUS, 32'h2, 32'h2, "PREPARED");
    host.write(REG_MODE0, 32'h0001_0408, 1'b1);
    host.write(REG_MODE1, 32'h0001_0002, 1'b1);
    host.check(REG_MODE0, 32'h0001_0404, 32'h010F_071F, "MODE0 after a refused write");
    host.check(REG_MODE1, 32'h0001_0001, 32'h1FFF_1FFF, "MODE1 after a refused write");
    host.write(REG_CTRL, 32'h1 << CTRL_SOFT_RESET);
    host.poll(REG_CTRL, 32'h0, 32'h1 << CTRL_SOFT_RESET, 2000, found_any);
    host.check(REG_STATUS, 32'h0, 32'h2, "PREPARED after a soft reset");
    host.write(REG_MODE0, 32'h0001_0408);
    host.check(REG_MODE0, 32'h0001_0408, 32'h010F_071F, "MODE0 once nothing is prepared");
  endtask

  // REFRESH REGISTERS AND DELAY TABLE WITHOUT VECTORS
  function automatic logic [31:0] delay_entry(int row, int element);
    return 32'((row << 4) | element);
  endfunction

  // Word written to the delay table for a row slot and element, and its readback
  function automatic logic [31:0] delay_word(int slot, int element);
    logic [31:0] words[4] = '{32'h0000_0001, 32'hAB80_0000, 32'h007F_FFFF, 32'h12FF_FFFF};
    return words[(slot+element)%4] ^ 32'(element << 8);
  endfunction

  function automatic logic [31:0] delay_read(int slot, int element);
    logic [31:0] word = delay_word(slot, element);
    return {{8{word[23]}}, word[23:0]};
  endfunction

  task automatic eps_write(logic [31:0] data, logic [3:0] strb, bit refused, logic [15:0] want,
                           string what);
    host.write(REG_EPS, data, refused, strb);
    host.check(REG_EPS, 32'(want), '1, $sformatf("EPS after %s", what));
  endtask

  task automatic run_refresh_regs();
    logic [31:0] rdata;
    int rows[4] = '{0, BEAM_MAX - 1, BEAM_MAX, BEAM_MAX + 255};
    watchdog_cycles = 20000;
    power_on_reset();

    // Reset values
    host.check(REG_UPDATE_PERIOD, 32'h0, 32'hFFFF, "UPDATE_PERIOD");
    host.check(REG_EPS, 32'h0010, 32'hFFFF, "EPS");
    host.check(REG_S_FLOOR, 32'h0001, 32'hFFFF, "S_FLOOR");
    host.check(REG_FC_FS, 32'h0, '1, "FC_FS");
    host.check(REG_JOB_STATUS, 32'h0, 32'h7, "JOB_STATUS");
    host.check(REG_REFRESH_SKIP_CNT, 32'h0, '1, "REFRESH_SKIP_CNT");
    host.check(REG_REFRESH_CNT, 32'h0, '1, "REFRESH_CNT");
    host.check(REG_REFRESH_CYCLES, 32'h0, '1, "REFRESH_CYCLES");
    host.check(REG_IRQ_STATUS, 32'h0, 32'h133F, "IRQ_STATUS");
    host.check(REG_IRQ_ENABLE, 32'h0, 32'h133F, "IRQ_ENABLE");

    // Read-write fields and strobes
    host.write(REG_UPDATE_PERIOD, 32'h1234_5678, 1'b0, 4'b0001);
    host.check(REG_UPDATE_PERIOD, 32'h0078, 32'hFFFF, "UPDATE_PERIOD after a byte 0 write");
    host.write(REG_UPDATE_PERIOD, 32'h1234_9A00, 1'b0, 4'b1110);
    host.check(REG_UPDATE_PERIOD, 32'h9A78, 32'hFFFF, "UPDATE_PERIOD after bytes 3 to 1");
    host.write(REG_EPS, 32'hFFFF_FFFF);
    host.check(REG_EPS, 32'hFFFF, 32'hFFFF, "EPS all ones");
    host.write(REG_EPS, 32'h0000_0000, 1'b0, 4'b0010);
    host.check(REG_EPS, 32'h00FF, 32'hFFFF, "EPS after a byte 1 write");

    // EPS minimum, judged on the value the write would leave
    eps_write(32'h0000_000F, 4'b1111, 1'b1, 16'h00FF, "a full write of 0x000F");
    eps_write(32'h0000_0000, 4'b1111, 1'b1, 16'h00FF, "a full write of 0");
    eps_write(32'hFFFF_0005, 4'b1111, 1'b1, 16'h00FF, "a full write of 0x0005 with bits 31:16 set");
    eps_write(32'h0000_0010, 4'b1111, 1'b0, 16'h0010, "a full write of the minimum");
    eps_write(32'hA5A5_0011, 4'b1111, 1'b0, 16'h0011, "a full write of 0x0011");
    eps_write(32'h0000_000F, 4'b0001, 1'b1, 16'h0011, "a byte 0 write of 0x0F");
    eps_write(32'h0000_0010, 4'b0001, 1'b0, 16'h0010, "a byte 0 write of 0x10");
    eps_write(32'h0000_0100, 4'b0010, 1'b0, 16'h0110, "a byte 1 write of 0x01");
    eps_write(32'h0000_FF00, 4'b0001, 1'b0, 16'h0100, "a byte 0 write of 0 with byte 1 at 0x01");
    eps_write(32'h0000_0000, 4'b0010, 1'b1, 16'h0100, "a byte 1 write of 0 with byte 0 at 0");
    eps_write(32'h0000_0020, 4'b0001, 1'b0, 16'h0120, "a byte 0 write of 0x20");
    eps_write(32'h0000_0000, 4'b0010, 1'b0, 16'h0020, "a byte 1 write of 0 with byte 0 at 0x20");
    eps_write(32'h0000_0000, 4'b0000, 1'b0, 16'h0020, "a write without strobes");
    eps_write(32'h0000_0000, 4'b1100, 1'b0, 16'h0020, "a write of bytes 3 and 2");
    eps_write(32'h0000_000F, 4'b0011, 1'b1, 16'h0020, "a write of bytes 1 and 0 of 0x000F");
    eps_write(32'h0000_0010, 4'b0011, 1'b0, 16'h0010, "a write of bytes 1 and 0 of the minimum");
    eps_write(32'h0000_00FF, 4'b1111, 1'b0, 16'h00FF, "a full write of 0x00FF");

    host.write(REG_S_FLOOR, 32'h0000_C3A5);
    host.check(REG_S_FLOOR, 32'hC3A5, 32'hFFFF, "S_FLOOR");
    host.write(REG_FC_FS, 32'h8765_4321);
    host.check(REG_FC_FS, 32'h8765_4321, '1, "FC_FS");
    host.write(REG_FC_FS, 32'h00AA_0000, 1'b0, 4'b0100);
    host.check(REG_FC_FS, 32'h87AA_4321, '1, "FC_FS after a byte 2 write");

    // Read-only registers ignore writes and the counters clear on any write
    host.write(REG_JOB_STATUS, 32'hFFFF_FFFF);
    host.check(REG_JOB_STATUS, 32'h0, 32'h7, "JOB_STATUS after a write");
    host.write(REG_REFRESH_CYCLES, 32'hFFFF_FFFF);
    host.check(REG_REFRESH_CYCLES, 32'h0, '1, "REFRESH_CYCLES after a write");
    host.write(REG_REFRESH_CNT, 32'h0, 1'b0, 4'b0000);
    host.write(REG_REFRESH_SKIP_CNT, 32'h5A5A_5A5A);
    host.check(REG_REFRESH_CNT, 32'h0, '1, "REFRESH_CNT after a write");
    host.check(REG_REFRESH_SKIP_CNT, 32'h0, '1, "REFRESH_SKIP_CNT after a write");

    // Interrupt bits 8 and 9
    host.write(REG_IRQ_ENABLE, (32'h1 << IRQ_REFRESH_DONE) | (32'h1 << IRQ_REFRESH_SKIP));
    host.check(REG_IRQ_ENABLE, (32'h1 << IRQ_REFRESH_DONE) | (32'h1 << IRQ_REFRESH_SKIP), 32'h133F,
               "IRQ_ENABLE bits 8 and 9");
    repeat (2) @(posedge clk);
    if (bus.irq) tb_log::error("irq high with no refresh event");
    host.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    host.check(REG_IRQ_STATUS, 32'h0, 32'h0300, "REFRESH_DONE and REFRESH_SKIP after a W1C");
    host.write(REG_IRQ_ENABLE, 32'h0);

    // Delay table: 24-bit tau, sign-extended on read, bits 31:24 ignored on write
    host.write(REG_TBL_SEL, TBL_DELAY_SEL);
    host.check(REG_TBL_SEL, TBL_DELAY_SEL, 32'h7, "TBL_SEL");
    foreach (rows[index]) begin
      host.write(REG_TBL_ADDR, delay_entry(rows[index], 0));
      for (int element = 0; element < ELEM_MAX; element++)
      host.write(REG_TBL_DATA, delay_word(index, element));
      host.check(REG_TBL_ADDR, delay_entry(rows[index], 0) + ELEM_MAX, 32'h3FFF,
                 "TBL_ADDR after a delay row, element carried into the row");
    end
    foreach (rows[index]) begin
      host.write(REG_TBL_ADDR, delay_entry(rows[index], 0));
      for (int element = 0; element < ELEM_MAX; element++)
      host.check(REG_TBL_DATA, delay_read(index, element), '1, $sformatf(
                 "delay row %0d element %0d", rows[index], element));
    end
    host.write(REG_TBL_ADDR, delay_entry(3, 5));
    host.write(REG_TBL_DATA, 32'h0000_1234, 1'b1, 4'b0111);
    host.check(REG_TBL_ADDR, delay_entry(3, 6), 32'h3FFF, "TBL_ADDR after a refused write");
    host.write(REG_TBL_ADDR, delay_entry(BEAM_MAX - 1, ELEM_MAX - 1));
    host.check(REG_TBL_DATA, delay_read(1, ELEM_MAX - 1), '1, "last element of the last beam set");
    host.check(REG_TBL_ADDR, delay_entry(BEAM_MAX, 0), 32'h3FFF, "TBL_ADDR into the scan rows");

    // The delay table is not double-buffered, so a prepared change does not lock it.
    host.write(REG_MODE_CMD, 32'h1);
    host.check(REG_STATUS, 32'h2, 32'h2, "PREPARED");
    host.write(REG_TBL_ADDR, delay_entry(2, 1));
    host.write(REG_TBL_DATA, 32'h00FE_DCBA);
    host.write(REG_TBL_ADDR, delay_entry(2, 1));
    host.check(REG_TBL_DATA, 32'hFFFE_DCBA, '1, "delay entry written while a change is prepared");

    // Settings survive a soft reset
    host.write(REG_CTRL, 32'h1 << CTRL_SOFT_RESET);
    host.poll(REG_CTRL, 32'h0, 32'h1 << CTRL_SOFT_RESET, 2000, found_any);
    host.check(REG_UPDATE_PERIOD, 32'h9A78, 32'hFFFF, "UPDATE_PERIOD after a soft reset");
    host.check(REG_EPS, 32'h00FF, 32'hFFFF, "EPS after a soft reset");
    host.check(REG_S_FLOOR, 32'hC3A5, 32'hFFFF, "S_FLOOR after a soft reset");
    host.check(REG_FC_FS, 32'h87AA_4321, '1, "FC_FS after a soft reset");
    host.check(REG_JOB_STATUS, 32'h0, 32'h7, "JOB_STATUS after a soft reset");
    host.write(REG_TBL_ADDR, delay_entry(BEAM_MAX + 255, 2));
    host.check(REG_TBL_DATA, delay_read(3, 2), '1, "last scan row after a soft reset");
  endtask

  // POWER-UP
  // Flops behind the reset synchronizer get no falling edge when its output
  // starts low, and keep their random values until the first rising edge. The
  // checkers are held off over two edges, so no $past reaches back to them.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // MAIN
  initial begin
    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stall_given = $value$plusargs("stall=%d", stall_pct);
    if (!stall_given) stall_pct = 0;
    recon = $test$plusargs("recon");
    train_busy = $test$plusargs("train_busy");
    refresh_busy = $test$plusargs("refresh_busy");
    prepare_clear = $test$plusargs("prepare_clear");
    if (!$value$plusargs("lane_lag=%d", lane_lag)) lane_lag = 0;
    lockstep = $test$plusargs("lockstep");
    realign_free = $test$plusargs("realign_free");
    if (!$value$plusargs("lane_rate=%d", lane_rate)) lane_rate = 100;
    if (!$value$plusargs("rate_lanes=%h", rate_lanes)) rate_lanes = lane_rate < 100 ? '1 : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      rate_state[lane] = (32'(seed) + 1) * 32'h9E37_79B9 ^ 32'(lane + 1) * 32'h85EB_CA6B;
      if (rate_state[lane] == 0) rate_state[lane] = 32'h1;
    end
    if (!$value$plusargs("free_from_frame=%d", free_from_frame)) free_from_frame = -1;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("stall_window=%d", stall_window)) stall_window = 4000;
    u_mem.always_ready = $test$plusargs("axi_ready");
    if ($value$plusargs("axi_bdelay=%d", axi_bdelay)) u_mem.b_delay_max = axi_bdelay;
    u_mem.seed = seed;
    void'($urandom(seed));
    watchdog_cycles = 200000;

    bus.rst_n       = 1'b1;
    bus.psel        = 1'b0;
    bus.penable     = 1'b0;
    bus.pwrite      = 1'b0;
    bus.paddr       = '0;
    bus.pwdata      = '0;
    bus.pstrb       = '0;
    bus.pprot       = '0;
    bus.rx_tvalid   = '0;
    bus.rx_tdata    = '0;
    bus.rx_tuser    = '0;
    bus.tx_tready   = '0;

    host            = new(bus);
    for (int lane = 0; lane < LANES; lane++) begin
      source[lane] = new(bus, lane);
      source[lane].gap_pct = gap_pct;
      sink[lane] = new(bus, lane);
      sink[lane].stall_pct = stall_pct;
      board[lane] = new(bus, lane);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      source[lane].start();
      sink[lane].start();
      board[lane].start();
    end

    // rst_n starts random, so it is set high first and falls after time zero to
    // give every reset flop a real edge.
    #(PERIOD / 4.0) bus.rst_n = 1'b0;

    $display("test %s seed %0d stall %0d%% gap %0d%% build %s", test_name, seed, stall_pct,
             gap_pct, build_dir);
    if (test_name == "smoke") run_smoke();
    else if (test_name == "train_regs") run_train_regs();
    else if (test_name == "refresh_regs") run_refresh_regs();
    else run_vectors();

    finish_memory();
    $display("ENGINE QUEUE PEAK %0d beats", engine_peak);
    if ($value$plusargs("engine_peak_max=%d", engine_peak_max) && engine_peak > engine_peak_max)
      tb_log::error($sformatf("engine input queue reached %0d beats, above %0d", engine_peak,
                              engine_peak_max));
    if (tb_log::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", tb_log::errors);
    $finish;
  end

endmodule

// The cover points read the internals of ib_ctrl, which a gate-level run
// replaces with its netlist.
`ifndef IB_GATE_CTRL
`include "dv/top/ib_top_cov.sv"
`endif
