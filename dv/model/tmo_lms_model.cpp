#include "tmo_lms_model.h"

#include <algorithm>
#include <cstdlib>

namespace tmo {

namespace {

constexpr uint64_t kErrMax = 0xFFFFFFFFull;

inline i128 rnd40(i128 a, i128 b) { return rnd_s(a * b, kLdlFrac); }

int64_t abs64(int64_t v) { return v < 0 ? -v : v; }

}  // namespace

// ONE-LANE BASIS
std::vector<std::array<Cplx, kTermsMax>> basis_stream(const std::vector<Cplx> &x, uint32_t shift, bool cross) {
  static const Bank zero_bank{};
  Datapath dp(cross);
  BeatSettings s;
  s.shift = shift;
  std::vector<std::array<Cplx, kTermsMax>> out;
  out.reserve(x.size());
  for (const Cplx &sample : x) {
    SampleTrace t;
    t.x = sample;
    dp.sample(t, s, zero_bank, true);
    out.push_back(t.basis);
  }
  return out;
}

// PRE-PASS
static_assert(kPairs == kOrdersAll * (kOrdersAll + 1) / 2, "one sum per order pair");

Prepass prepass(const Stream &st, const std::vector<std::array<Cplx, kTermsMax>> &basis) {
  Prepass r;
  for (int s = kWarm; s < kStreamLen; ++s) {
    const Cplx &x = st.x[s];
    const Cplx &e = st.e0[s];
    r.px_u += uint64_t(x.re * x.re + x.im * x.im);
    r.pe += uint64_t(e.re * e.re + e.im * e.im);
    for (int j = 0; j < kOrdersAll; ++j) {
      for (int k = j; k < kOrdersAll; ++k) {
        r.m[j][k] += basis[s][j].re * basis[s][k].re + basis[s][j].im * basis[s][k].im;
      }
    }
  }
  for (int j = 0; j < kOrdersAll; ++j) {
    for (int k = 0; k < j; ++k) r.m[j][k] = r.m[k][j];
  }
  r.blk_err = block_error(r.pe, r.px_u, &r.div);
  return r;
}

uint32_t block_error(uint64_t pe, uint64_t px_u, DivResult *div) {
  const DivResult q = divide(u128(pe) << kErrFrac, px_u);
  if (div) *div = q;
  return uint32_t((q.sat || q.quo > kErrMax) ? kErrMax : q.quo);
}

// WHITENING
Whitener whiten(const PairSums &m, int first, int n) {
  Whitener w;
  w.n = n;
  w.first = first;
  auto fail = [&w](int why) {
    w.reject = true;
    if (w.fail == 0) w.fail = why;
  };

  // scales and the normalized matrix, from the upper triangle
  for (int a = 0; a < n; ++a) w.q[a] = (lead1(m[first + a][first + a]) + 1) >> 1;
  for (int a = 0; a < n; ++a) {
    for (int b = a; b < n; ++b) {
      const int z = kLdlFrac - w.q[a] - w.q[b];
      bool sat = false;
      w.mp[a][b] = int64_t(sat_bits(rnd_s(m[first + a][first + b], -z), kLdlBits, &sat));
      w.mp[b][a] = w.mp[a][b];
      if (sat) fail(1);
    }
  }
  if (w.reject) return w;

  // LDL^T, row by row
  for (int i = 0; i < n; ++i) {
    for (int j = 0; j < i; ++j) {
      i128 sum = w.mp[i][j];
      for (int k = 0; k < j; ++k) sum -= rnd40(w.u[i][k], w.l[j][k]);
      bool sat = false;
      w.u[i][j] = int64_t(sat_bits(sum, kLdlBits, &sat));
      if (sat) {
        fail(4);
        return w;
      }
      const i128 mag = abs128(w.u[i][j]);
      const DivResult q = divide(u128(mag) << kLdlFrac, uint64_t(w.d[j]));
      ++w.divisions;
      if (q.sat) {
        fail(3);
        return w;
      }
      const i128 lim = w.u[i][j] < 0 ? pow2(kLdlBits - 1) : pow2(kLdlBits - 1) - 1;
      if (i128(q.quo) > lim) {
        fail(4);
        return w;
      }
      w.l[i][j] = int64_t(sign_of(w.u[i][j])) * int64_t(q.quo);
    }
    i128 sum = w.mp[i][i];
    for (int k = 0; k < i; ++k) sum -= rnd40(w.u[i][k], w.l[i][k]);
    bool sat = false;
    w.d[i] = int64_t(sat_bits(sum, kLdlBits, &sat));
    if (sat) {
      fail(4);
      return w;
    }
    if (w.d[i] <= 0) {
      fail(2);
      return w;
    }
  }

  // W = L^-1 without division
  for (int j = 0; j < n; ++j) {
    w.w[j][j] = int64_t(pow2(kLdlFrac));
    for (int i = j + 1; i < n; ++i) {
      i128 sum = 0;
      for (int k = j; k < i; ++k) sum += rnd40(w.l[i][k], w.w[k][j]);
      bool sat = false;
      w.w[i][j] = int64_t(sat_bits(-sum, kLdlBits, &sat));
      if (sat) fail(5);
    }
  }
  if (w.reject) return w;

  // per-sample transform and gain shifts
  for (int k = 0; k < n; ++k) {
    for (int j = 0; j <= k; ++j) {
      bool sat = false;
      w.wt[k][j] = int64_t(sat_bits(rnd_s(w.w[k][j], kLdlFrac - kWtFrac - w.q[k] + w.q[j]), kWtBits, &sat));
      if (sat) fail(6);
    }
    w.dexp[k] = msb(u128(w.d[k])) - kLdlFrac;
    const int half = std::max(int(asr128(w.dexp[k] + 1, 1)), kGHalfMin);
    const int g = w.q[k] - kGBase + half;
    w.g[k] = g < kGMin ? kGMin : g;
  }
  return w;
}

Whitened whiten_stream(const std::vector<std::array<Cplx, kTermsMax>> &basis, const Whitener &wa,
                       const Whitener &wc, bool cross) {
  Whitened out;
  const int len = int(basis.size());
  out.v.resize(len);
  out.vc.resize(len);
  for (int s = 0; s < len; ++s) {
    for (int k = 0; k < kOrdersAll; ++k) {
      i128 re = 0;
      i128 im = 0;
      for (int j = 0; j <= k; ++j) {
        re += i128(wa.wt[k][j]) * basis[s][j].re;
        im += i128(wa.wt[k][j]) * basis[s][j].im;
      }
      bool sat = false;
      out.v[s][k].re = int64_t(sat_bits(rnd_s(re, kWtFrac + wa.g[k]), kVBits, &sat));
      out.v[s][k].im = int64_t(sat_bits(rnd_s(im, kWtFrac + wa.g[k]), kVBits, &sat));
      out.vsat += sat;
    }
    if (!cross) continue;

    // Cross values of the warm-up samples are never used, so only U sets V_SAT.
    for (int lag = 0; lag < kCrossOffsets; ++lag) {
      for (int a = 0; a < kCrossOrders; ++a) {
        i128 re = 0;
        i128 im = 0;
        for (int b = 0; b <= a; ++b) {
          const Cplx &bc = basis[s][kAligned + 4 * b + lag];
          re += i128(wc.wt[a][b]) * bc.re;
          im += i128(wc.wt[a][b]) * bc.im;
        }
        bool sat = false;
        Cplx &v = out.vc[s][4 * a + lag];
        v.re = int64_t(sat_bits(rnd_s(re, kWtFrac + wc.g[a]), kVBits, &sat));
        v.im = int64_t(sat_bits(rnd_s(im, kWtFrac + wc.g[a]), kVBits, &sat));
        if (s >= kWarm) out.vsat += sat;
      }
    }
  }
  return out;
}

// LMS
Cplx lms_step(const Cplx *v, const Cplx &e0, const Cplx *a_pred, Cplx *a, const int *shift, int nterms,
              LmsTrace *trace) {
  i128 p_re = 0;
  i128 p_im = 0;
  for (int i = 0; i < nterms; ++i) {
    const i128 are = asr128(a_pred[i].re, kAShift);
    const i128 aim = asr128(a_pred[i].im, kAShift);
    p_re += v[i].re * are - v[i].im * aim;
    p_im += v[i].re * aim + v[i].im * are;
  }
  bool esat = false;
  Cplx e;
  e.re = int64_t(sat_bits(e0.re - asr128(p_re + pow2(kPShift - 1), kPShift), kYqBits, &esat));
  e.im = int64_t(sat_bits(e0.im - asr128(p_im + pow2(kPShift - 1), kPShift), kYqBits, &esat));
  if (trace) {
    trace->e_sat += esat;
    const int64_t pm = int64_t(abs128(p_re) > abs128(p_im) ? abs128(p_re) : abs128(p_im));
    if (pm > trace->p_max) trace->p_max = pm;
    const int64_t em = abs64(e.re) > abs64(e.im) ? abs64(e.re) : abs64(e.im);
    if (em > trace->e_max) trace->e_max = em;
  }

  for (int i = 0; i < nterms; ++i) {
    i128 d_re = i128(v[i].re) * e.re + i128(v[i].im) * e.im;
    i128 d_im = i128(v[i].re) * e.im - i128(v[i].im) * e.re;
    const int s = shift[i];
    if (s > kStepMin) {
      d_re = asr128(d_re + pow2(s - 7), s - 6);
      d_im = asr128(d_im + pow2(s - 7), s - 6);
    }
    bool asat = false;
    a[i].re = int64_t(sat_bits(a[i].re + d_re, kABits, &asat));
    a[i].im = int64_t(sat_bits(a[i].im + d_im, kABits, &asat));
    if (trace) {
      trace->a_sat += asat;
      const int64_t am = abs64(a[i].re) > abs64(a[i].im) ? abs64(a[i].re) : abs64(a[i].im);
      if (am > trace->a_max) trace->a_max = am;
    }
  }
  return e;
}

std::array<Cplx, kTermsMax> lms(const Whitened &wv, const std::vector<Cplx> &e0, const LmsSettings &s, int nterms,
                                LmsTrace *trace) {
  int shift[kTermsMax];
  for (int i = 0; i < kTermsMax; ++i) shift[i] = step_of(s, order_of_term(i));
  std::array<Cplx, kTermsMax> a{};
  const int passes = passes_of(s);
  for (int pass = 0; pass < passes; ++pass) {
    // every update of the previous pass is in place at the start of a pass
    const std::array<Cplx, kTermsMax> a_start = a;
    std::array<std::array<Cplx, kTermsMax>, kUpdDly + 1> after{};
    for (int u = 0; u < kUseLen; ++u) {
      const int smp = kWarm + u;
      Cplx v[kTermsMax];
      for (int m = 0; m < kTaps; ++m) {
        for (int k = 0; k < kOrdersAll; ++k) v[7 * m + k] = wv.v[smp - m][k];
      }
      for (int c = 0; c < kCross; ++c) v[kAligned + c] = wv.vc[smp][c];
      const int slot = u % (kUpdDly + 1);
      const std::array<Cplx, kTermsMax> pred = (u > kUpdDly) ? after[slot] : a_start;
      lms_step(v, e0[smp], pred.data(), a.data(), shift, nterms, trace);
      after[slot] = a;
    }
  }
  return a;
}

// WRITE-BACK
Candidate candidate(const std::array<Cplx, kTermsMax> &a, const Whitener &wa, const Whitener &wc, const Bank &bank,
                    int leak, int nterms) {
  Candidate c;

  // aligned terms
  for (int m = 0; m < kTaps; ++m) {
    for (int j = 0; j < kOrdersAll; ++j) {
      i128 re = 0;
      i128 im = 0;
      for (int k = j; k < kOrdersAll; ++k) {
        re += rnd_s(i128(wa.wt[k][j]) * a[7 * m + k].re, kMapShift + wa.g[k]);
        im += rnd_s(i128(wa.wt[k][j]) * a[7 * m + k].im, kMapShift + wa.g[k]);
      }
      c.dc[7 * m + j].re = int64_t(re);
      c.dc[7 * m + j].im = int64_t(im);
    }
  }

  // cross terms
  if (nterms > kAligned) {
    for (int lag = 0; lag < kCrossOffsets; ++lag) {
      for (int b = 0; b < kCrossOrders; ++b) {
        i128 re = 0;
        i128 im = 0;
        for (int a2 = b; a2 < kCrossOrders; ++a2) {
          const Cplx &av = a[kAligned + 4 * a2 + lag];
          re += rnd_s(i128(wc.wt[a2][b]) * av.re, kMapShift + wc.g[a2]);
          im += rnd_s(i128(wc.wt[a2][b]) * av.im, kMapShift + wc.g[a2]);
        }
        c.dc[kAligned + 4 * b + lag].re = int64_t(re);
        c.dc[kAligned + 4 * b + lag].im = int64_t(im);
      }
    }
  }

  // leakage, the change and saturation
  const int l = leak < kLeakMin ? kLeakMin : leak;
  for (int i = 0; i < nterms; ++i) {
    const int64_t cr = bank[i].c;
    const int64_t ci = bank[i].d;
    bool sat_re = false;
    bool sat_im = false;
    const i128 dre = rnd_s(c.dc[i].re, kDcFrac);
    const i128 dim = rnd_s(c.dc[i].im, kDcFrac);
    c.cand[i].c = int32_t(sat_bits(i128(cr) - asr128(i128(cr) + pow2(l - 1), l) + dre, kCoefBits, &sat_re));
    c.cand[i].d = int32_t(sat_bits(i128(ci) - asr128(i128(ci) + pow2(l - 1), l) + dim, kCoefBits, &sat_im));
    c.csat = c.csat || sat_re || sat_im;
    c.csat_parts += int(sat_re) + int(sat_im);
  }
  c.norm = coef_norm(c.cand, nterms);
  return c;
}

uint32_t coef_norm(const std::array<Coef, kTermsMax> &cand, int nterms) {
  uint64_t sum = 0;
  for (int i = 0; i < nterms; ++i) {
    sum += uint64_t(int64_t(cand[i].c) * cand[i].c) + uint64_t(int64_t(cand[i].d) * cand[i].d);
  }
  return uint32_t(sum >> kNormShift);
}

}  // namespace tmo
