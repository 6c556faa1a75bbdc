// Radix-4 Booth product of recoded digits and a signed word, modulo 2^OUT_W.
module tmo_bfg_booth #(
    parameter integer DIGITS = 8,
    parameter integer Y_W    = 19,
    parameter integer OUT_W  = 34
) (
    input  wire [2*DIGITS-1:0] booth_one,     // {high half, low half}
    input  wire [2*DIGITS-1:0] booth_two,
    input  wire [2*DIGITS-1:0] booth_neg,
    input  wire [     Y_W-1:0] booth_y_low,   // digits below DIGITS / 2
    input  wire [     Y_W-1:0] booth_y_high,
    output wire [   OUT_W-1:0] booth_prod
);

  // Every select and the word come in two equal copies. A select copy
  // drives one half of its row and a word copy the rows of one half of the
  // digits, so that no register drives more than about ten gates.
  // Every partial product is stored with its sign bit inverted, and a
  // constant row takes the resulting 2^Y_W * (4^DIGITS - 1) / 3 off again.
  // Row d also holds the negate bit of digit d - 1 at weight 4^(d - 1).
  localparam integer ROWS = DIGITS + 2;  // the last negate bit and the constant
  localparam integer PP_W = Y_W + 1;
  localparam integer LOW_W = PP_W / 2;
  localparam integer HIGH_W = PP_W - LOW_W;
  localparam integer LOW_DIGITS = DIGITS / 2;
  localparam [63:0] BIAS = (((64'd1 << (2 * DIGITS)) - 64'd1) / 64'd3) << Y_W;
  localparam [63:0] OFFSET = 64'd0 - BIAS;

  wire [ROWS*OUT_W-1:0] pp_rows;

  // PARTIAL PRODUCTS
  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [  Y_W-1:0] word = (digit < LOW_DIGITS) ? booth_y_low : booth_y_high;
      wire [ PP_W-1:0] y_one = {word[Y_W-1], word};
      wire [ PP_W-1:0] y_two = {word, 1'b0};
      wire [ PP_W-1:0] one = {{HIGH_W{booth_one[DIGITS+digit]}}, {LOW_W{booth_one[digit]}}};
      wire [ PP_W-1:0] two = {{HIGH_W{booth_two[DIGITS+digit]}}, {LOW_W{booth_two[digit]}}};
      wire [ PP_W-1:0] neg = {{HIGH_W{booth_neg[DIGITS+digit]}}, {LOW_W{booth_neg[digit]}}};
      wire [ PP_W-1:0] magnitude = (one & y_one) | (two & y_two);
      wire [ PP_W-1:0] product = magnitude ^ neg;
      wire [ PP_W-1:0] product_biased = {~product[PP_W-1], product[PP_W-2:0]};
      wire [OUT_W-1:0] product_row = {{(OUT_W - PP_W) {1'b0}}, product_biased} << (2 * digit);

      if (digit == 0) begin : g_first
        assign pp_rows[0+:OUT_W] = product_row;
      end else begin : g_next
        wire [OUT_W-1:0] negate_row = {{(OUT_W - 1) {1'b0}}, booth_neg[digit-1]} << (2 * digit - 2);

        assign pp_rows[digit*OUT_W+:OUT_W] = product_row | negate_row;
      end
    end
  endgenerate

  wire [OUT_W-1:0] negate_last = {{(OUT_W - 1) {1'b0}}, booth_neg[DIGITS-1]} << (2 * DIGITS - 2);

  assign pp_rows[DIGITS*OUT_W+:OUT_W] = negate_last;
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
      .add_sum(booth_prod)
  );

endmodule
