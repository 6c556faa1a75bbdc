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
