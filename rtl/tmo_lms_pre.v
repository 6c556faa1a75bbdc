// Pre-pass of the adaptation engine: reference power, error power, order-pair sums and BLK_ERR.
module tmo_lms_pre (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             pre_start,
    input  wire             pre_abort,
    // samples of the usable range
    input  wire             pre_use_s1,
    input  wire             pre_last_s1,
    input  wire [     31:0] pre_x_s1,       // {Q, I}
    input  wire [     39:0] pre_e0_s1,      // {im, re}
    input  wire             pre_use_s18,
    input  wire [ 7*36-1:0] pre_basis_s18,  // tap-0 basis of orders 0 to 6, {im, re}
    // multipliers 0 to 61
    output wire [62*18-1:0] pre_mul_x,
    output wire [62*24-1:0] pre_mul_y,
    input  wire [62*42-1:0] mul_prod,
    // divider
    output reg              pre_div_start,
    output wire [     95:0] pre_div_num,
    output wire [     47:0] pre_div_den,
    input  wire             div_done,
    input  wire [     47:0] div_quo,
    input  wire             div_sat,
    // results
    output wire [     42:0] pre_px,
    output wire [     50:0] pre_pe,
    output wire [28*50-1:0] pre_sums,       // m_jk at k(k + 1)/2 + j
    output reg  [     31:0] pre_blk_err,
    output reg              pre_done
);

  `include "tmo_adp_defs.vh"

  localparam integer B_W = 18;
  localparam integer X_W = 18;
  localparam integer Y_W = 24;
  localparam integer P_W = 42;
  localparam integer E_W = TMO_ADP_YQ_W;
  localparam integer E_SPLIT = 10;  // e0 = hi * 2^10 + lo for the 18-bit operand
  localparam integer MOM_W = TMO_ADP_MOM_W;
  localparam integer PX_ACC_W = TMO_ADP_PX_W + 1;
  localparam integer PE_ACC_W = TMO_ADP_PE_W + 1;
  localparam integer ERR_SHL = 20;
  localparam integer MOM_MULS = 2 * TMO_ADP_MOMENTS;
  localparam integer PX_MUL = MOM_MULS;
  localparam integer PE_MUL = MOM_MULS + 2;
  localparam integer DRAIN = 24;  // last sample at stage 1 to settled sums
  localparam integer DRAIN_W = 5;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;
  localparam [1:0] ST_DIV = 2'd3;

  // CONTROL
  reg [        1:0] state;
  reg [DRAIN_W-1:0] drain;
  reg               clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      drain         <= {DRAIN_W{1'b0}};
      clear         <= 1'b0;
      pre_div_start <= 1'b0;
      pre_done      <= 1'b0;
    end else begin
      clear         <= pre_start;
      pre_div_start <= 1'b0;
      pre_done      <= 1'b0;
      if (pre_abort) begin
        state <= ST_IDLE;
      end else begin
        case (state)
          ST_IDLE: begin
            if (pre_start) state <= ST_RUN;
          end
          ST_RUN: begin
            if (pre_last_s1) begin
              state <= ST_DRAIN;
              drain <= DRAIN[DRAIN_W-1:0];
            end
          end
          ST_DRAIN: begin
            if (drain == {DRAIN_W{1'b0}}) begin
              state         <= ST_DIV;
              pre_div_start <= 1'b1;
            end else begin
              drain <= drain - 1'b1;
            end
          end
          default: begin
            if (div_done && !pre_div_start) begin
              state    <= ST_IDLE;
              pre_done <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // OPERANDS
  // Pair m_jk takes two products, one per component, so the 28 pairs, Px (two) and Pe (four,
  // since e0 is wider than the 18-bit operand) use 62 multipliers in every clock.
  wire [E_W-1:0] e0_re = pre_e0_s1[0+:E_W];
  wire [E_W-1:0] e0_im = pre_e0_s1[E_W+:E_W];

  genvar mom;
  genvar part;
  generate
    for (mom = 0; mom < TMO_ADP_MOMENTS; mom = mom + 1) begin : g_mom_ops
      localparam integer K = (mom >= 21) ? 6 : (mom >= 15) ? 5 : (mom >= 10) ? 4
                           : (mom >= 6) ? 3 : (mom >= 3) ? 2 : (mom >= 1) ? 1 : 0;
      localparam integer J = mom - K * (K + 1) / 2;
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [B_W-1:0] left = pre_basis_s18[J*2*B_W+part*B_W+:B_W];
        wire [B_W-1:0] right = pre_basis_s18[K*2*B_W+part*B_W+:B_W];
        assign pre_mul_x[(2*mom+part)*X_W+:X_W] = pre_use_s18 ? left : {X_W{1'b0}};
        assign pre_mul_y[(2*mom+part)*Y_W+:Y_W] =
            pre_use_s18 ? {{(Y_W - B_W) {right[B_W-1]}}, right} : {Y_W{1'b0}};
      end
    end
  endgenerate

  wire [15:0] x_re = pre_x_s1[15:0];
  wire [15:0] x_im = pre_x_s1[31:16];

  assign pre_mul_x[PX_MUL*X_W+:X_W] = pre_use_s1 ? {{2{x_re[15]}}, x_re} : {X_W{1'b0}};
  assign pre_mul_y[PX_MUL*Y_W+:Y_W] = pre_use_s1 ? {{8{x_re[15]}}, x_re} : {Y_W{1'b0}};
  assign pre_mul_x[(PX_MUL+1)*X_W+:X_W] = pre_use_s1 ? {{2{x_im[15]}}, x_im} : {X_W{1'b0}};
  assign pre_mul_y[(PX_MUL+1)*Y_W+:Y_W] = pre_use_s1 ? {{8{x_im[15]}}, x_im} : {Y_W{1'b0}};

  wire [X_W-1:0] e0_re_hi = {{(X_W - E_W + E_SPLIT) {e0_re[E_W-1]}}, e0_re[E_W-1:E_SPLIT]};
  wire [X_W-1:0] e0_re_lo = {{(X_W - E_SPLIT) {1'b0}}, e0_re[E_SPLIT-1:0]};
  wire [X_W-1:0] e0_im_hi = {{(X_W - E_W + E_SPLIT) {e0_im[E_W-1]}}, e0_im[E_W-1:E_SPLIT]};
  wire [X_W-1:0] e0_im_lo = {{(X_W - E_SPLIT) {1'b0}}, e0_im[E_SPLIT-1:0]};
  wire [Y_W-1:0] e0_re_y = {{(Y_W - E_W) {e0_re[E_W-1]}}, e0_re};
  wire [Y_W-1:0] e0_im_y = {{(Y_W - E_W) {e0_im[E_W-1]}}, e0_im};

  assign pre_mul_x[PE_MUL*X_W+:X_W] = pre_use_s1 ? e0_re_hi : {X_W{1'b0}};
  assign pre_mul_y[PE_MUL*Y_W+:Y_W] = pre_use_s1 ? e0_re_y : {Y_W{1'b0}};
  assign pre_mul_x[(PE_MUL+1)*X_W+:X_W] = pre_use_s1 ? e0_re_lo : {X_W{1'b0}};
  assign pre_mul_y[(PE_MUL+1)*Y_W+:Y_W] = pre_use_s1 ? e0_re_y : {Y_W{1'b0}};
  assign pre_mul_x[(PE_MUL+2)*X_W+:X_W] = pre_use_s1 ? e0_im_hi : {X_W{1'b0}};
  assign pre_mul_y[(PE_MUL+2)*Y_W+:Y_W] = pre_use_s1 ? e0_im_y : {Y_W{1'b0}};
  assign pre_mul_x[(PE_MUL+3)*X_W+:X_W] = pre_use_s1 ? e0_im_lo : {X_W{1'b0}};
  assign pre_mul_y[(PE_MUL+3)*Y_W+:Y_W] = pre_use_s1 ? e0_im_y : {Y_W{1'b0}};

  // ACCUMULATION WINDOW
  // The operands are zero outside the usable range and no other phase drives the array,
  // so the sums take every product while the pass runs and hold afterwards.
  wire gather = (state == ST_RUN) | (state == ST_DRAIN);

  // ORDER-PAIR SUMS
  generate
    for (mom = 0; mom < TMO_ADP_MOMENTS; mom = mom + 1) begin : g_mom_acc
      wire [P_W-1:0] prod_re = mul_prod[(2*mom)*P_W+:P_W];
      wire [P_W-1:0] prod_im = mul_prod[(2*mom+1)*P_W+:P_W];

      tmo_lms_acc #(
          .ACC_W(MOM_W),
          .LO_W (25)
      ) u_acc (
          .clk(clk),
          .acc_clear(clear),
          .acc_enable(gather),
          .acc_addend({
            {2 * MOM_W{1'b0}},
            {{(MOM_W - P_W) {prod_im[P_W-1]}}, prod_im},
            {{(MOM_W - P_W) {prod_re[P_W-1]}}, prod_re}
          }),
          .acc_sum(pre_sums[mom*MOM_W+:MOM_W])
      );
    end
  endgenerate

  // REFERENCE POWER
  wire [P_W-1:0] px_re = mul_prod[PX_MUL*P_W+:P_W];
  wire [P_W-1:0] px_im = mul_prod[(PX_MUL+1)*P_W+:P_W];
  wire [PX_ACC_W-1:0] px_sum;

  tmo_lms_acc #(
      .ACC_W(PX_ACC_W),
      .LO_W (22)
  ) u_px (
      .clk(clk),
      .acc_clear(clear),
      .acc_enable(gather),
      .acc_addend({
        {2 * PX_ACC_W{1'b0}},
        {{(PX_ACC_W - P_W) {px_im[P_W-1]}}, px_im},
        {{(PX_ACC_W - P_W) {px_re[P_W-1]}}, px_re}
      }),
      .acc_sum(px_sum)
  );

  // ERROR POWER
  // e0^2 = (hi * e0) * 2^10 + lo * e0 for each component.
  wire [P_W-1:0] pe_re_hi = mul_prod[PE_MUL*P_W+:P_W];
  wire [P_W-1:0] pe_re_lo = mul_prod[(PE_MUL+1)*P_W+:P_W];
  wire [P_W-1:0] pe_im_hi = mul_prod[(PE_MUL+2)*P_W+:P_W];
  wire [P_W-1:0] pe_im_lo = mul_prod[(PE_MUL+3)*P_W+:P_W];
  wire [PE_ACC_W-1:0] pe_sum;

  tmo_lms_acc #(
      .ACC_W(PE_ACC_W),
      .LO_W (26)
  ) u_pe (
      .clk(clk),
      .acc_clear(clear),
      .acc_enable(gather),
      .acc_addend({
        {{(PE_ACC_W - P_W) {pe_im_lo[P_W-1]}}, pe_im_lo},
        {pe_im_hi, {E_SPLIT{1'b0}}},
        {{(PE_ACC_W - P_W) {pe_re_lo[P_W-1]}}, pe_re_lo},
        {pe_re_hi, {E_SPLIT{1'b0}}}
      }),
      .acc_sum(pe_sum)
  );

  assign pre_px = px_sum[TMO_ADP_PX_W-1:0];
  assign pre_pe = pe_sum[TMO_ADP_PE_W-1:0];

  // The sums are non-negative, so their top bits are always zero.
  wire unused_top = px_sum[PX_ACC_W-1] ^ pe_sum[PE_ACC_W-1];

  // BLOCK ERROR
  // Pe * 2^20 / Px_U, saturated to 32 bits, also when Px_U is zero.
  assign pre_div_num = {
    {(TMO_ADP_DIV_NUM_W - TMO_ADP_PE_W - ERR_SHL) {1'b0}}, pre_pe, {ERR_SHL{1'b0}}
  };
  assign pre_div_den = {{(TMO_ADP_DIV_DEN_W - TMO_ADP_PX_W) {1'b0}}, pre_px};

  always @(posedge clk) begin
    if (state == ST_DIV && div_done && !pre_div_start) begin
      pre_blk_err <= (div_sat || (|div_quo[47:32])) ? 32'hFFFF_FFFF : div_quo[31:0];
    end
  end

endmodule
