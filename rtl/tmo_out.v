// Output stage: bypass select, real gain, saturation and tx_on zeroing.
module tmo_out (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid_s1,
    input  wire [63:0] in_data_s1,
    input  wire [ 1:0] in_byp_s1,
    input  wire [ 1:0] in_txon_s1,
    input  wire        in_txen_s1,
    input  wire [15:0] in_gain_s1,
    input  wire [63:0] cnv_data_s27,
    output wire        m_axis_tx_tvalid,
    output wire [63:0] m_axis_tx_tdata,
    output wire [ 1:0] out_sat_s31
);

  `include "tmo_defs.vh"

endmodule
