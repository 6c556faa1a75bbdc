#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>

#include "tmo_block_model.h"
#include "tmo_dmodel.h"
#include "tmo_model.h"

using namespace tmo;

namespace {

int g_checks = 0;
int g_fails = 0;

#define CHECK_EQ(a, b)                                                                                 \
  do {                                                                                                 \
    ++g_checks;                                                                                        \
    const long long va = (long long)(a);                                                               \
    const long long vb = (long long)(b);                                                               \
    if (va != vb) {                                                                                    \
      ++g_fails;                                                                                       \
      std::printf("FAIL %s:%d  %s = %lld, expected %lld\n", __FILE__, __LINE__, #a, va, vb);         \
    }                                                                                                  \
  } while (0)

uint64_t beat(int i0, int q0, int i1, int q1) {
  return uint64_t(uint16_t(i0)) | (uint64_t(uint16_t(q0)) << 16) | (uint64_t(uint16_t(i1)) << 32) |
         (uint64_t(uint16_t(q1)) << 48);
}

int lane_i(uint64_t d, int lane) { return int16_t(uint16_t(d >> (32 * lane))); }
int lane_q(uint64_t d, int lane) { return int16_t(uint16_t(d >> (32 * lane + 16))); }

// Idle edges until the beat accepted at edge t is on the output
uint64_t output_of(BlockModel &m, uint64_t accept_edge) {
  while (m.edges() < accept_edge + kLatency - 1) m.edge(false, 0, false, true, false, 0);
  uint64_t d = 0;
  if (!m.out(&d)) {
    ++g_fails;
    std::printf("FAIL no output for the beat of edge %llu\n", (unsigned long long)accept_edge);
  }
  return d;
}

void idle(BlockModel &m, int n) {
  for (int k = 0; k < n; ++k) m.edge(false, 0, false, true, false, 0);
}

// Push through SWAP_PUSH and return the verdict three edges later
int push(BlockModel &m, uint64_t idx, int bank, int *reason) {
  m.edge(false, 0, false, true, false, 0);
  m.write(kRegSwapIdxLo, uint32_t(idx), 0xF);
  m.edge(false, 0, false, true, false, 0);
  m.write(kRegSwapIdxHi, uint32_t(idx >> 32), 0xF);
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.write(kRegSwapPush, uint32_t(bank), 0xF), kRespVerdict);
  int resp = -9;
  for (int k = 0; k < kPushClk; ++k) {
    int r = 0;
    CHECK_EQ(m.push_resp(&r), 0);
    m.edge(false, 0, false, true, false, 0);
  }
  CHECK_EQ(m.push_resp(&resp), 1);
  *reason = m.ingress().last_reject();
  return resp;
}

// Queue driven edge by edge, a beat at every edge unless told otherwise
struct QueueBench {
  Ingress q;
  IngressBeat in;
  uint64_t load = 0;  // SYNC_LOAD seen by a sync applied at the next edge
  void edge(bool valid = true, bool sync = false) { q.edge(valid, sync, true, load, 0, in); }
  void edges(int n) {
    for (int k = 0; k < n; ++k) edge();
  }
  const IngressEvents &ev() const { return q.events(); }
};

// Host entry accepted through a whole check, with beats running
void host_entry(QueueBench &b, uint64_t idx, int bank) {
  CHECK_EQ(b.q.host_push(bank, idx), kRejNone);
  b.edges(kPushClk);
  CHECK_EQ(b.ev().host_ok, 1);
}

void engine_entry(QueueBench &b, uint64_t idx, int bank, bool revert) {
  b.q.engine_push(bank, idx, revert);
  b.edges(kPushClk);
  CHECK_EQ(b.ev().engine_ok, 1);
}

// ENVELOPE
void test_envelope() {
  CHECK_EQ(envelope(30000, 0, 0).a, 29999);
  CHECK_EQ(envelope(0, -30000, 0).a, 29999);
  CHECK_EQ(envelope(-32768, -32768, 0).a, 46340);
  CHECK_EQ(envelope(12345, -6789, 0).a, 14088);
  CHECK_EQ(envelope(-32768, 0, 0).a, 32767);
  CHECK_EQ(envelope(32767, 32767, 0).a, 46339);
  CHECK_EQ(envelope(1, 0, 0).a, 1);
  CHECK_EQ(envelope(0, 0, 0).a, 0);

  // shifts 1 2 2 3 3 4 in the SHIFT field layout
  const Envelope e = envelope(12345, -6789, 0x433221);
  CHECK_EQ(e.w[1], 3693084672LL);
  CHECK_EQ(e.w[2], 793886976LL);
  CHECK_EQ(e.w[3], 341295888LL);
  CHECK_EQ(e.w[4], 73362384LL);
  CHECK_EQ(e.w[5], 31528944LL);
  CHECK_EQ(e.w[6], 6777223LL);
  CHECK_EQ(e.p[1], 112704);
  CHECK_EQ(e.p[2], 48455);
  CHECK_EQ(e.p[3], 20831);
  CHECK_EQ(e.p[4], 8955);
  CHECK_EQ(e.p[5], 3848);
  CHECK_EQ(e.p[6], 1654);
  CHECK_EQ(e.sat, 0);

  const Envelope f = envelope(-32768, -32768, 0xFFFFFF);
  CHECK_EQ(f.sat, 1);
  CHECK_EQ(f.p[6], 262143);
}

// PRODUCTS AND ROUNDING
// Each real product drops two LSBs (floor), p_re = k1 - k3, p_im = k1 + k2.
void test_products() {
  Coef c;
  c.c = -70001;
  c.d = 45678;
  Cplx p = term_product(10615, -5838, c);
  CHECK_EQ(p.re, -119098113);
  CHECK_EQ(p.im, 223384451);

  // k1 = 10 >>> 2 = 2, k2 = 12 >>> 2 = 3, k3 = -6 >>> 2 = -2
  c.c = 5;
  c.d = -7;
  p = term_product(-1, 3, c);
  CHECK_EQ(p.re, 4);
  CHECK_EQ(p.im, 5);

  // extremes: a = 2^17 - 1, b = -2^17
  c.c = -131072;
  c.d = 131071;
  p = term_product(131071, -131072, c);
  CHECK_EQ(p.re, 0);
  CHECK_EQ(p.im, 8589869056LL);
  p = term_product(-131072, -131072, c);
  CHECK_EQ(p.re, 8589901824LL);
  CHECK_EQ(p.im, 32768);

  // a = b = c = d = -2^17: k1 = k3 = 2^33, so p_re cancels and p_im = 2^33
  c.c = -131072;
  c.d = -131072;
  p = term_product(-131072, -131072, c);
  CHECK_EQ(p.re, 0);
  CHECK_EQ(p.im, 8589934592LL);

  // a = 1, b = 2, c = 1, d = 4: (ad + bc) / 4 = 1.5, but both floors give p_im = 0
  c.c = 1;
  c.d = 4;
  p = term_product(1, 2, c);
  CHECK_EQ(p.re, -2);
  CHECK_EQ(p.im, 0);

  // q = acc >>> 17, up on rem > 2^16 or on rem == 2^16 with q odd
  bool sat = false;
  CHECK_EQ(round_even(65536, &sat), 0);
  CHECK_EQ(round_even(196608, &sat), 2);
  CHECK_EQ(round_even(196607, &sat), 1);
  CHECK_EQ(round_even(65537, &sat), 1);
  CHECK_EQ(round_even(65535, &sat), 0);
  CHECK_EQ(round_even(-65536, &sat), 0);
  CHECK_EQ(round_even(-196608, &sat), -2);
  CHECK_EQ(round_even(-65537, &sat), -1);
  CHECK_EQ(round_even(-65535, &sat), 0);
  CHECK_EQ(round_even(-131072, &sat), -1);
  CHECK_EQ(round_even(4294901759LL, &sat), 32767);
  CHECK_EQ(round_even(-4295032832LL, &sat), -32768);
  CHECK_EQ(sat, 0);
  CHECK_EQ(round_even(4294901760LL, &sat), 32767);
  CHECK_EQ(sat, 1);
  sat = false;
  CHECK_EQ(round_even(-4295032833LL, &sat), -32768);
  CHECK_EQ(sat, 1);
  sat = false;
  CHECK_EQ(round_even((int64_t(1) << 39) - 1, &sat), 32767);
  CHECK_EQ(round_even(-(int64_t(1) << 39), &sat), -32768);
}

// ZERO COEFFICIENTS: y = round_half_even(x / 2) * 2, then the gain
void test_zero_coefficients() {
  BlockModel m;
  m.init(true, false);
  idle(m, 2);
  m.edge(true, beat(3, -3, 5, 7), false, true, false, 0);
  const uint64_t t0 = m.edges();
  m.edge(true, beat(-1, 1, 32767, -32768), false, true, false, 0);
  const uint64_t t1 = m.edges();
  uint64_t d = output_of(m, t0);
  CHECK_EQ(lane_i(d, 0), 4);
  CHECK_EQ(lane_q(d, 0), -4);
  CHECK_EQ(lane_i(d, 1), 4);
  CHECK_EQ(lane_q(d, 1), 8);
  d = output_of(m, t1);
  CHECK_EQ(lane_i(d, 0), 0);
  CHECK_EQ(lane_q(d, 0), 0);
  CHECK_EQ(lane_i(d, 1), 32767);
  CHECK_EQ(lane_q(d, 1), -32768);

  // gain 0.7 (11469) applies to the beat after the write edge
  m.write(kRegOutGain, 11469, 0xF);
  m.edge(true, beat(3, -3, 7, 32767), false, true, false, 0);
  const uint64_t t2 = m.edges();
  m.edge(true, beat(-32768, 0, 0, 0), false, true, false, 0);
  const uint64_t t3 = m.edges();
  d = output_of(m, t2);
  CHECK_EQ(lane_i(d, 0), 3);
  CHECK_EQ(lane_q(d, 0), -3);
  CHECK_EQ(lane_i(d, 1), 6);
  CHECK_EQ(lane_q(d, 1), 22938);
  d = output_of(m, t3);
  CHECK_EQ(lane_i(d, 0), -22938);

  // the saturated lane of 32767 was counted once at the output
  idle(m, 4);
  int resp = 0, exact = 0;
  CHECK_EQ(m.read(kRegSatOut, &resp, &exact), 1);
  CHECK_EQ(m.read(kRegSatCnv, &resp, &exact), 0);
}

// ONE COEFFICIENT ON b_0 OF TAP 1: u = x(n) + 0.5 x(n-1)
void test_tap1() {
  BlockModel m;
  m.init(true, false);
  m.set_coef(0, 7, 32768, 0);
  m.edge(true, beat(1000, -3, 7, 5), false, true, false, 0);
  const uint64_t t0 = m.edges();
  m.edge(true, beat(-201, 99, 0, 0), false, true, false, 0);
  const uint64_t t1 = m.edges();
  uint64_t d = output_of(m, t0);
  CHECK_EQ(lane_i(d, 0), 1000);
  CHECK_EQ(lane_q(d, 0), -4);
  CHECK_EQ(lane_i(d, 1), 508);
  CHECK_EQ(lane_q(d, 1), 4);
  d = output_of(m, t1);
  CHECK_EQ(lane_i(d, 0), -198);
  CHECK_EQ(lane_q(d, 0), 102);
  CHECK_EQ(lane_i(d, 1), -100);
  CHECK_EQ(lane_q(d, 1), 50);

  // j0.25 on tap 1: u = x(n) + j 0.25 x(n-1), the last sample in the history is (0, 0)
  m.set_coef(0, 7, 0, 16384);
  idle(m, 3);  // gaps do not move the histories
  m.edge(true, beat(400, 400, 10, -10), false, true, false, 0);
  d = output_of(m, m.edges());
  CHECK_EQ(lane_i(d, 0), 400);
  CHECK_EQ(lane_q(d, 0), 400);
  CHECK_EQ(lane_i(d, 1), -90);  // u = (10 - 100, -10 + 100)
  CHECK_EQ(lane_q(d, 1), 90);
}

// TWO TERMS OF ONE SAMPLE, with the floors of the products
// x = 12345 - 6789j with shifts 1 2 2 3 3 4: b_1 = 10615 - 5838j, b_4 = 843 - 464j.
// Term 1 is -70001 + 45678j, term 4 is 3000 - 131072j, gain 0.7.
void test_two_terms() {
  BlockModel m;
  m.init(true, false);
  m.set_coef(0, 1, -70001, 45678);
  m.set_coef(0, 4, 3000, -131072);
  m.write(kRegShift, 0x433221, 0xF);
  m.write(kRegOutGain, 11469, 0xF);
  m.edge(false, 0, false, true, false, 0);
  m.edge(true, beat(12345, -6789, 0, 0), false, true, false, 0);
  const SampleTrace &t = m.accepted().lane[0];
  CHECK_EQ(t.basis[1].re, 10615);
  CHECK_EQ(t.basis[1].im, -5838);
  CHECK_EQ(t.basis[4].re, 843);
  CHECK_EQ(t.basis[4].im, -464);
  CHECK_EQ(t.acc.re, 675371705LL);  // 12345 * 2^16 - 119098113 - 14572102
  CHECK_EQ(t.acc.im, -249510877LL);  // -6789 * 2^16 + 223384451 - 27971424
  CHECK_EQ(t.y.re, 5153);
  CHECK_EQ(t.y.im, -1904);
  CHECK_EQ(t.out.re, 7214);
  CHECK_EQ(t.out.im, -2666);
  CHECK_EQ(t.cnv_sat, 0);
}

// WORST CASE
// x = -32768 - 32768j, every power saturated (P = 2^18 - 1), every coefficient
// -131072 + 131071j. Five order-0 terms give p = 8589901824 + 32768j and 42
// terms of order 1 and up give p = 4294950912 + 16384j.
void test_worst_case() {
  BlockModel m;
  m.init(true, false);
  for (int i = 0; i < kTermsMax; ++i) m.set_coef(0, i, -131072, 131071);
  m.write(kRegShift, 0xFFFFFF, 0xF);
  m.edge(false, 0, false, true, false, 0);
  for (int b = 0; b < 3; ++b) m.edge(true, beat(-32768, -32768, -32768, -32768), false, true, false, 0);
  const BeatTrace &t = m.accepted();
  CHECK_EQ(t.lane[1].acc.re, 221189963776LL);
  CHECK_EQ(t.lane[1].acc.im, -2146631680LL);
  CHECK_EQ(t.lane[1].y.re, 32767);
  CHECK_EQ(t.lane[1].y.im, -16378);  // -16377.5, a tie to the even value
  CHECK_EQ(t.lane[1].cnv_sat, 1);
  CHECK_EQ(t.lane[1].env.sat, 1);
  CHECK_EQ(t.lane[1].out.re, 32767);
  CHECK_EQ(t.lane[1].out.im, -32756);
}

// TX_ON DELAY AND TX_EN
void test_txon() {
  BlockModel m;
  m.init(true, false);
  m.edge(false, 0, false, true, false, 0);
  m.write(kRegTxonDly, 3, 0xF);
  // tx_on 1, 0, 1, 1 per beat; delay 3 samples
  const int txon[4] = {1, 0, 1, 1};
  int seen[8];
  for (int b = 0; b < 4; ++b) {
    m.edge(true, beat(100, 100, 100, 100), false, txon[b], false, 0);
    seen[2 * b] = m.accepted().in.txon[0];
    seen[2 * b + 1] = m.accepted().in.txon[1];
  }
  const int expected[8] = {0, 0, 0, 1, 1, 0, 0, 1};
  for (int n = 0; n < 8; ++n) CHECK_EQ(seen[n], expected[n]);
  CHECK_EQ(m.accepted().lane[0].out.re, 0);
  CHECK_EQ(m.accepted().lane[1].out.re, 100);

  m.write(kRegCtrl, 0, 0xF);
  m.edge(true, beat(100, 100, 100, 100), false, true, false, 0);
  CHECK_EQ(m.accepted().lane[1].out.re, 0);
}

// DOUBLE MODEL AGAINST THE BIT-TRUE MODEL
void test_double_model() {
  BlockModel m;
  m.init(true, false);
  DModel dm(true);
  const uint32_t shift = 0x433221;
  m.write(kRegShift, shift, 0xF);
  m.set_coef(0, 2, 5000, 2000);
  m.set_coef(0, 9, -3000, 1000);
  m.set_coef(0, 4, -2000, -500);
  m.set_coef(0, 7, 1500, 300);
  m.set_coef(0, cross_index(2, 1), 700, -400);
  std::mt19937 rng(7);
  std::normal_distribution<double> nd(0.0, 6000.0);
  double err = 0.0, sig = 0.0;
  m.edge(false, 0, false, true, false, 0);
  for (int b = 0; b < 20000; ++b) {
    int v[4];
    for (int &x : v) x = int(std::lround(std::max(-30000.0, std::min(30000.0, nd(rng)))));
    m.edge(true, beat(v[0], v[1], v[2], v[3]), false, true, false, 0);
    const BeatTrace &t = m.accepted();
    for (int lane = 0; lane < 2; ++lane) {
      const cdouble o = dm.sample(v[2 * lane], v[2 * lane + 1], t.settings, m.bank(t.lane[lane].bank));
      const cdouble r(double(t.lane[lane].out.re), double(t.lane[lane].out.im));
      err += std::norm(r - o);
      sig += std::norm(o);
    }
  }
  const double nmse = 10.0 * std::log10(err / sig);
  std::printf("double model against bit-true model: NMSE %.1f dB\n", nmse);
  ++g_checks;
  if (!(nmse < -70.0)) {
    ++g_fails;
    std::printf("FAIL NMSE %.1f dB above -70 dB\n", nmse);
  }
}

// REGISTERS AND BANK LOCK
void test_registers() {
  BlockModel m;
  m.init(true, false);
  int resp = 0, exact = 0;
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.read(kRegId, &resp, &exact), 0x544D4F01);
  CHECK_EQ(m.read(kRegFeatures, &resp, &exact), 0x00202F01);
  CHECK_EQ(m.read(kRegCtrl, &resp, &exact), 1);
  CHECK_EQ(m.read(kRegOutGain, &resp, &exact), 0x4000);

