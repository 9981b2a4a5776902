// Step scale and clamp of ib_sgr_pe_update against the lower bound test of mutant M235.
module ib_mutant_m235_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    // Widths as ib_sgr_pe_update declares them
    localparam int unsigned DU_W = KX_W + SGR_X_W + 1,
    localparam int unsigned WIDE_W = DU_W + SGR_U_W + 2,
    localparam int unsigned MAX_RIGHT = DU_W + 1,
    localparam int unsigned MAX_LEFT = SGR_U_W + 2,
    localparam int signed CLAMP = 2 ** SGR_U_W
) (
    input logic clk,

    input logic signed [ DU_W-1:0] du,
    input logic signed [PFX_W-1:0] du_scale
);

  function automatic logic signed [WIDE_W-1:0] scaled(input logic signed [DU_W-1:0] value,
                                                      input logic signed [PFX_W-1:0] scale);
    logic [PFX_W-1:0] amount;
    if (value == '0) begin
      scaled = '0;
    end else if (scale >= 0) begin
      if (scale > PFX_W'(MAX_LEFT)) begin
        scaled = value[DU_W-1] ? -WIDE_W'(CLAMP) : WIDE_W'(CLAMP);
      end else begin
        scaled = WIDE_W'(value) <<< scale;
      end
    end else begin
      amount = -scale;
      if (amount > PFX_W'(MAX_RIGHT)) begin
        scaled = '0;
      end else begin
        scaled = (WIDE_W'(value) + (WIDE_W'(1) <<< (amount - 1))) >>> amount;
      end
    end
  endfunction

  function automatic logic signed [SGR_U_W+1:0] clamp_gold(input logic signed [WIDE_W-1:0] wide);
    if (wide > WIDE_W'(CLAMP)) begin
      clamp_gold = (SGR_U_W + 2)'(CLAMP);
    end else if (wide < -WIDE_W'(CLAMP)) begin
      clamp_gold = -(SGR_U_W + 2)'(CLAMP);
    end else begin
      clamp_gold = (SGR_U_W + 2)'(wide);
    end
  endfunction

  function automatic logic signed [SGR_U_W+1:0] clamp_mutant(input logic signed [WIDE_W-1:0] wide);
    if (wide > WIDE_W'(CLAMP)) begin
      clamp_mutant = (SGR_U_W + 2)'(CLAMP);
    end else if (wide <= -WIDE_W'(CLAMP)) begin
      clamp_mutant = -(SGR_U_W + 2)'(CLAMP);
    end else begin
      clamp_mutant = (SGR_U_W + 2)'(wide);
    end
  endfunction

  logic signed [WIDE_W-1:0] wide;

  assign wide = scaled(du, du_scale);

  // At wide = -2^24 the clamp and the plain cast give the same 26-bit value.
  always_comb begin
    a_m235_equal : assert (clamp_gold(wide) == clamp_mutant(wide));
    a_m235_bound : assert (clamp_gold(-WIDE_W'(CLAMP)) == -(SGR_U_W + 2)'(CLAMP));
  end

endmodule
