#ifndef TMO_ADP_MODEL_H
#define TMO_ADP_MODEL_H

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "tmo_aln_model.h"
#include "tmo_cap_model.h"
#include "tmo_datapath.h"
#include "tmo_lms_model.h"
#include "tmo_swapq.h"

namespace tmo {

// WINDOW OFFSETS
constexpr uint32_t kAdpCtrl = 0x00;
constexpr uint32_t kAdpStatus = 0x04;
constexpr uint32_t kAdpCapStartLo = 0x08;
constexpr uint32_t kAdpCapStartHi = 0x0C;
constexpr uint32_t kAdpCapLead = 0x10;
constexpr uint32_t kAdpSwapLead = 0x14;
constexpr uint32_t kAdpPowerFloor = 0x18;
constexpr uint32_t kAdpPeakFrac = 0x1C;
constexpr uint32_t kAdpAlnCfg = 0x20;
constexpr uint32_t kAdpLmsCfg = 0x24;
constexpr uint32_t kAdpStepLo = 0x28;
constexpr uint32_t kAdpStepHi = 0x2C;
constexpr uint32_t kAdpErrBound = 0x30;
constexpr uint32_t kAdpNormBound = 0x34;
constexpr uint32_t kAdpBlocks = 0x40;
constexpr uint32_t kAdpCoarseLag = 0x44;
constexpr uint32_t kAdpDelay = 0x48;
constexpr uint32_t kAdpGinvRe = 0x4C;
constexpr uint32_t kAdpGinvIm = 0x50;
constexpr uint32_t kAdpPwr = 0x54;
constexpr uint32_t kAdpBlkErr = 0x58;
constexpr uint32_t kAdpCoefNorm = 0x5C;
constexpr uint32_t kAdpLastStartLo = 0x60;
constexpr uint32_t kAdpLastStartHi = 0x64;
constexpr uint32_t kAdpLastSwapLo = 0x68;
constexpr uint32_t kAdpLastSwapHi = 0x6C;
constexpr uint32_t kAdpRejBase = 0x80;

// ENGINE STATES, as ADP_STATUS shows them
enum AdpState {
  kAdpIdle = 0,
  kAdpArmed = 1,
  kAdpCapture = 2,
  kAdpAlign = 3,
  kAdpPrepass = 4,
  kAdpWhiten = 5,
  kAdpLms = 6,
  kAdpWrite = 7,
  kAdpPush = 8,
  kAdpRevert = 9,
  kAdpHalted = 10,
};

enum AdpHalt { kHaltNone = 0, kHaltError = 1, kHaltNorm = 2, kHaltLock = 3, kHaltPush = 4 };

// adp_events, STATUS bits 8 to 12
enum AdpEvent { kEvDone = 0, kEvRefused = 1, kEvHalted = 2, kEvRejected = 3, kEvCapError = 4 };

// window responses
constexpr int kRespOkayAdp = 0;
constexpr int kRespSlverrAdp = 2;

// Steps whose clock the specification leaves open, for tmo_model_adp_step
enum AdpStep { kStepArm = 0, kStepWrite = 1, kStepPush = 2 };

// Clocks the model spends on each open phase when it runs on its own
constexpr int kNomArm = 1;
constexpr int kNomRearm = 2;
constexpr int kNomPowerCheck = 2087;
constexpr int kNomCoarse = 35479;
constexpr int kNomFine = 2064 + kDivClk;
constexpr int kNomRefine = 20 + 2064 + kDivClk;
constexpr int kNomGain = 2064 + 2 * kDivClk;
constexpr int kNomPrepass = 2 * 3076 + 40 + kDivClk;
constexpr int kNomWhiten = 24 * kDivClk + 800;
constexpr int kNomPass = 24648;
constexpr int kNomReads = 353;
constexpr int kNomPush = 1;

struct AdpRegs {
  uint32_t cont = 0;
  uint64_t cap_start = 0;
  uint32_t cap_lead = 1024;
  uint32_t swap_lead = 1024;
  uint32_t power_floor = 10737;
  uint32_t peak_frac = 64;
  uint32_t aln_cfg = 0x3;
  uint32_t lms_cfg = 0x701;
  uint32_t step_lo = 0x0D0B0B0B;
  uint32_t step_hi = 0x00161310;
  uint32_t err_bound = 0x0019999A;
  uint32_t norm_bound = 0x10000000;
};

// Settings copied when a capture is armed
struct BlockSettings {
  AlnSettings aln;
  LmsSettings lms;
  uint32_t err_bound = 0;
  uint32_t norm_bound = 0;
  uint32_t swap_lead = 0;
};

// Everything the engine worked out for one captured block
struct BlockRecord {
  uint64_t serial = 0;
  BlockSettings settings;
  CapData cap;
  int reason = 0;  // rejection 9 to 12, or 0
  int halt = kHaltNone;
  AlnResult aln;
  Stream stream;
  Prepass pre;
  Whitener wa;
  Whitener wc;
  int vsat = 0;
  LmsTrace trace;
  std::array<Cplx, kTermsMax> a{};
  bool have_candidate = false;
  Candidate cand;
  uint64_t push_idx = 0;
};

struct CoefWrite {
  int bank = 0;
  int term = 0;
  int32_t re = 0;
  int32_t im = 0;
};

// Interface of the engine at one edge
struct AdpEdge {
  uint64_t edge = 0;
  StageBeat beat;  // accepted at this edge
  bool obs_valid = false;
  uint64_t obs_data = 0;
};

BlockSettings block_settings(const AdpRegs &r);
// Alignment, pre-pass, whitening and LMS of a captured block, without the write-back
void compute_block(BlockRecord &rec, bool cross);

class AdpModel {
 public:
  AdpModel() { init(true); }
  void init(bool cross_en);
  void reset();
  void set_follow(bool follow) { follow_ = follow; }
  bool follow() const { return follow_; }

