// Accumulator that adds up to four signed addends a clock with the carry split over two stages.
module tmo_lms_acc #(
    parameter integer ACC_W = 50,
    parameter integer LO_W  = 25
) (
    input  wire               clk,
    input  wire               acc_clear,
    input  wire               acc_enable,  // add, or hold the sum
    input  wire [4*ACC_W-1:0] acc_addend,  // sign-extended to ACC_W, zero between samples
    output wire [  ACC_W-1:0] acc_sum      // settled one clock after the last addend
);

  // The low part adds its slice of every addend and passes its carry (up to four) to the
  // high part one clock later, so neither add is wider than 32 bits.
  localparam integer HI_W = ACC_W - LO_W;
  localparam integer CARRY_W = 3;
  localparam integer LOSUM_W = LO_W + CARRY_W;

  wire [4*ACC_W-1:0] addend = acc_addend;

  reg [LO_W-1:0] lo_q;
  reg [HI_W-1:0] hi_q;
  reg [CARRY_W-1:0] carry_q;

  wire [LOSUM_W-1:0] lo_sum =
      {{CARRY_W{1'b0}}, lo_q}
      + {{CARRY_W{1'b0}}, addend[0*ACC_W+:LO_W]}
      + {{CARRY_W{1'b0}}, addend[1*ACC_W+:LO_W]}
      + {{CARRY_W{1'b0}}, addend[2*ACC_W+:LO_W]}
      + {{CARRY_W{1'b0}}, addend[3*ACC_W+:LO_W]};

  wire [   HI_W-1:0] hi_sum =
      hi_q
      + addend[0*ACC_W+LO_W+:HI_W]
      + addend[1*ACC_W+LO_W+:HI_W]
      + addend[2*ACC_W+LO_W+:HI_W]
      + addend[3*ACC_W+LO_W+:HI_W]
      + {{(HI_W - CARRY_W) {1'b0}}, carry_q};

  always @(posedge clk) begin
    if (acc_clear) begin
      lo_q    <= {LO_W{1'b0}};
      hi_q    <= {HI_W{1'b0}};
      carry_q <= {CARRY_W{1'b0}};
    end else if (acc_enable) begin
      lo_q    <= lo_sum[LO_W-1:0];
      hi_q    <= hi_sum;
      carry_q <= lo_sum[LOSUM_W-1:LO_W];
    end
  end

  assign acc_sum = {hi_q, lo_q};

endmodule
