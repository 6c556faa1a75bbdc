// One lane and a group of up to eight terms: complex products and their partial sum.
module tmo_cnv_slice #(
    parameter integer TERMS   = 8,
    parameter integer SLOT_W  = 55,  // {g, b_im, b_re}
    parameter integer CSLOT_W = 56,  // {c+d, d-c, c}
    parameter integer SUM_W   = 31
) (
    input  wire                     clk,
    input  wire [ TERMS*SLOT_W-1:0] bfg_terms_s18,
    input  wire [TERMS*CSLOT_W-1:0] cnv_coef_s18,
    output wire [        SUM_W-1:0] cnv_part_re_s23,
    output wire [        SUM_W-1:0] cnv_part_im_s23
);

  `include "tmo_defs.vh"

  localparam integer B_W = TMO_BASIS_W;
  localparam integer G_W = TMO_GSUM_W;
  localparam integer C_W = TMO_COEF_W;
  localparam integer P_W = TMO_PROD_W;
  localparam integer K_W = TMO_PTRUNC_W;
  localparam integer R_W = TMO_RECOMB_W;

  wire [TERMS*R_W-1:0] prod_re_s20;
  wire [TERMS*R_W-1:0] prod_im_s20;

  genvar term;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term

      // SLOT FIELDS
      wire signed [B_W-1:0] basis_re = bfg_terms_s18[term*SLOT_W+:B_W];
      wire signed [B_W-1:0] basis_im = bfg_terms_s18[term*SLOT_W+B_W+:B_W];
      wire signed [G_W-1:0] basis_sum = bfg_terms_s18[term*SLOT_W+2*B_W+:G_W];
      wire signed [C_W-1:0] coef_re = cnv_coef_s18[term*CSLOT_W+:C_W];
      wire signed [G_W-1:0] coef_diff = cnv_coef_s18[term*CSLOT_W+C_W+:G_W];
      wire signed [G_W-1:0] coef_sum = cnv_coef_s18[term*CSLOT_W+C_W+G_W+:G_W];

      // STAGE 19 MULTIPLIES
      // The dropped bits still carry into the kept ones, so the full product
      // is formed before the bit select.
      wire signed [P_W-1:0] k1_full = coef_re * basis_sum;
      wire signed [P_W-1:0] k2_full = basis_re * coef_diff;
      wire signed [P_W-1:0] k3_full = basis_im * coef_sum;
      wire unused_low = ^{k1_full[TMO_PDROP-1:0], k2_full[TMO_PDROP-1:0], k3_full[TMO_PDROP-1:0]};

      reg [K_W-1:0] k1_s19;
      reg [K_W-1:0] k2_s19;
      reg [K_W-1:0] k3_s19;

      always @(posedge clk) begin
        k1_s19 <= k1_full[P_W-1:TMO_PDROP];
        k2_s19 <= k2_full[P_W-1:TMO_PDROP];
        k3_s19 <= k3_full[P_W-1:TMO_PDROP];
      end

      // STAGE 20 RECOMBINATION
      reg [R_W-1:0] re_s20;
      reg [R_W-1:0] im_s20;

      always @(posedge clk) begin
        re_s20 <= {k1_s19[K_W-1], k1_s19} - {k3_s19[K_W-1], k3_s19};
        im_s20 <= {k1_s19[K_W-1], k1_s19} + {k2_s19[K_W-1], k2_s19};
      end

      assign prod_re_s20[term*R_W+:R_W] = re_s20;
      assign prod_im_s20[term*R_W+:R_W] = im_s20;
    end
  endgenerate

  // STAGES 21 TO 23
  tmo_cnv_tree #(
      .LEAVES(TERMS),
      .IN_W  (R_W),
      .OUT_W (SUM_W)
  ) u_tree_re (
      .clk     (clk),
      .cnv_leaf(prod_re_s20),
      .cnv_sum (cnv_part_re_s23)
  );

  tmo_cnv_tree #(
      .LEAVES(TERMS),
      .IN_W  (R_W),
      .OUT_W (SUM_W)
  ) u_tree_im (
      .clk     (clk),
      .cnv_leaf(prod_im_s20),
      .cnv_sum (cnv_part_im_s23)
  );

endmodule
