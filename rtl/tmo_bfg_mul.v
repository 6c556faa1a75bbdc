// Radix-4 Booth product of a signed sample and a signed power word, modulo 2^OUT_W.
module tmo_bfg_mul #(
    parameter integer X_W   = 16,  // recoded operand, an even width
    parameter integer Y_W   = 19,
    parameter integer OUT_W = 34
) (
    input  wire [  X_W-1:0] mul_x,
    input  wire [  Y_W-1:0] mul_y,
    output wire [OUT_W-1:0] mul_prod
);

  // The sample is the recoded operand, so each of its bits drives two
  // recoders and the power word alone fans out to the partial-product rows.
  // Every partial product is stored with its sign bit inverted, and a
  // constant row takes the resulting 2^Y_W * (4^DIGITS - 1) / 3 off again.
  localparam integer DIGITS = X_W / 2;
  localparam integer ROWS = DIGITS + 2;  // the last negate bit and the constant
  localparam [63:0] BIAS = (((64'd1 << X_W) - 64'd1) / 64'd3) << Y_W;
  localparam [63:0] OFFSET = 64'd0 - BIAS;

  wire [ROWS*OUT_W-1:0] pp_rows;
  wire last_negate;

  // PARTIAL PRODUCTS
  tmo_booth_rows #(
      .X_W  (X_W),
      .Y_W  (Y_W),
      .ROW_W(OUT_W)
  ) u_rows (
      .booth_x          (mul_x),
      .booth_y          (mul_y),
      .booth_rows       (pp_rows[0+:DIGITS*OUT_W]),
      .booth_last_negate(last_negate)
  );

  assign pp_rows[DIGITS*OUT_W+:OUT_W] = {{(OUT_W - 1) {1'b0}}, last_negate} << (2 * DIGITS - 2);
  assign pp_rows[(DIGITS+1)*OUT_W+:OUT_W] = OFFSET[OUT_W-1:0];

  // REDUCTION AND FINAL ADD
  wire [2*OUT_W-1:0] reduced;

  tmo_cnv_csa #(
      .ROWS    (ROWS),
      .WIDTH   (OUT_W),
      .LEVELS  (ROWS),
      .OUT_ROWS(2)
  ) u_csa (
      .csa_rows(pp_rows),
      .csa_out (reduced)
  );

  tmo_bfg_add #(
      .WIDTH(OUT_W)
  ) u_add (
      .add_a  (reduced[0+:OUT_W]),
      .add_b  (reduced[OUT_W+:OUT_W]),
      .add_sum(mul_prod)
  );

endmodule
