// Bit-exact reference of the adaptation arithmetic of tmo_lms_core, with a double-precision
// twin of the same recursion, called from the unit testbench through DPI-C.

#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "../../model/tmo_datapath.h"

namespace {

using i128 = __int128;
using cd = std::complex<double>;

// SIZES
constexpr int kSamples = 3076;  // stream samples 508 .. 3583
constexpr int kWarm = 4;
constexpr int kOrders = 7;
constexpr int kTerms = 47;
constexpr int kAligned = 35;
constexpr int kSums = 28;  // order pairs j <= k, at k(k + 1)/2 + j

// ARITHMETIC HELPERS
i128 pow2(int s) { return i128(1) << s; }

i128 rnd_s(i128 v, int s) { return s > 0 ? (v + pow2(s - 1)) >> s : v * pow2(-s); }

bool fits(i128 v, int bits) { return v >= -pow2(bits - 1) && v < pow2(bits - 1); }

i128 sat(i128 v, int bits, bool *flag) {
  if (v >= pow2(bits - 1)) {
    *flag = true;
    return pow2(bits - 1) - 1;
  }
  if (v < -pow2(bits - 1)) {
    *flag = true;
    return -pow2(bits - 1);
  }
  return v;
}

int lead(i128 v) {
  if (v < 0) v = ~v;
  int pos = -1;
  while (v > 0) {
    v >>= 1;
    ++pos;
  }
  return pos;
}

i128 rnd40(i128 a, i128 b) { return (a * b + pow2(39)) >> 40; }

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

// BLOCK SETTINGS AND STIMULUS
struct Block {
  bool cross = true;
  int sum_shift = 0;  // the whitening reads the sums shifted down, to provoke saturation
  uint32_t shift = 0;
  int step[kOrders] = {};
  int passes = 1;
  std::vector<Cplx> x;   // S16
  std::vector<Cplx> e0;  // S20, Q2
};

// EXPECTED VALUES
struct Matrix {
  int n = 0;
  int base = 0;
  i128 l[7][7] = {};   // L before the transform
  i128 w[7][7] = {};   // W = L^-1
  i128 d[7] = {};
  int64_t wt[7][7] = {};
  int g[7] = {};
};

struct Expect {
  int64_t px = 0;
  int64_t pe = 0;
  int64_t blk_err = 0;
  int64_t sum[kSums] = {};
  int64_t white[kSums] = {};  // sums that the whitening reads
  int q[kOrders] = {};
  bool reject = false;
  Matrix al;
  Matrix cr;
  std::vector<std::vector<Cplx>> a_pass;
  Cplx dc[kTerms];
  bool vsat = false;
  double dc_rel_err = 0.0;
  double dc_rel_err_clip = 0.0;
  double effect_rel_err = 0.0;  // of sum_i b_i dc_i over the block
  double dc_norm = 0.0;
  double a_rel_err = 0.0;
};

Block g_block;
Expect g_exp;

// BASIS OF THE STREAM
// Tap-0 basis of orders 0 to 6 and the cross basis of each sample, from the datapath model.
struct SampleBasis {
  Cplx b[kOrders];
  Cplx bc[4][4];  // order 1 .. 3 at index 1 .. 3, lag index j
  Cplx full[kTerms];  // every datapath term, for the effect of a coefficient change
};

std::vector<SampleBasis> stream_basis(const Block &blk) {
  std::vector<SampleBasis> out(kSamples);
  tmo::Datapath dp(blk.cross);
  tmo::Bank bank{};
  tmo::BeatSettings set;
  set.shift = blk.shift;
  for (int s = 0; s < kSamples; ++s) {
    tmo::SampleTrace t;
    t.x.re = blk.x[s].re;
    t.x.im = blk.x[s].im;
    dp.sample(t, set, bank, true);
    for (int k = 0; k < kOrders; ++k) out[s].b[k] = Cplx{t.basis[k].re, t.basis[k].im};
    for (int i = 0; i < kTerms; ++i) out[s].full[i] = Cplx{t.basis[i].re, t.basis[i].im};
    for (int k = 1; k <= 3; ++k) {
      for (int j = 0; j < 4; ++j) {
        const auto &v = t.basis[tmo::cross_index(k, j)];
        out[s].bc[k][j] = Cplx{v.re, v.im};
      }
    }
  }
  return out;
}

// orders whose g took the lower limit H, over the run
int g_half_limited = 0;

int pair_index(int j, int k) { return j <= k ? k * (k + 1) / 2 + j : j * (j + 1) / 2 + k; }

int step_of_term(const Block &blk, int i) {
  const int k = i < kAligned ? i % 7 : 1 + (i - kAligned) / 4;
  return blk.step[k] < 6 ? 6 : blk.step[k];
}

// WHITENING OF ONE MATRIX
bool factor(const Expect &ex, int base, int n, Matrix &mx) {
  mx.n = n;
  mx.base = base;
  auto mprime = [&](int oj, int ok, bool *bad) {
    const int z = 40 - ex.q[oj] - ex.q[ok];
    const i128 v = rnd_s(ex.white[pair_index(oj, ok)], -z);
    if (!fits(v, 48)) *bad = true;
    return v;
  };
  bool bad = false;
  i128 u[7] = {};
  for (int i = 0; i < n; ++i) {
    for (int j = 0; j < i; ++j) {
      i128 acc = mprime(base + i, base + j, &bad);
      for (int k = 0; k < j; ++k) acc -= rnd40(u[k], mx.l[j][k]);
      if (bad || !fits(acc, 48)) return false;
      u[j] = acc;
      const i128 mag = (acc < 0 ? -acc : acc) * pow2(40);
      const i128 quo = mag / mx.d[j];
      if (quo >= pow2(48)) return false;
      const i128 l = acc < 0 ? -quo : quo;
      if (!fits(l, 48)) return false;
      mx.l[i][j] = l;
    }
    i128 acc = mprime(base + i, base + i, &bad);
    for (int k = 0; k < i; ++k) acc -= rnd40(u[k], mx.l[i][k]);
    if (bad || !fits(acc, 48) || acc <= 0) return false;
    mx.d[i] = acc;
  }

  // transform
  for (int j = 0; j < n; ++j) mx.w[j][j] = pow2(40);
  for (int i = 1; i < n; ++i) {
    for (int j = 0; j < i; ++j) {
      i128 acc = 0;
      for (int k = j; k < i; ++k) acc -= rnd40(mx.l[i][k], mx.w[k][j]);
      if (!fits(acc, 48)) return false;
      mx.w[i][j] = acc;
    }
  }
  for (int k = 0; k < n; ++k) {
    for (int j = 0; j <= k; ++j) {
      const i128 v = rnd_s(mx.w[k][j], 24 - ex.q[base + k] + ex.q[base + j]);
      if (!fits(v, 24)) return false;
      mx.wt[k][j] = int64_t(v);
    }
    const int dk = lead(mx.d[k]) - 40;
    const int half = ((dk + 1) >> 1) < -4 ? -4 : ((dk + 1) >> 1);
    if (half != ((dk + 1) >> 1)) ++g_half_limited;
    const int g = ex.q[base + k] - 18 + half;
    mx.g[k] = g < -13 ? -13 : g;
  }
  return true;
}

// WHITENED BASIS OF ONE SAMPLE
struct Whitened {
  Cplx v[kOrders];
  Cplx vc[4][4];
  bool sat_al = false;
  bool sat_cr = false;
};

int64_t whiten_one(const Matrix &mx, int k, const int64_t *b, bool *flag) {
  i128 acc = 0;
  for (int j = 0; j <= k; ++j) acc += i128(mx.wt[k][j]) * b[j];
  return int64_t(sat(rnd_s(acc, 16 + mx.g[k]), 18, flag));
}

Whitened whiten_sample(const Expect &ex, const SampleBasis &sb, bool cross) {
  Whitened w;
  int64_t re[7], im[7];
  for (int k = 0; k < kOrders; ++k) {
    re[k] = sb.b[k].re;
    im[k] = sb.b[k].im;
  }
  for (int k = 0; k < kOrders; ++k) {
    w.v[k].re = whiten_one(ex.al, k, re, &w.sat_al);
    w.v[k].im = whiten_one(ex.al, k, im, &w.sat_al);
  }
  if (cross) {
    for (int j = 0; j < 4; ++j) {
      int64_t cre[3], cim[3];
      for (int k = 0; k < 3; ++k) {
        cre[k] = sb.bc[k + 1][j].re;
        cim[k] = sb.bc[k + 1][j].im;
      }
      for (int k = 0; k < 3; ++k) {
        w.vc[k + 1][j].re = whiten_one(ex.cr, k, cre, &w.sat_cr);
        w.vc[k + 1][j].im = whiten_one(ex.cr, k, cim, &w.sat_cr);
      }
    }
  }
  return w;
}

// DOUBLE-PRECISION TWIN
// The same recursion with exact transforms and no rounding. The scales q and g are taken from
// the fixed-point block, so both compute in the same units.
struct DMatrix {
  double wt[7][7] = {};  // Wt in units of 2^-16
};

bool dfactor(const Expect &ex, int base, int n, DMatrix &dm) {
  double m[7][7];
  for (int j = 0; j < n; ++j) {
    for (int k = 0; k < n; ++k) {
      const int oj = base + j, ok = base + k;
      m[j][k] = std::ldexp(double(ex.white[pair_index(oj, ok)]), -ex.q[oj] - ex.q[ok]);
    }
  }
  double l[7][7] = {}, d[7] = {}, u[7][7] = {};
  for (int i = 0; i < n; ++i) {
    l[i][i] = 1.0;
    for (int j = 0; j < i; ++j) {
      double acc = m[i][j];
      for (int k = 0; k < j; ++k) acc -= u[i][k] * l[j][k];
      u[i][j] = acc;
      l[i][j] = acc / d[j];
    }
    double acc = m[i][i];
    for (int k = 0; k < i; ++k) acc -= u[i][k] * l[i][k];
    if (acc <= 0) return false;
    d[i] = acc;
  }
  double w[7][7] = {};
  for (int j = 0; j < n; ++j) w[j][j] = 1.0;
  for (int i = 1; i < n; ++i) {
    for (int j = 0; j < i; ++j) {
      double acc = 0;
      for (int k = j; k < i; ++k) acc -= l[i][k] * w[k][j];
      w[i][j] = acc;
    }
  }
  for (int k = 0; k < n; ++k) {
    for (int j = 0; j <= k; ++j) dm.wt[k][j] = std::ldexp(w[k][j], 16 + ex.q[base + k] - ex.q[base + j]);
  }
  return true;
}

// With clip set, each whitened component is clipped to the S18 range like the fixed point,
// which separates the rounding error of the formats from the effect of saturation.
double clip18(double v) { return v > 131071.0 ? 131071.0 : (v < -131072.0 ? -131072.0 : v); }

cd clip_cd(cd v) { return cd(clip18(v.real()), clip18(v.imag())); }

void double_twin(const Block &blk, const std::vector<SampleBasis> &sb, Expect &ex, bool clip) {
  DMatrix da, dc;
  if (!dfactor(ex, 0, 7, da)) return;
  if (blk.cross && !dfactor(ex, 1, 3, dc)) return;
  const int nterms = blk.cross ? kTerms : kAligned;

  // whitened basis in double
  std::vector<std::vector<cd>> v(kSamples, std::vector<cd>(kTerms));
  std::vector<std::vector<cd>> v0(kSamples, std::vector<cd>(kOrders));
  for (int s = 0; s < kSamples; ++s) {
    for (int k = 0; k < kOrders; ++k) {
      cd acc = 0;
      for (int j = 0; j <= k; ++j) acc += da.wt[k][j] * cd(double(sb[s].b[j].re), double(sb[s].b[j].im));
      v0[s][k] = std::ldexp(1.0, -(16 + ex.al.g[k])) * acc;
      if (clip) v0[s][k] = clip_cd(v0[s][k]);
    }
  }
  for (int s = kWarm; s < kSamples; ++s) {
    for (int m = 0; m < 5; ++m) {
      for (int k = 0; k < kOrders; ++k) v[s][7 * m + k] = v0[s - m][k];
    }
    if (blk.cross) {
      for (int k = 1; k <= 3; ++k) {
        for (int j = 0; j < 4; ++j) {
          cd acc = 0;
          for (int kk = 1; kk <= k; ++kk) {
            acc += dc.wt[k - 1][kk - 1] * cd(double(sb[s].bc[kk][j].re), double(sb[s].bc[kk][j].im));
          }
          v[s][kAligned + 4 * (k - 1) + j] = std::ldexp(1.0, -(16 + ex.cr.g[k - 1])) * acc;
          if (clip) v[s][kAligned + 4 * (k - 1) + j] = clip_cd(v[s][kAligned + 4 * (k - 1) + j]);
        }
      }
    }
  }

  // LMS with the same update delay
  std::vector<cd> a(kTerms, 0.0);
  std::vector<std::vector<cd>> pending;
  for (int pass = 0; pass < blk.passes; ++pass) {
    pending.clear();
    for (int s = kWarm; s < kSamples; ++s) {
      if (pending.size() == 3) {
        for (int i = 0; i < nterms; ++i) a[i] += pending.front()[i];
        pending.erase(pending.begin());
      }
      cd p = 0;
      for (int i = 0; i < nterms; ++i) p += v[s][i] * (a[i] / 65536.0);
      const cd e = cd(double(blk.e0[s].re), double(blk.e0[s].im)) - p / 16384.0;
      std::vector<cd> du(kTerms, 0.0);
      for (int i = 0; i < nterms; ++i) du[i] = std::conj(v[s][i]) * e * std::ldexp(1.0, -(step_of_term(blk, i) - 6));
      pending.push_back(du);
    }
    for (auto &du : pending) {
      for (int i = 0; i < nterms; ++i) a[i] += du[i];
    }
  }

  // mapping back
  cd dcd[kTerms] = {};
  for (int m = 0; m < 5; ++m) {
    for (int j = 0; j < kOrders; ++j) {
      cd acc = 0;
      for (int k = j; k < kOrders; ++k) acc += da.wt[k][j] * a[7 * m + k] * std::ldexp(1.0, -(22 + ex.al.g[k]));
      dcd[7 * m + j] = acc;
    }
  }
  if (blk.cross) {
    for (int kp = 1; kp <= 3; ++kp) {
      for (int j = 0; j < 4; ++j) {
        cd acc = 0;
        for (int k = kp; k <= 3; ++k) {
          acc += dc.wt[k - 1][kp - 1] * a[kAligned + 4 * (k - 1) + j] * std::ldexp(1.0, -(22 + ex.cr.g[k - 1]));
        }
        dcd[kAligned + 4 * (kp - 1) + j] = acc;
      }
    }
  }
  double num = 0, den = 0, anum = 0, aden = 0;
  for (int i = 0; i < nterms; ++i) {
    num += std::norm(cd(double(ex.dc[i].re), double(ex.dc[i].im)) - dcd[i]);
    den += std::norm(dcd[i]);
    const auto &af = ex.a_pass.back()[i];
    anum += std::norm(cd(double(af.re), double(af.im)) - a[i]);
    aden += std::norm(a[i]);
  }
  if (clip) {
    ex.dc_rel_err_clip = den > 0 ? std::sqrt(num / den) : 0.0;
  } else {
    double enum_ = 0, eden = 0;
    for (int s = kWarm; s < kSamples; ++s) {
      cd diff = 0, ref = 0;
      for (int i = 0; i < nterms; ++i) {
        const cd b(double(sb[s].full[i].re), double(sb[s].full[i].im));
        diff += b * (cd(double(ex.dc[i].re), double(ex.dc[i].im)) - dcd[i]);
        ref += b * dcd[i];
      }
      enum_ += std::norm(diff);
      eden += std::norm(ref);
    }
    ex.effect_rel_err = eden > 0 ? std::sqrt(enum_ / eden) : 0.0;
    ex.dc_rel_err = den > 0 ? std::sqrt(num / den) : 0.0;
    ex.dc_norm = std::sqrt(den);
    ex.a_rel_err = aden > 0 ? std::sqrt(anum / aden) : 0.0;
  }
}

// FIXED-POINT BLOCK
void run_block(const Block &blk, Expect &ex) {
  ex = Expect{};
  const auto sb = stream_basis(blk);
  const int nterms = blk.cross ? kTerms : kAligned;

  // pre-pass
  i128 sum[kSums] = {};
  for (int s = kWarm; s < kSamples; ++s) {
    ex.px += blk.x[s].re * blk.x[s].re + blk.x[s].im * blk.x[s].im;
    ex.pe += blk.e0[s].re * blk.e0[s].re + blk.e0[s].im * blk.e0[s].im;
    for (int k = 0; k < kOrders; ++k) {
      for (int j = 0; j <= k; ++j) {
        sum[pair_index(j, k)] += i128(sb[s].b[j].re) * sb[s].b[k].re + i128(sb[s].b[j].im) * sb[s].b[k].im;
      }
    }
  }
  for (int p = 0; p < kSums; ++p) {
    ex.sum[p] = int64_t(sum[p]);
    ex.white[p] = ex.sum[p] >> blk.sum_shift;
  }
  if (ex.px == 0) {
    ex.blk_err = 0xFFFFFFFFll;
  } else {
    const i128 quo = (i128(ex.pe) << 20) / ex.px;
    ex.blk_err = quo >= pow2(32) ? 0xFFFFFFFFll : int64_t(quo);
  }

  // whitening
  for (int k = 0; k < kOrders; ++k) ex.q[k] = (lead(ex.white[pair_index(k, k)]) + 1) >> 1;
  if (!factor(ex, 0, 7, ex.al) || (blk.cross && !factor(ex, 1, 3, ex.cr))) {
    ex.reject = true;
    return;
  }

  // whitened basis of every sample
  std::vector<Whitened> wv(kSamples);
  for (int s = 0; s < kSamples; ++s) {
    wv[s] = whiten_sample(ex, sb[s], blk.cross);
  }

  // main passes
  std::vector<Cplx> a(kTerms);
  std::vector<std::vector<Cplx>> pend;
  for (int pass = 0; pass < blk.passes; ++pass) {
    pend.clear();
    for (int s = kWarm; s < kSamples; ++s) {
      if (pend.size() == 3) {
        for (int i = 0; i < nterms; ++i) {
          bool f = false;
          a[i].re = int64_t(sat(i128(a[i].re) + pend.front()[i].re, 40, &f));
          a[i].im = int64_t(sat(i128(a[i].im) + pend.front()[i].im, 40, &f));
        }
        pend.erase(pend.begin());
      }
      Cplx vs[kTerms];
      for (int i = 0; i < nterms; ++i) {
        if (i < kAligned) {
          const int m = i / 7, k = i % 7;
          vs[i] = wv[s - m].v[k];
        } else {
          const int k = 1 + (i - kAligned) / 4, j = (i - kAligned) % 4;
          vs[i] = wv[s].vc[k][j];
        }
      }
      i128 pre = 0, pim = 0;
      for (int i = 0; i < nterms; ++i) {
        const i128 ar = i128(a[i].re) >> 16, ai = i128(a[i].im) >> 16;
        pre += vs[i].re * ar - vs[i].im * ai;
        pim += vs[i].re * ai + vs[i].im * ar;
      }
      bool f = false;
      const int64_t er = int64_t(sat(blk.e0[s].re - ((pre + pow2(13)) >> 14), 20, &f));
      const int64_t ei = int64_t(sat(blk.e0[s].im - ((pim + pow2(13)) >> 14), 20, &f));
      std::vector<Cplx> upd(kTerms);
      for (int i = 0; i < nterms; ++i) {
        const i128 dre = i128(vs[i].re) * er + i128(vs[i].im) * ei;
        const i128 dim = i128(vs[i].re) * ei - i128(vs[i].im) * er;
        const int st = step_of_term(blk, i);
        upd[i].re = int64_t(st > 6 ? (dre + pow2(st - 7)) >> (st - 6) : dre);
        upd[i].im = int64_t(st > 6 ? (dim + pow2(st - 7)) >> (st - 6) : dim);
      }
      pend.push_back(upd);
    }
    for (auto &du : pend) {
      for (int i = 0; i < nterms; ++i) {
        bool f = false;
        a[i].re = int64_t(sat(i128(a[i].re) + du[i].re, 40, &f));
        a[i].im = int64_t(sat(i128(a[i].im) + du[i].im, 40, &f));
      }
    }
    ex.a_pass.push_back(a);
  }

  // saturated whitened values that the passes read
  for (int s = 0; s < kSamples; ++s) {
    if (wv[s].sat_al || (s >= kWarm && wv[s].sat_cr)) ex.vsat = true;
  }

  // coefficient change
  for (int m = 0; m < 5; ++m) {
    for (int j = 0; j < kOrders; ++j) {
      i128 re = 0, im = 0;
      for (int k = j; k < kOrders; ++k) {
        const i128 ar = a[7 * m + k].re, ai = a[7 * m + k].im;
        re += rnd_s(ex.al.wt[k][j] * ar, 22 + ex.al.g[k]);
        im += rnd_s(ex.al.wt[k][j] * ai, 22 + ex.al.g[k]);
      }
      ex.dc[7 * m + j] = Cplx{int64_t(re), int64_t(im)};
    }
  }
  if (blk.cross) {
    for (int kp = 1; kp <= 3; ++kp) {
      for (int j = 0; j < 4; ++j) {
        i128 re = 0, im = 0;
        for (int k = kp; k <= 3; ++k) {
          const int t = kAligned + 4 * (k - 1) + j;
          const i128 ar = a[t].re, ai = a[t].im;
          re += rnd_s(ex.cr.wt[k - 1][kp - 1] * ar, 22 + ex.cr.g[k - 1]);
          im += rnd_s(ex.cr.wt[k - 1][kp - 1] * ai, 22 + ex.cr.g[k - 1]);
        }
        ex.dc[kAligned + 4 * (kp - 1) + j] = Cplx{int64_t(re), int64_t(im)};
      }
    }
  }
  double_twin(blk, sb, ex, false);
  double_twin(blk, sb, ex, true);
}

// STIMULUS
// x is a complex Gaussian, a filtered Gaussian, a multi-tone, a single tone or zero, at an RMS
// level in dBFS. The error is that of a memory amplifier with Rapp AM/AM and AM/PM, seen
// through the loop gain as the alignment would normalise it.
int64_t clip(double v, int bits) {
  const double hi = std::ldexp(1.0, bits - 1) - 1, lo = -std::ldexp(1.0, bits - 1);
  double r = std::floor(v + 0.5);
  return int64_t(r > hi ? hi : (r < lo ? lo : r));
}

void make_stimulus(Block &blk, int seed, int kind, double level_db) {
  std::mt19937_64 rng(uint64_t(seed) * 7919u + 17u);
  std::normal_distribution<double> norm(0.0, 1.0);
  std::uniform_real_distribution<double> unif(0.0, 1.0);
  const int total = kSamples + 16;
  std::vector<cd> u(total);
  const double rms = std::pow(10.0, level_db / 20.0);
  if (kind == 0 || kind == 1) {
    std::vector<cd> w(total + 32);
    for (auto &c : w) c = cd(norm(rng), norm(rng)) / std::sqrt(2.0);
    for (int n = 0; n < total; ++n) {
      if (kind == 0) {
        u[n] = w[n];
      } else {
        // 33-tap windowed sinc at 0.35 of the sample rate
        cd acc = 0;
        for (int t = 0; t < 33; ++t) {
          const double x = t - 16;
          const double h = (x == 0 ? 0.7 : std::sin(0.7 * M_PI * x) / (M_PI * x)) *
                           (0.54 + 0.46 * std::cos(M_PI * x / 16.5));
          acc += h * w[n + t];
        }
        u[n] = acc;
      }
    }
  } else if (kind == 2) {
    const int tones = 7;
    double f[tones], ph[tones];
    for (int t = 0; t < tones; ++t) {
      f[t] = (unif(rng) - 0.5) * 0.4;
      ph[t] = unif(rng) * 2 * M_PI;
    }
    for (int n = 0; n < total; ++n) {
      for (int t = 0; t < tones; ++t) u[n] += std::polar(1.0, 2 * M_PI * f[t] * n + ph[t]);
    }
  } else if (kind == 3) {
    for (int n = 0; n < total; ++n) u[n] = std::polar(1.0, 2 * M_PI * 0.0173 * n);
  }
  double p = 0;
  for (auto &c : u) p += std::norm(c);
  p = p > 0 ? std::sqrt(p / total) : 1.0;
  for (auto &c : u) c *= rms / p;

  // Peaks are clipped 8 dB above the RMS, as the shifts of the basis assume.
  const double peak = rms * std::pow(10.0, 8.0 / 20.0);
  for (auto &c : u) {
    if (std::abs(c) > peak) c *= peak / std::abs(c);
  }

  // quantized input
  std::vector<cd> xq(total);
  blk.x.assign(kSamples, Cplx{});
  for (int n = 0; n < total; ++n) {
    xq[n] = cd(double(clip(u[n].real() * 32768.0, 16)), double(clip(u[n].imag() * 32768.0, 16))) / 32768.0;
  }

  // amplifier
  const cd f1(-0.10, 0.05);
  std::vector<cd> y(total);
  for (int n = 2; n < total; ++n) {
    const cd z = xq[n] + f1 * xq[n - 1] + 0.02 * xq[n - 2];
    const double a = std::abs(z);
    const double asat = 0.55;
    const double g = 1.0 / std::pow(1.0 + std::pow(a / asat, 4.0), 0.25);
    const double pm = 0.35 * a * a / (1.0 + 4.0 * a * a);
    y[n] = z * g * std::polar(1.0, pm) + cd(norm(rng), norm(rng)) * 2e-5;
  }
  cd num = 0;
  double den = 0;
  for (int n = 2; n < total; ++n) {
    num += y[n] * std::conj(xq[n]);
    den += std::norm(xq[n]);
  }
  const cd gain = den > 0 ? num / den : cd(1.0, 0.0);
  blk.e0.assign(kSamples, Cplx{});
  for (int s = 0; s < kSamples; ++s) {
    const int n = s + 16;
    blk.x[s].re = int64_t(std::lround(xq[n].real() * 32768.0));
    blk.x[s].im = int64_t(std::lround(xq[n].imag() * 32768.0));
    const cd yn = y[n] / gain * 32768.0 * 4.0;
    const int64_t ynr = clip(yn.real(), 20), yni = clip(yn.imag(), 20);
    bool f = false;
    blk.e0[s].re = int64_t(sat(i128(blk.x[s].re) * 4 - ynr, 20, &f));
    blk.e0[s].im = int64_t(sat(i128(blk.x[s].im) * 4 - yni, 20, &f));
  }
}

}  // namespace

