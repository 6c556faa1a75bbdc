#include "tmo_pa.h"

#include <cmath>

namespace tmo {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kFullScale = 32768.0;

cplx fir_step(std::vector<cplx> &hist, const std::vector<cplx> &taps, cplx in) {
  for (size_t k = hist.size() - 1; k > 0; --k) hist[k] = hist[k - 1];
  hist[0] = in;
  cplx acc = 0.0;
  for (size_t k = 0; k < taps.size(); ++k) acc += taps[k] * hist[k];
  return acc;
}

}  // namespace

Amplifier::Amplifier(const AmplifierParams &params) : params_(params) {
  drive_ = std::pow(10.0, -params_.backoff_db / 20.0) / (std::pow(10.0, params_.level_dbfs / 20.0) * kFullScale);
  set_drift(0.0, 0.0);
  reset();
}

void Amplifier::set_drift(double knee_db, double ampm_deg) {
  knee_ = std::pow(10.0, knee_db / 20.0);
  ampm_rad_ = (params_.ampm_deg + ampm_deg) * kPi / 180.0;
}

void Amplifier::reset() {
  pre_hist_.assign(params_.pre.size(), cplx(0.0));
  post_hist_.assign(params_.post.size(), cplx(0.0));
}

cplx Amplifier::memoryless(cplx v) const {
  const double a = std::abs(v) / knee_;
  const double p = params_.smoothness;
  const double am = 1.0 / std::pow(1.0 + std::pow(a, 2.0 * p), 1.0 / (2.0 * p));
  const double pm = ampm_rad_ * a * a / (1.0 + a * a);
  return v * am * std::polar(1.0, pm);
}

cplx Amplifier::step(cplx u) {
  const cplx v = fir_step(pre_hist_, params_.pre, u * drive_);
  return fir_step(post_hist_, params_.post, memoryless(v));
}

double amplifier_rms(const AmplifierParams &params, const std::vector<cplx> &input) {
  Amplifier pa(params);
  double power = 0.0;
  for (const cplx &u : input) power += std::norm(pa.step(u));
  return input.empty() ? 0.0 : std::sqrt(power / double(input.size()));
}

}  // namespace tmo
