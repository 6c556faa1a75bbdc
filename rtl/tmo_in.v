// Ingress register, sample counter, tx_on alignment and the bank swap queue.
module tmo_in #(
    parameter integer IDX_W = 64  // sample counter width, a multiple of four, at least 16
) (
    input  wire             clk,
    input  wire             rst_n,
    // transmit stream
    input  wire             s_axis_tx_tvalid,
    output wire             s_axis_tx_tready,
    input  wire [     63:0] s_axis_tx_tdata,
    input  wire             sync,
    input  wire             tx_on,
    // settings
    input  wire             csr_tx_en,
    input  wire             csr_bypass,
    input  wire [     15:0] csr_gain,
    input  wire [     23:0] csr_shift,
    input  wire [      7:0] csr_txon_dly,
    input  wire [IDX_W-1:0] csr_sync_load,
    // host push
    input  wire             csr_push_req,
    input  wire             csr_push_bank,
    input  wire [IDX_W-1:0] csr_push_idx,
    input  wire             csr_flush_host,
    output wire             in_push_done,
    output wire             in_push_ok,
    output wire [      2:0] in_push_rej,
    // engine push
    input  wire             eng_push_req,
    input  wire             eng_push_bank,
    input  wire [IDX_W-1:0] eng_push_idx,
    input  wire             eng_push_revert,
    input  wire             eng_flush,
    output wire             in_eng_push_done,
    output wire             in_eng_push_ok,
    // stage 1
    output wire             in_valid_s1,
    output wire [     63:0] in_data_s1,
    output wire [IDX_W-1:0] in_idx_s1,
    output wire [      1:0] in_bank_s1,
    output wire [      1:0] in_byp_s1,
    output wire [      1:0] in_txon_s1,
    output wire             in_txen_s1,
    output wire             in_gap_s1,
    output wire             in_sync_s1,
    output wire [     15:0] in_gain_s1,
    output wire [     23:0] in_shift_s1,
    // queue and bank state
    output wire [IDX_W-1:0] in_count,
    output wire             in_active_bank,
    output wire [      1:0] in_bank_lock,
    output wire             in_draining,
    output wire [      2:0] in_swq_count,
    output wire [      2:0] in_swq_eng_count,
    output wire             in_push_busy,
    output wire             in_sync_busy,
    output wire             in_ev_fire,
    output wire             in_ev_fire_bank,
    output wire [      1:0] in_ev_fire_src,
    output wire             in_ev_late,
    output wire             in_ev_sync_moved
);

  `include "tmo_defs.vh"

  localparam integer HALF_W = IDX_W / 2;
  localparam integer SEC_W = HALF_W / 2;
  localparam integer LANES = TMO_LANES;
  localparam integer SRC_W = TMO_SRC_W;
  localparam integer DRAIN_W = 5;
  localparam [DRAIN_W-1:0] DRAIN_START = TMO_DRAIN_CLK[DRAIN_W-1:0];
  localparam [HALF_W-1:0] ONE = 1;
  localparam [HALF_W-1:0] LANE_STEP = TMO_LANES[HALF_W-1:0];

  // READY
  reg tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else begin
      tready <= 1'b1;
    end
  end

  wire beat = s_axis_tx_tvalid & tready;

  // SYNC LOAD COPY
  // A beat uses SYNC_LOAD as it was two clocks before its edge, so the copy is
  // registered with the count it leads to, and the clock of the beat holds no
  // add on the loaded side.
  wire [HALF_W-1:0] csr_load_lo = csr_sync_load[HALF_W-1:0];
  wire [HALF_W-1:0] csr_load_hi = csr_sync_load[IDX_W-1:HALF_W];
  wire csr_load_wraps = &csr_load_lo[HALF_W-1:1];
  wire [HALF_W-1:0] csr_load_hi_inc = csr_load_hi + ONE;
  wire [HALF_W-2:0] csr_load_hi_add2 = csr_load_hi[HALF_W-1:1] + ONE[HALF_W-2:0];
  wire [HALF_W-2:0] csr_load_lo_add2 = csr_load_lo[HALF_W-1:1] + ONE[HALF_W-2:0];

  reg [IDX_W-1:0] load;
  reg [HALF_W-1:0] load_next_lo;
  reg [HALF_W-1:0] load_next_hi;
  reg [HALF_W-1:0] load_next_hi_inc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load             <= {IDX_W{1'b0}};
      load_next_lo     <= LANE_STEP;
      load_next_hi     <= {HALF_W{1'b0}};
      load_next_hi_inc <= ONE;
    end else begin
      load             <= csr_sync_load;
      load_next_lo     <= {csr_load_lo_add2, csr_load_lo[0]};
      load_next_hi     <= csr_load_wraps ? csr_load_hi_inc : csr_load_hi;
      load_next_hi_inc <= csr_load_wraps ? {csr_load_hi_add2, csr_load_hi[0]} : csr_load_hi_inc;
    end
  end

  // SYNC EVENT AND HOLD
  // Sync is not sampled until the ready rises, so the level before the first
  // edge that can take a beat counts as low and a level held through reset is
  // one event at that edge.
  reg  sync_prev;
  reg  sync_held;
  wire sync_event = sync & ~sync_prev & tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_prev <= 1'b0;
      sync_held <= 1'b0;
    end else begin
      sync_prev <= sync & tready;
      sync_held <= ~beat & (sync_held | sync_event);
    end
  end

  wire sync_apply = beat & (sync_event | sync_held);

  // SAMPLE COUNTER
  // Sync arrives late in the clock, so it only picks between the running next
  // count and the registered loaded one. The low half steps in two 16-bit
  // sections because synthesis folds the beat into the carry chain.
  reg [HALF_W-1:0] count_lo;
  reg [HALF_W-1:0] count_hi;
  reg [HALF_W-1:0] count_hi_inc;

  wire [IDX_W-1:0] count = {count_hi, count_lo};
  wire sync_moves = sync_apply & (load != count);

  wire [SEC_W:0] step_low = {1'b0, count_lo[SEC_W-1:0]} + LANE_STEP[SEC_W:0];
  wire [SEC_W-1:0] step_up = count_lo[HALF_W-1:SEC_W];
  wire [SEC_W-1:0] step_up_inc = step_up + ONE[SEC_W-1:0];
  wire [HALF_W-1:0] count_next_lo = {step_low[SEC_W] ? step_up_inc : step_up, step_low[SEC_W-1:0]};
  wire count_wraps = &count_lo[HALF_W-1:1];
  wire [HALF_W-1:0] count_next_hi = count_wraps ? count_hi_inc : count_hi;

  wire [IDX_W-1:0] first = sync_apply ? load : count;

  // The high half plus one follows the high half a clock late. It is stale
  // only in the clock after a wrap, when the low half cannot wrap again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_lo     <= {HALF_W{1'b0}};
      count_hi     <= {HALF_W{1'b0}};
      count_hi_inc <= ONE;
    end else begin
      if (beat) begin
        count_lo <= sync_apply ? load_next_lo : count_next_lo;
        count_hi <= sync_apply ? load_next_hi : count_next_hi;
      end
      count_hi_inc <= sync_apply ? load_next_hi_inc : count_hi + ONE;
    end
  end

  // SWAP QUEUE
  wire             fire;
  wire             fire_lane1;
  wire             fire_bank;
  wire [SRC_W-1:0] fire_src;
  wire [      1:0] target;
  reg              valid_s1;
  reg              sync_s1;
  reg  [IDX_W-1:0] idx_s1;

  tmo_swq #(
      .IDX_W(IDX_W)
  ) u_swq (
      .clk              (clk),
      .rst_n            (rst_n),
      .swq_count        (count),
      .swq_count_hi_inc (count_hi_inc),
      .swq_beat         (beat),
      .swq_moved        (sync_moves),
      .swq_moved_s1     (sync_s1),
      .swq_load_s1      (idx_s1),
      .csr_push_req     (csr_push_req),
      .csr_push_bank    (csr_push_bank),
      .csr_push_idx     (csr_push_idx),
      .csr_flush_host   (csr_flush_host),
      .swq_push_done    (in_push_done),
      .swq_push_ok      (in_push_ok),
      .swq_push_rej     (in_push_rej),
      .eng_push_req     (eng_push_req),
      .eng_push_bank    (eng_push_bank),
      .eng_push_idx     (eng_push_idx),
      .eng_push_revert  (eng_push_revert),
      .eng_flush        (eng_flush),
      .swq_eng_push_done(in_eng_push_done),
      .swq_eng_push_ok  (in_eng_push_ok),
      .swq_fire         (fire),
      .swq_fire_lane1   (fire_lane1),
      .swq_fire_bank    (fire_bank),
      .swq_fire_src     (fire_src),
      .swq_entries      (in_swq_count),
      .swq_eng_entries  (in_swq_eng_count),
      .swq_target       (target),
      .swq_push_busy    (in_push_busy),
      .swq_sync_busy    (in_sync_busy),
      .swq_late         (in_ev_late)
  );

  // BANK TAGS
  // A lane-1 match leaves lane 0 on the bank that was active.
  reg                   active;
  wire                  bank_lane0 = (fire & ~fire_lane1) ? fire_bank : active;
  wire                  bank_lane1 = fire ? fire_bank : active;

  // STAGE 1
  reg  [TMO_BEAT_W-1:0] data_s1;
  reg  [     LANES-1:0] bank_s1;
  reg  [     LANES-1:0] byp_s1;
  reg                   txen_s1;
  reg                   gap_s1;
  reg  [          15:0] gain_s1;
  reg  [          23:0] shift_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      sync_s1  <= 1'b0;
      data_s1  <= {TMO_BEAT_W{1'b0}};
      idx_s1   <= {IDX_W{1'b0}};
      bank_s1  <= {LANES{1'b0}};
      byp_s1   <= {LANES{1'b0}};
      txen_s1  <= 1'b0;
      gap_s1   <= 1'b0;
      gain_s1  <= 16'd0;
      shift_s1 <= 24'd0;
    end else begin
      valid_s1 <= beat;
      sync_s1  <= sync_moves;
      if (beat) begin
        data_s1  <= s_axis_tx_tdata;
        idx_s1   <= first;
        bank_s1  <= {bank_lane1, bank_lane0};
        byp_s1   <= {LANES{csr_bypass}};
        txen_s1  <= csr_tx_en;
        gap_s1   <= ~valid_s1;
        gain_s1  <= csr_gain;
        shift_s1 <= csr_shift;
      end
    end
  end

  // TX_ON ALIGNMENT
  tmo_txon_dly u_txon_dly (
      .clk       (clk),
      .rst_n     (rst_n),
      .txon_beat (beat),
      .txon_raw  (tx_on),
      .txon_delay(csr_txon_dly),
      .txon_s1   (in_txon_s1)
  );

  // ACTIVE BANK AND DRAIN
  // One counter is enough: a bank that drains is never the active one, and a
  // swap back restarts the count for the other bank.
  reg [DRAIN_W-1:0] drain;
  wire draining = drain != {DRAIN_W{1'b0}};
  reg ev_fire;
  reg ev_fire_bank;
  reg [SRC_W-1:0] ev_fire_src;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= 1'b0;
      drain        <= {DRAIN_W{1'b0}};
      ev_fire      <= 1'b0;
      ev_fire_bank <= 1'b0;
      ev_fire_src  <= TMO_SRC_HOST;
    end else begin
      ev_fire <= fire;
      if (fire) begin
        active       <= fire_bank;
        ev_fire_bank <= fire_bank;
        ev_fire_src  <= fire_src;
      end
      if (fire & (fire_bank != active)) begin
        drain <= DRAIN_START;
      end else if (draining) begin
        drain <= drain - 1'b1;
      end
    end
  end

  wire [1:0] drain_lock = {draining & ~active, draining & active};

  // OUTPUTS
  assign s_axis_tx_tready = tready;
  assign in_valid_s1      = valid_s1;
  assign in_data_s1       = data_s1;
  assign in_idx_s1        = idx_s1;
  assign in_bank_s1       = bank_s1;
  assign in_byp_s1        = byp_s1;
  assign in_txen_s1       = txen_s1;
  assign in_gap_s1        = gap_s1;
  assign in_sync_s1       = sync_s1;
  assign in_gain_s1       = gain_s1;
  assign in_shift_s1      = shift_s1;
  assign in_count         = count;
  assign in_active_bank   = active;
  assign in_bank_lock     = {active, ~active} | drain_lock | target;
  assign in_draining      = draining;
  assign in_ev_fire       = ev_fire;
  assign in_ev_fire_bank  = ev_fire_bank;
  assign in_ev_fire_src   = ev_fire_src;
  assign in_ev_sync_moved = sync_s1;

endmodule
