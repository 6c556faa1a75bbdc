// Three-point correlator of the interpolated observation, whose multipliers also scale the error stream.
module tmo_aln_corr3 (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         aln_clear,
    input  wire         corr_start,
    input  wire         corr_stream,
    input  wire         corr_stream_next,   // corr_stream of the next clock
    input  wire [ 23:0] corr_gc_re,         // conj(Ginv) in the stream
    input  wire [ 23:0] corr_gc_im,
    // interpolated sample w(n) and reference x(n)
    input  wire         far_valid_c8,
    input  wire         far_first_c8,
    input  wire         far_last_c8,
    input  wire [ 19:0] far_re_c8,
    input  wire [ 19:0] far_im_c8,
    input  wire [ 31:0] far_ref_c8,
    input  wire [ 19:0] far_re_c7,          // far_re_c8 of the next clock
    input  wire [ 19:0] far_im_c7,
    input  wire [ 31:0] far_ref_c7,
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
  localparam integer DIG_W = 3 * (S_W / 2);  // Booth digits of a reference operand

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

  // The stream select and Ginv never change in the same clock, because Ginv
  // is loaded only while the stream is off, so Ginv of this clock serves the
  // operands of the next.
  wire [CPLX_W-1:0] x_prev_next = far_valid_c8 ? far_ref_c8 : x_prev;

  wire [GROUPS*W_W-1:0] op_w_re_next = {far_valid_c8 ? far_re_c8 : w_re_prev, far_re_c7, far_re_c7};
  wire [GROUPS*W_W-1:0] op_w_im_next = {far_valid_c8 ? far_im_c8 : w_im_prev, far_im_c7, far_im_c7};
  wire [GROUPS*S_W-1:0] op_x_re_next = {
    far_ref_c7[S_W-1:0],
    corr_stream_next ? gc_lo_re : x_prev_next[S_W-1:0],
    corr_stream_next ? gc_hi_re : far_ref_c7[S_W-1:0]
  };
  wire [GROUPS*S_W-1:0] op_x_im_next = {
    far_ref_c7[CPLX_W-1:S_W],
    corr_stream_next ? gc_lo_im : x_prev_next[CPLX_W-1:S_W],
    corr_stream_next ? gc_hi_im : far_ref_c7[CPLX_W-1:S_W]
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
      // STAGE 8 OPERAND COPIES
      // Each product has its own registers of both operands, chosen a clock
      // ahead, and holds the reference operand as Booth digits, so neither a
      // select nor a recoder sits before the partial products. keep stops
      // synthesis from joining the copies again.
      wire [DIG_W-1:0] x_re_digits;
      wire [DIG_W-1:0] x_im_digits;

      tmo_aln_recode #(
          .X_W(S_W)
      ) u_recode_re (
          .recode_x     (op_x_re_next[grp*S_W+:S_W]),
          .recode_digits(x_re_digits)
      );

      tmo_aln_recode #(
          .X_W(S_W)
      ) u_recode_im (
          .recode_x     (op_x_im_next[grp*S_W+:S_W]),
          .recode_digits(x_im_digits)
      );

      reg [  W_W-1:0] w_re_rr;
      reg [  W_W-1:0] w_re_ri;
      reg [  W_W-1:0] w_im_ii;
      reg [  W_W-1:0] w_im_ir;
      reg [DIG_W-1:0] x_re_rr;
      reg [DIG_W-1:0] x_re_ir;
      reg [DIG_W-1:0] x_im_ii;
      reg [DIG_W-1:0] x_im_ri;

      (* keep *)
      always @(posedge clk) begin
        w_re_rr <= op_w_re_next[grp*W_W+:W_W];
        w_re_ri <= op_w_re_next[grp*W_W+:W_W];
        w_im_ii <= op_w_im_next[grp*W_W+:W_W];
        w_im_ir <= op_w_im_next[grp*W_W+:W_W];
        x_re_rr <= x_re_digits;
        x_re_ir <= x_re_digits;
        x_im_ii <= x_im_digits;
        x_im_ri <= x_im_digits;
      end

      // STAGE 9 PRODUCTS
      wire [P_W-1:0] rr;
      wire [P_W-1:0] ii;
      wire [P_W-1:0] ir;
      wire [P_W-1:0] ri;

      reg  [P_W-1:0] rr_c9;
      reg  [P_W-1:0] ii_c9;
      reg  [P_W-1:0] ir_c9;
      reg  [P_W-1:0] ri_c9;

      tmo_aln_bmul #(
          .X_W  (S_W),
          .Y_W  (W_W),
          .OUT_W(P_W)
      ) u_mul_rr (
          .bmul_digits(x_re_rr),
          .bmul_y     (w_re_rr),
          .bmul_prod  (rr)
      );

      tmo_aln_bmul #(
          .X_W  (S_W),
          .Y_W  (W_W),
          .OUT_W(P_W)
      ) u_mul_ii (
          .bmul_digits(x_im_ii),
          .bmul_y     (w_im_ii),
          .bmul_prod  (ii)
      );

      tmo_aln_bmul #(
          .X_W  (S_W),
          .Y_W  (W_W),
          .OUT_W(P_W)
      ) u_mul_ir (
          .bmul_digits(x_re_ir),
          .bmul_y     (w_im_ir),
          .bmul_prod  (ir)
      );

      tmo_aln_bmul #(
          .X_W  (S_W),
          .Y_W  (W_W),
          .OUT_W(P_W)
      ) u_mul_ri (
          .bmul_digits(x_im_ri),
          .bmul_y     (w_re_ri),
          .bmul_prod  (ri)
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
