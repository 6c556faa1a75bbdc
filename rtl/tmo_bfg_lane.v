// One lane of the basis generator, from the input sample to its basis terms.
module tmo_bfg_lane #(
    parameter integer CROSS_EN = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [     31:0] in_data_s1,
    input  wire             bfg_valid_s15,
    input  wire [     23:0] bfg_shift_s15,
    // Cross operands are read only in a build with cross terms.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [     31:0] bfg_cross_data_next_s16,  // x(n-2)
    input  wire [ 9*18-1:0] bfg_cross_pow_next_s16,   // P_k(n-1), P_k(n-3), P_k(n-4)
    // verilator lint_on UNUSEDSIGNAL
    output wire [     31:0] lane_data_s15,
    output wire [     31:0] lane_data_s16,
    output wire [ 3*18-1:0] lane_pow_next_s16,        // P_1 .. P_3
    output wire [ 3*18-1:0] lane_pow_s16,
    output reg              lane_sat_s16,
    output wire [     31:0] lane_data_s18,
    output wire [ 7*55-1:0] lane_tap0_s18,            // orders 0 .. 6
    output wire [12*55-1:0] lane_cross_s18
);

  `include "tmo_defs.vh"

  localparam integer MAG_W = TMO_CORDIC_W - 1;  // X stays positive
  localparam integer GAIN_PROD_W = MAG_W + TMO_ENV_W;
  localparam integer POW_PROD_W = 2 * TMO_POW_W;
  localparam integer E1_SHL = TMO_POW_W - TMO_ENV_W;
  localparam integer ROOT_SHR = TMO_WIDE_W - TMO_POW_W;
  localparam integer ROT_EXT = TMO_CORDIC_W - TMO_SAMPLE_W;
  localparam integer POW2_SHR = 2;  // W2 = (E1 * E1) >> 2
  localparam integer TREE_SHR = 1;  // W3 .. W6 = (R * R) >> 1
  localparam integer GAIN_X_W = TMO_ENV_W + 2;
  localparam integer ENV_X_W = TMO_ENV_W + 2;  // unsigned, as an even signed width
  localparam integer ROOT_X_W = TMO_POW_W + 2;
  localparam integer GAIN_DIGITS = GAIN_X_W / 2;
  localparam integer ENV_DIGITS = ENV_X_W / 2;
  localparam integer ROOT_DIGITS = ROOT_X_W / 2;
  localparam integer ENV_SQ_W = 2 * TMO_ENV_W;
  localparam integer ROOT_Y_W = TMO_POW_W + 1;
  localparam integer ENV_PROD_W = POW_PROD_W - E1_SHL;  // R * env
  localparam integer OTHER_L = TMO_CROSS_L - 1;  // cross offsets other than l = -2

  // SAMPLE DELAY
  reg     [TMO_CPLX_W-1:0] data_pipe[TMO_ST_ROT:TMO_ST_BMUL];
  integer                  stage;

  always @(posedge clk) begin
    data_pipe[TMO_ST_ROT] <= in_data_s1;
    for (stage = TMO_ST_ROT + 1; stage <= TMO_ST_BMUL; stage = stage + 1) begin
      data_pipe[stage] <= data_pipe[stage-1];
    end
  end

  // STAGE 2: REFLECTION INTO THE RIGHT HALF PLANE
  wire [TMO_SAMPLE_W-1:0] in_re_s1 = in_data_s1[TMO_SAMPLE_W-1:0];
  wire [TMO_SAMPLE_W-1:0] in_im_s1 = in_data_s1[TMO_CPLX_W-1:TMO_SAMPLE_W];
  wire [TMO_CORDIC_W-1:0] in_re = {{ROT_EXT{in_re_s1[TMO_SAMPLE_W-1]}}, in_re_s1};
  wire [TMO_CORDIC_W-1:0] in_im = {{ROT_EXT{in_im_s1[TMO_SAMPLE_W-1]}}, in_im_s1};

  reg  [TMO_CORDIC_W-1:0] rot_x_s2;
  reg  [TMO_CORDIC_W-1:0] rot_y_s2;

  always @(posedge clk) begin
    rot_x_s2 <= (in_re_s1[TMO_SAMPLE_W-1] ? -in_re : in_re) << TMO_CORDIC_FRAC;
    rot_y_s2 <= in_im << TMO_CORDIC_FRAC;
  end

  // STAGES 3 TO 11: CORDIC
  // X is never negative and the last Y is not needed, so those bits go unread.
  // verilator lint_off UNUSEDSIGNAL
  wire [(TMO_CORDIC_ITER+1)*TMO_CORDIC_W-1:0] cordic_x;
  wire [(TMO_CORDIC_ITER+1)*TMO_CORDIC_W-1:0] cordic_y;
  // verilator lint_on UNUSEDSIGNAL

  assign cordic_x[0+:TMO_CORDIC_W] = rot_x_s2;
  assign cordic_y[0+:TMO_CORDIC_W] = rot_y_s2;

  genvar iter;
  generate
    for (iter = 0; iter < TMO_CORDIC_ITER; iter = iter + 1) begin : g_cordic
      tmo_bfg_cordic #(
          .ITER(iter)
      ) u_cordic (
          .clk          (clk),
          .cordic_x_prev(cordic_x[iter*TMO_CORDIC_W+:TMO_CORDIC_W]),
          .cordic_y_prev(cordic_y[iter*TMO_CORDIC_W+:TMO_CORDIC_W]),
          .cordic_x_next(cordic_x[(iter+1)*TMO_CORDIC_W+:TMO_CORDIC_W]),
          .cordic_y_next(cordic_y[(iter+1)*TMO_CORDIC_W+:TMO_CORDIC_W])
      );
    end
  endgenerate

  wire [MAG_W-1:0] mag_s11 = cordic_x[TMO_CORDIC_ITER*TMO_CORDIC_W+:MAG_W];

  // FULL-WIDTH PRODUCTS
  // Every product is cut to its spec width by a bit select, so some bits go unread.
  // verilator lint_off UNUSEDSIGNAL
  wire [GAIN_PROD_W-1:0] gain_prod;
  wire [POW_PROD_W-1:0] pow2_prod;
  wire [POW_PROD_W-1:0] pow3_prod;
  wire [POW_PROD_W-1:0] pow4_prod;
  wire [POW_PROD_W-1:0] pow5_prod;
  wire [POW_PROD_W-1:0] pow6_prod;
  // verilator lint_on UNUSEDSIGNAL

  // STAGE 12: CORDIC GAIN
  // The constant is recoded, so the magnitude only feeds the rows of its
  // nonzero digits. The envelope is registered once more for each operand of
  // the W2 square, and the copies carry keep because synthesis would
  // otherwise join them again.
  wire [GAIN_DIGITS-1:0] gain_one;
  wire [GAIN_DIGITS-1:0] gain_two;
  wire [GAIN_DIGITS-1:0] gain_neg;

  reg [TMO_ENV_W-1:0] env_s12;
  reg [TMO_ENV_W-1:0] env_w2a_s12;
  reg [TMO_ENV_W-1:0] env_w2b_s12;

  tmo_bfg_recode #(
      .X_W(GAIN_X_W)
  ) u_recode_gain (
      .recode_x  ({{(GAIN_X_W - TMO_ENV_W) {1'b0}}, TMO_CORDIC_GAIN[TMO_ENV_W-1:0]}),
      .recode_one(gain_one),
      .recode_two(gain_two),
      .recode_neg(gain_neg)
  );

  tmo_bfg_booth #(
      .DIGITS(GAIN_DIGITS),
      .Y_W   (MAG_W + 1),
      .OUT_W (GAIN_PROD_W)
  ) u_mul_gain (
      .booth_one   ({gain_one, gain_one}),
      .booth_two   ({gain_two, gain_two}),
      .booth_neg   ({gain_neg, gain_neg}),
      .booth_y_low ({1'b0, mag_s11}),
      .booth_y_high({1'b0, mag_s11}),
      .booth_prod  (gain_prod)
  );

  always @(posedge clk) begin
    env_s12 <= gain_prod[TMO_CORDIC_GSHR+:TMO_ENV_W];
  end

  (* keep *)
  always @(posedge clk) begin
    env_w2a_s12 <= gain_prod[TMO_CORDIC_GSHR+:TMO_ENV_W];
    env_w2b_s12 <= gain_prod[TMO_CORDIC_GSHR+:TMO_ENV_W];
  end

  // STAGE 13: W2
  // E1 * E1 is the square of the envelope shifted up by four. The top of W2
  // is registered once for each operand of stage 14 and each half of W3, and
  // the envelope is recoded for W3 a stage ahead of its multiply.
  wire [ENV_SQ_W-1:0] env_sq;
  wire [ENV_DIGITS-1:0] w3_one;
  wire [ENV_DIGITS-1:0] w3_two;
  wire [ENV_DIGITS-1:0] w3_neg;

  reg [TMO_ENV_W-1:0] env_s13;
  reg [TMO_WIDE_W-1:0] pow2_s13;
  reg [TMO_POW_W-1:0] root2_w3_s13;
  reg [TMO_POW_W-1:0] root2_w4x_s13;
  reg [TMO_POW_W-1:0] root2_w4y_s13;
  reg [TMO_POW_W-1:0] root2_w6_s13;
  reg [TMO_POW_W-1:0] root2_w3h_s13;
  reg [2*ENV_DIGITS-1:0] w3_one_s13;  // {high half, low half}
  reg [2*ENV_DIGITS-1:0] w3_two_s13;
  reg [2*ENV_DIGITS-1:0] w3_neg_s13;

  tmo_bfg_sq #(
      .X_W  (TMO_ENV_W),
      .OUT_W(ENV_SQ_W)
  ) u_sq_w2 (
      .sq_x_a (env_w2a_s12),
      .sq_x_b (env_w2b_s12),
      .sq_prod(env_sq)
  );

  assign pow2_prod = {env_sq, {2 * E1_SHL{1'b0}}};

  tmo_bfg_recode #(
      .X_W(ENV_X_W)
  ) u_recode_w3 (
      .recode_x  ({{(ENV_X_W - TMO_ENV_W) {1'b0}}, env_s12}),
      .recode_one(w3_one),
      .recode_two(w3_two),
      .recode_neg(w3_neg)
  );

  always @(posedge clk) begin
    env_s13  <= env_s12;
    pow2_s13 <= pow2_prod[POW2_SHR+:TMO_WIDE_W];
  end

  (* keep *)
  always @(posedge clk) begin
    root2_w3_s13  <= pow2_prod[POW2_SHR+ROOT_SHR+:TMO_POW_W];
    root2_w3h_s13 <= pow2_prod[POW2_SHR+ROOT_SHR+:TMO_POW_W];
    root2_w4x_s13 <= pow2_prod[POW2_SHR+ROOT_SHR+:TMO_POW_W];
    root2_w4y_s13 <= pow2_prod[POW2_SHR+ROOT_SHR+:TMO_POW_W];
    root2_w6_s13  <= pow2_prod[POW2_SHR+ROOT_SHR+:TMO_POW_W];
    w3_one_s13    <= {w3_one, w3_one};
    w3_two_s13    <= {w3_two, w3_two};
    w3_neg_s13    <= {w3_neg, w3_neg};
  end

  // STAGE 14: W3 AND W4
  // W3 multiplies the recoded envelope, which stands for E1 without its two
  // zero bits, so they are put back below the product. W4 is a square of two
  // root copies. The envelope and a root copy are recoded for stage 15.
  wire [ENV_PROD_W-1:0] pow3_env_prod;
  wire [ENV_DIGITS-1:0] w5_one;
  wire [ENV_DIGITS-1:0] w5_two;
  wire [ENV_DIGITS-1:0] w5_neg;
  wire [ROOT_DIGITS-1:0] w6_one;
  wire [ROOT_DIGITS-1:0] w6_two;
  wire [ROOT_DIGITS-1:0] w6_neg;

  reg [TMO_ENV_W-1:0] env_s14;
  reg [TMO_WIDE_W-1:0] pow2_s14;
  reg [TMO_WIDE_W-1:0] pow3_s14;
  reg [TMO_WIDE_W-1:0] pow4_s14;
  reg [2*ENV_DIGITS-1:0] w5_one_s14;  // {high half, low half}
  reg [2*ENV_DIGITS-1:0] w5_two_s14;
  reg [2*ENV_DIGITS-1:0] w5_neg_s14;
  reg [2*ROOT_DIGITS-1:0] w6_one_s14;
  reg [2*ROOT_DIGITS-1:0] w6_two_s14;
  reg [2*ROOT_DIGITS-1:0] w6_neg_s14;

  tmo_bfg_booth #(
      .DIGITS(ENV_DIGITS),
      .Y_W   (ROOT_Y_W),
      .OUT_W (ENV_PROD_W)
  ) u_mul_w3 (
      .booth_one   (w3_one_s13),
      .booth_two   (w3_two_s13),
      .booth_neg   (w3_neg_s13),
      .booth_y_low ({1'b0, root2_w3_s13}),
      .booth_y_high({1'b0, root2_w3h_s13}),
      .booth_prod  (pow3_env_prod)
  );

  tmo_bfg_sq #(
      .X_W  (TMO_POW_W),
      .OUT_W(POW_PROD_W)
  ) u_sq_w4 (
      .sq_x_a (root2_w4x_s13),
      .sq_x_b (root2_w4y_s13),
      .sq_prod(pow4_prod)
  );

  assign pow3_prod = {pow3_env_prod, {E1_SHL{1'b0}}};

  tmo_bfg_recode #(
      .X_W(ENV_X_W)
  ) u_recode_w5 (
      .recode_x  ({{(ENV_X_W - TMO_ENV_W) {1'b0}}, env_s13}),
      .recode_one(w5_one),
      .recode_two(w5_two),
      .recode_neg(w5_neg)
  );

  tmo_bfg_recode #(
      .X_W(ROOT_X_W)
  ) u_recode_w6 (
      .recode_x  ({{(ROOT_X_W - TMO_POW_W) {1'b0}}, root2_w6_s13}),
      .recode_one(w6_one),
      .recode_two(w6_two),
      .recode_neg(w6_neg)
  );

  always @(posedge clk) begin
    env_s14  <= env_s13;
    pow2_s14 <= pow2_s13;
    pow3_s14 <= pow3_prod[TREE_SHR+:TMO_WIDE_W];
    pow4_s14 <= pow4_prod[TREE_SHR+:TMO_WIDE_W];
  end

  (* keep *)
  always @(posedge clk) begin
    w5_one_s14 <= {w5_one, w5_one};
    w5_two_s14 <= {w5_two, w5_two};
    w5_neg_s14 <= {w5_neg, w5_neg};
    w6_one_s14 <= {w6_one, w6_one};
    w6_two_s14 <= {w6_two, w6_two};
    w6_neg_s14 <= {w6_neg, w6_neg};
  end

  // STAGE 15: W5 AND W6
  // The top of W4 is registered once for each half of each product of stage 15.
  reg [TMO_POW_W-1:0] root4_w5_s14;
  reg [TMO_POW_W-1:0] root4_w5h_s14;
  reg [TMO_POW_W-1:0] root4_w6_s14;
  reg [TMO_POW_W-1:0] root4_w6h_s14;

  (* keep *)
  always @(posedge clk) begin
    root4_w5_s14  <= pow4_prod[TREE_SHR+ROOT_SHR+:TMO_POW_W];
    root4_w5h_s14 <= pow4_prod[TREE_SHR+ROOT_SHR+:TMO_POW_W];
    root4_w6_s14  <= pow4_prod[TREE_SHR+ROOT_SHR+:TMO_POW_W];
    root4_w6h_s14 <= pow4_prod[TREE_SHR+ROOT_SHR+:TMO_POW_W];
  end

  wire [ENV_PROD_W-1:0] pow5_env_prod;

  reg  [ TMO_ENV_W-1:0] env_s15;
  reg  [TMO_WIDE_W-1:0] pow2_s15;
  reg  [TMO_WIDE_W-1:0] pow3_s15;
  reg  [TMO_WIDE_W-1:0] pow4_s15;
  reg  [TMO_WIDE_W-1:0] pow5_s15;
  reg  [TMO_WIDE_W-1:0] pow6_s15;

  tmo_bfg_booth #(
      .DIGITS(ENV_DIGITS),
      .Y_W   (ROOT_Y_W),
      .OUT_W (ENV_PROD_W)
  ) u_mul_w5 (
      .booth_one   (w5_one_s14),
      .booth_two   (w5_two_s14),
      .booth_neg   (w5_neg_s14),
      .booth_y_low ({1'b0, root4_w5_s14}),
      .booth_y_high({1'b0, root4_w5h_s14}),
      .booth_prod  (pow5_env_prod)
  );

  tmo_bfg_booth #(
      .DIGITS(ROOT_DIGITS),
      .Y_W   (ROOT_Y_W),
      .OUT_W (POW_PROD_W)
  ) u_mul_w6 (
      .booth_one   (w6_one_s14),
      .booth_two   (w6_two_s14),
      .booth_neg   (w6_neg_s14),
      .booth_y_low ({1'b0, root4_w6_s14}),
      .booth_y_high({1'b0, root4_w6h_s14}),
      .booth_prod  (pow6_prod)
  );

  assign pow5_prod = {pow5_env_prod, {E1_SHL{1'b0}}};

  always @(posedge clk) begin
    env_s15  <= env_s14;
    pow2_s15 <= pow2_s14;
    pow3_s15 <= pow3_s14;
    pow4_s15 <= pow4_s14;
    pow5_s15 <= pow5_prod[TREE_SHR+:TMO_WIDE_W];
    pow6_s15 <= pow6_prod[TREE_SHR+:TMO_WIDE_W];
  end

  // STAGE 16: PER-ORDER SHIFT AND SATURATION
  wire [TMO_WIDE_W-1:0] pow1_s15 = {env_s15, {E1_SHL + TMO_SHIFT_BASE{1'b0}}};
  wire [TMO_ORDERS*TMO_WIDE_W-1:0] wide_s15 = {
    pow6_s15, pow5_s15, pow4_s15, pow3_s15, pow2_s15, pow1_s15
  };
  wire [TMO_ORDERS*TMO_POW_W-1:0] pow_next;
  wire [TMO_ORDERS-1:0] pow_sat;

  reg [TMO_CROSS_K*TMO_POW_W-1:0] pow_s16;  // cross orders only

  genvar order;
  generate
    for (order = 0; order < TMO_ORDERS; order = order + 1) begin : g_order
      wire [TMO_SHIFT_W-1:0] shift = bfg_shift_s15[order*TMO_SHIFT_W+:TMO_SHIFT_W];
      wire [ TMO_WIDE_W-1:0] scaled = wide_s15[order*TMO_WIDE_W+:TMO_WIDE_W] >>
          (TMO_SHIFT_BASE[TMO_SHIFT_W:0] - {1'b0, shift});

      assign pow_sat[order] = |scaled[TMO_WIDE_W-1:TMO_POW_W];
      assign pow_next[order*TMO_POW_W+:TMO_POW_W] =
          pow_sat[order] ? {TMO_POW_W{1'b1}} : scaled[TMO_POW_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    pow_s16 <= pow_next[0+:TMO_CROSS_K*TMO_POW_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sat_s16 <= 1'b0;
    end else begin
      lane_sat_s16 <= bfg_valid_s15 & (|pow_sat);
    end
  end

  assign lane_data_s15     = data_pipe[TMO_ST_POW6];
  assign lane_data_s16     = data_pipe[TMO_ST_SHIFT];
  assign lane_pow_next_s16 = pow_next[0+:TMO_CROSS_K*TMO_POW_W];
  assign lane_pow_s16      = pow_s16;

  // STAGES 17 AND 18: TAP-0 TERMS
  wire [TMO_SAMPLE_W-1:0] data_re_s17 = data_pipe[TMO_ST_BMUL][TMO_SAMPLE_W-1:0];
  wire [TMO_SAMPLE_W-1:0] data_im_s17 = data_pipe[TMO_ST_BMUL][TMO_CPLX_W-1:TMO_SAMPLE_W];
  wire [ TMO_BASIS_W-1:0] base_re = {data_re_s17, {TMO_B0_SHL{1'b0}}};
  wire [ TMO_BASIS_W-1:0] base_im = {data_im_s17, {TMO_B0_SHL{1'b0}}};

  reg  [ TMO_BASIS_W-1:0] base_re_s18;
  reg  [ TMO_BASIS_W-1:0] base_im_s18;
  reg  [  TMO_GSUM_W-1:0] base_gsum_s18;

  always @(posedge clk) begin
    base_re_s18   <= base_re;
    base_im_s18   <= base_im;
    base_gsum_s18 <= {base_re[TMO_BASIS_W-1], base_re} + {base_im[TMO_BASIS_W-1], base_im};
  end

  assign lane_tap0_s18[0+:TMO_TERM_W] = {base_gsum_s18, base_im_s18, base_re_s18};

  generate
    for (order = 1; order <= TMO_ORDERS; order = order + 1) begin : g_tap0
      tmo_bfg_term u_term (
          .clk           (clk),
          .term_data_s15 (data_pipe[TMO_ST_POW6]),
          .term_pow_s15  (pow_next[(order-1)*TMO_POW_W+:TMO_POW_W]),
          .term_basis_s18(lane_tap0_s18[order*TMO_TERM_W+:TMO_TERM_W])
      );
    end
  endgenerate

  // The order-0 basis is the sample shifted up, so the identity sample is read back from it.
  assign lane_data_s18 = {
    base_im_s18[TMO_BASIS_W-1:TMO_B0_SHL], base_re_s18[TMO_BASIS_W-1:TMO_B0_SHL]
  };

  // STAGES 17 AND 18: CROSS TERMS
  // Each term registers its operands from other samples at stage 16 itself. Offset l = -2
  // is this sample.
  genvar offset;
  generate
    if (CROSS_EN != 0) begin : g_cross
      for (order = 0; order < TMO_CROSS_K; order = order + 1) begin : g_cross_order
        for (offset = 0; offset < TMO_CROSS_L; offset = offset + 1) begin : g_offset
          localparam integer TERM = order * TMO_CROSS_L + offset;
          localparam integer OTHER = order * OTHER_L + offset - 1;

          wire [TMO_POW_W-1:0] pow;

          if (offset == 0) begin : g_own
            assign pow = pow_next[order*TMO_POW_W+:TMO_POW_W];
          end else begin : g_other
            assign pow = bfg_cross_pow_next_s16[OTHER*TMO_POW_W+:TMO_POW_W];
          end

          tmo_bfg_term u_term (
              .clk           (clk),
              .term_data_s15 (bfg_cross_data_next_s16),
              .term_pow_s15  (pow),
              .term_basis_s18(lane_cross_s18[TERM*TMO_TERM_W+:TMO_TERM_W])
          );
        end
      end
    end else begin : g_no_cross
      assign lane_cross_s18 = {TMO_CROSS * TMO_TERM_W{1'b0}};
    end
  endgenerate

endmodule
