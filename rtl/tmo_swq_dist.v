// Partial flags of the distance a - b of two sample indices, formed in carry-select sections.
module tmo_swq_dist #(
    parameter integer IDX_W  = 64,  // sample index width, a multiple of four
    parameter integer FLAG_W = 9    // TMO_DIST_W
) (
    input  wire [  IDX_W-1:0] dist_a,
    input  wire [  IDX_W-1:0] dist_b,
    output wire [IDX_W/2-1:0] dist_lo,
    output wire [ FLAG_W-1:0] dist_hi
);

  `include "tmo_defs.vh"

  localparam integer HALF_W = IDX_W / 2;
  localparam integer SEC_W = HALF_W / 2;
  localparam integer TOP_BIT = SEC_W - TMO_FAR_SHIFT;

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
  wire [SEC_W:0] lo_low = {1'b0, a0} - {1'b0, b0};
  wire [SEC_W:0] lo_up = {1'b0, a1} - {1'b0, b1};
  wire [SEC_W:0] lo_up_dec = {1'b0, a1} + {1'b1, ~b1};
  wire [SEC_W:0] lo_up_sel = lo_low[SEC_W] ? lo_up_dec : lo_up;

  // HIGH HALF, WITHOUT AND WITH THE BORROW OF THE LOW HALF
  wire [SEC_W:0] hi_low = {1'b0, a2} - {1'b0, b2};
  wire [SEC_W:0] hi_low_dec = {1'b0, a2} + {1'b1, ~b2};
  wire [SEC_W-1:0] hi_up = a3 - b3;
  wire [SEC_W-1:0] hi_up_dec = a3 + ~b3;
  wire [SEC_W-1:0] hi_diff_up = hi_low[SEC_W] ? hi_up_dec : hi_up;
  wire [SEC_W-1:0] hi_dec_up = hi_low_dec[SEC_W] ? hi_up_dec : hi_up;

  // FLAGS
  wire dist_borrow;
  wire dist_neg;
  wire dist_neg_dec;
  wire dist_zero;
  wire dist_zero_dec;
  wire dist_top;
  wire dist_top_dec;
  wire dist_rest;
  wire dist_rest_dec;

  // Packed in the order of the TMO_DIST indices
  wire [FLAG_W-1:0] flags = {
    dist_rest_dec,
    dist_rest,
    dist_top_dec,
    dist_top,
    dist_zero_dec,
    dist_zero,
    dist_neg_dec,
    dist_neg,
    dist_borrow
  };

  assign dist_lo       = {lo_up_sel[SEC_W-1:0], lo_low[SEC_W-1:0]};
  assign dist_borrow   = lo_up_sel[SEC_W];
  assign dist_neg      = hi_diff_up[SEC_W-1];
  assign dist_neg_dec  = hi_dec_up[SEC_W-1];
  assign dist_zero     = {a3, a2} == {b3, b2};
  assign dist_zero_dec = {hi_dec_up, hi_low_dec[SEC_W-1:0]} == {HALF_W{1'b0}};

  // FARTHEST-LEAD BIT AND THE HIGH-HALF BITS BELOW IT, FOR THE FAR TEST
  assign dist_top      = hi_diff_up[TOP_BIT];
  assign dist_top_dec  = hi_dec_up[TOP_BIT];
  assign dist_rest     = |{hi_diff_up[TOP_BIT-1:0], hi_low[SEC_W-1:0]};
  assign dist_rest_dec = |{hi_dec_up[TOP_BIT-1:0], hi_low_dec[SEC_W-1:0]};
  assign dist_hi       = flags;

endmodule