  // After the transmit side of the edge. Engine writes are returned for the caller to apply.
  void edge(const AdpEdge &in, Ingress &ingress, const std::array<Bank, 2> &banks, std::vector<CoefWrite> *writes);
  // The design took an open step at the current edge. Returns 0, or -1 when the model was not at that step.
  int step(int which, Ingress &ingress, const std::array<Bank, 2> &banks, std::vector<CoefWrite> *writes);

  // Window accesses accepted at the current edge
  int window_write(uint32_t offset, uint32_t data, const Ingress &ingress);
  uint32_t window_read(uint32_t offset, int *exact) const;
  void gain_written() { gain_wr_now_ = true; }

  // STATE
  bool busy() const { return state() != kAdpIdle && state() != kAdpHalted; }
  int state() const;
  uint32_t events() const { return events_; }  // raised at this edge
  bool status_exact() const;
  uint32_t status() const;
  const AdpRegs &regs() const { return regs_; }
  uint32_t rejections(int reason) const { return rej_[reason - 1]; }
  const BlockRecord &last_block() const { return *rec_; }
  uint64_t blocks_seen() const { return rec_->serial; }
  uint64_t last_start() const { return last_start_; }
  uint64_t last_swap() const { return last_swap_; }
  bool step_error() const { return step_error_; }

 private:
  enum Phase {
    kPhIdle,
    kPhHalted,
    kPhArmWait,
    kPhArmed,
    kPhAlign,
    kPhPrepass,
    kPhWhiten,
    kPhLms,
    kPhReads,
    kPhWriteWait,
    kPhWriting,
    kPhPushWait,
    kPhPushCheck,
    kPhRevertWait,
    kPhRevertCheck,
  };
  enum ArmKind { kArmStart, kArmLead, kArmSwap };