  // the active bank is locked, the shadow bank takes writes
  CHECK_EQ(m.write(kRegCoefBase + 8 * 3, 5, 0xF), kRespSlverr);
  CHECK_EQ((m.status() >> kStCoefRefused) & 1, 1);
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.write(kRegCoefBase + kCoefBankStride + 8 * 3 + 4, 0x3FFFF, 0x0), kRespOkay);
  CHECK_EQ(m.read(kRegCoefBase + kCoefBankStride + 8 * 3 + 4, &resp, &exact), 0);  // read first
  CHECK_EQ(exact, 1);
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.read(kRegCoefBase + kCoefBankStride + 8 * 3 + 4, &resp, &exact), 0xFFFFFFFFu);
  CHECK_EQ(exact, 0);
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.read(kRegCoefBase + kCoefBankStride + 8 * 3 + 4, &resp, &exact), 0xFFFFFFFFu);
  CHECK_EQ(exact, 1);
  CHECK_EQ(m.write(kRegCoefBase + kCoefBankStride + 8 * 50, 5, 0xF), kRespOkay);
  CHECK_EQ(m.read(kRegCoefBase + kCoefBankStride + 8 * 50, &resp, &exact), 0);

  // WSTRB on a read-write register, read before write in one edge
  m.edge(false, 0, false, true, false, 0);
  m.write(kRegOutGain, 0x1234, 0x1);
  CHECK_EQ(m.read(kRegOutGain, &resp, &exact), 0x4000);
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.read(kRegOutGain, &resp, &exact), 0x4034);

  // W1C
  m.write(kRegStatus, 0xFFFFFFFF, 0xF);
  CHECK_EQ(m.status(), 0);
  m.write(kRegIrqEn, 1u << kStCoefRefused, 0xF);
  CHECK_EQ(m.irq(), 0);
  m.edge(false, 0, false, true, false, 0);
  m.write(kRegCoefBase, 1, 0xF);
  CHECK_EQ(m.irq(), 1);

  // STATUS is compared from the third clock after an event
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.read(kRegStatus, &resp, &exact), 1u << kStCoefRefused);
  CHECK_EQ(exact, 0);
  idle(m, 2);
  CHECK_EQ(m.read(kRegStatus, &resp, &exact), 1u << kStCoefRefused);
  CHECK_EQ(exact, 1);
  CHECK_EQ(m.read(kRegSwapStatus, &resp, &exact), 0x20u);  // bank 0 active and locked
  CHECK_EQ(exact, 1);
}

