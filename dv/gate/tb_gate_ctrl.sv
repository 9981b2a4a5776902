// Netlist of ib_ctrl started from X: every output must be known once reset is applied.
`timescale 1ns / 1ps

`define IB_KNOWN(sig)                                                   \
  if ($isunknown(sig)) begin                                            \
    errors++;                                                           \
    if (errors <= 20) $display("%0t: %s is %b", $time, `"sig`", sig);   \
  end

module tb_gate_ctrl;
  import ib_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 200;
  localparam logic [15:0] LAST_OFFSET = 16'h0FC;
  localparam logic [31:0] ID_VALUE = 32'h4942_4D56;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] LAMBDA_RESET = 32'h0000_FF00;
  localparam logic [31:0] EPS_RESET = 32'h0000_0010;
  localparam logic [31:0] S_FLOOR_RESET = 32'h0000_0001;

  logic clk = 1'b0;
  logic rst_n;
  logic checking = 1'b0;
  int errors = 0;
  int reads = 0;

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [15:0] apb_paddr;
  logic [2:0] apb_pprot;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // UNIT INPUTS
  logic ing_ctrl_mode_ack;
  logic ing_ctrl_commit_ack;
  logic ing_ctrl_gen;
  logic ing_ctrl_locked;
  logic ing_ctrl_sync_err;
  logic ing_ctrl_frame;
  ib_tbl_rsp_t afb_ctrl_tbl_rsp;
  ib_tbl_rsp_t sfb_ctrl_tbl_rsp;
  ib_tbl_rsp_t cal_ctrl_tbl_rsp;
  ib_tbl_rsp_t wst_ctrl_tbl_rsp;
  ib_tbl_rsp_t tst_ctrl_tbl_rsp;
  ib_tbl_rsp_t stg_ctrl_tbl_rsp;
  logic [BEAM_MAX-1:0] wst_ctrl_ready;
  logic [BEAM_MAX-1:0] wst_ctrl_valid;
  logic [BEAM_MAX-1:0] wst_ctrl_gen;
  logic wst_ctrl_layout_ready;
  logic wst_ctrl_commit_seen;
  logic [BEAM_MAX-1:0] wst_ctrl_locked;
  logic wst_ctrl_slv_busy;
  logic egr_ctrl_quiet;
  logic egr_ctrl_sof;
  logic egr_ctrl_gen;
  logic [LANES-1:0] egr_ctrl_drop;
  logic trn_ctrl_skip;
  logic trn_ctrl_busy;
  logic sgr_tst_idle;
  logic [CHAINS-1:0] sgr_ctrl_row;
  logic trn_ctrl_boundary;
  logic slv_ctrl_busy;
  logic slv_ctrl_done;
  logic slv_ctrl_scan_busy;
  logic slv_ctrl_scan_done;
  logic slv_ctrl_held;
  logic scn_ctrl_busy;
  logic scn_ctrl_done;
  logic scn_ctrl_error;
  logic dmp_ctrl_wdump_busy;
  logic dmp_ctrl_wdump_done;
  logic dmp_ctrl_sdump_busy;
  logic dmp_ctrl_sdump_done;
  logic dmp_ctrl_dump_error;
  logic axw_ctrl_idle;
  logic axw_ctrl_error;
  logic axw_ctrl_error_irq;

  // UNIT OUTPUTS
  ib_mode_t [1:0] ctrl_mode;
  logic ctrl_dp_hold;
  logic ctrl_dp_clear;
  logic ctrl_ing_mode_req;
  logic ctrl_ing_commit_req;
  ib_tbl_req_t ctrl_tbl_req;
  logic ctrl_wst_prepare;
  logic ctrl_wst_commit;
  logic [BEAM_MAX-1:0] ctrl_wst_commit_mask;
  ib_mode_t ctrl_wst_layout;
  logic [BEAM_MAX-1:0] ctrl_wst_freeze;
  logic [BEAM_MAX-1:0] ctrl_wst_override;
  logic ctrl_wst_abort;
  logic ctrl_wst_first_new;
  logic ctrl_trn_enable;
  logic [LAMBDA_W-1:0] ctrl_sgr_lambda;
  logic [UPD_W-1:0] ctrl_trn_period;
  logic ctrl_trn_take;
  logic ctrl_slv_start;
  logic [BEAM_MAX-1:0] ctrl_slv_beams;
  logic ctrl_slv_abort;
  logic [EPS_W-1:0] ctrl_slv_eps;
  logic [FLOOR_W-1:0] ctrl_slv_floor;
  logic [FCFS_W-1:0] ctrl_stg_fc_fs;
  logic ctrl_stg_take;
  logic ctrl_slv_scan_start;
  logic [DIR_W-1:0] ctrl_slv_scan_last_dir;
  logic ctrl_slv_scan_stop;
  logic ctrl_slv_hold;
  logic ctrl_slv_gen;
  logic ctrl_scn_start;
  ib_scn_cfg_t ctrl_scn_cfg;
  logic ctrl_dmp_wdump_start;
  logic [JOB_AW-1:0] ctrl_dmp_wdump_base;
  logic ctrl_dmp_sdump_start;
  logic [JOB_AW-1:0] ctrl_dmp_sdump_base;
  ib_mode_t ctrl_dmp_mode;
  logic ctrl_job_clear;
  logic ctrl_axw_error_clear;
  logic irq;

  always #(PERIOD / 2) clk = ~clk;

  ib_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pprot(apb_pprot),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .ctrl_mode(ctrl_mode),
      .ctrl_dp_hold(ctrl_dp_hold),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_ing_mode_req(ctrl_ing_mode_req),
      .ctrl_ing_commit_req(ctrl_ing_commit_req),
      .ing_ctrl_mode_ack(ing_ctrl_mode_ack),
      .ing_ctrl_commit_ack(ing_ctrl_commit_ack),
      .ing_ctrl_gen(ing_ctrl_gen),
      .ing_ctrl_locked(ing_ctrl_locked),
      .ing_ctrl_sync_err(ing_ctrl_sync_err),
      .ing_ctrl_frame(ing_ctrl_frame),
      .ctrl_tbl_req(ctrl_tbl_req),
      .afb_ctrl_tbl_rsp(afb_ctrl_tbl_rsp),
      .sfb_ctrl_tbl_rsp(sfb_ctrl_tbl_rsp),
      .cal_ctrl_tbl_rsp(cal_ctrl_tbl_rsp),
      .wst_ctrl_tbl_rsp(wst_ctrl_tbl_rsp),
      .tst_ctrl_tbl_rsp(tst_ctrl_tbl_rsp),
      .stg_ctrl_tbl_rsp(stg_ctrl_tbl_rsp),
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
      .egr_ctrl_quiet(egr_ctrl_quiet),
      .egr_ctrl_sof(egr_ctrl_sof),
      .egr_ctrl_gen(egr_ctrl_gen),
      .egr_ctrl_drop(egr_ctrl_drop),
      .ctrl_trn_enable(ctrl_trn_enable),
      .ctrl_sgr_lambda(ctrl_sgr_lambda),
      .trn_ctrl_skip(trn_ctrl_skip),
      .trn_ctrl_busy(trn_ctrl_busy),
      .sgr_tst_idle(sgr_tst_idle),
      .sgr_ctrl_row(sgr_ctrl_row),
      .ctrl_trn_period(ctrl_trn_period),
      .trn_ctrl_boundary(trn_ctrl_boundary),
      .ctrl_trn_take(ctrl_trn_take),
      .ctrl_slv_start(ctrl_slv_start),
      .ctrl_slv_beams(ctrl_slv_beams),
      .ctrl_slv_abort(ctrl_slv_abort),
      .ctrl_slv_eps(ctrl_slv_eps),
      .ctrl_slv_floor(ctrl_slv_floor),
      .slv_ctrl_busy(slv_ctrl_busy),
      .slv_ctrl_done(slv_ctrl_done),
      .ctrl_stg_fc_fs(ctrl_stg_fc_fs),
      .ctrl_stg_take(ctrl_stg_take),
      .ctrl_slv_scan_start(ctrl_slv_scan_start),
      .ctrl_slv_scan_last_dir(ctrl_slv_scan_last_dir),
      .ctrl_slv_scan_stop(ctrl_slv_scan_stop),
      .ctrl_slv_hold(ctrl_slv_hold),
      .ctrl_slv_gen(ctrl_slv_gen),
      .slv_ctrl_scan_busy(slv_ctrl_scan_busy),
      .slv_ctrl_scan_done(slv_ctrl_scan_done),
      .slv_ctrl_held(slv_ctrl_held),
      .ctrl_scn_start(ctrl_scn_start),
      .ctrl_scn_cfg(ctrl_scn_cfg),
      .scn_ctrl_busy(scn_ctrl_busy),
      .scn_ctrl_done(scn_ctrl_done),
      .scn_ctrl_error(scn_ctrl_error),
      .ctrl_dmp_wdump_start(ctrl_dmp_wdump_start),
      .ctrl_dmp_wdump_base(ctrl_dmp_wdump_base),
      .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
      .ctrl_dmp_sdump_base(ctrl_dmp_sdump_base),
      .ctrl_dmp_mode(ctrl_dmp_mode),
      .dmp_ctrl_wdump_busy(dmp_ctrl_wdump_busy),
      .dmp_ctrl_wdump_done(dmp_ctrl_wdump_done),
      .dmp_ctrl_sdump_busy(dmp_ctrl_sdump_busy),
      .dmp_ctrl_sdump_done(dmp_ctrl_sdump_done),
      .dmp_ctrl_dump_error(dmp_ctrl_dump_error),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_axw_error_clear(ctrl_axw_error_clear),
      .axw_ctrl_idle(axw_ctrl_idle),
      .axw_ctrl_error(axw_ctrl_error),
      .axw_ctrl_error_irq(axw_ctrl_error_irq),
      .irq(irq)
  );

  // INPUT DRIVE
  // Idle is what the other units show while they are in reset themselves.
  task automatic drive_inputs(input logic unknown);
    logic low;
    logic high;
    low = unknown ? 1'bx : 1'b0;
    high = unknown ? 1'bx : 1'b1;
    apb_psel = low;
    apb_penable = low;
    apb_pwrite = low;
    apb_paddr = {16{low}};
    apb_pprot = {3{low}};
    apb_pwdata = {32{low}};
    apb_pstrb = {4{low}};
    ing_ctrl_mode_ack = low;
    ing_ctrl_commit_ack = low;
    ing_ctrl_gen = low;
    ing_ctrl_locked = low;
    ing_ctrl_sync_err = low;
    ing_ctrl_frame = low;
    afb_ctrl_tbl_rsp = {$bits(ib_tbl_rsp_t) {low}};
    sfb_ctrl_tbl_rsp = {$bits(ib_tbl_rsp_t) {low}};
    cal_ctrl_tbl_rsp = {$bits(ib_tbl_rsp_t) {low}};
    wst_ctrl_tbl_rsp = {$bits(ib_tbl_rsp_t) {low}};
    tst_ctrl_tbl_rsp = {$bits(ib_tbl_rsp_t) {low}};
    stg_ctrl_tbl_rsp = {$bits(ib_tbl_rsp_t) {low}};
    wst_ctrl_ready = {BEAM_MAX{low}};
    wst_ctrl_valid = {BEAM_MAX{low}};
    wst_ctrl_gen = {BEAM_MAX{low}};
    wst_ctrl_layout_ready = high;
    wst_ctrl_commit_seen = low;
    wst_ctrl_locked = {BEAM_MAX{low}};
    wst_ctrl_slv_busy = low;
    egr_ctrl_quiet = high;
    egr_ctrl_sof = low;
    egr_ctrl_gen = low;
    egr_ctrl_drop = {LANES{low}};
    trn_ctrl_skip = low;
    trn_ctrl_busy = low;
    sgr_tst_idle = high;
    sgr_ctrl_row = {CHAINS{low}};
    trn_ctrl_boundary = low;
    slv_ctrl_busy = low;
    slv_ctrl_done = low;
    slv_ctrl_scan_busy = low;
    slv_ctrl_scan_done = low;
    slv_ctrl_held = low;
    scn_ctrl_busy = low;
    scn_ctrl_done = low;
    scn_ctrl_error = low;
    dmp_ctrl_wdump_busy = low;
    dmp_ctrl_wdump_done = low;
    dmp_ctrl_sdump_busy = low;
    dmp_ctrl_sdump_done = low;
    dmp_ctrl_dump_error = low;
    axw_ctrl_idle = high;
    axw_ctrl_error = low;
    axw_ctrl_error_irq = low;
  endtask

  // OUTPUT CHECK
  // Outputs are sampled at the falling edge, half a clock after the flops move.
  always @(negedge clk) begin
    if (checking) begin
      `IB_KNOWN(apb_prdata)
      `IB_KNOWN(apb_pready)
      `IB_KNOWN(apb_pslverr)
      `IB_KNOWN(ctrl_mode)
      `IB_KNOWN(ctrl_dp_hold)
      `IB_KNOWN(ctrl_dp_clear)
      `IB_KNOWN(ctrl_ing_mode_req)
      `IB_KNOWN(ctrl_ing_commit_req)
      `IB_KNOWN(ctrl_tbl_req)
      `IB_KNOWN(ctrl_wst_prepare)
      `IB_KNOWN(ctrl_wst_commit)
      `IB_KNOWN(ctrl_wst_commit_mask)
      `IB_KNOWN(ctrl_wst_layout)
      `IB_KNOWN(ctrl_wst_freeze)
      `IB_KNOWN(ctrl_wst_override)
      `IB_KNOWN(ctrl_wst_abort)
      `IB_KNOWN(ctrl_wst_first_new)
      `IB_KNOWN(ctrl_trn_enable)
      `IB_KNOWN(ctrl_sgr_lambda)
      `IB_KNOWN(ctrl_trn_period)
      `IB_KNOWN(ctrl_trn_take)
      `IB_KNOWN(ctrl_slv_start)
      `IB_KNOWN(ctrl_slv_beams)
      `IB_KNOWN(ctrl_slv_abort)
      `IB_KNOWN(ctrl_slv_eps)
      `IB_KNOWN(ctrl_slv_floor)
      `IB_KNOWN(ctrl_stg_fc_fs)
      `IB_KNOWN(ctrl_stg_take)
      `IB_KNOWN(ctrl_slv_scan_start)
      `IB_KNOWN(ctrl_slv_scan_last_dir)
      `IB_KNOWN(ctrl_slv_scan_stop)
      `IB_KNOWN(ctrl_slv_hold)
      `IB_KNOWN(ctrl_slv_gen)
      `IB_KNOWN(ctrl_scn_start)
      `IB_KNOWN(ctrl_scn_cfg)
      `IB_KNOWN(ctrl_dmp_wdump_start)
      `IB_KNOWN(ctrl_dmp_wdump_base)
      `IB_KNOWN(ctrl_dmp_sdump_start)
      `IB_KNOWN(ctrl_dmp_sdump_base)
      `IB_KNOWN(ctrl_dmp_mode)
      `IB_KNOWN(ctrl_job_clear)
      `IB_KNOWN(ctrl_axw_error_clear)
      `IB_KNOWN(irq)
    end
  end

  // APB READ
  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = address;
    apb_pstrb = 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    while (!apb_pready) @(posedge clk);
    data = apb_prdata;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    reads++;
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] value,
                             input string name);
    logic [31:0] data;
    apb_read(address, data);
    if (data !== value) begin
      errors++;
      $display("%0t: %s read %h, expected %h", $time, name, data, value);
    end
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] data;

    // Every flop of the netlist starts at X, and so do the inputs and reset.
    rst_n = 1'bx;
    drive_inputs(1'b1);
    repeat (4) @(negedge clk);

    // Reset with unknown inputs, then with the idle inputs of a block in reset
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    drive_inputs(1'b0);
    #(PERIOD / 4);
    checking = 1'b1;
    repeat (RESET_CLOCKS) @(negedge clk);

    rst_n = 1'b1;
    repeat (IDLE_CLOCKS) @(negedge clk);

    // Every register offset, then the reset values that mark a live netlist
    for (int offset = 0; offset <= int'(LAST_OFFSET); offset += 4) apb_read(16'(offset), data);
    expect_read(16'h000, ID_VALUE, "ID");
    expect_read(16'h004, VERSION_VALUE, "VERSION");
    expect_read(16'h084, LAMBDA_RESET, "LAMBDA");
    expect_read(16'h088, EPS_RESET, "EPS");
    expect_read(16'h08C, S_FLOOR_RESET, "S_FLOOR");
    repeat (IDLE_CLOCKS) @(negedge clk);

    $display("ib_ctrl netlist: %0d reads, %0d unknown or wrong outputs", reads, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
