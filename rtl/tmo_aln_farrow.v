// Farrow interpolator of the observation: taps by Horner once a pass, then an 8-tap filter.
module tmo_aln_farrow (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        aln_clear,
    // taps
    input  wire        far_unit,
    input  wire        far_horner,
    input  wire [11:0] far_mu,
    output wire        far_taps_done,
    // read data and tags
    input  wire [31:0] aln_ref_c2,
    input  wire [31:0] aln_obs_c2,
    input  wire        aln_pre_c2,
    input  wire        aln_pair_c2,
    input  wire        aln_first_c2,
    input  wire        aln_last_c2,
    output wire [31:0] far_centre_c2,  // obs(n + P) of the pair in stage 2
    // interpolated sample and its reference sample
    output wire        far_valid_c8,
    output wire        far_first_c8,
    output wire        far_last_c8,
    output wire [19:0] far_re_c8,
    output wire [19:0] far_im_c8,
    output wire [31:0] far_ref_c8,
    // the same three of the next clock, for the operand copies downstream
    output wire [19:0] far_re_c7,
    output wire [19:0] far_im_c7,
    output wire [31:0] far_ref_c7
);

  `include "tmo_adp_defs.vh"
  `include "tmo_farrow_tab.vh"

  localparam integer TAPS = TMO_ADP_FAR_TAPS;
  localparam integer CENTRE = -TMO_ADP_FAR_FIRST;  // tap at offset 0
  localparam integer C_W = TMO_ADP_FAR_C_W;
  localparam integer MU_W = TMO_ADP_DLY_FRAC;
  localparam integer M_W = TMO_ADP_MU_W;
  localparam integer S_W = 16;
  localparam integer CPLX_W = 2 * S_W;
  localparam integer P_W = C_W + S_W;  // tap times sample
  localparam integer SHR = 14;  // Q16 taps to Q2 samples
  localparam integer HI_W = P_W - SHR;
  localparam integer Y_W = TMO_ADP_YQ_W;
  localparam integer HM_W = C_W + M_W;  // tap times m in Horner
  localparam integer HR_W = HM_W - MU_W;
  localparam integer FAR_ONE = 1 << TMO_ADP_FAR_FRAC;
  localparam integer PIPE = 6;  // stages 3 to 8
  localparam integer DIG_W = 3 * (S_W / 2);  // Booth digits of a sample component
  localparam integer RAW_SLOTS = TAPS - CENTRE - 1;

  // Coefficient C(p, i) of the generated table
  function [C_W-1:0] coef;
    input integer order;
    input integer index;
    begin
      case (order * TAPS + index)
        0: coef = TMO_FARROW_C0_0;
        1: coef = TMO_FARROW_C0_1;
        2: coef = TMO_FARROW_C0_2;
        3: coef = TMO_FARROW_C0_3;
        4: coef = TMO_FARROW_C0_4;
        5: coef = TMO_FARROW_C0_5;
        6: coef = TMO_FARROW_C0_6;
        7: coef = TMO_FARROW_C0_7;
        8: coef = TMO_FARROW_C1_0;
        9: coef = TMO_FARROW_C1_1;
        10: coef = TMO_FARROW_C1_2;
        11: coef = TMO_FARROW_C1_3;
        12: coef = TMO_FARROW_C1_4;
        13: coef = TMO_FARROW_C1_5;
        14: coef = TMO_FARROW_C1_6;
        15: coef = TMO_FARROW_C1_7;
        16: coef = TMO_FARROW_C2_0;
        17: coef = TMO_FARROW_C2_1;
        18: coef = TMO_FARROW_C2_2;
        19: coef = TMO_FARROW_C2_3;
        20: coef = TMO_FARROW_C2_4;
        21: coef = TMO_FARROW_C2_5;
        22: coef = TMO_FARROW_C2_6;
        23: coef = TMO_FARROW_C2_7;
        24: coef = TMO_FARROW_C3_0;
        25: coef = TMO_FARROW_C3_1;
        26: coef = TMO_FARROW_C3_2;
        27: coef = TMO_FARROW_C3_3;
        28: coef = TMO_FARROW_C3_4;
        29: coef = TMO_FARROW_C3_5;
        30: coef = TMO_FARROW_C3_6;
        31: coef = TMO_FARROW_C3_7;
        32: coef = TMO_FARROW_C4_0;
        33: coef = TMO_FARROW_C4_1;
        34: coef = TMO_FARROW_C4_2;
        35: coef = TMO_FARROW_C4_3;
        36: coef = TMO_FARROW_C4_4;
        37: coef = TMO_FARROW_C4_5;
        38: coef = TMO_FARROW_C4_6;
        default: coef = TMO_FARROW_C4_7;
      endcase
    end
  endfunction

  // HORNER CONTROL
  // Each order takes three clocks: multiply, round, add the coefficient.
  reg        horner_run;
  reg  [1:0] horner_phase;
  reg  [1:0] horner_order;  // 3 down to 0
  reg        taps_done;

  wire       horner_last = horner_run && horner_phase == 2'd2 && horner_order == 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horner_run   <= 1'b0;
      horner_phase <= 2'd0;
      horner_order <= 2'd3;
      taps_done    <= 1'b0;
    end else if (aln_clear) begin
      horner_run   <= 1'b0;
      horner_phase <= 2'd0;
      horner_order <= 2'd3;
      taps_done    <= 1'b0;
    end else begin
      taps_done <= far_unit | horner_last;
      if (far_horner) begin
        horner_run   <= 1'b1;
        horner_phase <= 2'd0;
        horner_order <= 2'd3;
      end else if (horner_run) begin
        if (horner_phase == 2'd2) begin
          horner_phase <= 2'd0;
          horner_order <= horner_order - 2'd1;
          horner_run   <= horner_order != 2'd0;
        end else begin
          horner_phase <= horner_phase + 2'd1;
        end
      end
    end
  end

  // m = mu - 1/2, S13 with 12 fractional bits
  // It is held as Booth digits, like the samples below.
  wire [  M_W-1:0] horner_m = {1'b0, far_mu} - (13'd1 << (MU_W - 1));
  wire [DIG_W-1:0] horner_m_digits;
  reg  [DIG_W-1:0] horner_m_c3;

  tmo_aln_recode #(
      .X_W(S_W)
  ) u_recode_m (
      .recode_x     ({{(S_W - M_W) {horner_m[M_W-1]}}, horner_m}),
      .recode_digits(horner_m_digits)
  );

  always @(posedge clk) begin
    if (far_horner) begin
      horner_m_c3 <= horner_m_digits;
    end
  end

  // A copy of horner_run for each tap's operand select
  wire horner_run_stays = horner_run & ~(horner_phase == 2'd2 && horner_order == 2'd0);
  wire horner_run_next = ~aln_clear & (far_horner | horner_run_stays);
  reg [TAPS-1:0] horner_sel;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horner_sel <= {TAPS{1'b0}};
    end else begin
      horner_sel <= {TAPS{horner_run_next}};
    end
  end

  // TAGS
  reg [PIPE-1:0] valid_pipe;
  reg [PIPE-1:0] first_pipe;
  reg [PIPE-1:0] last_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {PIPE{1'b0}};
      first_pipe <= {PIPE{1'b0}};
      last_pipe  <= {PIPE{1'b0}};
    end else if (aln_clear) begin
      valid_pipe <= {PIPE{1'b0}};
      first_pipe <= {PIPE{1'b0}};
      last_pipe  <= {PIPE{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[PIPE-2:0], aln_pair_c2};
      first_pipe <= {first_pipe[PIPE-2:0], aln_pair_c2 & aln_first_c2};
      last_pipe  <= {last_pipe[PIPE-2:0], aln_pair_c2 & aln_last_c2};
    end
  end

  // REFERENCE ALONGSIDE
  reg [PIPE*CPLX_W-1:0] ref_pipe;

  always @(posedge clk) begin
    ref_pipe <= {ref_pipe[(PIPE-1)*CPLX_W-1:0], aln_ref_c2};
  end

  // STAGE 3 DELAY LINE
  // Slot i holds obs(n + P + i - 3) as Booth digits when the pair of sample n
  // is in stage 3, so no recoder sits between a slot and its partial
  // products. Only the slots from the centre's neighbour up are kept whole.
  wire [DIG_W-1:0] obs_re_digits;
  wire [DIG_W-1:0] obs_im_digits;

  tmo_aln_recode #(
      .X_W(S_W)
  ) u_recode_re (
      .recode_x     (aln_obs_c2[S_W-1:0]),
      .recode_digits(obs_re_digits)
  );

  tmo_aln_recode #(
      .X_W(S_W)
  ) u_recode_im (
      .recode_x     (aln_obs_c2[CPLX_W-1:S_W]),
      .recode_digits(obs_im_digits)
  );

  reg [RAW_SLOTS*CPLX_W-1:0] line_c3;

  always @(posedge clk) begin
    if (aln_pre_c2 | aln_pair_c2) begin
      line_c3 <= {aln_obs_c2, line_c3[RAW_SLOTS*CPLX_W-1:CPLX_W]};
    end
  end

  assign far_centre_c2 = line_c3[0+:CPLX_W];

  reg [TAPS*2*DIG_W-1:0] digits_c3;

  always @(posedge clk) begin
    if (aln_pre_c2 | aln_pair_c2) begin
      digits_c3 <= {obs_im_digits, obs_re_digits, digits_c3[TAPS*2*DIG_W-1:2*DIG_W]};
    end
  end

  // TAPS AND PRODUCTS
  // The multiplier of each tap's I part also forms h * m during Horner, when
  // no sample is in the pipe.
  wire [TAPS*HI_W-1:0] hi_re_c4;
  wire [TAPS*HI_W-1:0] hi_im_c4;
  wire [ TAPS*SHR-1:0] lo_re_c4;
  wire [ TAPS*SHR-1:0] lo_im_c4;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      localparam [C_W-1:0] C0 = coef(0, tap);
      localparam [C_W-1:0] C1 = coef(1, tap);
      localparam [C_W-1:0] C2 = coef(2, tap);
      localparam [C_W-1:0] C3 = coef(3, tap);
      localparam [C_W-1:0] C4 = coef(4, tap);
      localparam integer UNIT_N = (tap == CENTRE) ? FAR_ONE : 0;
      localparam [C_W-1:0] UNIT = UNIT_N[C_W-1:0];

      reg [C_W-1:0] h_re;
      reg [C_W-1:0] h_im;
      wire [P_W-1:0] prod_re;
      wire [P_W-1:0] prod_im;
      reg signed [P_W-1:0] prod_re_c4;
      reg signed [P_W-1:0] prod_im_c4;
      reg signed [HR_W-1:0] horner_rnd;

      wire [2*DIG_W-1:0] sample = digits_c3[tap*2*DIG_W+:2*DIG_W];
      wire [DIG_W-1:0] mul_b = horner_sel[tap] ? horner_m_c3 : sample[DIG_W-1:0];
      wire [DIG_W-1:0] sample_im = sample[2*DIG_W-1:DIG_W];

      // Booth products of the recoded sample, so the tap bits fan out to the
      // partial-product rows alone.
      tmo_aln_bmul #(
          .X_W  (S_W),
          .Y_W  (C_W),
          .OUT_W(P_W)
      ) u_mul_re (
          .bmul_digits(mul_b),
          .bmul_y     (h_re),
          .bmul_prod  (prod_re)
      );

      tmo_aln_bmul #(
          .X_W  (S_W),
          .Y_W  (C_W),
          .OUT_W(P_W)
      ) u_mul_im (
          .bmul_digits(sample_im),
          .bmul_y     (h_im),
          .bmul_prod  (prod_im)
      );

      always @(posedge clk) begin
        prod_re_c4 <= prod_re;
        prod_im_c4 <= prod_im;
      end

      // Horner round: (h * m + 2^11) >>> 12, the product holds 31 bits
      wire [HM_W-1:0] horner_sum = prod_re_c4[HM_W-1:0] + (1 << (MU_W - 1));

      reg  [ C_W-1:0] coef_now;

      always @* begin
        case (horner_order)
          2'd3: coef_now = C3;
          2'd2: coef_now = C2;
          2'd1: coef_now = C1;
          default: coef_now = C0;
        endcase
      end

      // The taps stay inside S18 for every fraction, so the sum is cut to 18 bits.
      wire [HR_W-1:0] horner_next = horner_rnd + {{(HR_W - C_W) {coef_now[C_W-1]}}, coef_now};
      wire unused_horner = ^{horner_sum[MU_W-1:0], horner_next[HR_W-1]};

      // The tap is held once for each product. The copies are equal, and keep
      // stops synthesis from joining them into one register of twice the load.
      (* keep *)
      always @(posedge clk) begin
        if (far_unit) begin
          h_re <= UNIT;
          h_im <= UNIT;
        end else if (far_horner) begin
          h_re <= C4;
          h_im <= C4;
        end else if (horner_run && horner_phase == 2'd2) begin
          h_re <= horner_next[C_W-1:0];
          h_im <= horner_next[C_W-1:0];
        end
      end

      always @(posedge clk) begin
        if (horner_run && horner_phase == 2'd1) begin
          horner_rnd <= horner_sum[HM_W-1:MU_W];
        end
      end

      // Split into 14 low bits and a signed high part
      assign lo_re_c4[tap*SHR+:SHR]   = prod_re_c4[SHR-1:0];
      assign lo_im_c4[tap*SHR+:SHR]   = prod_im_c4[SHR-1:0];
      assign hi_re_c4[tap*HI_W+:HI_W] = prod_re_c4[P_W-1:SHR];
      assign hi_im_c4[tap*HI_W+:HI_W] = prod_im_c4[P_W-1:SHR];
    end
  endgenerate

  // STAGES 5 TO 8 TAP SUMS
  wire [Y_W-1:0] y_re_c7;
  wire [Y_W-1:0] y_im_c7;
  wire [Y_W-1:0] y_re_c8;
  wire [Y_W-1:0] y_im_c8;

  tmo_aln_far_sum u_sum_re (
      .clk        (clk),
      .sum_lo_c4  (lo_re_c4),
      .sum_hi_c4  (hi_re_c4),
      .sum_next_c7(y_re_c7),
      .sum_out_c8 (y_re_c8)
  );

  tmo_aln_far_sum u_sum_im (
      .clk        (clk),
      .sum_lo_c4  (lo_im_c4),
      .sum_hi_c4  (hi_im_c4),
      .sum_next_c7(y_im_c7),
      .sum_out_c8 (y_im_c8)
  );

  assign far_taps_done = taps_done;
  assign far_valid_c8  = valid_pipe[PIPE-1];
  assign far_first_c8  = first_pipe[PIPE-1];
  assign far_last_c8   = last_pipe[PIPE-1];
  assign far_re_c8     = y_re_c8;
  assign far_im_c8     = y_im_c8;
  assign far_ref_c8    = ref_pipe[(PIPE-1)*CPLX_W+:CPLX_W];
  assign far_re_c7     = y_re_c7;
  assign far_im_c7     = y_im_c7;
  assign far_ref_c7    = ref_pipe[(PIPE-2)*CPLX_W+:CPLX_W];

endmodule
