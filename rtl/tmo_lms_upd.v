// Update lane of the LMS: the state a of up to three terms and its rounded, saturated update.
module tmo_lms_upd #(
    parameter integer TERMS = 3
) (
    input  wire                clk,
    input  wire                upd_clear,
    input  wire                upd_valid,       // update products of upd_group on upd_prod
    input  wire [         1:0] upd_group,
    input  wire [         1:0] upd_group_next,  // group of the products in the next clock
    input  wire [    4*42-1:0] upd_prod,        // vr*er, vi*ei, vr*ei, vi*er
    input  wire [ TERMS*5-1:0] upd_shift,       // S - 6 of each term, 0 to 25
    output wire [TERMS*80-1:0] upd_a            // {im, re}, S40 each
);

  `include "tmo_adp_defs.vh"

  localparam integer A_W = TMO_ADP_A_W;
  localparam integer HALF_W = A_W / 2;
  localparam integer P_W = 42;
  localparam integer H_W = 40;  // the update products stay within S38
  localparam integer LOW_W = 26;  // bits below the shift, up to 25
  localparam integer PART_W = HALF_W + 2;
  localparam [HALF_W-1:0] HI_MAX = {1'b0, {(HALF_W - 1) {1'b1}}};
  localparam [HALF_W-1:0] HI_MIN = {1'b1, {(HALF_W - 1) {1'b0}}};

  // U1 TO U3 PER COMPONENT
  // d_re = vr*er + vi*ei and d_im = vr*ei - vi*er, with vi*er subtracted as its complement
  // plus one. The rounded d >>> sh is (p1 >>> sh) + (p2 >>> sh) plus the carry out of the
  // bits below sh with the rounding bit, so d itself is never formed.
  genvar comp;
  genvar term;
  generate
    for (comp = 0; comp < 2; comp = comp + 1) begin : g_comp
      wire    [P_W-1:0] prod_one = upd_prod[(2*comp)*P_W+:P_W];
      wire    [P_W-1:0] prod_two_raw = upd_prod[(2*comp+1)*P_W+:P_W];
      wire    [P_W-1:0] prod_two = comp ? ~prod_two_raw : prod_two_raw;
      wire              carry_in = (comp != 0);

      // SHIFT OF THE GROUP
      // The shift is set up a clock ahead, from the group of the next products.
      reg     [    4:0] shift_next;
      integer           pick;

      always @* begin
        shift_next = 5'd0;
        for (pick = 0; pick < TERMS; pick = pick + 1) begin
          if (upd_group_next == pick[1:0]) shift_next = upd_shift[pick*5+:5];
        end
      end

      // The low bits below the shift are moved to the top of LOW_W bits, so the rounding
      // carry is the carry out of LOW_W bits and no shift follows the add.
      wire [    4:0] lift_next = LOW_W[4:0] - shift_next;
      reg  [    4:0] shift;
      reg  [    4:0] lift;
      reg  [LOW_W:0] bias_u1;

      always @(posedge clk) begin
        shift <= shift_next;
        lift  <= lift_next;
      end

      // 2^(LOW_W-1) for the rounding bit, and the carry in at its lifted place
      wire [LOW_W:0] round_lifted = (shift == 5'd0) ? {(LOW_W + 1) {1'b0}}
                                  : {2'b01, {(LOW_W - 1) {1'b0}}};
      wire [LOW_W:0] carry_lifted = {{LOW_W{1'b0}}, carry_in} << lift;

      always @(posedge clk) begin
        bias_u1 <= round_lifted + carry_lifted;
      end

      // STATE READ
      // Both halves of a group's state are read in U1, two clocks before their write, which
      // is safe because each term is written once in a frame of eight clocks.
      wire [TERMS*HALF_W-1:0] lo_q;
      wire [TERMS*HALF_W-1:0] hi_q;
      reg [HALF_W-1:0] lo_pick;
      reg [HALF_W-1:0] hi_pick;
      integer pick_term;

      always @* begin
        lo_pick = {HALF_W{1'b0}};
        hi_pick = {HALF_W{1'b0}};
        for (pick_term = 0; pick_term < TERMS; pick_term = pick_term + 1) begin
          if (upd_group == pick_term[1:0]) begin
            lo_pick = lo_q[pick_term*HALF_W+:HALF_W];
            hi_pick = hi_q[pick_term*HALF_W+:HALF_W];
          end
        end
      end

      // U1: SHIFTED PRODUCTS AND LOW BITS
      wire signed [P_W-1:0] one_signed = prod_one;
      wire signed [P_W-1:0] two_signed = prod_two;
      wire [P_W-1:0] one_high = one_signed >>> shift;
      wire [P_W-1:0] two_high = two_signed >>> shift;

      reg [H_W-1:0] one_u1;
      reg [H_W-1:0] two_u1;
      reg [LOW_W-1:0] one_low_u1;  // bits below the shift, lifted
      reg [LOW_W-1:0] two_low_u1;
      reg valid_u1;
      reg [1:0] group_u1;
      reg [HALF_W-1:0] lo_u1;
      reg [HALF_W-1:0] hi_u1;

      always @(posedge clk) begin
        one_u1     <= one_high[H_W-1:0];
        two_u1     <= two_high[H_W-1:0];
        one_low_u1 <= prod_one[LOW_W-1:0] << lift;
        two_low_u1 <= prod_two[LOW_W-1:0] << lift;
        valid_u1   <= upd_valid;
        group_u1   <= upd_group;
        lo_u1      <= lo_pick;
        hi_u1      <= hi_pick;
      end

      wire unused_u1 = ^{one_high[P_W-1:H_W], two_high[P_W-1:H_W]};

      // U2: ROUNDING CARRY AND THE TWO HALVES
      // The halves are summed without the rounding carry, which U3 adds to the low half and
      // selects into the high half.
      wire [LOW_W+1:0] low_sum = {2'b00, one_low_u1} + {2'b00, two_low_u1} + {1'b0, bias_u1};

      wire [PART_W-1:0] lo_part = {2'b00, lo_u1} + {2'b00, one_u1[HALF_W-1:0]}
                                + {2'b00, two_u1[HALF_W-1:0]};
      wire [PART_W-1:0] hi_part = {{2{hi_u1[HALF_W-1]}}, hi_u1}
                                + {one_u1[H_W-1], one_u1[H_W-1], one_u1[H_W-1:HALF_W]}
                                + {two_u1[H_W-1], two_u1[H_W-1], two_u1[H_W-1:HALF_W]};

      reg [1:0] carry_u2;
      reg [PART_W-1:0] lo_u2;
      reg [PART_W-1:0] hi_u2;
      reg valid_u2;
      reg [1:0] group_u2;

      always @(posedge clk) begin
        carry_u2 <= low_sum[LOW_W+1:LOW_W];
        lo_u2    <= lo_part;
        hi_u2    <= hi_part;
        valid_u2 <= valid_u1;
        group_u2 <= group_u1;
      end

      wire unused_u2 = ^low_sum[LOW_W-1:0];

      // U3: LOW HALF, HIGH HALF AND SATURATION
      // The low half with the rounding carry is below 3 * 2^20, so its carry into the high
      // half is 0, 1 or 2, and the high half is formed for each of them beforehand.
      wire [PART_W-1:0] lo_sum = lo_u2 + {{HALF_W{1'b0}}, carry_u2};
      wire [PART_W-1:0] hi_plus_one = hi_u2 + {{(PART_W - 1) {1'b0}}, 1'b1};
      wire [PART_W-1:0] hi_plus_two = hi_u2 + {{(PART_W - 2) {1'b0}}, 2'b10};

      wire over_zero = (hi_u2[HALF_W+1:HALF_W-1] != 3'b000) & (hi_u2[HALF_W+1:HALF_W-1] != 3'b111);
      wire over_one = (hi_plus_one[HALF_W+1:HALF_W-1] != 3'b000)
                    & (hi_plus_one[HALF_W+1:HALF_W-1] != 3'b111);
      wire over_two = (hi_plus_two[HALF_W+1:HALF_W-1] != 3'b000)
                    & (hi_plus_two[HALF_W+1:HALF_W-1] != 3'b111);

      reg [PART_W-1:0] hi_sum;
      reg hi_over;

      always @* begin
        case (lo_sum[PART_W-1:HALF_W])
          2'd1: begin
            hi_sum  = hi_plus_one;
            hi_over = over_one;
          end
          2'd2: begin
            hi_sum  = hi_plus_two;
            hi_over = over_two;
          end
          default: begin
            hi_sum  = hi_u2;
            hi_over = over_zero;
          end
        endcase
      end

      wire hi_neg = hi_sum[HALF_W+1];

      for (term = 0; term < TERMS; term = term + 1) begin : g_term
        reg [HALF_W-1:0] lo_t;
        reg [HALF_W-1:0] hi_t;

        always @(posedge clk) begin
          if (upd_clear) begin
            lo_t <= {HALF_W{1'b0}};
            hi_t <= {HALF_W{1'b0}};
          end else if (valid_u2 && group_u2 == term) begin
            if (hi_over) begin
              hi_t <= hi_neg ? HI_MIN : HI_MAX;
              lo_t <= hi_neg ? {HALF_W{1'b0}} : {HALF_W{1'b1}};
            end else begin
              hi_t <= hi_sum[HALF_W-1:0];
              lo_t <= lo_sum[HALF_W-1:0];
            end
          end
        end

        assign lo_q[term*HALF_W+:HALF_W] = lo_t;
        assign hi_q[term*HALF_W+:HALF_W] = hi_t;
        assign upd_a[term*2*A_W+comp*A_W+:A_W] = {hi_t, lo_t};
      end
    end
  endgenerate

endmodule
