// Radix-4 Booth digits of a signed operand, for a product whose operand is registered in this form.
module tmo_aln_recode #(
    parameter integer X_W = 16  // an even width
) (
    input  wire [      X_W-1:0] recode_x,
    output wire [3*(X_W/2)-1:0] recode_digits  // {two, one, negate}, a digit per bit
);

  localparam integer DIGITS = X_W / 2;

  wire [X_W:0] x_ext = {recode_x, 1'b0};
  wire [DIGITS-1:0] negate;
  wire [DIGITS-1:0] pick_one;
  wire [DIGITS-1:0] pick_two;

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [2:0] bits = x_ext[2*digit+:3];

      assign negate[digit]   = bits[2];
      assign pick_one[digit] = bits[1] ^ bits[0];
      assign pick_two[digit] = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
    end
  endgenerate

  assign recode_digits = {pick_two, pick_one, negate};

endmodule
