// Error stream: observation scaled by Ginv, error against the reference, and the output FIFO.
module tmo_aln_err (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         aln_clear,
    // products w * conj(Gc) of the high (group 0) and low (group 1) Ginv parts
    input  wire         corr_str_valid_c9,
    input  wire         corr_str_last_c9,
    input  wire [255:0] corr_str_prod_c9,
    input  wire [ 31:0] corr_str_ref_c9,
    // reads in flight
    input  wire         err_issue,
    output wire         err_credit,
    output wire         err_done,
    // stream to tmo_lms
    input  wire         lms_str_ready,
    output wire         aln_str_valid,
    output wire [ 31:0] aln_str_x,
    output wire [ 39:0] aln_str_e0,
    output wire         aln_str_last
);

  `include "tmo_adp_defs.vh"

  localparam integer STR_W = 32;
  localparam integer G_LO_W = 12;
  localparam integer SHR = TMO_ADP_GINV_FRAC;  // 18
  localparam integer HA_W = STR_W - (SHR - G_LO_W);  // high part of a shifted product, S26
  localparam integer HB_W = STR_W - SHR;  // high part of a low product, S14
  localparam integer LA_W = SHR - G_LO_W;  // low bits of a shifted product
  localparam integer HS_W = HA_W + 2;
  localparam integer LS_W = SHR + 3;
  localparam integer Y_W = TMO_ADP_YQ_W;
  localparam integer S_W = 16;
  localparam integer CPLX_W = 2 * S_W;
  localparam integer DEPTH = 16;
  localparam integer PTR_W = 4;
  localparam integer CNT_W = PTR_W + 1;
  localparam integer ENTRY_W = 1 + 2 * Y_W + CPLX_W;
  localparam [CNT_W-1:0] ONE = 1;
  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];
  // rounding half of the >>> 18, plus the ones of ~p + 1 in the imaginary part
  localparam [LS_W-1:0] HALF = 1 << (SHR - 1);
  localparam [LS_W-1:0] HALF_IM = HALF + (1 << G_LO_W) + 1;

  // TAGS
  reg [2:0] valid_pipe;  // stages 10 to 12
  reg [2:0] last_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 3'b000;
      last_pipe  <= 3'b000;
    end else if (aln_clear) begin
      valid_pipe <= 3'b000;
      last_pipe  <= 3'b000;
    end else begin
      valid_pipe <= {valid_pipe[1:0], corr_str_valid_c9};
      last_pipe  <= {last_pipe[1:0], corr_str_valid_c9 & corr_str_last_c9};
    end
  end

  reg [3*CPLX_W-1:0] ref_pipe;  // stages 10 to 12

  always @(posedge clk) begin
    ref_pipe <= {ref_pipe[2*CPLX_W-1:0], corr_str_ref_c9};
  end

  // PRODUCT TERMS
  // yi * Ginv = ((group 0) << 12) + group 1. Each term splits into bits
  // below 2^18, which only give a carry, and a signed part above. A
  // subtracted product is added as ~p, with its +1 in the constant.
  wire [  STR_W-1:0] rr_hi = corr_str_prod_c9[0*STR_W+:STR_W];
  wire [  STR_W-1:0] ii_hi = corr_str_prod_c9[1*STR_W+:STR_W];
  wire [  STR_W-1:0] ir_hi = corr_str_prod_c9[2*STR_W+:STR_W];
  wire [  STR_W-1:0] ri_hi = ~corr_str_prod_c9[3*STR_W+:STR_W];
  wire [  STR_W-1:0] rr_lo = corr_str_prod_c9[4*STR_W+:STR_W];
  wire [  STR_W-1:0] ii_lo = corr_str_prod_c9[5*STR_W+:STR_W];
  wire [  STR_W-1:0] ir_lo = corr_str_prod_c9[6*STR_W+:STR_W];
  wire [  STR_W-1:0] ri_lo = ~corr_str_prod_c9[7*STR_W+:STR_W];

  wire [2*STR_W-1:0] term_a_re = {ii_hi, rr_hi};
  wire [2*STR_W-1:0] term_a_im = {ri_hi, ir_hi};
  wire [2*STR_W-1:0] term_b_re = {ii_lo, rr_lo};
  wire [2*STR_W-1:0] term_b_im = {ri_lo, ir_lo};

  wire [  2*Y_W-1:0] e0_c12;
  wire [ CPLX_W-1:0] ref_c12 = ref_pipe[2*CPLX_W+:CPLX_W];

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire [2*STR_W-1:0] term_a = (part == 0) ? term_a_re : term_a_im;
      wire [2*STR_W-1:0] term_b = (part == 0) ? term_b_re : term_b_im;
      wire [LS_W-1:0] half = (part == 0) ? HALF : HALF_IM;
      wire [STR_W-1:0] a0 = term_a[0+:STR_W];
      wire [STR_W-1:0] a1 = term_a[STR_W+:STR_W];
      wire [STR_W-1:0] b0 = term_b[0+:STR_W];
      wire [STR_W-1:0] b1 = term_b[STR_W+:STR_W];

      // STAGE 10 PAIRS
      wire [LA_W:0] a_low_sum = {1'b0, a0[LA_W-1:0]} + {1'b0, a1[LA_W-1:0]};

      reg [HA_W:0] ha_c10;
      reg [HB_W:0] hb_c10;
      reg [LS_W-1:0] la_c10;
      reg [LS_W-1:0] lb_c10;

      always @(posedge clk) begin
        ha_c10 <= {a0[STR_W-1], a0[STR_W-1:LA_W]} + {a1[STR_W-1], a1[STR_W-1:LA_W]};
        hb_c10 <= {b0[STR_W-1], b0[STR_W-1:SHR]} + {b1[STR_W-1], b1[STR_W-1:SHR]};
        la_c10 <= {{(LS_W - LA_W - 1) {1'b0}}, a_low_sum} << G_LO_W;
        lb_c10 <= {3'b000, b0[SHR-1:0]} + {3'b000, b1[SHR-1:0]} + half;
      end

      // STAGE 11 HIGH AND LOW SUMS
      reg [HS_W-1:0] hs_c11;
      reg [LS_W-1:0] ls_c11;

      always @(posedge clk) begin
        hs_c11 <= {ha_c10[HA_W], ha_c10} + {{(HS_W - HB_W - 1) {hb_c10[HB_W]}}, hb_c10};
        ls_c11 <= la_c10 + lb_c10;
      end

      // STAGE 12 CARRY AND SATURATION
      wire [HS_W-1:0] total = hs_c11 + {{(HS_W - 3) {1'b0}}, ls_c11[LS_W-1:SHR]};
      wire [HS_W-Y_W:0] top = total[HS_W-1:Y_W-1];
      wire over = (|top) & ~(&top);
      wire [Y_W-1:0] limit = {total[HS_W-1], {(Y_W - 1) {~total[HS_W-1]}}};

      reg [Y_W-1:0] yn_c12;

      always @(posedge clk) begin
        yn_c12 <= over ? limit : total[Y_W-1:0];
      end

      // STAGE 13 ERROR
      wire [S_W-1:0] x = ref_c12[part*S_W+:S_W];
      wire [Y_W:0] diff = {{(Y_W - S_W - 1) {x[S_W-1]}}, x, 2'b00} - {yn_c12[Y_W-1], yn_c12};
      wire diff_over = diff[Y_W] ^ diff[Y_W-1];
      wire [Y_W-1:0] diff_limit = {diff[Y_W], {(Y_W - 1) {~diff[Y_W]}}};

      assign e0_c12[part*Y_W+:Y_W] = diff_over ? diff_limit : diff[Y_W-1:0];

      wire unused_low = ^{ls_c11[SHR-1:0]};
    end
  endgenerate

  // FIFO
  // A read is issued only while the reads in flight and the entries held
  // stay below the depth, so a write always finds room.
  reg  [DEPTH*ENTRY_W-1:0] fifo_mem;
  reg  [        PTR_W-1:0] wr_ptr;
  reg  [        PTR_W-1:0] rd_ptr;
  reg  [        CNT_W-1:0] held;
  reg  [        CNT_W-1:0] owed;  // reads issued and not yet taken by tmo_lms
  reg                      done;

  wire                     push = valid_pipe[2];
  wire                     pop = aln_str_valid & lms_str_ready;
  wire [      ENTRY_W-1:0] head = fifo_mem[rd_ptr*ENTRY_W+:ENTRY_W];

  always @(posedge clk) begin
    if (push) begin
      fifo_mem[wr_ptr*ENTRY_W+:ENTRY_W] <= {last_pipe[2], e0_c12, ref_c12};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      held   <= {CNT_W{1'b0}};
      owed   <= {CNT_W{1'b0}};
      done   <= 1'b0;
    end else if (aln_clear) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      held   <= {CNT_W{1'b0}};
      owed   <= {CNT_W{1'b0}};
      done   <= 1'b0;
    end else begin
      done <= pop & head[ENTRY_W-1];
      if (push) begin
        wr_ptr <= wr_ptr + ONE[PTR_W-1:0];
      end
      if (pop) begin
        rd_ptr <= rd_ptr + ONE[PTR_W-1:0];
      end
      if (push & ~pop) begin
        held <= held + ONE;
      end else if (pop & ~push) begin
        held <= held - ONE;
      end
      if (err_issue & ~pop) begin
        owed <= owed + ONE;
      end else if (pop & ~err_issue) begin
        owed <= owed - ONE;
      end
    end
  end

  assign err_credit    = owed < FULL;
  assign err_done      = done;
  assign aln_str_valid = held != {CNT_W{1'b0}};
  assign aln_str_x     = head[CPLX_W-1:0];
  assign aln_str_e0    = head[CPLX_W+:2*Y_W];
  assign aln_str_last  = head[ENTRY_W-1];

endmodule
