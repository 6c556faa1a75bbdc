#include "tmo_obs.h"

#include <algorithm>
#include <cmath>

namespace tmo {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kFullScale = 32768.0;

double bessel_i0(double x) {
  double sum = 1.0, term = 1.0;
  for (int k = 1; k < 200; ++k) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
    if (term < sum * 1e-17) break;
  }
  return sum;
}

double sinc(double t) { return t == 0.0 ? 1.0 : std::sin(kPi * t) / (kPi * t); }

int16_t to_s16(double v, long *saturated) {
  const double r = std::floor(v + 0.5);
  if (r > 32767.0 || r < -32768.0) ++*saturated;
  return int16_t(std::min(32767.0, std::max(-32768.0, r)));
}

}  // namespace

ObsPath::ObsPath(const ObsParams &params) : params_(params), hist_(kHistory), rng_(params.seed) {
  const double amplitude = std::pow(10.0, (params_.level_dbfs + params_.gain_db) / 20.0) * kFullScale;
  scale_ = std::polar(amplitude / params_.ref_rms, params_.phase_deg * kPi / 180.0);
  noise_sigma_ = amplitude * std::pow(10.0, -params_.snr_db / 20.0) / std::sqrt(2.0);
  set_delay(params_.delay);
}

std::vector<double> ObsPath::fd_taps(double frac, int half_taps, double beta, int *first) {
  // A whole delay needs no filter, and one tap keeps it exact.
  if (frac == 0.0) {
    *first = 0;
    return {1.0};
  }
  *first = -(half_taps - 1);
  std::vector<double> taps(size_t(2 * half_taps));
  const double norm = bessel_i0(beta);
  double sum = 0.0;
  for (int n = 0; n < 2 * half_taps; ++n) {
    const double t = double(*first + n) - frac;
    const double ratio = t / double(half_taps);
    const double window = bessel_i0(beta * std::sqrt(std::max(0.0, 1.0 - ratio * ratio))) / norm;
    taps[size_t(n)] = window * sinc(t);
    sum += taps[size_t(n)];
  }
  for (double &h : taps) h /= sum;
  return taps;
}

double ObsPath::fd_error_db(double frac, double band, int half_taps, double beta) {
  int first = 0;
  const std::vector<double> taps = fd_taps(frac, half_taps, beta, &first);
  double worst = 0.0;
  constexpr int kPoints = 2001;
  for (int p = 0; p < kPoints; ++p) {
    const double f = -band + 2.0 * band * p / (kPoints - 1);
    cplx response = 0.0;
    for (size_t n = 0; n < taps.size(); ++n) response += taps[n] * std::polar(1.0, -2.0 * kPi * f * (first + int(n)));
    worst = std::max(worst, std::abs(response - std::polar(1.0, -2.0 * kPi * f * frac)));
  }
  return 20.0 * std::log10(std::max(worst, 1e-15));
}

void ObsPath::set_delay(double delay) {
  params_.delay = delay;
  whole_ = int64_t(std::floor(delay));
  taps_ = fd_taps(delay - double(whole_), params_.half_taps, params_.kaiser_beta, &first_);
}

void ObsPath::set_gain_db(double gain_db) {
  params_.gain_db = gain_db;
  const double amplitude = std::pow(10.0, (params_.level_dbfs + gain_db) / 20.0) * kFullScale;
  scale_ = std::polar(amplitude / params_.ref_rms, params_.phase_deg * kPi / 180.0);
}

void ObsPath::push(cplx p) {
  hist_[pushed_ % kHistory] = p;
  ++pushed_;
}

int64_t ObsPath::last_input(uint64_t m) const { return int64_t(m) - whole_ - first_; }

void ObsPath::sample(uint64_t m, const std::function<cplx(uint64_t)> &ahead, int16_t *i, int16_t *q) {
  cplx acc = 0.0;
  for (size_t n = 0; n < taps_.size(); ++n) {
    const int64_t slot = int64_t(m) - whole_ - first_ - int64_t(n);
    if (slot < 0) continue;
    cplx p;
    if (uint64_t(slot) < pushed_) {
      p = hist_[uint64_t(slot) % kHistory];
    } else {
      p = ahead(uint64_t(slot));
    }
    acc += taps_[n] * p;
  }
  const cplx v = acc * scale_ + cplx(noise_sigma_ * normal_(rng_), noise_sigma_ * normal_(rng_));
  *i = to_s16(v.real(), &saturated_);
  *q = to_s16(v.imag(), &saturated_);
}

}  // namespace tmo