// SATURATION COUNTERS: read-only, cleared by any write
void test_sat_counters() {
  BlockModel m;
  m.init(true, false);
  m.write(kRegShift, 0xFFFFFF, 0xF);
  m.edge(false, 0, false, true, false, 0);
  // with every shift at 15 lane 0 saturates and the zero sample of lane 1 does not
  for (int b = 0; b < 3; ++b) m.edge(true, beat(-32768, -32768, 0, 0), false, true, false, 0);
  idle(m, 40);
  int resp = 0, exact = 0;
  CHECK_EQ(m.read(kRegSatBfg, &resp, &exact), 3);
  CHECK_EQ(exact, 1);
  CHECK_EQ(m.write(kRegSatBfg, 0x1234, 0x0), kRespOkay);
  CHECK_EQ(m.read(kRegSatBfg, &resp, &exact), 3);  // read before the write
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.read(kRegSatBfg, &resp, &exact), 0);
  CHECK_EQ(resp, kRespOkay);
  CHECK_EQ(m.read(kRegSatCnv, &resp, &exact), 0);
}

void test_swap_queue() {
  BlockModel m;
  m.init(true, false);
  int reason = 0;
  idle(m, 1);

  // LEAD at 63 ahead, accepted at 64 ahead
  CHECK_EQ(push(m, 63, 1, &reason), kRespSlverr);
  CHECK_EQ(reason, kRejLead);
  CHECK_EQ(push(m, 64, 1, &reason), kRespOkay);
  CHECK_EQ(m.ingress().entries(), 1);

  // a bank targeted by an entry is locked
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.write(kRegCoefBase + kCoefBankStride, 7, 0xF), kRespSlverr);

  // ORDER one sample behind the tail, FULL at the fifth entry
  CHECK_EQ(push(m, 65, 0, &reason), kRespSlverr);
  CHECK_EQ(reason, kRejOrder);
  CHECK_EQ(push(m, 67, 0, &reason), kRespOkay);
  CHECK_EQ(push(m, 69, 1, &reason), kRespOkay);
  CHECK_EQ(push(m, 200, 1, &reason), kRespOkay);
  CHECK_EQ(push(m, 300, 0, &reason), kRespSlverr);
  CHECK_EQ(reason, kRejFull);
  CHECK_EQ(m.swap_status() & 7u, 4u);

  // stream: 64 fires on lane 0, 67 on lane 1, 69 on lane 1
  int fired = 0;
  for (int b = 0; b < 36; ++b) {
    m.edge(true, beat(b, 0, b, 0), false, true, false, 0);
    const IngressBeat &in = m.accepted().in;
    if (in.i0 == 64) {
      CHECK_EQ(in.fire_lane, 0);
      CHECK_EQ(in.bank[0], 1);
      CHECK_EQ(in.bank[1], 1);
      ++fired;
    }
    if (in.i0 == 66) {
      CHECK_EQ(in.fire_lane, 1);
      CHECK_EQ(in.bank[0], 1);
      CHECK_EQ(in.bank[1], 0);
      ++fired;
    }
    if (in.i0 == 68) {
      CHECK_EQ(in.fire_lane, 1);
      CHECK_EQ(in.bank[0], 0);
      CHECK_EQ(in.bank[1], 1);
      ++fired;
    }
  }
  CHECK_EQ(fired, 3);
  CHECK_EQ(m.ingress().active_bank(), 1);

  // drain: bank 0 stopped being active at the edge that fired 69
  // (beat 34, i0 = 68); it is locked for 20 clocks after that edge
  const uint64_t fire_edge = m.edges() - 1;
  while (m.edges() < fire_edge + 19) m.edge(false, 0, false, true, false, 0);
  m.edge(false, 0, false, true, false, 0);  // edge fire + 20
  CHECK_EQ(m.write(kRegCoefBase, 9, 0xF), kRespSlverr);
  m.edge(false, 0, false, true, false, 0);  // edge fire + 21
  CHECK_EQ(m.write(kRegCoefBase, 9, 0xF), kRespOkay);
}

