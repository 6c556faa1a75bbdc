// Radix-4 Booth partial-product rows of a signed pair, each with its sign bit inverted.
module tmo_booth_rows #(
    parameter integer X_W   = 16,  // recoded operand, an even width
    parameter integer Y_W   = 19,
    parameter integer ROW_W = 34
) (
    input  wire [        X_W-1:0] booth_x,
    input  wire [        Y_W-1:0] booth_y,
    output wire [X_W/2*ROW_W-1:0] booth_rows,
    output wire                   booth_last_negate
);

  // Row d holds partial product d at weight 4^d and, below it, the negate
  // bit of d - 1. The negate bit of the last digit is left to the caller,
  // which places it at weight 4^(DIGITS - 1) in a row of its own.
  localparam integer DIGITS = X_W / 2;
  localparam integer PP_W = Y_W + 1;

  wire [DIGITS-1:0] negate;

  wire [X_W:0] x_ext = {booth_x, 1'b0};
  wire [PP_W-1:0] y_one = {booth_y[Y_W-1], booth_y};
  wire [PP_W-1:0] y_two = {booth_y, 1'b0};

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [2:0] bits = x_ext[2*digit+:3];
      wire pick_one = bits[1] ^ bits[0];
      wire pick_two = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
      wire [PP_W-1:0] magnitude = ({PP_W{pick_one}} & y_one) | ({PP_W{pick_two}} & y_two);
      wire [PP_W-1:0] product = magnitude ^ {PP_W{bits[2]}};
      wire [PP_W-1:0] product_biased = {~product[PP_W-1], product[PP_W-2:0]};
      wire [ROW_W-1:0] product_row = {{(ROW_W - PP_W) {1'b0}}, product_biased} << (2 * digit);

      assign negate[digit] = bits[2];

      if (digit == 0) begin : g_first
        assign booth_rows[0+:ROW_W] = product_row;
      end else begin : g_next
        wire [ROW_W-1:0] negate_row = {{(ROW_W - 1) {1'b0}}, negate[digit-1]} << (2 * digit - 2);

        assign booth_rows[digit*ROW_W+:ROW_W] = product_row | negate_row;
      end
    end
  endgenerate

  assign booth_last_negate = negate[DIGITS-1];

endmodule
