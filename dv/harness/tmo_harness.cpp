#include <verilated.h>

#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtmo_dpd.h"
#include "tmo_block_model.h"
#include "tmo_dmodel.h"
#include "tmo_dpd_regs.h"
#include "tmo_model.h"

namespace {

// BENCH SETTINGS
constexpr int kResetClocks = 8;
constexpr int kReadyTimeout = 16;
constexpr int kDrainClocks = 64;
constexpr int kIrqSettle = 3;
constexpr int kReportLimit = 10;

// CASE FILE
struct CaseConfig {
  std::string name;
  int cross = 1;
  long beats = 40000;
  uint32_t gain = 16384;
  uint32_t shift = 0;
  uint32_t txon_dly = 0;
  int gap_percent = 0;
  unsigned seed = 1;
  double nmse_max_db = -65.0;
  bool nmse_required = true;
  uint64_t swap_index = 64;
  int swap_bank = 1;
  std::vector<std::array<int32_t, 3>> coefs;  // term, re, im
  long swap2_after = -1;                      // beats before the second swap is set up
  uint64_t swap2_offset = 1001;               // samples ahead of the count read then
  long gain2 = -1;
  std::vector<std::array<long, 2>> syncs;  // beat that a sync comes with, clocks held high
  std::vector<std::array<long, 2>> sync_gaps;  // beat, pulses in a stall before it
  std::vector<std::array<long, 4>> pushes;  // beat, lead over the count read, bank, sync delay
  std::vector<std::array<long, 4>> late_checks;  // beat, lead over SYNC_LOAD, FLUSH delay, SWAP_STATUS delay
  long txon_period = 0;    // beats between tx_on changes, 0 for always on
  std::vector<std::array<uint64_t, 3>> writes_at;  // beat, address, data
  uint64_t sync_load = 0;
  std::vector<std::array<int32_t, 3>> coefs2;  // for the bank that was active first
};

bool read_case(const std::string &path, CaseConfig &cfg) {
  std::ifstream f(path);
  if (!f) return false;
  std::string line;
  while (std::getline(f, line)) {
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream words(line);
    std::string key;
    if (!(words >> key)) continue;
    if (key == "cross") {
      words >> cfg.cross;
    } else if (key == "beats") {
      words >> cfg.beats;
    } else if (key == "gain") {
      words >> cfg.gain;
    } else if (key == "shift") {
      cfg.shift = 0;
      for (int k = 1; k <= tmo::kOrders; ++k) {
        uint32_t s = 0;
        words >> s;
        cfg.shift |= (s & 0xFu) << (4 * (k - 1));
      }
    } else if (key == "txon_dly") {
      words >> cfg.txon_dly;
    } else if (key == "gaps") {
      words >> cfg.gap_percent;
    } else if (key == "seed") {
      words >> cfg.seed;
    } else if (key == "nmse_max_db") {
      words >> cfg.nmse_max_db;
    } else if (key == "nmse_required") {
      int v = 1;
      words >> v;
      cfg.nmse_required = v != 0;
    } else if (key == "swap_index") {
      words >> cfg.swap_index;
    } else if (key == "coef" || key == "coef2") {
      std::array<int32_t, 3> c{};
      words >> c[0] >> c[1] >> c[2];
      (key == "coef" ? cfg.coefs : cfg.coefs2).push_back(c);
    } else if (key == "swap2_after") {
      words >> cfg.swap2_after;
    } else if (key == "swap2_offset") {
      words >> cfg.swap2_offset;
    } else if (key == "gain2") {
      words >> cfg.gain2;
    } else if (key == "txon_period") {
      words >> cfg.txon_period;
    } else if (key == "write_at") {
      std::string beat, addr, data;
      words >> beat >> addr >> data;
      cfg.writes_at.push_back({std::stoull(beat, nullptr, 0), std::stoull(addr, nullptr, 0),
                               std::stoull(data, nullptr, 0)});
    } else if (key == "sync_at") {
      std::array<long, 2> v{-1, 1};
      words >> v[0] >> v[1];
      cfg.syncs.push_back(v);
    } else if (key == "sync_gap_at") {
      std::array<long, 2> v{-1, 1};
      words >> v[0] >> v[1];
      cfg.sync_gaps.push_back(v);
    } else if (key == "push_at") {
      std::array<long, 4> v{-1, 200, 1, 0};
      words >> v[0] >> v[1] >> v[2] >> v[3];
      cfg.pushes.push_back(v);
    } else if (key == "late_check") {
      std::array<long, 4> v{-1, 10, 0, 0};
      words >> v[0] >> v[1] >> v[2] >> v[3];
      cfg.late_checks.push_back(v);
    } else if (key == "sync_load") {
      std::string v;
      words >> v;
      cfg.sync_load = std::stoull(v, nullptr, 0);
    }
  }
  return true;
}

std::vector<int16_t> read_s16(const std::string &path) {
  std::vector<int16_t> v;
  std::ifstream f(path, std::ios::binary);
  if (!f) return v;
  f.seekg(0, std::ios::end);
  const std::streamoff bytes = f.tellg();
  f.seekg(0);
  v.resize(size_t(bytes) / 2);
  f.read(reinterpret_cast<char *>(v.data()), std::streamsize(v.size() * 2));
  return v;
}

int lane_i(uint64_t d, int lane) { return int16_t(uint16_t(d >> (32 * lane))); }
int lane_q(uint64_t d, int lane) { return int16_t(uint16_t(d >> (32 * lane + 16))); }

// BENCH
class Bench {
 public:
  Bench(const CaseConfig &cfg, std::unique_ptr<VerilatedContext> ctx)
      : cfg_(cfg), ctx_(std::move(ctx)), top_(new Vtmo_dpd(ctx_.get())), dmodel_(cfg.cross != 0) {
    tmo_model_init(cfg.cross, 1);
    tmo_model_adp_built(1);
    gap_rng_.seed(cfg.seed);
  }
  ~Bench() { top_->final(); }

