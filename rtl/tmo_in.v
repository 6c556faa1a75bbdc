// Ingress register, sample counter, tx_on alignment and the bank swap queue.
module tmo_in (
    input  wire        clk,
    input  wire        rst_n,
    // transmit stream
    input  wire        s_axis_tx_tvalid,
    output wire        s_axis_tx_tready,
    input  wire [63:0] s_axis_tx_tdata,
    input  wire        sync,
    input  wire        tx_on,
    // settings
    input  wire        csr_tx_en,
    input  wire        csr_bypass,
    input  wire [15:0] csr_gain,
    input  wire [23:0] csr_shift,
    input  wire [ 7:0] csr_txon_dly,
    input  wire [63:0] csr_sync_load,
    // host push
    input  wire        csr_push_req,
    input  wire        csr_push_bank,
    input  wire [63:0] csr_push_idx,
    input  wire        csr_flush_host,
    output wire        in_push_done,
    output wire        in_push_ok,
    output wire [ 1:0] in_push_rej,
    // engine push
    input  wire        eng_push_req,
    input  wire        eng_push_bank,
    input  wire [63:0] eng_push_idx,
    input  wire        eng_push_revert,
    input  wire        eng_flush,
    output wire        in_eng_push_done,
    output wire        in_eng_push_ok,
    // stage 1
    output wire        in_valid_s1,
    output wire [63:0] in_data_s1,
    output wire [63:0] in_idx_s1,
    output wire [ 1:0] in_bank_s1,
    output wire [ 1:0] in_byp_s1,
    output wire [ 1:0] in_txon_s1,
    output wire        in_txen_s1,
    output wire        in_gap_s1,
    output wire        in_sync_s1,
    output wire [15:0] in_gain_s1,
    output wire [23:0] in_shift_s1,
    // queue and bank state
    output wire [63:0] in_count,
    output wire        in_active_bank,
    output wire [ 1:0] in_bank_lock,
    output wire        in_draining,
    output wire [ 2:0] in_swq_count,
    output wire [ 2:0] in_swq_eng_count,
    output wire        in_push_busy,
    output wire        in_sync_busy,
    output wire        in_ev_fire,
    output wire        in_ev_fire_bank,
    output wire [ 1:0] in_ev_fire_src,
    output wire        in_ev_late,
    output wire        in_ev_sync_moved
);

  `include "tmo_defs.vh"

endmodule
