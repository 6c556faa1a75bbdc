#include "tmo_cap_model.h"

#include "tmo_swapq.h"

namespace tmo {

namespace {

constexpr int kWordTxon = 32;
constexpr int kWordByp = 33;
constexpr int kWordBank = 34;
constexpr int kWordTxen = 35;
constexpr int kWordGap = 36;

int64_t lane_re(uint64_t data, int lane) { return sext(data >> (32 * lane), 16); }
int64_t lane_im(uint64_t data, int lane) { return sext(data >> (32 * lane + 16), 16); }

uint64_t mag16(int64_t v) { return uint64_t(v >= 0 ? v : ~v) & 0xFFFFu; }

}  // namespace

void Capture::reset() {
  armed_ = false;
  running_ = false;
  start_ = 0;
  reason_ = 0;
  ref_count_ = 0;
  obs_count_ = 0;
  ref_last_edge_ = 0;
  ref_lead_ = 0;
  obs_lead_ = 0;
  data_ = CapData{};
}

bool Capture::arm(uint64_t start, uint64_t count_at_pulse) {
  disarm();
  if (dist(start, count_at_pulse) < 0) return false;
  armed_ = true;
  start_ = start;
  return true;
}

void Capture::disarm() {
  armed_ = false;
  running_ = false;
}

void Capture::take_reference(const StageBeat &beat, int first_lane, int *code) {
  for (int lane = first_lane; lane < 2 && ref_count_ < kCapLen; ++lane) {
    if (!beat.txon[lane] || !beat.txen) note(code, kRejTxon);
    if (beat.byp[lane]) note(code, kRejBypass);
    if (beat.bank[lane] != data_.bank) note(code, kRejBank);
    Cplx x;
    x.re = lane_re(beat.data, lane);
    x.im = lane_im(beat.data, lane);
    uint64_t word = (beat.data >> (32 * lane)) & 0xFFFFFFFFull;
    word |= uint64_t(beat.txon[lane]) << kWordTxon;
    word |= uint64_t(beat.byp[lane]) << kWordByp;
    word |= uint64_t(beat.bank[lane] & 1) << kWordBank;
    word |= uint64_t(beat.txen) << kWordTxen;
    word |= uint64_t(beat.gap) << kWordGap;
    data_.ref[ref_count_] = x;
    data_.ref_word[ref_count_] = word;
    ref_lead_ |= mag16(x.re) | mag16(x.im);
    ++ref_count_;
  }
}

Capture::Outcome Capture::clock(uint64_t edge, const StageBeat &beat, bool obs_valid, uint64_t obs_data,
                                bool gain_wr) {
  if (!armed_ && !running_) return kNone;
  int code = 0;

  // WAIT FOR S
  if (armed_) {
    if (!beat.valid) return kNone;
    int lane = -1;
    if (beat.i0 == start_) {
      lane = 0;
    } else if (beat.i0 == start_ - 1) {
      lane = 1;
    }
    if (lane < 0) {
      if (!beat.sync) return kNone;
      armed_ = false;
      reason_ = kRejSync;
      return kReject;
    }

    armed_ = false;
    running_ = true;
    data_ = CapData{};
    data_.start = start_;
    data_.start_edge = edge;
    data_.start_lane = lane;
    data_.bank = beat.bank[lane];
    data_.shift = beat.shift;
    ref_count_ = 0;
    obs_count_ = 0;
    ref_last_edge_ = 0;
    ref_lead_ = 0;
    obs_lead_ = 0;
    take_reference(beat, lane, &code);
    if (beat.sync) note(&code, kRejSync);
    if (gain_wr) note(&code, kRejGainWr);
    if (code != 0) {
      running_ = false;
      reason_ = code;
      return kReject;
    }
    return kNone;
  }

  // REFERENCE, up to the beat that carries S + 4095
  if (beat.valid) {
    if (ref_count_ < kCapLen) {
      if (beat.sync) note(&code, kRejSync);
      if (beat.gap) note(&code, kRejTxGap);
      if (beat.shift != data_.shift) note(&code, kRejShift);
      take_reference(beat, 0, &code);
      if (ref_count_ == kCapLen) ref_last_edge_ = edge;
    }
  }
  if (gain_wr && (ref_count_ < kCapLen || edge <= ref_last_edge_ + kObsEdges)) note(&code, kRejGainWr);

  // OBSERVATION, one beat at every edge from t + 32
  if (edge >= data_.start_edge + kObsEdges && obs_count_ < kCapLen) {
    if (!obs_valid) {
      note(&code, kRejObsGap);
    } else {
      const int first = (edge == data_.start_edge + kObsEdges) ? data_.start_lane : 0;
      for (int lane = first; lane < 2 && obs_count_ < kCapLen; ++lane) {
        Cplx y;
        y.re = lane_re(obs_data, lane);
        y.im = lane_im(obs_data, lane);
        data_.obs[obs_count_] = y;
        obs_lead_ |= mag16(y.re) | mag16(y.im);
        ++obs_count_;
      }
    }
  }

  if (code != 0) {
    running_ = false;
    reason_ = code;
    return kReject;
  }
  if (ref_count_ == kCapLen && obs_count_ == kCapLen) {
    running_ = false;
    data_.ref_exp = c8_shift(ref_lead_);
    data_.obs_exp = c8_shift(obs_lead_);
    return kDone;
  }
  return kNone;
}

}  // namespace tmo
