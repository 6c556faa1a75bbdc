// Proof harness: every accepted beat leaves exactly 32 clocks later.
module tmo_fv_latency #(
    parameter integer CROSS_EN = 1,
    parameter integer ADP_EN   = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axis_tx_tvalid,
    input wire [63:0] s_axis_tx_tdata,
    input wire        s_axis_obs_tvalid,
    input wire [63:0] s_axis_obs_tdata,
    input wire        sync,
    input wire        tx_on,
    input wire        s_axil_awvalid,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire [11:0] s_axil_araddr,
    input wire        s_axil_rready
);

  localparam integer LATENCY = 32;

  wire s_axis_tx_tready;
  wire m_axis_tx_tvalid;

  // Every output but the valid is left open, so the datapath falls away.
  tmo_dpd #(
      .CROSS_EN(CROSS_EN),
      .ADP_EN  (ADP_EN)
  ) u_dpd (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tvalid (s_axis_tx_tvalid),
      .s_axis_tx_tready (s_axis_tx_tready),
      .s_axis_tx_tdata  (s_axis_tx_tdata),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tdata  (),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(),
      .s_axis_obs_tdata (s_axis_obs_tdata),
      .sync             (sync),
      .tx_on            (tx_on),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_rvalid    (),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (),
      .s_axil_rresp     (),
      .irq              ()
  );

  // RESET IN THE FIRST CLOCK ONLY
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    assume (rst_n == started);
  end

  // BEAT HISTORY
  reg [LATENCY-1:0] accept_hist = {LATENCY{1'b0}};

  always @(posedge clk) begin
    accept_hist <= {accept_hist[LATENCY-2:0], s_axis_tx_tvalid & s_axis_tx_tready};
  end

  // LATENCY
  always @(posedge clk) begin
    if (started) begin
      assert (m_axis_tx_tvalid == accept_hist[LATENCY-1]);
    end
  end

endmodule
