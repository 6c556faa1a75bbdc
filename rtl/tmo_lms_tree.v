// Registered binary adder tree of signed leaves, one level a clock, exact.
module tmo_lms_tree #(
    parameter integer LEAVES = 16,  // a power of two
    parameter integer IN_W   = 23
) (
    input  wire                           clk,
    input  wire [        LEAVES*IN_W-1:0] tree_leaf,
    output wire [IN_W+$clog2(LEAVES)-1:0] tree_sum
);

  localparam integer LEVELS = $clog2(LEAVES);

  // Level l holds LEAVES >> l nodes of IN_W + l bits, packed one level after another.
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = LEAVES >> level;
      localparam integer W = IN_W + level;
      wire [NODES*W-1:0] value;

      if (level == 0) begin : g_leaves
        assign value = tree_leaf;
      end else begin : g_adds
        localparam integer PW = W - 1;
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire [PW-1:0] left = g_level[level-1].value[2*node*PW+:PW];
          wire [PW-1:0] right = g_level[level-1].value[(2*node+1)*PW+:PW];
          reg  [ W-1:0] sum;
          always @(posedge clk) begin
            sum <= {left[PW-1], left} + {right[PW-1], right};
          end
          assign value[node*W+:W] = sum;
        end
      end
    end
  endgenerate

  assign tree_sum = g_level[LEVELS].value;

endmodule
