// Fixed answer latency of the steering generator.
module ib_stg_fv
  import ib_pkg::*;
(
    input logic clk,

    // FREE CHOICES
    input logic signed [FCFS_W-1:0] free_fc_fs,
    input logic                     free_take,
    input ib_tbl_req_t              free_tbl_req,
    input logic                     free_req_valid,
    input ib_stg_req_t              free_req
);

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

  // GENERATOR
  logic stg_slv_valid;
  // verilator lint_off UNUSEDSIGNAL
  ib_tbl_rsp_t stg_ctrl_tbl_rsp;
  ib_stg_t [CHAINS-1:0] stg_slv_a;
  // verilator lint_on UNUSEDSIGNAL

  ib_stg u_stg (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_stg_fc_fs(free_fc_fs),
      .ctrl_stg_take(free_take),
      .ctrl_tbl_req(free_tbl_req),
      .stg_ctrl_tbl_rsp(stg_ctrl_tbl_rsp),
      .slv_stg_req_valid(free_req_valid),
      .slv_stg_req(free_req),
      .stg_slv_valid(stg_slv_valid),
      .stg_slv_a(stg_slv_a)
  );

  // REQUEST HISTORY
  logic [STG_LAT-1:0] asked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_q <= '0;
    end else begin
      asked_q <= {asked_q[STG_LAT-2:0], free_req_valid};
    end
  end

  // ANSWER LATENCY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_answer : assert (stg_slv_valid == asked_q[STG_LAT-1]);
      a_pipeline : assert (u_stg.valid_q == asked_q);
    end
  end

endmodule
