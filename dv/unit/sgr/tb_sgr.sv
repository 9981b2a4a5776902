// Training array and state store testbench against the Python model.
module tb_sgr;
  import ib_pkg::*;

  localparam int unsigned WATCHDOG = 3_000_000;
  localparam int unsigned DRAIN_LIMIT = 200_000;
  localparam int unsigned TBL_ACK_MAX = 8;
  localparam int unsigned STALE_WINDOW = 600;  // clocks after a clear or reset that may retire old rows

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT NETS
  logic                                      ctrl_dp_clear;
  ib_mode_t      [         1:0]              ctrl_mode;
  logic          [LAMBDA_W-1:0]              ctrl_sgr_lambda;
  ib_tbl_req_t                               ctrl_tbl_req;
  ib_tbl_rsp_t                               tst_ctrl_tbl_rsp;
  ib_trn_offer_t [  CHAINS-1:0]              trn_sgr_offer;
  logic                                      trn_sgr_gen_valid;
  logic                                      trn_sgr_gen;
  logic                                      sgr_slv_settled;
  logic          [  CHAINS-1:0]              sgr_trn_take;
  logic          [  CHAINS-1:0][ CBIN_W-1:0] sgr_trn_take_bin;
  logic          [  CHAINS-1:0]              sgr_trn_rd_en;
  logic          [  CHAINS-1:0][ CBIN_W-1:0] sgr_trn_rd_bin;
  logic          [  CHAINS-1:0][ ELEM_W-1:0] sgr_trn_rd_elem;
  ib_trn_elem_t  [  CHAINS-1:0]              trn_sgr_rd_data;
  logic          [  CHAINS-1:0]              sgr_tst_adm_valid;
  ib_adm_req_t   [  CHAINS-1:0]              sgr_tst_adm_req;
  ib_adm_t       [  CHAINS-1:0]              tst_sgr_adm;
  logic          [     PES-1:0]              sgr_tst_d_rd_en;
  logic          [     PES-1:0][TST_DAW-1:0] sgr_tst_d_rd_addr;
  ib_dq_t        [     PES-1:0]              tst_sgr_d_rd_data;
  logic          [     PES-1:0]              sgr_tst_d_wr_en;
  logic          [     PES-1:0][TST_DAW-1:0] sgr_tst_d_wr_addr;
  ib_dq_t        [     PES-1:0]              sgr_tst_d_wr_data;
  logic          [     PES-1:0]              sgr_tst_u_rd_en;
  logic          [     PES-1:0][TST_UAW-1:0] sgr_tst_u_rd_addr;
  logic          [     PES-1:0][ CBIN_W-1:0] sgr_tst_u_rd_bin;
  ib_u_t         [     PES-1:0]              tst_sgr_u_rd_data;
  logic          [     PES-1:0]              sgr_tst_u_wr_en;
  logic          [     PES-1:0][TST_UAW-1:0] sgr_tst_u_wr_addr;
  ib_u_t         [     PES-1:0]              sgr_tst_u_wr_data;
  logic          [  CHAINS-1:0]              sgr_tst_retire;
  logic          [  CHAINS-1:0][ CBIN_W-1:0] sgr_tst_retire_bin;
  logic                                      sgr_tst_sweep;
  logic                                      sgr_tst_gen;
  logic                                      sgr_tst_idle;
  logic          [  CHAINS-1:0]              sgr_ctrl_row;

  ib_sgr u_sgr (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_sgr_lambda(ctrl_sgr_lambda),
      .trn_sgr_offer(trn_sgr_offer),
      .trn_sgr_gen_valid(trn_sgr_gen_valid),
      .trn_sgr_gen(trn_sgr_gen),
      .sgr_trn_take(sgr_trn_take),
      .sgr_trn_take_bin(sgr_trn_take_bin),
      .sgr_trn_rd_en(sgr_trn_rd_en),
      .sgr_trn_rd_bin(sgr_trn_rd_bin),
      .sgr_trn_rd_elem(sgr_trn_rd_elem),
      .trn_sgr_rd_data(trn_sgr_rd_data),
      .sgr_tst_adm_valid(sgr_tst_adm_valid),
      .sgr_tst_adm_req(sgr_tst_adm_req),
      .tst_sgr_adm(tst_sgr_adm),
      .sgr_tst_d_rd_en(sgr_tst_d_rd_en),
      .sgr_tst_d_rd_addr(sgr_tst_d_rd_addr),
      .tst_sgr_d_rd_data(tst_sgr_d_rd_data),
      .sgr_tst_d_wr_en(sgr_tst_d_wr_en),
      .sgr_tst_d_wr_addr(sgr_tst_d_wr_addr),
      .sgr_tst_d_wr_data(sgr_tst_d_wr_data),
      .sgr_tst_u_rd_en(sgr_tst_u_rd_en),
      .sgr_tst_u_rd_addr(sgr_tst_u_rd_addr),
      .sgr_tst_u_rd_bin(sgr_tst_u_rd_bin),
      .tst_sgr_u_rd_data(tst_sgr_u_rd_data),
      .sgr_tst_u_wr_en(sgr_tst_u_wr_en),
      .sgr_tst_u_wr_addr(sgr_tst_u_wr_addr),
      .sgr_tst_u_wr_data(sgr_tst_u_wr_data),
      .sgr_tst_retire(sgr_tst_retire),
      .sgr_tst_retire_bin(sgr_tst_retire_bin),
      .sgr_tst_sweep(sgr_tst_sweep),
      .sgr_tst_gen(sgr_tst_gen),
      .slv_sgr_hold(1'b0),
      .slv_sgr_back(1'b0),
      .slv_sgr_avail('0),
      .slv_sgr_row('0),
      .slv_sgr_weight('0),
      .slv_sgr_rd_data('0),
      .slv_sgr_rcp_value('0),
      .sgr_slv_rcp_value(),
      .sgr_slv_take(),
      .sgr_slv_rd_en(),
      .sgr_slv_retire(),
      .sgr_slv_retire_bin(),
      .sgr_slv_retire_row(),
      .sgr_slv_retire_weight(),
      .sgr_slv_result_valid(),
      .sgr_slv_result_data(),
      .sgr_slv_n_elem(),
      .sgr_slv_k_log2(),
      .sgr_tst_idle(sgr_tst_idle),
      .sgr_slv_settled(sgr_slv_settled),
      .sgr_ctrl_row(sgr_ctrl_row)
  );

  ib_tst u_tst (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_tbl_req(ctrl_tbl_req),
      .tst_ctrl_tbl_rsp(tst_ctrl_tbl_rsp),
      .sgr_tst_adm_valid(sgr_tst_adm_valid),
      .sgr_tst_adm_req(sgr_tst_adm_req),
      .tst_sgr_adm(tst_sgr_adm),
      .sgr_tst_d_rd_en(sgr_tst_d_rd_en),
      .sgr_tst_d_rd_addr(sgr_tst_d_rd_addr),
      .tst_sgr_d_rd_data(tst_sgr_d_rd_data),
      .sgr_tst_d_wr_en(sgr_tst_d_wr_en),
      .sgr_tst_d_wr_addr(sgr_tst_d_wr_addr),
      .sgr_tst_d_wr_data(sgr_tst_d_wr_data),
      .sgr_tst_u_rd_en(sgr_tst_u_rd_en),
      .sgr_tst_u_rd_addr(sgr_tst_u_rd_addr),
      .sgr_tst_u_rd_bin(sgr_tst_u_rd_bin),
      .tst_sgr_u_rd_data(tst_sgr_u_rd_data),
      .sgr_tst_u_wr_en(sgr_tst_u_wr_en),
      .sgr_tst_u_wr_addr(sgr_tst_u_wr_addr),
      .sgr_tst_u_wr_data(sgr_tst_u_wr_data),
      .sgr_tst_retire(sgr_tst_retire),
      .sgr_tst_retire_bin(sgr_tst_retire_bin),
      .sgr_tst_sweep(sgr_tst_sweep),
      .sgr_tst_gen(sgr_tst_gen),
      .sgr_tst_idle(sgr_tst_idle),
      .slv_tst_bin('0),
      .tst_slv_exp(),
      .tst_slv_trace()
  );

  // RESULTS
  string build;
  int    errors = 0;
  int    cycle = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("MISMATCH %0d: %s", cycle, text);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // TRAINING BUFFER
  class frame_c;
    bit gen;
    int n;
    int rows;
    int done;
    ib_dp_t x[K_MAX][ELEM_MAX];
    logic [NRG_W-1:0] energy[K_MAX];
    bit present[K_MAX];
    bit taken[K_MAX];
    logic [ELEM_MAX-1:0] read[K_MAX];
  endclass

  frame_c pending[$];  // written by the driver, waiting for a free buffer
  frame_c buffers[$];  // full buffers, oldest first
  int n_elem = 2;
  ib_trn_elem_t rd_pipe[CHAINS][TRN_RD_LAT];
  logic offer_gen = 1'b0;
  bit frame_seen = 0;  // a frame reached the decimator since the last reset or clear
  logic frame_gen = 1'b0;  // generation of that frame

  // BIN TRACKING
  bit busy[CHAINS][CBIN_MAX];
  int take_cycle[CHAINS][CBIN_MAX];
  int stale_until = 0;
  int retire_max = 0;
  int in_flight = 0;
  int rows_taken = 0;
  int clears_at_take = 0;  // soft resets in the clock of a training take
  int rows_retired[CHAINS];
  int rows_counted[CHAINS];
  int sweeps = 0;
  int sweep_cycle = -8;
  logic last_gen = 1'b0;

  // ADMISSION ANSWERS
  typedef struct {
    int cycle;
    int k;
    int shift;
    int exp;
  } adm_t;

  adm_t adm_expect[int][$];  // by section and bin, in row order
  adm_t adm_due[CHAINS][$];
  int adm_section = 0;  // rows after the n-th clear or reset
  bit in_reset = 1;
  int adm_checked = 0;
  longint adm_energy[int][$];

  // RATE WINDOW
  bit rate_on = 0;
  int rate_first = -1;
  int rate_last = 0;
  int rate_rows = 0;

  always @(posedge clk) begin
    ib_trn_elem_t beat;
    int k;
    int elem;
    logic [ELEM_MAX-1:0] all_read;

    if (!rst_n) begin
      buffers.delete();
      frame_seen = 0;
      foreach (busy[c, b]) begin
        busy[c][b] = 0;
      end
      in_flight = 0;
      stale_until = cycle + STALE_WINDOW;
      last_gen = sgr_tst_gen;
      foreach (adm_due[c]) begin
        adm_due[c].delete();
      end
      if (!in_reset) begin
        adm_section++;
      end
      in_reset = 1;
    end else begin
      in_reset = 0;
      // retire
      for (int c = 0; c < CHAINS; c++) begin
        if (sgr_tst_retire[c]) begin
          int b;
          b = int'(sgr_tst_retire_bin[c]);
          rows_retired[c]++;
          if (busy[c][b]) begin
            busy[c][b] = 0;
            in_flight--;
            if (cycle - take_cycle[c][b] > retire_max) begin
              retire_max = cycle - take_cycle[c][b];
            end
          end else if (cycle > stale_until) begin
            fail($sformatf("retire of chain %0d bin %0d, which is not in flight", c, b));
          end
        end
        if (sgr_ctrl_row[c]) begin
          rows_counted[c]++;
        end
      end

      // admission requests and answers
      for (int c = 0; c < CHAINS; c++) begin
        if (adm_due[c].size() > 0 && adm_due[c][0].cycle == cycle) begin
          adm_t want;
          want = adm_due[c].pop_front();
          adm_checked++;
          if (int'(tst_sgr_adm[c].shift) != want.shift || int'(tst_sgr_adm[c].exp) != want.exp) begin
            fail($sformatf(
                 "admission of bin %0d: expected shift %0d exp %0d, seen %0d %0d",
                 want.k,
                 want.shift,
                 want.exp,
                 tst_sgr_adm[c].shift,
                 tst_sgr_adm[c].exp
                 ));
          end
        end
        if (sgr_tst_adm_valid[c]) begin
          int key;
          k   = 2 * int'(sgr_tst_adm_req[c].bin) + c;
          key = adm_section * K_MAX + k;
          if (!adm_expect.exists(key) || adm_expect[key].size() == 0) begin
            fail($sformatf("admission of bin %0d without a row", k));
          end else begin
            adm_t   want;
            longint energy;
            want = adm_expect[key].pop_front();
            energy = adm_energy[key].pop_front();
            want.cycle = cycle + TST_ADM_LAT;
            adm_due[c].push_back(want);
            if (longint'(sgr_tst_adm_req[c].energy) != energy) begin
              fail($sformatf(
                   "admission of bin %0d: energy %h, expected %h",
                   k,
                   sgr_tst_adm_req[c].energy,
                   energy
                   ));
            end
            if (sgr_tst_adm_req[c].lambda != ctrl_sgr_lambda) begin
              fail($sformatf(
                   "admission of bin %0d: lambda %h, register %h",
                   k,
                   sgr_tst_adm_req[c].lambda,
                   ctrl_sgr_lambda
                   ));
            end
          end
        end
      end

      // answers to requests before a clear are not checked
      if (ctrl_dp_clear) begin
        adm_section++;
        foreach (adm_due[c]) begin
          adm_due[c].delete();
        end
      end

      // no idle with a row in flight
      if (sgr_tst_idle && !ctrl_dp_clear && in_flight > 0) begin
        foreach (busy[c, b]) begin
          if (busy[c][b] && take_cycle[c][b] <= cycle - 2) begin
            fail($sformatf("idle while chain %0d bin %0d is in flight", c, b));
          end
        end
      end

      // sweep only with the array idle
      if (sgr_tst_sweep) begin
        sweeps++;
        sweep_cycle = cycle;
        foreach (busy[c, b]) begin
          if (busy[c][b]) begin
            fail($sformatf("sweep while chain %0d bin %0d is in flight", c, b));
          end
        end
      end
      if (sgr_tst_gen != last_gen && cycle - sweep_cycle > 1) begin
        fail("generation changed without a sweep pulse");
      end
      last_gen = sgr_tst_gen;

      for (int c = 0; c < CHAINS; c++) begin
        // take
        if (sgr_trn_take[c]) begin
          int b;
          b = int'(sgr_trn_take_bin[c]);
          k = 2 * b + c;
          if (buffers.size() == 0 || !buffers[0].present[k] || buffers[0].taken[k]) begin
            fail($sformatf("take of chain %0d bin %0d, which is not on offer", c, b));
          end else begin
            buffers[0].taken[k] = 1;
            if (buffers[0].gen != sgr_tst_gen) begin
              fail($sformatf(
                   "take of generation %0d while the array runs %0d", buffers[0].gen, sgr_tst_gen));
            end
          end
          if (busy[c][b]) begin
            fail($sformatf("chain %0d bin %0d admitted while busy", c, b));
          end
          if (!busy[c][b]) begin
            in_flight++;
          end
          busy[c][b] = 1;
          take_cycle[c][b] = cycle;
          rows_taken++;
          if (rate_on) begin
            if (rate_first < 0) begin
              rate_first = cycle;
            end
            rate_last = cycle;
            rate_rows++;
          end
        end

        // element reads
        beat = '0;
        if (sgr_trn_rd_en[c]) begin
          k = 2 * int'(sgr_trn_rd_bin[c]) + c;
          elem = int'(sgr_trn_rd_elem[c]);
          if (buffers.size() == 0 || !buffers[0].taken[k] || elem >= buffers[0].n) begin
            fail($sformatf("read of bin %0d element %0d, which is not taken", k, elem));
          end else if (buffers[0].read[k][elem]) begin
            fail($sformatf("second read of bin %0d element %0d", k, elem));
          end else begin
            beat.x = buffers[0].x[k][elem];
            beat.energy = buffers[0].energy[k];
            buffers[0].read[k][elem] = 1'b1;
            all_read = ELEM_MAX'((1 << buffers[0].n) - 1);
            if (buffers[0].read[k] == all_read) begin
              buffers[0].done++;
            end
          end
        end
        rd_pipe[c][0] <= beat;
        for (int stage = 1; stage < TRN_RD_LAT; stage++) begin
          rd_pipe[c][stage] <= rd_pipe[c][stage-1];
        end
      end

      // free, clear and refill
      if (buffers.size() > 0 && buffers[0].done == buffers[0].rows) begin
        void'(buffers.pop_front());
      end
      if (ctrl_dp_clear) begin
        buffers.delete();
        frame_seen = 0;
        foreach (busy[c, b]) begin
          busy[c][b] = 0;
        end
        in_flight   = 0;
        stale_until = cycle + STALE_WINDOW;
      end
      while (buffers.size() < 2 && pending.size() > 0) begin
        buffers.push_back(pending.pop_front());
      end
    end

    // offer of the oldest buffer
    for (int c = 0; c < CHAINS; c++) begin
      ib_trn_offer_t offer;
      offer = '0;
      offer.gen = offer_gen;
      if (rst_n && buffers.size() > 0) begin
        offer.gen = buffers[0].gen;
        for (int b = 0; b < CBIN_MAX; b++) begin
          offer.avail[b] = buffers[0].present[2*b+c] && !buffers[0].taken[2*b+c];
        end
      end
      offer_gen = offer.gen;
      trn_sgr_offer[c] <= offer;
    end

    // generation to train in, from the oldest buffer or the last frame
    trn_sgr_gen_valid <= rst_n && (buffers.size() > 0 || frame_seen);
    trn_sgr_gen <= (buffers.size() > 0) ? buffers[0].gen : frame_gen;
  end

  for (genvar c = 0; c < CHAINS; c++) begin : g_rd
    assign trn_sgr_rd_data[c] = rd_pipe[c][TRN_RD_LAT-1];
  end

  // TABLE PORT
  task automatic tbl_access(input logic write, input logic [TBL_AW-1:0] addr,
                            output logic [TBL_DW-1:0] rdata, output logic err);
    int waited = 0;
    ctrl_tbl_req.wr   <= write;
    ctrl_tbl_req.rd   <= !write;
    ctrl_tbl_req.id   <= TBL_STATE;
    ctrl_tbl_req.bank <= 1'b0;
    ctrl_tbl_req.addr <= addr;
    ctrl_tbl_req.data <= 32'h5A5A_0001;
    do begin
      @(posedge clk);
      waited++;
    end while (!tst_ctrl_tbl_rsp.ack && waited <= 4 * TBL_ACK_MAX);
    if (waited > TBL_ACK_MAX) begin
      fail($sformatf("state table ack after %0d clocks", waited));
    end
    rdata = tst_ctrl_tbl_rsp.data;
    err   = tst_ctrl_tbl_rsp.err;
    ctrl_tbl_req.wr <= 1'b0;
    ctrl_tbl_req.rd <= 1'b0;
    @(posedge clk);
  endtask

  int exp_fd;
  int words_checked = 0;

  task automatic check_state(input int count);
    int addr;
    int word;
    logic [TBL_DW-1:0] rdata;
    logic err;
    for (int index = 0; index < count; index++) begin
      if ($fscanf(exp_fd, "%h %h", addr, word) != 2) begin
        fail("expected state list ends early");
        return;
      end
      if (!sgr_tst_idle) begin
        fail("array not idle during the state check");
      end
      tbl_access(1'b0, TBL_AW'(addr), rdata, err);
      words_checked++;
      if (err || rdata != TBL_DW'(word)) begin
        fail($sformatf(
             "state bin %0d row %0d column %0d word %0d: expected %h seen %h err %0d",
             addr >> 10,
             (addr >> 6) & 15,
             (addr >> 2) & 15,
             addr & 3,
             word,
             rdata,
             err
             ));
      end
    end
  endtask

  int busy_probes = 0;
  int write_probes = 0;

  task automatic probe_busy();
    logic [TBL_DW-1:0] rdata;
    logic err;
    while (sgr_tst_idle) begin
      @(posedge clk);
    end
    tbl_access(1'b0, '0, rdata, err);
    if (!sgr_tst_idle) begin
      busy_probes++;
      if (!err) begin
        fail("state read while training was answered without err");
      end
    end
  endtask

  task automatic probe_write();
    logic [TBL_DW-1:0] rdata;
    logic err;
    tbl_access(1'b1, '0, rdata, err);
    write_probes++;
    if (!err) begin
      fail("state table write was answered without err");
    end
  endtask

  task automatic load_admissions();
    int fd;
    int section = 0;
    string line;
    adm_t entry;
    longint energy;
    fd = $fopen({build, "/adm.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no adm.txt");
      $finish;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.substr(0, 0) == "Z") begin
        section++;
      end else if ($sscanf(
              line, "A %d %d %d %h", entry.k, entry.shift, entry.exp, energy
          ) == 4) begin
        adm_expect[section*K_MAX+entry.k].push_back(entry);
        adm_energy[section*K_MAX+entry.k].push_back(energy);
      end
    end
    $fclose(fd);
  endtask

  // DRIVER
  task automatic drain();
    int waited = 0;
    int quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      waited++;
      if (pending.size() == 0 && buffers.size() == 0 && sgr_tst_idle) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (waited > DRAIN_LIMIT) begin
        $display("TEST FAILED: no drain after %0d clocks, %0d buffers, idle %0d", waited,
                 buffers.size(), sgr_tst_idle);
        $finish;
      end
    end
  endtask

  task automatic push(input frame_c frame);
    int waited = 0;
    frame_seen = 1;
    frame_gen = frame.gen;
    pending.push_back(frame);
    while (pending.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        $display("TEST FAILED: frame not taken into a buffer after %0d clocks", waited);
        $finish;
      end
    end
  endtask

  task automatic drive();
    int fd;
    string line;
    string tag;
    int gen, n, klog, count, value, k;
    int parts[2*ELEM_MAX];
    fd = $fopen({build, "/stim.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no stim.txt");
      $finish;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      tag = line.substr(0, 0);
      case (tag)
        "M": begin
          void'($sscanf(line, "M %d %d %d", gen, n, klog));
          ctrl_mode[gen].n_elem <= NCNT_W'(n);
          ctrl_mode[gen].k_log2 <= KLOG_W'(klog);
          n_elem = n;
        end
        "L": begin
          void'($sscanf(line, "L %h", value));
          ctrl_sgr_lambda <= LAMBDA_W'(value);
          @(posedge clk);
        end
        "F": begin
          frame_c frame;
          frame = new();
          void'($sscanf(line, "F %d %d", gen, count));
          frame.gen  = 1'(gen);
          frame.n    = n_elem;
          frame.rows = count;
          for (int row = 0; row < count; row++) begin
            logic [NRG_W-1:0] energy;
            longint re;
            longint im;
            void'($fgets(line, fd));
            void'($sscanf(
                line,
                "B %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                k,
                parts[0],
                parts[1],
                parts[2],
                parts[3],
                parts[4],
                parts[5],
                parts[6],
                parts[7],
                parts[8],
                parts[9],
                parts[10],
                parts[11],
                parts[12],
                parts[13],
                parts[14],
                parts[15],
                parts[16],
                parts[17],
                parts[18],
                parts[19],
                parts[20],
                parts[21],
                parts[22],
                parts[23],
                parts[24],
                parts[25],
                parts[26],
                parts[27],
                parts[28],
                parts[29],
                parts[30],
                parts[31]
            ));
            energy = '0;
            for (int elem = 0; elem < n_elem; elem++) begin
              frame.x[k][elem].re = DP_W'(parts[2*elem]);
              frame.x[k][elem].im = DP_W'(parts[2*elem+1]);
              re = longint'(frame.x[k][elem].re);
              im = longint'(frame.x[k][elem].im);
              energy += NRG_W'(re * re + im * im);
            end
            frame.energy[k]  = energy;
            frame.present[k] = 1;
            frame.read[k]    = '0;
          end
          push(frame);
        end
        "W": begin
          void'($sscanf(line, "W %d", count));
          repeat (count) @(posedge clk);
        end
        "G": begin
          int waited = 0;
          void'($sscanf(line, "G %d", gen));
          frame_seen = 1;
          frame_gen  = 1'(gen);
          while (sgr_tst_gen != 1'(gen) && waited <= DRAIN_LIMIT) begin
            @(posedge clk);
            waited++;
          end
          if (sgr_tst_gen != 1'(gen)) begin
            fail($sformatf("no flip to generation %0d after a frame without rows", gen));
          end
        end
        "I": drain();
        "C": begin
          ctrl_dp_clear <= 1'b1;
          $display("soft reset at cycle %0d", cycle + 1);
          @(posedge clk);
          ctrl_dp_clear <= 1'b0;
        end
        "K": begin
          int waited = 0;
          // The take follows its admission by one clock, so the clear is
          // driven for the clock after an admission of chain 0.
          do begin
            @(negedge clk);
            waited++;
          end while (!u_sgr.g_chain[0].u_chain.u_adm.admit && waited <= DRAIN_LIMIT);
          @(posedge clk);
          ctrl_dp_clear <= 1'b1;
          $display("soft reset at cycle %0d, in the clock of a take", cycle + 1);
          @(negedge clk);
          if (sgr_trn_take[0]) begin
            clears_at_take++;
          end else begin
            fail("no take in the clock of the soft reset");
          end
          @(posedge clk);
          ctrl_dp_clear <= 1'b0;
        end
        "X": begin
          $display("reset at cycle %0d", cycle + 1);
          rst_n <= 1'b0;
          repeat (4) @(posedge clk);
          rst_n <= 1'b1;
        end
        "S": begin
          void'($sscanf(line, "S %d", count));
          check_state(count);
        end
        "T": begin
          void'($sscanf(line, "T %d %d %d", value, n, count));
          if (value != 0) begin
            rate_on = 1;
            rate_first = -1;
            rate_rows = 0;
          end else begin
            real interval;
            int  limit;
            rate_on = 0;
            limit = (n + 9) / 2;
            interval = real'(rate_last - rate_first) / real'(rate_rows - 1);
            $display("N = %0d, K = %0d: %0d rows in %0d clocks, %.2f clocks per row, T_row %0d", n,
                     1 << int'(ctrl_mode[sgr_tst_gen].k_log2), rate_rows, rate_last - rate_first,
                     interval, limit);
            if (count != 0 && (rate_rows < 2 || interval > real'(limit))) begin
              fail($sformatf("row interval %.2f above T_row(%0d) = %0d", interval, n, limit));
            end
          end
        end
        "P": probe_busy();
        "V": probe_write();
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  // SEQUENCE
  initial begin
    int leftover;
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    exp_fd = $fopen({build, "/exp.txt"}, "r");
    if (exp_fd == 0) begin
      $display("TEST FAILED: no exp.txt");
      $finish;
    end
    foreach (ctrl_mode[gen]) begin
      ctrl_mode[gen] = '0;
      ctrl_mode[gen].train_en = 1'b1;
      ctrl_mode[gen].r_decim = PERIOD_W'(1);
      ctrl_mode[gen].p_period = PERIOD_W'(16);
      ctrl_mode[gen].m_beams = MCNT_W'(1);
      ctrl_mode[gen].k_log2 = KLOG_W'(KLOG_MIN);
      ctrl_mode[gen].n_elem = NCNT_W'(2);
    end
    ctrl_dp_clear = 1'b0;
    ctrl_sgr_lambda = LAMBDA_W'(16'hFF00);
    ctrl_tbl_req = '0;
    foreach (rows_retired[c]) begin
      rows_retired[c] = 0;
      rows_counted[c] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    load_admissions();
    drive();
    drain();
    repeat (20) @(posedge clk);

    $display("%0d rows taken, %0d retired, %0d sweeps, largest retire latency %0d clocks",
             rows_taken, rows_retired[0] + rows_retired[1], sweeps, retire_max);
    if (clears_at_take != 0) begin
      $display("%0d soft resets in the clock of a take", clears_at_take);
    end
    $display("%0d state words checked, %0d admissions checked, %0d busy probes, %0d write probes",
             words_checked, adm_checked, busy_probes, write_probes);
    foreach (adm_expect[key]) begin
      if (key / K_MAX == adm_section && adm_expect[key].size() > 0) begin
        fail($sformatf("bin %0d: %0d rows never admitted", key % K_MAX, adm_expect[key].size()));
      end
    end
    foreach (rows_retired[c]) begin
      if (rows_counted[c] != rows_retired[c]) begin
        fail($sformatf(
             "chain %0d: %0d row pulses for %0d retires", c, rows_counted[c], rows_retired[c]));
      end
    end
    if (words_checked == 0) begin
      fail("no state word checked");
    end
    if ($fscanf(exp_fd, "%h", leftover) == 1) begin
      fail("expected state words left unread");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
