// Peak test, parabola through three correlations and the delay update.
module tmo_aln_fine (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        aln_clear,
    // peak test
    input  wire        fine_peak_start,
    input  wire [56:0] coarse_peak,
    input  wire [26:0] pow8_px,
    input  wire [26:0] pow8_py,
    input  wire [ 7:0] aln_peak_frac,
    output wire        fine_peak_done,
    output wire        fine_peak_ok,
    // parabola and delay
    input  wire        fine_parab_start,
    input  wire        fine_refine,       // 1: D + delta, clamped; 0: p * 2^12 + delta
    input  wire [ 9:0] coarse_lag,
    input  wire [21:0] aln_delay_now,
    input  wire [47:0] corr_m1_re,
    input  wire [47:0] corr_m1_im,
    input  wire [47:0] corr_0_re,
    input  wire [47:0] corr_0_im,
    input  wire [47:0] corr_p1_re,
    input  wire [47:0] corr_p1_im,
    output wire        fine_done,
    output wire [21:0] fine_delay,
    // shared wide multiplier
    output wire        fine_wmul_start,
    output wire [47:0] fine_wmul_a,
    output wire [31:0] fine_wmul_b,
    input  wire        wmul_done,
    input  wire [79:0] wmul_prod,
    // shared squared magnitude
    output wire        fine_sq_valid,
    output wire [27:0] fine_sq_re,
    output wire [27:0] fine_sq_im,
    input  wire        sq_valid,
    input  wire [56:0] sq_mag,
    // divider
    input  wire        aln_div_free,
    output wire        fine_div_start,
    output wire [95:0] fine_div_num,
    output wire [47:0] fine_div_den,
    input  wire        div_done,
    input  wire [47:0] div_quo,
    input  wire        div_sat
);

  `include "tmo_adp_defs.vh"

  localparam integer R_W = TMO_ADP_RF_W;
  localparam integer RN_W = TMO_ADP_RN_W;
  localparam integer RN_LEAD = RN_W - 2;  // leading one at most at bit 21 after the shift
  localparam integer SQ_IN_W = 28;
  localparam integer M_W = 57;
  localparam integer P8_W = 27;
  localparam integer PF_W = 8;
  localparam integer PROD_W = 80;
  localparam integer PEAK_W = M_W + TMO_ADP_PEAK_SHL;
  localparam integer SEG_W = 27;
  localparam integer W_W = 48;  // width of the parabola values
  localparam integer H_W = W_W / 2;
  localparam integer MAG_W = TMO_ADP_RSQ_W;
  localparam integer D_W = TMO_ADP_DLY_W;
  localparam integer F_W = TMO_ADP_DLY_FRAC;
  localparam integer DL_W = F_W + 1;  // delta, S13
  localparam integer SUM_W = D_W + 1;
  localparam integer K_W = 5;
  localparam integer POS_W = 6;
  localparam integer DLY_MIN_N = -TMO_ADP_DLY_MAX;
  localparam [SUM_W-1:0] DLY_MAX = TMO_ADP_DLY_MAX[SUM_W-1:0];
  localparam [SUM_W-1:0] DLY_MIN = DLY_MIN_N[SUM_W-1:0];
  localparam [F_W-1:0] HALF_STEP = TMO_ADP_DLY_HALF[F_W-1:0];
  localparam [POS_W-1:0] LEAD_MAX = RN_LEAD[POS_W-1:0];

  // STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_PK_MUL1 = 4'd1;
  localparam [3:0] ST_PK_MUL2 = 4'd2;
  localparam [3:0] ST_PK_CMP = 4'd3;
  localparam [3:0] ST_LEAD = 4'd4;
  localparam [3:0] ST_FEED = 4'd5;
  localparam [3:0] ST_COLLECT = 4'd6;
  localparam [3:0] ST_LOW = 4'd7;
  localparam [3:0] ST_HIGH = 4'd8;
  localparam [3:0] ST_DEN_LOW = 4'd9;
  localparam [3:0] ST_DEN_HIGH = 4'd10;
  localparam [3:0] ST_DIV = 4'd11;
  localparam [3:0] ST_DIV_WAIT = 4'd12;
  localparam [3:0] ST_DELTA = 4'd13;
  localparam [3:0] ST_SUM = 4'd14;
  localparam [3:0] ST_CLAMP = 4'd15;

  // Position of the leading one of a one's-complement magnitude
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

  function [R_W-1:0] ones_mag;
    input [R_W-1:0] value;
    begin
      ones_mag = value ^ {R_W{value[R_W-1]}};
    end
  endfunction

  reg  [       3:0] state;
  reg  [       1:0] count;  // samples fed to or taken from the squarer
  reg               peak_done;
  reg               peak_ok;
  reg               done;
  reg               wmul_go;
  reg               sq_go;
  reg               div_go;

  // PEAK TEST
  // M(p) * 2^8 < PEAK_FRAC * Px8 * Py8, with both products formed by the
  // wide multiplier and compared in three segments.
  reg  [   W_W-1:0] wmul_a_reg;
  reg  [      31:0] wmul_b_reg;
  reg  [PROD_W-1:0] peak_rhs;

  wire [PROD_W-1:0] peak_lhs = {{(PROD_W - PEAK_W) {1'b0}}, coarse_peak, {TMO_ADP_PEAK_SHL{1'b0}}};
  wire [       2:0] seg_lt;
  wire [       2:0] seg_eq;

  genvar seg;
  generate
    for (seg = 0; seg < 3; seg = seg + 1) begin : g_seg
      localparam integer LSB = seg * SEG_W;
      localparam integer WIDTH = (seg == 2) ? PROD_W - 2 * SEG_W : SEG_W;
      assign seg_lt[seg] = peak_lhs[LSB+:WIDTH] < peak_rhs[LSB+:WIDTH];
      assign seg_eq[seg] = peak_lhs[LSB+:WIDTH] == peak_rhs[LSB+:WIDTH];
    end
  endgenerate

  wire unused_eq = seg_eq[0];

  wire peak_below = seg_lt[2] | (seg_eq[2] & (seg_lt[1] | (seg_eq[1] & seg_lt[0])));

  // NORMALIZATION
  wire [R_W-1:0] ones_all = ones_mag(
      corr_m1_re
  ) | ones_mag(
      corr_m1_im
  ) | ones_mag(
      corr_0_re
  ) | ones_mag(
      corr_0_im
  ) | ones_mag(
      corr_p1_re
  ) | ones_mag(
      corr_p1_im
  );
  wire [POS_W:0] lead_all = lead_of(ones_all);
  wire [POS_W-1:0] lead_pos = lead_all[POS_W-1:0];
  wire lead_high = lead_all[POS_W] && lead_pos > LEAD_MAX;
  wire [POS_W-1:0] lead_over = lead_pos - LEAD_MAX;
  wire unused_over = lead_over[POS_W-1];  // the shift is at most 26

  reg [K_W-1:0] shift_k;

  wire [R_W-1:0] pick_re = (count == 2'd0) ? corr_m1_re : (count == 2'd1) ? corr_0_re : corr_p1_re;
  wire [R_W-1:0] pick_im = (count == 2'd0) ? corr_m1_im : (count == 2'd1) ? corr_0_im : corr_p1_im;
  wire signed [R_W-1:0] pick_re_s = pick_re;
  wire signed [R_W-1:0] pick_im_s = pick_im;
  // Only the low 23 bits remain after the shift.
  wire [R_W-1:0] norm_re = pick_re_s >>> shift_k;
  wire [R_W-1:0] norm_im = pick_im_s >>> shift_k;
  wire unused_norm = ^{norm_re[R_W-1:RN_W], norm_im[R_W-1:RN_W]};

  reg [SQ_IN_W-1:0] sq_re_reg;
  reg [SQ_IN_W-1:0] sq_im_reg;

  // SQUARES A, B, C
  reg [W_W-1:0] mag_a;
  reg [W_W-1:0] mag_b;
  reg [W_W-1:0] mag_c;

  // DIFFERENCES
  // C - A and A - C give the sign and the magnitude, 2B - A - C gives den / 2.
  // Each is formed in two 24-bit halves.
  reg [H_W:0] sum_lo;
  reg [H_W:0] cma_lo;
  reg [H_W:0] amc_lo;
  reg [H_W:0] sum_hi;
  reg [H_W:0] cma_hi;
  reg [H_W:0] amc_hi;
  reg [H_W:0] dd_lo;
  reg [H_W+1:0] dd_hi;

  wire [2*H_W:0] sum_ac = {sum_hi, sum_lo[H_W-1:0]};
  wire [2*H_W:0] twice_b = {mag_b, 1'b0};
  wire [H_W+1:0] dd_borrow_ext = {{(H_W + 1) {1'b0}}, dd_lo[H_W]};
  wire c_below_a = cma_hi[H_W];
  wire [MAG_W-1:0] diff_mag = c_below_a ? {amc_hi[MAG_W-H_W-1:0], amc_lo[H_W-1:0]}
                                        : {cma_hi[MAG_W-H_W-1:0], cma_lo[H_W-1:0]};
  wire [2*H_W+1:0] half_den = {dd_hi, dd_lo[H_W-1:0]};
  wire den_pos = ~dd_hi[H_W+1] & (|half_den);

  // DIVISION
  reg [95:0] div_num_reg;
  reg [47:0] div_den_reg;
  reg [47:0] quo;
  reg quo_sat;
  reg use_quo;

  // DELTA AND DELAY
  wire quo_big = quo_sat | (|quo[47:F_W-1]);
  wire [F_W-1:0] step_mag = ~use_quo ? {F_W{1'b0}} : quo_big ? HALF_STEP : quo[F_W-1:0];

  reg [DL_W-1:0] delta;
  reg [SUM_W-1:0] delay_sum;
  reg [D_W-1:0] delay_out;

  wire [SUM_W-1:0] lag_base = {coarse_lag[9], coarse_lag, {F_W{1'b0}}};
  wire [SUM_W-1:0] now_base = {aln_delay_now[D_W-1], aln_delay_now};
  wire [SUM_W-1:0] base = fine_refine ? now_base : lag_base;
  wire over_max = $signed(delay_sum) > $signed(DLY_MAX);
  wire under_min = $signed(delay_sum) < $signed(DLY_MIN);

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ST_IDLE;
      count     <= 2'd0;
      peak_done <= 1'b0;
      peak_ok   <= 1'b0;
      done      <= 1'b0;
      wmul_go   <= 1'b0;
      sq_go     <= 1'b0;
      div_go    <= 1'b0;
    end else if (aln_clear) begin
      state     <= ST_IDLE;
      count     <= 2'd0;
      peak_done <= 1'b0;
      peak_ok   <= 1'b0;
      done      <= 1'b0;
      wmul_go   <= 1'b0;
      sq_go     <= 1'b0;
      div_go    <= 1'b0;
    end else begin
      peak_done <= 1'b0;
      done      <= 1'b0;
      wmul_go   <= 1'b0;
      sq_go     <= 1'b0;
      div_go    <= 1'b0;
      case (state)
        ST_IDLE: begin
          count <= 2'd0;
          if (fine_peak_start) begin
            state   <= ST_PK_MUL1;
            wmul_go <= 1'b1;
          end else if (fine_parab_start) begin
            state <= ST_LEAD;
          end
        end
        ST_PK_MUL1: begin
          if (wmul_done) begin
            state   <= ST_PK_MUL2;
            wmul_go <= 1'b1;
          end
        end
        ST_PK_MUL2: begin
          if (wmul_done) begin
            state <= ST_PK_CMP;
          end
        end
        ST_PK_CMP: begin
          state     <= ST_IDLE;
          peak_done <= 1'b1;
          peak_ok   <= ~peak_below;
        end
        ST_LEAD: begin
          state <= ST_FEED;
        end
        ST_FEED: begin
          sq_go <= 1'b1;
          count <= count + 2'd1;
          if (count == 2'd2) begin
            state <= ST_COLLECT;
            count <= 2'd0;
          end
        end
        ST_COLLECT: begin
          if (sq_valid) begin
            count <= count + 2'd1;
            if (count == 2'd2) begin
              state <= ST_LOW;
            end
          end
        end
        ST_LOW: begin
          state <= ST_HIGH;
        end
        ST_HIGH: begin
          state <= ST_DEN_LOW;
        end
        ST_DEN_LOW: begin
          state <= ST_DEN_HIGH;
        end
        ST_DEN_HIGH: begin
          state <= ST_DIV;
        end
        ST_DIV: begin
          if (!den_pos) begin
            state <= ST_DELTA;
          end else if (aln_div_free) begin
            state  <= ST_DIV_WAIT;
            div_go <= 1'b1;
          end
        end
        ST_DIV_WAIT: begin
          if (div_done) begin
            state <= ST_DELTA;
          end
        end
        ST_DELTA: begin
          state <= ST_SUM;
        end
        ST_SUM: begin
          state <= ST_CLAMP;
        end
        default: begin
          state <= ST_IDLE;
          done  <= 1'b1;
        end
      endcase
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    // wide multiplier operands
    if (state == ST_IDLE) begin
      wmul_a_reg <= {{(W_W - P8_W) {1'b0}}, pow8_px};
      wmul_b_reg <= {{(32 - PF_W) {1'b0}}, aln_peak_frac};
    end else if (state == ST_PK_MUL1 && wmul_done) begin
      wmul_a_reg <= wmul_prod[W_W-1:0];
      wmul_b_reg <= {{(32 - P8_W) {1'b0}}, pow8_py};
    end
    if (state == ST_PK_MUL2 && wmul_done) begin
      peak_rhs <= wmul_prod;
    end

    // normalization and squares
    if (state == ST_LEAD) begin
      shift_k <= lead_high ? lead_over[K_W-1:0] : {K_W{1'b0}};
    end
    if (state == ST_FEED) begin
      sq_re_reg <= {{(SQ_IN_W - RN_W) {norm_re[RN_W-1]}}, norm_re[RN_W-1:0]};
      sq_im_reg <= {{(SQ_IN_W - RN_W) {norm_im[RN_W-1]}}, norm_im[RN_W-1:0]};
    end
    if (state == ST_COLLECT && sq_valid) begin
      mag_a <= mag_b;
      mag_b <= mag_c;
      mag_c <= {{(W_W - MAG_W) {1'b0}}, sq_mag[MAG_W-1:0]};
    end

    // differences
    if (state == ST_LOW) begin
      sum_lo <= {1'b0, mag_a[H_W-1:0]} + {1'b0, mag_c[H_W-1:0]};
      cma_lo <= {1'b0, mag_c[H_W-1:0]} - {1'b0, mag_a[H_W-1:0]};
      amc_lo <= {1'b0, mag_a[H_W-1:0]} - {1'b0, mag_c[H_W-1:0]};
    end
    if (state == ST_HIGH) begin
      sum_hi <= {1'b0, mag_a[W_W-1:H_W]} + {1'b0, mag_c[W_W-1:H_W]} + {{H_W{1'b0}}, sum_lo[H_W]};
      cma_hi <= {1'b0, mag_c[W_W-1:H_W]} - {1'b0, mag_a[W_W-1:H_W]} - {{H_W{1'b0}}, cma_lo[H_W]};
      amc_hi <= {1'b0, mag_a[W_W-1:H_W]} - {1'b0, mag_c[W_W-1:H_W]} - {{H_W{1'b0}}, amc_lo[H_W]};
    end
    if (state == ST_DEN_LOW) begin
      dd_lo <= {1'b0, twice_b[H_W-1:0]} - {1'b0, sum_ac[H_W-1:0]};
    end
    if (state == ST_DEN_HIGH) begin
      dd_hi <= {1'b0, twice_b[2*H_W:H_W]} - {1'b0, sum_ac[2*H_W:H_W]} - dd_borrow_ext;
    end

    // division |C - A| * 2^12 / den
    if (state == ST_DIV) begin
      div_num_reg <= {{(96 - MAG_W - F_W) {1'b0}}, diff_mag, {F_W{1'b0}}};
      div_den_reg <= {half_den[W_W-2:0], 1'b0};
      use_quo     <= den_pos;
    end
    if (state == ST_DIV_WAIT && div_done) begin
      quo     <= div_quo;
      quo_sat <= div_sat;
    end

    // delta and delay
    if (state == ST_DELTA) begin
      delta <= c_below_a ? -{1'b0, step_mag} : {1'b0, step_mag};
    end
    if (state == ST_SUM) begin
      delay_sum <= base + {{(SUM_W - DL_W) {delta[DL_W-1]}}, delta};
    end
    if (state == ST_CLAMP) begin
      delay_out <= (fine_refine && over_max) ? DLY_MAX[D_W-1:0] :
                   (fine_refine && under_min) ? DLY_MIN[D_W-1:0] : delay_sum[D_W-1:0];
    end
  end

  wire unused_wide = ^{wmul_prod[PROD_W-1:W_W], half_den[2*H_W+1:W_W-1], sq_mag[M_W-1:MAG_W],
                       amc_hi[H_W:MAG_W-H_W], cma_hi[H_W-1:MAG_W-H_W], delay_sum[SUM_W-1:D_W]};

  assign fine_peak_done  = peak_done;
  assign fine_peak_ok    = peak_ok;
  assign fine_done       = done;
  assign fine_delay      = delay_out;
  assign fine_wmul_start = wmul_go;
  assign fine_wmul_a     = wmul_a_reg;
  assign fine_wmul_b     = wmul_b_reg;
  assign fine_sq_valid   = sq_go;
  assign fine_sq_re      = sq_re_reg;
  assign fine_sq_im      = sq_im_reg;
  assign fine_div_start  = div_go;
  assign fine_div_num    = div_num_reg;
  assign fine_div_den    = div_den_reg;

endmodule
