// State reads of a PE visit: store and working copy addresses, the copy RAMs and the read data.
module ib_sgr_pe_read
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic back_phase,

    // VISIT DECISION
    input logic               pick,
    input logic [ NCNT_W-1:0] pick_len,
    input logic               pick_store,
    input logic               pick_side,
    input logic [ CBIN_W-1:0] pick_bin,
    input logic [UADDR_W-1:0] pick_uaddr,  // first u word of the visit
    input logic [ WC_UAW-1:0] pick_caddr,  // the same in the working copy
    input logic [ BEAM_W-1:0] pick_beam,

    // STATE BANKS
    output logic                 d_rd_en,
    output logic   [TST_DAW-1:0] d_rd_addr,
    input  ib_dq_t               d_rd_data,
    output logic                 u_rd_en,
    output logic   [UADDR_W-1:0] u_rd_addr,
    output logic   [ CBIN_W-1:0] u_rd_bin,
    input  ib_u_t                u_rd_data,

    // WORKING COPY WRITES
    input logic                   wc_d_wr_en,
    input logic      [WC_DAW-1:0] wc_d_wr_addr,
    input ib_dq_t                 wc_d_wr_data,
    input logic                   wc_u_wr_en,
    input logic      [WC_UAW-1:0] wc_u_wr_addr,
    input ib_u_t                  wc_u_wr_data,
    input logic                   z_wr_en,
    input logic      [WC_ZAW-1:0] z_wr_addr,
    input ib_sgr_x_t              z_wr_data,

    // READ DATA, registered at the head pop
    output ib_dq_t    dq,
    output ib_u_t     u_word,
    output ib_sgr_x_t zv
);

  // STATE READS
  // d at the decision, then one u word a clock for every element after the
  // head. Training rows and the first loading row of a bin read the store,
  // every other row the working copy. A backward solve visit serves the
  // other row of the side and walks its u words downwards, in stream order,
  // from the first address it is given.
  logic read_q;
  logic u_read_q;
  logic read_store_q;
  logic [NCNT_W-1:0] u_left_q;
  logic [TST_RD_LAT-1:0] d_return_q;
  logic [TST_RD_LAT-1:0] u_return_q;
  logic [TST_RD_LAT-1:0] store_q;
  logic u_down_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      u_read_q <= 1'b0;
      u_left_q <= '0;
      d_return_q <= '0;
      u_return_q <= '0;
    end else if (clear) begin
      read_q <= 1'b0;
      u_read_q <= 1'b0;
      u_left_q <= '0;
      d_return_q <= '0;
      u_return_q <= '0;
    end else begin
      read_q <= pick;
      d_return_q <= {d_return_q[TST_RD_LAT-2:0], read_q};
      u_return_q <= {u_return_q[TST_RD_LAT-2:0], u_read_q};
      if (pick) begin
        u_read_q <= pick_len > NCNT_W'(1);
        u_left_q <= (pick_len > NCNT_W'(1)) ? pick_len - NCNT_W'(2) : '0;
      end else begin
        u_read_q <= u_left_q != '0;
        if (u_left_q != '0) u_left_q <= u_left_q - NCNT_W'(1);
      end
    end
  end

  // The source flag of a read travels beside it to the data.
  logic [WC_UAW-1:0] wc_u_rd_addr_q;
  logic [WC_DAW-1:0] wc_d_rd_addr_q;
  logic [WC_ZAW-1:0] wc_z_rd_addr_q;

  always_ff @(posedge clk) begin
    if (pick) begin
      read_store_q <= pick_store;
      d_rd_addr <= {pick_bin, pick_side};
      u_rd_bin <= pick_bin;
      wc_d_rd_addr_q <= {pick_bin[SLOT_WC_W-1:0], pick_side};
      wc_z_rd_addr_q <= {pick_bin[SLOT_WC_W-1:0], pick_beam, pick_side};
      u_down_q <= back_phase;
      u_rd_addr <= pick_uaddr;
      wc_u_rd_addr_q <= pick_caddr;
    end else if (u_left_q != '0) begin
      u_rd_addr <= u_down_q ? u_rd_addr - UADDR_W'(1) : u_rd_addr + UADDR_W'(1);
      wc_u_rd_addr_q <= u_down_q ? wc_u_rd_addr_q - WC_UAW'(1) : wc_u_rd_addr_q + WC_UAW'(1);
    end
  end

  always_ff @(posedge clk) begin
    store_q <= {store_q[TST_RD_LAT-2:0], read_store_q};
  end

  assign d_rd_en = read_q && read_store_q;
  assign u_rd_en = u_read_q && read_store_q;

  // WORKING COPY
  // The copy answers in one clock and is registered once, so its data lines
  // up with the store's two-clock reads.
  ib_dq_t wc_d_rd_data;
  ib_u_t wc_u_rd_data;
  ib_sgr_x_t wc_z_rd_data;
  ib_dq_t wc_d_q;
  ib_u_t wc_u_q;
  ib_sgr_x_t z_q;

  ib_ram_1r1w #(
      .DEPTH(WC_DEPTH_D),
      .WIDTH($bits(ib_dq_t))
  ) u_wc_d (
      .clk(clk),
      .wr_en(wc_d_wr_en),
      .wr_addr(wc_d_wr_addr),
      .wr_data(wc_d_wr_data),
      .rd_en(read_q && !read_store_q),
      .rd_addr(wc_d_rd_addr_q),
      .rd_data(wc_d_rd_data)
  );

  ib_ram_1r1w #(
      .DEPTH(WC_DEPTH_U),
      .WIDTH($bits(ib_u_t))
  ) u_wc_u (
      .clk(clk),
      .wr_en(wc_u_wr_en),
      .wr_addr(wc_u_wr_addr),
      .wr_data(wc_u_wr_data),
      .rd_en(u_read_q && !read_store_q),
      .rd_addr(wc_u_rd_addr_q),
      .rd_data(wc_u_rd_data)
  );

  ib_ram_1r1w #(
      .DEPTH(WC_DEPTH_Z),
      .WIDTH($bits(ib_sgr_x_t))
  ) u_wc_z (
      .clk(clk),
      .wr_en(z_wr_en),
      .wr_addr(z_wr_addr),
      .wr_data(z_wr_data),
      .rd_en(read_q && back_phase),
      .rd_addr(wc_z_rd_addr_q),
      .rd_data(wc_z_rd_data)
  );

  always_ff @(posedge clk) begin
    if (d_return_q[0]) begin
      wc_d_q <= wc_d_rd_data;
      z_q <= wc_z_rd_data;
    end
    if (u_return_q[0]) wc_u_q <= wc_u_rd_data;
  end

  // READ DATA
  always_ff @(posedge clk) begin
    if (d_return_q[TST_RD_LAT-1]) begin
      dq <= store_q[TST_RD_LAT-1] ? d_rd_data : wc_d_q;
      zv <= z_q;
    end
    if (u_return_q[TST_RD_LAT-1]) u_word <= store_q[TST_RD_LAT-1] ? u_rd_data : wc_u_q;
  end

endmodule
