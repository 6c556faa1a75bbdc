// Adaptation engine: window registers, sequencer, arithmetic and write-back.
module tmo_lms #(
    parameter integer CROSS_EN = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    // window
    input  wire        csr_adp_wr,
    input  wire        csr_adp_rd,
    input  wire [ 7:0] csr_adp_addr,
    input  wire [31:0] csr_adp_wdata,
    output wire        adp_ack,
    output wire [31:0] adp_rdata,
    output wire        adp_err,
    output wire        adp_busy,
    output wire [ 4:0] adp_events,
    // queue and banks
    input  wire [63:0] in_count,
    input  wire [ 1:0] in_bank_lock,
    input  wire        in_draining,
    input  wire [ 2:0] in_swq_count,
    input  wire        in_push_busy,
    input  wire        in_sync_busy,
    input  wire        in_ev_fire,
    input  wire [ 1:0] in_ev_fire_src,
    input  wire        in_ev_sync_moved,
    input  wire        in_eng_push_done,
    input  wire        in_eng_push_ok,
    output wire        eng_push_req,
    output wire        eng_push_bank,
    output wire [63:0] eng_push_idx,
    output wire        eng_push_revert,
    output wire        eng_flush,
    output wire        eng_cf_we,
    output wire        eng_cf_bank,
    output wire [ 5:0] eng_cf_addr,
    output wire [17:0] eng_cf_re,
    output wire [17:0] eng_cf_im,
    output wire        eng_cf_rd_req,
    output wire        eng_cf_rd_bank,
    output wire [ 5:0] eng_cf_rd_addr,
    input  wire        cnv_eng_rd_valid,
    input  wire [35:0] cnv_eng_rd_data,
    // capture
    output wire        lms_cap_arm,
    output wire [63:0] lms_cap_start,
    output wire        lms_cap_disarm,
    input  wire        cap_armed,
    input  wire        cap_running,
    input  wire        cap_done,
    input  wire        cap_reject,
    input  wire [ 3:0] cap_reason,
    input  wire        cap_error,
    input  wire        cap_bank,
    input  wire [23:0] cap_shift,
    // alignment
    output wire        lms_aln_start,
    output wire        lms_aln_abort,
    output wire [31:0] lms_power_floor,
    output wire [ 7:0] lms_peak_frac,
    output wire [ 1:0] lms_refine,
    input  wire        aln_done,
    input  wire        aln_reject,
    input  wire [ 3:0] aln_reason,
    input  wire [ 9:0] aln_lag,
    input  wire [21:0] aln_delay,
    input  wire [23:0] aln_ginv_re,
    input  wire [23:0] aln_ginv_im,
    input  wire [31:0] aln_pwr,
    // error stream
    output wire        lms_str_start,
    output wire        lms_str_ready,
    input  wire        aln_str_valid,
    input  wire [31:0] aln_str_x,
    input  wire [39:0] aln_str_e0,
    input  wire        aln_str_last,
    // divider
    output wire        lms_div_start,
    output wire [95:0] lms_div_num,
    output wire [47:0] lms_div_den,
    input  wire        div_done,
    input  wire [47:0] div_quo,
    input  wire        div_sat
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  // WINDOW CONTROL
  wire        reg_start;
  wire        reg_start_cont;
  wire        reg_abort;
  wire        reg_ev_refused;
  wire [63:0] reg_cap_start;
  wire [15:0] reg_cap_lead;

  // BLOCK SETTINGS
  wire [ 2:0] blk_passes;
  wire [ 4:0] blk_leak;
  wire [34:0] blk_step;
  wire [15:0] blk_swap_lead;
  wire [31:0] blk_err_bound;
  wire [31:0] blk_norm_bound;

  // SEQUENCER
  wire        seq_blk_bank;
  wire [23:0] seq_blk_shift;
  wire        seq_busy;
  wire [ 3:0] seq_state;
  wire [ 2:0] seq_halt_reason;
  wire        seq_reverted;
  wire        seq_rev_fail;
  wire        seq_prev;
  wire [ 3:0] seq_last_rej;
  wire        seq_vsat;
  wire        seq_csat;
  wire        seq_arm;
  wire [63:0] seq_arm_idx;
  wire        seq_upd_pwr;
  wire        seq_upd_lag;
  wire        seq_upd_delay;
  wire        seq_upd_ginv;
  wire        seq_upd_blk_err;
  wire        seq_upd_blocks;
  wire        seq_upd_swap;
  wire [63:0] seq_swap_idx;
  wire        seq_rej;
  wire [ 3:0] seq_rej_reason;
  wire        seq_ev_done;
  wire        seq_ev_halted;
  wire        seq_ev_rejected;
  wire        seq_ev_cap_error;

  // ARITHMETIC
  wire        lms_abort;
  wire        lms_pre_start;
  wire        core_pre_done;
  wire [42:0] core_px;
  wire [50:0] core_pe;
  wire [31:0] core_blk_err;
  wire        lms_whiten_start;
  wire        core_whiten_done;
  wire        core_whiten_reject;
  wire        lms_run_start;
  wire        core_run_done;
  wire        lms_dc_start;
  wire        core_dc_valid;
  wire [ 5:0] core_dc_term;
  wire [56:0] core_dc_re;
  wire [56:0] core_dc_im;
  wire        core_dc_last;
  wire        core_vsat;

  // WRITE-BACK
  wire        wb_start;
  wire        wb_abort;
  wire        wb_done;
  wire        wb_halt_norm;
  wire        wb_halt_lock;
  wire        wb_csat;
  wire        wb_norm_valid;
  wire [31:0] wb_norm;

  tmo_lms_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_adp_wr     (csr_adp_wr),
      .csr_adp_rd     (csr_adp_rd),
      .csr_adp_addr   (csr_adp_addr),
      .csr_adp_wdata  (csr_adp_wdata),
      .adp_ack        (adp_ack),
      .adp_rdata      (adp_rdata),
      .adp_err        (adp_err),
      .in_swq_count   (in_swq_count),
      .in_push_busy   (in_push_busy),
      .in_draining    (in_draining),
      .reg_start      (reg_start),
      .reg_start_cont (reg_start_cont),
      .reg_abort      (reg_abort),
      .reg_ev_refused (reg_ev_refused),
      .reg_cap_start  (reg_cap_start),
      .reg_cap_lead   (reg_cap_lead),
      .seq_arm        (seq_arm),
      .seq_arm_idx    (seq_arm_idx),
      .blk_power_floor(lms_power_floor),
      .blk_peak_frac  (lms_peak_frac),
      .blk_refine     (lms_refine),
      .blk_passes     (blk_passes),
      .blk_leak       (blk_leak),
      .blk_step       (blk_step),
      .blk_swap_lead  (blk_swap_lead),
      .blk_err_bound  (blk_err_bound),
      .blk_norm_bound (blk_norm_bound),
      .seq_busy       (seq_busy),
      .seq_state      (seq_state),
      .seq_halt_reason(seq_halt_reason),
      .seq_reverted   (seq_reverted),
      .seq_rev_fail   (seq_rev_fail),
      .seq_prev       (seq_prev),
      .seq_last_rej   (seq_last_rej),
      .seq_vsat       (seq_vsat),
      .seq_csat       (seq_csat),
      .seq_upd_pwr    (seq_upd_pwr),
      .seq_upd_lag    (seq_upd_lag),
      .seq_upd_delay  (seq_upd_delay),
      .seq_upd_ginv   (seq_upd_ginv),
      .aln_pwr        (aln_pwr),
      .aln_lag        (aln_lag),
      .aln_delay      (aln_delay),
      .aln_ginv_re    (aln_ginv_re),
      .aln_ginv_im    (aln_ginv_im),
      .seq_upd_blk_err(seq_upd_blk_err),
      .core_blk_err   (core_blk_err),
      .wb_norm_valid  (wb_norm_valid),
      .wb_norm        (wb_norm),
      .seq_upd_blocks (seq_upd_blocks),
      .seq_upd_swap   (seq_upd_swap),
      .seq_swap_idx   (seq_swap_idx),
      .seq_rej        (seq_rej),
      .seq_rej_reason (seq_rej_reason)
  );

  tmo_lms_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_start         (reg_start),
      .reg_start_cont    (reg_start_cont),
      .reg_abort         (reg_abort),
      .reg_cap_start     (reg_cap_start),
      .reg_cap_lead      (reg_cap_lead),
      .blk_swap_lead     (blk_swap_lead),
      .blk_err_bound     (blk_err_bound),
      .in_count          (in_count),
      .in_sync_busy      (in_sync_busy),
      .in_ev_fire        (in_ev_fire),
      .in_ev_fire_src    (in_ev_fire_src),
      .in_ev_sync_moved  (in_ev_sync_moved),
      .in_eng_push_done  (in_eng_push_done),
      .in_eng_push_ok    (in_eng_push_ok),
      .eng_push_req      (eng_push_req),
      .eng_push_bank     (eng_push_bank),
      .eng_push_idx      (eng_push_idx),
      .eng_push_revert   (eng_push_revert),
      .eng_flush         (eng_flush),
      .lms_cap_arm       (lms_cap_arm),
      .lms_cap_start     (lms_cap_start),
      .lms_cap_disarm    (lms_cap_disarm),
      .cap_running       (cap_running),
      .cap_done          (cap_done),
      .cap_reject        (cap_reject),
      .cap_reason        (cap_reason),
      .cap_error         (cap_error),
      .cap_bank          (cap_bank),
      .cap_shift         (cap_shift),
      .lms_aln_start     (lms_aln_start),
      .lms_aln_abort     (lms_aln_abort),
      .aln_done          (aln_done),
      .aln_reject        (aln_reject),
      .aln_reason        (aln_reason),
      .lms_pre_start     (lms_pre_start),
      .core_pre_done     (core_pre_done),
      .core_blk_err      (core_blk_err),
      .lms_whiten_start  (lms_whiten_start),
      .core_whiten_done  (core_whiten_done),
      .core_whiten_reject(core_whiten_reject),
      .lms_run_start     (lms_run_start),
      .core_run_done     (core_run_done),
      .core_vsat         (core_vsat),
      .lms_abort         (lms_abort),
      .wb_start          (wb_start),
      .wb_abort          (wb_abort),
      .wb_done           (wb_done),
      .wb_halt_norm      (wb_halt_norm),
      .wb_halt_lock      (wb_halt_lock),
      .wb_csat           (wb_csat),
      .seq_blk_bank      (seq_blk_bank),
      .seq_blk_shift     (seq_blk_shift),
      .seq_busy          (seq_busy),
      .seq_state         (seq_state),
      .seq_halt_reason   (seq_halt_reason),
      .seq_reverted      (seq_reverted),
      .seq_rev_fail      (seq_rev_fail),
      .seq_prev          (seq_prev),
      .seq_last_rej      (seq_last_rej),
      .seq_vsat          (seq_vsat),
      .seq_csat          (seq_csat),
      .seq_arm           (seq_arm),
      .seq_arm_idx       (seq_arm_idx),
      .seq_upd_pwr       (seq_upd_pwr),
      .seq_upd_lag       (seq_upd_lag),
      .seq_upd_delay     (seq_upd_delay),
      .seq_upd_ginv      (seq_upd_ginv),
      .seq_upd_blk_err   (seq_upd_blk_err),
      .seq_upd_blocks    (seq_upd_blocks),
      .seq_upd_swap      (seq_upd_swap),
      .seq_swap_idx      (seq_swap_idx),
      .seq_rej           (seq_rej),
      .seq_rej_reason    (seq_rej_reason),
      .seq_ev_done       (seq_ev_done),
      .seq_ev_halted     (seq_ev_halted),
      .seq_ev_rejected   (seq_ev_rejected),
      .seq_ev_cap_error  (seq_ev_cap_error)
  );

  tmo_lms_wb #(
      .CROSS_EN(CROSS_EN)
  ) u_wb (
      .clk             (clk),
      .rst_n           (rst_n),
      .wb_start        (wb_start),
      .wb_abort        (wb_abort),
      .wb_bank         (seq_blk_bank),
      .wb_leak         (blk_leak),
      .wb_norm_bound   (blk_norm_bound),
      .wb_done         (wb_done),
      .wb_halt_norm    (wb_halt_norm),
      .wb_halt_lock    (wb_halt_lock),
      .wb_csat         (wb_csat),
      .wb_norm_valid   (wb_norm_valid),
      .wb_norm         (wb_norm),
      .lms_dc_start    (lms_dc_start),
      .core_dc_valid   (core_dc_valid),
      .core_dc_term    (core_dc_term),
      .core_dc_re      (core_dc_re),
      .core_dc_im      (core_dc_im),
      .core_dc_last    (core_dc_last),
      .in_bank_lock    (in_bank_lock),
      .eng_cf_rd_req   (eng_cf_rd_req),
      .eng_cf_rd_bank  (eng_cf_rd_bank),
      .eng_cf_rd_addr  (eng_cf_rd_addr),
      .cnv_eng_rd_valid(cnv_eng_rd_valid),
      .cnv_eng_rd_data (cnv_eng_rd_data),
      .eng_cf_we       (eng_cf_we),
      .eng_cf_bank     (eng_cf_bank),
      .eng_cf_addr     (eng_cf_addr),
      .eng_cf_re       (eng_cf_re),
      .eng_cf_im       (eng_cf_im)
  );

  tmo_lms_core #(
      .CROSS_EN(CROSS_EN)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n),
      .lms_shift         (seq_blk_shift),
      .lms_step          (blk_step),
      .lms_passes        (blk_passes),
      .lms_abort         (lms_abort),
      .lms_pre_start     (lms_pre_start),
      .core_pre_done     (core_pre_done),
      .core_px           (core_px),
      .core_pe           (core_pe),
      .core_blk_err      (core_blk_err),
      .lms_whiten_start  (lms_whiten_start),
      .core_whiten_done  (core_whiten_done),
      .core_whiten_reject(core_whiten_reject),
      .lms_run_start     (lms_run_start),
      .core_run_done     (core_run_done),
      .lms_dc_start      (lms_dc_start),
      .core_dc_valid     (core_dc_valid),
      .core_dc_term      (core_dc_term),
      .core_dc_re        (core_dc_re),
      .core_dc_im        (core_dc_im),
      .core_dc_last      (core_dc_last),
      .core_vsat         (core_vsat),
      .lms_str_start     (lms_str_start),
      .lms_str_ready     (lms_str_ready),
      .aln_str_valid     (aln_str_valid),
      .aln_str_x         (aln_str_x),
      .aln_str_e0        (aln_str_e0),
      .aln_str_last      (aln_str_last),
      .lms_div_start     (lms_div_start),
      .lms_div_num       (lms_div_num),
      .lms_div_den       (lms_div_den),
      .div_done          (div_done),
      .div_quo           (div_quo),
      .div_sat           (div_sat)
  );

  // EVENTS
  assign adp_busy = seq_busy;
  assign adp_events = {
    seq_ev_cap_error, seq_ev_rejected, seq_ev_halted, reg_ev_refused, seq_ev_done
  };

  // The pre-pass sums stay inside the arithmetic, which reports their
  // quotient, and the capture's armed flag adds nothing to its running flag.
  wire unused_inputs = ^{cap_armed, core_px, core_pe};

endmodule