  void run(uint64_t e, Ingress &ingress, const std::array<Bank, 2> &banks, std::vector<CoefWrite> *writes, bool ff);
  bool waits_for_step(Phase p) const;
  void apply_window(uint64_t e);
  void start_run(uint64_t e);
  void arm(uint64_t e);
  void reject(uint64_t e, int reason);
  void halt(int reason);
  void end_run();
  void start_writes(uint64_t e, std::vector<CoefWrite> *writes);
  void write_term(uint64_t e, std::vector<CoefWrite> *writes);
  void push(uint64_t e, Ingress &ingress, bool revert);
  void restart_push(uint64_t flush_edge);
  void set_phase(Phase p, uint64_t due);
  void raise(int ev) { events_ |= 1u << ev; ev_edge_ = edge_no_; }
  uint64_t count_at(uint64_t e) const { return count_hist_[e % kHist]; }
  bool locked_at(uint64_t e, int bank) const { return lock_hist_[e % kHist][bank]; }
  // a sync moved the count at edge e - back
  bool moved_at(uint64_t e, uint64_t back) const { return e >= back && sync_hist_[(e - back) % kHist]; }
  bool sync_busy_at(uint64_t e, uint64_t back) const { return e >= back && sync_busy_hist_[(e - back) % kHist]; }

  static constexpr int kHist = 8;
  static constexpr uint64_t kSlack = 4;

  bool cross_ = true;
  bool follow_ = false;
  uint64_t edge_no_ = 0;
  AdpRegs regs_;
  std::array<uint32_t, kAdpReasons> rej_{};

  // window write accepted at the previous edge
  bool win_pending_ = false;
  uint32_t win_offset_ = 0;
  uint32_t win_data_ = 0;
  bool win_start_ = false;
  bool win_abort_ = false;

  // engine state
  Phase phase_ = kPhIdle;
  uint64_t due_ = 0;
  ArmKind arm_kind_ = kArmLead;
  bool cont_mode_ = false;
  bool halted_ = false;
  int halt_reason_ = kHaltNone;
  bool rev_pushed_ = false;
  bool rev_fail_ = false;
  bool prev_set_ = false;
  int last_reason_ = 0;
  bool vsat_ = false;
  bool csat_ = false;
  bool aborted_ = false;
  uint32_t blocks_ = 0;
  uint64_t flush_at_ = 0;

  // result registers
  int32_t coarse_lag_ = 0;
  int32_t delay_ = 0;
  int32_t ginv_re_ = 0;
  int32_t ginv_im_ = 0;
  uint32_t pwr_ = 0;
  uint32_t blk_err_ = 0;
  uint32_t coef_norm_ = 0;
  uint64_t last_start_ = 0;
  uint64_t last_swap_ = 0;
  bool last_swap_loose_ = false;  // a revert index moved by a sync in its check

  // block in flight
  BlockSettings bs_;
  std::unique_ptr<BlockRecord> rec_;
  Capture cap_;
  int write_term_ = 0;
  int write_bank_ = 0;
  bool push_repeat_ = false;  // the same swap again, after in_sync_busy is low
  bool done_raised_ = false;  // ADP_DONE of this candidate
  uint64_t arm_restart_edge_ = 0;
  int push_bank_ = 0;
  uint64_t push_idx_ = 0;
  bool swap_pending_ = false;
  int swap_bank_ = 0;
  uint64_t swap_idx_ = 0;

  // clock history and the capture's view of the previous clock
  std::array<uint64_t, kHist> count_hist_{};
  std::array<std::array<bool, 2>, kHist> lock_hist_{};
  std::array<bool, kHist> sync_hist_{};
  std::array<bool, kHist> sync_busy_hist_{};
  StageBeat prev_beat_;
  bool prev_obs_valid_ = false;
  uint64_t prev_obs_data_ = 0;
  bool gain_wr_now_ = false;  // csr_gain_wr in the current clock

  // events and read stability
  uint32_t events_ = 0;
  uint64_t ev_edge_ = 0;
  uint64_t busy_edge_ = 0;  // last edge at which busy changed
  bool busy_before_ = false;
  bool step_error_ = false;
};

}  // namespace tmo

#endif
