// Basis-function generator: envelope, powers, basis multiplies and tap histories.
module tmo_bfg #(
    parameter integer LANES    = 2,
    parameter integer CROSS_EN = 1
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           in_valid_s1,
    input  wire [           LANES*32-1:0] in_data_s1,
    input  wire [              LANES-1:0] in_bank_s1,
    input  wire [                   23:0] in_shift_s1,
    output wire                           bfg_valid_s18,
    output wire [           LANES*32-1:0] bfg_data_s18,
    output wire [              LANES-1:0] bfg_bank_s17,
    output wire [LANES*47*(18+18+19)-1:0] bfg_terms_s18,
    output wire [              LANES-1:0] bfg_sat_s16
);

  `include "tmo_defs.vh"

  localparam integer SHIFTS_W = TMO_ORDERS * TMO_SHIFT_W;
  localparam integer TAP_DEPTH = TMO_TAPS - 1;  // samples of history behind a beat
  localparam integer TAP_SAMPLE_W = TMO_K * TMO_TERM_W;
  localparam integer DATA_DEPTH = TMO_CENTRE_TAP;
  localparam integer POW_DEPTH = TMO_CENTRE_TAP + TMO_CROSS_L / 2;
  localparam integer POW_SAMPLE_W = TMO_CROSS_K * TMO_POW_W;
  localparam integer CROSS_TERMS_W = TMO_CROSS * TMO_TERM_W;
  localparam integer OTHER_L = TMO_CROSS_L - 1;  // offsets other than l = -2
  localparam integer CROSS_OPS_W = TMO_CROSS_K * OTHER_L * TMO_POW_W;

  // BEAT PIPELINES
  reg     [TMO_ST_BSAT:TMO_ST_ROT] valid_pipe;
  reg     [             LANES-1:0] bank_pipe  [TMO_ST_ROT:TMO_ST_BMUL];
  reg     [          SHIFTS_W-1:0] shift_pipe [TMO_ST_ROT:TMO_ST_POW6];
  integer                          stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {TMO_ST_BSAT - TMO_ST_ROT + 1{1'b0}};
      for (stage = TMO_ST_ROT; stage <= TMO_ST_BMUL; stage = stage + 1) begin
        bank_pipe[stage] <= {LANES{1'b0}};
      end
    end else begin
      valid_pipe <= {valid_pipe[TMO_ST_BSAT-1:TMO_ST_ROT], in_valid_s1};
      bank_pipe[TMO_ST_ROT] <= in_bank_s1;
      for (stage = TMO_ST_ROT + 1; stage <= TMO_ST_BMUL; stage = stage + 1) begin
        bank_pipe[stage] <= bank_pipe[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    shift_pipe[TMO_ST_ROT] <= in_shift_s1;
    for (stage = TMO_ST_ROT + 1; stage <= TMO_ST_POW6; stage = stage + 1) begin
      shift_pipe[stage] <= shift_pipe[stage-1];
    end
  end

  wire valid_s15 = valid_pipe[TMO_ST_POW6];
  wire valid_s18 = valid_pipe[TMO_ST_BSAT];

  // LANES
  // Stage-15 and stage-16 values are read only by the cross histories, and with up to two
  // lanes the current beat never supplies x(n-2).
  // verilator lint_off UNUSEDSIGNAL
  wire [   LANES*TMO_CPLX_W-1:0] lane_data_s15;
  wire [   LANES*TMO_CPLX_W-1:0] lane_data_s16;
  wire [ LANES*POW_SAMPLE_W-1:0] lane_pow_next_s16;
  wire [ LANES*POW_SAMPLE_W-1:0] lane_pow_s16;
  // verilator lint_on UNUSEDSIGNAL
  wire [   LANES*TMO_CPLX_W-1:0] cross_data_next_s16;
  wire [  LANES*CROSS_OPS_W-1:0] cross_pow_next_s16;
  wire [ LANES*TAP_SAMPLE_W-1:0] lane_tap0_s18;
  wire [LANES*CROSS_TERMS_W-1:0] lane_cross_s18;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      tmo_bfg_lane #(
          .CROSS_EN(CROSS_EN)
      ) u_lane (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .in_data_s1             (in_data_s1[lane*TMO_CPLX_W+:TMO_CPLX_W]),
          .bfg_valid_s15          (valid_s15),
          .bfg_shift_s15          (shift_pipe[TMO_ST_POW6]),
          .bfg_cross_data_next_s16(cross_data_next_s16[lane*TMO_CPLX_W+:TMO_CPLX_W]),
          .bfg_cross_pow_next_s16 (cross_pow_next_s16[lane*CROSS_OPS_W+:CROSS_OPS_W]),
          .lane_data_s15          (lane_data_s15[lane*TMO_CPLX_W+:TMO_CPLX_W]),
          .lane_data_s16          (lane_data_s16[lane*TMO_CPLX_W+:TMO_CPLX_W]),
          .lane_pow_next_s16      (lane_pow_next_s16[lane*POW_SAMPLE_W+:POW_SAMPLE_W]),
          .lane_pow_s16           (lane_pow_s16[lane*POW_SAMPLE_W+:POW_SAMPLE_W]),
          .lane_sat_s16           (bfg_sat_s16[lane]),
          .lane_data_s18          (bfg_data_s18[lane*TMO_CPLX_W+:TMO_CPLX_W]),
          .lane_tap0_s18          (lane_tap0_s18[lane*TAP_SAMPLE_W+:TAP_SAMPLE_W]),
          .lane_cross_s18         (lane_cross_s18[lane*CROSS_TERMS_W+:CROSS_TERMS_W])
      );
    end
  endgenerate

  // ALIGNED TERMS
  // Sample n-m of lane l sits at window position TAP_DEPTH + l - m, where the window is
  // the history (oldest at 0) followed by the current beat.
  // Only the present contents of the tap history are read.
  // verilator lint_off UNUSEDSIGNAL
  wire [TAP_DEPTH*TAP_SAMPLE_W-1:0] tap_hist_next;
  // verilator lint_on UNUSEDSIGNAL
  wire [TAP_DEPTH*TAP_SAMPLE_W-1:0] tap_hist;

  tmo_bfg_hist #(
      .LANES(LANES),
      .WIDTH(TAP_SAMPLE_W),
      .DEPTH(TAP_DEPTH)
  ) u_tap_hist (
      .clk      (clk),
      .rst_n    (rst_n),
      .hist_en  (valid_s18),
      .hist_cur (lane_tap0_s18),
      .hist_next(tap_hist_next),
      .hist_q   (tap_hist)
  );

  genvar tap;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_aligned
      for (tap = 0; tap < TMO_TAPS; tap = tap + 1) begin : g_tap
        localparam integer SAMPLE = TAP_DEPTH + lane - tap;
        localparam integer SLOT = (lane * TMO_TERMS_MAX + tap * TMO_K) * TMO_TERM_W;

        if (SAMPLE >= TAP_DEPTH) begin : g_current
          assign bfg_terms_s18[SLOT+:TAP_SAMPLE_W] =
              lane_tap0_s18[(SAMPLE-TAP_DEPTH)*TAP_SAMPLE_W+:TAP_SAMPLE_W];
        end else begin : g_past
          assign bfg_terms_s18[SLOT+:TAP_SAMPLE_W] = tap_hist[SAMPLE*TAP_SAMPLE_W+:TAP_SAMPLE_W];
        end
      end
    end
  endgenerate

  // CROSS TERMS
  // The lanes register their cross operands at stage 16, so the window is formed from the
  // beat entering stage 16 and the history as it will stand once that beat is in stage 16.
  genvar offset;
  genvar order;
  generate
    if (CROSS_EN != 0) begin : g_cross
      wire valid_s16 = valid_pipe[TMO_ST_SHIFT];

      // Only the next contents are read, and with one lane some samples only feed older ones.
      // verilator lint_off UNUSEDSIGNAL
      wire [DATA_DEPTH*TMO_CPLX_W-1:0] data_hist_next;
      wire [DATA_DEPTH*TMO_CPLX_W-1:0] data_hist;
      wire [POW_DEPTH*POW_SAMPLE_W-1:0] pow_hist_next;
      wire [POW_DEPTH*POW_SAMPLE_W-1:0] pow_hist;
      // verilator lint_on UNUSEDSIGNAL

      tmo_bfg_hist #(
          .LANES(LANES),
          .WIDTH(TMO_CPLX_W),
          .DEPTH(DATA_DEPTH)
      ) u_data_hist (
          .clk      (clk),
          .rst_n    (rst_n),
          .hist_en  (valid_s16),
          .hist_cur (lane_data_s16),
          .hist_next(data_hist_next),
          .hist_q   (data_hist)
      );

      tmo_bfg_hist #(
          .LANES(LANES),
          .WIDTH(POW_SAMPLE_W),
          .DEPTH(POW_DEPTH)
      ) u_pow_hist (
          .clk      (clk),
          .rst_n    (rst_n),
          .hist_en  (valid_s16),
          .hist_cur (lane_pow_s16),
          .hist_next(pow_hist_next),
          .hist_q   (pow_hist)
      );

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_ops
        localparam integer DATA_SAMPLE = DATA_DEPTH + lane - TMO_CENTRE_TAP;

        if (DATA_SAMPLE >= DATA_DEPTH) begin : g_data_current
          assign cross_data_next_s16[lane*TMO_CPLX_W+:TMO_CPLX_W] =
              lane_data_s15[(DATA_SAMPLE-DATA_DEPTH)*TMO_CPLX_W+:TMO_CPLX_W];
        end else begin : g_data_past
          assign cross_data_next_s16[lane*TMO_CPLX_W+:TMO_CPLX_W] =
              data_hist_next[DATA_SAMPLE*TMO_CPLX_W+:TMO_CPLX_W];
        end

        // Envelope offset l = -1, +1, +2 for offset = 1 .. 3. The lane takes l = -2 itself.
        for (offset = 1; offset < TMO_CROSS_L; offset = offset + 1) begin : g_offset
          localparam integer ENV_LAG = (offset < TMO_CROSS_L / 2) ?
              TMO_CENTRE_TAP + offset - TMO_CROSS_L / 2 :
              TMO_CENTRE_TAP + offset - TMO_CROSS_L / 2 + 1;
          localparam integer SAMPLE = POW_DEPTH + lane - ENV_LAG;

          wire [POW_SAMPLE_W-1:0] pow_sample;

          if (SAMPLE >= POW_DEPTH) begin : g_current
            assign pow_sample = lane_pow_next_s16[(SAMPLE-POW_DEPTH)*POW_SAMPLE_W+:POW_SAMPLE_W];
          end else begin : g_past
            assign pow_sample = pow_hist_next[SAMPLE*POW_SAMPLE_W+:POW_SAMPLE_W];
          end

          for (order = 0; order < TMO_CROSS_K; order = order + 1) begin : g_order
            assign cross_pow_next_s16[lane*CROSS_OPS_W+(order*OTHER_L+offset-1)*TMO_POW_W+:
                                      TMO_POW_W] = pow_sample[order*TMO_POW_W+:TMO_POW_W];
          end
        end
      end
    end else begin : g_no_cross
      assign cross_data_next_s16 = {LANES * TMO_CPLX_W{1'b0}};
      assign cross_pow_next_s16  = {LANES * CROSS_OPS_W{1'b0}};
    end
  endgenerate

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_cross_slots
      assign bfg_terms_s18[(lane*TMO_TERMS_MAX+TMO_ALIGNED)*TMO_TERM_W+:CROSS_TERMS_W] =
          lane_cross_s18[lane*CROSS_TERMS_W+:CROSS_TERMS_W];
    end
  endgenerate

  // OUTPUTS
  assign bfg_valid_s18 = valid_s18;
  assign bfg_bank_s17  = bank_pipe[TMO_ST_BMUL];

endmodule
