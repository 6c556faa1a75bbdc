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
  localparam integer FULL_W = OUT_W + TMO_PDROP;
  localparam integer ROWS = DIGITS + 1;  // the last negate bit has a row of its own

  wire [ROWS*FULL_W-1:0] full_rows;
  wire [ROWS*OUT_W-1:0] rows;
  wire last_negate;
  wire low_carry;

  // PARTIAL PRODUCTS
  tmo_booth_rows #(
      .X_W  (X_W),
      .Y_W  (Y_W),
      .ROW_W(FULL_W)
  ) u_rows (
      .booth_x          (mul_x),
      .booth_y          (mul_y),
      .booth_rows       (full_rows[0+:DIGITS*FULL_W]),
      .booth_last_negate(last_negate)
  );

  // TWO LSBS DROPPED
  // Columns 0 and 1 hold only the two low bits of the first partial product
  // and its negate bit. They carry into column 2 only when all three are
  // set, so that carry goes into the free column 2 of the last row and the
  // two columns are then left out. The rows then add up to the biased
  // product shifted down by two, rounded toward minus infinity.
  assign low_carry = full_rows[0] & full_rows[1] & full_rows[FULL_W];

  assign full_rows[DIGITS*FULL_W+:FULL_W] =
      ({{(FULL_W - 1) {1'b0}}, last_negate} << (2 * DIGITS - 2)) |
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
