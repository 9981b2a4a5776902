// Async-load flop as a plain flop with the load folded into its next state.
(* techmap_celltype = "$aldff" *)
module aldff2dff (CLK, ALOAD, AD, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  parameter ALOAD_POLARITY = 1;

  input CLK, ALOAD;
  (* force_downto *)
  input [WIDTH-1:0] AD;
  (* force_downto *)
  input [WIDTH-1:0] D;
  (* force_downto *)
  output reg [WIDTH-1:0] Q;

  wire [WIDTH-1:0] next_q = (ALOAD == ALOAD_POLARITY) ? AD : D;
  wire [1023:0] _TECHMAP_DO_ = "proc;;";

  if (CLK_POLARITY)
    always @(posedge CLK) Q <= next_q;
  else
    always @(negedge CLK) Q <= next_q;
endmodule