  // reset and the synchronized release
  bool reset() {
    clear_inputs();
    top_->rst_n = 0;
    for (int k = 0; k < kResetClocks; ++k) {
      top_->clk = 0;
      top_->eval();
      top_->clk = 1;
      top_->eval();
      if (top_->s_axis_tx_tready || top_->s_axil_awready || top_->s_axil_arready) error("ready high in reset");
    }
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    tmo_model_reset();
    for (int k = 0; k < kReadyTimeout; ++k) {
      if (top_->s_axis_tx_tready) {
        in_reset_ = false;
        return true;
      }
      tick();
    }
    error("s_axis_tx_tready did not rise after reset");
    return false;
  }

  // AXI4-Lite write and read, blocking while the stream keeps running
  int write(uint32_t addr, uint32_t data, uint32_t wstrb = 0xF) {
    top_->s_axil_awvalid = 1;
    top_->s_axil_awaddr = addr;
    top_->s_axil_wvalid = 1;
    top_->s_axil_wdata = data;
    top_->s_axil_wstrb = wstrb;
    top_->s_axil_bready = 1;
    bool aw_done = false, w_done = false;
    int expected = -9;
    uint64_t accept_edge = 0;
    const uint64_t start_edge = edges_ + 1;
    for (int k = 0; k < 1000; ++k) {
      settle();
      const bool aw_hs = top_->s_axil_awvalid && top_->s_axil_awready;
      const bool w_hs = top_->s_axil_wvalid && top_->s_axil_wready;
      const bool b_any = top_->s_axil_bvalid && top_->s_axil_bready;
      if (b_any && !(aw_done && w_done)) error_at("write response before the write was accepted", addr);
      const bool b_hs = aw_done && w_done && b_any;
      const int bresp = top_->s_axil_bresp;
      if (aw_hs != w_hs && !(aw_done || w_done)) error_at("AWREADY and WREADY on different edges", addr);
      if ((aw_hs || aw_done) && (w_hs || w_done) && !(aw_done && w_done)) {
        pending_write_ = true;
        pw_addr_ = addr;
        pw_data_ = data;
        pw_strb_ = wstrb;
      }
      tick();
      if (aw_hs) {
        aw_done = true;
        top_->s_axil_awvalid = 0;
      }
      if (w_hs) {
        w_done = true;
        top_->s_axil_wvalid = 0;
      }
      if (aw_done && w_done && accept_edge == 0) {
        accept_edge = edges_;
        expected = last_write_resp_;
        last_accept_edge_ = accept_edge;
        accept_lag_ = accept_edge - start_edge;
        if (sync_after_accept_ > 0) {
          add_sync(accept_edge + uint64_t(sync_after_accept_), 1);
          sync_after_accept_ = 0;
        }
      }
      if (b_hs) {
        top_->s_axil_bready = 0;
        settle();
        if (expected == tmo::kRespVerdict) {
          if (!verdict_seen_ || verdict_edge_ >= edges_) {
            error_at("write response handshake at or before the push verdict edge", addr);
          }
          if (verdict_seen_) expected = verdict_resp_;
        }
        if (verbose_) {
          std::printf("  edge %llu: write 0x%03x = 0x%08x accepted at edge %llu, response %d (expected %d)\n",
                      (unsigned long long)edges_, addr, data, (unsigned long long)accept_edge, bresp, expected);
        }
        if (bresp != expected) {
          char msg[160];
          std::snprintf(msg, sizeof msg, "write 0x%03x data 0x%08x: response %d, expected %d", addr, data, bresp,
                        expected);
          error(msg);
        }
        return bresp;
      }
    }
    error_at("write did not complete", addr);
    return -1;
  }

