// LMS passes on the multiplier array: frames of eight clocks, whitened history and state a.
module tmo_lms_mac #(
    parameter integer CROSS_EN = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             mac_clear,       // zero a before the first pass
    input  wire             mac_pass_start,
    input  wire             mac_abort,
    input  wire [     34:0] mac_step,
    input  wire [21*24-1:0] mac_wt,
    input  wire [  7*6-1:0] mac_g,
    input  wire [ 3*24-1:0] mac_wtc,
    input  wire [  3*6-1:0] mac_gc,
    // head of the basis queue
    input  wire [      2:0] mac_fifo_count,
    input  wire [ 7*36-1:0] mac_fifo_b,      // tap-0 basis, {im, re}
    input  wire [12*36-1:0] mac_fifo_bc,     // cross basis in term order
    input  wire [     39:0] mac_fifo_e0,
    output wire             mac_fifo_pop,
    // multipliers
    output wire [64*18-1:0] mac_mul_x,
    output wire [64*24-1:0] mac_mul_y,
    input  wire [64*42-1:0] mul_prod,
    // results
    output reg              mac_pass_done,
    output wire [47*80-1:0] mac_state,       // a, {im, re} per term, S40 each
    output reg              mac_vsat
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  localparam integer TERMS = (CROSS_EN != 0) ? TMO_TERMS_MAX : TMO_ALIGNED;
  localparam integer MACS = TMO_ADP_MACS;
  localparam integer MULS = 4 * MACS;
  localparam integer V_W = TMO_ADP_V_W;
  localparam integer CV_W = 2 * V_W;
  localparam integer X_W = 18;
  localparam integer Y_W = 24;
  localparam integer P_W = 42;
  localparam integer A_W = TMO_ADP_A_W;
  localparam integer AP_W = TMO_ADP_AP_W;
  localparam integer E_W = TMO_ADP_YQ_W;
  localparam integer WT_W = TMO_ADP_WT_W;
  localparam integer G_W = 6;
  localparam integer ORD = TMO_K;
  localparam integer HIST = 7;  // whitened vectors of samples F-2 to F-8
  localparam integer CHIST = 3;  // cross vectors of samples F-2 to F-4
  localparam integer CROSS_W = TMO_CROSS * CV_W;
  localparam integer FRAME_W = 12;
  localparam integer DRAIN = 16;  // last frame to the last update written

  // Frame F whitens stream sample F, predicts sample F-2 and updates sample F-4.
  localparam integer SAMPLES_INT = TMO_ADP_USE_LEN + TMO_ADP_WARM;
  localparam [FRAME_W-1:0] SAMPLES = SAMPLES_INT[FRAME_W-1:0];
  localparam [FRAME_W-1:0] WHT_LAST = SAMPLES - 1'b1;
  localparam [FRAME_W-1:0] PRED_FIRST = TMO_ADP_WARM[FRAME_W-1:0] + 12'd2;
  localparam [FRAME_W-1:0] PRED_LAST = WHT_LAST + 2;
  localparam [FRAME_W-1:0] UPD_FIRST = TMO_ADP_WARM[FRAME_W-1:0] + 12'd4;
  localparam [FRAME_W-1:0] UPD_LAST = WHT_LAST + 4;

  // FRAME SEQUENCE
  reg running;
  reg frame_on;
  reg [2:0] slot;
  reg [FRAME_W-1:0] frame;
  reg wht_on;
  reg pred_on;
  reg upd_on;
  reg warm_done;  // frame >= 4, so the cross values are used
  reg frames_done;
  reg [4:0] drain;

  wire frame_end = frame_on & (slot == 3'd7);
  wire pop_now = frame_end & wht_on;
  wire wht_next = wht_on & (frame != WHT_LAST);
  wire have_next = (mac_fifo_count > {2'b00, pop_now});
  wire go_next = ~frames_done & (frame != UPD_LAST) & (~wht_next | have_next);
  wire go_idle = running & ~frame_on & ~frames_done & (~wht_on | (mac_fifo_count != 3'd0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running       <= 1'b0;
      frame_on      <= 1'b0;
      slot          <= 3'd0;
      frame         <= {FRAME_W{1'b0}};
      wht_on        <= 1'b0;
      pred_on       <= 1'b0;
      upd_on        <= 1'b0;
      warm_done     <= 1'b0;
      frames_done   <= 1'b0;
      drain         <= 5'd0;
      mac_pass_done <= 1'b0;
    end else begin
      mac_pass_done <= 1'b0;
      if (mac_abort) begin
        running  <= 1'b0;
        frame_on <= 1'b0;
      end else if (mac_pass_start) begin
        running     <= 1'b1;
        frame_on    <= 1'b0;
        frame       <= {FRAME_W{1'b0}};
        wht_on      <= 1'b1;
        pred_on     <= 1'b0;
        upd_on      <= 1'b0;
        warm_done   <= 1'b0;
        frames_done <= 1'b0;
        drain       <= DRAIN[4:0];
      end else if (running) begin
        if (frame_on) begin
          slot <= slot + 1'b1;
          if (slot == 3'd7) begin
            frame     <= frame + 1'b1;
            wht_on    <= wht_next;
            pred_on   <= (pred_on & (frame != PRED_LAST)) | (frame == PRED_FIRST - 1'b1);
            upd_on    <= (upd_on & (frame != UPD_LAST)) | (frame == UPD_FIRST - 1'b1);
            warm_done <= warm_done | (frame == TMO_ADP_WARM[FRAME_W-1:0] - 1'b1);
            frame_on  <= go_next;
            if (frame == UPD_LAST) frames_done <= 1'b1;
          end
        end else if (go_idle) begin
          frame_on <= 1'b1;
          slot     <= 3'd0;
        end else if (frames_done) begin
          if (drain == 5'd0) begin
            running       <= 1'b0;
            mac_pass_done <= 1'b1;
          end else begin
            drain <= drain - 1'b1;
          end
        end
      end
    end
  end

  assign mac_fifo_pop = pop_now;

  // SETTINGS OF THE PASS
  // Update shift S_k - 6 (S_k below 6 acts as 6) and whitening shift 16 + g_k.
  reg [ORD*5-1:0] upd_sh;
  reg [ORD*5-1:0] wht_sh;
  reg [3*5-1:0] cwht_sh;
  integer ord;

  always @(posedge clk) begin
    if (mac_pass_start) begin
      for (ord = 0; ord < ORD; ord = ord + 1) begin
        upd_sh[ord*5+:5] <= (mac_step[5*ord+:5] < 5'd6) ? 5'd0 : mac_step[5*ord+:5] - 5'd6;
        wht_sh[ord*5+:5] <= 5'd16 + mac_g[G_W*ord+:5];
      end
      for (ord = 0; ord < 3; ord = ord + 1) begin
        cwht_sh[ord*5+:5] <= 5'd16 + mac_gc[G_W*ord+:5];
      end
    end
  end

  // Shifts of 3 to 26 need only the low five bits of g.
  wire unused_g = ^{
    mac_g[G_W-1],
    mac_g[2*G_W-1],
    mac_g[3*G_W-1],
    mac_g[4*G_W-1],
    mac_g[5*G_W-1],
    mac_g[6*G_W-1],
    mac_g[7*G_W-1],
    mac_gc[G_W-1],
    mac_gc[2*G_W-1],
    mac_gc[3*G_W-1]
  };

  // PRODUCT TAGS
  // Products on mul_prod belong to the operands of two clocks before.
  reg [2:0] slot_p1;
  reg [2:0] slot_p2;
  reg [2:0] on_p1;  // {whitening, update, prediction}
  reg [2:0] on_p2;
  reg warm_p1;
  reg warm_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_p1 <= 3'd0;
      slot_p2 <= 3'd0;
      on_p1   <= 3'd0;
      on_p2   <= 3'd0;
      warm_p1 <= 1'b0;
      warm_p2 <= 1'b0;
    end else begin
      slot_p1 <= slot;
      slot_p2 <= slot_p1;
      on_p1   <= frame_on ? {wht_on, upd_on, pred_on} : 3'd0;
      on_p2   <= on_p1;
      warm_p1 <= warm_done;
      warm_p2 <= warm_p1;
    end
  end

  wire pred_valid = on_p2[0] & (slot_p2 < 3'd3);
  wire upd_valid = on_p2[1] & (slot_p2 >= 3'd3) & (slot_p2 < 3'd6);
  wire wht_valid = on_p2[2] & (slot_p2 == 3'd6);
  wire cwht_valid = on_p2[2] & (slot_p2 == 3'd7) & warm_p2;
  wire [1:0] upd_group = slot_p2[1:0] - 2'd3;
  wire [1:0] upd_group_next = slot_p1[1:0] - 2'd3;

  // HISTORIES
  // At the end of a frame the whitened vector of the previous frame's sample, the error of
  // the sample predicted in the previous frame and the e0 of this frame's sample move in.
  localparam integer VEC_W = ORD * CV_W;
  reg [HIST*VEC_W-1:0] vh;
  reg [2*E_W-1:0] e_q;
  reg [2*E_W-1:0] e0_h0;
  reg [2*E_W-1:0] e0_h1;
  reg [2*E_W-1:0] pred_e0;
  wire [ORD*CV_W-1:0] v_out;
  wire [CROSS_W-1:0] ch_pred;  // cross vector of sample F-2
  wire [CROSS_W-1:0] ch_upd;  // and of sample F-4
  wire [2*E_W-1:0] pred_e;

  always @(posedge clk) begin
    if (frame_end) begin
      vh <= {vh[(HIST-1)*VEC_W-1:0], v_out};
      e_q <= pred_e;
      e0_h0 <= mac_fifo_e0;
      e0_h1 <= e0_h0;
    end
    if (frame_on && slot == 3'd0) begin
      pred_e0 <= e0_h1;
    end
  end

  // STATE a IN SIXTEEN UPDATE LANES
  // Lane m holds terms m, 16 + m and 32 + m.
  wire [TMO_TERMS_MAX*2*A_W-1:0] state_all;

  genvar lane;
  generate
    for (lane = 0; lane < MACS; lane = lane + 1) begin : g_lane
      localparam integer LANE_TERMS = (lane + 2 * MACS < TERMS) ? 3 : 2;
      wire [LANE_TERMS*5-1:0] lane_sh;
      wire [LANE_TERMS*2*A_W-1:0] lane_a;
      genvar slot_grp;
      for (slot_grp = 0; slot_grp < LANE_TERMS; slot_grp = slot_grp + 1) begin : g_grp
        localparam integer TERM = slot_grp * MACS + lane;
        localparam integer ORDER = (TERM < TMO_ALIGNED) ? TERM % ORD
                                                        : 1 + (TERM - TMO_ALIGNED) / TMO_CROSS_L;
        assign lane_sh[slot_grp*5+:5] = upd_sh[ORDER*5+:5];
        assign state_all[TERM*2*A_W+:2*A_W] = lane_a[slot_grp*2*A_W+:2*A_W];
      end

      tmo_lms_upd #(
          .TERMS(LANE_TERMS)
      ) u_upd (
          .clk           (clk),
          .upd_clear     (mac_clear),
          .upd_valid     (upd_valid),
          .upd_group     (upd_group),
          .upd_group_next(upd_group_next),
          .upd_prod      (mul_prod[4*lane*P_W+:4*P_W]),
          .upd_shift     (lane_sh),
          .upd_a         (lane_a)
      );
    end

    if (TERMS < TMO_TERMS_MAX) begin : g_absent
      localparam integer ABSENT_W = (TMO_TERMS_MAX - TERMS) * 2 * A_W;
      assign state_all[TMO_TERMS_MAX*2*A_W-1:TERMS*2*A_W] = {ABSENT_W{1'b0}};
    end
  endgenerate

  assign mac_state = state_all;

  // PREDICTION
  wire pred_done;

  tmo_lms_pred u_pred (
      .clk       (clk),
      .rst_n     (rst_n),
      .pred_valid(pred_valid),
      .pred_group(slot_p2[1:0]),
      .pred_prod (mul_prod),
      .pred_e0   (pred_e0),
      .pred_done (pred_done),
      .pred_e    (pred_e)
  );

  // WHITENING OF ONE SAMPLE
  // Slot 6 multiplies Wt_kj * b_j for j < k in pairs of multipliers (re, im), slot 7 the
  // cross products of each lag. The diagonal terms enter the sums two clocks later.
  reg [ORD*CV_W-1:0] diag_p1;
  reg [ORD*CV_W-1:0] diag_p2;

  always @(posedge clk) begin
    if (slot == 3'd6) diag_p1 <= mac_fifo_b;
    diag_p2 <= diag_p1;
  end

  wire [ORD*2-1:0] wht_done;
  wire [ORD*2-1:0] wht_sat;

  genvar order;
  genvar comp;
  genvar prod;
  generate
    for (order = 0; order < ORD; order = order + 1) begin : g_wsum
      localparam integer FIRST = order * (order - 1) / 2;
      for (comp = 0; comp < 2; comp = comp + 1) begin : g_comp
        wire [6*P_W-1:0] leaves;
        for (prod = 0; prod < 6; prod = prod + 1) begin : g_prod
          if (prod < order) begin : g_used
            assign leaves[prod*P_W+:P_W] = mul_prod[(2*(FIRST+prod)+comp)*P_W+:P_W];
          end else begin : g_none
            assign leaves[prod*P_W+:P_W] = {P_W{1'b0}};
          end
        end

        tmo_lms_wsum #(
            .PRODS(order)
        ) u_wsum (
            .clk       (clk),
            .rst_n     (rst_n),
            .wsum_valid(wht_valid),
            .wsum_prod (leaves),
            .wsum_diag (diag_p2[order*CV_W+comp*V_W+:V_W]),
            .wsum_shift(wht_sh[order*5+:5]),
            .wsum_done (wht_done[2*order+comp]),
            .wsum_v    (v_out[order*CV_W+comp*V_W+:V_W]),
            .wsum_sat  (wht_sat[2*order+comp])
        );
      end
    end
  endgenerate

  // OPERANDS
  // Multiplier 4m + l of slot g (0 to 2) takes v and A of term 16g + m, of slot 3 + g v and e
  // of the same term, as (vr, Yr), (vi, Yi), (vr, Yi), (vi, Yr).
  genvar unit;
  genvar grp;
  generate
    for (unit = 0; unit < MULS; unit = unit + 1) begin : g_unit
      localparam integer MAC = unit / 4;
      localparam integer SUB = unit % 4;
      localparam integer X_PART = (SUB == 0 || SUB == 2) ? 0 : 1;  // re or im of v
      localparam integer Y_PART = (SUB == 0 || SUB == 3) ? 0 : 1;

      wire [8*X_W-1:0] x_slot;
      wire [8*Y_W-1:0] y_slot;

      for (grp = 0; grp < 3; grp = grp + 1) begin : g_grp
        localparam integer TERM = grp * MACS + MAC;
        if (TERM < TERMS) begin : g_term
          wire [V_W-1:0] v_pred;
          wire [V_W-1:0] v_upd;
          if (TERM < TMO_ALIGNED) begin : g_aligned
            assign v_pred = vh[(TERM/ORD)*VEC_W+(TERM%ORD)*CV_W+X_PART*V_W+:V_W];
            assign v_upd  = vh[(2+TERM/ORD)*VEC_W+(TERM%ORD)*CV_W+X_PART*V_W+:V_W];
          end else begin : g_cross
            assign v_pred = ch_pred[(TERM-TMO_ALIGNED)*CV_W+X_PART*V_W+:V_W];
            assign v_upd  = ch_upd[(TERM-TMO_ALIGNED)*CV_W+X_PART*V_W+:V_W];
          end
          wire [ E_W-1:0] e_part = e_q[Y_PART*E_W+:E_W];
          wire [ Y_W-1:0] e_wide = {{(Y_W - E_W) {e_part[E_W-1]}}, e_part};
          wire [AP_W-1:0] a_part = state_all[TERM*2*A_W+Y_PART*A_W+A_W-AP_W+:AP_W];
          assign x_slot[grp*X_W+:X_W] = pred_on ? v_pred : {X_W{1'b0}};
          assign y_slot[grp*Y_W+:Y_W] = pred_on ? a_part : {Y_W{1'b0}};
          assign x_slot[(3+grp)*X_W+:X_W] = upd_on ? v_upd : {X_W{1'b0}};
          assign y_slot[(3+grp)*Y_W+:Y_W] = upd_on ? e_wide : {Y_W{1'b0}};
        end else begin : g_none
          assign x_slot[grp*X_W+:X_W] = {X_W{1'b0}};
          assign y_slot[grp*Y_W+:Y_W] = {Y_W{1'b0}};
          assign x_slot[(3+grp)*X_W+:X_W] = {X_W{1'b0}};
          assign y_slot[(3+grp)*Y_W+:Y_W] = {Y_W{1'b0}};
        end
      end

      // Slot 6, aligned whitening: pair p = unit / 2 is Wt_kj * b_j, p = k(k - 1)/2 + j.
      if (unit < 2 * (ORD * (ORD - 1) / 2)) begin : g_wht
        localparam integer PAIR = unit / 2;
        localparam integer PART = unit % 2;
        localparam integer ROW = (PAIR >= 15) ? 6 : (PAIR >= 10) ? 5 : (PAIR >= 6) ? 4
                               : (PAIR >= 3) ? 3 : (PAIR >= 1) ? 2 : 1;
        localparam integer COL = PAIR - ROW * (ROW - 1) / 2;
        assign x_slot[6*X_W+:X_W] = wht_on ? mac_fifo_b[COL*CV_W+PART*V_W+:V_W] : {X_W{1'b0}};
        assign y_slot[6*Y_W+:Y_W] = wht_on ? mac_wt[PAIR*WT_W+:WT_W] : {Y_W{1'b0}};
      end else begin : g_no_wht
        assign x_slot[6*X_W+:X_W] = {X_W{1'b0}};
        assign y_slot[6*Y_W+:Y_W] = {Y_W{1'b0}};
      end

      // Slot 7, cross whitening: pair p is lag p / 3 and orders (2,1), (3,1), (3,2) by p % 3.
      if (CROSS_EN != 0 && unit < 2 * TMO_CROSS) begin : g_cwht
        localparam integer PAIR = unit / 2;
        localparam integer PART = unit % 2;
        localparam integer LAG = PAIR / 3;
        localparam integer WHICH = PAIR % 3;
        localparam integer COL = (WHICH == 2) ? 1 : 0;
        assign x_slot[7*X_W+:X_W] = wht_on ? mac_fifo_bc[(COL*TMO_CROSS_L+LAG)*CV_W+PART*V_W+:V_W]
                                  : {X_W{1'b0}};
        assign y_slot[7*Y_W+:Y_W] = wht_on ? mac_wtc[WHICH*WT_W+:WT_W] : {Y_W{1'b0}};
      end else begin : g_no_cwht
        assign x_slot[7*X_W+:X_W] = {X_W{1'b0}};
        assign y_slot[7*Y_W+:Y_W] = {Y_W{1'b0}};
      end

      assign mac_mul_x[unit*X_W+:X_W] = frame_on ? x_slot[slot*X_W+:X_W] : {X_W{1'b0}};
      assign mac_mul_y[unit*Y_W+:Y_W] = frame_on ? y_slot[slot*Y_W+:Y_W] : {Y_W{1'b0}};
    end
  endgenerate

  // CROSS TERMS
  wire [2*TMO_CROSS-1:0] cwht_done;
  wire [2*TMO_CROSS-1:0] cwht_sat;

  generate
    if (CROSS_EN != 0) begin : g_cross_hist
      reg  [CHIST*CROSS_W-1:0] ch;
      reg  [      CROSS_W-1:0] cdiag_p1;
      reg  [      CROSS_W-1:0] cdiag_p2;
      wire [      CROSS_W-1:0] vc_out;

      always @(posedge clk) begin
        if (frame_end) ch <= {ch[(CHIST-1)*CROSS_W-1:0], vc_out};
        if (slot == 3'd7) cdiag_p1 <= mac_fifo_bc;
        cdiag_p2 <= cdiag_p1;
      end

      assign ch_pred = ch[0+:CROSS_W];
      assign ch_upd  = ch[2*CROSS_W+:CROSS_W];

      // Cross order k (1 to 3) of lag j sums Wt^c products of its lower orders.
      for (order = 0; order < TMO_CROSS_K; order = order + 1) begin : g_corder
        for (grp = 0; grp < TMO_CROSS_L; grp = grp + 1) begin : g_lag
          localparam integer TERM = order * TMO_CROSS_L + grp;
          for (comp = 0; comp < 2; comp = comp + 1) begin : g_comp
            wire [6*P_W-1:0] leaves;
            for (prod = 0; prod < 6; prod = prod + 1) begin : g_prod
              localparam integer PAIR = 3 * grp + ((order == 1) ? 0 : 1 + prod);
              if (prod < order) begin : g_used
                assign leaves[prod*P_W+:P_W] = mul_prod[(2*PAIR+comp)*P_W+:P_W];
              end else begin : g_none
                assign leaves[prod*P_W+:P_W] = {P_W{1'b0}};
              end
            end

            tmo_lms_wsum #(
                .PRODS(order)
            ) u_wsum (
                .clk       (clk),
                .rst_n     (rst_n),
                .wsum_valid(cwht_valid),
                .wsum_prod (leaves),
                .wsum_diag (cdiag_p2[TERM*CV_W+comp*V_W+:V_W]),
                .wsum_shift(cwht_sh[order*5+:5]),
                .wsum_done (cwht_done[2*TERM+comp]),
                .wsum_v    (vc_out[TERM*CV_W+comp*V_W+:V_W]),
                .wsum_sat  (cwht_sat[2*TERM+comp])
            );
          end
        end
      end
    end else begin : g_no_cross
      assign cwht_done = {2 * TMO_CROSS{1'b0}};
      assign cwht_sat = {2 * TMO_CROSS{1'b0}};
      assign ch_pred = {CROSS_W{1'b0}};
      assign ch_upd = {CROSS_W{1'b0}};
      wire unused_cross = ^{mac_fifo_bc, mac_wtc, cwht_valid, cwht_sh, ch_pred, ch_upd};
    end
  endgenerate

  // SATURATED WHITENED VALUES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_vsat <= 1'b0;
    end else if (mac_clear) begin
      mac_vsat <= 1'b0;
    end else if (|(wht_done & wht_sat) || |(cwht_done & cwht_sat)) begin
      mac_vsat <= 1'b1;
    end
  end

  wire unused_done = pred_done;

endmodule
