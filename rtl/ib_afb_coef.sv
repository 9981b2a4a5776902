// Analysis prototype table: two banks of 16 skewed RAMs, host port and branch crossbar.
module ib_afb_coef
  import ib_pkg::*;
#(
    localparam int unsigned BANKS = 2 * TAPS,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned COEF_AW = PROTO_AW - BANK_W,
    localparam int unsigned COEF_DEPTH = 1 << COEF_AW
) (
    input logic clk,
    input logic rst_n,

    // TABLE PORT
    input  ib_tbl_req_t ctrl_tbl_req,
    output ib_tbl_rsp_t afb_ctrl_tbl_rsp,

    // DATAPATH READ
    input logic                          ctl_coef_rd_en_s2,
    input logic                          ctl_coef_tbl_s2,
    input logic [BANKS-1:0][COEF_AW-1:0] ctl_coef_rd_addr_s2,
    input logic                          ctl_coef_tbl_s3,
    input logic [BANKS-1:0][ BANK_W-1:0] ctl_coef_sel_s3,

    output logic signed [BANKS-1:0][COEF_W-1:0] coef_lane_coef_s4
);

  // HOST REQUEST
  // The table port belongs to the register path, so a soft reset of the
  // datapath does not cancel an access in flight and every request is answered.
  logic host_take;
  logic host_busy_q;
  logic host_valid_h1;
  logic host_wr_h1;
  logic host_rd_h1;
  logic host_tbl_h1;
  logic [BANK_W-1:0] host_bank_h1;
  logic [COEF_AW-1:0] host_addr_h1;
  logic [COEF_W-1:0] host_data_h1;
  logic host_valid_h2;
  logic host_rd_h2;
  logic host_tbl_h2;
  logic [BANK_W-1:0] host_bank_h2;
  logic [PROTO_AW-1:0] index;
  logic [COEF_W-1:0] host_rd_data;

  assign host_take = (ctrl_tbl_req.wr || ctrl_tbl_req.rd) &&
      (ctrl_tbl_req.id == TBL_AFB_PROTO) && !host_busy_q;
  assign index = ctrl_tbl_req.addr[PROTO_AW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q      <= 1'b0;
      host_valid_h1    <= 1'b0;
      host_valid_h2    <= 1'b0;
      afb_ctrl_tbl_rsp <= '0;
    end else begin
      host_busy_q <= host_take || (host_busy_q && !afb_ctrl_tbl_rsp.ack);
      host_valid_h1 <= host_take;
      host_valid_h2 <= host_valid_h1;
      afb_ctrl_tbl_rsp.ack <= host_valid_h2;
      afb_ctrl_tbl_rsp.err <= 1'b0;
      if (host_valid_h2) begin
        afb_ctrl_tbl_rsp.data <= host_rd_h2 ? TBL_DW'(host_rd_data) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_take) begin
      host_wr_h1   <= ctrl_tbl_req.wr;
      host_rd_h1   <= ctrl_tbl_req.rd && !ctrl_tbl_req.wr;
      host_tbl_h1  <= ctrl_tbl_req.bank;
      host_bank_h1 <= index[PHIGH_LSB-1:PLOW_W] ^ BANK_W'(index[PROTO_AW-1:PHIGH_LSB]);
      host_addr_h1 <= {index[PROTO_AW-1:PHIGH_LSB], index[PLOW_W-1:0]};
      host_data_h1 <= ctrl_tbl_req.data[COEF_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    host_rd_h2   <= host_rd_h1;
    host_tbl_h2  <= host_tbl_h1;
    host_bank_h2 <= host_bank_h1;
  end

  // TABLE RAMS
  logic [1:0][BANKS-1:0][COEF_W-1:0] ram_rd_data;
  logic [1:0] dp_rd;

  for (genvar tbl = 0; tbl < 2; tbl++) begin : g_tbl
    assign dp_rd[tbl] = ctl_coef_rd_en_s2 && (ctl_coef_tbl_s2 == 1'(tbl));

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic host_hit;
      logic ram_wr_en;
      logic ram_rd_en;
      logic [COEF_AW-1:0] ram_rd_addr;

      assign host_hit = host_valid_h1 && (host_tbl_h1 == 1'(tbl)) && (host_bank_h1 == BANK_W'(bank));
      assign ram_wr_en = host_hit && host_wr_h1;
      // A host read takes the port from a datapath read of the same table
      // bank. Only shadow banks are accessed, so the two never meet in use.
      assign ram_rd_en = dp_rd[tbl] || (host_hit && host_rd_h1);
      assign ram_rd_addr = (host_hit && host_rd_h1) ? host_addr_h1 : ctl_coef_rd_addr_s2[bank];

      ib_ram_1r1w #(
          .DEPTH(COEF_DEPTH),
          .WIDTH(COEF_W)
      ) u_ram (
          .clk(clk),
          .wr_en(ram_wr_en),
          .wr_addr(host_addr_h1),
          .wr_data(host_data_h1),
          .rd_en(ram_rd_en),
          .rd_addr(ram_rd_addr),
          .rd_data(ram_rd_data[tbl][bank])
      );
    end
  end

  assign host_rd_data = ram_rd_data[host_tbl_h2][host_bank_h2];
  // BRANCH CROSSBAR
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      coef_lane_coef_s4[bank] <= ram_rd_data[ctl_coef_tbl_s3][ctl_coef_sel_s3[bank]];
    end
  end

endmodule