  uint32_t read(uint32_t addr, bool compare = true, uint32_t *model_value = nullptr) {
    top_->s_axil_arvalid = 1;
    top_->s_axil_araddr = addr;
    top_->s_axil_rready = 1;
    bool ar_done = false;
    uint64_t accept_edge = 0;
    const uint64_t start_edge = edges_ + 1;
    uint32_t expected = 0;
    int exact = 1, resp = 0;
    for (int k = 0; k < 1000; ++k) {
      settle();
      const bool ar_hs = top_->s_axil_arvalid && top_->s_axil_arready;
      const bool r_any = top_->s_axil_rvalid && top_->s_axil_rready;
      if (r_any && !ar_done) error_at("read data before the read was accepted", addr);
      const bool r_hs = ar_done && r_any;
      const uint32_t rdata = top_->s_axil_rdata;
      const int rresp = top_->s_axil_rresp;
      if (ar_hs) {
        pending_read_ = true;
        pr_addr_ = addr;
      }
      tick();
      if (ar_hs) {
        ar_done = true;
        accept_edge = edges_;
        last_read_edge_ = accept_edge;
        read_lag_ = accept_edge - start_edge;
        top_->s_axil_arvalid = 0;
        expected = last_read_value_;
        exact = last_read_exact_;
        resp = last_read_resp_;
      }
      if (r_hs) {
        top_->s_axil_rready = 0;
        settle();
        if (model_value) *model_value = expected;
        if (verbose_) {
          std::printf("  edge %llu: read 0x%03x accepted at edge %llu = 0x%08x (model 0x%08x%s)\n",
                      (unsigned long long)edges_, addr, (unsigned long long)accept_edge, rdata, expected,
                      exact ? "" : ", not exact");
        }
        if (rresp != resp) error_at("read response differs", addr);
        if (compare && exact && rdata != expected) {
          char msg[160];
          std::snprintf(msg, sizeof msg, "read 0x%03x: 0x%08x, expected 0x%08x", addr, rdata, expected);
          error(msg);
        }
        return rdata;
      }
    }
    error_at("read did not complete", addr);
    return 0;
  }

  void idle(int clocks) {
    for (int k = 0; k < clocks; ++k) tick();
  }

  // SYNC, as a level for a span of edges
  void add_sync(uint64_t first_edge, long clocks) {
    sync_spans_.push_back({first_edge, first_edge + uint64_t(clocks)});
    apply_sync();
  }
  void sync_after_next_accept(long clocks) { sync_after_accept_ = clocks; }
  uint64_t last_accept_edge() const { return last_accept_edge_; }
  uint64_t accept_lag() const { return accept_lag_; }
  uint64_t last_read_edge() const { return last_read_edge_; }
  uint64_t read_lag() const { return read_lag_; }

  // STREAM
  void start_stream(const std::vector<int16_t> *iq, long beats) {
    stream_ = iq;
    stream_beats_ = beats;
    stream_pos_ = 0;
    drive_stream();
  }
  bool stream_done() const { return stream_pos_ >= stream_beats_; }
  long beats_sent() const { return stream_pos_; }

  // RESULTS
  long errors() const { return errors_; }
  long mismatches() const { return mismatches_; }
  long compared() const { return compared_; }
  long irq_mismatches() const { return irq_mismatches_; }
  double nmse_db() const { return 10.0 * std::log10(err_power_ / ref_power_); }
  const std::vector<int16_t> &rtl_out() const { return rtl_out_; }
  const std::vector<int16_t> &bit_out() const { return bit_out_; }
  const std::vector<double> &double_out() const { return double_out_; }
  uint64_t edges() const { return edges_; }

  void error(const std::string &msg) {
    ++errors_;
    if (errors_ <= kReportLimit) std::printf("  error at edge %llu: %s\n", (unsigned long long)edges_, msg.c_str());
  }

 private:
  void error_at(const char *what, uint32_t addr) {
    char msg[160];
    std::snprintf(msg, sizeof msg, "%s (address 0x%03x)", what, addr);
    error(msg);
  }

  void clear_inputs() {
    top_->s_axis_tx_tvalid = 0;
    top_->s_axis_tx_tdata = 0;
    top_->s_axis_obs_tvalid = 0;
    top_->s_axis_obs_tdata = 0;
    top_->sync = 0;
    top_->tx_on = 0;
    top_->s_axil_awvalid = 0;
    top_->s_axil_awaddr = 0;
    top_->s_axil_wvalid = 0;
    top_->s_axil_wdata = 0;
    top_->s_axil_wstrb = 0;
    top_->s_axil_bready = 0;
    top_->s_axil_arvalid = 0;
    top_->s_axil_araddr = 0;
    top_->s_axil_rready = 0;
  }

