// Bound checks of the basis generator: beat pipelines, histories, word ranges and build options.

// HISTORY
module tmo_bfg_hist_chk #(
    parameter int LANES = 2,
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   hist_en,
    input logic [LANES*WIDTH-1:0] hist_cur,
    input logic [DEPTH*WIDTH-1:0] hist_next,
    input logic [DEPTH*WIDTH-1:0] hist_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The newest DEPTH samples of the history followed by the current beat.
  logic [(DEPTH+LANES)*WIDTH-1:0] window;
  logic [        DEPTH*WIDTH-1:0] shifted;

  assign window  = {hist_cur, hist_q};
  assign shifted = window[(DEPTH+LANES)*WIDTH-1-:DEPTH*WIDTH];

  a_hist_reset :
  assert property ($rose(rst_n) |-> hist_q == '0)
  else $error("history not cleared by reset");

  a_hist_hold :
  assert property (!hist_en |=> $stable(hist_q))
  else $error("history moved without a valid beat");

  a_hist_shift :
  assert property (hist_en |=> hist_q == $past(shifted))
  else $error("history did not take in exactly one beat");

  a_hist_next :
  assert property (1'b1 |=> hist_q == $past(hist_next))
  else $error("hist_next is not the next history");

endmodule

// LANE WORD RANGES
module tmo_bfg_lane_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [219:0] cordic_x,
    input logic [  1:0] gain_top,  // product bits above A
    input logic [  3:0] pow_top    // product bit above W3 .. W6
);

  `include "tmo_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int FILL = TMO_ST_POW6 - TMO_ST_IN;

  // The datapath registers have no reset, so the ranges are checked once every stage up to
  // stage 15 holds a value that came from an input sample.
  int unsigned                     clocks;
  logic                            filled;
  logic                            check_x;
  logic                            check_gain;
  logic                            check_pow;
  logic        [TMO_CORDIC_ITER:0] x_sign;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clocks <= 0;
    else if (clocks < FILL) clocks <= clocks + 1;
  end

  for (genvar iter = 0; iter <= TMO_CORDIC_ITER; iter++) begin : g_sign
    assign x_sign[iter] = cordic_x[(iter+1)*TMO_CORDIC_W-1];
  end

  assign filled = clocks >= FILL;

  assign check_x    = filled && !$isunknown(x_sign);
  assign check_gain = filled && !$isunknown(gain_top);
  assign check_pow  = filled && !$isunknown(pow_top);

  // X only grows from |I| << 3, and the bit selects of the spec drop no set bit.
  a_cordic_x_positive :
  assert property (check_x |-> x_sign == '0)
  else $error("CORDIC X went negative");

  a_env_fits :
  assert property (check_gain |-> gain_top == '0)
  else $error("CORDIC gain product exceeds U16");

  a_pow_fits :
  assert property (check_pow |-> pow_top == '0)
  else $error("power tree product exceeds U34");

endmodule

// BASIS PRODUCTS
// The stage-17 products are built from Booth rows by hand, so each is
// compared with the plain product of its own operand copies. The sample
// reaches the product as Booth digit selects, so its value is read back from
// the low copy of the selects, and every digit must pick one multiple at most.
module tmo_bfg_term_chk (
    input logic        clk,
    input logic [15:0] one_re_s16,
    input logic [15:0] two_re_s16,
    input logic [15:0] neg_re_s16,
    input logic [15:0] one_im_s16,
    input logic [15:0] two_im_s16,
    input logic [15:0] neg_im_s16,
    input logic [17:0] pow_re_s16,
    input logic [17:0] pow_re_high_s16,
    input logic [17:0] pow_im_s16,
    input logic [17:0] pow_im_high_s16,
    input logic [33:0] prod_re,
    input logic [33:0] prod_im
);

  logic [33:0] expect_re;
  logic [33:0] expect_im;
  logic        known;
  logic        loaded;
  logic        copies_equal;
  logic        digits_legal;

  function automatic longint digits_value(logic [7:0] one, logic [7:0] two, logic [7:0] neg);
    longint value;
    longint multiple;
    value = 0;
    for (int digit = 0; digit < 8; digit++) begin
      multiple = one[digit] ? 1 : (two[digit] ? 2 : 0);
      value += (neg[digit] ? -multiple : multiple) * (longint'(1) << (2 * digit));
    end
    return value;
  endfunction

  // The copies load every clock and have no reset, so they may differ from a
  // random start state until the first edge.
  initial loaded = 1'b0;
  always @(posedge clk) loaded <= 1'b1;

  always_comb begin
    expect_re = 34'(digits_value(one_re_s16[7:0], two_re_s16[7:0], neg_re_s16[7:0]) *
                    longint'(pow_re_s16));
    expect_im = 34'(digits_value(one_im_s16[7:0], two_im_s16[7:0], neg_im_s16[7:0]) *
                    longint'(pow_im_s16));
    known = !$isunknown(
        {one_re_s16, two_re_s16, neg_re_s16, one_im_s16, two_im_s16, neg_im_s16,
         pow_re_s16, pow_re_high_s16, pow_im_s16, pow_im_high_s16}
    );
    copies_equal = one_re_s16[15:8] == one_re_s16[7:0] && two_re_s16[15:8] == two_re_s16[7:0] &&
        neg_re_s16[15:8] == neg_re_s16[7:0] && one_im_s16[15:8] == one_im_s16[7:0] &&
        two_im_s16[15:8] == two_im_s16[7:0] && neg_im_s16[15:8] == neg_im_s16[7:0] &&
        pow_re_high_s16 == pow_re_s16 && pow_im_s16 == pow_re_s16 && pow_im_high_s16 == pow_re_s16;
    digits_legal = (one_re_s16 & two_re_s16) == '0 && (one_im_s16 & two_im_s16) == '0;
  end

  a_basis_digits :
  assert property (@(posedge clk) loaded && known |-> digits_legal)
  else $error("a Booth digit picks both multiples");

  a_basis_product :
  assert property (@(posedge clk) loaded && known |-> prod_re == expect_re && prod_im == expect_im)
  else $error("basis product (%h, %h) differs from (%h, %h)", prod_re, prod_im, expect_re, expect_im);

  a_operand_copies :
  assert property (@(posedge clk) loaded && known |-> copies_equal)
  else $error("the operand copies of one term differ");

endmodule

// SQUARES
// W2 and W4 are squares built from pair products by hand, so each is
// compared with the plain square of its operand, and the two operand copies
// must agree. The checker is bound to the lane, which holds the clock.
module tmo_bfg_sq_chk #(
    parameter int X_W   = 18,
    parameter int OUT_W = 36
) (
    input logic             clk,
    input logic [  X_W-1:0] sq_x_a,
    input logic [  X_W-1:0] sq_x_b,
    input logic [OUT_W-1:0] sq_prod
);

  logic [OUT_W-1:0] expected;
  logic             known;
  logic             loaded;

  initial loaded = 1'b0;
  always @(posedge clk) loaded <= 1'b1;

  always_comb begin
    expected = OUT_W'(longint'(sq_x_a) * longint'(sq_x_a));
    known = !$isunknown({sq_x_a, sq_x_b});
  end

  a_square :
  assert property (@(posedge clk) loaded && known |-> sq_prod == expected)
  else $error("square %h of %h differs from %h", sq_prod, sq_x_a, expected);

  a_square_copies :
  assert property (@(posedge clk) loaded && known |-> sq_x_a == sq_x_b)
  else $error("the operand copies of a square differ");

endmodule

// BASIS GENERATOR
module tmo_bfg_chk #(
    parameter int LANES    = 2,
    parameter int CROSS_EN = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid_s1,
    input logic [           LANES*32-1:0] in_data_s1,
    input logic [              LANES-1:0] in_bank_s1,
    input logic                           bfg_valid_s18,
    input logic [           LANES*32-1:0] bfg_data_s18,
    input logic [              LANES-1:0] bfg_bank_s17,
    input logic [LANES*47*(18+18+19)-1:0] bfg_terms_s18,
    input logic [              LANES-1:0] bfg_sat_s16,
    input logic [                   18:2] valid_pipe
);

  `include "tmo_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int DATA_LAG = TMO_ST_BSAT - TMO_ST_IN;
  localparam int BANK_LAG = TMO_ST_BMUL - TMO_ST_IN;
  localparam int TAP_SAMPLE_W = TMO_K * TMO_TERM_W;
  localparam int LANE_TERMS_W = TMO_TERMS_MAX * TMO_TERM_W;
  localparam int SEEN_DEPTH = TMO_TAPS - 1;
  localparam int CROSS_W = TMO_CROSS * TMO_TERM_W;

  // CLOCKS SINCE RESET
  int unsigned clocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clocks <= 0;
    else if (clocks < DATA_LAG) clocks <= clocks + 1;
  end

  // VALID, DATA AND BANK PIPELINES
  logic [TMO_ST_BSAT:TMO_ST_ROT] valid_shifted;
  logic                          data_filled;
  logic                          data_check;
  logic                          bank_filled;

  assign valid_shifted = {valid_pipe[TMO_ST_BSAT-1:TMO_ST_ROT], in_valid_s1};
  assign data_filled   = clocks >= DATA_LAG;
  assign data_check    = data_filled && bfg_valid_s18;
  assign bank_filled   = clocks >= BANK_LAG;

  a_valid_reset :
  assert property ($rose(rst_n) |-> valid_pipe == '0 && bfg_sat_s16 == '0)
  else $error("valid bits or saturation flags not cleared by reset");

  a_valid_step :
  assert property (1'b1 |=> valid_pipe == $past(valid_shifted))
  else $error("valid bit did not move one stage");

  a_valid_latency :
  assert property (data_filled |-> bfg_valid_s18 == $past(in_valid_s1, DATA_LAG))
  else $error("bfg_valid_s18 is not in_valid_s1 delayed to stage 18");

  a_data_latency :
  assert property (data_check |-> bfg_data_s18 == $past(in_data_s1, DATA_LAG))
  else $error("bfg_data_s18 is not the input of the beat");

  a_bank_latency :
  assert property (bank_filled |-> bfg_bank_s17 == $past(in_bank_s1, BANK_LAG))
  else $error("bfg_bank_s17 is not in_bank_s1 delayed to stage 17");

  // SATURATION EVENTS
  logic sat_any;

  assign sat_any = bfg_sat_s16 != '0;

  a_sat_valid :
  assert property (sat_any |-> valid_pipe[TMO_ST_SHIFT])
  else $error("saturation flag without a valid beat at stage 16");

  // ORDER 0
  for (genvar lane = 0; lane < LANES; lane++) begin : g_base
    logic [TMO_SAMPLE_W-1:0] data_re;
    logic [TMO_SAMPLE_W-1:0] data_im;
    logic [  TMO_GSUM_W-1:0] sum;
    logic [  TMO_TERM_W-1:0] expected;
    logic [  TMO_TERM_W-1:0] actual;

    assign data_re = bfg_data_s18[lane*TMO_CPLX_W+:TMO_SAMPLE_W];
    assign data_im = bfg_data_s18[lane*TMO_CPLX_W+TMO_SAMPLE_W+:TMO_SAMPLE_W];
    assign sum = {{3{data_re[TMO_SAMPLE_W-1]}}, data_re} + {{3{data_im[TMO_SAMPLE_W-1]}}, data_im};
    assign expected = {sum << TMO_B0_SHL, data_im, 2'b00, data_re, 2'b00};
    assign actual = bfg_terms_s18[lane*LANE_TERMS_W+:TMO_TERM_W];

    a_base_term :
    assert property (bfg_valid_s18 |-> actual == expected)
    else $error("order-0 term of lane %0d is not x << 2", lane);
  end

  // ALIGNED TAPS
  // Tap m of lane l is the tap-0 term of the sample m places earlier: lane l-m of the
  // same beat, or a sample of an earlier valid beat. seen[0] is the newest earlier sample.
  logic [TAP_SAMPLE_W-1:0] seen[SEEN_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sample = 0; sample < SEEN_DEPTH; sample = sample + 1) begin
        seen[sample] <= '0;
      end
    end else if (bfg_valid_s18) begin
      for (int sample = 0; sample < SEEN_DEPTH; sample = sample + 1) begin
        if (sample < LANES) begin
          seen[sample] <= bfg_terms_s18[(LANES-1-sample)*LANE_TERMS_W+:TAP_SAMPLE_W];
        end else begin
          seen[sample] <= seen[sample-LANES];
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar tap = 1; tap < TMO_TAPS; tap++) begin : g_tap
      logic [TAP_SAMPLE_W-1:0] expected;
      logic [TAP_SAMPLE_W-1:0] actual;

      if (tap <= lane) begin : g_current
        assign expected = bfg_terms_s18[(lane-tap)*LANE_TERMS_W+:TAP_SAMPLE_W];
      end else begin : g_seen
        assign expected = seen[tap-lane-1];
      end

      assign actual = bfg_terms_s18[lane*LANE_TERMS_W+tap*TAP_SAMPLE_W+:TAP_SAMPLE_W];

      a_tap :
      assert property (bfg_valid_s18 |-> actual == expected)
      else $error("tap %0d of lane %0d is not the earlier tap-0 term", tap, lane);
    end
  end

  // BUILD WITHOUT CROSS TERMS
  if (CROSS_EN == 0) begin : g_no_cross
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [CROSS_W-1:0] cross_slots;

      assign cross_slots = bfg_terms_s18[lane*LANE_TERMS_W+TMO_ALIGNED*TMO_TERM_W+:CROSS_W];

      a_cross_zero :
      assert property (cross_slots == '0)
      else $error("cross slots of lane %0d are not zero", lane);
    end
  end

endmodule

bind tmo_bfg_hist tmo_bfg_hist_chk #(
    .LANES(LANES),
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_tmo_bfg_hist_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .hist_en  (hist_en),
    .hist_cur (hist_cur),
    .hist_next(hist_next),
    .hist_q   (hist_q)
);

bind tmo_bfg_lane tmo_bfg_lane_chk u_tmo_bfg_lane_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .cordic_x(cordic_x),
    .gain_top(gain_prod[36:35]),
    .pow_top ({pow3_prod[35], pow4_prod[35], pow5_prod[35], pow6_prod[35]})
);

