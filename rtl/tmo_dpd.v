// Digital predistortion engine for one transmit path, two samples per clock.
module tmo_dpd #(
    parameter integer CROSS_EN = 1,
    parameter integer ADP_EN   = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    // transmit in
    input  wire        s_axis_tx_tvalid,
    output wire        s_axis_tx_tready,
    input  wire [63:0] s_axis_tx_tdata,
    // transmit out
    output wire        m_axis_tx_tvalid,
    output wire [63:0] m_axis_tx_tdata,
    // observation in
    input  wire        s_axis_obs_tvalid,
    output wire        s_axis_obs_tready,
    input  wire [63:0] s_axis_obs_tdata,
    // timing
    input  wire        sync,
    input  wire        tx_on,
    // host
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        irq
);

  `include "tmo_defs.vh"

  localparam integer LANES = TMO_LANES;
  localparam integer TERMS_W = LANES * TMO_TERMS_MAX * TMO_TERM_W;

  // RESET
  wire               rst_sync_n;

  // SETTINGS
  wire               csr_tx_en;
  wire               csr_bypass;
  wire [       15:0] csr_gain;
  wire [       23:0] csr_shift;
  wire [        7:0] csr_txon_dly;
  wire [       63:0] csr_sync_load;
  wire               csr_gain_wr;

  // SWAP QUEUE
  wire               csr_push_req;
  wire               csr_push_bank;
  wire [       63:0] csr_push_idx;
  wire               csr_flush_host;
  wire               in_push_done;
  wire               in_push_ok;
  wire [        2:0] in_push_rej;
  wire               eng_push_req;
  wire               eng_push_bank;
  wire [       63:0] eng_push_idx;
  wire               eng_push_revert;
  wire               eng_flush;
  wire               in_eng_push_done;
  wire               in_eng_push_ok;
  wire [       63:0] in_count;
  wire               in_active_bank;
  wire [        1:0] in_bank_lock;
  wire               in_draining;
  wire [        2:0] in_swq_count;
  wire [        2:0] in_swq_eng_count;
  wire               in_push_busy;
  wire               in_sync_busy;
  wire               in_ev_fire;
  wire               in_ev_fire_bank;
  wire [        1:0] in_ev_fire_src;
  wire               in_ev_late;
  wire               in_ev_sync_moved;

  // STAGE 1
  wire               in_valid_s1;
  wire [       63:0] in_data_s1;
  wire [       63:0] in_idx_s1;
  wire [        1:0] in_bank_s1;
  wire [        1:0] in_byp_s1;
  wire [        1:0] in_txon_s1;
  wire               in_txen_s1;
  wire               in_gap_s1;
  wire               in_sync_s1;
  wire [       15:0] in_gain_s1;
  wire [       23:0] in_shift_s1;

  // BASIS
  wire               bfg_valid_s18;
  wire [       63:0] bfg_data_s18;
  wire [        1:0] bfg_bank_s17;
  wire [TERMS_W-1:0] bfg_terms_s18;
  wire [        1:0] bfg_sat_s16;

  // CONVOLUTION
  wire [       63:0] cnv_data_s27;
  wire [        1:0] cnv_sat_s27;
  wire               csr_cf_we;
  wire               csr_cf_bank;
  wire [        5:0] csr_cf_addr;
  wire               csr_cf_im;
  wire [       17:0] csr_cf_data;
  wire               csr_cf_rd_req;
  wire               csr_cf_rd_bank;
  wire [        5:0] csr_cf_rd_addr;
  wire               csr_cf_rd_im;
  wire               cnv_cf_rd_valid;
  wire [       17:0] cnv_cf_rd_data;
  wire               eng_cf_we;
  wire               eng_cf_bank;
  wire [        5:0] eng_cf_addr;
  wire [       17:0] eng_cf_re;
  wire [       17:0] eng_cf_im;
  wire               eng_cf_rd_req;
  wire               eng_cf_rd_bank;
  wire [        5:0] eng_cf_rd_addr;
  wire               cnv_eng_rd_valid;
  wire [       35:0] cnv_eng_rd_data;

  // OUTPUT
  wire [        1:0] out_sat_s31;

  // ADAPTATION WINDOW
  wire               csr_adp_wr;
  wire               csr_adp_rd;
  wire [        7:0] csr_adp_addr;
  wire [       31:0] csr_adp_wdata;
  wire               adp_ack;
  wire [       31:0] adp_rdata;
  wire               adp_err;
  wire               adp_busy;
  wire [        4:0] adp_events;

  tmo_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  tmo_in u_in (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .s_axis_tx_tvalid(s_axis_tx_tvalid),
      .s_axis_tx_tready(s_axis_tx_tready),
      .s_axis_tx_tdata (s_axis_tx_tdata),
      .sync            (sync),
      .tx_on           (tx_on),
      .csr_tx_en       (csr_tx_en),
      .csr_bypass      (csr_bypass),
      .csr_gain        (csr_gain),
      .csr_shift       (csr_shift),
      .csr_txon_dly    (csr_txon_dly),
      .csr_sync_load   (csr_sync_load),
      .csr_push_req    (csr_push_req),
      .csr_push_bank   (csr_push_bank),
      .csr_push_idx    (csr_push_idx),
      .csr_flush_host  (csr_flush_host),
      .in_push_done    (in_push_done),
      .in_push_ok      (in_push_ok),
      .in_push_rej     (in_push_rej),
      .eng_push_req    (eng_push_req),
      .eng_push_bank   (eng_push_bank),
      .eng_push_idx    (eng_push_idx),
      .eng_push_revert (eng_push_revert),
      .eng_flush       (eng_flush),
      .in_eng_push_done(in_eng_push_done),
      .in_eng_push_ok  (in_eng_push_ok),
      .in_valid_s1     (in_valid_s1),
      .in_data_s1      (in_data_s1),
      .in_idx_s1       (in_idx_s1),
      .in_bank_s1      (in_bank_s1),
      .in_byp_s1       (in_byp_s1),
      .in_txon_s1      (in_txon_s1),
      .in_txen_s1      (in_txen_s1),
      .in_gap_s1       (in_gap_s1),
      .in_sync_s1      (in_sync_s1),
      .in_gain_s1      (in_gain_s1),
      .in_shift_s1     (in_shift_s1),
      .in_count        (in_count),
      .in_active_bank  (in_active_bank),
      .in_bank_lock    (in_bank_lock),
      .in_draining     (in_draining),
      .in_swq_count    (in_swq_count),
      .in_swq_eng_count(in_swq_eng_count),
      .in_push_busy    (in_push_busy),
      .in_sync_busy    (in_sync_busy),
      .in_ev_fire      (in_ev_fire),
      .in_ev_fire_bank (in_ev_fire_bank),
      .in_ev_fire_src  (in_ev_fire_src),
      .in_ev_late      (in_ev_late),
      .in_ev_sync_moved(in_ev_sync_moved)
  );

  tmo_bfg #(
      .LANES   (LANES),
      .CROSS_EN(CROSS_EN)
  ) u_bfg (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .in_valid_s1  (in_valid_s1),
      .in_data_s1   (in_data_s1),
      .in_bank_s1   (in_bank_s1),
      .in_shift_s1  (in_shift_s1),
      .bfg_valid_s18(bfg_valid_s18),
      .bfg_data_s18 (bfg_data_s18),
      .bfg_bank_s17 (bfg_bank_s17),
      .bfg_terms_s18(bfg_terms_s18),
      .bfg_sat_s16  (bfg_sat_s16)
  );

  tmo_cnv #(
      .CROSS_EN(CROSS_EN)
  ) u_cnv (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .bfg_valid_s18   (bfg_valid_s18),
      .bfg_data_s18    (bfg_data_s18),
      .bfg_bank_s17    (bfg_bank_s17),
      .bfg_terms_s18   (bfg_terms_s18),
      .cnv_data_s27    (cnv_data_s27),
      .cnv_sat_s27     (cnv_sat_s27),
      .in_bank_lock    (in_bank_lock),
      .csr_cf_we       (csr_cf_we),
      .csr_cf_bank     (csr_cf_bank),
      .csr_cf_addr     (csr_cf_addr),
      .csr_cf_im       (csr_cf_im),
      .csr_cf_data     (csr_cf_data),
      .csr_cf_rd_req   (csr_cf_rd_req),
      .csr_cf_rd_bank  (csr_cf_rd_bank),
      .csr_cf_rd_addr  (csr_cf_rd_addr),
      .csr_cf_rd_im    (csr_cf_rd_im),
      .cnv_cf_rd_valid (cnv_cf_rd_valid),
      .cnv_cf_rd_data  (cnv_cf_rd_data),
      .eng_cf_we       (eng_cf_we),
      .eng_cf_bank     (eng_cf_bank),
      .eng_cf_addr     (eng_cf_addr),
      .eng_cf_re       (eng_cf_re),
      .eng_cf_im       (eng_cf_im),
      .eng_cf_rd_req   (eng_cf_rd_req),
      .eng_cf_rd_bank  (eng_cf_rd_bank),
      .eng_cf_rd_addr  (eng_cf_rd_addr),
      .cnv_eng_rd_valid(cnv_eng_rd_valid),
      .cnv_eng_rd_data (cnv_eng_rd_data)
  );

  tmo_out u_out (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .in_valid_s1     (in_valid_s1),
      .in_data_s1      (in_data_s1),
      .in_byp_s1       (in_byp_s1),
      .in_txon_s1      (in_txon_s1),
      .in_txen_s1      (in_txen_s1),
      .in_gain_s1      (in_gain_s1),
      .cnv_data_s27    (cnv_data_s27),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .out_sat_s31     (out_sat_s31)
  );

  tmo_csr #(
      .CROSS_EN(CROSS_EN),
      .ADP_EN  (ADP_EN)
  ) u_csr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .irq             (irq),
      .csr_tx_en       (csr_tx_en),
      .csr_bypass      (csr_bypass),
      .csr_gain        (csr_gain),
      .csr_shift       (csr_shift),
      .csr_txon_dly    (csr_txon_dly),
      .csr_sync_load   (csr_sync_load),
      .csr_gain_wr     (csr_gain_wr),
      .csr_push_req    (csr_push_req),
      .csr_push_bank   (csr_push_bank),
      .csr_push_idx    (csr_push_idx),
      .csr_flush_host  (csr_flush_host),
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
      .csr_cf_we       (csr_cf_we),
      .csr_cf_bank     (csr_cf_bank),
      .csr_cf_addr     (csr_cf_addr),
      .csr_cf_im       (csr_cf_im),
      .csr_cf_data     (csr_cf_data),
      .csr_cf_rd_req   (csr_cf_rd_req),
      .csr_cf_rd_bank  (csr_cf_rd_bank),
      .csr_cf_rd_addr  (csr_cf_rd_addr),
      .csr_cf_rd_im    (csr_cf_rd_im),
      .cnv_cf_rd_valid (cnv_cf_rd_valid),
      .cnv_cf_rd_data  (cnv_cf_rd_data),
      .bfg_sat         (bfg_sat_s16),
      .cnv_sat         (cnv_sat_s27),
      .out_sat         (out_sat_s31),
      .csr_adp_wr      (csr_adp_wr),
      .csr_adp_rd      (csr_adp_rd),
      .csr_adp_addr    (csr_adp_addr),
      .csr_adp_wdata   (csr_adp_wdata),
      .adp_ack         (adp_ack),
      .adp_rdata       (adp_rdata),
      .adp_err         (adp_err),
      .adp_busy        (adp_busy),
      .adp_events      (adp_events)
  );

  // ADAPTATION SIDE
  generate
    if (ADP_EN != 0) begin : g_adp
      tmo_adp #(
          .CROSS_EN(CROSS_EN)
      ) u_adp (
          .clk(clk),
          .rst_n(rst_sync_n),
          .s_axis_obs_tvalid(s_axis_obs_tvalid),
          .s_axis_obs_tready(s_axis_obs_tready),
          .s_axis_obs_tdata(s_axis_obs_tdata),
          .csr_adp_wr(csr_adp_wr),
          .csr_adp_rd(csr_adp_rd),
          .csr_adp_addr(csr_adp_addr),
          .csr_adp_wdata(csr_adp_wdata),
          .adp_ack(adp_ack),
          .adp_rdata(adp_rdata),
          .adp_err(adp_err),
          .adp_busy(adp_busy),
          .adp_events(adp_events),
          .csr_gain_wr(csr_gain_wr),
          .in_valid_s1(in_valid_s1),
          .in_data_s1(in_data_s1),
          .in_idx_s1(in_idx_s1),
          .in_bank_s1(in_bank_s1),
          .in_byp_s1(in_byp_s1),
          .in_txon_s1(in_txon_s1),
          .in_txen_s1(in_txen_s1),
          .in_gap_s1(in_gap_s1),
          .in_sync_s1(in_sync_s1),
          .in_shift_s1(in_shift_s1),
          .in_count(in_count),
          .in_bank_lock(in_bank_lock),
          .in_draining(in_draining),
          .in_swq_count(in_swq_count),
          .in_push_busy(in_push_busy),
          .in_sync_busy(in_sync_busy),
          .in_ev_fire(in_ev_fire),
          .in_ev_fire_src(in_ev_fire_src),
          .in_ev_sync_moved(in_ev_sync_moved),
          .in_eng_push_done(in_eng_push_done),
          .in_eng_push_ok(in_eng_push_ok),
          .eng_push_req(eng_push_req),
          .eng_push_bank(eng_push_bank),
          .eng_push_idx(eng_push_idx),
          .eng_push_revert(eng_push_revert),
          .eng_flush(eng_flush),
          .eng_cf_we(eng_cf_we),
          .eng_cf_bank(eng_cf_bank),
          .eng_cf_addr(eng_cf_addr),
          .eng_cf_re(eng_cf_re),
          .eng_cf_im(eng_cf_im),
          .eng_cf_rd_req(eng_cf_rd_req),
          .eng_cf_rd_bank(eng_cf_rd_bank),
          .eng_cf_rd_addr(eng_cf_rd_addr),
          .cnv_eng_rd_valid(cnv_eng_rd_valid),
          .cnv_eng_rd_data(cnv_eng_rd_data)
      );
    end else begin : g_no_adp
      tmo_adp_none u_adp_none (
          .clk(clk),
          .rst_n(rst_sync_n),
          .s_axis_obs_tvalid(s_axis_obs_tvalid),
          .s_axis_obs_tready(s_axis_obs_tready),
          .s_axis_obs_tdata(s_axis_obs_tdata),
          .csr_adp_wr(csr_adp_wr),
          .csr_adp_rd(csr_adp_rd),
          .csr_adp_addr(csr_adp_addr),
          .csr_adp_wdata(csr_adp_wdata),
          .adp_ack(adp_ack),
          .adp_rdata(adp_rdata),
          .adp_err(adp_err),
          .adp_busy(adp_busy),
          .adp_events(adp_events),
          .csr_gain_wr(csr_gain_wr),
          .in_valid_s1(in_valid_s1),
          .in_data_s1(in_data_s1),
          .in_idx_s1(in_idx_s1),
          .in_bank_s1(in_bank_s1),
          .in_byp_s1(in_byp_s1),
          .in_txon_s1(in_txon_s1),
          .in_txen_s1(in_txen_s1),
          .in_gap_s1(in_gap_s1),
          .in_sync_s1(in_sync_s1),
          .in_shift_s1(in_shift_s1),
          .in_count(in_count),
          .in_bank_lock(in_bank_lock),
          .in_draining(in_draining),
          .in_swq_count(in_swq_count),
          .in_push_busy(in_push_busy),
          .in_sync_busy(in_sync_busy),
          .in_ev_fire(in_ev_fire),
          .in_ev_fire_src(in_ev_fire_src),
          .in_ev_sync_moved(in_ev_sync_moved),
          .in_eng_push_done(in_eng_push_done),
          .in_eng_push_ok(in_eng_push_ok),
          .eng_push_req(eng_push_req),
          .eng_push_bank(eng_push_bank),
          .eng_push_idx(eng_push_idx),
          .eng_push_revert(eng_push_revert),
          .eng_flush(eng_flush),
          .eng_cf_we(eng_cf_we),
          .eng_cf_bank(eng_cf_bank),
          .eng_cf_addr(eng_cf_addr),
          .eng_cf_re(eng_cf_re),
          .eng_cf_im(eng_cf_im),
          .eng_cf_rd_req(eng_cf_rd_req),
          .eng_cf_rd_bank(eng_cf_rd_bank),
          .eng_cf_rd_addr(eng_cf_rd_addr),
          .cnv_eng_rd_valid(cnv_eng_rd_valid),
          .cnv_eng_rd_data(cnv_eng_rd_data)
      );
    end
  endgenerate

endmodule
