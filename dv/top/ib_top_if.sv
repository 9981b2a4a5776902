interface ib_top_if
  import ib_pkg::*;
(
    input logic clk
);

  logic                   rst_n;

  // APB4
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [     15:0]       paddr;
  logic [     31:0]       pwdata;
  logic [      3:0]       pstrb;
  logic [      2:0]       pprot;
  logic [     31:0]       prdata;
  logic                   pready;
  logic                   pslverr;

  // INPUT LANES
  logic [LANES-1:0]       rx_tvalid;
  logic [LANES-1:0]       rx_tready;
  logic [LANES-1:0][31:0] rx_tdata;
  logic [LANES-1:0]       rx_tuser;

  // OUTPUT LANES
  logic [LANES-1:0]       tx_tvalid;
  logic [LANES-1:0]       tx_tready;
  logic [LANES-1:0][63:0] tx_tdata;
  logic [LANES-1:0][ 7:0] tx_tkeep;
  logic [LANES-1:0]       tx_tuser;

  logic                   irq;

endinterface
