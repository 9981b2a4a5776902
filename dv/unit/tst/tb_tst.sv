module tb_tst;
  import ib_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned TBL_WAIT_MAX = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  logic                                  ctrl_dp_clear = 1'b0;
  ib_mode_t    [       1:0]              ctrl_mode;
  ib_tbl_req_t                           ctrl_tbl_req = '0;
  ib_tbl_rsp_t                           tst_ctrl_tbl_rsp;
  logic        [CHAINS-1:0]              sgr_tst_adm_valid = '0;
  ib_adm_req_t [CHAINS-1:0]              sgr_tst_adm_req = '0;
  ib_adm_t     [CHAINS-1:0]              tst_sgr_adm;
  logic        [   PES-1:0]              sgr_tst_d_rd_en = '0;
  logic        [   PES-1:0][TST_DAW-1:0] sgr_tst_d_rd_addr = '0;
  ib_dq_t      [   PES-1:0]              tst_sgr_d_rd_data;
  logic        [   PES-1:0]              sgr_tst_d_wr_en = '0;
  logic        [   PES-1:0][TST_DAW-1:0] sgr_tst_d_wr_addr = '0;
  ib_dq_t      [   PES-1:0]              sgr_tst_d_wr_data = '0;
  logic        [   PES-1:0]              sgr_tst_u_rd_en = '0;
  logic        [   PES-1:0][TST_UAW-1:0] sgr_tst_u_rd_addr = '0;
  logic        [   PES-1:0][ CBIN_W-1:0] sgr_tst_u_rd_bin = '0;
  ib_u_t       [   PES-1:0]              tst_sgr_u_rd_data;
  logic        [   PES-1:0]              sgr_tst_u_wr_en = '0;
  logic        [   PES-1:0][TST_UAW-1:0] sgr_tst_u_wr_addr = '0;
  ib_u_t       [   PES-1:0]              sgr_tst_u_wr_data = '0;
  logic        [CHAINS-1:0]              sgr_tst_retire = '0;
  logic        [CHAINS-1:0][ CBIN_W-1:0] sgr_tst_retire_bin = '0;
  logic                                  sgr_tst_sweep = 1'b0;
  logic                                  sgr_tst_gen = 1'b0;
  logic                                  sgr_tst_idle = 1'b1;

  ib_tst u_dut (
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
  int    clock_index = 0;
  int    adm_checked = 0;
  int    reads_checked = 0;
  int    tables_checked = 0;
  int    tables_refused = 0;
  int    tables_open = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 12) begin
      $display("MISMATCH clock %0d: %s", clock_index, text);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // EXPECTED RETURNS
  typedef struct {
    int due;
    int chain;
    int shift;
    int exp;
  } adm_exp_t;

  typedef struct {
    int due;
    int pe;
    bit is_u;
    logic [127:0] value;
  } rd_exp_t;

  adm_exp_t adm_queue[$];
  rd_exp_t  rd_queue [$];

  task automatic check_due();
    while (adm_queue.size() > 0 && adm_queue[0].due == clock_index) begin
      adm_exp_t item;
      ib_adm_t  answer;
      item   = adm_queue.pop_front();
      answer = tst_sgr_adm[item.chain];
      if (int'(answer.shift) != item.shift || int'(answer.exp) != item.exp) begin
        fail($sformatf(
             "chain %0d answer shift %0d exp %0d, expected %0d %0d",
             item.chain,
             answer.shift,
             answer.exp,
             item.shift,
             item.exp
             ));
      end
      adm_checked++;
    end
    while (rd_queue.size() > 0 && rd_queue[0].due == clock_index) begin
      rd_exp_t item;
      logic [127:0] seen;
      item = rd_queue.pop_front();
      seen = item.is_u ? 128'(tst_sgr_u_rd_data[item.pe]) : 128'(tst_sgr_d_rd_data[item.pe]);
      if (seen != item.value) begin
        fail($sformatf(
             "PE %0d %s read %h, expected %h", item.pe, item.is_u ? "u" : "d", seen, item.value));
      end
      reads_checked++;
    end
  endtask

  // TABLE PORT
  task automatic tbl_access(input bit write, input logic [TBL_AW-1:0] addr, input bit exp_err,
                            input logic [TBL_DW-1:0] exp_data);
    int waited = 0;
    tables_open++;
    ctrl_tbl_req.wr   <= write;
    ctrl_tbl_req.rd   <= !write;
    ctrl_tbl_req.id   <= TBL_STATE;
    ctrl_tbl_req.bank <= 1'($urandom);
    ctrl_tbl_req.addr <= addr;
    ctrl_tbl_req.data <= $urandom;
    do begin
      @(posedge clk);
      waited++;
    end while (!tst_ctrl_tbl_rsp.ack && waited <= TBL_WAIT_MAX);
    if (!tst_ctrl_tbl_rsp.ack) begin
      fail($sformatf("table %h: no ack in %0d clocks", addr, TBL_WAIT_MAX));
    end else if (tst_ctrl_tbl_rsp.err != exp_err || tst_ctrl_tbl_rsp.data != exp_data) begin
      fail($sformatf(
           "table %h %s: err %0d data %h, expected err %0d data %h",
           addr,
           write ? "write" : "read",
           tst_ctrl_tbl_rsp.err,
           tst_ctrl_tbl_rsp.data,
           exp_err,
           exp_data
           ));
    end
    tables_checked++;
    tables_refused += int'(exp_err);
    ctrl_tbl_req.wr <= 1'b0;
    ctrl_tbl_req.rd <= 1'b0;
    tables_open--;
  endtask

  // BACKDOOR
  // Exponents near EXP_MAX cannot be reached from row energies, so the
  // exponent and trace of a bin are loaded straight into the table.
  task automatic poke(input int chain, input int bin, input int exp,
                      input logic [SGR_D_W-1:0] trace);
    if (chain == 0) begin
      u_dut.g_chain[0].u_adm.exp_q[bin]   = EXP_W'(exp);
      u_dut.g_chain[0].u_adm.trace_q[bin] = trace;
    end else begin
      u_dut.g_chain[1].u_adm.exp_q[bin]   = EXP_W'(exp);
      u_dut.g_chain[1].u_adm.trace_q[bin] = trace;
    end
  endtask

  // COMMANDS
  function automatic void split(input string line, ref string tokens[$]);
    int start = -1;
    tokens.delete();
    for (int i = 0; i <= line.len(); i++) begin
      bit space;
      space = i == line.len() || line[i] == " " || line[i] == "\n" || line[i] == "\r";
      if (space && start >= 0) begin
        tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!space && start < 0) begin
        start = i;
      end
    end
  endfunction

  // Each clock's port values are built in blocking copies and driven with
  // one nonblocking assignment per port, because Verilator can reorder a
  // whole-vector and a variable-bit nonblocking write of the same clock.
  logic        [CHAINS-1:0]              next_adm_valid;
  ib_adm_req_t [CHAINS-1:0]              next_adm_req;
  logic        [   PES-1:0]              next_d_rd_en;
  logic        [   PES-1:0][TST_DAW-1:0] next_d_rd_addr;
  logic        [   PES-1:0]              next_d_wr_en;
  logic        [   PES-1:0][TST_DAW-1:0] next_d_wr_addr;
  ib_dq_t      [   PES-1:0]              next_d_wr_data;
  logic        [   PES-1:0]              next_u_rd_en;
  logic        [   PES-1:0][TST_UAW-1:0] next_u_rd_addr;
  logic        [   PES-1:0][ CBIN_W-1:0] next_u_rd_bin;
  logic        [   PES-1:0]              next_u_wr_en;
  logic        [   PES-1:0][TST_UAW-1:0] next_u_wr_addr;
  ib_u_t       [   PES-1:0]              next_u_wr_data;
  logic        [CHAINS-1:0]              next_retire;
  logic        [CHAINS-1:0][ CBIN_W-1:0] next_retire_bin;
  logic                                  next_sweep;
  logic                                  next_clear;
  logic                                  next_idle = 1'b1;

  task automatic clear_pulses();
    next_adm_valid = '0;
    next_d_rd_en   = '0;
    next_d_wr_en   = '0;
    next_u_rd_en   = '0;
    next_u_wr_en   = '0;
    next_retire    = '0;
    next_sweep     = 1'b0;
    next_clear     = 1'b0;
    for (int pe = 0; pe < PES; pe++) begin
      next_d_rd_addr[pe] = TST_DAW'($urandom);
      next_u_rd_addr[pe] = TST_UAW'($urandom);
      next_u_rd_bin[pe]  = CBIN_W'($urandom);
      next_d_wr_addr[pe] = TST_DAW'($urandom);
      next_u_wr_addr[pe] = TST_UAW'($urandom);
    end
  endtask

  task automatic drive_ports();
    sgr_tst_adm_valid  <= next_adm_valid;
    sgr_tst_adm_req    <= next_adm_req;
    sgr_tst_d_rd_en    <= next_d_rd_en;
    sgr_tst_d_rd_addr  <= next_d_rd_addr;
    sgr_tst_d_wr_en    <= next_d_wr_en;
    sgr_tst_d_wr_addr  <= next_d_wr_addr;
    sgr_tst_d_wr_data  <= next_d_wr_data;
    sgr_tst_u_rd_en    <= next_u_rd_en;
    sgr_tst_u_rd_addr  <= next_u_rd_addr;
    sgr_tst_u_rd_bin   <= next_u_rd_bin;
    sgr_tst_u_wr_en    <= next_u_wr_en;
    sgr_tst_u_wr_addr  <= next_u_wr_addr;
    sgr_tst_u_wr_data  <= next_u_wr_data;
    sgr_tst_retire     <= next_retire;
    sgr_tst_retire_bin <= next_retire_bin;
    sgr_tst_sweep      <= next_sweep;
    ctrl_dp_clear      <= next_clear;
    sgr_tst_idle       <= next_idle;
  endtask

  task automatic run_token(input string token);
    int a, b, c, d;
    logic [127:0] value;
    logic [127:0] other;
    if ($sscanf(token, "adm:%d:%d:%h:%h:%d:%d", a, b, value, other, c, d) == 6) begin
      next_adm_valid[a]      = 1'b1;
      next_adm_req[a].bin    = CBIN_W'(b);
      next_adm_req[a].energy = NRG_W'(value);
      next_adm_req[a].lambda = LAMBDA_W'(other);
      adm_queue.push_back('{due: clock_index + TST_ADM_LAT, chain: a, shift: c, exp: d});
    end else if ($sscanf(token, "dr:%d:%d:%h", a, b, value) == 3) begin
      next_d_rd_en[a]   = 1'b1;
      next_d_rd_addr[a] = TST_DAW'(b);
      rd_queue.push_back('{due: clock_index + TST_RD_LAT, pe: a, is_u: 1'b0, value: value});
    end else if ($sscanf(token, "ur:%d:%d:%d:%h", a, b, c, value) == 4) begin
      next_u_rd_en[a]   = 1'b1;
      next_u_rd_addr[a] = TST_UAW'(b);
      next_u_rd_bin[a]  = CBIN_W'(c);
      rd_queue.push_back('{due: clock_index + TST_RD_LAT, pe: a, is_u: 1'b1, value: value});
    end else if ($sscanf(token, "dw:%d:%d:%h", a, b, value) == 3) begin
      next_d_wr_en[a]   = 1'b1;
      next_d_wr_addr[a] = TST_DAW'(b);
      next_d_wr_data[a] = $bits(ib_dq_t)'(value);
    end else if ($sscanf(token, "uw:%d:%d:%h", a, b, value) == 3) begin
      next_u_wr_en[a]   = 1'b1;
      next_u_wr_addr[a] = TST_UAW'(b);
      next_u_wr_data[a] = $bits(ib_u_t)'(value);
    end else if ($sscanf(token, "ret:%d:%d", a, b) == 2) begin
      next_retire[a]     = 1'b1;
      next_retire_bin[a] = CBIN_W'(b);
    end else if ($sscanf(token, "idle:%d", a) == 1) begin
      next_idle = 1'(a);
    end else if ($sscanf(token, "tbl:%d:%h:%d:%h", a, value, c, other) == 4) begin
      if (tables_open != 0) begin
        fail("table access started while another is open");
      end
      fork
        tbl_access(1'(a), TBL_AW'(value), 1'(c), TBL_DW'(other));
      join_none
    end else if (token == "sweep") begin
      next_sweep = 1'b1;
    end else if (token == "clear") begin
      next_clear = 1'b1;
    end else begin
      fail({"unknown token ", token});
    end
  endtask

  task automatic run_commands();
    int fd;
    string line;
    string tokens[$];
    int a, b, c, d;
    logic [127:0] value;
    fd = $fopen({build, "/cmd.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no cmd.txt");
      $finish;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      split(line, tokens);
      if (tokens.size() == 0) begin
        continue;
      end
      if (tokens[0] == "M") begin
        void'($sscanf(line, "M %d %d %d %d", a, b, c, d));
        ctrl_mode[a].n_elem <= NCNT_W'(b);
        ctrl_mode[a].k_log2 <= KLOG_W'(c);
        ctrl_mode[a].train_en <= 1'(d);
      end else if (tokens[0] == "G") begin
        void'($sscanf(line, "G %d", a));
        sgr_tst_gen <= 1'(a);
      end else if (tokens[0] == "P") begin
        void'($sscanf(line, "P %d %d %d %h", a, b, c, value));
        poke(a, b, c, SGR_D_W'(value));
      end else begin
        clear_pulses();
        for (int i = 1; i < tokens.size(); i++) begin
          run_token(tokens[i]);
        end
        drive_ports();
        @(posedge clk);
        check_due();
        clock_index++;
      end
    end
    $fclose(fd);
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    for (int gen = 0; gen < 2; gen++) begin
      ctrl_mode[gen] = '0;
      ctrl_mode[gen].n_elem = NCNT_W'(4);
      ctrl_mode[gen].k_log2 = KLOG_W'(4);
      ctrl_mode[gen].train_en = 1'b1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_commands();
    repeat (20) @(posedge clk);

    if (adm_queue.size() != 0 || rd_queue.size() != 0 || tables_open != 0) begin
      fail($sformatf(
           "%0d answers, %0d reads and %0d table accesses left over",
           adm_queue.size(),
           rd_queue.size(),
           tables_open
           ));
    end
    $display("%0d admissions, %0d reads, %0d table accesses (%0d refused) checked", adm_checked,
             reads_checked, tables_checked, tables_refused);
    if (errors == 0 && adm_checked + reads_checked + tables_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
