// Split-carry accumulator of two signed products a clock, for the full-precision correlations.
module tmo_aln_acc #(
    parameter integer IN_W  = 36,
    parameter integer LO_W  = 24,
    parameter integer ACC_W = 48,
    parameter integer SUB   = 0    // 1 subtracts the second product
) (
    input  wire             clk,
    input  wire             acc_clear,
    input  wire             acc_en,
    input  wire [ IN_W-1:0] acc_a,
    input  wire [ IN_W-1:0] acc_b,
    output wire [ACC_W-1:0] acc_sum
);

  localparam integer HI_W = ACC_W - LO_W;
  localparam integer IN_HI_W = IN_W - LO_W;

  // Subtraction adds ~b and a carry of one into the low half.
  wire [IN_W-1:0] b_term = (SUB != 0) ? ~acc_b : acc_b;
  wire [LO_W+1:0] b_one = (SUB != 0) ? {{(LO_W + 1) {1'b0}}, 1'b1} : {(LO_W + 2) {1'b0}};

  reg  [LO_W-1:0] lo;
  reg  [     1:0] carry;
  reg  [HI_W-1:0] hi;

  // LOW HALF
  // The carry of the low half reaches the high half a clock later, and a
  // clock without an add passes on the last carry.
  wire [LO_W+1:0] a_lo = {2'b00, acc_a[LO_W-1:0]};
  wire [LO_W+1:0] b_lo = {2'b00, b_term[LO_W-1:0]};
  wire [LO_W+1:0] lo_sum = {2'b00, lo} + a_lo + b_lo + b_one;

  // HIGH HALF
  wire [HI_W-1:0] a_hi = {{(HI_W - IN_HI_W) {acc_a[IN_W-1]}}, acc_a[IN_W-1:LO_W]};
  wire [HI_W-1:0] b_hi = {{(HI_W - IN_HI_W) {b_term[IN_W-1]}}, b_term[IN_W-1:LO_W]};
  wire [HI_W-1:0] carry_in = {{(HI_W - 2) {1'b0}}, carry};

  always @(posedge clk) begin
    if (acc_clear) begin
      lo    <= {LO_W{1'b0}};
      carry <= 2'b00;
      hi    <= {HI_W{1'b0}};
    end else if (acc_en) begin
      lo    <= lo_sum[LO_W-1:0];
      carry <= lo_sum[LO_W+1:LO_W];
      hi    <= hi + a_hi + b_hi + carry_in;
    end else begin
      carry <= 2'b00;
      hi    <= hi + carry_in;
    end
  end

  assign acc_sum = {hi, lo};

endmodule
