// Assertions on the ingress unit: push handshakes, swap queue order and the bank lock.
module tmo_in_chk #(
    parameter int IDX_W = 64
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_axis_tx_tready,
    // host push
    input logic               csr_push_req,
    input logic               csr_push_bank,
    input logic [  IDX_W-1:0] csr_push_idx,
    input logic               in_push_done,
    input logic               in_push_ok,
    input logic [        2:0] in_push_rej,
    // engine push
    input logic               eng_push_req,
    input logic               eng_push_bank,
    input logic [  IDX_W-1:0] eng_push_idx,
    input logic               eng_push_revert,
    input logic               eng_flush,
    input logic               in_eng_push_done,
    input logic               in_eng_push_ok,
    // unit state
    input logic               in_sync_s1,
    input logic [  IDX_W-1:0] in_count,
    input logic               in_active_bank,
    input logic [        1:0] in_bank_lock,
    input logic               in_draining,
    input logic [        2:0] in_swq_count,
    input logic [        2:0] in_swq_eng_count,
    input logic               in_push_busy,
    input logic               in_sync_busy,
    input logic               in_ev_fire,
    // queue internals
    input logic [        3:0] q_valid,
    input logic [        3:0] q_bank,
    input logic [4*IDX_W-1:0] q_idx,
    input logic [4*IDX_W-1:0] q_prev,
    input logic               chk_start,
    input logic               chk_start_bank,
    input logic               chk_running,
    input logic               chk_cancel,
    input logic               chk_bank,
    input logic [        1:0] chk_src,
    input logic [  IDX_W-1:0] chk_idx,
    input logic [  IDX_W-1:0] chk_count,
    input logic [        7:0] q_src
);

  `include "tmo_defs.vh"

  localparam int DEPTH = TMO_SWQ_DEPTH;
  localparam logic [IDX_W-1:0] MAX_LEAD = IDX_W'(1) << (IDX_W - TMO_FAR_SHIFT);

  // An engine push cancelled by the sync at the last edge
  wire chk_withdrawn = chk_running && chk_src == TMO_SRC_ENGINE && in_sync_s1;

  default clocking cb @(posedge clk);
  endclocking

  // A run may start from a random state, so nothing is checked before the
  // first edge that sees reset low.
  bit seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  default disable iff (!rst_n || !seen_reset);

  // READY
  a_ready_stays :
  assert property ($past(s_axis_tx_tready) |-> s_axis_tx_tready)
  else $error("s_axis_tx_tready fell outside reset");

  // HOST PUSH HANDSHAKE
  wire [IDX_W:0] host_fields = {csr_push_bank, csr_push_idx};

  a_host_hold :
  assert property (csr_push_req && !in_push_done |=> csr_push_req && $stable(host_fields))
  else $error("host push request changed before its verdict");

  a_host_release :
  assert property (in_push_done |=> !csr_push_req)
  else $error("host push request still high after its verdict");

  a_host_done_req :
  assert property (in_push_done |-> csr_push_req)
  else $error("host verdict without a request");

  a_host_verdict :
  assert property (in_push_done |-> in_push_ok == (in_push_rej == TMO_REJ_NONE))
  else $error("host verdict carries both ok and a reason");

  a_host_quiet :
  assert property (!in_push_done |-> !in_push_ok && in_push_rej == TMO_REJ_NONE)
  else $error("host verdict fields outside the done pulse");

  // ENGINE PUSH HANDSHAKE
  // The engine may drop its request in the clock of a flush or of a cancel.
  wire [IDX_W+1:0] eng_fields = {eng_push_bank, eng_push_idx, eng_push_revert};

  a_eng_hold :
  assert property (eng_push_req && !in_eng_push_done && !eng_flush && !chk_cancel |=>
      eng_flush || (eng_push_req && $stable(
      eng_fields
  )))
  else $error("engine push request changed before its verdict");

  // A revert push runs on through a flush, so only an engine push needs its request.
  a_eng_done_req :
  assert property (in_eng_push_done && chk_src == TMO_SRC_ENGINE |-> eng_push_req && !eng_flush)
  else $error("engine verdict without a live request");

  // The engine withdraws a push that a moving sync or a flush cancelled.
  a_eng_withdraw :
  assert property (chk_cancel |=> !eng_push_req)
  else $error("engine push request still high after its cancel");

  a_cancel_quiet :
  assert property (chk_cancel |-> !in_eng_push_done && !in_push_done)
  else $error("verdict in the clock of a cancel");

  a_eng_quiet :
  assert property (!in_eng_push_done |-> !in_eng_push_ok)
  else $error("engine ok outside the done pulse");

  // A host push restarts once, so its verdict follows within five edges of
  // the accept edge, and a SYNC verdict needs a sync that moves the count.
  a_host_answer :
  assert property (chk_start && csr_push_req |-> ##[2:4] in_push_done)
  else $error("host push without a verdict within five edges");

  a_sync_reason :
  assert property (in_push_done && in_push_rej == TMO_REJ_SYNC |-> in_sync_s1)
  else $error("SYNC verdict without a sync that moves the count");

  a_one_verdict :
  assert property (!(in_push_done && in_eng_push_done))
  else $error("two verdicts in one clock");

  a_check_busy :
  assert property (in_push_done || in_eng_push_done |-> in_push_busy)
  else $error("verdict without a check in progress");

  // REVERT PUSH INDEX
  a_revert_idx :
  assert property (chk_running && chk_src == TMO_SRC_REVERT |->
      chk_idx == chk_count + IDX_W'(TMO_MIN_LEAD + TMO_MIN_GAP))
  else $error("revert push in check at %0h, not C + 66 for C = %0h", chk_idx, chk_count);

  // QUEUE COUNT
  a_count_range :
  assert property (in_swq_count <= 3'(DEPTH) && in_swq_eng_count <= in_swq_count)
  else $error("queue count out of range: %0d entries, %0d engine", in_swq_count, in_swq_eng_count);

  // QUEUE ORDER, RANGE AND HEAD
  // Every entry lies two to MAX_LEAD samples after every entry ahead of it,
  // as unsigned differences, so the signed distances the queue compares are
  // exact. Outside a sync check every entry lies at most MAX_LEAD ahead of
  // the count.
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    if (slot > 0) begin : g_pair
      a_packed :
      assert property (q_valid[slot] |-> q_valid[slot-1])
      else $error("queue slot %0d valid behind an empty slot", slot);
    end

    for (genvar ahead = 0; ahead < slot; ahead++) begin : g_ahead
      a_order :
      assert property (q_valid[slot] |->
          q_idx[slot*IDX_W+:IDX_W] - q_idx[ahead*IDX_W+:IDX_W] inside {[IDX_W'(TMO_MIN_GAP):MAX_LEAD]})
      else
        $error(
            "queue slot %0d is not 2 to MAX_LEAD samples after slot %0d: %0h, %0h",
            slot,
            ahead,
            q_idx[slot*IDX_W+:IDX_W],
            q_idx[ahead*IDX_W+:IDX_W]
        );
    end

    a_lead_range :
    assert property (!in_sync_busy && q_valid[slot] |-> q_idx[slot*IDX_W+:IDX_W] - in_count <= MAX_LEAD)
    else
      $error(
          "queue slot %0d at %0h is more than MAX_LEAD ahead of the count %0h",
          slot,
          q_idx[slot*IDX_W+:IDX_W],
          in_count
      );

    a_prev :
    assert property (q_valid[slot] |-> q_prev[slot*IDX_W+:IDX_W] == q_idx[slot*IDX_W+:IDX_W] - IDX_W'(1))
    else $error("queue slot %0d lane-1 value is not its index minus one", slot);

    if (slot > 0) begin : g_revert
      a_revert_head :
      assert property (q_valid[slot] |-> q_src[slot*2+:2] != TMO_SRC_REVERT)
      else $error("revert entry in slot %0d, behind the head", slot);
    end

    a_lock_entry :
    assert property (q_valid[slot] |-> in_bank_lock[q_bank[slot]])
    else $error("bank %0d targeted by slot %0d is not locked", q_bank[slot], slot);
  end

  a_head_ahead :
  assert property (!in_sync_busy && q_valid[0] |-> $signed(q_idx[IDX_W-1:0] - in_count) >= 0)
  else $error("queue head %0h is behind the count %0h", q_idx[IDX_W-1:0], in_count);

  // FIRING
  a_fire_moved :
  assert property (in_ev_fire |-> !in_sync_s1)
  else $error("swap fired on the beat of a count-moving sync");

  a_fire_pending :
  assert property (in_ev_fire |-> !$past(in_sync_busy))
  else $error("swap fired while a sync check was pending");

  // SYNC CHECK
  // Pending in the three clocks after a moving sync, unless another restarts it
  a_sync_pending :
  assert property (in_sync_s1 |-> in_sync_busy)
  else $error("sync check not pending after a moving sync");

  a_sync_length :
  assert property ($fell(
      in_sync_busy
  ) |-> $past(
      in_sync_s1, 3
  ) && !$past(
      in_sync_s1, 2
  ) && !$past(
      in_sync_s1
  ))
  else $error("sync check not pending for exactly three clocks");

  a_sync_start :
  assert property ($rose(in_sync_busy) |-> in_sync_s1)
  else $error("sync check pending without a moving sync");

  // BANK LOCK
  a_lock_active :
  assert property (in_bank_lock[in_active_bank])
  else $error("active bank is not locked");

  a_lock_check :
  assert property (chk_start |-> in_bank_lock[chk_start_bank])
  else $error("bank of a starting push check is not locked");

  a_lock_running :
  assert property (chk_running && !chk_withdrawn |-> in_bank_lock[chk_bank])
  else $error("bank of a push in check is not locked");

  a_busy_check :
  assert property (in_push_busy == (chk_start || (chk_running && !chk_withdrawn)))
  else $error("push busy does not follow the check");

  a_lock_drain :
  assert property ($changed(in_active_bank) |-> (&in_bank_lock) [* TMO_DRAIN_CLK])
  else $error("a bank left active was unlocked before it drained");

  a_draining :
  assert property (in_draining |-> &in_bank_lock)
  else $error("draining without both banks locked");

endmodule

bind tmo_in tmo_in_chk #(
    .IDX_W(IDX_W)
) u_in_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tx_tready(s_axis_tx_tready),
    .csr_push_req    (csr_push_req),
    .csr_push_bank   (csr_push_bank),
    .csr_push_idx    (csr_push_idx),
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
    .in_sync_s1      (in_sync_s1),
    .in_count        (in_count),
    .in_active_bank  (in_active_bank),
    .in_bank_lock    (in_bank_lock),
    .in_draining     (in_draining),
    .in_swq_count    (in_swq_count),
    .in_swq_eng_count(in_swq_eng_count),
    .in_push_busy    (in_push_busy),
    .in_sync_busy    (in_sync_busy),
    .in_ev_fire      (in_ev_fire),
    .q_valid         (u_swq.q_valid),
    .q_bank          (u_swq.q_bank),
    .q_idx           (u_swq.q_idx),
    .q_prev          (u_swq.q_prev),
    .chk_start       (u_swq.chk_start),
    .chk_start_bank  (u_swq.start_bank),
    .chk_running     (u_swq.chk_running),
    .chk_cancel      (u_swq.chk_cancel),
    .chk_bank        (u_swq.chk_bank),
    .chk_src         (u_swq.chk_src),
    .chk_idx         (u_swq.chk_idx),
    .chk_count       (u_swq.chk_count),
    .q_src           (u_swq.q_src)
);

// SWAP QUEUE BY ITS PORTS
// Twin of the formal proofs swq_count, swq_watch and swq_fire. One host or engine entry
// is watched at a time, the next to join once the last has left, and the
// effect of each edge is judged in the clock after it from stage 1. The
// verdict ages hold only where the pushers keep the rules that the proofs
// assume, so a run that breaks them (host and engine waiting together)
// turns the age checks off until reset.
module tmo_in_fv_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        csr_push_req,
    input logic        csr_push_bank,
    input logic [63:0] csr_push_idx,
    input logic        csr_flush_host,
    input logic        in_push_done,
    input logic        in_push_ok,
    input logic [ 2:0] in_push_rej,
    input logic        eng_push_req,
    input logic        eng_push_bank,
    input logic [63:0] eng_push_idx,
    input logic        eng_push_revert,
    input logic        eng_flush,
    input logic        in_eng_push_done,
    input logic        in_eng_push_ok,
    input logic        in_valid_s1,
    input logic [63:0] in_idx_s1,
    input logic [ 1:0] in_bank_s1,
    input logic        in_sync_s1,
    input logic [63:0] in_count,
    input logic [ 2:0] in_swq_count,
    input logic        in_sync_busy,
    input logic        in_ev_fire,
    input logic        in_ev_fire_bank,
    input logic [ 1:0] in_ev_fire_src,
    input logic        in_ev_late
);

  `include "tmo_defs.vh"

  localparam logic signed [63:0] LEAD = TMO_MIN_LEAD;
  localparam logic signed [63:0] BEHIND = TMO_MIN_LEAD + TMO_MIN_GAP;
  localparam logic signed [63:0] GAP = TMO_MIN_GAP;
  localparam logic signed [63:0] FAR = 64'sd1 <<< (64 - TMO_FAR_SHIFT);
  localparam logic [1:0] VERDICT_AGE = TMO_PUSH_CLK - 1;
  localparam logic [1:0] ENG_VERDICT_AGE = TMO_PUSH_CLK;

  // LAST CLOCK
  logic        host_req_q;
  logic        host_bank_q;
  logic [63:0] host_idx_q;
  logic        eng_req_q;
  logic        eng_req_qq;
  logic        eng_bank_q;
  logic [63:0] eng_idx_q;
  logic        eng_revert_q;
  logic        push_ok_q;
  logic        eng_ok_q;
  logic        flush_host_q;
  logic        eng_flush_q;
  logic        sync_busy_q;
  logic [ 2:0] entries_q;
  logic        started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_req_q   <= 1'b0;
      eng_req_q    <= 1'b0;
      eng_req_qq   <= 1'b0;
      push_ok_q    <= 1'b0;
      eng_ok_q     <= 1'b0;
      flush_host_q <= 1'b0;
      eng_flush_q  <= 1'b0;
      sync_busy_q  <= 1'b0;
      entries_q    <= 3'd0;
      started      <= 1'b0;
    end else begin
      host_req_q   <= csr_push_req;
      eng_req_q    <= eng_push_req;
      eng_req_qq   <= eng_req_q;
      push_ok_q    <= in_push_ok;
      eng_ok_q     <= in_eng_push_ok;
      flush_host_q <= csr_flush_host;
      eng_flush_q  <= eng_flush;
      sync_busy_q  <= in_sync_busy;
      entries_q    <= in_swq_count;
      started      <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    host_bank_q  <= csr_push_bank;
    host_idx_q   <= csr_push_idx;
    eng_bank_q   <= eng_push_bank;
    eng_idx_q    <= eng_push_idx;
    eng_revert_q <= eng_push_revert;
  end

  // SYNC RULE TIMING
  logic        rule_c1;
  logic        rule_c2;
  logic        rule_q;
  logic [63:0] rule_load;
  logic        revert_held;
  logic        revert_held_q;
  wire         rule_now = rule_c2 & ~in_sync_s1;

  always_comb begin
    revert_held = revert_held_q;
    if (in_ev_fire && in_ev_fire_src == TMO_SRC_REVERT) begin
      revert_held = 1'b0;
    end
    if (eng_ok_q && eng_revert_q) begin
      revert_held = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_c1       <= 1'b0;
      rule_c2       <= 1'b0;
      rule_q        <= 1'b0;
      revert_held_q <= 1'b0;
      rule_load     <= '0;
    end else begin
      rule_c1       <= in_sync_s1;
      rule_c2       <= rule_c1 & ~in_sync_s1;
      rule_q        <= rule_now;
      revert_held_q <= revert_held;
      if (in_sync_s1) begin
        rule_load <= in_idx_s1;
      end
    end
  end

  // WATCHED ENTRY
  logic        w_valid_q;
  logic        w_valid;
  logic        w_bank;
  logic [ 1:0] w_src;
  logic [63:0] w_idx;

  wire host_join = push_ok_q;
  wire eng_join = eng_ok_q & ~eng_revert_q;
  wire w_join = ~w_valid_q & (host_join | eng_join);
  wire [63:0] join_idx = host_join ? host_idx_q : eng_idx_q;
  wire [63:0] w_idx_now = w_join ? join_idx : w_idx;
  wire signed [63:0] w_lead = w_idx_now - in_count;
  wire signed [63:0] w_from_beat = w_idx - in_idx_s1;
  wire signed [63:0] w_from_load = w_idx - rule_load;
  wire signed [63:0] join_from_w = join_idx - w_idx;
  wire w_lane0 = w_idx == in_idx_s1;
  wire w_lane1 = w_idx == in_idx_s1 + 64'd1;
  wire w_due = w_valid_q & in_valid_s1 & ~in_sync_s1 & ~sync_busy_q & (w_lane0 | w_lane1);
  wire w_flushed = w_valid_q & ((flush_host_q & w_src == TMO_SRC_HOST) |
      (eng_flush_q & w_src == TMO_SRC_ENGINE));
  wire w_ruled = w_valid_q & rule_q & ((w_src == TMO_SRC_ENGINE) | (w_from_load < LEAD) |
      (w_from_load > FAR) | (revert_held_q & (w_from_load < BEHIND)));
  wire w_stays = w_valid_q & ~w_due & ~w_flushed & ~w_ruled;

  always_comb begin
    w_valid = w_stays | w_join;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_bank    <= 1'b0;
      w_src     <= TMO_SRC_HOST;
      w_idx     <= '0;
    end else begin
      w_valid_q <= w_valid;
      if (w_join) begin
        w_idx  <= join_idx;
        w_bank <= host_join ? host_bank_q : eng_bank_q;
        w_src  <= host_join ? TMO_SRC_HOST : TMO_SRC_ENGINE;
      end
    end
  end

  // VERDICT AGE
  // A new request may follow its verdict with no clock between. A host check
  // restarts at one moving sync and a second one ends it with SYNC. The
  // engine's age counts from the clock before its accept edge, and a revert
  // that a sync restarts counts from the clock of that sync's pulse.
  logic [1:0] host_age_q;
  logic       host_again_q;
  logic [1:0] eng_age_q;
  logic       eng_clean_q;
  logic       pushers_ok;
  logic       host_done_q;
  logic       eng_done_q;
  wire        host_live = host_req_q & ~host_done_q;
  wire        host_abort = host_live & host_again_q & in_sync_s1;
  wire        host_again = host_live & (host_again_q | in_sync_s1);
  wire  [1:0] host_age = (!host_live || in_sync_s1) ? 2'd0 : host_age_q + 2'd1;
  wire  [1:0] eng_age = (!eng_req_q || eng_done_q) ? 2'd0 :
      (eng_revert_q && in_sync_s1) ? 2'd1 : eng_age_q + 2'd1;
  wire eng_clean = (eng_age == 2'd0 || eng_clean_q) &&
      (eng_push_revert || (!in_sync_s1 && !eng_flush));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_age_q   <= 2'd0;
      host_again_q <= 1'b0;
      eng_age_q    <= 2'd0;
      eng_clean_q  <= 1'b0;
      host_done_q  <= 1'b0;
      eng_done_q   <= 1'b0;
      pushers_ok   <= 1'b1;
    end else begin
      host_done_q  <= in_push_done;
      eng_done_q   <= in_eng_push_done;
      host_age_q   <= host_age;
      host_again_q <= host_again;
      eng_age_q    <= eng_age;
      eng_clean_q  <= eng_clean;
      if (csr_push_req && (eng_push_req || eng_req_q || eng_req_qq)) begin
        pushers_ok <= 1'b0;
      end
    end
  end

  wire ages_checked = started && pushers_ok && !(csr_push_req && (eng_push_req || eng_req_q ||
      eng_req_qq));

  // OCCUPANCY
  wire       quiet = ~flush_host_q & ~eng_flush_q & ~rule_q;
  wire [2:0] joined = {2'd0, push_ok_q | eng_ok_q};
  wire [2:0] fired = {2'd0, in_ev_fire};

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !started);

  a_fv_due :
  assert property (w_due |-> in_ev_fire && in_ev_fire_bank == w_bank && in_ev_fire_src == w_src &&
      in_bank_s1[1] == w_bank && (w_lane1 || in_bank_s1[0] == w_bank))
  else $error("watched entry %0d was due and did not fire", w_idx);

  a_fv_ahead :
  assert property (w_valid_q && in_ev_fire && !w_due |-> w_from_beat >= GAP)
  else $error("an entry fired past the watched entry %0d", w_idx);

  a_fv_join_behind :
  assert property (w_stays && (host_join || eng_join) |-> join_from_w >= GAP)
  else $error("entry %0d joined ahead of the watched entry %0d", join_idx, w_idx);

  a_fv_revert_alone :
  assert property (eng_ok_q && eng_revert_q |-> !w_stays)
  else $error("a revert entry joined behind the watched entry %0d", w_idx);

  a_fv_not_behind :
  assert property (w_valid && !in_sync_busy |-> w_lead >= 0 && w_lead <= FAR)
  else $error("watched entry %0d is behind the count %0d or too far ahead", w_idx_now, in_count);

  a_fv_late :
  assert property (w_ruled |-> in_ev_late)
  else $error("the sync rule dropped entry %0d without SWAP_LATE", w_idx);

  a_fv_count_bound :
  assert property (in_swq_count <= 3'(TMO_SWQ_DEPTH) && in_swq_count <= entries_q + joined - fired)
  else $error("queue grew from %0d to %0d", entries_q, in_swq_count);

  a_fv_count_kept :
  assert property (quiet |-> in_swq_count == entries_q + joined - fired)
  else $error("queue went from %0d to %0d with no flush or sync rule", entries_q, in_swq_count);

  a_fv_host_verdict :
  assert property (ages_checked |-> (in_push_done == (csr_push_req && (host_age == VERDICT_AGE ||
      host_abort))))
  else $error("host verdict %0b at age %0d", in_push_done, host_age);

  a_fv_host_sync :
  assert property (ages_checked && in_push_done |-> (in_push_rej == TMO_REJ_SYNC) == host_abort)
  else $error("host verdict %0d with a second sync %0b", in_push_rej, host_abort);

  a_fv_engine_verdict :
  assert property (ages_checked |-> (!in_eng_push_done || eng_age == ENG_VERDICT_AGE) &&
      (!(eng_push_req && eng_age == ENG_VERDICT_AGE && eng_clean) || in_eng_push_done))
  else
    $error(
        "engine verdict %0b at age %0d, request %0b, revert %0b, clean %0b, sync %0b, flush %0b",
        in_eng_push_done,
        eng_age,
        eng_push_req,
        eng_push_revert,
        eng_clean,
        in_sync_s1,
        eng_flush
    );

endmodule

bind tmo_in tmo_in_fv_chk u_in_fv_chk (
    .clk             (clk),
    .rst_n           (rst_n),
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
    .in_idx_s1       (in_idx_s1),
    .in_bank_s1      (in_bank_s1),
    .in_sync_s1      (in_sync_s1),
    .in_count        (in_count),
    .in_swq_count    (in_swq_count),
    .in_sync_busy    (in_sync_busy),
    .in_ev_fire      (in_ev_fire),
    .in_ev_fire_bank (in_ev_fire_bank),
    .in_ev_fire_src  (in_ev_fire_src),
    .in_ev_late      (in_ev_late)
);
