// Pins of tmo_dpd as the testbench classes drive and sample them.
interface tb_if (
    input logic clk
);

  // Low from time zero, so that the checkers see reset at the first edges of
  // a run that starts from a random state
  logic        rst_n = 1'b0;

  // TRANSMIT STREAMS
  logic        s_axis_tx_tvalid;
  logic        s_axis_tx_tready;
  logic [63:0] s_axis_tx_tdata;
  logic        m_axis_tx_tvalid;
  logic [63:0] m_axis_tx_tdata;

  // OBSERVATION STREAM
  logic        s_axis_obs_tvalid;
  logic        s_axis_obs_tready;
  logic [63:0] s_axis_obs_tdata;

  // TIMING
  logic        sync;
  logic        tx_on;

  // AXI4-LITE
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;

  logic        irq;

endinterface
