module tb_tmo_csr #(
    parameter int CROSS_EN = 1,
    parameter int ADP_EN   = 1
);

  `include "tmo_defs.vh"
  `include "tmo_regs.vh"

  localparam int TERMS = (CROSS_EN != 0) ? TMO_TERMS_MAX : TMO_ALIGNED;
  localparam bit ADP_ON = (ADP_EN != 0);
  localparam bit CROSS_ON = (CROSS_EN != 0);
  localparam logic [31:0] FEATURES_EXP = (32'(TMO_LATENCY) << TMO_FEAT_LAT_LSB) |
      (32'(TERMS) << TMO_FEAT_NCOEF_LSB) | (32'(ADP_ON) << TMO_FEAT_ADAPT) |
      (32'(CROSS_ON) << TMO_FEAT_CROSS);
  localparam logic [1:0] OKAY = TMO_RESP_OKAY;
  localparam logic [1:0] SLVERR = TMO_RESP_SLVERR;
  localparam logic [7:0] ADP_ERR_FROM = 8'hF0;  // window offsets the engine model refuses
  localparam int RANDOM_OPS = 3000;
  localparam int MAX_PRINT = 40;
  localparam int REG_READ_LATENCY = 2;
  localparam int STATUS_W = TMO_STATUS_BITS;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #1 clk = ~clk;

  // AXI4-LITE MASTER
  logic awvalid = 1'b0;
  logic [11:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bready = 1'b0;
  logic arvalid = 1'b0;
  logic [11:0] araddr = '0;
  logic rready = 1'b0;
  wire awready;
  wire wready;
  wire bvalid;
  wire [1:0] bresp;
  wire arready;
  wire rvalid;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire irq;

  // BLOCK OUTPUTS
  wire csr_tx_en;
  wire csr_bypass;
  wire [15:0] csr_gain;
  wire [23:0] csr_shift;
  wire [7:0] csr_txon_dly;
  wire [63:0] csr_sync_load;
  wire        csr_gain_wr;
  wire csr_push_req;
  wire csr_push_bank;
  wire [63:0] csr_push_idx;
  wire csr_flush_host;
  wire csr_cf_we;
  wire csr_cf_bank;
  wire [5:0] csr_cf_addr;
  wire csr_cf_im;
  wire [17:0] csr_cf_data;
  wire csr_cf_rd_req;
  wire csr_cf_rd_bank;
  wire [5:0] csr_cf_rd_addr;
  wire csr_cf_rd_im;
  wire csr_adp_wr;
  wire csr_adp_rd;
  wire [7:0] csr_adp_addr;
  wire [31:0] csr_adp_wdata;

  // SIDE INPUTS
  logic in_push_done = 1'b0;
  logic in_push_ok = 1'b0;
  logic [2:0] in_push_rej = '0;
  logic [63:0] in_count = '0;
  logic in_active_bank = 1'b0;
  logic [1:0] in_bank_lock = '0;
  logic in_draining = 1'b0;
  logic [2:0] in_swq_count = '0;
  logic [2:0] in_swq_eng_count = '0;
  logic in_push_busy = 1'b0;
  logic in_sync_busy = 1'b0;
  logic in_ev_fire = 1'b0;
  logic in_ev_late = 1'b0;
  logic in_ev_sync_moved = 1'b0;
  logic cnv_cf_rd_valid = 1'b0;
  logic [17:0] cnv_cf_rd_data = '0;
  logic [1:0] bfg_sat = '0;
  logic [1:0] cnv_sat = '0;
  logic [1:0] out_sat = '0;
  logic adp_ack = 1'b0;
  logic [31:0] adp_rdata = '0;
  logic adp_err = 1'b0;
  logic adp_busy = 1'b0;
  logic [4:0] adp_events = '0;

  tmo_csr #(
      .CROSS_EN(CROSS_EN),
      .ADP_EN  (ADP_EN)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (awvalid),
      .s_axil_awready  (awready),
      .s_axil_awaddr   (awaddr),
      .s_axil_wvalid   (wvalid),
      .s_axil_wready   (wready),
      .s_axil_wdata    (wdata),
      .s_axil_wstrb    (wstrb),
      .s_axil_bvalid   (bvalid),
      .s_axil_bready   (bready),
      .s_axil_bresp    (bresp),
      .s_axil_arvalid  (arvalid),
      .s_axil_arready  (arready),
      .s_axil_araddr   (araddr),
      .s_axil_rvalid   (rvalid),
      .s_axil_rready   (rready),
      .s_axil_rdata    (rdata),
      .s_axil_rresp    (rresp),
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
      .bfg_sat         (bfg_sat),
      .cnv_sat         (cnv_sat),
      .out_sat         (out_sat),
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

  // RESULTS
  int n_pass = 0;
  int n_fail = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= MAX_PRINT) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // A tally of per-clock comparisons, reported as one check at the end.
  typedef struct {
    int seen;
    int bad;
  } tally_t;

  tally_t t_settings, t_irq, t_cf_we, t_flush, t_push, t_adp, t_cnv, t_rd, t_wr, t_reset;
  tally_t t_reg_latency;

  function automatic void tally(inout tally_t t, input bit ok, input string what);
    t.seen++;
    if (!ok) begin
      t.bad++;
      n_fail++;
      if (n_fail <= MAX_PRINT) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void tally_report(input tally_t t, input string what);
    $display("  %s: %0d compared, %0d wrong", what, t.seen, t.bad);
    if (t.seen == 0) begin
      n_fail++;
      $display("FAIL: %s never compared", what);
    end else if (t.bad == 0) begin
      n_pass++;
    end
  endfunction

  // SIDE MODELS
  // Verdicts of the swap queue model, set by the tests.
  bit push_random = 1'b0;
  logic next_ok = 1'b1;
  logic [2:0] next_rej = TMO_REJ_NONE;
  int push_delay = 3;
  bit push_active = 1'b0;
  int push_timer = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_push_done <= 1'b0;
      in_push_ok   <= 1'b0;
      in_push_rej  <= '0;
      push_active = 1'b0;
    end else begin
      in_push_done <= 1'b0;
      if (csr_push_req && !in_push_done && !push_active) begin
        push_active = 1'b1;
        push_timer  = push_random ? $urandom_range(0, 5) : push_delay;
      end else if (push_active) begin
        if (push_timer == 0) begin
          push_active = 1'b0;
          in_push_done <= 1'b1;
          if (push_random) begin
            in_push_ok  <= ($urandom_range(0, 2) != 0);
            in_push_rej <= ($urandom_range(0, 1) != 0) ? 3'($urandom_range(1, 3)) :
                3'($urandom_range(5, 6));
          end else begin
            in_push_ok  <= next_ok;
            in_push_rej <= next_rej;
          end
        end else begin
          push_timer--;
        end
      end
    end
  end

  // Coefficient banks: a read samples the bank before a write at the same edge.
  logic [17:0] cnv_mem[256];
  int cnv_timer = 0;
  bit cnv_busy = 1'b0;
  logic [17:0] cnv_hold = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) cnv_mem[i] = '0;
      cnv_cf_rd_valid <= 1'b0;
      cnv_busy = 1'b0;
    end else begin
      cnv_cf_rd_valid <= 1'b0;
      if (cnv_busy) begin
        if (cnv_timer == 0) begin
          cnv_busy = 1'b0;
          cnv_cf_rd_valid <= 1'b1;
          cnv_cf_rd_data  <= cnv_hold;
        end else begin
          cnv_timer--;
        end
      end
      if (csr_cf_rd_req) begin
        tally(t_cnv, !cnv_busy, "coefficient read requested while one is outstanding");
        cnv_hold  = cnv_mem[{csr_cf_rd_bank, csr_cf_rd_addr, csr_cf_rd_im}];
        cnv_timer = $urandom_range(0, 2);
        cnv_busy  = 1'b1;
        if (cnv_timer == 0) begin
          cnv_busy = 1'b0;
          cnv_cf_rd_valid <= 1'b1;
          cnv_cf_rd_data  <= cnv_hold;
        end else begin
          cnv_timer--;
        end
      end
      if (csr_cf_we) cnv_mem[{csr_cf_bank, csr_cf_addr, csr_cf_im}] = csr_cf_data;
    end
  end

  // Adaptation window: acks one to four clocks after the pulse, refuses offsets from 0xF0.
  logic [31:0] adp_mem[256];
  int adp_timer = 0;
  bit adp_wait = 1'b0;
  logic [31:0] adp_hold = '0;
  logic adp_hold_err = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) adp_mem[i] = 32'hA000_0000 | i;
      adp_ack <= 1'b0;
      adp_wait = 1'b0;
    end else begin
      adp_ack <= 1'b0;
      adp_err <= 1'b0;
      if (adp_wait) begin
        if (adp_timer == 0) begin
          adp_wait = 1'b0;
          adp_ack   <= 1'b1;
          adp_rdata <= adp_hold;
          adp_err   <= adp_hold_err;
        end else begin
          adp_timer--;
        end
      end
      if (csr_adp_wr || csr_adp_rd) begin
        tally(t_adp, !adp_wait && !(csr_adp_wr && csr_adp_rd),
              "adaptation access sent before the previous one was acknowledged");
        adp_hold_err = csr_adp_addr >= ADP_ERR_FROM;
        adp_hold = csr_adp_rd ? adp_mem[csr_adp_addr] : $urandom;
        if (csr_adp_wr && !adp_hold_err) adp_mem[csr_adp_addr] = csr_adp_wdata;
        adp_timer = $urandom_range(0, 3);
        adp_wait  = 1'b1;
      end
    end
  end

  // Running count, moved like the transmit counter.
  bit count_run = 1'b0;

  always @(posedge clk) begin
    if (count_run) in_count <= in_count + 64'd2;
  end

  // SHADOW MODEL
  logic [1:0] sh_ctrl;
  logic [STATUS_W-1:0] sh_status;
  logic [STATUS_W-1:0] sh_irq_en;
  logic [7:0] sh_txon;
  logic [15:0] sh_gain;
  logic        sh_gain_wr;  // OUT_GAIN written at the previous edge
  logic [23:0] sh_shift;
  logic [31:0] sh_sync_lo;
  logic [31:0] sh_sync_hi;
  logic [31:0] sh_idx_lo;
  logic [31:0] sh_idx_hi;
  logic [31:0] sh_count_hi;
  logic [2:0] sh_reason;
  logic [31:0] sh_sat[3];
  logic [1:0] sat_prev[3];  // lanes sampled at the previous edge
  logic [17:0] sh_coef[256];
  logic [31:0] sh_adp[256];
  bit sh_push_active;
  logic sh_push_bank;
  logic irq_hist[3];

  // Expected responses, one write and one read at a time.
  bit rd_live;
  bit rd_exact;
  bit rd_count_fill;
  bit rd_is_file;
  logic [31:0] rd_exp_data;
  logic [1:0] rd_exp_resp;
  logic [11:0] rd_exp_addr;
  int rd_accept_cycle;
  bit rd_seen_valid;
  bit wr_live;
  bit wr_known;
  logic [1:0] wr_exp_resp;
  logic [11:0] wr_exp_addr;

  // Expected pulses for the next edge.
  bit cf_we_exp;
  logic [7:0] cf_we_exp_index;
  logic [17:0] cf_we_exp_data;
  bit flush_exp;
  logic [8:0] adp_exp_q[$];  // {write, offset}
  logic [31:0] adp_exp_data_q[$];

  // Handshake edges, for the directed tests.
  int aw_cycle = -1;
  int ar_cycle = -1;
  int b_cycle = -1;
  int r_cycle = -1;
  int flush_count = 0;
  int cf_we_count = 0;
  int push_count = 0;
  int adp_pulse_count = 0;
  int reset_accepts = 0;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  function automatic logic [31:0] swap_status_now();
    logic [31:0] v = '0;
    v[TMO_SWS_COUNT_LSB+:3] = in_swq_count;
    v[TMO_SWS_ACTIVE] = in_active_bank;
    v[TMO_SWS_LOCK0] = in_bank_lock[0];
    v[TMO_SWS_LOCK1] = in_bank_lock[1];
    v[TMO_SWS_DRAINING] = in_draining;
    v[TMO_SWS_PUSH_BUSY] = in_push_busy;
    v[TMO_SWS_SYNC_BUSY] = in_sync_busy;
    v[TMO_SWS_REJ_LSB+:3] = sh_reason;
    v[TMO_SWS_ENG_LSB+:3] = in_swq_eng_count;
    return v;
  endfunction

  function automatic bit in_coef_window(input logic [11:0] addr);
    return addr[11:10] == TMO_REG_COEF_BASE[11:10];
  endfunction

  function automatic bit in_adp_window(input logic [11:0] addr);
    return addr[11:8] == TMO_REG_ADP_BASE[11:8];
  endfunction

  function automatic int coef_term(input logic [11:0] addr);
    return int'(addr[8:3]);
  endfunction

  function automatic logic [7:0] coef_index(input logic [11:0] addr);
    return {addr[9], addr[8:3], addr[2]};
  endfunction

  // Register value seen by a read accepted now; exact is cleared for a
  // counter that took lanes at the previous edge.
  function automatic logic [31:0] shadow_read(input logic [11:0] addr, output bit exact,
                                              output bit count_fill);
    logic [11:0] word = {addr[11:2], 2'b00};
    exact = 1'b1;
    count_fill = 1'b0;
    if (in_coef_window(addr)) begin
      if (coef_term(addr) < TERMS)
        return {{14{sh_coef[coef_index(addr)][17]}}, sh_coef[coef_index(addr)]};
      return '0;
    end
    if (in_adp_window(addr)) return ADP_ON ? sh_adp[addr[7:0]] : '0;
    case (word)
      TMO_REG_ID: return TMO_ID_VALUE;
      TMO_REG_FEATURES: return FEATURES_EXP;
      TMO_REG_CTRL: return {30'd0, sh_ctrl};
      TMO_REG_STATUS: return {19'd0, sh_status};
      TMO_REG_IRQ_EN: return {19'd0, sh_irq_en};
      TMO_REG_TXON_DLY: return {24'd0, sh_txon};
      TMO_REG_OUT_GAIN: return {16'd0, sh_gain};
      TMO_REG_SHIFT: return {8'd0, sh_shift};
      TMO_REG_SYNC_LOAD_LO: return sh_sync_lo;
      TMO_REG_SYNC_LOAD_HI: return sh_sync_hi;
      TMO_REG_COUNT_LO: begin
        count_fill = 1'b1;
        return '0;
      end
      TMO_REG_COUNT_HI: return sh_count_hi;
      TMO_REG_SAT_BFG: begin
        exact = sat_prev[0] == 2'b00;
        return sh_sat[0];
      end
      TMO_REG_SAT_CNV: begin
        exact = sat_prev[1] == 2'b00;
        return sh_sat[1];
      end
      TMO_REG_SAT_OUT: begin
        exact = sat_prev[2] == 2'b00;
        return sh_sat[2];
      end
      TMO_REG_SWAP_IDX_LO: return sh_idx_lo;
      TMO_REG_SWAP_IDX_HI: return sh_idx_hi;
      TMO_REG_SWAP_STATUS: return swap_status_now();
      default: return '0;
    endcase
  endfunction

  function automatic void shadow_reset();
    sh_ctrl = TMO_CTRL_RESET[1:0];
    sh_status = '0;
    sh_irq_en = '0;
    sh_txon = '0;
    sh_gain = TMO_GAIN_RESET[15:0];
    sh_gain_wr = 1'b0;
    sh_shift = '0;
    sh_sync_lo = '0;
    sh_sync_hi = '0;
    sh_idx_lo = '0;
    sh_idx_hi = '0;
    sh_count_hi = '0;
    sh_reason = '0;
    for (int i = 0; i < 3; i++) begin
      sh_sat[i]   = '0;
      sat_prev[i] = '0;
      irq_hist[i] = 1'b0;
    end
    for (int i = 0; i < 256; i++) begin
      sh_coef[i] = '0;
      sh_adp[i]  = 32'hA000_0000 | i;
    end
    sh_push_active = 1'b0;
    sh_push_bank = 1'b0;
    rd_live = 1'b0;
    rd_count_fill = 1'b0;
    wr_live = 1'b0;
    cf_we_exp = 1'b0;
    flush_exp = 1'b0;
    adp_exp_q.delete();
    adp_exp_data_q.delete();
  endfunction

  function automatic logic [31:0] sat_add(input logic [31:0] count, input logic [1:0] lanes);
    logic [32:0] sum = {1'b0, count} + 33'(lanes[0]) + 33'(lanes[1]);
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  // MONITOR
  // Samples at every rising edge, before the edge takes effect, and keeps the
  // shadow model in step with the block.
  always @(posedge clk) begin : monitor
    logic engine_busy;
    logic [STATUS_W-1:0] events;
    logic [STATUS_W-1:0] clear;
    logic [1:0] lanes[3];
    bit sat_clear[3];
    bit exact;
    bit fill;
    logic [31:0] value;
    logic irq_exp;
    logic [8:0] exp_access;
    logic [31:0] exp_data;
    logic [11:0] word;

    cycle++;
    if (!rst_n) begin
      tally(t_reset, !awready && !wready && !arready && !bvalid && !rvalid,
            "ready or response valid high in reset");
      if ((awvalid && awready) || (arvalid && arready)) reset_accepts++;
      shadow_reset();
    end else begin
      engine_busy = ADP_ON && adp_busy;
      events = '0;
      clear = '0;
      lanes[0] = bfg_sat;
      lanes[1] = cnv_sat;
      lanes[2] = out_sat;
      for (int i = 0; i < 3; i++) sat_clear[i] = 1'b0;

      // Outputs against the state after the previous edge
      tally(t_settings,
            csr_tx_en == sh_ctrl[TMO_CTRL_TX_EN] && csr_bypass == sh_ctrl[TMO_CTRL_BYPASS] &&
            csr_gain == sh_gain && csr_shift == sh_shift && csr_txon_dly == sh_txon &&
            csr_sync_load == {sh_sync_hi, sh_sync_lo} && csr_gain_wr == sh_gain_wr,
            "setting outputs differ from the registers");
      sh_gain_wr = 1'b0;
      irq_exp = |(sh_status & sh_irq_en);
      irq_hist[2] = irq_hist[1];
      irq_hist[1] = irq_hist[0];
      irq_hist[0] = irq_exp;
      if (irq_hist[0] == irq_hist[1] && irq_hist[1] == irq_hist[2]) begin
        tally(t_irq, irq == irq_exp, $sformatf("irq %0d, expected %0d", irq, irq_exp));
      end else begin
        tally(t_irq, irq == irq_hist[0] || irq == irq_hist[1] || irq == irq_hist[2],
              "irq outside the two-clock window");
      end
      tally(t_cf_we, csr_cf_we == cf_we_exp, $sformatf(
            "csr_cf_we %0d, expected %0d", csr_cf_we, cf_we_exp));
      if (csr_cf_we && cf_we_exp) begin
        cf_we_count++;
        tally(t_cf_we,
              {csr_cf_bank, csr_cf_addr, csr_cf_im} == cf_we_exp_index &&
              csr_cf_data == cf_we_exp_data,
              "coefficient write payload");
      end
      cf_we_exp = 1'b0;
      tally(t_flush, csr_flush_host == flush_exp, $sformatf(
            "csr_flush_host %0d, expected %0d", csr_flush_host, flush_exp));
      if (csr_flush_host) flush_count++;
      flush_exp = 1'b0;
      tally(t_push, csr_push_req == sh_push_active, $sformatf(
            "csr_push_req %0d, expected %0d", csr_push_req, sh_push_active));
      if (csr_push_req && sh_push_active) begin
        tally(t_push, csr_push_bank == sh_push_bank && csr_push_idx == {sh_idx_hi, sh_idx_lo},
              "push bank or index");
      end

      // Adaptation pulses, in the order the accesses were accepted
      if (!ADP_ON) begin
        tally(t_adp, !csr_adp_wr && !csr_adp_rd, "adaptation pulse in a build without it");
      end else if (csr_adp_wr || csr_adp_rd) begin
        adp_pulse_count++;
        if (adp_exp_q.size() == 0) begin
          tally(t_adp, 1'b0, "adaptation pulse without an access");
        end else begin
          exp_access = adp_exp_q.pop_front();
          exp_data   = adp_exp_data_q.pop_front();
          tally(t_adp,
                csr_adp_wr == exp_access[8] && csr_adp_rd == !exp_access[8] &&
                csr_adp_addr == exp_access[7:0] && (!csr_adp_wr || csr_adp_wdata == exp_data),
                $sformatf(
                "adaptation pulse wr %0d rd %0d offset %02h", csr_adp_wr, csr_adp_rd, csr_adp_addr
                ));
        end
      end

      // Read data
      if (rvalid && !rd_seen_valid && rd_live) begin
        rd_seen_valid = 1'b1;
        if (rd_is_file) begin
          tally(t_reg_latency, cycle - rd_accept_cycle == REG_READ_LATENCY, $sformatf(
                "register read latency %0d", cycle - rd_accept_cycle));
        end
      end
      if (rvalid && rready) begin
        r_cycle = cycle;
        if (!rd_live) begin
          tally(t_rd, 1'b0, "read response without a read");
        end else begin
          tally(t_rd, rresp == rd_exp_resp, $sformatf(
                "RRESP %0d at 0x%03h, expected %0d", rresp, rd_exp_addr, rd_exp_resp));
          if (rd_exact) begin
            tally(t_rd, rdata == rd_exp_data, $sformatf(
                  "RDATA 0x%08h at 0x%03h, expected 0x%08h", rdata, rd_exp_addr, rd_exp_data));
          end
          rd_live = 1'b0;
        end
      end

      // Write response
      if (bvalid && bready) begin
        b_cycle = cycle;
        if (!wr_live || !wr_known) begin
          tally(t_wr, 1'b0, "write response without a write or before its verdict");
        end else begin
          tally(t_wr, bresp == wr_exp_resp, $sformatf(
                "BRESP %0d at 0x%03h, expected %0d", bresp, wr_exp_addr, wr_exp_resp));
        end
        wr_live = 1'b0;
      end

      // COUNT_LO holds the count after its accept edge
      if (rd_count_fill) begin
        rd_exp_data   = in_count[31:0];
        sh_count_hi   = in_count[63:32];
        rd_count_fill = 1'b0;
      end

      // Read accepted: sampled before any write at this edge
      if (arvalid && arready) begin
        ar_cycle = cycle;
        rd_live = 1'b1;
        rd_seen_valid = 1'b0;
        rd_accept_cycle = cycle;
        rd_exp_addr = araddr;
        rd_exp_resp = OKAY;
        rd_exp_data = shadow_read(araddr, exact, fill);
        rd_exact = exact;
        rd_count_fill = fill;
        rd_is_file = !in_coef_window(araddr) && !(ADP_ON && in_adp_window(araddr));
        if (in_coef_window(araddr) && coef_term(araddr) >= TERMS) rd_is_file = 1'b1;
        if (ADP_ON && in_adp_window(araddr)) begin
          if (araddr[7:0] >= ADP_ERR_FROM) begin
            rd_exp_resp = SLVERR;
            rd_exact = 1'b0;
          end
          adp_exp_q.push_back({1'b0, araddr[7:0]});
          adp_exp_data_q.push_back('0);
        end
      end

      // Write accepted
      if (awvalid && awready) begin
        word = {awaddr[11:2], 2'b00};
        aw_cycle = cycle;
        wr_live = 1'b1;
        wr_known = 1'b1;
        wr_exp_resp = OKAY;
        wr_exp_addr = awaddr;
        tally(t_wr, wvalid && wready, "AW accepted without W");
        if (in_coef_window(awaddr)) begin
          if (coef_term(awaddr) < TERMS) begin
            if (in_bank_lock[awaddr[9]] || engine_busy) begin
              wr_exp_resp = SLVERR;
              events[TMO_ST_COEF_REFUSED] = 1'b1;
            end else begin
              sh_coef[coef_index(awaddr)] = wdata[17:0];
              cf_we_exp = 1'b1;
              cf_we_exp_index = coef_index(awaddr);
              cf_we_exp_data = wdata[17:0];
            end
          end
        end else if (in_adp_window(awaddr)) begin
          if (ADP_ON) begin
            wr_exp_resp = awaddr[7:0] >= ADP_ERR_FROM ? SLVERR : OKAY;
            if (awaddr[7:0] < ADP_ERR_FROM) sh_adp[awaddr[7:0]] = wdata;
            adp_exp_q.push_back({1'b1, awaddr[7:0]});
            adp_exp_data_q.push_back(wdata);
          end
        end else begin
          case (word)
            TMO_REG_CTRL: sh_ctrl = 2'(merge({30'd0, sh_ctrl}, wdata, wstrb));
            TMO_REG_STATUS: clear = STATUS_W'(merge('0, wdata, wstrb));
            TMO_REG_IRQ_EN: sh_irq_en = STATUS_W'(merge({19'd0, sh_irq_en}, wdata, wstrb));
            TMO_REG_TXON_DLY: sh_txon = 8'(merge({24'd0, sh_txon}, wdata, wstrb));
            TMO_REG_OUT_GAIN: begin
              sh_gain = 16'(merge({16'd0, sh_gain}, wdata, wstrb));
              sh_gain_wr = 1'b1;
            end
            TMO_REG_SHIFT: sh_shift = 24'(merge({8'd0, sh_shift}, wdata, wstrb));
            TMO_REG_SYNC_LOAD_LO: sh_sync_lo = merge(sh_sync_lo, wdata, wstrb);
            TMO_REG_SYNC_LOAD_HI: sh_sync_hi = merge(sh_sync_hi, wdata, wstrb);
            TMO_REG_SAT_BFG: sat_clear[0] = 1'b1;
            TMO_REG_SAT_CNV: sat_clear[1] = 1'b1;
            TMO_REG_SAT_OUT: sat_clear[2] = 1'b1;
            TMO_REG_SWAP_IDX_LO: sh_idx_lo = merge(sh_idx_lo, wdata, wstrb);
            TMO_REG_SWAP_IDX_HI: sh_idx_hi = merge(sh_idx_hi, wdata, wstrb);
            TMO_REG_SWAP_PUSH: begin
              if (engine_busy) begin
                wr_exp_resp = SLVERR;
                sh_reason = TMO_SWS_REJ_BUSY;
                events[TMO_ST_SWAP_REJECTED] = 1'b1;
              end else begin
                sh_push_active = 1'b1;
                sh_push_bank = wdata[TMO_SWP_PUSH_BANK];
                wr_known = 1'b0;
                push_count++;
              end
            end
            TMO_REG_SWAP_CTRL: flush_exp = wdata[TMO_SWP_CTRL_FLUSH];
            default: ;
          endcase
        end
      end

      // Push verdict
      if (in_push_done && sh_push_active) begin
        sh_push_active = 1'b0;
        wr_known = 1'b1;
        wr_exp_resp = in_push_ok ? OKAY : SLVERR;
        if (!in_push_ok) begin
          sh_reason = in_push_rej;
          events[TMO_ST_SWAP_REJECTED] = 1'b1;
        end
      end

      // Events and counters
      events[TMO_ST_SWAP_FIRED] = in_ev_fire;
      events[TMO_ST_SWAP_LATE] = in_ev_late;
      events[TMO_ST_SYNC_MOVED] = in_ev_sync_moved;
      events[TMO_ST_SAT_BFG] = |bfg_sat;
      events[TMO_ST_SAT_CNV] = |cnv_sat;
      events[TMO_ST_SAT_OUT] = |out_sat;
      if (ADP_ON) events[TMO_ST_CAP_ERROR:TMO_ST_ADP_DONE] = adp_events;
      sh_status = (sh_status & ~clear) | events;
      for (int i = 0; i < 3; i++) begin
        sh_sat[i]   = sat_clear[i] ? 32'd0 : sat_add(sh_sat[i], lanes[i]);
        sat_prev[i] = sat_clear[i] ? 2'b00 : lanes[i];
      end
    end
  end

  // AXI4-LITE DRIVERS
  // Inputs change at the falling edge, so the block and the monitor sample
  // them cleanly at the rising edge.
  int max_delay = 3;

  function automatic int pick_delay();
    if (max_delay == 0 || $urandom_range(0, 1) == 0) return 0;
    return $urandom_range(1, max_delay);
  endfunction

  task automatic wait_b();
    do @(posedge clk); while (!(bvalid && bready));
  endtask

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int aw_wait = pick_delay();
    int w_wait = pick_delay();
    int b_wait = pick_delay();
    @(negedge clk);
    bready = (max_delay == 0) || ($urandom_range(0, 1) == 1);
    fork
      begin
        repeat (aw_wait) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
      end
      begin
        repeat (w_wait) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
      end
    join
    do @(posedge clk); while (!(awvalid && awready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    awaddr  = 12'($urandom);
    wdata   = $urandom;
    wstrb   = 4'($urandom);
    if (!bready) begin
      repeat (b_wait) @(negedge clk);
      bready = 1'b1;
    end
    wait_b();
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int ar_wait = pick_delay();
    int r_wait = pick_delay();
    @(negedge clk);
    repeat (ar_wait) @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    rready  = (max_delay == 0) || ($urandom_range(0, 1) == 1);
    do @(posedge clk); while (!(arvalid && arready));
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 12'($urandom);
    if (!rready) begin
      repeat (r_wait) @(negedge clk);
      rready = 1'b1;
    end
    do @(posedge clk); while (!(rvalid && rready));
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Write and read presented in one clock with no delays, so both are
  // accepted at the same edge.
  task automatic axil_write_read(input logic [11:0] waddr, input logic [31:0] data,
                                 input logic [3:0] strb, input logic [11:0] raddr,
                                 output logic [1:0] wresp, output logic [31:0] rd_data,
                                 output logic [1:0] rd_resp);
    bit wdone = 1'b0;
    bit rdone = 1'b0;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = waddr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strb;
    arvalid = 1'b1;
    araddr  = raddr;
    bready  = 1'b1;
    rready  = 1'b1;
    @(posedge clk);
    check(awready && arready, $sformatf(
          "write 0x%03h and read 0x%03h not accepted together", waddr, raddr));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    while (!(wdone && rdone)) begin
      @(posedge clk);
      if (bvalid && bready && !wdone) begin
        wdone = 1'b1;
        wresp = bresp;
      end
      if (rvalid && rready && !rdone) begin
        rdone   = 1'b1;
        rd_data = rdata;
        rd_resp = rresp;
      end
      @(negedge clk);
      if (wdone) bready = 1'b0;
      if (rdone) rready = 1'b0;
    end
  endtask

  // DIRECTED HELPERS
  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    check(data == value && resp == OKAY, $sformatf(
          "%s: read 0x%03h gave 0x%08h resp %0d, expected 0x%08h", what, addr, data, resp, value));
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] value,
                              input logic [3:0] strb, input logic [1:0] exp_resp,
                              input string what);
    logic [1:0] resp;
    axil_write(addr, value, strb, resp);
    check(resp == exp_resp, $sformatf(
          "%s: write 0x%03h resp %0d, expected %0d", what, addr, resp, exp_resp));
  endtask

  function automatic logic [31:0] read_now(input logic [11:0] addr);
    bit exact;
    bit fill;
    return shadow_read(addr, exact, fill);
  endfunction

  task automatic clocks(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Drives one status source for the clock that ends at the next rising edge.
  task automatic set_source(input int index, input logic level);
    case (index)
      TMO_ST_SWAP_FIRED: in_ev_fire = level;
      TMO_ST_SWAP_LATE: in_ev_late = level;
      TMO_ST_SAT_BFG: bfg_sat = {1'b0, level};
      TMO_ST_SAT_CNV: cnv_sat = {level, 1'b0};
      TMO_ST_SAT_OUT: out_sat = {level, level};
      TMO_ST_SYNC_MOVED: in_ev_sync_moved = level;
      default: if (index >= TMO_ST_ADP_DONE) adp_events[index-TMO_ST_ADP_DONE] = level;
    endcase
  endtask

  // Presents a write with no delay and raises a status source in its accept clock.
  task automatic write_with_source(input logic [11:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb, input int index);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strb;
    bready  = 1'b1;
    set_source(index, 1'b1);
    @(posedge clk);
    check(awready, "write with an event not accepted at once");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    set_source(index, 1'b0);
    wait_b();
    @(negedge clk);
    bready = 1'b0;
  endtask

  // TESTS
  localparam int RW_REGS = 9;
  localparam logic [11:0] RW_ADDR[RW_REGS] = '{
      TMO_REG_CTRL,
      TMO_REG_IRQ_EN,
      TMO_REG_TXON_DLY,
      TMO_REG_OUT_GAIN,
      TMO_REG_SHIFT,
      TMO_REG_SYNC_LOAD_LO,
      TMO_REG_SYNC_LOAD_HI,
      TMO_REG_SWAP_IDX_LO,
      TMO_REG_SWAP_IDX_HI
  };
  localparam logic [31:0] RW_MASK[RW_REGS] = '{
      32'h3,
      32'h1FFF,
      32'hFF,
      32'hFFFF,
      32'hFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };

  task automatic test_reset();
    // Valids held high through reset must not be taken.
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    awaddr  = TMO_REG_CTRL;
    araddr  = TMO_REG_ID;
    wdata   = 32'h0;
    wstrb   = 4'hF;
    bready  = 1'b1;
    rready  = 1'b1;
    clocks(6);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    rst_n   = 1'b1;
    @(posedge clk);
    check(!arready && !awready, "ready high in the clock of the reset release");
    @(posedge clk);
    check(arready, "ARREADY low in the clock after the reset release");
    check(reset_accepts == 0, "transfer accepted in reset");
    check(
        csr_tx_en && !csr_bypass && csr_gain == 16'h4000 && csr_shift == 0 &&
              csr_txon_dly == 0 && csr_sync_load == 0 && !csr_push_req && !csr_flush_host &&
              !csr_cf_we && !csr_cf_rd_req && !csr_adp_wr && !csr_adp_rd && !irq,
        "outputs after reset");
  endtask

  task automatic test_reset_values();
    for (int a = 0; a < 'h60; a += 4) begin
      logic [31:0] value = read_now(12'(a));
      if (a == int'(TMO_REG_ID)) check(value == 32'h544D_4F01, "ID value in the shadow model");
      expect_read(12'(a), value, "reset value");
    end
    expect_read(TMO_REG_FEATURES, FEATURES_EXP, "FEATURES");
    expect_read(TMO_REG_CTRL, 32'h1, "CTRL reset");
    expect_read(TMO_REG_OUT_GAIN, 32'h4000, "OUT_GAIN reset");
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    for (int r = 0; r < RW_REGS; r++) begin
      logic [31:0] pattern = $urandom;
      logic [31:0] merged;
      expect_write(RW_ADDR[r], 32'hFFFF_FFFF, 4'hF, OKAY, "all ones");
      expect_read(RW_ADDR[r], RW_MASK[r], "all ones");
      expect_write(RW_ADDR[r], 32'h0, 4'hF, OKAY, "zero");
      expect_read(RW_ADDR[r], 32'h0, "zero");
      expect_write(RW_ADDR[r], pattern, 4'hF, OKAY, "random");
      expect_read(RW_ADDR[r], pattern & RW_MASK[r], "random");
      for (int b = 0; b < 4; b++) begin
        logic [31:0] next = $urandom;
        merged = merge(pattern, next, 4'(1 << b));
        expect_write(RW_ADDR[r], next, 4'(1 << b), OKAY, "one byte lane");
        expect_read(RW_ADDR[r], merged & RW_MASK[r], $sformatf("WSTRB lane %0d", b));
        pattern = merged;
      end
      expect_write(RW_ADDR[r], 32'hFFFF_FFFF, 4'h0, OKAY, "no byte lane");
      expect_read(RW_ADDR[r], pattern & RW_MASK[r], "WSTRB zero keeps the pattern");
    end
    expect_write(TMO_REG_CTRL, TMO_CTRL_RESET, 4'hF, OKAY, "CTRL restore");
    expect_write(TMO_REG_OUT_GAIN, TMO_GAIN_RESET, 4'hF, OKAY, "OUT_GAIN restore");
    // Read-only, write-only and reserved words
    expect_write(TMO_REG_ID, 32'hFFFF_FFFF, 4'hF, OKAY, "ID is read-only");
    expect_read(TMO_REG_ID, TMO_ID_VALUE, "ID after a write");
    expect_write(TMO_REG_FEATURES, 32'h0, 4'hF, OKAY, "FEATURES is read-only");
    expect_read(TMO_REG_FEATURES, FEATURES_EXP, "FEATURES after a write");
    value = read_now(TMO_REG_COUNT_HI);
    expect_write(TMO_REG_COUNT_HI, 32'hFFFF_FFFF, 4'hF, OKAY, "COUNT_HI is read-only");
    expect_read(TMO_REG_COUNT_HI, value, "COUNT_HI after a write");
    value = read_now(TMO_REG_SWAP_STATUS);
    expect_write(TMO_REG_SWAP_STATUS, 32'hFFFF_FFFF, 4'hF, OKAY, "SWAP_STATUS is read-only");
    expect_read(TMO_REG_SWAP_STATUS, value, "SWAP_STATUS after a write");
    expect_read(TMO_REG_SWAP_PUSH, 32'h0, "SWAP_PUSH reads zero");
    expect_read(TMO_REG_SWAP_CTRL, 32'h0, "SWAP_CTRL reads zero");
    begin
      logic [11:0] reserved[10] = '{
          12'h03C,
          12'h054,
          12'h058,
          12'h05C,
          12'h060,
          12'h0FC,
          12'h200,
          12'h3FC,
          12'h800,
          12'hFFC
      };
      foreach (reserved[i]) begin
        expect_write(reserved[i], 32'hFFFF_FFFF, 4'hF, OKAY, "reserved write");
        expect_read(reserved[i], 32'h0, "reserved read");
      end
    end
  endtask

  task automatic test_status();
    logic [31:0] data;
    logic [1:0] resp;
    int sources[9] = '{
        TMO_ST_SWAP_FIRED,
        TMO_ST_SWAP_LATE,
        TMO_ST_SAT_BFG,
        TMO_ST_SAT_CNV,
        TMO_ST_SAT_OUT,
        TMO_ST_SYNC_MOVED,
        TMO_ST_ADP_DONE,
        TMO_ST_BLK_REJECTED,
        TMO_ST_CAP_ERROR
    };
    foreach (sources[i]) begin
      logic [31:0] bit_mask = 32'(1) << sources[i];
      bit shown = (sources[i] < TMO_ST_ADP_DONE) || ADP_ON;
      @(negedge clk);
      set_source(sources[i], 1'b1);
      @(negedge clk);
      set_source(sources[i], 1'b0);
      expect_read(TMO_REG_STATUS, shown ? bit_mask : 32'h0, $sformatf(
                  "STATUS bit %0d set", sources[i]));
      expect_write(TMO_REG_STATUS, bit_mask, 4'hF, OKAY, "W1C");
      expect_read(TMO_REG_STATUS, 32'h0, $sformatf("STATUS bit %0d cleared", sources[i]));
    end
    // Byte lanes of the W1C
    @(negedge clk);
    set_source(TMO_ST_SWAP_FIRED, 1'b1);
    set_source(TMO_ST_SYNC_MOVED, 1'b1);
    set_source(TMO_ST_ADP_HALTED, 1'b1);
    @(negedge clk);
    set_source(TMO_ST_SWAP_FIRED, 1'b0);
    set_source(TMO_ST_SYNC_MOVED, 1'b0);
    set_source(TMO_ST_ADP_HALTED, 1'b0);
    data = 32'h81 | (ADP_ON ? 32'h400 : 32'h0);
    expect_read(TMO_REG_STATUS, data, "three events");
    expect_write(TMO_REG_STATUS, 32'hFFFF_FFFF, 4'h2, OKAY, "W1C on byte 1");
    expect_read(TMO_REG_STATUS, 32'h81, "byte 1 cleared, byte 0 kept");
    expect_write(TMO_REG_STATUS, 32'hFFFF_FF01, 4'hE, OKAY, "W1C without byte 0");
    expect_read(TMO_REG_STATUS, 32'h81, "byte 0 kept");
    expect_write(TMO_REG_STATUS, 32'h0000_0080, 4'h1, OKAY, "W1C of bit 7");
    expect_read(TMO_REG_STATUS, 32'h01, "bit 7 cleared, bit 0 kept");
    // W1C and an event on the same bit in one clock
    write_with_source(TMO_REG_STATUS, 32'h1, 4'hF, TMO_ST_SWAP_FIRED);
    expect_read(TMO_REG_STATUS, 32'h01, "event in the clock of the W1C keeps the bit");
    @(negedge clk);
    set_source(TMO_ST_SWAP_LATE, 1'b1);
    @(negedge clk);
    set_source(TMO_ST_SWAP_LATE, 1'b0);
    write_with_source(TMO_REG_STATUS, 32'h5, 4'hF, TMO_ST_SYNC_MOVED);
    expect_read(TMO_REG_STATUS, 32'h80, "W1C clears older events, new one stays");
    expect_write(TMO_REG_STATUS, 32'hFFFF_FFFF, 4'hF, OKAY, "clear all");
    // Interrupt
    expect_write(TMO_REG_IRQ_EN, 32'h4, 4'hF, OKAY, "IRQ_EN late only");
    @(negedge clk);
    set_source(TMO_ST_SWAP_FIRED, 1'b1);
    @(negedge clk);
    set_source(TMO_ST_SWAP_FIRED, 1'b0);
    clocks(3);
    check(!irq, "irq from a masked bit");
    expect_write(TMO_REG_IRQ_EN, 32'h5, 4'hF, OKAY, "IRQ_EN with fired");
    clocks(2);
    check(irq, "irq within two clocks of IRQ_EN");
    expect_write(TMO_REG_STATUS, 32'h1, 4'hF, OKAY, "W1C fired");
    clocks(2);
    check(!irq, "irq falls within two clocks of the W1C");
    @(negedge clk);
    set_source(TMO_ST_SWAP_LATE, 1'b1);
    @(negedge clk);
    set_source(TMO_ST_SWAP_LATE, 1'b0);
    @(negedge clk);
    check(irq, "irq within two clocks of an enabled event");
    expect_write(TMO_REG_IRQ_EN, 32'h0, 4'hF, OKAY, "IRQ_EN off");
    clocks(2);
    check(!irq, "irq falls within two clocks of IRQ_EN cleared");
    expect_write(TMO_REG_STATUS, 32'hFFFF_FFFF, 4'hF, OKAY, "clear all");
    axil_read(TMO_REG_STATUS, data, resp);
    check(data == 0, "STATUS clear");
  endtask

  task automatic test_counters();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [ 1:0] wresp;
    expect_write(TMO_REG_SAT_BFG, 32'h0, 4'hF, OKAY, "clear SAT_BFG");
    expect_write(TMO_REG_SAT_CNV, 32'h0, 4'hF, OKAY, "clear SAT_CNV");
    expect_write(TMO_REG_SAT_OUT, 32'h0, 4'hF, OKAY, "clear SAT_OUT");
    @(negedge clk);
    bfg_sat = 2'b11;
    clocks(10);
    bfg_sat = 2'b01;
    clocks(5);
    bfg_sat = 2'b10;
    cnv_sat = 2'b01;
    clocks(3);
    bfg_sat = 2'b00;
    cnv_sat = 2'b11;
    out_sat = 2'b10;
    clocks(1);
    cnv_sat = 2'b00;
    out_sat = 2'b00;
    clocks(3);
    expect_read(TMO_REG_SAT_BFG, 32'd28, "SAT_BFG counts lanes");
    expect_read(TMO_REG_SAT_CNV, 32'd5, "SAT_CNV counts lanes");
    expect_read(TMO_REG_SAT_OUT, 32'd1, "SAT_OUT counts lanes");
    expect_read(TMO_REG_STATUS, 32'h70, "SAT status bits");
    expect_write(TMO_REG_STATUS, 32'h70, 4'hF, OKAY, "W1C SAT bits");
    // Any write clears, whatever WSTRB holds
    expect_write(TMO_REG_SAT_BFG, 32'h1234_5678, 4'h0, OKAY, "clear SAT_BFG");
    expect_read(TMO_REG_SAT_BFG, 32'd0, "SAT_BFG cleared");
    expect_read(TMO_REG_SAT_CNV, 32'd5, "SAT_CNV kept");
    // Saturation, with the count placed near the top
    @(negedge clk);
    dut.u_sat_bfg.count_q = 32'hFFFF_FFFC;
    sh_sat[0] = 32'hFFFF_FFFC;
    bfg_sat = 2'b01;
    clocks(1);
    bfg_sat = 2'b00;
    clocks(3);
    expect_read(TMO_REG_SAT_BFG, 32'hFFFF_FFFD, "one below the top");
    @(negedge clk);
    bfg_sat = 2'b11;
    clocks(1);
    bfg_sat = 2'b00;
    clocks(3);
    expect_read(TMO_REG_SAT_BFG, 32'hFFFF_FFFF, "two lanes reach the top exactly");
    @(negedge clk);
    bfg_sat = 2'b11;
    clocks(20);
    bfg_sat = 2'b00;
    clocks(3);
    expect_read(TMO_REG_SAT_BFG, 32'hFFFF_FFFF, "count holds at 2^32-1");
    @(negedge clk);
    dut.u_sat_out.count_q = 32'hFFFF_FFFE;
    sh_sat[2] = 32'hFFFF_FFFE;
    out_sat = 2'b11;
    clocks(1);
    out_sat = 2'b00;
    clocks(3);
    expect_read(TMO_REG_SAT_OUT, 32'hFFFF_FFFF, "two lanes from one below the top");
    // Clear and lanes in one clock, whose lanes are not counted
    @(negedge clk);
    cnv_sat = 2'b11;
    clocks(4);
    write_with_source(TMO_REG_SAT_CNV, 32'h0, 4'hF, TMO_ST_SAT_CNV);
    cnv_sat = 2'b00;
    clocks(3);
    expect_read(TMO_REG_SAT_CNV, 32'd0, "lanes in the clock of the clear are dropped");
    @(negedge clk);
    cnv_sat = 2'b11;
    clocks(4);
    write_with_source(TMO_REG_SAT_CNV, 32'h0, 4'hF, TMO_ST_SWAP_LATE);
    clocks(2);
    cnv_sat = 2'b00;
    clocks(3);
    begin
      int after = 0;
      // Lanes of every clock after the accept edge count, two per clock.
      axil_read(TMO_REG_SAT_CNV, data, resp);
      after = int'(data);
      check(after > 0 && after % 2 == 0 && after == int'(sh_sat[1]), $sformatf(
            "lanes after the clear are counted (%0d)", after));
    end
    // Read and clear in one clock return the value before the clear
    expect_write(TMO_REG_SAT_CNV, 32'h0, 4'hF, OKAY, "clear SAT_CNV");
    @(negedge clk);
    out_sat = 2'b01;
    clocks(1);
    out_sat = 2'b00;
    clocks(2);
    expect_write(TMO_REG_SAT_OUT, 32'h0, 4'hF, OKAY, "clear SAT_OUT");
    @(negedge clk);
    out_sat = 2'b11;
    clocks(3);
    out_sat = 2'b00;
    clocks(3);
    axil_write_read(TMO_REG_SAT_OUT, 32'h0, 4'hF, TMO_REG_SAT_OUT, wresp, data, resp);
    check(data == 32'd6 && wresp == OKAY, $sformatf(
          "read with the clear returns the old count (%0d)", data));
    expect_read(TMO_REG_SAT_OUT, 32'd0, "count cleared by the same-clock write");
    expect_write(TMO_REG_SAT_BFG, 32'h0, 4'hF, OKAY, "clear SAT_BFG");
    expect_write(TMO_REG_STATUS, 32'hFFFF_FFFF, 4'hF, OKAY, "clear status");
  endtask

  task automatic test_count();
    logic [31:0] lo;
    logic [31:0] hi;
    logic [ 1:0] resp;
    logic [63:0] snapshot;
    @(negedge clk);
    in_count  = 64'h0000_0001_FFFF_FFC0;
    count_run = 1'b1;
    for (int i = 0; i < 12; i++) begin
      axil_read(TMO_REG_COUNT_LO, lo, resp);
      snapshot = {sh_count_hi, lo};
      axil_read(TMO_REG_COUNT_HI, hi, resp);
      check(hi == snapshot[63:32], "COUNT_HI matches its COUNT_LO snapshot");
    end
    check(in_count[63:32] == 32'h2, "count crossed the half boundary");
    @(negedge clk);
    count_run = 1'b0;
    axil_read(TMO_REG_COUNT_LO, lo, resp);
    check(lo == in_count[31:0], "COUNT_LO of a still count");
    @(negedge clk);
    in_count = 64'h1234_5678_0000_0000;
    expect_read(TMO_REG_COUNT_HI, 32'h2, "COUNT_HI keeps the last snapshot");
    expect_read(TMO_REG_COUNT_LO, 32'h0, "COUNT_LO of the new count");
    expect_read(TMO_REG_COUNT_HI, 32'h1234_5678, "COUNT_HI of the new snapshot");
    // The count steps over the half boundary at the accept edge itself.
    @(negedge clk);
    in_count = 64'h0000_0001_FFFF_FFFE;
    count_run = 1'b1;
    arvalid = 1'b1;
    araddr = TMO_REG_COUNT_LO;
    rready = 1'b1;
    @(posedge clk);
    check(arready, "COUNT_LO read accepted at once");
    @(negedge clk);
    arvalid = 1'b0;
    do @(posedge clk); while (!(rvalid && rready));
    check(rdata == 32'h0, "COUNT_LO holds the count after the accept edge");
    @(negedge clk);
    rready = 1'b0;
    count_run = 1'b0;
    expect_read(TMO_REG_COUNT_HI, 32'h2, "COUNT_HI holds the count after the accept edge");
  endtask

  // A new transfer waits with its valid high while the previous response is
  // held off, and is taken in the clock after that response.
  task automatic test_back_to_back();
    int taken;
    for (int round = 0; round < 4; round++) begin
      int stall = round;
      @(negedge clk);
      arvalid = 1'b1;
      araddr  = TMO_REG_OUT_GAIN;
      rready  = 1'b0;
      do @(posedge clk); while (!(arvalid && arready));
      @(negedge clk);
      araddr = TMO_REG_ID;
      repeat (stall + 2) begin
        @(posedge clk);
        check(!arready, "ARREADY low while a read is in flight");
        @(negedge clk);
      end
      rready = 1'b1;
      do @(posedge clk); while (!(rvalid && rready));
      taken = cycle;
      check(rdata == TMO_GAIN_RESET, "first of two reads");
      @(negedge clk);
      rready = 1'b0;
      @(posedge clk);
      check(arvalid && arready && cycle == taken + 1, "next read taken in the clock after R");
      @(negedge clk);
      arvalid = 1'b0;
      rready  = 1'b1;
      do @(posedge clk); while (!(rvalid && rready));
      check(rdata == TMO_ID_VALUE, "second of two reads");
      @(negedge clk);
      rready = 1'b0;
    end
    for (int round = 0; round < 4; round++) begin
      int stall = round;
      @(negedge clk);
      awvalid = 1'b1;
      wvalid  = 1'b1;
      awaddr  = TMO_REG_SYNC_LOAD_LO;
      wdata   = 32'(round);
      wstrb   = 4'hF;
      bready  = 1'b0;
      do @(posedge clk); while (!(awvalid && awready));
      @(negedge clk);
      awaddr = TMO_REG_SYNC_LOAD_HI;
      wdata  = 32'(round + 16);
      repeat (stall + 1) begin
        @(posedge clk);
        check(!awready && !wready, "AWREADY and WREADY low while a write is in flight");
        @(negedge clk);
      end
      bready = 1'b1;
      do @(posedge clk); while (!(bvalid && bready));
      taken = cycle;
      @(negedge clk);
      @(posedge clk);
      check(awvalid && awready && cycle == taken + 1, "next write taken in the clock after B");
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      do @(posedge clk); while (!(bvalid && bready));
      @(negedge clk);
      bready = 1'b0;
      check(csr_sync_load == {32'(round + 16), 32'(round)}, "back-to-back writes both taken");
    end
  endtask

  task automatic push_once(input logic bank, input logic ok, input logic [2:0] rej,
                           input logic [1:0] exp_resp, input string what);
    int count_before = push_count;
    next_ok  = ok;
    next_rej = rej;
    expect_write(TMO_REG_SWAP_PUSH, {31'h7FFF_FFFE, bank}, 4'h0, exp_resp, what);
    check(push_count == count_before + ((exp_resp == OKAY || !ok) ? 1 : 0), {
          what, ": push request raised"});
  endtask

  task automatic test_push();
    logic [31:0] reason;
    expect_write(TMO_REG_SWAP_IDX_LO, 32'h89AB_CDEF, 4'hF, OKAY, "SWAP_IDX_LO");
    expect_write(TMO_REG_SWAP_IDX_HI, 32'h0123_4567, 4'hF, OKAY, "SWAP_IDX_HI");
    push_delay = 3;
    push_once(1'b1, 1'b1, TMO_REJ_NONE, OKAY, "push accepted");
    expect_read(TMO_REG_STATUS, 32'h0, "no rejection");
    check(b_cycle - aw_cycle >= push_delay + 2, "push answered after the verdict");
    push_delay = 0;
    push_once(1'b0, 1'b0, TMO_REJ_FULL, SLVERR, "push FULL");
    expect_read(TMO_REG_STATUS, 32'h2, "SWAP_REJECTED on FULL");
    expect_read(TMO_REG_SWAP_STATUS, 32'(1) << TMO_SWS_REJ_LSB, "reason FULL");
    push_delay = 7;
    push_once(1'b1, 1'b0, TMO_REJ_LEAD, SLVERR, "push LEAD");
    expect_read(TMO_REG_SWAP_STATUS, 32'(2) << TMO_SWS_REJ_LSB, "reason LEAD");
    push_once(1'b0, 1'b0, TMO_REJ_ORDER, SLVERR, "push ORDER");
    expect_read(TMO_REG_SWAP_STATUS, 32'(3) << TMO_SWS_REJ_LSB, "reason ORDER");
    push_once(1'b0, 1'b0, TMO_REJ_FAR, SLVERR, "push FAR");
    expect_read(TMO_REG_SWAP_STATUS, 32'(5) << TMO_SWS_REJ_LSB, "reason FAR");
    push_once(1'b0, 1'b0, TMO_REJ_SYNC, SLVERR, "push SYNC");
    expect_read(TMO_REG_SWAP_STATUS, 32'(6) << TMO_SWS_REJ_LSB, "reason SYNC");
    push_once(1'b0, 1'b0, TMO_REJ_ORDER, SLVERR, "push ORDER again");
    push_once(1'b0, 1'b1, TMO_REJ_NONE, OKAY, "push accepted after rejections");
    expect_read(TMO_REG_SWAP_STATUS, 32'(3) << TMO_SWS_REJ_LSB, "reason kept after OKAY");
    expect_write(TMO_REG_STATUS, 32'h2, 4'hF, OKAY, "W1C SWAP_REJECTED");
    expect_read(TMO_REG_STATUS, 32'h0, "SWAP_REJECTED cleared");
    // Engine busy
    @(negedge clk);
    adp_busy  = 1'b1;
    max_delay = 0;
    if (ADP_ON) begin
      push_once(1'b1, 1'b1, TMO_REJ_NONE, SLVERR, "push while the engine is busy");
      check(b_cycle - aw_cycle == 1, "busy refusal answered at once");
      expect_read(TMO_REG_STATUS, 32'h2, "SWAP_REJECTED on BUSY");
      expect_read(TMO_REG_SWAP_STATUS, 32'(TMO_SWS_REJ_BUSY) << TMO_SWS_REJ_LSB, "reason BUSY");
      expect_write(TMO_REG_STATUS, 32'h2, 4'hF, OKAY, "W1C SWAP_REJECTED");
    end else begin
      push_once(1'b1, 1'b1, TMO_REJ_NONE, OKAY, "busy ignored without the engine");
    end
    max_delay = 3;
    @(negedge clk);
    adp_busy = 1'b0;
    // SWAP_STATUS fields from the queue
    reason   = 32'(ADP_ON ? TMO_SWS_REJ_BUSY : 3'd3) << TMO_SWS_REJ_LSB;
    @(negedge clk);
    in_swq_count = 3'd4;
    in_active_bank = 1'b1;
    in_bank_lock = 2'b10;
    in_draining = 1'b1;
    in_push_busy = 1'b1;
    in_sync_busy = 1'b0;
    in_swq_eng_count = 3'd5;
    expect_read(TMO_REG_SWAP_STATUS, 32'hA1D4 | reason, "SWAP_STATUS fields");
    @(negedge clk);
    in_swq_count = 3'd1;
    in_active_bank = 1'b0;
    in_bank_lock = 2'b01;
    in_draining = 1'b0;
    in_push_busy = 1'b0;
    in_sync_busy = 1'b1;
    in_swq_eng_count = 3'd2;
    expect_read(TMO_REG_SWAP_STATUS, 32'h4221 | reason, "SWAP_STATUS fields");
    @(negedge clk);
    in_swq_count = 3'd0;
    in_bank_lock = 2'b00;
    in_sync_busy = 1'b0;
    in_swq_eng_count = 3'd0;
    // Flush
    begin
      int count_before = flush_count;
      expect_write(TMO_REG_SWAP_CTRL, 32'h1, 4'h0, OKAY, "FLUSH");
      expect_write(TMO_REG_SWAP_CTRL, 32'hFFFF_FFFE, 4'hF, OKAY, "SWAP_CTRL without FLUSH");
      expect_write(TMO_REG_SWAP_CTRL, 32'hFFFF_FFFF, 4'hF, OKAY, "FLUSH");
      clocks(2);
      check(flush_count == count_before + 2, "one flush pulse per FLUSH write");
    end
  endtask

  function automatic logic [11:0] coef_addr(input int bank, input int term, input int im);
    return 12'(int'(TMO_REG_COEF_BASE) + bank * TMO_COEF_BANK_STRIDE + 8 * term + 4 * im);
  endfunction

  task automatic test_coefficients();
    int terms[6] = '{0, 1, 7, 34, TERMS - 1, 46};
    int count_before;
    logic [31:0] value;
    logic [31:0] data;
    logic [1:0] resp;
    logic [1:0] wresp;
    for (int bank = 0; bank < 2; bank++) begin
      foreach (terms[i]) begin
        for (int im = 0; im < 2; im++) begin
          logic [11:0] addr = coef_addr(bank, terms[i], im);
          value = $urandom;
          if (terms[i] < TERMS) begin
            expect_write(addr, value, (im != 0) ? 4'h0 : 4'h1, OKAY, "coefficient write");
            expect_read(addr, {{14{value[17]}}, value[17:0]}, "coefficient read back");
          end else begin
            expect_write(addr, value, 4'hF, OKAY, "coefficient beyond the build");
            expect_read(addr, 32'h0, "coefficient beyond the build reads zero");
          end
        end
      end
    end
    expect_write(coef_addr(0, 3, 0), 32'h0002_0000, 4'hF, OKAY, "most negative");
    expect_read(coef_addr(0, 3, 0), 32'hFFFE_0000, "sign extension of -2^17");
    expect_write(coef_addr(0, 3, 1), 32'hFFFD_FFFF, 4'hF, OKAY, "most positive");
    expect_read(coef_addr(0, 3, 1), 32'h0001_FFFF, "upper bits dropped");
    count_before = cf_we_count;
    for (int term = TERMS; term < 64; term += 5) begin
      expect_write(coef_addr(1, term, 0), 32'h1_5555, 4'hF, OKAY, "unbuilt term");
      expect_read(coef_addr(1, term, 0), 32'h0, "unbuilt term reads zero");
    end
    check(cf_we_count == count_before, "no bank write for unbuilt terms");
    // Lock of one bank
    @(negedge clk);
    in_bank_lock = 2'b01;
    count_before = cf_we_count;
    expect_write(coef_addr(0, 5, 0), 32'h1111, 4'hF, SLVERR, "write to a locked bank");
    expect_read(TMO_REG_STATUS, 32'h8, "COEF_REFUSED");
    expect_read(coef_addr(0, 5, 0), 32'h0, "locked bank unchanged");
    expect_write(coef_addr(1, 5, 0), 32'h2222, 4'hF, OKAY, "write to the other bank");
    expect_read(coef_addr(1, 5, 0), 32'h2222, "other bank written");
    check(cf_we_count == count_before + 1, "one bank write");
    expect_write(TMO_REG_STATUS, 32'h8, 4'hF, OKAY, "W1C COEF_REFUSED");
    // The lock of the clock before the accept edge decides
    max_delay = 0;
    @(negedge clk);
    in_bank_lock = 2'b00;
    write_with_source(coef_addr(1, 6, 1), 32'h3333, 4'hF, -1);
    @(negedge clk);
    in_bank_lock = 2'b00;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = coef_addr(1, 6, 0);
    wvalid = 1'b1;
    wdata = 32'h4444;
    wstrb = 4'hF;
    bready = 1'b1;
    in_bank_lock = 2'b10;
    @(posedge clk);
    check(awready, "write accepted at once");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    in_bank_lock = 2'b00;
    wait_b();
    check(bresp == SLVERR, "lock in the accept clock refuses");
    @(negedge clk);
    bready = 1'b0;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = coef_addr(1, 6, 0);
    wvalid  = 1'b1;
    wdata   = 32'h5555;
    wstrb   = 4'hF;
    bready  = 1'b1;
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    in_bank_lock = 2'b10;
    wait_b();
    check(bresp == OKAY, "lock after the accept edge does not refuse");
    @(negedge clk);
    bready = 1'b0;
    in_bank_lock = 2'b00;
    max_delay = 3;
    expect_read(coef_addr(1, 6, 0), 32'h5555, "write taken before the lock");
    expect_write(TMO_REG_STATUS, 32'h8, 4'hF, OKAY, "W1C COEF_REFUSED");
    // Engine busy
    @(negedge clk);
    adp_busy = 1'b1;
    expect_write(coef_addr(0, 9, 1), 32'h6666, 4'hF, ADP_ON ? SLVERR : OKAY,
                 "write while the engine is busy");
    @(negedge clk);
    adp_busy = 1'b0;
    expect_read(coef_addr(0, 9, 1), ADP_ON ? 32'h0 : 32'h6666, "busy refusal");
    expect_read(TMO_REG_STATUS, ADP_ON ? 32'h8 : 32'h0, "COEF_REFUSED on busy");
    expect_write(TMO_REG_STATUS, 32'hFFFF_FFFF, 4'hF, OKAY, "clear status");
    // Read and write of one coefficient in one clock
    expect_write(coef_addr(1, 2, 1), 32'h0_1234, 4'hF, OKAY, "coefficient before");
    axil_write_read(coef_addr(1, 2, 1), 32'h3_FFFF, 4'hF, coef_addr(1, 2, 1), wresp, data, resp);
    check(data == 32'h1234 && wresp == OKAY, "same-clock coefficient read returns the old value");
    expect_read(coef_addr(1, 2, 1), 32'hFFFF_FFFF, "coefficient after");
  endtask

  task automatic test_collisions();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [ 1:0] wresp;
    expect_write(TMO_REG_TXON_DLY, 32'h12, 4'hF, OKAY, "TXON_DLY before");
    axil_write_read(TMO_REG_TXON_DLY, 32'h34, 4'hF, TMO_REG_TXON_DLY, wresp, data, resp);
    check(data == 32'h12, "same-clock read of TXON_DLY returns the old value");
    expect_read(TMO_REG_TXON_DLY, 32'h34, "TXON_DLY after");
    axil_write_read(TMO_REG_CTRL, 32'h2, 4'hF, TMO_REG_CTRL, wresp, data, resp);
    check(data == 32'h1, "same-clock read of CTRL returns the old value");
    expect_read(TMO_REG_CTRL, 32'h2, "CTRL after");
    expect_write(TMO_REG_CTRL, 32'h1, 4'hF, OKAY, "CTRL restore");
    axil_write_read(TMO_REG_SWAP_IDX_LO, 32'hCAFE_F00D, 4'hF, TMO_REG_SWAP_IDX_LO, wresp, data,
                    resp);
    check(data == 32'h89AB_CDEF, "same-clock read of SWAP_IDX_LO returns the old value");
    @(negedge clk);
    set_source(TMO_ST_SWAP_LATE, 1'b1);
    @(negedge clk);
    set_source(TMO_ST_SWAP_LATE, 1'b0);
    axil_write_read(TMO_REG_STATUS, 32'h4, 4'hF, TMO_REG_STATUS, wresp, data, resp);
    check(data == 32'h4, "same-clock read of STATUS returns the bit before the W1C");
    expect_read(TMO_REG_STATUS, 32'h0, "STATUS after");
    // Write to one register and read of another in one clock
    axil_write_read(TMO_REG_SHIFT, 32'h0065_4321, 4'hF, TMO_REG_ID, wresp, data, resp);
    check(data == TMO_ID_VALUE, "read of ID beside a write");
    expect_read(TMO_REG_SHIFT, 32'h0065_4321, "SHIFT after");
  endtask

  task automatic test_adaptation();
    logic [31:0] data;
    logic [1:0] resp;
    logic [1:0] wresp;
    int count_before = adp_pulse_count;
    if (ADP_ON) begin
      expect_write(12'h104, 32'h1357_9BDF, 4'hF, OKAY, "window write");
      expect_read(12'h104, 32'h1357_9BDF, "window read");
      expect_read(12'h1E0, 32'hA000_00E0, "window read of an untouched word");
      expect_write(12'h1F0, 32'h1, 4'hF, SLVERR, "window write refused by the engine");
      axil_read(12'h1F4, data, resp);
      check(resp == SLVERR, "window read refused by the engine");
      axil_write_read(12'h104, 32'h2468_ACE0, 4'hF, 12'h104, wresp, data, resp);
      check(data == 32'h1357_9BDF && wresp == OKAY && resp == OKAY,
            "same-clock window read returns the old value");
      expect_read(12'h104, 32'h2468_ACE0, "window after");
      expect_write(12'h105, 32'h55, 4'h1, OKAY, "window keeps the byte offset");
      expect_read(12'h105, 32'h55, "window byte offset read");
      check(adp_pulse_count == count_before + 10, $sformatf(
            "one pulse per window access (%0d)", adp_pulse_count - count_before));
    end else begin
      expect_write(12'h104, 32'h1357_9BDF, 4'hF, OKAY, "window write without the engine");
      expect_read(12'h104, 32'h0, "window reads zero without the engine");
      expect_read(12'h1FC, 32'h0, "window reads zero without the engine");
      axil_write_read(12'h100, 32'h1, 4'hF, 12'h100, wresp, data, resp);
      check(data == 0 && wresp == OKAY && resp == OKAY, "same-clock window access");
      @(negedge clk);
      adp_events = 5'h1F;
      @(negedge clk);
      adp_events = 5'h00;
      expect_read(TMO_REG_STATUS, 32'h0, "engine events ignored without the engine");
      check(adp_pulse_count == count_before, "no pulse without the engine");
    end
  endtask

  // Random traffic: one writer and one reader with random delays, while the
  // side inputs change under them.
  bit env_run = 1'b0;

  task automatic random_env();
    while (env_run) begin
      @(negedge clk);
      if ($urandom_range(0, 15) == 0) in_bank_lock = 2'($urandom);
      if ($urandom_range(0, 31) == 0) adp_busy = ($urandom_range(0, 3) == 0);
      in_ev_fire = ($urandom_range(0, 40) == 0);
      in_ev_late = ($urandom_range(0, 40) == 0);
      in_ev_sync_moved = ($urandom_range(0, 40) == 0);
      adp_events = ($urandom_range(0, 20) == 0) ? 5'($urandom) : 5'd0;
      bfg_sat = ($urandom_range(0, 10) == 0) ? 2'($urandom) : 2'd0;
      cnv_sat = ($urandom_range(0, 10) == 0) ? 2'($urandom) : 2'd0;
      out_sat = ($urandom_range(0, 10) == 0) ? 2'($urandom) : 2'd0;
      if ($urandom_range(0, 7) == 0) begin
        in_swq_count = 3'($urandom_range(0, 4));
        in_swq_eng_count = 3'($urandom_range(0, 4));
        in_active_bank = 1'($urandom);
        in_draining = 1'($urandom);
        in_push_busy = 1'($urandom);
        in_sync_busy = 1'($urandom);
      end
      if ($urandom_range(0, 200) == 0) count_run = !count_run;
    end
    in_bank_lock = '0;
    adp_busy = 1'b0;
    in_ev_fire = 1'b0;
    in_ev_late = 1'b0;
    in_ev_sync_moved = 1'b0;
    adp_events = '0;
    bfg_sat = '0;
    cnv_sat = '0;
    out_sat = '0;
    count_run = 1'b0;
  endtask

  function automatic logic [11:0] random_addr(input bit for_write);
    int pick = $urandom_range(0, 19);
    logic [11:0] addr;
    if (pick < 8) begin
      addr = 12'($urandom_range(0, 'h17) * 4);
      if (for_write && addr == TMO_REG_SWAP_PUSH && $urandom_range(0, 1) == 0) addr = TMO_REG_CTRL;
    end else if (pick < 13) begin
      addr = coef_addr(
          $urandom_range(
              0, 1
          ),
          ($urandom_range(
              0, 7
          ) == 0) ? $urandom_range(
              0, 63
          ) : $urandom_range(
              0, TERMS - 1
          ),
          $urandom_range(
              0, 1)
      );
    end else if (pick < 16) begin
      addr = 12'h100 | 12'($urandom_range(0, 255));
    end else if (pick < 18) begin
      addr = 12'($urandom_range(0, 4095));
    end else begin
      addr = (pick == 18) ? TMO_REG_STATUS : TMO_REG_COUNT_LO;
    end
    if ($urandom_range(0, 9) == 0) addr[1:0] = 2'($urandom);
    return addr;
  endfunction

  task automatic random_writer();
    logic [1:0] resp;
    for (int i = 0; i < RANDOM_OPS; i++) begin
      logic [11:0] addr = random_addr(1'b1);
      logic [31:0] value = $urandom;
      // Clear every STATUS bit now and then
      if (addr[11:2] == TMO_REG_STATUS[11:2] && $urandom_range(0, 1) == 0) value = 32'hFFFF_FFFF;
      axil_write(addr, value, 4'($urandom), resp);
      if ($urandom_range(0, 3) == 0) clocks($urandom_range(1, 5));
    end
  endtask

  task automatic random_reader();
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int i = 0; i < RANDOM_OPS; i++) begin
      axil_read(random_addr(1'b0), data, resp);
      if ($urandom_range(0, 3) == 0) clocks($urandom_range(1, 5));
    end
  endtask

  task automatic test_random();
    push_random = 1'b1;
    env_run = 1'b1;
    fork
      random_env();
      begin
        fork
          random_writer();
          random_reader();
        join
        env_run = 1'b0;
      end
    join
    push_random = 1'b0;
    clocks(8);
  endtask

  // Reset with a write and a read in flight abandons both.
  task automatic test_reset_in_flight();
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = TMO_REG_CTRL;
    wvalid  = 1'b1;
    wdata   = 32'h2;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = TMO_REG_CTRL;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    @(negedge clk);
    check(bvalid && rvalid, "responses pending before the reset");
    rst_n = 1'b0;
    #0.1;
    check(!bvalid && !rvalid && !awready && !arready, "reset drops responses at once");
    clocks(3);
    rst_n = 1'b1;
    @(posedge clk);
    check(!arready, "ARREADY low in the clock of the release");
    @(posedge clk);
    check(arready, "ARREADY high in the clock after the release");
    expect_read(TMO_REG_CTRL, TMO_CTRL_RESET, "CTRL back to its reset value");
  endtask

  // MAIN
  initial begin
    $display("tmo_csr unit test: CROSS_EN=%0d ADP_EN=%0d", CROSS_EN, ADP_EN);
    // Reset goes low with an edge, so the registers clear before the first clock.
    #0.25 rst_n = 1'b0;
    test_reset();
    test_reset_values();
    test_read_write();
    test_status();
    test_counters();
    test_count();
    test_back_to_back();
    test_push();
    test_coefficients();
    test_collisions();
    test_adaptation();
    max_delay = 0;
    test_read_write();
    max_delay = 4;
    test_random();
    test_reset_in_flight();
    $display("Per-clock comparisons:");
    tally_report(t_reset, "ready and valid low in reset");
    tally_report(t_settings, "setting outputs follow the accept edge");
    tally_report(t_irq, "irq within two clocks");
    tally_report(t_cf_we, "coefficient write pulses");
    tally_report(t_flush, "flush pulses");
    tally_report(t_push, "push request and payload");
    tally_report(t_adp, "adaptation window pulses");
    tally_report(t_cnv, "coefficient read requests");
    tally_report(t_rd, "read responses against the model");
    tally_report(t_wr, "write responses against the model");
    tally_report(t_reg_latency, "register read latency of two clocks");
    check(dut.u_tmo_axil_chk.failures == 0, $sformatf(
          "%0d protocol assertions failed", dut.u_tmo_axil_chk.failures));
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tmo_csr unit test failed");
    $finish;
  end

  initial begin
    #2000000;
    $display("%0d passed, %0d failed", n_pass, n_fail + 1);
    $fatal(1, "tmo_csr unit test timed out");
  end

endmodule
