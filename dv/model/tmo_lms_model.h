#ifndef TMO_LMS_MODEL_H
#define TMO_LMS_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

#include "tmo_aln_model.h"
#include "tmo_datapath.h"
#include "tmo_div_model.h"

namespace tmo {

// PRE-PASS AND WHITENING
constexpr int kPairs = 28;  // order pairs j <= k of the 7 x 7 matrix
constexpr int kErrFrac = 20;  // Pe << 20 over Px_U gives U8.24
constexpr int kLdlBits = 48;
constexpr int kLdlFrac = 40;
constexpr int kWtBits = 24;
constexpr int kWtFrac = 16;
constexpr int kVBits = 18;
constexpr int kGBase = 18;
constexpr int kGMin = -13;
constexpr int kGHalfMin = -4;  // lower limit H on (d_k + 1) >>> 1

// LMS AND WRITE-BACK
constexpr int kABits = 40;
constexpr int kAShift = 16;
constexpr int kAPBits = 24;
constexpr int kPShift = 14;
constexpr int kStepMin = 6;
constexpr int kUpdDly = 2;
constexpr int kPassesMax = 3;
constexpr int kDcFrac = 8;     // fractional bits of the change until the candidate rounds it
constexpr int kDcBits = 57;
constexpr int kMapShift = 22;  // product shift is 22 + g_k
constexpr int kLeakMin = 7;
constexpr int kNormShift = 9;
constexpr int kCoefBits = 18;

struct LmsSettings {
  std::array<int, kOrdersAll> step{{11, 11, 11, 13, 16, 19, 22}};  // as written, before the floor of 6
  int passes = 1;                                                   // as written, 0 acts as 1, above 3 as 3
  int leak = 7;                                                     // as written, below 7 acts as 7
};

// m_jk of the tap-0 basis, summed for j <= k and mirrored
using PairSums = std::array<std::array<int64_t, kOrdersAll>, kOrdersAll>;

struct Prepass {
  uint64_t px_u = 0;  // U43
  uint64_t pe = 0;    // Q4, U51
  PairSums m{};       // S50 each
  DivResult div;
  uint32_t blk_err = 0;
};

// LDL^T and the transform of one matrix, orders first .. first + n - 1
struct Whitener {
  int n = 0;
  int first = 0;
  std::array<int, kOrdersAll> q{};
  int64_t mp[kOrdersAll][kOrdersAll] = {};  // M'
  int64_t u[kOrdersAll][kOrdersAll] = {};
  int64_t l[kOrdersAll][kOrdersAll] = {};
  int64_t d[kOrdersAll] = {};
  int64_t w[kOrdersAll][kOrdersAll] = {};
  int64_t wt[kOrdersAll][kOrdersAll] = {};
  int dexp[kOrdersAll] = {};
  int g[kOrdersAll] = {};
  int divisions = 0;
  bool reject = false;
  int fail = 0;  // 1 M' saturates, 2 D <= 0, 3 divider, 4 L, u or D saturates, 5 W saturates, 6 Wt saturates
};

// Whitened values of the streamed samples
struct Whitened {
  std::vector<std::array<Cplx, kOrdersAll>> v;   // aligned, per streamed sample
  std::vector<std::array<Cplx, kCross>> vc;      // cross, order k and lag j at 4(k-1) + j
  int vsat = 0;
};

struct LmsTrace {
  int e_sat = 0;   // saturations of e(n)
  int a_sat = 0;   // saturations of a
  int64_t a_max = 0;
  int64_t e_max = 0;
  int64_t p_max = 0;
};

struct Candidate {
  std::array<Cplx, kTermsMax> dc{};  // S57 with 8 fractional bits
  std::array<Coef, kTermsMax> cand{};
  bool csat = false;
  int csat_parts = 0;  // saturated components
  uint32_t norm = 0;
};

inline int step_of(const LmsSettings &s, int order) { return s.step[order] < kStepMin ? kStepMin : s.step[order]; }
inline int passes_of(const LmsSettings &s) {
  return s.passes < 1 ? 1 : (s.passes > kPassesMax ? kPassesMax : s.passes);
}
inline int leak_of(const LmsSettings &s) { return s.leak < kLeakMin ? kLeakMin : s.leak; }
inline int order_of_term(int term) { return term < kAligned ? term % kOrdersAll : 1 + (term - kAligned) / 4; }

// STEPS OF A BLOCK
std::vector<std::array<Cplx, kTermsMax>> basis_stream(const std::vector<Cplx> &x, uint32_t shift, bool cross);
uint32_t block_error(uint64_t pe, uint64_t px_u, DivResult *div);
Prepass prepass(const Stream &st, const std::vector<std::array<Cplx, kTermsMax>> &basis);
Whitener whiten(const PairSums &m, int first, int n);
Whitened whiten_stream(const std::vector<std::array<Cplx, kTermsMax>> &basis, const Whitener &wa,
                       const Whitener &wc, bool cross);
std::array<Cplx, kTermsMax> lms(const Whitened &wv, const std::vector<Cplx> &e0, const LmsSettings &s, int nterms,
                                LmsTrace *trace);
// One sample of the recursion: prediction with a_pred, update of a. Returns e(n).
Cplx lms_step(const Cplx *v, const Cplx &e0, const Cplx *a_pred, Cplx *a, const int *shift, int nterms,
              LmsTrace *trace);
Candidate candidate(const std::array<Cplx, kTermsMax> &a, const Whitener &wa, const Whitener &wc, const Bank &bank,
                    int leak, int nterms);
uint32_t coef_norm(const std::array<Coef, kTermsMax> &cand, int nterms);

}  // namespace tmo

#endif
