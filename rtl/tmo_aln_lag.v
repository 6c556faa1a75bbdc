// One lag of the coarse search: an 8-bit complex product and its sum over the window.
module tmo_aln_lag (
    input  wire        clk,
    input  wire [ 7:0] lag_x_re_c4,
    input  wire [ 7:0] lag_x_im_c4,
    input  wire [ 7:0] lag_y_re_c4,
    input  wire [ 7:0] lag_y_im_c4,
    input  wire        lag_acc_c5,
    input  wire        lag_clear,
    input  wire        lag_unload,
    input  wire [27:0] lag_next_re,
    input  wire [27:0] lag_next_im,
    output wire [27:0] lag_sum_re,
    output wire [27:0] lag_sum_im
);

  `include "tmo_adp_defs.vh"

  localparam integer Q_W = TMO_ADP_C8_W;
  localparam integer P_W = 2 * Q_W;
  localparam integer R_W = TMO_ADP_R8_W;

  // STAGE 5 PRODUCTS
  wire signed [Q_W-1:0] x_re = lag_x_re_c4;
  wire signed [Q_W-1:0] x_im = lag_x_im_c4;
  wire signed [Q_W-1:0] y_re = lag_y_re_c4;
  wire signed [Q_W-1:0] y_im = lag_y_im_c4;

  reg         [P_W-1:0] rr_c5;
  reg         [P_W-1:0] ii_c5;
  reg         [P_W-1:0] ir_c5;
  reg         [P_W-1:0] ri_c5;

  always @(posedge clk) begin
    rr_c5 <= y_re * x_re;
    ii_c5 <= y_im * x_im;
    ir_c5 <= y_im * x_re;
    ri_c5 <= y_re * x_im;
  end

  // STAGE 6 SUMS
  // y conj(x): re = yr xr + yi xi, im = yi xr - yr xi
  wire [R_W-1:0] rr = {{(R_W - P_W) {rr_c5[P_W-1]}}, rr_c5};
  wire [R_W-1:0] ii = {{(R_W - P_W) {ii_c5[P_W-1]}}, ii_c5};
  wire [R_W-1:0] ir = {{(R_W - P_W) {ir_c5[P_W-1]}}, ir_c5};
  wire [R_W-1:0] ri = {{(R_W - P_W) {ri_c5[P_W-1]}}, ri_c5};

  reg [R_W-1:0] sum_re;
  reg [R_W-1:0] sum_im;

  // Each sum takes its two products through one carry-save level into a
  // written-out prefix adder, because synthesis otherwise ripples the carry
  // through all 28 bits. The subtracted product enters as ~ri with its +1 as
  // the carry-in.
  wire [R_W-1:0] ri_not = ~ri;
  wire [R_W-1:0] save_re = sum_re ^ rr ^ ii;
  wire [R_W-1:0] save_im = sum_im ^ ir ^ ri_not;
  wire [R_W-1:0] major_re = (sum_re & rr) | (sum_re & ii) | (rr & ii);
  wire [R_W-1:0] major_im = (sum_im & ir) | (sum_im & ri_not) | (ir & ri_not);
  wire [R_W-1:0] next_re;
  wire [R_W-1:0] next_im;
  wire unused_major = major_re[R_W-1] ^ major_im[R_W-1];

  tmo_bfg_add #(
      .WIDTH(R_W)
  ) u_add_re (
      .add_a  (save_re),
      .add_b  ({major_re[R_W-2:0], 1'b0}),
      .add_sum(next_re)
  );

  tmo_bfg_add #(
      .WIDTH(R_W)
  ) u_add_im (
      .add_a  (save_im),
      .add_b  ({major_im[R_W-2:0], 1'b1}),
      .add_sum(next_im)
  );

  always @(posedge clk) begin
    if (lag_clear) begin
      sum_re <= {R_W{1'b0}};
      sum_im <= {R_W{1'b0}};
    end else if (lag_unload) begin
      sum_re <= lag_next_re;
      sum_im <= lag_next_im;
    end else if (lag_acc_c5) begin
      sum_re <= next_re;
      sum_im <= next_im;
    end
  end

  assign lag_sum_re = sum_re;
  assign lag_sum_im = sum_im;

endmodule
