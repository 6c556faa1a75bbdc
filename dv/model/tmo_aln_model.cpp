#include "tmo_aln_model.h"

#include <cstdlib>

namespace tmo {

const int64_t kFarrow[kFarOrder + 1][kFarTaps] = {
    {-315, 2197, -8835, 39721, 39721, -8835, 2197, -315},
    {80, -817, 5711, -79145, 79145, -5711, 817, -80},
    {1466, -10044, 37915, -29337, -29337, 37915, -10044, 1466},
    {-326, 3321, -23034, 54770, -54770, 23034, -3321, 326},
    {-817, 5033, -10312, 6096, 6096, -10312, 5033, -817},
};

namespace {

constexpr int kPeakShift = 8;
constexpr int kRnLead = 21;   // k = max(0, lead - 21)
constexpr int kGainLead = 22;
constexpr int kGainBase = 20;
constexpr int kParabolaFrac = 12;

// y(n + l) * conj(x(n)), exact
inline void mac(Cplx &acc, const Cplx &y, const Cplx &x) {
  acc.re += y.re * x.re + y.im * x.im;
  acc.im += y.im * x.re - y.re * x.im;
}

// n + j + D interpolated for n in the window, offset -1 moved up by one
Cplx correlate_interp(const CapData &cap, int64_t delay, int offset, int *yi_sat) {
  const int64_t p = int64_t(asr128(delay, kDlyFrac));
  const int64_t mu = delay - p * (int64_t(1) << kDlyFrac);
  const std::array<int64_t, kFarTaps> h = farrow_taps(mu);
  const int first = kCorrStart + (offset < 0 ? 1 : 0);
  Cplx acc;
  for (int n = first; n < first + kCorrLen; ++n) {
    bool sat = false;
    const Cplx yi = interpolate(cap.obs, n + offset, p, h, &sat);
    if (sat && yi_sat) ++*yi_sat;
    mac(acc, yi, cap.ref[n]);
  }
  return acc;
}

}  // namespace

// 8-BIT VALUES
int64_t q8(int64_t v, int e) {
  if (e <= 0) return int64_t(sat_bits(v, 8, nullptr));
  return int64_t(sat_bits(asr128(i128(v) + pow2(e - 1), e), 8, nullptr));
}

// PARABOLA
int64_t parabola(const std::array<Cplx, 3> &r, ParabolaTrace *trace) {
  ParabolaTrace t;
  u128 mags = 0;
  for (const Cplx &c : r) mags |= ones_mag(c.re) | ones_mag(c.im);
  const int lead = msb(mags);
  t.k = lead > kRnLead ? lead - kRnLead : 0;
  for (int j = 0; j < 3; ++j) {
    const i128 re = asr128(r[j].re, t.k);
    const i128 im = asr128(r[j].im, t.k);
    if (!fits(re, kRnBits) || !fits(im, kRnBits)) std::abort();
    t.sq[j] = int64_t(re * re + im * im);
  }
  const int64_t a = t.sq[0];
  const int64_t b = t.sq[1];
  const int64_t c = t.sq[2];
  t.den = 2 * (2 * b - a - c);
  t.delta = 0;
  if (t.den > 0) {
    const int64_t diff = c - a;
    const u128 num = u128(diff < 0 ? -diff : diff) << kParabolaFrac;
    t.divided = true;
    t.div = divide(num, uint64_t(t.den));
    const int64_t mag = (t.div.sat || t.div.quo > uint64_t(kDlyHalf)) ? kDlyHalf : int64_t(t.div.quo);
    t.delta = diff > 0 ? mag : (diff < 0 ? -mag : 0);
  }
  if (trace) *trace = t;
  return t.delta;
}

// FARROW
std::array<int64_t, kFarTaps> farrow_taps(int64_t mu) {
  const int64_t m = mu - 2048;
  std::array<int64_t, kFarTaps> h;
  for (int i = 0; i < kFarTaps; ++i) h[i] = kFarrow[kFarOrder][i];
  for (int p = kFarOrder - 1; p >= 0; --p) {
    for (int i = 0; i < kFarTaps; ++i) h[i] = int64_t(asr128(i128(h[i]) * m + pow2(11), 12)) + kFarrow[p][i];
  }
  return h;
}

Cplx interpolate(const std::array<Cplx, kCapLen> &obs, int64_t n, int64_t delay_int,
                 const std::array<int64_t, kFarTaps> &h, bool *sat) {
  i128 re = 0;
  i128 im = 0;
  for (int i = 0; i < kFarTaps; ++i) {
    const int64_t idx = n + delay_int + i + kFarFirst;
    if (idx < 0 || idx >= kCapLen) std::abort();
    re += i128(h[i]) * obs[idx].re;
    im += i128(h[i]) * obs[idx].im;
  }
  Cplx y;
  y.re = int64_t(sat_bits(asr128(re + pow2(13), 14), kYqBits, sat));
  y.im = int64_t(sat_bits(asr128(im + pow2(13), 14), kYqBits, sat));
  return y;
}

Cplx correlate_fine(const CapData &cap, int lag, int offset) {
  const int first = kCorrStart + (offset < 0 ? 1 : 0);
  Cplx acc;
  for (int n = first; n < first + kCorrLen; ++n) {
    const Cplx &o = cap.obs[n + lag + offset];
    Cplx y;
    y.re = o.re * 4;
    y.im = o.im * 4;
    mac(acc, y, cap.ref[n]);
  }
  return acc;
}

// LOOP GAIN
GainResult loop_gain(const Cplx &r0, uint64_t px) {
  GainResult g;
  const int lead = lead2(r0.re, r0.im);
  g.k = lead > kGainLead ? lead - kGainLead : 0;
  const i128 rn_re = asr128(r0.re, g.k);
  const i128 rn_im = asr128(r0.im, g.k);
  g.q = uint64_t(rn_re * rn_re + rn_im * rn_im);
  const int shift = kGainBase - g.k;
  u128 n_re = u128(abs128(rn_re)) * px;
  u128 n_im = u128(abs128(rn_im)) * px;
  if (shift >= 0) {
    n_re <<= shift;
    n_im <<= shift;
  } else {
    n_re >>= -shift;
    n_im >>= -shift;
  }
  g.div_re = divide(n_re, g.q);
  g.div_im = divide(n_im, g.q);
  const uint64_t limit = uint64_t(1) << (kGinvBits - 1);
  g.reject = g.q == 0 || g.div_re.sat || g.div_im.sat || g.div_re.quo >= limit || g.div_im.quo >= limit;
  if (!g.reject) {
    g.ginv_re = sign_of(rn_re) * int64_t(g.div_re.quo);
    g.ginv_im = -sign_of(rn_im) * int64_t(g.div_im.quo);
  }
  return g;
}

// ALIGNMENT
AlnResult align(const CapData &cap, const AlnSettings &s) {
  AlnResult r;

  // power floor
  uint64_t px = 0;
  for (int n = kCorrStart; n < kCorrStart + kCorrLen; ++n) {
    px += uint64_t(cap.ref[n].re * cap.ref[n].re + cap.ref[n].im * cap.ref[n].im);
  }
  r.px = px;
  r.pwr = uint32_t(px >> kPwrShift);
  r.have_power = true;

  // coarse search on 8-bit values, lowest lag wins a tie
  std::array<Cplx, kCapLen> y8;
  for (int n = 0; n < kCapLen; ++n) {
    y8[n].re = q8(cap.obs[n].re, cap.obs_exp);
    y8[n].im = q8(cap.obs[n].im, cap.obs_exp);
  }
  std::array<Cplx, kCorrLen> x8;
  for (int n = 0; n < kCorrLen; ++n) {
    x8[n].re = q8(cap.ref[kCorrStart + n].re, cap.ref_exp);
    x8[n].im = q8(cap.ref[kCorrStart + n].im, cap.ref_exp);
  }
  if (r.pwr < s.power_floor) {
    r.reason = kRejPower;
    return r;
  }
  uint64_t best = 0;
  int peak = -kLagMax;
  for (int lag = -kLagMax; lag <= kLagMax; ++lag) {
    Cplx acc;
    for (int n = 0; n < kCorrLen; ++n) mac(acc, y8[kCorrStart + n + lag], x8[n]);
    if (!fits(acc.re, 28) || !fits(acc.im, 28)) std::abort();
    const uint64_t m = uint64_t(acc.re * acc.re + acc.im * acc.im);
    if (lag == -kLagMax || m > best) {
      best = m;
      peak = lag;
    }
  }
  r.lag = peak;
  r.m_peak = best;
  r.have_lag = true;

  // peak test
  uint64_t px8 = 0;
  uint64_t py8 = 0;
  for (int n = 0; n < kCorrLen; ++n) {
    px8 += uint64_t(x8[n].re * x8[n].re + x8[n].im * x8[n].im);
    const Cplx &y = y8[kCorrStart + n + peak];
    py8 += uint64_t(y.re * y.re + y.im * y.im);
  }
  r.px8 = px8;
  r.py8 = py8;
  if ((u128(best) << kPeakShift) < u128(s.peak_frac) * px8 * py8) {
    r.reason = kRejPeak;
    return r;
  }

  // fine estimate at full precision
  for (int j = 0; j < 3; ++j) r.r_fine[j] = correlate_fine(cap, peak, j - 1);
  const int64_t delta = parabola(r.r_fine, &r.fine);
  int64_t delay = int64_t(peak) * (int64_t(1) << kDlyFrac) + delta;
  r.delay_fine = delay;

  // refinement passes on interpolated data
  for (int pass = 0; pass < s.refine; ++pass) {
    std::array<Cplx, 3> rr;
    for (int j = 0; j < 3; ++j) rr[j] = correlate_interp(cap, delay, j - 1, nullptr);
    delay += parabola(rr, nullptr);
    if (delay > kDlyMax) delay = kDlyMax;
    if (delay < -kDlyMax) delay = -kDlyMax;
    r.delay_pass[pass] = delay;
    r.refine_done = pass + 1;
  }
  r.delay = delay;
  r.have_delay = true;

  // loop gain and its reciprocal
  r.r0 = correlate_interp(cap, delay, 0, nullptr);
  const GainResult g = loop_gain(r.r0, px);
  r.gain_k = g.k;
  r.gain_q = g.q;
  r.div_re = g.div_re;
  r.div_im = g.div_im;
  if (g.reject) {
    r.reason = kRejGain;
    return r;
  }
  r.ginv_re = g.ginv_re;
  r.ginv_im = g.ginv_im;
  r.have_gain = true;
  return r;
}

// ERROR STREAM
Stream error_stream(const CapData &cap, const AlnResult &aln) {
  Stream st;
  st.x.resize(kStreamLen);
  st.e0.resize(kStreamLen);
  const int64_t p = int64_t(asr128(aln.delay, kDlyFrac));
  const int64_t mu = aln.delay - p * (int64_t(1) << kDlyFrac);
  const std::array<int64_t, kFarTaps> h = farrow_taps(mu);
  for (int s = 0; s < kStreamLen; ++s) {
    const int n = kStreamFirst + s;
    const Cplx &x = cap.ref[n];
    bool yi_sat = false;
    const Cplx yi = interpolate(cap.obs, n, p, h, &yi_sat);
    st.yi_sat += yi_sat;
    const i128 pre = i128(yi.re) * aln.ginv_re - i128(yi.im) * aln.ginv_im;
    const i128 pim = i128(yi.re) * aln.ginv_im + i128(yi.im) * aln.ginv_re;
    bool yn_sat = false;
    const i128 yn_re = sat_bits(asr128(pre + pow2(17), 18), kYqBits, &yn_sat);
    const i128 yn_im = sat_bits(asr128(pim + pow2(17), 18), kYqBits, &yn_sat);
    st.yn_sat += yn_sat;
    bool e_sat = false;
    Cplx e0;
    e0.re = int64_t(sat_bits(i128(x.re) * 4 - yn_re, kYqBits, &e_sat));
    e0.im = int64_t(sat_bits(i128(x.im) * 4 - yn_im, kYqBits, &e_sat));
    st.e0_sat += e_sat;
    st.x[s] = x;
    st.e0[s] = e0;
  }
  return st;
}

}  // namespace tmo
