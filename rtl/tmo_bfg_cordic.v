// One vectoring CORDIC iteration that turns the vector towards the positive real axis.
module tmo_bfg_cordic #(
    parameter integer ITER = 0
) (
    input  wire        clk,
    input  wire [21:0] cordic_x_prev,
    input  wire [21:0] cordic_y_prev,
    output reg  [21:0] cordic_x_next,
    output reg  [21:0] cordic_y_next
);

  `include "tmo_defs.vh"

  // Vectors are plain bits, so every add below is the usual two's complement add.
  wire [TMO_CORDIC_W-1:0] x_step = $unsigned($signed(cordic_x_prev) >>> ITER);
  wire [TMO_CORDIC_W-1:0] y_step = $unsigned($signed(cordic_y_prev) >>> ITER);
  wire                    y_neg = cordic_y_prev[TMO_CORDIC_W-1];

  // ROTATE BY +-atan(2^-ITER)
  always @(posedge clk) begin
    if (y_neg) begin
      cordic_x_next <= cordic_x_prev - y_step;
      cordic_y_next <= cordic_y_prev + x_step;
    end else begin
      cordic_x_next <= cordic_x_prev + y_step;
      cordic_y_next <= cordic_y_prev - x_step;
    end
  end

endmodule
