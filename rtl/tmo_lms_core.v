// Adaptation arithmetic: pre-pass, whitening, LMS passes and the coefficient change.
module tmo_lms_core #(
    parameter integer CROSS_EN = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    // block settings, held from lms_pre_start to the end of the block
    input  wire [23:0] lms_shift,           // SHIFT of the block's start beat
    input  wire [34:0] lms_step,            // STEP_SHIFT of orders 0 to 6, 5 bits each
    input  wire [ 2:0] lms_passes,          // main passes, 1 to 4
    input  wire        lms_abort,           // stop at once and return to idle
    // phases
    input  wire        lms_pre_start,
    output wire        core_pre_done,
    output wire [42:0] core_px,             // Px_U
    output wire [50:0] core_pe,             // Pe, Q4
    output wire [31:0] core_blk_err,        // BLK_ERR, U8.24
    input  wire        lms_whiten_start,
    output wire        core_whiten_done,
    output wire        core_whiten_reject,
    input  wire        lms_run_start,
    output wire        core_run_done,
    input  wire        lms_dc_start,
    output wire        core_dc_valid,       // terms in increasing order, at most one a clock
    output wire [ 5:0] core_dc_term,
    output wire [49:0] core_dc_re,
    output wire [49:0] core_dc_im,
    output wire        core_dc_last,
    output wire        core_vsat,           // a whitened value saturated in this block
    // error stream from tmo_aln
    output wire        lms_str_start,
    output wire        lms_str_ready,
    input  wire        aln_str_valid,
    input  wire [31:0] aln_str_x,
    input  wire [39:0] aln_str_e0,
    input  wire        aln_str_last,
    // divider
    output wire        lms_div_start,
    output wire [95:0] lms_div_num,
    output wire [47:0] lms_div_den,
    input  wire        div_done,
    input  wire [47:0] div_quo,
    input  wire        div_sat
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

endmodule