  void settle() {
    top_->clk = 0;
    top_->eval();
  }

  // sync level for the coming edge
  void apply_sync() {
    const uint64_t next = edges_ + 1;
    bool high = false;
    for (auto it = sync_spans_.begin(); it != sync_spans_.end();) {
      if (it->second <= next) {
        it = sync_spans_.erase(it);
        continue;
      }
      high = high || it->first <= next;
      ++it;
    }
    top_->sync = high;
  }

  void drive_stream() {
    if (!stream_ || stream_done()) {
      top_->s_axis_tx_tvalid = 0;
      return;
    }
    // a sync raised in a gap clock is held for the next beat
    for (auto &sy : cfg_.syncs) {
      if (sy[0] >= 0 && stream_pos_ >= sy[0]) {
        add_sync(edges_ + 1, sy[1]);
        sy[0] = -1;
      }
    }
    // a stall with several pulses, which count as one sync
    for (auto &sg : cfg_.sync_gaps) {
      if (sg[0] >= 0 && stream_pos_ >= sg[0]) {
        stall_left_ = 2 * sg[1];
        for (long k = 0; k < sg[1]; ++k) add_sync(edges_ + 1 + 2 * uint64_t(k), 1);
        sg[0] = -1;
      }
    }
    if (stall_left_ > 0) {
      --stall_left_;
      top_->s_axis_tx_tvalid = 0;
      return;
    }
    const bool gap = cfg_.gap_percent > 0 && int(gap_rng_() % 100) < cfg_.gap_percent;
    if (gap) {
      top_->s_axis_tx_tvalid = 0;
      return;
    }
    const size_t base = size_t(stream_pos_) * 4;
    uint64_t d = 0;
    for (int k = 0; k < 4; ++k) d |= uint64_t(uint16_t((*stream_)[base + k])) << (16 * k);
    top_->s_axis_tx_tvalid = 1;
    top_->s_axis_tx_tdata = d;
    top_->tx_on = cfg_.txon_period > 0 ? (stream_pos_ / cfg_.txon_period) % 2 == 0 : 1;
  }

  // One clock: sample the handshakes, rising edge, models, checks, next inputs
  void tick() {
    settle();
    const bool tx_acc = top_->s_axis_tx_tvalid && top_->s_axis_tx_tready;
    const uint64_t tx_data = top_->s_axis_tx_tdata;
    const bool sync = top_->sync;
    const bool tx_on = top_->tx_on;
    const bool obs_acc = top_->s_axis_obs_tvalid && top_->s_axis_obs_tready;
    const uint64_t obs_data = top_->s_axis_obs_tdata;
    if (!in_reset_ && !top_->s_axis_tx_tready) error("s_axis_tx_tready low outside reset");

    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    ++edges_;

    // models, in the order of the C interface
    tmo_model_edge(tx_acc, tx_data, sync, tx_on, obs_acc, obs_data);
    tmo::BlockModel &m = tmo_model_instance();
    if (tx_acc) {
      ++stream_pos_;
      const tmo::BeatTrace &t = m.accepted();
      std::array<tmo::cdouble, 2> o;
      for (int lane = 0; lane < 2; ++lane) {
        const tmo::SampleTrace &s = t.lane[lane];
        o[lane] = dmodel_.sample(s.x.re, s.x.im, t.settings, m.bank(s.bank));
        if (s.zeroed) o[lane] = 0.0;
      }
      double_fifo_.push_back(o);
    }
    if (pending_write_) {
      pending_write_ = false;
      last_write_resp_ = tmo_model_write(pw_addr_, pw_data_, pw_strb_);
      if (last_write_resp_ == tmo::kRespVerdict) verdict_seen_ = false;
    }
    if (pending_read_) {
      pending_read_ = false;
      last_read_value_ = tmo_model_read(pr_addr_, &last_read_resp_, &last_read_exact_);
    }
    int presp = 0;
    if (tmo_model_push_resp(&presp)) {
      verdict_seen_ = true;
      verdict_resp_ = presp;
      verdict_edge_ = edges_;
    }

    if (verbose_) report_queue(m);
    check_output(m);
    check_irq();

    if (tx_acc || (stream_ && !stream_done() && !top_->s_axis_tx_tvalid)) drive_stream();
    if (stream_ && stream_done()) {
      top_->s_axis_tx_tvalid = 0;
      top_->tx_on = 1;
    }
    apply_sync();
    settle();
  }

