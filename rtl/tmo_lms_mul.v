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

  genvar unit;
  generate
    for (unit = 0; unit < MULS; unit = unit + 1) begin : g_unit
      reg  [X_W-1:0] x_q;
      reg  [Y_W-1:0] y_q;
      wire [P_W-1:0] prod;
      reg  [P_W-1:0] prod_q;

      // OPERANDS
      always @(posedge clk) begin
        x_q <= mul_x[unit*X_W+:X_W];
        y_q <= mul_y[unit*Y_W+:Y_W];
      end

      // MULTIPLY
      // A Booth product that recodes the narrower operand, for half the rows.
      tmo_bfg_mul #(
          .X_W  (X_W),
          .Y_W  (Y_W),
          .OUT_W(P_W)
      ) u_mul (
          .mul_x   (x_q),
          .mul_y   (y_q),
          .mul_prod(prod)
      );

      always @(posedge clk) begin
        prod_q <= prod;
      end

      assign mul_prod[unit*P_W+:P_W] = prod_q;
    end
  endgenerate

endmodule
