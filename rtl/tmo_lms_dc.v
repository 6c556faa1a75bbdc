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
    // multipliers 0 to 27
    output wire [28*18-1:0] dc_mul_x,
    output wire [28*24-1:0] dc_mul_y,
    input  wire [28*42-1:0] mul_prod,
    // terms in increasing order
    output reg              dc_valid,
    output reg  [      5:0] dc_term,
    output reg  [     49:0] dc_re,
    output reg  [     49:0] dc_im,
    output reg              dc_last
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  localparam integer TERMS = (CROSS_EN != 0) ? TMO_TERMS_MAX : TMO_ALIGNED;
  localparam integer ORD = TMO_K;
  localparam integer A_W = TMO_ADP_A_W;
  localparam integer AP_W = TMO_ADP_AP_W;
  localparam integer WT_W = TMO_ADP_WT_W;
  localparam integer G_W = 6;
  localparam integer X_W = 18;
  localparam integer Y_W = 24;
  localparam integer P_W = 42;
  localparam integer LO_SPLIT = 17;  // A = hi * 2^17 + lo on the 18-bit side
  localparam integer FULL_W = 49;  // Wt * A
  localparam integer PART_W = 48;  // after the rounding shift of at least one
  localparam integer LO_W = 24;
  localparam integer HI_W = PART_W - LO_W;
  localparam integer DC_W = TMO_ADP_DC_W;
  localparam [5:0] LAST_TERM = TERMS[5:0] - 1'b1;
  localparam integer LAT = 7;  // issue to result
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
  // Slot k takes Wt_kj and A of order k, both halves of re and im on four multipliers.
  wire [  ORD-1:0] slot_on;
  wire [ORD*5-1:0] slot_shift;

  genvar slot;
  genvar part;
  generate
    for (slot = 0; slot < ORD; slot = slot + 1) begin : g_slot
      localparam integer FIRST = slot * (slot - 1) / 2;
      localparam [2:0] SLOT = slot;

      // aligned terms of the tap
      reg     [2*AP_W-1:0] al_a;
      reg     [  WT_W-1:0] al_wt;
      integer              pick;

      always @* begin
        al_a  = {2 * AP_W{1'b0}};
        al_wt = WT_ONE;
        for (pick = 0; pick < TMO_TAPS; pick = pick + 1) begin
          if (tap == pick[2:0]) begin
            al_a = {
              dc_state[(ORD*pick+slot)*2*A_W+2*A_W-AP_W+:AP_W],
              dc_state[(ORD*pick+slot)*2*A_W+A_W-AP_W+:AP_W]
            };
          end
        end
        for (pick = 0; pick < slot; pick = pick + 1) begin
          if (col == pick[2:0]) al_wt = dc_wt[(FIRST+pick)*WT_W+:WT_W];
        end
      end

      wire              al_on = busy & ~on_cross & (col <= SLOT);
      wire [       4:0] al_shift = 5'd14 + dc_g[G_W*slot+:5];

      // cross terms of the lag, orders 1 to 3 in slots 1 to 3
      wire [2*AP_W-1:0] cr_a;
      wire [  WT_W-1:0] cr_wt;
      wire              cr_on;
      wire [       4:0] cr_shift;

      if (CROSS_EN != 0 && slot >= 1 && slot <= TMO_CROSS_K) begin : g_cross
        localparam integer BASE = TMO_ALIGNED + TMO_CROSS_L * (slot - 1);
        localparam [2:0] LOCAL = slot - 1;
        reg     [2*AP_W-1:0] lag_a;
        integer              lag_pick;

        always @* begin
          lag_a = {2 * AP_W{1'b0}};
          for (lag_pick = 0; lag_pick < TMO_CROSS_L; lag_pick = lag_pick + 1) begin
            if (lag == lag_pick[1:0]) begin
              lag_a = {
                dc_state[(BASE+lag_pick)*2*A_W+2*A_W-AP_W+:AP_W],
                dc_state[(BASE+lag_pick)*2*A_W+A_W-AP_W+:AP_W]
              };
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
        assign cr_shift = 5'd14 + dc_gc[G_W*(slot-1)+:5];
      end else begin : g_no_cross
        assign cr_a     = {2 * AP_W{1'b0}};
        assign cr_wt    = {WT_W{1'b0}};
        assign cr_on    = 1'b0;
        assign cr_shift = 5'd0;
      end

      wire [2*AP_W-1:0] coef_a = on_cross ? cr_a : al_a;
      wire [  WT_W-1:0] coef_wt = on_cross ? cr_wt : al_wt;
      wire              active = al_on | cr_on;

      assign slot_on[slot] = active;
      assign slot_shift[slot*5+:5] = on_cross ? cr_shift : al_shift;

      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [AP_W-1:0] a_part = coef_a[part*AP_W+:AP_W];
        assign dc_mul_x[(4*slot+2*part)*X_W+:X_W] =
            active ? {{(X_W - LO_SPLIT) {1'b0}}, a_part[LO_SPLIT-1:0]} : {X_W{1'b0}};
        assign dc_mul_x[(4*slot+2*part+1)*X_W+:X_W] =
            active ? {{(X_W - AP_W + LO_SPLIT) {a_part[AP_W-1]}}, a_part[AP_W-1:LO_SPLIT]}
                   : {X_W{1'b0}};
        assign dc_mul_y[(4*slot+2*part)*Y_W+:Y_W] = active ? coef_wt : {Y_W{1'b0}};
        assign dc_mul_y[(4*slot+2*part+1)*Y_W+:Y_W] = active ? coef_wt : {Y_W{1'b0}};
      end
    end
  endgenerate

  // The state's low bits and the sign bits of g go unread here.
  wire                unused_inputs = ^{dc_state, dc_g, dc_gc, dc_wtc};

  // TAGS
  reg     [  LAT-1:0] valid_pipe;
  reg     [  LAT-1:0] last_pipe;
  reg     [      5:0] term_pipe                                        [1:LAT];
  reg     [  ORD-1:0] on_pipe                                          [  1:3];
  reg     [ORD*5-1:0] shift_pipe                                       [  1:3];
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
    on_pipe[2]    <= on_pipe[1];
    on_pipe[3]    <= on_pipe[2];
    shift_pipe[2] <= shift_pipe[1];
    shift_pipe[3] <= shift_pipe[2];
    for (stage = 2; stage <= LAT; stage = stage + 1) begin
      term_pipe[stage] <= term_pipe[stage-1];
    end
  end

  // C1: JOIN OF THE TWO PASSES
  // Wt * A = (Wt * A_hi) * 2^17 + Wt * A_lo, joined above bit 17 with one 32-bit add.
  wire [2*ORD*FULL_W-1:0] full_next;

  genvar prod_idx;
  generate
    for (prod_idx = 0; prod_idx < 2 * ORD; prod_idx = prod_idx + 1) begin : g_join
      wire [P_W-1:0] low_prod = mul_prod[(2*prod_idx)*P_W+:P_W];
      wire [P_W-1:0] high_prod = mul_prod[(2*prod_idx+1)*P_W+:P_W];
      wire [   31:0] upper = {{(32 - P_W + LO_SPLIT) {low_prod[P_W-1]}}, low_prod[P_W-1:LO_SPLIT]}
                           + high_prod[31:0];
      assign full_next[prod_idx*FULL_W+:FULL_W] = {upper, low_prod[LO_SPLIT-1:0]};
      wire unused_high = ^high_prod[P_W-1:32];
    end
  endgenerate

  reg [2*ORD*FULL_W-1:0] full_c1;

  always @(posedge clk) begin
    full_c1 <= full_next;
  end

  // C2: ROUNDING SHIFT BY 14 + g
  // rnd_s(P, s) = (P >>> s) + P[s-1]; the bit is added as a carry in the sums below.
  reg [2*ORD*PART_W-1:0] part_c2;
  reg [       2*ORD-1:0] round_c2;

  generate
    for (prod_idx = 0; prod_idx < 2 * ORD; prod_idx = prod_idx + 1) begin : g_round
      wire        [       4:0] amount = shift_pipe[3][(prod_idx/2)*5+:5];
      wire signed [FULL_W-1:0] full = full_c1[prod_idx*FULL_W+:FULL_W];
      wire        [FULL_W-1:0] shifted = full >>> amount;
      wire        [FULL_W-1:0] below = full >>> (amount - 1'b1);
      wire                     on = on_pipe[3][prod_idx/2];

      always @(posedge clk) begin
        part_c2[prod_idx*PART_W+:PART_W] <= on ? shifted[PART_W-1:0] : {PART_W{1'b0}};
        round_c2[prod_idx] <= on & below[0];
      end

      wire unused_bits = ^{shifted[FULL_W-1:PART_W], below[FULL_W-1:1]};
    end
  endgenerate

  // C3 TO C5: SUMS OVER THE ORDERS
  // Each component sums seven rounded products in a low and a high part, with the rounding
  // bits as carries into the first level.
  genvar comp;
  wire [2*DC_W-1:0] dc_sum;

  generate
    for (comp = 0; comp < 2; comp = comp + 1) begin : g_comp
      reg     [4*(LO_W+2)-1:0] lo_c3;
      reg     [4*(HI_W+1)-1:0] hi_c3;
      reg     [2*(LO_W+3)-1:0] lo_c4;
      reg     [2*(HI_W+2)-1:0] hi_c4;
      reg     [      LO_W+3:0] lo_c5;
      reg     [      HI_W+2:0] hi_c5;
      integer                  node;

      wire    [  8*PART_W-1:0] leaf;
      wire    [           7:0] leaf_round;
      genvar idx;
      for (idx = 0; idx < 8; idx = idx + 1) begin : g_leaf
        if (idx < ORD) begin : g_used
          assign leaf[idx*PART_W+:PART_W] = part_c2[(2*idx+comp)*PART_W+:PART_W];
          assign leaf_round[idx] = round_c2[2*idx+comp];
        end else begin : g_pad
          assign leaf[idx*PART_W+:PART_W] = {PART_W{1'b0}};
          assign leaf_round[idx] = 1'b0;
        end
      end

      always @(posedge clk) begin
        for (node = 0; node < 4; node = node + 1) begin
          lo_c3[node*(LO_W+2)+:LO_W+2] <= {2'b00, leaf[2*node*PART_W+:LO_W]}
              + {2'b00, leaf[(2*node+1)*PART_W+:LO_W]}
              + {{(LO_W + 1) {1'b0}}, leaf_round[2*node]}
              + {{(LO_W + 1) {1'b0}}, leaf_round[2*node+1]};
          hi_c3[node*(HI_W+1)+:HI_W+1] <=
              {leaf[(2*node+1)*PART_W-1], leaf[2*node*PART_W+LO_W+:HI_W]}
              + {leaf[(2*node+2)*PART_W-1], leaf[(2*node+1)*PART_W+LO_W+:HI_W]};
        end
        for (node = 0; node < 2; node = node + 1) begin
          lo_c4[node*(LO_W+3)+:LO_W+3] <= {1'b0, lo_c3[2*node*(LO_W+2)+:LO_W+2]}
                                        + {1'b0, lo_c3[(2*node+1)*(LO_W+2)+:LO_W+2]};
          hi_c4[node*(HI_W+2)+:HI_W+2] <=
              {hi_c3[(2*node+1)*(HI_W+1)-1], hi_c3[2*node*(HI_W+1)+:HI_W+1]}
              + {hi_c3[(2*node+2)*(HI_W+1)-1], hi_c3[(2*node+1)*(HI_W+1)+:HI_W+1]};
        end
        lo_c5 <= {1'b0, lo_c4[0+:LO_W+3]} + {1'b0, lo_c4[LO_W+3+:LO_W+3]};
        hi_c5 <= {hi_c4[HI_W+1], hi_c4[0+:HI_W+2]} + {hi_c4[2*(HI_W+2)-1], hi_c4[HI_W+2+:HI_W+2]};
      end

      // C6: JOIN
      wire [     3:0] lo_carry = lo_c5[LO_W+3:LO_W];
      wire [HI_W+3:0] joined = {hi_c5[HI_W+2], hi_c5} + {{HI_W{1'b0}}, lo_carry};
      assign dc_sum[comp*DC_W+:DC_W] = {joined[DC_W-LO_W-1:0], lo_c5[LO_W-1:0]};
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
