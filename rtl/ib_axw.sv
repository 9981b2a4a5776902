// AXI4 write master: one job's data stream goes out as aligned INCR bursts.
module ib_axw
  import ib_axw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB PORT
    input  logic                         job_axw_req_valid,
    output logic                         axw_job_req_ready,
    input  ib_axw_job_t                  job_axw_req,
    input  logic                         job_axw_data_valid,
    output logic                         axw_job_data_ready,
    input  logic        [AXI_DATA_W-1:0] job_axw_data,
    output logic                         axw_job_done,
    output logic                         axw_job_error,

    // CONTROL
    input  logic ctrl_axw_clear,
    input  logic ctrl_axw_error_clear,
    output logic axw_ctrl_idle,
    output logic axw_ctrl_error,
    output logic axw_ctrl_error_irq,

    // AXI4 WRITE MASTER
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [ AXI_LEN_W-1:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic                  axi_awlock,
    output logic [           3:0] axi_awcache,
    output logic [           2:0] axi_awprot,
    output logic                  axi_awvalid,
    input  logic                  axi_awready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,
    // Only one ID is used, and EXOKAY cannot answer a plain write.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] axi_bid,
    input  logic [           1:0] axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  axi_bvalid,
    output logic                  axi_bready
);

  localparam int unsigned BUF_AW = $clog2(AXW_BUF_BEATS);
  localparam int unsigned BUF_CW = $clog2(AXW_BUF_BEATS + 1);
  localparam int unsigned OUT_CW = $clog2(AXW_OUTSTANDING + 1);
  // Bursts waiting to be offered lie in one window of the buffer, which
  // touches at most AXW_BUF_BEATS / AXW_BURST_MAX + 1 aligned chunks.
  localparam int unsigned WAIT_MAX = AXW_BUF_BEATS / AXW_BURST_MAX + 1;
  localparam int unsigned WAIT_CW = $clog2(WAIT_MAX + 1);
  localparam int unsigned PREFETCH = 2;  // W beats read ahead of the port
  localparam int unsigned PF_CW = $clog2(PREFETCH + 1);
  localparam int unsigned PF_SUM_W = PF_CW + 1;

  // JOB STATE
  logic live_q;  // out of reset for a clock, so the ports may take transfers
  logic job_active_q;
  logic job_error_q;  // an error response was taken for this job
  logic job_drop_q;  // cleared, finishing the offered bursts only
  logic job_take;
  logic job_finish;
  logic drop_finish;

  // SOURCE SIDE
  logic [AXW_LEN_W-1:0] fill_left_q;  // beats the source still owes
  logic [AXW_CHUNK_W-1:0] fill_lo_q;  // chunk offset of the next source beat
  logic [BUF_AW-1:0] wr_ptr_q;
  logic data_take;
  logic buf_write;
  logic burst_filled;

  // OFFER SIDE
  logic [AXW_BEAT_AW-1:0] plan_addr_q;  // next burst to offer
  logic [AXW_LEN_W-1:0] plan_left_q;
  logic [AXW_BLEN_W-1:0] plan_edge;  // beats to the end of the chunk
  logic [AXW_BLEN_W-1:0] plan_len;
  logic [WAIT_CW-1:0] waiting_q;  // bursts whose data is held, not yet offered
  logic [OUT_CW-1:0] outstanding_q;
  logic offer_stop;
  logic offer;
  logic awvalid_q;
  logic [AXW_BEAT_AW-1:0] awaddr_q;
  logic [AXI_LEN_W-1:0] awlen_q;

  // READ SIDE
  logic [BUF_CW-1:0] held_q;  // beats in the buffer not yet read
  logic [BUF_CW-1:0] credit_q;  // beats of offered bursts not yet read
  logic [BUF_AW-1:0] rd_ptr_q;
  logic [AXW_CHUNK_W-1:0] read_lo_q;
  logic [AXW_LEN_W-1:0] read_left_q;
  logic fetch;
  logic fetch_q;
  logic fetch_last_q;
  logic [AXI_DATA_W-1:0] ram_rd_data;
  logic [PF_CW-1:0] prefetch_count;
  logic w_take;

  // The prefetch never takes more than it has room for.
  /* verilator lint_off UNUSEDSIGNAL */
  logic prefetch_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // RESPONSE SIDE
  logic resp_take;
  logic resp_error;
  logic error_sticky_q;
  logic error_irq_q;

  // JOB
  // The ready outputs come from flops only, because a path from the clear input
  // to an output has no time in the unit budget. A job taken in the clock of
  // a clear is dropped at once instead.
  assign axw_job_req_ready = live_q && !job_active_q;
  assign job_take = job_axw_req_valid && axw_job_req_ready;
  assign job_finish = job_active_q && !job_drop_q && fill_left_q == '0 && outstanding_q == '0 &&
      (waiting_q == '0 || job_error_q);
  assign drop_finish = job_active_q && job_drop_q && outstanding_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      job_error_q  <= 1'b0;
      job_drop_q   <= 1'b0;
    end else if (job_take) begin
      job_active_q <= 1'b1;
      job_error_q  <= 1'b0;
      job_drop_q   <= ctrl_axw_clear;
    end else if (job_finish || drop_finish) begin
      job_active_q <= 1'b0;
      job_error_q  <= 1'b0;
      job_drop_q   <= 1'b0;
    end else begin
      if (resp_error) begin
        job_error_q <= 1'b1;
      end
      if (ctrl_axw_clear && job_active_q) begin
        job_drop_q <= 1'b1;
      end
    end
  end

  assign axw_job_done = job_finish;
  assign axw_job_error = job_finish && job_error_q;
  assign axw_ctrl_idle = !job_active_q;

  // SOURCE SIDE
  // After an error the rest of the job is taken and discarded, so the source
  // always runs to its last beat.
  assign axw_job_data_ready = job_active_q && !job_drop_q && fill_left_q != '0 &&
      (job_error_q || held_q != BUF_CW'(AXW_BUF_BEATS));
  assign data_take = job_axw_data_valid && axw_job_data_ready;
  assign buf_write = data_take && !job_error_q;
  assign burst_filled = buf_write && (fill_lo_q == '1 || fill_left_q == AXW_LEN_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_left_q <= '0;
      fill_lo_q   <= '0;
      wr_ptr_q    <= '0;
    end else if (job_take) begin
      fill_left_q <= job_axw_req.beats;
      fill_lo_q   <= job_axw_req.addr[AXW_CHUNK_W-1:0];
      wr_ptr_q    <= '0;
    end else begin
      if (data_take) begin
        fill_left_q <= fill_left_q - AXW_LEN_W'(1);
        fill_lo_q   <= fill_lo_q + AXW_CHUNK_W'(1);
      end
      if (buf_write) begin
        wr_ptr_q <= wr_ptr_q + BUF_AW'(1);
      end
    end
  end

  ib_ram_1r1w #(
      .DEPTH(AXW_BUF_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .clk(clk),
      .wr_en(buf_write),
      .wr_addr(wr_ptr_q),
      .wr_data(job_axw_data),
      .rd_en(fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  // OFFER SIDE
  // A burst is offered once all its beats are held, so it never waits on the
  // source. An error response stops offers in the clock it is taken.
  assign plan_edge = AXW_BLEN_W'(AXW_BURST_MAX) - AXW_BLEN_W'(plan_addr_q[AXW_CHUNK_W-1:0]);
  assign plan_len = (plan_left_q < AXW_LEN_W'(plan_edge)) ? AXW_BLEN_W'(plan_left_q) : plan_edge;
  assign offer_stop = job_error_q || job_drop_q || ctrl_axw_clear || resp_error;
  assign offer = job_active_q && !offer_stop && waiting_q != '0 &&
      outstanding_q != OUT_CW'(AXW_OUTSTANDING) && (!awvalid_q || axi_awready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_addr_q <= '0;
      plan_left_q <= '0;
      waiting_q   <= '0;
    end else if (job_take) begin
      plan_addr_q <= job_axw_req.addr;
      plan_left_q <= job_axw_req.beats;
      waiting_q   <= '0;
    end else begin
      if (offer) begin
        plan_addr_q <= {
          plan_addr_q[AXW_BEAT_AW-1:AXW_CHUNK_W] + (AXW_BEAT_AW - AXW_CHUNK_W)'(1), AXW_CHUNK_W'(0)
        };
        plan_left_q <= plan_left_q - AXW_LEN_W'(plan_len);
      end
      if (burst_filled != offer) begin
        waiting_q <= burst_filled ? waiting_q + WAIT_CW'(1) : waiting_q - WAIT_CW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (offer) begin
      awvalid_q <= 1'b1;
    end else if (axi_awready) begin
      awvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (offer) begin
      awaddr_q <= plan_addr_q;
      awlen_q  <= AXI_LEN_W'(plan_len - AXW_BLEN_W'(1));
    end
  end

  assign axi_awid = AXW_ID;
  assign axi_awaddr = {awaddr_q, AXW_BEAT_LSB'(0)};
  assign axi_awlen = awlen_q;
  assign axi_awsize = AXW_SIZE;
  assign axi_awburst = AXI_BURST_INCR;
  assign axi_awlock = 1'b0;
  assign axi_awcache = AXW_CACHE;
  assign axi_awprot = AXW_PROT;
  assign axi_awvalid = awvalid_q;

  // READ SIDE
  // The read decision counts the beat leaving the port in the same clock, so
  // two prefetch entries keep W at one beat a clock.
  assign w_take = axi_wvalid && axi_wready;
  assign fetch = credit_q != '0 &&
      PF_SUM_W'(prefetch_count) + PF_SUM_W'(fetch_q) < PF_SUM_W'(PREFETCH) + PF_SUM_W'(w_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      credit_q <= '0;
      rd_ptr_q <= '0;
      read_lo_q <= '0;
      read_left_q <= '0;
    end else if (job_take) begin
      held_q <= '0;
      credit_q <= '0;
      rd_ptr_q <= '0;
      read_lo_q <= job_axw_req.addr[AXW_CHUNK_W-1:0];
      read_left_q <= job_axw_req.beats;
    end else begin
      if (buf_write != fetch) begin
        held_q <= buf_write ? held_q + BUF_CW'(1) : held_q - BUF_CW'(1);
      end
      if (offer || fetch) begin
        credit_q <= credit_q + (offer ? BUF_CW'(plan_len) : '0) - (fetch ? BUF_CW'(1) : '0);
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + BUF_AW'(1);
        read_lo_q <= read_lo_q + AXW_CHUNK_W'(1);
        read_left_q <= read_left_q - AXW_LEN_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
      fetch_last_q <= 1'b0;
    end else begin
      fetch_q <= fetch;
      fetch_last_q <= fetch && (read_lo_q == '1 || read_left_q == AXW_LEN_W'(1));
    end
  end

  ib_fifo #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(fetch_q),
      .in_ready(prefetch_ready),
      .in_data({fetch_last_q, ram_rd_data}),
      .out_valid(axi_wvalid),
      .out_ready(axi_wready),
      .out_data({axi_wlast, axi_wdata}),
      .count(prefetch_count)
  );

  assign axi_wstrb  = '1;

  // RESPONSE SIDE
  // A response with no burst outstanding can only follow a reset that the
  // interconnect did not see, and it is dropped.
  assign resp_take  = axi_bvalid && live_q && outstanding_q != '0;
  assign resp_error = resp_take && axi_bresp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      error_sticky_q <= 1'b0;
      error_irq_q <= 1'b0;
    end else begin
      if (offer != resp_take) begin
        outstanding_q <= offer ? outstanding_q + OUT_CW'(1) : outstanding_q - OUT_CW'(1);
      end
      if (resp_error) begin
        error_sticky_q <= 1'b1;
      end else if (ctrl_axw_error_clear) begin
        error_sticky_q <= 1'b0;
      end
      error_irq_q <= resp_error;
    end
  end

  assign axi_bready = live_q;
  assign axw_ctrl_error = error_sticky_q;
  assign axw_ctrl_error_irq = error_irq_q;

endmodule
