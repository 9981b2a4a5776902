// Self-checking testbench for the training PE reciprocal unit.
module tb_rcp;
  import ib_pkg::*;
  import ib_sgr_pkg::*;

  localparam int unsigned LATENCY = RCP_LAT;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam longint unsigned TOP = 64'd1 << (PF_M_W - 1);
  localparam longint unsigned SPAN = 64'd1 << (PF_M_W - 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  ib_sgr_pf_t in_value;
  logic out_valid;
  ib_sgr_pf_t out_value;

  always #1 clk = !clk;

  ib_sgr_rcp u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_value(in_value),
      .out_valid(out_valid),
      .out_value(out_value)
  );

  // EXPECTED QUEUE
  ib_sgr_pf_t expect_queue[$];
  longint sent_cycle[$];
  longint cycle = 0;
  int errors = 0;
  longint checked = 0;
  longint unsigned sum_total = 0;
  longint unsigned sum_mixed = 0;
  bit exhaustive = 1'b0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expect_queue.size() == 0) begin
        errors++;
        if (errors <= REPORT_LIMIT) $display("unexpected output at cycle %0d", cycle);
      end else begin
        ib_sgr_pf_t want;
        longint sent;
        want = expect_queue.pop_front();
        sent = sent_cycle.pop_front();
        if (cycle - sent != LATENCY) begin
          errors++;
          if (errors <= REPORT_LIMIT) $display("latency %0d at cycle %0d", cycle - sent, cycle);
        end
        if (out_value !== want) begin
          errors++;
          if (errors <= REPORT_LIMIT) begin
            $display("mismatch at cycle %0d: got man %h exp %0d, want man %h exp %0d", cycle,
                     out_value.man, out_value.exp, want.man, want.exp);
          end
        end
        if (exhaustive) begin
          longint unsigned quotient;
          quotient  = (out_value.exp == -PFX_W'(2 * PF_M_W - 1) + PFX_W'(1))
              ? (64'd1 << PF_M_W) : 64'(out_value.man);
          sum_total = sum_total + quotient;
          sum_mixed = sum_mixed + quotient * (longint'(checked) | 64'd1);
        end
        checked++;
      end
    end
  end

  task automatic send(input ib_sgr_pf_t value, input ib_sgr_pf_t want);
    in_valid <= 1'b1;
    in_value <= value;
    expect_queue.push_back(want);
    sent_cycle.push_back(cycle + 1);
    @(posedge clk);
  endtask

  // VECTOR RUN
  task automatic run_vectors(string dir);
    int fd, count, gap;
    logic [PF_M_W-1:0] man, want_man;
    logic [PFX_W-1:0] exp, want_exp;
    ib_sgr_pf_t value, want;
    fd = $fopen({dir, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no vectors.txt in %s", dir);
      $finish;
    end
    void'($fscanf(fd, "%d", count));
    for (int index = 0; index < count; index++) begin
      if ($fscanf(fd, "%h %h %h %h", man, exp, want_man, want_exp) != 4) begin
        $display("TEST FAILED: short vector file at %0d", index);
        $finish;
      end
      value.man = man;
      value.exp = exp;
      want.man  = want_man;
      want.exp  = want_exp;
      send(value, want);
      gap = ($urandom % 8 == 0) ? $urandom % 4 : 0;
      if (gap != 0) begin
        in_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
    end
    in_valid <= 1'b0;
    $fclose(fd);
  endtask

  // EXHAUSTIVE RUN
  // Every normalized mantissa back to back at exponent 0. Each result is
  // checked against the division and the whole run against the reference
  // checksum.
  task automatic run_exhaustive(string dir);
    int fd;
    longint unsigned want_total, want_mixed;
    ib_sgr_pf_t value, want;
    longint unsigned quotient;
    fd = $fopen({dir, "/checksum.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%h %h", want_total, want_mixed) != 2) begin
      $display("TEST FAILED: no checksum.txt in %s", dir);
      $finish;
    end
    $fclose(fd);
    exhaustive = 1'b1;
    for (longint unsigned offset = 0; offset < SPAN; offset++) begin
      value.man = PF_M_W'(TOP + offset);
      value.exp = '0;
      quotient  = (64'd1 << (2 * PF_M_W - 1)) / (TOP + offset);
      if (quotient == (64'd1 << PF_M_W)) begin
        want.man = PF_M_W'(TOP);
        want.exp = PFX_W'(2 - 2 * PF_M_W);
      end else begin
        want.man = PF_M_W'(quotient);
        want.exp = PFX_W'(1 - 2 * PF_M_W);
      end
      in_valid <= 1'b1;
      in_value <= value;
      expect_queue.push_back(want);
      sent_cycle.push_back(cycle + 1);
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    if (sum_total != want_total || sum_mixed != want_mixed) begin
      errors++;
      $display("checksum %h %h, reference %h %h", sum_total, sum_mixed, want_total, want_mixed);
    end
  endtask

  initial begin
    string build;
    string mode;
    in_valid = 1'b0;
    in_value = '0;
    if (!$value$plusargs("build=%s", build)) build = ".";
    if (!$value$plusargs("test=%s", mode)) mode = "vectors";
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (mode == "exhaustive") run_exhaustive(build);
    else run_vectors(build);
    repeat (LATENCY + 4) @(posedge clk);
    if (expect_queue.size() != 0) begin
      errors++;
      $display("%0d results missing", expect_queue.size());
    end
    $display("%0d results checked", checked);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
