// Analysis filter bank: 2x-oversampled 8-tap polyphase filter on four lanes.
module ib_afb
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,

    // TABLE PORT
    input  ib_tbl_req_t ctrl_tbl_req,
    output ib_tbl_rsp_t afb_ctrl_tbl_rsp,

    // INGRESS COLUMNS
    input logic                ing_afb_valid,
    input ib_col_t             ing_afb_col,
    input ib_in_t  [LANES-1:0] ing_afb_data,

    // BLOCKS TO THE FFT
    output logic                 afb_fft_valid,
    output logic                 afb_fft_first,
    output ib_blk_t              afb_fft_blk,
    output ib_pair_t [LANES-1:0] afb_fft_data
);

  localparam int unsigned HIST_DEPTH = 512;  // samples per bank, two to a RAM word
  localparam int unsigned QUEUE_DEPTH = 40;  // released blocks not yet issued
  localparam int unsigned BANKS = 2 * TAPS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned HIST_AW = $clog2(HIST_DEPTH);
  localparam int unsigned COEF_AW = PROTO_AW - BANK_W;

  // HISTORY WRITER
  logic [LANES-1:0] wr_lane_en_s2;
  logic [BANKS-1:0] wr_lane_bank_s2;
  logic [HIST_AW-1:1] wr_lane_addr_s2;
  ib_in_t [LANES-1:0][1:0] wr_lane_data_s2;
  logic wr_ctl_push_s2;
  ib_tag_t wr_ctl_tag_s2;
  logic [SLOT_W-1:0] wr_ctl_slot_s2;
  logic [LANES-1:0] wr_ctl_lane_en_s2;
  logic [KLOG_W-1:0] wr_ctl_k_log2_s2;
  logic wr_ctl_tbl_sel_s2;
  logic [BANK_W-1:0] wr_ctl_bank_s2;
  logic [BANK_W-1:0] wr_ctl_age_s2;
  logic [HIST_AW-1:1] wr_ctl_base_s2;

  ib_afb_wr #(
      .HIST_DEPTH(HIST_DEPTH)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .ing_afb_valid(ing_afb_valid),
      .ing_afb_col(ing_afb_col),
      .ing_afb_data(ing_afb_data),
      .wr_lane_en_s2(wr_lane_en_s2),
      .wr_lane_bank_s2(wr_lane_bank_s2),
      .wr_lane_addr_s2(wr_lane_addr_s2),
      .wr_lane_data_s2(wr_lane_data_s2),
      .wr_ctl_push_s2(wr_ctl_push_s2),
      .wr_ctl_tag_s2(wr_ctl_tag_s2),
      .wr_ctl_slot_s2(wr_ctl_slot_s2),
      .wr_ctl_lane_en_s2(wr_ctl_lane_en_s2),
      .wr_ctl_k_log2_s2(wr_ctl_k_log2_s2),
      .wr_ctl_tbl_sel_s2(wr_ctl_tbl_sel_s2),
      .wr_ctl_bank_s2(wr_ctl_bank_s2),
      .wr_ctl_age_s2(wr_ctl_age_s2),
      .wr_ctl_base_s2(wr_ctl_base_s2)
  );

  // BLOCK SCHEDULER
  logic [LANES-1:0] ctl_lane_rd_en_s2;
  logic [BANKS-1:0][HIST_AW-1:1] ctl_lane_rd_addr_s2;
  logic [LANES-1:0][BANKS-1:0][1:0] ctl_lane_take_s3;
  logic ctl_coef_rd_en_s2;
  logic ctl_coef_tbl_s2;
  logic [BANKS-1:0][COEF_AW-1:0] ctl_coef_rd_addr_s2;
  logic ctl_coef_tbl_s3;
  logic [BANKS-1:0][BANK_W-1:0] ctl_coef_sel_s3;

  ib_afb_ctrl #(
      .HIST_DEPTH (HIST_DEPTH),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(ctrl_dp_clear),
      .wr_ctl_push_s2(wr_ctl_push_s2),
      .wr_ctl_tag_s2(wr_ctl_tag_s2),
      .wr_ctl_slot_s2(wr_ctl_slot_s2),
      .wr_ctl_lane_en_s2(wr_ctl_lane_en_s2),
      .wr_ctl_k_log2_s2(wr_ctl_k_log2_s2),
      .wr_ctl_tbl_sel_s2(wr_ctl_tbl_sel_s2),
      .wr_ctl_bank_s2(wr_ctl_bank_s2),
      .wr_ctl_age_s2(wr_ctl_age_s2),
      .wr_ctl_base_s2(wr_ctl_base_s2),
      .ctl_lane_rd_en_s2(ctl_lane_rd_en_s2),
      .ctl_lane_rd_addr_s2(ctl_lane_rd_addr_s2),
      .ctl_lane_take_s3(ctl_lane_take_s3),
      .ctl_coef_rd_en_s2(ctl_coef_rd_en_s2),
      .ctl_coef_tbl_s2(ctl_coef_tbl_s2),
      .ctl_coef_rd_addr_s2(ctl_coef_rd_addr_s2),
      .ctl_coef_tbl_s3(ctl_coef_tbl_s3),
      .ctl_coef_sel_s3(ctl_coef_sel_s3),
      .afb_fft_valid(afb_fft_valid),
      .afb_fft_first(afb_fft_first),
      .afb_fft_blk(afb_fft_blk)
  );

  // PROTOTYPE TABLE
  logic signed [BANKS-1:0][COEF_W-1:0] coef_lane_coef_s4;

  ib_afb_coef u_coef (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_tbl_req(ctrl_tbl_req),
      .afb_ctrl_tbl_rsp(afb_ctrl_tbl_rsp),
      .ctl_coef_rd_en_s2(ctl_coef_rd_en_s2),
      .ctl_coef_tbl_s2(ctl_coef_tbl_s2),
      .ctl_coef_rd_addr_s2(ctl_coef_rd_addr_s2),
      .ctl_coef_tbl_s3(ctl_coef_tbl_s3),
      .ctl_coef_sel_s3(ctl_coef_sel_s3),
      .coef_lane_coef_s4(coef_lane_coef_s4)
  );

  // LANE DATAPATHS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ib_afb_lane #(
        .HIST_DEPTH(HIST_DEPTH)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .ctrl_dp_clear(ctrl_dp_clear),
        .wr_lane_en_s2(wr_lane_en_s2[lane]),
        .wr_lane_bank_s2(wr_lane_bank_s2),
        .wr_lane_addr_s2(wr_lane_addr_s2),
        .wr_lane_data_s2(wr_lane_data_s2[lane]),
        .ctl_lane_rd_en_s2(ctl_lane_rd_en_s2[lane]),
        .ctl_lane_rd_addr_s2(ctl_lane_rd_addr_s2),
        .ctl_lane_take_s3(ctl_lane_take_s3[lane]),
        .coef_lane_coef_s4(coef_lane_coef_s4),
        .lane_fft_pair_s10(afb_fft_data[lane])
    );
  end

endmodule
