// Write-back: coefficient reads, leaky candidate, norm check and writes to the other bank.
module tmo_lms_wb #(
    parameter integer CROSS_EN = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    // control
    input  wire        wb_start,
    input  wire        wb_abort,
    input  wire        wb_bank,           // bank of the block, read here
    input  wire [ 4:0] wb_leak,           // LEAK_SHIFT as written
    input  wire [31:0] wb_norm_bound,
    output wire        wb_done,
    output wire        wb_halt_norm,
    output wire        wb_halt_lock,
    output wire        wb_csat,
    output wire        wb_norm_valid,
    output wire [31:0] wb_norm,
    // coefficient change
    output wire        lms_dc_start,
    input  wire        core_dc_valid,
    input  wire [ 5:0] core_dc_term,
    input  wire [56:0] core_dc_re,        // 8 fractional bits
    input  wire [56:0] core_dc_im,
    input  wire        core_dc_last,
    // banks
    input  wire [ 1:0] in_bank_lock,
    output wire        eng_cf_rd_req,
    output wire        eng_cf_rd_bank,
    output wire [ 5:0] eng_cf_rd_addr,
    input  wire        cnv_eng_rd_valid,
    input  wire [35:0] cnv_eng_rd_data,
    output wire        eng_cf_we,
    output wire        eng_cf_bank,
    output wire [ 5:0] eng_cf_addr,
    output wire [17:0] eng_cf_re,
    output wire [17:0] eng_cf_im
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  localparam integer TERMS = (CROSS_EN != 0) ? TMO_TERMS_MAX : TMO_ALIGNED;
  localparam integer ADDR_W = TMO_COEF_ADDR_W;
  localparam integer C_W = TMO_COEF_W;
  localparam integer PAIR_W = 2 * C_W;  // {im, re}
  localparam integer DC_W = TMO_ADP_WB_DC_W;
  localparam integer DC_FRAC = TMO_ADP_DC_FRAC;
  localparam integer DT_W = DC_W - DC_FRAC;  // dc >>> 8
  localparam integer DCS_W = C_W + 3;  // dc clamped, still saturates the sum alike
  localparam integer T_W = C_W + 1;  // c plus the rounding constant
  localparam integer U_W = C_W + 1;  // c less its leak
  localparam integer V_W = DCS_W + 1;  // candidate before saturation
  localparam integer SQ_W = 2 * C_W - 1;  // square of an S18 value, at most 2^34
  localparam integer SQ_SPLIT = 24;  // low part of each square
  localparam integer SQ_HI_W = SQ_W - SQ_SPLIT;
  localparam integer ACC_LO_W = 31;  // 94 low parts
  localparam integer ACC_HI_W = 17;  // 94 high parts
  localparam integer NORM_W = 32;
  localparam integer NORM_SHR = TMO_ADP_NORM_SHR;
  localparam integer LEAK_W = TMO_ADP_LEAK_W;
  localparam [LEAK_W-1:0] LEAK_MIN = TMO_ADP_LEAK_MIN[LEAK_W-1:0];
  localparam [LEAK_W-1:0] LEAK_OFF = C_W[LEAK_W-1:0];  // from here the leak rounds to zero
  localparam [ADDR_W-1:0] LAST_TERM = TERMS[ADDR_W-1:0] - 1'b1;

  // Write-back steps
  localparam integer WB_W = 3;
  localparam [WB_W-1:0] WB_IDLE = 3'd0;
  localparam [WB_W-1:0] WB_READ = 3'd1;
  localparam [WB_W-1:0] WB_DC = 3'd2;
  localparam [WB_W-1:0] WB_SUM = 3'd3;
  localparam [WB_W-1:0] WB_CMP = 3'd4;
  localparam [WB_W-1:0] WB_LOCK = 3'd5;
  localparam [WB_W-1:0] WB_WRITE = 3'd6;

  reg [WB_W-1:0] wb_q;
  reg bank_q;
  reg [LEAK_W-1:0] leak_shift_q;
  reg [C_W-1:0] leak_rnd_q;
  reg leak_off_q;

  wire [LEAK_W-1:0] leak_used = (wb_leak < LEAK_MIN) ? LEAK_MIN : wb_leak;
  wire [LEAK_W-1:0] leak_half = leak_used - 1'b1;
  wire [C_W-1:0] leak_rnd = {{(C_W - 1) {1'b0}}, 1'b1} << leak_half;
  wire other_locked = bank_q ? in_bank_lock[0] : in_bank_lock[1];

  // TERM STORE
  // Holds c as read, and each candidate replaces its own c once formed.
  reg [TERMS*PAIR_W-1:0] store;
  reg [PAIR_W-1:0] store_dc;
  reg [PAIR_W-1:0] store_out;
  reg [ADDR_W-1:0] wr_addr_q;
  integer pick;

  wire [ADDR_W-1:0] wr_next = wr_addr_q + 1'b1;
  wire [ADDR_W-1:0] out_addr = (wb_q == WB_LOCK) ? {ADDR_W{1'b0}} : wr_next;

  always @* begin
    store_dc  = {PAIR_W{1'b0}};
    store_out = {PAIR_W{1'b0}};
    for (pick = 0; pick < TERMS; pick = pick + 1) begin
      if (core_dc_term == pick[ADDR_W-1:0]) begin
        store_dc = store[pick*PAIR_W+:PAIR_W];
      end
      if (out_addr == pick[ADDR_W-1:0]) begin
        store_out = store[pick*PAIR_W+:PAIR_W];
      end
    end
  end

  // READS
  reg rd_req_q;
  reg rd_wait_q;
  reg [ADDR_W-1:0] rd_addr_q;
  reg dc_start_q;

  wire rd_back = (wb_q == WB_READ) & rd_wait_q & cnv_eng_rd_valid;
  wire rd_last = rd_addr_q == LAST_TERM;

  // CANDIDATE PIPELINE
  reg p1_valid;
  reg p1_last;
  reg [ADDR_W-1:0] p1_term;
  reg [PAIR_W-1:0] p1_c;
  reg [2*DCS_W-1:0] p1_dc;
  reg [1:0] p1_rb;  // bit 7 of dc, {im, re}
  reg p2_valid;
  reg p2_last;
  reg [ADDR_W-1:0] p2_term;
  reg [PAIR_W-1:0] p2_c;
  reg [2*T_W-1:0] p2_t;
  reg [2*DCS_W-1:0] p2_dc;
  reg [1:0] p2_rb;
  reg p3_valid;
  reg p3_last;
  reg [ADDR_W-1:0] p3_term;
  reg [2*U_W-1:0] p3_u;
  reg [2*DCS_W-1:0] p3_dc;
  reg [1:0] p3_rb;
  reg p4_valid;
  reg p4_last;
  reg [ADDR_W-1:0] p4_term;
  reg [2*V_W-1:0] p4_v;
  reg p5_valid;
  reg p5_last;
  reg [PAIR_W-1:0] p5_cand;
  reg p6_valid;
  reg p6_last;
  reg [2*SQ_W-1:0] p6_sq;

  wire take_dc = (wb_q == WB_DC) & core_dc_valid & ~wb_abort;

  // rnd_s(dc, 8) is taken as dc >>> 8, clamped to S21, with bit 7 of dc added as a carry in
  // stage 4. Any value outside S21 saturates the candidate either way, because c less its
  // leak stays inside S19, and the carry cannot turn a clamped value back.
  function [DCS_W-1:0] clamp_dc;
    input [DT_W-1:0] value;
    reg fits;
    begin
      fits = (value[DT_W-1:DCS_W-1] == {(DT_W - DCS_W + 1) {1'b0}}) |
          (value[DT_W-1:DCS_W-1] == {(DT_W - DCS_W + 1) {1'b1}});
      if (fits) begin
        clamp_dc = value[DCS_W-1:0];
      end else begin
        clamp_dc = {value[DT_W-1], {(DCS_W - 1) {~value[DT_W-1]}}};
      end
    end
  endfunction

  function [C_W-1:0] sat_coef;
    input [V_W-1:0] value;
    reg fits;
    begin
      fits = (value[V_W-1:C_W-1] == {(V_W - C_W + 1) {1'b0}}) |
          (value[V_W-1:C_W-1] == {(V_W - C_W + 1) {1'b1}});
      if (fits) begin
        sat_coef = value[C_W-1:0];
      end else begin
        sat_coef = {value[V_W-1], {(C_W - 1) {~value[V_W-1]}}};
      end
    end
  endfunction


  // STAGE 2, ROUNDING CONSTANT
  wire signed [T_W-1:0] c_re_wide = {p1_c[C_W-1], p1_c[C_W-1:0]};
  wire signed [T_W-1:0] c_im_wide = {p1_c[PAIR_W-1], p1_c[PAIR_W-1:C_W]};
  wire signed [T_W-1:0] rnd_wide = {1'b0, leak_rnd_q};
  wire signed [T_W-1:0] t_re = c_re_wide + rnd_wide;
  wire signed [T_W-1:0] t_im = c_im_wide + rnd_wide;

  // STAGE 3, LEAK
  wire signed [T_W-1:0] t_re_q = p2_t[T_W-1:0];
  wire signed [T_W-1:0] t_im_q = p2_t[2*T_W-1:T_W];
  wire signed [T_W-1:0] shr_re = t_re_q >>> leak_shift_q;
  wire signed [T_W-1:0] shr_im = t_im_q >>> leak_shift_q;
  wire signed [T_W-1:0] leak_re = leak_off_q ? {T_W{1'b0}} : shr_re;
  wire signed [T_W-1:0] leak_im = leak_off_q ? {T_W{1'b0}} : shr_im;
  wire signed [U_W-1:0] cc_re = {p2_c[C_W-1], p2_c[C_W-1:0]};
  wire signed [U_W-1:0] cc_im = {p2_c[PAIR_W-1], p2_c[PAIR_W-1:C_W]};
  wire signed [U_W-1:0] u_re = cc_re - leak_re;
  wire signed [U_W-1:0] u_im = cc_im - leak_im;

  // STAGE 4, CHANGE
  wire signed [V_W-1:0] uu_re = {{(V_W - U_W) {p3_u[U_W-1]}}, p3_u[U_W-1:0]};
  wire signed [V_W-1:0] uu_im = {{(V_W - U_W) {p3_u[2*U_W-1]}}, p3_u[2*U_W-1:U_W]};
  wire signed [V_W-1:0] dd_re = {p3_dc[DCS_W-1], p3_dc[DCS_W-1:0]};
  wire signed [V_W-1:0] dd_im = {p3_dc[2*DCS_W-1], p3_dc[2*DCS_W-1:DCS_W]};
  wire signed [V_W-1:0] v_re = uu_re + dd_re + {{(V_W - 1) {1'b0}}, p3_rb[0]};
  wire signed [V_W-1:0] v_im = uu_im + dd_im + {{(V_W - 1) {1'b0}}, p3_rb[1]};

  // STAGE 5, SATURATION
  wire [V_W-1:0] v_re_q = p4_v[V_W-1:0];
  wire [V_W-1:0] v_im_q = p4_v[2*V_W-1:V_W];
  wire [PAIR_W-1:0] cand = {sat_coef(v_im_q), sat_coef(v_re_q)};
  wire re_fits = (v_re_q[V_W-1:C_W-1] == {(V_W - C_W + 1) {1'b0}}) |
      (v_re_q[V_W-1:C_W-1] == {(V_W - C_W + 1) {1'b1}});
  wire im_fits = (v_im_q[V_W-1:C_W-1] == {(V_W - C_W + 1) {1'b0}}) |
      (v_im_q[V_W-1:C_W-1] == {(V_W - C_W + 1) {1'b1}});
  wire cand_sat = p4_valid & ~(re_fits & im_fits);

  // STAGE 6, SQUARES
  wire signed [C_W-1:0] cand_re = p5_cand[C_W-1:0];
  wire signed [C_W-1:0] cand_im = p5_cand[PAIR_W-1:C_W];
  wire signed [2*C_W-1:0] sq_re_full = cand_re * cand_re;
  wire signed [2*C_W-1:0] sq_im_full = cand_im * cand_im;

  // STAGE 7, NORM SUMS
  // Each square is split at bit 24 and both halves are summed apart, so no
  // add is wider than 32 bits. The halves are joined once, after the last term.
  reg [ACC_LO_W-1:0] acc_lo;
  reg [ACC_HI_W-1:0] acc_hi;

  wire [SQ_W-1:0] sq_re = p6_sq[SQ_W-1:0];
  wire [SQ_W-1:0] sq_im = p6_sq[2*SQ_W-1:SQ_W];
  wire [ACC_LO_W-1:0] lo_re = {{(ACC_LO_W - SQ_SPLIT) {1'b0}}, sq_re[SQ_SPLIT-1:0]};
  wire [ACC_LO_W-1:0] lo_im = {{(ACC_LO_W - SQ_SPLIT) {1'b0}}, sq_im[SQ_SPLIT-1:0]};
  wire [ACC_HI_W-1:0] hi_re = {{(ACC_HI_W - SQ_HI_W) {1'b0}}, sq_re[SQ_W-1:SQ_SPLIT]};
  wire [ACC_HI_W-1:0] hi_im = {{(ACC_HI_W - SQ_HI_W) {1'b0}}, sq_im[SQ_W-1:SQ_SPLIT]};

  // JOIN AND COMPARE
  wire [ACC_HI_W-1:0] lo_carry = {
    {(ACC_HI_W + SQ_SPLIT - ACC_LO_W) {1'b0}}, acc_lo[ACC_LO_W-1:SQ_SPLIT]
  };
  wire [ACC_HI_W-1:0] join_hi = acc_hi + lo_carry;
  wire [NORM_W-1:0] norm_sum = {join_hi, acc_lo[SQ_SPLIT-1:NORM_SHR]};
  reg [NORM_W-1:0] norm_q;

  wire norm_over = norm_q > wb_norm_bound;

  // STEPS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_q         <= WB_IDLE;
      bank_q       <= 1'b0;
      leak_shift_q <= LEAK_MIN;
      leak_rnd_q   <= {C_W{1'b0}};
      leak_off_q   <= 1'b0;
      rd_req_q     <= 1'b0;
      rd_wait_q    <= 1'b0;
      rd_addr_q    <= {ADDR_W{1'b0}};
      dc_start_q   <= 1'b0;
      wr_addr_q    <= {ADDR_W{1'b0}};
      norm_q       <= {NORM_W{1'b0}};
    end else if (wb_abort) begin
      wb_q       <= WB_IDLE;
      rd_req_q   <= 1'b0;
      rd_wait_q  <= 1'b0;
      dc_start_q <= 1'b0;
    end else begin
      rd_req_q   <= 1'b0;
      dc_start_q <= 1'b0;
      if (rd_req_q) begin
        rd_wait_q <= 1'b1;
      end else if (cnv_eng_rd_valid) begin
        rd_wait_q <= 1'b0;
      end

      case (wb_q)
        WB_IDLE: begin
          if (wb_start) begin
            wb_q         <= WB_READ;
            bank_q       <= wb_bank;
            leak_shift_q <= leak_used;
            leak_off_q   <= leak_used >= LEAK_OFF;
            leak_rnd_q   <= leak_rnd;
            rd_req_q     <= 1'b1;
            rd_addr_q    <= {ADDR_W{1'b0}};
          end
        end
        WB_READ: begin
          if (rd_back) begin
            if (rd_last) begin
              wb_q       <= WB_DC;
              dc_start_q <= 1'b1;
            end else begin
              rd_addr_q <= rd_addr_q + 1'b1;
              rd_req_q  <= 1'b1;
            end
          end
        end
        WB_DC: begin
          if (p6_valid & p6_last) begin
            wb_q <= WB_SUM;
          end
        end
        WB_SUM: begin
          wb_q   <= WB_CMP;
          norm_q <= norm_sum;
        end
        WB_CMP: begin
          wb_q <= norm_over ? WB_IDLE : WB_LOCK;
        end
        WB_LOCK: begin
          wb_q      <= other_locked ? WB_IDLE : WB_WRITE;
          wr_addr_q <= {ADDR_W{1'b0}};
        end
        WB_WRITE: begin
          if (other_locked | (wr_addr_q == LAST_TERM)) begin
            wb_q <= WB_IDLE;
          end else begin
            wr_addr_q <= wr_next;
          end
        end
        default: begin
          wb_q <= WB_IDLE;
        end
      endcase
    end
  end

  // STORE WRITES
  genvar slot;
  generate
    for (slot = 0; slot < TERMS; slot = slot + 1) begin : g_store
      localparam [ADDR_W-1:0] SLOT = slot[ADDR_W-1:0];

      always @(posedge clk) begin
        if (rd_back & (rd_addr_q == SLOT)) begin
          store[slot*PAIR_W+:PAIR_W] <= cnv_eng_rd_data;
        end else if (p4_valid & (p4_term == SLOT)) begin
          store[slot*PAIR_W+:PAIR_W] <= cand;
        end
      end
    end
  endgenerate

  // PIPELINE VALIDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      p4_valid <= 1'b0;
      p5_valid <= 1'b0;
      p6_valid <= 1'b0;
      p1_last  <= 1'b0;
      p2_last  <= 1'b0;
      p3_last  <= 1'b0;
      p4_last  <= 1'b0;
      p5_last  <= 1'b0;
      p6_last  <= 1'b0;
      acc_lo   <= {ACC_LO_W{1'b0}};
      acc_hi   <= {ACC_HI_W{1'b0}};
    end else begin
      p1_valid <= take_dc;
      p2_valid <= p1_valid & ~wb_abort;
      p3_valid <= p2_valid & ~wb_abort;
      p4_valid <= p3_valid & ~wb_abort;
      p5_valid <= p4_valid & ~wb_abort;
      p6_valid <= p5_valid & ~wb_abort;
      p1_last  <= take_dc & core_dc_last;
      p2_last  <= p1_last;
      p3_last  <= p2_last;
      p4_last  <= p3_last;
      p5_last  <= p4_last;
      p6_last  <= p5_last;
      if (wb_start) begin
        acc_lo <= {ACC_LO_W{1'b0}};
        acc_hi <= {ACC_HI_W{1'b0}};
      end else if (p6_valid) begin
        acc_lo <= acc_lo + lo_re + lo_im;
        acc_hi <= acc_hi + hi_re + hi_im;
      end
    end
  end

  // PIPELINE DATA
  always @(posedge clk) begin
    p1_term <= core_dc_term;
    p1_c    <= store_dc;
    p1_dc   <= {clamp_dc(core_dc_im[DC_W-1:DC_FRAC]), clamp_dc(core_dc_re[DC_W-1:DC_FRAC])};
    p1_rb   <= {core_dc_im[DC_FRAC-1], core_dc_re[DC_FRAC-1]};
    p2_term <= p1_term;
    p2_c    <= p1_c;
    p2_t    <= {t_im, t_re};
    p2_dc   <= p1_dc;
    p2_rb   <= p1_rb;
    p3_term <= p2_term;
    p3_u    <= {u_im, u_re};
    p3_dc   <= p2_dc;
    p3_rb   <= p2_rb;
    p4_term <= p3_term;
    p4_v    <= {v_im, v_re};
    p5_cand <= cand;
    p6_sq   <= {sq_im_full[SQ_W-1:0], sq_re_full[SQ_W-1:0]};
  end

  // WRITES
  reg we_q;
  reg [PAIR_W-1:0] out_q;

  wire write_go = (wb_q == WB_LOCK) & ~other_locked & ~wb_abort;
  wire write_more = (wb_q == WB_WRITE) & ~other_locked & (wr_addr_q != LAST_TERM) & ~wb_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_q  <= 1'b0;
      out_q <= {PAIR_W{1'b0}};
    end else begin
      we_q <= write_go | write_more;
      if (write_go | write_more) begin
        out_q <= store_out;
      end
    end
  end

  // Only bit 7 of the fraction of dc is read.
  wire unused_fraction = ^{core_dc_re[DC_FRAC-2:0], core_dc_im[DC_FRAC-2:0]};

  // A square is never negative, so its sign bit is dropped.
  wire unused_sign = sq_re_full[2*C_W-1] ^ sq_im_full[2*C_W-1];

  // OUTPUTS
  assign wb_done        = (wb_q == WB_WRITE) & ~other_locked & (wr_addr_q == LAST_TERM);
  assign wb_halt_norm   = (wb_q == WB_CMP) & norm_over;
  assign wb_halt_lock   = ((wb_q == WB_LOCK) | (wb_q == WB_WRITE)) & other_locked;
  assign wb_csat        = cand_sat;
  assign wb_norm_valid  = wb_q == WB_CMP;
  assign wb_norm        = norm_q;
  assign lms_dc_start   = dc_start_q;
  assign eng_cf_rd_req  = rd_req_q;
  assign eng_cf_rd_bank = bank_q;
  assign eng_cf_rd_addr = rd_addr_q;
  assign eng_cf_we      = we_q;
  assign eng_cf_bank    = ~bank_q;
  assign eng_cf_addr    = wr_addr_q;
  assign eng_cf_re      = out_q[C_W-1:0];
  assign eng_cf_im      = out_q[PAIR_W-1:C_W];

endmodule
