#ifndef TMO_ALN_MODEL_H
#define TMO_ALN_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

#include "tmo_cap_model.h"
#include "tmo_div_model.h"

namespace tmo {

// WINDOWS
constexpr int kCorrStart = 1024;
constexpr int kCorrLen = 2048;
constexpr int kLagMax = 256;
constexpr int kUseStart = 512;
constexpr int kUseLen = 3072;
constexpr int kWarm = 4;
constexpr int kStreamFirst = kUseStart - kWarm;  // 508
constexpr int kStreamLen = kUseLen + kWarm;      // 3076

// DELAY AND INTERPOLATION
constexpr int kDlyFrac = 12;
constexpr int64_t kDlyMax = 1052672;  // 257 samples
constexpr int64_t kDlyHalf = 2048;
constexpr int kFarTaps = 8;
constexpr int kFarOrder = 4;
constexpr int kFarFirst = -3;
constexpr int kRnBits = 23;
constexpr int kYqBits = 20;
constexpr int kGinvBits = 24;
constexpr int kGinvFrac = 18;
constexpr int kPwrShift = 11;

// C(p, i) of rtl/include/tmo_farrow_tab.vh
extern const int64_t kFarrow[kFarOrder + 1][kFarTaps];

struct AlnSettings {
  uint32_t power_floor = 10737;
  uint32_t peak_frac = 64;
  int refine = 3;
};

struct ParabolaTrace {
  int k = 0;                      // normalization shift
  std::array<int64_t, 3> sq{};    // A, B, C
  int64_t den = 0;
  bool divided = false;
  DivResult div;
  int64_t delta = 0;
};

struct AlnResult {
  int reason = 0;  // 0, or 9, 10, 11
  bool have_power = false;
  bool have_lag = false;
  bool have_delay = false;
  bool have_gain = false;
  uint64_t px = 0;    // window power, U43
  uint32_t pwr = 0;   // Px >> 11
  int lag = 0;        // coarse lag p
  uint64_t m_peak = 0;
  uint64_t px8 = 0;
  uint64_t py8 = 0;
  std::array<Cplx, 3> r_fine{};
  ParabolaTrace fine;
  int64_t delay_fine = 0;
  int refine_done = 0;
  std::array<int64_t, 4> delay_pass{};  // D after each refinement pass
  int64_t delay = 0;                     // final D
  Cplx r0;
  int gain_k = 0;
  uint64_t gain_q = 0;
  DivResult div_re;
  DivResult div_im;
  int64_t ginv_re = 0;
  int64_t ginv_im = 0;
};

// Loop gain reciprocal from the lag-0 correlation and the window power
struct GainResult {
  int k = 0;
  uint64_t q = 0;  // |Rn|^2, U48
  DivResult div_re;
  DivResult div_im;
  int64_t ginv_re = 0;
  int64_t ginv_im = 0;
  bool reject = false;
};

// Error stream for samples 508 to 3583
struct Stream {
  std::vector<Cplx> x;
  std::vector<Cplx> e0;
  int yn_sat = 0;  // saturations of yn
  int e0_sat = 0;  // saturations of e0
  int yi_sat = 0;  // saturations of the interpolator output
};

// ARITHMETIC PIECES
int64_t q8(int64_t v, int e);
int64_t parabola(const std::array<Cplx, 3> &r, ParabolaTrace *trace);
std::array<int64_t, kFarTaps> farrow_taps(int64_t mu);
// yi at sample n for delay D, with taps formed from D; *sat on saturation
Cplx interpolate(const std::array<Cplx, kCapLen> &obs, int64_t n, int64_t delay_int,
                 const std::array<int64_t, kFarTaps> &h, bool *sat);
Cplx correlate_fine(const CapData &cap, int lag, int offset);
GainResult loop_gain(const Cplx &r0, uint64_t px);

// WHOLE ALIGNMENT
AlnResult align(const CapData &cap, const AlnSettings &s);
Stream error_stream(const CapData &cap, const AlnResult &aln);

}  // namespace tmo

#endif
