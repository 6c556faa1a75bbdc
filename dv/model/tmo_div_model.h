#ifndef TMO_DIV_MODEL_H
#define TMO_DIV_MODEL_H

#include <cstdint>

namespace tmo {

using i128 = __int128;
using u128 = unsigned __int128;

// DIVIDER
constexpr int kDivNumBits = 96;
constexpr int kDivDenBits = 48;
constexpr int kDivQuoBits = 48;
constexpr int kDivClk = 98;  // start to result, two clocks per quotient bit
constexpr uint64_t kDivQuoMax = (uint64_t(1) << kDivQuoBits) - 1;

struct DivResult {
  uint64_t quo = 0;
  bool sat = false;
};

// Q = floor(N / D), or all ones with sat on a zero divisor or a quotient of 2^48 or more
DivResult divide(u128 num, uint64_t den);

// FIXED-POINT HELPERS
inline i128 pow2(int n) { return i128(1) << n; }

// floor shift, exact for any sign
inline i128 asr128(i128 v, int n) { return v >= 0 ? (v >> n) : ~((~v) >> n); }

// rnd_s(v, s): round half up for s > 0, left shift for s <= 0
inline i128 rnd_s(i128 v, int s) {
  if (s > 0) return asr128(v + pow2(s - 1), s);
  return v * pow2(-s);
}

inline i128 sat_bits(i128 v, int bits, bool *sat) {
  const i128 hi = pow2(bits - 1) - 1;
  const i128 lo = -pow2(bits - 1);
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

inline bool fits(i128 v, int bits) { return v >= -pow2(bits - 1) && v <= pow2(bits - 1) - 1; }

// position of the leading one of a non-negative value, -1 for zero
inline int msb(u128 v) {
  int p = -1;
  while (v != 0) {
    v >>= 1;
    ++p;
  }
  return p;
}

// one's-complement magnitude, as lead() of the adaptation notes uses it
inline u128 ones_mag(i128 v) { return v >= 0 ? u128(v) : u128(~v); }

inline int lead1(i128 a) { return msb(ones_mag(a)); }
inline int lead2(i128 a, i128 b) { return msb(ones_mag(a) | ones_mag(b)); }

inline int sign_of(i128 v) { return v > 0 ? 1 : (v < 0 ? -1 : 0); }
inline i128 abs128(i128 v) { return v < 0 ? -v : v; }

}  // namespace tmo

#endif
