// Partial flags of the 64-bit distance a - b, formed in 16-bit carry-select sections.
module tmo_swq_dist (
    input  wire [63:0] dist_a,
    input  wire [63:0] dist_b,
    output wire [31:0] dist_lo,
    output wire        dist_borrow,
    output wire        dist_neg,
    output wire        dist_neg_dec,
    output wire        dist_zero,
    output wire        dist_zero_dec
);

  `include "tmo_defs.vh"

  localparam integer HALF_W = TMO_HALF_W;
  localparam integer IDX_W = TMO_IDX_W;
  localparam integer SEC_W = HALF_W / 2;

  // Each half is split in two sections and the upper one is formed for both
  // borrows. Synthesis at normal effort builds ripple adders, and a 32-bit
  // chain alone takes most of the clock.
  wire [SEC_W-1:0] a0 = dist_a[SEC_W-1:0];
  wire [SEC_W-1:0] a1 = dist_a[HALF_W-1:SEC_W];
  wire [SEC_W-1:0] a2 = dist_a[HALF_W+SEC_W-1:HALF_W];
  wire [SEC_W-1:0] a3 = dist_a[IDX_W-1:HALF_W+SEC_W];
  wire [SEC_W-1:0] b0 = dist_b[SEC_W-1:0];
  wire [SEC_W-1:0] b1 = dist_b[HALF_W-1:SEC_W];
  wire [SEC_W-1:0] b2 = dist_b[HALF_W+SEC_W-1:HALF_W];
  wire [SEC_W-1:0] b3 = dist_b[IDX_W-1:HALF_W+SEC_W];

  // LOW HALF
  wire [  SEC_W:0] lo_low = {1'b0, a0} - {1'b0, b0};
  wire [  SEC_W:0] lo_up = {1'b0, a1} - {1'b0, b1};
  wire [  SEC_W:0] lo_up_dec = {1'b0, a1} + {1'b1, ~b1};
  wire [  SEC_W:0] lo_up_sel = lo_low[SEC_W] ? lo_up_dec : lo_up;

  // HIGH HALF, WITHOUT AND WITH THE BORROW OF THE LOW HALF
  wire             hi_low_borrow = a2 < b2;
  wire [  SEC_W:0] hi_low_dec = {1'b0, a2} + {1'b1, ~b2};
  wire [SEC_W-1:0] hi_up = a3 - b3;
  wire [SEC_W-1:0] hi_up_dec = a3 + ~b3;
  wire [SEC_W-1:0] hi_diff_up = hi_low_borrow ? hi_up_dec : hi_up;
  wire [SEC_W-1:0] hi_dec_up = hi_low_dec[SEC_W] ? hi_up_dec : hi_up;

  assign dist_lo       = {lo_up_sel[SEC_W-1:0], lo_low[SEC_W-1:0]};
  assign dist_borrow   = lo_up_sel[SEC_W];
  assign dist_neg      = hi_diff_up[SEC_W-1];
  assign dist_neg_dec  = hi_dec_up[SEC_W-1];
  assign dist_zero     = {a3, a2} == {b3, b2};
  assign dist_zero_dec = {hi_dec_up, hi_low_dec[SEC_W-1:0]} == {HALF_W{1'b0}};

endmodule
