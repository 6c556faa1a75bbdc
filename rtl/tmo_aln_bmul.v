// Radix-4 Booth product, modulo 2^OUT_W, of packed recoded digits and a signed word.
module tmo_aln_bmul #(
    parameter integer X_W   = 16,  // width of the operand before its recoding
    parameter integer Y_W   = 20,
    parameter integer OUT_W = 36
) (
    input  wire [3*(X_W/2)-1:0] bmul_digits,  // {two, one, negate} from tmo_aln_recode
    input  wire [      Y_W-1:0] bmul_y,
    output wire [    OUT_W-1:0] bmul_prod
);

  localparam integer DIGITS = X_W / 2;

  wire [DIGITS-1:0] negate = bmul_digits[0+:DIGITS];
  wire [DIGITS-1:0] pick_one = bmul_digits[DIGITS+:DIGITS];
  wire [DIGITS-1:0] pick_two = bmul_digits[2*DIGITS+:DIGITS];

  // The alignment products have one register per select, so both halves of
  // every row read the same one.
  tmo_bfg_booth #(
      .DIGITS(DIGITS),
      .Y_W   (Y_W),
      .OUT_W (OUT_W)
  ) u_booth (
      .booth_one   ({pick_one, pick_one}),
      .booth_two   ({pick_two, pick_two}),
      .booth_neg   ({negate, negate}),
      .booth_y_low (bmul_y),
      .booth_y_high(bmul_y),
      .booth_prod  (bmul_prod)
  );

endmodule
