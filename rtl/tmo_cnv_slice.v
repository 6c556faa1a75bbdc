// One lane and a group of up to eight terms: carry-save products and their reduction to two rows.
module tmo_cnv_slice #(
    parameter integer TERMS   = 8,
    parameter integer SLOT_W  = 55,  // {g, b_im, b_re}
    parameter integer CSLOT_W = 56,  // {c+d, d-c, c}
    parameter integer ACC_W   = 40
) (
    input  wire                     clk,
    input  wire [ TERMS*SLOT_W-1:0] bfg_terms_s18,
    input  wire [TERMS*CSLOT_W-1:0] cnv_coef_s18,
    output wire [      2*ACC_W-1:0] cnv_rows_re_s22,  // sum and carry rows
    output wire [      2*ACC_W-1:0] cnv_rows_im_s22
);

  `include "tmo_defs.vh"

  localparam integer B_W = TMO_BASIS_W;
  localparam integer G_W = TMO_GSUM_W;
  localparam integer GX_W = TMO_GSUM_X_W;
  localparam integer C_W = TMO_COEF_W;
  localparam integer K_W = TMO_PTRUNC_W;
  localparam integer ROWS = 4 * TERMS;  // two rows of each of two products a part
  localparam integer PAD_W = ACC_W - K_W;

  wire [ROWS*ACC_W-1:0] rows_re;
  wire [ROWS*ACC_W-1:0] rows_im;

  genvar term;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term

      // SLOT FIELDS
      wire [ B_W-1:0] basis_re = bfg_terms_s18[term*SLOT_W+:B_W];
      wire [ B_W-1:0] basis_im = bfg_terms_s18[term*SLOT_W+B_W+:B_W];
      wire [ G_W-1:0] basis_sum = bfg_terms_s18[term*SLOT_W+2*B_W+:G_W];
      wire [ C_W-1:0] coef_re = cnv_coef_s18[term*CSLOT_W+:C_W];
      wire [ G_W-1:0] coef_diff = cnv_coef_s18[term*CSLOT_W+C_W+:G_W];
      wire [ G_W-1:0] coef_sum = cnv_coef_s18[term*CSLOT_W+C_W+G_W+:G_W];
      wire [GX_W-1:0] basis_sum_ext = {{(GX_W - G_W) {basis_sum[G_W-1]}}, basis_sum};

      // STAGE 19 MULTIPLIES
      // The basis is the recoded operand of each product, so a basis register
      // drives a few recoders and the coefficient registers drive the
      // partial-product rows.
      wire [ K_W-1:0] k1_sum;
      wire [ K_W-1:0] k1_carry;
      wire [ K_W-1:0] k2_sum;
      wire [ K_W-1:0] k2_carry;
      wire [ K_W-1:0] k3_sum;
      wire [ K_W-1:0] k3_carry;

      tmo_cnv_mul #(
          .X_W  (GX_W),
          .Y_W  (C_W),
          .OUT_W(K_W)
      ) u_k1 (
          .mul_x    (basis_sum_ext),
          .mul_y    (coef_re),
          .mul_sum  (k1_sum),
          .mul_carry(k1_carry)
      );

      tmo_cnv_mul #(
          .X_W  (B_W),
          .Y_W  (G_W),
          .OUT_W(K_W)
      ) u_k2 (
          .mul_x    (basis_re),
          .mul_y    (coef_diff),
          .mul_sum  (k2_sum),
          .mul_carry(k2_carry)
      );

      tmo_cnv_mul #(
          .X_W  (B_W),
          .Y_W  (G_W),
          .OUT_W(K_W)
      ) u_k3 (
          .mul_x    (basis_im),
          .mul_y    (coef_sum),
          .mul_sum  (k3_sum),
          .mul_carry(k3_carry)
      );

      reg [K_W-1:0] k1_sum_s19;
      reg [K_W-1:0] k1_carry_s19;
      reg [K_W-1:0] k2_sum_s19;
      reg [K_W-1:0] k2_carry_s19;
      reg [K_W-1:0] k3_sum_s19;
      reg [K_W-1:0] k3_carry_s19;

      always @(posedge clk) begin
        k1_sum_s19   <= k1_sum;
        k1_carry_s19 <= k1_carry;
        k2_sum_s19   <= k2_sum;
        k2_carry_s19 <= k2_carry;
        k3_sum_s19   <= k3_sum;
        k3_carry_s19 <= k3_carry;
      end

      // ROWS OF THE TERM
      // p_re = k1 - k3 takes the complements of both k3 rows. The ones and
      // the product biases are added once for the lane, as a constant row.
      assign rows_re[(4*term)*ACC_W+:ACC_W]   = {{PAD_W{1'b0}}, k1_sum_s19};
      assign rows_re[(4*term+1)*ACC_W+:ACC_W] = {{PAD_W{1'b0}}, k1_carry_s19};
      assign rows_re[(4*term+2)*ACC_W+:ACC_W] = {{PAD_W{1'b0}}, ~k3_sum_s19};
      assign rows_re[(4*term+3)*ACC_W+:ACC_W] = {{PAD_W{1'b0}}, ~k3_carry_s19};

      assign rows_im[(4*term)*ACC_W+:ACC_W]   = {{PAD_W{1'b0}}, k1_sum_s19};
      assign rows_im[(4*term+1)*ACC_W+:ACC_W] = {{PAD_W{1'b0}}, k1_carry_s19};
      assign rows_im[(4*term+2)*ACC_W+:ACC_W] = {{PAD_W{1'b0}}, k2_sum_s19};
      assign rows_im[(4*term+3)*ACC_W+:ACC_W] = {{PAD_W{1'b0}}, k2_carry_s19};
    end
  endgenerate

  // STAGES 20 TO 22
  tmo_cnv_tree #(
      .ROWS  (ROWS),
      .WIDTH (ACC_W),
      .STAGES(TMO_SLICE_STAGES)
  ) u_tree_re (
      .clk      (clk),
      .tree_rows(rows_re),
      .tree_out (cnv_rows_re_s22)
  );

  tmo_cnv_tree #(
      .ROWS  (ROWS),
      .WIDTH (ACC_W),
      .STAGES(TMO_SLICE_STAGES)
  ) u_tree_im (
      .clk      (clk),
      .tree_rows(rows_im),
      .tree_out (cnv_rows_im_s22)
  );

endmodule
