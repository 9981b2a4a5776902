// Leaf row of the M295 mutant against the original, at both widths ib_tst_adm uses.
module ib_mutant_eq_m295_fv
  import ib_pkg::*;
(
    input logic clk,
    input logic [SGR_D_W-1:0] trace,
    input logic [  NRG_W-1:0] energy
);

  // The leaf row is the only reader of the value, so equal leaves give an
  // equal length. The cast drops bit LEAVES - 1, which lies above the value
  // whenever the width is not a power of two.
  localparam int unsigned TRACE_LEAVES = 1 << $clog2(SGR_D_W);
  localparam int unsigned ENERGY_LEAVES = 1 << $clog2(NRG_W);

  logic [ TRACE_LEAVES-1:0] trace_gold;
  logic [ TRACE_LEAVES-1:0] trace_mutant;
  logic [ENERGY_LEAVES-1:0] energy_gold;
  logic [ENERGY_LEAVES-1:0] energy_mutant;

  // TRACE
  always_comb begin
    trace_gold   = '0;
    trace_mutant = '0;
    trace_gold   = TRACE_LEAVES'(trace);
    trace_mutant = (TRACE_LEAVES - 1)'(trace);
  end

  // ENERGY
  always_comb begin
    energy_gold   = '0;
    energy_mutant = '0;
    energy_gold   = ENERGY_LEAVES'(energy);
    energy_mutant = (ENERGY_LEAVES - 1)'(energy);
  end

  always_comb begin
    a_m295_trace : assert (trace_gold == trace_mutant);
    a_m295_energy : assert (energy_gold == energy_mutant);
  end

endmodule
