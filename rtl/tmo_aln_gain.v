// Loop gain from the lag-0 correlation and its reciprocal Ginv through the divider.
module tmo_aln_gain (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        aln_clear,
    input  wire        gain_start,
    input  wire [47:0] corr_0_re,
    input  wire [47:0] corr_0_im,
    input  wire [42:0] coarse_px,
    output wire        gain_done,
    output wire        gain_ok,
    output wire [23:0] gain_ginv_re,
    output wire [23:0] gain_ginv_im,
    output wire [23:0] gain_gc_im,       // -Ginv_im, for conj(Ginv)
    // shared wide multiplier
    output wire        gain_wmul_start,
    output wire [47:0] gain_wmul_a,
    output wire [31:0] gain_wmul_b,
    input  wire        wmul_done,
    input  wire [79:0] wmul_prod,
    // shared squared magnitude
    output wire        gain_sq_valid,
    output wire [27:0] gain_sq_re,
    output wire [27:0] gain_sq_im,
    input  wire        sq_valid,
    input  wire [56:0] sq_mag,
    // divider
    input  wire        aln_div_free,
    output wire        gain_div_start,
    output wire [95:0] gain_div_num,
    output wire [47:0] gain_div_den,
    input  wire        div_done,
    input  wire [47:0] div_quo,
    input  wire        div_sat
);

  `include "tmo_adp_defs.vh"

  localparam integer R_W = TMO_ADP_RF_W;
  localparam integer GN_W = TMO_ADP_GN_W;
  localparam integer GN_LEAD = GN_W - 2;  // leading one at most at bit 22 after the shift
  localparam integer G_W = TMO_ADP_GINV_W;
  localparam integer SQ_IN_W = 28;
  localparam integer M_W = 57;
  localparam integer Q_W = 48;  // |Rn|^2 reaches 2^47 when both parts are -2^23
  localparam integer PX_W = TMO_ADP_PX_W;
  localparam integer PROD_W = 80;
  localparam integer NUM_W = TMO_ADP_DIV_NUM_W;
  localparam integer QUO_W = TMO_ADP_DIV_QUO_W;
  localparam integer K_W = 5;
  localparam integer POS_W = 6;
  localparam [K_W-1:0] S_BASE = 20;  // s = 20 - k
  localparam [POS_W-1:0] LEAD_MAX = GN_LEAD[POS_W-1:0];

  // STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LEAD = 4'd1;
  localparam [3:0] ST_SHIFT = 4'd2;
  localparam [3:0] ST_ABS = 4'd3;
  localparam [3:0] ST_MUL = 4'd4;
  localparam [3:0] ST_MUL_WAIT = 4'd5;
  localparam [3:0] ST_NUM = 4'd6;
  localparam [3:0] ST_DIV = 4'd7;
  localparam [3:0] ST_DIV_WAIT = 4'd8;
  localparam [3:0] ST_NEGATE = 4'd9;
  localparam [3:0] ST_SIGN = 4'd10;

  function [POS_W:0] lead_of;  // {nonzero, position}
    input [R_W-1:0] bits;
    integer b;
    begin
      lead_of = {(POS_W + 1) {1'b0}};
      for (b = 0; b < R_W; b = b + 1) begin
        if (bits[b]) begin
          lead_of = {1'b1, b[POS_W-1:0]};
        end
      end
    end
  endfunction

  reg         [       3:0] state;
  reg                      part_im;  // 0 while Ginv_re is formed, 1 for Ginv_im
  reg                      done;
  reg                      ok;
  reg                      wmul_go;
  reg                      sq_go;
  reg                      div_go;
  reg                      q_have;

  // NORMALIZATION
  wire        [   R_W-1:0] ones_re = corr_0_re ^ {R_W{corr_0_re[R_W-1]}};
  wire        [   R_W-1:0] ones_im = corr_0_im ^ {R_W{corr_0_im[R_W-1]}};
  wire        [   R_W-1:0] ones_all = ones_re | ones_im;
  wire        [   POS_W:0] lead_all = lead_of(ones_all);
  wire        [ POS_W-1:0] lead_pos = lead_all[POS_W-1:0];
  wire                     lead_high = lead_all[POS_W] && lead_pos > LEAD_MAX;
  wire        [ POS_W-1:0] lead_over = lead_pos - LEAD_MAX;
  wire                     unused_over = lead_over[POS_W-1];  // the shift is at most 26

  reg         [   K_W-1:0] shift_k;
  reg         [   K_W-1:0] shl;
  reg         [   K_W-1:0] shr;

  wire signed [   R_W-1:0] r0_re_s = corr_0_re;
  wire signed [   R_W-1:0] r0_im_s = corr_0_im;
  // Only the low 24 bits remain after the shift.
  wire        [   R_W-1:0] shifted_re = r0_re_s >>> shift_k;
  wire        [   R_W-1:0] shifted_im = r0_im_s >>> shift_k;
  wire                     unused_shifted = ^{shifted_re[R_W-1:GN_W], shifted_im[R_W-1:GN_W]};

  reg         [  GN_W-1:0] rn_re;
  reg         [  GN_W-1:0] rn_im;
  reg         [  GN_W-1:0] abs_re;  // |-2^23| needs the top bit
  reg         [  GN_W-1:0] abs_im;
  reg         [   Q_W-1:0] q_mag;

  // NUMERATOR
  // (|Rn| * Px) << s, or >> -s when k > 20
  reg         [PROD_W-1:0] prod;
  wire        [ NUM_W-1:0] prod_wide = {{(NUM_W - PROD_W) {1'b0}}, prod};
  wire        [ NUM_W-1:0] num = (shr != {K_W{1'b0}}) ? prod_wide >> shr : prod_wide << shl;

  reg         [ NUM_W-1:0] num_reg;

  // QUOTIENTS
  reg         [ QUO_W-1:0] quo_re;
  reg         [ QUO_W-1:0] quo_im;
  reg                      sat_re;
  reg                      sat_im;
  reg         [   G_W-1:0] neg_re;
  reg         [   G_W-1:0] neg_im;
  reg         [   G_W-1:0] ginv_re;
  reg         [   G_W-1:0] ginv_im;
  reg         [   G_W-1:0] gc_im;

  wire                     fits_re = ~sat_re & ~(|quo_re[QUO_W-1:G_W-1]);
  wire                     fits_im = ~sat_im & ~(|quo_im[QUO_W-1:G_W-1]);
  wire                     q_zero = ~(|q_mag);

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= ST_IDLE;
      part_im <= 1'b0;
      done    <= 1'b0;
      ok      <= 1'b0;
      wmul_go <= 1'b0;
      sq_go   <= 1'b0;
      div_go  <= 1'b0;
      q_have  <= 1'b0;
    end else if (aln_clear) begin
      state   <= ST_IDLE;
      part_im <= 1'b0;
      done    <= 1'b0;
      ok      <= 1'b0;
      wmul_go <= 1'b0;
      sq_go   <= 1'b0;
      div_go  <= 1'b0;
      q_have  <= 1'b0;
    end else begin
      done    <= 1'b0;
      wmul_go <= 1'b0;
      sq_go   <= 1'b0;
      div_go  <= 1'b0;
      if (sq_valid && state != ST_IDLE) begin
        q_have <= 1'b1;
      end
      case (state)
        ST_IDLE: begin
          part_im <= 1'b0;
          q_have  <= 1'b0;
          if (gain_start) begin
            state <= ST_LEAD;
          end
        end
        ST_LEAD: begin
          state <= ST_SHIFT;
        end
        ST_SHIFT: begin
          state <= ST_ABS;
        end
        ST_ABS: begin
          state <= ST_MUL;
          sq_go <= 1'b1;
        end
        ST_MUL: begin
          state   <= ST_MUL_WAIT;
          wmul_go <= 1'b1;
        end
        ST_MUL_WAIT: begin
          if (wmul_done) begin
            state <= ST_NUM;
          end
        end
        ST_NUM: begin
          state <= ST_DIV;
        end
        ST_DIV: begin
          if (q_have && aln_div_free) begin
            state  <= ST_DIV_WAIT;
            div_go <= 1'b1;
          end
        end
        ST_DIV_WAIT: begin
          if (div_done) begin
            if (part_im) begin
              state <= ST_NEGATE;
            end else begin
              state   <= ST_MUL;
              part_im <= 1'b1;
            end
          end
        end
        ST_NEGATE: begin
          state <= ST_SIGN;
        end
        default: begin
          state <= ST_IDLE;
          done  <= 1'b1;
          ok    <= ~q_zero & fits_re & fits_im;
        end
      endcase
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    if (state == ST_LEAD) begin
      shift_k <= lead_high ? lead_over[K_W-1:0] : {K_W{1'b0}};
    end
    if (state == ST_SHIFT) begin
      rn_re <= shifted_re[GN_W-1:0];
      rn_im <= shifted_im[GN_W-1:0];
      shl   <= (shift_k > S_BASE) ? {K_W{1'b0}} : S_BASE - shift_k;
      shr   <= (shift_k > S_BASE) ? shift_k - S_BASE : {K_W{1'b0}};
    end
    if (state == ST_ABS) begin
      abs_re <= rn_re[GN_W-1] ? -rn_re : rn_re;
      abs_im <= rn_im[GN_W-1] ? -rn_im : rn_im;
    end
    if (sq_valid && state != ST_IDLE && !q_have) begin
      q_mag <= sq_mag[Q_W-1:0];
    end
    if (state == ST_MUL_WAIT && wmul_done) begin
      prod <= wmul_prod;
    end
    if (state == ST_NUM) begin
      num_reg <= num;
    end
    if (state == ST_DIV_WAIT && div_done) begin
      if (part_im) begin
        quo_im <= div_quo;
        sat_im <= div_sat;
      end else begin
        quo_re <= div_quo;
        sat_re <= div_sat;
      end
    end
    if (state == ST_NEGATE) begin
      neg_re <= -quo_re[G_W-1:0];
      neg_im <= -quo_im[G_W-1:0];
    end
    if (state == ST_SIGN) begin
      ginv_re <= rn_re[GN_W-1] ? neg_re : quo_re[G_W-1:0];
      ginv_im <= rn_im[GN_W-1] ? quo_im[G_W-1:0] : neg_im;
      gc_im   <= rn_im[GN_W-1] ? neg_im : quo_im[G_W-1:0];
    end
  end

  wire unused_mag = ^sq_mag[M_W-1:Q_W];

  assign gain_done       = done;
  assign gain_ok         = ok;
  assign gain_ginv_re    = ginv_re;
  assign gain_ginv_im    = ginv_im;
  assign gain_gc_im      = gc_im;
  assign gain_wmul_start = wmul_go;
  assign gain_wmul_a     = {{(48 - PX_W) {1'b0}}, coarse_px};
  assign gain_wmul_b     = {{(32 - GN_W) {1'b0}}, part_im ? abs_im : abs_re};
  assign gain_sq_valid   = sq_go;
  assign gain_sq_re      = {{(SQ_IN_W - GN_W) {rn_re[GN_W-1]}}, rn_re};
  assign gain_sq_im      = {{(SQ_IN_W - GN_W) {rn_im[GN_W-1]}}, rn_im};
  assign gain_div_start  = div_go;
  assign gain_div_num    = num_reg;
  assign gain_div_den    = q_mag;

endmodule
