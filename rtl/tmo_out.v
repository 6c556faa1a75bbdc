// Output stage: bypass select, real gain, saturation and tx_on zeroing.
module tmo_out (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid_s1,
    input  wire [63:0] in_data_s1,
    input  wire [ 1:0] in_byp_s1,
    input  wire [ 1:0] in_txon_s1,
    input  wire        in_txen_s1,
    input  wire [15:0] in_gain_s1,
    input  wire [63:0] cnv_data_s27,
    output wire        m_axis_tx_tvalid,
    output wire [63:0] m_axis_tx_tdata,
    output wire [ 1:0] out_sat_s31
);

  `include "tmo_defs.vh"

  localparam integer LANES = TMO_LANES;
  localparam integer S_W = TMO_SAMPLE_W;
  localparam integer W_W = TMO_WIDE_OUT_W;
  localparam integer G_W = TMO_GAIN_W;
  localparam integer P_W = TMO_GPROD_W;
  localparam integer R_W = P_W - TMO_GAIN_FRAC;  // after the shift by 14
  localparam integer BEAT_W = TMO_BEAT_W;

  // DELAY LINES
  // Each setting is held in a line that starts at stage 2 and ends at the
  // stage before the one that uses it, so bypass and zeroing see the same
  // beat as the convolution output.
  localparam integer DATA_STAGES = TMO_ST_SEL - 2;  // stages 2 to 27
  localparam integer GAIN_STAGES = TMO_ST_GMUL - 3;  // stages 2 to 27, then a copy per product
  localparam integer ZERO_STAGES = TMO_ST_GSAT - 2;  // stages 2 to 30
  localparam integer VALID_STAGES = TMO_ST_OUT - 2;  // stages 2 to 31

  reg [VALID_STAGES-1:0] valid_pipe;
  reg [DATA_STAGES*BEAT_W-1:0] data_pipe;
  reg [DATA_STAGES*LANES-1:0] byp_pipe;
  reg [GAIN_STAGES*G_W-1:0] gain_pipe;
  reg [ZERO_STAGES*LANES-1:0] txon_pipe;
  reg [ZERO_STAGES-1:0] txen_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {VALID_STAGES{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[VALID_STAGES-2:0], in_valid_s1};
    end
  end

  always @(posedge clk) begin
    data_pipe <= {data_pipe[(DATA_STAGES-1)*BEAT_W-1:0], in_data_s1};
    byp_pipe  <= {byp_pipe[(DATA_STAGES-1)*LANES-1:0], in_byp_s1};
    gain_pipe <= {gain_pipe[(GAIN_STAGES-1)*G_W-1:0], in_gain_s1};
    txon_pipe <= {txon_pipe[(ZERO_STAGES-1)*LANES-1:0], in_txon_s1};
    txen_pipe <= {txen_pipe[ZERO_STAGES-2:0], in_txen_s1};
  end

  wire [BEAT_W-1:0] data_s27 = data_pipe[(DATA_STAGES-1)*BEAT_W+:BEAT_W];
  wire [ LANES-1:0] byp_s27 = byp_pipe[(DATA_STAGES-1)*LANES+:LANES];
  wire [   G_W-1:0] gain_s27 = gain_pipe[(GAIN_STAGES-1)*G_W+:G_W];
  wire [ LANES-1:0] txon_s30 = txon_pipe[(ZERO_STAGES-1)*LANES+:LANES];
  wire              txen_s30 = txen_pipe[ZERO_STAGES-1];
  wire              valid_s30 = valid_pipe[VALID_STAGES-2];
  wire              valid_s31 = valid_pipe[VALID_STAGES-1];

  genvar lane;
  genvar part;

  wire [BEAT_W-1:0] data_s31;
  wire [ LANES-1:0] lane_over;
  reg  [ LANES-1:0] sat_s31;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [1:0] part_over;

      for (part = 0; part < 2; part = part + 1) begin : g_part
        localparam integer LSB = lane * TMO_CPLX_W + part * S_W;

        // STAGE 28 BYPASS SELECT
        wire       [S_W-1:0] bypass_x = data_s27[LSB+:S_W];
        wire       [S_W-1:0] cnv_y = cnv_data_s27[LSB+:S_W];
        reg signed [W_W-1:0] wide_s28;

        always @(posedge clk) begin
          wide_s28 <= byp_s27[lane] ? {bypass_x[S_W-1], bypass_x} : {cnv_y, 1'b0};
        end

        // STAGE 29 GAIN
        // Every product registers its own copy of the gain at stage 28, kept
        // apart from the others because synthesis would join equal registers.
        // The Booth product recodes the sample, so the gain bits fan out to
        // the partial-product rows alone. Only bits 32:13 of the product reach
        // the output, so the low bits are left unread.
        reg [G_W-1:0] gain_s28;

        (* keep *)
        always @(posedge clk) begin
          gain_s28 <= gain_s27;
        end

        // verilator lint_off UNUSEDSIGNAL
        wire [P_W-1:0] prod;
        reg  [P_W-1:0] prod_s29;
        // verilator lint_on UNUSEDSIGNAL

        tmo_bfg_mul #(
            .X_W  (W_W + 1),
            .Y_W  (G_W + 1),
            .OUT_W(P_W)
        ) u_mul_gain (
            .mul_x   ({wide_s28[W_W-1], wide_s28}),
            .mul_y   ({1'b0, gain_s28}),
            .mul_prod(prod)
        );

        always @(posedge clk) begin
          prod_s29 <= prod;
        end

        // STAGE 30 ROUNDING ADD
        // Adding 2^13 and shifting by 14 equals adding bit 13 to the shifted
        // product.
        wire [R_W-1:0] shifted = prod_s29[P_W-1:TMO_GAIN_FRAC];
        wire [R_W-1:0] half_up = {{(R_W - 1) {1'b0}}, prod_s29[TMO_GAIN_FRAC-1]};
        reg  [R_W-1:0] round_s30;

        always @(posedge clk) begin
          round_s30 <= shifted + half_up;
        end

        // STAGE 31 SATURATION AND ZEROING
        wire [R_W-S_W:0] top = round_s30[R_W-1:S_W-1];
        wire over = (|top) & ~(&top);
        wire [S_W-1:0] limit = {round_s30[R_W-1], {(S_W - 1) {~round_s30[R_W-1]}}};
        wire [S_W-1:0] sample = over ? limit : round_s30[S_W-1:0];

        reg [S_W-1:0] sample_s31;

        always @(posedge clk) begin
          sample_s31 <= (txon_s30[lane] & txen_s30) ? sample : {S_W{1'b0}};
        end

        assign data_s31[LSB+:S_W] = sample_s31;
        assign part_over[part] = over;
      end

      assign lane_over[lane] = |part_over;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_s31 <= {LANES{1'b0}};
    end else begin
      sat_s31 <= {LANES{valid_s30}} & lane_over;
    end
  end

  // STAGE 32 OUTPUT REGISTER
  reg              valid_s32;
  reg [BEAT_W-1:0] data_s32;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s32 <= 1'b0;
      data_s32  <= {BEAT_W{1'b0}};
    end else begin
      valid_s32 <= valid_s31;
      data_s32  <= valid_s31 ? data_s31 : {BEAT_W{1'b0}};
    end
  end

  assign m_axis_tx_tvalid = valid_s32;
  assign m_axis_tx_tdata  = data_s32;
  assign out_sat_s31      = sat_s31;

endmodule
