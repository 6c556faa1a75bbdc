// One whitened basis value: sum of Wt * b products and b << 16, rounded by 16 + g and saturated.
module tmo_lms_wsum #(
    parameter integer PRODS = 6  // products besides the diagonal term, 0 to 6
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            wsum_valid,  // products on wsum_prod in this clock
    input  wire [6*42-1:0] wsum_prod,   // products 0 to PRODS-1 are read
    input  wire [    17:0] wsum_diag,   // b_k, in the clock of wsum_valid
    input  wire [     4:0] wsum_shift,  // 16 + g, 3 to 26
    output reg             wsum_done,
    output reg  [    17:0] wsum_v,
    output reg             wsum_sat
);

  localparam integer P_W = 42;
  localparam integer LO_W = 21;
  localparam integer HI_W = P_W - LO_W;
  localparam integer LEAVES = 8;
  localparam integer V_W = 18;
  localparam integer DIAG_SHL = 16;
  localparam integer SUM_W = P_W + 4;

  // LEAVES
  // Each addend is split into an unsigned low part and a signed high part, which are summed
  // apart and joined once at the end.
  wire [LEAVES*LO_W-1:0] leaf_lo;
  wire [LEAVES*HI_W-1:0] leaf_hi;
  wire [P_W-1:0] diag_wide = {
    {(P_W - V_W - DIAG_SHL) {wsum_diag[V_W-1]}}, wsum_diag, {DIAG_SHL{1'b0}}
  };

  genvar leaf;
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      if (leaf < PRODS) begin : g_prod
        assign leaf_lo[leaf*LO_W+:LO_W] = wsum_prod[leaf*P_W+:LO_W];
        assign leaf_hi[leaf*HI_W+:HI_W] = wsum_prod[leaf*P_W+LO_W+:HI_W];
      end else if (leaf == LEAVES - 1) begin : g_diag
        assign leaf_lo[leaf*LO_W+:LO_W] = diag_wide[0+:LO_W];
        assign leaf_hi[leaf*HI_W+:HI_W] = diag_wide[LO_W+:HI_W];
      end else begin : g_zero
        assign leaf_lo[leaf*LO_W+:LO_W] = {LO_W{1'b0}};
        assign leaf_hi[leaf*HI_W+:HI_W] = {HI_W{1'b0}};
      end
    end
  endgenerate

  generate
    if (PRODS < 6) begin : g_unused
      wire unused_prod = ^wsum_prod[6*P_W-1:PRODS*P_W];
    end
  endgenerate

  // W1 TO W3: THREE ADDER LEVELS
  reg     [4*(LO_W+1)-1:0] lo_w1;
  reg     [4*(HI_W+1)-1:0] hi_w1;
  reg     [2*(LO_W+2)-1:0] lo_w2;
  reg     [2*(HI_W+2)-1:0] hi_w2;
  reg     [      LO_W+2:0] lo_w3;
  reg     [      HI_W+2:0] hi_w3;
  integer                  node;

  always @(posedge clk) begin
    for (node = 0; node < 4; node = node + 1) begin
      lo_w1[node*(LO_W+1)+:LO_W+1] <= {1'b0, leaf_lo[2*node*LO_W+:LO_W]}
                                    + {1'b0, leaf_lo[(2*node+1)*LO_W+:LO_W]};
      hi_w1[node*(HI_W+1)+:HI_W+1] <=
          {leaf_hi[(2*node+1)*HI_W-1], leaf_hi[2*node*HI_W+:HI_W]}
          + {leaf_hi[(2*node+2)*HI_W-1], leaf_hi[(2*node+1)*HI_W+:HI_W]};
    end
    for (node = 0; node < 2; node = node + 1) begin
      lo_w2[node*(LO_W+2)+:LO_W+2] <= {1'b0, lo_w1[2*node*(LO_W+1)+:LO_W+1]}
                                    + {1'b0, lo_w1[(2*node+1)*(LO_W+1)+:LO_W+1]};
      hi_w2[node*(HI_W+2)+:HI_W+2] <=
          {hi_w1[(2*node+1)*(HI_W+1)-1], hi_w1[2*node*(HI_W+1)+:HI_W+1]}
          + {hi_w1[(2*node+2)*(HI_W+1)-1], hi_w1[(2*node+1)*(HI_W+1)+:HI_W+1]};
    end
    lo_w3 <= {1'b0, lo_w2[0+:LO_W+2]} + {1'b0, lo_w2[LO_W+2+:LO_W+2]};
    hi_w3 <= {hi_w2[HI_W+1], hi_w2[0+:HI_W+2]} + {hi_w2[2*(HI_W+2)-1], hi_w2[HI_W+2+:HI_W+2]};
  end

  // W4: JOIN
  reg  [SUM_W-1:0] sum_w4;
  wire [ HI_W+3:0] joined_hi = {hi_w3[HI_W+2], hi_w3} + {{(HI_W + 1) {1'b0}}, lo_w3[LO_W+2:LO_W]};

  always @(posedge clk) begin
    sum_w4 <= {joined_hi[SUM_W-LO_W-1:0], lo_w3[LO_W-1:0]};
  end

  // W5: ROUNDING SHIFT
  // rnd_s(sum, s) = (sum >>> s) + sum[s-1] for s >= 1.
  reg         [  V_W-1:0] trunc_w5;
  reg                     round_w5;
  reg                     inside_w5;
  reg                     neg_w5;

  wire signed [SUM_W-1:0] sum_signed = sum_w4;
  wire        [SUM_W-1:0] shifted = sum_signed >>> wsum_shift;
  wire        [SUM_W-1:0] below = sum_signed >>> (wsum_shift - 1'b1);

  always @(posedge clk) begin
    trunc_w5 <= shifted[V_W-1:0];
    round_w5 <= below[0];
    inside_w5 <= (shifted[SUM_W-1:V_W-1] == {(SUM_W - V_W + 1) {1'b0}})
               | (shifted[SUM_W-1:V_W-1] == {(SUM_W - V_W + 1) {1'b1}});
    neg_w5 <= sum_w4[SUM_W-1];
  end

  wire unused_below = ^below[SUM_W-1:1];

  // W6: SATURATION
  wire top_w5 = (trunc_w5 == {1'b0, {(V_W - 1) {1'b1}}});
  wire [V_W-1:0] rounded = trunc_w5 + {{(V_W - 1) {1'b0}}, round_w5};

  // VALID
  // The result is held from its own valid clock until the next one.
  reg [4:0] valid_pipe;

  always @(posedge clk) begin
    if (valid_pipe[4]) begin
      if (!inside_w5) begin
        wsum_v <= neg_w5 ? {1'b1, {(V_W - 1) {1'b0}}} : {1'b0, {(V_W - 1) {1'b1}}};
      end else begin
        wsum_v <= (top_w5 & round_w5) ? trunc_w5 : rounded;
      end
      wsum_sat <= ~inside_w5 | (top_w5 & round_w5);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 5'd0;
      wsum_done  <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[3:0], wsum_valid};
      wsum_done  <= valid_pipe[4];
    end
  end

endmodule
