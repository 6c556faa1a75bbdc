#ifndef TMO_DATAPATH_H
#define TMO_DATAPATH_H

#include <array>
#include <cstdint>

namespace tmo {

// SIZES
constexpr int kLanes = 2;
constexpr int kOrders = 6;      // |x|^1 .. |x|^6
constexpr int kOrdersAll = 7;   // k = 0 .. 6
constexpr int kTaps = 5;
constexpr int kAligned = 35;
constexpr int kCross = 12;
constexpr int kTermsMax = 47;
constexpr int kCrossOrders = 3;
constexpr int kCrossOffsets = 4;
constexpr int kCoefSlots = 64;  // addressable terms per bank
constexpr int kCentreTap = 2;

// WIDTHS AND CONSTANTS
constexpr int kCordicIter = 9;
constexpr int kCordicFrac = 3;
constexpr int64_t kCordicGain = 39797;
constexpr int kCordicGainShift = 19;
constexpr int kPowMax = (1 << 18) - 1;  // U18
constexpr int kShiftBase = 16;
constexpr int kBasisShift = 17;
constexpr int kProductDrop = 2;  // LSBs dropped from each real product
constexpr int kIdentityShift = 16;
constexpr int kAccBits = 40;
constexpr int kAccShift = 17;
constexpr int kGainFrac = 14;
constexpr int kGainOne = 16384;
constexpr int kHeadroom[kOrdersAll] = {0, 0, 1, 1, 2, 2, 3};
constexpr int kCrossL[kCrossOffsets] = {-2, -1, 1, 2};

inline int64_t sat_signed(int64_t v, int bits, bool *sat) {
  const int64_t hi = (int64_t(1) << (bits - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (bits - 1));
  if (v > hi) {
    if (sat) *sat = true;
    return hi;
  }
  if (v < lo) {
    if (sat) *sat = true;
    return lo;
  }
  return v;
}

// floor shift for signed values, independent of the compiler's choice
inline int64_t asr(int64_t v, int n) { return v >= 0 ? (v >> n) : -((-v + (int64_t(1) << n) - 1) >> n); }

inline int64_t sext(uint64_t v, int bits) {
  const uint64_t m = uint64_t(1) << (bits - 1);
  v &= (bits == 64) ? ~uint64_t(0) : ((uint64_t(1) << bits) - 1);
  return int64_t((v ^ m) - m);
}

inline int shift_of(uint32_t shift_reg, int k) { return int((shift_reg >> (4 * (k - 1))) & 0xF); }

inline int cross_index(int k, int j) { return kAligned + 4 * (k - 1) + j; }

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

struct Coef {
  int32_t c = 0;  // real part, S18
  int32_t d = 0;  // imaginary part, S18
};

using Bank = std::array<Coef, kCoefSlots>;

// Envelope and powers of one sample
struct Envelope {
  int64_t x9 = 0;                      // CORDIC X after nine iterations
  int64_t a = 0;                       // |x| as U16
  int64_t e1 = 0;                      // A << 2
  std::array<int64_t, kOrdersAll> w{};  // W_k, index k
  std::array<int64_t, kOrdersAll> p{};  // P_k after shift and saturation
  bool sat = false;
};

// Per-beat settings sampled by the input register
struct BeatSettings {
  bool tx_en = true;
  bool bypass = false;
  uint32_t gain = kGainOne;
  uint32_t shift = 0;
  uint32_t txon_dly = 0;
};

// Everything the model knows about one sample
struct SampleTrace {
  uint64_t idx = 0;
  int bank = 0;
  Cplx x;
  Envelope env;
  std::array<Cplx, kTermsMax> basis{};
  Cplx acc;
  Cplx y;          // convolution output, LSB = two input LSBs
  bool cnv_sat = false;
  Cplx w;          // after bypass select
  Cplx o;          // after gain, rounding and saturation, before zeroing
  bool out_sat = false;
  bool txon = false;  // aligned tx_on
  bool zeroed = false;
  Cplx out;        // sample on m_axis_tx
};

int64_t cordic_x9(int64_t i, int64_t q);
Envelope envelope(int64_t i, int64_t q, uint32_t shift_reg);
int64_t basis_component(int64_t x, int64_t p);
Cplx term_product(int64_t a, int64_t b, const Coef &coef);
int64_t round_even(int64_t acc, bool *sat);
int64_t gain_round(int64_t w, uint32_t gain, bool *sat);

// Tap and envelope histories that advance once per valid sample
class Datapath {
 public:
  explicit Datapath(bool cross_en = true) : cross_en_(cross_en) { reset(); }
  void set_cross(bool cross_en) { cross_en_ = cross_en; }
  bool cross() const { return cross_en_; }
  int terms() const { return cross_en_ ? kTermsMax : kAligned; }
  void reset();

  // Runs one sample through stages 2 to 31 and advances the histories.
  void sample(SampleTrace &t, const BeatSettings &s, const Bank &bank, bool txon);

 private:
  static constexpr int kHist = 5;  // samples n .. n-4
  bool cross_en_;
  std::array<Cplx, kHist> x_hist_{};
  std::array<std::array<int64_t, kOrdersAll>, kHist> p_hist_{};
  std::array<std::array<Cplx, kOrdersAll>, kHist> b_hist_{};
};

}  // namespace tmo

#endif
