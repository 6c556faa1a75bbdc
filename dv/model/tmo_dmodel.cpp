#include "tmo_dmodel.h"

#include <cmath>

namespace tmo {

void DModel::reset() {
  x_hist_.fill(cdouble(0.0, 0.0));
  for (auto &e : env_hist_) e.fill(0.0);
  u_ = cdouble(0.0, 0.0);
}

cdouble DModel::sample(int64_t i, int64_t q, const BeatSettings &s, const Bank &bank) {
  const cdouble x{double(i), double(q)};
  const double r = std::abs(x) / 32768.0;

  // envelope factors of this sample
  std::array<double, kOrdersAll> env{};
  env[0] = 1.0;
  for (int k = 1; k <= kOrders; ++k) {
    env[k] = std::pow(r, k) * std::ldexp(1.0, shift_of(s.shift, k) - kHeadroom[k] - 2);
  }

  for (int h = kHist - 1; h > 0; --h) {
    x_hist_[h] = x_hist_[h - 1];
    env_hist_[h] = env_hist_[h - 1];
  }
  x_hist_[0] = x;
  env_hist_[0] = env;

  // identity, aligned and cross terms
  cdouble u = x;
  for (int m = 0; m < kTaps; ++m) {
    for (int k = 0; k < kOrdersAll; ++k) {
      const Coef &c = bank[7 * m + k];
      if (c.c == 0 && c.d == 0) continue;
      u += cdouble(c.c, c.d) / 65536.0 * x_hist_[m] * env_hist_[m][k];
    }
  }
  if (cross_en_) {
    for (int k = 1; k <= kCrossOrders; ++k) {
      for (int j = 0; j < kCrossOffsets; ++j) {
        const Coef &c = bank[cross_index(k, j)];
        if (c.c == 0 && c.d == 0) continue;
        u += cdouble(c.c, c.d) / 65536.0 * x_hist_[kCentreTap] * env_hist_[kCentreTap + kCrossL[j]][k];
      }
    }
  }
  u_ = u;

  // bypass passes the input, then the real gain
  const cdouble w = s.bypass ? x : u;
  return w * (double(s.gain) / 16384.0);
}

}  // namespace tmo
