// Assertions on the ports of tmo_dpd: latency, reset, and the AXI4-Lite handshakes.
module tmo_dpd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tx_tvalid,
    input logic        s_axis_tx_tready,
    input logic        m_axis_tx_tvalid,
    input logic [63:0] m_axis_tx_tdata,
    input logic        s_axis_obs_tready,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        irq
);

  localparam integer LATENCY = 32;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  wire tx_fire = s_axis_tx_tvalid && s_axis_tx_tready;
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;
  wire b_stall = s_axil_bvalid && !s_axil_bready;
  wire r_stall = s_axil_rvalid && !s_axil_rready;
  wire valid_unknown = $isunknown(m_axis_tx_tvalid);
  wire data_unknown = $isunknown(m_axis_tx_tdata);
  wire out_unknown = valid_unknown || m_axis_tx_tvalid && data_unknown;
  wire b_legal = s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR;
  wire r_legal = s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR;

  // HISTORY
  // Reset empties the beat history because the beats in the pipeline are lost.
  logic [LATENCY-1:0] accept_hist;
  logic tx_ready_d;
  logic write_open;
  logic read_open;
  logic [1:0] bresp_d;
  logic [31:0] rdata_d;
  logic [1:0] rresp_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_hist <= '0;
      tx_ready_d  <= 1'b0;
      write_open  <= 1'b0;
      read_open   <= 1'b0;
      bresp_d     <= 2'b00;
      rdata_d     <= 32'h0;
      rresp_d     <= 2'b00;
    end else begin
      accept_hist <= {accept_hist[LATENCY-2:0], tx_fire};
      tx_ready_d  <= s_axis_tx_tready;
      bresp_d     <= s_axil_bresp;
      rdata_d     <= s_axil_rdata;
      rresp_d     <= s_axil_rresp;
      if (aw_fire) write_open <= 1'b1;
      else if (b_fire) write_open <= 1'b0;
      if (ar_fire) read_open <= 1'b1;
      else if (r_fire) read_open <= 1'b0;
    end
  end

  wire b_held = s_axil_bvalid && s_axil_bresp == bresp_d;
  wire r_held = s_axil_rvalid && s_axil_rdata == rdata_d && s_axil_rresp == rresp_d;

  // LATENCY
  // After edge t+31 the top bit holds the beat accepted at edge t, which the
  // output register must present then.
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tx_tvalid == accept_hist[LATENCY-1])
  else $error("m_axis_tx_tvalid differs from the beat accepted 32 edges before");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !out_unknown)
  else $error("m_axis_tx_tvalid or its data unknown");

  // RESET
  // Checked with rst_n low, so these carry no disable. They wait for a second
  // edge in reset: a register behind the reset synchronizer that starts low
  // sees no falling edge in simulation and clears only at the first clock.
  logic reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= !rst_n;

  wire any_ready = s_axis_tx_tready || s_axis_obs_tready || s_axil_awready || s_axil_wready ||
      s_axil_arready;
  wire any_valid = m_axis_tx_tvalid || s_axil_bvalid || s_axil_rvalid;

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !any_ready)
  else $error("a ready is high in reset");

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !any_valid)
  else $error("an output valid is high in reset");

  a_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) tx_ready_d |-> s_axis_tx_tready)
  else $error("s_axis_tx_tready fell outside reset");

  a_ready_pair :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_obs_tready == s_axis_tx_tready)
  else $error("s_axis_obs_tready and s_axis_tx_tready differ");

  // Every port takes a transfer from the clock in which the stream readies
  // rise, and no read can be pending then
  a_read_ready_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_ready_d && s_axis_tx_tready |->
      s_axil_arready)
  else $error("ARREADY low in the clock where the stream readies rose");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("irq unknown");

  // AXI4-LITE WRITE
  a_write_ready_pair :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == s_axil_wready)
  else $error("AWREADY and WREADY differ");

  a_write_ready_needs_both :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
  else $error("AWREADY without both AWVALID and WVALID");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !write_open)
  else $error("write accepted with a write response pending");

  a_bvalid_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> write_open)
  else $error("BVALID without an accepted write");

  a_bresp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) b_stall |=> b_held)
  else $error("BVALID or BRESP changed before BREADY");

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> b_legal)
  else $error("BRESP is neither OKAY nor SLVERR");

  // AXI4-LITE READ
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_open)
  else $error("read accepted with read data pending");

  a_rvalid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> read_open)
  else $error("RVALID without an accepted read");

  a_rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) r_stall |=> r_held)
  else $error("RVALID, RDATA or RRESP changed before RREADY");

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> r_legal)
  else $error("RRESP is neither OKAY nor SLVERR");

  // COVER
  c_gap_out :
  cover property (@(posedge clk) disable iff (!rst_n)
                  m_axis_tx_tvalid ##1 !m_axis_tx_tvalid ##1 m_axis_tx_tvalid);

  c_read_write_one_edge :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && ar_fire);

  c_b_stall :
  cover property (@(posedge clk) disable iff (!rst_n) b_stall);

  c_r_stall :
  cover property (@(posedge clk) disable iff (!rst_n) r_stall);

endmodule

bind tmo_dpd tmo_dpd_chk u_tmo_dpd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tx_tvalid (s_axis_tx_tvalid),
    .s_axis_tx_tready (s_axis_tx_tready),
    .m_axis_tx_tvalid (m_axis_tx_tvalid),
    .m_axis_tx_tdata  (m_axis_tx_tdata),
    .s_axis_obs_tready(s_axis_obs_tready),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .irq              (irq)
);

// BANK LOCK AGAINST THE BEATS IN FLIGHT
// Twin of the formal proof lock: a bank that tmo_in leaves unlocked is not
// the active one and is named by no beat in stages 1 to 17, whose tags load
// the coefficient registers at the end of stage 17.
module tmo_dpd_lock_fv_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid_s1,
    input logic [1:0] in_bank_s1,
    input logic       in_active_bank,
    input logic [1:0] in_bank_lock
);

  `include "tmo_defs.vh"

  localparam int DELAYED = TMO_ST_BMUL - TMO_ST_IN;

  logic [1:0] named_pipe[DELAYED];
  logic [1:0] named_any;
  wire  [1:0] named_s1 = in_valid_s1 ? {|in_bank_s1, ~&in_bank_s1} : 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      named_pipe <= '{default: 2'b00};
    end else begin
      named_pipe[0] <= named_s1;
      for (int stage = 1; stage < DELAYED; stage++) begin
        named_pipe[stage] <= named_pipe[stage-1];
      end
    end
  end

  always_comb begin
    named_any = named_s1;
    for (int stage = 0; stage < DELAYED; stage++) begin
      named_any |= named_pipe[stage];
    end
  end

  a_active_locked :
  assert property (@(posedge clk) disable iff (!rst_n) in_bank_lock[in_active_bank])
  else $error("active bank %0d is unlocked", in_active_bank);

  a_flight_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (named_any & ~in_bank_lock) == 2'b00)
  else $error("bank lock %b while beats in flight name %b", in_bank_lock, named_any);

endmodule

bind tmo_dpd tmo_dpd_lock_fv_chk u_dpd_lock_fv_chk (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .in_valid_s1   (in_valid_s1),
    .in_bank_s1    (in_bank_s1),
    .in_active_bank(in_active_bank),
    .in_bank_lock  (in_bank_lock)
);
