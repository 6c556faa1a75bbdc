#ifndef TMO_CAP_MODEL_H
#define TMO_CAP_MODEL_H

#include <array>
#include <cstdint>

#include "tmo_datapath.h"

namespace tmo {

// CAPTURE CONSTANTS
constexpr int kCapLen = 4096;
constexpr int kObsEdges = 32;
constexpr int kC8Msb = 6;

// REJECTION REASONS
enum AdpReason {
  kRejNoneAdp = 0,
  kRejTxon = 1,
  kRejBypass = 2,
  kRejBank = 3,
  kRejTxGap = 4,
  kRejObsGap = 5,
  kRejSync = 6,
  kRejGainWr = 7,
  kRejShift = 8,
  kRejPower = 9,
  kRejPeak = 10,
  kRejGain = 11,
  kRejWhiten = 12,
};
constexpr int kAdpReasons = 12;

// Stage-1 beat as tmo_cap sees it
struct StageBeat {
  bool valid = false;
  uint64_t i0 = 0;
  uint64_t data = 0;
  std::array<int, 2> bank{};
  std::array<bool, 2> byp{};
  std::array<bool, 2> txon{};
  bool txen = true;
  bool gap = false;
  bool sync = false;  // a sync that moved the count came with this beat
  uint32_t shift = 0;
};

// One captured block
struct CapData {
  uint64_t start = 0;
  uint64_t start_edge = 0;  // accept edge t of the beat that carries S
  int start_lane = 0;
  int bank = 0;             // bank tag of sample S
  uint32_t shift = 0;       // SHIFT of the start beat
  int ref_exp = 0;          // e_x
  int obs_exp = 0;          // e_y
  std::array<Cplx, kCapLen> ref{};
  std::array<Cplx, kCapLen> obs{};
  std::array<uint64_t, kCapLen> ref_word{};  // 39-bit RAM word with the tags
};

class Capture {
 public:
  enum Outcome { kNone = 0, kDone = 1, kReject = 2 };

  Capture() { reset(); }
  void reset();

  // Arm pulse in the clock before the current edge. Returns false (CAP_ERROR)
  // when S is behind C, the count in the clock of the pulse. Nothing is armed
  // then, so a sync seen while the start is compared does not count.
  bool arm(uint64_t start, uint64_t count_at_pulse);
  void disarm();

  // One clock: the stage-1 beat of that clock, the observation beat accepted
  // at the edge that opened it, and csr_gain_wr. Returns the outcome.
  Outcome clock(uint64_t edge, const StageBeat &beat, bool obs_valid, uint64_t obs_data, bool gain_wr);

  bool armed() const { return armed_; }
  bool running() const { return running_; }
  int reason() const { return reason_; }
  const CapData &data() const { return data_; }

 private:
  void take_reference(const StageBeat &beat, int first_lane, int *code);
  static void note(int *code, int reason) {
    if (*code == 0 || reason < *code) *code = reason;
  }

  bool armed_ = false;
  bool running_ = false;
  uint64_t start_ = 0;
  int reason_ = 0;
  int ref_count_ = 0;
  int obs_count_ = 0;
  uint64_t ref_last_edge_ = 0;  // edge of the beat that carries S + 4095
  uint64_t ref_lead_ = 0;       // OR of one's-complement magnitudes
  uint64_t obs_lead_ = 0;
  CapData data_;
};

// 8-bit normalization shift of a stream from its lead
inline int c8_shift(uint64_t or_mag) {
  int p = -1;
  while (or_mag != 0) {
    or_mag >>= 1;
    ++p;
  }
  return p > kC8Msb ? p - kC8Msb : 0;
}

}  // namespace tmo

#endif
