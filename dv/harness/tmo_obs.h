#ifndef TMO_OBS_H
#define TMO_OBS_H

#include <complex>
#include <cstdint>
#include <functional>
#include <random>
#include <vector>

namespace tmo {

using cplx = std::complex<double>;

// Observation receiver between the amplifier and s_axis_obs. Time is counted
// in sample slots of the 983.04 Msps stream, two per clock.
struct ObsParams {
  double delay = 255.5;       // samples
  double gain_db = -3.0;
  double phase_deg = 70.0;
  double snr_db = 50.0;       // against the nominal observed power
  double level_dbfs = -15.0;  // observed RMS of an input at ref_rms, before gain_db
  double ref_rms = 1.0;       // nominal RMS of the path input
  unsigned seed = 1;
  int half_taps = 64;         // the fractional delay has 2 * half_taps taps
  double kaiser_beta = 12.0;
};

class ObsPath {
 public:
  explicit ObsPath(const ObsParams &params);

  // Takes effect from the next output slot; the input history is kept.
  void set_delay(double delay);
  double delay() const { return params_.delay; }

  // Gain of the receiver from the next slot on; the noise floor stays.
  void set_gain_db(double gain_db);

  // Input of the next slot
  void push(cplx p);
  uint64_t pushed() const { return pushed_; }

  // Highest input slot that output slot m reads
  int64_t last_input(uint64_t m) const;

  // S16 observation of slot m. Slots are taken in order, once each, because
  // the noise is drawn as they go. Inputs not pushed yet come from ahead.
  void sample(uint64_t m, const std::function<cplx(uint64_t)> &ahead, int16_t *i, int16_t *q);

  long saturated() const { return saturated_; }

  // Fractional-delay taps for offsets first .. first + taps - 1
  static std::vector<double> fd_taps(double frac, int half_taps, double beta, int *first);

  // Worst complex error of the fractional delay against exp(-j w frac) over |f| <= band
  static double fd_error_db(double frac, double band, int half_taps, double beta);

 private:
  static constexpr uint64_t kHistory = 1u << 14;

  ObsParams params_;
  int64_t whole_ = 0;  // integer part of the delay
  int first_ = 0;      // offset of taps_[0]
  std::vector<double> taps_;
  cplx scale_;
  double noise_sigma_ = 0.0;  // per component, in LSB
  std::vector<cplx> hist_;
  uint64_t pushed_ = 0;
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  long saturated_ = 0;
};

}  // namespace tmo

#endif
