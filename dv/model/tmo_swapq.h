#ifndef TMO_SWAPQ_H
#define TMO_SWAPQ_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace tmo {

// QUEUE CONSTANTS
constexpr int kQueueDepth = 4;
constexpr int64_t kMinLead = 64;
constexpr int64_t kMaxLead = int64_t(1) << 62;
constexpr int64_t kMinGap = 2;
constexpr int64_t kRevertLead = kMinLead + kMinGap;  // index of a revert push past its check count
constexpr int kDrainClk = 20;
constexpr int kPushClk = 3;
constexpr int kSyncClk = 3;
constexpr int kTxonHist = 512;  // power of two above the 258-sample line

enum Source { kSrcHost = 0, kSrcEngine = 1, kSrcRevert = 2 };
enum Reject { kRejNone = 0, kRejFull = 1, kRejLead = 2, kRejOrder = 3, kRejBusy = 4, kRejFar = 5, kRejPushSync = 6 };

// signed distance a - b modulo 2^64
inline int64_t dist(uint64_t a, uint64_t b) { return int64_t(a - b); }

struct SwapEntry {
  int bank = 0;
  uint64_t idx = 0;
  int src = kSrcHost;
};

// Push whose verdict is pending
struct PushCheck {
  bool busy = false;
  SwapEntry entry;
  uint64_t count = 0;       // running count after the start edge
  bool had_entry = false;   // queue not empty after the start edge
  bool in_sync = false;     // a sync check was running at the start edge
  bool has_tail = false;    // T exists
  uint64_t tail = 0;        // T, the entry that ORDER compares with
  int restarts = 0;         // restarts of a host push by syncs
  bool sync_end = false;    // a second restart ended the check with SYNC
  uint64_t start_edge = 0;
  uint64_t verdict_edge = 0;
};

// What the input register holds for one accepted beat
struct IngressBeat {
  bool valid = false;
  uint64_t i0 = 0;
  std::array<int, 2> bank{};
  std::array<bool, 2> txon{};  // aligned tx_on per lane
  bool gap = false;
  bool sync_applied = false;
  bool sync_moved = false;
  int fire_lane = -1;  // lane the head entry matched, or -1
};

// Events of one edge
struct IngressEvents {
  bool sync_event = false;  // rising edge of sync
  bool fire = false;
  int fire_bank = 0;
  int fire_src = kSrcHost;
  bool reject = false;
  int reject_code = kRejNone;
  int late = 0;  // entries dropped by a sync check
  bool sync_check_end = false;
  bool revert_moved = false;
  int flushed = 0;  // host entries removed by FLUSH
  bool sync_moved = false;
  bool host_verdict = false;
  bool host_ok = false;
  bool engine_verdict = false;
  bool engine_ok = false;
  bool engine_cancelled = false;
  bool push_restarted = false;
};

class Ingress {
 public:
  Ingress() { reset(); }
  void reset();

  // One clock edge. sync_load is the value a sync applied at this edge loads,
  // txon_dly the beat's delay.
  void edge(bool beat, bool sync, bool tx_on, uint64_t sync_load, uint32_t txon_dly, IngressBeat &out);

  // Requests accepted at the current edge, after edge()
  int host_push(int bank, uint64_t idx);  // kRejBusy when refused at once
  void engine_push(int bank, uint64_t idx, bool revert);  // idx is not used for a revert
  void request_flush_host() { flush_pending_ = true; }  // removal at the next edge
  void flush_host();
  void flush_engine();
  void set_engine_busy(bool busy) { engine_busy_ = busy; }

  // STATE
  uint64_t count() const { return count_; }
  int active_bank() const { return active_; }
  bool draining() const { return drain_ > 0; }
  int drain_clocks() const { return drain_; }
  std::array<bool, 2> locks() const;
  const std::deque<SwapEntry> &queue() const { return queue_; }
  int entries() const { return int(queue_.size()); }
  int engine_entries() const;
  bool push_busy() const { return check_.busy; }
  const PushCheck &check() const { return check_; }
  bool sync_busy() const { return sync_pending_; }
  uint64_t sync_end_edge() const { return sync_end_edge_; }
  bool sync_held() const { return sync_held_; }
  bool flush_pending() const { return flush_pending_; }
  int last_reject() const { return last_reject_; }
  const IngressEvents &events() const { return events_; }
  uint64_t edges() const { return edge_no_; }

 private:
  void start_check(const SwapEntry &e, int restarts = 0);
  int verdict(bool full_before) const;
  void end_sync_check();
  void sync_moves_push();

  uint64_t edge_no_ = 0;
  uint64_t count_ = 0;
  bool sync_prev_ = false;
  bool sync_held_ = false;
  bool last_edge_beat_ = false;
  int active_ = 0;
  int drain_ = 0;
  std::deque<SwapEntry> queue_;
  PushCheck check_;
  std::vector<SwapEntry> host_wait_;
  std::vector<SwapEntry> engine_wait_;
  bool engine_busy_ = false;
  bool flush_pending_ = false;
  bool sync_pending_ = false;
  uint64_t sync_load_ = 0;
  uint64_t sync_end_edge_ = 0;
  int last_reject_ = kRejNone;
  IngressEvents events_;
  uint64_t samples_ = 0;
  std::array<bool, kTxonHist> txon_hist_{};
};

}  // namespace tmo

#endif
