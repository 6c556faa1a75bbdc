// Squared magnitude of a complex value for the alignment, one a clock over four stages.
module tmo_aln_sq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        aln_clear,
    input  wire        sq_in_valid,
    input  wire [27:0] sq_in_re,
    input  wire [27:0] sq_in_im,
    output wire        sq_valid,
    output wire [56:0] sq_mag
);

  localparam integer IN_W = 28;
  localparam integer LO_W = 14;  // unsigned low part, the high part keeps the sign
  localparam integer HI_W = IN_W - LO_W;
  localparam integer PP_W = 2 * LO_W;
  localparam integer SUM_W = PP_W + 1;
  localparam integer MID_SHL = LO_W + 1;  // 2 * hi * lo * 2^14
  localparam integer MID_LO_W = PP_W - MID_SHL;  // bits of the middle term below 2^28
  localparam integer T_W = SUM_W + 1;
  localparam integer MAG_W = 57;
  localparam integer MAG_HI_W = MAG_W - PP_W;

  // VALID PIPE
  reg [3:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 4'b0000;
    end else if (aln_clear) begin
      valid_pipe <= 4'b0000;
    end else begin
      valid_pipe <= {valid_pipe[2:0], sq_in_valid};
    end
  end

  // STAGE 1 PARTIAL PRODUCTS
  // v = hi * 2^14 + lo with lo unsigned, so v^2 = hi^2 2^28 + 2 hi lo 2^14 + lo^2.
  wire signed [HI_W-1:0] re_hi = sq_in_re[IN_W-1:LO_W];
  wire signed [HI_W-1:0] im_hi = sq_in_im[IN_W-1:LO_W];
  wire signed [LO_W:0] re_lo = {1'b0, sq_in_re[LO_W-1:0]};
  wire signed [LO_W:0] im_lo = {1'b0, sq_in_im[LO_W-1:0]};

  reg [PP_W-1:0] re_hh_1;
  reg [PP_W-1:0] im_hh_1;
  reg [PP_W-1:0] re_hl_1;
  reg [PP_W-1:0] im_hl_1;
  reg [PP_W-1:0] re_ll_1;
  reg [PP_W-1:0] im_ll_1;

  wire signed [2*HI_W-1:0] re_hh = re_hi * re_hi;
  wire signed [2*HI_W-1:0] im_hh = im_hi * im_hi;

  // Every product fits 28 bits, so the top bits go unread.
  wire signed [2*LO_W+1:0] re_ll = re_lo * re_lo;
  wire signed [2*LO_W+1:0] im_ll = im_lo * im_lo;
  wire signed [HI_W+LO_W:0] re_hl = re_hi * re_lo;
  wire signed [HI_W+LO_W:0] im_hl = im_hi * im_lo;
  wire unused_low = ^{re_ll[2*LO_W+1:PP_W], im_ll[2*LO_W+1:PP_W]};
  wire unused_mid = ^{re_hl[HI_W+LO_W], im_hl[HI_W+LO_W]};

  always @(posedge clk) begin
    re_hh_1 <= re_hh[PP_W-1:0];
    im_hh_1 <= im_hh[PP_W-1:0];
    re_hl_1 <= re_hl[PP_W-1:0];
    im_hl_1 <= im_hl[PP_W-1:0];
    re_ll_1 <= re_ll[PP_W-1:0];
    im_ll_1 <= im_ll[PP_W-1:0];
  end

  // STAGE 2 PAIR SUMS
  reg [SUM_W-1:0] hh_2;
  reg [SUM_W-1:0] hl_2;
  reg [SUM_W-1:0] ll_2;

  always @(posedge clk) begin
    hh_2 <= {1'b0, re_hh_1} + {1'b0, im_hh_1};
    hl_2 <= {re_hl_1[PP_W-1], re_hl_1} + {im_hl_1[PP_W-1], im_hl_1};
    ll_2 <= {1'b0, re_ll_1} + {1'b0, im_ll_1};
  end

  // STAGE 3 LOW AND HIGH WORDS
  wire [T_W-1:0] mid_low = {{(T_W - PP_W) {1'b0}}, hl_2[MID_LO_W-1:0], {MID_SHL{1'b0}}};
  wire [T_W-1:0] mid_high = {{(T_W - SUM_W + MID_LO_W) {hl_2[SUM_W-1]}}, hl_2[SUM_W-1:MID_LO_W]};

  reg  [T_W-1:0] low_3;
  reg  [T_W-1:0] high_3;

  always @(posedge clk) begin
    low_3  <= {1'b0, ll_2} + mid_low;
    high_3 <= {1'b0, hh_2} + mid_high;
  end

  // STAGE 4 CARRY INTO THE HIGH WORD
  // The high word is never negative once the carry is in, so its sign bit goes unread.
  reg  [MAG_HI_W-1:0] mag_hi_4;
  reg  [    PP_W-1:0] mag_lo_4;

  wire [     T_W-1:0] high_sum = high_3 + {{(T_W - 2) {1'b0}}, low_3[T_W-1:PP_W]};

  always @(posedge clk) begin
    mag_hi_4 <= high_sum[MAG_HI_W-1:0];
    mag_lo_4 <= low_3[PP_W-1:0];
  end

  wire unused_high = high_sum[T_W-1];

  assign sq_valid = valid_pipe[3];
  assign sq_mag   = {mag_hi_4, mag_lo_4};

endmodule
