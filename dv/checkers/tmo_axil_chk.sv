module tmo_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        csr_push_req,
    input logic        csr_push_bank,
    input logic [63:0] csr_push_idx,
    input logic        in_push_done
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // Failed assertions, read by the testbench for its summary
  int unsigned failures = 0;

  // OUTSTANDING TRANSFERS
  logic wr_open;
  logic rd_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open <= 1'b0;
      rd_open <= 1'b0;
    end else begin
      if (aw_fire) begin
        wr_open <= 1'b1;
      end else if (b_fire) begin
        wr_open <= 1'b0;
      end
      if (ar_fire) begin
        rd_open <= 1'b1;
      end else if (r_fire) begin
        rd_open <= 1'b0;
      end
    end
  end

  // FIRST RESET
  // A run may start from a random state, so nothing is checked before the
  // first edge that sees reset low.
  bit seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  // RESET
  // Checked with reset low, so these carry no reset disable.
  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!seen_reset) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else begin
    failures++;
    $error("AXI4-Lite ready high in reset");
  end

  a_resp_low_in_reset :
  assert property (@(posedge clk) disable iff (!seen_reset) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid)
  else begin
    failures++;
    $error("AXI4-Lite response valid in reset");
  end

  a_no_accept_at_release :
  assert property (@(posedge clk) disable iff (!seen_reset) $rose(
      rst_n
  ) |-> !s_axil_awready && !s_axil_arready)
  else begin
    failures++;
    $error("AXI4-Lite transfer accepted in the clock of the reset release");
  end

  a_arready_after_release :
  assert property (@(posedge clk) disable iff (!seen_reset) $rose(
      rst_n
  ) |=> s_axil_arready || !rst_n)
  else begin
    failures++;
    $error("ARREADY did not rise in the clock after the reset release");
  end

  // MASTER SIDE, HELD BY THE TESTBENCH
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else begin
    failures++;
    $error("AWVALID dropped or AWADDR changed before AWREADY");
  end

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else begin
    failures++;
    $error("WVALID dropped or W payload changed before WREADY");
  end

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else begin
    failures++;
    $error("ARVALID dropped or ARADDR changed before ARREADY");
  end

  a_master_known :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) !$isunknown(
      {s_axil_awvalid, s_axil_wvalid, s_axil_arvalid, s_axil_bready, s_axil_rready}
  ))
  else begin
    failures++;
    $error("AXI4-Lite master control unknown");
  end

  // SLAVE SIDE
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else begin
    failures++;
    $error("BVALID dropped or BRESP changed before BREADY");
  end

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else begin
    failures++;
    $error("RVALID dropped or R payload changed before RREADY");
  end

  a_slave_known :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}
  ))
  else begin
    failures++;
    $error("AXI4-Lite slave control unknown");
  end

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR)
  else begin
    failures++;
    $error("BRESP neither OKAY nor SLVERR");
  end

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR)
  else begin
    failures++;
    $error("RRESP neither OKAY nor SLVERR");
  end

  // ONE WRITE AND ONE READ AT A TIME
  a_aw_with_w :
  assert property (@(posedge clk) disable iff (!seen_reset) s_axil_awready == s_axil_wready)
  else begin
    failures++;
    $error("AWREADY and WREADY differ");
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) aw_fire |-> !wr_open)
  else begin
    failures++;
    $error("write accepted while another is in flight");
  end

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) ar_fire |-> !rd_open)
  else begin
    failures++;
    $error("read accepted while another is in flight");
  end

  a_no_awready_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) wr_open |-> !s_axil_awready)
  else begin
    failures++;
    $error("AWREADY high with a write in flight");
  end

  a_no_arready_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) rd_open |-> !s_axil_arready)
  else begin
    failures++;
    $error("ARREADY high with a read in flight");
  end

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) s_axil_bvalid |-> wr_open)
  else begin
    failures++;
    $error("write response without an accepted write");
  end

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) s_axil_rvalid |-> rd_open)
  else begin
    failures++;
    $error("read response without an accepted read");
  end

  a_w_with_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) w_fire == aw_fire)
  else begin
    failures++;
    $error("write address and data accepted on different edges");
  end

  // HOST PUSH
  a_push_held :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      csr_push_req && !in_push_done |=>
      csr_push_req && $stable(
      csr_push_bank
  ) && $stable(
      csr_push_idx
  ))
  else begin
    failures++;
    $error("push request dropped or changed before its verdict");
  end

  a_push_released :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      csr_push_req && in_push_done |=> !csr_push_req)
  else begin
    failures++;
    $error("push request still high after its verdict");
  end

  a_push_in_write :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) csr_push_req |-> wr_open && !s_axil_bvalid)
  else begin
    failures++;
    $error("push request outside its write, or answered before the verdict");
  end

  a_done_with_push :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) in_push_done |-> csr_push_req)
  else begin
    failures++;
    $error("push verdict without a push request");
  end

