// Adaptation arithmetic: pre-pass, whitening, LMS passes and the coefficient change.
module tmo_lms_core #(
    parameter integer CROSS_EN = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    // block settings, held from lms_pre_start to the end of the block
    input  wire [23:0] lms_shift,           // SHIFT of the block's start beat
    input  wire [34:0] lms_step,            // STEP_SHIFT of orders 0 to 6, 5 bits each
    input  wire [ 2:0] lms_passes,          // main passes, 1 to 4
    input  wire        lms_abort,           // stop at once and return to idle
    // phases
    input  wire        lms_pre_start,
    output wire        core_pre_done,
    output wire [42:0] core_px,             // Px_U
    output wire [50:0] core_pe,             // Pe, Q4
    output wire [31:0] core_blk_err,        // BLK_ERR, U8.24
    input  wire        lms_whiten_start,
    output wire        core_whiten_done,
    output wire        core_whiten_reject,
    input  wire        lms_run_start,
    output wire        core_run_done,
    input  wire        lms_dc_start,
    output wire        core_dc_valid,       // terms in increasing order, at most one a clock
    output wire [ 5:0] core_dc_term,
    output wire [56:0] core_dc_re,
    output wire [56:0] core_dc_im,
    output wire        core_dc_last,
    output wire        core_vsat,           // a whitened value saturated in this block
    // error stream from tmo_aln
    output wire        lms_str_start,
    output wire        lms_str_ready,
    input  wire        aln_str_valid,
    input  wire [31:0] aln_str_x,
    input  wire [39:0] aln_str_e0,
    input  wire        aln_str_last,
    // divider
    output wire        lms_div_start,
    output wire [95:0] lms_div_num,
    output wire [47:0] lms_div_den,
    input  wire        div_done,
    input  wire [47:0] div_quo,
    input  wire        div_sat
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  localparam integer SAMPLES = TMO_ADP_USE_LEN + TMO_ADP_WARM;
  localparam integer COUNT_W = 12;
  localparam [COUNT_W-1:0] LAST_SAMPLE = SAMPLES[COUNT_W-1:0] - 1'b1;
  localparam integer MULS = 4 * TMO_ADP_MACS;
  localparam integer X_W = 18;
  localparam integer Y_W = 24;
  localparam integer P_W = 42;
  localparam integer CV_W = 2 * TMO_BASIS_W;
  localparam integer TAP0_W = TMO_K * CV_W;
  localparam integer CROSS_W = TMO_CROSS * CV_W;
  localparam integer BASIS_W = (CROSS_EN != 0) ? TAP0_W + CROSS_W : TAP0_W;
  localparam integer E_W = 2 * TMO_ADP_YQ_W;
  localparam integer BFG_LAT = TMO_ST_BSAT - TMO_ST_IN;
  localparam integer INFLIGHT = 4;  // samples taken in a main pass and not yet whitened
  localparam integer PRE_MULS = 62;
  localparam integer LDL_MULS = 9;
  localparam integer DC_MULS = 42;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PRE = 3'd1;
  localparam [2:0] ST_WHITEN = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_DC = 3'd4;

  // PHASES
  reg [2:0] state;
  reg [2:0] pass;
  reg pass_go;  // start the stream and the frames of a main pass
  reg run_clear;
  wire pre_done;
  wire ldl_done;
  wire ldl_reject;
  wire mac_pass_done;
  wire dc_valid;
  wire dc_last;
  wire [2:0] passes = (lms_passes == 3'd0) ? 3'd1
                    : (lms_passes > TMO_ADP_PASSES_MAX[2:0]) ? TMO_ADP_PASSES_MAX[2:0] : lms_passes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ST_IDLE;
      pass      <= 3'd0;
      pass_go   <= 1'b0;
      run_clear <= 1'b0;
    end else begin
      pass_go   <= 1'b0;
      run_clear <= 1'b0;
      if (lms_abort) begin
        state <= ST_IDLE;
      end else begin
        case (state)
          ST_IDLE: begin
            if (lms_pre_start) begin
              state <= ST_PRE;
            end else if (lms_whiten_start) begin
              state <= ST_WHITEN;
            end else if (lms_run_start) begin
              state     <= ST_RUN;
              pass      <= 3'd0;
              pass_go   <= 1'b1;
              run_clear <= 1'b1;
            end else if (lms_dc_start) begin
              state <= ST_DC;
            end
          end
          ST_PRE: begin
            if (pre_done) state <= ST_IDLE;
          end
          ST_WHITEN: begin
            if (ldl_done || ldl_reject) state <= ST_IDLE;
          end
          ST_RUN: begin
            if (mac_pass_done) begin
              if (pass + 1'b1 == passes) begin
                state <= ST_IDLE;
              end else begin
                pass    <= pass + 1'b1;
                pass_go <= 1'b1;
              end
            end
          end
          default: begin
            if (dc_valid && dc_last) state <= ST_IDLE;
          end
        endcase
      end
    end
  end

  wire               pre_go = (state == ST_IDLE) & lms_pre_start & ~lms_abort;
  wire               mode_pre = (state == ST_PRE);
  wire               mode_run = (state == ST_RUN);

  // STREAM
  // 3,076 samples a pass, the first four only filling the basis histories.
  reg                str_start_q;
  reg                str_on;
  reg  [COUNT_W-1:0] str_count;
  reg                str_warm;
  reg  [        2:0] inflight;
  wire               fifo_pop;

  assign lms_str_start = str_start_q;
  // Nothing is taken in the clock of the start pulse, so a stream that is still offering a
  // sample of an aborted pass cannot slip one in.
  assign lms_str_ready = str_on & ~str_start_q & (mode_pre | (inflight < INFLIGHT[2:0]));

  wire accept = lms_str_ready & aln_str_valid;
  wire accept_run = accept & mode_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_start_q <= 1'b0;
      str_on      <= 1'b0;
      str_count   <= {COUNT_W{1'b0}};
      str_warm    <= 1'b0;
      inflight    <= 3'd0;
    end else begin
      str_start_q <= 1'b0;
      if (lms_abort) begin
        str_on   <= 1'b0;
        inflight <= 3'd0;
      end else if (pre_go || pass_go) begin
        str_start_q <= 1'b1;
        str_on      <= 1'b1;
        str_count   <= {COUNT_W{1'b0}};
        str_warm    <= 1'b0;
        inflight    <= 3'd0;
      end else begin
        if (accept) begin
          str_count <= str_count + 1'b1;
          if (str_count == TMO_ADP_WARM[COUNT_W-1:0] - 1'b1) str_warm <= 1'b1;
          if (str_count == LAST_SAMPLE) str_on <= 1'b0;
        end
        inflight <= inflight + {2'b00, accept_run} - {2'b00, fifo_pop};
      end
    end
  end

  // STAGE 1
  reg                  valid_s1;
  reg                  use_s1;
  reg                  last_s1;
  reg [TMO_CPLX_W-1:0] x_s1;
  reg [       E_W-1:0] e0_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      use_s1   <= 1'b0;
      last_s1  <= 1'b0;
    end else begin
      valid_s1 <= accept & ~lms_abort;
      use_s1   <= accept & ~lms_abort & str_warm;
      last_s1  <= accept & ~lms_abort & (str_count == LAST_SAMPLE);
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      x_s1  <= aln_str_x;
      e0_s1 <= aln_str_e0;
    end
  end

  // ONE-LANE BASIS GENERATOR
  wire                                bfg_valid_s18;
  wire [              TMO_CPLX_W-1:0] bfg_data_s18;
  wire                                bfg_bank_s17;
  wire [TMO_TERMS_MAX*TMO_TERM_W-1:0] bfg_terms_s18;
  wire                                bfg_sat_s16;

  tmo_bfg #(
      .LANES   (1),
      .CROSS_EN(CROSS_EN)
  ) u_bfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_s1  (valid_s1),
      .in_data_s1   (x_s1),
      .in_bank_s1   (1'b0),
      .in_shift_s1  (lms_shift),
      .bfg_valid_s18(bfg_valid_s18),
      .bfg_data_s18 (bfg_data_s18),
      .bfg_bank_s17 (bfg_bank_s17),
      .bfg_terms_s18(bfg_terms_s18),
      .bfg_sat_s16  (bfg_sat_s16)
  );

  // Samples of this pass in the generator. A sample taken before an abort or the start of a
  // pass still comes out and is dropped.
  reg [BFG_LAT-1:0] own_pipe;
  reg [        2:0] out_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_pipe  <= {BFG_LAT{1'b0}};
      out_count <= 3'd0;
    end else if (lms_abort || pre_go || pass_go) begin
      own_pipe  <= {BFG_LAT{1'b0}};
      out_count <= 3'd0;
    end else begin
      own_pipe <= {own_pipe[BFG_LAT-2:0], valid_s1};
      if (own_pipe[BFG_LAT-1] && out_count != TMO_ADP_WARM[2:0]) out_count <= out_count + 1'b1;
    end
  end

  wire own_s18 = own_pipe[BFG_LAT-1];
  wire use_s18 = own_s18 & (out_count == TMO_ADP_WARM[2:0]);

  wire [TAP0_W-1:0] tap0_s18;
  wire [CROSS_W-1:0] cross_s18;

  genvar term;
  generate
    for (term = 0; term < TMO_K; term = term + 1) begin : g_tap0
      assign tap0_s18[term*CV_W+:CV_W] = bfg_terms_s18[term*TMO_TERM_W+:CV_W];
    end
    for (term = 0; term < TMO_CROSS; term = term + 1) begin : g_cross
      assign cross_s18[term*CV_W+:CV_W] = bfg_terms_s18[(TMO_ALIGNED+term)*TMO_TERM_W+:CV_W];
    end
  endgenerate

  // The generator's other outputs (later taps, data-side sums, bank and saturation) and the
  // cross basis of a build without cross terms go unread.
  wire unused_bfg = ^{
    bfg_valid_s18, bfg_data_s18, bfg_bank_s17, bfg_sat_s16, bfg_terms_s18, cross_s18
  };

  // QUEUES OF THE MAIN PASS
  wire [BASIS_W-1:0] basis_head;
  wire [E_W-1:0] e0_head;
  wire [2:0] basis_count;
  wire basis_empty;
  wire basis_full;
  wire e0_empty;
  wire e0_full;
  wire [2:0] e0_count;
  wire queue_clear = lms_abort | pass_go;

  wire [BASIS_W-1:0] basis_in;

  generate
    if (CROSS_EN != 0) begin : g_basis_cross
      assign basis_in = {cross_s18, tap0_s18};
    end else begin : g_basis
      assign basis_in = tap0_s18;
    end
  endgenerate

  tmo_lms_fifo #(
      .WIDTH(BASIS_W),
      .PTR_W(2)
  ) u_basis_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_clear(queue_clear),
      .fifo_push (own_s18 & mode_run),
      .fifo_wdata(basis_in),
      .fifo_pop  (fifo_pop),
      .fifo_head (basis_head),
      .fifo_empty(basis_empty),
      .fifo_full (basis_full),
      .fifo_count(basis_count)
  );

  tmo_lms_fifo #(
      .WIDTH(E_W),
      .PTR_W(2)
  ) u_e0_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_clear(queue_clear),
      .fifo_push (accept_run),
      .fifo_wdata(aln_str_e0),
      .fifo_pop  (fifo_pop),
      .fifo_head (e0_head),
      .fifo_empty(e0_empty),
      .fifo_full (e0_full),
      .fifo_count(e0_count)
  );

  wire [CROSS_W-1:0] basis_head_cross;

  generate
    if (CROSS_EN != 0) begin : g_head_cross
      assign basis_head_cross = basis_head[TAP0_W+:CROSS_W];
    end else begin : g_head
      assign basis_head_cross = {CROSS_W{1'b0}};
    end
  endgenerate

  // The flags only feed the bound checker.
  wire unused_queue = ^{basis_empty, basis_full, e0_empty, e0_full, e0_count};

  // MULTIPLIER ARRAY
  // Each phase drives its operands and holds them at zero otherwise, so they are ORed.
  wire [PRE_MULS*X_W-1:0] pre_mul_x;
  wire [PRE_MULS*Y_W-1:0] pre_mul_y;
  wire [LDL_MULS*X_W-1:0] ldl_mul_x;
  wire [LDL_MULS*Y_W-1:0] ldl_mul_y;
  wire [MULS*X_W-1:0] mac_mul_x;
  wire [MULS*Y_W-1:0] mac_mul_y;
  wire [DC_MULS*X_W-1:0] dc_mul_x;
  wire [DC_MULS*Y_W-1:0] dc_mul_y;
  wire [MULS*P_W-1:0] mul_prod;

  wire [MULS*X_W-1:0] mul_x = mac_mul_x
      | {{(MULS - PRE_MULS) * X_W{1'b0}}, pre_mul_x}
      | {{(MULS - LDL_MULS) * X_W{1'b0}}, ldl_mul_x}
      | {{(MULS - DC_MULS) * X_W{1'b0}}, dc_mul_x};
  wire [MULS*Y_W-1:0] mul_y = mac_mul_y
      | {{(MULS - PRE_MULS) * Y_W{1'b0}}, pre_mul_y}
      | {{(MULS - LDL_MULS) * Y_W{1'b0}}, ldl_mul_y}
      | {{(MULS - DC_MULS) * Y_W{1'b0}}, dc_mul_y};

  tmo_lms_mul #(
      .MULS(MULS)
  ) u_mul (
      .clk     (clk),
      .mul_x   (mul_x),
      .mul_y   (mul_y),
      .mul_prod(mul_prod)
  );

  // PRE-PASS
  wire                                     pre_div_start;
  wire [                             95:0] pre_div_num;
  wire [                             47:0] pre_div_den;
  wire [TMO_ADP_MOMENTS*TMO_ADP_MOM_W-1:0] pre_sums;

  tmo_lms_pre u_pre (
      .clk          (clk),
      .rst_n        (rst_n),
      .pre_start    (pre_go),
      .pre_abort    (lms_abort),
      .pre_use_s1   (use_s1 & mode_pre),
      .pre_last_s1  (last_s1 & mode_pre),
      .pre_x_s1     (x_s1),
      .pre_e0_s1    (e0_s1),
      .pre_use_s18  (use_s18 & mode_pre),
      .pre_basis_s18(tap0_s18),
      .pre_mul_x    (pre_mul_x),
      .pre_mul_y    (pre_mul_y),
      .mul_prod     (mul_prod[PRE_MULS*P_W-1:0]),
      .pre_div_start(pre_div_start),
      .pre_div_num  (pre_div_num),
      .pre_div_den  (pre_div_den),
      .div_done     (div_done),
      .div_quo      (div_quo),
      .div_sat      (div_sat),
      .pre_px       (core_px),
      .pre_pe       (core_pe),
      .pre_sums     (pre_sums),
      .pre_blk_err  (core_blk_err),
      .pre_done     (pre_done)
  );

  // WHITENING
  wire             ldl_div_start;
  wire [     95:0] ldl_div_num;
  wire [     47:0] ldl_div_den;
  wire [21*24-1:0] ldl_wt;
  wire [  7*6-1:0] ldl_g;
  wire [ 3*24-1:0] ldl_wtc;
  wire [  3*6-1:0] ldl_gc;

  tmo_lms_ldl #(
      .CROSS_EN(CROSS_EN)
  ) u_ldl (
      .clk          (clk),
      .rst_n        (rst_n),
      .ldl_start    ((state == ST_IDLE) & lms_whiten_start & ~lms_pre_start & ~lms_abort),
      .ldl_abort    (lms_abort),
      .ldl_sums     (pre_sums),
      .ldl_mul_x    (ldl_mul_x),
      .ldl_mul_y    (ldl_mul_y),
      .mul_prod     (mul_prod[LDL_MULS*P_W-1:0]),
      .ldl_div_start(ldl_div_start),
      .ldl_div_num  (ldl_div_num),
      .ldl_div_den  (ldl_div_den),
      .div_done     (div_done),
      .div_quo      (div_quo),
      .div_sat      (div_sat),
      .ldl_done     (ldl_done),
      .ldl_reject   (ldl_reject),
      .ldl_wt       (ldl_wt),
      .ldl_g        (ldl_g),
      .ldl_wtc      (ldl_wtc),
      .ldl_gc       (ldl_gc)
  );

  assign core_pre_done = pre_done;
  assign core_whiten_done = ldl_done;
  assign core_whiten_reject = ldl_reject;

  // DIVIDER
  assign lms_div_start = pre_div_start | ldl_div_start;
  assign lms_div_num = ({96{pre_div_start}} & pre_div_num) | ({96{ldl_div_start}} & ldl_div_num);
  assign lms_div_den = ({48{pre_div_start}} & pre_div_den) | ({48{ldl_div_start}} & ldl_div_den);

  // MAIN PASSES
  wire [TMO_TERMS_MAX*80-1:0] mac_state;
  wire                        mac_vsat;
  reg                         run_done;

  tmo_lms_mac #(
      .CROSS_EN(CROSS_EN)
  ) u_mac (
      .clk           (clk),
      .rst_n         (rst_n),
      .mac_clear     (run_clear),
      .mac_pass_start(pass_go),
      .mac_abort     (lms_abort),
      .mac_step      (lms_step),
      .mac_wt        (ldl_wt),
      .mac_g         (ldl_g),
      .mac_wtc       (ldl_wtc),
      .mac_gc        (ldl_gc),
      .mac_fifo_count(basis_count),
      .mac_fifo_b    (basis_head[0+:TAP0_W]),
      .mac_fifo_bc   (basis_head_cross),
      .mac_fifo_e0   (e0_head),
      .mac_fifo_pop  (fifo_pop),
      .mac_mul_x     (mac_mul_x),
      .mac_mul_y     (mac_mul_y),
      .mul_prod      (mul_prod),
      .mac_pass_done (mac_pass_done),
      .mac_state     (mac_state),
      .mac_vsat      (mac_vsat)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_done <= 1'b0;
    end else begin
      run_done <= mode_run & mac_pass_done & (pass + 1'b1 == passes) & ~lms_abort;
    end
  end

  assign core_run_done = run_done;
  assign core_vsat     = mac_vsat;

  // COEFFICIENT CHANGE
  tmo_lms_dc #(
      .CROSS_EN(CROSS_EN)
  ) u_dc (
      .clk(clk),
      .rst_n(rst_n),
      .dc_start ((state == ST_IDLE) & lms_dc_start & ~lms_pre_start & ~lms_whiten_start
                 & ~lms_run_start & ~lms_abort),
      .dc_abort(lms_abort),
      .dc_state(mac_state),
      .dc_wt(ldl_wt),
      .dc_g(ldl_g),
      .dc_wtc(ldl_wtc),
      .dc_gc(ldl_gc),
      .dc_mul_x(dc_mul_x),
      .dc_mul_y(dc_mul_y),
      .mul_prod(mul_prod[DC_MULS*P_W-1:0]),
      .dc_valid(dc_valid),
      .dc_term(core_dc_term),
      .dc_re(core_dc_re),
      .dc_im(core_dc_im),
      .dc_last(dc_last)
  );

  assign core_dc_valid = dc_valid;
  assign core_dc_last  = dc_valid & dc_last;

  // The stream's last flag is checked against the count by the bound checker.
  wire unused_last = aln_str_last;

endmodule