  // queue events of the model at this edge
  void report_queue(const tmo::BlockModel &m) const {
    const tmo::IngressEvents &ev = m.ingress().events();
    const tmo::IngressBeat &in = m.accepted().in;
    std::string line;
    if (ev.sync_event) line += " sync event;";
    if (in.valid && in.sync_applied) line += " sync applied to i0 " + std::to_string(in.i0) + (in.sync_moved ? ", moved;" : ";");
    if (ev.fire) line += " entry fired to bank " + std::to_string(ev.fire_bank) + ";";
    if (ev.host_verdict) line += ev.host_ok ? " host push joined;" : " host push rejected;";
    if (ev.push_restarted) line += " push check restarted;";
    if (ev.late > 0) line += " " + std::to_string(ev.late) + " entries late;";
    if (m.ingress().sync_busy()) line += " sync check pending;";
    if (!line.empty()) std::printf("  edge %llu: model%s\n", (unsigned long long)edges_, line.c_str());
  }

  void check_output(tmo::BlockModel &m) {
    uint64_t expected = 0;
    const bool exp_valid = tmo_model_out(&expected) != 0;
    const bool rtl_valid = top_->m_axis_tx_tvalid;
    const uint64_t rtl_data = top_->m_axis_tx_tdata;
    if (exp_valid != rtl_valid) {
      char msg[120];
      std::snprintf(msg, sizeof msg, "m_axis_tx_tvalid %d, expected %d", rtl_valid, exp_valid);
      error(msg);
    }
    if (!exp_valid) return;
    const std::array<tmo::cdouble, 2> o = double_fifo_.front();
    double_fifo_.pop_front();
    if (!rtl_valid) return;
    const tmo::BeatTrace &t = m.presented();
    for (int lane = 0; lane < 2; ++lane) {
      const int ri = lane_i(rtl_data, lane), rq = lane_q(rtl_data, lane);
      const int ei = lane_i(expected, lane), eq = lane_q(expected, lane);
      ++compared_;
      rtl_out_.push_back(int16_t(ri));
      rtl_out_.push_back(int16_t(rq));
      bit_out_.push_back(int16_t(ei));
      bit_out_.push_back(int16_t(eq));
      double_out_.push_back(o[lane].real());
      double_out_.push_back(o[lane].imag());
      err_power_ += std::norm(tmo::cdouble(ri, rq) - o[lane]);
      ref_power_ += std::norm(o[lane]);
      if (ri != ei || rq != eq) {
        ++mismatches_;
        if (mismatches_ <= kReportLimit) {
          const tmo::SampleTrace &s = t.lane[lane];
          std::printf(
              "  mismatch: sample %llu (lane %d, beat accepted at edge %llu, bank %d): input (%lld, %lld), "
              "expected (%d, %d), seen (%d, %d), y (%lld, %lld), acc (%lld, %lld)\n",
              (unsigned long long)s.idx, lane, (unsigned long long)t.accept_edge, s.bank, (long long)s.x.re,
              (long long)s.x.im, ei, eq, ri, rq, (long long)s.y.re, (long long)s.y.im, (long long)s.acc.re,
              (long long)s.acc.im);
        }
      }
    }
  }

  void check_irq() {
    const bool expected = tmo_model_irq() != 0;
    if (expected != last_irq_) {
      last_irq_ = expected;
      irq_stable_ = 0;
    } else if (irq_stable_ < kIrqSettle) {
      ++irq_stable_;
    }
    // one error for each stretch of clocks in which irq differs
    const bool differs = irq_stable_ >= kIrqSettle && bool(top_->irq) != expected;
    if (differs) {
      ++irq_mismatches_;
      if (!irq_differs_) error(expected ? "irq low, expected high" : "irq high, expected low");
    } else if (irq_differs_) {
      char msg[80];
      std::snprintf(msg, sizeof msg, "irq agrees again after %ld clocks", irq_mismatches_);
      if (verbose_) std::printf("  edge %llu: %s\n", (unsigned long long)edges_, msg);
    }
    irq_differs_ = differs;
  }

  CaseConfig cfg_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtmo_dpd> top_;
  tmo::DModel dmodel_;
  bool in_reset_ = true;
  uint64_t edges_ = 0;

 public:
  bool verbose_ = false;

 private:

  // bus transfers waiting for the model at the next edge
  bool pending_write_ = false;
  uint32_t pw_addr_ = 0, pw_data_ = 0, pw_strb_ = 0;
  int last_write_resp_ = 0;
  bool verdict_seen_ = false;
  int verdict_resp_ = 0;
  uint64_t verdict_edge_ = 0;
  bool pending_read_ = false;
  uint32_t pr_addr_ = 0;
  uint32_t last_read_value_ = 0;
  int last_read_resp_ = 0, last_read_exact_ = 1;

