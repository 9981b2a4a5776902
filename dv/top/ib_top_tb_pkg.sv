package ib_top_tb_pkg;

  import ib_pkg::*;

  localparam int NEVER = 32'h7fff_ffff;

  // REGISTER OFFSETS
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_VERSION = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_MODE0 = 16'h010;
  localparam logic [15:0] REG_MODE1 = 16'h014;
  localparam logic [15:0] REG_MODE_CMD = 16'h018;
  localparam logic [15:0] REG_MODE_STATUS = 16'h01C;
  localparam logic [15:0] REG_ACTIVE0 = 16'h020;
  localparam logic [15:0] REG_ACTIVE1 = 16'h024;
  localparam logic [15:0] REG_WCOMMIT = 16'h028;
  localparam logic [15:0] REG_WSTATUS = 16'h02C;
  localparam logic [15:0] REG_FREEZE = 16'h030;
  localparam logic [15:0] REG_OVERRIDE = 16'h034;
  localparam logic [15:0] REG_EFFECTIVE = 16'h038;
  localparam logic [15:0] REG_TBL_SEL = 16'h040;
  localparam logic [15:0] REG_TBL_ADDR = 16'h044;
  localparam logic [15:0] REG_TBL_DATA = 16'h048;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h050;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h054;
  localparam logic [15:0] REG_SYNC_ERR_CNT = 16'h060;
  localparam logic [15:0] REG_IN_FRAME_CNT = 16'h064;
  localparam logic [15:0] REG_OUT_FRAME_CNT = 16'h068;
  localparam logic [15:0] REG_DROP_CNT = 16'h070;
  localparam logic [15:0] REG_UPDATE_PERIOD = 16'h080;
  localparam logic [15:0] REG_LAMBDA = 16'h084;
  localparam logic [15:0] REG_EPS = 16'h088;
  localparam logic [15:0] REG_S_FLOOR = 16'h08C;
  localparam logic [15:0] REG_FC_FS = 16'h090;
  localparam logic [15:0] REG_JOB_STATUS = 16'h0A4;
  localparam logic [15:0] REG_REFRESH_SKIP_CNT = 16'h0A8;
  localparam logic [15:0] REG_TRAIN_SKIP_CNT = 16'h0AC;
  localparam logic [15:0] REG_TRAIN_ROW_CNT = 16'h0B0;
  localparam logic [15:0] REG_REFRESH_CNT = 16'h0B4;
  localparam logic [15:0] REG_REFRESH_CYCLES = 16'h0B8;
  localparam logic [15:0] REG_SCAN_CTRL = 16'h094;
  localparam logic [15:0] REG_SCAN_BASE = 16'h098;
  localparam logic [15:0] REG_DUMP_CTRL = 16'h09C;
  localparam logic [15:0] REG_WDUMP_BASE = 16'h0A0;
  localparam logic [15:0] REG_SDUMP_BASE = 16'h0BC;
  localparam logic [15:0] REG_SCAN_CNT = 16'h0C0;
  localparam logic [15:0] REG_SCAN_CYCLES = 16'h0C4;

  localparam int TBL_DELAY_SEL = 4;
  localparam int TBL_STATE_SEL = 5;
  localparam int STATE_ADDR_W = 17;
  localparam int U_FRAC = 20;  // u LSB 2^-20

  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_SOFT_RESET = 1;
  localparam int CTRL_TRAIN_EN = 2;
  localparam int STATUS_SRST_BUSY = 2;
  localparam int STATUS_LOCKED = 3;
  localparam int STATUS_TRAIN_BUSY = 5;
  localparam int IRQ_CFG_REJECT = 0;
  localparam int IRQ_EGRESS_DROP = 2;
  localparam int IRQ_SRST_DONE = 5;
  localparam int IRQ_COMMIT_DONE = 4;
  localparam int IRQ_REFRESH_DONE = 8;
  localparam int IRQ_REFRESH_SKIP = 9;
  localparam int IRQ_TRAIN_SKIP = 12;
  localparam int IRQ_SCAN_DONE = 10;
  localparam int IRQ_AXI_ERROR = 11;
  localparam int IRQ_SCAN_ERROR = 13;
  localparam int IRQ_DUMP_DONE = 14;
  localparam int JOB_REFRESH_BUSY = 0;
  localparam int JOB_SCAN_BUSY = 1;
  localparam int JOB_AXI_ERROR = 2;
  localparam int SCAN_START = 0;
  localparam int SCAN_GROUP_BINS = 16;

  // ERROR LOG
  class tb_log;
    static int errors = 0;
    static int shown  = 0;

    static function void error(string text);
      errors++;
      if (shown < 20) begin
        shown++;
        $display("%0t ERROR %s", $time, text);
      end
    endfunction

    static function void note(string text);
      $display("%0t %s", $time, text);
    endfunction
  endclass

  // HOST OPERATIONS
  typedef enum {
    OP_W,
    OP_WE,
    OP_R,
    OP_RE,
    OP_RR,
    OP_RV,
    OP_POLL,
    OP_POLLGE,
    OP_SKIPS,
    OP_ROWRATE,
    OP_TIME,
    OP_FCHECK,
    OP_REFRESH,
    OP_RCOUNT,
    OP_RWATCH,
    OP_POWER,
    OP_DB,
    OP_FIG,
    OP_POLLANY,
    OP_SCANTIME,
    OP_ROWMARK,
    OP_ROWBASE,
    OP_SCANGROUPS,
    OP_MEMCHECK,
    OP_MEMCLEAR,
    OP_AXIERR,
    OP_AXIREADY,
    OP_WAITAXI,
    OP_SRSTWAIT,
    OP_HARDRESET,
    OP_IRQPIN,
    OP_AXIIDLE,
    OP_PEAKS,
    OP_RESUME,
    OP_SHOW,
    OP_NEAREND,
    OP_PRACE,
    OP_AHEAD,
    OP_HOLD,
    OP_CLEAR,
    OP_RELOCK,
    OP_AT,
    OP_IDLE,
    OP_END
  } host_kind_e;

  typedef struct {
    host_kind_e  kind;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] high;   // upper limit of a range
    int          count;
    int          first;  // first expected value of a skip variant read
    real         value;  // dB or figure targets
    real         low;
    real         span;
    string       label;
  } host_op_t;

  // APB HOST
  // Every task is entered and left just after a rising edge.
  class apb_host;
    virtual ib_top_if vif;
    int max_wait = 64;
    int last_waits;  // wait states of the newest access

    function new(virtual ib_top_if vif);
      this.vif = vif;
    endfunction

    task automatic setup(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : $urandom;
      vif.pstrb   <= write ? strb : 4'b0000;
      vif.pprot   <= 3'($urandom);
      @(posedge vif.clk);
    endtask

    task automatic complete(output logic [31:0] rdata, output bit err);
      bit ready;
      int waits = 0;
      vif.penable <= 1'b1;
      do begin
        @(negedge vif.clk);
        ready = vif.pready;
        rdata = vif.prdata;
        err   = vif.pslverr;
        @(posedge vif.clk);
        waits++;
        if (!ready && waits > max_wait) begin
          tb_log::error($sformatf("APB access to %03h never completed", vif.paddr));
          break;
        end
      end while (!ready);
      last_waits = waits - 1;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task automatic access (bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                           output logic [31:0] rdata, output bit err);
      setup(write, addr, wdata, strb);
      complete(rdata, err);
    endtask

    task automatic write(logic [15:0] addr, logic [31:0] data, bit expect_err = 1'b0,
                         logic [3:0] strb = 4'b1111);
      logic [31:0] rdata;
      bit err;
      access (1'b1, addr, data, strb, rdata, err);
      if (err != expect_err)
        tb_log::error($sformatf(
                      "write %03h = %08h strb %b: pslverr %0d, expected %0d",
                      addr,
                      data,
                      strb,
                      err,
                      expect_err
                      ));
    endtask

    task automatic read(logic [15:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
      bit err;
      access (1'b0, addr, 32'h0, 4'b0000, data, err);
      if (err != expect_err)
        tb_log::error($sformatf("read %03h: pslverr %0d, expected %0d", addr, err, expect_err));
    endtask

    task automatic check(logic [15:0] addr, logic [31:0] data, logic [31:0] mask = '1,
                         string what = "");
      logic [31:0] seen;
      read(addr, seen);
      if ((seen & mask) != (data & mask))
        tb_log::error(
            $sformatf(
            "read %03h %s: %08h, expected %08h under mask %08h", addr, what, seen, data, mask));
    endtask

    task automatic poll_at_least(logic [15:0] addr, logic [31:0] value, int max_cycles);
      logic [31:0] seen;
      for (int start = 0; start < max_cycles; start += 2) begin
        read(addr, seen);
        if (seen >= value) return;
      end
      tb_log::error($sformatf(
                    "poll %03h for at least %0d gave up after %0d cycles, last %0d",
                    addr,
                    value,
                    max_cycles,
                    seen
                    ));
    endtask

    task automatic poll(logic [15:0] addr, logic [31:0] data, logic [31:0] mask, int max_cycles,
                        output bit found);
      logic [31:0] seen;
      int start = 0;
      found = 1'b0;
      while (start < max_cycles) begin
        read(addr, seen);
        start += 2;
        if ((seen & mask) == (data & mask)) begin
          found = 1'b1;
          return;
        end
      end
      tb_log::error($sformatf(
                    "poll %03h for %08h under mask %08h gave up after %0d cycles, last %08h",
                    addr,
                    data,
                    mask,
                    max_cycles,
                    seen
                    ));
    endtask
  endclass

  // ADC SOURCE, ONE PER INPUT LANE
  class adc_source;
    virtual ib_top_if vif;
    int lane;
    logic [31:0] beat_data[$];
    bit beat_user[$];
    int beat_frame[$];
    int pos;
    bit offering;
    int gap_pct;
    int pause_frame;  // beats of this frame and later wait
    bit hold_sync;  // do not offer the first beat of a frame
    bit rewind;  // after the current frame, restart at frame 0
    int hold_before = NEVER;  // beats from this index on wait
    bit allowed = 1'b1;  // cleared by the lane coupling of tb_top
    int lead[$];  // lane 0 beat in the same snapshot and column, for the coupling
    int accepted;
    longint frame_time[int];  // $time at which each frame's first beat was taken

    function new(virtual ib_top_if vif, int lane);
      this.vif = vif;
      this.lane = lane;
      pause_frame = -1;  // lead beats wait too
    endfunction

    function bit load(string path);
      int fd;
      int frame = -1;
      string line;
      int user;
      logic [31:0] data;
      fd = $fopen(path, "r");
      if (fd == 0) return 1'b0;
      while ($fgets(
          line, fd
      )) begin
        if (line.len() < 2) continue;
        if (line[0] == "F") begin
          void'($sscanf(line, "F %d", frame));
        end else if ($sscanf(line, "%d %h", user, data) == 2) begin
          beat_data.push_back(data);
          beat_user.push_back(user[0]);
          beat_frame.push_back(frame);
        end
      end
      $fclose(fd);
      return 1'b1;
    endfunction

    function bit frame_start(int index);
      return index == 0 || beat_frame[index] != beat_frame[index-1];
    endfunction

    // Nothing offered and the next beat waits for the pause or does not exist.
    function bit paused();
      return !offering && (pos >= beat_data.size() || beat_frame[pos] >= pause_frame);
    endfunction

    function bit done();
      return !offering && !rewind && pos >= beat_data.size();
    endfunction

    function bit offering_sync();
      return offering && frame_start(pos);
    endfunction

    // Each object forks its own process, because Verilator at -O0 gives
    // every process forked in a loop the loop variable's last value.
    function void start();
      fork
        run();
      join_none
    endfunction

    task run();
      bit fire;
      forever begin
        @(negedge vif.clk);
        fire = offering && vif.rx_tready[lane];
        @(posedge vif.clk);
        if (fire) begin
          if (frame_start(pos)) frame_time[beat_frame[pos]] = $time;
          pos++;
          accepted++;
          offering = 1'b0;
        end

        if (!offering && rewind && (pos >= beat_data.size() || frame_start(pos))) begin
          pos = 0;
          rewind = 1'b0;
        end

        if (!offering && pos < beat_data.size() && beat_frame[pos] < pause_frame &&
            allowed && pos < hold_before && !(hold_sync && frame_start(
                pos
            )) && $urandom_range(
                99
            ) >= gap_pct)
          offering = 1'b1;

        vif.rx_tvalid[lane] <= offering;
        vif.rx_tdata[lane]  <= offering ? beat_data[pos] : $urandom;
        vif.rx_tuser[lane]  <= offering ? beat_user[pos] : 1'($urandom);
      end
    endtask
  endclass

  // STREAM SINK, ONE PER OUTPUT LANE
  class stream_sink;
    virtual ib_top_if vif;
    int lane;
    int stall_pct;
    bit force_low;
    bit force_high;

    int stall_longest;
    int stall_space;
    int stall_count;  // zero stalls forever

    function new(virtual ib_top_if vif, int lane);
      this.vif  = vif;
      this.lane = lane;
    endfunction

    function void start();
      fork
        run();
      join_none
    endfunction

    task run();
      bit ready;
      forever begin
        @(posedge vif.clk);
        ready = force_high || (!force_low && $urandom_range(99) >= stall_pct);
        vif.tx_tready[lane] <= ready;
      end
    endtask

    // Stalls each within the egress allowance
    function void start_stalls(int longest, int space, int count);
      stall_longest = longest;
      stall_space   = space;
      stall_count   = count;
      fork
        stall_bursts();
      join_none
    endfunction

    task stall_bursts();
      for (int stall = 0; stall_count == 0 || stall < stall_count; stall++) begin
        repeat ($urandom_range(stall_space, 3 * stall_space)) @(posedge vif.clk);
        force_low = 1'b1;
        repeat ($urandom_range(1, stall_longest)) @(posedge vif.clk);
        force_low = 1'b0;
      end
    endtask
  endclass

  // IN-ORDER SCOREBOARD, ONE PER OUTPUT LANE
  typedef struct packed {
    logic        user;
    logic [7:0]  keep;
    logic [63:0] data;
  } tx_beat_t;

  function automatic bit read_beats(string path, ref tx_beat_t beats[$]);
    int fd;
    string line;
    int user;
    logic [7:0] keep;
    logic [63:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%d %h %h", user, keep, data) == 3)
        beats.push_back('{user: user[0], keep: keep, data: data});
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  class lane_scoreboard;
    virtual ib_top_if vif;
    int lane;
    tx_beat_t expected[$];
    int index;  // next expected beat
    int seen;  // beats taken since the last restart
    int taken;  // beats taken over the whole run
    bit lossy;  // dropped samples allowed, seen beats must be a subsequence
    bit ignore;  // beats are taken but not compared
    logic [63:0] care[int];  // data bits compared, by beat; absent means all
    tx_beat_t last;
    tx_beat_t received[$];  // since the last restart

    function new(virtual ib_top_if vif, int lane);
      this.vif  = vif;
      this.lane = lane;
    endfunction

    function bit load(string path);
      return read_beats(path, expected);
    endfunction

    function void restart();
      index = 0;
      seen  = 0;
      received.delete();
    endfunction

    // Bytes outside tkeep must be zero, so the whole beat is compared. Beats
    // whose data depend on when a refresh commits are resolved after the run.
    function bit same(tx_beat_t a, tx_beat_t b, int position);
      logic [63:0] mask = care.exists(position) ? care[position] : '1;
      return a.user == b.user && a.keep == b.keep && (a.data & mask) == (b.data & mask);
    endfunction

    function void mismatch(string text);
      tb_log::error($sformatf("tx%0d beat %0d: %s", lane, index, text));
    endfunction

    function void compare(tx_beat_t beat);
      int probe;
      taken++;
      last = beat;
      if (ignore) return;
      seen++;
      received.push_back(beat);
      if (lossy) begin
        probe = index;
        while (probe < expected.size() && !same(beat, expected[probe], probe)) probe++;
        if (probe >= expected.size()) begin
          mismatch(
              $sformatf(
              "seen %0d %02h %016h matches no later expected beat", beat.user, beat.keep, beat.data
              ));
          return;
        end
        index = probe + 1;
        return;
      end
      if (index >= expected.size()) begin
        mismatch($sformatf(
                 "beyond the %0d expected beats, seen %0d %02h %016h",
                 expected.size(),
                 beat.user,
                 beat.keep,
                 beat.data
                 ));
        index++;
        return;
      end
      if (!same(beat, expected[index], index))
        mismatch($sformatf(
                 "expected %0d %02h %016h, seen %0d %02h %016h",
                 expected[index].user,
                 expected[index].keep,
                 expected[index].data,
                 beat.user,
                 beat.keep,
                 beat.data
                 ));
      index++;
    endfunction

    function void start();
      fork
        run();
      join_none
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.tx_tvalid[lane] && vif.tx_tready[lane])
          compare('{user: vif.tx_tuser[lane], keep: vif.tx_tkeep[lane], data: vif.tx_tdata[lane]
                  });
      end
    endtask
  endclass

endpackage
