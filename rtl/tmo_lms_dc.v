// Coefficient change: the whitened state mapped back to the datapath basis, one term a clock.
module tmo_lms_dc #(
    parameter integer CROSS_EN = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             dc_start,
    input  wire             dc_abort,
    input  wire [47*80-1:0] dc_state,  // a, {im, re} per term, S40 each
    input  wire [21*24-1:0] dc_wt,
    input  wire [  7*6-1:0] dc_g,
    input  wire [ 3*24-1:0] dc_wtc,
    input  wire [  3*6-1:0] dc_gc,
    // multipliers 0 to 41
    output wire [42*18-1:0] dc_mul_x,
    output wire [42*24-1:0] dc_mul_y,
    input  wire [42*42-1:0] mul_prod,
    // terms in increasing order, 8 fractional bits
    output reg              dc_valid,
    output reg  [      5:0] dc_term,
    output reg  [     56:0] dc_re,
    output reg  [     56:0] dc_im,
    output reg              dc_last
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  localparam integer TERMS = (CROSS_EN != 0) ? TMO_TERMS_MAX : TMO_ALIGNED;
  localparam integer ORD = TMO_K;
  localparam integer A_W = TMO_ADP_A_W;
  localparam integer WT_W = TMO_ADP_WT_W;
  localparam integer G_W = 6;
  localparam integer X_W = 18;
  localparam integer Y_W = 24;
  localparam integer P_W = 42;
  localparam integer PASSES = TMO_ADP_WB_PASSES;
  localparam integer PIECE_W = TMO_ADP_WB_PIECE_W;
  localparam integer TOP_W = A_W - 2 * PIECE_W;  // signed top piece, a[39:34]
  localparam integer SLOT_MULS = 2 * PASSES;  // re and im, three pieces each
  localparam integer WORD_W = 32;  // every wide add is split here
  localparam integer Q_W = 2 * WORD_W;  // Wt * a plus the rounding constant
  localparam integer R_W = 55;  // after the shift of at least 9, (-2^23)(-2^39) included
  localparam integer LO_W = 27;
  localparam integer HI_W = R_W - LO_W;
  localparam integer DC_W = TMO_ADP_WB_DC_W;
  localparam [4:0] SHR = TMO_ADP_WB_SHR[4:0];
  localparam [5:0] LAST_TERM = TERMS[5:0] - 1'b1;
  localparam integer LAT = 8;  // issue to result
  localparam [WT_W-1:0] WT_ONE = 24'd65536;

  // SEQUENCE
  // Aligned term 7m + j sums orders k = j .. 6 of tap m, cross term 35 + 4(k'-1) + l sums
  // cross orders k = k' .. 3 of lag l.
  reg        busy;
  reg  [5:0] term;
  reg  [2:0] tap;
  reg  [2:0] col;  // j, or k' - 1
  reg  [1:0] lag;
  reg        on_cross;

  wire       last_term = (term == LAST_TERM);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      term <= 6'd0;
      tap <= 3'd0;
      col <= 3'd0;
      lag <= 2'd0;
      on_cross <= 1'b0;
    end else if (dc_abort) begin
      busy <= 1'b0;
    end else if (dc_start) begin
      busy <= 1'b1;
      term <= 6'd0;
      tap <= 3'd0;
      col <= 3'd0;
      lag <= 2'd0;
      on_cross <= 1'b0;
    end else if (busy) begin
      term <= term + 1'b1;
      if (last_term) busy <= 1'b0;
      if (!on_cross) begin
        if (col == ORD[2:0] - 1'b1) begin
          col <= 3'd0;
          if (tap == TMO_TAPS[2:0] - 1'b1) on_cross <= 1'b1;
          else tap <= tap + 1'b1;
        end else begin
          col <= col + 1'b1;
        end
      end else begin
        if (lag == TMO_CROSS_L[1:0] - 1'b1) begin
          lag <= 2'd0;
          col <= col + 1'b1;
        end else begin
          lag <= lag + 1'b1;
        end
      end
    end
  end

  // OPERANDS
  // Slot k takes Wt_kj and a of order k, with the three pieces of re and im on six multipliers.
  wire [  ORD-1:0] slot_on;
  wire [ORD*5-1:0] slot_shift;

  genvar slot;
  genvar part;
  genvar piece;
  generate
    for (slot = 0; slot < ORD; slot = slot + 1) begin : g_slot
      localparam integer FIRST = slot * (slot - 1) / 2;
      localparam [2:0] SLOT = slot;

      // aligned terms of the tap
      reg     [2*A_W-1:0] al_a;
      reg     [ WT_W-1:0] al_wt;
      integer             pick;

      always @* begin
        al_a  = {2 * A_W{1'b0}};
        al_wt = WT_ONE;
        for (pick = 0; pick < TMO_TAPS; pick = pick + 1) begin
          if (tap == pick[2:0]) begin
            al_a = dc_state[(ORD*pick+slot)*2*A_W+:2*A_W];
          end
        end
        for (pick = 0; pick < slot; pick = pick + 1) begin
          if (col == pick[2:0]) al_wt = dc_wt[(FIRST+pick)*WT_W+:WT_W];
        end
      end

      wire             al_on = busy & ~on_cross & (col <= SLOT);
      wire [      4:0] al_shift = SHR + dc_g[G_W*slot+:5];

      // cross terms of the lag, orders 1 to 3 in slots 1 to 3
      wire [2*A_W-1:0] cr_a;
      wire [ WT_W-1:0] cr_wt;
      wire             cr_on;
      wire [      4:0] cr_shift;

      if (CROSS_EN != 0 && slot >= 1 && slot <= TMO_CROSS_K) begin : g_cross
        localparam integer BASE = TMO_ALIGNED + TMO_CROSS_L * (slot - 1);
        localparam [2:0] LOCAL = slot - 1;
        reg     [2*A_W-1:0] lag_a;
        integer             lag_pick;

        always @* begin
          lag_a = {2 * A_W{1'b0}};
          for (lag_pick = 0; lag_pick < TMO_CROSS_L; lag_pick = lag_pick + 1) begin
            if (lag == lag_pick[1:0]) begin
              lag_a = dc_state[(BASE+lag_pick)*2*A_W+:2*A_W];
            end
          end
        end

        assign cr_a = lag_a;
        if (slot == 1) begin : g_order1
          assign cr_wt = WT_ONE;
        end else if (slot == 2) begin : g_order2
          assign cr_wt = (col == 3'd0) ? dc_wtc[0*WT_W+:WT_W] : WT_ONE;
        end else begin : g_order3
          assign cr_wt = (col == 3'd0) ? dc_wtc[1*WT_W+:WT_W]
                       : (col == 3'd1) ? dc_wtc[2*WT_W+:WT_W] : WT_ONE;
        end
        assign cr_on    = busy & on_cross & (col <= LOCAL);
        assign cr_shift = SHR + dc_gc[G_W*(slot-1)+:5];
      end else begin : g_no_cross
        assign cr_a     = {2 * A_W{1'b0}};
        assign cr_wt    = {WT_W{1'b0}};
        assign cr_on    = 1'b0;
        assign cr_shift = 5'd0;
      end

      wire [2*A_W-1:0] coef_a = on_cross ? cr_a : al_a;
      wire [ WT_W-1:0] coef_wt = on_cross ? cr_wt : al_wt;
      wire             active = al_on | cr_on;

      assign slot_on[slot] = active;
      assign slot_shift[slot*5+:5] = on_cross ? cr_shift : al_shift;

      // Pieces {0, a[16:0]}, {0, a[33:17]} and a[39:34] sign-extended, weights 1, 2^17, 2^34
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [A_W-1:0] a_part = coef_a[part*A_W+:A_W];
        wire [PASSES*X_W-1:0] pieces = {
          {{(X_W - TOP_W) {a_part[A_W-1]}}, a_part[A_W-1:2*PIECE_W]},
          {{(X_W - PIECE_W) {1'b0}}, a_part[PIECE_W+:PIECE_W]},
          {{(X_W - PIECE_W) {1'b0}}, a_part[0+:PIECE_W]}
        };
        for (piece = 0; piece < PASSES; piece = piece + 1) begin : g_piece
          localparam integer UNIT = SLOT_MULS * slot + PASSES * part + piece;
          assign dc_mul_x[UNIT*X_W+:X_W] = active ? pieces[piece*X_W+:X_W] : {X_W{1'b0}};
          assign dc_mul_y[UNIT*Y_W+:Y_W] = active ? coef_wt : {Y_W{1'b0}};
        end
      end
    end
  endgenerate

  // The sign bits of g go unread here, and without cross terms so do their inputs.
  wire                unused_inputs = ^{dc_state, dc_g, dc_gc, dc_wtc};

  // TAGS
  reg     [  LAT-1:0] valid_pipe;
  reg     [  LAT-1:0] last_pipe;
  reg     [      5:0] term_pipe                                        [1:LAT];
  reg     [  ORD-1:0] on_pipe                                          [  1:4];
  reg     [ORD*5-1:0] shift_pipe                                       [  1:4];
  integer             stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {LAT{1'b0}};
      last_pipe  <= {LAT{1'b0}};
    end else if (dc_abort) begin
      valid_pipe <= {LAT{1'b0}};
      last_pipe  <= {LAT{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[LAT-2:0], busy};
      last_pipe  <= {last_pipe[LAT-2:0], busy & last_term};
    end
  end

  always @(posedge clk) begin
    term_pipe[1]  <= term;
    on_pipe[1]    <= slot_on;
    shift_pipe[1] <= slot_shift;
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      on_pipe[stage]    <= on_pipe[stage-1];
      shift_pipe[stage] <= shift_pipe[stage-1];
    end
    for (stage = 2; stage <= LAT; stage = stage + 1) begin
      term_pipe[stage] <= term_pipe[stage-1];
    end
  end

  // ROUNDING CONSTANT
  // 2^(s-1) for the shift s = 22 + g of each slot, ready with the products.
  reg [ORD*WORD_W-1:0] half_p2;

  genvar half_slot;
  generate
    for (half_slot = 0; half_slot < ORD; half_slot = half_slot + 1) begin : g_half
      wire [WORD_W:0] one_hot = {{WORD_W{1'b0}}, 1'b1} << shift_pipe[1][half_slot*5+:5];

      always @(posedge clk) begin
        half_p2[half_slot*WORD_W+:WORD_W] <= one_hot[WORD_W:1];
      end

      wire unused_bit = one_hot[0];
    end
  endgenerate

  // J1 TO S: ONE PRODUCT
  // Wt * a + 2^(s-1) = pp0 + pp1 * 2^17 + pp2 * 2^34 + 2^(s-1), formed in two 32-bit halves,
  // then shifted right by s. The products of an idle slot are zero and round to zero.
  wire [2*ORD*R_W-1:0] rounded;

  genvar prod_idx;
  generate
    for (prod_idx = 0; prod_idx < 2 * ORD; prod_idx = prod_idx + 1) begin : g_prod
      localparam integer BASE = PASSES * prod_idx;
      localparam integer OWNER = prod_idx / 2;
      wire [P_W-1:0] pp0 = mul_prod[(BASE+0)*P_W+:P_W];
      wire [P_W-1:0] pp1 = mul_prod[(BASE+1)*P_W+:P_W];
      wire [P_W-1:0] pp2 = mul_prod[(BASE+2)*P_W+:P_W];
      wire [WORD_W-1:0] half = half_p2[OWNER*WORD_W+:WORD_W];

      // J1: LOW WORD
      // pp0 stays within S41, pp1 within S41 and pp2 within S30.
      wire [WORD_W+1:0] low_sum = {2'b00, pp0[WORD_W-1:0]}
                                + {2'b00, pp1[WORD_W-PIECE_W-1:0], {PIECE_W{1'b0}}}
                                + {2'b00, half};

      reg [WORD_W-1:0] low_j1;
      reg [1:0] carry_j1;
      reg [WORD_W-1:0] high0_j1;
      reg [WORD_W-1:0] high1_j1;
      reg [WORD_W-1:0] high2_j1;

      always @(posedge clk) begin
        low_j1   <= low_sum[WORD_W-1:0];
        carry_j1 <= low_sum[WORD_W+1:WORD_W];
        high0_j1 <= {{(2 * WORD_W - P_W) {pp0[P_W-1]}}, pp0[P_W-1:WORD_W]};
        high1_j1 <= {{(WORD_W - P_W + WORD_W - PIECE_W) {pp1[P_W-1]}}, pp1[P_W-1:WORD_W-PIECE_W]};
        high2_j1 <= {pp2[WORD_W-3:0], 2'b00};
      end

      wire unused_pp2 = ^pp2[P_W-1:WORD_W-2];

      // J2: HIGH WORD
      // The three words and the carry are compressed to two rows and end in a prefix adder,
      // because synthesis builds a plain add of 32 bits as a rippled chain.
      wire [4*WORD_W-1:0] high_rows = {
        {{(WORD_W - 2) {1'b0}}, carry_j1}, high2_j1, high1_j1, high0_j1
      };
      wire [2*WORD_W-1:0] high_pair;
      wire [WORD_W-1:0] high_sum;

      tmo_cnv_csa #(
          .ROWS    (4),
          .WIDTH   (WORD_W),
          .LEVELS  (2),
          .OUT_ROWS(2)
      ) u_high_csa (
          .csa_rows(high_rows),
          .csa_out (high_pair)
      );

      tmo_bfg_add #(
          .WIDTH(WORD_W)
      ) u_high_add (
          .add_a  (high_pair[0+:WORD_W]),
          .add_b  (high_pair[WORD_W+:WORD_W]),
          .add_sum(high_sum)
      );

      reg [Q_W-1:0] q_j2;

      always @(posedge clk) begin
        q_j2 <= {high_sum, low_j1};
      end

      // S: ROUNDING SHIFT
      wire        [    4:0] amount = shift_pipe[4][OWNER*5+:5];
      wire signed [Q_W-1:0] q_signed = q_j2;
      wire        [Q_W-1:0] shifted = q_signed >>> amount;
      wire                  on = on_pipe[4][OWNER];

      reg         [R_W-1:0] part_s;

      always @(posedge clk) begin
        part_s <= on ? shifted[R_W-1:0] : {R_W{1'b0}};
      end

      assign rounded[prod_idx*R_W+:R_W] = part_s;

      wire unused_shifted = ^shifted[Q_W-1:R_W];
    end
  endgenerate

  // C1 TO C3: SUMS OVER THE ORDERS
  // Each component sums seven rounded products in a low and a high part.
  genvar comp;
  wire [2*DC_W-1:0] dc_sum;

  generate
    for (comp = 0; comp < 2; comp = comp + 1) begin : g_comp
      wire [8*R_W-1:0] leaf;
      genvar idx;
      for (idx = 0; idx < 8; idx = idx + 1) begin : g_leaf
        if (idx < ORD) begin : g_used
          assign leaf[idx*R_W+:R_W] = rounded[(2*idx+comp)*R_W+:R_W];
        end else begin : g_pad
          assign leaf[idx*R_W+:R_W] = {R_W{1'b0}};
        end
      end

      // Every node ends in a prefix adder, for the same reason as J2.
      wire [4*(LO_W+1)-1:0] lo_n1;
      wire [4*(HI_W+1)-1:0] hi_n1;
      wire [2*(LO_W+2)-1:0] lo_n2;
      wire [2*(HI_W+2)-1:0] hi_n2;
      wire [LO_W+2:0] lo_n3;
      wire [HI_W+2:0] hi_n3;
      reg [4*(LO_W+1)-1:0] lo_c1;
      reg [4*(HI_W+1)-1:0] hi_c1;
      reg [2*(LO_W+2)-1:0] lo_c2;
      reg [2*(HI_W+2)-1:0] hi_c2;
      reg [LO_W+2:0] lo_c3;
      reg [HI_W+2:0] hi_c3;

      genvar node;
      for (node = 0; node < 4; node = node + 1) begin : g_c1
        tmo_bfg_add #(
            .WIDTH(LO_W + 1)
        ) u_lo (
            .add_a  ({1'b0, leaf[2*node*R_W+:LO_W]}),
            .add_b  ({1'b0, leaf[(2*node+1)*R_W+:LO_W]}),
            .add_sum(lo_n1[node*(LO_W+1)+:LO_W+1])
        );

        tmo_bfg_add #(
            .WIDTH(HI_W + 1)
        ) u_hi (
            .add_a  ({leaf[(2*node+1)*R_W-1], leaf[2*node*R_W+LO_W+:HI_W]}),
            .add_b  ({leaf[(2*node+2)*R_W-1], leaf[(2*node+1)*R_W+LO_W+:HI_W]}),
            .add_sum(hi_n1[node*(HI_W+1)+:HI_W+1])
        );
      end

      for (node = 0; node < 2; node = node + 1) begin : g_c2
        tmo_bfg_add #(
            .WIDTH(LO_W + 2)
        ) u_lo (
            .add_a  ({1'b0, lo_c1[2*node*(LO_W+1)+:LO_W+1]}),
            .add_b  ({1'b0, lo_c1[(2*node+1)*(LO_W+1)+:LO_W+1]}),
            .add_sum(lo_n2[node*(LO_W+2)+:LO_W+2])
        );

        tmo_bfg_add #(
            .WIDTH(HI_W + 2)
        ) u_hi (
            .add_a  ({hi_c1[(2*node+1)*(HI_W+1)-1], hi_c1[2*node*(HI_W+1)+:HI_W+1]}),
            .add_b  ({hi_c1[(2*node+2)*(HI_W+1)-1], hi_c1[(2*node+1)*(HI_W+1)+:HI_W+1]}),
            .add_sum(hi_n2[node*(HI_W+2)+:HI_W+2])
        );
      end

      tmo_bfg_add #(
          .WIDTH(LO_W + 3)
      ) u_lo_c3 (
          .add_a  ({1'b0, lo_c2[0+:LO_W+2]}),
          .add_b  ({1'b0, lo_c2[LO_W+2+:LO_W+2]}),
          .add_sum(lo_n3)
      );

      tmo_bfg_add #(
          .WIDTH(HI_W + 3)
      ) u_hi_c3 (
          .add_a  ({hi_c2[HI_W+1], hi_c2[0+:HI_W+2]}),
          .add_b  ({hi_c2[2*(HI_W+2)-1], hi_c2[HI_W+2+:HI_W+2]}),
          .add_sum(hi_n3)
      );

      always @(posedge clk) begin
        lo_c1 <= lo_n1;
        hi_c1 <= hi_n1;
        lo_c2 <= lo_n2;
        hi_c2 <= hi_n2;
        lo_c3 <= lo_n3;
        hi_c3 <= hi_n3;
      end

      // C4: JOIN
      wire [     2:0] lo_carry = lo_c3[LO_W+2:LO_W];
      wire [HI_W+3:0] joined = {hi_c3[HI_W+2], hi_c3} + {{(HI_W + 1) {1'b0}}, lo_carry};
      assign dc_sum[comp*DC_W+:DC_W] = {joined[DC_W-LO_W-1:0], lo_c3[LO_W-1:0]};
      wire unused_join = ^joined[HI_W+3:DC_W-LO_W];
    end
  endgenerate

  // OUTPUT
  always @(posedge clk) begin
    dc_term <= term_pipe[LAT];
    dc_re   <= dc_sum[0+:DC_W];
    dc_im   <= dc_sum[DC_W+:DC_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_valid <= 1'b0;
      dc_last  <= 1'b0;
    end else begin
      dc_valid <= valid_pipe[LAT-1] & ~dc_abort;
      dc_last  <= last_pipe[LAT-1] & ~dc_abort;
    end
  end

endmodule
