// Bank swap queue: push checks, firing on the sample index and the sync rule.
module tmo_swq #(
    parameter integer IDX_W = 64  // sample index width, a multiple of four, at least 16
) (
    input  wire               clk,
    input  wire               rst_n,
    // running count and the beat at the coming edge
    input  wire [  IDX_W-1:0] swq_count,
    input  wire [IDX_W/2-1:0] swq_count_hi_inc,
    input  wire               swq_beat,
    input  wire               swq_moved,
    // count-moving sync applied at the last edge, with its load value
    input  wire               swq_moved_s1,
    input  wire [  IDX_W-1:0] swq_load_s1,
    // host push
    input  wire               csr_push_req,
    input  wire               csr_push_bank,
    input  wire [  IDX_W-1:0] csr_push_idx,
    input  wire               csr_flush_host,
    output wire               swq_push_done,
    output wire               swq_push_ok,
    output wire [        2:0] swq_push_rej,
    // engine push
    input  wire               eng_push_req,
    input  wire               eng_push_bank,
    input  wire [  IDX_W-1:0] eng_push_idx,
    input  wire               eng_push_revert,
    input  wire               eng_flush,
    output wire               swq_eng_push_done,
    output wire               swq_eng_push_ok,
    // firing at the coming edge
    output wire               swq_fire,
    output wire               swq_fire_lane1,
    output wire               swq_fire_bank,
    output wire [        1:0] swq_fire_src,
    // queue state
    output wire [        2:0] swq_entries,
    output wire [        2:0] swq_eng_entries,
    output wire [        1:0] swq_target,
    output wire               swq_push_busy,
    output wire               swq_sync_busy,
    output wire               swq_late
);

  `include "tmo_defs.vh"

  localparam integer DEPTH = TMO_SWQ_DEPTH;
  localparam integer HALF_W = IDX_W / 2;
  localparam integer SRC_W = TMO_SRC_W;
  localparam integer REJ_W = TMO_REJ_W;
  localparam integer CNT_W = TMO_SWQ_CNT_W;
  localparam integer SLOT_W = 2;

  // High-half distance flags, resolved a clock after the adds
  localparam integer HI_W = TMO_DIST_W;

  // Constants are cut to the half width, so a small count width builds clean
  localparam integer BEHIND = TMO_MIN_LEAD + TMO_MIN_GAP;
  localparam integer REVERT_STEP = TMO_MIN_LEAD - 2;
  localparam integer REVERT_PREV_STEP = TMO_MIN_LEAD - 3;

  localparam [HALF_W-1:0] LEAD_LIMIT = TMO_MIN_LEAD[HALF_W-1:0];
  localparam [HALF_W-1:0] ORDER_LIMIT = TMO_MIN_GAP[HALF_W-1:0];
  localparam [HALF_W-1:0] BEHIND_LIMIT = BEHIND[HALF_W-1:0];

  // The count is L + 2 in the clock after a moving sync. A revert entry goes
  // to L + 64 as C + 62, with its lane-1 match value C + 61.
  localparam [HALF_W:0] REVERT_ADD = {1'b0, REVERT_STEP[HALF_W-1:0]};
  localparam [HALF_W:0] REVERT_PREV_ADD = {1'b0, REVERT_PREV_STEP[HALF_W-1:0]};

  // A revert push ignores its own index and takes C + 66 whenever its check
  // starts or restarts, which is L + 68 after a moving sync.
  localparam [HALF_W:0] REVERT_PUSH_ADD = {1'b0, BEHIND[HALF_W-1:0]};

  // d < limit from the high-half flags and the low-half compare
  function below;
    input [HI_W-1:0] hi;
    input lo_below;
    reg neg;
    reg zero;
    begin
      neg   = hi[TMO_DIST_BORROW] ? hi[TMO_DIST_NEG_DEC] : hi[TMO_DIST_NEG];
      zero  = hi[TMO_DIST_BORROW] ? hi[TMO_DIST_ZERO_DEC] : hi[TMO_DIST_ZERO];
      below = neg | (zero & lo_below);
    end
  endfunction

  // d > 2^(IDX_W - 2), the farthest lead, from the high-half flags and a
  // nonzero low half
  function beyond;
    input [HI_W-1:0] hi;
    input lo_nonzero;
    reg neg;
    reg top;
    reg rest;
    begin
      neg    = hi[TMO_DIST_BORROW] ? hi[TMO_DIST_NEG_DEC] : hi[TMO_DIST_NEG];
      top    = hi[TMO_DIST_BORROW] ? hi[TMO_DIST_TOP_DEC] : hi[TMO_DIST_TOP];
      rest   = hi[TMO_DIST_BORROW] ? hi[TMO_DIST_REST_DEC] : hi[TMO_DIST_REST];
      beyond = ~neg & top & (rest | lo_nonzero);
    end
  endfunction

  // QUEUE STORAGE, SLOT 0 IS THE HEAD
  reg  [       DEPTH-1:0] q_valid;
  reg  [       DEPTH-1:0] q_bank;
  reg  [ DEPTH*SRC_W-1:0] q_src;
  reg  [ DEPTH*IDX_W-1:0] q_idx;
  reg  [ DEPTH*IDX_W-1:0] q_prev;  // idx - 1, the lane-0 index of a lane-1 fire

  // Slot each entry held before the last edge, so that per-slot partials
  // formed a clock earlier find their entry again. Keeping the partials out
  // of the queue keeps the adders off its muxes.
  reg  [DEPTH*SLOT_W-1:0] slot_from;

  // PUSH CHECK
  reg                     chk_valid_c1;
  reg                     chk_valid_c2;
  reg                     chk_host;
  reg                     chk_bank;
  reg  [       SRC_W-1:0] chk_src;
  reg  [       IDX_W-1:0] chk_idx;
  reg  [       IDX_W-1:0] chk_count;
  reg  [       IDX_W-1:0] chk_tail;
  reg                     chk_had;  // a tail to compare, with no sync check running
  reg                     chk_any;  // queue not empty, for a revert push
  reg                     chk_again;  // a host push restarted once
  reg  [       IDX_W-1:0] chk_rule_tail;  // tail left by a sync rule at the capture edge
  reg                     chk_rule_had;
  reg  [       IDX_W-1:0] chk_prev;
  reg  [        HI_W-1:0] chk_lead_hi;
  reg                     chk_lead_lo;
  reg                     chk_lead_nz;
  reg  [        HI_W-1:0] chk_tail_hi;
  reg                     chk_tail_lo;
  reg  [        HI_W-1:0] chk_rule_hi;
  reg                     chk_rule_lo;

  // SYNC CHECK
  reg                     sync_c1;
  reg                     sync_c2;
  reg  [       IDX_W-1:0] revert_idx;
  reg  [       IDX_W-1:0] revert_prev;
  reg                     late;

  // SOURCES PER SLOT
  wire [       DEPTH-1:0] is_host;
  wire [       DEPTH-1:0] is_engine;
  wire [       DEPTH-1:0] is_revert;

  genvar slot_g;
  generate
    for (slot_g = 0; slot_g < DEPTH; slot_g = slot_g + 1) begin : g_src
      wire [SRC_W-1:0] src = q_src[slot_g*SRC_W+:SRC_W];
      assign is_host[slot_g]   = q_valid[slot_g] & (src == TMO_SRC_HOST);
      assign is_engine[slot_g] = q_valid[slot_g] & (src == TMO_SRC_ENGINE);
      assign is_revert[slot_g] = q_valid[slot_g] & (src == TMO_SRC_REVERT);
    end
  endgenerate

  // FIRING
  wire [IDX_W-1:0] head_idx = q_idx[IDX_W-1:0];
  wire [IDX_W-1:0] head_prev = q_prev[IDX_W-1:0];
  wire head_lane0 = head_idx == swq_count;
  wire head_lane1 = head_prev == swq_count;
  wire sync_busy = swq_moved_s1 | sync_c1 | sync_c2;
  wire fire = swq_beat & ~swq_moved & ~sync_busy & q_valid[0] & (head_lane0 | head_lane1);

  // SYNC RULE TIMING
  // The check of a sync at edge t runs in the clocks after t, t+1 and t+2 and
  // acts at t+3. A moving sync in the third clock restarts it, so no rule then.
  wire sync_rule = sync_c2 & ~swq_moved_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_c1 <= 1'b0;
      sync_c2 <= 1'b0;
    end else begin
      sync_c1 <= swq_moved_s1;
      sync_c2 <= sync_c1 & ~swq_moved_s1;
    end
  end

  // REVERT INDICES FROM THE COUNT
  wire [HALF_W:0] revert_lo = {1'b0, swq_count[HALF_W-1:0]} + REVERT_ADD;
  wire [HALF_W:0] revert_prev_lo = {1'b0, swq_count[HALF_W-1:0]} + REVERT_PREV_ADD;
  wire [HALF_W:0] revert_push_lo = {1'b0, swq_count[HALF_W-1:0]} + REVERT_PUSH_ADD;
  wire [HALF_W-1:0] count_hi = swq_count[IDX_W-1:HALF_W];
  wire [IDX_W-1:0] revert_push_idx = {
    revert_push_lo[HALF_W] ? swq_count_hi_inc : count_hi, revert_push_lo[HALF_W-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      revert_idx  <= {IDX_W{1'b0}};
      revert_prev <= {IDX_W{1'b0}};
    end else if (swq_moved_s1) begin
      revert_idx <= {revert_lo[HALF_W] ? swq_count_hi_inc : count_hi, revert_lo[HALF_W-1:0]};
      revert_prev <= {
        revert_prev_lo[HALF_W] ? swq_count_hi_inc : count_hi, revert_prev_lo[HALF_W-1:0]
      };
    end
  end

  // SYNC DISTANCES PER SLOT
  // Formed in the second clock of the check from a copy of L, then read
  // through the slot map in the third.
  reg  [     IDX_W-1:0] rule_load;
  wire [DEPTH*HI_W-1:0] sync_hi_new;
  wire [     DEPTH-1:0] sync_lead_new;
  wire [     DEPTH-1:0] sync_behind_new;
  wire [     DEPTH-1:0] sync_nz_new;
  reg  [DEPTH*HI_W-1:0] sync_hi;
  reg  [     DEPTH-1:0] sync_lead;  // low half of d(idx, L) under 64
  reg  [     DEPTH-1:0] sync_behind;  // low half of d(idx, L) under 66
  reg  [     DEPTH-1:0] sync_nz;  // low half of d(idx, L) not zero

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_load <= {IDX_W{1'b0}};
    end else if (swq_moved_s1) begin
      rule_load <= swq_load_s1;
    end
  end

  generate
    for (slot_g = 0; slot_g < DEPTH; slot_g = slot_g + 1) begin : g_sync_dist
      wire [HALF_W-1:0] lo;

      tmo_swq_dist #(
          .IDX_W (IDX_W),
          .FLAG_W(HI_W)
      ) u_dist (
          .dist_a (q_idx[slot_g*IDX_W+:IDX_W]),
          .dist_b (rule_load),
          .dist_lo(lo),
          .dist_hi(sync_hi_new[slot_g*HI_W+:HI_W])
      );

      assign sync_lead_new[slot_g] = lo < LEAD_LIMIT;
      assign sync_behind_new[slot_g] = lo < BEHIND_LIMIT;
      // An equality compare of the low halves, which is quicker than the difference
      assign sync_nz_new[slot_g] = q_idx[slot_g*IDX_W+:HALF_W] != rule_load[HALF_W-1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_hi     <= {(DEPTH * HI_W) {1'b0}};
      sync_lead   <= {DEPTH{1'b0}};
      sync_behind <= {DEPTH{1'b0}};
      sync_nz     <= {DEPTH{1'b0}};
    end else if (sync_c1) begin
      sync_hi     <= sync_hi_new;
      sync_lead   <= sync_lead_new;
      sync_behind <= sync_behind_new;
      sync_nz     <= sync_nz_new;
    end
  end

  reg     [ DEPTH-1:0] sync_near;  // d(idx, L) < 64
  reg     [ DEPTH-1:0] sync_close;  // d(idx, L) < 66
  reg     [ DEPTH-1:0] sync_far;  // d(idx, L) > 2^(IDX_W - 2)
  reg     [SLOT_W-1:0] sync_src;
  integer              near_slot;

  always @* begin
    for (near_slot = 0; near_slot < DEPTH; near_slot = near_slot + 1) begin
      sync_src = slot_from[near_slot*SLOT_W+:SLOT_W];
      sync_near[near_slot] = below(sync_hi[sync_src*HI_W+:HI_W], sync_lead[sync_src]);
      sync_close[near_slot] = below(sync_hi[sync_src*HI_W+:HI_W], sync_behind[sync_src]);
      sync_far[near_slot] = beyond(sync_hi[sync_src*HI_W+:HI_W], sync_nz[sync_src]);
    end
  end

  // SYNC RULE
  // Only an empty queue takes a revert push, so a revert entry is always at
  // the head and moves in place. A host entry stays only if it could be
  // pushed against L, so nothing in the queue is ever farther than the FAR
  // limit from the count.
  wire revert_held = is_revert[0];
  wire [DEPTH-1:0] rule_drop = is_engine |
      (is_host & (sync_near | sync_far | ({DEPTH{revert_held}} & sync_close)));
  wire [DEPTH-1:0] rule_keep = is_host & ~rule_drop;
  wire rule_move = sync_rule & revert_held;

  // The last host entry the rule keeps. A moved revert entry is left out: a
  // push that passes LEAD is always at least two samples past L + 64.
  reg [DEPTH-1:0] rule_tail_sel;
  reg [IDX_W-1:0] rule_tail_idx;
  reg rule_later;
  integer tail_slot;

  always @* begin
    rule_later    = 1'b0;
    rule_tail_idx = {IDX_W{1'b0}};
    for (tail_slot = DEPTH - 1; tail_slot >= 0; tail_slot = tail_slot - 1) begin
      rule_tail_sel[tail_slot] = sync_rule & rule_keep[tail_slot] & ~rule_later;
      rule_later = rule_later | rule_keep[tail_slot];
    end
    for (tail_slot = 0; tail_slot < DEPTH; tail_slot = tail_slot + 1) begin
      if (rule_tail_sel[tail_slot]) begin
        rule_tail_idx = q_idx[tail_slot*IDX_W+:IDX_W];
      end
    end
  end

  // ENGINE REQUEST
  // An engine push is accepted at the edge that samples its request and is
  // checked from the clock after, against the count after that edge, as a
  // host push is behind tmo_csr. A request that meets an abort in its own
  // clock, or has fallen by the next clock, starts no check, because its
  // payload is withdrawn. An answered request is not taken again as it falls.
  reg  eng_req_q;
  wire eng_answered;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_req_q <= 1'b0;
    end else begin
      eng_req_q <= eng_push_req & ~eng_answered & ~(eng_flush & ~eng_push_revert);
    end
  end

  // CHECK CONTROL
  // A moving sync inside a check restarts a host or revert push and cancels
  // an engine push, which the engine withdraws. A host push restarts once
  // and a second moving sync ends it with SYNC, so a run of syncs cannot hold
  // the host's write forever. A flush cancels an engine push, but a revert
  // push runs on. A flush in the clock an engine check starts cancels it at
  // the next edge, so the bank stays locked for that one clock.
  wire chk_running = chk_valid_c1 | chk_valid_c2;
  wire chk_engine = chk_src == TMO_SRC_ENGINE;
  wire chk_revert = chk_src == TMO_SRC_REVERT;
  wire start_host = csr_push_req & ~chk_running;
  wire start_eng = eng_req_q & eng_push_req & ~csr_push_req & ~chk_running;
  wire chk_start = start_host | start_eng;
  wire start_cut = start_eng & eng_flush & ~eng_push_revert;
  wire chk_withdrawn = chk_running & chk_engine & swq_moved_s1;
  wire chk_cancel = chk_withdrawn | (chk_running & chk_engine & eng_flush) | start_cut;
  wire chk_abort = chk_running & chk_host & chk_again & swq_moved_s1;
  wire chk_restart = chk_running & ~chk_engine & swq_moved_s1 & ~chk_abort;
  wire start_bank = start_host ? csr_push_bank : eng_push_bank;
  wire start_revert = start_eng & eng_push_revert;
  wire revert_capture = start_revert | (chk_restart & chk_revert);

  // TAIL AT THE START OF A CHECK
  reg [IDX_W-1:0] tail_idx;
  integer last_slot;

  always @* begin
    tail_idx = q_idx[IDX_W-1:0];
    for (last_slot = 1; last_slot < DEPTH; last_slot = last_slot + 1) begin
      if (q_valid[last_slot]) begin
        tail_idx = q_idx[last_slot*IDX_W+:IDX_W];
      end
    end
  end

  // CHECK CLOCK 0, CAPTURE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_c1  <= 1'b0;
      chk_host      <= 1'b0;
      chk_bank      <= 1'b0;
      chk_src       <= TMO_SRC_HOST;
      chk_idx       <= {IDX_W{1'b0}};
      chk_count     <= {IDX_W{1'b0}};
      chk_tail      <= {IDX_W{1'b0}};
      chk_had       <= 1'b0;
      chk_any       <= 1'b0;
      chk_again     <= 1'b0;
      chk_rule_tail <= {IDX_W{1'b0}};
      chk_rule_had  <= 1'b0;
    end else begin
      chk_valid_c1 <= (chk_start & ~start_cut) | chk_restart;
      if (chk_start) begin
        chk_host <= start_host;
        chk_bank <= start_bank;
        chk_src  <= start_host ? TMO_SRC_HOST : (eng_push_revert ? TMO_SRC_REVERT : TMO_SRC_ENGINE);
      end
      if (revert_capture) begin
        chk_idx <= revert_push_idx;
      end else if (chk_start) begin
        chk_idx <= start_host ? csr_push_idx : eng_push_idx;
      end
      if (chk_start) begin
        chk_again <= 1'b0;
      end else if (chk_restart & chk_host) begin
        chk_again <= 1'b1;
      end
      // While a sync check runs the entries were checked against the old
      // count, so only the tail that its rule leaves is compared.
      if (chk_start | chk_restart) begin
        chk_count     <= swq_count;
        chk_tail      <= tail_idx;
        chk_had       <= q_valid[0] & ~sync_busy;
        chk_any       <= q_valid[0];
        chk_rule_tail <= rule_tail_idx;
        chk_rule_had  <= |rule_tail_sel;
      end
    end
  end

  // CHECK CLOCK 1, HALF-WIDTH DIFFERENCES
  wire [HALF_W-1:0] lead_lo;
  wire [  HI_W-1:0] lead_hi;

  tmo_swq_dist #(
      .IDX_W (IDX_W),
      .FLAG_W(HI_W)
  ) u_lead_dist (
      .dist_a (chk_idx),
      .dist_b (chk_count),
      .dist_lo(lead_lo),
      .dist_hi(lead_hi)
  );

  wire [HALF_W-1:0] tail_lo;
  wire [  HI_W-1:0] tail_hi;

  tmo_swq_dist #(
      .IDX_W (IDX_W),
      .FLAG_W(HI_W)
  ) u_tail_dist (
      .dist_a (chk_idx),
      .dist_b (chk_tail),
      .dist_lo(tail_lo),
      .dist_hi(tail_hi)
  );

  wire [HALF_W-1:0] rule_lo;
  wire [  HI_W-1:0] rule_hi;

  tmo_swq_dist #(
      .IDX_W (IDX_W),
      .FLAG_W(HI_W)
  ) u_rule_dist (
      .dist_a (chk_idx),
      .dist_b (chk_rule_tail),
      .dist_lo(rule_lo),
      .dist_hi(rule_hi)
  );

  wire [  HALF_W:0] prev_lo = {1'b0, chk_idx[HALF_W-1:0]} - {{HALF_W{1'b0}}, 1'b1};
  wire [HALF_W-1:0] prev_hi_dec = chk_idx[IDX_W-1:HALF_W] - {{(HALF_W - 1) {1'b0}}, 1'b1};
  wire [HALF_W-1:0] prev_hi = prev_lo[HALF_W] ? prev_hi_dec : chk_idx[IDX_W-1:HALF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_c2 <= 1'b0;
      chk_prev     <= {IDX_W{1'b0}};
      chk_lead_hi  <= {HI_W{1'b0}};
      chk_lead_lo  <= 1'b0;
      chk_lead_nz  <= 1'b0;
      chk_tail_hi  <= {HI_W{1'b0}};
      chk_tail_lo  <= 1'b0;
      chk_rule_hi  <= {HI_W{1'b0}};
      chk_rule_lo  <= 1'b0;
    end else begin
      chk_valid_c2 <= chk_valid_c1 & ~chk_restart & ~chk_cancel & ~chk_abort;
      if (chk_valid_c1) begin
        chk_prev    <= {prev_hi, prev_lo[HALF_W-1:0]};
        chk_lead_hi <= lead_hi;
        chk_lead_lo <= lead_lo < LEAD_LIMIT;
        chk_lead_nz <= chk_idx[HALF_W-1:0] != chk_count[HALF_W-1:0];
        chk_tail_hi <= tail_hi;
        chk_tail_lo <= tail_lo < ORDER_LIMIT;
        chk_rule_hi <= rule_hi;
        chk_rule_lo <= rule_lo < ORDER_LIMIT;
      end
    end
  end

  // Distance of the push to every slot, for a sync rule that acts at the end
  // of the second clock of the check and marks its tail here, or at the
  // verdict edge and finds its tail through the slot map.
  wire [DEPTH*HI_W-1:0] order_hi_new;
  wire [     DEPTH-1:0] order_lo_new;
  reg  [DEPTH*HI_W-1:0] order_hi;
  reg  [     DEPTH-1:0] order_lo;
  reg  [     DEPTH-1:0] order_sel;

  generate
    for (slot_g = 0; slot_g < DEPTH; slot_g = slot_g + 1) begin : g_order_dist
      wire [HALF_W-1:0] lo;

      tmo_swq_dist #(
          .IDX_W (IDX_W),
          .FLAG_W(HI_W)
      ) u_dist (
          .dist_a (chk_idx),
          .dist_b (q_idx[slot_g*IDX_W+:IDX_W]),
          .dist_lo(lo),
          .dist_hi(order_hi_new[slot_g*HI_W+:HI_W])
      );

      assign order_lo_new[slot_g] = lo < ORDER_LIMIT;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_hi  <= {(DEPTH * HI_W) {1'b0}};
      order_lo  <= {DEPTH{1'b0}};
      order_sel <= {DEPTH{1'b0}};
    end else if (chk_valid_c1) begin
      order_hi  <= order_hi_new;
      order_lo  <= order_lo_new;
      order_sel <= rule_tail_sel;
    end
  end

  // CHECK CLOCK 2, VERDICT
  reg     [ DEPTH-1:0] order_close;
  reg     [ DEPTH-1:0] order_pick;
  reg     [SLOT_W-1:0] order_src;
  integer              order_slot;

  always @* begin
    order_pick = order_sel;
    for (order_slot = 0; order_slot < DEPTH; order_slot = order_slot + 1) begin
      order_close[order_slot] = below(order_hi[order_slot*HI_W+:HI_W], order_lo[order_slot]);
      order_src = slot_from[order_slot*SLOT_W+:SLOT_W];
      if (rule_tail_sel[order_slot]) begin
        order_pick[order_src] = 1'b1;
      end
    end
  end

  wire queue_full = &q_valid;
  wire lead_short = below(chk_lead_hi, chk_lead_lo);
  wire lead_far = beyond(chk_lead_hi, chk_lead_nz);
  wire tail_close = chk_had & below(chk_tail_hi, chk_tail_lo);
  wire rule_close = (chk_rule_had & below(chk_rule_hi, chk_rule_lo)) | |(order_pick & order_close);
  wire revert_behind = chk_any & chk_revert;
  wire push_close = tail_close | rule_close | revert_behind;
  wire verdict = (chk_valid_c2 & ~chk_restart & ~chk_cancel) | chk_abort;

  reg [REJ_W-1:0] reject;

  always @* begin
    if (chk_abort) begin
      reject = TMO_REJ_SYNC;
    end else if (queue_full) begin
      reject = TMO_REJ_FULL;
    end else if (lead_short) begin
      reject = TMO_REJ_LEAD;
    end else if (lead_far) begin
      reject = TMO_REJ_FAR;
    end else if (push_close) begin
      reject = TMO_REJ_ORDER;
    end else begin
      reject = TMO_REJ_NONE;
    end
  end

  wire accept = verdict & (reject == TMO_REJ_NONE);

  // REMOVAL
  // The rule acts on the entries held before its edge, so an entry that a
  // flush removes at that edge still counts as dropped.
  wire [DEPTH-1:0] fire_drop = {{(DEPTH - 1) {1'b0}}, fire};
  wire [DEPTH-1:0] flush_drop = ({DEPTH{csr_flush_host}} & is_host) |
      ({DEPTH{eng_flush}} & is_engine);
  wire [DEPTH-1:0] rule_gone = {DEPTH{sync_rule}} & rule_drop;
  wire [DEPTH-1:0] keep = q_valid & ~fire_drop & ~flush_drop & ~rule_gone;

  // COMPACTION
  reg [DEPTH-1:0] next_valid;
  reg [DEPTH-1:0] next_bank;
  reg [DEPTH*SRC_W-1:0] next_src;
  reg [DEPTH*IDX_W-1:0] next_idx;
  reg [DEPTH*IDX_W-1:0] next_prev;
  reg [DEPTH*SLOT_W-1:0] next_from;
  reg [CNT_W-1:0] kept;
  reg [SLOT_W-1:0] dest;
  integer move_slot;

  always @* begin
    next_valid = {DEPTH{1'b0}};
    next_bank  = {DEPTH{1'b0}};
    next_src   = {(DEPTH * SRC_W) {1'b0}};
    next_idx   = {(DEPTH * IDX_W) {1'b0}};
    next_prev  = {(DEPTH * IDX_W) {1'b0}};
    next_from  = {(DEPTH * SLOT_W) {1'b0}};
    kept       = {CNT_W{1'b0}};

    for (move_slot = 0; move_slot < DEPTH; move_slot = move_slot + 1) begin
      dest = kept[SLOT_W-1:0];
      if (keep[move_slot]) begin
        next_valid[dest]               = 1'b1;
        next_bank[dest]                = q_bank[move_slot];
        next_src[dest*SRC_W+:SRC_W]    = q_src[move_slot*SRC_W+:SRC_W];
        next_idx[dest*IDX_W+:IDX_W]    = q_idx[move_slot*IDX_W+:IDX_W];
        next_prev[dest*IDX_W+:IDX_W]   = q_prev[move_slot*IDX_W+:IDX_W];
        next_from[dest*SLOT_W+:SLOT_W] = move_slot[SLOT_W-1:0];
      end
      kept = kept + {{(CNT_W - 1) {1'b0}}, keep[move_slot]};
    end

    // A revert entry never fires while the rule acts, so it stays in slot 0.
    if (rule_move) begin
      next_idx[IDX_W-1:0]  = revert_idx;
      next_prev[IDX_W-1:0] = revert_prev;
    end

    // An accepted push joins behind what is left; a full queue never accepts.
    if (accept) begin
      dest                         = kept[SLOT_W-1:0];
      next_valid[dest]             = 1'b1;
      next_bank[dest]              = chk_bank;
      next_src[dest*SRC_W+:SRC_W]  = chk_src;
      next_idx[dest*IDX_W+:IDX_W]  = chk_idx;
      next_prev[dest*IDX_W+:IDX_W] = chk_prev;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid   <= {DEPTH{1'b0}};
      q_bank    <= {DEPTH{1'b0}};
      q_src     <= {(DEPTH * SRC_W) {1'b0}};
      q_idx     <= {(DEPTH * IDX_W) {1'b0}};
      q_prev    <= {(DEPTH * IDX_W) {1'b0}};
      slot_from <= {(DEPTH * SLOT_W) {1'b0}};
      late      <= 1'b0;
    end else begin
      q_valid   <= next_valid;
      q_bank    <= next_bank;
      q_src     <= next_src;
      q_idx     <= next_idx;
      q_prev    <= next_prev;
      slot_from <= next_from;
      late      <= |rule_gone;
    end
  end

  // OCCUPANCY
  wire    [DEPTH-1:0] engine_side = is_engine | is_revert;
  reg     [CNT_W-1:0] entries;
  reg     [CNT_W-1:0] eng_entries;
  integer             count_slot;

  always @* begin
    entries     = {CNT_W{1'b0}};
    eng_entries = {CNT_W{1'b0}};
    for (count_slot = 0; count_slot < DEPTH; count_slot = count_slot + 1) begin
      entries = entries + {{(CNT_W - 1) {1'b0}}, q_valid[count_slot]};
      eng_entries = eng_entries + {{(CNT_W - 1) {1'b0}}, engine_side[count_slot]};
    end
  end

  // TARGETED BANKS
  // An engine push that a sync cancelled at the last edge lets go of its bank
  // at once. A flush cancels at the edge that samples it, like the host flush.
  wire check_target = chk_start ? start_bank : chk_bank;
  wire check_live = chk_start | (chk_running & ~chk_withdrawn);
  wire [1:0] entry_target = {|(q_valid & q_bank), |(q_valid & ~q_bank)};
  wire [1:0] check_targets = {check_live & check_target, check_live & ~check_target};

  // OUTPUTS
  assign swq_push_done     = verdict & chk_host;
  assign swq_push_ok       = verdict & chk_host & accept;
  assign swq_push_rej      = (verdict & chk_host) ? reject : TMO_REJ_NONE;
  assign eng_answered      = (verdict & ~chk_host) | chk_cancel;
  assign swq_eng_push_done = verdict & ~chk_host;
  assign swq_eng_push_ok   = verdict & ~chk_host & accept;
  assign swq_fire          = fire;
  assign swq_fire_lane1    = head_lane1;
  assign swq_fire_bank     = q_bank[0];
  assign swq_fire_src      = q_src[SRC_W-1:0];
  assign swq_entries       = entries;
  assign swq_eng_entries   = eng_entries;
  assign swq_target        = entry_target | check_targets;
  assign swq_push_busy     = check_live;
  assign swq_sync_busy     = sync_busy;
  assign swq_late          = late;

endmodule