// SYNC ON ITS RISING EDGE
void test_sync_edge() {
  // a level held over three beats is one sync
  {
    QueueBench b;
    b.load = 1000;
    b.edge(true, true);
    CHECK_EQ(b.in.i0, 1000);
    CHECK_EQ(b.in.sync_moved, 1);
    b.edge(true, true);
    CHECK_EQ(b.in.i0, 1002);
    CHECK_EQ(b.in.sync_applied, 0);
    b.edge(true, true);
    CHECK_EQ(b.in.i0, 1004);
    CHECK_EQ(b.q.count(), 1006);
  }

  // an event in a gap is held; the level still high at the beat adds nothing
  {
    QueueBench b;
    b.edges(2);
    b.load = 500;
    b.edge(false, true);
    CHECK_EQ(b.q.sync_held(), 1);
    b.edge(true, true);
    CHECK_EQ(b.in.i0, 500);
    b.edge(true, true);
    CHECK_EQ(b.in.i0, 502);
    CHECK_EQ(b.q.sync_held(), 0);
  }

  // three pulses in gaps count as one, with the SYNC_LOAD value of the beat
  {
    QueueBench b;
    b.edges(1);
    b.load = 700;
    b.edge(false, true);
    b.edge(false, false);
    b.edge(false, true);
    b.edge(false, false);
    b.edge(false, true);
    b.load = 800;
    b.edge(true, false);
    CHECK_EQ(b.in.i0, 800);
    CHECK_EQ(b.in.sync_applied, 1);
    b.edge(true, false);
    CHECK_EQ(b.in.i0, 802);
    CHECK_EQ(b.in.sync_applied, 0);
  }

  // low for one edge between two beats gives a second sync
  {
    QueueBench b;
    b.load = 40;
    b.edge(true, true);
    b.edge(true, false);
    b.load = 90;
    b.edge(true, true);
    CHECK_EQ(b.in.i0, 90);
    CHECK_EQ(b.in.sync_moved, 1);
  }

  // a sync that reloads the running count does not start a check
  {
    QueueBench b;
    b.edges(4);
    b.load = 8;
    b.edge(true, true);
    CHECK_EQ(b.in.sync_applied, 1);
    CHECK_EQ(b.in.sync_moved, 0);
    CHECK_EQ(b.q.sync_busy(), 0);
  }

  // through the registers: SYNC_LOAD written at edge e reaches a sync at e+2
  BlockModel m;
  m.init(true, false);
  idle(m, 1);
  m.write(kRegSyncLoadLo, 1000, 0xF);
  m.edge(true, 0, true, true, false, 0);
  CHECK_EQ(m.accepted().in.i0, 0);  // reloads the running count 0
  CHECK_EQ(m.accepted().in.sync_moved, 0);
  m.edge(true, 0, false, true, false, 0);
  m.write(kRegSyncLoadLo, 3000, 0xF);
  m.edge(true, 0, false, true, false, 0);
  m.edge(true, 0, true, true, false, 0);
  CHECK_EQ(m.accepted().in.i0, 3000);
  CHECK_EQ(m.accepted().in.sync_moved, 1);
  CHECK_EQ((m.status() >> kStSyncMoved) & 1, 1);
  m.edge(true, 0, true, true, false, 0);
  CHECK_EQ(m.accepted().in.i0, 3002);
  CHECK_EQ(m.count(), 3004);

  // COUNT_LO holds the count after its accept edge and captures the high half
  int resp = 0, exact = 0;
  CHECK_EQ(m.read(kRegCountLo, &resp, &exact), 3004);
  CHECK_EQ(exact, 1);
  CHECK_EQ(m.read(kRegCountHi, &resp, &exact), 0);
}

// PUSH CHECKS AND A SYNC THAT MOVES THE COUNT
void test_push_and_sync() {
  // host push restarted at s, LEAD against the new count at s+3
  {
    QueueBench b;
    b.edges(10);
    CHECK_EQ(b.q.count(), 20);
    CHECK_EQ(b.q.host_push(0, 84), kRejNone);  // passes against 20
    b.load = 30;
    b.edge(true, true);  // edge 11
    CHECK_EQ(b.ev().push_restarted, 1);
    CHECK_EQ(b.q.check().verdict_edge, 14);
    b.edges(2);  // 12, 13
    CHECK_EQ(b.ev().host_verdict, 0);
    b.edge();  // 14
    CHECK_EQ(b.ev().host_verdict, 1);
    CHECK_EQ(b.ev().host_ok, 0);
    CHECK_EQ(b.ev().reject_code, kRejLead);
    CHECK_EQ(b.q.last_reject(), kRejLead);
  }

  // host push that fails against the old count passes after the restart
  {
    QueueBench b;
    b.edges(10);
    CHECK_EQ(b.q.host_push(0, 70), kRejNone);  // d = 50 against 20
    b.edge();                                  // 11
    b.load = 0;
    b.edge(true, true);  // 12, count 2
    b.edge();            // 13
    CHECK_EQ(b.ev().host_verdict, 0);
    b.edges(2);  // 14, 15
    CHECK_EQ(b.ev().host_ok, 1);
    CHECK_EQ(b.q.entries(), 1);
  }

  // a sync at the accept edge is part of the count the push is checked against
  {
    QueueBench b;
    b.edges(9);
    b.load = 500;
    b.edge(true, true);  // 10, count 502
    CHECK_EQ(b.q.host_push(0, 565), kRejNone);
    b.edges(3);
    CHECK_EQ(b.q.edges(), 13);
    CHECK_EQ(b.ev().host_verdict, 1);
    CHECK_EQ(b.ev().reject_code, kRejLead);
  }
  {
    QueueBench b;
    b.edges(9);
    b.load = 500;
    b.edge(true, true);
    host_entry(b, 566, 1);
    CHECK_EQ(b.q.entries(), 1);
    CHECK_EQ(b.q.sync_busy(), 0);
  }

  // a sync at the verdict edge leaves the verdict alone; its own check drops the entry
  {
    QueueBench b;
    b.edges(10);
    CHECK_EQ(b.q.host_push(0, 84), kRejNone);
    b.edges(2);
    b.load = 30;
    b.edge(true, true);  // 13
    CHECK_EQ(b.ev().host_ok, 1);
    CHECK_EQ(b.ev().push_restarted, 0);
    CHECK_EQ(b.q.entries(), 1);
    b.edges(2);
    CHECK_EQ(b.q.entries(), 1);
    b.edge();  // 16, d(84, 30) = 54
    CHECK_EQ(b.ev().late, 1);
    CHECK_EQ(b.q.entries(), 0);
  }

  // an engine push is cancelled without a verdict and frees its bank
  {
    QueueBench b;
    b.edges(10);
    b.q.engine_push(1, 200, false);
    CHECK_EQ(b.q.locks()[1], 1);
    b.load = 1000;
    b.edge(true, true);
    CHECK_EQ(b.ev().engine_cancelled, 1);
    CHECK_EQ(b.q.push_busy(), 0);
    CHECK_EQ(b.q.locks()[1], 0);
    int verdicts = 0;
    for (int k = 0; k < 6; ++k) {
      b.edge();
      verdicts += b.ev().engine_verdict;
    }
    CHECK_EQ(verdicts, 0);
  }

  // a revert push ignores its index and takes C + 66 from the count after
  // its accept edge; a sync at s restarts it at the count after s plus 66,
  // and the check ending at its verdict edge leaves the joining entry alone
  {
    QueueBench b;
    b.edges(10);
    b.q.engine_push(1, 300, true);
    CHECK_EQ(b.q.check().entry.idx, 86);
    b.edge();
    b.load = 5000;
    b.edge(true, true);  // 12, count 5002
    CHECK_EQ(b.ev().push_restarted, 1);
    CHECK_EQ(b.q.check().entry.idx, 5068);
    CHECK_EQ(b.q.check().count, 5002);
    CHECK_EQ(b.q.check().verdict_edge, 15);
    b.edges(2);
    CHECK_EQ(b.ev().engine_verdict, 0);
    b.edge();  // 15
    CHECK_EQ(b.ev().engine_ok, 1);
    CHECK_EQ(b.ev().late, 0);
    CHECK_EQ(b.ev().revert_moved, 0);
    CHECK_EQ(b.q.entries(), 1);
    CHECK_EQ(b.q.queue().front().idx, 5068);
    CHECK_EQ(b.q.queue().front().src, kSrcRevert);
  }

  // a second sync in the restarted check restarts it again, with the newest count
  {
    QueueBench b;
    b.edges(10);
    b.q.engine_push(0, 0, true);
    b.load = 7000;
    b.edge(true, true);  // 11, count 7002
    CHECK_EQ(b.q.check().entry.idx, 7068);
    b.load = 200;
    b.edge();            // 12
    b.edge(true, true);  // 13, count 202
    CHECK_EQ(b.ev().push_restarted, 1);
    CHECK_EQ(b.q.check().entry.idx, 268);
    CHECK_EQ(b.q.check().verdict_edge, 16);
    b.edges(3);
    CHECK_EQ(b.ev().engine_ok, 1);
    CHECK_EQ(b.ev().late, 0);
    CHECK_EQ(b.q.queue().front().idx, 268);
  }

  // a revert waiting behind a host push takes its index when its own check starts
  {
    QueueBench b;
    b.edges(10);
    CHECK_EQ(b.q.host_push(0, 90), kRejNone);
    b.q.engine_push(1, 5, true);
    b.edges(kPushClk);  // 13, the host entry joins and the revert check starts
    CHECK_EQ(b.ev().host_ok, 1);
    CHECK_EQ(b.q.check().entry.src, kSrcRevert);
    CHECK_EQ(b.q.check().entry.idx, 26 + 66);
    b.edges(kPushClk);
    CHECK_EQ(b.ev().engine_ok, 0);
    CHECK_EQ(b.ev().reject_code, kRejOrder);
  }

  // an engine push joining at the end of a check stays, though the rule drops engine entries
  {
    QueueBench b;
    b.edges(9);
    b.load = 100;
    b.edge(true, true);  // 10, check ends at 13
    engine_entry(b, 400, 1, false);
    CHECK_EQ(b.ev().late, 0);
    CHECK_EQ(b.q.entries(), 1);
    CHECK_EQ(b.q.engine_entries(), 1);
  }
}

