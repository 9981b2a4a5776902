module ib_axi_mem
  import ib_axw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] axi_awid,
    input  logic [AXI_ADDR_W-1:0] axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] axi_awlen,
    input  logic [           2:0] axi_awsize,
    input  logic [           1:0] axi_awburst,
    input  logic                  axi_awlock,
    input  logic [           3:0] axi_awcache,
    input  logic [           2:0] axi_awprot,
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
  localparam int unsigned CHUNK_BEATS = AXW_BURST_MAX;

  typedef struct {
    longint     beat;      // byte address / 16
    int         beats;
    logic [1:0] resp;
    int         sent;      // W beats taken so far
    bit         accepted;  // AW handshake done
    longint     rise;      // clock of the awvalid rise
  } burst_t;

  // SETTINGS
  bit always_ready;  // AWREADY and WREADY high in every clock
  int b_delay_max = 40;  // clocks from the last beat to BVALID, at most
  int seed = 1;
  longint error_low = -1;  // beat addresses that answer error_resp
  longint error_high = -1;
  logic [1:0] error_resp = 2'b10;

  // STORE AND COUNTS
  logic [AXI_DATA_W-1:0] store[longint];
  int writes[longint];
  int errors;
  int bursts;
  int error_bursts;
  int beats_taken;
  int outstanding_max;
  longint clocks;

  burst_t open_bursts[$];  // awvalid risen, response not yet given
  int b_wait[$];  // clocks left before each ready response
  bit aw_seen;  // the burst on the AW channel is already in open_bursts

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("%0t ERROR axi memory: %s", $time, text);
  endfunction

  function automatic void set_errors(longint low, longint high, logic [1:0] resp);
    error_low  = low;
    error_high = high;
    error_resp = resp;
  endfunction

  function automatic void clear();
    store.delete();
    writes.delete();
  endfunction

  function automatic bit idle();
    return open_bursts.size() == 0 && !axi_bvalid;
  endfunction

  // A burst is in flight from its awvalid rise until its response is taken.
  function automatic bit busy();
    return open_bursts.size() != 0;
  endfunction

  function automatic int random_below(int limit);
    return limit <= 0 ? 0 : int'($unsigned($random(seed)) % limit);
  endfunction

  function automatic void drop_all();
    open_bursts.delete();
    b_wait.delete();
    aw_seen = 1'b0;
  endfunction

  // AW BURST RULES
  function automatic void check_address();
    longint beat = longint'(axi_awaddr) >> AXW_BEAT_LSB;
    int beats = int'(axi_awlen) + 1;
    if (axi_awaddr[AXW_BEAT_LSB-1:0] != '0)
      fail($sformatf("AWADDR %08h not 16-byte aligned", axi_awaddr));
    if (axi_awlen >= AXI_LEN_W'(AXW_BURST_MAX)) fail($sformatf("AWLEN %0d above 15", axi_awlen));
    if (axi_awsize != AXW_SIZE) fail($sformatf("AWSIZE %0d, not 16 bytes", axi_awsize));
    if (axi_awburst != AXI_BURST_INCR) fail($sformatf("AWBURST %b, not INCR", axi_awburst));
    if (axi_awid != AXW_ID) fail($sformatf("AWID %0d, not 0", axi_awid));
    if (axi_awlock || axi_awcache != AXW_CACHE || axi_awprot != AXW_PROT)
      fail($sformatf("AWLOCK %b AWCACHE %b AWPROT %b", axi_awlock, axi_awcache, axi_awprot));
    if ((beat % PAGE_BEATS) + beats > PAGE_BEATS)
      fail($sformatf("burst at %08h of %0d beats crosses 4 KB", axi_awaddr, beats));
    if ((beat % CHUNK_BEATS) + beats > CHUNK_BEATS)
      fail($sformatf("burst at %08h of %0d beats leaves its 256-byte chunk", axi_awaddr, beats));
  endfunction

  function automatic logic [1:0] response_of(longint beat, int beats);
    if (error_low >= 0 && beat <= error_high && beat + beats - 1 >= error_low) return error_resp;
    return RESP_OKAY;
  endfunction

  // CHANNELS
  int target;
  longint beat;
  bit last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_bvalid <= 1'b0;
      axi_bid    <= '0;
      axi_bresp  <= '0;
      drop_all();
    end else begin
      clocks <= clocks + 1;

      // Address
      if (axi_awvalid && !aw_seen) begin
        check_address();
        beat = longint'(axi_awaddr) >> AXW_BEAT_LSB;
        open_bursts.push_back('{beat: beat, beats: int'(axi_awlen) + 1,
                              resp: response_of(beat, int'(axi_awlen) + 1), sent: 0,
                              accepted: 1'b0, rise: clocks});
        b_wait.push_back(-1);
        aw_seen = 1'b1;
        bursts++;
        if (open_bursts.size() > AXW_OUTSTANDING)
          fail($sformatf("%0d bursts outstanding", open_bursts.size()));
        if (open_bursts.size() > outstanding_max) outstanding_max = open_bursts.size();
      end
      if (axi_awvalid && axi_awready) begin
        foreach (open_bursts[index])
        if (!open_bursts[index].accepted) begin
          open_bursts[index].accepted = 1'b1;
          break;
        end
        aw_seen = 1'b0;
      end

      // Data
      if (axi_wvalid && axi_wready) begin
        target = -1;
        foreach (open_bursts[index])
        if (open_bursts[index].sent < open_bursts[index].beats) begin
          target = index;
          break;
        end
        beats_taken++;
        if (target < 0) begin
          fail("W beat with no burst whose awvalid has risen");
        end else begin
          beat = open_bursts[target].beat + open_bursts[target].sent;
          last = open_bursts[target].sent == open_bursts[target].beats - 1;
          if (axi_wstrb != '1) fail($sformatf("WSTRB %h at beat %07h", axi_wstrb, beat));
          if (axi_wlast != last)
            fail($sformatf(
                 "WLAST %0d on beat %0d of a %0d-beat burst at %07h",
                 axi_wlast,
                 open_bursts[target].sent,
                 open_bursts[target].beats,
                 open_bursts[target].beat
                 ));
          if (open_bursts[target].resp == RESP_OKAY) begin
            store[beat]  = axi_wdata;
            writes[beat] = writes.exists(beat) ? writes[beat] + 1 : 1;
          end
          open_bursts[target].sent++;
        end
      end

      // Response delays start once the address and every beat are in.
      foreach (open_bursts[index])
      if (b_wait[index] == -1 && open_bursts[index].accepted &&
          open_bursts[index].sent == open_bursts[index].beats)
        b_wait[index] = random_below(b_delay_max + 1);
      foreach (b_wait[index]) if (b_wait[index] > 0) b_wait[index]--;

      // Responses in order
      if (axi_bvalid && axi_bready) begin
        if (open_bursts.size() == 0) begin
          fail("response taken with no burst open");
        end else begin
          if (open_bursts[0].resp != RESP_OKAY) error_bursts++;
          void'(open_bursts.pop_front());
          void'(b_wait.pop_front());
        end
      end
      if (!(axi_bvalid && !axi_bready)) begin
        if (open_bursts.size() != 0 && b_wait[0] == 0) begin
          axi_bvalid <= 1'b1;
          axi_bresp  <= open_bursts[0].resp;
          axi_bid    <= AXW_ID;
          b_wait[0] = -2;  // offered
        end else begin
          axi_bvalid <= 1'b0;
        end
      end
    end
  end

  // The ready draws match the testbench's earlier tie-off, so the random
  // streams of the other processes stay as they were.
  always @(posedge clk) begin
    axi_awready <= always_ready ? 1'b1 : 1'($urandom);
    axi_wready  <= always_ready ? 1'b1 : 1'($urandom);
  end

endmodule