// DPI-C ENTRY POINTS
extern "C" {

int lms_ref_half_limited() { return g_half_limited; }

// kind: 0 Gaussian, 1 filtered Gaussian, 2 multi-tone, 3 single tone, 4 zero input
int lms_ref_block(int seed, int kind, int level_cdb, int cross, int shift, long long step, int passes,
                  int sum_shift) {
  g_block = Block{};
  g_block.cross = cross != 0;
  g_block.sum_shift = sum_shift;
  g_block.shift = uint32_t(shift) & 0xFFFFFF;
  for (int k = 0; k < kOrders; ++k) g_block.step[k] = int((step >> (5 * k)) & 31);
  g_block.passes = passes < 1 ? 1 : (passes > 3 ? 3 : passes);  // LMS_CFG: 0 acts as 1, above 3 as 3
  make_stimulus(g_block, seed, kind == 4 ? -1 : kind, level_cdb / 100.0);
  if (kind == 4) {
    for (auto &c : g_block.x) c = Cplx{};
    for (auto &c : g_block.e0) c = Cplx{};
  }
  if (kind == 5) {
    // error far above the reference, so BLK_ERR saturates
    std::mt19937_64 rng(uint64_t(seed) + 99u);
    std::uniform_int_distribution<int64_t> big(-(int64_t(1) << 19), (int64_t(1) << 19) - 1);
    for (auto &c : g_block.e0) c = Cplx{big(rng), big(rng)};
  }
  run_block(g_block, g_exp);
  return g_exp.reject ? 1 : 0;
}

// Whitening alone, of order-pair sums made up for the test. mode: 0 a well-conditioned Gram
// matrix, 1 a nearly collinear one, 2 an indefinite symmetric matrix, 3 order powers rising
// over 2^36, 4 an order of zero power, 5 entries near the S50 limit, 6 small powers with
// large cross sums, 7 orders that differ by a fraction 2^-(4 + seed % 12) of a common part,
// 8 orders that differ from a common part by random fractions 2^-1 to 2^-9.
int lms_ref_whiten(int seed, int mode, int cross) {
  g_exp = Expect{};
  std::mt19937_64 rng(uint64_t(seed) * 104729u + uint64_t(mode) * 131u + 7u);
  std::uniform_int_distribution<int64_t> unit(-(int64_t(1) << 22), int64_t(1) << 22);
  double mat[7][7] = {};
  if (mode == 6) {
    std::uniform_real_distribution<double> uni(-1.0, 1.0);
    for (int k = 0; k < kOrders; ++k) {
      for (int j = 0; j < k; ++j) mat[j][k] = mat[k][j] = uni(rng) * std::ldexp(1.0, 45);
      mat[k][k] = std::ldexp(1.0, 20) * (1.5 + uni(rng));
    }
  } else if (mode == 7 || mode == 8) {
    const int eps = 4 + seed % 12;
    std::uniform_int_distribution<int> frac(1, 9);
    int eps_k[7];
    for (int k = 0; k < kOrders; ++k) eps_k[k] = frac(rng);
    int64_t base[9], part[7][9];
    for (int c = 0; c < 9; ++c) base[c] = unit(rng);
    for (int k = 0; k < kOrders; ++k) {
      for (int c = 0; c < 9; ++c) part[k][c] = unit(rng);
    }
    int64_t a[7][9];
    for (int k = 0; k < kOrders; ++k) {
      for (int c = 0; c < 9; ++c) {
        if (mode == 8) {
          a[k][c] = base[c] + (part[k][c] >> eps_k[k]);
        } else {
          a[k][c] = base[c] + (k % 2 ? (part[k / 2][c] >> eps) : part[k / 2][c] >> 1);
        }
      }
    }
    for (int k = 0; k < kOrders; ++k) {
      for (int j = 0; j < kOrders; ++j) {
        i128 acc = 0;
        for (int c = 0; c < 9; ++c) acc += i128(a[j][c]) * a[k][c];
        mat[j][k] = double(acc);
      }
    }
  } else if (mode == 2 || mode == 5) {
    const double top = mode == 5 ? std::ldexp(1.0, 49) * 0.999 : std::ldexp(1.0, 40);
    std::uniform_real_distribution<double> uni(-1.0, 1.0);
    for (int k = 0; k < kOrders; ++k) {
      for (int j = 0; j <= k; ++j) mat[j][k] = mat[k][j] = uni(rng) * top;
      mat[k][k] = std::fabs(mat[k][k]);
    }
  } else {
    int64_t a[7][9];
    for (int k = 0; k < kOrders; ++k) {
      for (int c = 0; c < 9; ++c) {
        a[k][c] = unit(rng);
        if (mode == 1 && k > 0) a[k][c] = a[0][c] + (unit(rng) >> 12);
        if (mode == 3) a[k][c] >>= 3 * (6 - k);
        if (mode == 4 && k == 3) a[k][c] = 0;
      }
    }
    for (int k = 0; k < kOrders; ++k) {
      for (int j = 0; j < kOrders; ++j) {
        i128 acc = 0;
        for (int c = 0; c < 9; ++c) acc += i128(a[j][c]) * a[k][c];
        mat[j][k] = double(acc);
      }
    }
  }
  for (int k = 0; k < kOrders; ++k) {
    for (int j = 0; j <= k; ++j) g_exp.sum[pair_index(j, k)] = int64_t(std::floor(mat[j][k] + 0.5));
  }
  for (int p = 0; p < kSums; ++p) g_exp.white[p] = g_exp.sum[p];
  for (int k = 0; k < kOrders; ++k) g_exp.q[k] = (lead(g_exp.white[pair_index(k, k)]) + 1) >> 1;
  g_exp.reject = !factor(g_exp, 0, 7, g_exp.al) || (cross && !factor(g_exp, 1, 3, g_exp.cr));
  return g_exp.reject ? 1 : 0;
}

// stream sample s: x as {Q, I}, e0 as {im, re}
long long lms_ref_x(int s) {
  return ((g_block.x[s].im & 0xFFFF) << 16) | (g_block.x[s].re & 0xFFFF);
}

long long lms_ref_e0(int s) {
  return ((g_block.e0[s].im & 0xFFFFF) << 20) | (g_block.e0[s].re & 0xFFFFF);
}

// what: 0 Px, 1 Pe, 2 BLK_ERR, 3 order-pair sum, 4 L, 5 D, 6 W, 7 Wt, 8 g (matrix 0 aligned, 1 cross,
// idx = row * 7 + column), 9 a re, 10 a im (idx = pass * 47 + term), 11 dc re, 12 dc im,
// 13 V_SAT, 14 reject, 15 q, 16 sum that the whitening reads
long long lms_ref_value(int what, int matrix, int idx) {
  const Matrix &mx = matrix ? g_exp.cr : g_exp.al;
  const int r = idx / 7, c = idx % 7;
  switch (what) {
    case 0: return g_exp.px;
    case 1: return g_exp.pe;
    case 2: return g_exp.blk_err;
    case 3: return g_exp.sum[idx];
    case 4: return (long long)mx.l[r][c];
    case 5: return (long long)mx.d[idx];
    case 6: return (long long)mx.w[r][c];
    case 7: return mx.wt[r][c];
    case 8: return mx.g[idx];
    case 9: return g_exp.a_pass[idx / kTerms][idx % kTerms].re;
    case 10: return g_exp.a_pass[idx / kTerms][idx % kTerms].im;
    case 11: return g_exp.dc[idx].re;
    case 12: return g_exp.dc[idx].im;
    case 13: return g_exp.vsat ? 1 : 0;
    case 14: return g_exp.reject ? 1 : 0;
    case 15: return g_exp.q[idx];
    case 16: return g_exp.white[idx];
    default: return 0;
  }
}

double lms_ref_dc_rel_err(void) { return g_exp.dc_rel_err; }
double lms_ref_dc_rel_err_clip(void) { return g_exp.dc_rel_err_clip; }
double lms_ref_dc_norm(void) { return g_exp.dc_norm; }
double lms_ref_a_rel_err(void) { return g_exp.a_rel_err; }
double lms_ref_effect_rel_err(void) { return g_exp.effect_rel_err; }

}