// THE SYNC RULE
void test_sync_rule() {
  // revert moved to L + 64, host entries below L + 66 and engine entries dropped
  {
    QueueBench b;
    b.edges(10);
    engine_entry(b, 1000, 1, true);
    host_entry(b, 1164, 1);
    host_entry(b, 1166, 1);
    engine_entry(b, 1300, 1, false);
    CHECK_EQ(b.q.entries(), 4);
    CHECK_EQ(b.q.edges(), 22);
    b.load = 1100;
    b.edge(true, true);  // 23
    b.edges(2);
    CHECK_EQ(b.q.entries(), 4);
    CHECK_EQ(b.q.sync_busy(), 1);
    b.edge();  // 26
    CHECK_EQ(b.ev().late, 2);
    CHECK_EQ(b.ev().revert_moved, 1);
    CHECK_EQ(b.q.sync_busy(), 0);
    CHECK_EQ(b.q.entries(), 2);
    CHECK_EQ(b.q.queue()[0].idx, 1164);
    CHECK_EQ(b.q.queue()[0].src, kSrcRevert);
    CHECK_EQ(b.q.queue()[1].idx, 1166);

    // count 1108 after edge 26, so i0 = 1164 at edge 55 and 1166 at 56
    int fired = 0;
    while (b.q.edges() < 60) {
      b.edge();
      if (b.ev().fire) {
        ++fired;
        if (fired == 1) {
          CHECK_EQ(b.q.edges(), 55);
          CHECK_EQ(b.ev().fire_src, kSrcRevert);
          CHECK_EQ(b.in.fire_lane, 0);
        } else {
          CHECK_EQ(b.q.edges(), 56);
          CHECK_EQ(b.ev().fire_src, kSrcHost);
        }
      }
    }
    CHECK_EQ(fired, 2);
  }

  // without a revert entry the host limit is L + 64
  for (uint64_t idx = 1063; idx <= 1064; ++idx) {
    QueueBench b;
    b.edges(10);
    host_entry(b, idx, 1);
    b.load = 1000;
    b.edge(true, true);
    b.edges(3);
    CHECK_EQ(b.ev().late, idx == 1063 ? 1 : 0);
    CHECK_EQ(b.q.entries(), idx == 1063 ? 0 : 1);
  }

  // a second moving sync at t+1 restarts the check with its own L
  {
    QueueBench b;
    b.edges(10);
    host_entry(b, 1100, 0);
    b.load = 2000;
    b.edge(false, true);  // 14, held
    b.edge(true, false);  // 15, moves to 2000
    CHECK_EQ(b.in.i0, 2000);
    b.load = 1000;
    b.edge(true, true);  // 16, moves to 1000
    CHECK_EQ(b.in.sync_moved, 1);
    CHECK_EQ(b.q.sync_end_edge(), 19);
    b.edges(2);  // 17, 18
    CHECK_EQ(b.ev().late, 0);
    CHECK_EQ(b.q.sync_busy(), 1);
    b.edge();  // 19, d(1100, 1000) = 100
    CHECK_EQ(b.ev().late, 0);
    CHECK_EQ(b.q.sync_busy(), 0);
    CHECK_EQ(b.q.entries(), 1);
  }

  // a moving sync at t+3 starts a new check after the first has acted
  {
    QueueBench b;
    b.edges(10);
    host_entry(b, 1063, 0);
    host_entry(b, 1500, 0);
    b.load = 1000;
    b.edge(true, true);  // 17
    b.edges(2);
    b.load = 1450;
    b.edge(true, true);  // 20
    CHECK_EQ(b.ev().late, 1);
    CHECK_EQ(b.q.entries(), 1);
    CHECK_EQ(b.q.sync_busy(), 1);
    CHECK_EQ(b.q.sync_end_edge(), 23);
    b.edges(2);
    CHECK_EQ(b.q.entries(), 1);
    b.edge();  // 23, d(1500, 1450) = 50
    CHECK_EQ(b.ev().late, 1);
    CHECK_EQ(b.q.entries(), 0);
  }

  // a moving sync on the beat of a due swap: no firing, the rule drops the entry
  {
    QueueBench b;
    b.edges(10);
    host_entry(b, 100, 1);
    while (b.q.count() < 100) b.edge();
    b.load = 99;
    b.edge(true, true);  // lane 1 would match 100
    CHECK_EQ(b.in.i0, 99);
    CHECK_EQ(b.ev().fire, 0);
    b.edges(2);
    CHECK_EQ(b.q.entries(), 1);
    b.edge();
    CHECK_EQ(b.ev().late, 1);
    CHECK_EQ(b.q.entries(), 0);
    CHECK_EQ(b.q.active_bank(), 0);
  }

  // an entry due while the check is pending does not fire
  {
    QueueBench b;
    b.edges(10);
    host_entry(b, 100, 1);
    while (b.q.count() < 100) b.edge();
    b.load = 96;
    b.edge(true, true);  // 96
    b.edge();            // 98
    b.edge();            // 100, due
    CHECK_EQ(b.in.i0, 100);
    CHECK_EQ(b.ev().fire, 0);
    b.edge();
    CHECK_EQ(b.ev().late, 1);
    CHECK_EQ(b.q.active_bank(), 0);
  }

  // a sync that reloads the running count lets a due swap fire
  {
    QueueBench b;
    b.edges(10);
    host_entry(b, 100, 1);
    while (b.q.count() < 100) b.edge();
    b.load = 100;
    b.edge(true, true);
    CHECK_EQ(b.ev().fire, 1);
    CHECK_EQ(b.in.fire_lane, 0);
    CHECK_EQ(b.q.sync_busy(), 0);
  }

  // FLUSH accepted at t+k removes at t+k+1. Removed at t+3 by the flush and
  // the rule together, the entry below L + 64 still sets SWAP_LATE.
  for (int flush_at = 1; flush_at <= 3; ++flush_at) {
    BlockModel m;
    m.init(true, false);
    int reason = 0;
    idle(m, 1);
    CHECK_EQ(push(m, 100, 1, &reason), kRespOkay);
    CHECK_EQ(push(m, 300, 1, &reason), kRespOkay);
    m.write(kRegSyncLoadLo, 60, 0xF);
    idle(m, 2);
    m.edge(true, 0, true, true, false, 0);  // t, count moves to 60
    CHECK_EQ(m.accepted().in.sync_moved, 1);
    for (int k = 1; k <= 4; ++k) {
      m.edge(true, 0, false, true, false, 0);
      if (k == flush_at + 1) CHECK_EQ(m.ingress().events().flushed, k == 2 ? 2 : 1);
      if (k == flush_at) m.write(kRegSwapCtrl, 1, 0xF);
    }
    CHECK_EQ(m.ingress().entries(), 0);
    CHECK_EQ((m.status() >> kStSwapLate) & 1, flush_at == 1 ? 0 : 1);
  }
}

