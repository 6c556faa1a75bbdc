#include "tmo_datapath.h"

#include <cstdlib>

namespace tmo {

// ENVELOPE
int64_t cordic_x9(int64_t i, int64_t q) {
  int64_t x = (i < 0 ? -i : i) << kCordicFrac;
  int64_t y = q << kCordicFrac;
  for (int it = 0; it < kCordicIter; ++it) {
    const int64_t xs = asr(x, it);
    const int64_t ys = asr(y, it);
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
    } else {
      x = x - ys;
      y = y + xs;
    }
  }
  return x;
}

Envelope envelope(int64_t i, int64_t q, uint32_t shift_reg) {
  Envelope e;
  e.x9 = cordic_x9(i, q);
  e.a = (e.x9 * kCordicGain) >> kCordicGainShift;
  if (e.a < 0 || e.a > 0xFFFF) std::abort();
  e.e1 = e.a << 2;

  // power tree, each shift a bit select
  const int64_t e1 = e.e1;
  e.w[1] = e1 << 16;
  e.w[2] = (e1 * e1) >> 2;
  const int64_t r2 = e.w[2] >> 16;
  e.w[3] = (r2 * e1) >> 1;
  e.w[4] = (r2 * r2) >> 1;
  const int64_t r4 = e.w[4] >> 16;
  e.w[5] = (r4 * e1) >> 1;
  e.w[6] = (r4 * r2) >> 1;

  // per-order shift and saturation to U18
  for (int k = 1; k <= kOrders; ++k) {
    if (e.w[k] >= (int64_t(1) << 34)) std::abort();
    const int64_t v = e.w[k] >> (kShiftBase - shift_of(shift_reg, k));
    if (v > kPowMax) {
      e.p[k] = kPowMax;
      e.sat = true;
    } else {
      e.p[k] = v;
    }
  }
  return e;
}

// BASIS AND ROUNDING
int64_t basis_component(int64_t x, int64_t p) { return sat_signed(asr(x * p, kBasisShift), 18, nullptr); }

// three multiplies, each product floored to S35 before the recombination
Cplx term_product(int64_t a, int64_t b, const Coef &coef) {
  const int64_t c = coef.c;
  const int64_t d = coef.d;
  const int64_t k1 = asr(c * (a + b), kProductDrop);
  const int64_t k2 = asr(a * (d - c), kProductDrop);
  const int64_t k3 = asr(b * (c + d), kProductDrop);
  Cplx p;
  p.re = k1 - k3;
  p.im = k1 + k2;
  return p;
}

int64_t round_even(int64_t acc, bool *sat) {
  int64_t q = asr(acc, kAccShift);
  const int64_t rem = acc - q * (int64_t(1) << kAccShift);
  const int64_t half = int64_t(1) << (kAccShift - 1);
  if (rem > half || (rem == half && (q & 1))) q += 1;
  return sat_signed(q, 16, sat);
}

int64_t gain_round(int64_t w, uint32_t gain, bool *sat) {
  return sat_signed(asr(w * int64_t(gain) + (int64_t(1) << (kGainFrac - 1)), kGainFrac), 16, sat);
}

// HISTORIES
void Datapath::reset() {
  for (auto &v : x_hist_) v = Cplx{};
  for (auto &v : p_hist_) v.fill(0);
  for (auto &v : b_hist_) v.fill(Cplx{});
}

void Datapath::sample(SampleTrace &t, const BeatSettings &s, const Bank &bank, bool txon) {
  // envelope and powers with the sample's own shifts
  t.env = envelope(t.x.re, t.x.im, s.shift);

  // tap-0 basis
  std::array<Cplx, kOrdersAll> b0;
  b0[0].re = t.x.re << 2;
  b0[0].im = t.x.im << 2;
  for (int k = 1; k <= kOrders; ++k) {
    b0[k].re = basis_component(t.x.re, t.env.p[k]);
    b0[k].im = basis_component(t.x.im, t.env.p[k]);
  }

  // advance the histories
  for (int h = kHist - 1; h > 0; --h) {
    x_hist_[h] = x_hist_[h - 1];
    p_hist_[h] = p_hist_[h - 1];
    b_hist_[h] = b_hist_[h - 1];
  }
  x_hist_[0] = t.x;
  p_hist_[0] = t.env.p;
  b_hist_[0] = b0;

  // aligned terms
  for (int m = 0; m < kTaps; ++m) {
    for (int k = 0; k < kOrdersAll; ++k) t.basis[7 * m + k] = b_hist_[m][k];
  }

  // cross terms, signal from the centre tap
  for (int k = 1; k <= kCrossOrders; ++k) {
    for (int j = 0; j < kCrossOffsets; ++j) {
      Cplx b;
      if (cross_en_) {
        const Cplx &xc = x_hist_[kCentreTap];
        const int64_t p = p_hist_[kCentreTap + kCrossL[j]][k];
        b.re = basis_component(xc.re, p);
        b.im = basis_component(xc.im, p);
      }
      t.basis[cross_index(k, j)] = b;
    }
  }

  // products and the exact sum
  t.acc.re = t.x.re * (int64_t(1) << kIdentityShift);
  t.acc.im = t.x.im * (int64_t(1) << kIdentityShift);
  const int nterms = terms();
  for (int i = 0; i < nterms; ++i) {
    const Cplx p = term_product(t.basis[i].re, t.basis[i].im, bank[i]);
    t.acc.re += p.re;
    t.acc.im += p.im;
  }

  // The sum stays below 2^39 for any coefficients and input, so a wider one is a model fault.
  const int64_t acc_lim = int64_t(1) << (kAccBits - 1);
  if (t.acc.re >= acc_lim || t.acc.re < -acc_lim || t.acc.im >= acc_lim || t.acc.im < -acc_lim) std::abort();

  // convergent rounding at two input LSBs
  t.cnv_sat = false;
  t.y.re = round_even(t.acc.re, &t.cnv_sat);
  t.y.im = round_even(t.acc.im, &t.cnv_sat);

  // bypass select, gain, saturation
  if (s.bypass) {
    t.w = t.x;
  } else {
    t.w.re = t.y.re * 2;
    t.w.im = t.y.im * 2;
  }
  t.out_sat = false;
  t.o.re = gain_round(t.w.re, s.gain, &t.out_sat);
  t.o.im = gain_round(t.w.im, s.gain, &t.out_sat);

  // tx_on and TX_EN zeroing
  t.txon = txon;
  t.zeroed = !txon || !s.tx_en;
  t.out = t.zeroed ? Cplx{} : t.o;
}

}  // namespace tmo
