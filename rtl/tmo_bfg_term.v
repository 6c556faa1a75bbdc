// One complex basis term: sample times power at stage 17, S18 basis and a+b sum at stage 18.
module tmo_bfg_term (
    input  wire        clk,
    input  wire [31:0] term_data_s15,
    input  wire [17:0] term_pow_s15,
    output wire [54:0] term_basis_s18
);

  `include "tmo_defs.vh"

  localparam integer OPND_W = TMO_POW_W + 1;  // U18 with a sign bit
  localparam integer PROD_W = TMO_SAMPLE_W + TMO_POW_W;  // S16 x U18 fits S34
  localparam integer KEEP_W = PROD_W - TMO_BSHR;
  localparam integer DATA_EXT = OPND_W - TMO_SAMPLE_W;

  // STAGE 16 OPERAND COPIES
  // Every term registers its own operands, so that no register drives the
  // multipliers of several terms. The copies are equal to each other and to
  // the lane's own stage-16 registers, and keep stops synthesis from joining
  // them back into one register of high fan-out.
  reg [TMO_CPLX_W-1:0] data_s16;
  reg [ TMO_POW_W-1:0] pow_s16;

  (* keep *)
  always @(posedge clk) begin
    data_s16 <= term_data_s15;
    pow_s16  <= term_pow_s15;
  end

  wire [TMO_SAMPLE_W-1:0] data_re = data_s16[TMO_SAMPLE_W-1:0];
  wire [TMO_SAMPLE_W-1:0] data_im = data_s16[TMO_CPLX_W-1:TMO_SAMPLE_W];

  wire signed [OPND_W-1:0] data_re_opnd = $signed({{DATA_EXT{data_re[TMO_SAMPLE_W-1]}}, data_re});
  wire signed [OPND_W-1:0] data_im_opnd = $signed({{DATA_EXT{data_im[TMO_SAMPLE_W-1]}}, data_im});
  wire signed [OPND_W-1:0] pow_opnd = $signed({1'b0, pow_s16});

  // STAGE 17: BASIS MULTIPLY
  // Only bits PROD_W-1 down to TMO_BSHR are kept, so the rest go unread.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [2*OPND_W-1:0] prod_re = data_re_opnd * pow_opnd;
  wire signed [2*OPND_W-1:0] prod_im = data_im_opnd * pow_opnd;
  // verilator lint_on UNUSEDSIGNAL

  reg [KEEP_W-1:0] basis_re_s17;
  reg [KEEP_W-1:0] basis_im_s17;

  always @(posedge clk) begin
    basis_re_s17 <= prod_re[PROD_W-1:TMO_BSHR];
    basis_im_s17 <= prod_im[PROD_W-1:TMO_BSHR];
  end

  // STAGE 18: SATURATION AND a+b
  // An S16 x U18 product shifted down by 17 always fits S17, so the saturation to S18
  // can never act and is built as a sign extension.
  wire [TMO_BASIS_W-1:0] basis_re = {basis_re_s17[KEEP_W-1], basis_re_s17};
  wire [TMO_BASIS_W-1:0] basis_im = {basis_im_s17[KEEP_W-1], basis_im_s17};

  reg  [TMO_BASIS_W-1:0] basis_re_s18;
  reg  [TMO_BASIS_W-1:0] basis_im_s18;
  reg  [ TMO_GSUM_W-1:0] gsum_s18;

  always @(posedge clk) begin
    basis_re_s18 <= basis_re;
    basis_im_s18 <= basis_im;
    gsum_s18     <= {basis_re[TMO_BASIS_W-1], basis_re} + {basis_im[TMO_BASIS_W-1], basis_im};
  end

  assign term_basis_s18 = {gsum_s18, basis_im_s18, basis_re_s18};

endmodule