// FLUSH TIMING
void test_flush_timing() {
  // accepted at e: the entries stay through e, and go at e+1
  {
    BlockModel m;
    m.init(true, false);
    int reason = 0;
    idle(m, 1);
    CHECK_EQ(push(m, 100, 1, &reason), kRespOkay);
    CHECK_EQ(push(m, 200, 0, &reason), kRespOkay);
    m.edge(false, 0, false, true, false, 0);
    CHECK_EQ(m.write(kRegSwapCtrl, 0xFFFFFFFEu, 0xF), kRespOkay);  // FLUSH bit clear
    CHECK_EQ(m.ingress().flush_pending(), 0);
    m.edge(false, 0, false, true, false, 0);
    CHECK_EQ(m.write(kRegSwapCtrl, 1, 0x0), kRespOkay);  // whole word, whatever WSTRB
    CHECK_EQ(m.ingress().entries(), 2);
    int resp = 0, exact = 0;
    CHECK_EQ(m.read(kRegSwapStatus, &resp, &exact) & 7u, 2u);
    CHECK_EQ(exact, 0);
    m.edge(false, 0, false, true, false, 0);
    CHECK_EQ(m.ingress().events().flushed, 2);
    CHECK_EQ(m.ingress().entries(), 0);
    CHECK_EQ((m.status() >> kStSwapLate) & 1, 0);
  }

  // the entry due at e+1 fires and takes effect, the one due at e+2 goes
  {
    QueueBench b;
    b.edges(10);
    host_entry(b, 100, 1);
    host_entry(b, 102, 0);
    while (b.q.count() < 98) b.edge();
    b.edge();  // e, i0 = 98
    b.q.request_flush_host();
    CHECK_EQ(b.q.entries(), 2);
    b.edge();  // e+1, i0 = 100
    CHECK_EQ(b.ev().fire, 1);
    CHECK_EQ(b.ev().fire_bank, 1);
    CHECK_EQ(b.ev().flushed, 1);
    CHECK_EQ(b.q.entries(), 0);
    CHECK_EQ(b.q.active_bank(), 1);
    b.edge();  // e+2, i0 = 102
    CHECK_EQ(b.ev().fire, 0);
    CHECK_EQ(b.q.active_bank(), 1);
  }

  // a flush leaves a host push in check alone, and revert entries too
  {
    QueueBench b;
    b.edges(10);
    engine_entry(b, 1000, 1, true);
    CHECK_EQ(b.q.host_push(0, 1100), kRejNone);
    b.q.request_flush_host();
    b.edge();
    CHECK_EQ(b.ev().flushed, 0);
    b.edges(2);
    CHECK_EQ(b.ev().host_ok, 1);
    CHECK_EQ(b.q.entries(), 2);
    b.q.request_flush_host();
    b.edge();
    CHECK_EQ(b.ev().flushed, 1);
    CHECK_EQ(b.q.entries(), 1);
    CHECK_EQ(b.q.queue().front().src, kSrcRevert);
  }
}

// ORDER AGAINST THE TAIL LEFT BY A SYNC RULE
// A sits 2^62 - 10 past L and B 121 after it, so after a backward sync to L
// B is beyond the FAR limit and the rule at t+3 drops it. A push P = L + 100
// accepted at t to t+2 is compared with A, the last host entry the rule
// keeps, and one accepted at t+3 with A, the last entry held then.
void test_order_rule_tail() {
  for (int delay = 0; delay <= 3; ++delay) {
    QueueBench b;
    b.edges(10);
    const uint64_t load = b.q.count() - 1000;
    const uint64_t a = load + uint64_t(kMaxLead) - 10;
    host_entry(b, a, 1);
    host_entry(b, a + 121, 1);
    b.load = load;
    b.edge(true, true);  // t
    CHECK_EQ(b.in.sync_moved, 1);
    b.edges(delay);
    CHECK_EQ(b.q.host_push(0, load + 100), kRejNone);  // accepted at t + delay
    CHECK_EQ(b.q.check().in_sync, delay < 3 ? 1 : 0);
    CHECK_EQ(b.q.check().has_tail, delay < 3 ? 0 : 1);
    int late = 0;
    for (int k = 0; k < kPushClk; ++k) {
      b.edge();
      late += b.ev().late;
    }
    CHECK_EQ(late, delay < 3 ? 1 : 0);
    CHECK_EQ(b.q.check().tail, a);
    CHECK_EQ(b.ev().host_verdict, 1);
    CHECK_EQ(b.ev().host_ok, 0);
    CHECK_EQ(b.q.last_reject(), kRejOrder);
    CHECK_EQ(b.q.entries(), 1);
    CHECK_EQ(b.q.queue().front().idx, a);
  }

  // the rule empties the queue: nothing to be in order with
  {
    QueueBench b;
    b.edges(10);
    host_entry(b, 500, 1);
    b.load = 2000;
    b.edge(true, true);
    b.edge();
    CHECK_EQ(b.q.host_push(0, 2100), kRejNone);
    b.edges(kPushClk);
    CHECK_EQ(b.ev().host_ok, 1);
    CHECK_EQ(b.q.entries(), 1);
  }

  // the entries held at the accept edge are not compared while a sync check
  // runs: X lies before P by d, but the rule drops X beyond the limit
  {
    QueueBench b;
    b.edges(10);
    const uint64_t x = b.q.count() + uint64_t(kMaxLead) - 50;
    host_entry(b, x, 1);
    const uint64_t load = b.q.count() - 100;
    b.load = load;
    b.edge(true, true);  // t
    b.edge();
    CHECK_EQ(b.q.host_push(0, load + 100), kRejNone);
    CHECK_EQ(dist(load + 100, x) < 0, 1);
    b.edge();  // t + 2
    CHECK_EQ(b.q.entries(), 1);
    b.edge();  // t + 3, the rule
    CHECK_EQ(b.ev().late, 1);
    CHECK_EQ(b.q.check().has_tail, 0);
    b.edge();
    CHECK_EQ(b.ev().host_ok, 1);
    CHECK_EQ(b.q.entries(), 1);
    CHECK_EQ(b.q.queue().front().idx, load + 100);
  }

  // a revert moved to L + 64 by the rule is not compared, and a push that
  // passes LEAD joins behind it
  {
    QueueBench b;
    b.edges(10);
    engine_entry(b, 5000, 1, true);
    CHECK_EQ(b.q.queue().front().idx, 86);
    b.load = 100;
    b.edge(true, true);  // t
    b.edge();
    CHECK_EQ(b.q.host_push(0, 170), kRejNone);
    b.edges(2);  // t + 3
    CHECK_EQ(b.ev().revert_moved, 1);
    CHECK_EQ(b.q.check().has_tail, 0);
    b.edge();
    CHECK_EQ(b.ev().host_ok, 1);
    CHECK_EQ(b.q.entries(), 2);
    CHECK_EQ(b.q.queue()[0].idx, 164);
    CHECK_EQ(b.q.queue()[1].idx, 170);
  }
}

