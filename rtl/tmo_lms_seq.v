// Adaptation sequencer: block phases, capture arming, engine pushes, halts and aborts.
module tmo_lms_seq (
    input  wire        clk,
    input  wire        rst_n,
    // window control
    input  wire        reg_start,
    input  wire        reg_start_cont,
    input  wire        reg_abort,
    input  wire [63:0] reg_cap_start,
    input  wire [15:0] reg_cap_lead,
    input  wire [15:0] blk_swap_lead,
    input  wire [31:0] blk_err_bound,
    // queue side of tmo_in
    input  wire [63:0] in_count,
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
    // capture
    output wire        lms_cap_arm,
    output wire [63:0] lms_cap_start,
    output wire        lms_cap_disarm,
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
    input  wire        aln_done,
    input  wire        aln_reject,
    input  wire [ 3:0] aln_reason,
    // arithmetic phases
    output wire        lms_pre_start,
    input  wire        core_pre_done,
    input  wire [31:0] core_blk_err,
    output wire        lms_whiten_start,
    input  wire        core_whiten_done,
    input  wire        core_whiten_reject,
    output wire        lms_run_start,
    input  wire        core_run_done,
    input  wire        core_vsat,
    output wire        lms_abort,
    // write-back
    output wire        wb_start,
    output wire        wb_abort,
    input  wire        wb_done,
    input  wire        wb_halt_norm,
    input  wire        wb_halt_lock,
    input  wire        wb_csat,
    // block
    output wire        seq_blk_bank,
    output wire [23:0] seq_blk_shift,
    // state and flags
    output wire        seq_busy,
    output wire [ 3:0] seq_state,
    output wire [ 2:0] seq_halt_reason,
    output wire        seq_reverted,
    output wire        seq_rev_fail,
    output wire        seq_prev,
    output wire [ 3:0] seq_last_rej,
    output wire        seq_vsat,
    output wire        seq_csat,
    // register updates
    output wire        seq_arm,
    output wire [63:0] seq_arm_idx,
    output wire        seq_upd_pwr,
    output wire        seq_upd_lag,
    output wire        seq_upd_delay,
    output wire        seq_upd_ginv,
    output wire        seq_upd_blk_err,
    output wire        seq_upd_blocks,
    output wire        seq_upd_swap,
    output wire [63:0] seq_swap_idx,
    output wire        seq_rej,
    output wire [ 3:0] seq_rej_reason,
    // events
    output wire        seq_ev_done,
    output wire        seq_ev_halted,
    output wire        seq_ev_rejected,
    output wire        seq_ev_cap_error
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  localparam integer IDX_W = TMO_IDX_W;
  localparam integer HALF_W = TMO_HALF_W;
  localparam integer LEAD_W = TMO_ADP_LEAD_W;
  localparam integer DATA_W = 32;
  localparam integer SHIFT_W = TMO_ORDERS * TMO_SHIFT_W;
  localparam integer REASON_W = TMO_ADP_REASON_W;
  localparam integer HALT_W = TMO_ADP_HALT_W;
  localparam integer STATE_W = TMO_ADP_STATE_W;
  localparam [LEAD_W-1:0] CAP_LEAD_MIN = TMO_ADP_CAP_LEAD_MIN[LEAD_W-1:0];
  localparam [LEAD_W-1:0] SWAP_LEAD_MIN = TMO_ADP_SWAP_LEAD_MIN[LEAD_W-1:0];

  // Sequencer states
  localparam integer SEQ_W = 4;
  localparam [SEQ_W-1:0] SEQ_IDLE = 4'd0;
  localparam [SEQ_W-1:0] SEQ_HALTED = 4'd1;
  localparam [SEQ_W-1:0] SEQ_ARM = 4'd2;  // single block, arm at CAP_START
  localparam [SEQ_W-1:0] SEQ_LEAD = 4'd3;  // forming count plus CAP_LEAD
  localparam [SEQ_W-1:0] SEQ_CAP = 4'd4;
  localparam [SEQ_W-1:0] SEQ_ALIGN = 4'd5;
  localparam [SEQ_W-1:0] SEQ_PRE = 4'd6;
  localparam [SEQ_W-1:0] SEQ_CHECK = 4'd7;  // error bound compare
  localparam [SEQ_W-1:0] SEQ_WHITEN = 4'd8;
  localparam [SEQ_W-1:0] SEQ_LMS = 4'd9;
  localparam [SEQ_W-1:0] SEQ_WB = 4'd10;
  localparam [SEQ_W-1:0] SEQ_PUSH = 4'd11;
  localparam [SEQ_W-1:0] SEQ_REVERT = 4'd12;

  // Index forming steps
  localparam integer FORM_W = 2;
  localparam [FORM_W-1:0] FORM_IDLE = 2'd0;
  localparam [FORM_W-1:0] FORM_SAMPLE = 2'd1;
  localparam [FORM_W-1:0] FORM_ADD = 2'd2;

  reg [SEQ_W-1:0] state_q;
  reg run_cont_q;
  reg seq_prev_q;  // an engine swap of this run has fired
  reg [HALT_W-1:0] halt_reason_q;
  reg reverted_q;
  reg rev_fail_q;
  reg [REASON_W-1:0] last_rej_q;
  reg vsat_q;
  reg csat_q;
  reg blk_bank_q;
  reg [SHIFT_W-1:0] blk_shift_q;
  reg [DATA_W-1:0] blk_err_q;

  // INDEX FORMING
  // The count is sampled first and the lead added in the next clock, with
  // the high half stepped in parallel, so the index lags the count by two
  // clocks. The forming waits out a sync check and starts again when a sync
  // moves the count after the sample, so an index never lags the count.
  reg [FORM_W-1:0] form_q;
  reg [LEAD_W-1:0] form_lead_q;
  reg [IDX_W-1:0] form_count_q;
  reg form_go;
  reg form_swap;

  wire [LEAD_W-1:0] cap_lead_used = (reg_cap_lead < CAP_LEAD_MIN) ? CAP_LEAD_MIN : reg_cap_lead;
  wire swap_lead_low = blk_swap_lead < SWAP_LEAD_MIN;
  wire [LEAD_W-1:0] swap_lead_used = swap_lead_low ? SWAP_LEAD_MIN : blk_swap_lead;
  wire [HALF_W:0] form_lead_wide = {{(HALF_W + 1 - LEAD_W) {1'b0}}, form_lead_q};
  wire [HALF_W:0] form_lo = {1'b0, form_count_q[HALF_W-1:0]} + form_lead_wide;
  wire [HALF_W-1:0] form_hi = form_count_q[IDX_W-1:HALF_W];
  wire [HALF_W-1:0] form_hi_inc = form_hi + 1'b1;
  wire [IDX_W-1:0] form_sum = {form_lo[HALF_W] ? form_hi_inc : form_hi, form_lo[HALF_W-1:0]};
  wire form_ok = (form_q == FORM_ADD) & ~in_ev_sync_moved;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_q       <= FORM_IDLE;
      form_lead_q  <= {LEAD_W{1'b0}};
      form_count_q <= {IDX_W{1'b0}};
    end else if (reg_abort) begin
      form_q <= FORM_IDLE;
    end else if (form_go) begin
      form_q      <= FORM_SAMPLE;
      form_lead_q <= form_swap ? swap_lead_used : cap_lead_used;
    end else begin
      case (form_q)
        FORM_SAMPLE: begin
          if (!in_sync_busy) begin
            form_q       <= FORM_ADD;
            form_count_q <= in_count;
          end
        end
        FORM_ADD: begin
          form_q <= in_ev_sync_moved ? FORM_SAMPLE : FORM_IDLE;
        end
        default: begin
          form_q <= FORM_IDLE;
        end
      endcase
    end
  end

  // PUSH STATE
  reg push_req_q;
  reg push_revert_q;
  reg [IDX_W-1:0] push_idx_q;
  reg pend_q;  // an engine swap was accepted and has not fired
  reg pend_bank_q;
  reg cand_told_q;  // DONE already raised for this candidate
  reg revert_orphan_q;  // revert held through an abort
  reg arm_q;
  reg arm_swap_q;  // the arm follows an accepted push

  wire engine_fired = in_ev_fire & (in_ev_fire_src == TMO_SRC_ENGINE);
  wire err_over = blk_err_q > blk_err_bound;
  wire busy = (state_q != SEQ_IDLE) & (state_q != SEQ_HALTED);
  wire revert_live = (state_q == SEQ_REVERT) & push_req_q & ~in_eng_push_done;

  // NEXT STEP
  reg [SEQ_W-1:0] state_next;
  reg do_arm;
  reg [IDX_W-1:0] arm_idx;
  reg do_reject;
  reg [REASON_W-1:0] reject_code;
  reg do_halt;
  reg [HALT_W-1:0] halt_code;
  reg go_align;
  reg go_pre;
  reg go_whiten;
  reg go_run;
  reg go_wb;
  reg take_block;
  reg new_cand;
  reg raise_push;
  reg raise_revert;
  reg drop_push;
  reg tell_done;
  reg restart;
  reg tell_cap_error;
  reg set_reverted;
  reg set_rev_fail;
  reg upd_pwr;
  reg upd_lag;
  reg upd_delay;
  reg upd_ginv;
  reg upd_blk_err;
  reg upd_blocks;

  always @* begin
    state_next     = state_q;
    do_arm         = 1'b0;
    arm_idx        = form_sum;
    do_reject      = 1'b0;
    reject_code    = TMO_ADP_REJ_NONE;
    do_halt        = 1'b0;
    halt_code      = TMO_ADP_HALT_NONE;
    go_align       = 1'b0;
    go_pre         = 1'b0;
    go_whiten      = 1'b0;
    go_run         = 1'b0;
    go_wb          = 1'b0;
    take_block     = 1'b0;
    new_cand       = 1'b0;
    raise_push     = 1'b0;
    raise_revert   = 1'b0;
    drop_push      = 1'b0;
    tell_done      = 1'b0;
    restart        = 1'b0;
    tell_cap_error = 1'b0;
    set_reverted   = 1'b0;
    set_rev_fail   = 1'b0;
    upd_pwr        = 1'b0;
    upd_lag        = 1'b0;
    upd_delay      = 1'b0;
    upd_ginv       = 1'b0;
    upd_blk_err    = 1'b0;
    upd_blocks     = 1'b0;
    form_go        = 1'b0;
    form_swap      = 1'b0;

    case (state_q)
      SEQ_IDLE, SEQ_HALTED: begin
        if (reg_start) begin
          state_next = reg_start_cont ? SEQ_LEAD : SEQ_ARM;
          form_go    = reg_start_cont;
        end
      end

      SEQ_ARM: begin
        do_arm     = 1'b1;
        arm_idx    = reg_cap_start;
        state_next = SEQ_CAP;
      end

      SEQ_LEAD: begin
        if (form_ok) begin
          do_arm     = 1'b1;
          state_next = SEQ_CAP;
        end
      end

      SEQ_CAP: begin
        if (arm_q & arm_swap_q & in_ev_sync_moved) begin
          restart = 1'b1;
        end else if (cap_error) begin
          tell_cap_error = 1'b1;
          state_next     = SEQ_IDLE;
        end else if (cap_reject) begin
          do_reject   = 1'b1;
          reject_code = cap_reason;
        end else if (cap_done) begin
          take_block = 1'b1;
          go_align   = 1'b1;
          state_next = SEQ_ALIGN;
        end
      end

      // A rejected block keeps the results that its alignment reached: the
      // power for every code, the lag from PEAK on and the delay for GAIN.
      SEQ_ALIGN: begin
        if (aln_reject) begin
          do_reject   = 1'b1;
          reject_code = aln_reason;
          upd_pwr     = 1'b1;
          upd_lag     = aln_reason >= TMO_ADP_REJ_PEAK;
          upd_delay   = aln_reason >= TMO_ADP_REJ_GAIN;
        end else if (aln_done) begin
          upd_pwr    = 1'b1;
          upd_lag    = 1'b1;
          upd_delay  = 1'b1;
          upd_ginv   = 1'b1;
          go_pre     = 1'b1;
          state_next = SEQ_PRE;
        end
      end

      SEQ_PRE: begin
        if (core_pre_done) begin
          upd_blk_err = 1'b1;
          state_next  = SEQ_CHECK;
        end
      end

      SEQ_CHECK: begin
        if (err_over & run_cont_q & seq_prev_q) begin
          raise_revert = 1'b1;
          set_reverted = 1'b1;
          state_next   = SEQ_REVERT;
        end else if (err_over) begin
          do_halt   = 1'b1;
          halt_code = TMO_ADP_HALT_ERROR;
        end else begin
          go_whiten  = 1'b1;
          state_next = SEQ_WHITEN;
        end
      end

      SEQ_WHITEN: begin
        if (core_whiten_reject) begin
          do_reject   = 1'b1;
          reject_code = TMO_ADP_REJ_WHITEN;
        end else if (core_whiten_done) begin
          go_run     = 1'b1;
          state_next = SEQ_LMS;
        end
      end

      SEQ_LMS: begin
        if (core_run_done) begin
          go_wb      = 1'b1;
          state_next = SEQ_WB;
        end
      end

      SEQ_WB: begin
        if (wb_halt_norm) begin
          do_halt   = 1'b1;
          halt_code = TMO_ADP_HALT_NORM;
        end else if (wb_halt_lock) begin
          do_halt   = 1'b1;
          halt_code = TMO_ADP_HALT_LOCK;
        end else if (wb_done) begin
          upd_blocks = 1'b1;
          if (run_cont_q) begin
            new_cand   = 1'b1;
            form_go    = 1'b1;
            form_swap  = 1'b1;
            state_next = SEQ_PUSH;
          end else begin
            tell_done  = 1'b1;
            state_next = SEQ_IDLE;
          end
        end
      end

      // A count-moving sync from the forming of I to the arm pulse makes I
      // meaningless. The swap queue cancels an engine check without a verdict
      // when one arrives, so the engine withdraws and pushes the swap again.
      SEQ_PUSH: begin
        if (form_ok) begin
          raise_push = 1'b1;
        end else if (push_req_q & in_ev_sync_moved) begin
          restart = 1'b1;
        end else if (push_req_q & in_eng_push_done) begin
          drop_push = 1'b1;
          if (in_eng_push_ok) begin
            tell_done  = ~cand_told_q;
            do_arm     = 1'b1;
            arm_idx    = push_idx_q;
            state_next = SEQ_CAP;
          end else begin
            do_halt   = 1'b1;
            halt_code = TMO_ADP_HALT_PUSH;
          end
        end
      end

      // The swap queue gives a revert its own index and rejects it unless the
      // queue is empty.
      SEQ_REVERT: begin
        if (push_req_q & in_eng_push_done) begin
          drop_push    = 1'b1;
          set_rev_fail = ~in_eng_push_ok;
          if (revert_orphan_q) begin
            state_next = SEQ_IDLE;
          end else begin
            do_halt   = 1'b1;
            halt_code = TMO_ADP_HALT_ERROR;
          end
        end
      end

      default: begin
        state_next = SEQ_IDLE;
      end
    endcase

    // A rejection ends a single-block run. In continuous mode a swap that a
    // sync dropped is pushed again, and otherwise a new capture is armed.
    if (do_reject) begin
      if (!run_cont_q) begin
        state_next = SEQ_IDLE;
      end else if (pend_q) begin
        form_go    = 1'b1;
        form_swap  = 1'b1;
        state_next = SEQ_PUSH;
      end else begin
        form_go    = 1'b1;
        form_swap  = 1'b0;
        state_next = SEQ_LEAD;
      end
    end

    // The entry, if it joined the queue, is flushed and the capture disarmed
    // in the next clock. Nothing is counted.
    if (restart) begin
      drop_push  = 1'b1;
      form_go    = 1'b1;
      form_swap  = 1'b1;
      state_next = SEQ_PUSH;
    end

    if (do_halt) begin
      state_next = SEQ_HALTED;
    end

    // An abort wins over every step. A revert push already requested is held
    // until its verdict, with the engine still busy.
    if (reg_abort) begin
      state_next = revert_live ? SEQ_REVERT : SEQ_IDLE;
    end
  end

  wire act = ~reg_abort;

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= SEQ_IDLE;
      run_cont_q      <= 1'b0;
      blk_bank_q      <= 1'b0;
      blk_shift_q     <= {SHIFT_W{1'b0}};
      blk_err_q       <= {DATA_W{1'b0}};
      seq_prev_q      <= 1'b0;
      halt_reason_q   <= TMO_ADP_HALT_NONE;
      reverted_q      <= 1'b0;
      rev_fail_q      <= 1'b0;
      last_rej_q      <= TMO_ADP_REJ_NONE;
      vsat_q          <= 1'b0;
      csat_q          <= 1'b0;
      pend_q          <= 1'b0;
      pend_bank_q     <= 1'b0;
      cand_told_q     <= 1'b0;
      revert_orphan_q <= 1'b0;
    end else begin
      state_q <= state_next;

      if (reg_start) begin
        run_cont_q      <= reg_start_cont;
        seq_prev_q      <= 1'b0;
        halt_reason_q   <= TMO_ADP_HALT_NONE;
        reverted_q      <= 1'b0;
        rev_fail_q      <= 1'b0;
        last_rej_q      <= TMO_ADP_REJ_NONE;
        vsat_q          <= 1'b0;
        csat_q          <= 1'b0;
        pend_q          <= 1'b0;
        cand_told_q     <= 1'b0;
        revert_orphan_q <= 1'b0;
      end else begin
        if (busy & engine_fired) begin
          seq_prev_q <= 1'b1;
        end
        if ((busy & engine_fired) | (act & restart)) begin
          pend_q <= 1'b0;
        end else if (act & (state_q == SEQ_PUSH) & drop_push & in_eng_push_ok) begin
          pend_q <= 1'b1;
        end
        if (reg_abort & revert_live) begin
          revert_orphan_q <= 1'b1;
        end
        if (act & take_block) begin
          blk_bank_q  <= cap_bank;
          blk_shift_q <= cap_shift;
        end
        if (act & upd_blk_err) begin
          blk_err_q <= core_blk_err;
        end
        if (act & do_halt) begin
          halt_reason_q <= halt_code;
        end
        if (act & do_reject) begin
          last_rej_q <= reject_code;
        end
        if (act & set_reverted) begin
          reverted_q <= 1'b1;
        end
        if (set_rev_fail & (act | drop_push)) begin
          rev_fail_q <= 1'b1;
        end
        if (act & core_run_done & (state_q == SEQ_LMS) & core_vsat) begin
          vsat_q <= 1'b1;
        end
        if (busy & wb_csat) begin
          csat_q <= 1'b1;
        end
        if (act & new_cand) begin
          pend_bank_q <= ~blk_bank_q;
          cand_told_q <= 1'b0;
        end
        if (act & tell_done) begin
          cand_told_q <= 1'b1;
        end
      end
    end
  end

  // PUSH REQUEST
  // The request is dropped at the edge that ends its verdict clock, so the
  // queue never sees it in the clock after the verdict.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_req_q    <= 1'b0;
      push_revert_q <= 1'b0;
      push_idx_q    <= {IDX_W{1'b0}};
    end else begin
      if (reg_abort & ~(push_req_q & push_revert_q)) begin
        push_req_q <= 1'b0;
      end else if (drop_push) begin
        push_req_q <= 1'b0;
      end else if (act & (raise_push | raise_revert)) begin
        push_req_q    <= 1'b1;
        push_revert_q <= raise_revert;
      end
      if (act & raise_push) begin
        push_idx_q <= form_sum;
      end
    end
  end

  wire push_bank = push_revert_q ? ~blk_bank_q : pend_bank_q;

  // PULSES
  reg [IDX_W-1:0] arm_idx_q;
  reg aln_start_q;
  reg pre_start_q;
  reg whiten_start_q;
  reg run_start_q;
  reg wb_start_q;
  reg flush_q;
  reg ev_done_q;
  reg ev_halted_q;
  reg ev_rejected_q;
  reg ev_cap_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q          <= 1'b0;
      arm_swap_q     <= 1'b0;
      arm_idx_q      <= {IDX_W{1'b0}};
      aln_start_q    <= 1'b0;
      pre_start_q    <= 1'b0;
      whiten_start_q <= 1'b0;
      run_start_q    <= 1'b0;
      wb_start_q     <= 1'b0;
      flush_q        <= 1'b0;
      ev_done_q      <= 1'b0;
      ev_halted_q    <= 1'b0;
      ev_rejected_q  <= 1'b0;
      ev_cap_error_q <= 1'b0;
    end else begin
      arm_q          <= act & do_arm;
      aln_start_q    <= act & go_align;
      pre_start_q    <= act & go_pre;
      whiten_start_q <= act & go_whiten;
      run_start_q    <= act & go_run;
      wb_start_q     <= act & go_wb;
      flush_q        <= reg_abort | restart;
      ev_done_q      <= act & tell_done;
      ev_halted_q    <= act & do_halt;
      ev_rejected_q  <= act & do_reject;
      ev_cap_error_q <= act & tell_cap_error;
      if (act & do_arm) begin
        arm_idx_q  <= arm_idx;
        arm_swap_q <= state_q == SEQ_PUSH;
      end
    end
  end

  // REPORTED STATE
  reg [STATE_W-1:0] state_view;

  always @* begin
    case (state_q)
      SEQ_HALTED: state_view = TMO_ADP_ST_HALTED;
      SEQ_ARM, SEQ_LEAD, SEQ_CAP: state_view = cap_running ? TMO_ADP_ST_CAPTURE : TMO_ADP_ST_ARMED;
      SEQ_ALIGN: state_view = TMO_ADP_ST_ALIGN;
      SEQ_PRE, SEQ_CHECK: state_view = TMO_ADP_ST_PREPASS;
      SEQ_WHITEN: state_view = TMO_ADP_ST_WHITEN;
      SEQ_LMS: state_view = TMO_ADP_ST_LMS;
      SEQ_WB: state_view = TMO_ADP_ST_WRITE;
      SEQ_PUSH: state_view = TMO_ADP_ST_PUSH;
      SEQ_REVERT: state_view = TMO_ADP_ST_REVERT;
      default: state_view = TMO_ADP_ST_IDLE;
    endcase
  end

  // OUTPUTS
  assign eng_push_req     = push_req_q;
  assign eng_push_bank    = push_bank;
  assign eng_push_idx     = push_idx_q;
  assign eng_push_revert  = push_revert_q;
  assign eng_flush        = flush_q;
  assign lms_cap_arm      = arm_q;
  assign lms_cap_start    = arm_idx_q;
  assign lms_cap_disarm   = flush_q;
  assign lms_aln_start    = aln_start_q;
  assign lms_aln_abort    = flush_q;
  assign lms_pre_start    = pre_start_q;
  assign lms_whiten_start = whiten_start_q;
  assign lms_run_start    = run_start_q;
  assign lms_abort        = flush_q;
  assign wb_start         = wb_start_q;
  assign wb_abort         = reg_abort;
  assign seq_blk_bank     = blk_bank_q;
  assign seq_blk_shift    = blk_shift_q;
  assign seq_busy         = busy;
  assign seq_state        = state_view;
  assign seq_halt_reason  = halt_reason_q;
  assign seq_reverted     = reverted_q;
  assign seq_rev_fail     = rev_fail_q;
  assign seq_prev         = seq_prev_q;
  assign seq_last_rej     = last_rej_q;
  assign seq_vsat         = vsat_q;
  assign seq_csat         = csat_q;
  assign seq_arm          = act & do_arm;
  assign seq_arm_idx      = arm_idx;
  assign seq_upd_pwr      = act & upd_pwr;
  assign seq_upd_lag      = act & upd_lag;
  assign seq_upd_delay    = act & upd_delay;
  assign seq_upd_ginv     = act & upd_ginv;
  assign seq_upd_blk_err  = act & upd_blk_err;
  assign seq_upd_blocks   = act & upd_blocks;
  assign seq_upd_swap     = act & raise_push;
  assign seq_swap_idx     = form_sum;
  assign seq_rej          = act & do_reject;
  assign seq_rej_reason   = reject_code;
  assign seq_ev_done      = ev_done_q;
  assign seq_ev_halted    = ev_halted_q;
  assign seq_ev_rejected  = ev_rejected_q;
  assign seq_ev_cap_error = ev_cap_error_q;

endmodule
