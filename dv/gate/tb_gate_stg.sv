// Netlist of ib_stg started from X: every control output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_stg;
  import ib_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 100;
  localparam int unsigned ELEMENTS = 4;
  localparam int unsigned K_LOG2 = 4;
  localparam int unsigned LOCAL_BINS = (1 << K_LOG2) / CHAINS;
  localparam int unsigned BEAM_ROW = 0;
  localparam int unsigned SCAN_ROW = BEAM_MAX + 5;
  localparam logic [FCFS_W-1:0] FC_FS = 32'h0040_0000;  // 0.25

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;

  logic [FCFS_W-1:0] ctrl_stg_fc_fs;
  logic ctrl_stg_take;
  ib_tbl_req_t ctrl_tbl_req;
  ib_tbl_rsp_t stg_ctrl_tbl_rsp;
  logic slv_stg_req_valid;
  ib_stg_req_t slv_stg_req;
  logic stg_slv_valid;
  ib_stg_t [CHAINS-1:0] stg_slv_a;

  always #(PERIOD / 2) clk = ~clk;

  ib_stg u_stg (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_stg_fc_fs(ctrl_stg_fc_fs),
      .ctrl_stg_take(ctrl_stg_take),
      .ctrl_tbl_req(ctrl_tbl_req),
      .stg_ctrl_tbl_rsp(stg_ctrl_tbl_rsp),
      .slv_stg_req_valid(slv_stg_req_valid),
      .slv_stg_req(slv_stg_req),
      .stg_slv_valid(stg_slv_valid),
      .stg_slv_a(stg_slv_a)
  );

  // INPUT DRIVE
  // Control holds f_c/Fs at zero and no table access in reset. The solver's
  // request fields are X while slv_stg_req_valid is low.
  task automatic drive_inputs(input logic unknown);
    logic low;
    low = unknown ? 1'bx : 1'b0;
    ctrl_stg_fc_fs = {FCFS_W{low}};
    ctrl_stg_take = low;
    ctrl_tbl_req = {$bits(ib_tbl_req_t) {low}};
    slv_stg_req_valid = low;
    slv_stg_req = 'x;
  endtask

  // OUTPUT CHECK
  // Table read data is checked while its ack is high, and the steering
  // values while stg_slv_valid is high, because the delay table and the
  // pipeline hold no reset. A request must name an entry the host wrote.
  int unsigned values_out = 0;

  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(stg_ctrl_tbl_rsp.ack)
      `IB_KNOWN(stg_ctrl_tbl_rsp.err)
      `IB_KNOWN(stg_slv_valid)
      if (stg_ctrl_tbl_rsp.ack === 1'b1) begin
        `IB_KNOWN(stg_ctrl_tbl_rsp.data)
      end
      if (stg_slv_valid === 1'b1) begin
        `IB_KNOWN(stg_slv_a)
        values_out++;
      end
    end
  end

  // HOST TABLE ACCESS
  // The request is held until its answer and then dropped, as control does.
  logic [TBL_DW-1:0] table_data;
  logic table_err;

  task automatic table_access(input logic write, input int unsigned row, input int unsigned element,
                              input logic [TBL_DW-1:0] data);
    ctrl_tbl_req = '0;
    ctrl_tbl_req.wr = write;
    ctrl_tbl_req.rd = !write;
    ctrl_tbl_req.id = TBL_DELAY;
    ctrl_tbl_req.addr = TBL_AW'((row << ELEM_W) | element);
    ctrl_tbl_req.data = data;
    for (int clock = 0; clock < 20 && stg_ctrl_tbl_rsp.ack !== 1'b1; clock++) @(negedge clk);
    if (stg_ctrl_tbl_rsp.ack !== 1'b1) begin
      errors++;
      $display("%0t: table access to row %0d not answered", $time, row);
    end
    table_data = stg_ctrl_tbl_rsp.data;
    table_err = stg_ctrl_tbl_rsp.err;
    ctrl_tbl_req = '0;
    repeat (2) @(negedge clk);
  endtask

  function automatic logic [TBL_DW-1:0] delay_of(input int unsigned row,
                                                 input int unsigned element);
    return TBL_DW'(DELAY_W'(row * 7000 + element * 40000 - 50000));
  endfunction

  // SOLVER REQUESTS
  // One element of one row a clock for every local bin.
  task automatic request_row(input int unsigned row);
    for (int unsigned bin = 0; bin < LOCAL_BINS; bin++) begin
      for (int unsigned element = 0; element < ELEMENTS; element++) begin
        slv_stg_req_valid = 1'b1;
        slv_stg_req.k_log2 = KLOG_W'(K_LOG2);
        slv_stg_req.row = DROW_W'(row);
        slv_stg_req.elem = ELEM_W'(element);
        slv_stg_req.bin = CBIN_W'(bin);
        @(negedge clk);
      end
    end
    slv_stg_req_valid = 1'b0;
    slv_stg_req = 'x;
  endtask

  // SEQUENCE
  initial begin
    int unsigned expected;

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

    // Delays of one beam-set row and one scan row, one read back of each
    for (int element = 0; element < ELEMENTS; element++) begin
      table_access(1'b1, BEAM_ROW, element, delay_of(BEAM_ROW, element));
      table_access(1'b1, SCAN_ROW, element, delay_of(SCAN_ROW, element));
    end
    table_access(1'b0, BEAM_ROW, 2, '0);
    if (table_err !== 1'b0 || table_data !== delay_of(BEAM_ROW, 2)) begin
      errors++;
      $display("beam-set entry read %h err %b", table_data, table_err);
    end
    table_access(1'b0, SCAN_ROW, 1, '0);
    if (table_err !== 1'b0 || table_data !== delay_of(SCAN_ROW, 1)) begin
      errors++;
      $display("scan entry read %h err %b", table_data, table_err);
    end
    table_access(1'b0, DELAY_ROWS + 3, 0, '0);
    if (table_err !== 1'b1) begin
      errors++;
      $display("read past the last row was not refused");
    end

    // Refresh start takes the shadow, then steering for the beam-set row
    ctrl_stg_fc_fs = FC_FS;
    ctrl_stg_take  = 1'b1;
    @(negedge clk);
    ctrl_stg_take = 1'b0;
    request_row(BEAM_ROW);
    repeat (20) @(negedge clk);

    // Scan row requests hold the RAM port while a host read of a scan row
    // waits and is refused
    fork
      request_row(SCAN_ROW);
      begin
        repeat (3) @(negedge clk);
        table_access(1'b0, SCAN_ROW, 3, '0);
        if (table_err !== 1'b1) begin
          errors++;
          $display("scan row read during requests was not refused");
        end
      end
    join
    repeat (20) @(negedge clk);
    table_access(1'b0, SCAN_ROW, 3, '0);
    if (table_err !== 1'b0 || table_data !== delay_of(SCAN_ROW, 3)) begin
      errors++;
      $display("scan entry read %h err %b after the requests", table_data, table_err);
    end
    repeat (IDLE_CLOCKS) @(negedge clk);

    expected = 2 * LOCAL_BINS * ELEMENTS;
    if (values_out != expected) begin
      errors++;
      $display("%0d steering values out, expected %0d", values_out, expected);
    end
    $display("ib_stg netlist: %0d steering values, %0d unknown or wrong outputs", values_out,
             errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
