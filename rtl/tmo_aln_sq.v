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
  localparam integer MID_SHL = LO_W + 1;  // 2 * hi * lo * 2^14
  localparam integer MID_LO_W = PP_W - MID_SHL;  // bits of a middle term below 2^28
  localparam integer MID_HI_W = PP_W - MID_LO_W;
  localparam integer T_W = PP_W + 2;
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

  // STAGE 1 OPERANDS
  // The operand comes through the callers' select, so it is registered
  // before the products, once for each product that reads it. keep stops
  // synthesis from joining the copies again.
  reg [HI_W-1:0] re_hi_hh_1;
  reg [HI_W-1:0] re_hi_hl_1;
  reg [LO_W-1:0] re_lo_hl_1;
  reg [LO_W-1:0] re_lo_ll_1;
  reg [HI_W-1:0] im_hi_hh_1;
  reg [HI_W-1:0] im_hi_hl_1;
  reg [LO_W-1:0] im_lo_hl_1;
  reg [LO_W-1:0] im_lo_ll_1;

  (* keep *)
  always @(posedge clk) begin
    re_hi_hh_1 <= sq_in_re[IN_W-1:LO_W];
    re_hi_hl_1 <= sq_in_re[IN_W-1:LO_W];
    re_lo_hl_1 <= sq_in_re[LO_W-1:0];
    re_lo_ll_1 <= sq_in_re[LO_W-1:0];
    im_hi_hh_1 <= sq_in_im[IN_W-1:LO_W];
    im_hi_hl_1 <= sq_in_im[IN_W-1:LO_W];
    im_lo_hl_1 <= sq_in_im[LO_W-1:0];
    im_lo_ll_1 <= sq_in_im[LO_W-1:0];
  end

  // STAGE 2 PARTIAL PRODUCTS
  // v = hi * 2^14 + lo with lo unsigned, so v^2 = hi^2 2^28 + 2 hi lo 2^14 + lo^2.
  wire signed [HI_W-1:0] re_hi_hh = re_hi_hh_1;
  wire signed [HI_W-1:0] im_hi_hh = im_hi_hh_1;
  wire signed [HI_W-1:0] re_hi_hl = re_hi_hl_1;
  wire signed [HI_W-1:0] im_hi_hl = im_hi_hl_1;
  wire signed [LO_W:0] re_lo_hl = {1'b0, re_lo_hl_1};
  wire signed [LO_W:0] im_lo_hl = {1'b0, im_lo_hl_1};
  wire signed [LO_W:0] re_lo_ll = {1'b0, re_lo_ll_1};
  wire signed [LO_W:0] im_lo_ll = {1'b0, im_lo_ll_1};

  reg [PP_W-1:0] re_hh_2;
  reg [PP_W-1:0] im_hh_2;
  reg [PP_W-1:0] re_hl_2;
  reg [PP_W-1:0] im_hl_2;
  reg [PP_W-1:0] re_ll_2;
  reg [PP_W-1:0] im_ll_2;

  wire signed [2*HI_W-1:0] re_hh = re_hi_hh * re_hi_hh;
  wire signed [2*HI_W-1:0] im_hh = im_hi_hh * im_hi_hh;

  // Every product fits 28 bits, so the top bits go unread.
  wire signed [2*LO_W+1:0] re_ll = re_lo_ll * re_lo_ll;
  wire signed [2*LO_W+1:0] im_ll = im_lo_ll * im_lo_ll;
  wire signed [HI_W+LO_W:0] re_hl = re_hi_hl * re_lo_hl;
  wire signed [HI_W+LO_W:0] im_hl = im_hi_hl * im_lo_hl;
  wire unused_low = ^{re_ll[2*LO_W+1:PP_W], im_ll[2*LO_W+1:PP_W]};
  wire unused_mid = ^{re_hl[HI_W+LO_W], im_hl[HI_W+LO_W]};

  always @(posedge clk) begin
    re_hh_2 <= re_hh[PP_W-1:0];
    im_hh_2 <= im_hh[PP_W-1:0];
    re_hl_2 <= re_hl[PP_W-1:0];
    im_hl_2 <= im_hl[PP_W-1:0];
    re_ll_2 <= re_ll[PP_W-1:0];
    im_ll_2 <= im_ll[PP_W-1:0];
  end

  // STAGE 3 LOW AND HIGH WORDS
  // Each middle term splits at 2^28 before the pair is summed: its low bits
  // join the low word and its signed high part the high word, so each word
  // takes four terms through one add.
  wire [T_W-1:0] re_mid_low = {2'b00, re_hl_2[MID_LO_W-1:0], {MID_SHL{1'b0}}};
  wire [T_W-1:0] im_mid_low = {2'b00, im_hl_2[MID_LO_W-1:0], {MID_SHL{1'b0}}};
  wire [T_W-1:0] re_mid_high = {{(T_W - MID_HI_W) {re_hl_2[PP_W-1]}}, re_hl_2[PP_W-1:MID_LO_W]};
  wire [T_W-1:0] im_mid_high = {{(T_W - MID_HI_W) {im_hl_2[PP_W-1]}}, im_hl_2[PP_W-1:MID_LO_W]};

  reg  [T_W-1:0] low_3;
  reg  [T_W-1:0] high_3;

  always @(posedge clk) begin
    low_3  <= {2'b00, re_ll_2} + {2'b00, im_ll_2} + re_mid_low + im_mid_low;
    high_3 <= {2'b00, re_hh_2} + {2'b00, im_hh_2} + re_mid_high + im_mid_high;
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
