// Radix-4 Booth product, modulo 2^OUT_W, of a recoded signed operand and a signed word.
module tmo_aln_bmul #(
    parameter integer X_W   = 16,  // width of the operand before its recoding
    parameter integer Y_W   = 20,
    parameter integer OUT_W = 36
) (
    input  wire [3*(X_W/2)-1:0] bmul_digits,  // {two, one, negate} from tmo_aln_recode
    input  wire [      Y_W-1:0] bmul_y,
    output wire [    OUT_W-1:0] bmul_prod
);

  // The rows are those of tmo_booth_rows: each partial product has its sign
  // bit inverted, the negate bit of a digit sits below the next row, and a
  // constant row takes 2^Y_W * (4^DIGITS - 1) / 3 off again.
  localparam integer DIGITS = X_W / 2;
  localparam integer ROWS = DIGITS + 2;
  localparam integer PP_W = Y_W + 1;
  localparam [63:0] BIAS = (((64'd1 << X_W) - 64'd1) / 64'd3) << Y_W;
  localparam [63:0] OFFSET = 64'd0 - BIAS;

  wire [DIGITS-1:0] negate = bmul_digits[0+:DIGITS];
  wire [DIGITS-1:0] pick_one = bmul_digits[DIGITS+:DIGITS];
  wire [DIGITS-1:0] pick_two = bmul_digits[2*DIGITS+:DIGITS];

  wire [PP_W-1:0] y_one = {bmul_y[Y_W-1], bmul_y};
  wire [PP_W-1:0] y_two = {bmul_y, 1'b0};

  wire [ROWS*OUT_W-1:0] pp_rows;

  // PARTIAL PRODUCTS
  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [PP_W-1:0] magnitude = ({PP_W{pick_one[digit]}} & y_one) |
                                  ({PP_W{pick_two[digit]}} & y_two);
      wire [PP_W-1:0] product = magnitude ^ {PP_W{negate[digit]}};
      wire [PP_W-1:0] product_biased = {~product[PP_W-1], product[PP_W-2:0]};
      wire [OUT_W-1:0] product_row = {{(OUT_W - PP_W) {1'b0}}, product_biased} << (2 * digit);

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
      .add_sum(bmul_prod)
  );

endmodule
