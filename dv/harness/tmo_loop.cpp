#ifdef TMO_LOOP_RTL
#include <verilated.h>
#include <verilated_vpi.h>

#include "Vtmo_dpd.h"
#endif

#include <array>
#include <chrono>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <functional>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "tmo_adp_model.h"
#include "tmo_block_model.h"
#include "tmo_dpd_regs.h"
#include "tmo_model.h"
#include "tmo_obs.h"
#include "tmo_pa.h"

namespace {

using tmo::cplx;

constexpr uint32_t kAdpEnable = 1u << 0;
constexpr uint32_t kAdpCont = 1u << 1;
constexpr uint32_t kAdpBusy = 1u << 4;
constexpr uint32_t kAdpStateMask = 0xFu;
constexpr uint32_t kAdpStatePrepass = 4;
constexpr uint32_t kAdpStatePush = 8;
constexpr int kAdpHaltLsb = 6;
constexpr int kAdpRejLsb = 12;
constexpr int kDelayFrac = 12;
constexpr int kDelayBits = 22;
constexpr int kGinvFrac = 18;
constexpr int kGinvBits = 24;
constexpr int kBlkErrFrac = 24;
constexpr int kCoefFrac = 16;
constexpr int kCoefBits = 18;
constexpr int kNormLsbLog2 = 23;  // COEF_NORM LSB is 2^-23 in coefficient units squared

constexpr uint32_t kAdpEvents = TMO_ST_MASK(TMO_ST_ADP_DONE) | TMO_ST_MASK(TMO_ST_ADP_REFUSED) |
                                TMO_ST_MASK(TMO_ST_ADP_HALTED) | TMO_ST_MASK(TMO_ST_BLK_REJECTED) |
                                TMO_ST_MASK(TMO_ST_CAP_ERROR);

// BENCH SETTINGS
constexpr int kResetClocks = 8;
constexpr int kReadyTimeout = 16;
constexpr int kBusTimeout = 3000;
constexpr int kReportLimit = 10;
constexpr int kLatencyClocks = 31;           // accept edge to the edge that presents the beat
constexpr uint64_t kRecord = 1u << 17;       // samples of x and y kept for the windows
constexpr uint64_t kWindow = 32768;          // samples in a measurement window
constexpr uint64_t kSettle = 256;            // samples from a swap to the start of its window
constexpr uint64_t kFirstWindow = 2048;      // block 0 window, zero coefficients
constexpr uint64_t kWarmClocks = 20000;      // stream before the engine starts
constexpr int kPollClocks = 256;
constexpr int kSweepPollClocks = 128;
constexpr uint64_t kSweepLead = 4096;        // samples from the count read to CAP_START
constexpr uint64_t kObsRing = 1u << 19;      // observation slots kept for the block predictions
constexpr int kNormSamples = 65536;          // input samples for the nominal amplifier RMS
constexpr uint64_t kDriftSlots = 256;        // slots between drift updates
constexpr double kFullScale = 32768.0;

int64_t sext(uint32_t v, int bits) {
  const uint64_t m = uint64_t(1) << (bits - 1);
  const uint64_t x = uint64_t(v) & ((uint64_t(1) << bits) - 1);
  return int64_t((x ^ m) - m);
}

int lane_i(uint64_t d, int lane) { return int16_t(uint16_t(d >> (32 * lane))); }
int lane_q(uint64_t d, int lane) { return int16_t(uint16_t(d >> (32 * lane + 16))); }

// CASE FILE
struct LoopCase {
  std::string name;
  int carriers = 1;
  int cross = 1;
  uint32_t shift = 0;
  int blocks = 20;
  int case_blocks = 20;  // blocks of the case file, which set the drift rate
  bool amplifier = true;
  tmo::AmplifierParams pa;
  tmo::ObsParams obs;
  uint32_t refine = 3;
  uint32_t passes = 1;
  uint32_t leak_shift = 7;
  std::array<uint32_t, 7> steps{11, 11, 11, 13, 16, 19, 22};
  long cap_lead = -1;
  long swap_lead = -1;
  std::vector<double> sweep;  // delays of a sweep; empty for the loop
  double sweep_tolerance = 1.0 / 32.0;
  uint64_t clock_limit = 4000000;

