// Three-point correlator of the interpolated observation, whose multipliers also scale the error stream.
module tmo_aln_corr3 (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         aln_clear,
    input  wire         corr_start,
    input  wire         corr_stream,
    input  wire [ 23:0] corr_gc_re,         // conj(Ginv) in the stream
    input  wire [ 23:0] corr_gc_im,
    // interpolated sample w(n) and reference x(n)
    input  wire         far_valid_c8,
    input  wire         far_first_c8,
    input  wire         far_last_c8,
    input  wire [ 19:0] far_re_c8,
    input  wire [ 19:0] far_im_c8,
    input  wire [ 31:0] far_ref_c8,
    // sums of w(n-1) conj(x(n)), w(n) conj(x(n)) and w(n) conj(x(n-1))
    output wire         corr_done,
    output wire [ 47:0] corr_m1_re,
    output wire [ 47:0] corr_m1_im,
    output wire [ 47:0] corr_0_re,
    output wire [ 47:0] corr_0_im,
    output wire [ 47:0] corr_p1_re,
    output wire [ 47:0] corr_p1_im,
    // products for the error stream, w times the high and low parts of Ginv
    output wire         corr_str_valid_c9,
    output wire         corr_str_last_c9,
    output wire [255:0] corr_str_prod_c9,
    output wire [ 31:0] corr_str_ref_c9
);

  `include "tmo_adp_defs.vh"

  localparam integer W_W = TMO_ADP_YQ_W;
  localparam integer S_W = 16;
  localparam integer CPLX_W = 2 * S_W;
  localparam integer P_W = W_W + S_W;
  localparam integer R_W = TMO_ADP_RF_W;
  localparam integer G_W = TMO_ADP_GINV_W;
  localparam integer G_LO_W = 12;  // Ginv splits into a signed high and an unsigned low part
  localparam integer G_HI_W = G_W - G_LO_W;
  localparam integer STR_W = 32;  // a stream product fits 32 bits
  localparam integer GROUPS = 3;  // 0: w(n) x(n), 1: w(n) x(n-1), 2: w(n-1) x(n)

  // PREVIOUS SAMPLE
  reg [W_W-1:0] w_re_prev;
  reg [W_W-1:0] w_im_prev;
  reg [CPLX_W-1:0] x_prev;

  always @(posedge clk) begin
    if (far_valid_c8) begin
      w_re_prev <= far_re_c8;
      w_im_prev <= far_im_c8;
      x_prev    <= far_ref_c8;
    end
  end

  // OPERANDS
  // In the stream group 0 takes the high part of conj(Ginv) and group 1 the low part.
  wire [S_W-1:0] gc_hi_re = {{(S_W - G_HI_W) {corr_gc_re[G_W-1]}}, corr_gc_re[G_W-1:G_LO_W]};
  wire [S_W-1:0] gc_hi_im = {{(S_W - G_HI_W) {corr_gc_im[G_W-1]}}, corr_gc_im[G_W-1:G_LO_W]};
  wire [S_W-1:0] gc_lo_re = {{(S_W - G_LO_W) {1'b0}}, corr_gc_re[G_LO_W-1:0]};
  wire [S_W-1:0] gc_lo_im = {{(S_W - G_LO_W) {1'b0}}, corr_gc_im[G_LO_W-1:0]};

  wire [GROUPS*W_W-1:0] op_w_re = {w_re_prev, far_re_c8, far_re_c8};
  wire [GROUPS*W_W-1:0] op_w_im = {w_im_prev, far_im_c8, far_im_c8};
  wire [GROUPS*S_W-1:0] op_x_re = {
    far_ref_c8[S_W-1:0],
    corr_stream ? gc_lo_re : x_prev[S_W-1:0],
    corr_stream ? gc_hi_re : far_ref_c8[S_W-1:0]
  };
  wire [GROUPS*S_W-1:0] op_x_im = {
    far_ref_c8[CPLX_W-1:S_W],
    corr_stream ? gc_lo_im : x_prev[CPLX_W-1:S_W],
    corr_stream ? gc_hi_im : far_ref_c8[CPLX_W-1:S_W]
  };

  // TAGS
  reg valid_c9;
  reg first_c9;
  reg last_c9;
  reg settle;
  reg done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c9 <= 1'b0;
      first_c9 <= 1'b0;
      last_c9  <= 1'b0;
      settle   <= 1'b0;
      done     <= 1'b0;
    end else if (aln_clear) begin
      valid_c9 <= 1'b0;
      first_c9 <= 1'b0;
      last_c9  <= 1'b0;
      settle   <= 1'b0;
      done     <= 1'b0;
    end else begin
      valid_c9 <= far_valid_c8;
      first_c9 <= far_first_c8;
      last_c9  <= far_last_c8;
      settle   <= valid_c9 & last_c9 & ~corr_stream;
      done     <= settle;
    end
  end

  reg [CPLX_W-1:0] ref_c9;

  always @(posedge clk) begin
    ref_c9 <= far_ref_c8;
  end

  // GROUPS
  // w conj(x): re = wr xr + wi xi, im = wi xr - wr xi
  wire [GROUPS*R_W-1:0] sum_re;
  wire [GROUPS*R_W-1:0] sum_im;
  wire [GROUPS*4*STR_W-1:0] str_prod;

  genvar grp;
  generate
    for (grp = 0; grp < GROUPS; grp = grp + 1) begin : g_group
      wire [W_W-1:0] w_re = op_w_re[grp*W_W+:W_W];
      wire [W_W-1:0] w_im = op_w_im[grp*W_W+:W_W];
      wire [S_W-1:0] x_re = op_x_re[grp*S_W+:S_W];
      wire [S_W-1:0] x_im = op_x_im[grp*S_W+:S_W];

      // STAGE 9 PRODUCTS
      // Booth products that recode the reference operand, so the reference
      // and the stream select drive a few recoders each and not every
      // partial-product row.
      wire [P_W-1:0] rr;
      wire [P_W-1:0] ii;
      wire [P_W-1:0] ir;
      wire [P_W-1:0] ri;

      reg  [P_W-1:0] rr_c9;
      reg  [P_W-1:0] ii_c9;
      reg  [P_W-1:0] ir_c9;
      reg  [P_W-1:0] ri_c9;

      tmo_bfg_mul #(
          .X_W  (S_W),
          .Y_W  (W_W),
          .OUT_W(P_W)
      ) u_mul_rr (
          .mul_x   (x_re),
          .mul_y   (w_re),
          .mul_prod(rr)
      );

      tmo_bfg_mul #(
          .X_W  (S_W),
          .Y_W  (W_W),
          .OUT_W(P_W)
      ) u_mul_ii (
          .mul_x   (x_im),
          .mul_y   (w_im),
          .mul_prod(ii)
      );

      tmo_bfg_mul #(
          .X_W  (S_W),
          .Y_W  (W_W),
          .OUT_W(P_W)
      ) u_mul_ir (
          .mul_x   (x_re),
          .mul_y   (w_im),
          .mul_prod(ir)
      );

      tmo_bfg_mul #(
          .X_W  (S_W),
          .Y_W  (W_W),
          .OUT_W(P_W)
      ) u_mul_ri (
          .mul_x   (x_im),
          .mul_y   (w_re),
          .mul_prod(ri)
      );

      always @(posedge clk) begin
        rr_c9 <= rr;
        ii_c9 <= ii;
        ir_c9 <= ir;
        ri_c9 <= ri;
      end

      // STAGE 10 SUMS
      // Group 0 leaves out n = 3072 and the neighbours leave out n = 1024.
      wire add = valid_c9 & ~corr_stream & ((grp == 0) ? ~last_c9 : ~first_c9);

      tmo_aln_acc #(
          .IN_W (P_W),
          .LO_W (R_W / 2),
          .ACC_W(R_W),
          .SUB  (0)
      ) u_acc_re (
          .clk      (clk),
          .acc_clear(corr_start),
          .acc_en   (add),
          .acc_a    (rr_c9),
          .acc_b    (ii_c9),
          .acc_sum  (sum_re[grp*R_W+:R_W])
      );

      tmo_aln_acc #(
          .IN_W (P_W),
          .LO_W (R_W / 2),
          .ACC_W(R_W),
          .SUB  (1)
      ) u_acc_im (
          .clk      (clk),
          .acc_clear(corr_start),
          .acc_en   (add),
          .acc_a    (ir_c9),
          .acc_b    (ri_c9),
          .acc_sum  (sum_im[grp*R_W+:R_W])
      );

      assign str_prod[grp*4*STR_W+:4*STR_W] = {
        ri_c9[STR_W-1:0], ir_c9[STR_W-1:0], ii_c9[STR_W-1:0], rr_c9[STR_W-1:0]
      };
    end
  endgenerate

  wire unused_prod = ^{str_prod[GROUPS*4*STR_W-1:2*4*STR_W]};

  assign corr_done         = done;
  assign corr_0_re         = sum_re[0+:R_W];
  assign corr_0_im         = sum_im[0+:R_W];
  assign corr_p1_re        = sum_re[R_W+:R_W];
  assign corr_p1_im        = sum_im[R_W+:R_W];
  assign corr_m1_re        = sum_re[2*R_W+:R_W];
  assign corr_m1_im        = sum_im[2*R_W+:R_W];
  assign corr_str_valid_c9 = valid_c9 & corr_stream;
  assign corr_str_last_c9  = last_c9;
  assign corr_str_prod_c9  = str_prod[2*4*STR_W-1:0];
  assign corr_str_ref_c9   = ref_c9;

endmodule
