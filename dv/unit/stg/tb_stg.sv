// Self-checking testbench for the steering generator and its delay table.
module tb_stg;
  import ib_pkg::*;

  localparam int unsigned TBL_WAIT_MAX = 8;  // clocks the table port may take
  localparam int unsigned REPORT_LIMIT = 10;
  localparam real PI = 3.14159265358979323846;
  localparam real PART_ONE = real'(1 << STG_FRAC);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic signed [FCFS_W-1:0] fc_fs;
  logic take;
  ib_tbl_req_t tbl_req;
  ib_tbl_rsp_t tbl_rsp;
  logic req_valid;
  ib_stg_req_t req;
  logic out_valid;
  ib_stg_t [CHAINS-1:0] out_value;

  always #1 clk = !clk;

  ib_stg u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_stg_fc_fs(fc_fs),
      .ctrl_stg_take(take),
      .ctrl_tbl_req(tbl_req),
      .stg_ctrl_tbl_rsp(tbl_rsp),
      .slv_stg_req_valid(req_valid),
      .slv_stg_req(req),
      .stg_slv_valid(out_valid),
      .stg_slv_a(out_value)
  );

  // CLOCK COUNT
  longint cycle = 0;
  int errors = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // ACCURACY CASE
  typedef struct {
    longint sent;
    real re[CHAINS];
    real im[CHAINS];
  } expect_t;

  expect_t expect_queue[$];
  real phase_bound, mag_bound;
  real phase_max = 0.0;
  real mag_max = 0.0;
  longint checked = 0;
  bit check_values = 1'b0;

  always @(posedge clk) begin
    if (rst_n && out_valid && check_values) begin
      if (expect_queue.size() == 0) begin
        errors++;
        if (errors <= REPORT_LIMIT) $display("unexpected value at cycle %0d", cycle);
      end else begin
        expect_t want;
        want = expect_queue.pop_front();
        if (cycle - want.sent != STG_LAT) begin
          errors++;
          if (errors <= REPORT_LIMIT)
            $display("value %0d clocks after its request", cycle - want.sent);
        end
        for (int chain = 0; chain < CHAINS; chain++) begin
          real got_re, got_im, cross_re, cross_im, phase_err, mag_err;
          got_re = real'(out_value[chain].re) / PART_ONE;
          got_im = real'(out_value[chain].im) / PART_ONE;
          cross_re = got_re * want.re[chain] + got_im * want.im[chain];
          cross_im = got_im * want.re[chain] - got_re * want.im[chain];
          phase_err = $atan2(cross_im, cross_re);
          phase_err = phase_err < 0.0 ? -phase_err : phase_err;
          mag_err = $sqrt(got_re * got_re + got_im * got_im) - 1.0;
          mag_err = mag_err < 0.0 ? -mag_err : mag_err;
          if (phase_err > phase_max) phase_max = phase_err;
          if (mag_err > mag_max) mag_max = mag_err;
          if (phase_err > phase_bound || mag_err > mag_bound) begin
            errors++;
            if (errors <= REPORT_LIMIT) begin
              $display("chain %0d at cycle %0d: (%f, %f), want (%f, %f), phase %e mag %e", chain,
                       cycle, got_re, got_im, want.re[chain], want.im[chain], phase_err, mag_err);
            end
          end
        end
        checked++;
      end
    end
  end

  // TABLE CASE
  // An access line is followed by its steering requests, each at a clock
  // offset from the clock in which the access is first seen. The request is
  // held through the ack clock and then dropped for a clock. Each clock
  // drives req_valid once, because two nonblocking writes to it in one time
  // step across a task return lost the later one under Verilator 5.052.
  task automatic read_request(int fd, output int offset, output ib_stg_req_t request,
                              output logic [FCFS_W-1:0] fc_word, output expect_t want);
    int k_log2, bin, row, elem;
    if ($fscanf(
            fd,
            "%d %h %d %d %d %d %f %f %f %f",
            offset,
            fc_word,
            k_log2,
            bin,
            row,
            elem,
            want.re[0],
            want.im[0],
            want.re[1],
            want.im[1]
        ) != 10) begin
      $display("TEST FAILED: short steering request");
      $finish;
    end
    request.k_log2 = KLOG_W'(k_log2);
    request.bin = CBIN_W'(bin);
    request.row = DROW_W'(row);
    request.elem = ELEM_W'(elem);
  endtask

  task automatic table_access(input logic write, input logic [TBL_AW-1:0] addr,
                              input logic [TBL_DW-1:0] data, ref int offsets[$],
                              ref ib_stg_req_t request_at[$], ref logic [FCFS_W-1:0] fc_at[$],
                              ref expect_t want_at[$], output int latency, output logic got_err,
                              output logic [TBL_DW-1:0] got_data);
    logic got_ack;
    tbl_req.wr   <= write;
    tbl_req.rd   <= !write;
    tbl_req.id   <= TBL_DELAY;
    tbl_req.bank <= 1'($urandom);
    tbl_req.addr <= addr;
    tbl_req.data <= write ? data : '0;
    got_ack  = 1'b0;
    got_err  = 1'b0;
    got_data = '0;
    latency  = -1;
    for (int offset = 0; !got_ack || offsets.size() != 0; offset++) begin
      logic steer;
      if (offset != 0) begin
        @(posedge clk);
        if (!got_ack && tbl_rsp.ack) begin
          got_ack  = 1'b1;
          got_err  = tbl_rsp.err;
          got_data = tbl_rsp.data;
          latency  = offset - 1;
          tbl_req <= '0;
        end else if (!got_ack && offset > TBL_WAIT_MAX) begin
          got_ack = 1'b1;
          tbl_req <= '0;
        end
      end
      steer = offsets.size() != 0 && offsets[0] == offset;
      req_valid <= steer;
      if (steer) begin
        expect_t want;
        req   <= request_at.pop_front();
        fc_fs <= fc_at.pop_front();
        want = want_at.pop_front();
        want.sent = cycle + 1;
        expect_queue.push_back(want);
        void'(offsets.pop_front());
      end else begin
        fc_fs <= FCFS_W'($urandom);
      end
    end
    @(posedge clk);
  endtask

  // A refresh start between two accesses
  task automatic take_copy();
    req_valid <= 1'b0;
    take <= 1'b1;
    @(posedge clk);
    take <= 1'b0;
    @(posedge clk);
  endtask

  task automatic run_table(string dir);
    int fd, count, want_err, want_latency, requests;
    string op;
    logic [TBL_AW-1:0] addr;
    logic [TBL_DW-1:0] data;
    fd = $fopen({dir, "/table.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%f %f %d", phase_bound, mag_bound, count) != 3) begin
      $display("TEST FAILED: no table.txt in %s", dir);
      $finish;
    end
    check_values = 1'b1;

    for (int index = 0; index < count; index++) begin
      int offsets[$];
      ib_stg_req_t request_at[$];
      logic [FCFS_W-1:0] fc_at[$];
      expect_t want_at[$];
      int latency;
      logic got_err;
      logic [TBL_DW-1:0] got_data;

      if ($fscanf(
              fd, "%s %h %h %d %d %d", op, addr, data, want_err, want_latency, requests
          ) != 6) begin
        $display("TEST FAILED: short table script at %0d", index);
        $finish;
      end
      if (op == "T") begin
        take_copy();
        continue;
      end
      for (int item = 0; item < requests; item++) begin
        int offset;
        ib_stg_req_t request;
        logic [FCFS_W-1:0] fc_word;
        expect_t want;
        read_request(fd, offset, request, fc_word, want);
        offsets.push_back(offset);
        request_at.push_back(request);
        fc_at.push_back(fc_word);
        want_at.push_back(want);
      end

      table_access(op == "W", addr, data, offsets, request_at, fc_at, want_at, latency, got_err,
                   got_data);

      if (latency != want_latency || got_err !== 1'(want_err)
          || (op == "R" && got_data !== data) || (op == "W" && got_data !== '0)) begin
        errors++;
        if (errors <= REPORT_LIMIT) begin
          $display("%s %h: ack after %0d err %b data %h, want %0d err %0d data %h", op, addr,
                   latency, got_err, got_data, want_latency, want_err, op == "R" ? data : '0);
        end
      end
    end
    $fclose(fd);
    req_valid <= 1'b0;
    repeat (STG_LAT + 4) @(posedge clk);
    if (expect_queue.size() != 0) begin
      errors++;
      $display("%0d values missing", expect_queue.size());
    end
    $display("%0d table accesses and %0d steering values checked", count, checked);
  endtask

  task automatic run_accuracy(string dir);
    int fd, loads, count, k_log2, bin, row, elem, gap;
    logic [TBL_AW-1:0] addr;
    logic [TBL_DW-1:0] data, got_data;
    logic [FCFS_W-1:0] fc_word;
    logic got_err;
    expect_t want;
    int latency;
    int no_offsets[$];
    ib_stg_req_t no_requests[$];
    logic [FCFS_W-1:0] no_fc[$];
    expect_t no_values[$];
    fd = $fopen({dir, "/accuracy.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%f %f", phase_bound, mag_bound) != 2) begin
      $display("TEST FAILED: no accuracy.txt in %s", dir);
      $finish;
    end

    // delay table
    void'($fscanf(fd, "%d", loads));
    for (int index = 0; index < loads; index++) begin
      if ($fscanf(fd, "%h %h", addr, data) != 2) begin
        $display("TEST FAILED: short table load at %0d", index);
        $finish;
      end
      table_access(1'b1, addr, {{(TBL_DW - DELAY_W) {1'b0}}, data[DELAY_W-1:0]}, no_offsets,
                   no_requests, no_fc, no_values, latency, got_err, got_data);
      if (got_err || latency < 0) begin
        errors++;
        $display("table write %h refused or not answered", addr);
      end
    end

    // requests, from the copy of a refresh start
    take_copy();
    check_values = 1'b1;
    void'($fscanf(fd, "%d", count));
    for (int index = 0; index < count; index++) begin
      if ($fscanf(
              fd,
              "%h %d %d %d %d %d %f %f %f %f",
              fc_word,
              k_log2,
              bin,
              row,
              elem,
              gap,
              want.re[0],
              want.im[0],
              want.re[1],
              want.im[1]
          ) != 10) begin
        $display("TEST FAILED: short request list at %0d", index);
        $finish;
      end
      req_valid  <= 1'b1;
      req.k_log2 <= KLOG_W'(k_log2);
      req.bin    <= CBIN_W'(bin);
      req.row    <= DROW_W'(row);
      req.elem   <= ELEM_W'(elem);
      fc_fs      <= fc_word;
      want.sent = cycle + 1;
      expect_queue.push_back(want);
      @(posedge clk);
      if (gap != 0) begin
        req_valid <= 1'b0;
        fc_fs <= FCFS_W'($urandom);
        repeat (gap) @(posedge clk);
      end
    end
    req_valid <= 1'b0;
    $fclose(fd);
    repeat (STG_LAT + 4) @(posedge clk);
    if (expect_queue.size() != 0) begin
      errors++;
      $display("%0d values missing", expect_queue.size());
    end
    $display(
        "STG ACCURACY %0d requests: phase error max %e rad (bound %e), magnitude error max %e (bound %e)",
        checked, phase_max, phase_bound, mag_max, mag_bound);
  endtask

  initial begin
    string build;
    string mode;
    fc_fs = '0;
    take = 1'b0;
    tbl_req = '0;
    req_valid = 1'b0;
    req = '0;
    if (!$value$plusargs("build=%s", build)) build = ".";
    if (!$value$plusargs("test=%s", mode)) mode = "table";
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (mode == "accuracy") run_accuracy(build);
    else run_table(build);
    repeat (STG_LAT + 4) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
