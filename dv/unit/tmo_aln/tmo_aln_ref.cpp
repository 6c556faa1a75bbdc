// Bit-exact reference of the alignment and error stream, and the test blocks, for tb_tmo_aln.
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

namespace {

typedef __int128 i128;

constexpr int kLen = 4096;
constexpr int kWinStart = 1024;
constexpr int kWinLen = 2048;
constexpr int kLagMax = 256;
constexpr int kUseFirst = 508;  // four warm-up samples ahead of 512
constexpr int kUseLast = 3583;
constexpr int kDlyMax = 257 * 4096;
constexpr int kTaps = 8;

const int64_t kFarrow[5][8] = {
    {-315, 2197, -8835, 39721, 39721, -8835, 2197, -315},
    {80, -817, 5711, -79145, 79145, -5711, 817, -80},
    {1466, -10044, 37915, -29337, -29337, 37915, -10044, 1466},
    {-326, 3321, -23034, 54770, -54770, 23034, -3321, 326},
    {-817, 5033, -10312, 6096, 6096, -10312, 5033, -817},
};

struct Cplx {
  int64_t re;
  int64_t im;
};

// BLOCK
struct Block {
  int ref_i[kLen];
  int ref_q[kLen];
  int obs_i[kLen];
  int obs_q[kLen];
  int exp_ref;
  int exp_obs;
  double delay;
};

// RESULT
struct Result {
  int reason;
  uint64_t px;
  uint32_t pwr;
  int lag;
  int delay;
  int ginv_re;
  int ginv_im;
  int64_t peak;
  int64_t px8;
  int64_t py8;
  int deltas[5];
  int passes;
  int taps[kTaps];
};

Block blk;
Result res;
bool model_valid = false;

int64_t sat(int64_t v, int bits) {
  const int64_t hi = (int64_t(1) << (bits - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (bits - 1));
  return v > hi ? hi : (v < lo ? lo : v);
}

int64_t ones(int64_t v) { return v >= 0 ? v : ~v; }

int lead(const int64_t *vals, int count) {
  int64_t all = 0;
  for (int k = 0; k < count; ++k) all |= ones(vals[k]);
  int pos = -1;
  for (int b = 0; b < 63; ++b)
    if ((all >> b) & 1) pos = b;
  return pos;
}

int q8(int v, int e) {
  int64_t t = v;
  if (e > 0) t = (t + (int64_t(1) << (e - 1))) >> e;
  return int(sat(t, 8));
}

int exponent(const int *re, const int *im) {
  int64_t all = 0;
  for (int j = 0; j < kLen; ++j) all |= ones(re[j]) | ones(im[j]);
  int pos = -1;
  for (int b = 0; b < 63; ++b)
    if ((all >> b) & 1) pos = b;
  return pos > 6 ? pos - 6 : 0;
}

// FARROW
void farrow_taps(int delay, int64_t *h) {
  const int64_t mu = delay & 4095;
  const int64_t m = mu - 2048;
  for (int i = 0; i < kTaps; ++i) h[i] = kFarrow[4][i];
  for (int p = 3; p >= 0; --p)
    for (int i = 0; i < kTaps; ++i) h[i] = ((h[i] * m + 2048) >> 12) + kFarrow[p][i];
}

Cplx interp(int n, int delay, const int64_t *h) {
  const int base = delay >> 12;  // floor
  int64_t sre = 0;
  int64_t sim = 0;
  for (int i = 0; i < kTaps; ++i) {
    const int j = n + base + i - 3;
    sre += h[i] * blk.obs_i[j];
    sim += h[i] * blk.obs_q[j];
  }
  return Cplx{sat((sre + 8192) >> 14, 20), sat((sim + 8192) >> 14, 20)};
}

// THREE-POINT CORRELATION
// w(n) conj(x(n)) summed with the windows of the specification.
void three(const std::vector<Cplx> &w, Cplx *r) {
  for (int k = 0; k < 3; ++k) r[k] = Cplx{0, 0};
  for (int n = kWinStart; n <= kWinStart + kWinLen; ++n) {
    const int64_t xr = blk.ref_i[n];
    const int64_t xi = blk.ref_q[n];
    if (n > kWinStart) {
      const Cplx a = w[n - 1];  // offset -1 pairs w(n-1) with x(n), n = 1025..3072
      r[0].re += a.re * xr + a.im * xi;
      r[0].im += a.im * xr - a.re * xi;
    }
    if (n < kWinStart + kWinLen) {
      const Cplx b = w[n];
      const Cplx c = w[n + 1];
      r[1].re += b.re * xr + b.im * xi;
      r[1].im += b.im * xr - b.re * xi;
      r[2].re += c.re * xr + c.im * xi;
      r[2].im += c.im * xr - c.re * xi;
    }
  }
}

int parabola(const Cplx *r) {
  int64_t comps[6] = {r[0].re, r[0].im, r[1].re, r[1].im, r[2].re, r[2].im};
  const int ld = lead(comps, 6);
  const int k = ld > 21 ? ld - 21 : 0;
  int64_t mag[3];
  for (int j = 0; j < 3; ++j) {
    const int64_t re = r[j].re >> k;
    const int64_t im = r[j].im >> k;
    mag[j] = re * re + im * im;
  }
  const int64_t a = mag[0];
  const int64_t b = mag[1];
  const int64_t c = mag[2];
  const int64_t den = 2 * (2 * b - a - c);
  if (den <= 0) return 0;
  const int64_t diff = c - a;
  const int64_t absd = diff < 0 ? -diff : diff;
  int64_t q = int64_t((i128(absd) << 12) / den);
  if (q > 2048) q = 2048;
  return int(diff < 0 ? -q : q);
}

std::vector<Cplx> interp_all(int delay) {
  int64_t h[kTaps];
  farrow_taps(delay, h);
  std::vector<Cplx> w(kLen, Cplx{0, 0});
  const int base = delay >> 12;
  for (int n = 0; n < kLen; ++n) {
    if (n + base - 3 >= 0 && n + base + 4 < kLen) w[n] = interp(n, delay, h);
  }
  return w;
}

void align(int floor_value, int peak_frac, int refine) {
  res = Result{};
  res.passes = 0;

  // Power floor
  uint64_t px = 0;
  for (int n = kWinStart; n < kWinStart + kWinLen; ++n)
    px += uint64_t(int64_t(blk.ref_i[n]) * blk.ref_i[n] + int64_t(blk.ref_q[n]) * blk.ref_q[n]);
  res.px = px;
  res.pwr = uint32_t(px >> 11);
  if (res.pwr < uint32_t(floor_value)) {
    res.reason = 9;
    return;
  }

  // Coarse search
  std::vector<int> x8r(kLen), x8i(kLen), y8r(kLen), y8i(kLen);
  for (int j = 0; j < kLen; ++j) {
    x8r[j] = q8(blk.ref_i[j], blk.exp_ref);
    x8i[j] = q8(blk.ref_q[j], blk.exp_ref);
    y8r[j] = q8(blk.obs_i[j], blk.exp_obs);
    y8i[j] = q8(blk.obs_q[j], blk.exp_obs);
  }
  int64_t best = -1;
  int peak = 0;
  for (int l = -kLagMax; l <= kLagMax; ++l) {
    int64_t re = 0;
    int64_t im = 0;
    for (int n = kWinStart; n < kWinStart + kWinLen; ++n) {
      re += int64_t(y8r[n + l]) * x8r[n] + int64_t(y8i[n + l]) * x8i[n];
      im += int64_t(y8i[n + l]) * x8r[n] - int64_t(y8r[n + l]) * x8i[n];
    }
    const int64_t m = re * re + im * im;
    if (m > best) {
      best = m;
      peak = l;
    }
  }
  res.lag = peak;
  res.peak = best;

  // Peak test
  int64_t px8 = 0;
  int64_t py8 = 0;
  for (int n = kWinStart; n < kWinStart + kWinLen; ++n) {
    px8 += int64_t(x8r[n]) * x8r[n] + int64_t(x8i[n]) * x8i[n];
    py8 += int64_t(y8r[n + peak]) * y8r[n + peak] + int64_t(y8i[n + peak]) * y8i[n + peak];
  }
  res.px8 = px8;
  res.py8 = py8;
  if (i128(best) * 256 < i128(peak_frac) * px8 * py8) {
    res.reason = 10;
    return;
  }

  // Fine estimate on obs << 2
  std::vector<Cplx> w(kLen, Cplx{0, 0});
  for (int n = 0; n < kLen; ++n) {
    if (n + peak >= 0 && n + peak < kLen)
      w[n] = Cplx{int64_t(blk.obs_i[n + peak]) * 4, int64_t(blk.obs_q[n + peak]) * 4};
  }
  Cplx r[3];
  three(w, r);
  int delta = parabola(r);
  res.deltas[res.passes++] = delta;
  int delay = peak * 4096 + delta;

  // Refinement
  for (int pass = 0; pass < refine; ++pass) {
    w = interp_all(delay);
    three(w, r);
    delta = parabola(r);
    res.deltas[res.passes++] = delta;
    delay += delta;
    if (delay > kDlyMax) delay = kDlyMax;
    if (delay < -kDlyMax) delay = -kDlyMax;
  }
  res.delay = delay;

  // Gain
  w = interp_all(delay);
  three(w, r);
  const Cplx r0 = r[1];
  int64_t comps[2] = {r0.re, r0.im};
  const int ld = lead(comps, 2);
  const int k = ld > 22 ? ld - 22 : 0;
  const int64_t rn_re = r0.re >> k;
  const int64_t rn_im = r0.im >> k;
  const int64_t q = rn_re * rn_re + rn_im * rn_im;
  const int s = 20 - k;
  const i128 abs_re = rn_re < 0 ? -rn_re : rn_re;
  const i128 abs_im = rn_im < 0 ? -rn_im : rn_im;
  i128 nre = abs_re * i128(px);
  i128 nim = abs_im * i128(px);
  if (s >= 0) {
    nre <<= s;
    nim <<= s;
  } else {
    nre >>= -s;
    nim >>= -s;
  }
  if (q == 0) {
    res.reason = 11;
    return;
  }
  const i128 qre = nre / q;
  const i128 qim = nim / q;
  if (qre >= (i128(1) << 23) || qim >= (i128(1) << 23)) {
    res.reason = 11;
    return;
  }
  res.ginv_re = int(rn_re < 0 ? -qre : (rn_re > 0 ? qre : 0));
  res.ginv_im = int(rn_im < 0 ? qim : (rn_im > 0 ? -qim : 0));
  int64_t h[kTaps];
  farrow_taps(delay, h);
  for (int i = 0; i < kTaps; ++i) res.taps[i] = int(h[i]);
  res.reason = 0;
}

// TEST SIGNALS
// A sum of tones inside |f| <= 0.18 of the sample rate is close to band-limited
// OFDM and can be evaluated at any time, so the observation is exact at any delay.
struct Tones {
  std::vector<double> freq;
  std::vector<double> phase;
  std::vector<double> amp;
  double scale = 1.0;
  double clip = 0.0;  // magnitude limit relative to the RMS, 0 for none

  void make(std::mt19937_64 &rng, int count) {
    std::uniform_real_distribution<double> uf(-0.18, 0.18);
    std::uniform_real_distribution<double> up(0.0, 2 * M_PI);
    std::normal_distribution<double> ua(0.0, 1.0);
    freq.clear();
    phase.clear();
    amp.clear();
    double power = 0.0;
    for (int k = 0; k < count; ++k) {
      freq.push_back(uf(rng));
      phase.push_back(up(rng));
      const double a = std::hypot(ua(rng), ua(rng));
      amp.push_back(a);
      power += a * a;
    }
    scale = 1.0 / std::sqrt(power);
  }

  void at(double t, double &re, double &im) const {
    re = 0.0;
    im = 0.0;
    for (size_t k = 0; k < freq.size(); ++k) {
      const double arg = 2 * M_PI * freq[k] * t + phase[k];
      re += amp[k] * std::cos(arg);
      im += amp[k] * std::sin(arg);
    }
    re *= scale;
    im *= scale;
    if (clip > 0.0) {
      const double mag = std::hypot(re, im);
      if (mag > clip) {
        re *= clip / mag;
        im *= clip / mag;
      }
    }
  }
};

int to_sample(double v) {
  const double r = std::floor(v + 0.5);
  return int(r > 32767.0 ? 32767.0 : (r < -32768.0 ? -32768.0 : r));
}

}  // namespace

extern "C" {

// Kinds: 0 tones through a linear path, 1 all zero, 2 unrelated observation,
// 3 tones clipped at 2.5 times the RMS before the path.
void aln_make_block(int kind, double delay, double gain_db, double phase_deg, double snr_db,
                    double level_dbfs, int seed) {
  std::mt19937_64 rng(uint64_t(seed) * 7919u + 17u);
  std::normal_distribution<double> noise(0.0, 1.0);
  Tones src;
  Tones other;
  src.make(rng, 160);
  other.make(rng, 160);
  if (kind == 3) src.clip = 2.5;
  const double rms = 32768.0 * std::pow(10.0, level_dbfs / 20.0);
  const double g = std::pow(10.0, gain_db / 20.0);
  const double ph = phase_deg * M_PI / 180.0;
  const double noise_rms = rms * g * std::pow(10.0, -snr_db / 20.0) / std::sqrt(2.0);
  blk.delay = delay;
  for (int j = 0; j < kLen; ++j) {
    double re = 0.0;
    double im = 0.0;
    if (kind != 1) src.at(j, re, im);
    blk.ref_i[j] = to_sample(re * rms);
    blk.ref_q[j] = to_sample(im * rms);
    if (kind == 2) {
      other.at(j, re, im);
    } else if (kind != 1) {
      src.at(j - delay, re, im);
    }
    const double yr = g * (re * std::cos(ph) - im * std::sin(ph)) * rms;
    const double yi = g * (re * std::sin(ph) + im * std::cos(ph)) * rms;
    const double nr = (kind == 1 || snr_db > 200.0) ? 0.0 : noise_rms * noise(rng);
    const double ni = (kind == 1 || snr_db > 200.0) ? 0.0 : noise_rms * noise(rng);
    blk.obs_i[j] = to_sample(yr + nr);
    blk.obs_q[j] = to_sample(yi + ni);
  }
  blk.exp_ref = exponent(blk.ref_i, blk.ref_q);
  blk.exp_obs = exponent(blk.obs_i, blk.obs_q);
  model_valid = false;
}

int aln_ref_word(int j) { return int((uint32_t(blk.ref_q[j] & 0xFFFF) << 16) | uint32_t(blk.ref_i[j] & 0xFFFF)); }
int aln_obs_word(int j) { return int((uint32_t(blk.obs_q[j] & 0xFFFF) << 16) | uint32_t(blk.obs_i[j] & 0xFFFF)); }
int aln_exp_ref() { return blk.exp_ref; }
int aln_exp_obs() { return blk.exp_obs; }
double aln_true_delay() { return blk.delay; }

void aln_run_model(int floor_value, int peak_frac, int refine) {
  align(floor_value, peak_frac, refine);
  model_valid = true;
}

int aln_res_reason() { return res.reason; }
int aln_res_pwr() { return int(res.pwr); }
int aln_res_lag() { return res.lag; }
int aln_res_delay() { return res.delay; }
int aln_res_ginv_re() { return res.ginv_re; }
int aln_res_ginv_im() { return res.ginv_im; }
long long aln_res_px() { return (long long)res.px; }
long long aln_res_peak() { return (long long)res.peak; }
long long aln_res_px8() { return (long long)res.px8; }
long long aln_res_py8() { return (long long)res.py8; }

// Largest PEAK_FRAC that the block passes, or -1 when the power product is zero
int aln_res_peak_limit() {
  const i128 product = i128(res.px8) * res.py8;
  if (product == 0) return -1;
  const i128 limit = (i128(res.peak) * 256) / product;
  return limit > 255 ? 255 : int(limit);
}

// Stream sample n (508 to 3583) at the final delay and Ginv: x in bits 31:0,
// e0 {im, re} in bits 71:32, returned as two words.
int aln_res_x(int n) { return aln_ref_word(n); }

long long aln_res_e0(int n) {
  int64_t h[kTaps];
  for (int i = 0; i < kTaps; ++i) h[i] = res.taps[i];
  const Cplx yi = interp(n, res.delay, h);
  const int64_t gr = res.ginv_re;
  const int64_t gi = res.ginv_im;
  const int64_t tr = yi.re * gr - yi.im * gi;
  const int64_t ti = yi.re * gi + yi.im * gr;
  const int64_t ynr = sat((tr + (int64_t(1) << 17)) >> 18, 20);
  const int64_t yni = sat((ti + (int64_t(1) << 17)) >> 18, 20);
  const int64_t er = sat(int64_t(blk.ref_i[n]) * 4 - ynr, 20);
  const int64_t ei = sat(int64_t(blk.ref_q[n]) * 4 - yni, 20);
  return (long long)(((uint64_t(ei) & 0xFFFFF) << 20) | (uint64_t(er) & 0xFFFFF));
}

void aln_print_model() {
  std::printf("model: reason %d pwr %u lag %d delay %d (%.5f) ginv %d %d peak %lld px8 %lld py8 %lld deltas",
              res.reason, res.pwr, res.lag, res.delay, res.delay / 4096.0, res.ginv_re, res.ginv_im,
              (long long)res.peak, (long long)res.px8, (long long)res.py8);
  for (int k = 0; k < res.passes; ++k) std::printf(" %d", res.deltas[k]);
  std::printf(" exps %d %d\n", blk.exp_ref, blk.exp_obs);
}

}  // extern "C"