// FAR
// A push is accepted only with 64 <= d(idx, C) <= 2^62.
int verdict_at(uint64_t start, uint64_t lead) {
  QueueBench b;
  b.load = start;
  b.edge(true, true);
  b.edges(kSyncClk);
  const uint64_t count = b.q.count();
  b.q.host_push(1, count + lead);
  b.edges(kPushClk);
  CHECK_EQ(b.ev().host_verdict, 1);
  return b.ev().host_ok ? kRejNone : b.ev().reject_code;
}

void test_far_lead() {
  const uint64_t limit = uint64_t(kMaxLead);
  const uint64_t starts[3] = {1000, 0xFFFFFFF0ull, ~uint64_t(0) - 100};  // plain, low-half carry, counter wrap
  for (uint64_t start : starts) {
    CHECK_EQ(verdict_at(start, 64), kRejNone);
    CHECK_EQ(verdict_at(start, limit - 1), kRejNone);
    CHECK_EQ(verdict_at(start, limit), kRejNone);
    CHECK_EQ(verdict_at(start, limit + 1), kRejFar);
    CHECK_EQ(verdict_at(start, limit + 0xFFFFFFFFull), kRejFar);
    CHECK_EQ(verdict_at(start, (uint64_t(1) << 63) - 1), kRejFar);
    CHECK_EQ(verdict_at(start, uint64_t(1) << 63), kRejLead);
    CHECK_EQ(verdict_at(start, ~uint64_t(0)), kRejLead);
  }

  // FAR before ORDER, with the count held still by gaps
  {
    QueueBench b;
    b.edges(10);
    const uint64_t c = b.q.count();
    const uint64_t idx[3] = {c + limit, c + limit + 1, c + limit - 1};
    const int expected[3] = {kRejNone, kRejFar, kRejOrder};
    for (int i = 0; i < 3; ++i) {
      CHECK_EQ(b.q.host_push(1, idx[i]), kRejNone);
      for (int k = 0; k < kPushClk; ++k) b.edge(false);
      CHECK_EQ(b.ev().host_verdict, 1);
      CHECK_EQ(b.ev().host_ok ? kRejNone : b.ev().reject_code, expected[i]);
    }
    CHECK_EQ(b.q.entries(), 1);
  }

  // FULL before FAR
  {
    QueueBench b;
    b.edges(10);
    for (int i = 0; i < kQueueDepth; ++i) host_entry(b, 1000 + 2 * uint64_t(i), 1);
    CHECK_EQ(b.q.host_push(1, b.q.count() + limit + 5), kRejNone);
    b.edges(kPushClk);
    CHECK_EQ(b.ev().reject_code, kRejFull);
  }

  // the reason reaches SWAP_STATUS 12:10 with SLVERR
  {
    BlockModel m;
    m.init(true, false);
    int reason = 0;
    idle(m, 1);
    CHECK_EQ(push(m, m.count() + limit + 3, 1, &reason), kRespSlverr);
    CHECK_EQ(reason, kRejFar);
    CHECK_EQ((m.swap_status() >> 10) & 7u, uint32_t(kRejFar));
    CHECK_EQ(m.ingress().entries(), 0);
  }

  // a backward sync leaves an entry exactly 2^62 ahead of L (kept) or one more (dropped)
  for (int past = 0; past <= 1; ++past) {
    QueueBench b;
    b.edges(10);
    const uint64_t x = b.q.count() + limit - 100;
    host_entry(b, x, 1);
    b.load = x - limit - uint64_t(past);
    b.edge(true, true);
    CHECK_EQ(b.in.sync_moved, 1);
    b.edges(kSyncClk);
    CHECK_EQ(b.ev().sync_check_end, 1);
    CHECK_EQ(b.ev().late, past);
    CHECK_EQ(b.q.entries(), 1 - past);
  }

  // a flush during the check leaves T, even when it removes that entry
  for (int gap = 1; gap <= 2; ++gap) {
    QueueBench b;
    b.edges(10);
    const uint64_t t = b.q.count() + limit - 10;
    host_entry(b, t, 1);
    CHECK_EQ(b.q.host_push(0, t + uint64_t(gap)), kRejNone);
    b.q.request_flush_host();
    b.edge();
    CHECK_EQ(b.ev().flushed, 1);
    CHECK_EQ(b.q.entries(), 0);
    b.edges(2);
    CHECK_EQ(b.ev().host_verdict, 1);
    CHECK_EQ(b.ev().host_ok, gap == 2 ? 1 : 0);
    if (gap == 1) CHECK_EQ(b.ev().reject_code, kRejOrder);
    CHECK_EQ(b.q.entries(), gap == 2 ? 1 : 0);
  }
  {
    QueueBench b;
    b.edges(10);
    host_entry(b, b.q.count() + 1000, 1);
    CHECK_EQ(b.q.host_push(0, b.q.count() + limit + 1), kRejNone);
    b.q.request_flush_host();
    b.edges(kPushClk);
    CHECK_EQ(b.ev().reject_code, kRejFar);
    CHECK_EQ(b.q.entries(), 0);
  }
}

// A SECOND SYNC IN A RESTARTED HOST CHECK ends it with SYNC at the next edge
void test_sync_end() {
  // the first sync is held in a gap and moves the count at s = 12, so a
  // second one can come at s + 1
  for (int second = 1; second <= 3; ++second) {
    QueueBench b;
    b.edges(10);
    CHECK_EQ(b.q.host_push(1, 500), kRejNone);  // accepted at 10
    b.load = 1000;
    b.edge(false, true);  // 11, held
    b.edge(true, false);  // s = 12
    CHECK_EQ(b.in.sync_moved, 1);
    CHECK_EQ(b.ev().push_restarted, 1);
    CHECK_EQ(b.q.check().restarts, 1);
    b.load = 3000;
    for (int k = 1; k < second; ++k) b.edge();
    b.edge(true, true);  // s2 = s + second
    CHECK_EQ(b.in.sync_moved, 1);
    CHECK_EQ(b.ev().push_restarted, 0);
    if (second < 3) {
      CHECK_EQ(b.ev().host_verdict, 0);
      CHECK_EQ(b.q.push_busy(), 1);
      CHECK_EQ(b.q.locks()[1], 1);
      b.edge();  // s2 + 1
      CHECK_EQ(b.q.edges(), uint64_t(12 + second + 1));
      CHECK_EQ(b.ev().host_verdict, 1);
      CHECK_EQ(b.ev().host_ok, 0);
      CHECK_EQ(b.ev().reject_code, kRejPushSync);
      CHECK_EQ(b.q.last_reject(), kRejPushSync);
      CHECK_EQ(b.q.locks()[1], 0);
    } else {
      // a sync at the verdict edge leaves the verdict alone: LEAD against 1002
      CHECK_EQ(b.ev().host_verdict, 1);
      CHECK_EQ(b.ev().reject_code, kRejLead);
    }
    CHECK_EQ(b.q.entries(), 0);
  }

  // SYNC ends the check whatever FULL would say
  {
    QueueBench b;
    b.edges(10);
    for (int i = 0; i < kQueueDepth; ++i) host_entry(b, 1000 + 2 * uint64_t(i), 1);
    CHECK_EQ(b.q.host_push(1, 2000), kRejNone);
    b.load = 100;
    b.edge(false, true);
    b.edge(true, false);
    b.load = 300;
    b.edge(true, true);
    b.edge();
    CHECK_EQ(b.ev().host_verdict, 1);
    CHECK_EQ(b.ev().reject_code, kRejPushSync);
  }

  // a revert push still restarts at every sync
  {
    QueueBench b;
    b.edges(10);
    b.q.engine_push(1, 0, true);
    for (int k = 0; k < 3; ++k) {
      b.load = 1000 * uint64_t(k + 1);
      b.edge(true, true);
      CHECK_EQ(b.ev().push_restarted, 1);
      b.edge(true, false);
    }
    b.edges(2);
    CHECK_EQ(b.ev().engine_ok, 1);
    CHECK_EQ(b.q.queue().front().idx, 3000 + 2 + 66);
  }

  // each push gets its own restart
  {
    QueueBench b;
    b.edges(10);
    CHECK_EQ(b.q.host_push(1, 5000), kRejNone);
    b.load = 4000;
    b.edge(true, true);
    b.edges(3);
    CHECK_EQ(b.ev().host_ok, 1);
    CHECK_EQ(b.q.host_push(0, 6000), kRejNone);
    CHECK_EQ(b.q.check().restarts, 0);
    b.load = 4500;
    b.edge(true, true);
    CHECK_EQ(b.ev().push_restarted, 1);
    b.edges(3);
    CHECK_EQ(b.ev().host_ok, 1);
    CHECK_EQ(b.q.entries(), 2);
  }
}

