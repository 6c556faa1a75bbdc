// Convolution: coefficient banks, three-multiply complex products and adder trees.
module tmo_cnv #(
    parameter integer CROSS_EN = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               bfg_valid_s18,
    input  wire [       63:0] bfg_data_s18,
    input  wire [        1:0] bfg_bank_s17,
    input  wire [2*47*55-1:0] bfg_terms_s18,
    output wire [       63:0] cnv_data_s27,
    output wire [        1:0] cnv_sat_s27,
    input  wire [        1:0] in_bank_lock,
    // host write and read
    input  wire               csr_cf_we,
    input  wire               csr_cf_bank,
    input  wire [        5:0] csr_cf_addr,
    input  wire               csr_cf_im,
    input  wire [       17:0] csr_cf_data,
    input  wire               csr_cf_rd_req,
    input  wire               csr_cf_rd_bank,
    input  wire [        5:0] csr_cf_rd_addr,
    input  wire               csr_cf_rd_im,
    output wire               cnv_cf_rd_valid,
    output wire [       17:0] cnv_cf_rd_data,
    // engine write and read
    input  wire               eng_cf_we,
    input  wire               eng_cf_bank,
    input  wire [        5:0] eng_cf_addr,
    input  wire [       17:0] eng_cf_re,
    input  wire [       17:0] eng_cf_im,
    input  wire               eng_cf_rd_req,
    input  wire               eng_cf_rd_bank,
    input  wire [        5:0] eng_cf_rd_addr,
    output wire               cnv_eng_rd_valid,
    output wire [       35:0] cnv_eng_rd_data
);

  `include "tmo_defs.vh"

  localparam integer LANES = TMO_LANES;
  localparam integer TERMS = (CROSS_EN != 0) ? TMO_TERMS_MAX : TMO_ALIGNED;
  localparam integer SLICES = (TERMS + TMO_SLICE_TERMS - 1) / TMO_SLICE_TERMS;
  localparam integer LEAVES = SLICES + 1;  // slices and the identity term
  localparam integer SLOT_W = TMO_TERM_W;
  localparam integer CSLOT_W = TMO_CSLOT_W;
  localparam integer PART_W = TMO_RECOMB_W + 3;  // after three levels inside a slice
  localparam integer ACC_W = TMO_ACC_W;
  localparam integer S_W = TMO_SAMPLE_W;
  localparam integer ID_W = S_W + TMO_ID_SHL;
  localparam integer QUOT_W = ACC_W - TMO_ACC_SHR;
  localparam integer VALID_STAGES = TMO_ST_ROUND - TMO_ST_CMUL;  // stages 19 to 26
  localparam integer ID_STAGES = TMO_ST_TREE0 + 3 - TMO_ST_CMUL;  // stages 19 to 23

  // VALID PIPELINE
  reg [VALID_STAGES-1:0] valid_pipe;  // stage 19 in bit 0

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {VALID_STAGES{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[VALID_STAGES-2:0], bfg_valid_s18};
    end
  end

  wire valid_s26 = valid_pipe[VALID_STAGES-1];

  // IDENTITY DELAY
  reg [ID_STAGES*TMO_BEAT_W-1:0] data_pipe;  // stage 19 in the low word

  always @(posedge clk) begin
    data_pipe <= {data_pipe[(ID_STAGES-1)*TMO_BEAT_W-1:0], bfg_data_s18};
  end

  wire [TMO_BEAT_W-1:0] data_s23 = data_pipe[(ID_STAGES-1)*TMO_BEAT_W+:TMO_BEAT_W];

  // ABSENT TERMS
  // The slot bus always carries 47 terms. Without cross terms their slots are
  // left unread.
  generate
    if (TERMS < TMO_TERMS_MAX) begin : g_absent
      localparam integer ABSENT_W = (TMO_TERMS_MAX - TERMS) * SLOT_W;
      wire unused_slots = ^{
        bfg_terms_s18[(2*TMO_TERMS_MAX-1)*SLOT_W+SLOT_W-1-:ABSENT_W],
        bfg_terms_s18[(TMO_TERMS_MAX-1)*SLOT_W+SLOT_W-1-:ABSENT_W]
      };
    end
  endgenerate

  // BANKS AND LANE COEFFICIENT REGISTERS
  wire [LANES*TERMS*CSLOT_W-1:0] coef_s18;

  tmo_cnv_bank #(
      .TERMS  (TERMS),
      .LANES  (LANES),
      .CSLOT_W(CSLOT_W)
  ) u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .bfg_bank_s17    (bfg_bank_s17),
      .in_bank_lock    (in_bank_lock),
      .csr_cf_we       (csr_cf_we),
      .csr_cf_bank     (csr_cf_bank),
      .csr_cf_addr     (csr_cf_addr),
      .csr_cf_im       (csr_cf_im),
      .csr_cf_data     (csr_cf_data),
      .csr_cf_rd_req   (csr_cf_rd_req),
      .csr_cf_rd_bank  (csr_cf_rd_bank),
      .csr_cf_rd_addr  (csr_cf_rd_addr),
      .csr_cf_rd_im    (csr_cf_rd_im),
      .cnv_cf_rd_valid (cnv_cf_rd_valid),
      .cnv_cf_rd_data  (cnv_cf_rd_data),
      .eng_cf_we       (eng_cf_we),
      .eng_cf_bank     (eng_cf_bank),
      .eng_cf_addr     (eng_cf_addr),
      .eng_cf_re       (eng_cf_re),
      .eng_cf_im       (eng_cf_im),
      .eng_cf_rd_req   (eng_cf_rd_req),
      .eng_cf_rd_bank  (eng_cf_rd_bank),
      .eng_cf_rd_addr  (eng_cf_rd_addr),
      .cnv_eng_rd_valid(cnv_eng_rd_valid),
      .cnv_eng_rd_data (cnv_eng_rd_data),
      .cnv_coef_s18    (coef_s18)
  );

  genvar lane;
  genvar slice;
  genvar part;

  wire [TMO_BEAT_W-1:0] data_s27;
  wire [     LANES-1:0] lane_over;
  reg  [     LANES-1:0] sat_s27;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [LEAVES*PART_W-1:0] leaf_re;
      wire [LEAVES*PART_W-1:0] leaf_im;

      // TERM SLICES, STAGES 19 TO 23
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        localparam integer FIRST = slice * TMO_SLICE_TERMS;
        localparam integer LEFT = TERMS - FIRST;
        localparam integer COUNT = (LEFT < TMO_SLICE_TERMS) ? LEFT : TMO_SLICE_TERMS;

        tmo_cnv_slice #(
            .TERMS  (COUNT),
            .SLOT_W (SLOT_W),
            .CSLOT_W(CSLOT_W),
            .SUM_W  (PART_W)
        ) u_slice (
            .clk            (clk),
            .bfg_terms_s18  (bfg_terms_s18[(lane*TMO_TERMS_MAX+FIRST)*SLOT_W+:COUNT*SLOT_W]),
            .cnv_coef_s18   (coef_s18[(lane*TERMS+FIRST)*CSLOT_W+:COUNT*CSLOT_W]),
            .cnv_part_re_s23(leaf_re[slice*PART_W+:PART_W]),
            .cnv_part_im_s23(leaf_im[slice*PART_W+:PART_W])
        );
      end

      // IDENTITY TERM
      wire [S_W-1:0] id_re = data_s23[lane*TMO_CPLX_W+:S_W];
      wire [S_W-1:0] id_im = data_s23[lane*TMO_CPLX_W+S_W+:S_W];

      assign leaf_re[SLICES*PART_W+:PART_W] = {
        {(PART_W - ID_W) {id_re[S_W-1]}}, id_re, {TMO_ID_SHL{1'b0}}
      };
      assign leaf_im[SLICES*PART_W+:PART_W] = {
        {(PART_W - ID_W) {id_im[S_W-1]}}, id_im, {TMO_ID_SHL{1'b0}}
      };

      // CROSS-SLICE TREE, STAGES 24 TO 26
      wire [ACC_W-1:0] acc_re_s26;
      wire [ACC_W-1:0] acc_im_s26;

      tmo_cnv_tree #(
          .LEAVES(LEAVES),
          .IN_W  (PART_W),
          .OUT_W (ACC_W)
      ) u_tree_re (
          .clk     (clk),
          .cnv_leaf(leaf_re),
          .cnv_sum (acc_re_s26)
      );

      tmo_cnv_tree #(
          .LEAVES(LEAVES),
          .IN_W  (PART_W),
          .OUT_W (ACC_W)
      ) u_tree_im (
          .clk     (clk),
          .cnv_leaf(leaf_im),
          .cnv_sum (acc_im_s26)
      );

      // STAGE 27 ROUNDING
      // Round half to even, then saturate to S16. The increment is the only
      // carry chain, and the saturation test reads its top bits.
      wire [1:0] part_over;

      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [ACC_W-1:0] acc = (part == 0) ? acc_re_s26 : acc_im_s26;
        wire [QUOT_W-1:0] quot = acc[ACC_W-1:TMO_ACC_SHR];
        wire rem_half = acc[TMO_ACC_SHR-1];
        wire rem_rest = |acc[TMO_ACC_SHR-2:0];
        wire round_up = rem_half & (rem_rest | quot[0]);
        wire [QUOT_W:0] rounded = {quot[QUOT_W-1], quot} + {{QUOT_W{1'b0}}, round_up};
        wire [QUOT_W-S_W+1:0] top = rounded[QUOT_W:S_W-1];
        wire over = (|top) & ~(&top);
        wire [S_W-1:0] limit = {rounded[QUOT_W], {(S_W - 1) {~rounded[QUOT_W]}}};

        reg [S_W-1:0] sample_s27;

        always @(posedge clk) begin
          sample_s27 <= over ? limit : rounded[S_W-1:0];
        end

        assign data_s27[lane*TMO_CPLX_W+part*S_W+:S_W] = sample_s27;
        assign part_over[part] = over;
      end

      assign lane_over[lane] = |part_over;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_s27 <= {LANES{1'b0}};
    end else begin
      sat_s27 <= {LANES{valid_s26}} & lane_over;
    end
  end

  assign cnv_data_s27 = data_s27;
  assign cnv_sat_s27  = sat_s27;

endmodule
