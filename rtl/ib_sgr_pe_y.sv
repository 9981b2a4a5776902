// Backward solve right-hand side of a PE: y = z q r in the stream format.
module ib_sgr_pe_y
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    localparam int unsigned P_W = SGR_X_W + PF_M_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic             start,                  // head of a backward solve visit
    input  logic       [1:0] start_slot,
    input  ib_pf_t           start_q,
    input  ib_sgr_pf_t       start_r,
    input  ib_sgr_x_t        start_z,
    output ib_sgr_x_t        y_value   [BACK_SLOTS], // five clocks after start

    // PRODUCTS, formed by the scalar path's kap and kx multipliers
    output logic                     mul_valid,
    output ib_sgr_pf_t               mul_a,
    output ib_sgr_pf_t               mul_b,
    input  ib_sgr_pf_t               mul_product,
    output logic                     part_valid,
    output ib_sgr_x_t                part_x,
    output logic        [PF_M_W-1:0] part_m,
    input  logic signed [   P_W-1:0] part_re,
    input  logic signed [   P_W-1:0] part_im
);

  localparam int unsigned WIDE_W = P_W + SLV_V_W + 1;
  localparam int unsigned MAX_RIGHT = P_W + 1;  // any larger right shift rounds to zero
  localparam int unsigned MAX_LEFT = SLV_V_W;  // any larger left shift of a nonzero value saturates
  localparam int signed V_TOP = 2 ** (SLV_V_W - 1) - 1;
  localparam int signed V_BOTTOM = -(2 ** (SLV_V_W - 1));

  logic [4:1] valid_q;
  logic [1:0] slot_q[1:4];
  ib_sgr_x_t z_q[1:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:1], start};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      slot_q[1] <= start_slot;
      z_q[1] <= start_z;
    end
    if (valid_q[1]) z_q[2] <= z_q[1];
    for (int stage = 2; stage <= 4; stage++) begin
      if (valid_q[stage-1]) slot_q[stage] <= slot_q[stage-1];
    end
  end

  // S0 TO S2 qr = mul(q, r)
  ib_sgr_pf_t qr;

  assign mul_valid = start;
  assign mul_a.man = start_q.man;
  assign mul_a.exp = PFX_W'(start_q.exp);
  assign mul_b = start_r;
  assign qr = mul_product;

  // S2 TO S4 z qr.m
  logic signed [PFX_W-1:0] shift_s3_q;
  logic signed [PFX_W-1:0] shift_s4_q;

  assign part_valid = valid_q[2];
  assign part_x = z_q[2];
  assign part_m = qr.man;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      shift_s3_q <= qr.exp + PFX_W'(Y_SHIFT);
    end
    if (valid_q[3]) begin
      shift_s4_q <= shift_s3_q;
    end
  end

  // S4 SCALE BY 2^t, ROUND AND SATURATE
  function automatic logic signed [SLV_V_W-1:0] scale_sat(input logic signed [P_W-1:0] value,
                                                          input logic signed [PFX_W-1:0] shift);
    logic signed [WIDE_W-1:0] wide;
    logic [PFX_W-1:0] amount;
    if (value == '0) begin
      wide = '0;
    end else if (shift >= 0) begin
      if (shift > PFX_W'(MAX_LEFT)) begin
        wide = value[P_W-1] ? WIDE_W'(V_BOTTOM) : WIDE_W'(V_TOP);
      end else begin
        wide = WIDE_W'(value) <<< shift;
      end
    end else begin
      amount = -shift;
      if (amount > PFX_W'(MAX_RIGHT)) begin
        wide = '0;
      end else begin
        wide = (WIDE_W'(value) + (WIDE_W'(1) <<< (amount - 1))) >>> amount;
      end
    end
    if (wide > WIDE_W'(V_TOP)) begin
      scale_sat = SLV_V_W'(V_TOP);
    end else if (wide < WIDE_W'(V_BOTTOM)) begin
      scale_sat = SLV_V_W'(V_BOTTOM);
    end else begin
      scale_sat = SLV_V_W'(wide);
    end
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      y_value[slot_q[4]].re <= scale_sat(part_re, shift_s4_q);
      y_value[slot_q[4]].im <= scale_sat(part_im, shift_s4_q);
    end
  end

endmodule
