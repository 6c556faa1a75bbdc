// Dot-product pipeline of the whitening: init - sum of rnd(a * b) over S48 operands.
module tmo_lms_dot (
    input  wire            clk,
    input  wire            rst_n,
    // element issue, one a clock
    input  wire            dot_issue,
    input  wire            dot_first,       // the init element of an operation
    input  wire            dot_last,
    input  wire            dot_init_zero,   // init is zero instead of an order-pair sum
    input  wire [    49:0] dot_init_mom,
    input  wire [     7:0] dot_init_shift,  // z, the sum is scaled by 2^z
    input  wire            dot_a_sign,
    input  wire [    47:0] dot_a_mag,
    input  wire            dot_b_sign,
    input  wire [    47:0] dot_b_mag,
    // multipliers 0 to 8
    output wire [9*18-1:0] dot_mul_x,
    output wire [9*24-1:0] dot_mul_y,
    input  wire [9*42-1:0] mul_prod,
    // result, three clocks after the last element has been added
    output reg             dot_done,
    output reg  [    47:0] dot_value,       // two's complement
    output reg             dot_sign,
    output reg  [    47:0] dot_mag,
    output reg             dot_bad,         // the init or the result does not fit S48
    output reg             dot_nonpos
);

  localparam integer V_W = 48;
  localparam integer MOM_W = 50;
  localparam integer X_W = 18;
  localparam integer Y_W = 24;
  localparam integer P_W = 42;
  localparam integer PP_W = 40;  // a 17 x 23 bit product of magnitudes
  localparam integer WIDE_W = 96;
  localparam integer ACC_W = 64;
  localparam integer HALF_W = 32;
  localparam integer Q_W = 55;
  localparam integer XA_W = 17;  // magnitude chunks on the 18-bit side: 17, 17, 14
  localparam integer YB_W = 23;  // and on the 24-bit side: 23, 23, 2
  localparam integer TAG_W = 7;  // clocks from issue to the accumulator input

  // TAGS
  // valid, first, last and the product sign travel with each element.
  reg [TAG_W:1] tag_valid;
  reg [TAG_W:1] tag_first;
  reg [TAG_W:1] tag_last;
  reg [TAG_W:1] tag_psign;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= {TAG_W{1'b0}};
      tag_first <= {TAG_W{1'b0}};
      tag_last  <= {TAG_W{1'b0}};
      tag_psign <= {TAG_W{1'b0}};
    end else begin
      tag_valid <= {tag_valid[TAG_W-1:1], dot_issue};
      tag_first <= {tag_first[TAG_W-1:1], dot_issue & dot_first};
      tag_last  <= {tag_last[TAG_W-1:1], dot_issue & dot_last};
      tag_psign <= {tag_psign[TAG_W-1:1], dot_a_sign ^ dot_b_sign};
    end
  end

  // OPERAND CHUNKS
  // Both magnitudes are cut into three unsigned chunks, so the nine partial products are
  // unsigned and fit the 18 x 24 multipliers.
  wire use_prod = dot_issue & ~dot_first;
  wire [3*X_W-1:0] a_chunk = {
    {(X_W - (V_W - 2 * XA_W)) {1'b0}},
    dot_a_mag[V_W-1:2*XA_W],
    {(X_W - XA_W) {1'b0}},
    dot_a_mag[XA_W+:XA_W],
    {(X_W - XA_W) {1'b0}},
    dot_a_mag[0+:XA_W]
  };
  wire [3*Y_W-1:0] b_chunk = {
    {(Y_W - (V_W - 2 * YB_W)) {1'b0}},
    dot_b_mag[V_W-1:2*YB_W],
    {(Y_W - YB_W) {1'b0}},
    dot_b_mag[YB_W+:YB_W],
    {(Y_W - YB_W) {1'b0}},
    dot_b_mag[0+:YB_W]
  };

  genvar xi;
  genvar yi;
  generate
    for (xi = 0; xi < 3; xi = xi + 1) begin : g_ax
      for (yi = 0; yi < 3; yi = yi + 1) begin : g_by
        assign dot_mul_x[(3*xi+yi)*X_W+:X_W] = use_prod ? a_chunk[xi*X_W+:X_W] : {X_W{1'b0}};
        assign dot_mul_y[(3*xi+yi)*Y_W+:Y_W] = use_prod ? b_chunk[yi*Y_W+:Y_W] : {Y_W{1'b0}};
      end
    end
  endgenerate

  // X1: DIGIT SUMS
  // The 96-bit product is summed in four digits, bits 0-19, 20-39, 40-63 and 64-95, with the
  // rounding constant 2^39 (2^39 - 1 for a negative product, whose magnitude is rounded down).
  wire [9*WIDE_W-1:0] placed;

  generate
    for (xi = 0; xi < 3; xi = xi + 1) begin : g_px
      for (yi = 0; yi < 3; yi = yi + 1) begin : g_py
        localparam integer OFFSET = XA_W * xi + YB_W * yi;
        wire [PP_W-1:0] part = mul_prod[(3*xi+yi)*P_W+:PP_W];
        assign placed[(3*xi+yi)*WIDE_W+:WIDE_W] = {{(WIDE_W - PP_W) {1'b0}}, part} << OFFSET;
      end
    end
  endgenerate

  // Only the products' low 40 bits are read, because the chunks keep them below 2^40.
  wire unused_prod_top = ^{
    mul_prod[0*P_W+PP_W+:2],
    mul_prod[1*P_W+PP_W+:2],
    mul_prod[2*P_W+PP_W+:2],
    mul_prod[3*P_W+PP_W+:2],
    mul_prod[4*P_W+PP_W+:2],
    mul_prod[5*P_W+PP_W+:2],
    mul_prod[6*P_W+PP_W+:2],
    mul_prod[7*P_W+PP_W+:2],
    mul_prod[8*P_W+PP_W+:2]
  };

  wire psign_x1 = tag_psign[2];
  wire [19:0] round_lo = psign_x1 ? 20'hF_FFFF : 20'h0_0000;
  wire [19:0] round_hi = psign_x1 ? 20'h7_FFFF : 20'h8_0000;

  reg [23:0] dig0_sum;
  reg [23:0] dig1_sum;
  reg [27:0] dig2_sum;
  reg [31:0] dig3_sum;
  integer pp;

  always @* begin
    dig0_sum = {4'd0, round_lo};
    dig1_sum = {4'd0, round_hi};
    dig2_sum = 28'd0;
    dig3_sum = 32'd0;
    for (pp = 0; pp < 9; pp = pp + 1) begin
      dig0_sum = dig0_sum + {4'd0, placed[pp*WIDE_W+0+:20]};
      dig1_sum = dig1_sum + {4'd0, placed[pp*WIDE_W+20+:20]};
      dig2_sum = dig2_sum + {4'd0, placed[pp*WIDE_W+40+:24]};
      dig3_sum = dig3_sum + placed[pp*WIDE_W+64+:32];
    end
  end

  reg [ 3:0] carry20_x1;
  reg [23:0] dig1_x1;
  reg [27:0] dig2_x1;
  reg [31:0] dig3_x1;

  always @(posedge clk) begin
    carry20_x1 <= dig0_sum[23:20];
    dig1_x1 <= dig1_sum;
    dig2_x1 <= dig2_sum;
    dig3_x1 <= dig3_sum;
  end

  // X2: CARRY INTO BIT 40
  reg [3:0] carry40_x2;
  reg [27:0] dig2_x2;
  reg [31:0] dig3_x2;

  wire [23:0] dig1_carried = dig1_x1 + {20'd0, carry20_x1};

  // Only the carry into bit 40 matters, since the bits below it are rounded away.
  wire unused_dig1 = ^dig1_carried[19:0];

  always @(posedge clk) begin
    carry40_x2 <= dig1_carried[23:20];
    dig2_x2    <= dig2_x1;
    dig3_x2    <= dig3_x1;
  end

  // X3: CARRY INTO BIT 64
  reg  [23:0] dig2_x3;
  reg  [ 3:0] carry64_x3;
  reg  [31:0] dig3_x3;

  wire [27:0] dig2_carried = dig2_x2 + {24'd0, carry40_x2};

  always @(posedge clk) begin
    dig2_x3    <= dig2_carried[23:0];
    carry64_x3 <= dig2_carried[27:24];
    dig3_x3    <= dig3_x2;
  end

  // X4: ROUNDED MAGNITUDE
  reg  [Q_W-1:0] quo_x4;

  wire [   31:0] dig3_carried = dig3_x3 + {28'd0, carry64_x3};

  always @(posedge clk) begin
    quo_x4 <= {dig3_carried[Q_W-25:0], dig2_x3};
  end

  // The rounded magnitude stays below 2^55, so the top digit's last bit is always zero.
  wire                   unused_dig3 = ^dig3_carried[31:Q_W-24];

  // INIT PATH
  // The order-pair sum is scaled by 2^z with rounding, m << z or (m >>> -z) plus the bit below.
  // It fits S48 when lead(m) + z <= 46, and the rounding can still overflow the largest value.
  reg                    zero_n1;
  reg        [MOM_W-1:0] mom_n1;
  reg signed [      7:0] shift_n1;

  always @(posedge clk) begin
    zero_n1  <= dot_init_zero;
    mom_n1   <= dot_init_mom;
    shift_n1 <= dot_init_shift;
  end

  wire    [MOM_W-1:0] mom_ones = mom_n1[MOM_W-1] ? ~mom_n1 : mom_n1;
  reg     [      6:0] lead_n1;
  integer             bit_idx;

  always @* begin
    lead_n1 = 7'h7F;
    for (bit_idx = 0; bit_idx < MOM_W; bit_idx = bit_idx + 1) begin
      if (mom_ones[bit_idx]) lead_n1 = bit_idx[6:0];
    end
  end

  wire        [        7:0] right_amt = -shift_n1;
  wire signed [  MOM_W-1:0] mom_signed = mom_n1;
  wire        [  MOM_W-1:0] mom_right = mom_signed >>> right_amt;
  wire        [2*MOM_W-1:0] mom_left = {{MOM_W{mom_n1[MOM_W-1]}}, mom_n1} << shift_n1[6:0];
  wire        [    MOM_W:0] mom_below = {mom_n1, 1'b0} >> right_amt;
  wire                      shift_left = ~shift_n1[7];

  reg         [    V_W-1:0] init_val_n2;
  reg                       init_rb_n2;
  reg         [        8:0] init_reach_n2;  // lead + z, signed
  reg                       init_zero_n2;
  reg                       init_nonzero_n2;

  always @(posedge clk) begin
    init_val_n2 <= zero_n1 ? {V_W{1'b0}} : (shift_left ? mom_left[V_W-1:0] : mom_right[V_W-1:0]);
    init_rb_n2 <= ~zero_n1 & ~shift_left & mom_below[0];
    init_reach_n2 <= {{2{lead_n1[6]}}, lead_n1} + {shift_n1[7], shift_n1};
    init_zero_n2 <= zero_n1;
    init_nonzero_n2 <= |mom_n1;
  end

  wire unused_shift = ^{mom_left[2*MOM_W-1:V_W], mom_right[MOM_W-1:V_W], mom_below[MOM_W:1]};

  reg [V_W-1:0] init_val_n3;
  reg init_rb_n3;
  reg init_ovf_n3;

  always @(posedge clk) begin
    init_val_n3 <= init_val_n2;
    init_rb_n3 <= init_rb_n2;
    init_ovf_n3 <= ~init_zero_n2 & (
        (init_nonzero_n2 & ~init_reach_n2[8] & (init_reach_n2[7:0] > 8'd46))
        | (init_rb_n2 & (init_val_n2 == {1'b0, {(V_W - 1) {1'b1}}})));
  end

  // DELAY TO THE ACCUMULATOR
  reg [V_W-1:0] init_val_n4;
  reg [V_W-1:0] init_val_n5;
  reg [V_W-1:0] init_val_n6;
  reg           init_rb_n4;
  reg           init_rb_n5;
  reg           init_rb_n6;
  reg           init_ovf_n4;
  reg           init_ovf_n5;
  reg           init_ovf_n6;

  always @(posedge clk) begin
    init_val_n4 <= init_val_n3;
    init_rb_n4  <= init_rb_n3;
    init_ovf_n4 <= init_ovf_n3;
    init_val_n5 <= init_val_n4;
    init_rb_n5  <= init_rb_n4;
    init_ovf_n5 <= init_ovf_n4;
    init_val_n6 <= init_val_n5;
    init_rb_n6  <= init_rb_n5;
    init_ovf_n6 <= init_ovf_n5;
  end

  // ACCUMULATE, LOW HALF
  // A positive product is subtracted as ~Q + 1, a negative one is added as Q.
  wire first_a6 = tag_first[TAG_W-1];
  wire psign_a6 = tag_psign[TAG_W-1];
  wire [ACC_W-1:0] quo_wide = {{(ACC_W - Q_W) {1'b0}}, quo_x4};
  wire [ACC_W-1:0] addend = first_a6 ? {{(ACC_W - V_W) {init_val_n6[V_W-1]}}, init_val_n6}
                                     : (psign_a6 ? quo_wide : ~quo_wide);
  wire cin = first_a6 ? init_rb_n6 : ~psign_a6;

  reg [HALF_W-1:0] acc_lo;
  reg [HALF_W-1:0] addend_hi_a6;
  reg carry_a6;
  reg ovf_a6;

  wire [  HALF_W:0] lo_sum = {1'b0, (first_a6 ? {HALF_W{1'b0}} : acc_lo)}
                             + {1'b0, addend[HALF_W-1:0]} + {{HALF_W{1'b0}}, cin};

  always @(posedge clk) begin
    if (tag_valid[TAG_W-1]) begin
      acc_lo <= lo_sum[HALF_W-1:0];
    end
    addend_hi_a6 <= addend[ACC_W-1:HALF_W];
    carry_a6     <= lo_sum[HALF_W];
    ovf_a6       <= first_a6 & init_ovf_n6;
  end

  // ACCUMULATE, HIGH HALF
  reg [HALF_W-1:0] acc_hi;
  reg [ACC_W-1:0] result_a7;
  reg bad_a7;
  reg done_a7;

  wire [HALF_W-1:0] hi_sum = (tag_first[TAG_W] ? {HALF_W{1'b0}} : acc_hi) + addend_hi_a6
                             + {{(HALF_W - 1) {1'b0}}, carry_a6};

  always @(posedge clk) begin
    if (tag_valid[TAG_W]) begin
      acc_hi <= hi_sum;
      bad_a7 <= (tag_first[TAG_W] ? 1'b0 : bad_a7) | ovf_a6;
    end
    if (tag_valid[TAG_W] && tag_last[TAG_W]) begin
      result_a7 <= {hi_sum, acc_lo};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_a7 <= 1'b0;
    end else begin
      done_a7 <= tag_valid[TAG_W] & tag_last[TAG_W];
    end
  end

  // R1: RANGE
  reg done_r1;
  reg [V_W-1:0] value_r1;
  reg bad_r1;
  reg nonpos_r1;

  wire fits = (result_a7[ACC_W-1:V_W-1] == {(ACC_W - V_W + 1) {1'b0}})
            | (result_a7[ACC_W-1:V_W-1] == {(ACC_W - V_W + 1) {1'b1}});

  always @(posedge clk) begin
    value_r1  <= result_a7[V_W-1:0];
    bad_r1    <= bad_a7 | ~fits;
    nonpos_r1 <= result_a7[ACC_W-1] | (result_a7 == {ACC_W{1'b0}});
  end

  // R2 AND R3: MAGNITUDE
  reg            done_r2;
  reg  [V_W-1:0] value_r2;
  reg  [   23:0] mag_lo_r2;
  reg            mag_carry_r2;
  reg            bad_r2;
  reg            nonpos_r2;

  wire           neg_r1 = value_r1[V_W-1];
  wire [   24:0] mag_lo = {1'b0, neg_r1 ? ~value_r1[23:0] : value_r1[23:0]} + {24'd0, neg_r1};

  always @(posedge clk) begin
    value_r2     <= value_r1;
    mag_lo_r2    <= mag_lo[23:0];
    mag_carry_r2 <= mag_lo[24];
    bad_r2       <= bad_r1;
    nonpos_r2    <= nonpos_r1;
  end

  wire neg_r2 = value_r2[V_W-1];

  always @(posedge clk) begin
    dot_value <= value_r2;
    dot_sign <= neg_r2;
    dot_mag <= {
      (neg_r2 ? ~value_r2[V_W-1:24] : value_r2[V_W-1:24]) + {23'd0, mag_carry_r2}, mag_lo_r2
    };
    dot_bad <= bad_r2;
    dot_nonpos <= nonpos_r2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_r1  <= 1'b0;
      done_r2  <= 1'b0;
      dot_done <= 1'b0;
    end else begin
      done_r1  <= done_a7;
      done_r2  <= done_r1;
      dot_done <= done_r2;
    end
  end

endmodule
