#ifndef TMO_PA_H
#define TMO_PA_H

#include <complex>
#include <vector>

namespace tmo {

using cplx = std::complex<double>;

// Wiener-Hammerstein amplifier: input FIR, Rapp AM/AM with Saleh-type AM/PM,
// output FIR. Amplitudes are in units of the Rapp knee (saturation at 1).
struct AmplifierParams {
  double level_dbfs = -16.0;  // nominal RMS of the DPD output
  double backoff_db = 9.0;    // nominal input RMS below the knee
  double smoothness = 2.0;    // Rapp p
  double ampm_deg = 30.0;     // phase at saturation, 30 deg * a^2 / (1 + a^2)
  std::vector<cplx> pre = {1.0, {-0.10, 0.05}, 0.02};
  std::vector<cplx> post = {1.0, {0.06, -0.04}, -0.015};
};

class Amplifier {
 public:
  explicit Amplifier(const AmplifierParams &params);
  void reset();

  // One sample in input LSB, one sample out in knee units
  cplx step(cplx u);

  // AM/AM and AM/PM alone, for a sample in knee units
  cplx memoryless(cplx v) const;

  // Slow drift: the knee moves by knee_db and the AM/PM at saturation by
  // ampm_deg. The small-signal gain stays one.
  void set_drift(double knee_db, double ampm_deg);

  double drive() const { return drive_; }
  const AmplifierParams &params() const { return params_; }

 private:
  AmplifierParams params_;
  double drive_ = 0.0;  // input LSB to knee units
  double knee_ = 1.0;   // saturation amplitude in nominal knee units
  double ampm_rad_ = 0.0;
  std::vector<cplx> pre_hist_;
  std::vector<cplx> post_hist_;
};

// RMS of the amplifier output for a stream of input samples, from a fresh state
double amplifier_rms(const AmplifierParams &params, const std::vector<cplx> &input);

}  // namespace tmo

#endif
