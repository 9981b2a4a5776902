// Handshake, burst and buffer checks for the AXI4 write master.
module ib_axw_chk
  import ib_axw_pkg::*;
#(
    localparam int unsigned BUF_CW = $clog2(AXW_BUF_BEATS + 1),
    localparam int unsigned OUT_CW = $clog2(AXW_OUTSTANDING + 1),
    localparam int unsigned WAIT_MAX = AXW_BUF_BEATS / AXW_BURST_MAX + 1,
    localparam int unsigned WAIT_CW = $clog2(WAIT_MAX + 1),
    localparam int unsigned PF_CW = 2
) (
    input logic clk,
    input logic rst_n,

    // JOB PORT AND CONTROL
    input logic                         job_axw_req_valid,
    input logic                         axw_job_req_ready,
    input ib_axw_job_t                  job_axw_req,
    input logic                         job_axw_data_valid,
    input logic                         axw_job_data_ready,
    input logic        [AXI_DATA_W-1:0] job_axw_data,
    input logic                         axw_job_done,
    input logic                         axw_job_error,
    input logic                         ctrl_axw_clear,
    input logic                         axw_ctrl_idle,
    input logic                         axw_ctrl_error,
    input logic                         axw_ctrl_error_irq,

    // AXI4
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
    input logic [  AXI_ID_W-1:0] axi_bid,
    input logic                  axi_bvalid,
    input logic                  axi_bready,

    // INTERNAL
    input logic               job_drop_q,
    input logic [ BUF_CW-1:0] held_q,
    input logic [ BUF_CW-1:0] credit_q,
    input logic [WAIT_CW-1:0] waiting_q,
    input logic [ OUT_CW-1:0] outstanding_q,
    input logic               buf_write,
    input logic               fetch_q,
    input logic               prefetch_ready,
    input logic [  PF_CW-1:0] prefetch_count
);

  localparam int unsigned PAGE_W = 12 - AXW_BEAT_LSB;  // beats of a 4 KB page
  localparam int unsigned SEQ_W = 4;  // burst sequence numbers, beyond the outstanding limit
  localparam int unsigned SEQ_SPAN = 2 ** SEQ_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // BURST BOOKKEEPING
  // Bursts are numbered in offer order. The W and B channels must follow that
  // order, because the writer uses one ID.
  logic aw_wait_q;
  logic aw_new;
  logic [SEQ_W-1:0] offer_seq_q;
  logic [SEQ_W-1:0] w_seq_q;
  logic [SEQ_W-1:0] b_seq_q;
  logic [AXI_LEN_W-1:0] w_beat_q;
  logic [AXI_LEN_W-1:0] len_q[SEQ_SPAN];
  logic w_take;
  logic b_take;
  logic b_count;
  logic [SEQ_W-1:0] in_flight;
  logic [SEQ_W-1:0] w_open;
  logic [SEQ_W-1:0] b_due;

  assign aw_new = axi_awvalid && !aw_wait_q;
  assign w_take = axi_wvalid && axi_wready;
  assign b_take = axi_bvalid && axi_bready;
  assign in_flight = offer_seq_q + SEQ_W'(aw_new) - b_seq_q;
  assign w_open = offer_seq_q + SEQ_W'(aw_new) - w_seq_q;
  assign b_due = w_seq_q - b_seq_q;
  // The writer drops a response with no burst outstanding, so it is not
  // counted here either.
  assign b_count = b_take && in_flight != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait_q <= 1'b0;
      offer_seq_q <= '0;
      w_seq_q <= '0;
      b_seq_q <= '0;
      w_beat_q <= '0;
    end else begin
      aw_wait_q <= axi_awvalid && !axi_awready;
      if (aw_new) begin
        offer_seq_q <= offer_seq_q + SEQ_W'(1);
      end
      if (w_take) begin
        w_beat_q <= axi_wlast ? '0 : w_beat_q + AXI_LEN_W'(1);
        if (axi_wlast) begin
          w_seq_q <= w_seq_q + SEQ_W'(1);
        end
      end
      if (b_count) begin
        b_seq_q <= b_seq_q + SEQ_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_new) begin
      len_q[offer_seq_q] <= axi_awlen;
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !axi_awvalid && !axi_wvalid);
  a_no_response_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !axi_bready);

  // WRITE ADDRESS
  a_aw_held :
  assert property (axi_awvalid && !axi_awready |=> axi_awvalid);
  a_aw_stable :
  assert property (axi_awvalid && !axi_awready |=> $stable(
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
  a_aw_fixed :
  assert property (axi_awvalid |-> axi_awid == AXW_ID && axi_awsize == AXW_SIZE &&
      axi_awburst == AXI_BURST_INCR && !axi_awlock && axi_awcache == AXW_CACHE &&
      axi_awprot == AXW_PROT);
  a_aw_aligned :
  assert property (axi_awvalid |-> axi_awaddr[AXW_BEAT_LSB-1:0] == '0);
  a_aw_burst_max :
  assert property (axi_awvalid |-> axi_awlen < AXI_LEN_W'(AXW_BURST_MAX));
  a_aw_no_4k_cross :
  assert property (axi_awvalid |-> (PAGE_W + 1)'(axi_awaddr[11:AXW_BEAT_LSB]) +
      (PAGE_W + 1)'(axi_awlen) < (PAGE_W + 1)'(2 ** PAGE_W));

  // WRITE DATA
  a_w_held :
  assert property (axi_wvalid && !axi_wready |=> axi_wvalid);
  a_w_stable :
  assert property (axi_wvalid && !axi_wready |=> $stable({axi_wdata, axi_wstrb, axi_wlast}));
  // Every beat of an offered burst is held, so a burst never pauses for data.
  a_w_no_gap :
  assert property (w_take && !axi_wlast |=> axi_wvalid);
  a_w_full_strobe :
  assert property (axi_wvalid |-> axi_wstrb == '1);
  a_w_of_offered_burst :
  assert property (axi_wvalid |-> w_open != '0);
  a_wlast_on_last_beat :
  assert property (w_take |-> axi_wlast == (w_beat_q == len_q[w_seq_q]));

  // WRITE RESPONSE
  a_bid :
  assert property (axi_bvalid |-> axi_bid == AXW_ID);
  a_outstanding_limit :
  assert property (in_flight <= SEQ_W'(AXW_OUTSTANDING));
  a_outstanding_count :
  assert property (in_flight == SEQ_W'(outstanding_q));
  // The interconnect answers a burst only after its last beat.
  a_response_after_last :
  assert property (b_take |-> b_due != '0);

  // JOB PORT
  // A soft reset clears the source, so its rules pause while a clear runs.
  a_req_held :
  assert property (job_axw_req_valid && !axw_job_req_ready && !ctrl_axw_clear |=>
      job_axw_req_valid);
  a_req_stable :
  assert property (job_axw_req_valid && !axw_job_req_ready && !ctrl_axw_clear |=> $stable(
      job_axw_req
  ));
  a_req_range :
  assert property (job_axw_req_valid |-> job_axw_req.beats <= AXW_LEN_W'(AXW_BEATS_MAX) &&
      (AXW_BEAT_AW + 1)'(job_axw_req.addr) + (AXW_BEAT_AW + 1)'(job_axw_req.beats) <=
      (AXW_BEAT_AW + 1)'(2 ** AXW_BEAT_AW));
  a_data_held :
  assert property (job_axw_data_valid && !axw_job_data_ready && !ctrl_axw_clear &&
      !job_drop_q |=> job_axw_data_valid);
  a_data_stable :
  assert property (job_axw_data_valid && !axw_job_data_ready && !ctrl_axw_clear &&
      !job_drop_q |=> $stable(
      job_axw_data
  ));
  a_closed_after_clear :
  assert property (ctrl_axw_clear |=> !axw_job_data_ready);
  a_drop_taken_in_clear :
  assert property (ctrl_axw_clear && job_axw_req_valid && axw_job_req_ready |=> job_drop_q);
  a_done_pulse :
  assert property (axw_job_done |=> !axw_job_done);
  a_error_with_done :
  assert property (axw_job_error |-> axw_job_done);
  a_irq_sets_sticky :
  assert property (axw_ctrl_error_irq |-> axw_ctrl_error);
  a_idle_quiet :
  assert property (axw_ctrl_idle |-> in_flight == '0 && credit_q == '0 && !fetch_q &&
      prefetch_count == '0);

  // BUFFER
  a_held_range :
  assert property (held_q <= BUF_CW'(AXW_BUF_BEATS));
  a_no_overwrite :
  assert property (buf_write |-> held_q < BUF_CW'(AXW_BUF_BEATS));
  a_credit_held :
  assert property (credit_q <= held_q);
  a_waiting_held :
  assert property (waiting_q != '0 |-> held_q > credit_q);
  // A count field with no spare codes cannot leave its range.
  if (2 ** WAIT_CW - 1 > WAIT_MAX) begin : g_waiting_range
    a_waiting_range :
    assert property (waiting_q <= WAIT_CW'(WAIT_MAX));
  end
  a_prefetch_room :
  assert property (fetch_q |-> prefetch_ready);

endmodule

bind ib_axw ib_axw_chk u_ib_axw_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_axw_req_valid(job_axw_req_valid),
    .axw_job_req_ready(axw_job_req_ready),
    .job_axw_req(job_axw_req),
    .job_axw_data_valid(job_axw_data_valid),
    .axw_job_data_ready(axw_job_data_ready),
    .job_axw_data(job_axw_data),
    .axw_job_done(axw_job_done),
    .axw_job_error(axw_job_error),
    .ctrl_axw_clear(ctrl_axw_clear),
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
    .axi_bvalid(axi_bvalid),
    .axi_bready(axi_bready),
    .job_drop_q(job_drop_q),
    .held_q(held_q),
    .credit_q(credit_q),
    .waiting_q(waiting_q),
    .outstanding_q(outstanding_q),
    .buf_write(buf_write),
    .fetch_q(fetch_q),
    .prefetch_ready(prefetch_ready),
    .prefetch_count(prefetch_count)
);
