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
  localparam integer PP_W = Y_W + 1;
  localparam integer ROWS = DIGITS + 2;  // the last negate bit and the constant
  localparam [63:0] BIAS = (((64'd1 << X_W) - 64'd1) / 64'd3) << Y_W;
  localparam [63:0] OFFSET = 64'd0 - BIAS;

  wire [ROWS*OUT_W-1:0] pp_rows;
  wire [DIGITS-1:0] negate;

  // PARTIAL PRODUCTS
  wire [X_W:0] x_ext = {mul_x, 1'b0};
  wire [PP_W-1:0] y_one = {mul_y[Y_W-1], mul_y};
  wire [PP_W-1:0] y_two = {mul_y, 1'b0};

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [2:0] bits = x_ext[2*digit+:3];
      wire pick_one = bits[1] ^ bits[0];
      wire pick_two = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
      wire [PP_W-1:0] magnitude = ({PP_W{pick_one}} & y_one) | ({PP_W{pick_two}} & y_two);
      wire [PP_W-1:0] product = magnitude ^ {PP_W{bits[2]}};
      wire [PP_W-1:0] product_biased = {~product[PP_W-1], product[PP_W-2:0]};
      wire [OUT_W-1:0] product_row = {{(OUT_W - PP_W) {1'b0}}, product_biased} << (2 * digit);

      assign negate[digit] = bits[2];

      // Row d holds partial product d and, below it, the negate bit of d - 1.
      if (digit == 0) begin : g_first
        assign pp_rows[0+:OUT_W] = product_row;
      end else begin : g_next
        wire [OUT_W-1:0] negate_row = {{(OUT_W - 1) {1'b0}}, negate[digit-1]} << (2 * digit - 2);

        assign pp_rows[digit*OUT_W+:OUT_W] = product_row | negate_row;
      end
    end
  endgenerate

  wire [OUT_W-1:0] last_negate_row = {{(OUT_W - 1) {1'b0}}, negate[DIGITS-1]} << (2 * DIGITS - 2);

  assign pp_rows[DIGITS*OUT_W+:OUT_W] = last_negate_row;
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
