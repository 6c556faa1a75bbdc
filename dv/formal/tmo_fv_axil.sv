// Proof harness: one AXI4-Lite response for every request, and no ready in reset.
module tmo_fv_axil #(
    parameter integer ADP_EN = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire [11:0] s_axil_araddr,
    input wire        s_axil_rready,
    input wire        in_push_done,
    input wire        in_push_ok,
    input wire [ 1:0] in_push_rej,
    input wire [63:0] in_count,
    input wire        in_active_bank,
    input wire [ 1:0] in_bank_lock,
    input wire        in_draining,
    input wire [ 2:0] in_swq_count,
    input wire [ 2:0] in_swq_eng_count,
    input wire        in_push_busy,
    input wire        in_sync_busy,
    input wire        in_ev_fire,
    input wire        in_ev_late,
    input wire        in_ev_sync_moved,
    input wire [17:0] cnv_cf_rd_data,
    input wire [ 1:0] bfg_sat,
    input wire [ 1:0] cnv_sat,
    input wire [ 1:0] out_sat,
    input wire [31:0] adp_rdata,
    input wire        adp_err,
    input wire        adp_busy,
    input wire [ 4:0] adp_events
);

  `include "tmo_defs.vh"

  // Clocks from a request to its response: a push verdict, or a window
  // access that waits out one engine access before its own.
  localparam integer WR_BOUND = TMO_PUSH_CLK + 3;
  localparam integer RD_BOUND = 6;
  localparam integer WAIT_W = 4;

  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire csr_push_req;
  wire csr_cf_rd_req;
  wire csr_adp_wr;
  wire csr_adp_rd;
  reg  cnv_cf_rd_valid;
  reg  adp_ack;

  tmo_csr #(
      .CROSS_EN(1),
      .ADP_EN  (ADP_EN)
  ) u_csr (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (),
      .s_axil_rresp    (),
      .irq             (),
      .csr_tx_en       (),
      .csr_bypass      (),
      .csr_gain        (),
      .csr_shift       (),
      .csr_txon_dly    (),
      .csr_sync_load   (),
      .csr_gain_wr     (),
      .csr_push_req    (csr_push_req),
      .csr_push_bank   (),
      .csr_push_idx    (),
      .csr_flush_host  (),
      .in_push_done    (in_push_done),
      .in_push_ok      (in_push_ok),
      .in_push_rej     (in_push_rej),
      .in_count        (in_count),
      .in_active_bank  (in_active_bank),
      .in_bank_lock    (in_bank_lock),
      .in_draining     (in_draining),
      .in_swq_count    (in_swq_count),
      .in_swq_eng_count(in_swq_eng_count),
      .in_push_busy    (in_push_busy),
      .in_sync_busy    (in_sync_busy),
      .in_ev_fire      (in_ev_fire),
      .in_ev_late      (in_ev_late),
      .in_ev_sync_moved(in_ev_sync_moved),
      .csr_cf_we       (),
      .csr_cf_bank     (),
      .csr_cf_addr     (),
      .csr_cf_im       (),
      .csr_cf_data     (),
      .csr_cf_rd_req   (csr_cf_rd_req),
      .csr_cf_rd_bank  (),
      .csr_cf_rd_addr  (),
      .csr_cf_rd_im    (),
      .cnv_cf_rd_valid (cnv_cf_rd_valid),
      .cnv_cf_rd_data  (cnv_cf_rd_data),
      .bfg_sat         (bfg_sat),
      .cnv_sat         (cnv_sat),
      .out_sat         (out_sat),
      .csr_adp_wr      (csr_adp_wr),
      .csr_adp_rd      (csr_adp_rd),
      .csr_adp_addr    (),
      .csr_adp_wdata   (),
      .adp_ack         (adp_ack),
      .adp_rdata       (adp_rdata),
      .adp_err         (adp_err),
      .adp_busy        (adp_busy),
      .adp_events      (adp_events)
  );

  // FIRST CLOCK IN RESET
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // COEFFICIENT READ AND ENGINE WINDOW
  // The banks answer a read two clocks after the request and the engine
  // answers every access in the next clock.
  reg cf_rd_req_d;

  always @(posedge clk) begin
    cf_rd_req_d     <= rst_n & csr_cf_rd_req;
    cnv_cf_rd_valid <= rst_n & cf_rd_req_d;
    adp_ack         <= rst_n & (csr_adp_wr | csr_adp_rd);
  end

  // PUSH VERDICT
  // Only for a waiting push, within the queue's own bound.
  reg [WAIT_W-1:0] push_wait = {WAIT_W{1'b0}};

  always @(posedge clk) begin
    push_wait <= (rst_n & csr_push_req & ~in_push_done) ? push_wait + 1'b1 : {WAIT_W{1'b0}};
  end

  always @* begin
    assume (!in_push_done || csr_push_req);
    assume (in_push_done || push_wait < TMO_PUSH_CLK);
  end

  // MASTER
  // Valid, address and data hold until the handshake, and nothing is
  // offered in reset.
  reg        aw_hold = 1'b0;
  reg        w_hold = 1'b0;
  reg        ar_hold = 1'b0;
  reg [11:0] awaddr_q;
  reg [31:0] wdata_q;
  reg [ 3:0] wstrb_q;
  reg [11:0] araddr_q;

  always @(posedge clk) begin
    aw_hold  <= rst_n & s_axil_awvalid & ~s_axil_awready;
    w_hold   <= rst_n & s_axil_wvalid & ~s_axil_wready;
    ar_hold  <= rst_n & s_axil_arvalid & ~s_axil_arready;
    awaddr_q <= s_axil_awaddr;
    wdata_q  <= s_axil_wdata;
    wstrb_q  <= s_axil_wstrb;
    araddr_q <= s_axil_araddr;
  end

  always @* begin
    assume (started || !rst_n);
    if (!rst_n) begin
      assume (!s_axil_awvalid && !s_axil_wvalid && !s_axil_arvalid);
    end
    if (rst_n && aw_hold) begin
      assume (s_axil_awvalid && s_axil_awaddr == awaddr_q);
    end
    if (rst_n && w_hold) begin
      assume (s_axil_wvalid && s_axil_wdata == wdata_q && s_axil_wstrb == wstrb_q);
    end
    if (rst_n && ar_hold) begin
      assume (s_axil_arvalid && s_axil_araddr == araddr_q);
    end
  end

  // OUTSTANDING REQUESTS
  // Reset abandons a transfer in flight.
  wire aw_fire = s_axil_awvalid & s_axil_awready;
  wire w_fire = s_axil_wvalid & s_axil_wready;
  wire b_fire = s_axil_bvalid & s_axil_bready;
  wire ar_fire = s_axil_arvalid & s_axil_arready;
  wire r_fire = s_axil_rvalid & s_axil_rready;

  reg [1:0] wr_open = 2'd0;
  reg [1:0] rd_open = 2'd0;
  reg [WAIT_W-1:0] wr_wait = {WAIT_W{1'b0}};
  reg [WAIT_W-1:0] rd_wait = {WAIT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_open <= 2'd0;
      rd_open <= 2'd0;
      wr_wait <= {WAIT_W{1'b0}};
      rd_wait <= {WAIT_W{1'b0}};
    end else begin
      wr_open <= wr_open + {1'b0, aw_fire} - {1'b0, b_fire};
      rd_open <= rd_open + {1'b0, ar_fire} - {1'b0, r_fire};
      wr_wait <= (wr_open != 2'd0 && !s_axil_bvalid) ? wr_wait + 1'b1 : {WAIT_W{1'b0}};
      rd_wait <= (rd_open != 2'd0 && !s_axil_rvalid) ? rd_wait + 1'b1 : {WAIT_W{1'b0}};
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready);
    end
    if (rst_n) begin
      assert (aw_fire == w_fire);
      assert (wr_open <= 2'd1);
      assert (rd_open <= 2'd1);
      assert (!aw_fire || wr_open == 2'd0 || b_fire);
      assert (!ar_fire || rd_open == 2'd0 || r_fire);
      assert (!s_axil_bvalid || wr_open == 2'd1);
      assert (!s_axil_rvalid || rd_open == 2'd1);
      assert (wr_wait < WR_BOUND);
      assert (rd_wait < RD_BOUND);
    end
  end

endmodule
