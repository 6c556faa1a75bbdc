// Radix-4 Booth digits of a signed operand, packed for a single operand register.
module tmo_aln_recode #(
    parameter integer X_W = 16  // an even width
) (
    input  wire [      X_W-1:0] recode_x,
    output wire [3*(X_W/2)-1:0] recode_digits  // {two, one, negate}, a digit per bit
);

  localparam integer DIGITS = X_W / 2;

  wire [DIGITS-1:0] negate;
  wire [DIGITS-1:0] pick_one;
  wire [DIGITS-1:0] pick_two;

  tmo_bfg_recode #(
      .X_W(X_W)
  ) u_recode (
      .recode_x  (recode_x),
      .recode_one(pick_one),
      .recode_two(pick_two),
      .recode_neg(negate)
  );

  assign recode_digits = {pick_two, pick_one, negate};

endmodule
