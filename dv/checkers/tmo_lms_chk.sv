// Assertions on the adaptation engine: window handshake, pushes, coefficient access and phases.
module tmo_lms_chk #(
    parameter int CROSS_EN = 1
) (
    input logic        clk,
    input logic        rst_n,
    // window
    input logic        csr_adp_wr,
    input logic        csr_adp_rd,
    input logic [ 7:0] csr_adp_addr,
    input logic [31:0] csr_adp_wdata,
    input logic        adp_ack,
    input logic        adp_err,
    input logic        adp_busy,
    input logic [ 4:0] adp_events,
    input logic [ 3:0] seq_state,
    // queue
    input logic [ 1:0] in_bank_lock,
    input logic        in_draining,
    input logic [ 2:0] in_swq_count,
    input logic        in_push_busy,
    input logic        in_ev_sync_moved,
    input logic        in_eng_push_done,
    input logic        eng_push_req,
    input logic        eng_push_bank,
    input logic [63:0] eng_push_idx,
    input logic        eng_push_revert,
    input logic        eng_flush,
    // banks
    input logic        eng_cf_we,
    input logic        eng_cf_bank,
    input logic [ 5:0] eng_cf_addr,
    input logic        eng_cf_rd_req,
    input logic        cnv_eng_rd_valid,
    // phases
    input logic        lms_cap_arm,
    input logic        lms_cap_disarm,
    input logic        lms_aln_start,
    input logic        lms_pre_start,
    input logic        lms_whiten_start,
    input logic        lms_run_start,
    input logic        lms_dc_start,
    input logic        cap_done,
    input logic        cap_reject,
    input logic        cap_error,
    input logic        aln_done,
    input logic        aln_reject,
    input logic        core_whiten_done,
    input logic        core_whiten_reject,
    input logic        core_dc_valid,
    input logic [ 5:0] core_dc_term,
    input logic        core_dc_last,
    // block settings
    input logic [23:0] lms_shift,
    input logic [34:0] lms_step,
    input logic [ 2:0] lms_passes
);

  `include "tmo_adp_defs.vh"

  localparam int TERMS = (CROSS_EN != 0) ? 47 : 35;

  default clocking cb @(posedge clk);
  endclocking

  // A run may start from a random state, so nothing is checked before the
  // first edge that sees reset low.
  bit seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  default disable iff (!rst_n || !seen_reset);

  // WINDOW HANDSHAKE
  a_one_access :
  assert property (!(csr_adp_wr && csr_adp_rd))
  else $error("window read and write in one clock");

  a_ack_next :
  assert property (csr_adp_wr || csr_adp_rd |=> adp_ack)
  else $error("window access not answered in the next clock");

  a_ack_only :
  assert property (adp_ack |-> $past(csr_adp_wr || csr_adp_rd))
  else $error("adp_ack without an access");

  a_err_ack :
  assert property (adp_err |-> adp_ack && $past(csr_adp_wr))
  else $error("adp_err outside the answer to a write");

  a_err_refused :
  assert property (adp_err |-> adp_events[TMO_ADP_EV_REFUSED])
  else $error("SLVERR without ADP_REFUSED");

  a_refused_cause :
  assert property (adp_err |-> $past(in_swq_count != 3'd0 || in_push_busy || in_draining))
  else $error("start refused with an empty queue, no push in check and no drain");

  a_busy_rise :
  assert property ($rose(adp_busy) |-> adp_ack && $past(csr_adp_wr) && !adp_err)
  else $error("adp_busy rose outside the answer to a start");

  a_state_legal :
  assert property (seq_state <= TMO_ADP_ST_HALTED)
  else $error("state field out of range");

  a_busy_state :
  assert property (adp_busy |-> seq_state != TMO_ADP_ST_IDLE && seq_state != TMO_ADP_ST_HALTED)
  else $error("busy while idle or halted");

  // ENGINE PUSH
  wire [65:0] push_fields = {eng_push_bank, eng_push_revert, eng_push_idx};

  a_push_hold :
  assert property (eng_push_req && !in_eng_push_done |=>
      (eng_push_req && $stable(push_fields)) || (eng_flush && !$past(eng_push_revert)))
  else $error("engine push request changed before its verdict");

  a_sync_withdraw :
  assert property (eng_push_req && !eng_push_revert && in_ev_sync_moved |=> !eng_push_req && eng_flush)
  else $error("engine push not withdrawn and flushed after a count-moving sync");

  a_push_release :
  assert property (in_eng_push_done |=> !eng_push_req)
  else $error("engine push request still high after its verdict");

  a_push_busy :
  assert property (eng_push_req |-> adp_busy)
  else $error("engine push in check while the engine is not busy");

  a_verdict_owned :
  assert property (in_eng_push_done |-> eng_push_req)
  else $error("engine verdict without a request");

  a_flush_revert :
  assert property (eng_flush && eng_push_req |-> eng_push_revert)
  else $error("an engine push outlived the abort");

  // ABORT
  // A write that clears ENABLE while busy is answered with eng_flush, and the
  // engine is idle in that clock unless a revert push waits for its verdict
  wire abort_wr = csr_adp_wr && csr_adp_addr[7:2] == 6'd0 && !csr_adp_wdata[0] && adp_busy;

  a_abort_flush :
  assert property (abort_wr |=> adp_ack && eng_flush && lms_cap_disarm)
  else $error("abort not answered with eng_flush and a disarm");

  a_abort_idle :
  assert property (abort_wr |=> !adp_busy || (eng_push_req && eng_push_revert))
  else $error("engine still busy in the clock of the abort answer");

  a_abort_drops_push :
  assert property (abort_wr |=> !eng_push_req || eng_push_revert)
  else $error("engine push request held in the clock of the abort answer");

  a_flush_pulse :
  assert property (eng_flush |=> !eng_flush)
  else $error("eng_flush longer than its abort");

  // COEFFICIENT READS
  int rd_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open <= 0;
    end else begin
      rd_open <= rd_open + (eng_cf_rd_req ? 1 : 0) - (cnv_eng_rd_valid ? 1 : 0);
    end
  end

  a_rd_one :
  assert property (eng_cf_rd_req |-> rd_open == 0 && !cnv_eng_rd_valid)
  else $error("coefficient read while another is open");

  // COEFFICIENT WRITES
  a_wr_busy :
  assert property (eng_cf_we |-> adp_busy)
  else $error("coefficient write while the engine is not busy");

  a_wr_first :
  assert property (eng_cf_we && !$past(eng_cf_we) |-> eng_cf_addr == 6'd0)
  else $error("writes do not start at term 0");

  a_wr_step :
  assert property (eng_cf_we && $past(eng_cf_we) |->
      eng_cf_addr == $past(eng_cf_addr) + 6'd1 && eng_cf_bank == $past(eng_cf_bank))
  else $error("writes skip a term or change bank");

  a_wr_range :
  assert property (eng_cf_we |-> eng_cf_addr < TERMS)
  else $error("write past the last term");

  logic [1:0] lock_q;

  always @(posedge clk) begin
    lock_q <= in_bank_lock;
  end

  a_wr_unlocked_before :
  assert property (eng_cf_we && !$past(eng_cf_we) |-> !lock_q[eng_cf_bank])
  else $error("first write after a clock with the bank locked");

  // The bank must be unlocked in the clock of every write. tmo_cnv drops a
  // write whose bank locked in that very clock, so only then may the two meet.
  a_wr_not_locked :
  assert property (eng_cf_we && in_bank_lock[eng_cf_bank] |-> !lock_q[eng_cf_bank] && $past(eng_cf_we))
  else $error("engine write to bank %0d, locked since the clock before", eng_cf_bank);

  // After a write that met the lock, nothing more is written or pushed before
  // the LOCK halt
  bit lock_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_hit <= 1'b0;
    end else if (eng_cf_we && in_bank_lock[eng_cf_bank]) begin
      lock_hit <= 1'b1;
    end else if (adp_events[TMO_ADP_EV_HALTED]) begin
      lock_hit <= 1'b0;
    end
  end

  a_wr_lock_halts :
  assert property (lock_hit |-> !eng_cf_we && !eng_push_req)
  else $error("write or push after a write met the lock, before the halt");

  a_wr_lock_stops :
  assert property (eng_cf_we && in_bank_lock[eng_cf_bank] |=> !eng_cf_we)
  else $error("writes go on into a locked bank");

  a_wr_end :
  assert property (eng_cf_we && eng_cf_addr == TERMS - 1 |=> !eng_cf_we)
  else $error("writes go on after the last term");

  // PHASE PULSES
  a_pulses :
  assert property (
      (lms_cap_arm |=> !lms_cap_arm) and (lms_aln_start |=> !lms_aln_start) and
      (lms_pre_start |=> !lms_pre_start) and (lms_whiten_start |=> !lms_whiten_start) and
      (lms_run_start |=> !lms_run_start) and (lms_dc_start |=> !lms_dc_start))
  else $error("a phase start lasted more than one clock");

  a_cap_outcome :
  assert property ($onehot0({cap_done, cap_reject, cap_error}))
  else $error("capture reported two outcomes in one clock");

  a_aln_outcome :
  assert property ($onehot0({aln_done, aln_reject}))
  else $error("alignment reported two outcomes in one clock");

  a_whiten_outcome :
  assert property ($onehot0({core_whiten_done, core_whiten_reject}))
  else $error("whitening reported two outcomes in one clock");

  // COEFFICIENT CHANGE
  int dc_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_next <= 0;
    end else if (lms_dc_start) begin
      dc_next <= 0;
    end else if (core_dc_valid) begin
      dc_next <= int'(core_dc_term) + 1;
    end
  end

  a_dc_order :
  assert property (core_dc_valid |-> int'(core_dc_term) == dc_next)
  else $error("coefficient change out of term order");

  a_dc_last :
  assert property (core_dc_valid |-> core_dc_last == (core_dc_term == TERMS - 1))
  else $error("last coefficient change flagged on the wrong term");

  // BLOCK SETTINGS
  // From the pre-pass start to the end of the block, which is the next arm,
  // the next push request or the end of the run.
  bit in_block;
  wire [61:0] block_settings = {lms_shift, lms_step, lms_passes};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block <= 1'b0;
    end else if (lms_pre_start) begin
      in_block <= 1'b1;
    end else if (lms_cap_arm || eng_push_req || !adp_busy) begin
      in_block <= 1'b0;
    end
  end

  a_settings_held :
  assert property (in_block && !lms_cap_arm && !eng_push_req && adp_busy |-> $stable(block_settings))
  else $error("block settings changed inside the block");

  a_passes_range :
  assert property (lms_passes >= 3'd1 && lms_passes <= 3'd4)
  else $error("main passes outside 1 to 4");

endmodule

bind tmo_lms tmo_lms_chk #(
    .CROSS_EN(CROSS_EN)
) u_lms_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .csr_adp_wr        (csr_adp_wr),
    .csr_adp_rd        (csr_adp_rd),
    .csr_adp_addr      (csr_adp_addr),
    .csr_adp_wdata     (csr_adp_wdata),
    .adp_ack           (adp_ack),
    .adp_err           (adp_err),
    .adp_busy          (adp_busy),
    .adp_events        (adp_events),
    .seq_state         (seq_state),
    .in_bank_lock      (in_bank_lock),
    .in_draining       (in_draining),
    .in_swq_count      (in_swq_count),
    .in_push_busy      (in_push_busy),
    .in_ev_sync_moved  (in_ev_sync_moved),
    .in_eng_push_done  (in_eng_push_done),
    .eng_push_req      (eng_push_req),
    .eng_push_bank     (eng_push_bank),
    .eng_push_idx      (eng_push_idx),
    .eng_push_revert   (eng_push_revert),
    .eng_flush         (eng_flush),
    .eng_cf_we         (eng_cf_we),
    .eng_cf_bank       (eng_cf_bank),
    .eng_cf_addr       (eng_cf_addr),
    .eng_cf_rd_req     (eng_cf_rd_req),
    .cnv_eng_rd_valid  (cnv_eng_rd_valid),
    .lms_cap_arm       (lms_cap_arm),
    .lms_cap_disarm    (lms_cap_disarm),
    .lms_aln_start     (lms_aln_start),
    .lms_pre_start     (lms_pre_start),
    .lms_whiten_start  (lms_whiten_start),
    .lms_run_start     (lms_run_start),
    .lms_dc_start      (lms_dc_start),
    .cap_done          (cap_done),
    .cap_reject        (cap_reject),
    .cap_error         (cap_error),
    .aln_done          (aln_done),
    .aln_reject        (aln_reject),
    .core_whiten_done  (core_whiten_done),
    .core_whiten_reject(core_whiten_reject),
    .core_dc_valid     (core_dc_valid),
    .core_dc_term      (core_dc_term),
    .core_dc_last      (core_dc_last),
    .lms_shift         (seq_blk_shift),
    .lms_step          (blk_step),
    .lms_passes        (blk_passes)
);

// ENGINE PROGRESS
// Twin of the formal proof lms_seq: a block that reached the alignment ends in
// a write-back, a rejection or a halt within the specification's 150,000
// clocks. The proof assumes each phase's own bound, and here the phases run.
module tmo_lms_seq_fv_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_abort,
    input logic [3:0] seq_state,
    input logic       seq_rej,
    input logic       seq_upd_blocks
);

  `include "tmo_adp_defs.vh"

  localparam int BLOCK_LIMIT = 150000;

  wire in_block = seq_state inside {TMO_ADP_ST_ALIGN, TMO_ADP_ST_PREPASS, TMO_ADP_ST_WHITEN,
      TMO_ADP_ST_LMS, TMO_ADP_ST_WRITE, TMO_ADP_ST_REVERT};

  logic [3:0] state_q;
  logic       block_q;
  logic       ended_q;
  logic       revert_q;
  logic       aborted;
  int         block_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= TMO_ADP_ST_IDLE;
      block_q   <= 1'b0;
      ended_q   <= 1'b0;
      revert_q  <= 1'b0;
      aborted   <= 1'b0;
      block_clk <= 0;
    end else begin
      state_q  <= seq_state;
      block_q  <= in_block;
      ended_q  <= seq_rej | seq_upd_blocks;
      revert_q <= seq_state == TMO_ADP_ST_REVERT;
      if (seq_state == TMO_ADP_ST_ALIGN && state_q != TMO_ADP_ST_ALIGN) begin
        block_clk <= 1;
        aborted   <= reg_abort;
      end else if (in_block) begin
        block_clk <= block_clk + 1;
        aborted   <= aborted | reg_abort;
      end else begin
        block_clk <= 0;
        aborted   <= 1'b0;
      end
    end
  end

  a_block_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_block |-> block_clk < BLOCK_LIMIT)
  else $error("block still running after %0d clocks", block_clk);

  // An abort ends a block on its own.
  a_block_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_q && !in_block && !aborted |->
      ended_q || seq_state == TMO_ADP_ST_HALTED ||
      (revert_q && seq_state == TMO_ADP_ST_IDLE))
  else $error("block left state %0d with no write-back, rejection or halt", state_q);

endmodule

bind tmo_lms_seq tmo_lms_seq_fv_chk u_seq_fv_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_abort     (reg_abort),
    .seq_state     (seq_state),
    .seq_rej       (seq_rej),
    .seq_upd_blocks(seq_upd_blocks)
);
