// Ibarra-MVDR top level: ingress to egress, training core, scan, dumps and control.
module ib_top
  import ib_pkg::*;
  import ib_axw_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 SLAVE
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // AXI4-STREAM INPUT LANES
    input  logic [LANES-1:0]       rx_tvalid,
    output logic [LANES-1:0]       rx_tready,
    input  logic [LANES-1:0][31:0] rx_tdata,
    input  logic [LANES-1:0]       rx_tuser,

    // AXI4-STREAM OUTPUT LANES
    output logic [LANES-1:0]       tx_tvalid,
    input  logic [LANES-1:0]       tx_tready,
    output logic [LANES-1:0][63:0] tx_tdata,
    output logic [LANES-1:0][ 7:0] tx_tkeep,
    output logic [LANES-1:0]       tx_tuser,

    // AXI4 WRITE MASTER
    output logic [  3:0] axi_awid,
    output logic [ 31:0] axi_awaddr,
    output logic [  7:0] axi_awlen,
    output logic [  2:0] axi_awsize,
    output logic [  1:0] axi_awburst,
    output logic         axi_awlock,
    output logic [  3:0] axi_awcache,
    output logic [  2:0] axi_awprot,
    output logic         axi_awvalid,
    input  logic         axi_awready,
    output logic [127:0] axi_wdata,
    output logic [ 15:0] axi_wstrb,
    output logic         axi_wlast,
    output logic         axi_wvalid,
    input  logic         axi_wready,
    input  logic [  3:0] axi_bid,
    input  logic [  1:0] axi_bresp,
    input  logic         axi_bvalid,
    output logic         axi_bready,

    output logic irq
);

  // RESET
  logic rst_sync_n;

  ib_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // CONTROL NETS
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

  logic [BEAM_MAX-1:0] wst_ctrl_ready;
  logic [BEAM_MAX-1:0] wst_ctrl_valid;
  logic [BEAM_MAX-1:0] wst_ctrl_gen;
  logic wst_ctrl_layout_ready;
  logic wst_ctrl_commit_seen;

  logic ctrl_trn_enable;
  logic [LAMBDA_W-1:0] ctrl_sgr_lambda;
  logic trn_ctrl_skip;
  logic trn_ctrl_busy;
  logic [CHAINS-1:0] sgr_ctrl_row;
  logic sgr_tst_idle;
  ib_tbl_rsp_t tst_ctrl_tbl_rsp;

  logic egr_ctrl_quiet;
  logic egr_ctrl_sof;
  logic egr_ctrl_gen;
  logic [LANES-1:0] egr_ctrl_drop;

  // DATAPATH NETS
  logic ing_afb_valid;
  ib_col_t ing_afb_col;
  ib_in_t [LANES-1:0] ing_afb_data;

  logic afb_fft_valid;
  logic afb_fft_first;
  ib_blk_t afb_fft_blk;
  ib_pair_t [LANES-1:0] afb_fft_data;

  logic [LANES-1:0] fft_cal_valid;
  logic [LANES-1:0] fft_cal_first;
  logic [LANES-1:0] fft_cal_last;
  ib_blk_t [LANES-1:0] fft_cal_blk;
  ib_pair_t [LANES-1:0] fft_cal_data;

  logic cal_ctn_valid;
  logic cal_ctn_first;
  ib_blk_t cal_ctn_blk;
  ib_pair_t [LANES-1:0] cal_ctn_data;

  logic ctn_bwe_valid;
  ib_ctb_t ctn_bwe_beat;
  ib_pair_t [LANES-1:0] ctn_bwe_data;

  // TRAINING NETS
  ib_trn_offer_t [CHAINS-1:0] trn_sgr_offer;
  logic [CHAINS-1:0] sgr_trn_take;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_trn_take_bin;
  logic [CHAINS-1:0] sgr_trn_rd_en;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_trn_rd_bin;
  logic [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem;
  ib_trn_elem_t [CHAINS-1:0] trn_sgr_rd_data;
  logic trn_sgr_gen_valid;
  logic trn_sgr_gen;
  logic [CHAINS-1:0] sgr_tst_adm_valid;
  ib_adm_req_t [CHAINS-1:0] sgr_tst_adm_req;
  ib_adm_t [CHAINS-1:0] tst_sgr_adm;
  logic [PES-1:0] sgr_tst_d_rd_en;
  logic [PES-1:0][TST_DAW-1:0] sgr_tst_d_rd_addr;
  ib_dq_t [PES-1:0] tst_sgr_d_rd_data;
  logic [PES-1:0] sgr_tst_d_wr_en;
  logic [PES-1:0][TST_DAW-1:0] sgr_tst_d_wr_addr;
  ib_dq_t [PES-1:0] sgr_tst_d_wr_data;
  logic [PES-1:0] sgr_tst_u_rd_en;
  logic [PES-1:0][TST_UAW-1:0] sgr_tst_u_rd_addr;
  logic [PES-1:0][CBIN_W-1:0] sgr_tst_u_rd_bin;
  ib_u_t [PES-1:0] tst_sgr_u_rd_data;
  logic [PES-1:0] sgr_tst_u_wr_en;
  logic [PES-1:0][TST_UAW-1:0] sgr_tst_u_wr_addr;
  ib_u_t [PES-1:0] sgr_tst_u_wr_data;
  logic [CHAINS-1:0] sgr_tst_retire;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_tst_retire_bin;
  logic sgr_tst_sweep;
  logic sgr_tst_gen;
  logic sgr_slv_settled;

  logic ctrl_wst_abort;
  logic ctrl_wst_first_new;
  logic [BEAM_MAX-1:0] wst_ctrl_locked;
  logic wst_ctrl_slv_busy;
  logic wst_slv_wr_ready;
  logic slv_wst_wr_valid;
  logic [BEAM_W-1:0] slv_wst_wr_beam;
  logic [BIN_W-1:0] slv_wst_wr_bin;
  logic [ELEM_W-1:0] slv_wst_wr_elem;
  ib_wgt_t slv_wst_wr_data;
  logic slv_wst_done;
  logic [BEAM_MAX-1:0] slv_wst_done_mask;

  logic [UPD_W-1:0] ctrl_trn_period;
  logic trn_ctrl_boundary;
  logic ctrl_trn_take;
  logic trn_slv_early;
  logic slv_trn_hold;
  logic ctrl_slv_start;
  logic [BEAM_MAX-1:0] ctrl_slv_beams;
  logic ctrl_slv_abort;
  logic [EPS_W-1:0] ctrl_slv_eps;
  logic [FLOOR_W-1:0] ctrl_slv_floor;
  logic slv_ctrl_busy;
  logic slv_ctrl_done;
  logic slv_trn_mark;

  logic slv_sgr_hold;
  logic slv_sgr_back;
  logic [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail;
  ib_sgr_row_t [CHAINS-1:0] slv_sgr_row;
  ib_sgr_w_t [CHAINS-1:0] slv_sgr_weight;
  ib_sgr_x_t [CHAINS-1:0] slv_sgr_rd_data;
  ib_sgr_pf_t slv_sgr_rcp_value;
  ib_sgr_pf_t sgr_slv_rcp_value;
  logic [CHAINS-1:0] sgr_slv_take;
  logic [CHAINS-1:0] sgr_slv_rd_en;
  logic [CHAINS-1:0] sgr_slv_retire;
  logic [CHAINS-1:0][CBIN_W-1:0] sgr_slv_retire_bin;
  ib_sgr_row_t [CHAINS-1:0] sgr_slv_retire_row;
  ib_sgr_w_t [CHAINS-1:0] sgr_slv_retire_weight;
  logic [CHAINS-1:0] sgr_slv_result_valid;
  ib_sgr_x_t [CHAINS-1:0] sgr_slv_result_data;
  logic [NCNT_W-1:0] sgr_slv_n_elem;
  logic [KLOG_W-1:0] sgr_slv_k_log2;
  logic [CBIN_W-1:0] slv_tst_bin;
  logic [CHAINS-1:0][EXP_W-1:0] tst_slv_exp;
  logic [CHAINS-1:0][SGR_D_W-1:0] tst_slv_trace;

  logic [FCFS_W-1:0] ctrl_stg_fc_fs;
  logic ctrl_stg_take;
  ib_tbl_rsp_t stg_ctrl_tbl_rsp;
  logic slv_stg_req_valid;
  ib_stg_req_t slv_stg_req;
  logic stg_slv_valid;
  ib_stg_t [CHAINS-1:0] stg_slv_a;

  // SCAN AND DUMP NETS
  logic ctrl_slv_scan_start;
  logic [DIR_W-1:0] ctrl_slv_scan_last_dir;
  logic ctrl_slv_scan_stop;
  logic ctrl_slv_hold;
  logic ctrl_slv_gen;
  logic slv_ctrl_scan_busy;
  logic slv_ctrl_scan_done;
  logic slv_ctrl_held;
  logic slv_scn_valid;
  ib_scn_res_t slv_scn_res;
  logic scn_slv_credit;

  logic ctrl_scn_start;
  ib_scn_cfg_t ctrl_scn_cfg;
  logic scn_ctrl_busy;
  logic scn_ctrl_done;
  logic scn_ctrl_error;

  logic ctrl_dmp_wdump_start;
  logic [JOB_AW-1:0] ctrl_dmp_wdump_base;
  logic ctrl_dmp_sdump_start;
  logic [JOB_AW-1:0] ctrl_dmp_sdump_base;
  ib_mode_t ctrl_dmp_mode;
  logic dmp_ctrl_wdump_busy;
  logic dmp_ctrl_wdump_done;
  logic dmp_ctrl_sdump_busy;
  logic dmp_ctrl_sdump_done;
  logic dmp_ctrl_dump_error;
  ib_tbl_rsp_t dmp_ctrl_tbl_rsp;
  ib_tbl_req_t dmp_tst_tbl_req;

  logic scn_dmp_req_valid;
  logic dmp_scn_req_ready;
  ib_axw_job_t scn_dmp_req;
  logic scn_dmp_data_valid;
  logic dmp_scn_data_ready;
  logic [AXI_DATA_W-1:0] scn_dmp_data;
  logic dmp_scn_done;
  logic dmp_scn_error;

  logic job_axw_req_valid;
  logic axw_job_req_ready;
  ib_axw_job_t job_axw_req;
  logic job_axw_data_valid;
  logic axw_job_data_ready;
  logic [AXI_DATA_W-1:0] job_axw_data;
  logic axw_job_done;
  logic axw_job_error;

  logic ctrl_job_clear;
  logic ctrl_axw_error_clear;
  logic axw_ctrl_idle;
  logic axw_ctrl_error;
  logic axw_ctrl_error_irq;

  logic bwe_wst_rd_en;
  logic [WORD_AW-1:0] bwe_wst_rd_addr;
  logic [MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam;
  ib_wgt_t [MACS-1:0] wst_bwe_rd_data;
  logic bwe_wst_frame;
  logic bwe_wst_commit;
  logic bwe_wst_mode_change;
  logic [BEAM_MAX-1:0] wst_bwe_valid;

  logic bwe_sfb_valid;
  ib_bpr_t bwe_sfb_beat;
  ib_pair_t [BEAM_MAX-1:0] bwe_sfb_data;

  logic sfb_egr_valid;
  ib_osm_t sfb_egr_beat;
  ib_out_t [BEAM_MAX-1:0] sfb_egr_data;

  // CONTROL
  ib_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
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
      .tst_ctrl_tbl_rsp(dmp_ctrl_tbl_rsp),
      .stg_ctrl_tbl_rsp(stg_ctrl_tbl_rsp),
      .ctrl_wst_abort(ctrl_wst_abort),
      .ctrl_wst_first_new(ctrl_wst_first_new),
      .wst_ctrl_locked(wst_ctrl_locked),
      .wst_ctrl_slv_busy(wst_ctrl_slv_busy),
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

  // INGRESS
  ib_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rx_tvalid(rx_tvalid),
      .rx_tready(rx_tready),
      .rx_tdata(rx_tdata),
      .rx_tuser(rx_tuser),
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
      .ing_afb_valid(ing_afb_valid),
      .ing_afb_col(ing_afb_col),
      .ing_afb_data(ing_afb_data)
  );

  // ANALYSIS FILTER BANK
  ib_afb u_afb (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_tbl_req(ctrl_tbl_req),
      .afb_ctrl_tbl_rsp(afb_ctrl_tbl_rsp),
      .ing_afb_valid(ing_afb_valid),
      .ing_afb_col(ing_afb_col),
      .ing_afb_data(ing_afb_data),
      .afb_fft_valid(afb_fft_valid),
      .afb_fft_first(afb_fft_first),
      .afb_fft_blk(afb_fft_blk),
      .afb_fft_data(afb_fft_data)
  );

  // ANALYSIS FFT, ONE PER LANE
  for (genvar lane = 0; lane < LANES; lane++) begin : g_fft
    ib_fft #(
        .INVERSE(1'b0),
        .SIDE_W ($bits(ib_blk_t))
    ) u_fft (
        .clk(clk),
        .rst_n(rst_sync_n),
        .clear(ctrl_dp_clear),
        .in_valid(afb_fft_valid),
        .in_first(afb_fft_first),
        .in_k_log2(ctrl_mode[afb_fft_blk.tag.gen].k_log2),
        .in_data(afb_fft_data[lane]),
        .in_side(afb_fft_blk),
        .out_valid(fft_cal_valid[lane]),
        .out_first(fft_cal_first[lane]),
        .out_last(fft_cal_last[lane]),
        .out_data(fft_cal_data[lane]),
        .out_side(fft_cal_blk[lane])
    );
  end

  // CALIBRATION
  ib_cal u_cal (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_tbl_req(ctrl_tbl_req),
      .cal_ctrl_tbl_rsp(cal_ctrl_tbl_rsp),
      .fft_cal_valid(fft_cal_valid[0]),
      .fft_cal_first(fft_cal_first[0]),
      .fft_cal_blk(fft_cal_blk[0]),
      .fft_cal_data(fft_cal_data),
      .cal_ctn_valid(cal_ctn_valid),
      .cal_ctn_first(cal_ctn_first),
      .cal_ctn_blk(cal_ctn_blk),
      .cal_ctn_data(cal_ctn_data)
  );

  // CORNER TURN
  ib_ctn u_ctn (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .cal_ctn_valid(cal_ctn_valid),
      .cal_ctn_first(cal_ctn_first),
      .cal_ctn_blk(cal_ctn_blk),
      .cal_ctn_data(cal_ctn_data),
      .ctn_bwe_valid(ctn_bwe_valid),
      .ctn_bwe_beat(ctn_bwe_beat),
      .ctn_bwe_data(ctn_bwe_data)
  );

  // TRAINING DECIMATOR
  ib_trn u_trn (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_trn_enable(ctrl_trn_enable),
      .ctrl_trn_period(ctrl_trn_period),
      .slv_trn_hold(slv_trn_hold),
      .slv_trn_mark(slv_trn_mark),
      .cal_ctn_valid(cal_ctn_valid),
      .cal_ctn_first(cal_ctn_first),
      .cal_ctn_blk(cal_ctn_blk),
      .cal_ctn_data(cal_ctn_data),
      .trn_sgr_offer(trn_sgr_offer),
      .sgr_trn_take(sgr_trn_take),
      .sgr_trn_take_bin(sgr_trn_take_bin),
      .sgr_trn_rd_en(sgr_trn_rd_en),
      .sgr_trn_rd_bin(sgr_trn_rd_bin),
      .sgr_trn_rd_elem(sgr_trn_rd_elem),
      .trn_sgr_rd_data(trn_sgr_rd_data),
      .trn_sgr_gen_valid(trn_sgr_gen_valid),
      .trn_sgr_gen(trn_sgr_gen),
      .trn_ctrl_skip(trn_ctrl_skip),
      .trn_ctrl_busy(trn_ctrl_busy),
      .trn_ctrl_boundary(trn_ctrl_boundary),
      .ctrl_trn_take(ctrl_trn_take),
      .trn_slv_early(trn_slv_early)
  );

  // SGR TRAINING ARRAY
  ib_sgr u_sgr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_sgr_lambda(ctrl_sgr_lambda),
      .trn_sgr_offer(trn_sgr_offer),
      .sgr_trn_take(sgr_trn_take),
      .sgr_trn_take_bin(sgr_trn_take_bin),
      .sgr_trn_rd_en(sgr_trn_rd_en),
      .sgr_trn_rd_bin(sgr_trn_rd_bin),
      .sgr_trn_rd_elem(sgr_trn_rd_elem),
      .trn_sgr_rd_data(trn_sgr_rd_data),
      .trn_sgr_gen_valid(trn_sgr_gen_valid),
      .trn_sgr_gen(trn_sgr_gen),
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
      .slv_sgr_hold(slv_sgr_hold),
      .slv_sgr_back(slv_sgr_back),
      .slv_sgr_avail(slv_sgr_avail),
      .slv_sgr_row(slv_sgr_row),
      .slv_sgr_weight(slv_sgr_weight),
      .slv_sgr_rd_data(slv_sgr_rd_data),
      .slv_sgr_rcp_value(slv_sgr_rcp_value),
      .sgr_slv_rcp_value(sgr_slv_rcp_value),
      .sgr_slv_take(sgr_slv_take),
      .sgr_slv_rd_en(sgr_slv_rd_en),
      .sgr_slv_retire(sgr_slv_retire),
      .sgr_slv_retire_bin(sgr_slv_retire_bin),
      .sgr_slv_retire_row(sgr_slv_retire_row),
      .sgr_slv_retire_weight(sgr_slv_retire_weight),
      .sgr_slv_result_valid(sgr_slv_result_valid),
      .sgr_slv_result_data(sgr_slv_result_data),
      .sgr_slv_n_elem(sgr_slv_n_elem),
      .sgr_slv_k_log2(sgr_slv_k_log2),
      .sgr_tst_idle(sgr_tst_idle),
      .sgr_slv_settled(sgr_slv_settled),
      .sgr_ctrl_row(sgr_ctrl_row)
  );

  // TRIANGULAR STATE STORE
  // The state store's table port is reached through the dump unit.
  ib_tst u_tst (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_tbl_req(dmp_tst_tbl_req),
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
      .slv_tst_bin(slv_tst_bin),
      .tst_slv_exp(tst_slv_exp),
      .tst_slv_trace(tst_slv_trace),
      .sgr_tst_gen(sgr_tst_gen),
      .sgr_tst_idle(sgr_tst_idle)
  );

  // WEIGHT STORE
  // The engine reads the flags through the store's own bank lookup, so the
  // generation output is left for testbenches.
  /* verilator lint_off PINCONNECTEMPTY */
  ib_wst u_wst (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_tbl_req(ctrl_tbl_req),
      .wst_ctrl_tbl_rsp(wst_ctrl_tbl_rsp),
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
      .slv_wst_wr_valid(slv_wst_wr_valid),
      .slv_wst_wr_beam(slv_wst_wr_beam),
      .slv_wst_wr_bin(slv_wst_wr_bin),
      .slv_wst_wr_elem(slv_wst_wr_elem),
      .slv_wst_wr_data(slv_wst_wr_data),
      .wst_slv_wr_ready(wst_slv_wr_ready),
      .slv_wst_done(slv_wst_done),
      .slv_wst_done_mask(slv_wst_done_mask),
      .bwe_wst_rd_en(bwe_wst_rd_en),
      .bwe_wst_rd_addr(bwe_wst_rd_addr),
      .bwe_wst_rd_beam(bwe_wst_rd_beam),
      .wst_bwe_rd_data(wst_bwe_rd_data),
      .bwe_wst_frame(bwe_wst_frame),
      .bwe_wst_commit(bwe_wst_commit),
      .bwe_wst_mode_change(bwe_wst_mode_change),
      .wst_bwe_gen(),
      .wst_bwe_valid(wst_bwe_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // BEAM WEIGHTING
  ib_bwe u_bwe (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctn_bwe_valid(ctn_bwe_valid),
      .ctn_bwe_beat(ctn_bwe_beat),
      .ctn_bwe_data(ctn_bwe_data),
      .bwe_wst_rd_en(bwe_wst_rd_en),
      .bwe_wst_rd_addr(bwe_wst_rd_addr),
      .bwe_wst_rd_beam(bwe_wst_rd_beam),
      .wst_bwe_rd_data(wst_bwe_rd_data),
      .bwe_wst_frame(bwe_wst_frame),
      .bwe_wst_commit(bwe_wst_commit),
      .bwe_wst_mode_change(bwe_wst_mode_change),
      .wst_bwe_valid(wst_bwe_valid),
      .bwe_sfb_valid(bwe_sfb_valid),
      .bwe_sfb_beat(bwe_sfb_beat),
      .bwe_sfb_data(bwe_sfb_data)
  );

  // SYNTHESIS FILTER BANKS
  ib_sfb u_sfb (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ctrl_tbl_req(ctrl_tbl_req),
      .sfb_ctrl_tbl_rsp(sfb_ctrl_tbl_rsp),
      .bwe_sfb_valid(bwe_sfb_valid),
      .bwe_sfb_beat(bwe_sfb_beat),
      .bwe_sfb_data(bwe_sfb_data),
      .sfb_egr_valid(sfb_egr_valid),
      .sfb_egr_beat(sfb_egr_beat),
      .sfb_egr_data(sfb_egr_data)
  );

  // WEIGHT SOLVER
  ib_slv u_slv (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_slv_start(ctrl_slv_start),
      .ctrl_slv_beams(ctrl_slv_beams),
      .ctrl_slv_abort(ctrl_slv_abort),
      .ctrl_slv_eps(ctrl_slv_eps),
      .ctrl_slv_floor(ctrl_slv_floor),
      .slv_ctrl_busy(slv_ctrl_busy),
      .slv_ctrl_done(slv_ctrl_done),
      .ctrl_slv_scan_start(ctrl_slv_scan_start),
      .ctrl_slv_scan_last_dir(ctrl_slv_scan_last_dir),
      .ctrl_slv_scan_stop(ctrl_slv_scan_stop),
      .ctrl_slv_hold(ctrl_slv_hold),
      .ctrl_slv_gen(ctrl_slv_gen),
      .slv_ctrl_scan_busy(slv_ctrl_scan_busy),
      .slv_ctrl_scan_done(slv_ctrl_scan_done),
      .slv_ctrl_held(slv_ctrl_held),
      .slv_trn_hold(slv_trn_hold),
      .slv_trn_mark(slv_trn_mark),
      .trn_slv_early(trn_slv_early),
      .trn_slv_gen_valid(trn_sgr_gen_valid),
      .trn_slv_gen(trn_sgr_gen),
      .slv_sgr_hold(slv_sgr_hold),
      .slv_sgr_back(slv_sgr_back),
      .slv_sgr_avail(slv_sgr_avail),
      .slv_sgr_row(slv_sgr_row),
      .slv_sgr_weight(slv_sgr_weight),
      .slv_sgr_rd_data(slv_sgr_rd_data),
      .slv_sgr_rcp_value(slv_sgr_rcp_value),
      .sgr_slv_rcp_value(sgr_slv_rcp_value),
      .sgr_slv_take(sgr_slv_take),
      .sgr_slv_rd_en(sgr_slv_rd_en),
      .sgr_trn_rd_elem(sgr_trn_rd_elem),
      .sgr_slv_retire(sgr_slv_retire),
      .sgr_slv_retire_bin(sgr_slv_retire_bin),
      .sgr_slv_retire_row(sgr_slv_retire_row),
      .sgr_slv_retire_weight(sgr_slv_retire_weight),
      .sgr_slv_result_valid(sgr_slv_result_valid),
      .sgr_slv_result_data(sgr_slv_result_data),
      .sgr_slv_n_elem(sgr_slv_n_elem),
      .sgr_slv_k_log2(sgr_slv_k_log2),
      .sgr_tst_idle(sgr_tst_idle),
      .sgr_tst_gen(sgr_tst_gen),
      .sgr_slv_settled(sgr_slv_settled),
      .slv_tst_bin(slv_tst_bin),
      .tst_slv_exp(tst_slv_exp),
      .tst_slv_trace(tst_slv_trace),
      .slv_stg_req_valid(slv_stg_req_valid),
      .slv_stg_req(slv_stg_req),
      .stg_slv_valid(stg_slv_valid),
      .stg_slv_a(stg_slv_a),
      .slv_wst_wr_valid(slv_wst_wr_valid),
      .slv_wst_wr_beam(slv_wst_wr_beam),
      .slv_wst_wr_bin(slv_wst_wr_bin),
      .slv_wst_wr_elem(slv_wst_wr_elem),
      .slv_wst_wr_data(slv_wst_wr_data),
      .wst_slv_wr_ready(wst_slv_wr_ready),
      .slv_wst_done(slv_wst_done),
      .slv_wst_done_mask(slv_wst_done_mask),
      .slv_scn_valid(slv_scn_valid),
      .slv_scn_res(slv_scn_res),
      .scn_slv_credit(scn_slv_credit)
  );

  // STEERING GENERATOR
  ib_stg u_stg (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_stg_fc_fs(ctrl_stg_fc_fs),
      .ctrl_stg_take(ctrl_stg_take),
      .ctrl_tbl_req(ctrl_tbl_req),
      .stg_ctrl_tbl_rsp(stg_ctrl_tbl_rsp),
      .slv_stg_req_valid(slv_stg_req_valid),
      .slv_stg_req(slv_stg_req),
      .stg_slv_valid(stg_slv_valid),
      .stg_slv_a(stg_slv_a)
  );

  // EGRESS
  ib_egress u_egress (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_dp_hold(ctrl_dp_hold),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .sfb_egr_valid(sfb_egr_valid),
      .sfb_egr_beat(sfb_egr_beat),
      .sfb_egr_data(sfb_egr_data),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_tdata(tx_tdata),
      .tx_tkeep(tx_tkeep),
      .tx_tuser(tx_tuser),
      .egr_ctrl_quiet(egr_ctrl_quiet),
      .egr_ctrl_sof(egr_ctrl_sof),
      .egr_ctrl_gen(egr_ctrl_gen),
      .egr_ctrl_drop(egr_ctrl_drop)
  );

  // SCAN UNIT
  ib_scn u_scn (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_scn_start(ctrl_scn_start),
      .ctrl_scn_cfg(ctrl_scn_cfg),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_dp_clear(ctrl_dp_clear),
      .scn_ctrl_busy(scn_ctrl_busy),
      .scn_ctrl_done(scn_ctrl_done),
      .scn_ctrl_error(scn_ctrl_error),
      .slv_scn_valid(slv_scn_valid),
      .slv_scn_res(slv_scn_res),
      .scn_slv_credit(scn_slv_credit),
      .scn_dmp_req_valid(scn_dmp_req_valid),
      .dmp_scn_req_ready(dmp_scn_req_ready),
      .scn_dmp_req(scn_dmp_req),
      .scn_dmp_data_valid(scn_dmp_data_valid),
      .dmp_scn_data_ready(dmp_scn_data_ready),
      .scn_dmp_data(scn_dmp_data),
      .dmp_scn_done(dmp_scn_done),
      .dmp_scn_error(dmp_scn_error)
  );

  // DUMPS AND WRITER ARBITER
  ib_dmp u_dmp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_dmp_mode(ctrl_dmp_mode),
      .ctrl_dmp_wdump_start(ctrl_dmp_wdump_start),
      .ctrl_dmp_wdump_base(ctrl_dmp_wdump_base),
      .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
      .ctrl_dmp_sdump_base(ctrl_dmp_sdump_base),
      .dmp_ctrl_wdump_busy(dmp_ctrl_wdump_busy),
      .dmp_ctrl_wdump_done(dmp_ctrl_wdump_done),
      .dmp_ctrl_sdump_busy(dmp_ctrl_sdump_busy),
      .dmp_ctrl_sdump_done(dmp_ctrl_sdump_done),
      .dmp_ctrl_dump_error(dmp_ctrl_dump_error),
      .ctrl_tbl_req(ctrl_tbl_req),
      .dmp_ctrl_tbl_rsp(dmp_ctrl_tbl_rsp),
      .dmp_tst_tbl_req(dmp_tst_tbl_req),
      .tst_dmp_tbl_rsp(tst_ctrl_tbl_rsp),
      .bwe_wst_rd_en(bwe_wst_rd_en),
      .bwe_wst_rd_addr(bwe_wst_rd_addr),
      .bwe_wst_rd_beam(bwe_wst_rd_beam),
      .wst_bwe_rd_data(wst_bwe_rd_data),
      .wst_bwe_valid(wst_bwe_valid),
      .scn_dmp_req_valid(scn_dmp_req_valid),
      .dmp_scn_req_ready(dmp_scn_req_ready),
      .scn_dmp_req(scn_dmp_req),
      .scn_dmp_data_valid(scn_dmp_data_valid),
      .dmp_scn_data_ready(dmp_scn_data_ready),
      .scn_dmp_data(scn_dmp_data),
      .dmp_scn_done(dmp_scn_done),
      .dmp_scn_error(dmp_scn_error),
      .job_axw_req_valid(job_axw_req_valid),
      .axw_job_req_ready(axw_job_req_ready),
      .job_axw_req(job_axw_req),
      .job_axw_data_valid(job_axw_data_valid),
      .axw_job_data_ready(axw_job_data_ready),
      .job_axw_data(job_axw_data),
      .axw_job_done(axw_job_done),
      .axw_job_error(axw_job_error)
  );

  // AXI4 WRITE MASTER
  ib_axw u_axw (
      .clk(clk),
      .rst_n(rst_sync_n),
      .job_axw_req_valid(job_axw_req_valid),
      .job_axw_req(job_axw_req),
      .axw_job_req_ready(axw_job_req_ready),
      .job_axw_data_valid(job_axw_data_valid),
      .job_axw_data(job_axw_data),
      .axw_job_data_ready(axw_job_data_ready),
      .axw_job_done(axw_job_done),
      .axw_job_error(axw_job_error),
      .ctrl_axw_clear(ctrl_job_clear),
      .ctrl_axw_error_clear(ctrl_axw_error_clear),
      .axw_ctrl_idle(axw_ctrl_idle),
      .axw_ctrl_error(axw_ctrl_error),
      .axw_ctrl_error_irq(axw_ctrl_error_irq),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock(axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready)
  );

endmodule
