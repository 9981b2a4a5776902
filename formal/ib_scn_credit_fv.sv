// Credit return of the scan unit against the rule the solver harness assumes.
module ib_scn_credit_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
  import ib_axw_pkg::*;
#(
    parameter int unsigned CREDIT_GAP = 4  // clocks the solver harness lets a credit be held
) (
    input logic clk,

    // FREE CHOICES
    input logic                     free_sum,
    input logic        [ DIR_W-1:0] free_last_dir,
    input logic        [JOB_AW-1:0] free_base,
    input logic                     free_valid,
    input ib_scn_res_t              free_res,
    input logic                     free_done,
    input logic                     free_error
);

  localparam int unsigned OWED_W = $clog2(SCN_CREDITS + 2);
  localparam int unsigned WAIT_W = 8;

  // RESET
  // The proof starts from this initial value, as nothing above the harness
  // can reset it.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT

  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // ONE SCAN
  // Control starts one scan of K = 16 in the first clock, and the writer
  // takes every request and beat at once.
  logic started_q;
  logic ctrl_scn_start;
  ib_scn_cfg_t ctrl_scn_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign ctrl_scn_start = rst_n && !started_q;
  assign ctrl_scn_cfg = '{
          k_log2: KLOG_W'(KLOG_MIN),
          last_dir: free_last_dir,
          sum_bins: free_sum,
          base: free_base
      };

  // SOLVER
  // Results come after the start and never beyond the credits.
  logic [OWED_W-1:0] owed_q;
  logic slv_scn_valid;
  logic scn_slv_credit;

  assign slv_scn_valid = free_valid && started_q && 32'(owed_q) < SCN_CREDITS;

  // UNIT
  logic scn_ctrl_busy;
  logic scn_ctrl_done;
  logic scn_ctrl_error;
  logic scn_dmp_req_valid;
  ib_axw_job_t scn_dmp_req;
  logic scn_dmp_data_valid;
  logic [AXI_DATA_W-1:0] scn_dmp_data;

  ib_scn u_scn (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_scn_start(ctrl_scn_start),
      .ctrl_scn_cfg(ctrl_scn_cfg),
      .ctrl_job_clear(1'b0),
      .ctrl_dp_clear(1'b0),
      .scn_ctrl_busy(scn_ctrl_busy),
      .scn_ctrl_done(scn_ctrl_done),
      .scn_ctrl_error(scn_ctrl_error),
      .slv_scn_valid(slv_scn_valid),
      .slv_scn_res(free_res),
      .scn_slv_credit(scn_slv_credit),
      .scn_dmp_req_valid(scn_dmp_req_valid),
      .dmp_scn_req_ready(1'b1),
      .scn_dmp_req(scn_dmp_req),
      .scn_dmp_data_valid(scn_dmp_data_valid),
      .dmp_scn_data_ready(1'b1),
      .scn_dmp_data(scn_dmp_data),
      .dmp_scn_done(free_done),
      .dmp_scn_error(free_error)
  );

  // CREDITS OWED
  logic [WAIT_W-1:0] credit_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(slv_scn_valid) - OWED_W'(scn_slv_credit);
    end
    if (!rst_n || scn_slv_credit || owed_q == '0) begin
      credit_wait_q <= '0;
    end else if (credit_wait_q != '1) begin
      credit_wait_q <= credit_wait_q + WAIT_W'(1);
    end
  end

  // CREDIT GAP
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_credit_gap :
      assert (owed_q == '0 || scn_slv_credit || credit_wait_q < WAIT_W'(CREDIT_GAP - 1));
    end
  end

endmodule
