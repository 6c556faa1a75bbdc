// AXI4-Lite handshake of the register block, one write and one read in flight.
module tmo_csr_axil (
    input  wire        clk,
    input  wire        rst_n,
    // AXI4-Lite handshakes
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    // register side
    output wire        axil_wr_accept,
    output wire        axil_rd_accept,
    input  wire        csr_wr_done,
    input  wire [ 1:0] csr_wr_resp,
    input  wire        csr_rd_done,
    input  wire [31:0] csr_rd_data,
    input  wire [ 1:0] csr_rd_resp
);

  `include "tmo_regs.vh"

  localparam integer DATA_W = TMO_AXIL_DATA_W;
  localparam integer RESP_W = 2;

  reg               wr_open_q;  // no write in flight, out of reset
  reg               wr_busy_q;
  reg               bvalid_q;
  reg  [RESP_W-1:0] bresp_q;
  reg               rd_open_q;  // no read in flight, out of reset
  reg               rd_busy_q;
  reg               rvalid_q;
  reg  [DATA_W-1:0] rdata_q;
  reg  [RESP_W-1:0] rresp_q;

  wire              wr_accept = s_axil_awvalid & s_axil_wvalid & wr_open_q;
  wire              wr_finish = bvalid_q & s_axil_bready;
  wire              rd_accept = s_axil_arvalid & rd_open_q;
  wire              rd_finish = rvalid_q & s_axil_rready;

  wire              wr_busy_next = (wr_busy_q | wr_accept) & ~wr_finish;
  wire              rd_busy_next = (rd_busy_q | rd_accept) & ~rd_finish;

  // WRITE CHANNELS
  // AWREADY and WREADY wait for both valids, so the address and data
  // handshakes always fall on the same edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open_q <= 1'b0;
      wr_busy_q <= 1'b0;
    end else begin
      wr_open_q <= ~wr_busy_next;
      wr_busy_q <= wr_busy_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= TMO_RESP_OKAY;
    end else if (csr_wr_done) begin
      bvalid_q <= 1'b1;
      bresp_q  <= csr_wr_resp;
    end else if (wr_finish) begin
      bvalid_q <= 1'b0;
    end
  end

  // READ CHANNELS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open_q <= 1'b0;
      rd_busy_q <= 1'b0;
    end else begin
      rd_open_q <= ~rd_busy_next;
      rd_busy_q <= rd_busy_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rdata_q  <= {DATA_W{1'b0}};
      rresp_q  <= TMO_RESP_OKAY;
    end else if (csr_rd_done) begin
      rvalid_q <= 1'b1;
      rdata_q  <= csr_rd_data;
      rresp_q  <= csr_rd_resp;
    end else if (rd_finish) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axil_awready = wr_accept;
  assign s_axil_wready  = wr_accept;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;
  assign s_axil_arready = rd_open_q;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = rresp_q;
  assign axil_wr_accept = wr_accept;
  assign axil_rd_accept = rd_accept;

endmodule
