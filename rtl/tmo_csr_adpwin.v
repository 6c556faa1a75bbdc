// Host accesses to the adaptation window, passed to the engine one at a time.
module tmo_csr_adpwin (
    input  wire        clk,
    input  wire        rst_n,
    // accepted host accesses
    input  wire        win_wr_req,
    input  wire [ 7:0] win_wr_addr,
    input  wire [31:0] win_wr_data,
    input  wire        win_rd_req,
    input  wire [ 7:0] win_rd_addr,
    output wire        win_wr_done,
    output wire        win_rd_done,
    // engine side
    output wire        csr_adp_wr,
    output wire        csr_adp_rd,
    output wire [ 7:0] csr_adp_addr,
    output wire [31:0] csr_adp_wdata,
    input  wire        adp_ack
);

  localparam integer OFS_W = 8;
  localparam integer DATA_W = 32;

  reg               wr_pend_q;  // accepted, not yet sent
  reg               rd_pend_q;
  reg               wait_q;  // sent, ack outstanding
  reg               wait_rd_q;
  reg               wr_pulse_q;
  reg               rd_pulse_q;
  reg  [ OFS_W-1:0] wr_addr_q;
  reg  [ OFS_W-1:0] rd_addr_q;
  reg  [DATA_W-1:0] wr_data_q;

  // ISSUE
  // A read accepted in the clock of a write is sent first, so it returns the
  // value before the write.
  wire              wr_want = wr_pend_q | win_wr_req;
  wire              rd_want = rd_pend_q | win_rd_req;
  wire              win_free = ~wait_q | adp_ack;
  wire              issue_rd = win_free & rd_want;
  wire              issue_wr = win_free & wr_want & ~rd_want;
  wire              acked = wait_q & adp_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pend_q  <= 1'b0;
      rd_pend_q  <= 1'b0;
      wait_q     <= 1'b0;
      wait_rd_q  <= 1'b0;
      wr_pulse_q <= 1'b0;
      rd_pulse_q <= 1'b0;
    end else begin
      wr_pend_q  <= wr_want & ~issue_wr;
      rd_pend_q  <= rd_want & ~issue_rd;
      wait_q     <= issue_rd | issue_wr | (wait_q & ~adp_ack);
      wr_pulse_q <= issue_wr;
      rd_pulse_q <= issue_rd;
      if (issue_rd | issue_wr) begin
        wait_rd_q <= issue_rd;
      end
    end
  end

  // ACCESS HOLD
  // Address and data stay put until the next access of the same kind, which
  // cannot be accepted before this one is answered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= {OFS_W{1'b0}};
      wr_data_q <= {DATA_W{1'b0}};
      rd_addr_q <= {OFS_W{1'b0}};
    end else begin
      if (win_wr_req) begin
        wr_addr_q <= win_wr_addr;
        wr_data_q <= win_wr_data;
      end
      if (win_rd_req) begin
        rd_addr_q <= win_rd_addr;
      end
    end
  end

  assign csr_adp_wr    = wr_pulse_q;
  assign csr_adp_rd    = rd_pulse_q;
  assign csr_adp_addr  = wait_rd_q ? rd_addr_q : wr_addr_q;
  assign csr_adp_wdata = wr_data_q;
  assign win_wr_done   = acked & ~wait_rd_q;
  assign win_rd_done   = acked & wait_rd_q;

endmodule
