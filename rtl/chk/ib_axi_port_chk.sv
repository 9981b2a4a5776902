// Handshake, burst and reset checks on the AXI4 write port of ib_top.
// verilator lint_off SYNCASYNCNET
module ib_axi_port_chk
  import ib_axw_pkg::*;
#(
    localparam int unsigned OUT_CW = $clog2(AXW_OUTSTANDING + 2),
    localparam int unsigned LEN_DEPTH = 2 * AXW_OUTSTANDING,
    localparam int unsigned LEN_AW = $clog2(LEN_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic [  AXI_ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [ AXI_LEN_W-1:0] axi_awlen,
    input logic [           2:0] axi_awsize,
    input logic [           1:0] axi_awburst,
    input logic                  axi_awlock,
    input logic [           3:0] axi_awcache,
    input logic [           2:0] axi_awprot,
    input logic                  axi_awvalid,
    input logic                  axi_awready,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    input logic                  axi_wlast,
    input logic                  axi_wvalid,
    input logic                  axi_wready,
    input logic                  axi_bvalid,
    input logic                  axi_bready
);

  localparam int unsigned PAGE_W = 12 - AXW_BEAT_LSB;  // beats of a 4 KB page

  default clocking cb @(posedge clk);
  endclocking

  // RESET WINDOW
  // The port is live from the first clock after the two synchronizer clocks,
  // and bready opens in the clock after that.
  logic [1:0] reset_age_q;
  logic live;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) reset_age_q <= '0;
    else if (reset_age_q != 2'd2) reset_age_q <= reset_age_q + 2'd1;

  assign live = rst_n && reset_age_q == 2'd2;

  a_quiet_in_reset :
  assert property (!live |-> !axi_awvalid && !axi_wvalid && !axi_bready);
  a_bready_opens :
  assert property (live && $past(live) && !$past(live, 2) |-> axi_bready);
  a_known :
  assert property (live |-> !$isunknown({axi_awvalid, axi_wvalid, axi_bready}));

  // HANDSHAKES
  a_aw_hold :
  assert property (disable iff (!rst_n) axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock, axi_awcache, axi_awprot}
  ));
  a_w_hold :
  assert property (disable iff (!rst_n) axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ));
  a_aw_known :
  assert property (live && axi_awvalid |-> !$isunknown(
      {
        axi_awid,
        axi_awaddr,
        axi_awlen,
        axi_awsize,
        axi_awburst,
        axi_awlock,
        axi_awcache,
        axi_awprot
      }
  ));
  a_w_known :
  assert property (live && axi_wvalid |-> !$isunknown({axi_wdata, axi_wstrb, axi_wlast}));

  // BURST FORM
  logic [PAGE_W-1:0] page_beat;
  logic [  PAGE_W:0] page_end;

  assign page_beat = axi_awaddr[11:AXW_BEAT_LSB];
  assign page_end  = {1'b0, page_beat} + (PAGE_W + 1)'(axi_awlen) + (PAGE_W + 1)'(1);

  a_aw_fixed :
  assert property (axi_awvalid |-> axi_awid == AXW_ID && axi_awsize == AXW_SIZE &&
      axi_awburst == AXI_BURST_INCR && !axi_awlock && axi_awcache == AXW_CACHE &&
      axi_awprot == AXW_PROT && axi_awaddr[AXW_BEAT_LSB-1:0] == '0);
  a_aw_len :
  assert property (axi_awvalid |-> axi_awlen < AXI_LEN_W'(AXW_BURST_MAX));
  a_aw_page :
  assert property (axi_awvalid |-> page_end <= (PAGE_W + 1)'(1 << PAGE_W));
  a_w_strobes :
  assert property (axi_wvalid |-> axi_wstrb == '1);

  // OUTSTANDING BURSTS
  // A burst counts from the clock its awvalid rises to the clock its response
  // is taken. Lengths queue in the same order, because write data may lead its
  // address but never its awvalid.
  logic aw_open_q;
  logic aw_rise;
  logic b_take;
  logic [OUT_CW-1:0] outstanding_q;
  logic [AXI_LEN_W-1:0] lengths_q[LEN_DEPTH];
  logic [LEN_AW-1:0] len_wr_q;
  logic [LEN_AW-1:0] len_rd_q;
  logic [LEN_AW:0] len_count_q;
  logic [AXI_LEN_W-1:0] beat_q;
  logic w_take;
  logic w_end;

  assign aw_rise = axi_awvalid && !aw_open_q;
  assign b_take  = axi_bvalid && axi_bready && outstanding_q != '0;
  assign w_take  = axi_wvalid && axi_wready;
  assign w_end   = w_take && axi_wlast;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      outstanding_q <= '0;
      len_wr_q <= '0;
      len_rd_q <= '0;
      len_count_q <= '0;
      beat_q <= '0;
    end else begin
      aw_open_q <= axi_awvalid && !axi_awready;
      outstanding_q <= outstanding_q + OUT_CW'(aw_rise) - OUT_CW'(b_take);
      if (aw_rise) len_wr_q <= len_wr_q + LEN_AW'(1);
      if (w_end) len_rd_q <= len_rd_q + LEN_AW'(1);
      len_count_q <= len_count_q + (LEN_AW + 1)'(aw_rise) - (LEN_AW + 1)'(w_end);
      if (w_take) beat_q <= axi_wlast ? '0 : beat_q + AXI_LEN_W'(1);
    end

  always_ff @(posedge clk) if (aw_rise) lengths_q[len_wr_q] <= axi_awlen;

  a_outstanding :
  assert property (disable iff (!rst_n)
      outstanding_q + OUT_CW'(aw_rise) <= OUT_CW'(AXW_OUTSTANDING));
  a_w_after_aw :
  assert property (disable iff (!rst_n) w_take |-> len_count_q != '0 || aw_rise);
  a_wlast :
  assert property (disable iff (!rst_n) w_take && len_count_q != '0 |->
      axi_wlast == (beat_q == lengths_q[len_rd_q]));
  a_wlast_new :
  assert property (disable iff (!rst_n) w_take && len_count_q == '0 |->
      axi_wlast == (beat_q == axi_awlen));

endmodule

bind ib_top ib_axi_port_chk u_ib_axi_port_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .axi_bvalid(axi_bvalid),
    .axi_bready(axi_bready)
);
