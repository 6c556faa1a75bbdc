// Multiplier array of the adaptation engine, 18 x 24 bits, with operand and product registers.
module tmo_lms_mul #(
    parameter integer MULS = 64
) (
    input  wire               clk,
    input  wire [MULS*18-1:0] mul_x,    // operands presented in this clock
    input  wire [MULS*24-1:0] mul_y,
    output wire [MULS*42-1:0] mul_prod  // product of the operands presented two clocks ago
);

  localparam integer X_W = 18;
  localparam integer Y_W = 24;
  localparam integer P_W = X_W + Y_W;
  localparam integer DIGITS = X_W / 2;
  localparam integer ROWS = DIGITS + 2;  // the last negate bit and the constant
  localparam integer PP_W = Y_W + 1;
  localparam integer PP_LOW_W = PP_W / 2;  // bits of a row served by the first select copy
  localparam [63:0] BIAS = (((64'd1 << X_W) - 64'd1) / 64'd3) << Y_W;
  localparam [63:0] OFFSET = 64'd0 - BIAS;

  genvar unit;
  genvar digit;
  generate
    for (unit = 0; unit < MULS; unit = unit + 1) begin : g_unit
      wire [X_W:0] x_ext = {mul_x[unit*X_W+:X_W], 1'b0};
      reg [Y_W-1:0] y_q;
      wire [ROWS*P_W-1:0] pp_rows;
      wire [DIGITS-1:0] negate;

      always @(posedge clk) begin
        y_q <= mul_y[unit*Y_W+:Y_W];
      end

      // Radix-4 Booth product that recodes x. The digits are recoded ahead of the operand
      // register, and each select is held twice, one copy for each half of its row, so that
      // the multiply stage starts from registers of low fan-out. The copies are equal, and
      // keep stops synthesis from joining them again.
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
        wire [2:0] bits = x_ext[2*digit+:3];
        wire pick_one = bits[1] ^ bits[0];
        wire pick_two = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);

        reg [1:0] one_q;
        reg [1:0] two_q;
        reg [1:0] neg_q;

        (* keep *)
        always @(posedge clk) begin
          one_q <= {2{pick_one}};
          two_q <= {2{pick_two}};
          neg_q <= {2{bits[2]}};
        end

        // PARTIAL PRODUCT
        wire [PP_W-1:0] y_one = {y_q[Y_W-1], y_q};
        wire [PP_W-1:0] y_two = {y_q, 1'b0};
        wire [PP_W-1:0] one_mask = {{(PP_W - PP_LOW_W) {one_q[1]}}, {PP_LOW_W{one_q[0]}}};
        wire [PP_W-1:0] two_mask = {{(PP_W - PP_LOW_W) {two_q[1]}}, {PP_LOW_W{two_q[0]}}};
        wire [PP_W-1:0] neg_mask = {{(PP_W - PP_LOW_W) {neg_q[1]}}, {PP_LOW_W{neg_q[0]}}};
        wire [PP_W-1:0] magnitude = (one_mask & y_one) | (two_mask & y_two);
        wire [PP_W-1:0] product = magnitude ^ neg_mask;
        wire [PP_W-1:0] product_biased = {~product[PP_W-1], product[PP_W-2:0]};
        wire [ P_W-1:0] product_row = {{(P_W - PP_W) {1'b0}}, product_biased} << (2 * digit);

        assign negate[digit] = neg_q[0];

        if (digit == 0) begin : g_first
          assign pp_rows[0+:P_W] = product_row;
        end else begin : g_next
          wire [P_W-1:0] negate_row = {{(P_W - 1) {1'b0}}, negate[digit-1]} << (2 * digit - 2);

          assign pp_rows[digit*P_W+:P_W] = product_row | negate_row;
        end
      end

      // Each row is stored with its sign bit inverted, and the constant row takes the
      // resulting 2^Y_W * (4^DIGITS - 1) / 3 off again.
      assign pp_rows[DIGITS*P_W+:P_W] = {{(P_W - 1) {1'b0}}, negate[DIGITS-1]} << (2 * DIGITS - 2);
      assign pp_rows[(DIGITS+1)*P_W+:P_W] = OFFSET[P_W-1:0];

      // REDUCTION AND FINAL ADD
      wire [2*P_W-1:0] reduced;
      wire [  P_W-1:0] prod;
      reg  [  P_W-1:0] prod_q;

      tmo_cnv_csa #(
          .ROWS    (ROWS),
          .WIDTH   (P_W),
          .LEVELS  (ROWS),
          .OUT_ROWS(2)
      ) u_csa (
          .csa_rows(pp_rows),
          .csa_out (reduced)
      );

      tmo_bfg_add #(
          .WIDTH(P_W)
      ) u_add (
          .add_a  (reduced[0+:P_W]),
          .add_b  (reduced[P_W+:P_W]),
          .add_sum(prod)
      );

      always @(posedge clk) begin
        prod_q <= prod;
      end

      assign mul_prod[unit*P_W+:P_W] = prod_q;
    end
  endgenerate

endmodule
