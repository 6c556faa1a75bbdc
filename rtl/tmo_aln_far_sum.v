// Sum of the eight tap products of one Farrow component, rounded and saturated to S20.
module tmo_aln_far_sum (
    input  wire         clk,
    input  wire [111:0] sum_lo_c4,    // 14 low bits of each product
    input  wire [159:0] sum_hi_c4,    // product >>> 14, S20
    output wire [ 19:0] sum_next_c7,  // sum_out_c8 of the next clock
    output wire [ 19:0] sum_out_c8
);

  `include "tmo_adp_defs.vh"

  localparam integer TAPS = TMO_ADP_FAR_TAPS;
  localparam integer LO_W = 14;
  localparam integer HI_W = 20;
  localparam integer Y_W = TMO_ADP_YQ_W;
  localparam integer LO3_W = LO_W + 4;
  localparam integer HI3_W = HI_W + 3;
  localparam integer OUT_W = HI3_W + 1;
  localparam [LO3_W-1:0] HALF = 1 << (LO_W - 1);

  // STAGE 5 PAIRS
  reg [2*(LO_W+1)-1:0] lo_a_c5;
  reg [2*(LO_W+1)-1:0] lo_b_c5;
  reg [2*(HI_W+1)-1:0] hi_a_c5;
  reg [2*(HI_W+1)-1:0] hi_b_c5;

  genvar pair;
  generate
    for (pair = 0; pair < TAPS / 2; pair = pair + 1) begin : g_pair
      wire [LO_W-1:0] lo_0 = sum_lo_c4[2*pair*LO_W+:LO_W];
      wire [LO_W-1:0] lo_1 = sum_lo_c4[(2*pair+1)*LO_W+:LO_W];
      wire [HI_W-1:0] hi_0 = sum_hi_c4[2*pair*HI_W+:HI_W];
      wire [HI_W-1:0] hi_1 = sum_hi_c4[(2*pair+1)*HI_W+:HI_W];
      wire [  LO_W:0] lo_sum = {1'b0, lo_0} + {1'b0, lo_1};
      wire [  HI_W:0] hi_sum = {hi_0[HI_W-1], hi_0} + {hi_1[HI_W-1], hi_1};

      if (pair < 2) begin : g_a
        always @(posedge clk) begin
          lo_a_c5[pair*(LO_W+1)+:LO_W+1] <= lo_sum;
          hi_a_c5[pair*(HI_W+1)+:HI_W+1] <= hi_sum;
        end
      end else begin : g_b
        always @(posedge clk) begin
          lo_b_c5[(pair-2)*(LO_W+1)+:LO_W+1] <= lo_sum;
          hi_b_c5[(pair-2)*(HI_W+1)+:HI_W+1] <= hi_sum;
        end
      end
    end
  endgenerate

  // STAGE 6 QUADS
  reg [LO_W+1:0] lo_a_c6;
  reg [LO_W+1:0] lo_b_c6;
  reg [HI_W+1:0] hi_a_c6;
  reg [HI_W+1:0] hi_b_c6;

  always @(posedge clk) begin
    lo_a_c6 <= {1'b0, lo_a_c5[0+:LO_W+1]} + {1'b0, lo_a_c5[LO_W+1+:LO_W+1]};
    lo_b_c6 <= {1'b0, lo_b_c5[0+:LO_W+1]} + {1'b0, lo_b_c5[LO_W+1+:LO_W+1]};
    hi_a_c6 <= {hi_a_c5[HI_W], hi_a_c5[0+:HI_W+1]} + {hi_a_c5[2*HI_W+1], hi_a_c5[HI_W+1+:HI_W+1]};
    hi_b_c6 <= {hi_b_c5[HI_W], hi_b_c5[0+:HI_W+1]} + {hi_b_c5[2*HI_W+1], hi_b_c5[HI_W+1+:HI_W+1]};
  end

  // STAGE 7 TOTAL WITH THE ROUNDING HALF
  reg [LO3_W-1:0] lo_c7;
  reg [HI3_W-1:0] hi_c7;

  always @(posedge clk) begin
    lo_c7 <= {2'b00, lo_a_c6} + {2'b00, lo_b_c6} + HALF;
    hi_c7 <= {hi_a_c6[HI_W+1], hi_a_c6} + {hi_b_c6[HI_W+1], hi_b_c6};
  end

  // STAGE 8 CARRY AND SATURATION
  wire [OUT_W-1:0] total = {hi_c7[HI3_W-1], hi_c7} + {{(OUT_W - 4) {1'b0}}, lo_c7[LO3_W-1:LO_W]};
  wire [OUT_W-Y_W:0] top = total[OUT_W-1:Y_W-1];
  wire over = (|top) & ~(&top);
  wire [Y_W-1:0] limit = {total[OUT_W-1], {(Y_W - 1) {~total[OUT_W-1]}}};

  wire [Y_W-1:0] out_next = over ? limit : total[Y_W-1:0];

  reg [Y_W-1:0] out_c8;

  always @(posedge clk) begin
    out_c8 <= out_next;
  end

  wire unused_lo = ^lo_c7[LO_W-1:0];

  assign sum_next_c7 = out_next;
  assign sum_out_c8  = out_c8;

endmodule