  // stream
  const std::vector<int16_t> *stream_ = nullptr;
  long stream_beats_ = 0;
  long stream_pos_ = 0;
  std::mt19937 gap_rng_;
  long stall_left_ = 0;

  // sync spans [first, last) in edges, and a sync due after a write
  std::vector<std::pair<uint64_t, uint64_t>> sync_spans_;
  long sync_after_accept_ = 0;
  uint64_t last_accept_edge_ = 0;
  uint64_t accept_lag_ = 0;
  uint64_t last_read_edge_ = 0;
  uint64_t read_lag_ = 0;

  // results
  std::deque<std::array<tmo::cdouble, 2>> double_fifo_;
  long errors_ = 0;
  long mismatches_ = 0;
  long compared_ = 0;
  long irq_mismatches_ = 0;
  bool last_irq_ = false;
  bool irq_differs_ = false;
  int irq_stable_ = 0;
  double err_power_ = 0.0;
  double ref_power_ = 0.0;
  std::vector<int16_t> rtl_out_;
  std::vector<int16_t> bit_out_;
  std::vector<double> double_out_;
};

template <typename T>
void write_file(const std::string &path, const std::vector<T> &v) {
  std::ofstream f(path, std::ios::binary);
  f.write(reinterpret_cast<const char *>(v.data()), std::streamsize(v.size() * sizeof(T)));
}

uint32_t coef_addr(int bank, int term, int im) {
#ifdef TMO_COEF_RE
  return im ? uint32_t(TMO_COEF_IM(bank, term)) : uint32_t(TMO_COEF_RE(bank, term));
#else
  const uint32_t stride = 0x200;
  return uint32_t(TMO_REG_COEF_BASE) + stride * uint32_t(bank) + 8u * uint32_t(term) + 4u * uint32_t(im);
#endif
}

uint64_t read_count(Bench &bench) {
  const uint32_t lo = bench.read(TMO_REG_COUNT_LO);
  const uint32_t hi = bench.read(TMO_REG_COUNT_HI);
  return (uint64_t(hi) << 32) | lo;
}

// A push some samples ahead of the count, with a sync that moves the count
// sync_delay clocks after the push is accepted (none when 0). SYNC_LOAD is set
// by the case beforehand.
void run_push(Bench &bench, long lead, int bank, long sync_delay) {
  const uint64_t idx = read_count(bench) + uint64_t(lead);
  bench.write(TMO_REG_SWAP_IDX_LO, uint32_t(idx));
  bench.write(TMO_REG_SWAP_IDX_HI, uint32_t(idx >> 32));
  bench.sync_after_next_accept(sync_delay);
  const int resp = bench.write(TMO_REG_SWAP_PUSH, uint32_t(bank));
  std::printf("  push of index %llu to bank %d accepted at edge %llu, sync %s: response %d\n",
              (unsigned long long)idx, bank, (unsigned long long)bench.last_accept_edge(),
              sync_delay > 0 ? ("at the accept edge + " + std::to_string(sync_delay)).c_str() : "none", resp);
}

// An entry lead samples past a new SYNC_LOAD, then the sync that moves the count
// there and so drops the entry, with a FLUSH accepted flush_delay clocks after
// the sync or a SWAP_STATUS read probe_delay clocks after it (none when 0).
// STATUS is cleared first so that SWAP_LATE shows this check alone.
void run_late_check(Bench &bench, long lead, long flush_delay, long probe_delay) {
  bench.write(TMO_REG_STATUS, 0xFFFFFFFFu);
  const uint64_t load = read_count(bench) + 5000;
  bench.write(TMO_REG_SYNC_LOAD_LO, uint32_t(load));
  bench.write(TMO_REG_SYNC_LOAD_HI, uint32_t(load >> 32));
  const uint64_t idx = load + uint64_t(lead);
  bench.write(TMO_REG_SWAP_IDX_LO, uint32_t(idx));
  bench.write(TMO_REG_SWAP_IDX_HI, uint32_t(idx >> 32));
  bench.write(TMO_REG_SWAP_PUSH, 0);
  const uint64_t sync_edge = bench.edges() + 1;
  bench.add_sync(sync_edge, 1);
  std::string flush = "no FLUSH";
  if (flush_delay > 0) {
    const long wait = flush_delay - long(bench.accept_lag());
    bench.idle(int(wait > 0 ? wait : 0));
    bench.write(TMO_REG_SWAP_CTRL, 1);
    flush = "FLUSH accepted at the sync edge + " + std::to_string(bench.last_accept_edge() - sync_edge);
  } else if (probe_delay > 0) {
    const long wait = probe_delay - long(bench.read_lag());
    bench.idle(int(wait > 0 ? wait : 0));
    bench.read(TMO_REG_SWAP_STATUS);
    flush = "SWAP_STATUS read at the sync edge + " + std::to_string(bench.last_read_edge() - sync_edge);
  } else {
    bench.idle(4);
  }
  bench.idle(8);
  bench.read(TMO_REG_STATUS);
  bench.read(TMO_REG_SWAP_STATUS);
  std::printf("  late check: entry %ld past SYNC_LOAD, sync at edge %llu, %s\n", lead, (unsigned long long)sync_edge,
              flush.c_str());
}

}  // namespace

