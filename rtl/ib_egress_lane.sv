// One output lane: a 64-beat FIFO in RAM feeding an AXI4-Stream output register.
module ib_egress_lane #(
    parameter int unsigned WIDTH = 66,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned FLAG_W = 2,  // top bits of an entry, kept in flops
    localparam int unsigned SKID = 3,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             hold,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             drop,
    output logic [   CW-1:0] count,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic [AW-1:0] wr_ptr_q;
  logic [AW-1:0] rd_ptr_q;
  logic [CW-1:0] ram_count_q;
  logic push;
  logic fetch;
  logic fetch_q;
  logic [WIDTH-1:0] ram_rd_data;
  logic skid_valid;
  logic skid_pop;
  logic [WIDTH-1:0] skid_head;
  logic [$clog2(SKID+1)-1:0] skid_count;

  // A fetch is issued only into a free skid entry.
  /* verilator lint_off UNUSEDSIGNAL */
  logic skid_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign count = ram_count_q + CW'(fetch_q) + CW'(skid_count);
  assign push  = in_valid && count != CW'(DEPTH);

  // BODY
  // The flags get a RAM of their own, which stays in flops, so the samples
  // fill one 64-bit macro column instead of spilling two bits into a second.
  ib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH - FLAG_W)
  ) u_ram (
      .clk(clk),
      .wr_en(push),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data[WIDTH-FLAG_W-1:0]),
      .rd_en(fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data[WIDTH-FLAG_W-1:0])
  );

  ib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(FLAG_W)
  ) u_flag_ram (
      .clk(clk),
      .wr_en(push),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data[WIDTH-1:WIDTH-FLAG_W]),
      .rd_en(fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data[WIDTH-1:WIDTH-FLAG_W])
  );

  assign fetch = ram_count_q != '0 && 2'(skid_count) + 2'(fetch_q) < 2'(SKID);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      fetch_q <= 1'b0;
      drop <= 1'b0;
    end else if (clear) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      fetch_q <= 1'b0;
      drop <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + AW'(1);
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + AW'(1);
      end
      if (push != fetch) begin
        ram_count_q <= push ? ram_count_q + CW'(1) : ram_count_q - CW'(1);
      end
      fetch_q <= fetch;
      drop <= in_valid && !push;
    end
  end

  ib_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(SKID)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(fetch_q),
      .in_ready(skid_ready),
      .in_data(ram_rd_data),
      .out_valid(skid_valid),
      .out_ready(skid_pop),
      .out_data(skid_head),
      .count(skid_count)
  );

  // OUTPUT REGISTER
  // A beat on offer stays until the sink takes it, through hold and clear,
  // so tvalid never falls without a handshake.
  assign skid_pop = skid_valid && !hold && (!out_valid || out_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (skid_pop) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_pop) begin
      out_data <= skid_head;
    end
  end

endmodule
