// AXI4-Lite register file, status, interrupt and host access rules.
module tmo_csr #(
    parameter integer CROSS_EN = 1,
    parameter integer ADP_EN   = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    // AXI4-Lite slave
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
    output wire        irq,
    // settings
    output wire        csr_tx_en,
    output wire        csr_bypass,
    output wire [15:0] csr_gain,
    output wire [23:0] csr_shift,
    output wire [ 7:0] csr_txon_dly,
    output wire [63:0] csr_sync_load,
    output wire        csr_gain_wr,
    // swap queue
    output wire        csr_push_req,
    output wire        csr_push_bank,
    output wire [63:0] csr_push_idx,
    output wire        csr_flush_host,
    input  wire        in_push_done,
    input  wire        in_push_ok,
    input  wire [ 2:0] in_push_rej,
    input  wire [63:0] in_count,
    input  wire        in_active_bank,
    input  wire [ 1:0] in_bank_lock,
    input  wire        in_draining,
    input  wire [ 2:0] in_swq_count,
    input  wire [ 2:0] in_swq_eng_count,
    input  wire        in_push_busy,
    input  wire        in_sync_busy,
    input  wire        in_ev_fire,
    input  wire        in_ev_late,
    input  wire        in_ev_sync_moved,
    // coefficients
    output wire        csr_cf_we,
    output wire        csr_cf_bank,
    output wire [ 5:0] csr_cf_addr,
    output wire        csr_cf_im,
    output wire [17:0] csr_cf_data,
    output wire        csr_cf_rd_req,
    output wire        csr_cf_rd_bank,
    output wire [ 5:0] csr_cf_rd_addr,
    output wire        csr_cf_rd_im,
    input  wire        cnv_cf_rd_valid,
    input  wire [17:0] cnv_cf_rd_data,
    // saturation events, one bit per lane
    input  wire [ 1:0] bfg_sat,
    input  wire [ 1:0] cnv_sat,
    input  wire [ 1:0] out_sat,
    // adaptation window
    output wire        csr_adp_wr,
    output wire        csr_adp_rd,
    output wire [ 7:0] csr_adp_addr,
    output wire [31:0] csr_adp_wdata,
    input  wire        adp_ack,
    input  wire [31:0] adp_rdata,
    input  wire        adp_err,
    input  wire        adp_busy,
    input  wire [ 4:0] adp_events
);

  `include "tmo_defs.vh"
  `include "tmo_regs.vh"

  // BUILD
  localparam integer TERMS = (CROSS_EN != 0) ? TMO_TERMS_MAX : TMO_ALIGNED;
  localparam integer CROSS_BUILT = (CROSS_EN != 0) ? 1 : 0;
  localparam integer ADP_BUILT = (ADP_EN != 0) ? 1 : 0;
  localparam [31:0] FEATURES_VALUE = (TMO_LATENCY << TMO_FEAT_LAT_LSB) |
      (TERMS << TMO_FEAT_NCOEF_LSB) | (ADP_BUILT << TMO_FEAT_ADAPT) |
      (CROSS_BUILT << TMO_FEAT_CROSS);

  // FIELD WIDTHS
  localparam integer ADDR_W = TMO_AXIL_ADDR_W;
  localparam integer DATA_W = TMO_AXIL_DATA_W;
  localparam integer CTRL_W = 2;
  localparam integer TXON_W = TMO_TXON_DLY_W;
  localparam integer GAIN_W = TMO_GAIN_W;
  localparam integer SHIFT_W = TMO_ORDERS * TMO_SHIFT_W;
  localparam integer HALF_W = TMO_HALF_W;
  localparam integer STATUS_W = TMO_STATUS_BITS;
  localparam integer REASON_W = 3;
  localparam integer TERM_W = TMO_COEF_ADDR_W;
  localparam integer COEF_W = TMO_COEF_W;
  localparam integer CNT_W = TMO_CNT_W;
  localparam integer OFS_W = 8;  // byte offset inside the adaptation window
  localparam integer EVENTS_W = 5;
  localparam integer GROUPS = 3;
  localparam integer BYTE_W = 8;

  // ADDRESS FIELDS
  localparam integer WORD_LSB = 2;
  localparam integer WORD_W = ADDR_W - WORD_LSB;
  localparam integer SLOT_W = 3;  // eight words per read group
  localparam integer GROUP_LSB = WORD_LSB + SLOT_W;
  localparam integer FILE_LSB = GROUP_LSB + 2;  // register file 0x000..0x07F
  localparam integer COEF_IM_BIT = 2;
  localparam integer COEF_TERM_LSB = 3;
  localparam integer COEF_BANK_BIT = COEF_TERM_LSB + TERM_W;
  localparam integer COEF_PAGE_LSB = COEF_BANK_BIT + 1;
  localparam integer ADP_PAGE_LSB = OFS_W;
  localparam [ADDR_W-1:COEF_PAGE_LSB] COEF_PAGE = TMO_REG_COEF_BASE[ADDR_W-1:COEF_PAGE_LSB];
  localparam [ADDR_W-1:ADP_PAGE_LSB] ADP_PAGE = TMO_REG_ADP_BASE[ADDR_W-1:ADP_PAGE_LSB];
  localparam [TERM_W-1:0] TERM_END = TERMS[TERM_W-1:0];

  // AXI HANDSHAKE
  wire                axil_wr_accept;
  wire                axil_rd_accept;
  wire                csr_wr_done;
  wire [         1:0] csr_wr_resp;
  wire                csr_rd_done;
  wire [  DATA_W-1:0] csr_rd_data;
  wire [         1:0] csr_rd_resp;

  // REGISTERS
  reg  [  CTRL_W-1:0] ctrl_q;
  reg  [STATUS_W-1:0] status_q;
  reg  [STATUS_W-1:0] irq_en_q;
  reg  [  TXON_W-1:0] txon_dly_q;
  reg  [  GAIN_W-1:0] gain_q;
  reg  [ SHIFT_W-1:0] shift_q;
  reg  [  HALF_W-1:0] sync_lo_q;
  reg  [  HALF_W-1:0] sync_hi_q;
  reg  [  HALF_W-1:0] count_hi_q;
  reg  [  HALF_W-1:0] swap_idx_lo_q;
  reg  [  HALF_W-1:0] swap_idx_hi_q;
  reg  [REASON_W-1:0] reason_q;  // last push rejection
  reg                 irq_q;
  wire [   CNT_W-1:0] sat_bfg_count;
  wire [   CNT_W-1:0] sat_cnv_count;
  wire [   CNT_W-1:0] sat_out_count;

  // ACTIONS
  reg                 push_req_q;
  reg                 push_bank_q;
  reg                 flush_q;
  reg                 gain_wr_q;  // OUT_GAIN written, for the capture's GAIN_WR rule
  reg                 cf_we_q;
  reg                 cf_bank_q;
  reg  [  TERM_W-1:0] cf_addr_q;
  reg                 cf_im_q;
  reg  [  COEF_W-1:0] cf_data_q;
  reg                 cf_rd_req_q;
  reg                 cf_rd_wait_q;
  reg                 cf_rd_bank_q;
  reg  [  TERM_W-1:0] cf_rd_addr_q;
  reg                 cf_rd_im_q;

  // READ PIPELINE
  reg  [  DATA_W-1:0] group0_word;
  reg  [  DATA_W-1:0] group1_word;
  reg  [  DATA_W-1:0] group2_word;
  reg  [  DATA_W-1:0] group0_q;
  reg  [  DATA_W-1:0] group1_q;
  reg  [  DATA_W-1:0] group2_q;
  reg  [  GROUPS-1:0] rd_group_q;  // one-hot, zero for reserved addresses
  reg                 rd_count_q;  // COUNT_LO, taken live one clock later
  reg                 rd_file_q;  // answered from the register file
  reg  [  DATA_W-1:0] swap_status_view;

  // ADAPTATION WINDOW
  wire                win_wr_req;
  wire                win_rd_req;
  wire                win_wr_done;
  wire                win_rd_done;
  wire [  DATA_W-1:0] win_rdata;
  wire                win_err;
  wire                engine_busy;
  wire [EVENTS_W-1:0] engine_events;

  tmo_csr_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .axil_wr_accept(axil_wr_accept),
      .axil_rd_accept(axil_rd_accept),
      .csr_wr_done   (csr_wr_done),
      .csr_wr_resp   (csr_wr_resp),
      .csr_rd_done   (csr_rd_done),
      .csr_rd_data   (csr_rd_data),
      .csr_rd_resp   (csr_rd_resp)
  );

  // WRITE DECODE
  // Decoded from the ports in the accept clock, so that registers change at
  // the accept edge.
  wire [ADDR_W-1:0] wr_addr = s_axil_awaddr;
  wire [DATA_W-1:0] wr_mask;
  wire [DATA_W-1:0] wr_keep = ~wr_mask;
  wire [DATA_W-1:0] wr_set = s_axil_wdata & wr_mask;

  genvar lane_byte;
  generate
    for (lane_byte = 0; lane_byte < DATA_W / BYTE_W; lane_byte = lane_byte + 1) begin : g_mask
      assign wr_mask[lane_byte*BYTE_W+:BYTE_W] = {BYTE_W{s_axil_wstrb[lane_byte]}};
    end
  endgenerate

  wire [WORD_W-1:0] wr_word = wr_addr[ADDR_W-1:WORD_LSB];

  wire wr_ctrl = axil_wr_accept & (wr_word == TMO_REG_CTRL[ADDR_W-1:WORD_LSB]);
  wire wr_status = axil_wr_accept & (wr_word == TMO_REG_STATUS[ADDR_W-1:WORD_LSB]);
  wire wr_irq_en = axil_wr_accept & (wr_word == TMO_REG_IRQ_EN[ADDR_W-1:WORD_LSB]);
  wire wr_txon_dly = axil_wr_accept & (wr_word == TMO_REG_TXON_DLY[ADDR_W-1:WORD_LSB]);
  wire wr_gain = axil_wr_accept & (wr_word == TMO_REG_OUT_GAIN[ADDR_W-1:WORD_LSB]);
  wire wr_shift = axil_wr_accept & (wr_word == TMO_REG_SHIFT[ADDR_W-1:WORD_LSB]);
  wire wr_sync_lo = axil_wr_accept & (wr_word == TMO_REG_SYNC_LOAD_LO[ADDR_W-1:WORD_LSB]);
  wire wr_sync_hi = axil_wr_accept & (wr_word == TMO_REG_SYNC_LOAD_HI[ADDR_W-1:WORD_LSB]);
  wire wr_sat_bfg = axil_wr_accept & (wr_word == TMO_REG_SAT_BFG[ADDR_W-1:WORD_LSB]);
  wire wr_sat_cnv = axil_wr_accept & (wr_word == TMO_REG_SAT_CNV[ADDR_W-1:WORD_LSB]);
  wire wr_sat_out = axil_wr_accept & (wr_word == TMO_REG_SAT_OUT[ADDR_W-1:WORD_LSB]);
  wire wr_idx_lo = axil_wr_accept & (wr_word == TMO_REG_SWAP_IDX_LO[ADDR_W-1:WORD_LSB]);
  wire wr_idx_hi = axil_wr_accept & (wr_word == TMO_REG_SWAP_IDX_HI[ADDR_W-1:WORD_LSB]);
  wire wr_push_any = axil_wr_accept & (wr_word == TMO_REG_SWAP_PUSH[ADDR_W-1:WORD_LSB]);
  wire wr_swap_ctrl = axil_wr_accept & (wr_word == TMO_REG_SWAP_CTRL[ADDR_W-1:WORD_LSB]);

  wire wr_in_coef = wr_addr[ADDR_W-1:COEF_PAGE_LSB] == COEF_PAGE;
  wire wr_cf_bank = wr_addr[COEF_BANK_BIT];
  wire [TERM_W-1:0] wr_cf_term = wr_addr[COEF_BANK_BIT-1:COEF_TERM_LSB];
  wire wr_coef = axil_wr_accept & wr_in_coef & (wr_cf_term < TERM_END);
  wire wr_in_adp = wr_addr[ADDR_W-1:ADP_PAGE_LSB] == ADP_PAGE;

  // HOST ACCESS RULES
  // The lock is sampled at the accept edge, which is the lock of the clock
  // before that edge.
  wire cf_locked = in_bank_lock[wr_cf_bank] | engine_busy;
  wire cf_refused = wr_coef & cf_locked;
  wire cf_write = wr_coef & ~cf_locked;
  wire push_busy = wr_push_any & engine_busy;
  wire push_start = wr_push_any & ~engine_busy;
  wire push_verdict = push_req_q & in_push_done;
  wire push_rejected = push_verdict & ~in_push_ok;

  // WRITE RESPONSE
  wire wr_now = axil_wr_accept & ~push_start & ~win_wr_req;
  wire wr_now_err = push_busy | cf_refused;

  assign csr_wr_done = wr_now | push_verdict | win_wr_done;
  assign csr_wr_resp = (wr_now_err | push_rejected | (win_wr_done & win_err)) ?
      TMO_RESP_SLVERR : TMO_RESP_OKAY;

  // SETTINGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q     <= TMO_CTRL_RESET[CTRL_W-1:0];
      irq_en_q   <= {STATUS_W{1'b0}};
      txon_dly_q <= {TXON_W{1'b0}};
      gain_q     <= TMO_GAIN_RESET[GAIN_W-1:0];
      shift_q    <= {SHIFT_W{1'b0}};
      sync_lo_q  <= {HALF_W{1'b0}};
      sync_hi_q  <= {HALF_W{1'b0}};
      gain_wr_q  <= 1'b0;
    end else begin
      gain_wr_q <= wr_gain;
      if (wr_ctrl) begin
        ctrl_q <= (ctrl_q & wr_keep[CTRL_W-1:0]) | wr_set[CTRL_W-1:0];
      end
      if (wr_irq_en) begin
        irq_en_q <= (irq_en_q & wr_keep[STATUS_W-1:0]) | wr_set[STATUS_W-1:0];
      end
      if (wr_txon_dly) begin
        txon_dly_q <= (txon_dly_q & wr_keep[TXON_W-1:0]) | wr_set[TXON_W-1:0];
      end
      if (wr_gain) begin
        gain_q <= (gain_q & wr_keep[GAIN_W-1:0]) | wr_set[GAIN_W-1:0];
      end
      if (wr_shift) begin
        shift_q <= (shift_q & wr_keep[SHIFT_W-1:0]) | wr_set[SHIFT_W-1:0];
      end
      if (wr_sync_lo) begin
        sync_lo_q <= (sync_lo_q & wr_keep) | wr_set;
      end
      if (wr_sync_hi) begin
        sync_hi_q <= (sync_hi_q & wr_keep) | wr_set;
      end
    end
  end

  // SWAP PUSH AND FLUSH
  // SWAP_IDX cannot change while a push waits, since no second write is
  // accepted before the push is answered, so it drives the index directly.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_idx_lo_q <= {HALF_W{1'b0}};
      swap_idx_hi_q <= {HALF_W{1'b0}};
      push_req_q    <= 1'b0;
      push_bank_q   <= 1'b0;
      reason_q      <= {REASON_W{1'b0}};
      flush_q       <= 1'b0;
    end else begin
      if (wr_idx_lo) begin
        swap_idx_lo_q <= (swap_idx_lo_q & wr_keep) | wr_set;
      end
      if (wr_idx_hi) begin
        swap_idx_hi_q <= (swap_idx_hi_q & wr_keep) | wr_set;
      end
      if (push_start) begin
        push_req_q  <= 1'b1;
        push_bank_q <= s_axil_wdata[TMO_SWP_PUSH_BANK];
      end else if (push_verdict) begin
        push_req_q <= 1'b0;
      end
      if (push_busy) begin
        reason_q <= TMO_SWS_REJ_BUSY;
      end else if (push_rejected) begin
        reason_q <= in_push_rej;
      end
      flush_q <= wr_swap_ctrl & s_axil_wdata[TMO_SWP_CTRL_FLUSH];
    end
  end

  // COEFFICIENT WRITE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_we_q   <= 1'b0;
      cf_bank_q <= 1'b0;
      cf_addr_q <= {TERM_W{1'b0}};
      cf_im_q   <= 1'b0;
      cf_data_q <= {COEF_W{1'b0}};
    end else begin
      cf_we_q <= cf_write;
      if (cf_write) begin
        cf_bank_q <= wr_cf_bank;
        cf_addr_q <= wr_cf_term;
        cf_im_q   <= wr_addr[COEF_IM_BIT];
        cf_data_q <= s_axil_wdata[COEF_W-1:0];
      end
    end
  end

  // STATUS
  // An event in the clock of a W1C write keeps its bit set.
  wire [STATUS_W-1:0] status_event;
  wire [STATUS_W-1:0] status_clear = wr_status ? wr_set[STATUS_W-1:0] : {STATUS_W{1'b0}};

  assign status_event[TMO_ST_SWAP_FIRED] = in_ev_fire;
  assign status_event[TMO_ST_SWAP_REJECTED] = push_busy | push_rejected;
  assign status_event[TMO_ST_SWAP_LATE] = in_ev_late;
  assign status_event[TMO_ST_COEF_REFUSED] = cf_refused;
  assign status_event[TMO_ST_SAT_BFG] = |bfg_sat;
  assign status_event[TMO_ST_SAT_CNV] = |cnv_sat;
  assign status_event[TMO_ST_SAT_OUT] = |out_sat;
  assign status_event[TMO_ST_SYNC_MOVED] = in_ev_sync_moved;
  assign status_event[TMO_ST_CAP_ERROR:TMO_ST_ADP_DONE] = engine_events;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= {STATUS_W{1'b0}};
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_event;
      irq_q    <= |(status_q & irq_en_q);
    end
  end

  // SATURATION COUNTERS
  tmo_csr_satcnt #(
      .LANES(TMO_LANES),
      .CNT_W(CNT_W)
  ) u_sat_bfg (
      .clk      (clk),
      .rst_n    (rst_n),
      .sat_clear(wr_sat_bfg),
      .sat_lanes(bfg_sat),
      .sat_count(sat_bfg_count)
  );

  tmo_csr_satcnt #(
      .LANES(TMO_LANES),
      .CNT_W(CNT_W)
  ) u_sat_cnv (
      .clk      (clk),
      .rst_n    (rst_n),
      .sat_clear(wr_sat_cnv),
      .sat_lanes(cnv_sat),
      .sat_count(sat_cnv_count)
  );

  tmo_csr_satcnt #(
      .LANES(TMO_LANES),
      .CNT_W(CNT_W)
  ) u_sat_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .sat_clear(wr_sat_out),
      .sat_lanes(out_sat),
      .sat_count(sat_out_count)
  );

  // READ DECODE
  wire [ADDR_W-1:0] rd_addr = s_axil_araddr;
  wire [SLOT_W-1:0] rd_slot = rd_addr[GROUP_LSB-1:WORD_LSB];
  wire rd_in_file = rd_addr[ADDR_W-1:FILE_LSB] == {(ADDR_W - FILE_LSB) {1'b0}};
  wire [1:0] rd_group = rd_addr[FILE_LSB-1:GROUP_LSB];
  wire rd_in_coef = rd_addr[ADDR_W-1:COEF_PAGE_LSB] == COEF_PAGE;
  wire [TERM_W-1:0] rd_cf_term = rd_addr[COEF_BANK_BIT-1:COEF_TERM_LSB];
  wire rd_coef = axil_rd_accept & rd_in_coef & (rd_cf_term < TERM_END);
  wire rd_in_adp = rd_addr[ADDR_W-1:ADP_PAGE_LSB] == ADP_PAGE;
  wire rd_count = rd_addr[ADDR_W-1:WORD_LSB] == TMO_REG_COUNT_LO[ADDR_W-1:WORD_LSB];

  always @* begin
    swap_status_view = {DATA_W{1'b0}};
    swap_status_view[TMO_SWS_COUNT_LSB+:TMO_SWQ_CNT_W] = in_swq_count;
    swap_status_view[TMO_SWS_ACTIVE] = in_active_bank;
    swap_status_view[TMO_SWS_LOCK0] = in_bank_lock[0];
    swap_status_view[TMO_SWS_LOCK1] = in_bank_lock[1];
    swap_status_view[TMO_SWS_DRAINING] = in_draining;
    swap_status_view[TMO_SWS_PUSH_BUSY] = in_push_busy;
    swap_status_view[TMO_SWS_SYNC_BUSY] = in_sync_busy;
    swap_status_view[TMO_SWS_REJ_LSB+:REASON_W] = reason_q;
    swap_status_view[TMO_SWS_ENG_LSB+:TMO_SWQ_CNT_W] = in_swq_eng_count;
  end

  // READ GROUPS, FIRST MUX LEVEL
  always @* begin
    case (rd_slot)
      TMO_REG_ID[GROUP_LSB-1:WORD_LSB]: group0_word = TMO_ID_VALUE;
      TMO_REG_FEATURES[GROUP_LSB-1:WORD_LSB]: group0_word = FEATURES_VALUE;
      TMO_REG_CTRL[GROUP_LSB-1:WORD_LSB]: group0_word = {{(DATA_W - CTRL_W) {1'b0}}, ctrl_q};
      TMO_REG_STATUS[GROUP_LSB-1:WORD_LSB]: group0_word = {{(DATA_W - STATUS_W) {1'b0}}, status_q};
      TMO_REG_IRQ_EN[GROUP_LSB-1:WORD_LSB]: group0_word = {{(DATA_W - STATUS_W) {1'b0}}, irq_en_q};
      TMO_REG_TXON_DLY[GROUP_LSB-1:WORD_LSB]:
      group0_word = {{(DATA_W - TXON_W) {1'b0}}, txon_dly_q};
      TMO_REG_OUT_GAIN[GROUP_LSB-1:WORD_LSB]: group0_word = {{(DATA_W - GAIN_W) {1'b0}}, gain_q};
      TMO_REG_SHIFT[GROUP_LSB-1:WORD_LSB]: group0_word = {{(DATA_W - SHIFT_W) {1'b0}}, shift_q};
      default: group0_word = {DATA_W{1'b0}};
    endcase
  end

  always @* begin
    case (rd_slot)
      TMO_REG_SYNC_LOAD_LO[GROUP_LSB-1:WORD_LSB]: group1_word = sync_lo_q;
      TMO_REG_SYNC_LOAD_HI[GROUP_LSB-1:WORD_LSB]: group1_word = sync_hi_q;
      TMO_REG_COUNT_HI[GROUP_LSB-1:WORD_LSB]:     group1_word = count_hi_q;
      TMO_REG_SAT_BFG[GROUP_LSB-1:WORD_LSB]:      group1_word = sat_bfg_count;
      TMO_REG_SAT_CNV[GROUP_LSB-1:WORD_LSB]:      group1_word = sat_cnv_count;
      TMO_REG_SAT_OUT[GROUP_LSB-1:WORD_LSB]:      group1_word = sat_out_count;
      default:                                    group1_word = {DATA_W{1'b0}};
    endcase
  end

  always @* begin
    case (rd_slot)
      TMO_REG_SWAP_IDX_LO[GROUP_LSB-1:WORD_LSB]: group2_word = swap_idx_lo_q;
      TMO_REG_SWAP_IDX_HI[GROUP_LSB-1:WORD_LSB]: group2_word = swap_idx_hi_q;
      TMO_REG_SWAP_STATUS[GROUP_LSB-1:WORD_LSB]: group2_word = swap_status_view;
      default:                                   group2_word = {DATA_W{1'b0}};
    endcase
  end

  // READ CAPTURE
  // Every register is sampled at the accept edge, so a read accepted with a
  // write returns the value before the write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group0_q   <= {DATA_W{1'b0}};
      group1_q   <= {DATA_W{1'b0}};
      group2_q   <= {DATA_W{1'b0}};
      rd_group_q <= {GROUPS{1'b0}};
      rd_count_q <= 1'b0;
      rd_file_q  <= 1'b0;
    end else begin
      rd_file_q <= axil_rd_accept & ~rd_coef & ~win_rd_req;
      if (axil_rd_accept) begin
        group0_q <= group0_word;
        group1_q <= group1_word;
        group2_q <= group2_word;
        rd_group_q <= {
          rd_in_file & (rd_group == 2'd2),
          rd_in_file & (rd_group == 2'd1),
          rd_in_file & (rd_group == 2'd0)
        };
        rd_count_q <= rd_count;
      end
    end
  end

  // COUNT SNAPSHOT
  // COUNT_LO is taken one edge after the accept edge, which gives the count
  // as it stands after that edge, and COUNT_HI keeps the high half.
  wire rd_count_now = rd_file_q & rd_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_hi_q <= {HALF_W{1'b0}};
    end else if (rd_count_now) begin
      count_hi_q <= in_count[TMO_IDX_W-1:HALF_W];
    end
  end

  // COEFFICIENT READ
  wire cf_rd_done = cf_rd_wait_q & cnv_cf_rd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_rd_req_q  <= 1'b0;
      cf_rd_wait_q <= 1'b0;
      cf_rd_bank_q <= 1'b0;
      cf_rd_addr_q <= {TERM_W{1'b0}};
      cf_rd_im_q   <= 1'b0;
    end else begin
      cf_rd_req_q  <= rd_coef;
      cf_rd_wait_q <= rd_coef | (cf_rd_wait_q & ~cnv_cf_rd_valid);
      if (rd_coef) begin
        cf_rd_bank_q <= rd_addr[COEF_BANK_BIT];
        cf_rd_addr_q <= rd_cf_term;
        cf_rd_im_q   <= rd_addr[COEF_IM_BIT];
      end
    end
  end

  // READ RESPONSE, SECOND MUX LEVEL
  wire [DATA_W-1:0] file_word = ({DATA_W{rd_group_q[0]}} & group0_q) |
      ({DATA_W{rd_group_q[1]}} & group1_q) | ({DATA_W{rd_group_q[2]}} & group2_q) |
      ({DATA_W{rd_count_q}} & in_count[HALF_W-1:0]);
  wire [DATA_W-1:0] coef_word = {{(DATA_W - COEF_W) {cnv_cf_rd_data[COEF_W-1]}}, cnv_cf_rd_data};

  assign csr_rd_done = rd_file_q | cf_rd_done | win_rd_done;
  assign csr_rd_data = rd_file_q ? file_word : (cf_rd_done ? coef_word : win_rdata);
  assign csr_rd_resp = (win_rd_done & win_err) ? TMO_RESP_SLVERR : TMO_RESP_OKAY;

  // ADAPTATION WINDOW
  generate
    if (ADP_EN != 0) begin : g_adp
      assign win_wr_req    = axil_wr_accept & wr_in_adp;
      assign win_rd_req    = axil_rd_accept & rd_in_adp;
      assign win_rdata     = adp_rdata;
      assign win_err       = adp_err;
      assign engine_busy   = adp_busy;
      assign engine_events = adp_events;

      tmo_csr_adpwin u_adpwin (
          .clk          (clk),
          .rst_n        (rst_n),
          .win_wr_req   (win_wr_req),
          .win_wr_addr  (wr_addr[OFS_W-1:0]),
          .win_wr_data  (s_axil_wdata),
          .win_rd_req   (win_rd_req),
          .win_rd_addr  (rd_addr[OFS_W-1:0]),
          .win_wr_done  (win_wr_done),
          .win_rd_done  (win_rd_done),
          .csr_adp_wr   (csr_adp_wr),
          .csr_adp_rd   (csr_adp_rd),
          .csr_adp_addr (csr_adp_addr),
          .csr_adp_wdata(csr_adp_wdata),
          .adp_ack      (adp_ack)
      );
    end else begin : g_no_adp
      // Without the engine the window reads zero and takes writes with OKAY.
      assign win_wr_req    = 1'b0;
      assign win_rd_req    = 1'b0;
      assign win_wr_done   = 1'b0;
      assign win_rd_done   = 1'b0;
      assign win_rdata     = {DATA_W{1'b0}};
      assign win_err       = 1'b0;
      assign engine_busy   = 1'b0;
      assign engine_events = {EVENTS_W{1'b0}};
      assign csr_adp_wr    = 1'b0;
      assign csr_adp_rd    = 1'b0;
      assign csr_adp_addr  = {OFS_W{1'b0}};
      assign csr_adp_wdata = {DATA_W{1'b0}};

      wire unused_adp = ^{
        adp_ack, adp_rdata, adp_err, adp_busy, adp_events, wr_in_adp, rd_in_adp,
        wr_addr[WORD_LSB-1:0], rd_addr[WORD_LSB-1:0]
      };
    end
  endgenerate

  // OUTPUTS
  assign irq            = irq_q;
  assign csr_tx_en      = ctrl_q[TMO_CTRL_TX_EN];
  assign csr_bypass     = ctrl_q[TMO_CTRL_BYPASS];
  assign csr_gain       = gain_q;
  assign csr_shift      = shift_q;
  assign csr_txon_dly   = txon_dly_q;
  assign csr_sync_load  = {sync_hi_q, sync_lo_q};
  assign csr_push_req   = push_req_q;
  assign csr_push_bank  = push_bank_q;
  assign csr_push_idx   = {swap_idx_hi_q, swap_idx_lo_q};
  assign csr_flush_host = flush_q;
  assign csr_gain_wr    = gain_wr_q;
  assign csr_cf_we      = cf_we_q;
  assign csr_cf_bank    = cf_bank_q;
  assign csr_cf_addr    = cf_addr_q;
  assign csr_cf_im      = cf_im_q;
  assign csr_cf_data    = cf_data_q;
  assign csr_cf_rd_req  = cf_rd_req_q;
  assign csr_cf_rd_bank = cf_rd_bank_q;
  assign csr_cf_rd_addr = cf_rd_addr_q;
  assign csr_cf_rd_im   = cf_rd_im_q;

endmodule
