// Convolution: coefficient banks, three-multiply complex products and a 40-bit carry-save sum.
module tmo_cnv #(
    parameter integer CROSS_EN = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               bfg_valid_s18,
    input  wire [       63:0] bfg_data_s18,
    input  wire [        1:0] bfg_bank_s17,
    input  wire [2*47*55-1:0] bfg_terms_s18,
    output wire [       63:0] cnv_data_s27,
    output wire [        1:0] cnv_sat_s27,
    input  wire [        1:0] in_bank_lock,
    // host write and read
    input  wire               csr_cf_we,
    input  wire               csr_cf_bank,
    input  wire [        5:0] csr_cf_addr,
    input  wire               csr_cf_im,
    input  wire [       17:0] csr_cf_data,
    input  wire               csr_cf_rd_req,
    input  wire               csr_cf_rd_bank,
    input  wire [        5:0] csr_cf_rd_addr,
    input  wire               csr_cf_rd_im,
    output wire               cnv_cf_rd_valid,
    output wire [       17:0] cnv_cf_rd_data,
    // engine write and read
    input  wire               eng_cf_we,
    input  wire               eng_cf_bank,
    input  wire [        5:0] eng_cf_addr,
    input  wire [       17:0] eng_cf_re,
    input  wire [       17:0] eng_cf_im,
    input  wire               eng_cf_rd_req,
    input  wire               eng_cf_rd_bank,
    input  wire [        5:0] eng_cf_rd_addr,
    output wire               cnv_eng_rd_valid,
    output wire [       35:0] cnv_eng_rd_data
);

  `include "tmo_defs.vh"

  localparam integer LANES = TMO_LANES;
  localparam integer TERMS = (CROSS_EN != 0) ? TMO_TERMS_MAX : TMO_ALIGNED;
  localparam integer SLICES = (TERMS + TMO_SLICE_TERMS - 1) / TMO_SLICE_TERMS;
  localparam integer XROWS = 2 * SLICES + 2;  // slice rows, the identity and the constant
  localparam integer SLOT_W = TMO_TERM_W;
  localparam integer CSLOT_W = TMO_CSLOT_W;
  localparam integer ACC_W = TMO_ACC_W;
  localparam integer LO_W = TMO_ACC_LO_W;
  localparam integer HI_W = ACC_W - LO_W;
  localparam integer S_W = TMO_SAMPLE_W;
  localparam integer QUOT_W = ACC_W - TMO_ACC_SHR;
  localparam integer VALID_STAGES = TMO_ST_ROUND - TMO_ST_CMUL;  // stages 19 to 26
  localparam integer ID_STAGES = TMO_ST_XSLICE - TMO_ST_CMUL;  // stages 19 to 22

  // CONSTANT ROWS
  // Each product leaves its rows biased by 2^Y * (4^D - 1) / 3 before the
  // drop (D recoded digits of the X operand, Y bits in the other), the two
  // complemented k3 rows of the real part each stand for -k3 - 1 + 2^35, and
  // the identity row holds x with its sign bit inverted. One constant row a
  // part takes all of that off, modulo 2^40.
  function [63:0] part_constant;
    input integer terms;
    input integer imaginary;
    reg [63:0] bias_k1;
    reg [63:0] bias_k23;
    reg [63:0] per_term;
    begin
      bias_k1  = ((((64'd1 << TMO_GSUM_X_W) - 64'd1) / 64'd3) << TMO_COEF_W) >> TMO_PDROP;
      bias_k23 = ((((64'd1 << TMO_BASIS_W) - 64'd1) / 64'd3) << TMO_GSUM_W) >> TMO_PDROP;
      if (imaginary == 0) begin
        per_term = bias_k23 - bias_k1 + 64'd2 - (64'd1 << (TMO_PTRUNC_W + 1));
      end else begin
        per_term = 64'd0 - bias_k1 - bias_k23;
      end
      part_constant = per_term * terms - (64'd1 << (TMO_SAMPLE_W - 1 + TMO_ID_SHL));
    end
  endfunction

  localparam [63:0] CONST_RE = part_constant(TERMS, 0);
  localparam [63:0] CONST_IM = part_constant(TERMS, 1);

  // VALID PIPELINE
  reg [VALID_STAGES-1:0] valid_pipe;  // stage 19 in bit 0

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {VALID_STAGES{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[VALID_STAGES-2:0], bfg_valid_s18};
    end
  end

  wire valid_s26 = valid_pipe[VALID_STAGES-1];

  // IDENTITY DELAY
  reg [ID_STAGES*TMO_BEAT_W-1:0] data_pipe;  // stage 19 in the low word

  always @(posedge clk) begin
    data_pipe <= {data_pipe[(ID_STAGES-1)*TMO_BEAT_W-1:0], bfg_data_s18};
  end

  wire [TMO_BEAT_W-1:0] data_s22 = data_pipe[(ID_STAGES-1)*TMO_BEAT_W+:TMO_BEAT_W];

  // ABSENT TERMS
  // The slot bus always carries 47 terms. Without cross terms their slots are
  // left unread.
  generate
    if (TERMS < TMO_TERMS_MAX) begin : g_absent
      localparam integer ABSENT_W = (TMO_TERMS_MAX - TERMS) * SLOT_W;
      wire unused_slots = ^{
        bfg_terms_s18[(2*TMO_TERMS_MAX-1)*SLOT_W+SLOT_W-1-:ABSENT_W],
        bfg_terms_s18[(TMO_TERMS_MAX-1)*SLOT_W+SLOT_W-1-:ABSENT_W]
      };
    end
  endgenerate

  // BANKS AND LANE COEFFICIENT REGISTERS
  wire [LANES*TERMS*CSLOT_W-1:0] coef_s18;

  tmo_cnv_bank #(
      .TERMS  (TERMS),
      .LANES  (LANES),
      .CSLOT_W(CSLOT_W)
  ) u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .bfg_bank_s17    (bfg_bank_s17),
      .in_bank_lock    (in_bank_lock),
      .csr_cf_we       (csr_cf_we),
      .csr_cf_bank     (csr_cf_bank),
      .csr_cf_addr     (csr_cf_addr),
      .csr_cf_im       (csr_cf_im),
      .csr_cf_data     (csr_cf_data),
      .csr_cf_rd_req   (csr_cf_rd_req),
      .csr_cf_rd_bank  (csr_cf_rd_bank),
      .csr_cf_rd_addr  (csr_cf_rd_addr),
      .csr_cf_rd_im    (csr_cf_rd_im),
      .cnv_cf_rd_valid (cnv_cf_rd_valid),
      .cnv_cf_rd_data  (cnv_cf_rd_data),
      .eng_cf_we       (eng_cf_we),
      .eng_cf_bank     (eng_cf_bank),
      .eng_cf_addr     (eng_cf_addr),
      .eng_cf_re       (eng_cf_re),
      .eng_cf_im       (eng_cf_im),
      .eng_cf_rd_req   (eng_cf_rd_req),
      .eng_cf_rd_bank  (eng_cf_rd_bank),
      .eng_cf_rd_addr  (eng_cf_rd_addr),
      .cnv_eng_rd_valid(cnv_eng_rd_valid),
      .cnv_eng_rd_data (cnv_eng_rd_data),
      .cnv_coef_s18    (coef_s18)
  );

  genvar lane;
  genvar slice;
  genvar part;

  wire [TMO_BEAT_W-1:0] data_s27;
  wire [     LANES-1:0] lane_over;
  reg  [     LANES-1:0] sat_s27;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [XROWS*ACC_W-1:0] xrows_re;
      wire [XROWS*ACC_W-1:0] xrows_im;

      // TERM SLICES, STAGES 19 TO 22
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        localparam integer FIRST = slice * TMO_SLICE_TERMS;
        localparam integer LEFT = TERMS - FIRST;
        localparam integer COUNT = (LEFT < TMO_SLICE_TERMS) ? LEFT : TMO_SLICE_TERMS;

        tmo_cnv_slice #(
            .TERMS  (COUNT),
            .SLOT_W (SLOT_W),
            .CSLOT_W(CSLOT_W),
            .ACC_W  (ACC_W)
        ) u_slice (
            .clk            (clk),
            .bfg_terms_s18  (bfg_terms_s18[(lane*TMO_TERMS_MAX+FIRST)*SLOT_W+:COUNT*SLOT_W]),
            .cnv_coef_s18   (coef_s18[(lane*TERMS+FIRST)*CSLOT_W+:COUNT*CSLOT_W]),
            .cnv_rows_re_s22(xrows_re[2*slice*ACC_W+:2*ACC_W]),
            .cnv_rows_im_s22(xrows_im[2*slice*ACC_W+:2*ACC_W])
        );
      end

      // IDENTITY AND CONSTANT ROWS
      // The identity enters with its sign bit inverted, which the constant
      // row takes off again.
      wire [S_W-1:0] id_re = data_s22[lane*TMO_CPLX_W+:S_W];
      wire [S_W-1:0] id_im = data_s22[lane*TMO_CPLX_W+S_W+:S_W];

      assign xrows_re[2*SLICES*ACC_W+:ACC_W] = {
        {(ACC_W - S_W - TMO_ID_SHL) {1'b0}}, ~id_re[S_W-1], id_re[S_W-2:0], {TMO_ID_SHL{1'b0}}
      };
      assign xrows_im[2*SLICES*ACC_W+:ACC_W] = {
        {(ACC_W - S_W - TMO_ID_SHL) {1'b0}}, ~id_im[S_W-1], id_im[S_W-2:0], {TMO_ID_SHL{1'b0}}
      };
      assign xrows_re[(2*SLICES+1)*ACC_W+:ACC_W] = CONST_RE[ACC_W-1:0];
      assign xrows_im[(2*SLICES+1)*ACC_W+:ACC_W] = CONST_IM[ACC_W-1:0];

      // CROSS-SLICE REDUCTION, STAGES 23 AND 24
      wire [2*ACC_W-1:0] rows_re_s24;
      wire [2*ACC_W-1:0] rows_im_s24;

      tmo_cnv_tree #(
          .ROWS  (XROWS),
          .WIDTH (ACC_W),
          .STAGES(TMO_XSLICE_STAGES)
      ) u_tree_re (
          .clk      (clk),
          .tree_rows(xrows_re),
          .tree_out (rows_re_s24)
      );

      tmo_cnv_tree #(
          .ROWS  (XROWS),
          .WIDTH (ACC_W),
          .STAGES(TMO_XSLICE_STAGES)
      ) u_tree_im (
          .clk      (clk),
          .tree_rows(xrows_im),
          .tree_out (rows_im_s24)
      );

      wire [1:0] part_over;

      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [2*ACC_W-1:0] rows_s24 = (part == 0) ? rows_re_s24 : rows_im_s24;
        wire [  ACC_W-1:0] sum_s24 = rows_s24[0+:ACC_W];
        wire [  ACC_W-1:0] carry_s24 = rows_s24[ACC_W+:ACC_W];

        // STAGE 25 LOWER HALF
        reg  [   LO_W-1:0] low_s25;
        reg                low_carry_s25;
        reg  [   HI_W-1:0] sum_hi_s25;
        reg  [   HI_W-1:0] carry_hi_s25;

        always @(posedge clk) begin
          {low_carry_s25, low_s25} <= {1'b0, sum_s24[LO_W-1:0]} + {1'b0, carry_s24[LO_W-1:0]};
          sum_hi_s25 <= sum_s24[ACC_W-1:LO_W];
          carry_hi_s25 <= carry_s24[ACC_W-1:LO_W];
        end

        // STAGE 26 UPPER HALF
        // The carry out of the top bit is dropped, because the sum is exact
        // in S40.
        reg [LO_W-1:0] low_s26;
        reg [HI_W-1:0] high_s26;

        always @(posedge clk) begin
          low_s26  <= low_s25;
          high_s26 <= sum_hi_s25 + carry_hi_s25 + {{(HI_W - 1) {1'b0}}, low_carry_s25};
        end

        wire [ACC_W-1:0] acc = {high_s26, low_s26};

        // STAGE 27 ROUNDING
        // Round half to even, then saturate to S16. The increment is the only
        // carry chain, and the saturation test reads its top bits.
        wire [QUOT_W-1:0] quot = acc[ACC_W-1:TMO_ACC_SHR];
        wire rem_half = acc[TMO_ACC_SHR-1];
        wire rem_rest = |acc[TMO_ACC_SHR-2:0];
        wire round_up = rem_half & (rem_rest | quot[0]);
        wire [QUOT_W:0] rounded = {quot[QUOT_W-1], quot} + {{QUOT_W{1'b0}}, round_up};
        wire [QUOT_W-S_W+1:0] top = rounded[QUOT_W:S_W-1];
        wire over = (|top) & ~(&top);
        wire [S_W-1:0] limit = {rounded[QUOT_W], {(S_W - 1) {~rounded[QUOT_W]}}};

        reg [S_W-1:0] sample_s27;

        always @(posedge clk) begin
          sample_s27 <= over ? limit : rounded[S_W-1:0];
        end

        assign data_s27[lane*TMO_CPLX_W+part*S_W+:S_W] = sample_s27;
        assign part_over[part] = over;
      end

      assign lane_over[lane] = |part_over;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_s27 <= {LANES{1'b0}};
    end else begin
      sat_s27 <= {LANES{valid_s26}} & lane_over;
    end
  end

  assign cnv_data_s27 = data_s27;
  assign cnv_sat_s27  = sat_s27;

endmodule
