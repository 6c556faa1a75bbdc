// Adaptation side of a build without it: observation taken and dropped, engine at rest.
module tmo_adp_none (
    input  wire        clk,
    input  wire        rst_n,
    // observation
    input  wire        s_axis_obs_tvalid,
    output wire        s_axis_obs_tready,
    input  wire [63:0] s_axis_obs_tdata,
    // window
    input  wire        csr_adp_wr,
    input  wire        csr_adp_rd,
    input  wire [ 7:0] csr_adp_addr,
    input  wire [31:0] csr_adp_wdata,
    output wire        adp_ack,
    output wire [31:0] adp_rdata,
    output wire        adp_err,
    output wire        adp_busy,
    output wire [ 4:0] adp_events,
    input  wire        csr_gain_wr,
    // stage 1
    input  wire        in_valid_s1,
    input  wire [63:0] in_data_s1,
    input  wire [63:0] in_idx_s1,
    input  wire [ 1:0] in_bank_s1,
    input  wire [ 1:0] in_byp_s1,
    input  wire [ 1:0] in_txon_s1,
    input  wire        in_txen_s1,
    input  wire        in_gap_s1,
    input  wire        in_sync_s1,
    input  wire [23:0] in_shift_s1,
    // queue and banks
    input  wire [63:0] in_count,
    input  wire [ 1:0] in_bank_lock,
    input  wire        in_draining,
    input  wire [ 2:0] in_swq_count,
    input  wire        in_push_busy,
    input  wire        in_sync_busy,
    input  wire        in_ev_fire,
    input  wire [ 1:0] in_ev_fire_src,
    input  wire        in_ev_sync_moved,
    input  wire        in_eng_push_done,
    input  wire        in_eng_push_ok,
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
    output wire [ 5:0] eng_cf_rd_addr,
    input  wire        cnv_eng_rd_valid,
    input  wire [35:0] cnv_eng_rd_data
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

  // The transmit path's signals for the engine have no reader in this build.
  wire unused_inputs = ^{
    s_axis_obs_tvalid,
    s_axis_obs_tdata,
    csr_adp_addr,
    csr_adp_wdata,
    csr_gain_wr,
    in_valid_s1,
    in_data_s1,
    in_idx_s1,
    in_bank_s1,
    in_byp_s1,
    in_txon_s1,
    in_txen_s1,
    in_gap_s1,
    in_sync_s1,
    in_shift_s1,
    in_count,
    in_bank_lock,
    in_draining,
    in_swq_count,
    in_push_busy,
    in_sync_busy,
    in_ev_fire,
    in_ev_fire_src,
    in_ev_sync_moved,
    in_eng_push_done,
    in_eng_push_ok,
    cnv_eng_rd_valid,
    cnv_eng_rd_data
  };

endmodule
