// The netlist alone with its inputs tied low, ended at time zero, for the compile time and memory.
module tb_gls_compile;

  logic clk = 1'b0;

  tmo_dpd u_dut (
      .clk              (clk),
      .rst_n            (1'b0),
      .s_axis_tx_tvalid (1'b0),
      .s_axis_tx_tready (),
      .s_axis_tx_tdata  (64'h0),
      .m_axis_tx_tvalid (),
      .m_axis_tx_tdata  (),
      .s_axis_obs_tvalid(1'b0),
      .s_axis_obs_tready(),
      .s_axis_obs_tdata (64'h0),
      .sync             (1'b0),
      .tx_on            (1'b0),
      .s_axil_awvalid   (1'b0),
      .s_axil_awready   (),
      .s_axil_awaddr    (12'h0),
      .s_axil_wvalid    (1'b0),
      .s_axil_wready    (),
      .s_axil_wdata     (32'h0),
      .s_axil_wstrb     (4'h0),
      .s_axil_bvalid    (),
      .s_axil_bready    (1'b0),
      .s_axil_bresp     (),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (),
      .s_axil_araddr    (12'h0),
      .s_axil_rvalid    (),
      .s_axil_rready    (1'b0),
      .s_axil_rdata     (),
      .s_axil_rresp     (),
      .irq              ()
  );

  initial begin
    $display("GLS_COMPILE cycles=0 result=PASS");
    $finish;
  end

endmodule