  // Drift over the run: linear from zero at the start to the full value
  // after blocks x drift_block_samples output samples, then held.
  double drift_knee_db = 0.0;
  double drift_ampm_deg = 0.0;
  uint64_t drift_block_samples = 167008;
  double obs_step_db = 0.0;     // observation gain step
  double obs_step_block = 0.0;  // at this many nominal blocks into the run
};

bool read_case(const std::string &path, LoopCase &c) {
  std::ifstream f(path);
  if (!f) return false;
  std::string line;
  while (std::getline(f, line)) {
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream words(line);
    std::string key;
    if (!(words >> key)) continue;
    if (key == "carriers") {
      words >> c.carriers;
    } else if (key == "cross") {
      words >> c.cross;
    } else if (key == "shift") {
      c.shift = 0;
      for (int k = 1; k <= 6; ++k) {
        uint32_t s = 0;
        words >> s;
        c.shift |= (s & 0xFu) << (4 * (k - 1));
      }
    } else if (key == "blocks") {
      words >> c.blocks;
    } else if (key == "amplifier") {
      int v = 1;
      words >> v;
      c.amplifier = v != 0;
    } else if (key == "pa_level_dbfs") {
      words >> c.pa.level_dbfs;
    } else if (key == "pa_backoff_db") {
      words >> c.pa.backoff_db;
    } else if (key == "pa_smoothness") {
      words >> c.pa.smoothness;
    } else if (key == "pa_ampm_deg") {
      words >> c.pa.ampm_deg;
    } else if (key == "obs_delay") {
      words >> c.obs.delay;
    } else if (key == "obs_gain_db") {
      words >> c.obs.gain_db;
    } else if (key == "obs_phase_deg") {
      words >> c.obs.phase_deg;
    } else if (key == "obs_snr_db") {
      words >> c.obs.snr_db;
    } else if (key == "obs_level_dbfs") {
      words >> c.obs.level_dbfs;
    } else if (key == "obs_seed") {
      words >> c.obs.seed;
    } else if (key == "refine") {
      words >> c.refine;
    } else if (key == "passes") {
      words >> c.passes;
    } else if (key == "leak_shift") {
      words >> c.leak_shift;
    } else if (key == "step_shift") {
      for (uint32_t &s : c.steps) words >> s;
    } else if (key == "cap_lead") {
      words >> c.cap_lead;
    } else if (key == "swap_lead") {
      words >> c.swap_lead;
    } else if (key == "sweep") {
      double d = 0.0;
      while (words >> d) c.sweep.push_back(d);
    } else if (key == "sweep_random") {
      // count, seed: fractional delays drawn uniformly from [0, 255.5]
      int count = 0;
      unsigned seed = 1;
      words >> count >> seed;
      std::mt19937 rng(seed);
      for (int k = 0; k < count; ++k) c.sweep.push_back(std::floor(double(rng() % 255500u)) / 1000.0);
    } else if (key == "sweep_tolerance") {
      words >> c.sweep_tolerance;
    } else if (key == "clock_limit") {
      words >> c.clock_limit;
    } else if (key == "pa_drift_knee_db") {
      words >> c.drift_knee_db;
    } else if (key == "pa_drift_ampm_deg") {
      words >> c.drift_ampm_deg;
    } else if (key == "drift_block_samples") {
      words >> c.drift_block_samples;
    } else if (key == "obs_gain_step_db") {
      words >> c.obs_step_db;
    } else if (key == "obs_gain_step_block") {
      words >> c.obs_step_block;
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

// PORTS SEEN BY THE LOOP
struct StreamIn {
  bool tx_valid = false;
  uint64_t tx_data = 0;
  bool tx_on = false;
  bool sync = false;
  bool obs_valid = false;
  uint64_t obs_data = 0;
};

struct StreamOut {
  bool tx_accepted = false;
  bool valid = false;
  uint64_t data = 0;
};

// TIMING TRACE
// The clocks of a run that the specification leaves open: the engine steps
// the design took, and the accept and response clocks of every bus access.
// The design writes them, and the model alone can run on them again.
struct StepAt {
  uint64_t edge;
  int step;
};

struct BusAt {
  int accept;  // clock of the accept edge, counted from one
  int total;   // clocks up to and including the response
};

// DEVICE UNDER TEST
// Bus calls block while the clock keeps running, so the stream never stops.
class Dut {
 public:
  virtual ~Dut() = default;
  virtual const char *name() const = 0;
  virtual bool reset() = 0;
  virtual void tick() = 0;
  virtual int write(uint32_t addr, uint32_t data) = 0;
  virtual uint32_t read(uint32_t addr) = 0;

  void idle(long clocks) {
    for (long k = 0; k < clocks; ++k) tick();
  }
  uint64_t edges() const { return edges_; }
  long errors() const { return errors_; }
  long model_mismatches() const { return model_mismatches_; }

  void error(const std::string &msg) {
    ++errors_;
    if (errors_ <= kReportLimit) std::printf("  error at edge %llu: %s\n", (unsigned long long)edges_, msg.c_str());
  }

  int write_adp(uint32_t offset, uint32_t data) { return write(TMO_ADP_ADDR(offset), data); }
  uint32_t read_adp(uint32_t offset) { return read(TMO_ADP_ADDR(offset)); }
  uint64_t read64(uint32_t lo, uint32_t hi) {
    const uint32_t low = read(lo);
    return (uint64_t(read(hi)) << 32) | low;
  }

  std::function<StreamIn()> source;
  std::function<void(const StreamOut &)> sink;

 protected:
  void mismatch(const std::string &msg) {
    ++model_mismatches_;
    ++errors_;
    if (model_mismatches_ <= kReportLimit) {
      std::printf("  model mismatch at edge %llu: %s\n", (unsigned long long)edges_, msg.c_str());
    }
  }

  uint64_t edges_ = 0;
  long errors_ = 0;
  long model_mismatches_ = 0;
};

// The bit-true model alone, through its C interface. On its own it takes the
// engine steps on its nominal clock counts and answers the bus in one clock.
// With a timing trace of the design it takes them where the design did.
class ModelDut : public Dut {
 public:
  explicit ModelDut(int cross) {
    tmo_model_init(cross, 1);
    tmo_model_adp_built(1);
    tmo_model_adp_follow(0);
  }
  const char *name() const override { return replay_ ? "model on the design's timing" : "model"; }

  bool load_timing(const std::string &path) {
    std::ifstream f(path);
    if (!f) return false;
    std::string line;
    while (std::getline(f, line)) {
      std::istringstream words(line);
      std::string kind;
      if (!(words >> kind)) continue;
      if (kind == "step") {
        StepAt s{};
        if (words >> s.edge >> s.step) steps_.push_back(s);
      } else if (kind == "bus") {
        BusAt b{};
        if (words >> b.accept >> b.total) bus_.push_back(b);
      }
    }
    replay_ = true;
    tmo_model_adp_follow(1);
    std::printf("  timing of the design from %s: %zu engine steps, %zu bus accesses\n", path.c_str(), steps_.size(),
                bus_.size());
    return true;
  }

  bool reset() override {
    tmo_model_reset();
    edges_ = 0;
    return true;
  }

  void tick() override { clock(nullptr); }

  int write(uint32_t addr, uint32_t data) override {
    const BusAt b = next_access();
    int resp = 0;
    bool accepted = false;
    for (int k = 1; k <= b.total || (accepted && resp == tmo::kRespVerdict && k <= b.total + kBusTimeout); ++k) {
      clock([&] {
        if (k == b.accept) {
          resp = tmo_model_write(addr, data, 0xF);
          accepted = true;
        } else if (accepted && resp == tmo::kRespVerdict) {
          int verdict = 0;
          if (tmo_model_push_resp(&verdict)) resp = verdict;
        }
      });
    }
    if (resp == tmo::kRespVerdict) error("model push without a verdict");
    return resp;
  }

  uint32_t read(uint32_t addr) override {
    const BusAt b = next_access();
    uint32_t value = 0;
    for (int k = 1; k <= b.total; ++k) {
      clock([&] {
        if (k != b.accept) return;
        int resp = 0, exact = 1;
        value = tmo_model_read(addr, &resp, &exact);
      });
    }
    return value;
  }

 private:
  BusAt next_access() {
    if (!replay_) return {1, 1};
    if (next_bus_ < bus_.size()) return bus_[next_bus_++];
    if (!bus_ended_) error("the timing trace has no more bus accesses, so the run has left the design's");
    bus_ended_ = true;
    return {1, 1};
  }

  // engine steps of the trace at this edge, ahead of the bus as in the lockstep run
  void replay_steps() {
    static const char *names[3] = {"capture arm", "first coefficient write", "push request"};
    for (; next_step_ < steps_.size() && steps_[next_step_].edge <= edges_; ++next_step_) {
      const StepAt &s = steps_[next_step_];
      if (s.edge == edges_ && s.step >= 0 && s.step < 3 && tmo_model_adp_step(s.step) == 0) continue;
      char msg[128];
      std::snprintf(msg, sizeof msg, "the design's %s at edge %llu does not fit the model",
                    s.step >= 0 && s.step < 3 ? names[s.step] : "step", (unsigned long long)s.edge);
      mismatch(msg);
    }
  }

  void clock(const std::function<void()> &at_edge) {
    const StreamIn in = source ? source() : StreamIn{};
    tmo_model_edge(in.tx_valid, in.tx_data, in.sync, in.tx_on, in.obs_valid, in.obs_data);
    ++edges_;
    if (replay_) replay_steps();
    if (at_edge) at_edge();
    StreamOut out;
    out.tx_accepted = in.tx_valid;
    out.valid = tmo_model_out(&out.data) != 0;
    if (sink) sink(out);
  }

  bool replay_ = false;
  bool bus_ended_ = false;
  std::vector<StepAt> steps_;
  std::vector<BusAt> bus_;
  size_t next_step_ = 0;
  size_t next_bus_ = 0;
};

#ifdef TMO_LOOP_RTL
// The Verilator build of tmo_dpd, with the bit-true model stepped beside it
// on the same port traffic and compared at every edge. The engine steps that
// have no fixed clock (arm pulse, first coefficient write, push request) are
// read from the design through VPI and handed to the model.
class RtlDut : public Dut {
 public:
  RtlDut(int cross, bool lockstep, const std::string &arm_name) : ctx_(new VerilatedContext), lockstep_(lockstep) {
    const char *plusargs[] = {"tmo_loop", "+verilator+rand+reset+2", "+verilator+seed+7"};
    ctx_->commandArgs(3, plusargs);
    top_.reset(new Vtmo_dpd(ctx_.get()));
    top_->eval();
    // The arm pulse lies inside tmo_adp, whose path depends on how the top
    // wraps it, so a few usual paths are tried after the one given.
    arm_name_ = arm_name;
    for (const std::string &name : {arm_name, std::string("TOP.tmo_dpd.g_adp.u_adp.lms_cap_arm"),
                                    std::string("TOP.tmo_dpd.u_adp.lms_cap_arm"),
                                    std::string("TOP.tmo_dpd.gen_adp.u_adp.lms_cap_arm")}) {
      if (name.empty() || arm_) continue;
      arm_ = handle(name);
      if (arm_) arm_name_ = name;
    }
    write_ = handle("TOP.tmo_dpd.eng_cf_we");
    push_ = handle("TOP.tmo_dpd.eng_push_req");
    tmo_model_init(cross, 1);
    tmo_model_adp_follow(1);
  }
  ~RtlDut() override {
    if (timing_) std::fclose(timing_);
    top_->final();
  }
  const char *name() const override { return "rtl"; }

  bool reset() override {
    // A first reset finds out whether the adaptation side is attached, so
    // that the model is built to match before the run proper.
    if (!hard_reset()) return false;
    suspended_ = true;
    const uint32_t features = read(TMO_REG_FEATURES);
    suspended_ = false;
    adapt_ = (features & TMO_FEAT_ADAPT_MASK) != 0;
    follow_ = adapt_ && arm_ && write_ && push_;
    if (lockstep_ && adapt_ && !follow_) {
      std::printf("  lockstep with the model is off: %s is not visible, so the model cannot take the engine steps\n",
                  !arm_ ? "lms_cap_arm of tmo_adp" : "eng_cf_we or eng_push_req");
      lockstep_ = false;
    } else if (lockstep_ && follow_) {
      std::printf("  lockstep with the model, engine steps from %s, eng_cf_we and eng_push_req\n", arm_name_.c_str());
    } else if (!lockstep_) {
      std::printf("  lockstep with the model is off by request\n");
    }
    if (timing_ && !(lockstep_ && follow_)) error("the timing trace needs the lockstep, because it holds the engine steps");
    tmo_model_adp_built(follow_ ? 1 : 0);
    if (!hard_reset()) return false;
    tmo_model_reset();
    edges_ = 0;
    write_prev_ = push_prev_ = false;
    return true;
  }

  bool lockstep() const { return lockstep_; }

  bool open_timing(const std::string &path) {
    timing_ = std::fopen(path.c_str(), "w");
    if (!timing_) return false;
    std::fprintf(timing_, "# step EDGE STEP (0 arm, 1 first coefficient write, 2 push request)\n"
                          "# bus ACCEPT_CLOCK CLOCKS, one line an access in the order of the run\n");
    return true;
  }

  void tick() override { clock(nullptr, nullptr); }

  int write(uint32_t addr, uint32_t data) override {
    top_->s_axil_awvalid = 1;
    top_->s_axil_awaddr = addr;
    top_->s_axil_wvalid = 1;
    top_->s_axil_wdata = data;
    top_->s_axil_wstrb = 0xF;
    top_->s_axil_bready = 1;
    bool accepted = false;
    int expected = 0;
    int accept_clock = 0;
    for (int k = 0; k < kBusTimeout; ++k) {
      bool aw_hs = false, w_hs = false, b_hs = false;
      int bresp = 0;
      clock(
          [&] {
            aw_hs = top_->s_axil_awvalid && top_->s_axil_awready;
            w_hs = top_->s_axil_wvalid && top_->s_axil_wready;
            b_hs = accepted && top_->s_axil_bvalid && top_->s_axil_bready;
            bresp = top_->s_axil_bresp;
            if (!accepted && top_->s_axil_bvalid) error("BVALID before the write was accepted");
          },
          [&] {
            if (aw_hs != w_hs) error("AWREADY and WREADY on different edges");
            if (aw_hs && w_hs) {
              accepted = true;
              accept_clock = k + 1;
              top_->s_axil_awvalid = 0;
              top_->s_axil_wvalid = 0;
              if (stepping()) expected = tmo_model_write(addr, data, 0xF);
            }
            int presp = 0;
            if (stepping() && accepted && !b_hs && tmo_model_push_resp(&presp)) expected = presp;
            if (b_hs) top_->s_axil_bready = 0;
          });
      if (b_hs) {
        if (stepping() && expected != tmo::kRespVerdict && bresp != expected) {
          char msg[128];
          std::snprintf(msg, sizeof msg, "write 0x%03x = 0x%08x: BRESP %d, model %d", addr, data, bresp, expected);
          mismatch(msg);
        }
        record_bus(accept_clock, k + 1);
        return bresp;
      }
    }
    char msg[80];
    std::snprintf(msg, sizeof msg, "write 0x%03x did not complete", addr);
    error(msg);
    top_->s_axil_awvalid = 0;
    top_->s_axil_wvalid = 0;
    top_->s_axil_bready = 0;
    return -1;
  }

  uint32_t read(uint32_t addr) override {
    top_->s_axil_arvalid = 1;
    top_->s_axil_araddr = addr;
    top_->s_axil_rready = 1;
    bool accepted = false;
    uint32_t expected = 0;
    int exact = 1, resp = 0;
    int accept_clock = 0;
    for (int k = 0; k < kBusTimeout; ++k) {
      bool ar_hs = false, r_hs = false;
      uint32_t rdata = 0;
      int rresp = 0;
      clock(
          [&] {
            ar_hs = top_->s_axil_arvalid && top_->s_axil_arready;
            r_hs = accepted && top_->s_axil_rvalid && top_->s_axil_rready;
            rdata = top_->s_axil_rdata;
            rresp = top_->s_axil_rresp;
            if (!accepted && top_->s_axil_rvalid) error("RVALID before the read was accepted");
          },
          [&] {
            if (ar_hs) {
              accepted = true;
              accept_clock = k + 1;
              top_->s_axil_arvalid = 0;
              if (stepping()) expected = tmo_model_read(addr, &resp, &exact);
            }
            if (r_hs) top_->s_axil_rready = 0;
          });
      if (r_hs) {
        if (stepping() && (rresp != resp || (exact && rdata != expected))) {
          char msg[128];
          std::snprintf(msg, sizeof msg, "read 0x%03x: 0x%08x (RRESP %d), model 0x%08x (RRESP %d)", addr, rdata,
                        rresp, expected, resp);
          mismatch(msg);
        }
        record_bus(accept_clock, k + 1);
        return rdata;
      }
    }
    char msg[80];
    std::snprintf(msg, sizeof msg, "read 0x%03x did not complete", addr);
    error(msg);
    top_->s_axil_arvalid = 0;
    top_->s_axil_rready = 0;
    return 0;
  }

 private:
  static vpiHandle handle(const std::string &name) {
    return vpi_handle_by_name(const_cast<PLI_BYTE8 *>(name.c_str()), nullptr);
  }

  static bool level(vpiHandle h) {
    if (!h) return false;
    s_vpi_value v;
    v.format = vpiIntVal;
    vpi_get_value(h, &v);
    return v.value.integer != 0;
  }

  bool stepping() const { return lockstep_ && !suspended_; }

  void record_bus(int accept_clock, int clocks) {
    if (timing_ && !suspended_) std::fprintf(timing_, "bus %d %d\n", accept_clock, clocks);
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

  void raw_edge() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
  }

  bool hard_reset() {
    clear_inputs();
    top_->rst_n = 0;
    for (int k = 0; k < kResetClocks; ++k) raw_edge();
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    for (int k = 0; k < kReadyTimeout; ++k) {
      top_->eval();
      if (top_->s_axis_tx_tready) return true;
      raw_edge();
    }
    error("s_axis_tx_tready did not rise after reset");
    return false;
  }

  // open engine steps taken in the clock that the current edge ends
  void steps(bool arm, bool write, bool push) {
    const bool first_write = write && !write_prev_;
    const bool push_rise = push && !push_prev_;
    write_prev_ = write;
    push_prev_ = push;
    const std::array<bool, 3> taken{arm, first_write, push_rise};
    const char *names[3] = {"capture arm", "first coefficient write", "push request"};
    for (int k = 0; k < 3; ++k) {
      if (taken[size_t(k)] && timing_) std::fprintf(timing_, "step %llu %d\n", (unsigned long long)edges_, k);
      if (taken[size_t(k)] && tmo_model_adp_step(k) != 0) {
        char msg[96];
        std::snprintf(msg, sizeof msg, "the design took the %s, where the model does not expect it", names[k]);
        mismatch(msg);
      }
    }
  }

  // One clock: inputs, handshakes, rising edge, model, bus updates, compare, sink
  void clock(const std::function<void()> &before, const std::function<void()> &after) {
    const StreamIn in = source ? source() : StreamIn{};
    top_->clk = 0;
    top_->s_axis_tx_tvalid = in.tx_valid;
    top_->s_axis_tx_tdata = in.tx_data;
    top_->tx_on = in.tx_on;
    top_->sync = in.sync;
    top_->s_axis_obs_tvalid = in.obs_valid;
    top_->s_axis_obs_tdata = in.obs_data;
    top_->eval();
    if (before) before();
    const bool tx_acc = in.tx_valid && top_->s_axis_tx_tready;
    const bool obs_acc = in.obs_valid && top_->s_axis_obs_tready;
    if (!top_->s_axis_tx_tready || !top_->s_axis_obs_tready) error("a stream ready is low outside reset");
    const bool arm = follow_ && level(arm_);
    const bool write = follow_ && level(write_);
    const bool push = follow_ && level(push_);

    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    ++edges_;
    if (stepping()) {
      tmo_model_edge(tx_acc, in.tx_data, in.sync, in.tx_on, obs_acc, in.obs_data);
      if (follow_) steps(arm, write, push);
    }
    if (after) after();

    StreamOut out;
    out.tx_accepted = tx_acc;
    out.valid = top_->m_axis_tx_tvalid;
    out.data = top_->m_axis_tx_tdata;
    if (stepping()) {
      uint64_t expected = 0;
      const bool exp_valid = tmo_model_out(&expected) != 0;
      if (exp_valid != out.valid || (exp_valid && expected != out.data)) {
        char msg[160];
        std::snprintf(msg, sizeof msg, "m_axis_tx valid %d data 0x%016llx, model valid %d data 0x%016llx",
                      int(out.valid), (unsigned long long)out.data, int(exp_valid), (unsigned long long)expected);
        mismatch(msg);
      }
    }
    if (sink && !suspended_) sink(out);
    top_->clk = 0;
    top_->eval();
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtmo_dpd> top_;
  bool lockstep_;
  bool suspended_ = false;
  bool adapt_ = false;
  bool follow_ = false;
  std::string arm_name_;
  vpiHandle arm_ = nullptr;
  vpiHandle write_ = nullptr;
  vpiHandle push_ = nullptr;
  bool write_prev_ = false;
  bool push_prev_ = false;
  std::FILE *timing_ = nullptr;
};
#endif

// Output of the block for zero coefficients, unit gain and no bypass: the
// convolution keeps two input LSBs with round-half-to-even.
int zero_coef_output(int v) {
  const int half = v >= 0 ? v / 2 : -((-v + 1) / 2);
  const int q = half + ((v & 1) && (half & 1) ? 1 : 0);
  const int o = 2 * q;
  return o > 32767 ? 32767 : (o < -32768 ? -32768 : o);
}

// BLOCK RESULT as read through the window
struct BlockResult {
  int block = 0;
  uint64_t edge = 0;
  uint32_t blocks_reg = 0;
  uint64_t start = 0;
  uint64_t swap = 0;
  int bank = 0;
  int64_t lag = 0;
  int64_t delay = 0;
  int64_t ginv_re = 0;
  int64_t ginv_im = 0;
  uint32_t pwr = 0;
  uint32_t blk_err = 0;
  uint32_t coef_norm = 0;
  uint32_t adp_status = 0;
  double max_coef = 0.0;
  int saturated_coefs = 0;
  std::vector<std::array<int32_t, 2>> coefs;

  double delay_samples() const { return double(delay) / double(1 << kDelayFrac); }
  double blk_err_db() const {
    return blk_err > 0 ? 10.0 * std::log10(double(blk_err) / double(1 << kBlkErrFrac)) : -999.0;
  }
  double norm() const { return double(coef_norm) / double(1 << kNormLsbLog2); }
};

// CLOSED LOOP
// Time in the observation path counts sample slots, two per clock. The
// output presented after edge e fills slots 2(e-1) and 2(e-1)+1, and with no
// delay the observation beat at edge e+1 carries the same two slots, so a
// loop without delay aligns sample for sample.
class Loop {
 public:
  Loop(const LoopCase &c, const std::vector<int16_t> &iq, Dut &dut, const std::string &outdir)
      : case_(c),
        iq_(iq),
        dut_(dut),
        outdir_(outdir),
        obs_(make_obs(c, iq)),
        rec_x_(kRecord),
        rec_y_(kRecord),
        rec_y0_(kRecord),
        obs_ring_(kObsRing) {
    if (c.amplifier) {
      pa_.reset(new tmo::Amplifier(c.pa));
      pa0_.reset(new tmo::Amplifier(c.pa));
    }
    drift_span_ = double(c.case_blocks) * double(c.drift_block_samples);
    obs_step_slot_ = uint64_t(c.obs_step_block * double(c.drift_block_samples));
    dut_.source = [this] { return inputs(); };
    dut_.sink = [this](const StreamOut &out) { take(out); };
  }

  int run() { return case_.sweep.empty() ? run_adapt() : run_sweep(); }

 private:
  static tmo::ObsParams make_obs(const LoopCase &c, const std::vector<int16_t> &iq) {
    tmo::ObsParams p = c.obs;
    std::vector<cplx> head;
    for (size_t n = 0; n < size_t(kNormSamples) && 2 * n + 1 < iq.size(); ++n) {
      head.emplace_back(iq[2 * n], iq[2 * n + 1]);
    }
    if (c.amplifier) {
      p.ref_rms = tmo::amplifier_rms(c.pa, head);
    } else {
      double power = 0.0;
      for (const cplx &x : head) power += std::norm(x);
      p.ref_rms = std::sqrt(power / double(head.size()));
    }
    return p;
  }

  uint64_t file_beats() const { return iq_.size() / 4; }

  uint64_t beat_data(uint64_t beat) const {
    const size_t base = size_t(beat % file_beats()) * 4;
    uint64_t d = 0;
    for (int k = 0; k < 4; ++k) d |= uint64_t(uint16_t(iq_[base + size_t(k)])) << (16 * k);
    return d;
  }

  // DPD input of sample n; the count starts at zero and no sync moves it
  tmo::Cplx input_sample(uint64_t n) const {
    const uint64_t d = beat_data(n / 2);
    const int lane = int(n % 2);
    tmo::Cplx c;
    c.re = lane_i(d, lane);
    c.im = lane_q(d, lane);
    return c;
  }

  // SOURCE, before every edge
  StreamIn inputs() {
    StreamIn in;
    in.tx_on = true;
    in.tx_valid = streaming_;
    if (streaming_) in.tx_data = beat_data(beats_);
    in.obs_valid = true;
    in.obs_data = obs_next_;
    return in;
  }

  // SINK, after every edge
  void take(const StreamOut &out) {
    const uint64_t edge = dut_.edges();
    if (streaming_ && !out.tx_accepted) dut_.error("a transmit beat was not accepted");
    if (out.tx_accepted) {
      if (beats_ == 0) first_edge_ = edge;
      in_flight_.push_back({beat_data(beats_), edge});
      ++beats_;
    }

    // output samples and their DPD inputs
    std::array<cplx, 2> z{};
    if (out.valid) {
      if (in_flight_.empty()) {
        dut_.error("an output beat without an input beat");
      } else {
        const InFlight beat = in_flight_.front();
        in_flight_.pop_front();
        if (edge != beat.edge + kLatencyClocks) dut_.error("an output beat off the 32-clock latency");
        for (int lane = 0; lane < 2; ++lane) {
          z[size_t(lane)] = cplx(lane_i(out.data, lane), lane_q(out.data, lane));
          rec_x_[out_samples_ % kRecord] = cplx(lane_i(beat.data, lane), lane_q(beat.data, lane));
          ++out_samples_;
        }
      }
    }

    // amplifier and observation
    const uint64_t slot = 2 * (edge - 1);
    drift(slot);
    uint64_t obs = 0;
    for (int lane = 0; lane < 2; ++lane) {
      if (!pa_ && predict_) {
        const cplx expected = predicted(slot + uint64_t(lane));
        if (expected != z[size_t(lane)] && ++prediction_errors_ <= kReportLimit) {
          dut_.error("output differs from the zero-coefficient prediction");
        }
      }
      const cplx p = pa_ ? pa_->step(z[size_t(lane)]) : z[size_t(lane)];
      obs_.push(p);
      if (out.valid) {
        const uint64_t r = (out_samples_ - 2 + uint64_t(lane)) % kRecord;
        rec_y_[r] = p;
        if (pa0_) {
          const cplx x = rec_x_[r];
          rec_y0_[r] = pa0_->step(cplx(zero_coef_output(int(x.real())), zero_coef_output(int(x.imag()))));
        }
      }
    }
    for (int lane = 0; lane < 2; ++lane) {
      int16_t i = 0, q = 0;
      const uint64_t m = slot + uint64_t(lane);
      if (obs_.last_input(m) >= int64_t(obs_.pushed()) && !(predict_ && !pa_)) {
        if (!causal_reported_) dut_.error("the observation delay needs output samples that do not exist yet");
        causal_reported_ = true;
      }
      obs_.sample(m, [this](uint64_t s) { return predicted(s); }, &i, &q);
      const uint32_t word = (uint32_t(uint16_t(q)) << 16) | uint16_t(i);
      obs_ring_[m % kObsRing] = word;
      obs |= uint64_t(word) << (32 * lane);
    }
    obs_next_ = obs;

    dump_windows();
  }

  // AMPLIFIER DRIFT AND THE OBSERVATION GAIN STEP
  void drift(uint64_t slot) {
    if (pa_ && (case_.drift_knee_db != 0.0 || case_.drift_ampm_deg != 0.0) && slot % kDriftSlots == 0) {
      const double f = std::min(1.0, double(slot) / drift_span_);
      pa_->set_drift(f * case_.drift_knee_db, f * case_.drift_ampm_deg);
      pa0_->set_drift(f * case_.drift_knee_db, f * case_.drift_ampm_deg);
    }
    if (case_.obs_step_db != 0.0 && !obs_stepped_ && slot >= obs_step_slot_) {
      obs_stepped_ = true;
      obs_.set_gain_db(case_.obs.gain_db + case_.obs_step_db);
      std::printf("  edge %llu: observation gain steps by %+.2f dB at slot %llu\n", (unsigned long long)dut_.edges(),
                  case_.obs_step_db, (unsigned long long)slot);
    }
  }

  bool step_in_capture(uint64_t start) const {
    const uint64_t first_slot = 2 * first_edge_ + 2 * (kLatencyClocks - 1) + start;
    return obs_step_slot_ >= first_slot && obs_step_slot_ < first_slot + uint64_t(tmo::kCapLen);
  }

  // Output slot s for zero coefficients, from the input stream
  cplx predicted(uint64_t s) const {
    if (!predict_ || beats_ == 0) return 0.0;
    const int64_t beat = int64_t(s / 2) + 1 - kLatencyClocks - int64_t(first_edge_);
    if (beat < 0) return 0.0;
    const uint64_t d = beat_data(uint64_t(beat));
    const int lane = int(s % 2);
    return cplx(zero_coef_output(lane_i(d, lane)), zero_coef_output(lane_q(d, lane)));
  }

  // MEASUREMENT WINDOWS
  struct Window {
    int block;
    uint64_t start;
    bool done;
  };

  void dump_windows() {
    for (Window &w : windows_) {
      if (w.done || w.start + kWindow > out_samples_) continue;
      w.done = true;
      if (out_samples_ - w.start > kRecord) {
        dut_.error("a measurement window left the record before it was written");
        continue;
      }
      std::vector<int16_t> x(2 * kWindow);
      std::vector<double> y(2 * kWindow);
      std::vector<double> y0(2 * kWindow);
      for (uint64_t n = 0; n < kWindow; ++n) {
        const uint64_t r = (w.start + n) % kRecord;
        x[2 * n] = int16_t(rec_x_[r].real());
        x[2 * n + 1] = int16_t(rec_x_[r].imag());
        y[2 * n] = rec_y_[r].real();
        y[2 * n + 1] = rec_y_[r].imag();
        y0[2 * n] = rec_y0_[r].real();
        y0[2 * n + 1] = rec_y0_[r].imag();
      }
      char name[64];
      std::snprintf(name, sizeof name, "/block_%03d", w.block);
      std::ofstream fx(outdir_ + name + "_x.s16", std::ios::binary);
      fx.write(reinterpret_cast<const char *>(x.data()), std::streamsize(x.size() * sizeof(int16_t)));
      std::ofstream fy(outdir_ + name + "_y.f64", std::ios::binary);
      fy.write(reinterpret_cast<const char *>(y.data()), std::streamsize(y.size() * sizeof(double)));
      // the amplifier output without predistortion, with the same drift
      if (pa0_) {
        std::ofstream fy0(outdir_ + name + "_y0.f64", std::ios::binary);
        fy0.write(reinterpret_cast<const char *>(y0.data()), std::streamsize(y0.size() * sizeof(double)));
      }
      ++windows_written_;
    }
  }

  bool windows_pending() const {
    for (const Window &w : windows_) {
      if (!w.done) return true;
    }
    return false;
  }

  // BLOCK PREDICTION
  // The bit-true model's block arithmetic runs on the samples that a capture
  // at start S takes: the DPD inputs S to S + 4095 and the observation from
  // the slot of output sample S on.
  struct Prediction {
    bool valid = false;
    int reason = 0;
    int halt = 0;
    tmo::AlnResult aln;
    uint32_t blk_err = 0;
    bool have_candidate = false;
    tmo::Candidate cand;
  };

  tmo::BlockSettings block_settings() const {
    tmo::AdpRegs regs;
    regs.aln_cfg = case_.refine & 0x3u;
    regs.lms_cfg = (case_.passes & 0x7u) | ((case_.leak_shift & 0x1Fu) << 8);
    regs.step_lo = 0;
    regs.step_hi = 0;
    for (int k = 0; k < 4; ++k) regs.step_lo |= (case_.steps[size_t(k)] & 0x1Fu) << (8 * k);
    for (int k = 4; k < 7; ++k) regs.step_hi |= (case_.steps[size_t(k)] & 0x1Fu) << (8 * (k - 4));
    if (case_.swap_lead >= 0) regs.swap_lead = uint32_t(case_.swap_lead);
    return tmo::block_settings(regs);
  }

  Prediction predict(uint64_t start, int bank, bool align_only) {
    Prediction p;
    const uint64_t first_slot = 2 * first_edge_ + 2 * (kLatencyClocks - 1) + start;
    if (beats_ == 0 || first_slot + tmo::kCapLen > obs_.pushed() || obs_.pushed() - first_slot > kObsRing) {
      dut_.error("the samples of a block are not in the record, so it cannot be predicted");
      return p;
    }
    std::unique_ptr<tmo::BlockRecord> rec(new tmo::BlockRecord);
    rec->settings = block_settings();
    tmo::CapData &cap = rec->cap;
    cap.start = start;
    cap.start_edge = first_edge_ + start / 2;
    cap.start_lane = int(start % 2);
    cap.bank = bank;
    cap.shift = case_.shift;
    uint64_t ref_or = 0, obs_or = 0;
    auto ones = [](int64_t v) { return uint64_t(v >= 0 ? v : ~v); };
    for (int j = 0; j < tmo::kCapLen; ++j) {
      cap.ref[size_t(j)] = input_sample(start + uint64_t(j));
      const uint32_t word = obs_ring_[(first_slot + uint64_t(j)) % kObsRing];
      cap.obs[size_t(j)].re = int16_t(uint16_t(word));
      cap.obs[size_t(j)].im = int16_t(uint16_t(word >> 16));
      ref_or |= ones(cap.ref[size_t(j)].re) | ones(cap.ref[size_t(j)].im);
      obs_or |= ones(cap.obs[size_t(j)].re) | ones(cap.obs[size_t(j)].im);
      const uint64_t tags = (1ull << 32) | (uint64_t(bank) << 34) | (1ull << 35);
      cap.ref_word[size_t(j)] = tags | (uint64_t(uint16_t(cap.ref[size_t(j)].im)) << 16) |
                                uint16_t(cap.ref[size_t(j)].re);
    }
    cap.ref_exp = tmo::c8_shift(ref_or);
    cap.obs_exp = tmo::c8_shift(obs_or);

    p.valid = true;
    if (align_only) {
      p.aln = tmo::align(cap, rec->settings.aln);
      p.reason = p.aln.reason;
      return p;
    }
    tmo::compute_block(*rec, case_.cross != 0);
    p.reason = rec->reason;
    p.halt = rec->halt;
    p.aln = rec->aln;
    p.blk_err = rec->pre.blk_err;
    if (p.reason == 0 && p.halt == 0) {
      const int nterms = case_.cross ? tmo::kTermsMax : tmo::kAligned;
      p.cand = tmo::candidate(rec->a, rec->wa, rec->wc, banks_[size_t(bank)], tmo::leak_of(rec->settings.lms), nterms);
      p.have_candidate = true;
      if (p.cand.norm > rec->settings.norm_bound) p.halt = 2;
    }
    return p;
  }

  void compare(const char *what, int block, int64_t dut, int64_t model) {
    if (dut == model) return;
    ++block_mismatches_;
    ++dut_errors_;
    if (block_mismatches_ <= kReportLimit) {
      std::printf("  block %d: %s %lld, model prediction %lld\n", block, what, (long long)dut, (long long)model);
    }
  }

  void compare_alignment(int block, const BlockResult &r, const Prediction &p) {
    compare("COARSE_LAG", block, r.lag, p.aln.lag);
    compare("DELAY", block, r.delay, p.aln.delay);
    compare("GINV_RE", block, r.ginv_re, p.aln.ginv_re);
    compare("GINV_IM", block, r.ginv_im, p.aln.ginv_im);
    compare("PWR", block, r.pwr, p.aln.pwr);
  }

  void compare_block(const BlockResult &r, const Prediction &p) {
    if (!p.valid) return;
    if (p.reason != 0 || p.halt != 0 || !p.have_candidate) {
      compare("rejection or halt (reason, halt)", r.block, 0, p.reason * 16 + p.halt);
      return;
    }
    compare_alignment(r.block, r, p);
    compare("BLK_ERR", r.block, r.blk_err, p.blk_err);
    compare("COEF_NORM", r.block, r.coef_norm, p.cand.norm);
    for (size_t t = 0; t < r.coefs.size(); ++t) {
      char what[48];
      std::snprintf(what, sizeof what, "term %zu RE", t);
      compare(what, r.block, r.coefs[t][0], p.cand.cand[t].c);
      std::snprintf(what, sizeof what, "term %zu IM", t);
      compare(what, r.block, r.coefs[t][1], p.cand.cand[t].d);
    }
    ++blocks_predicted_;
  }

  // SETUP common to both runs
  bool setup() {
    if (!dut_.reset()) return false;
    const uint32_t id = dut_.read(TMO_REG_ID);
    const uint32_t features = dut_.read(TMO_REG_FEATURES);
    if (id != TMO_ID_VALUE) dut_.error("ID differs");
    terms_ = int((features & TMO_FEAT_NCOEF_MASK) >> TMO_FEAT_NCOEF_LSB);
    std::printf("%s: DUT %s, ID 0x%08x, FEATURES 0x%08x\n", case_.name.c_str(), dut_.name(), id, features);
    if (!(features & TMO_FEAT_ADAPT_MASK)) {
      std::printf("%s: the adaptation side is not built in this DUT (FEATURES bit %d clear), so the loop cannot run\n",
                  case_.name.c_str(), TMO_FEAT_ADAPT);
      adapt_missing_ = true;
    }
    if (bool(features & TMO_FEAT_CROSS_MASK) != (case_.cross != 0)) dut_.error("FEATURES CROSS differs from the case");

    check_write(TMO_REG_SHIFT, case_.shift);
    check_write(TMO_REG_OUT_GAIN, TMO_GAIN_RESET);
    check_write(TMO_REG_TXON_DLY, 0);
    check_write(TMO_REG_CTRL, TMO_CTRL_TX_EN_MASK);

    uint32_t step_lo = 0, step_hi = 0;
    for (int k = 0; k < 4; ++k) step_lo |= (case_.steps[size_t(k)] & 0x1Fu) << (8 * k);
    for (int k = 4; k < 7; ++k) step_hi |= (case_.steps[size_t(k)] & 0x1Fu) << (8 * (k - 4));
    const uint32_t lms_cfg = (case_.passes & 0x7u) | ((case_.leak_shift & 0x1Fu) << 8);
    if (!adapt_missing_) {
      check_write_adp(TMO_ADP_REG_ALN_CFG, case_.refine & 0x3u);
      check_write_adp(TMO_ADP_REG_LMS_CFG, lms_cfg);
      check_write_adp(TMO_ADP_REG_STEP_LO, step_lo);
      check_write_adp(TMO_ADP_REG_STEP_HI, step_hi);
      if (case_.cap_lead >= 0) check_write_adp(TMO_ADP_REG_CAP_LEAD, uint32_t(case_.cap_lead));
      if (case_.swap_lead >= 0) check_write_adp(TMO_ADP_REG_SWAP_LEAD, uint32_t(case_.swap_lead));
      // the other settings at their reset values, and no rejection counted yet
      const tmo::AdpRegs defaults;
      check_write_adp(TMO_ADP_REG_POWER_FLOOR, defaults.power_floor);
      check_write_adp(TMO_ADP_REG_PEAK_FRAC, defaults.peak_frac);
      check_write_adp(TMO_ADP_REG_ERR_BOUND, defaults.err_bound);
      check_write_adp(TMO_ADP_REG_NORM_BOUND, defaults.norm_bound);
      for (uint32_t reason = 0; reason < uint32_t(tmo::kAdpReasons); ++reason) {
        if (dut_.read_adp(TMO_ADP_REG_REJ_BASE + 4 * reason) != 0) dut_.error("a rejection counter is not zero");
      }
    }
    std::printf("%s: SHIFT 0x%06x, ALN_CFG %u, LMS_CFG 0x%03x, STEP_LO 0x%08x, STEP_HI 0x%08x, observation delay "
                "%.4f, nominal observed RMS %.1f dBFS\n",
                case_.name.c_str(), case_.shift, case_.refine, lms_cfg, step_lo, step_hi, case_.obs.delay,
                case_.obs.level_dbfs + case_.obs.gain_db);

    streaming_ = true;
    return true;
  }

  void check_write(uint32_t addr, uint32_t value) {
    if (dut_.write(addr, value) != TMO_RESP_OKAY) dut_.error("a setting write was refused");
    if (dut_.read(addr) != value) {
      char msg[96];
      std::snprintf(msg, sizeof msg, "register 0x%03x reads back differently from 0x%08x", addr, value);
      dut_.error(msg);
    }
  }

  void check_write_adp(uint32_t offset, uint32_t value) { check_write(TMO_ADP_ADDR(offset), value); }

  // CONTINUOUS ADAPTATION
  int run_adapt() {
    const auto t0 = std::chrono::steady_clock::now();
    if (!setup()) return 1;
    windows_.push_back({0, kFirstWindow, false});
    dut_.idle(long(kWarmClocks));
    std::FILE *table = std::fopen((outdir_ + "/blocks.txt").c_str(), "w");
    std::fprintf(table, "# block edge start swap bank lag delay ginv_re ginv_im pwr blk_err_db coef_norm max_coef "
                        "sat_coefs adp_status\n");
    std::fprintf(table, "0 %llu 0 0 0 0 0 0 0 0 0 0 0 0 0\n", (unsigned long long)dut_.edges());

    int done = 0, rejected = 0;
    bool halted = false;
    const uint64_t enable_edge = dut_.edges();
    std::vector<uint64_t> block_clocks;
    if (!adapt_missing_ && case_.blocks > 0) {
      if (dut_.write_adp(TMO_ADP_REG_CTRL, kAdpEnable | kAdpCont) != TMO_RESP_OKAY)
        dut_.error("the engine start was refused");
      int on_air = 0;
      uint64_t last_edge = dut_.edges();
      uint64_t start_seen = 0;
      while (done < case_.blocks && !halted) {
        if (dut_.edges() - enable_edge > case_.clock_limit) {
          dut_.error("clock limit reached before the last block");
          break;
        }
        dut_.idle(kPollClocks);

        // The start read at the previous poll is that of the block that ends
        // now, because the engine arms the next capture as it finishes.
        const uint64_t start_before = start_seen;
        start_seen =
            dut_.read64(TMO_ADP_ADDR(TMO_ADP_REG_LAST_START_LO), TMO_ADP_ADDR(TMO_ADP_REG_LAST_START_HI));
        const uint32_t status = dut_.read(TMO_REG_STATUS);
        const uint32_t events = status & kAdpEvents;
        if (events == 0) continue;
        dut_.write(TMO_REG_STATUS, events);
        if (events & TMO_ST_MASK(TMO_ST_BLK_REJECTED)) {
          const uint32_t st = dut_.read_adp(TMO_ADP_REG_STATUS);
          const uint32_t reason = (st >> kAdpRejLsb) & 0xFu;
          ++rejected;
          BlockResult r;
          read_results(r);
          if (rejected <= kReportLimit) {
            std::printf("  edge %llu: block at %llu rejected, reason %u, delay %.4f, block error %.2f dB\n",
                        (unsigned long long)dut_.edges(), (unsigned long long)start_before, reason,
                        r.delay_samples(), r.blk_err_db());
          }
          if (reason < 9) dut_.error("a block of a clean stream was rejected by the capture");
          const Prediction p = predict(start_before, on_air, false);
          if (p.valid) {
            compare("rejection reason", done + 1, reason, p.reason);
            ++rejections_predicted_;
          }
        }
        if (events & (TMO_ST_MASK(TMO_ST_ADP_HALTED) | TMO_ST_MASK(TMO_ST_CAP_ERROR) |
                      TMO_ST_MASK(TMO_ST_ADP_REFUSED))) {
          const uint32_t st = dut_.read_adp(TMO_ADP_REG_STATUS);
          char msg[128];
          std::snprintf(msg, sizeof msg, "engine stopped: STATUS 0x%04x, ADP_STATUS 0x%05x, halt reason %u", status,
                        st, (st >> kAdpHaltLsb) & 0x7u);
          dut_.error(msg);
          halted = true;
        }
        if (events & TMO_ST_MASK(TMO_ST_ADP_DONE)) {
          BlockResult r = read_block(done + 1, 1 - on_air);
          r.start = start_before;
          const Prediction p = predict(r.start, on_air, false);
          compare_block(r, p);
          banks_[size_t(r.bank)] = tmo::Bank{};
          for (size_t t = 0; t < r.coefs.size(); ++t) {
            banks_[size_t(r.bank)][t].c = r.coefs[t][0];
            banks_[size_t(r.bank)][t].d = r.coefs[t][1];
          }
          on_air = r.bank;
          ++done;
          if (r.blocks_reg != uint32_t(done)) dut_.error("BLOCKS differs from the blocks seen");
          if (!results_.empty() && r.swap < results_.back().swap + kSettle + kWindow) {
            dut_.error("a swap came before the window of the previous block ended");
          }
          if (!results_.empty() && r.start != results_.back().swap) {
            dut_.error("a block did not start at the swap of the previous one");
          }
          windows_.push_back({done, r.swap + kSettle, false});
          block_clocks.push_back(dut_.edges() - last_edge);
          if (obs_stepped_ && step_in_capture(r.start)) {
            std::printf("  block %d: the observation gain step falls inside its capture\n", done);
          }
          std::printf("  block %2d: %llu clocks, start %llu, swap %llu to bank %d, delay %.4f, error %.2f dB, "
                      "max |c| %.3f, norm %.2f\n",
                      done, (unsigned long long)(dut_.edges() - last_edge), (unsigned long long)r.start,
                      (unsigned long long)r.swap, r.bank, r.delay_samples(), r.blk_err_db(), r.max_coef, r.norm());
          last_edge = dut_.edges();
          std::fprintf(table, "%d %llu %llu %llu %d %lld %.6f %.6f %.6f %u %.3f %.4f %.4f %d 0x%05x\n", done,
                       (unsigned long long)r.edge, (unsigned long long)r.start, (unsigned long long)r.swap, r.bank,
                       (long long)r.lag, r.delay_samples(), double(r.ginv_re) / double(1 << kGinvFrac),
                       double(r.ginv_im) / double(1 << kGinvFrac), r.pwr, r.blk_err_db(), r.norm(), r.max_coef,
                       r.saturated_coefs, r.adp_status);
          results_.push_back(r);
        }
      }
    }
    while (windows_pending() && dut_.edges() - enable_edge < case_.clock_limit + 200000) dut_.idle(1024);
    if (windows_pending()) dut_.error("a measurement window was never completed");
    std::fclose(table);
    write_coefs();

    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
    uint64_t steady = 0;
    for (size_t k = 1; k < block_clocks.size(); ++k) steady = std::max(steady, block_clocks[k]);
    std::printf("%s: DUT %s, %d blocks written, %d rejected, %ld windows, %llu clocks, longest block after the "
                "first %llu clocks, %.1f s\n",
                case_.name.c_str(), dut_.name(), done, rejected, windows_written_, (unsigned long long)dut_.edges(),
                (unsigned long long)steady, seconds);
    std::printf("%s: %d blocks and %d rejections checked against the model's block arithmetic, %ld differences; "
                "%ld lockstep mismatches; %ld other errors\n",
                case_.name.c_str(), blocks_predicted_, rejections_predicted_, block_mismatches_,
                dut_.model_mismatches(),
                dut_.errors() - dut_.model_mismatches());
    if (obs_.saturated() > 0) {
      std::printf("%s: %ld observation components saturated\n", case_.name.c_str(), obs_.saturated());
    }
    if (case_.drift_knee_db != 0.0 || case_.drift_ampm_deg != 0.0 || case_.obs_step_db != 0.0) {
      std::printf("%s: amplifier knee %+.2f dB and AM/PM %+.2f deg over %d blocks of %llu samples, observation gain "
                  "%+.2f dB at block %.1f (%s)\n",
                  case_.name.c_str(), case_.drift_knee_db, case_.drift_ampm_deg, case_.case_blocks,
                  (unsigned long long)case_.drift_block_samples, case_.obs_step_db, case_.obs_step_block,
                  obs_stepped_ ? "applied" : "not reached");
    }
    const bool ok = dut_.errors() == 0 && dut_errors_ == 0 && done == case_.blocks && !adapt_missing_ && !halted &&
                    blocks_predicted_ == done && rejections_predicted_ == rejected;
    std::printf("%s: harness %s\n", case_.name.c_str(), ok ? "PASS" : "FAIL");
    return ok ? 0 : 1;
  }

  void read_results(BlockResult &r) {
    r.lag = sext(dut_.read_adp(TMO_ADP_REG_COARSE_LAG), 10);
    r.delay = sext(dut_.read_adp(TMO_ADP_REG_DELAY), kDelayBits);
    r.ginv_re = sext(dut_.read_adp(TMO_ADP_REG_GINV_RE), kGinvBits);
    r.ginv_im = sext(dut_.read_adp(TMO_ADP_REG_GINV_IM), kGinvBits);
    r.pwr = dut_.read_adp(TMO_ADP_REG_PWR);
    r.blk_err = dut_.read_adp(TMO_ADP_REG_BLK_ERR);
    r.coef_norm = dut_.read_adp(TMO_ADP_REG_COEF_NORM);
  }

  BlockResult read_block(int block, int bank) {
    BlockResult r;
    r.block = block;
    r.edge = dut_.edges();
    r.bank = bank;
    r.blocks_reg = dut_.read_adp(TMO_ADP_REG_BLOCKS);
    r.swap = dut_.read64(TMO_ADP_ADDR(TMO_ADP_REG_LAST_SWAP_LO), TMO_ADP_ADDR(TMO_ADP_REG_LAST_SWAP_HI));
    read_results(r);
    r.adp_status = dut_.read_adp(TMO_ADP_REG_STATUS);

    // the written bank, word by word
    for (int t = 0; t < terms_; ++t) {
      const int32_t c_re = int32_t(sext(dut_.read(TMO_COEF_RE(bank, t)), kCoefBits));
      const int32_t c_im = int32_t(sext(dut_.read(TMO_COEF_IM(bank, t)), kCoefBits));
      r.coefs.push_back({c_re, c_im});
      const int32_t high = (1 << (kCoefBits - 1)) - 1;
      for (int32_t v : {c_re, c_im}) {
        r.max_coef = std::max(r.max_coef, std::fabs(double(v)) / double(1 << kCoefFrac));
        if (v >= high || v <= -high - 1) ++r.saturated_coefs;
      }
    }
    return r;
  }

  void write_coefs() const {
    std::FILE *f = std::fopen((outdir_ + "/coefs.txt").c_str(), "w");
    if (!f) return;
    std::fprintf(f, "# block bank term re im (S18, 16 fractional bits)\n");
    for (const BlockResult &r : results_) {
      for (size_t t = 0; t < r.coefs.size(); ++t) {
        std::fprintf(f, "%d %d %zu %d %d\n", r.block, r.bank, t, r.coefs[t][0], r.coefs[t][1]);
      }
    }
    std::fclose(f);
  }

  // DELAY SWEEP, single-block captures on a linear observation path
  int run_sweep() {
    const auto t0 = std::chrono::steady_clock::now();
    predict_ = true;
    if (!setup()) return 1;
    dut_.idle(4096);
    std::FILE *table = std::fopen((outdir_ + "/sweep.txt").c_str(), "w");
    std::fprintf(table, "# delay estimate error coarse_lag clocks\n");
    int failed = 0, measured = 0;
    double worst = 0.0;
    std::printf("%s: delay sweep, %zu points, tolerance %.5f sample\n", case_.name.c_str(), case_.sweep.size(),
                case_.sweep_tolerance);
    std::printf("     delay    estimate      error  lag   clocks\n");
    int point = 0;
    for (double d : case_.sweep) {
      if (adapt_missing_) break;
      ++point;
      obs_.set_delay(d);
      const uint64_t begin = dut_.edges();
      const uint64_t count = dut_.read64(TMO_REG_COUNT_LO, TMO_REG_COUNT_HI);
      const uint64_t start = count + kSweepLead;
      dut_.write_adp(TMO_ADP_REG_CAP_START_LO, uint32_t(start));
      dut_.write_adp(TMO_ADP_REG_CAP_START_HI, uint32_t(start >> 32));
      if (dut_.write_adp(TMO_ADP_REG_CTRL, kAdpEnable) != TMO_RESP_OKAY)
        dut_.error("the engine start was refused");
      bool aligned = false;
      while (dut_.edges() - begin < case_.clock_limit) {
        dut_.idle(kSweepPollClocks);
        const uint32_t st = dut_.read_adp(TMO_ADP_REG_STATUS);
        const uint32_t state = st & kAdpStateMask;
        if (!(st & kAdpBusy) || (state >= kAdpStatePrepass && state <= kAdpStatePush)) {
          aligned = true;
          break;
        }
      }
      const uint32_t status = dut_.read(TMO_REG_STATUS);
      const uint32_t reason = (dut_.read_adp(TMO_ADP_REG_STATUS) >> kAdpRejLsb) & 0xFu;
      BlockResult r;
      read_results(r);
      if (dut_.read_adp(TMO_ADP_REG_STATUS) & kAdpBusy) {
        dut_.write_adp(TMO_ADP_REG_CTRL, 0);
        for (int k = 0; k < 100 && (dut_.read_adp(TMO_ADP_REG_STATUS) & kAdpBusy); ++k) dut_.idle(16);
      }
      dut_.write(TMO_REG_STATUS, kAdpEvents);
      // Only a capture error or a rejection up to the gain pass spoils the delay.
      const bool rejected = (status & TMO_ST_MASK(TMO_ST_CAP_ERROR)) ||
                            ((status & TMO_ST_MASK(TMO_ST_BLK_REJECTED)) && reason != 0 && reason < 12);
      const Prediction p = predict(start, 0, true);
      if (p.valid) {
        compare_alignment(point, r, p);
        ++blocks_predicted_;
      }
      const double est = r.delay_samples();
      const double err = est - d;
      const bool ok = aligned && !rejected && std::fabs(err) < case_.sweep_tolerance;
      ++measured;
      if (!ok) ++failed;
      worst = std::max(worst, std::fabs(err));
      std::printf("  %8.3f  %10.5f  %+9.5f  %3lld  %7llu%s%s\n", d, est, err, (long long)r.lag,
                  (unsigned long long)(dut_.edges() - begin), rejected ? "  rejected" : "", ok ? "" : "  FAIL");
      std::fprintf(table, "%.6f %.6f %.6f %lld %llu\n", d, est, err, (long long)r.lag,
                   (unsigned long long)(dut_.edges() - begin));
    }
    std::fclose(table);
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
    const bool ok = !adapt_missing_ && failed == 0 && measured == int(case_.sweep.size()) && dut_.errors() == 0 &&
                    dut_errors_ == 0 && blocks_predicted_ == measured;
    std::printf("%s: %d alignments checked against the model's block arithmetic, %ld differences; %ld lockstep "
                "mismatches; %ld other errors\n",
                case_.name.c_str(), blocks_predicted_, block_mismatches_, dut_.model_mismatches(),
                dut_.errors() - dut_.model_mismatches());
    std::printf("%s: DUT %s, %d of %d delays within %.5f sample, worst error %.5f, %llu clocks, %.1f s: %s\n",
                case_.name.c_str(), dut_.name(), measured - failed, int(case_.sweep.size()), case_.sweep_tolerance,
                worst, (unsigned long long)dut_.edges(), seconds, ok ? "PASS" : "FAIL");
    return ok ? 0 : 1;
  }

  struct InFlight {
    uint64_t data;
    uint64_t edge;
  };

  LoopCase case_;
  const std::vector<int16_t> &iq_;
  Dut &dut_;
  std::string outdir_;
  std::unique_ptr<tmo::Amplifier> pa_;
  std::unique_ptr<tmo::Amplifier> pa0_;  // same amplifier on the zero-coefficient output
  tmo::ObsPath obs_;
  double drift_span_ = 1.0;
  uint64_t obs_step_slot_ = 0;
  bool obs_stepped_ = false;
  int terms_ = 0;
  bool adapt_missing_ = false;
  bool streaming_ = false;
  bool predict_ = false;
  bool causal_reported_ = false;
  long prediction_errors_ = 0;
  uint64_t beats_ = 0;
  uint64_t first_edge_ = 0;
  uint64_t out_samples_ = 0;
  uint64_t obs_next_ = 0;
  std::deque<InFlight> in_flight_;
  std::vector<cplx> rec_x_;
  std::vector<cplx> rec_y_;
  std::vector<cplx> rec_y0_;
  std::vector<uint32_t> obs_ring_;  // observation words by slot
  std::vector<Window> windows_;
  long windows_written_ = 0;
  std::vector<BlockResult> results_;
  std::array<tmo::Bank, 2> banks_{};  // bank contents as read after each block
  int blocks_predicted_ = 0;
  int rejections_predicted_ = 0;
  long block_mismatches_ = 0;
  long dut_errors_ = 0;
};

// SELF-TEST of the amplifier and the observation path
int self_test() {
  bool ok = true;
  const tmo::ObsParams obs;
  const double occupied = 200e6 / 983.04e6;
  const double wide = 0.4;
  std::printf("fractional delay, %d taps, Kaiser beta %.1f: worst complex error in dB\n", 2 * obs.half_taps,
              obs.kaiser_beta);
  std::printf("  fraction  |f| <= %.4f  |f| <= %.2f\n", occupied, wide);
  for (double frac : {0.0, 0.001, 0.125, 0.25, 0.5, 0.77, 0.999}) {
    const double e1 = tmo::ObsPath::fd_error_db(frac, occupied, obs.half_taps, obs.kaiser_beta);
    const double e2 = tmo::ObsPath::fd_error_db(frac, wide, obs.half_taps, obs.kaiser_beta);
    std::printf("  %8.3f  %14.1f  %11.1f\n", frac, e1, e2);
    ok &= e1 < -60.0 && e2 < -60.0;
  }

  // at the knee the Rapp curve is 3/p dB down and the AM/PM is half its maximum
  const tmo::AmplifierParams pa;
  tmo::Amplifier amp(pa);
  const cplx knee = amp.memoryless(1.0);
  const double am_db = 20.0 * std::log10(std::abs(knee));
  const double pm_deg = std::arg(knee) * 180.0 / 3.14159265358979323846;
  std::printf("amplifier at the knee: AM/AM %.3f dB (expected %.3f), AM/PM %.2f deg (expected %.2f)\n", am_db,
              -10.0 * std::log10(2.0) / pa.smoothness, pm_deg, pa.ampm_deg / 2.0);
  ok &= std::fabs(am_db + 10.0 * std::log10(2.0) / pa.smoothness) < 1e-9 && std::fabs(pm_deg - pa.ampm_deg / 2.0) < 1e-9;

  // the drive puts an input at the nominal RMS backoff_db below the knee
  const double rms_lsb = std::pow(10.0, pa.level_dbfs / 20.0) * kFullScale;
  const double backoff = -20.0 * std::log10(rms_lsb * amp.drive());
  std::printf("amplifier drive: nominal input %.2f dB below the knee (expected %.2f)\n", backoff, pa.backoff_db);
  ok &= std::fabs(backoff - pa.backoff_db) < 1e-9;

  // the observation path: a tone through a fractional delay, gain and phase, without noise
  tmo::ObsParams p;
  p.delay = 37.375;
  p.snr_db = 300.0;
  p.ref_rms = 1.0;
  tmo::ObsPath path(p);
  const double f = 0.0731;
  double worst = 0.0;
  const double amplitude = std::pow(10.0, (p.level_dbfs + p.gain_db) / 20.0) * kFullScale;
  for (uint64_t m = 0; m < 4096; ++m) path.push(std::polar(1.0, 2.0 * 3.14159265358979323846 * f * double(m)));
  for (uint64_t m = 0; m < 4000; ++m) {
    int16_t i = 0, q = 0;
    path.sample(m, [](uint64_t) { return cplx(0.0); }, &i, &q);
    if (m < 512) continue;
    const cplx expected = amplitude * std::polar(1.0, 2.0 * 3.14159265358979323846 * f * (double(m) - p.delay) +
                                                          p.phase_deg * 3.14159265358979323846 / 180.0);
    worst = std::max(worst, std::abs(cplx(i, q) - expected));
  }
  std::printf("observation of a tone at %.4f fs, delay %.3f: worst error %.2f LSB (rounding allows 0.71)\n", f,
              p.delay, worst);
  ok &= worst < 0.75;
  std::printf("self-test: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}

}  // namespace

int main(int argc, char **argv) {
  std::string case_path, input_path, out_dir = ".", dut_name = "rtl";
  int blocks = -1;
  bool lockstep = true;
  std::string arm_name, timing_path;
  for (int k = 1; k < argc; ++k) {
    const std::string a = argv[k];
    if (a == "--case" && k + 1 < argc) {
      case_path = argv[++k];
    } else if (a == "--input" && k + 1 < argc) {
      input_path = argv[++k];
    } else if (a == "--outdir" && k + 1 < argc) {
      out_dir = argv[++k];
    } else if (a == "--dut" && k + 1 < argc) {
      dut_name = argv[++k];
    } else if (a == "--blocks" && k + 1 < argc) {
      blocks = std::atoi(argv[++k]);
    } else if (a == "--arm-signal" && k + 1 < argc) {
      arm_name = argv[++k];
    } else if (a == "--timing" && k + 1 < argc) {
      timing_path = argv[++k];
    } else if (a == "--no-lockstep") {
      lockstep = false;
    } else if (a == "--self-test") {
      return self_test();
    }
  }
  LoopCase c;
  if (case_path.empty() || !read_case(case_path, c)) {
    std::fprintf(stderr,
                 "usage: %s --case FILE --input FILE.s16 [--dut rtl|model] [--outdir DIR] [--blocks N] "
                 "[--timing FILE] [--no-lockstep] [--arm-signal NAME] | --self-test\n",
                 argv[0]);
    return 2;
  }
  c.name = case_path.substr(case_path.find_last_of('/') + 1);
  c.name = c.name.substr(0, c.name.find('.'));
  c.case_blocks = c.blocks;
  if (blocks >= 0) c.blocks = blocks;
  const std::vector<int16_t> iq = read_s16(input_path);
  if (iq.size() < 4) {
    std::fprintf(stderr, "%s: no samples in %s\n", c.name.c_str(), input_path.c_str());
    return 2;
  }

  // The design writes its timing to the file, and the model alone runs on it.
  std::unique_ptr<Dut> dut;
  if (dut_name == "model") {
    ModelDut *model = new ModelDut(c.cross);
    dut.reset(model);
    if (!timing_path.empty() && !model->load_timing(timing_path)) {
      std::fprintf(stderr, "%s: no timing trace in %s\n", c.name.c_str(), timing_path.c_str());
      return 2;
    }
#ifdef TMO_LOOP_RTL
  } else if (dut_name == "rtl") {
    RtlDut *rtl = new RtlDut(c.cross, lockstep, arm_name);
    dut.reset(rtl);
    if (!timing_path.empty() && !rtl->open_timing(timing_path)) {
      std::fprintf(stderr, "%s: cannot write %s\n", c.name.c_str(), timing_path.c_str());
      return 2;
    }
#endif
  } else {
    std::fprintf(stderr, "%s: DUT '%s' is not in this build\n", c.name.c_str(), dut_name.c_str());
    return 2;
  }
  (void)lockstep;
  (void)arm_name;
  Loop loop(c, iq, *dut, out_dir);
  return loop.run();
}