bind tmo_bfg tmo_bfg_chk #(
    .LANES   (LANES),
    .CROSS_EN(CROSS_EN)
) u_tmo_bfg_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid_s1  (in_valid_s1),
    .in_data_s1   (in_data_s1),
    .in_bank_s1   (in_bank_s1),
    .bfg_valid_s18(bfg_valid_s18),
    .bfg_data_s18 (bfg_data_s18),
    .bfg_bank_s17 (bfg_bank_s17),
    .bfg_terms_s18(bfg_terms_s18),
    .bfg_sat_s16  (bfg_sat_s16),
    .valid_pipe   (valid_pipe)
);

bind tmo_bfg_term tmo_bfg_term_chk u_tmo_bfg_term_chk (
    .clk            (clk),
    .one_re_s16     (one_re_s16),
    .two_re_s16     (two_re_s16),
    .neg_re_s16     (neg_re_s16),
    .one_im_s16     (one_im_s16),
    .two_im_s16     (two_im_s16),
    .neg_im_s16     (neg_im_s16),
    .pow_re_s16     (pow_re_s16),
    .pow_re_high_s16(pow_re_high_s16),
    .pow_im_s16     (pow_im_s16),
    .pow_im_high_s16(pow_im_high_s16),
    .prod_re        (prod_re),
    .prod_im        (prod_im)
);

bind tmo_bfg_lane tmo_bfg_sq_chk #(
    .X_W  (16),
    .OUT_W(32)
) u_tmo_bfg_sq_w2_chk (
    .clk    (clk),
    .sq_x_a (env_w2a_s12),
    .sq_x_b (env_w2b_s12),
    .sq_prod(env_sq)
);

bind tmo_bfg_lane tmo_bfg_sq_chk #(
    .X_W  (18),
    .OUT_W(36)
) u_tmo_bfg_sq_w4_chk (
    .clk    (clk),
    .sq_x_a (root2_w4x_s13),
    .sq_x_b (root2_w4y_s13),
    .sq_prod(pow4_prod)
);
