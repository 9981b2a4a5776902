// Flop with asynchronous set and reset of the ASAP7 library, written for Verilator.
//
// The library's sequential primitive is updated by Verilator in the active
// region, so with no delays a flop that feeds another flop passes its new value
// on in the same clock. This model updates like an RTL flop instead. Its ports,
// polarities and priority (SETN over RESETN) are those of the library cell.
// A release of one of SETN and RESETN while the other is still low is not
// modelled, because synthesis ties one of the two high on every flop.
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule
