// Table port, latency and lane checks for ib_cal.
module ib_cal_chk
  import ib_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ctrl_dp_clear,
    input logic                 fft_cal_valid,
    input logic                 tbl_go_q,
    input logic                 tbl_access,
    input logic                 tbl_conflict,
    input logic                 tbl_bank_q,
    input logic                 dp_bank,
    input logic                 tbl_ack,
    input logic                 tbl_err,
    input logic                 cal_ctn_valid,
    input logic     [LANES-1:0] cal_ctn_lane_en,
    input ib_pair_t [LANES-1:0] cal_ctn_data
);

  localparam int unsigned CAL_LAT = 5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // TABLE PORT
  a_tbl_ack_time :
  assert property (tbl_go_q |-> ##2 tbl_ack);
  a_tbl_ack_pulse :
  assert property (tbl_ack |=> !tbl_ack);
  a_tbl_no_collision :
  assert property (tbl_access && fft_cal_valid |-> tbl_bank_q != dp_bank);
  a_tbl_err_cause :
  assert property (tbl_go_q && !tbl_conflict |-> ##2 !tbl_err);

  // DATAPATH
  a_fixed_latency :
  assert property (
      fft_cal_valid && !ctrl_dp_clear ##1 !ctrl_dp_clear [* CAL_LAT - 1] |=> cal_ctn_valid);
  a_no_spurious :
  assert property (cal_ctn_valid |-> $past(fft_cal_valid, CAL_LAT));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_idle_lane_zero :
    assert property (cal_ctn_valid && !cal_ctn_lane_en[lane] |-> cal_ctn_data[lane] == '0);
  end

endmodule

bind ib_cal ib_cal_chk u_ib_cal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .fft_cal_valid(fft_cal_valid),
    .tbl_go_q(tbl_go_q),
    .tbl_access(tbl_access),
    .tbl_conflict(tbl_conflict),
    .tbl_bank_q(tbl_bank_q),
    .dp_bank(dp_bank),
    .tbl_ack(cal_ctrl_tbl_rsp.ack),
    .tbl_err(cal_ctrl_tbl_rsp.err),
    .cal_ctn_valid(cal_ctn_valid),
    .cal_ctn_lane_en(cal_ctn_blk.lane_en),
    .cal_ctn_data(cal_ctn_data)
);