// SWAP_STATUS WITHIN TWO CLOCKS OF AN EVENT
void test_swap_status_window() {
  BlockModel m;
  m.init(true, false);
  int reason = 0, resp = 0, exact = 0;
  idle(m, 5);
  CHECK_EQ(m.read(kRegSwapStatus, &resp, &exact), 0x20u);
  CHECK_EQ(exact, 1);

  // push accepted at e is live at once, the verdict at e+3 is an event again
  m.write(kRegSwapIdxLo, 1000, 0xF);
  m.edge(false, 0, false, true, false, 0);
  m.write(kRegSwapPush, 1, 0xF);
  m.read(kRegSwapStatus, &resp, &exact);
  CHECK_EQ(exact, 0);
  for (int k = 1; k <= 5; ++k) {
    m.edge(false, 0, false, true, false, 0);
    m.read(kRegSwapStatus, &resp, &exact);
    CHECK_EQ(exact, 0);
  }
  m.edge(false, 0, false, true, false, 0);  // verdict + 3
  CHECK_EQ(m.read(kRegSwapStatus, &resp, &exact), 0x61u);
  CHECK_EQ(exact, 1);

  // a sync check: start, pending and end
  m.write(kRegSyncLoadLo, 50, 0xF);
  idle(m, 2);
  m.edge(true, 0, true, true, false, 0);  // t
  CHECK_EQ(m.read(kRegSwapStatus, &resp, &exact) >> 9 & 1u, 1u);
  CHECK_EQ(exact, 0);
  idle(m, 2);
  m.read(kRegSwapStatus, &resp, &exact);
  CHECK_EQ(exact, 0);
  m.edge(false, 0, false, true, false, 0);  // t+3, the rule keeps 1000
  m.read(kRegSwapStatus, &resp, &exact);
  CHECK_EQ(exact, 0);
  idle(m, 3);
  CHECK_EQ(m.read(kRegSwapStatus, &resp, &exact), 0x61u);
  CHECK_EQ(exact, 1);

  // a rejection changes the reason field
  CHECK_EQ(push(m, 10, 0, &reason), kRespSlverr);
  m.read(kRegSwapStatus, &resp, &exact);
  CHECK_EQ(exact, 0);
  idle(m, 3);
  CHECK_EQ(m.read(kRegSwapStatus, &resp, &exact), 0x61u | uint32_t(kRejLead) << 10);
  CHECK_EQ(exact, 1);

  // a flush of the entry, one clock later
  m.write(kRegSwapCtrl, 1, 0xF);
  m.read(kRegSwapStatus, &resp, &exact);
  CHECK_EQ(exact, 0);
  m.edge(false, 0, false, true, false, 0);
  m.read(kRegSwapStatus, &resp, &exact);
  CHECK_EQ(exact, 0);
  idle(m, 3);
  CHECK_EQ(m.read(kRegSwapStatus, &resp, &exact), 0x20u | uint32_t(kRejLead) << 10);
  CHECK_EQ(exact, 1);
}

// SYNC AFTER RESET: the level before the first edge counts as low
void test_sync_after_reset() {
  BlockModel m;
  m.init(true, false);
  m.write(kRegSyncLoadLo, 900, 0xF);
  idle(m, 3);
  m.edge(true, 0, true, true, false, 0);
  CHECK_EQ(m.accepted().in.i0, 900);
  m.edge(true, 0, true, true, false, 0);  // still high, no event
  CHECK_EQ(m.accepted().in.i0, 902);

  // high into reset and high at the first edge after it: one event
  m.reset();
  m.edge(true, 0, true, true, false, 0);
  CHECK_EQ(m.accepted().in.sync_applied, 1);
  CHECK_EQ(m.accepted().in.sync_moved, 0);  // SYNC_LOAD is back at zero
  m.edge(true, 0, true, true, false, 0);
  CHECK_EQ(m.accepted().in.sync_applied, 0);

  // high at the first edge in a gap: held for the first beat
  m.reset();
  m.edge(false, 0, true, true, false, 0);
  CHECK_EQ(m.ingress().sync_held(), 1);
  m.edge(true, 0, true, true, false, 0);
  CHECK_EQ(m.accepted().in.sync_applied, 1);
}

// REVERT PUSHES, ENGINE FLUSH AND BUSY
void test_revert_and_flush() {
  // a revert push finds the queue not empty: ORDER, and the host's last reason stays
  {
    QueueBench b;
    b.edges(10);
    host_entry(b, 500, 0);
    b.q.engine_push(1, 1000, true);
    b.edges(3);
    CHECK_EQ(b.ev().engine_verdict, 1);
    CHECK_EQ(b.ev().engine_ok, 0);
    CHECK_EQ(b.ev().reject_code, kRejOrder);
    CHECK_EQ(b.q.last_reject(), kRejNone);
  }

  // clearing the adaptation enable keeps the revert entry and cancels an engine push
  {
    QueueBench b;
    b.edges(10);
    engine_entry(b, 1000, 1, true);
    b.q.engine_push(1, 1100, false);
    b.edge();
    b.q.flush_engine();
    CHECK_EQ(b.q.push_busy(), 0);
    CHECK_EQ(b.q.entries(), 1);
    CHECK_EQ(b.q.queue().front().src, kSrcRevert);
  }

  // a revert push in check survives the flush
  {
    QueueBench b;
    b.edges(10);
    b.q.engine_push(1, 1000, true);
    b.edge();
    b.q.flush_engine();
    CHECK_EQ(b.q.push_busy(), 1);
    b.edges(2);
    CHECK_EQ(b.ev().engine_ok, 1);
    CHECK_EQ(b.q.entries(), 1);
  }

  // engine entries go, the revert entry stays
  {
    QueueBench b;
    b.edges(10);
    engine_entry(b, 1000, 1, true);
    engine_entry(b, 1100, 1, false);
    b.q.flush_engine();
    CHECK_EQ(b.q.entries(), 1);
    CHECK_EQ(b.q.queue().front().idx, 86);
  }

  // a host push while the engine is busy is refused at once with BUSY
  BlockModel m;
  m.init(true, false);
  idle(m, 1);
  m.ingress().set_engine_busy(true);
  m.write(kRegSwapIdxLo, 1000, 0xF);
  m.edge(false, 0, false, true, false, 0);
  CHECK_EQ(m.write(kRegSwapPush, 1, 0xF), kRespSlverr);
  CHECK_EQ(m.ingress().push_busy(), 0);
  CHECK_EQ((m.status() >> kStSwapRejected) & 1, 1);
  CHECK_EQ((m.swap_status() >> 10) & 7u, uint32_t(kRejBusy));
}

}  // namespace

int main() {
  test_envelope();
  test_products();
  test_zero_coefficients();
  test_tap1();
  test_two_terms();
  test_worst_case();
  test_txon();
  test_double_model();
  test_registers();
  test_sat_counters();
  test_swap_queue();
  test_sync_edge();
  test_push_and_sync();
  test_sync_rule();
  test_flush_timing();
  test_order_rule_tail();
  test_far_lead();
  test_sync_end();
  test_swap_status_window();
  test_sync_after_reset();
  test_revert_and_flush();

  // C interface
  tmo_model_init(0, 0);
  int resp = 0, exact = 0;
  tmo_model_edge(0, 0, 0, 0, 0, 0);
  CHECK_EQ(tmo_model_read(kRegFeatures, &resp, &exact), 0x00202300);

  std::printf("%d checks, %d failed\n", g_checks, g_fails);
  return g_fails == 0 ? 0 : 1;
}
