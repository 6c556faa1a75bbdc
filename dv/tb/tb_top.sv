// Top-level testbench of tmo_dpd, checked against the bit-true model.
module tb_top;

  import tb_pkg::*;

  parameter integer CROSS_EN = 1;
  parameter integer ADP_EN = 1;

  logic clk = 1'b0;

  always #(TB_HALF_PERIOD) clk = ~clk;

  tb_if vif (.clk(clk));

  // A synthesized netlist has no parameters, and CROSS_EN and ADP_EN then
  // name the build it was synthesized from.
`ifdef TB_GATE_LEVEL
  tmo_dpd u_dut (
`else
  tmo_dpd #(
      .CROSS_EN(CROSS_EN),
      .ADP_EN  (ADP_EN)
  ) u_dut (
`endif
      .clk              (clk),
      .rst_n            (vif.rst_n),
      .s_axis_tx_tvalid (vif.s_axis_tx_tvalid),
      .s_axis_tx_tready (vif.s_axis_tx_tready),
      .s_axis_tx_tdata  (vif.s_axis_tx_tdata),
      .m_axis_tx_tvalid (vif.m_axis_tx_tvalid),
      .m_axis_tx_tdata  (vif.m_axis_tx_tdata),
      .s_axis_obs_tvalid(vif.s_axis_obs_tvalid),
      .s_axis_obs_tready(vif.s_axis_obs_tready),
      .s_axis_obs_tdata (vif.s_axis_obs_tdata),
      .sync             (vif.sync),
      .tx_on            (vif.tx_on),
      .s_axil_awvalid   (vif.s_axil_awvalid),
      .s_axil_awready   (vif.s_axil_awready),
      .s_axil_awaddr    (vif.s_axil_awaddr),
      .s_axil_wvalid    (vif.s_axil_wvalid),
      .s_axil_wready    (vif.s_axil_wready),
      .s_axil_wdata     (vif.s_axil_wdata),
      .s_axil_wstrb     (vif.s_axil_wstrb),
      .s_axil_bvalid    (vif.s_axil_bvalid),
      .s_axil_bready    (vif.s_axil_bready),
      .s_axil_bresp     (vif.s_axil_bresp),
      .s_axil_arvalid   (vif.s_axil_arvalid),
      .s_axil_arready   (vif.s_axil_arready),
      .s_axil_araddr    (vif.s_axil_araddr),
      .s_axil_rvalid    (vif.s_axil_rvalid),
      .s_axil_rready    (vif.s_axil_rready),
      .s_axil_rdata     (vif.s_axil_rdata),
      .s_axil_rresp     (vif.s_axil_rresp),
      .irq              (vif.irq)
  );

  initial begin
    tb_env env;
    env = new(vif, CROSS_EN, ADP_EN);
    env.main();
  end

endmodule