endmodule

bind tmo_csr tmo_axil_chk u_tmo_axil_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .csr_push_req  (csr_push_req),
    .csr_push_bank (csr_push_bank),
    .csr_push_idx  (csr_push_idx),
    .in_push_done  (in_push_done)
);

// RESPONSE BOUND
// Twin of the formal proofs axil_adp and axil_noadp: every request gets its
// one response within a bound, provided that the swap queue, the banks and
// the engine answered as fast as the proof assumes (a push verdict within
// TMO_PUSH_CLK clocks, a coefficient read in two, an engine access in one).
// A transfer that waited on a slower answer is not timed.
module tmo_csr_fv_chk (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic csr_push_req,
    input logic in_push_done,
    input logic csr_cf_rd_req,
    input logic cnv_cf_rd_valid,
    input logic csr_adp_wr,
    input logic csr_adp_rd,
    input logic adp_ack
);

  `include "tmo_defs.vh"

  localparam int WR_BOUND = TMO_PUSH_CLK + 3;
  localparam int RD_BOUND = 6;

  logic [1:0] wr_open;
  logic [1:0] rd_open;
  int         wr_wait;
  int         rd_wait;
  int         push_wait;
  logic       cf_req_d1;
  logic       cf_req_d2;
  logic       adp_sent;
  logic       wr_slow;
  logic       rd_slow;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;
  wire late = (push_wait >= TMO_PUSH_CLK) || (cf_req_d2 != cnv_cf_rd_valid) ||
      (adp_sent != adp_ack);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open   <= 2'd0;
      rd_open   <= 2'd0;
      wr_wait   <= 0;
      rd_wait   <= 0;
      push_wait <= 0;
      cf_req_d1 <= 1'b0;
      cf_req_d2 <= 1'b0;
      adp_sent  <= 1'b0;
      wr_slow   <= 1'b0;
      rd_slow   <= 1'b0;
    end else begin
      wr_open   <= wr_open + 2'(aw_fire) - 2'(b_fire);
      rd_open   <= rd_open + 2'(ar_fire) - 2'(r_fire);
      wr_wait   <= (wr_open != 2'd0 && !s_axil_bvalid) ? wr_wait + 1 : 0;
      rd_wait   <= (rd_open != 2'd0 && !s_axil_rvalid) ? rd_wait + 1 : 0;
      push_wait <= (csr_push_req && !in_push_done) ? push_wait + 1 : 0;
      cf_req_d1 <= csr_cf_rd_req;
      cf_req_d2 <= cf_req_d1;
      adp_sent  <= csr_adp_wr | csr_adp_rd;
      wr_slow   <= (wr_open != 2'd0 || aw_fire) && !b_fire && (wr_slow || late);
      rd_slow   <= (rd_open != 2'd0 || ar_fire) && !r_fire && (rd_slow || late);
    end
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_open <= 2'd1 && (!s_axil_bvalid || wr_open == 2'd1))
  else $error("write responses and requests differ: %0d open", wr_open);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_open <= 2'd1 && (!s_axil_rvalid || rd_open == 2'd1))
  else $error("read responses and requests differ: %0d open", rd_open);

  a_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_slow |-> wr_wait < WR_BOUND)
  else $error("write answered after %0d clocks", wr_wait);

  a_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_slow |-> rd_wait < RD_BOUND)
  else $error("read answered after %0d clocks", rd_wait);

endmodule

bind tmo_csr tmo_csr_fv_chk u_csr_fv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .csr_push_req   (csr_push_req),
    .in_push_done   (in_push_done),
    .csr_cf_rd_req  (csr_cf_rd_req),
    .cnv_cf_rd_valid(cnv_cf_rd_valid),
    .csr_adp_wr     (csr_adp_wr),
    .csr_adp_rd     (csr_adp_rd),
    .adp_ack        (adp_ack)
);
