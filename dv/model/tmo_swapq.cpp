#include "tmo_swapq.h"

#include <cstddef>

namespace tmo {

void Ingress::reset() {
  edge_no_ = 0;
  count_ = 0;
  sync_prev_ = false;
  sync_held_ = false;
  last_edge_beat_ = false;
  active_ = 0;
  drain_ = 0;
  queue_.clear();
  check_ = PushCheck{};
  host_wait_.clear();
  engine_wait_.clear();
  engine_busy_ = false;
  flush_pending_ = false;
  sync_pending_ = false;
  sync_load_ = 0;
  sync_end_edge_ = 0;
  last_reject_ = kRejNone;
  events_ = IngressEvents{};
  samples_ = 0;
  txon_hist_.fill(false);
}

std::array<bool, 2> Ingress::locks() const {
  std::array<bool, 2> lock{};
  lock[active_] = true;
  if (drain_ > 0) lock[1 - active_] = true;
  for (const SwapEntry &e : queue_) lock[e.bank] = true;
  if (check_.busy) lock[check_.entry.bank] = true;
  return lock;
}

int Ingress::engine_entries() const {
  int n = 0;
  for (const SwapEntry &e : queue_) n += (e.src != kSrcHost);
  return n;
}

// PUSH CHECK
// A revert push carries no index. It gets C + 66 from the count its check
// starts or restarts against, so it passes LEAD by construction.
// T is the last entry held now, unless a sync check is running. Then T is the
// last host entry that its rule keeps, and it is taken when the rule acts.
void Ingress::start_check(const SwapEntry &e, int restarts) {
  check_.busy = true;
  check_.entry = e;
  if (e.src == kSrcRevert) check_.entry.idx = count_ + uint64_t(kRevertLead);
  check_.count = count_;
  check_.had_entry = !queue_.empty();
  check_.in_sync = sync_pending_;
  check_.has_tail = !sync_pending_ && !queue_.empty();
  check_.tail = check_.has_tail ? queue_.back().idx : 0;
  check_.restarts = restarts;
  check_.sync_end = false;
  check_.start_edge = edge_no_;
  check_.verdict_edge = edge_no_ + kPushClk;
}

// Verdict from the state in the clock before the verdict edge. A sync rule
// acting at the verdict edge has already given T.
int Ingress::verdict(bool full_before) const {
  if (check_.sync_end) return kRejPushSync;
  if (full_before) return kRejFull;
  const int64_t lead = dist(check_.entry.idx, check_.count);
  if (lead < kMinLead) return kRejLead;
  if (lead > kMaxLead) return kRejFar;
  if (check_.had_entry && check_.entry.src == kSrcRevert) return kRejOrder;
  if (check_.has_tail && dist(check_.entry.idx, check_.tail) < kMinGap) return kRejOrder;
  return kRejNone;
}

int Ingress::host_push(int bank, uint64_t idx) {
  if (engine_busy_) {
    last_reject_ = kRejBusy;
    return kRejBusy;
  }
  SwapEntry e;
  e.bank = bank;
  e.idx = idx;
  e.src = kSrcHost;
  if (check_.busy) {
    host_wait_.push_back(e);
  } else {
    start_check(e);
  }
  return kRejNone;
}

void Ingress::engine_push(int bank, uint64_t idx, bool revert) {
  SwapEntry e;
  e.bank = bank;
  e.idx = idx;
  e.src = revert ? kSrcRevert : kSrcEngine;
  if (check_.busy || !host_wait_.empty()) {
    engine_wait_.push_back(e);
  } else {
    start_check(e);
  }
}

// FLUSHES
void Ingress::flush_host() {
  for (auto it = queue_.begin(); it != queue_.end();) {
    if (it->src == kSrcHost) {
      it = queue_.erase(it);
      events_.flushed += 1;
    } else {
      ++it;
    }
  }
}

// Revert entries and a revert push survive the flush of the engine.
void Ingress::flush_engine() {
  for (auto it = queue_.begin(); it != queue_.end();) {
    it = (it->src == kSrcEngine) ? queue_.erase(it) : it + 1;
  }
  if (check_.busy && check_.entry.src == kSrcEngine) check_.busy = false;
  for (auto it = engine_wait_.begin(); it != engine_wait_.end();) {
    it = (it->src == kSrcEngine) ? engine_wait_.erase(it) : it + 1;
  }
}

// SYNC RULE
// A host entry stays only when it could be pushed against L.
void Ingress::end_sync_check() {
  bool revert_moved = false;
  for (const SwapEntry &e : queue_) revert_moved = revert_moved || e.src == kSrcRevert;
  const int64_t host_lead = revert_moved ? kMinLead + kMinGap : kMinLead;
  std::deque<SwapEntry> kept;
  bool host_kept = false;
  uint64_t last_host = 0;
  for (SwapEntry e : queue_) {
    bool drop = false;
    if (e.src == kSrcEngine) {
      drop = true;
    } else if (e.src == kSrcRevert) {
      e.idx = sync_load_ + uint64_t(kMinLead);
    } else {
      const int64_t lead = dist(e.idx, sync_load_);
      drop = lead < host_lead || lead > kMaxLead;
    }
    if (drop) {
      events_.late += 1;
    } else {
      kept.push_back(e);
      if (e.src == kSrcHost) {
        host_kept = true;
        last_host = e.idx;
      }
    }
  }
  queue_ = kept;
  events_.revert_moved = revert_moved;
  events_.sync_check_end = true;
  sync_pending_ = false;

  // a push that started inside this check compares with the last host entry kept
  if (check_.busy && check_.in_sync) {
    check_.has_tail = host_kept;
    check_.tail = last_host;
  }
}

// A push in check when a sync moves the count at a later edge, before its
// verdict. A host push restarts once, and a second such sync ends it with
// SYNC at the next edge.
void Ingress::sync_moves_push() {
  if (!check_.busy) return;
  SwapEntry e = check_.entry;
  if (e.src == kSrcEngine) {
    check_.busy = false;
    events_.engine_cancelled = true;
    return;
  }
  if (e.src == kSrcHost && check_.restarts > 0) {
    check_.sync_end = true;
    check_.verdict_edge = edge_no_ + 1;
    return;
  }
  start_check(e, check_.restarts + 1);
  events_.push_restarted = true;
}

// EDGE
void Ingress::edge(bool beat, bool sync, bool tx_on, uint64_t sync_load, uint32_t txon_dly, IngressBeat &out) {
  ++edge_no_;
  events_ = IngressEvents{};
  out = IngressBeat{};
  if (drain_ > 0) --drain_;

  const bool sync_event = sync && !sync_prev_;
  sync_prev_ = sync;
  events_.sync_event = sync_event;
  const bool sync_pending_before = sync_pending_;

  // end of a sync check, on the entries held before this edge
  const bool full_before = queue_.size() >= std::size_t(kQueueDepth);
  if (sync_pending_ && sync_end_edge_ == edge_no_) end_sync_check();

  // push verdict, FULL from the state before the edge
  bool join = false;
  SwapEntry joining;
  if (check_.busy && check_.verdict_edge == edge_no_) {
    const int rej = verdict(full_before);
    if (check_.entry.src == kSrcHost) {
      events_.host_verdict = true;
      events_.host_ok = (rej == kRejNone);
      if (rej != kRejNone) last_reject_ = rej;
    } else {
      events_.engine_verdict = true;
      events_.engine_ok = (rej == kRejNone);
    }
    if (rej != kRejNone) {
      events_.reject = true;
      events_.reject_code = rej;
    } else {
      join = true;
      joining = check_.entry;
    }
    check_.busy = false;
  }

  // beat: indices, firing, bank tags
  bool moved = false;
  if (beat) {
    const bool applies = sync_event || sync_held_;
    moved = applies && sync_load != count_;
    const uint64_t i0 = applies ? sync_load : count_;
    out.valid = true;
    out.i0 = i0;
    out.gap = !last_edge_beat_;
    out.sync_applied = applies;
    out.sync_moved = moved;
    out.bank[0] = active_;
    out.bank[1] = active_;
    if (!moved && !sync_pending_before && !queue_.empty()) {
      const SwapEntry head = queue_.front();
      int lane = -1;
      if (head.idx == i0) {
        lane = 0;
      } else if (head.idx == i0 + 1) {
        lane = 1;
      }
      if (lane >= 0) {
        out.fire_lane = lane;
        if (lane == 0) out.bank[0] = head.bank;
        out.bank[1] = head.bank;
        queue_.pop_front();
        events_.fire = true;
        events_.fire_bank = head.bank;
        events_.fire_src = head.src;
        if (head.bank != active_) {
          active_ = head.bank;
          drain_ = kDrainClk;
        }
      }
    }
    count_ = i0 + 2;
    sync_held_ = false;

    // tx_on alignment, both samples carry the beat's tx_on
    for (int lane = 0; lane < 2; ++lane) {
      txon_hist_[samples_ % kTxonHist] = tx_on;
      out.txon[lane] = samples_ >= txon_dly ? txon_hist_[(samples_ - txon_dly) % kTxonHist] : false;
      ++samples_;
    }
  } else if (sync_event) {
    sync_held_ = true;
  }
  last_edge_beat_ = beat;

  // FLUSH accepted at the edge before, after any firing and the sync rule
  if (flush_pending_) {
    flush_host();
    flush_pending_ = false;
  }

  // an entry accepted at this edge joins behind any firing, and no flush takes it
  if (join) queue_.push_back(joining);

  // a sync that moves the count starts or restarts the sync check and the push check
  if (moved) {
    events_.sync_moved = true;
    sync_pending_ = true;
    sync_load_ = sync_load;
    sync_end_edge_ = edge_no_ + kSyncClk;
    sync_moves_push();
  }

  // a waiting push starts after the verdict, host first
  if (!check_.busy) {
    if (!host_wait_.empty()) {
      start_check(host_wait_.front());
      host_wait_.erase(host_wait_.begin());
    } else if (!engine_wait_.empty()) {
      start_check(engine_wait_.front());
      engine_wait_.erase(engine_wait_.begin());
    }
  }
}

}  // namespace tmo
