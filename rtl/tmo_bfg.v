// Basis-function generator: envelope, powers, basis multiplies and tap histories.
module tmo_bfg #(
    parameter integer LANES    = 2,
    parameter integer CROSS_EN = 1
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         in_valid_s1,
    input  wire [          LANES*32-1:0] in_data_s1,
    input  wire [             LANES-1:0] in_bank_s1,
    input  wire [                  23:0] in_shift_s1,
    output wire                         bfg_valid_s18,
    output wire [          LANES*32-1:0] bfg_data_s18,
    output wire [             LANES-1:0] bfg_bank_s17,
    output wire [LANES*47*(18+18+19)-1:0] bfg_terms_s18,
    output wire [             LANES-1:0] bfg_sat_s16
);

  `include "tmo_defs.vh"

endmodule