int main(int argc, char **argv) {
  std::string case_path, input_path, out_dir = ".";
  long max_beats = -1;
  bool verbose = false;
  for (int k = 1; k < argc; ++k) {
    const std::string a = argv[k];
    if (a == "--case" && k + 1 < argc) {
      case_path = argv[++k];
    } else if (a == "--input" && k + 1 < argc) {
      input_path = argv[++k];
    } else if (a == "--outdir" && k + 1 < argc) {
      out_dir = argv[++k];
    } else if (a == "--verbose") {
      verbose = true;
    } else if (a == "--beats" && k + 1 < argc) {
      max_beats = std::atol(argv[++k]);
    }
  }
  CaseConfig cfg;
  if (case_path.empty() || !read_case(case_path, cfg)) {
    std::fprintf(stderr, "usage: %s --case FILE --input FILE.s16 [--outdir DIR] [--beats N]\n", argv[0]);
    return 2;
  }
  cfg.name = case_path.substr(case_path.find_last_of('/') + 1);
  cfg.name = cfg.name.substr(0, cfg.name.find('.'));
  const std::vector<int16_t> iq = read_s16(input_path);
  long beats = long(iq.size() / 4);
  if (beats == 0) {
    std::fprintf(stderr, "%s: no samples in %s\n", cfg.name.c_str(), input_path.c_str());
    return 2;
  }
  if (cfg.beats < beats) beats = cfg.beats;
  if (max_beats > 0 && max_beats < beats) beats = max_beats;

  auto ctx = std::make_unique<VerilatedContext>();
  const char *plusargs[] = {"harness", "+verilator+rand+reset+2", "+verilator+seed+7"};
  ctx->commandArgs(3, plusargs);
  Bench bench(cfg, std::move(ctx));
  bench.verbose_ = verbose;
  std::printf("case %s: %ld beats, CROSS_EN %d, gain %u, SHIFT 0x%06x, %d%% gaps, %zu coefficients\n",
              cfg.name.c_str(), beats, cfg.cross, cfg.gain, cfg.shift, cfg.gap_percent, cfg.coefs.size());

  if (bench.reset()) {
    // identity and build
    bench.read(TMO_REG_ID);
    bench.read(TMO_REG_FEATURES);

    // settings, then the coefficients into the shadow bank and a swap to it
    bench.write(TMO_REG_SHIFT, cfg.shift);
    bench.write(TMO_REG_OUT_GAIN, cfg.gain);
    bench.write(TMO_REG_TXON_DLY, cfg.txon_dly);
    bench.write(TMO_REG_IRQ_EN, 0x1FFF);
    bench.write(TMO_REG_SYNC_LOAD_LO, uint32_t(cfg.sync_load));
    bench.write(TMO_REG_SYNC_LOAD_HI, uint32_t(cfg.sync_load >> 32));
    for (const auto &c : cfg.coefs) {
      bench.write(coef_addr(cfg.swap_bank, c[0], 0), uint32_t(c[1]));
      bench.write(coef_addr(cfg.swap_bank, c[0], 1), uint32_t(c[2]));
    }
    for (const auto &c : cfg.coefs) {
      bench.read(coef_addr(cfg.swap_bank, c[0], 0));
      bench.read(coef_addr(cfg.swap_bank, c[0], 1));
    }
    bench.write(TMO_REG_SWAP_IDX_LO, uint32_t(cfg.swap_index));
    bench.write(TMO_REG_SWAP_IDX_HI, uint32_t(cfg.swap_index >> 32));
    bench.write(TMO_REG_SWAP_PUSH, uint32_t(cfg.swap_bank));
    bench.read(TMO_REG_SWAP_STATUS);

    // stream with status reads along the way
    bench.start_stream(&iq, beats);
    bool swap2_done = cfg.swap2_after < 0;
    while (!bench.stream_done()) {
      const uint32_t count_lo = bench.read(TMO_REG_COUNT_LO);
      const uint32_t count_hi = bench.read(TMO_REG_COUNT_HI);
      if (!swap2_done && bench.beats_sent() >= cfg.swap2_after) {
        // second swap, back to the first bank with new contents, while streaming
        swap2_done = true;
        const int bank = 1 - cfg.swap_bank;
        const uint64_t idx = ((uint64_t(count_hi) << 32) | count_lo) + cfg.swap2_offset;
        for (const auto &c : cfg.coefs2) {
          bench.write(coef_addr(bank, c[0], 0), uint32_t(c[1]));
          bench.write(coef_addr(bank, c[0], 1), uint32_t(c[2]));
        }
        bench.write(TMO_REG_SWAP_IDX_LO, uint32_t(idx));
        bench.write(TMO_REG_SWAP_IDX_HI, uint32_t(idx >> 32));
        bench.write(TMO_REG_SWAP_PUSH, uint32_t(bank));
        if (cfg.gain2 >= 0) bench.write(TMO_REG_OUT_GAIN, uint32_t(cfg.gain2));
      }
      for (auto &w : cfg.writes_at) {
        if (w[0] != ~uint64_t(0) && uint64_t(bench.beats_sent()) >= w[0]) {
          bench.write(uint32_t(w[1]), uint32_t(w[2]));
          w[0] = ~uint64_t(0);
        }
      }
      for (auto &p : cfg.pushes) {
        if (p[0] >= 0 && bench.beats_sent() >= p[0]) {
          run_push(bench, p[1], int(p[2]), p[3]);
          p[0] = -1;
        }
      }
      for (auto &l : cfg.late_checks) {
        if (l[0] >= 0 && bench.beats_sent() >= l[0]) {
          run_late_check(bench, l[1], l[2], l[3]);
          l[0] = -1;
        }
      }

      // live registers, each the value held after its accept edge
      bench.read(TMO_REG_STATUS);
      bench.read(TMO_REG_SAT_BFG);
      bench.read(TMO_REG_SAT_CNV);
      bench.read(TMO_REG_SAT_OUT);
      bench.read(TMO_REG_SWAP_STATUS);
      bench.idle(200);
    }
    bench.idle(kDrainClocks);

    // quiescent: counters, status and the count compare exactly
    uint32_t expected = 0;
    const uint32_t status = bench.read(TMO_REG_STATUS, false, &expected);
    if (status != expected) {
      char msg[96];
      std::snprintf(msg, sizeof msg, "STATUS 0x%04x, expected 0x%04x", status, expected);
      bench.error(msg);
    }
    const uint32_t sat_regs[3] = {uint32_t(TMO_REG_SAT_BFG), uint32_t(TMO_REG_SAT_CNV), uint32_t(TMO_REG_SAT_OUT)};
    const char *sat_names[3] = {"SAT_BFG", "SAT_CNV", "SAT_OUT"};
    for (int c = 0; c < 3; ++c) {
      const uint32_t v = bench.read(sat_regs[c], false, &expected);
      if (v != expected) {
        char msg[96];
        std::snprintf(msg, sizeof msg, "%s %u, expected %u", sat_names[c], v, expected);
        bench.error(msg);
      }
    }
    const uint32_t swap_status = bench.read(TMO_REG_SWAP_STATUS, false, &expected);
    if (swap_status != expected) {
      char msg[96];
      std::snprintf(msg, sizeof msg, "SWAP_STATUS 0x%04x, expected 0x%04x", swap_status, expected);
      bench.error(msg);
    }
    bench.read(TMO_REG_COUNT_LO);
    bench.read(TMO_REG_COUNT_HI);
  }

  write_file(out_dir + "/" + cfg.name + "_rtl.s16", bench.rtl_out());
  write_file(out_dir + "/" + cfg.name + "_bittrue.s16", bench.bit_out());
  write_file(out_dir + "/" + cfg.name + "_double.f64", bench.double_out());

  const double nmse = bench.compared() > 0 ? bench.nmse_db() : 0.0;
  const bool nmse_ok = nmse <= cfg.nmse_max_db;
  const bool beats_ok = bench.compared() == 2 * beats;
  if (!beats_ok) bench.error("not every beat came out");
  const bool pass = bench.errors() == 0 && bench.mismatches() == 0 && (nmse_ok || !cfg.nmse_required);
  std::printf("case %s: NMSE %.2f dB against the double model (target %.1f dB%s), %ld bit-true mismatches in %ld "
              "samples, %ld other errors, %llu clocks: %s\n",
              cfg.name.c_str(), nmse, cfg.nmse_max_db,
              nmse_ok ? ", met" : (cfg.nmse_required ? ", MISSED" : ", missed, not required here"), bench.mismatches(),
              bench.compared(), bench.errors(), (unsigned long long)bench.edges(), pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
