// Three registered adder levels that sum up to eight signed leaves exactly.
module tmo_cnv_tree #(
    parameter integer LEAVES = 8,
    parameter integer IN_W   = 28,
    parameter integer OUT_W  = 31
) (
    input  wire                   clk,
    input  wire [LEAVES*IN_W-1:0] cnv_leaf,
    output wire [      OUT_W-1:0] cnv_sum
);

  // LEVEL SIZES
  // A level grows by one bit until it reaches OUT_W, which the caller sets
  // from the bound on the exact sum, so no level can wrap.
  localparam integer W1 = (IN_W + 1 < OUT_W) ? IN_W + 1 : OUT_W;
  localparam integer W2 = (IN_W + 2 < OUT_W) ? IN_W + 2 : OUT_W;
  localparam integer N1 = (LEAVES + 1) / 2;
  localparam integer N2 = (N1 + 1) / 2;

  wire [N1*W1-1:0] level1;
  wire [N2*W2-1:0] level2;
  reg  [OUT_W-1:0] level3;

  genvar node;

  // FIRST LEVEL
  generate
    for (node = 0; node < N1; node = node + 1) begin : g_level1
      wire [IN_W-1:0] left = cnv_leaf[2*node*IN_W+:IN_W];
      wire [  W1-1:0] left_ext = {{(W1 - IN_W + 1) {left[IN_W-1]}}, left[IN_W-2:0]};
      reg  [  W1-1:0] sum;

      if (2 * node + 1 < LEAVES) begin : g_pair
        wire [IN_W-1:0] right = cnv_leaf[(2*node+1)*IN_W+:IN_W];
        wire [  W1-1:0] right_ext = {{(W1 - IN_W + 1) {right[IN_W-1]}}, right[IN_W-2:0]};
        always @(posedge clk) begin
          sum <= left_ext + right_ext;
        end
      end else begin : g_pass
        always @(posedge clk) begin
          sum <= left_ext;
        end
      end

      assign level1[node*W1+:W1] = sum;
    end
  endgenerate

  // SECOND LEVEL
  generate
    for (node = 0; node < N2; node = node + 1) begin : g_level2
      wire [W1-1:0] left = level1[2*node*W1+:W1];
      wire [W2-1:0] left_ext = {{(W2 - W1 + 1) {left[W1-1]}}, left[W1-2:0]};
      reg  [W2-1:0] sum;

      if (2 * node + 1 < N1) begin : g_pair
        wire [W1-1:0] right = level1[(2*node+1)*W1+:W1];
        wire [W2-1:0] right_ext = {{(W2 - W1 + 1) {right[W1-1]}}, right[W1-2:0]};
        always @(posedge clk) begin
          sum <= left_ext + right_ext;
        end
      end else begin : g_pass
        always @(posedge clk) begin
          sum <= left_ext;
        end
      end

      assign level2[node*W2+:W2] = sum;
    end
  endgenerate

  // THIRD LEVEL
  generate
    if (N2 > 1) begin : g_level3_pair
      wire [   W2-1:0] left = level2[0+:W2];
      wire [   W2-1:0] right = level2[W2+:W2];
      wire [OUT_W-1:0] left_ext = {{(OUT_W - W2 + 1) {left[W2-1]}}, left[W2-2:0]};
      wire [OUT_W-1:0] right_ext = {{(OUT_W - W2 + 1) {right[W2-1]}}, right[W2-2:0]};
      always @(posedge clk) begin
        level3 <= left_ext + right_ext;
      end
    end else begin : g_level3_pass
      wire [   W2-1:0] left = level2[0+:W2];
      wire [OUT_W-1:0] left_ext = {{(OUT_W - W2 + 1) {left[W2-1]}}, left[W2-2:0]};
      always @(posedge clk) begin
        level3 <= left_ext;
      end
    end
  endgenerate

  assign cnv_sum = level3;

endmodule
