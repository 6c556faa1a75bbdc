// Restoring divider of the adaptation side, 96 by 48 bits, two clocks a quotient bit.
module tmo_div (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        div_start,
    input  wire [95:0] div_num,
    input  wire [47:0] div_den,
    output wire        div_busy,
    output wire        div_done,
    output wire [47:0] div_quo,
    output wire        div_sat
);

  `include "tmo_adp_defs.vh"

  localparam integer N_W = TMO_ADP_DIV_NUM_W;
  localparam integer D_W = TMO_ADP_DIV_DEN_W;
  localparam integer Q_W = TMO_ADP_DIV_QUO_W;
  localparam integer LO_W = 25;  // low half of the 49-bit trial subtract
  localparam integer HI_W = D_W + 2 - LO_W;  // high half and a sign
  localparam integer HALF_W = D_W / 2;
  localparam integer STEP_W = 7;
  localparam integer LAST_N = 2 * Q_W;
  localparam [STEP_W-1:0] LAST_STEP = LAST_N[STEP_W-1:0];
  localparam [STEP_W-1:0] ONE_STEP = 1;

  // CONTROL
  // Even steps subtract the low half, odd steps the high half with the
  // borrow and decide the quotient bit.
  reg run;
  reg [STEP_W-1:0] step;
  reg done;
  reg sat;

  wire low_step = run && step != LAST_STEP && !step[0];
  wire high_step = run && step != LAST_STEP && step[0];

  // DATAPATH
  reg [D_W-1:0] rem;
  reg [Q_W-1:0] bits;  // numerator bits still to come, then quotient bits
  reg [D_W-1:0] den;
  reg [LO_W:0] lo_diff;  // low difference and its borrow
  reg over;
  reg [Q_W-1:0] quo;

  // TRIAL SUBTRACT
  wire [D_W:0] trial = {rem, bits[Q_W-1]};
  wire [  HI_W-1:0] hi_diff = {1'b0, trial[D_W:LO_W]} - {2'b00, den[D_W-1:LO_W]} -
                              {{(HI_W - 1) {1'b0}}, lo_diff[LO_W]};
  wire take = ~hi_diff[HI_W-1];
  wire [D_W-1:0] rem_next = take ? {hi_diff[D_W-LO_W-1:0], lo_diff[LO_W-1:0]} : trial[D_W-1:0];

  // OVERFLOW
  // The quotient fits 48 bits exactly when the upper numerator half is below
  // the divisor, which also catches a zero divisor. The halves are compared
  // apart and the flags combined.
  wire hi_gt = rem[D_W-1:HALF_W] > den[D_W-1:HALF_W];
  wire hi_eq = rem[D_W-1:HALF_W] == den[D_W-1:HALF_W];
  wire lo_ge = rem[HALF_W-1:0] >= den[HALF_W-1:0];
  wire num_ge_den = hi_gt | (hi_eq & lo_ge);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run  <= 1'b0;
      step <= {STEP_W{1'b0}};
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (div_start) begin
        run  <= 1'b1;
        step <= {STEP_W{1'b0}};
      end else if (run) begin
        if (step == LAST_STEP) begin
          run  <= 1'b0;
          done <= 1'b1;
        end
        step <= step + ONE_STEP;
      end
    end
  end

  always @(posedge clk) begin
    if (div_start) begin
      rem  <= div_num[N_W-1:Q_W];
      bits <= div_num[Q_W-1:0];
      den  <= div_den;
    end else if (high_step) begin
      rem  <= rem_next;
      bits <= {bits[Q_W-2:0], take};
    end
    if (low_step) begin
      lo_diff <= {1'b0, trial[LO_W-1:0]} - {1'b0, den[LO_W-1:0]};
    end
    if (run && step == {STEP_W{1'b0}}) begin
      over <= num_ge_den;
    end
  end

  // RESULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quo <= {Q_W{1'b0}};
      sat <= 1'b0;
    end else if (run && step == LAST_STEP) begin
      quo <= over ? {Q_W{1'b1}} : bits;
      sat <= over;
    end
  end

  assign div_busy = run;
  assign div_done = done;
  assign div_quo  = quo;
  assign div_sat  = sat;

endmodule
