// Window powers of the 8-bit reference and of the 8-bit observation at the coarse lag.
module tmo_aln_pow8 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        aln_clear,
    input  wire        pow8_start,
    input  wire [31:0] aln_ref_c2,
    input  wire [31:0] far_centre_c2,
    input  wire        aln_pair_c2,
    input  wire        aln_last_c2,
    input  wire [ 3:0] aln_ref_exp,
    input  wire [ 3:0] aln_obs_exp,
    output wire [26:0] pow8_px,
    output wire [26:0] pow8_py
);

  localparam integer S_W = 16;
  localparam integer Q_W = 8;
  localparam integer SQ_W = 2 * Q_W;
  localparam integer SUM_W = SQ_W;  // |q|^2 is at most 2^15
  localparam integer ACC_W = 27;

  // TAGS
  // The window is n = 1024 to 3071, every pair but the last.
  reg in_c3;
  reg in_c4;
  reg in_c5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_c3 <= 1'b0;
      in_c4 <= 1'b0;
      in_c5 <= 1'b0;
    end else if (aln_clear) begin
      in_c3 <= 1'b0;
      in_c4 <= 1'b0;
      in_c5 <= 1'b0;
    end else begin
      in_c3 <= aln_pair_c2 & ~aln_last_c2;
      in_c4 <= in_c3;
      in_c5 <= in_c4;
    end
  end

  // STAGE 3 EIGHT-BIT SAMPLES
  wire [Q_W-1:0] x8_re;
  wire [Q_W-1:0] x8_im;
  wire [Q_W-1:0] y8_re;
  wire [Q_W-1:0] y8_im;

  tmo_aln_q8 u_q8_x_re (
      .q8_in (aln_ref_c2[S_W-1:0]),
      .q8_exp(aln_ref_exp),
      .q8_out(x8_re)
  );

  tmo_aln_q8 u_q8_x_im (
      .q8_in (aln_ref_c2[2*S_W-1:S_W]),
      .q8_exp(aln_ref_exp),
      .q8_out(x8_im)
  );

  tmo_aln_q8 u_q8_y_re (
      .q8_in (far_centre_c2[S_W-1:0]),
      .q8_exp(aln_obs_exp),
      .q8_out(y8_re)
  );

  tmo_aln_q8 u_q8_y_im (
      .q8_in (far_centre_c2[2*S_W-1:S_W]),
      .q8_exp(aln_obs_exp),
      .q8_out(y8_im)
  );

  reg signed [Q_W-1:0] x8_re_c3;
  reg signed [Q_W-1:0] x8_im_c3;
  reg signed [Q_W-1:0] y8_re_c3;
  reg signed [Q_W-1:0] y8_im_c3;

  always @(posedge clk) begin
    x8_re_c3 <= x8_re;
    x8_im_c3 <= x8_im;
    y8_re_c3 <= y8_re;
    y8_im_c3 <= y8_im;
  end

  // STAGE 4 SQUARES
  reg [SQ_W-1:0] xx_re_c4;
  reg [SQ_W-1:0] xx_im_c4;
  reg [SQ_W-1:0] yy_re_c4;
  reg [SQ_W-1:0] yy_im_c4;

  always @(posedge clk) begin
    xx_re_c4 <= x8_re_c3 * x8_re_c3;
    xx_im_c4 <= x8_im_c3 * x8_im_c3;
    yy_re_c4 <= y8_re_c3 * y8_re_c3;
    yy_im_c4 <= y8_im_c3 * y8_im_c3;
  end

  // STAGE 5 SAMPLE POWERS
  reg [SUM_W-1:0] xx_c5;
  reg [SUM_W-1:0] yy_c5;

  always @(posedge clk) begin
    xx_c5 <= xx_re_c4 + xx_im_c4;
    yy_c5 <= yy_re_c4 + yy_im_c4;
  end

  // SUMS
  reg [ACC_W-1:0] px;
  reg [ACC_W-1:0] py;

  always @(posedge clk) begin
    if (pow8_start) begin
      px <= {ACC_W{1'b0}};
      py <= {ACC_W{1'b0}};
    end else if (in_c5) begin
      px <= px + {{(ACC_W - SUM_W) {1'b0}}, xx_c5};
      py <= py + {{(ACC_W - SUM_W) {1'b0}}, yy_c5};
    end
  end

  assign pow8_px = px;
  assign pow8_py = py;

endmodule
