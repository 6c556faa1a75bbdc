// Adaptation side of a build without it: observation taken and dropped, engine at rest.
module tmo_adp_none (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_axis_obs_tvalid,
    output wire        s_axis_obs_tready,
    input  wire [63:0] s_axis_obs_tdata,
    input  wire        csr_adp_wr,
    input  wire        csr_adp_rd,
    output wire        adp_ack,
    output wire [31:0] adp_rdata,
    output wire        adp_err,
    output wire        adp_busy,
    output wire [ 4:0] adp_events,
    output wire        eng_push_req,
    output wire        eng_push_bank,
    output wire [63:0] eng_push_idx,
    output wire        eng_push_revert,
    output wire        eng_flush,
    output wire        eng_cf_we,
    output wire        eng_cf_bank,
    output wire [ 5:0] eng_cf_addr,
    output wire [17:0] eng_cf_re,
    output wire [17:0] eng_cf_im,
    output wire        eng_cf_rd_req,
    output wire        eng_cf_rd_bank,
    output wire [ 5:0] eng_cf_rd_addr
);

  reg obs_ready;
  reg win_ack;

  // Ready follows the synchronized reset, like the transmit port.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_ready <= 1'b0;
      win_ack   <= 1'b0;
    end else begin
      obs_ready <= 1'b1;
      win_ack   <= csr_adp_wr | csr_adp_rd;
    end
  end

  assign s_axis_obs_tready = obs_ready;
  assign adp_ack           = win_ack;
  assign adp_rdata         = 32'd0;
  assign adp_err           = 1'b0;
  assign adp_busy          = 1'b0;
  assign adp_events        = 5'd0;
  assign eng_push_req      = 1'b0;
  assign eng_push_bank     = 1'b0;
  assign eng_push_idx      = 64'd0;
  assign eng_push_revert   = 1'b0;
  assign eng_flush         = 1'b0;
  assign eng_cf_we         = 1'b0;
  assign eng_cf_bank       = 1'b0;
  assign eng_cf_addr       = 6'd0;
  assign eng_cf_re         = 18'd0;
  assign eng_cf_im         = 18'd0;
  assign eng_cf_rd_req     = 1'b0;
  assign eng_cf_rd_bank    = 1'b0;
  assign eng_cf_rd_addr    = 6'd0;

  // Observation data is not used in this build.
  wire unused_obs = ^{s_axis_obs_tvalid, s_axis_obs_tdata};

endmodule
