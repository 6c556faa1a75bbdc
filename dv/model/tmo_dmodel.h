#ifndef TMO_DMODEL_H
#define TMO_DMODEL_H

#include <array>
#include <complex>
#include <cstdint>

#include "tmo_datapath.h"

namespace tmo {

using cdouble = std::complex<double>;

class DModel {
 public:
  explicit DModel(bool cross_en = true) : cross_en_(cross_en) { reset(); }
  void set_cross(bool cross_en) { cross_en_ = cross_en; }
  void reset();

  // One sample with the settings and bank of its own beat; advances the histories.
  // Returns o(n), before any tx_on or TX_EN zeroing.
  cdouble sample(int64_t i, int64_t q, const BeatSettings &s, const Bank &bank);

  const cdouble &last_u() const { return u_; }

 private:
  static constexpr int kHist = 5;
  bool cross_en_;
  std::array<cdouble, kHist> x_hist_{};
  std::array<std::array<double, kOrdersAll>, kHist> env_hist_{};  // r^k 2^(s_k - h_k - 2)
  cdouble u_;
};

}  // namespace tmo

#endif
