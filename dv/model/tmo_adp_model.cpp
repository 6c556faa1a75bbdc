#include "tmo_adp_model.h"

#include <algorithm>

namespace tmo {

namespace {

constexpr uint32_t kCapLeadMin = 64;
constexpr uint32_t kSwapLeadMin = 128;
constexpr uint32_t kLeadMask = 0xFFFFu;
constexpr uint32_t kStepMask = 0x1Fu;

uint32_t sign_extend(int64_t v) { return uint32_t(int32_t(v)); }

}  // namespace

// SETTINGS OF A BLOCK
BlockSettings block_settings(const AdpRegs &r) {
  BlockSettings s;
  s.aln.power_floor = r.power_floor;
  s.aln.peak_frac = r.peak_frac & 0xFFu;
  s.aln.refine = int(r.aln_cfg & 0x3u);
  s.lms.passes = int(r.lms_cfg & 0x7u);
  s.lms.leak = int((r.lms_cfg >> 8) & 0x1Fu);
  for (int k = 0; k < 4; ++k) s.lms.step[k] = int((r.step_lo >> (8 * k)) & kStepMask);
  for (int k = 4; k < kOrdersAll; ++k) s.lms.step[k] = int((r.step_hi >> (8 * (k - 4))) & kStepMask);
  s.err_bound = r.err_bound;
  s.norm_bound = r.norm_bound;
  s.swap_lead = std::max(r.swap_lead & kLeadMask, kSwapLeadMin);
  return s;
}

void compute_block(BlockRecord &rec, bool cross) {
  const BlockSettings &s = rec.settings;
  rec.reason = 0;
  rec.halt = kHaltNone;
  rec.have_candidate = false;

  rec.aln = align(rec.cap, s.aln);
  if (rec.aln.reason != 0) {
    rec.reason = rec.aln.reason;
    return;
  }

  rec.stream = error_stream(rec.cap, rec.aln);
  const std::vector<std::array<Cplx, kTermsMax>> basis = basis_stream(rec.stream.x, rec.cap.shift, cross);
  rec.pre = prepass(rec.stream, basis);
  if (rec.pre.blk_err > s.err_bound) {
    rec.halt = kHaltError;
    return;
  }

  rec.wa = whiten(rec.pre.m, 0, kOrdersAll);
  rec.wc = Whitener{};
  if (cross) rec.wc = whiten(rec.pre.m, 1, kCrossOrders);
  if (rec.wa.reject || rec.wc.reject) {
    rec.reason = kRejWhiten;
    return;
  }

  const Whitened wv = whiten_stream(basis, rec.wa, rec.wc, cross);
  rec.vsat = wv.vsat;
  rec.trace = LmsTrace{};
  rec.a = lms(wv, rec.stream.e0, s.lms, cross ? kTermsMax : kAligned, &rec.trace);
}

// ENGINE
void AdpModel::init(bool cross_en) {
  cross_ = cross_en;
  reset();
}

void AdpModel::reset() {
  edge_no_ = 0;
  regs_ = AdpRegs{};
  rej_.fill(0);
  win_pending_ = false;
  win_start_ = false;
  win_abort_ = false;
  phase_ = kPhIdle;
  due_ = 0;
  arm_kind_ = kArmLead;
  cont_mode_ = false;
  halted_ = false;
  halt_reason_ = kHaltNone;
  rev_pushed_ = false;
  rev_fail_ = false;
  prev_set_ = false;
  last_reason_ = 0;
  vsat_ = false;
  csat_ = false;
  last_reason_ = 0;
  aborted_ = false;
  blocks_ = 0;
  flush_at_ = 0;
  coarse_lag_ = 0;
  delay_ = 0;
  ginv_re_ = 0;
  ginv_im_ = 0;
  pwr_ = 0;
  blk_err_ = 0;
  coef_norm_ = 0;
  last_start_ = 0;
  last_swap_ = 0;
  last_swap_loose_ = false;
  bs_ = BlockSettings{};
  rec_.reset(new BlockRecord);
  cap_.reset();
  write_term_ = 0;
  write_bank_ = 0;
  push_repeat_ = false;
  done_raised_ = false;
  arm_restart_edge_ = 0;
  push_bank_ = 0;
  push_idx_ = 0;
  swap_pending_ = false;
  swap_bank_ = 0;
  swap_idx_ = 0;
  count_hist_.fill(0);
  for (auto &l : lock_hist_) l = {true, false};
  sync_hist_.fill(false);
  sync_busy_hist_.fill(false);
  prev_beat_ = StageBeat{};
  prev_obs_valid_ = false;
  prev_obs_data_ = 0;
  gain_wr_now_ = false;
  events_ = 0;
  ev_edge_ = 0;
  busy_edge_ = 0;
  busy_before_ = false;
  step_error_ = false;
}

int AdpModel::state() const {
  switch (phase_) {
    case kPhIdle:
      return kAdpIdle;
    case kPhHalted:
      return kAdpHalted;
    case kPhArmWait:
      return kAdpArmed;
    case kPhArmed:
      return cap_.running() ? kAdpCapture : kAdpArmed;
    case kPhAlign:
      return kAdpAlign;
    case kPhPrepass:
      return kAdpPrepass;
    case kPhWhiten:
      return kAdpWhiten;
    case kPhLms:
      return kAdpLms;
    case kPhReads:
    case kPhWriteWait:
    case kPhWriting:
      return kAdpWrite;
    case kPhPushWait:
    case kPhPushCheck:
      return kAdpPush;
    case kPhRevertWait:
    case kPhRevertCheck:
      return kAdpRevert;
  }
  return kAdpIdle;
}

uint32_t AdpModel::status() const {
  uint32_t v = uint32_t(state()) & 0xFu;
  v |= uint32_t(busy()) << 4;
  v |= uint32_t(halted_) << 5;
  v |= (uint32_t(halt_reason_) & 0x7u) << 6;
  v |= uint32_t(rev_pushed_) << 9;
  v |= uint32_t(rev_fail_) << 10;
  v |= uint32_t(prev_set_) << 11;
  v |= (uint32_t(last_reason_) & 0xFu) << 12;
  v |= uint32_t(vsat_) << 16;
  v |= uint32_t(csat_) << 17;
  return v;
}

// The engine's clocks between capture and write-back are open, so engine
// state is compared only once it has been idle for a few clocks.
bool AdpModel::status_exact() const {
  return !busy() && edge_no_ - busy_edge_ >= kSlack && edge_no_ - ev_edge_ >= kSlack;
}

bool AdpModel::waits_for_step(Phase p) const {
  return p == kPhArmWait || p == kPhWriteWait || p == kPhPushWait || p == kPhRevertWait;
}

void AdpModel::set_phase(Phase p, uint64_t due) {
  phase_ = p;
  due_ = due;
}

// EDGE
void AdpModel::edge(const AdpEdge &in, Ingress &ingress, const std::array<Bank, 2> &banks,
                    std::vector<CoefWrite> *writes) {
  const uint64_t e = in.edge;
  edge_no_ = e;
  events_ = 0;
  busy_before_ = busy();
  count_hist_[e % kHist] = ingress.count();
  lock_hist_[e % kHist] = ingress.locks();
  sync_hist_[e % kHist] = ingress.events().sync_moved;
  sync_busy_hist_[e % kHist] = ingress.sync_busy();

  // eng_flush acts after any firing at this edge
  if (flush_at_ == e) {
    ingress.flush_engine();
    flush_at_ = 0;
  }
  if (win_pending_) apply_window(e);

  // capture of the previous clock
  if (phase_ == kPhArmed) {
    const Capture::Outcome out = cap_.clock(e - 1, prev_beat_, prev_obs_valid_, prev_obs_data_, gain_wr_now_);
    if (out == Capture::kReject) {
      reject(e, cap_.reason());
    } else if (out == Capture::kDone) {
      BlockRecord &r = *rec_;
      r.serial += 1;
      r.settings = bs_;
      r.cap = cap_.data();
      r.push_idx = 0;
      compute_block(r, cross_);
      uint64_t clocks = kNomCoarse + kNomFine + uint64_t(bs_.aln.refine) * kNomRefine + kNomGain;
      if (r.reason == kRejPower) clocks = kNomPowerCheck;
      if (r.reason == kRejPeak) clocks = kNomCoarse + kNomFine;
      set_phase(kPhAlign, e + clocks);
    }
  }
  prev_beat_ = in.beat;
  prev_obs_valid_ = in.obs_valid;
  prev_obs_data_ = in.obs_data;
  gain_wr_now_ = false;

  // swaps that fire and push verdicts
  const IngressEvents &ev = ingress.events();
  if (busy() && ev.fire && ev.fire_src == kSrcEngine) {
    prev_set_ = true;
    swap_pending_ = false;
  }
  // A count-moving sync makes I stale from the clock that forms it until the
  // capture at I is armed. The engine sees a sync that moves the count at
  // edge e only in the clock after e, so a verdict at the edge of the sync
  // stands, and the sync restarts the push in the clock of the arm pulse.
  if (phase_ == kPhPushCheck) {
    if (ev.engine_verdict) {
      if (ev.engine_ok) {
        swap_pending_ = true;
        swap_bank_ = push_bank_;
        swap_idx_ = push_idx_;
        if (!done_raised_) raise(kEvDone);
        done_raised_ = true;
        arm_kind_ = kArmSwap;
        set_phase(kPhArmWait, e + kNomArm);
      } else {
        halt(kHaltPush);
      }
    } else if (ev.sync_moved) {
      restart_push(e + 2);
    }
  } else if (phase_ == kPhArmWait && arm_kind_ == kArmSwap && moved_at(e, 1)) {
    arm_restart_edge_ = e;
    restart_push(e + 1);
  } else if (phase_ == kPhRevertCheck) {
    if (ev.push_restarted && ingress.push_busy() && ingress.check().entry.src == kSrcRevert) {
      last_swap_ = ingress.check().entry.idx;
      last_swap_loose_ = true;
      rec_->push_idx = last_swap_;
    }
    if (ev.engine_verdict) {
      if (!ev.engine_ok) rev_fail_ = true;
      if (aborted_) {
        end_run();
      } else {
        halt(kHaltError);
      }
    }
  }

  // coefficient writes, one a clock
  if (phase_ == kPhWriting) write_term(e, writes);

  run(e, ingress, banks, writes, false);
  if (busy() != busy_before_) busy_edge_ = e;
}

int AdpModel::step(int which, Ingress &ingress, const std::array<Bank, 2> &banks, std::vector<CoefWrite> *writes) {
  const uint64_t e = edge_no_;
  const bool was_busy = busy();
  run(e, ingress, banks, writes, true);
  bool ok = false;
  if (which == kStepArm && phase_ == kPhArmWait) {
    arm(e);
    ok = true;
  } else if (which == kStepWrite && phase_ == kPhWriteWait) {
    start_writes(e, writes);
    ok = true;
  } else if (which == kStepPush && phase_ == kPhPushWait) {
    push(e, ingress, false);
    ok = true;
  } else if (which == kStepPush && phase_ == kPhRevertWait) {
    push(e, ingress, true);
    ok = true;
  } else if (which == kStepArm && phase_ == kPhPushWait && arm_restart_edge_ == e && e != 0) {
    // An arm pulse in the clock of the sync pulse is withdrawn by the restart.
    ok = true;
  }
  if (busy() != was_busy) busy_edge_ = e;
  if (!ok) step_error_ = true;
  return ok ? 0 : -1;
}

// Phases whose end the specification leaves open run on nominal clock counts,
// or all at once (ff) when a step of the design shows they are over.
void AdpModel::run(uint64_t e, Ingress &ingress, const std::array<Bank, 2> &banks, std::vector<CoefWrite> *writes,
                   bool ff) {
  for (int guard = 0; guard < 32; ++guard) {
    if (follow_ && waits_for_step(phase_)) return;
    const bool due = ff || due_ <= e;
    BlockRecord &r = *rec_;
    switch (phase_) {
      case kPhArmWait:
        if (!due) return;
        arm(e);
        break;
      case kPhAlign:
        if (!due) return;
        if (r.aln.have_power) pwr_ = r.aln.pwr;
        if (r.aln.have_lag) coarse_lag_ = r.aln.lag;
        if (r.aln.have_delay) delay_ = int32_t(r.aln.delay);
        if (r.aln.have_gain) {
          ginv_re_ = int32_t(r.aln.ginv_re);
          ginv_im_ = int32_t(r.aln.ginv_im);
        }
        if (r.aln.reason != 0) {
          reject(e, r.aln.reason);
        } else {
          set_phase(kPhPrepass, e + kNomPrepass);
        }
        break;
      case kPhPrepass:
        if (!due) return;
        blk_err_ = r.pre.blk_err;
        if (r.halt == kHaltError) {
          if (cont_mode_ && prev_set_) {
            set_phase(kPhRevertWait, e + kNomPush);
          } else {
            halt(kHaltError);
          }
        } else {
          set_phase(kPhWhiten, e + kNomWhiten);
        }
        break;
      case kPhWhiten:
        if (!due) return;
        if (r.reason == kRejWhiten) {
          reject(e, kRejWhiten);
        } else {
          set_phase(kPhLms, e + uint64_t(passes_of(bs_.lms)) * kNomPass);
        }
        break;
      case kPhLms:
        if (!due) return;
        if (r.vsat > 0) vsat_ = true;
        set_phase(kPhReads, e + kNomReads);
        break;
      case kPhReads: {
        if (!due) return;
        const int nterms = cross_ ? kTermsMax : kAligned;
        r.cand = candidate(r.a, r.wa, r.wc, banks[r.cap.bank], leak_of(bs_.lms), nterms);
        r.have_candidate = true;
        coef_norm_ = r.cand.norm;
        if (r.cand.csat) csat_ = true;
        if (r.cand.norm > bs_.norm_bound) {
          r.halt = kHaltNorm;
          halt(kHaltNorm);
        } else {
          set_phase(kPhWriteWait, e);
        }
        break;
      }
      case kPhWriteWait:
        if (!due) return;
        start_writes(e, writes);
        break;
      case kPhPushWait:
        if (!due) return;
        if (sync_busy_at(e, 1)) {
          due_ = e + 1;
          return;
        }
        push(e, ingress, false);
        break;
      case kPhRevertWait:
        if (!due) return;
        push(e, ingress, true);
        break;
      default:
        return;
    }
  }
}

// ARM
void AdpModel::arm(uint64_t e) {
  bs_ = block_settings(regs_);
  uint64_t start = 0;
  switch (arm_kind_) {
    case kArmStart:
      start = regs_.cap_start;
      break;
    case kArmLead:
      start = (e >= 3 ? count_at(e - 3) : 0) + std::max(regs_.cap_lead & kLeadMask, kCapLeadMin);
      break;
    case kArmSwap:
      start = swap_idx_;
      break;
  }
  last_start_ = start;
  if (!cap_.arm(start, e >= 1 ? count_at(e - 1) : 0)) {
    raise(kEvCapError);
    end_run();
    return;
  }
  set_phase(kPhArmed, 0);
}

// OUTCOMES
void AdpModel::reject(uint64_t e, int reason) {
  if (rej_[reason - 1] != 0xFFFFFFFFu) ++rej_[reason - 1];
  last_reason_ = reason;
  raise(kEvRejected);
  cap_.disarm();
  if (!cont_mode_) {
    end_run();
    return;
  }
  if (swap_pending_) {
    push_repeat_ = true;
    push_bank_ = swap_bank_;
    set_phase(kPhPushWait, e + kNomPush);
    return;
  }
  arm_kind_ = kArmLead;
  set_phase(kPhArmWait, e + kNomRearm);
}

void AdpModel::halt(int reason) {
  halted_ = true;
  halt_reason_ = reason;
  raise(kEvHalted);
  cap_.disarm();
  set_phase(kPhHalted, 0);
}

void AdpModel::end_run() {
  cap_.disarm();
  set_phase(kPhIdle, 0);
}

// WRITE-BACK
void AdpModel::start_writes(uint64_t e, std::vector<CoefWrite> *writes) {
  write_bank_ = 1 - rec_->cap.bank;
  if (locked_at(e - 2, write_bank_) || locked_at(e - 1, write_bank_)) {
    halt(kHaltLock);
    return;
  }
  write_term_ = 0;
  set_phase(kPhWriting, 0);
  write_term(e, writes);
}

// Term t is written at edge e, from eng_cf_we in the clock that edge ends.
void AdpModel::write_term(uint64_t e, std::vector<CoefWrite> *writes) {
  if (write_term_ > 0 && locked_at(e - 1, write_bank_)) {
    halt(kHaltLock);
    return;
  }
  const Coef &c = rec_->cand.cand[write_term_];
  if (writes) writes->push_back(CoefWrite{write_bank_, write_term_, c.c, c.d});
  ++write_term_;
  const int nterms = cross_ ? kTermsMax : kAligned;
  if (write_term_ < nterms) return;

  if (blocks_ != 0xFFFFFFFFu) ++blocks_;
  if (!cont_mode_) {
    raise(kEvDone);
    end_run();
    return;
  }
  push_repeat_ = false;
  done_raised_ = false;
  push_bank_ = write_bank_;
  set_phase(kPhPushWait, e + kNomPush);
}

// PUSH
// The request is accepted at edge e. A revert takes its index from tmo_in.
void AdpModel::push(uint64_t e, Ingress &ingress, bool revert) {
  last_swap_loose_ = false;
  if (revert) {
    ingress.engine_push(1 - rec_->cap.bank, 0, true);
    if (ingress.push_busy() && ingress.check().entry.src == kSrcRevert) last_swap_ = ingress.check().entry.idx;
    rec_->push_idx = last_swap_;
    rev_pushed_ = true;
    set_phase(kPhRevertCheck, 0);
    return;
  }

  // A sync pulse before the request clock should have held the request
  // back, and a repeated push waits until in_sync_busy is low.
  const bool early = moved_at(e, 3) || moved_at(e, 2);
  const bool sync_wait = push_repeat_ && sync_busy_at(e, 2) && sync_busy_at(e, 1);
  if (early || sync_wait || flush_at_ > e) step_error_ = true;
  if (flush_at_ > e) {
    ingress.flush_engine();
    flush_at_ = 0;
  }

  // I from the count two clocks before the request
  const uint64_t idx = (e >= 3 ? count_at(e - 3) : 0) + bs_.swap_lead;
  ingress.engine_push(push_bank_, idx, false);
  push_idx_ = idx;
  last_swap_ = idx;
  rec_->push_idx = idx;
  set_phase(kPhPushCheck, 0);
  if (early || moved_at(e, 1)) {
    restart_push(e + 1);
  } else if (ingress.events().sync_moved) {
    restart_push(e + 2);
  }
}

// The engine drops its request, flushes its entry and pushes the same swap
// again at a fresh I once in_sync_busy is low. Nothing is counted.
void AdpModel::restart_push(uint64_t flush_edge) {
  flush_at_ = flush_edge;
  swap_pending_ = false;
  push_repeat_ = true;
  set_phase(kPhPushWait, flush_edge);
}

// WINDOW
int AdpModel::window_write(uint32_t offset, uint32_t data, const Ingress &ingress) {
  offset &= 0xFCu;
  win_pending_ = true;
  win_offset_ = offset;
  win_data_ = data;
  win_start_ = false;
  win_abort_ = false;
  if (offset != kAdpCtrl) return kRespOkayAdp;
  const bool enable = (data & 1u) != 0;
  if (!busy() && enable) {
    if (ingress.entries() != 0 || ingress.push_busy() || ingress.draining()) {
      win_pending_ = true;
      win_offset_ = 0xFFu;  // refused: nothing changes but the event
      return kRespSlverrAdp;
    }
    win_start_ = true;
  } else if (busy() && !enable) {
    win_abort_ = true;
  }
  return kRespOkayAdp;
}

void AdpModel::apply_window(uint64_t e) {
  win_pending_ = false;
  const uint32_t d = win_data_;
  switch (win_offset_) {
    case 0xFFu:
      raise(kEvRefused);
      break;
    case kAdpCtrl:
      regs_.cont = (d >> 1) & 1u;
      if (win_start_) {
        start_run(e);
      } else if (win_abort_) {
        if (phase_ == kPhRevertCheck) {
          aborted_ = true;
        } else {
          end_run();
        }
        flush_at_ = e + 1;
      }
      break;
    case kAdpCapStartLo:
      regs_.cap_start = (regs_.cap_start & ~0xFFFFFFFFull) | d;
      break;
    case kAdpCapStartHi:
      regs_.cap_start = (regs_.cap_start & 0xFFFFFFFFull) | (uint64_t(d) << 32);
      break;
    case kAdpCapLead:
      regs_.cap_lead = d & kLeadMask;
      break;
    case kAdpSwapLead:
      regs_.swap_lead = d & kLeadMask;
      break;
    case kAdpPowerFloor:
      regs_.power_floor = d;
      break;
    case kAdpPeakFrac:
      regs_.peak_frac = d & 0xFFu;
      break;
    case kAdpAlnCfg:
      regs_.aln_cfg = d & 0x3u;
      break;
    case kAdpLmsCfg:
      regs_.lms_cfg = d & 0x1F07u;
      break;
    case kAdpStepLo:
      regs_.step_lo = d & 0x1F1F1F1Fu;
      break;
    case kAdpStepHi:
      regs_.step_hi = d & 0x001F1F1Fu;
      break;
    case kAdpErrBound:
      regs_.err_bound = d;
      break;
    case kAdpNormBound:
      regs_.norm_bound = d;
      break;
    default:
      if (win_offset_ >= kAdpRejBase && win_offset_ < kAdpRejBase + 4 * kAdpReasons) {
        rej_[(win_offset_ - kAdpRejBase) / 4] = 0;
      }
      break;
  }
}

void AdpModel::start_run(uint64_t e) {
  cont_mode_ = regs_.cont != 0;
  halted_ = false;
  halt_reason_ = kHaltNone;
  rev_pushed_ = false;
  rev_fail_ = false;
  prev_set_ = false;
  vsat_ = false;
  csat_ = false;
  last_reason_ = 0;
  aborted_ = false;
  blocks_ = 0;
  swap_pending_ = false;
  push_repeat_ = false;
  done_raised_ = false;
  arm_kind_ = cont_mode_ ? kArmLead : kArmStart;
  set_phase(kPhArmWait, e + kNomArm);
}

uint32_t AdpModel::window_read(uint32_t offset, int *exact) const {
  offset &= 0xFCu;
  int ex = 1;
  uint32_t v = 0;
  const bool settled = status_exact();
  switch (offset) {
    case kAdpCtrl:
      v = uint32_t(busy()) | (regs_.cont << 1);
      ex = settled;
      break;
    case kAdpStatus:
      v = status();
      ex = settled;
      break;
    case kAdpCapStartLo:
      v = uint32_t(regs_.cap_start);
      break;
    case kAdpCapStartHi:
      v = uint32_t(regs_.cap_start >> 32);
      break;
    case kAdpCapLead:
      v = regs_.cap_lead;
      break;
    case kAdpSwapLead:
      v = regs_.swap_lead;
      break;
    case kAdpPowerFloor:
      v = regs_.power_floor;
      break;
    case kAdpPeakFrac:
      v = regs_.peak_frac;
      break;
    case kAdpAlnCfg:
      v = regs_.aln_cfg;
      break;
    case kAdpLmsCfg:
      v = regs_.lms_cfg;
      break;
    case kAdpStepLo:
      v = regs_.step_lo;
      break;
    case kAdpStepHi:
      v = regs_.step_hi;
      break;
    case kAdpErrBound:
      v = regs_.err_bound;
      break;
    case kAdpNormBound:
      v = regs_.norm_bound;
      break;
    case kAdpBlocks:
      v = blocks_;
      ex = settled;
      break;
    case kAdpCoarseLag:
      v = sign_extend(coarse_lag_);
      ex = settled;
      break;
    case kAdpDelay:
      v = sign_extend(delay_);
      ex = settled;
      break;
    case kAdpGinvRe:
      v = sign_extend(ginv_re_);
      ex = settled;
      break;
    case kAdpGinvIm:
      v = sign_extend(ginv_im_);
      ex = settled;
      break;
    case kAdpPwr:
      v = pwr_;
      ex = settled;
      break;
    case kAdpBlkErr:
      v = blk_err_;
      ex = settled;
      break;
    case kAdpCoefNorm:
      v = coef_norm_;
      ex = settled;
      break;
    case kAdpLastStartLo:
      v = uint32_t(last_start_);
      ex = settled;
      break;
    case kAdpLastStartHi:
      v = uint32_t(last_start_ >> 32);
      ex = settled;
      break;
    case kAdpLastSwapLo:
      v = uint32_t(last_swap_);
      ex = settled && !last_swap_loose_;
      break;
    case kAdpLastSwapHi:
      v = uint32_t(last_swap_ >> 32);
      ex = settled && !last_swap_loose_;
      break;
    default:
      if (offset >= kAdpRejBase && offset < kAdpRejBase + 4 * kAdpReasons) {
        v = rej_[(offset - kAdpRejBase) / 4];
        ex = settled;
      }
      break;
  }
  if (exact) *exact = ex;
  return v;
}

}  // namespace tmo
