`timescale 1ns / 1ps

module tb_axw_mem
  import ib_axw_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  AXI_ID_W-1:0] axi_awid,
    input  logic [AXI_ADDR_W-1:0] axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] axi_awlen,
    input  logic [           2:0] axi_awsize,
    input  logic [           1:0] axi_awburst,
    input  logic                  axi_awvalid,
    output logic                  axi_awready,
    input  logic [AXI_DATA_W-1:0] axi_wdata,
    input  logic [AXI_STRB_W-1:0] axi_wstrb,
    input  logic                  axi_wlast,
    input  logic                  axi_wvalid,
    output logic                  axi_wready,
    output logic [  AXI_ID_W-1:0] axi_bid,
    output logic [           1:0] axi_bresp,
    output logic                  axi_bvalid,
    input  logic                  axi_bready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned PAGE_BEATS = 4096 / AXI_STRB_W;

  // KNOBS
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_delay_min = 1;
  int b_delay_max = 1;
  bit aw_stall = 1'b0;  // hold the port, whatever the percentages say
  bit w_stall = 1'b0;
  bit b_stall = 1'b0;
  bit stray = 1'b0;  // send one response that no burst asked for
  logic [1:0] inject[longint];  // response for the burst that starts at this beat address

  // STATE
  typedef struct {
    longint addr;  // beat address
    int beats;
    logic [1:0] resp;
  } burst_t;

  typedef struct {
    logic [1:0] resp;
    longint due;
  } resp_t;

  burst_t aw_q[$];
  logic [AXI_DATA_W-1:0] wd_q[$];
  logic wl_q[$];
  resp_t b_q[$];
  int beat_in_burst = 0;
  longint last_due = 0;
  longint cycle = 0;

  logic [AXI_DATA_W-1:0] mem[longint];

  // Every beat that reached the memory side, for the testbench to check.
  longint log_addr[$];
  logic [AXI_DATA_W-1:0] log_data[$];
  int errors = 0;
  int aw_count = 0;
  int b_count = 0;
  logic stray_on = 1'b0;  // the response on the port is the stray one

  function automatic void fail(string text);
    if (errors < 10) begin
      $display("%t mem: %s", $time, text);
    end
    errors++;
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      wd_q.delete();
      wl_q.delete();
      b_q.delete();
      beat_in_burst = 0;
      last_due = 0;
      axi_awready <= 1'b0;
      axi_wready <= 1'b0;
      axi_bvalid <= 1'b0;
      axi_bresp <= RESP_OKAY;
      axi_bid <= '0;
      stray_on <= 1'b0;
    end else begin
      logic bvalid_now;
      cycle++;

      // ADDRESS
      if (axi_awvalid && axi_awready) begin
        burst_t burst;
        longint page_offset;
        burst.addr  = longint'(axi_awaddr) >> AXW_BEAT_LSB;
        burst.beats = int'(axi_awlen) + 1;
        burst.resp  = inject.exists(burst.addr) ? inject[burst.addr] : RESP_OKAY;
        page_offset = burst.addr % PAGE_BEATS;
        if (axi_awaddr[AXW_BEAT_LSB-1:0] != '0) fail($sformatf("unaligned AWADDR %h", axi_awaddr));
        if (axi_awsize != AXW_SIZE) fail($sformatf("AWSIZE %0d", axi_awsize));
        if (axi_awburst != AXI_BURST_INCR) fail($sformatf("AWBURST %0d", axi_awburst));
        if (axi_awid != AXW_ID) fail($sformatf("AWID %0d", axi_awid));
        if (burst.beats > AXW_BURST_MAX) fail($sformatf("AWLEN %0d", axi_awlen));
        if (page_offset + burst.beats > PAGE_BEATS) begin
          fail($sformatf("burst at %h of %0d beats crosses 4 KB", axi_awaddr, burst.beats));
        end
        aw_q.push_back(burst);
        aw_count++;
      end

      // DATA
      if (axi_wvalid && axi_wready) begin
        if (axi_wstrb != '1) fail($sformatf("WSTRB %h", axi_wstrb));
        wd_q.push_back(axi_wdata);
        wl_q.push_back(axi_wlast);
      end

      // A beat can arrive before its address, so beats wait until the
      // address is known.
      while (aw_q.size() > 0 && wd_q.size() > 0) begin
        logic [AXI_DATA_W-1:0] data;
        logic last;
        longint addr;
        data = wd_q.pop_front();
        last = wl_q.pop_front();
        addr = aw_q[0].addr + longint'(beat_in_burst);
        if (last != (beat_in_burst == aw_q[0].beats - 1)) begin
          fail($sformatf(
               "WLAST %0d on beat %0d of a %0d-beat burst at beat address %h",
               last,
               beat_in_burst,
               aw_q[0].beats,
               aw_q[0].addr
               ));
        end
        log_addr.push_back(addr);
        log_data.push_back(data);
        if (aw_q[0].resp == RESP_OKAY) begin
          mem[addr] = data;
        end
        beat_in_burst++;
        if (beat_in_burst == aw_q[0].beats) begin
          resp_t resp;
          resp.resp = aw_q[0].resp;
          resp.due  = cycle + longint'($urandom_range(b_delay_max, b_delay_min));
          if (resp.due < last_due) begin
            resp.due = last_due;
          end
          last_due = resp.due;
          b_q.push_back(resp);
          void'(aw_q.pop_front());
          beat_in_burst = 0;
        end
      end

      // RESPONSE
      bvalid_now = axi_bvalid;
      if (axi_bvalid && axi_bready) begin
        if (!stray_on) begin
          void'(b_q.pop_front());
          b_count++;
        end
        bvalid_now = 1'b0;
      end
      if (!bvalid_now && stray) begin
        bvalid_now = 1'b1;
        axi_bresp <= RESP_OKAY;
        stray = 1'b0;
        stray_on <= 1'b1;
      end else if (!bvalid_now && b_q.size() > 0 && b_q[0].due <= cycle && !b_stall) begin
        bvalid_now = 1'b1;
        axi_bresp <= b_q[0].resp;
        stray_on <= 1'b0;
      end else if (!bvalid_now) begin
        stray_on <= 1'b0;
      end
      axi_bvalid <= bvalid_now;
      axi_bid <= AXW_ID;

      // READY
      axi_awready <= !aw_stall && chance(aw_ready_pct);
      axi_wready <= !w_stall && chance(w_ready_pct);
    end
  end

endmodule
