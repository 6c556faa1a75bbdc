#ifndef TMO_BLOCK_MODEL_H
#define TMO_BLOCK_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "tmo_adp_model.h"
#include "tmo_datapath.h"
#include "tmo_swapq.h"

namespace tmo {

// REGISTER OFFSETS
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegFeatures = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegStatus = 0x00C;
constexpr uint32_t kRegIrqEn = 0x010;
constexpr uint32_t kRegTxonDly = 0x014;
constexpr uint32_t kRegOutGain = 0x018;
constexpr uint32_t kRegShift = 0x01C;
constexpr uint32_t kRegSyncLoadLo = 0x020;
constexpr uint32_t kRegSyncLoadHi = 0x024;
constexpr uint32_t kRegCountLo = 0x028;
constexpr uint32_t kRegCountHi = 0x02C;
constexpr uint32_t kRegSatBfg = 0x030;
constexpr uint32_t kRegSatCnv = 0x034;
constexpr uint32_t kRegSatOut = 0x038;
constexpr uint32_t kRegSwapIdxLo = 0x040;
constexpr uint32_t kRegSwapIdxHi = 0x044;
constexpr uint32_t kRegSwapPush = 0x048;
constexpr uint32_t kRegSwapCtrl = 0x04C;
constexpr uint32_t kRegSwapStatus = 0x050;
constexpr uint32_t kRegAdpBase = 0x100;
constexpr uint32_t kRegAdpEnd = 0x200;
constexpr uint32_t kRegCoefBase = 0x400;
constexpr uint32_t kRegCoefEnd = 0x800;
constexpr uint32_t kCoefBankStride = 0x200;
constexpr uint32_t kIdValue = 0x544D4F01;

// STATUS BITS
enum StatusBit {
  kStSwapFired = 0,
  kStSwapRejected = 1,
  kStSwapLate = 2,
  kStCoefRefused = 3,
  kStSatBfg = 4,
  kStSatCnv = 5,
  kStSatOut = 6,
  kStSyncMoved = 7,
  kStAdpDone = 8,
  kStAdpRefused = 9,
  kStAdpHalted = 10,
  kStBlkRejected = 11,
  kStCapError = 12,
};
constexpr uint32_t kStatusMask = 0x1FFF;

// RESPONSES
constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;
constexpr int kRespVerdict = -1;

constexpr int kLatency = 32;
constexpr uint64_t kEventSlack = 3;

// Beat as it leaves the block, with the trace of both samples
struct BeatTrace {
  bool valid = false;
  uint64_t accept_edge = 0;
  IngressBeat in;
  BeatSettings settings;
  std::array<SampleTrace, kLanes> lane;
  uint64_t data = 0;  // m_axis_tx_tdata
};

class BlockModel {
 public:
  BlockModel() { init(true, true); }
  void init(bool cross_en, bool adp_en);
  void reset();

  // ADAPTATION SIDE, modelled once the build has it (ADP_EN and set_adp_built)
  void set_adp_built(bool built) { adp_built_ = built; }
  void set_adp_follow(bool follow) { adp_.set_follow(follow); }
  int adp_step(int which);
  bool adp_on() const { return adp_en_ && adp_built_; }
  const AdpModel &adp() const { return adp_; }
  AdpModel &adp() { return adp_; }

  // PER EDGE, in this order
  void edge(bool tx_valid, uint64_t tx_data, bool sync, bool tx_on, bool obs_valid, uint64_t obs_data);
  int write(uint32_t addr, uint32_t data, uint32_t wstrb);
  uint32_t read(uint32_t addr, int *resp, int *exact);
  bool out(uint64_t *data) const;
  bool push_resp(int *resp) const;
  bool irq() const { return (status_ & regs_.irq_en & kStatusMask) != 0; }

  // DIRECT ACCESS
  void set_coef(int bank, int term, int32_t re, int32_t im);
  Coef coef(int bank, int term) const { return banks_[bank][term]; }
  const Bank &bank(int b) const { return banks_[b]; }
  uint32_t status() const { return status_; }
  uint32_t sat_count(int which) const { return sat_count_[which]; }
  uint32_t swap_status() const;
  uint64_t count() const { return ingress_.count(); }
  const Ingress &ingress() const { return ingress_; }
  Ingress &ingress() { return ingress_; }
  bool cross() const { return cross_en_; }
  int terms() const { return cross_en_ ? kTermsMax : kAligned; }
  uint64_t edges() const { return edge_no_; }

  // Beat accepted at the current edge, and the beat presented after it
  const BeatTrace &accepted() const { return accepted_; }
  const BeatTrace &presented() const { return presented_; }

 private:
  struct Regs {
    uint32_t ctrl = 1;
    uint32_t irq_en = 0;
    uint32_t txon_dly = 0;
    uint32_t out_gain = kGainOne;
    uint32_t shift = 0;
    uint64_t sync_load = 0;
    uint64_t swap_idx = 0;
  };

  struct Pending {
    uint32_t sat[3] = {0, 0, 0};
  };

  static uint32_t merge(uint32_t old, uint32_t data, uint32_t wstrb, uint32_t mask);
  uint32_t read_value(uint32_t addr, const Regs &r, int *exact);
  void raise(int bit) {
    if (!(status_ & (1u << bit))) status_edge_ = edge_no_;
    status_ |= 1u << bit;
    events_edge_ |= 1u << bit;
  }

  // An event may reach STATUS, SWAP_STATUS or a counter up to kEventSlack - 1
  // clocks after the model's edge, so reads that close to it are not compared.
  bool recent(uint64_t edge) const { return edge != 0 && edge_no_ - edge < kEventSlack; }

  void adp_edge(bool obs_valid, uint64_t obs_data, uint64_t tx_data);
  void apply_engine_writes(const std::vector<CoefWrite> &writes);

  bool cross_en_ = true;
  bool adp_en_ = true;
  bool adp_built_ = false;
  bool adp_busy_before_ = false;  // adp_busy in the clock before the current edge
  AdpModel adp_;
  uint64_t edge_no_ = 0;
  Regs regs_;
  Regs regs_before_;  // values before the writes of the current edge
  uint64_t sync_load_prev_ = 0;
  uint32_t status_ = 0;
  uint32_t events_edge_ = 0;
  uint64_t status_edge_ = 0;           // last edge at which an event set a STATUS bit
  uint64_t swap_edge_ = 0;             // last edge at which SWAP_STATUS had an event
  std::array<uint64_t, 3> sat_edge_{};  // last edge at which each counter advanced
  uint32_t sat_count_[3] = {0, 0, 0};
  uint32_t count_hi_ = 0;
  std::array<Bank, 2> banks_{};
  std::array<bool, 2> lock_before_{};

  // last write, for a read of the same address at the same edge
  bool wrote_now_ = false;
  uint32_t wrote_addr_ = 0;
  uint32_t wrote_old_ = 0;
  std::array<std::array<uint64_t, 2 * kCoefSlots>, 2> coef_write_edge_{};

  Ingress ingress_;
  Datapath datapath_;
  std::deque<BeatTrace> pipe_;
  std::deque<Pending> events_ahead_;
  BeatTrace accepted_;
  BeatTrace presented_;
  bool push_verdict_ = false;
  int push_resp_ = kRespOkay;
};

}  // namespace tmo

// Instance behind the C interface
tmo::BlockModel &tmo_model_instance();

#endif
