// Coarse delay search: 32 lag correlators on 8-bit samples, window power and the peak.
module tmo_aln_coarse (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        aln_clear,
    input  wire        coarse_start,
    // read data and tags, in the clock after the read data
    input  wire [31:0] aln_ref_c2,
    input  wire [31:0] aln_obs_c2,
    input  wire        aln_pre_c2,
    input  wire        aln_pair_c2,
    input  wire        aln_last_c2,
    input  wire        aln_round0_c2,
    input  wire [ 3:0] aln_ref_exp,
    input  wire [ 3:0] aln_obs_exp,
    // squared magnitudes of the lag sums
    output wire        coarse_sq_valid,
    output wire [27:0] coarse_sq_re,
    output wire [27:0] coarse_sq_im,
    input  wire        sq_valid,
    input  wire [56:0] sq_mag,
    // results
    output wire [42:0] coarse_px,
    output wire        coarse_done,
    output wire [ 9:0] coarse_lag,
    output wire [56:0] coarse_peak
);

  `include "tmo_adp_defs.vh"

  localparam integer CORRS = TMO_ADP_CORRS;
  localparam integer S_W = 16;
  localparam integer Q_W = TMO_ADP_C8_W;
  localparam integer Y_W = 2 * Q_W;
  localparam integer R_W = TMO_ADP_R8_W;
  localparam integer M_W = 57;
  localparam integer M_LO_W = 28;
  localparam integer LAG_W = TMO_ADP_LAG_W;
  localparam integer PX_W = TMO_ADP_PX_W;
  localparam integer PWR_W = 2 * S_W;
  localparam integer PX_HI_W = PX_W - PWR_W;
  localparam integer UNLOAD_W = 6;
  localparam [UNLOAD_W-1:0] UNLOAD_CLK = CORRS[UNLOAD_W-1:0];
  localparam [UNLOAD_W-1:0] ONE_UNLOAD = 1;
  localparam integer LAG_FIRST_N = -TMO_ADP_LAG_MAX;
  localparam [LAG_W-1:0] LAG_FIRST = LAG_FIRST_N[LAG_W-1:0];
  localparam [LAG_W-1:0] LAG_LAST = TMO_ADP_LAG_MAX[LAG_W-1:0];
  localparam [LAG_W-1:0] ONE_LAG = 1;

  // TAGS
  reg shift_c3;
  reg pair_c3;
  reg last_c3;
  reg pair_c4;
  reg last_c4;
  reg pair_c5;
  reg last_c5;
  reg power_c3;
  reg power_c4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_c3 <= 1'b0;
      pair_c3  <= 1'b0;
      last_c3  <= 1'b0;
      pair_c4  <= 1'b0;
      last_c4  <= 1'b0;
      pair_c5  <= 1'b0;
      last_c5  <= 1'b0;
      power_c3 <= 1'b0;
      power_c4 <= 1'b0;
    end else if (aln_clear) begin
      shift_c3 <= 1'b0;
      pair_c3  <= 1'b0;
      last_c3  <= 1'b0;
      pair_c4  <= 1'b0;
      last_c4  <= 1'b0;
      pair_c5  <= 1'b0;
      last_c5  <= 1'b0;
      power_c3 <= 1'b0;
      power_c4 <= 1'b0;
    end else begin
      shift_c3 <= aln_pre_c2 | aln_pair_c2;
      pair_c3  <= aln_pair_c2;
      last_c3  <= aln_pair_c2 & aln_last_c2;
      pair_c4  <= pair_c3;
      last_c4  <= last_c3;
      pair_c5  <= pair_c4;
      last_c5  <= last_c4;
      power_c3 <= aln_pair_c2 & aln_round0_c2;
      power_c4 <= power_c3;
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
      .q8_in (aln_obs_c2[S_W-1:0]),
      .q8_exp(aln_obs_exp),
      .q8_out(y8_re)
  );

  tmo_aln_q8 u_q8_y_im (
      .q8_in (aln_obs_c2[2*S_W-1:S_W]),
      .q8_exp(aln_obs_exp),
      .q8_out(y8_im)
  );

  reg [Q_W-1:0] x8_re_c3;
  reg [Q_W-1:0] x8_im_c3;
  reg [Y_W-1:0] y8_c3;

  always @(posedge clk) begin
    x8_re_c3 <= x8_re;
    x8_im_c3 <= x8_im;
    y8_c3    <= {y8_im, y8_re};
  end

  // STAGE 4 OBSERVATION WINDOW
  // Slot k holds y8(n + l0 + k) when x8(n) is in x8_c4.
  reg [CORRS*Y_W-1:0] window_c4;
  reg [      Q_W-1:0] x8_re_c4;
  reg [      Q_W-1:0] x8_im_c4;

  always @(posedge clk) begin
    if (shift_c3) begin
      window_c4 <= {y8_c3, window_c4[CORRS*Y_W-1:Y_W]};
    end
    x8_re_c4 <= x8_re_c3;
    x8_im_c4 <= x8_im_c3;
  end

  // LAG CORRELATORS
  reg  [     UNLOAD_W-1:0] unload_left;
  wire                     unload = unload_left != {UNLOAD_W{1'b0}};
  wire [(CORRS+1)*R_W-1:0] chain_re;
  wire [(CORRS+1)*R_W-1:0] chain_im;

  assign chain_re[CORRS*R_W+:R_W] = {R_W{1'b0}};
  assign chain_im[CORRS*R_W+:R_W] = {R_W{1'b0}};

  genvar corr;
  generate
    for (corr = 0; corr < CORRS; corr = corr + 1) begin : g_corr
      wire [Y_W-1:0] slot = window_c4[corr*Y_W+:Y_W];

      tmo_aln_lag u_lag (
          .clk        (clk),
          .lag_x_re_c4(x8_re_c4),
          .lag_x_im_c4(x8_im_c4),
          .lag_y_re_c4(slot[Q_W-1:0]),
          .lag_y_im_c4(slot[Y_W-1:Q_W]),
          .lag_acc_c5 (pair_c5),
          .lag_clear  (coarse_start),
          .lag_unload (unload),
          .lag_next_re(chain_re[(corr+1)*R_W+:R_W]),
          .lag_next_im(chain_im[(corr+1)*R_W+:R_W]),
          .lag_sum_re (chain_re[corr*R_W+:R_W]),
          .lag_sum_im (chain_im[corr*R_W+:R_W])
      );
    end
  endgenerate

  // UNLOAD
  // The last product of a round enters the sums at the edge that starts the
  // unload. The sums then shift down one slot a clock and zeros come in at
  // the top, so every sum is clear before the next round's first product.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_left <= {UNLOAD_W{1'b0}};
    end else if (aln_clear) begin
      unload_left <= {UNLOAD_W{1'b0}};
    end else if (last_c5) begin
      unload_left <= UNLOAD_CLK;
    end else if (unload) begin
      unload_left <= unload_left - ONE_UNLOAD;
    end
  end

  assign coarse_sq_valid = unload;
  assign coarse_sq_re    = chain_re[R_W-1:0];
  assign coarse_sq_im    = chain_im[R_W-1:0];

  // PEAK
  reg              peak_busy;
  reg              peak_have;
  reg              peak_done;
  reg  [LAG_W-1:0] peak_next;  // lag of the next magnitude to arrive
  reg  [LAG_W-1:0] peak_lag;
  reg  [  M_W-1:0] peak_mag;

  wire             peak_in = sq_valid & peak_busy;
  wire             in_range = $signed(peak_next) <= $signed(LAG_LAST);
  wire             mag_hi_gt = sq_mag[M_W-1:M_LO_W] > peak_mag[M_W-1:M_LO_W];
  wire             mag_hi_eq = sq_mag[M_W-1:M_LO_W] == peak_mag[M_W-1:M_LO_W];
  wire             mag_lo_gt = sq_mag[M_LO_W-1:0] > peak_mag[M_LO_W-1:0];
  wire             mag_gt = mag_hi_gt | (mag_hi_eq & mag_lo_gt);
  wire             peak_take = peak_in & in_range & (~peak_have | mag_gt);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_busy <= 1'b0;
      peak_have <= 1'b0;
      peak_done <= 1'b0;
      peak_next <= LAG_FIRST;
      peak_lag  <= {LAG_W{1'b0}};
    end else if (aln_clear) begin
      peak_busy <= 1'b0;
      peak_have <= 1'b0;
      peak_done <= 1'b0;
      peak_next <= LAG_FIRST;
      peak_lag  <= {LAG_W{1'b0}};
    end else begin
      peak_done <= peak_in & (peak_next == LAG_LAST);
      if (coarse_start) begin
        peak_busy <= 1'b1;
        peak_have <= 1'b0;
        peak_next <= LAG_FIRST;
      end else if (peak_in) begin
        peak_next <= peak_next + ONE_LAG;
        if (peak_next == LAG_LAST) begin
          peak_busy <= 1'b0;
        end
        if (peak_take) begin
          peak_have <= 1'b1;
          peak_lag  <= peak_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (peak_take) begin
      peak_mag <= sq_mag;
    end
  end

  // WINDOW POWER
  // Round 0 sums I^2 + Q^2 of the 16-bit reference. The low 32 bits pass
  // their carry to the high part a clock later.
  wire signed [S_W-1:0] ref_re = aln_ref_c2[S_W-1:0];
  wire signed [S_W-1:0] ref_im = aln_ref_c2[2*S_W-1:S_W];

  reg [PWR_W-1:0] pwr_re_c3;
  reg [PWR_W-1:0] pwr_im_c3;
  reg [PWR_W-1:0] pwr_c4;
  reg [PWR_W-1:0] px_lo;
  reg [PX_HI_W-1:0] px_hi;
  reg px_carry;

  always @(posedge clk) begin
    pwr_re_c3 <= ref_re * ref_re;
    pwr_im_c3 <= ref_im * ref_im;
    pwr_c4    <= pwr_re_c3 + pwr_im_c3;
  end

  always @(posedge clk) begin
    if (coarse_start) begin
      px_lo    <= {PWR_W{1'b0}};
      px_hi    <= {PX_HI_W{1'b0}};
      px_carry <= 1'b0;
    end else if (power_c4) begin
      {px_carry, px_lo} <= {1'b0, px_lo} + {1'b0, pwr_c4};
      px_hi <= px_hi + {{(PX_HI_W - 1) {1'b0}}, px_carry};
    end else begin
      px_carry <= 1'b0;
      px_hi    <= px_hi + {{(PX_HI_W - 1) {1'b0}}, px_carry};
    end
  end

  assign coarse_px   = {px_hi, px_lo};
  assign coarse_done = peak_done;
  assign coarse_lag  = peak_lag;
  assign coarse_peak = peak_mag;

endmodule
