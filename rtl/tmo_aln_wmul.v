// Unsigned 48 x 32 product from one 16 x 16 multiplier, for the checks done once a pass.
module tmo_aln_wmul (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        aln_clear,
    input  wire        wmul_start,
    input  wire [47:0] wmul_a,
    input  wire [31:0] wmul_b,
    output wire        wmul_done,
    output wire [79:0] wmul_prod
);

  localparam integer DIG_W = 16;
  localparam integer A_DIGS = 3;
  localparam integer B_DIGS = 2;
  localparam integer P_DIGS = A_DIGS + B_DIGS;
  localparam integer ACC_W = DIG_W + 2;  // four digit adds before the carries are passed on
  localparam integer PP_W = 2 * DIG_W;
  localparam integer STEP_W = 4;
  localparam integer POS_W = 3;
  localparam integer PRODUCTS_N = A_DIGS * B_DIGS;
  localparam integer NORM_FIRST_N = PRODUCTS_N + 1;  // clock of the first carry pass
  localparam integer NORM_LAST_N = NORM_FIRST_N + P_DIGS - 2;
  localparam [STEP_W-1:0] PRODUCTS = PRODUCTS_N[STEP_W-1:0];
  localparam [STEP_W-1:0] NORM_FIRST = NORM_FIRST_N[STEP_W-1:0];
  localparam [STEP_W-1:0] NORM_LAST = NORM_LAST_N[STEP_W-1:0];
  localparam [STEP_W-1:0] ONE_STEP = 1;

  // CONTROL
  reg              run;
  reg [STEP_W-1:0] step;
  reg              pp_valid;
  reg              done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run      <= 1'b0;
      step     <= {STEP_W{1'b0}};
      pp_valid <= 1'b0;
      done     <= 1'b0;
    end else if (aln_clear) begin
      run      <= 1'b0;
      step     <= {STEP_W{1'b0}};
      pp_valid <= 1'b0;
      done     <= 1'b0;
    end else begin
      done     <= run && step == NORM_LAST;
      pp_valid <= run && step < PRODUCTS;
      if (wmul_start) begin
        run  <= 1'b1;
        step <= {STEP_W{1'b0}};
      end else if (run) begin
        run  <= step != NORM_LAST;
        step <= step + ONE_STEP;
      end
    end
  end

  // OPERANDS
  reg [A_DIGS*DIG_W-1:0] a_reg;
  reg [B_DIGS*DIG_W-1:0] b_reg;

  always @(posedge clk) begin
    if (wmul_start) begin
      a_reg <= wmul_a;
      b_reg <= wmul_b;
    end
  end

  // PRODUCT ORDER
  // Digit pairs {a, b} in the order (0,0) (1,0) (0,1) (2,0) (1,1) (2,1).
  function [2:0] product_order;
    input [STEP_W-1:0] order_step;
    begin
      case (order_step)
        4'd0: product_order = {2'd0, 1'b0};
        4'd1: product_order = {2'd1, 1'b0};
        4'd2: product_order = {2'd0, 1'b1};
        4'd3: product_order = {2'd2, 1'b0};
        4'd4: product_order = {2'd1, 1'b1};
        default: product_order = {2'd2, 1'b1};
      endcase
    end
  endfunction

  wire [1:0] a_sel;
  wire       b_sel;

  assign {a_sel, b_sel} = product_order(step);

  // DIGITS OF THE NEXT CLOCK
  // The digits are chosen a clock ahead from the next step and operands, so
  // the decode and the select stay out of the multiply stage.
  wire [STEP_W-1:0] step_next = (aln_clear | wmul_start) ? {STEP_W{1'b0}} :
                                run ? step + ONE_STEP : step;
  wire [A_DIGS*DIG_W-1:0] a_next = wmul_start ? wmul_a : a_reg;
  wire [B_DIGS*DIG_W-1:0] b_next = wmul_start ? wmul_b : b_reg;
  wire [1:0] a_sel_next;
  wire b_sel_next;

  assign {a_sel_next, b_sel_next} = product_order(step_next);

  reg [DIG_W-1:0] a_digit;
  reg [DIG_W-1:0] b_digit;

  always @(posedge clk) begin
    a_digit <= (a_sel_next == 2'd0) ? a_next[0+:DIG_W] :
               (a_sel_next == 2'd1) ? a_next[DIG_W+:DIG_W] : a_next[2*DIG_W+:DIG_W];
    b_digit <= b_sel_next ? b_next[DIG_W+:DIG_W] : b_next[0+:DIG_W];
  end

  // PARTIAL PRODUCT
  reg [ PP_W-1:0] pp;
  reg [POS_W-1:0] pp_pos;

  always @(posedge clk) begin
    pp     <= a_digit * b_digit;
    pp_pos <= {1'b0, a_sel} + {2'b00, b_sel};
  end

  // DIGIT ACCUMULATORS
  // Each partial product adds its low half to digit pos and its high half to
  // digit pos + 1. The carries then ripple up one digit a clock.
  reg [P_DIGS*ACC_W-1:0] digits;

  wire norm = run && step >= NORM_FIRST && step <= NORM_LAST;
  wire [STEP_W-1:0] norm_from = step - NORM_FIRST;

  genvar dig;
  generate
    for (dig = 0; dig < P_DIGS; dig = dig + 1) begin : g_digit
      wire [ACC_W-1:0] value = digits[dig*ACC_W+:ACC_W];
      wire take_lo = pp_valid && pp_pos == dig;
      wire take_hi = pp_valid && pp_pos + 1 == dig;
      wire [ACC_W-1:0] add_pp = take_lo ? {2'b00, pp[DIG_W-1:0]} :
                                take_hi ? {2'b00, pp[PP_W-1:DIG_W]} : {ACC_W{1'b0}};
      wire give = norm && norm_from == dig;
      wire [ACC_W-1:0] kept = give ? {2'b00, value[DIG_W-1:0]} : value;
      wire [ACC_W-1:0] carry_in;  // never in the same clock as a partial product

      if (dig == 0) begin : g_first
        assign carry_in = {ACC_W{1'b0}};
      end else begin : g_rest
        wire [ACC_W-DIG_W-1:0] below = digits[dig*ACC_W-1-:ACC_W-DIG_W];
        wire take_carry = norm && norm_from + 1 == dig;
        assign carry_in = take_carry ? {{(ACC_W - 2) {1'b0}}, below} : {ACC_W{1'b0}};
      end

      always @(posedge clk) begin
        if (wmul_start) begin
          digits[dig*ACC_W+:ACC_W] <= {ACC_W{1'b0}};
        end else begin
          digits[dig*ACC_W+:ACC_W] <= kept + (add_pp | carry_in);
        end
      end

      assign wmul_prod[dig*DIG_W+:DIG_W] = value[DIG_W-1:0];
    end
  endgenerate

  wire unused_top = ^digits[P_DIGS*ACC_W-1-:2];

  assign wmul_done = done;

endmodule
