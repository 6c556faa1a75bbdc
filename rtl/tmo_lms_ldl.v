// Whitening: normalized sum matrix, LDL^T with the shared divider, W = L^-1, Wt and g.
module tmo_lms_ldl #(
    parameter integer CROSS_EN = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             ldl_start,
    input  wire             ldl_abort,
    input  wire [28*50-1:0] ldl_sums,       // m_jk at k(k + 1)/2 + j
    // multipliers 0 to 8
    output wire [ 9*18-1:0] ldl_mul_x,
    output wire [ 9*24-1:0] ldl_mul_y,
    input  wire [ 9*42-1:0] mul_prod,
    // divider
    output reg              ldl_div_start,
    output reg  [     95:0] ldl_div_num,
    output reg  [     47:0] ldl_div_den,
    input  wire             div_done,
    input  wire [     47:0] div_quo,
    input  wire             div_sat,
    // results
    output reg              ldl_done,
    output reg              ldl_reject,
    output wire [21*24-1:0] ldl_wt,         // Wt_kj for j < k at k(k-1)/2 + j, Wt_kk is 2^16
    output wire [  7*6-1:0] ldl_g,
    output wire [ 3*24-1:0] ldl_wtc,        // cross Wt of orders (2,1), (3,1), (3,2)
    output wire [  3*6-1:0] ldl_gc
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  localparam integer V_W = TMO_ADP_LDL_W;
  localparam integer FRAC = TMO_ADP_LDL_FRAC;
  localparam integer MOM_W = TMO_ADP_MOM_W;
  localparam integer WT_W = TMO_ADP_WT_W;
  localparam integer G_W = 6;
  localparam integer Q_W = 5;
  localparam integer ORD = TMO_K;
  localparam integer LW_N = 24;  // 21 aligned entries, then 3 cross
  localparam integer CROSS_LW = 21;
  localparam integer D_N = 10;  // 7 aligned, then 3 cross
  localparam integer CROSS_D = 7;
  localparam integer FINISH_CLK = 4;
  localparam [V_W-1:0] ONE = {{(V_W - FRAC - 1) {1'b0}}, 1'b1, {FRAC{1'b0}}};

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PREP = 3'd1;
  localparam [2:0] ST_NEXT = 3'd2;
  localparam [2:0] ST_ISSUE = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_DIVQ = 3'd5;
  localparam [2:0] ST_FINISH = 3'd6;

  localparam [1:0] OP_U = 2'd0;
  localparam [1:0] OP_D = 2'd1;
  localparam [1:0] OP_W = 2'd2;

  // row(row - 1) / 2, the first index of a row of the lower triangle
  function [4:0] row_start;
    input [2:0] which;
    begin
      case (which)
        3'd2: row_start = 5'd1;
        3'd3: row_start = 5'd3;
        3'd4: row_start = 5'd6;
        3'd5: row_start = 5'd10;
        3'd6: row_start = 5'd15;
        3'd7: row_start = 5'd21;
        default: row_start = 5'd0;
      endcase
    end
  endfunction

  // STORAGE
  // L and then W share the entries, since W overwrites each L value after its last use.
  reg [LW_N-1:0] lw_sign;
  reg [LW_N*V_W-1:0] lw_mag;
  reg [D_N*V_W-1:0] d_mag;
  reg [ORD-2:0] u_sign;
  reg [(ORD-1)*V_W-1:0] u_mag;
  reg [LW_N*WT_W-1:0] wt;
  reg [D_N*G_W-1:0] g_val;
  reg [ORD*Q_W-1:0] q_val;

  // READ VIEWS
  // Each array is padded with zeros to the reach of its index, so no read can pass its end.
  wire [32-1:0] lw_sign_rd = {{(32 - LW_N) {1'b0}}, lw_sign};
  wire [32*V_W-1:0] lw_mag_rd = {{(32 - LW_N) * V_W{1'b0}}, lw_mag};
  wire [8-1:0] u_sign_rd = {{(8 - ORD + 1) {1'b0}}, u_sign};
  wire [8*V_W-1:0] u_mag_rd = {{(8 - ORD + 1) * V_W{1'b0}}, u_mag};
  wire [16*V_W-1:0] d_mag_rd = {{(16 - D_N) * V_W{1'b0}}, d_mag};
  wire [8*Q_W-1:0] q_val_rd = {{Q_W{1'b0}}, q_val};
  wire [32*MOM_W-1:0] sum_rd = {{(32 - TMO_ADP_MOMENTS) * MOM_W{1'b0}}, ldl_sums};

  // SEQUENCE
  reg [2:0] state;
  reg mat;  // 0 aligned (orders 0 to 6), 1 cross (orders 1 to 3)
  reg phase;  // 0 LDL^T, 1 transform
  reg [2:0] row;
  reg [2:0] col;
  reg [2:0] elem;
  reg [2:0] k_idx;
  reg [1:0] op;
  reg [2:0] op_len;
  reg [4:0] op_pair;  // index of m_ij
  reg [2:0] op_oi;
  reg [2:0] op_oj;
  reg [6:0] op_wts;  // 24 - q_i + q_j, signed
  reg [2:0] finish;
  reg div_pend;
  reg [4:0] div_idx;
  reg div_sign;

  wire [2:0] size = mat ? 3'd3 : 3'd7;
  wire [2:0] base = mat ? 3'd1 : 3'd0;
  wire [4:0] lw_off = mat ? CROSS_LW[4:0] : 5'd0;
  wire [3:0] d_off = mat ? CROSS_D[3:0] : 4'd0;

  // RESULT FLAGS
  wire dot_done;
  wire [V_W-1:0] dot_value;
  wire dot_sign;
  wire [V_W-1:0] dot_mag;
  wire dot_bad;
  wire dot_nonpos;
  wire div_back = div_pend & div_done & ~ldl_div_start;
  // A negative L may reach -2^47, a positive one only 2^47 - 1.
  wire quo_half = div_quo[V_W-1] & (div_quo[V_W-2:0] == {(V_W - 1) {1'b0}});
  wire div_bad = div_sat | (div_quo[V_W-1] & ~(div_sign & quo_half));
  wire wt_bad;
  wire op_bad = dot_done & (state == ST_WAIT) & (dot_bad | (op == OP_D & dot_nonpos));
  wire fail = op_bad | (div_back & div_bad) | wt_bad;

  // PREPARATION
  // q_k = (lead(m_kk) + 1) >> 1, with lead(0) = -1.
  reg [ORD*6-1:0] sum_lead;
  integer ord;
  integer bit_idx;

  always @* begin
    for (ord = 0; ord < ORD; ord = ord + 1) begin
      sum_lead[ord*6+:6] = 6'h3F;
      for (bit_idx = 0; bit_idx < MOM_W; bit_idx = bit_idx + 1) begin
        if (ldl_sums[(ord*(ord+3)/2)*MOM_W+bit_idx]) sum_lead[ord*6+:6] = bit_idx[5:0];
      end
    end
  end

  always @(posedge clk) begin
    if (state == ST_PREP) begin
      for (ord = 0; ord < ORD; ord = ord + 1) begin
        q_val[ord*Q_W+:Q_W] <= sum_lead[ord*6+1+:5] + {4'd0, sum_lead[ord*6]};
      end
    end
  end

  // ELEMENT OPERANDS
  wire elem_init = (elem == 3'd0);
  wire [4:0] a_idx = (op == OP_W) ? lw_off + row_start(row) + {2'b00, k_idx} : 5'd0;
  wire [4:0] b_row = (op == OP_U) ? row_start(
      col
  ) : (op == OP_D) ? row_start(
      row
  ) : row_start(
      k_idx
  );
  wire [2:0] b_col = (op == OP_W) ? col : k_idx;
  wire [4:0] b_idx = lw_off + b_row + {2'b00, b_col};
  wire b_one = (op == OP_W) & (k_idx == col);

  wire a_sign = (op == OP_W) ? lw_sign_rd[a_idx] : u_sign_rd[k_idx];
  wire [V_W-1:0] a_mag = (op == OP_W) ? lw_mag_rd[a_idx*V_W+:V_W] : u_mag_rd[k_idx*V_W+:V_W];
  wire b_sign = b_one ? 1'b0 : lw_sign_rd[b_idx];
  wire [V_W-1:0] b_mag = b_one ? ONE : lw_mag_rd[b_idx*V_W+:V_W];

  // z = 40 - q_i - q_j
  wire [Q_W-1:0] q_i = q_val_rd[op_oi*Q_W+:Q_W];
  wire [Q_W-1:0] q_j = q_val_rd[op_oj*Q_W+:Q_W];
  wire [7:0] init_shift = 8'd40 - {3'd0, q_i} - {3'd0, q_j};

  wire issue = (state == ST_ISSUE);

  tmo_lms_dot u_dot (
      .clk           (clk),
      .rst_n         (rst_n),
      .dot_issue     (issue),
      .dot_first     (elem_init),
      .dot_last      (elem == op_len),
      .dot_init_zero (op == OP_W),
      .dot_init_mom  (sum_rd[op_pair*MOM_W+:MOM_W]),
      .dot_init_shift(init_shift),
      .dot_a_sign    (elem_init ? 1'b0 : a_sign),
      .dot_a_mag     (a_mag),
      .dot_b_sign    (elem_init ? 1'b0 : b_sign),
      .dot_b_mag     (b_mag),
      .dot_mul_x     (ldl_mul_x),
      .dot_mul_y     (ldl_mul_y),
      .mul_prod      (mul_prod),
      .dot_done      (dot_done),
      .dot_value     (dot_value),
      .dot_sign      (dot_sign),
      .dot_mag       (dot_mag),
      .dot_bad       (dot_bad),
      .dot_nonpos    (dot_nonpos)
  );

  // CONTROL
  wire [2:0] order_i = base + row;
  wire [2:0] order_j = base + col;
  wire [4:0] order_pair = row_start(order_i + 1'b1) + {2'b00, order_j};  // i >= j
  wire [4:0] res_idx = lw_off + row_start(row) + {2'b00, col};
  wire [2:0] col_next = col + 1'b1;
  wire [Q_W-1:0] q_row = q_val_rd[order_i*Q_W+:Q_W];
  wire [Q_W-1:0] q_col = q_val_rd[order_j*Q_W+:Q_W];
  wire [3:0] d_col = d_off + {1'b0, col};
  wire [3:0] d_row = d_off + {1'b0, row};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      mat           <= 1'b0;
      phase         <= 1'b0;
      row           <= 3'd0;
      col           <= 3'd0;
      elem          <= 3'd0;
      k_idx         <= 3'd0;
      op            <= OP_U;
      op_len        <= 3'd0;
      op_pair       <= 5'd0;
      op_oi         <= 3'd0;
      op_oj         <= 3'd0;
      op_wts        <= 7'd0;
      finish        <= 3'd0;
      div_pend      <= 1'b0;
      div_idx       <= 5'd0;
      div_sign      <= 1'b0;
      ldl_div_start <= 1'b0;
      ldl_done      <= 1'b0;
      ldl_reject    <= 1'b0;
    end else begin
      ldl_div_start <= 1'b0;
      ldl_done      <= 1'b0;
      ldl_reject    <= 1'b0;
      if (div_back) begin
        div_pend <= 1'b0;
      end
      if (ldl_abort) begin
        state    <= ST_IDLE;
        div_pend <= 1'b0;
      end else if (state != ST_IDLE && fail) begin
        state      <= ST_IDLE;
        div_pend   <= 1'b0;
        ldl_reject <= 1'b1;
      end else begin
        case (state)
          ST_IDLE: begin
            if (ldl_start) state <= ST_PREP;
          end
          ST_PREP: begin
            mat   <= 1'b0;
            phase <= 1'b0;
            row   <= 3'd0;
            col   <= 3'd0;
            state <= ST_NEXT;
          end
          ST_NEXT: begin
            elem <= 3'd0;
            if (!phase) begin
              if (row == size) begin
                phase <= 1'b1;
                row   <= 3'd1;
                col   <= 3'd0;
              end else if (col != row) begin
                op     <= OP_U;
                op_len <= col;
                k_idx  <= 3'd0;
                state  <= ST_ISSUE;
              end else if (!div_pend) begin
                op     <= OP_D;
                op_len <= row;
                k_idx  <= 3'd0;
                state  <= ST_ISSUE;
              end
            end else begin
              if (row == size) begin
                if (!mat && CROSS_EN != 0) begin
                  mat   <= 1'b1;
                  phase <= 1'b0;
                  row   <= 3'd0;
                  col   <= 3'd0;
                end else begin
                  finish <= FINISH_CLK[2:0];
                  state  <= ST_FINISH;
                end
              end else begin
                op     <= OP_W;
                op_len <= row - col;
                k_idx  <= col;
                state  <= ST_ISSUE;
              end
            end
            op_oi   <= order_i;
            op_oj   <= order_j;
            op_pair <= order_pair;
            op_wts  <= 7'd24 - {2'b00, q_row} + {2'b00, q_col};
          end
          ST_ISSUE: begin
            elem <= elem + 1'b1;
            if (!elem_init) k_idx <= k_idx + 1'b1;
            if (elem == op_len) state <= ST_WAIT;
          end
          ST_WAIT: begin
            if (dot_done) begin
              case (op)
                OP_U: state <= ST_DIVQ;
                OP_D: begin
                  row   <= row + 1'b1;
                  col   <= 3'd0;
                  state <= ST_NEXT;
                end
                default: begin
                  if (col_next == row) begin
                    row <= row + 1'b1;
                    col <= 3'd0;
                  end else begin
                    col <= col_next;
                  end
                  state <= ST_NEXT;
                end
              endcase
            end
          end
          ST_DIVQ: begin
            if (!div_pend) begin
              ldl_div_start <= 1'b1;
              div_pend      <= 1'b1;
              div_idx       <= res_idx;
              div_sign      <= u_sign_rd[col];
              col           <= col_next;
              state         <= ST_NEXT;
            end
          end
          default: begin
            if (finish == 3'd0) begin
              ldl_done <= 1'b1;
              state    <= ST_IDLE;
            end else begin
              finish <= finish - 1'b1;
            end
          end
        endcase
      end
    end
  end

  // DIVIDER OPERANDS
  // L_ij = sign(u_ij) * floor((|u_ij| << 40) / D_j)
  always @(posedge clk) begin
    if (state == ST_DIVQ && !div_pend) begin
      ldl_div_num <= {
        {(TMO_ADP_DIV_NUM_W - V_W - FRAC) {1'b0}}, u_mag_rd[col*V_W+:V_W], {FRAC{1'b0}}
      };
      ldl_div_den <= d_mag_rd[d_col*V_W+:V_W];
    end
  end

  // RESULT WRITES
  always @(posedge clk) begin
    if (state == ST_WAIT && dot_done) begin
      case (op)
        OP_U: begin
          u_sign[col] <= dot_sign;
          u_mag[col*V_W+:V_W] <= dot_mag;
        end
        OP_D: d_mag[d_row*V_W+:V_W] <= dot_mag;
        default: begin
          lw_sign[res_idx] <= dot_sign;
          lw_mag[res_idx*V_W+:V_W] <= dot_mag;
        end
      endcase
    end
    if (div_back) begin
      lw_sign[div_idx] <= div_sign;
      lw_mag[div_idx*V_W+:V_W] <= div_quo;
    end
  end

  // Wt = sat_S24(rnd_s(W, 24 - q_k + q_j)), a right shift with rounding or one step left
  reg wt_go_t1;
  reg [WT_W-1:0] wt_val_t1;
  reg wt_rb_t1;
  reg wt_ovf_t1;
  reg [4:0] wt_idx_t1;
  reg wt_go_t2;
  reg wt_ovf_t2;

  wire signed [V_W:0] w_twice = {dot_value, 1'b0};
  wire [6:0] w_amt = op_wts + 7'd1;  // shift of the doubled value, 0 to 50
  wire [V_W:0] w_shifted = w_twice >>> w_amt;
  wire [V_W:0] w_below = w_twice >>> op_wts;
  wire w_round = ~op_wts[6] & (op_wts != 7'd0) & w_below[0];
  wire                   w_fits = (w_shifted[V_W:WT_W-1] == {(V_W - WT_W + 2) {1'b0}})
                                | (w_shifted[V_W:WT_W-1] == {(V_W - WT_W + 2) {1'b1}});
  wire w_edge = w_round & (w_shifted[WT_W-1:0] == {1'b0, {(WT_W - 1) {1'b1}}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_go_t1 <= 1'b0;
      wt_go_t2 <= 1'b0;
    end else begin
      wt_go_t1 <= (state == ST_WAIT) & dot_done & (op == OP_W) & ~ldl_abort;
      wt_go_t2 <= wt_go_t1 & ~ldl_abort;
    end
  end

  always @(posedge clk) begin
    wt_val_t1 <= w_shifted[WT_W-1:0];
    wt_rb_t1  <= w_round;
    wt_ovf_t1 <= ~w_fits | w_edge;
    wt_idx_t1 <= res_idx;
    wt_ovf_t2 <= wt_ovf_t1;
    if (wt_go_t1) begin
      wt[wt_idx_t1*WT_W+:WT_W] <= wt_val_t1 + {{(WT_W - 1) {1'b0}}, wt_rb_t1};
    end
  end

  assign wt_bad = wt_go_t2 & wt_ovf_t2;

  wire unused_shift = ^{w_below[V_W:1], w_shifted[V_W:WT_W]};

  // g = max(q - 18 + max((d + 1) >>> 1, H), -13), d = lead(D) - 40
  localparam integer D_LEAD_FLOOR = FRAC + 2 * TMO_ADP_G_HALF_MIN - 1;  // H below this lead(D)
  localparam [5:0] LEAD_FLOOR = D_LEAD_FLOOR[5:0];
  localparam [5:0] HALF_FLOOR = TMO_ADP_G_HALF_MIN[5:0];

  reg [5:0] d_lead;

  always @* begin
    d_lead = 6'd0;
    for (bit_idx = 0; bit_idx < V_W; bit_idx = bit_idx + 1) begin
      if (dot_mag[bit_idx]) d_lead = bit_idx[5:0];
    end
  end

  wire [6:0] d_above = {1'b0, d_lead} - 7'd39;  // d + 1

  reg        g_go_g1;
  reg        g_go_g2;
  reg        g_go_g3;
  reg  [5:0] g_half_g1;
  reg  [4:0] g_q_g1;
  reg  [3:0] g_idx_g1;
  reg  [6:0] g_sum_g2;
  reg  [3:0] g_idx_g2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_go_g1 <= 1'b0;
      g_go_g2 <= 1'b0;
      g_go_g3 <= 1'b0;
    end else begin
      g_go_g1 <= (state == ST_WAIT) & dot_done & (op == OP_D);
      g_go_g2 <= g_go_g1;
      g_go_g3 <= g_go_g2;
    end
  end

  always @(posedge clk) begin
    g_half_g1 <= (d_lead < LEAD_FLOOR) ? HALF_FLOOR : d_above[6:1];
    g_q_g1    <= q_val_rd[op_oi*Q_W+:Q_W];
    g_idx_g1  <= d_row;
    g_sum_g2  <= {2'b00, g_q_g1} - 7'd18 + {g_half_g1[5], g_half_g1};
    g_idx_g2  <= g_idx_g1;
    if (g_go_g2) begin
      g_val[g_idx_g2*G_W+:G_W] <= ($signed(g_sum_g2) < -7'sd13) ? -6'sd13 : g_sum_g2[G_W-1:0];
    end
  end

  wire unused_g = g_go_g3 ^ d_above[0];

  // OUTPUTS
  genvar entry;
  generate
    for (entry = 0; entry < CROSS_LW; entry = entry + 1) begin : g_wt
      assign ldl_wt[entry*WT_W+:WT_W] = wt[entry*WT_W+:WT_W];
    end
    for (entry = 0; entry < ORD; entry = entry + 1) begin : g_g
      assign ldl_g[entry*G_W+:G_W] = g_val[entry*G_W+:G_W];
    end
    for (entry = 0; entry < 3; entry = entry + 1) begin : g_cross
      assign ldl_wtc[entry*WT_W+:WT_W] = wt[(CROSS_LW+entry)*WT_W+:WT_W];
      assign ldl_gc[entry*G_W+:G_W] = g_val[(CROSS_D+entry)*G_W+:G_W];
    end
  endgenerate

endmodule
