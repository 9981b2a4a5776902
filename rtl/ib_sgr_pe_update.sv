// Delayed u update of a PE: u' = sat(u + k x'), one element a clock.
module ib_sgr_pe_update
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // ELEMENTS OF THE STREAM (x' and the u it was formed with)
    input logic      element_valid,
    input ib_sgr_x_t element_x,
    input ib_u_t     element_u,

    // GAIN OF THE VISIT
    input logic                      start,         // first element of the visit is read now
    input logic        [ NCNT_W-1:0] start_len,
    input logic        [UADDR_W-1:0] start_addr,
    input logic        [        1:0] start_target,  // store, working copy, or neither
    input logic signed [   KX_W-1:0] kx_re,         // from the clock after start
    input logic signed [   KX_W-1:0] kx_im,
    input logic signed [  PFX_W-1:0] kx_scale,

    // u WRITE
    output logic  [        1:0] u_wr_target,
    output logic  [UADDR_W-1:0] u_wr_addr,
    output ib_u_t               u_wr_data
);

  localparam int unsigned HALF = SGR_X_W / 2;
  localparam int unsigned PART_W = KX_W + HALF + 1;
  localparam int unsigned DU_W = KX_W + SGR_X_W + 1;  // complex product part
  localparam int unsigned WIDE_W = DU_W + SGR_U_W + 2;
  localparam int unsigned MAX_RIGHT = DU_W + 1;  // any larger right shift rounds to zero
  localparam int unsigned MAX_LEFT = SGR_U_W + 2;  // any larger left shift of a nonzero value clamps
  localparam int signed CLAMP = 2 ** SGR_U_W;
  localparam int signed U_TOP = 2 ** (SGR_U_W - 1) - 1;
  localparam int signed U_BOTTOM = -(2 ** (SGR_U_W - 1));

  typedef struct packed {
    ib_sgr_x_t x;
    ib_u_t     u;
  } element_t;

  // DELAY LINE
  // Every element comes back DELAY + 1 clocks after it is written, exactly
  // when its visit's kx is ready. The line shifts every clock, which costs
  // no multiplexers, where a ring in flops needed a read multiplexer and a
  // write enable per bit.
  element_t delay_q [1:DELAY+1];
  element_t delayed;

  always_ff @(posedge clk) begin
    if (element_valid) begin
      delay_q[1] <= {element_x, element_u};
    end
    for (int stage = 2; stage <= DELAY + 1; stage++) begin
      delay_q[stage] <= delay_q[stage-1];
    end
  end

  assign delayed = delay_q[DELAY+1];

  // READ SEQUENCE
  logic read_valid;
  logic [NCNT_W-1:0] read_left_q;
  logic [UADDR_W-1:0] read_addr_q;
  logic [UADDR_W-1:0] read_addr;
  logic [1:0] read_target_q;
  logic [1:0] read_target;

  assign read_valid  = (start && start_len > NCNT_W'(1)) || read_left_q != '0;
  assign read_addr   = start ? start_addr : read_addr_q;
  assign read_target = start ? start_target : read_target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_left_q <= '0;
    end else if (clear) begin
      read_left_q <= '0;
    end else if (start) begin
      read_left_q <= (start_len > NCNT_W'(1)) ? start_len - NCNT_W'(2) : '0;
    end else if (read_left_q != '0) begin
      read_left_q <= read_left_q - NCNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_addr_q   <= read_addr + UADDR_W'(1);
      read_target_q <= read_target;
    end
  end

  // D1 PARTIAL PRODUCTS kx x'
  logic valid_d1_q;
  logic valid_d2_q;
  logic valid_d3_q;
  logic valid_d4_q;
  logic [UADDR_W-1:0] addr_d1_q;
  logic [UADDR_W-1:0] addr_d2_q;
  logic [UADDR_W-1:0] addr_d3_q;
  logic [UADDR_W-1:0] addr_d4_q;
  logic [1:0] target_d1_q;
  logic [1:0] target_d2_q;
  logic [1:0] target_d3_q;
  logic [1:0] target_d4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1_q <= 1'b0;
      valid_d2_q <= 1'b0;
      valid_d3_q <= 1'b0;
      valid_d4_q <= 1'b0;
    end else if (clear) begin
      valid_d1_q <= 1'b0;
      valid_d2_q <= 1'b0;
      valid_d3_q <= 1'b0;
      valid_d4_q <= 1'b0;
    end else begin
      valid_d1_q <= read_valid;
      valid_d2_q <= valid_d1_q;
      valid_d3_q <= valid_d2_q;
      valid_d4_q <= valid_d3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) addr_d1_q <= read_addr;
    if (valid_d1_q) addr_d2_q <= addr_d1_q;
    if (valid_d2_q) addr_d3_q <= addr_d2_q;
    if (valid_d3_q) addr_d4_q <= addr_d3_q;
    if (read_valid) target_d1_q <= read_target;
    if (valid_d1_q) target_d2_q <= target_d1_q;
    if (valid_d2_q) target_d3_q <= target_d2_q;
    if (valid_d3_q) target_d4_q <= target_d3_q;
  end

  logic signed [PART_W-1:0] rr_high_d2_q;
  logic signed [PART_W-1:0] rr_low_d2_q;
  logic signed [PART_W-1:0] ii_high_d2_q;
  logic signed [PART_W-1:0] ii_low_d2_q;
  logic signed [PART_W-1:0] ri_high_d2_q;
  logic signed [PART_W-1:0] ri_low_d2_q;
  logic signed [PART_W-1:0] ir_high_d2_q;
  logic signed [PART_W-1:0] ir_low_d2_q;
  ib_u_t u_d2_q;
  logic signed [PFX_W-1:0] scale_d2_q;
  ib_sgr_x_t x_d1;

  assign x_d1 = delayed.x;

  always_ff @(posedge clk) begin
    if (valid_d1_q) begin
      rr_high_d2_q <= kx_re * $signed(x_d1.re[SGR_X_W-1:HALF]);
      rr_low_d2_q  <= kx_re * $signed({1'b0, x_d1.re[HALF-1:0]});
      ii_high_d2_q <= kx_im * $signed(x_d1.im[SGR_X_W-1:HALF]);
      ii_low_d2_q  <= kx_im * $signed({1'b0, x_d1.im[HALF-1:0]});
      ri_high_d2_q <= kx_re * $signed(x_d1.im[SGR_X_W-1:HALF]);
      ri_low_d2_q  <= kx_re * $signed({1'b0, x_d1.im[HALF-1:0]});
      ir_high_d2_q <= kx_im * $signed(x_d1.re[SGR_X_W-1:HALF]);
      ir_low_d2_q  <= kx_im * $signed({1'b0, x_d1.re[HALF-1:0]});
      u_d2_q       <= delayed.u;
      scale_d2_q   <= kx_scale;
    end
  end

  // D2 COMPLEX PRODUCT
  logic signed [DU_W-1:0] du_re_d3_q;
  logic signed [DU_W-1:0] du_im_d3_q;
  ib_u_t u_d3_q;
  logic signed [PFX_W-1:0] scale_d3_q;

  always_ff @(posedge clk) begin
    if (valid_d2_q) begin
      du_re_d3_q <= (DU_W'(rr_high_d2_q) <<< HALF) + DU_W'(rr_low_d2_q)
          - (DU_W'(ii_high_d2_q) <<< HALF) - DU_W'(ii_low_d2_q);
      du_im_d3_q <= (DU_W'(ri_high_d2_q) <<< HALF) + DU_W'(ri_low_d2_q)
          + (DU_W'(ir_high_d2_q) <<< HALF) + DU_W'(ir_low_d2_q);
      u_d3_q <= u_d2_q;
      scale_d3_q <= scale_d2_q;
    end
  end

  // D3 SCALE BY 2^t AND CLAMP TO +-2^SGR_U_W
  function automatic logic signed [SGR_U_W+1:0] scale_clamp(input logic signed [DU_W-1:0] value,
                                                            input logic signed [PFX_W-1:0] scale);
    logic signed [WIDE_W-1:0] wide;
    logic [PFX_W-1:0] amount;
    if (value == '0) begin
      wide = '0;
    end else if (scale >= 0) begin
      if (scale > PFX_W'(MAX_LEFT)) begin
        wide = value[DU_W-1] ? -WIDE_W'(CLAMP) : WIDE_W'(CLAMP);
      end else begin
        wide = WIDE_W'(value) <<< scale;
      end
    end else begin
      amount = -scale;
      if (amount > PFX_W'(MAX_RIGHT)) begin
        wide = '0;
      end else begin
        wide = (WIDE_W'(value) + (WIDE_W'(1) <<< (amount - 1))) >>> amount;
      end
    end
    if (wide > WIDE_W'(CLAMP)) begin
      scale_clamp = (SGR_U_W + 2)'(CLAMP);
    end else if (wide < -WIDE_W'(CLAMP)) begin
      scale_clamp = -(SGR_U_W + 2)'(CLAMP);
    end else begin
      scale_clamp = (SGR_U_W + 2)'(wide);
    end
  endfunction

  logic signed [SGR_U_W+1:0] step_re_d4_q;
  logic signed [SGR_U_W+1:0] step_im_d4_q;
  ib_u_t u_d4_q;

  always_ff @(posedge clk) begin
    if (valid_d3_q) begin
      step_re_d4_q <= scale_clamp(du_re_d3_q, scale_d3_q);
      step_im_d4_q <= scale_clamp(du_im_d3_q, scale_d3_q);
      u_d4_q <= u_d3_q;
    end
  end

  // D4 u' = sat(u + du)
  function automatic logic signed [SGR_U_W-1:0] sat_u(input logic signed [SGR_U_W+2:0] value);
    if (value > (SGR_U_W + 3)'(U_TOP)) begin
      sat_u = SGR_U_W'(U_TOP);
    end else if (value < (SGR_U_W + 3)'(U_BOTTOM)) begin
      sat_u = SGR_U_W'(U_BOTTOM);
    end else begin
      sat_u = SGR_U_W'(value);
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_wr_target <= '0;
    end else if (clear) begin
      u_wr_target <= '0;
    end else begin
      u_wr_target <= valid_d4_q ? target_d4_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d4_q) begin
      u_wr_addr <= addr_d4_q;
      u_wr_data.re <= sat_u((SGR_U_W + 3)'(u_d4_q.re) + (SGR_U_W + 3)'(step_re_d4_q));
      u_wr_data.im <= sat_u((SGR_U_W + 3)'(u_d4_q.im) + (SGR_U_W + 3)'(step_im_d4_q));
    end
  end

endmodule
