// Prediction of the LMS: the sum of v_i * A_i over three groups of products and the error e(n).
module tmo_lms_pred (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             pred_valid,  // products of pred_group on pred_prod
    input  wire [      1:0] pred_group,
    input  wire [64*42-1:0] pred_prod,   // vr*Ar, vi*Ai, vr*Ai, vi*Ar of each multiplier group
    input  wire [     39:0] pred_e0,     // e0 of the sample, held until group 0 is accumulated
    output reg              pred_done,
    output reg  [     39:0] pred_e       // {im, re}, S20 each
);

  `include "tmo_adp_defs.vh"

  localparam integer MACS = TMO_ADP_MACS;
  localparam integer P_W = 42;
  localparam integer LO_W = 21;
  localparam integer HI_W = P_W - LO_W;
  localparam integer L0_W = LO_W + 2;  // low part of a complex product, signed
  localparam integer H0_W = HI_W + 1;
  localparam integer LEVELS = 4;
  localparam integer ACC_LO_W = L0_W + LEVELS + 2;
  localparam integer ACC_HI_W = H0_W + LEVELS + 2;
  localparam integer E_W = TMO_ADP_YQ_W;
  localparam integer Q_W = ACC_HI_W + 1 + LO_W - TMO_ADP_P_SHR;  // p >>> 14

  // T0: REAL AND IMAGINARY PARTS PER MULTIPLIER GROUP
  // p_re = vr*Ar - vi*Ai and p_im = vr*Ai + vi*Ar, each kept as a low and a high part.
  reg [MACS*L0_W-1:0] re_lo_t0;
  reg [MACS*H0_W-1:0] re_hi_t0;
  reg [MACS*L0_W-1:0] im_lo_t0;
  reg [MACS*H0_W-1:0] im_hi_t0;
  integer mac;

  always @(posedge clk) begin
    for (mac = 0; mac < MACS; mac = mac + 1) begin
      re_lo_t0[mac*L0_W+:L0_W] <= {2'b00, pred_prod[(4*mac)*P_W+:LO_W]}
                                - {2'b00, pred_prod[(4*mac+1)*P_W+:LO_W]};
      im_lo_t0[mac*L0_W+:L0_W] <= {2'b00, pred_prod[(4*mac+2)*P_W+:LO_W]}
                                + {2'b00, pred_prod[(4*mac+3)*P_W+:LO_W]};
      re_hi_t0[mac*H0_W+:H0_W] <=
          {pred_prod[(4*mac+1)*P_W-1], pred_prod[(4*mac)*P_W+LO_W+:HI_W]}
          - {pred_prod[(4*mac+2)*P_W-1], pred_prod[(4*mac+1)*P_W+LO_W+:HI_W]};
      im_hi_t0[mac*H0_W+:H0_W] <=
          {pred_prod[(4*mac+3)*P_W-1], pred_prod[(4*mac+2)*P_W+LO_W+:HI_W]}
          + {pred_prod[(4*mac+4)*P_W-1], pred_prod[(4*mac+3)*P_W+LO_W+:HI_W]};
    end
  end

  // T1 TO T4: ADDER TREES
  wire [L0_W+LEVELS-1:0] re_lo_sum;
  wire [H0_W+LEVELS-1:0] re_hi_sum;
  wire [L0_W+LEVELS-1:0] im_lo_sum;
  wire [H0_W+LEVELS-1:0] im_hi_sum;

  tmo_lms_tree #(
      .LEAVES(MACS),
      .IN_W  (L0_W)
  ) u_re_lo (
      .clk      (clk),
      .tree_leaf(re_lo_t0),
      .tree_sum (re_lo_sum)
  );

  tmo_lms_tree #(
      .LEAVES(MACS),
      .IN_W  (H0_W)
  ) u_re_hi (
      .clk      (clk),
      .tree_leaf(re_hi_t0),
      .tree_sum (re_hi_sum)
  );

  tmo_lms_tree #(
      .LEAVES(MACS),
      .IN_W  (L0_W)
  ) u_im_lo (
      .clk      (clk),
      .tree_leaf(im_lo_t0),
      .tree_sum (im_lo_sum)
  );

  tmo_lms_tree #(
      .LEAVES(MACS),
      .IN_W  (H0_W)
  ) u_im_hi (
      .clk      (clk),
      .tree_leaf(im_hi_t0),
      .tree_sum (im_hi_sum)
  );

  // TAGS
  reg [LEVELS+1:0] valid_pipe;
  reg [LEVELS+1:0] first_pipe;
  reg [LEVELS+1:0] last_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(LEVELS + 2) {1'b0}};
      first_pipe <= {(LEVELS + 2) {1'b0}};
      last_pipe  <= {(LEVELS + 2) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[LEVELS:0], pred_valid};
      first_pipe <= {first_pipe[LEVELS:0], pred_valid & (pred_group == 2'd0)};
      last_pipe  <= {last_pipe[LEVELS:0], pred_valid & (pred_group == 2'd2)};
    end
  end

  // T5: ACCUMULATION OVER THE THREE GROUPS
  // The tree sums of a group are in the clock that follows valid_pipe[LEVELS].
  wire                valid_t5 = valid_pipe[LEVELS];
  wire                first_t5 = first_pipe[LEVELS];

  reg  [ACC_LO_W-1:0] re_lo_acc;
  reg  [ACC_HI_W-1:0] re_hi_acc;
  reg  [ACC_LO_W-1:0] im_lo_acc;
  reg  [ACC_HI_W-1:0] im_hi_acc;
  reg  [   2*E_W-1:0] e0_t5;

  always @(posedge clk) begin
    if (valid_t5) begin
      re_lo_acc <= (first_t5 ? {ACC_LO_W{1'b0}} : re_lo_acc)
                 + {{2{re_lo_sum[L0_W+LEVELS-1]}}, re_lo_sum};
      re_hi_acc <= (first_t5 ? {ACC_HI_W{1'b0}} : re_hi_acc)
                 + {{2{re_hi_sum[H0_W+LEVELS-1]}}, re_hi_sum};
      im_lo_acc <= (first_t5 ? {ACC_LO_W{1'b0}} : im_lo_acc)
                 + {{2{im_lo_sum[L0_W+LEVELS-1]}}, im_lo_sum};
      im_hi_acc <= (first_t5 ? {ACC_HI_W{1'b0}} : im_hi_acc)
                 + {{2{im_hi_sum[H0_W+LEVELS-1]}}, im_hi_sum};
    end
    if (valid_t5 && first_t5) begin
      e0_t5 <= pred_e0;
    end
  end

  // T6: JOIN
  // p = hi * 2^21 + lo, with the low part signed.
  reg [ACC_HI_W:0] re_p_hi_t6;
  reg [  LO_W-1:0] re_p_lo_t6;
  reg [ACC_HI_W:0] im_p_hi_t6;
  reg [  LO_W-1:0] im_p_lo_t6;
  reg [ 2*E_W-1:0] e0_t6;

  localparam integer CARRY_W = ACC_LO_W - LO_W;
  wire [CARRY_W-1:0] re_carry = re_lo_acc[ACC_LO_W-1:LO_W];
  wire [CARRY_W-1:0] im_carry = im_lo_acc[ACC_LO_W-1:LO_W];

  always @(posedge clk) begin
    re_p_hi_t6 <= {re_hi_acc[ACC_HI_W-1], re_hi_acc}
                + {{(ACC_HI_W + 1 - CARRY_W) {re_carry[CARRY_W-1]}}, re_carry};
    re_p_lo_t6 <= re_lo_acc[LO_W-1:0];
    im_p_hi_t6 <= {im_hi_acc[ACC_HI_W-1], im_hi_acc}
                + {{(ACC_HI_W + 1 - CARRY_W) {im_carry[CARRY_W-1]}}, im_carry};
    im_p_lo_t6 <= im_lo_acc[LO_W-1:0];
    e0_t6 <= e0_t5;
  end

  // DONE
  reg last_t5;
  reg last_t6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_t5   <= 1'b0;
      last_t6   <= 1'b0;
      pred_done <= 1'b0;
    end else begin
      last_t5   <= valid_t5 & last_pipe[LEVELS];
      last_t6   <= last_t5;
      pred_done <= last_t6;
    end
  end

  // T7: ERROR
  // e = sat_S20(e0 - q - rb) with q = p >>> 14 and rb = p[13]. A quotient outside S22
  // saturates e whatever e0 is, so only its low 22 bits enter the add.
  function [E_W-1:0] error_of;
    input [Q_W-1:0] quo;
    input rb;
    input [E_W-1:0] e0;
    reg in_range;
    reg [E_W+2:0] diff;
    begin
      in_range = (quo[Q_W-1:E_W+1] == {(Q_W - E_W - 1) {1'b0}})
             | (quo[Q_W-1:E_W+1] == {(Q_W - E_W - 1) {1'b1}});
      diff = {{3{e0[E_W-1]}}, e0} + ~{quo[E_W+1], quo[E_W+1:0]} + {{(E_W + 2) {1'b0}}, ~rb};
      if (!in_range) begin
        error_of = quo[Q_W-1] ? {1'b0, {(E_W - 1) {1'b1}}} : {1'b1, {(E_W - 1) {1'b0}}};
      end else if (diff[E_W+2:E_W-1] == 4'b0000 || diff[E_W+2:E_W-1] == 4'b1111) begin
        error_of = diff[E_W-1:0];
      end else begin
        error_of = diff[E_W+2] ? {1'b1, {(E_W - 1) {1'b0}}} : {1'b0, {(E_W - 1) {1'b1}}};
      end
    end
  endfunction

  wire [Q_W-1:0] re_quo = {re_p_hi_t6, re_p_lo_t6[LO_W-1:TMO_ADP_P_SHR]};
  wire [Q_W-1:0] im_quo = {im_p_hi_t6, im_p_lo_t6[LO_W-1:TMO_ADP_P_SHR]};

  wire unused_low = ^{re_p_lo_t6[TMO_ADP_P_SHR-2:0], im_p_lo_t6[TMO_ADP_P_SHR-2:0]};

  always @(posedge clk) begin
    if (last_t6)
      pred_e <= {
        error_of(im_quo, im_p_lo_t6[TMO_ADP_P_SHR-1], e0_t6[E_W+:E_W]),
        error_of(re_quo, re_p_lo_t6[TMO_ADP_P_SHR-1], e0_t6[0+:E_W])
      };
  end

  wire unused_tags = ^{valid_pipe[LEVELS+1], first_pipe[LEVELS+1], last_pipe[LEVELS+1]};

endmodule
