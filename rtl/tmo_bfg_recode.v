// Radix-4 Booth digits of a signed operand as one, two and negate selects.
module tmo_bfg_recode #(
    parameter integer X_W = 16  // an even width
) (
    input  wire [  X_W-1:0] recode_x,
    output wire [X_W/2-1:0] recode_one,
    output wire [X_W/2-1:0] recode_two,
    output wire [X_W/2-1:0] recode_neg
);

  localparam integer DIGITS = X_W / 2;

  wire [X_W:0] x_ext = {recode_x, 1'b0};

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [2:0] bits = x_ext[2*digit+:3];

      assign recode_one[digit] = bits[1] ^ bits[0];
      assign recode_two[digit] = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
      assign recode_neg[digit] = bits[2];
    end
  endgenerate

endmodule
