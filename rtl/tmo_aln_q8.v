// Eight-bit value of a sample for the coarse search and the peak test.
module tmo_aln_q8 (
    input  wire [15:0] q8_in,
    input  wire [ 3:0] q8_exp,
    output wire [ 7:0] q8_out
);

  localparam integer IN_W = 16;
  localparam integer OUT_W = 8;
  localparam integer SUM_W = IN_W + 1;

  // ROUNDING ADD
  wire [SUM_W-1:0] one = {{(SUM_W - 1) {1'b0}}, 1'b1};
  wire [SUM_W-1:0] half = (q8_exp == 4'd0) ? {SUM_W{1'b0}} : one << (q8_exp - 4'd1);
  wire signed [SUM_W-1:0] sum = {q8_in[IN_W-1], q8_in} + half;

  // SHIFT AND SATURATION
  wire signed [SUM_W-1:0] shifted = sum >>> q8_exp;
  wire [SUM_W-OUT_W:0] top = shifted[SUM_W-1:OUT_W-1];
  wire over = (|top) & ~(&top);
  wire [OUT_W-1:0] limit = {shifted[SUM_W-1], {(OUT_W - 1) {~shifted[SUM_W-1]}}};

  assign q8_out = over ? limit : shifted[OUT_W-1:0];

endmodule
