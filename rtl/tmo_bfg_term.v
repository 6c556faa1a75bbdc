// One complex basis term: sample times power at stage 17, S18 basis and a+b sum at stage 18.
module tmo_bfg_term (
    input  wire        clk,
    input  wire [31:0] term_data_s15,
    input  wire [17:0] term_pow_s15,
    output wire [54:0] term_basis_s18
);

  `include "tmo_defs.vh"

  localparam integer DIGITS = TMO_SAMPLE_W / 2;
  localparam integer OPND_W = TMO_POW_W + 1;  // U18 with a sign bit
  localparam integer PROD_W = TMO_SAMPLE_W + TMO_POW_W;  // S16 x U18 fits S34
  localparam integer KEEP_W = PROD_W - TMO_BSHR;

  // STAGE 16 OPERAND COPIES
  // The sample is Booth recoded here, a stage ahead of its multiply, so that
  // stage 17 starts from the digit selects. Stage 16 holds no other logic on
  // the sample side.
  wire [DIGITS-1:0] one_re;
  wire [DIGITS-1:0] two_re;
  wire [DIGITS-1:0] neg_re;
  wire [DIGITS-1:0] one_im;
  wire [DIGITS-1:0] two_im;
  wire [DIGITS-1:0] neg_im;

  tmo_bfg_recode #(
      .X_W(TMO_SAMPLE_W)
  ) u_recode_re (
      .recode_x  (term_data_s15[TMO_SAMPLE_W-1:0]),
      .recode_one(one_re),
      .recode_two(two_re),
      .recode_neg(neg_re)
  );

  tmo_bfg_recode #(
      .X_W(TMO_SAMPLE_W)
  ) u_recode_im (
      .recode_x  (term_data_s15[TMO_CPLX_W-1:TMO_SAMPLE_W]),
      .recode_one(one_im),
      .recode_two(two_im),
      .recode_neg(neg_im)
  );

  // Every term registers its own operands, and each half of a product its
  // own copies of the selects and of the power, so that no register drives
  // more than about ten gates. The copies are equal to each other and to the
  // lane's own stage-16 registers, and keep stops synthesis from joining
  // them back into one register of high fan-out.
  reg [ 2*DIGITS-1:0] one_re_s16;  // {high half, low half}
  reg [ 2*DIGITS-1:0] two_re_s16;
  reg [ 2*DIGITS-1:0] neg_re_s16;
  reg [ 2*DIGITS-1:0] one_im_s16;
  reg [ 2*DIGITS-1:0] two_im_s16;
  reg [ 2*DIGITS-1:0] neg_im_s16;
  reg [TMO_POW_W-1:0] pow_re_s16;
  reg [TMO_POW_W-1:0] pow_re_high_s16;
  reg [TMO_POW_W-1:0] pow_im_s16;
  reg [TMO_POW_W-1:0] pow_im_high_s16;

  (* keep *)
  always @(posedge clk) begin
    one_re_s16      <= {one_re, one_re};
    two_re_s16      <= {two_re, two_re};
    neg_re_s16      <= {neg_re, neg_re};
    one_im_s16      <= {one_im, one_im};
    two_im_s16      <= {two_im, two_im};
    neg_im_s16      <= {neg_im, neg_im};
    pow_re_s16      <= term_pow_s15;
    pow_re_high_s16 <= term_pow_s15;
    pow_im_s16      <= term_pow_s15;
    pow_im_high_s16 <= term_pow_s15;
  end

  // STAGE 17: BASIS MULTIPLY
  // Only bits PROD_W-1 down to TMO_BSHR are kept, so the rest go unread.
  wire [PROD_W-1:0] prod_re;
  wire [PROD_W-1:0] prod_im;
  wire unused_low = ^{prod_re[TMO_BSHR-1:0], prod_im[TMO_BSHR-1:0]};

  tmo_bfg_booth #(
      .DIGITS(DIGITS),
      .Y_W   (OPND_W),
      .OUT_W (PROD_W)
  ) u_mul_re (
      .booth_one   (one_re_s16),
      .booth_two   (two_re_s16),
      .booth_neg   (neg_re_s16),
      .booth_y_low ({1'b0, pow_re_s16}),
      .booth_y_high({1'b0, pow_re_high_s16}),
      .booth_prod  (prod_re)
  );

  tmo_bfg_booth #(
      .DIGITS(DIGITS),
      .Y_W   (OPND_W),
      .OUT_W (PROD_W)
  ) u_mul_im (
      .booth_one   (one_im_s16),
      .booth_two   (two_im_s16),
      .booth_neg   (neg_im_s16),
      .booth_y_low ({1'b0, pow_im_s16}),
      .booth_y_high({1'b0, pow_im_high_s16}),
      .booth_prod  (prod_im)
  );

  reg [KEEP_W-1:0] basis_re_s17;
  reg [KEEP_W-1:0] basis_im_s17;

  always @(posedge clk) begin
    basis_re_s17 <= prod_re[PROD_W-1:TMO_BSHR];
    basis_im_s17 <= prod_im[PROD_W-1:TMO_BSHR];
  end

  // STAGE 18: SATURATION AND a+b
  // An S16 x U18 product shifted down by 17 always fits S17, so the saturation to S18
  // can never act and is built as a sign extension.
  wire [TMO_BASIS_W-1:0] basis_re = {basis_re_s17[KEEP_W-1], basis_re_s17};
  wire [TMO_BASIS_W-1:0] basis_im = {basis_im_s17[KEEP_W-1], basis_im_s17};

  reg  [TMO_BASIS_W-1:0] basis_re_s18;
  reg  [TMO_BASIS_W-1:0] basis_im_s18;
  reg  [ TMO_GSUM_W-1:0] gsum_s18;

  always @(posedge clk) begin
    basis_re_s18 <= basis_re;
    basis_im_s18 <= basis_im;
    gsum_s18     <= {basis_re[TMO_BASIS_W-1], basis_re} + {basis_im[TMO_BASIS_W-1], basis_im};
  end

  assign term_basis_s18 = {gsum_s18, basis_im_s18, basis_re_s18};

endmodule
