// Backward solve right-hand side of a PE: y = z q r in the stream format.
module ib_sgr_pe_y
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic             start,                  // head of a backward solve visit
    input  logic       [1:0] start_slot,
    input  ib_pf_t           start_q,
    input  ib_sgr_pf_t       start_r,
    input  ib_sgr_x_t        start_z,
    output ib_sgr_x_t        y_value   [BACK_SLOTS]  // five clocks after start
);

  localparam int unsigned HALF = PF_M_W / 2;
  localparam int unsigned PART_W = SGR_X_W + HALF + 1;
  localparam int unsigned P_W = SGR_X_W + PF_M_W + 1;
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
  ib_sgr_pf_t q_wide;
  ib_sgr_pf_t qr;

  assign q_wide.man = start_q.man;
  assign q_wide.exp = PFX_W'(start_q.exp);

  ib_sgr_pfmul u_qr (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start),
      .in_a(q_wide),
      .in_b(start_r),
      .adjust_s1('0),
      .out_value(qr)
  );

  // S2 PARTIAL PRODUCTS z qr.m
  logic signed [PART_W-1:0] re_high_s3_q;
  logic signed [PART_W-1:0] re_low_s3_q;
  logic signed [PART_W-1:0] im_high_s3_q;
  logic signed [PART_W-1:0] im_low_s3_q;
  logic signed [ PFX_W-1:0] shift_s3_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      re_high_s3_q <= z_q[2].re * $signed({1'b0, qr.man[PF_M_W-1:HALF]});
      re_low_s3_q  <= z_q[2].re * $signed({1'b0, qr.man[HALF-1:0]});
      im_high_s3_q <= z_q[2].im * $signed({1'b0, qr.man[PF_M_W-1:HALF]});
      im_low_s3_q  <= z_q[2].im * $signed({1'b0, qr.man[HALF-1:0]});
      shift_s3_q   <= qr.exp + PFX_W'(Y_SHIFT);
    end
  end

  // S3 SUM
  logic signed [  P_W-1:0] re_s4_q;
  logic signed [  P_W-1:0] im_s4_q;
  logic signed [PFX_W-1:0] shift_s4_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      re_s4_q <= (P_W'(re_high_s3_q) <<< HALF) + P_W'(re_low_s3_q);
      im_s4_q <= (P_W'(im_high_s3_q) <<< HALF) + P_W'(im_low_s3_q);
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
      y_value[slot_q[4]].re <= scale_sat(re_s4_q, shift_s4_q);
      y_value[slot_q[4]].im <= scale_sat(im_s4_q, shift_s4_q);
    end
  end

endmodule
