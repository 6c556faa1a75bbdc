// Proof harness: a captured block ends in a write-back, a rejection or a halt within its bound.
module tmo_fv_lms_seq (
    input wire        clk,
    input wire        rst_n,
    input wire        reg_start,
    input wire        reg_start_cont,
    input wire        reg_abort,
    input wire [63:0] reg_cap_start,
    input wire [15:0] reg_cap_lead,
    input wire [15:0] blk_swap_lead,
    input wire [31:0] blk_err_bound,
    input wire [63:0] in_count,
    input wire        in_sync_busy,
    input wire        in_ev_fire,
    input wire [ 1:0] in_ev_fire_src,
    input wire        in_ev_sync_moved,
    input wire        in_eng_push_done,
    input wire        in_eng_push_ok,
    input wire        cap_running,
    input wire        cap_done,
    input wire        cap_reject,
    input wire [ 3:0] cap_reason,
    input wire        cap_error,
    input wire        cap_bank,
    input wire [23:0] cap_shift,
    input wire        aln_done,
    input wire        aln_reject,
    input wire [ 3:0] aln_reason,
    input wire        core_pre_done,
    input wire [31:0] core_blk_err,
    input wire        core_whiten_done,
    input wire        core_whiten_reject,
    input wire        core_run_done,
    input wire        core_vsat,
    input wire        wb_done,
    input wire        wb_halt_norm,
    input wire        wb_halt_lock,
    input wire        wb_csat
);

  `include "tmo_adp_defs.vh"

  // PHASE BOUNDS
  // Rows of the specification's table of clocks per block. Alignment is the
  // coarse, fine, refinement and gain rows, and the LMS runs the three main
  // passes that LMS_CFG allows. A revert waits for its push verdict.
  localparam integer ALIGN_CLK = 35485 + 2217 + 6600 + 2319;
  localparam integer PRE_CLK = 3204;
  localparam integer WHITEN_CLK = 3042;
  localparam integer LMS_CLK = 3 * 24648;
  localparam integer WRITE_CLK = 400;
  localparam integer PUSH_CLK = 5;
  localparam integer BLOCK_LIMIT = 150000;

  // Clocks from the start of the block to the start of each phase. Each
  // phase ends at the latest in the clock of its bound and the prepass view
  // holds one more clock for the error check.
  localparam integer PRE_AT = ALIGN_CLK + 1;
  localparam integer WHITEN_AT = PRE_AT + PRE_CLK + 2;
  localparam integer LMS_AT = WHITEN_AT + WHITEN_CLK + 1;
  localparam integer WRITE_AT = LMS_AT + LMS_CLK + 1;
  localparam integer REVERT_AT = WHITEN_AT;
  localparam integer BLOCK_CLK = WRITE_AT + WRITE_CLK;

  localparam integer CLK_W = 18;

  wire       eng_push_req;
  wire [3:0] seq_state;
  wire       seq_rej;
  wire       seq_upd_blocks;

  tmo_lms_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_start       (reg_start),
      .reg_start_cont  (reg_start_cont),
      .reg_abort       (reg_abort),
      .reg_cap_start   (reg_cap_start),
      .reg_cap_lead    (reg_cap_lead),
      .blk_swap_lead   (blk_swap_lead),
      .blk_err_bound   (blk_err_bound),
      .in_count        (in_count),
      .in_sync_busy    (in_sync_busy),
      .in_ev_fire      (in_ev_fire),
      .in_ev_fire_src  (in_ev_fire_src),
      .in_ev_sync_moved(in_ev_sync_moved),
      .in_eng_push_done(in_eng_push_done),
      .in_eng_push_ok  (in_eng_push_ok),
      .eng_push_req    (eng_push_req),
      .eng_push_bank   (),
      .eng_push_idx    (),
      .eng_push_revert (),
      .eng_flush       (),
      .lms_cap_arm     (),
      .lms_cap_start   (),
      .lms_cap_disarm  (),
      .cap_running     (cap_running),
      .cap_done        (cap_done),
      .cap_reject      (cap_reject),
      .cap_reason      (cap_reason),
      .cap_error       (cap_error),
      .cap_bank        (cap_bank),
      .cap_shift       (cap_shift),
      .lms_aln_start   (),
      .lms_aln_abort   (),
      .aln_done        (aln_done),
      .aln_reject      (aln_reject),
      .aln_reason      (aln_reason),
      .lms_pre_start   (),
      .core_pre_done   (core_pre_done),
      .core_blk_err    (core_blk_err),
      .lms_whiten_start(),
      .core_whiten_done(core_whiten_done),
      .core_whiten_reject(core_whiten_reject),
      .lms_run_start   (),
      .core_run_done   (core_run_done),
      .core_vsat       (core_vsat),
      .lms_abort       (),
      .wb_start        (),
      .wb_abort        (),
      .wb_done         (wb_done),
      .wb_halt_norm    (wb_halt_norm),
      .wb_halt_lock    (wb_halt_lock),
      .wb_csat         (wb_csat),
      .seq_blk_bank    (),
      .seq_blk_shift   (),
      .seq_busy        (),
      .seq_state       (seq_state),
      .seq_halt_reason (),
      .seq_reverted    (),
      .seq_rev_fail    (),
      .seq_prev        (),
      .seq_last_rej    (),
      .seq_vsat        (),
      .seq_csat        (),
      .seq_arm         (),
      .seq_arm_idx     (),
      .seq_upd_pwr     (),
      .seq_upd_lag     (),
      .seq_upd_delay   (),
      .seq_upd_ginv    (),
      .seq_upd_blk_err (),
      .seq_upd_blocks  (seq_upd_blocks),
      .seq_upd_swap    (),
      .seq_swap_idx    (),
      .seq_rej         (seq_rej),
      .seq_rej_reason  (),
      .seq_ev_done     (),
      .seq_ev_halted   (),
      .seq_ev_rejected (),
      .seq_ev_cap_error()
  );

  // RESET IN THE FIRST CLOCK ONLY
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // PHASE CLOCKS
  // A block starts when the sequencer enters the alignment after a capture
  // and runs while its state is one of the phases that follow.
  wire in_align = seq_state == TMO_ADP_ST_ALIGN;
  wire in_pre = seq_state == TMO_ADP_ST_PREPASS;
  wire in_whiten = seq_state == TMO_ADP_ST_WHITEN;
  wire in_lms = seq_state == TMO_ADP_ST_LMS;
  wire in_write = seq_state == TMO_ADP_ST_WRITE;
  wire in_revert = seq_state == TMO_ADP_ST_REVERT;
  wire in_block = in_align | in_pre | in_whiten | in_lms | in_write | in_revert;

  reg [3:0] state_q = TMO_ADP_ST_IDLE;
  reg [CLK_W-1:0] phase_clk = {CLK_W{1'b0}};
  reg [CLK_W-1:0] block_clk = {CLK_W{1'b0}};
  reg block_q = 1'b0;
  reg ended_q = 1'b0;
  reg revert_q = 1'b0;

  wire entered = seq_state != state_q;

  always @(posedge clk) begin
    state_q   <= seq_state;
    block_q   <= in_block;
    revert_q  <= in_revert;
    ended_q   <= seq_rej | seq_upd_blocks;
    phase_clk <= (seq_state != state_q) ? {{(CLK_W - 1) {1'b0}}, 1'b1} : phase_clk + 1'b1;
    if (in_align && state_q != TMO_ADP_ST_ALIGN) begin
      block_clk <= {{(CLK_W - 1) {1'b0}}, 1'b1};
    end else if (in_block) begin
      block_clk <= block_clk + 1'b1;
    end else begin
      block_clk <= {CLK_W{1'b0}};
    end
  end

  wire [CLK_W-1:0] phase_now = entered ? {CLK_W{1'b0}} : phase_clk;
  wire [CLK_W-1:0] block_now = (in_align && state_q != TMO_ADP_ST_ALIGN) ? {CLK_W{1'b0}} : block_clk;

  // PHASE BOUNDS AS ASSUMPTIONS
  // Each phase answers by the clock of its bound, counted from the clock in
  // which its start pulse is high. No abort arrives during a block.
  always @* begin
    assume (rst_n == started);
    if (in_block) begin
      assume (!reg_abort);
    end
    if (in_align && phase_now >= ALIGN_CLK) begin
      assume (aln_done || aln_reject);
    end
    if (in_pre && phase_now >= PRE_CLK) begin
      assume (core_pre_done);
    end
    if (in_whiten && phase_now >= WHITEN_CLK) begin
      assume (core_whiten_done || core_whiten_reject);
    end
    if (in_lms && phase_now >= LMS_CLK) begin
      assume (core_run_done);
    end
    if (in_write && phase_now >= WRITE_CLK) begin
      assume (wb_done || wb_halt_norm || wb_halt_lock);
    end
    if (in_revert && phase_now >= PUSH_CLK) begin
      assume (in_eng_push_done);
    end
  end

  // PROPERTIES
  // The offsets below are the inductive form of the bound.
  always @(posedge clk) begin
    if (started) begin
      assert (BLOCK_CLK < BLOCK_LIMIT);
      assert (!in_block || block_now <= BLOCK_CLK);
      if (in_align) begin
        assert (block_now == phase_now && phase_now <= ALIGN_CLK);
      end
      if (in_pre) begin
        assert (block_now <= PRE_AT + phase_now && phase_now <= PRE_CLK + 1);
      end
      if (in_whiten) begin
        assert (block_now <= WHITEN_AT + phase_now && phase_now <= WHITEN_CLK);
      end
      if (in_lms) begin
        assert (block_now <= LMS_AT + phase_now && phase_now <= LMS_CLK);
      end
      if (in_write) begin
        assert (block_now <= WRITE_AT + phase_now && phase_now <= WRITE_CLK);
      end
      if (in_revert) begin
        assert (block_now <= REVERT_AT + phase_now && phase_now <= PUSH_CLK && eng_push_req);
      end
      if (block_q && !in_block) begin
        assert (ended_q || seq_state == TMO_ADP_ST_HALTED || (revert_q && seq_state == TMO_ADP_ST_IDLE));
      end
    end
  end

endmodule
