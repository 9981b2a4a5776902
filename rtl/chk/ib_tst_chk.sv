// Admission, row hazard, generation and table port checks for ib_tst.
module ib_tst_chk
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    input logic        [CHAINS-1:0] adm_valid,
    input ib_adm_req_t [CHAINS-1:0] adm_req,
    input logic        [CHAINS-1:0] adm_done,

    input logic [PES-1:0]              d_rd_en,
    input logic [PES-1:0][TST_DAW-1:0] d_rd_addr,
    input logic [PES-1:0]              d_wr_en,
    input logic [PES-1:0][TST_DAW-1:0] d_wr_addr,
    input logic [PES-1:0]              u_rd_en,
    input logic [PES-1:0][ CBIN_W-1:0] u_rd_bin,
    input logic [PES-1:0]              tbl_d_rd_en,
    input logic [PES-1:0]              tbl_u_rd_en,

    input logic [CHAINS-1:0]               retire,
    input logic [CHAINS-1:0][  CBIN_W-1:0] retire_bin,
    input logic                            sweep,
    input logic                            gen,
    input logic                            idle,
    input logic [CHAINS-1:0][CBIN_MAX-1:0] swept_q,
    input logic                            fence_q,

    input ib_mode_t    [1:0] mode,
    input ib_tbl_req_t       tbl_req,
    input ib_tbl_rsp_t       tbl_rsp
);

  localparam int unsigned TBL_LAT = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ROWS IN FLIGHT
  // A bin is busy from its admission to its retire. Rows cut by a soft reset
  // are forgotten, and their retires fall inside the fence.
  logic [CHAINS-1:0][CBIN_MAX-1:0] busy_q;
  logic [CHAINS-1:0][CBIN_MAX-1:0] bin_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (ctrl_dp_clear) begin
      busy_q <= '0;
    end else begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        if (retire[chain] && !fence_q) begin
          busy_q[chain][retire_bin[chain]] <= 1'b0;
        end
        if (adm_valid[chain]) begin
          busy_q[chain][adm_req[chain].bin] <= 1'b1;
        end
      end
    end
  end

  // A bin's generation is read only while its flag is clear, which takes a
  // retire that has written it.
  always_ff @(posedge clk) begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (retire[chain] && !fence_q && !ctrl_dp_clear) begin
        bin_gen_q[chain][retire_bin[chain]] <= gen;
      end
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    a_answer_time :
    assert property (adm_valid[chain] |-> ##(TST_ADM_LAT) adm_done[chain]);
    a_answer_cause :
    assert property (adm_done[chain] |-> $past(adm_valid[chain], TST_ADM_LAT));
    a_no_row_hazard :
    assert property (disable iff (!rst_n || ctrl_dp_clear)
        adm_valid[chain] |-> !busy_q[chain][adm_req[chain].bin]);
    a_retire_admitted :
    assert property (disable iff (!rst_n || ctrl_dp_clear)
        retire[chain] && !fence_q |-> busy_q[chain][retire_bin[chain]]);
    a_admit_same_gen :
    assert property (adm_valid[chain] && !swept_q[chain][adm_req[chain].bin]
        |-> bin_gen_q[chain][adm_req[chain].bin] == gen);
    a_sweep_idle :
    assert property (sweep |-> idle);
  end

  // READS UNDER THE GENERATION OF THE STATE
  for (genvar pe = 0; pe < PES; pe++) begin : g_pe
    localparam int unsigned CHAIN = pe / CHAIN_PES;

    a_d_read_gen :
    assert property (d_rd_en[pe] && !swept_q[CHAIN][d_rd_addr[pe][TST_DAW-1:1]]
        |-> bin_gen_q[CHAIN][d_rd_addr[pe][TST_DAW-1:1]] == gen);
    a_u_read_gen :
    assert property (u_rd_en[pe] && !swept_q[CHAIN][u_rd_bin[pe]]
        |-> bin_gen_q[CHAIN][u_rd_bin[pe]] == gen);
    a_d_write_busy :
    assert property (disable iff (!rst_n || ctrl_dp_clear)
        d_wr_en[pe] && !fence_q |-> busy_q[CHAIN][d_wr_addr[pe][TST_DAW-1:1]]);
    a_tbl_d_alone :
    assert property (tbl_d_rd_en[pe] |-> !d_rd_en[pe]);
    a_tbl_u_alone :
    assert property (tbl_u_rd_en[pe] |-> !u_rd_en[pe]);
  end

  // TABLE PORT
  logic tbl_hit;

  assign tbl_hit = (tbl_req.rd || tbl_req.wr) && tbl_req.id == TBL_STATE;

  a_tbl_ack_time :
  assert property (tbl_hit && !$past(tbl_hit) |-> ##(TBL_LAT) tbl_rsp.ack);
  a_tbl_ack_cause :
  assert property (tbl_rsp.ack |-> $past(tbl_hit && !$past(tbl_hit), TBL_LAT));
  a_tbl_ack_pulse :
  assert property (tbl_rsp.ack |=> !tbl_rsp.ack);
  a_tbl_err_with_ack :
  assert property (tbl_rsp.err |-> tbl_rsp.ack);
  a_tbl_err_zero :
  assert property (tbl_rsp.err |-> tbl_rsp.data == '0);
  a_tbl_write_err :
  assert property (tbl_hit && !$past(tbl_hit) && tbl_req.wr |-> ##(TBL_LAT) tbl_rsp.err);

  // MODES WITHOUT TRAINING
  logic store_train;

  assign store_train = mode[gen].train_en;

  a_tbl_untrained_zero :
  assert property (tbl_hit && !$past(tbl_hit) && !store_train |-> ##(TBL_LAT) tbl_rsp.data == '0);
  a_tbl_untrained_no_read :
  assert property ((tbl_d_rd_en != '0) || (tbl_u_rd_en != '0) |-> $past(store_train, 2));

endmodule

bind ib_tst ib_tst_chk u_ib_tst_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .adm_valid(sgr_tst_adm_valid),
    .adm_req(sgr_tst_adm_req),
    .adm_done(adm_done),
    .d_rd_en(sgr_tst_d_rd_en),
    .d_rd_addr(sgr_tst_d_rd_addr),
    .d_wr_en(sgr_tst_d_wr_en),
    .d_wr_addr(sgr_tst_d_wr_addr),
    .u_rd_en(sgr_tst_u_rd_en),
    .u_rd_bin(sgr_tst_u_rd_bin),
    .tbl_d_rd_en(tbl_d_rd_en),
    .tbl_u_rd_en(tbl_u_rd_en),
    .retire(sgr_tst_retire),
    .retire_bin(sgr_tst_retire_bin),
    .sweep(sgr_tst_sweep),
    .gen(sgr_tst_gen),
    .idle(sgr_tst_idle),
    .swept_q(swept_q),
    .fence_q(fence_q),
    .mode(ctrl_mode),
    .tbl_req(ctrl_tbl_req),
    .tbl_rsp(tst_ctrl_tbl_rsp)
);
