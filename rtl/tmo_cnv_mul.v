// Radix-4 Booth product of two signed words with two LSBs dropped, left as a sum row and a carry row.
module tmo_cnv_mul #(
    parameter integer X_W   = 18,  // recoded operand, an even width
    parameter integer Y_W   = 19,
    parameter integer OUT_W = 35   // product width after the drop
) (
    input  wire [  X_W-1:0] mul_x,
    input  wire [  Y_W-1:0] mul_y,
    output wire [OUT_W-1:0] mul_sum,
    output wire [OUT_W-1:0] mul_carry
);

  `include "tmo_defs.vh"

  // Every partial product is stored with its sign bit inverted, which adds
  // 2^Y_W at its weight and keeps the rows unsigned. Before the drop the rows
  // add up to x * y + 2^Y_W * (4^DIGITS - 1) / 3, which is never negative.
  // It stays below 2^(OUT_W + 2) because no product of tmo_cnv exceeds 2^35
  // in magnitude. The bias is a multiple of four, so the caller takes a
  // quarter of it off again after the drop.
  localparam integer DIGITS = X_W / 2;
  localparam integer PP_W = Y_W + 1;
  localparam integer FULL_W = OUT_W + TMO_PDROP;
  localparam integer ROWS = DIGITS + 1;  // the last negate bit has a row of its own

  wire [ROWS*FULL_W-1:0] full_rows;
  wire [ROWS*OUT_W-1:0] rows;
  wire [DIGITS-1:0] negate;
  wire low_carry;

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
      wire [FULL_W-1:0] product_row = {{(FULL_W - PP_W) {1'b0}}, product_biased} << (2 * digit);

      assign negate[digit] = bits[2];

      // Row d holds partial product d and, below it, the negate bit of d - 1.
      if (digit == 0) begin : g_first
        assign full_rows[0+:FULL_W] = product_row;
      end else begin : g_next
        wire [FULL_W-1:0] negate_row = {{(FULL_W - 1) {1'b0}}, negate[digit-1]} << (2 * digit - 2);

        assign full_rows[digit*FULL_W+:FULL_W] = product_row | negate_row;
      end
    end
  endgenerate

  // TWO LSBS DROPPED
  // Columns 0 and 1 hold only the two low bits of the first partial product
  // and its negate bit. They carry into column 2 only when all three are
  // set, so that carry goes into the free column 2 of the last row and the
  // two columns are then left out. The rows then add up to the biased
  // product shifted down by two, rounded toward minus infinity.
  assign low_carry = full_rows[0] & full_rows[1] & full_rows[FULL_W];

  assign full_rows[DIGITS*FULL_W+:FULL_W] =
      ({{(FULL_W - 1) {1'b0}}, negate[DIGITS-1]} << (2 * DIGITS - 2)) |
      ({{(FULL_W - 1) {1'b0}}, low_carry} << TMO_PDROP);

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      assign rows[row*OUT_W+:OUT_W] = full_rows[row*FULL_W+TMO_PDROP+:OUT_W];
    end

    for (row = 2; row < ROWS; row = row + 1) begin : g_empty
      wire unused_low = ^full_rows[row*FULL_W+:TMO_PDROP];
    end
  endgenerate

  // REDUCTION
  wire [2*OUT_W-1:0] reduced;

  tmo_cnv_csa #(
      .ROWS    (ROWS),
      .WIDTH   (OUT_W),
      .LEVELS  (ROWS),
      .OUT_ROWS(2)
  ) u_csa (
      .csa_rows(rows),
      .csa_out (reduced)
  );

  assign mul_sum   = reduced[0+:OUT_W];
  assign mul_carry = reduced[OUT_W+:OUT_W];

endmodule
