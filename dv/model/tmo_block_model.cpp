#include "tmo_block_model.h"

#include <algorithm>

namespace tmo {

namespace {

constexpr int kSatBfg = 0;
constexpr int kSatCnv = 1;
constexpr int kSatOut = 2;

// clocks from the accept edge to the edge that counts a lane
constexpr int kSatLanding[3] = {16, 27, 31};
constexpr int kEventsAhead = 40;

int64_t lane_i(uint64_t data, int lane) { return sext(data >> (32 * lane), 16); }
int64_t lane_q(uint64_t data, int lane) { return sext(data >> (32 * lane + 16), 16); }

uint64_t pack(const Cplx &c, int lane) {
  const uint64_t word = (uint64_t(uint16_t(c.im)) << 16) | uint64_t(uint16_t(c.re));
  return word << (32 * lane);
}

}  // namespace

void BlockModel::init(bool cross_en, bool adp_en) {
  cross_en_ = cross_en;
  adp_en_ = adp_en;
  datapath_.set_cross(cross_en);
  adp_.init(cross_en);
  reset();
}

void BlockModel::reset() {
  edge_no_ = 0;
  regs_ = Regs{};
  regs_before_ = regs_;
  sync_load_prev_ = 0;
  status_ = 0;
  events_edge_ = 0;
  status_edge_ = 0;
  swap_edge_ = 0;
  sat_edge_.fill(0);
  for (uint32_t &c : sat_count_) c = 0;
  count_hi_ = 0;
  for (Bank &b : banks_) b.fill(Coef{});
  lock_before_ = {true, false};
  wrote_now_ = false;
  for (auto &b : coef_write_edge_) b.fill(0);
  ingress_.reset();
  datapath_.reset();
  pipe_.assign(kLatency - 1, BeatTrace{});
  events_ahead_.assign(kEventsAhead, Pending{});
  accepted_ = BeatTrace{};
  presented_ = BeatTrace{};
  push_verdict_ = false;
  push_resp_ = kRespOkay;
  adp_busy_before_ = false;
  const bool follow = adp_.follow();
  adp_.reset();
  adp_.set_follow(follow);
}

// EDGE
void BlockModel::edge(bool tx_valid, uint64_t tx_data, bool sync, bool tx_on, bool obs_valid, uint64_t obs_data) {
  ++edge_no_;
  events_edge_ = 0;
  wrote_now_ = false;
  push_verdict_ = false;
  lock_before_ = ingress_.locks();
  regs_before_ = regs_;
  if (adp_on()) {
    adp_busy_before_ = adp_.busy();
    ingress_.set_engine_busy(adp_busy_before_);
  }

  // settings of a beat at this edge
  const uint64_t sync_load = sync_load_prev_;
  sync_load_prev_ = regs_.sync_load;
  BeatSettings s;
  s.tx_en = (regs_.ctrl & 1u) != 0;
  s.bypass = (regs_.ctrl & 2u) != 0;
  s.gain = regs_.out_gain;
  s.shift = regs_.shift;
  s.txon_dly = regs_.txon_dly;

  // ingress
  const uint32_t swap_before = swap_status();
  IngressBeat ib;
  ingress_.edge(tx_valid, sync, tx_on, sync_load, s.txon_dly, ib);
  const IngressEvents &ev = ingress_.events();
  const bool queue_event = ev.fire || ev.reject || ev.late > 0 || ev.sync_moved || ev.sync_check_end ||
                           ev.host_verdict || ev.engine_verdict || ev.engine_cancelled || ev.push_restarted ||
                           ev.flushed > 0;
  if (queue_event || swap_status() != swap_before) swap_edge_ = edge_no_;
  if (ev.fire) raise(kStSwapFired);
  if (ev.reject) raise(kStSwapRejected);
  if (ev.late > 0) raise(kStSwapLate);
  if (ev.sync_moved) raise(kStSyncMoved);
  if (ev.host_verdict) {
    push_verdict_ = true;
    push_resp_ = ev.host_ok ? kRespOkay : kRespSlverr;
  }

  // datapath of both lanes
  accepted_ = BeatTrace{};
  if (ib.valid) {
    accepted_.valid = true;
    accepted_.accept_edge = edge_no_;
    accepted_.in = ib;
    accepted_.settings = s;
    uint64_t data = 0;
    uint32_t sat_lanes[3] = {0, 0, 0};
    for (int lane = 0; lane < kLanes; ++lane) {
      SampleTrace &t = accepted_.lane[lane];
      t.idx = ib.i0 + uint64_t(lane);
      t.bank = ib.bank[lane];
      t.x.re = lane_i(tx_data, lane);
      t.x.im = lane_q(tx_data, lane);
      datapath_.sample(t, s, banks_[t.bank], ib.txon[lane]);
      data |= pack(t.out, lane);
      sat_lanes[kSatBfg] += t.env.sat;
      sat_lanes[kSatCnv] += t.cnv_sat;
      sat_lanes[kSatOut] += t.out_sat;
    }
    accepted_.data = data;
    for (int c = 0; c < 3; ++c) events_ahead_[kSatLanding[c]].sat[c] += sat_lanes[c];
  }

  // saturation events that reach the counters at this edge
  const Pending now = events_ahead_.front();
  events_ahead_.pop_front();
  events_ahead_.push_back(Pending{});
  for (int c = 0; c < 3; ++c) {
    if (now.sat[c] == 0) continue;
    sat_count_[c] = uint32_t(std::min<uint64_t>(uint64_t(sat_count_[c]) + now.sat[c], 0xFFFFFFFFull));
    sat_edge_[c] = edge_no_;
    raise(kStSatBfg + c);
  }

  if (adp_on()) adp_edge(obs_valid, obs_data, tx_data);

  // output register
  pipe_.push_back(accepted_);
  presented_ = pipe_.front();
  pipe_.pop_front();
}

// ADAPTATION SIDE
void BlockModel::adp_edge(bool obs_valid, uint64_t obs_data, uint64_t tx_data) {
  AdpEdge in;
  in.edge = edge_no_;
  if (accepted_.valid) {
    const IngressBeat &ib = accepted_.in;
    in.beat.valid = true;
    in.beat.i0 = ib.i0;
    in.beat.data = tx_data;
    in.beat.bank = ib.bank;
    in.beat.byp = {accepted_.settings.bypass, accepted_.settings.bypass};
    in.beat.txon = ib.txon;
    in.beat.txen = accepted_.settings.tx_en;
    in.beat.gap = ib.gap;
    in.beat.sync = ib.sync_moved;
    in.beat.shift = accepted_.settings.shift;
  }
  in.obs_valid = obs_valid;
  in.obs_data = obs_data;
  const uint32_t swap_before = swap_status();
  std::vector<CoefWrite> writes;
  adp_.edge(in, ingress_, banks_, &writes);
  apply_engine_writes(writes);
  if (swap_status() != swap_before) swap_edge_ = edge_no_;
}

void BlockModel::apply_engine_writes(const std::vector<CoefWrite> &writes) {
  for (const CoefWrite &w : writes) {
    banks_[w.bank][w.term].c = w.re;
    banks_[w.bank][w.term].d = w.im;
    coef_write_edge_[w.bank][2 * w.term] = edge_no_;
    coef_write_edge_[w.bank][2 * w.term + 1] = edge_no_;
  }
  const uint32_t ev = adp_.events();
  for (int b = 0; b < 5; ++b) {
    if (ev & (1u << b)) raise(kStAdpDone + b);
  }
}

int BlockModel::adp_step(int which) {
  if (!adp_on()) return -1;
  const uint32_t swap_before = swap_status();
  std::vector<CoefWrite> writes;
  const int r = adp_.step(which, ingress_, banks_, &writes);
  apply_engine_writes(writes);
  if (swap_status() != swap_before) swap_edge_ = edge_no_;
  return r;
}

bool BlockModel::out(uint64_t *data) const {
  if (data) *data = presented_.valid ? presented_.data : 0;
  return presented_.valid;
}

bool BlockModel::push_resp(int *resp) const {
  if (push_verdict_ && resp) *resp = push_resp_;
  return push_verdict_;
}

// REGISTERS
uint32_t BlockModel::merge(uint32_t old, uint32_t data, uint32_t wstrb, uint32_t mask) {
  uint32_t bytes = 0;
  for (int b = 0; b < 4; ++b) {
    if (wstrb & (1u << b)) bytes |= 0xFFu << (8 * b);
  }
  return ((old & ~bytes) | (data & bytes)) & mask;
}

uint32_t BlockModel::swap_status() const {
  const std::array<bool, 2> lock = ingress_.locks();
  uint32_t v = 0;
  v |= uint32_t(ingress_.entries()) & 0x7u;
  v |= uint32_t(ingress_.active_bank()) << 4;
  v |= uint32_t(lock[0]) << 5;
  v |= uint32_t(lock[1]) << 6;
  v |= uint32_t(ingress_.draining()) << 7;
  v |= uint32_t(ingress_.push_busy()) << 8;
  v |= uint32_t(ingress_.sync_busy()) << 9;
  v |= (uint32_t(ingress_.last_reject()) & 0x7u) << 10;
  v |= (uint32_t(ingress_.engine_entries()) & 0x7u) << 13;
  return v;
}

void BlockModel::set_coef(int bank, int term, int32_t re, int32_t im) {
  if (term >= terms()) return;
  banks_[bank][term].c = int32_t(sext(uint32_t(re), 18));
  banks_[bank][term].d = int32_t(sext(uint32_t(im), 18));
}

uint32_t BlockModel::read_value(uint32_t addr, const Regs &r, int *exact) {
  *exact = 1;
  if (addr >= kRegCoefBase && addr < kRegCoefEnd) {
    const uint32_t off = addr - kRegCoefBase;
    const int bank = int(off / kCoefBankStride);
    const int term = int((off % kCoefBankStride) / 8);
    const int im = int((off >> 2) & 1);
    if (term >= terms()) return 0;
    const uint64_t wrote = coef_write_edge_[bank][2 * term + im];
    if (wrote != 0 && edge_no_ == wrote + 1) *exact = 0;  // the bank takes up to two clocks
    if (adp_on() && adp_.busy() && !adp_.follow()) *exact = 0;  // engine writes on nominal clocks
    const int32_t v = im ? banks_[bank][term].d : banks_[bank][term].c;
    return uint32_t(v);
  }
  switch (addr) {
    case kRegId:
      return kIdValue;
    case kRegFeatures:
      return uint32_t(cross_en_) | (uint32_t(adp_on()) << 1) | (uint32_t(terms()) << 8) |
             (uint32_t(kLatency) << 16);
    case kRegCtrl:
      return r.ctrl;
    case kRegStatus:
      if (recent(status_edge_)) *exact = 0;
      if (adp_on() && !adp_.status_exact()) *exact = 0;
      return status_;
    case kRegIrqEn:
      return r.irq_en;
    case kRegTxonDly:
      return r.txon_dly;
    case kRegOutGain:
      return r.out_gain;
    case kRegShift:
      return r.shift;
    case kRegSyncLoadLo:
      return uint32_t(r.sync_load);
    case kRegSyncLoadHi:
      return uint32_t(r.sync_load >> 32);
    case kRegCountLo:
      return uint32_t(ingress_.count());
    case kRegCountHi:
      return count_hi_;
    case kRegSatBfg:
    case kRegSatCnv:
    case kRegSatOut:
      if (recent(sat_edge_[(addr - kRegSatBfg) / 4])) *exact = 0;
      return sat_count_[(addr - kRegSatBfg) / 4];
    case kRegSwapIdxLo:
      return uint32_t(r.swap_idx);
    case kRegSwapIdxHi:
      return uint32_t(r.swap_idx >> 32);
    case kRegSwapStatus:
      if (recent(swap_edge_)) *exact = 0;
      return swap_status();
    default:
      if (adp_on() && addr >= kRegAdpBase && addr < kRegAdpEnd) return adp_.window_read(addr - kRegAdpBase, exact);
      return 0;
  }
}

int BlockModel::write(uint32_t addr, uint32_t data, uint32_t wstrb) {
  addr &= 0xFFCu;
  int unused = 0;
  wrote_now_ = true;
  wrote_addr_ = addr;
  wrote_old_ = read_value(addr, regs_, &unused);

  // coefficients, refused on a bank locked in the clock before the edge
  if (addr >= kRegCoefBase && addr < kRegCoefEnd) {
    const uint32_t off = addr - kRegCoefBase;
    const int bank = int(off / kCoefBankStride);
    const int term = int((off % kCoefBankStride) / 8);
    const int im = int((off >> 2) & 1);
    if (term >= terms()) return kRespOkay;
    if (lock_before_[bank] || adp_busy_before_) {
      raise(kStCoefRefused);
      return kRespSlverr;
    }
    const int32_t v = int32_t(sext(data, 18));
    if (im) {
      banks_[bank][term].d = v;
    } else {
      banks_[bank][term].c = v;
    }
    coef_write_edge_[bank][2 * term + im] = edge_no_;
    return kRespOkay;
  }

  switch (addr) {
    case kRegCtrl:
      regs_.ctrl = merge(regs_.ctrl, data, wstrb, 0x3u);
      break;
    case kRegStatus:
      status_ &= ~(merge(0, data, wstrb, kStatusMask) & ~events_edge_);
      break;
    case kRegIrqEn:
      regs_.irq_en = merge(regs_.irq_en, data, wstrb, kStatusMask);
      break;
    case kRegTxonDly:
      regs_.txon_dly = merge(regs_.txon_dly, data, wstrb, 0xFFu);
      break;
    case kRegOutGain:
      regs_.out_gain = merge(regs_.out_gain, data, wstrb, 0xFFFFu);
      if (adp_on()) adp_.gain_written();
      break;
    case kRegShift:
      regs_.shift = merge(regs_.shift, data, wstrb, 0xFFFFFFu);
      break;
    case kRegSyncLoadLo:
      regs_.sync_load = (regs_.sync_load & ~0xFFFFFFFFull) | merge(uint32_t(regs_.sync_load), data, wstrb, ~0u);
      break;
    case kRegSyncLoadHi:
      regs_.sync_load = (regs_.sync_load & 0xFFFFFFFFull) |
                        (uint64_t(merge(uint32_t(regs_.sync_load >> 32), data, wstrb, ~0u)) << 32);
      break;
    case kRegSatBfg:
    case kRegSatCnv:
    case kRegSatOut:
      sat_count_[(addr - kRegSatBfg) / 4] = 0;
      break;
    case kRegSwapIdxLo:
      regs_.swap_idx = (regs_.swap_idx & ~0xFFFFFFFFull) | merge(uint32_t(regs_.swap_idx), data, wstrb, ~0u);
      break;
    case kRegSwapIdxHi:
      regs_.swap_idx = (regs_.swap_idx & 0xFFFFFFFFull) |
                       (uint64_t(merge(uint32_t(regs_.swap_idx >> 32), data, wstrb, ~0u)) << 32);
      break;
    case kRegSwapPush:
      swap_edge_ = edge_no_;
      if (ingress_.host_push(int(data & 1u), regs_.swap_idx) == kRejBusy) {
        raise(kStSwapRejected);
        return kRespSlverr;
      }
      return kRespVerdict;
    case kRegSwapCtrl:
      if (data & 1u) {
        ingress_.request_flush_host();
        swap_edge_ = edge_no_;
      }
      break;
    default:
      if (adp_on() && addr >= kRegAdpBase && addr < kRegAdpEnd) {
        const int resp = adp_.window_write(addr - kRegAdpBase, data, ingress_);
        if (resp != kRespOkay) return resp;
      }
      break;
  }
  return kRespOkay;
}

uint32_t BlockModel::read(uint32_t addr, int *resp, int *exact) {
  addr &= 0xFFCu;
  int ex = 1;
  uint32_t v;
  if (wrote_now_ && wrote_addr_ == addr) {
    read_value(addr, regs_before_, &ex);
    v = wrote_old_;
  } else {
    v = read_value(addr, regs_, &ex);
  }
  if (addr == kRegCountLo) count_hi_ = uint32_t(ingress_.count() >> 32);
  if (resp) *resp = kRespOkay;
  if (exact) *exact = ex;
  return v;
}

}  // namespace tmo
