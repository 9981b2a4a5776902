// Bit length of an unsigned value from a leading-one tree.
module ib_tst_lod #(
    parameter  int unsigned WIDTH = 40,
    localparam int unsigned LEN_W = $clog2(WIDTH + 1)
) (
    input  logic [WIDTH-1:0] value,
    output logic [LEN_W-1:0] length
);

  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned LEAVES = 1 << LEVELS;

  // TREE
  // Node n of level l covers bits n 2^l to (n + 1) 2^l - 1. It holds whether
  // any bit is set and the offset of the highest one inside the node.
  logic [LEVELS:0][LEAVES-1:0] node_any;
  logic [LEVELS:0][LEAVES-1:0][LEVELS-1:0] node_pos;

  always_comb begin
    node_any = '0;
    node_pos = '0;
    node_any[0] = LEAVES'(value);
    for (int level = 1; level <= LEVELS; level++) begin
      for (int node = 0; node < (LEAVES >> level); node++) begin
        node_any[level][node] = node_any[level-1][2*node+1] || node_any[level-1][2*node];
        if (node_any[level-1][2*node+1]) begin
          node_pos[level][node] = node_pos[level-1][2*node+1] | LEVELS'(1 << (level - 1));
        end else begin
          node_pos[level][node] = node_pos[level-1][2*node];
        end
      end
    end
  end

  assign length = node_any[LEVELS][0] ? LEN_W'(node_pos[LEVELS][0]) + LEN_W'(1) : '0;

endmodule
