#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "tmo_adp_model.h"
#include "tmo_aln_model.h"
#include "tmo_block_model.h"
#include "tmo_cap_model.h"
#include "tmo_div_model.h"
#include "tmo_lms_model.h"

using namespace tmo;

namespace {

int g_checks = 0;
int g_fails = 0;

#define CHECK_EQ(a, b)                                                                         \
  do {                                                                                         \
    ++g_checks;                                                                                \
    const long long va = (long long)(a);                                                       \
    const long long vb = (long long)(b);                                                       \
    if (va != vb) {                                                                            \
      ++g_fails;                                                                               \
      std::printf("FAIL %s:%d  %s = %lld, expected %lld\n", __FILE__, __LINE__, #a, va, vb); \
    }                                                                                          \
  } while (0)

#define CHECK(c)                                                      \
  do {                                                                \
    ++g_checks;                                                       \
    if (!(c)) {                                                       \
      ++g_fails;                                                      \
      std::printf("FAIL %s:%d  %s\n", __FILE__, __LINE__, #c);        \
    }                                                                 \
  } while (0)

struct DivCase {
  uint64_t num_hi;
  uint64_t num_lo;
  uint64_t den;
  uint64_t quo;
  int sat;
};

// HAND-COMPUTED VALUES
// Worked out from the formulas of doc/adaptation.rst with Python integers,
// apart from this model.
// divider: N, D, Q, sat
const DivCase kDivCases[] = {
    {0ull, 1000ull, 7ull, 142ull, 0},
    {0ull, 0ull, 5ull, 0ull, 0},
    {0ull, 12345ull, 0ull, 281474976710655ull, 1},
    {2147483648ull, 0ull, 1ull, 281474976710655ull, 1},
    {0ull, 844424930131965ull, 3ull, 281474976710655ull, 0},
    {0ull, 844424930131968ull, 3ull, 281474976710655ull, 1},
    {4294967295ull, 18446744073709551615ull, 281474976710655ull, 281474976710655ull, 1},
};
// parabola: R(-1), R(0), R(+1), then k, A, B, C, den, delta
const int64_t kParabola[][12] = {
    {3000000000ll, -1200000000, 5000000000ll, 400000000, 4100000000ll, 2000000000, 11, 2489088354493ll, 5998610034180ll,
         4961489154053ll, 9093285119628ll, 1113},
    {1000, 0, 500, 0, 1000, 0, 0, 1000000, 250000, 1000000, -3000000, 0},
    {-7, 3, 40, -2, 39, 1, 0, 58, 1604, 1522, 3256, 1841},
    {100, 0, 101, 0, 0, 0, 0, 10000, 10201, 0, 20804, -1968},
    {0, 0, 3, 1, 3, 3, 0, 0, 10, 18, 4, 2048},
    {-120000000000ll, 33333333333ll, -140000000000ll, 30000000000ll, -100000000000ll, 31000000000ll, 16,
         3611462820901ll, 4773029849530ll, 2552056535125ll, 6765080686068ll, -641},
};
const int64_t kTaps[][9] = {
    {1234, -272, 1944, -8308, 53871, 23273, -6400, 1672, -245},
    {0, 1, -6, 23, 65494, 42, -24, 7, 0},
    {2048, -315, 2197, -8835, 39721, 39721, -8835, 2197, -315},
    {4095, -1, 9, -30, 57, 65491, 12, -4, 1},
};
const int64_t kYi[] = {-35722, 37381};
// gain: Re R0, Im R0, Px, then k, Q, Ginv re, Ginv im, reject
const int64_t kGain[][8] = {
    {123456789012ll, -98765432109ll, 8000000000ll, 14, 93118060532512ll, 41431, 33145, 0},
    {5, 3, 1000, 0, 34, 154202352, -92521411, 1},
    {0, 0, 100, 0, 0, 0, 0, 1},
    {-2000000000000ll, 100, 4000000000000ll, 18, 58207668066025ll, -2097151, 0, 0},
    {-8388608, -8388608, 100000000, 0, 140737488355328ll, -6250000, 6250000, 0},
};
const int64_t kWQ[] = {23, 22, 22};
const int64_t kWM[] = {
    644290123283ll, 941358024657ll, 785108024657ll, 941358024657ll, 1570216049313ll, 1375771604931ll, 785108024657ll,
    1375771604931ll, 1242283950687ll
};
const int64_t kWD[] = {644290123283ll, 194818695602ll, 17182703156ll};
const int64_t kWW[] = {-1606472079280ll, 545766125461ll, -1290547373695ll};
const int64_t kWT[] = {65536, -47877, 65536, 16265, -76923, 65536};
const int64_t kWG[] = {5, 3, 1};
const int64_t kE1[] = {32060, -23796};
const int64_t kA1[] = {129695164, -987623196, -64888400, 6701200, 549755813887ll, -549755813888ll};
const int64_t kE2[] = {-524288, 524287};
const int64_t kA2[] = {367262789, -831975118, -9502063400ll, 6692200, 548936614668ll, -549755813888ll};
const int64_t kDC[] = {
    -78238234, -60515180, -11829216, -5295750, -2047458, 2882710, 2089491, -1491207, 4396161, -922635, -419741, 227385,
    -229690, -766274, 20114459, -7930099, 19113239, 11122137, -8438369, -6474168, 86429, 510399, 643698, 2684666,
    390346, -285090, -1137716, 98492, -35992704, 51117487, -1586534, -8635441, 7364849, 2987683, 1633397, 1831168,
    -2633323, -1744873, -34678, 128775, 514323, -956806, 76235432, -18815715, -13618787, 9043194, -3127901, -7729318,
    1643805, -7354, 3688371, 1862427, -504625, -383699, -393702, -92041, 11428189, 40744992, 17411210, -10648727,
    -10027888, 1350721, -1464949, 484139, 577448, -2085953, 350385, 63858, 1258336, 772725, -1101447, -2370344,
    -485046, 1123559, 131356, 1812076, 747757, -2271676, 7742831, 8646690, 3296045, -160472, -1150741, -5127506,
    -5597527, 7934891, -8050360, -6867055, -3236528, -1490034, 1577303, 3886988, 6391135, -6096503
};
const int64_t kCAND[] = {
    -131072, -131072, -128847, -82013, -42461, 19420, 21876, 71819, 79064, -118107, 108428, -44130, -104285, 21474,
    23361, 62975, 67627, -54749, 8180, -54000, 89657, 42769, -121622, 120747, -74434, -83001, -32227, -12017, -120202,
    131071, 62374, 92836, 131071, -53908, -90328, 11059, -58817, 66575, -489, -118253, 49831, -53009, 131071, -53285,
    -131072, 125024, -81497, -131072, -14682, -32991, 41482, 43798, 73280, 104509, 121889, -86499, -45387, 131071,
    26162, 11234, -32845, 127592, 48780, -67940, 104935, -8494, -109407, 69388, -57684, -119990, -18726, -62782, 31859,
    20351, 82444, 92525, 131071, -115574, -53103, -3439, -22296, 31643, 8511, 81726, 39317, -59396, 77912, -47731,
    -116739, 42758, -49759, 131071, 17222, -97898
};
const int64_t kWL[] = {1606472079280ll, 1339824049718ll, 1290547373695ll};
const int64_t kWU[] = {941358024657ll, 785108024657ll, 228667664447ll};
const int kCsat = 10;
const uint32_t kNorm = 1190762932u;
const uint32_t kNorm35 = 954214826u;
const uint64_t kBlkErr[][3] = {
    {123456789012ull, 987654321ull, 131071998ull},
    {5ull, 0ull, 4294967295ull},
    {2251799813685247ull, 1ull, 4294967295ull},
};
const int kQ8[][3] = {
    {1000, 4, 63},
    {-1000, 4, -62},
    {2047, 4, 127},
    {-2049, 4, -128},
    {127, 0, 127},
    {-128, 0, -128},
    {32767, 9, 64},
    {-32768, 9, -64},
    {24, 4, 2},
    {-24, 4, -1},
    {-8, 4, 0},
};

// INPUTS OF THE HAND CASES
constexpr uint32_t kHandShift = 0xB98542;  // s1..s6 = 2, 4, 5, 8, 9, 11
// order-pair sums m_jk of orders 1 to 3, j <= k
const int64_t kPair3[3][3] = {{41234567890123ll, 30123456789012ll, 25123456789024ll},
                              {0, 25123456789012ll, 22012345678901ll},
                              {0, 0, 19876543210987ll}};
const int64_t kPair33Indefinite = 19280246914657ll;  // m_33 that leaves D_2 <= 0

PairSums hand_pairs(int64_t m33) {
  PairSums m{};
  for (int j = 0; j < 3; ++j) {
    for (int k = j; k < 3; ++k) m[1 + j][1 + k] = kPair3[j][k];
  }
  m[3][3] = m33;
  return m;
}

Cplx cx(int64_t re, int64_t im) {
  Cplx c;
  c.re = re;
  c.im = im;
  return c;
}

// ARITHMETIC
void test_divider() {
  for (const DivCase &c : kDivCases) {
    const u128 num = (u128(c.num_hi) << 64) | c.num_lo;
    const DivResult r = divide(num, c.den);
    CHECK_EQ(r.quo, c.quo);
    CHECK_EQ(r.sat, c.sat);
  }
}

void test_q8() {
  for (const auto &c : kQ8) CHECK_EQ(q8(c[0], c[1]), c[2]);
  CHECK_EQ(c8_shift(0), 0);
  CHECK_EQ(c8_shift(127), 0);
  CHECK_EQ(c8_shift(128), 1);
  CHECK_EQ(c8_shift(0x7FFF), 8);
  CHECK_EQ(c8_shift(0x3FFF), 7);
}

void test_parabola() {
  for (const auto &row : kParabola) {
    const std::array<Cplx, 3> r = {{cx(row[0], row[1]), cx(row[2], row[3]), cx(row[4], row[5])}};
    ParabolaTrace t;
    const int64_t delta = parabola(r, &t);
    CHECK_EQ(t.k, row[6]);
    CHECK_EQ(t.sq[0], row[7]);
    CHECK_EQ(t.sq[1], row[8]);
    CHECK_EQ(t.sq[2], row[9]);
    CHECK_EQ(t.den, row[10]);
    CHECK_EQ(delta, row[11]);
  }
}

void test_farrow() {
  for (const auto &row : kTaps) {
    const std::array<int64_t, kFarTaps> h = farrow_taps(row[0]);
    for (int i = 0; i < kFarTaps; ++i) CHECK_EQ(h[i], row[1 + i]);
  }

  // one output: taps of mu = 1234 on samples 100 .. 107 around n = 103
  static std::array<Cplx, kCapLen> obs{};
  const int64_t samples[8][2] = {{1200, -300}, {-5000, 2500}, {32767, -32768}, {7, 9},
                                 {-12000, 15000}, {3000, 3000}, {-1, 0}, {20000, -20000}};
  for (int i = 0; i < 8; ++i) obs[100 + i] = cx(samples[i][0], samples[i][1]);
  bool sat = false;
  const Cplx yi = interpolate(obs, 103, 0, farrow_taps(1234), &sat);
  CHECK_EQ(yi.re, kYi[0]);
  CHECK_EQ(yi.im, kYi[1]);
  CHECK_EQ(sat, 0);

  // the same sample through the integer part of a delay
  const Cplx yd = interpolate(obs, 90, 13, farrow_taps(1234), &sat);
  CHECK_EQ(yd.re, kYi[0]);
  CHECK_EQ(yd.im, kYi[1]);
}

void test_gain() {
  for (const auto &row : kGain) {
    const GainResult g = loop_gain(cx(row[0], row[1]), uint64_t(row[2]));
    CHECK_EQ(g.k, row[3]);
    CHECK_EQ(g.q, row[4]);
    CHECK_EQ(g.reject, row[7]);
    if (!g.reject) {
      CHECK_EQ(g.ginv_re, row[5]);
      CHECK_EQ(g.ginv_im, row[6]);
    }
  }
}

void test_whiten() {
  const Whitener w = whiten(hand_pairs(kPair3[2][2]), 1, 3);
  CHECK_EQ(w.reject, 0);
  CHECK_EQ(w.divisions, 3);
  for (int a = 0; a < 3; ++a) CHECK_EQ(w.q[a], kWQ[a]);
  for (int a = 0; a < 3; ++a) {
    for (int b = 0; b < 3; ++b) CHECK_EQ(w.mp[a][b], kWM[3 * a + b]);
  }
  CHECK_EQ(w.l[1][0], kWL[0]);
  CHECK_EQ(w.l[2][0], kWL[1]);
  CHECK_EQ(w.l[2][1], kWL[2]);
  CHECK_EQ(w.u[1][0], kWU[0]);
  CHECK_EQ(w.u[2][0], kWU[1]);
  CHECK_EQ(w.u[2][1], kWU[2]);
  for (int a = 0; a < 3; ++a) CHECK_EQ(w.d[a], kWD[a]);
  CHECK_EQ(w.w[1][0], kWW[0]);
  CHECK_EQ(w.w[2][0], kWW[1]);
  CHECK_EQ(w.w[2][1], kWW[2]);
  int n = 0;
  for (int k = 0; k < 3; ++k) {
    for (int j = 0; j <= k; ++j) CHECK_EQ(w.wt[k][j], kWT[n++]);
  }
  for (int a = 0; a < 3; ++a) CHECK_EQ(w.g[a], kWG[a]);

  // only the upper triangle is read
  PairSums lower = hand_pairs(kPair3[2][2]);
  lower[2][1] = 1;
  lower[3][1] = -5;
  CHECK_EQ(whiten(lower, 1, 3).d[2], kWD[2]);

  // a zero power of one order is not positive definite
  const Whitener z = whiten(hand_pairs(0), 1, 3);
  CHECK_EQ(z.reject, 1);

  // nor is a matrix whose last pivot goes negative
  const Whitener neg = whiten(hand_pairs(kPair33Indefinite), 1, 3);
  CHECK_EQ(neg.reject, 1);
  CHECK_EQ(neg.fail, 2);
  CHECK_EQ(neg.divisions, 3);
}

void test_lms_steps() {
  Cplx a0[3] = {cx(123456789, -987654321), cx(-5000000, 7000000),
                cx((int64_t(1) << 39) - 100, -(int64_t(1) << 39) + 5)};
  const Cplx v1[3] = {cx(4000, -3000), cx(-1200, 900), cx(17, 3)};
  const Cplx v2[3] = {cx(-2500, 12000), cx(9000, -9000), cx(100000, -100000)};
  const int shift[3] = {11, 6, 13};
  Cplx a[3] = {a0[0], a0[1], a0[2]};

  // the second prediction still sees a0, as with the update delay
  const Cplx e1 = lms_step(v1, cx(40000, -35000), a0, a, shift, 3, nullptr);
  CHECK_EQ(e1.re, kE1[0]);
  CHECK_EQ(e1.im, kE1[1]);
  for (int i = 0; i < 3; ++i) {
    CHECK_EQ(a[i].re, kA1[2 * i]);
    CHECK_EQ(a[i].im, kA1[2 * i + 1]);
  }
  const Cplx e2 = lms_step(v2, cx(-524288, 524287), a0, a, shift, 3, nullptr);
  CHECK_EQ(e2.re, kE2[0]);
  CHECK_EQ(e2.im, kE2[1]);
  for (int i = 0; i < 3; ++i) {
    CHECK_EQ(a[i].re, kA2[2 * i]);
    CHECK_EQ(a[i].im, kA2[2 * i + 1]);
  }
}

void test_candidate() {
  Whitener wa;
  wa.n = kOrdersAll;
  const int g7[kOrdersAll] = {-2, 0, 1, 3, 2, 5, 4};
  for (int k = 0; k < kOrdersAll; ++k) {
    for (int j = 0; j <= k; ++j) wa.wt[k][j] = (k == j) ? 65536 : ((k * 7919 + j * 104729) % 60001) - 30000;
    wa.g[k] = g7[k];
  }
  const Whitener wc = whiten(hand_pairs(kPair3[2][2]), 1, 3);
  std::array<Cplx, kTermsMax> a{};
  Bank bank{};
  for (int i = 0; i < kTermsMax; ++i) {
    const int64_t x = ((int64_t(i) * 2654435761ll) % 40001) - 20000;
    const int64_t y = ((int64_t(i) * 40503 + 17) % 30001) - 15000;
    a[i] = cx(x * 65536 + (i * 977) % 65536, y * 65536 - (i * 331) % 65536);
    bank[i].c = int32_t(((int64_t(i) * 48271) % 262144) - 131072);
    bank[i].d = int32_t(((int64_t(i) * 69621 + 5) % 262144) - 131072);
  }
  const Candidate c = candidate(a, wa, wc, bank, 9, kTermsMax);
  for (int i = 0; i < kTermsMax; ++i) {
    CHECK_EQ(c.dc[i].re, kDC[2 * i]);
    CHECK_EQ(c.dc[i].im, kDC[2 * i + 1]);
    CHECK_EQ(c.cand[i].c, kCAND[2 * i]);
    CHECK_EQ(c.cand[i].d, kCAND[2 * i + 1]);
  }
  CHECK_EQ(c.csat_parts, kCsat);
  CHECK_EQ(c.csat, 1);
  CHECK_EQ(c.norm, kNorm);
  const Candidate c35 = candidate(a, wa, wc, bank, 9, kAligned);
  CHECK_EQ(c35.norm, kNorm35);

  // LEAK_SHIFT below 7 acts as 7
  const Candidate l3 = candidate(a, wa, wc, bank, 3, kTermsMax);
  const Candidate l7 = candidate(a, wa, wc, bank, 7, kTermsMax);
  CHECK_EQ(l3.norm, l7.norm);
}

void test_block_error() {
  for (const auto &row : kBlkErr) CHECK_EQ(block_error(row[0], row[1], nullptr), row[2]);
}

// Main passes: 0 acts as 1, above 3 as 3. The field reads back as written.
void test_passes() {
  const int expect[8] = {1, 1, 2, 3, 3, 3, 3, 3};
  for (uint32_t p = 0; p < 8; ++p) {
    AdpRegs r;
    r.lms_cfg = 0x700u | p;
    const BlockSettings s = block_settings(r);
    CHECK_EQ(s.lms.passes, int(p));
    CHECK_EQ(passes_of(s.lms), expect[p]);
  }
  CHECK_EQ(kPassesMax, 3);
}

// The recursion against a second form of the update delay: a queue of pending
// changes, applied two samples late and all at once at the start of a pass.
void test_lms_delay() {
  std::mt19937_64 rng(5);
  std::uniform_int_distribution<int> dv(-3000, 3000);
  std::uniform_int_distribution<int> de(-200000, 200000);
  Whitened wv;
  wv.v.resize(kStreamLen);
  wv.vc.resize(kStreamLen);
  std::vector<Cplx> e0(kStreamLen);
  for (int s = 0; s < kStreamLen; ++s) {
    for (auto &v : wv.v[s]) v = cx(dv(rng), dv(rng));
    for (auto &v : wv.vc[s]) v = cx(dv(rng), dv(rng));
    e0[s] = cx(de(rng), de(rng));
  }
  for (int passes = 1; passes <= 2; ++passes) {
    LmsSettings set;
    set.passes = passes;
    set.step = {{8, 9, 10, 11, 12, 13, 14}};
    const std::array<Cplx, kTermsMax> a = lms(wv, e0, set, kTermsMax, nullptr);

    std::array<Cplx, kTermsMax> ref{};
    for (int p = 0; p < passes; ++p) {
      std::array<Cplx, kTermsMax> seen = ref;
      std::vector<std::array<Cplx, kTermsMax>> pending;
      for (int u = 0; u < kUseLen; ++u) {
        const int smp = kWarm + u;
        i128 pre = 0;
        i128 pim = 0;
        Cplx v[kTermsMax];
        for (int i = 0; i < kTermsMax; ++i) {
          v[i] = i < kAligned ? wv.v[smp - i / 7][i % 7] : wv.vc[smp][i - kAligned];
          const int64_t are = int64_t(asr128(seen[i].re, 16));
          const int64_t aim = int64_t(asr128(seen[i].im, 16));
          pre += i128(v[i].re) * are - i128(v[i].im) * aim;
          pim += i128(v[i].re) * aim + i128(v[i].im) * are;
        }
        const int64_t ere = int64_t(sat_bits(e0[smp].re - asr128(pre + 8192, 14), 20, nullptr));
        const int64_t eim = int64_t(sat_bits(e0[smp].im - asr128(pim + 8192, 14), 20, nullptr));
        std::array<Cplx, kTermsMax> du{};
        for (int i = 0; i < kTermsMax; ++i) {
          const int s = step_of(set, order_of_term(i));
          const i128 dre = i128(v[i].re) * ere + i128(v[i].im) * eim;
          const i128 dim = i128(v[i].re) * eim - i128(v[i].im) * ere;
          du[i] = cx(int64_t(asr128(dre + pow2(s - 7), s - 6)), int64_t(asr128(dim + pow2(s - 7), s - 6)));
          ref[i].re += du[i].re;
          ref[i].im += du[i].im;
        }
        pending.push_back(du);
        if (pending.size() > size_t(kUpdDly)) {
          for (int i = 0; i < kTermsMax; ++i) {
            seen[i].re += pending.front()[i].re;
            seen[i].im += pending.front()[i].im;
          }
          pending.erase(pending.begin());
        }
      }
    }
    int same = 0;
    for (int i = 0; i < kTermsMax; ++i) same += (a[i].re == ref[i].re && a[i].im == ref[i].im);
    CHECK_EQ(same, kTermsMax);
  }
}

// CAPTURE
struct CapBench {
  Capture cap;
  uint64_t edge = 100;
  uint64_t count = 5000;
  uint64_t out_seen = 0;
  int outcome = Capture::kNone;
  uint64_t outcome_edge = 0;

  static int64_t ref_re(uint64_t n) { return int64_t((n * 37) % 20001) - 10000; }
  static int64_t ref_im(uint64_t n) { return int64_t((n * 53 + 7) % 16001) - 8000; }
  static int64_t obs_re(uint64_t j) { return int64_t((j * 11) % 3001) - 1500; }
  static int64_t obs_im(uint64_t j) { return int64_t((j * 29 + 3) % 2001) - 1000; }

  static uint64_t pack(int64_t i0, int64_t q0, int64_t i1, int64_t q1) {
    return uint64_t(uint16_t(i0)) | (uint64_t(uint16_t(q0)) << 16) | (uint64_t(uint16_t(i1)) << 32) |
           (uint64_t(uint16_t(q1)) << 48);
  }

  StageBeat beat() const {
    StageBeat b;
    b.valid = true;
    b.i0 = count;
    b.data = pack(ref_re(count), ref_im(count), ref_re(count + 1), ref_im(count + 1));
    b.txon = {true, true};
    b.shift = kHandShift;
    return b;
  }

  // one clock; obs beat carries observation samples 2k, 2k+1 of the edge
  int clock(const StageBeat &b, bool obs_valid, bool gain_wr, uint64_t obs_base) {
    const uint64_t od = pack(obs_re(obs_base), obs_im(obs_base), obs_re(obs_base + 1), obs_im(obs_base + 1));
    const int r = cap.clock(edge, b, obs_valid, od, gain_wr);
    if (r != Capture::kNone && outcome == Capture::kNone) {
      outcome = r;
      outcome_edge = edge;
    }
    if (b.valid) count = b.i0 + 2;
    ++edge;
    return r;
  }
};

// Runs a capture from S with one fault; returns the reason (0 done) and the edge.
int run_capture(uint64_t start, int fault, uint64_t fault_edge_offset, uint64_t *edge_out, CapData *data) {
  CapBench b;
  if (!b.cap.arm(start, b.count)) return -1;
  uint64_t t = 0;
  for (int k = 0; k < 5000 && b.outcome == Capture::kNone; ++k) {
    StageBeat beat = b.beat();
    const bool started = b.cap.running();
    const uint64_t rel = started ? b.edge - t : 0;
    bool obs_valid = true;
    bool gain = false;
    bool skip = false;
    if (started && rel == fault_edge_offset) {
      switch (fault) {
        case kRejTxon:
          beat.txon[1] = false;
          break;
        case kRejBypass:
          beat.byp = {true, true};
          break;
        case kRejBank:
          beat.bank = {1, 1};
          break;
        case kRejTxGap:
          skip = true;
          break;
        case kRejObsGap:
          obs_valid = false;
          break;
        case kRejSync:
          beat.sync = true;
          break;
        case kRejGainWr:
          gain = true;
          break;
        case kRejShift:
          beat.shift ^= 0x10;
          break;
        case 99:  // TXON and SHIFT and a gain write in one clock
          beat.txon[0] = false;
          beat.shift ^= 0x10;
          gain = true;
          break;
        default:
          break;
      }
    }
    if (skip) {
      StageBeat none;
      b.clock(none, obs_valid, gain, 0);
      beat.gap = true;
      beat.i0 = b.count;
      beat.data = CapBench::pack(CapBench::ref_re(b.count), CapBench::ref_im(b.count), CapBench::ref_re(b.count + 1),
                                 CapBench::ref_im(b.count + 1));
    }
    // observation sample j of the block is carried at edge t + 32 + (j + lane0) / 2
    const int lane0 = b.cap.running() ? b.cap.data().start_lane : 0;
    const uint64_t obs_base = (started && b.edge >= t + kObsEdges) ? 2 * (b.edge - t - kObsEdges) - lane0 : 0;
    const bool was_armed = b.cap.armed();
    b.clock(beat, obs_valid, gain, obs_base);
    if (was_armed && b.cap.running()) t = b.edge - 1;
  }
  if (edge_out) *edge_out = b.outcome_edge - t;
  if (data) *data = b.cap.data();
  if (b.outcome == Capture::kDone) return 0;
  if (b.outcome == Capture::kReject) return b.cap.reason();
  return -2;
}

void test_capture() {
  // S behind the count is a capture error
  {
    Capture c;
    CHECK_EQ(c.arm(4999, 5000), 0);
    CHECK_EQ(c.arm(5000, 5000), 1);
    CHECK_EQ(c.arm(uint64_t(0) - 5, 3), 0);
    CHECK_EQ(c.arm(2, uint64_t(0) - 5), 1);  // across the wrap
  }

  // a clean block on lane 0 and on lane 1
  for (uint64_t start : {uint64_t(5100), uint64_t(5101)}) {
    uint64_t done_edge = 0;
    static CapData d;
    CHECK_EQ(run_capture(start, 0, 0, &done_edge, &d), 0);
    const int lane0 = int(start & 1);
    CHECK_EQ(d.start_lane, lane0);
    CHECK_EQ(d.start, start);
    CHECK_EQ(done_edge, kObsEdges + 2047 + lane0);
    CHECK_EQ(d.ref[0].re, CapBench::ref_re(start));
    CHECK_EQ(d.ref[4095].im, CapBench::ref_im(start + 4095));
    CHECK_EQ(d.obs[0].re, CapBench::obs_re(0));
    CHECK_EQ(d.obs[4095].im, CapBench::obs_im(4095));
    CHECK_EQ(d.shift, kHandShift);
    CHECK_EQ(d.ref_exp, 7);  // |I| up to 10000, lead 13
    CHECK_EQ(d.obs_exp, 4);  // lead 10
    CHECK_EQ((d.ref_word[7] >> 32) & 0x7F, 0x09);  // tx_on and TX_EN
  }

  // every capture reason, the fault placed 100 clocks after the start
  for (int r = kRejTxon; r <= kRejShift; ++r) {
    uint64_t edge = 0;
    CHECK_EQ(run_capture(5100, r, 100, &edge, nullptr), r);
    CHECK_EQ(edge, r == kRejTxGap ? 101 : 100);  // the gap beat follows the empty clock
  }

  // the lowest code of one clock is reported
  CHECK_EQ(run_capture(5100, 99, 100, nullptr, nullptr), kRejTxon);

  // windows: a gain write up to 32 clocks after the last reference beat,
  // and none of the checks of the beats after it
  CHECK_EQ(run_capture(5100, kRejGainWr, 2047 + 32, nullptr, nullptr), kRejGainWr);
  CHECK_EQ(run_capture(5101, kRejGainWr, 2048 + 32, nullptr, nullptr), kRejGainWr);
  CHECK_EQ(run_capture(5100, kRejTxGap, 2048, nullptr, nullptr), 0);
  CHECK_EQ(run_capture(5100, kRejShift, 2048, nullptr, nullptr), 0);
  CHECK_EQ(run_capture(5100, kRejTxon, 2048, nullptr, nullptr), 0);

  // SYNC up to the beat that carries S + 4095, and not after it
  CHECK_EQ(run_capture(5100, kRejSync, 2047, nullptr, nullptr), kRejSync);
  CHECK_EQ(run_capture(5100, kRejSync, 2048, nullptr, nullptr), 0);
  CHECK_EQ(run_capture(5100, kRejSync, 2060, nullptr, nullptr), 0);
  CHECK_EQ(run_capture(5101, kRejSync, 2048, nullptr, nullptr), kRejSync);
  CHECK_EQ(run_capture(5101, kRejSync, 2049, nullptr, nullptr), 0);
  CHECK_EQ(run_capture(5100, kRejObsGap, 2047 + 32, nullptr, nullptr), kRejObsGap);
  CHECK_EQ(run_capture(5100, kRejObsGap, 31, nullptr, nullptr), 0);

  // lane 0 of a lane-1 start beat is not part of the block
  {
    CapBench b;
    b.cap.arm(5101, b.count);
    for (int k = 0; k < 60; ++k) {
      StageBeat beat = b.beat();
      if (beat.i0 == 5100) beat.txon[0] = false;
      b.clock(beat, true, false, 0);
    }
    CHECK(b.cap.running());
  }

  // a sync while armed
  {
    CapBench b;
    b.cap.arm(9000, b.count);
    StageBeat beat = b.beat();
    beat.sync = true;
    CHECK_EQ(b.clock(beat, true, false, 0), Capture::kReject);
    CHECK_EQ(b.cap.reason(), kRejSync);
  }

  // a sync on the start beat gives the lowest code of its clock
  for (int fault = 0; fault < 3; ++fault) {
    CapBench b;
    b.cap.arm(5100, b.count);
    for (int k = 0; k < 20; ++k) b.clock(b.beat(), true, false, 0);
    b.count = 5100;  // the sync loads S
    StageBeat beat = b.beat();
    beat.sync = true;
    if (fault == 1) beat.txon[1] = false;
    if (fault == 2) beat.byp[0] = true;
    const int expect[3] = {kRejSync, kRejTxon, kRejBypass};
    CHECK_EQ(b.clock(beat, true, fault == 0, 0), Capture::kReject);
    CHECK_EQ(b.cap.reason(), expect[fault]);
  }
}

// SYNTHETIC SIGNALS
struct Tones {
  std::vector<double> w;
  std::vector<double> ph;
  std::vector<double> amp;
  Tones(int n, unsigned seed, double band) {
    std::mt19937 rng(seed);
    std::uniform_real_distribution<double> u(-1.0, 1.0);
    for (int k = 0; k < n; ++k) {
      w.push_back(M_PI * band * u(rng));
      ph.push_back(M_PI * u(rng));
      amp.push_back(1.0 + 0.5 * u(rng));
    }
  }
  std::complex<double> at(double t) const {
    std::complex<double> s(0.0, 0.0);
    for (size_t k = 0; k < w.size(); ++k) s += amp[k] * std::polar(1.0, w[k] * t + ph[k]);
    return s;
  }
};

int64_t r16(double v) { return int64_t(std::max(-32768.0, std::min(32767.0, std::floor(v + 0.5)))); }

// Reference of tones and an observation delayed by d samples, times g
void make_block(CapData &cap, const Tones &ref, const Tones &obs, double scale, double d, std::complex<double> g,
                uint32_t shift) {
  for (int n = 0; n < kCapLen; ++n) {
    const std::complex<double> x = scale * ref.at(n);
    cap.ref[n] = cx(r16(x.real()), r16(x.imag()));
    const std::complex<double> y = g * scale * obs.at(n - d);
    cap.obs[n] = cx(r16(y.real()), r16(y.imag()));
  }
  uint64_t rl = 0;
  uint64_t ol = 0;
  for (int n = 0; n < kCapLen; ++n) {
    auto m = [](int64_t v) { return uint64_t(v >= 0 ? v : ~v); };
    rl |= m(cap.ref[n].re) | m(cap.ref[n].im);
    ol |= m(cap.obs[n].re) | m(cap.obs[n].im);
  }
  cap.ref_exp = c8_shift(rl);
  cap.obs_exp = c8_shift(ol);
  cap.shift = shift;
  cap.bank = 0;
}

void test_alignment() {
  const Tones tones(40, 3, 0.38);
  static CapData cap;
  AlnSettings s;

  // integer and fractional delays, gain -3 dB and 70 degrees
  const std::complex<double> g = std::polar(std::pow(10.0, -3.0 / 20.0), 70.0 * M_PI / 180.0);
  const double delays[] = {37.0, 10.5, -100.25, 255.5};
  for (double d : delays) {
    make_block(cap, tones, tones, 600.0, d, g, kHandShift);
    const AlnResult r = align(cap, s);
    CHECK_EQ(r.reason, 0);
    CHECK_EQ(r.lag, int(std::lround(d - 0.01)));
    const double err = double(r.delay) / 4096.0 - d;
    if (std::fabs(err) > 2.0 / 4096.0) {
      ++g_fails;
      std::printf("FAIL delay %.3f estimated %.5f\n", d, double(r.delay) / 4096.0);
    }
    ++g_checks;
    const std::complex<double> ginv(double(r.ginv_re) / 262144.0, double(r.ginv_im) / 262144.0);
    const double gerr = std::abs(ginv * g - 1.0);
    if (gerr > 1e-3) {
      ++g_fails;
      std::printf("FAIL gain for delay %.3f: |Ginv g - 1| = %.2e\n", d, gerr);
    }
    ++g_checks;
    if (d == 10.5) {
      const Stream st = error_stream(cap, r);
      double pe = 0.0;
      double px = 0.0;
      for (int k = kWarm; k < kStreamLen; ++k) {
        pe += double(st.e0[k].re) * st.e0[k].re + double(st.e0[k].im) * st.e0[k].im;
        px += 16.0 * (double(st.x[k].re) * st.x[k].re + double(st.x[k].im) * st.x[k].im);
      }
      const double err_db = 10.0 * std::log10(pe / px);
      std::printf("linear path, delay 10.5: D = %.5f, e0 at %.1f dB\n", double(r.delay) / 4096.0, err_db);
      CHECK(err_db < -55.0);
    }
  }

  // POWER
  make_block(cap, tones, tones, 600.0, 20.0, g, kHandShift);
  s.power_floor = 0xFFFFFFFFu;
  AlnResult r = align(cap, s);
  CHECK_EQ(r.reason, kRejPower);
  CHECK_EQ(r.pwr, r.px >> 11);
  s.power_floor = 10737;

  // PEAK, an observation that does not hold the reference
  const Tones other(40, 17, 0.38);
  make_block(cap, tones, other, 600.0, 20.0, g, kHandShift);
  s.peak_frac = 255;
  r = align(cap, s);
  CHECK_EQ(r.reason, kRejPeak);
  s.peak_frac = 64;

  // GAIN, no observation
  make_block(cap, tones, tones, 600.0, 20.0, 0.0, kHandShift);
  r = align(cap, s);
  CHECK_EQ(r.reason, kRejGain);
}

void test_block_outcomes() {
  const Tones tones(40, 3, 0.38);
  const std::complex<double> g = std::polar(0.7, 1.0);
  static BlockRecord rec;
  rec.settings = block_settings(AdpRegs{});

  // a block through the whole chain
  make_block(rec.cap, tones, tones, 600.0, 12.5, g, kHandShift);
  compute_block(rec, true);
  CHECK_EQ(rec.reason, 0);
  CHECK_EQ(rec.halt, 0);
  CHECK_EQ(rec.wa.divisions, 21);
  CHECK_EQ(rec.wc.divisions, 3);
  CHECK(rec.pre.blk_err < 0x1000u);

  // the 28 sums against a direct sum over U of the one-lane basis
  {
    const std::vector<std::array<Cplx, kTermsMax>> basis = basis_stream(rec.stream.x, rec.cap.shift, true);
    int same = 0;
    int pairs = 0;
    for (int j = 0; j < kOrdersAll; ++j) {
      for (int k = j; k < kOrdersAll; ++k) {
        i128 sum = 0;
        for (int n = kWarm; n < kStreamLen; ++n) {
          sum += i128(basis[n][j].re) * basis[n][k].re + i128(basis[n][j].im) * basis[n][k].im;
        }
        same += sum == rec.pre.m[j][k] && rec.pre.m[k][j] == rec.pre.m[j][k] && fits(sum, 50);
        ++pairs;
      }
    }
    CHECK_EQ(pairs, kPairs);
    CHECK_EQ(same, kPairs);
  }

  // WHITEN: the upper orders vanish at this level with no shift
  make_block(rec.cap, tones, tones, 40.0, 12.5, g, 0);
  compute_block(rec, true);
  CHECK_EQ(rec.reason, kRejWhiten);

  // ERROR: an observation of other data passes the peak test with PEAK_FRAC 0
  const Tones other(40, 17, 0.38);
  make_block(rec.cap, tones, other, 600.0, 12.5, g, kHandShift);
  rec.settings.aln.peak_frac = 0;
  compute_block(rec, true);
  CHECK_EQ(rec.reason, 0);
  CHECK_EQ(rec.halt, kHaltError);
  CHECK(rec.pre.blk_err > rec.settings.err_bound);
}

// PRECISION OF THE COEFFICIENT CHANGE
// A clipped multitone through a Wiener amplifier (Rapp knee 9 dB above the
// RMS, AM/PM), observed with gain g. With residual r the observation is
// x + r (pa(x) - x), the error left after earlier blocks.
void make_pa_block(CapData &cap, const Tones &tones, double rms, double residual, uint32_t shift) {
  const std::complex<double> g = std::polar(std::pow(10.0, -3.0 / 20.0), 70.0 * M_PI / 180.0);
  const std::complex<double> pre[3] = {1.0, {-0.10, 0.05}, 0.02};
  std::vector<std::complex<double>> x(kCapLen + 2);
  double power = 0.0;
  for (int n = 0; n < kCapLen + 2; ++n) {
    x[n] = tones.at(n - 2);
    power += std::norm(x[n]);
  }
  const double scale = rms / std::sqrt(power / (kCapLen + 2));
  const double clip = rms * std::pow(10.0, 8.0 / 20.0);
  for (auto &v : x) {
    v *= scale;
    if (std::abs(v) > clip) v *= clip / std::abs(v);
    v = std::complex<double>(double(r16(v.real())), double(r16(v.imag())));
  }
  const double knee = rms * std::pow(10.0, 9.0 / 20.0);
  for (int n = 0; n < kCapLen; ++n) {
    const std::complex<double> u = (pre[0] * x[n + 2] + pre[1] * x[n + 1] + pre[2] * x[n]) / knee;
    const double a = std::abs(u);
    const std::complex<double> pa =
        knee * u / std::pow(1.0 + a * a * a * a, 0.25) * std::polar(1.0, M_PI / 6.0 * a * a / (1.0 + a * a));
    const std::complex<double> y = g * (x[n + 2] + residual * (pa - x[n + 2]));
    cap.ref[n] = cx(int64_t(x[n + 2].real()), int64_t(x[n + 2].imag()));
    cap.obs[n] = cx(r16(y.real()), r16(y.imag()));
  }
  uint64_t rl = 0;
  uint64_t ol = 0;
  for (int n = 0; n < kCapLen; ++n) {
    auto m = [](int64_t v) { return uint64_t(v >= 0 ? v : ~v); };
    rl |= m(cap.ref[n].re) | m(cap.ref[n].im);
    ol |= m(cap.obs[n].re) | m(cap.obs[n].im);
  }
  cap.ref_exp = c8_shift(rl);
  cap.obs_exp = c8_shift(ol);
  cap.shift = shift;
  cap.bank = 0;
}

// The LMS of the specification in double precision on the same whitened
// values, error stream, steps and update delay.
std::vector<std::complex<double>> lms_double(const Whitened &wv, const std::vector<Cplx> &e0, const LmsSettings &s) {
  using cd = std::complex<double>;
  std::vector<cd> a(kTermsMax), a_start(kTermsMax);
  std::vector<std::vector<cd>> after(kUpdDly + 1, std::vector<cd>(kTermsMax));
  double mu[kTermsMax];
  for (int i = 0; i < kTermsMax; ++i) mu[i] = std::ldexp(1.0, kStepMin - step_of(s, order_of_term(i)));
  for (int pass = 0; pass < passes_of(s); ++pass) {
    a_start = a;
    for (int u = 0; u < kUseLen; ++u) {
      const int smp = kWarm + u;
      cd v[kTermsMax];
      for (int m = 0; m < tmo::kTaps; ++m) {
        for (int k = 0; k < kOrdersAll; ++k) v[7 * m + k] = cd(double(wv.v[smp - m][k].re), double(wv.v[smp - m][k].im));
      }
      for (int c = 0; c < kCross; ++c) v[kAligned + c] = cd(double(wv.vc[smp][c].re), double(wv.vc[smp][c].im));
      const int slot = u % (kUpdDly + 1);
      const std::vector<cd> &pred = (u > kUpdDly) ? after[slot] : a_start;
      cd p = 0.0;
      static const int xfl = getenv("X_FLOOR") ? atoi(getenv("X_FLOOR")) : 0;
      for (int i = 0; i < kTermsMax; ++i) {
        cd q = pred[i];
        if (xfl) q = cd(std::floor(q.real() / 65536.0) * 65536.0, std::floor(q.imag() / 65536.0) * 65536.0);
        p += v[i] * q;
      }
      const cd e = cd(double(e0[smp].re), double(e0[smp].im)) - std::ldexp(1.0, -30) * p;
      for (int i = 0; i < kTermsMax; ++i) a[i] += mu[i] * std::conj(v[i]) * e;
      after[slot] = a;
    }
  }
  return a;
}

void test_change_precision() {
  using cd = std::complex<double>;
  const double kTolDb = -40.0;
  struct Setup {
    const char *name;
    double band;
    double residual;
  };
  const Setup setups[] = {{"one carrier, first block", 0.1, 1.0},
                          {"one carrier, -30 dB residual", 0.1, 0.03},
                          {"four carriers, first block", 0.38, 1.0},
                          {"four carriers, -30 dB residual", 0.38, 0.03}};
  static BlockRecord rec;
  std::printf("coefficient change per order against double precision, dB relative, orders 0 to 6\n");
  std::printf("  map: the same state mapped in double (tolerance %.0f dB)\n", kTolDb);
  std::printf("  a >>> 16: the same state, mapped from a >>> 16 as before (not checked)\n");
  std::printf("  LMS: the LMS and the map in double on the same whitened values (not checked)\n");
  unsigned seed = 21;
  double worst = -400.0;
  for (const Setup &su : setups) {
    rec.settings = block_settings(AdpRegs{});
    make_pa_block(rec.cap, Tones(600, seed++, su.band), 5193.0, su.residual, kHandShift);
    compute_block(rec, true);
    CHECK_EQ(rec.reason, 0);
    CHECK_EQ(rec.halt, 0);
    if (rec.reason != 0 || rec.halt != 0) continue;
    const std::vector<std::array<Cplx, kTermsMax>> basis = basis_stream(rec.stream.x, rec.cap.shift, true);
    const Whitened wv = whiten_stream(basis, rec.wa, rec.wc, true);
    const std::vector<cd> ad = lms_double(wv, rec.stream.e0, rec.settings.lms);
    const Candidate c = candidate(rec.a, rec.wa, rec.wc, Bank{}, 7, kTermsMax);

    // changes in coefficient LSB
    cd map[kTermsMax] = {}, coarse[kTermsMax] = {}, full[kTermsMax] = {};
    auto add = [&](int term, int state, const Whitener &w, int row, int col) {
      const double wt = double(w.wt[row][col]);
      const cd a(double(rec.a[state].re), double(rec.a[state].im));
      const cd a16(double(asr128(rec.a[state].re, 16)), double(asr128(rec.a[state].im, 16)));
      map[term] += wt * std::ldexp(1.0, -(30 + w.g[row])) * a;
      coarse[term] += wt * std::ldexp(1.0, -(14 + w.g[row])) * a16;
      full[term] += wt * std::ldexp(1.0, -(30 + w.g[row])) * ad[size_t(state)];
    };
    for (int m = 0; m < tmo::kTaps; ++m) {
      for (int j = 0; j < kOrdersAll; ++j) {
        for (int k = j; k < kOrdersAll; ++k) add(7 * m + j, 7 * m + k, rec.wa, k, j);
      }
    }
    for (int lag = 0; lag < kCrossOffsets; ++lag) {
      for (int b = 0; b < kCrossOrders; ++b) {
        for (int a2 = b; a2 < kCrossOrders; ++a2) add(kAligned + 4 * b + lag, kAligned + 4 * a2 + lag, rec.wc, a2, b);
      }
    }

    std::string rows[3];
    for (int order = 0; order < kOrdersAll; ++order) {
      double num[3] = {}, den[3] = {};
      for (int t = 0; t < kTermsMax; ++t) {
        if (order_of_term(t) != order) continue;
        CHECK(fits(c.dc[t].re, kDcBits) && fits(c.dc[t].im, kDcBits));
        const cd dc(std::ldexp(double(c.dc[t].re), -kDcFrac), std::ldexp(double(c.dc[t].im), -kDcFrac));
        num[0] += std::norm(dc - map[t]);
        den[0] += std::norm(map[t]);
        num[1] += std::norm(coarse[t] - map[t]);
        den[1] += std::norm(map[t]);
        num[2] += std::norm(dc - full[t]);
        den[2] += std::norm(full[t]);
      }
      for (int r = 0; r < 3; ++r) {
        const double db = 10.0 * std::log10(std::max(num[r], 1e-30) / den[r]);
        if (r == 0) worst = std::max(worst, db);
        char cell[16];
        std::snprintf(cell, sizeof cell, " %6.1f", db);
        rows[r] += cell;
      }
    }
    std::printf("  %s\n    map      %s\n    a >>> 16 %s\n    LMS      %s\n", su.name, rows[0].c_str(), rows[1].c_str(),
                rows[2].c_str());
  }
  std::printf("  worst map error %.1f dB\n", worst);
  CHECK(worst < kTolDb);
}

// ENGINE IN THE BLOCK MODEL
uint64_t pack_lane(const Cplx &a, const Cplx &b) {
  return uint64_t(uint16_t(a.re)) | (uint64_t(uint16_t(a.im)) << 16) | (uint64_t(uint16_t(b.re)) << 32) |
         (uint64_t(uint16_t(b.im)) << 48);
}

// Drives the block model with tones and a memoryless amplifier in the loop,
// observation index for index. Keeps the input and observation by sample index.
struct LoopBench {
  BlockModel m;
  Tones tones{40, 3, 0.38};
  std::vector<Cplx> x;     // input by sample index
  std::vector<Cplx> obs;   // observation by sample index
  std::vector<uint64_t> count_after;
  uint64_t pending_obs = 0;
  bool pending_valid = false;
  double noise = 0.0;  // observation noise, RMS per component
  double level = 600.0;
  bool sync = false;   // sync level at the next edge
  std::mt19937 rng{9};

  LoopBench(bool cross) {
    m.init(cross, true);
    m.set_adp_built(true);
    count_after.push_back(0);
  }

  Cplx input(uint64_t n) {
    while (x.size() <= n) {
      const std::complex<double> v = level * tones.at(double(x.size()));
      x.push_back(cx(r16(v.real()), r16(v.imag())));
    }
    return x[n];
  }

  Cplx amp(const Cplx &u) {
    const std::complex<double> z(double(u.re), double(u.im));
    const double r2 = std::norm(z) / (32768.0 * 32768.0);
    std::complex<double> y = 0.5 * z * (1.0 - 0.9 * r2) * std::polar(1.0, 0.6 * r2);
    if (noise > 0.0) {
      std::normal_distribution<double> nd(0.0, noise);
      y += std::complex<double>(nd(rng), nd(rng));
    }
    return cx(r16(y.real()), r16(y.imag()));
  }

  void edge() {
    const uint64_t n = m.count();
    const uint64_t data = pack_lane(input(n), input(n + 1));
    m.edge(true, data, sync, true, pending_valid, pending_obs);
    count_after.push_back(m.count());
    // observation of the beat presented after this edge, sampled at the next one
    uint64_t out = 0;
    pending_valid = m.out(&out);
    if (pending_valid) {
      const BeatTrace &p = m.presented();
      Cplx y[2];
      for (int l = 0; l < 2; ++l) {
        y[l] = amp(p.lane[l].out);
        if (obs.size() <= p.lane[l].idx) obs.resize(p.lane[l].idx + 1);
        obs[p.lane[l].idx] = y[l];
      }
      pending_obs = pack_lane(y[0], y[1]);
    }
  }

  void write(uint32_t addr, uint32_t data) { m.write(addr, data, 0xF); }
  uint32_t read(uint32_t addr) {
    int resp = 0;
    int exact = 0;
    return m.read(addr, &resp, &exact);
  }
};

void test_engine_single() {
  static LoopBench b(true);
  b.write(kRegShift, kHandShift);
  for (int k = 0; k < 40; ++k) b.edge();
  const uint64_t start = 2001;  // lane 1
  b.write(kRegAdpBase + kAdpCapStartLo, uint32_t(start));
  b.edge();
  b.write(kRegAdpBase + kAdpCtrl, 1);
  b.edge();
  CHECK(b.m.adp().busy());

  // a host coefficient write is refused while the engine is busy
  b.edge();
  CHECK_EQ(b.m.write(kRegCoefBase + 0x200, 5, 0xF), kRespSlverr);

  int changes_in_one_edge = 0;
  Bank before = b.m.bank(1);
  uint64_t first_write = 0;
  uint64_t last_write = 0;
  int last_term = -1;
  bool order_ok = true;
  for (int k = 0; k < 200000 && b.m.adp().busy(); ++k) {
    b.edge();
    const Bank &now = b.m.bank(1);
    int changed = 0;
    for (int i = 0; i < kTermsMax; ++i) {
      if (now[i].c != before[i].c || now[i].d != before[i].d) {
        ++changed;
        if (i <= last_term) order_ok = false;
        last_term = i;
        if (first_write == 0) first_write = b.m.edges();
        last_write = b.m.edges();
      }
    }
    changes_in_one_edge = std::max(changes_in_one_edge, changed);
    before = now;
  }
  CHECK(!b.m.adp().busy());
  CHECK(changes_in_one_edge <= 1);
  CHECK(order_ok);
  CHECK(last_write - first_write <= 46);
  for (int k = 0; k < 8; ++k) b.edge();

  // the engine's block against the arithmetic run on the bench's own copy
  const BlockRecord &rec = b.m.adp().last_block();
  static BlockRecord mine;
  mine.settings = block_settings(AdpRegs{});
  mine.cap.start = start;
  mine.cap.bank = 0;
  mine.cap.shift = kHandShift;
  uint64_t rl = 0;
  uint64_t ol = 0;
  for (int j = 0; j < kCapLen; ++j) {
    mine.cap.ref[j] = b.x[start + j];
    mine.cap.obs[j] = b.obs[start + j];
    auto mg = [](int64_t v) { return uint64_t(v >= 0 ? v : ~v); };
    rl |= mg(mine.cap.ref[j].re) | mg(mine.cap.ref[j].im);
    ol |= mg(mine.cap.obs[j].re) | mg(mine.cap.obs[j].im);
  }
  mine.cap.ref_exp = c8_shift(rl);
  mine.cap.obs_exp = c8_shift(ol);
  int same_ref = 0;
  int same_obs = 0;
  for (int j = 0; j < kCapLen; ++j) {
    same_ref += rec.cap.ref[j].re == mine.cap.ref[j].re && rec.cap.ref[j].im == mine.cap.ref[j].im;
    same_obs += rec.cap.obs[j].re == mine.cap.obs[j].re && rec.cap.obs[j].im == mine.cap.obs[j].im;
  }
  CHECK_EQ(same_ref, kCapLen);
  CHECK_EQ(same_obs, kCapLen);
  compute_block(mine, true);
  CHECK_EQ(mine.reason, 0);
  CHECK_EQ(mine.halt, 0);
  CHECK_EQ(mine.aln.lag, 0);
  const Candidate c = candidate(mine.a, mine.wa, mine.wc, Bank{}, 7, kTermsMax);
  int same = 0;
  int nonzero = 0;
  for (int i = 0; i < kTermsMax; ++i) {
    same += b.m.bank(1)[i].c == c.cand[i].c && b.m.bank(1)[i].d == c.cand[i].d;
    nonzero += c.cand[i].c != 0 || c.cand[i].d != 0;
  }
  CHECK_EQ(same, kTermsMax);
  CHECK(nonzero > 10);
  std::printf("single block: D = %.4f, BLK_ERR %.1f dB, COEF_NORM %u, first coefficient %d %d\n",
              double(mine.aln.delay) / 4096.0, 10.0 * std::log10(double(mine.pre.blk_err) / 16777216.0),
              c.norm, c.cand[0].c, c.cand[0].d);

  // registers after the run
  CHECK_EQ(b.read(kRegAdpBase + kAdpCtrl), 0);
  CHECK_EQ(b.read(kRegAdpBase + kAdpStatus) & 0x3Fu, 0);
  CHECK_EQ(b.read(kRegAdpBase + kAdpBlocks), 1);
  CHECK_EQ(b.read(kRegAdpBase + kAdpLastStartLo), start);
  CHECK_EQ(b.read(kRegAdpBase + kAdpCoefNorm), c.norm);
  CHECK_EQ(b.read(kRegAdpBase + kAdpBlkErr), mine.pre.blk_err);
  CHECK_EQ(b.read(kRegAdpBase + kAdpDelay), uint32_t(int32_t(mine.aln.delay)));
  CHECK_EQ(b.read(kRegAdpBase + kAdpGinvRe), uint32_t(int32_t(mine.aln.ginv_re)));
  CHECK_EQ(b.read(kRegAdpBase + kAdpPwr), mine.aln.pwr);
  CHECK_EQ((b.m.status() >> kStAdpDone) & 1u, 1);
  CHECK_EQ((b.m.status() >> kStBlkRejected) & 1u, 0);
  CHECK_EQ((b.read(kRegFeatures) >> 1) & 1u, 1);
}

void test_engine_continuous() {
  static LoopBench b(true);
  b.write(kRegShift, kHandShift);
  for (int k = 0; k < 40; ++k) b.edge();
  b.write(kRegAdpBase + kAdpCtrl, 3);
  const uint64_t start_edge = b.m.edges() + 1;
  b.edge();

  // first capture at the count two clocks before the arm pulse plus CAP_LEAD
  b.edge();
  CHECK_EQ(b.m.adp().last_start(), b.count_after[start_edge - 2] + 1024);

  std::vector<uint64_t> swaps;
  std::vector<uint64_t> starts;
  uint64_t seen_push = 0;
  int fired = 0;
  for (int k = 0; k < 400000 && swaps.size() < 3; ++k) {
    b.edge();
    const Ingress &in = b.m.ingress();
    if (in.push_busy() && in.check().entry.src == kSrcEngine && in.check().start_edge != seen_push) {
      seen_push = in.check().start_edge;
      swaps.push_back(in.check().entry.idx);
      CHECK_EQ(in.check().entry.idx, b.count_after[seen_push - 3] + 1024);
    }
    if (in.events().fire && in.events().fire_src == kSrcEngine) ++fired;
    if (starts.empty() || starts.back() != b.m.adp().last_start()) starts.push_back(b.m.adp().last_start());
  }
  CHECK(swaps.size() == 3);
  CHECK(fired >= 2);
  CHECK(starts.size() >= 3);
  if (starts.size() >= 3 && swaps.size() >= 2) {
    CHECK_EQ(starts[1], swaps[0]);
    CHECK_EQ(starts[2], swaps[1]);
  }
  CHECK_EQ((b.m.adp().status() >> 11) & 1u, 1);  // previous set exists
  CHECK(b.m.adp().busy());

  // abort: idle, flush, engine entries gone
  b.write(kRegAdpBase + kAdpCtrl, 2);
  b.edge();
  b.edge();
  b.edge();
  CHECK(!b.m.adp().busy());
  CHECK_EQ(b.m.ingress().engine_entries(), 0);
  CHECK_EQ(b.m.ingress().push_busy(), 0);
}

// Follow mode: the open steps come from the bench, the rest from the model.
void test_engine_follow() {
  static LoopBench b(true);
  b.m.set_adp_follow(true);
  b.write(kRegShift, kHandShift);
  for (int k = 0; k < 40; ++k) b.edge();
  CHECK_EQ(b.m.adp_step(kStepPush), -1);
  b.write(kRegAdpBase + kAdpCtrl, 3);
  for (int k = 0; k < 10; ++k) b.edge();
  CHECK_EQ(b.m.adp().state(), kAdpArmed);
  CHECK_EQ(b.m.adp().last_start(), 0);
  CHECK_EQ(b.m.adp_step(kStepArm), 0);
  const uint64_t arm_edge = b.m.edges();
  CHECK_EQ(b.m.adp().last_start(), b.count_after[arm_edge - 3] + 1024);

  // after the capture, a write-back step ends the open phases at once
  for (int k = 0; k < 3000 && b.m.adp().state() != kAdpAlign; ++k) b.edge();
  CHECK_EQ(b.m.adp().state(), kAdpAlign);
  for (int k = 0; k < 100; ++k) b.edge();
  const Bank before = b.m.bank(1);
  CHECK_EQ(b.m.adp_step(kStepWrite), 0);
  const uint64_t write_edge = b.m.edges();
  CHECK_EQ(b.m.adp().state(), kAdpWrite);
  const Candidate &c = b.m.adp().last_block().cand;
  CHECK_EQ(b.m.bank(1)[0].c, c.cand[0].c);
  CHECK_EQ(b.m.bank(1)[1].c, before[1].c);
  for (int k = 0; k < 45; ++k) b.edge();
  CHECK_EQ(b.m.adp().state(), kAdpWrite);
  b.edge();
  CHECK_EQ(b.m.edges(), write_edge + 46);
  CHECK_EQ(b.m.adp().state(), kAdpPush);
  int same = 0;
  for (int i = 0; i < kTermsMax; ++i) same += b.m.bank(1)[i].c == c.cand[i].c && b.m.bank(1)[i].d == c.cand[i].d;
  CHECK_EQ(same, kTermsMax);

  // the push takes the count two clocks before the request
  for (int k = 0; k < 7; ++k) b.edge();
  CHECK_EQ(b.m.adp_step(kStepArm), -1);
  CHECK_EQ(b.m.adp_step(kStepPush), 0);
  const uint64_t push_edge = b.m.edges();
  CHECK_EQ(b.m.adp().last_swap(), b.count_after[push_edge - 3] + 1024);
  CHECK_EQ(b.m.ingress().check().entry.idx, b.m.adp().last_swap());
  for (int k = 0; k < 3; ++k) b.edge();
  CHECK_EQ((b.m.status() >> kStAdpDone) & 1u, 1);
  CHECK_EQ(b.m.adp().state(), kAdpArmed);
  CHECK_EQ(b.m.adp_step(kStepArm), 0);
  CHECK_EQ(b.m.adp().last_start(), b.m.adp().last_swap());
  CHECK_EQ(b.m.adp().step_error(), 1);
}

// A block whose upper orders vanish, with no shift, is counted as WHITEN
void test_engine_whiten() {
  static LoopBench b(true);
  b.level = 40.0;
  for (int k = 0; k < 40; ++k) b.edge();
  b.write(kRegAdpBase + kAdpCapStartLo, 1000);
  b.edge();
  b.write(kRegAdpBase + kAdpCtrl, 1);
  for (int k = 0; k < 200000 && (b.m.edges() < 100 || b.m.adp().busy()); ++k) b.edge();
  for (int k = 0; k < 8; ++k) b.edge();
  CHECK_EQ(b.read(kRegAdpBase + kAdpRejBase + 4 * (kRejWhiten - 1)), 1);
  CHECK_EQ((b.read(kRegAdpBase + kAdpStatus) >> 12) & 0xFu, kRejWhiten);
  CHECK_EQ((b.m.status() >> kStBlkRejected) & 1u, 1);
  CHECK_EQ((b.m.status() >> kStAdpDone) & 1u, 0);
  CHECK_EQ(b.read(kRegAdpBase + kAdpBlocks), 0);
}

// Halts: ERROR with a revert in continuous mode, NORM, LOCK
void test_engine_halts() {
  {
    static LoopBench b(true);
    b.write(kRegShift, kHandShift);
    for (int k = 0; k < 40; ++k) b.edge();
    b.write(kRegAdpBase + kAdpCtrl, 3);
    int fired = 0;
    for (int k = 0; k < 400000 && fired == 0; ++k) {
      b.edge();
      fired += b.m.ingress().events().fire && b.m.ingress().events().fire_src == kSrcEngine;
    }
    CHECK_EQ(fired, 1);
    const int bank_now = b.m.ingress().active_bank();

    // the observation drowns in noise from here on
    b.noise = 1000.0;
    bool revert_seen = false;
    uint64_t revert_idx = 0;
    uint64_t revert_edge = 0;
    for (int k = 0; k < 400000 && b.m.adp().state() != kAdpHalted; ++k) {
      b.edge();
      const Ingress &in = b.m.ingress();
      if (in.push_busy() && in.check().entry.src == kSrcRevert) {
        revert_seen = true;
        revert_idx = in.check().entry.idx;
        revert_edge = in.check().start_edge;
        CHECK(b.m.adp().busy());
        CHECK_EQ(b.m.adp().state(), kAdpRevert);
      }
    }
    CHECK(revert_seen);
    CHECK_EQ(revert_idx, b.count_after[revert_edge] + 66);  // from tmo_in, not SWAP_LEAD
    CHECK_EQ(b.m.adp().state(), kAdpHalted);
    const uint32_t st = b.m.adp().status();
    CHECK_EQ((st >> 5) & 1u, 1);
    CHECK_EQ((st >> 6) & 7u, kHaltError);
    CHECK_EQ((st >> 9) & 1u, 1);
    CHECK_EQ((st >> 10) & 1u, 0);
    CHECK_EQ(b.m.adp().last_swap(), revert_idx);
    CHECK(b.m.adp().last_block().pre.blk_err > 0x0019999Au);
    CHECK_EQ(b.m.ingress().entries(), 1);
    CHECK_EQ(b.m.ingress().queue().front().src, kSrcRevert);
    CHECK_EQ(b.m.ingress().queue().front().bank, 1 - bank_now);
    CHECK_EQ((b.m.status() >> kStAdpHalted) & 1u, 1);
    for (int k = 0; k < 8; ++k) b.edge();
    CHECK_EQ(b.read(kRegAdpBase + kAdpCtrl) & 1u, 0);
    {
      int resp = 0;
      int exact = 0;
      CHECK_EQ(b.m.read(kRegAdpBase + kAdpLastSwapLo, &resp, &exact), uint32_t(revert_idx));
      CHECK_EQ(exact, 1);
    }

    // the revert fires, and a start is refused until it has
    CHECK_EQ(b.m.write(kRegAdpBase + kAdpCtrl, 1, 0xF), kRespSlverr);
    for (int k = 0; k < 4000 && b.m.ingress().entries() != 0; ++k) b.edge();
    CHECK_EQ(b.m.ingress().active_bank(), 1 - bank_now);
  }
  {
    static LoopBench b(true);
    b.write(kRegShift, kHandShift);
    for (int k = 0; k < 40; ++k) b.edge();
    b.write(kRegAdpBase + kAdpNormBound, 0);
    b.edge();
    b.write(kRegAdpBase + kAdpCapStartLo, 1000);
    b.edge();
    b.write(kRegAdpBase + kAdpCtrl, 1);
    for (int k = 0; k < 200000 && b.m.adp().state() != kAdpHalted; ++k) b.edge();
    CHECK_EQ((b.m.adp().status() >> 6) & 7u, kHaltNorm);
    CHECK(b.m.adp().last_block().cand.norm > 0);
    int written = 0;
    for (int i = 0; i < kTermsMax; ++i) written += b.m.bank(1)[i].c != 0 || b.m.bank(1)[i].d != 0;
    CHECK_EQ(written, 0);
  }
  {
    static LoopBench b(true);
    b.m.set_adp_follow(true);
    b.write(kRegShift, kHandShift);
    for (int k = 0; k < 40; ++k) b.edge();
    b.write(kRegAdpBase + kAdpCapStartLo, 1000);
    b.edge();
    b.write(kRegAdpBase + kAdpCtrl, 1);
    b.edge();
    b.edge();
    CHECK_EQ(b.m.adp_step(kStepArm), 0);
    for (int k = 0; k < 3000 && b.m.adp().state() != kAdpAlign; ++k) b.edge();
    b.m.ingress().engine_push(1, b.m.count() + 100000, false);  // back door: an entry locks bank 1
    for (int k = 0; k < 6; ++k) b.edge();
    CHECK_EQ(b.m.ingress().locks()[1], 1);
    CHECK_EQ(b.m.adp_step(kStepWrite), 0);
    CHECK_EQ((b.m.adp().status() >> 6) & 7u, kHaltLock);
    CHECK_EQ(b.m.bank(1)[0].c, 0);
  }
}

// ENGINE PUSH AND A SYNC THAT MOVES THE COUNT
// Runs a continuous bench until the engine's first push is in check, with
// SYNC_LOAD already set so that a sync moves the count back.
uint64_t run_to_first_push(LoopBench &b) {
  b.write(kRegShift, kHandShift);
  b.edge();
  b.write(kRegSyncLoadLo, 100);
  for (int k = 0; k < 40; ++k) b.edge();
  b.write(kRegAdpBase + kAdpCtrl, 3);
  for (int k = 0; k < 400000; ++k) {
    b.edge();
    const Ingress &in = b.m.ingress();
    if (in.push_busy() && in.check().entry.src == kSrcEngine) return in.check().start_edge;
  }
  return 0;
}

struct PushWatch {
  int done = 0;
  int cancelled = 0;
  int verdicts = 0;
  uint64_t push_edge = 0;  // accept edge of the last engine push
  uint64_t push_idx = 0;
  int push_bank = -1;
  void edge(LoopBench &b) {
    b.edge();
    const Ingress &in = b.m.ingress();
    done += (b.m.adp().events() >> kEvDone) & 1u;
    cancelled += in.events().engine_cancelled;
    verdicts += in.events().engine_verdict;
    if (in.push_busy() && in.check().entry.src == kSrcEngine && in.check().start_edge != push_edge) {
      push_edge = in.check().start_edge;
      push_idx = in.check().entry.idx;
      push_bank = in.check().entry.bank;
    }
  }
};

void test_engine_sync() {
  // in the check: tmo_in cancels it, and the same swap goes again at a fresh I
  {
    static LoopBench b(true);
    const uint64_t p = run_to_first_push(b);
    CHECK(p != 0);
    const int bank = b.m.ingress().check().entry.bank;
    PushWatch w;
    w.push_edge = p;
    b.sync = true;
    w.edge(b);  // s = p + 1
    b.sync = false;
    CHECK_EQ(w.cancelled, 1);
    CHECK_EQ(b.count_after[p + 1], 102);
    for (int k = 0; k < 40 && w.push_edge == p; ++k) w.edge(b);
    CHECK(w.push_edge >= p + 5);  // after in_sync_busy is low
    CHECK_EQ(w.push_idx, b.count_after[w.push_edge - 3] + 1024);
    CHECK_EQ(w.push_bank, bank);
    for (int k = 0; k < 6; ++k) w.edge(b);
    CHECK_EQ(w.verdicts, 1);
    CHECK_EQ(w.done, 1);
    CHECK_EQ(b.m.adp().last_start(), w.push_idx);
    CHECK_EQ(b.m.adp().last_swap(), w.push_idx);
    CHECK_EQ(b.m.adp().state(), kAdpArmed);
    CHECK_EQ(b.m.ingress().engine_entries(), 1);
    for (int r = 1; r <= kAdpReasons; ++r) CHECK_EQ(b.m.adp().rejections(r), 0);
    CHECK_EQ(b.m.adp().step_error(), 0);
  }

  // at the verdict edge: the verdict stands and the entry joins, the engine
  // sees the sync in the clock of its arm pulse, flushes the entry and pushes
  // the swap again, with no second DONE
  {
    static LoopBench b(true);
    const uint64_t p = run_to_first_push(b);
    PushWatch w;
    w.push_edge = p;
    w.edge(b);
    w.edge(b);
    b.sync = true;
    w.edge(b);  // p + 3
    b.sync = false;
    CHECK_EQ(w.verdicts, 1);
    CHECK_EQ(b.m.ingress().engine_entries(), 1);
    CHECK_EQ(w.done, 1);
    w.edge(b);  // p + 4, the restart
    CHECK_EQ(b.m.adp().state(), kAdpPush);
    CHECK_EQ(b.m.ingress().engine_entries(), 1);
    w.edge(b);  // p + 5, eng_flush
    CHECK_EQ(b.m.ingress().engine_entries(), 0);
    int late = 0;
    for (int k = 0; k < 40 && w.push_edge == p; ++k) {
      w.edge(b);
      late += b.m.ingress().events().late;
    }
    CHECK_EQ(late, 0);
    CHECK(w.push_edge >= p + 7);
    CHECK_EQ(w.push_idx, b.count_after[w.push_edge - 3] + 1024);
    for (int k = 0; k < 6; ++k) w.edge(b);
    CHECK_EQ(w.done, 1);
    CHECK_EQ(b.m.adp().last_start(), w.push_idx);
    CHECK_EQ(b.m.adp().rejections(kRejSync), 0);
  }

  // after the arm the capture's SYNC rule covers the block: counted, and the
  // swap that the sync rule dropped goes again
  {
    static LoopBench b(true);
    const uint64_t p = run_to_first_push(b);
    const uint64_t first_idx = b.m.ingress().check().entry.idx;
    PushWatch w;
    w.push_edge = p;
    for (int k = 0; k < 5; ++k) w.edge(b);
    CHECK_EQ(b.m.adp().state(), kAdpArmed);
    CHECK_EQ(b.m.adp().last_start(), first_idx);
    b.sync = true;
    w.edge(b);
    b.sync = false;
    for (int k = 0; k < 40 && w.push_edge == p; ++k) w.edge(b);
    CHECK_EQ(b.m.adp().rejections(kRejSync), 1);
    CHECK(w.push_edge != p);
    CHECK_EQ(w.push_idx, b.count_after[w.push_edge - 3] + 1024);
    for (int k = 0; k < 6; ++k) w.edge(b);
    CHECK_EQ(w.done, 1);
    CHECK_EQ(b.m.adp().last_start(), w.push_idx);
  }

  // follow mode: a sync before the arm step withdraws the verdict's entry
  {
    static LoopBench b(true);
    b.m.set_adp_follow(true);
    b.write(kRegShift, kHandShift);
    b.edge();
    b.write(kRegSyncLoadLo, 100);
    for (int k = 0; k < 40; ++k) b.edge();
    b.write(kRegAdpBase + kAdpCtrl, 3);
    for (int k = 0; k < 10; ++k) b.edge();
    CHECK_EQ(b.m.adp_step(kStepArm), 0);
    for (int k = 0; k < 3000 && b.m.adp().state() != kAdpAlign; ++k) b.edge();
    for (int k = 0; k < 100; ++k) b.edge();
    CHECK_EQ(b.m.adp_step(kStepWrite), 0);
    for (int k = 0; k < 50; ++k) b.edge();
    CHECK_EQ(b.m.adp_step(kStepPush), 0);
    for (int k = 0; k < 10; ++k) b.edge();
    CHECK_EQ(b.m.adp().state(), kAdpArmed);
    CHECK_EQ(b.m.ingress().engine_entries(), 1);
    b.sync = true;
    b.edge();  // s
    b.sync = false;
    b.edge();  // s + 1, the restart
    CHECK_EQ(b.m.adp().state(), kAdpPush);
    CHECK_EQ(b.m.adp_step(kStepArm), 0);  // an arm pulse in the clock of the sync pulse
    b.edge();  // s + 2, eng_flush
    CHECK_EQ(b.m.ingress().engine_entries(), 0);
    for (int k = 0; k < 4; ++k) b.edge();
    CHECK_EQ(b.m.adp_step(kStepPush), 0);  // s + 6, in_sync_busy low since s + 3
    const uint64_t e = b.m.edges();
    CHECK_EQ(b.m.adp().last_swap(), b.count_after[e - 3] + 1024);
    for (int k = 0; k < 3; ++k) b.edge();
    CHECK_EQ(b.m.adp().state(), kAdpArmed);
    CHECK_EQ(b.m.adp_step(kStepArm), 0);
    CHECK_EQ(b.m.adp().last_start(), b.m.adp().last_swap());
    CHECK_EQ(b.m.adp().step_error(), 0);
  }

  // follow mode: a push the design makes too soon after a sync is an error
  {
    static LoopBench b(true);
    b.m.set_adp_follow(true);
    b.write(kRegShift, kHandShift);
    b.edge();
    b.write(kRegSyncLoadLo, 100);
    for (int k = 0; k < 40; ++k) b.edge();
    b.write(kRegAdpBase + kAdpCtrl, 3);
    for (int k = 0; k < 10; ++k) b.edge();
    CHECK_EQ(b.m.adp_step(kStepArm), 0);
    for (int k = 0; k < 3000 && b.m.adp().state() != kAdpAlign; ++k) b.edge();
    for (int k = 0; k < 100; ++k) b.edge();
    CHECK_EQ(b.m.adp_step(kStepWrite), 0);
    for (int k = 0; k < 50; ++k) b.edge();
    b.sync = true;
    b.edge();  // s
    b.sync = false;
    b.edge();
    b.edge();  // s + 2: the request must have been held back
    CHECK_EQ(b.m.adp_step(kStepPush), 0);
    CHECK_EQ(b.m.adp().step_error(), 1);
  }

  // a rejection without a sync halts with PUSH, and nothing is counted
  {
    static LoopBench b(true);
    b.m.set_adp_follow(true);
    b.write(kRegShift, kHandShift);
    for (int k = 0; k < 40; ++k) b.edge();
    b.write(kRegAdpBase + kAdpCtrl, 3);
    for (int k = 0; k < 10; ++k) b.edge();
    CHECK_EQ(b.m.adp_step(kStepArm), 0);
    for (int k = 0; k < 3000 && b.m.adp().state() != kAdpAlign; ++k) b.edge();
    for (int k = 0; k < 100; ++k) b.edge();
    CHECK_EQ(b.m.adp_step(kStepWrite), 0);
    for (int k = 0; k < 50; ++k) b.edge();
    b.m.ingress().engine_push(0, b.m.count() + 100000, false);  // back door: a tail far ahead
    for (int k = 0; k < 3; ++k) b.edge();
    CHECK_EQ(b.m.ingress().entries(), 1);
    CHECK_EQ(b.m.adp_step(kStepPush), 0);
    for (int k = 0; k < 3; ++k) b.edge();
    CHECK_EQ(b.m.ingress().events().reject_code, kRejOrder);
    CHECK_EQ(b.m.adp().state(), kAdpHalted);
    CHECK_EQ((b.m.adp().status() >> 6) & 7u, kHaltPush);
    for (int r = 1; r <= kAdpReasons; ++r) CHECK_EQ(b.m.adp().rejections(r), 0);
    CHECK_EQ(b.m.adp().step_error(), 0);
  }
}

void test_registers() {
  BlockModel m;
  m.init(true, true);
  m.set_adp_built(true);
  auto rd = [&m](uint32_t off) {
    int resp = 0;
    int exact = 0;
    return m.read(kRegAdpBase + off, &resp, &exact);
  };
  for (int k = 0; k < 8; ++k) m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(rd(kAdpCapLead), 1024);
  CHECK_EQ(rd(kAdpSwapLead), 1024);
  CHECK_EQ(rd(kAdpPowerFloor), 10737);
  CHECK_EQ(rd(kAdpPeakFrac), 64);
  CHECK_EQ(rd(kAdpAlnCfg), 3);
  CHECK_EQ(rd(kAdpLmsCfg), 0x701);
  CHECK_EQ(rd(kAdpStepLo), 0x0D0B0B0Bu);
  CHECK_EQ(rd(kAdpStepHi), 0x00161310u);
  CHECK_EQ(rd(kAdpErrBound), 0x0019999Au);
  CHECK_EQ(rd(kAdpNormBound), 0x10000000u);
  CHECK_EQ(rd(0x38), 0);
  CHECK_EQ(rd(0xB0), 0);

  // field masks, applied at the next edge
  m.write(kRegAdpBase + kAdpLmsCfg, 0xFFFFFFFFu, 0x1);
  CHECK_EQ(rd(kAdpLmsCfg), 0x701);
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(rd(kAdpLmsCfg), 0x1F07);
  m.write(kRegAdpBase + kAdpStepHi, 0xFFFFFFFFu, 0xF);
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(rd(kAdpStepHi), 0x001F1F1Fu);
  m.write(kRegAdpBase + kAdpStatus, 0xFFFFFFFFu, 0xF);
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(rd(kAdpStatus), 0);

  // a start with a queue entry is refused, with no change
  m.write(kRegSwapIdxLo, 5000, 0xF);
  m.edge(false, 0, false, true, false, 0);
  m.write(kRegSwapPush, 1, 0xF);
  for (int k = 0; k < 4; ++k) m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.ingress().entries(), 1);
  CHECK_EQ(m.write(kRegAdpBase + kAdpCtrl, 3, 0xF), kRespSlverr);
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(rd(kAdpCtrl), 0);
  CHECK_EQ((m.status() >> kStAdpRefused) & 1u, 1);
  CHECK(!m.adp().busy());

  // single-block start index behind the count
  m.write(kRegSwapCtrl, 1, 0xF);
  for (int k = 0; k < 4; ++k) m.edge(true, 0, false, true, false, 0);
  CHECK_EQ(m.ingress().entries(), 0);
  m.write(kRegAdpBase + kAdpCapStartLo, 2, 0xF);
  m.edge(true, 0, false, true, false, 0);
  CHECK_EQ(m.write(kRegAdpBase + kAdpCtrl, 1, 0xF), kRespOkay);
  for (int k = 0; k < 8; ++k) m.edge(true, 0, false, true, false, 0);
  CHECK_EQ((m.status() >> kStCapError) & 1u, 1);
  CHECK(!m.adp().busy());
  CHECK_EQ(rd(kAdpLastStartLo), 2);

  // a sync while armed: rejection 6, counted, cleared by a write
  m.write(kRegAdpBase + kAdpCapStartLo, 100000, 0xF);
  m.edge(true, 0, false, true, false, 0);
  m.write(kRegSyncLoadLo, 50000, 0xF);
  m.edge(true, 0, false, true, false, 0);
  m.write(kRegAdpBase + kAdpCtrl, 1, 0xF);
  for (int k = 0; k < 4; ++k) m.edge(true, 0, false, true, false, 0);
  CHECK(m.adp().busy());
  m.edge(true, 0, true, true, false, 0);
  for (int k = 0; k < 8; ++k) m.edge(true, 0, false, true, false, 0);
  CHECK(!m.adp().busy());
  CHECK_EQ(rd(kAdpRejBase + 4 * (kRejSync - 1)), 1);
  CHECK_EQ((rd(kAdpStatus) >> 12) & 0xFu, kRejSync);
  CHECK_EQ((m.status() >> kStBlkRejected) & 1u, 1);
  CHECK_EQ(rd(kAdpRejBase + 4 * (kRejSync - 1)), 1);  // a read does not clear it
  m.write(kRegAdpBase + kAdpRejBase + 4 * (kRejSync - 1), 0xFFFFFFFFu, 0x1);
  CHECK_EQ(rd(kAdpRejBase + 4 * (kRejSync - 1)), 1);
  m.edge(true, 0, false, true, false, 0);
  CHECK_EQ(rd(kAdpRejBase + 4 * (kRejSync - 1)), 0);

  // a start index behind the count with syncs around the arm: CAP_ERROR, no SYNC
  m.write(kRegAdpBase + kAdpCapStartLo, 40, 0xF);
  m.edge(true, 0, false, true, false, 0);
  m.write(kRegSyncLoadLo, 30000, 0xF);
  m.edge(true, 0, false, true, false, 0);
  m.edge(true, 0, false, true, false, 0);
  m.write(kRegAdpBase + kAdpCtrl, 1, 0xF);
  for (int k = 0; k < 8; ++k) m.edge(true, 0, (k & 1) == 0, true, false, 0);
  for (int k = 0; k < 8; ++k) m.edge(true, 0, false, true, false, 0);
  CHECK(!m.adp().busy());
  CHECK_EQ((m.status() >> kStCapError) & 1u, 1);
  CHECK_EQ(rd(kAdpRejBase + 4 * (kRejSync - 1)), 0);
  CHECK_EQ(rd(kAdpLastStartLo), 40);

  // a write of OUT_GAIN during the capture: rejection 7
  m.write(kRegAdpBase + kAdpCapStartLo, uint32_t(m.count() + 200), 0xF);
  m.edge(true, 0, false, true, false, 0);
  m.write(kRegAdpBase + kAdpCtrl, 1, 0xF);
  for (int k = 0; k < 300; ++k) m.edge(true, 0, false, true, true, 0);
  m.write(kRegOutGain, 0x4000, 0x1);
  for (int k = 0; k < 8; ++k) m.edge(true, 0, false, true, true, 0);
  CHECK_EQ((rd(kAdpStatus) >> 12) & 0xFu, kRejGainWr);

  // without the adaptation side built the window reads zero
  BlockModel n;
  n.init(true, true);
  int resp = 0;
  int exact = 0;
  CHECK_EQ(n.read(kRegAdpBase + kAdpCapLead, &resp, &exact), 0);
  CHECK_EQ((n.read(kRegFeatures, &resp, &exact) >> 1) & 1u, 0);
}

// CLOSED LOOP
// The transmit model drives a Wiener-Hammerstein amplifier (the one of
// dv/py/adp_proto.py), whose output comes back through a delay of 10.5
// samples, -3 dB, 70 degrees, noise 50 dB down and 16-bit rounding.
using cd = std::complex<double>;

constexpr double kFs = 983.04e6;
constexpr double kScs = 30e3;
constexpr double kCarrierBw = 3276 * kScs;
constexpr int kEvalLen = 32768;
constexpr int kEvalEdge = 64;
constexpr int kObsTaps = 22;
constexpr double kObsDelay = 10.5;

void fft(std::vector<cd> &a, bool inverse) {
  const size_t n = a.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(a[i], a[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    const double ang = 2 * M_PI / double(len) * (inverse ? 1 : -1);
    const cd wl(std::cos(ang), std::sin(ang));
    for (size_t i = 0; i < n; i += len) {
      cd w(1.0, 0.0);
      for (size_t k = 0; k < len / 2; ++k) {
        const cd u = a[i + k];
        const cd v = a[i + k + len / 2] * w;
        a[i + k] = u + v;
        a[i + k + len / 2] = u - v;
        w *= wl;
      }
    }
  }
  if (inverse) {
    for (cd &v : a) v /= double(n);
  }
}

struct Amplifier {
  double drive = 0.0;
  cd pre1, pre2, post1, post2;
  cd step(const cd &u) {
    const cd ud = u * drive;
    const cd v = ud + cd(-0.10, 0.05) * pre1 + 0.02 * pre2;
    pre2 = pre1;
    pre1 = ud;
    const double a = std::abs(v);
    const double am = 1.0 / std::pow(1.0 + std::pow(a, 4.0), 0.25);
    const double pm = (30.0 * M_PI / 180.0) * a * a / (1.0 + a * a);
    const cd w = v * am * std::polar(1.0, pm);
    const cd y = w + cd(0.06, -0.04) * post1 - 0.015 * post2;
    post2 = post1;
    post1 = w;
    return y;
  }
};

// Least-squares fractional delay over |f| <= 0.21 fs
std::vector<double> delay_filter(double delay, double band) {
  const int n = kObsTaps;
  const double wc = 2 * M_PI * band;
  auto integ = [wc](double m) { return std::fabs(m) < 1e-12 ? 2 * wc : 2 * std::sin(wc * m) / m; };
  std::vector<std::vector<double>> r(n, std::vector<double>(n + 1));
  for (int k = 0; k < n; ++k) {
    for (int l = 0; l < n; ++l) r[k][l] = integ(k - l) + (k == l ? 1e-9 : 0.0);
    r[k][n] = integ(k - delay);
  }
  for (int c = 0; c < n; ++c) {
    int piv = c;
    for (int k = c + 1; k < n; ++k) {
      if (std::fabs(r[k][c]) > std::fabs(r[piv][c])) piv = k;
    }
    std::swap(r[c], r[piv]);
    for (int k = 0; k < n; ++k) {
      if (k == c) continue;
      const double f = r[k][c] / r[c][c];
      for (int l = c; l <= n; ++l) r[k][l] -= f * r[c][l];
    }
  }
  std::vector<double> h(n);
  for (int k = 0; k < n; ++k) h[k] = r[k][n] / r[k][k];
  return h;
}

double nmse_db(const std::vector<cd> &y, const std::vector<cd> &x, double *tau_out) {
  const size_t n = x.size();
  std::vector<cd> xf = x;
  fft(xf, false);
  auto err = [&](double tau) {
    std::vector<cd> xd(n);
    for (size_t k = 0; k < n; ++k) {
      const double f = (k < n / 2 ? double(k) : double(k) - double(n)) / double(n);
      xd[k] = xf[k] * std::polar(1.0, -2 * M_PI * f * tau);
    }
    fft(xd, true);
    cd num(0.0, 0.0);
    double den = 0.0;
    for (size_t k = kEvalEdge; k < n - kEvalEdge; ++k) {
      num += std::conj(xd[k]) * y[k];
      den += std::norm(xd[k]);
    }
    const cd g = num / den;
    double e = 0.0;
    double p = 0.0;
    for (size_t k = kEvalEdge; k < n - kEvalEdge; ++k) {
      e += std::norm(y[k] - g * xd[k]);
      p += std::norm(g * xd[k]);
    }
    return e / p;
  };
  double lo = -1.0;
  double hi = 1.0;
  for (int it = 0; it < 30; ++it) {
    const double a = hi - (hi - lo) * 0.618;
    const double b = lo + (hi - lo) * 0.618;
    if (err(a) < err(b)) {
      hi = b;
    } else {
      lo = a;
    }
  }
  if (tau_out) *tau_out = (lo + hi) / 2;
  return 10 * std::log10(err((lo + hi) / 2));
}

double acpr_db(const std::vector<cd> &y, int carriers) {
  const int nseg = 4096;
  std::vector<double> p(nseg, 0.0);
  for (size_t s = 0; s + nseg <= y.size(); s += nseg / 2) {
    std::vector<cd> seg(nseg);
    for (int k = 0; k < nseg; ++k) seg[k] = y[s + k] * (0.5 - 0.5 * std::cos(2 * M_PI * k / nseg));
    fft(seg, false);
    for (int k = 0; k < nseg; ++k) p[k] += std::norm(seg[k]);
  }
  auto band = [&](double centre) {
    double sum = 0.0;
    for (int k = 0; k < nseg; ++k) {
      const double f = (k < nseg / 2 ? k : k - nseg) * kFs / nseg;
      if (std::fabs(f - centre) <= kCarrierBw / 2) sum += p[k];
    }
    return sum;
  };
  std::vector<double> centres;
  if (carriers == 1) {
    centres = {0.0};
  } else {
    for (double f : {-150e6, -50e6, 50e6, 150e6}) centres.push_back(std::round(f / kScs) * kScs);
  }
  double carrier = 0.0;
  for (double c : centres) carrier += band(c);
  carrier /= double(centres.size());
  const double lo = centres.front() - 100e6;
  const double hi = centres.back() + 100e6;
  return 10 * std::log10(std::max(band(lo), band(hi)) / carrier);
}

struct LoopBlock {
  uint64_t swap = 0;
  double delay = 0.0;
  double err_db = 0.0;
  double cmax = 0.0;
  double norm = 0.0;
  int csat = 0;
  int vsat = 0;
  int e_sat = 0;
  int a_sat = 0;
  double a_head = 0.0;
  int e0_sat = 0;
  int yn_sat = 0;
  int64_t e_max = 0;
  std::array<int, kOrdersAll> g{};
  std::array<int, kOrdersAll> q{};
};

int loop_main(int argc, char **argv) {
  std::string file;
  int blocks = 20;
  int cross = 1;
  int carriers = 1;
  for (int k = 2; k < argc; ++k) {
    const std::string a = argv[k];
    if (a == "--blocks" && k + 1 < argc) {
      blocks = std::atoi(argv[++k]);
    } else if (a == "--cross" && k + 1 < argc) {
      cross = std::atoi(argv[++k]);
    } else if (a == "--carriers" && k + 1 < argc) {
      carriers = std::atoi(argv[++k]);
    } else {
      file = a;
    }
  }
  FILE *f = std::fopen(file.c_str(), "rb");
  if (!f) {
    std::printf("loop: cannot open '%s'\n", file.c_str());
    return 2;
  }
  std::vector<int16_t> raw;
  int16_t buf[8192];
  size_t got;
  while ((got = std::fread(buf, sizeof(int16_t), 8192, f)) > 0) raw.insert(raw.end(), buf, buf + got);
  std::fclose(f);
  const size_t len = raw.size() / 2;
  std::vector<Cplx> x(len);
  double peak = 0.0;
  for (size_t n = 0; n < len; ++n) {
    x[n] = cx(raw[2 * n], raw[2 * n + 1]);
    peak = std::max(peak, std::hypot(double(x[n].re), double(x[n].im)));
  }

  // shifts that keep every order below 1.9 at the peak
  const int head[6] = {0, 1, 1, 2, 2, 3};
  uint32_t shift = 0;
  const double pr = peak / 32768.0;
  for (int k = 1; k <= 6; ++k) {
    int s = int(std::floor(std::log2(1.9 / std::pow(pr, k)))) + head[k - 1];
    s = std::min(std::max(s, 0), 15);
    shift |= uint32_t(s) << (4 * (k - 1));
  }
  std::printf("%zu samples, peak %.2f dBFS, SHIFT 0x%06X, CROSS_EN %d\n", len, 20 * std::log10(pr), shift, cross);

  // amplifier drive for a -16 dBFS input 9 dB below the knee, observation level
  Amplifier amp_probe;
  amp_probe.drive = std::pow(10.0, -9.0 / 20.0) / std::pow(10.0, -16.0 / 20.0) / 32768.0;
  double pa_pow = 0.0;
  for (int n = 0; n < kEvalLen; ++n) pa_pow += std::norm(amp_probe.step(cd(double(x[n].re), double(x[n].im))));
  const double pa_rms = std::sqrt(pa_pow / kEvalLen);
  const double obs_rms = std::pow(10.0, (-15.0 - 3.0) / 20.0) * 32768.0;
  const cd obs_gain = std::polar(obs_rms / pa_rms, 70.0 * M_PI / 180.0);
  const double noise_sd = obs_rms * std::pow(10.0, -50.0 / 20.0) / std::sqrt(2.0);
  const std::vector<double> h = delay_filter(kObsDelay, 0.21);
  double h_err = 0.0;
  for (int k = -200; k <= 200; ++k) {
    const double w = 2 * M_PI * 0.2 * k / 200.0;
    cd resp(0.0, 0.0);
    for (int t = 0; t < kObsTaps; ++t) resp += h[t] * std::polar(1.0, -w * t);
    h_err = std::max(h_err, std::abs(resp - std::polar(1.0, -w * kObsDelay)));
  }
  std::printf("observation filter: %d taps, delay %.1f, worst error %.1f dB over |f| <= 0.2 fs\n", kObsTaps, kObsDelay,
              20 * std::log10(h_err));

  static BlockModel m;
  m.init(cross != 0, true);
  m.set_adp_built(true);
  m.write(kRegShift, shift, 0xF);
  m.edge(false, 0, false, true, false, 0);
  m.write(kRegAdpBase + kAdpCtrl, 3, 0xF);

  Amplifier amp;
  amp.drive = amp_probe.drive;
  std::vector<cd> ypa;
  std::vector<cd> pa_hist(kObsTaps);
  std::mt19937_64 rng(11);
  std::normal_distribution<double> noise(0.0, noise_sd);
  bool obs_valid = false;
  uint64_t obs_data = 0;
  std::vector<LoopBlock> done;
  std::vector<uint64_t> fires;
  bool wrapped = false;
  bool stop = false;
  int rejected = 0;
  uint64_t stop_at = 0;
  while (!stop) {
    const uint64_t n = m.count();
    if (n + 2 > len) wrapped = true;
    const uint64_t data = pack_lane(x[n % len], x[(n + 1) % len]);
    m.edge(true, data, false, true, obs_valid, obs_data);

    // amplifier and observation of the beat presented after this edge
    uint64_t out = 0;
    obs_valid = m.out(&out);
    if (obs_valid) {
      Cplx ob[2];
      for (int l = 0; l < 2; ++l) {
        const SampleTrace &t = m.presented().lane[l];
        const cd y = amp.step(cd(double(t.out.re), double(t.out.im)));
        if (ypa.size() <= t.idx) ypa.resize(t.idx + 1);
        ypa[t.idx] = y;
        for (int k = kObsTaps - 1; k > 0; --k) pa_hist[k] = pa_hist[k - 1];
        pa_hist[0] = y;
        cd z(0.0, 0.0);
        for (int k = 0; k < kObsTaps; ++k) z += h[k] * pa_hist[k];
        z = z * obs_gain + cd(noise(rng), noise(rng));
        ob[l] = cx(r16(z.real()), r16(z.imag()));
      }
      obs_data = pack_lane(ob[0], ob[1]);
    }

    const uint32_t ev = m.adp().events();
    const IngressEvents &iev = m.ingress().events();
    if (iev.fire && iev.fire_src == kSrcEngine) {
      fires.push_back(m.accepted().in.i0 + uint64_t(m.accepted().in.fire_lane));
    }
    if (ev & (1u << kEvDone)) {
      const BlockRecord &r = m.adp().last_block();
      LoopBlock b;
      b.swap = r.push_idx;
      b.delay = double(r.aln.delay) / 4096.0;
      b.err_db = 10 * std::log10(std::max(1.0, double(r.pre.blk_err)) / 16777216.0);
      const int nterms = cross ? kTermsMax : kAligned;
      for (int i = 0; i < nterms; ++i) {
        b.cmax = std::max(b.cmax, std::fabs(r.cand.cand[i].c / 65536.0));
        b.cmax = std::max(b.cmax, std::fabs(r.cand.cand[i].d / 65536.0));
      }
      b.norm = double(r.cand.norm) / 8388608.0;
      b.csat = r.cand.csat_parts;
      b.vsat = r.vsat;
      b.e_sat = r.trace.e_sat;
      b.a_sat = r.trace.a_sat;
      b.a_head = std::log2(std::max<double>(1.0, double(r.trace.a_max)));
      b.e0_sat = r.stream.e0_sat;
      b.yn_sat = r.stream.yn_sat;
      b.e_max = r.trace.e_max;
      for (int k = 0; k < kOrdersAll; ++k) {
        b.g[k] = r.wa.g[k];
        b.q[k] = r.wa.q[k];
      }
      done.push_back(b);
    }
    if (ev & (1u << kEvRejected)) {
      ++rejected;
      if (rejected <= 3) std::printf("block rejected, reason %u\n", (m.adp().status() >> 12) & 0xFu);
      if (rejected >= 4 * blocks) stop = true;
    }
    if (ev & (1u << kEvHalted)) {
      std::printf("engine halted, reason %u\n", (m.adp().status() >> 6) & 0x7u);
      stop_at = n + 2 * kEvalLen;
    }
    if (stop_at == 0 && int(fires.size()) >= blocks) stop_at = fires.back() + kEvalLen + 4 * kEvalEdge;
    if (stop_at != 0 && n > stop_at) stop = true;
    if (n > 3 * uint64_t(len)) stop = true;
  }
  if (wrapped) std::printf("note: the input file was shorter than the run and wrapped around\n");

  // NMSE and ACPR of each coefficient set, from 64 samples after its swap
  std::printf("block  NMSE dB  ACPR dBc  delay     error dB  max|c|  norm   C_SAT V_SAT e_sat a_sat log2|a| e0_sat\n");
  auto measure = [&](uint64_t first, double *acpr) {
    std::vector<cd> yy(kEvalLen);
    std::vector<cd> xx(kEvalLen);
    for (int k = 0; k < kEvalLen; ++k) {
      yy[k] = ypa[first + k];
      const Cplx &v = x[(first + k) % len];
      xx[k] = cd(double(v.re), double(v.im));
    }
    *acpr = acpr_db(yy, carriers);
    return nmse_db(yy, xx, nullptr);
  };
  double acpr0 = 0.0;
  const double nmse0 = measure(20000, &acpr0);
  std::printf("%5d  %7.2f  %8.2f\n", 0, nmse0, acpr0);
  int first_40 = -1;
  int first_acpr = -1;
  for (size_t b = 0; b < done.size() && b < fires.size(); ++b) {
    double acpr = 0.0;
    const double nm = measure(fires[b] + kEvalEdge, &acpr);
    const LoopBlock &d = done[b];
    std::printf("%5zu  %7.2f  %8.2f  %8.4f  %8.2f  %6.3f  %5.2f  %5d %5d %5d %5d  %6.2f  %5d\n", b + 1, nm, acpr,
                d.delay, d.err_db, d.cmax, d.norm, d.csat, d.vsat, d.e_sat, d.a_sat, d.a_head, d.e0_sat);
    if (first_40 < 0 && nm < -40.0) first_40 = int(b + 1);
    if (first_acpr < 0 && acpr0 - acpr >= 15.0) first_acpr = int(b + 1);
  }
  if (!done.empty()) {
    const LoopBlock &d = done.back();
    std::printf("last block: q = %d %d %d %d %d %d %d, g = %d %d %d %d %d %d %d, largest |e| %lld\n", d.q[0], d.q[1],
                d.q[2], d.q[3], d.q[4], d.q[5], d.q[6], d.g[0], d.g[1], d.g[2], d.g[3], d.g[4], d.g[5], d.g[6],
                (long long)d.e_max);
  }
  std::printf("NMSE below -40 dB from block %d, ACPR 15 dB better from block %d, %zu blocks written, %d rejected\n",
              first_40, first_acpr, done.size(), rejected);
  for (int r = 1; r <= kAdpReasons; ++r) {
    if (m.adp().rejections(r) != 0) std::printf("rejections with reason %d: %u\n", r, m.adp().rejections(r));
  }
  return (int(done.size()) >= blocks && first_40 > 0) ? 0 : 1;
}

}  // namespace

int main(int argc, char **argv) {
  if (argc > 1 && std::strcmp(argv[1], "--loop") == 0) return loop_main(argc, argv);

  test_divider();
  test_q8();
  test_parabola();
  test_farrow();
  test_gain();
  test_whiten();
  test_lms_steps();
  test_candidate();
  test_block_error();
  test_passes();
  test_lms_delay();
  test_capture();
  test_alignment();
  test_block_outcomes();
  test_change_precision();
  test_registers();
  test_engine_single();
  test_engine_continuous();
  test_engine_follow();
  test_engine_whiten();
  test_engine_halts();
  test_engine_sync();

  std::printf("%d checks, %d failed\n", g_checks, g_fails);
  return g_fails == 0 ? 0 : 1;
}
