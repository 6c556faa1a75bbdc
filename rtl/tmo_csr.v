// AXI4-Lite register file, status, interrupt and host access rules.
module tmo_csr #(
    parameter integer CROSS_EN = 1,
    parameter integer ADP_EN   = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    // AXI4-Lite slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        irq,
    // settings
    output wire        csr_tx_en,
    output wire        csr_bypass,
    output wire [15:0] csr_gain,
    output wire [23:0] csr_shift,
    output wire [ 7:0] csr_txon_dly,
    output wire [63:0] csr_sync_load,
    // swap queue
    output wire        csr_push_req,
    output wire        csr_push_bank,
    output wire [63:0] csr_push_idx,
    output wire        csr_flush_host,
    input  wire        in_push_done,
    input  wire        in_push_ok,
    input  wire [ 1:0] in_push_rej,
    input  wire [63:0] in_count,
    input  wire        in_active_bank,
    input  wire [ 1:0] in_bank_lock,
    input  wire        in_draining,
    input  wire [ 2:0] in_swq_count,
    input  wire [ 2:0] in_swq_eng_count,
    input  wire        in_push_busy,
    input  wire        in_sync_busy,
    input  wire        in_ev_fire,
    input  wire        in_ev_late,
    input  wire        in_ev_sync_moved,
    // coefficients
    output wire        csr_cf_we,
    output wire        csr_cf_bank,
    output wire [ 5:0] csr_cf_addr,
    output wire        csr_cf_im,
    output wire [17:0] csr_cf_data,
    output wire        csr_cf_rd_req,
    output wire        csr_cf_rd_bank,
    output wire [ 5:0] csr_cf_rd_addr,
    output wire        csr_cf_rd_im,
    input  wire        cnv_cf_rd_valid,
    input  wire [17:0] cnv_cf_rd_data,
    // saturation events, one bit per lane
    input  wire [ 1:0] bfg_sat,
    input  wire [ 1:0] cnv_sat,
    input  wire [ 1:0] out_sat,
    // adaptation window
    output wire        csr_adp_wr,
    output wire        csr_adp_rd,
    output wire [ 7:0] csr_adp_addr,
    output wire [31:0] csr_adp_wdata,
    input  wire        adp_ack,
    input  wire [31:0] adp_rdata,
    input  wire        adp_err,
    input  wire        adp_busy,
    input  wire [ 4:0] adp_events
);

  `include "tmo_defs.vh"
  `include "tmo_regs.vh"

endmodule
