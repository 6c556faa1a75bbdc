// Unit testbench of tmo_lms_core against the bit-exact reference of lms_ref.cpp.
`timescale 1ns / 1ps

module tb_tmo_lms_core;

  parameter int CROSS_EN = 1;

  `include "tmo_adp_defs.vh"

  import "DPI-C" function int lms_ref_block(
    input int seed,
    input int kind,
    input int level_cdb,
    input int cross_en,
    input int shift,
    input longint step,
    input int passes,
    input int sum_shift
  );
  import "DPI-C" function int lms_ref_whiten(
    input int seed,
    input int mode,
    input int cross_en
  );
  import "DPI-C" function longint lms_ref_x(input int s);
  import "DPI-C" function longint lms_ref_e0(input int s);
  import "DPI-C" function longint lms_ref_value(
    input int what,
    input int matrix,
    input int idx
  );
  import "DPI-C" function real lms_ref_dc_rel_err();
  import "DPI-C" function real lms_ref_dc_rel_err_clip();
  import "DPI-C" function real lms_ref_a_rel_err();
  import "DPI-C" function real lms_ref_effect_rel_err();
  import "DPI-C" function int lms_ref_half_limited();

  localparam int SAMPLES = 3076;
  localparam int TERMS = CROSS_EN ? 47 : 35;
  localparam int DIV_CLK = TMO_ADP_DIV_CLK;
  localparam int REPORT_LIMIT = 8;
  localparam int BLOCK_CLOCKS = 150000;  // the specification's bound on one block

  // Stimulus kinds of the reference
  localparam int K_GAUSS = 0;
  localparam int K_FILTERED = 1;
  localparam int K_TONES = 2;
  localparam int K_TONE = 3;
  localparam int K_ZERO = 4;
  localparam int K_BIG_ERROR = 5;

  localparam int SHIFT_PROTO = 'hB98542;  // (2, 4, 5, 8, 9, 11) for orders 1 to 6
  localparam longint STEP_PROTO = 11 | (11 << 5) | (11 << 10) | (13 << 15) | (16 << 20)
                                  | (19 << 25) | (longint'(22) << 30);
  localparam longint STEP_FAST = 6 | (6 << 5) | (6 << 10) | (6 << 15) | (6 << 20) | (6 << 25)
                                 | (longint'(6) << 30);
  localparam longint STEP_EDGE = 6 | (3 << 5) | (7 << 10) | (31 << 15) | (25 << 20) | (0 << 25)
                                 | (longint'(12) << 30);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  logic         lms_pre_start = 1'b0;
  logic         lms_whiten_start = 1'b0;
  logic         lms_run_start = 1'b0;
  logic         lms_dc_start = 1'b0;
  logic         lms_abort = 1'b0;
  logic  [23:0] lms_shift = '0;
  logic  [34:0] lms_step = '0;
  logic  [ 2:0] lms_passes = 3'd1;
  wire          core_pre_done;
  wire   [42:0] core_px;
  wire   [50:0] core_pe;
  wire   [31:0] core_blk_err;
  wire          core_whiten_done;
  wire          core_whiten_reject;
  wire          core_run_done;
  wire          core_dc_valid;
  wire   [ 5:0] core_dc_term;
  wire   [56:0] core_dc_re;
  wire   [56:0] core_dc_im;
  wire          core_dc_last;
  wire          core_vsat;
  wire          lms_str_start;
  wire          lms_str_ready;
  logic         aln_str_valid;
  logic  [31:0] aln_str_x;
  logic  [39:0] aln_str_e0;
  logic         aln_str_last;
  wire          lms_div_start;
  wire   [95:0] lms_div_num;
  wire   [47:0] lms_div_den;
  logic         div_done = 1'b0;
  logic  [47:0] div_quo = '0;
  logic         div_sat = 1'b0;

  tmo_lms_core #(
      .CROSS_EN(CROSS_EN)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lms_shift         (lms_shift),
      .lms_step          (lms_step),
      .lms_passes        (lms_passes),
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

  // RESULTS
  logic [28*50-1:0] made_sums;
  int whiten_clocks = 0;
  int passed = 0;
  int failed = 0;
  int reports = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic bit mismatch_note(input string what, input longint got, input longint want);
    if (got != want && reports < REPORT_LIMIT) begin
      reports++;
      $display("  mismatch %s: got %0d, expected %0d", what, got, want);
    end
    return got != want;
  endfunction

  // DIVIDER
  // Restoring divider with the result 50 clocks after the start, as the shared unit.
  logic        [95:0] div_n;
  logic        [47:0] div_d;
  logic               div_busy = 1'b0;
  int                 div_clk = 0;
  int                 div_starts = 0;
  logic        [95:0] div_full;

  always @(posedge clk) begin
    div_done <= 1'b0;
    if (lms_div_start) begin
      if (div_busy) begin
        failed++;
        $display("FAIL divider started while busy at %0t", $time);
      end
      div_n      <= lms_div_num;
      div_d      <= lms_div_den;
      div_busy   <= 1'b1;
      div_clk    <= 1;
      div_starts <= div_starts + 1;
    end else if (div_busy) begin
      div_clk <= div_clk + 1;
      if (div_clk == DIV_CLK - 1) begin
        div_busy <= 1'b0;
        div_done <= 1'b1;
        if (div_d == 0) begin
          div_quo <= '1;
          div_sat <= 1'b1;
        end else begin
          div_full = div_n / {48'd0, div_d};
          if (div_full >= (96'd1 << 48)) begin
            div_quo <= '1;
            div_sat <= 1'b1;
          end else begin
            div_quo <= div_full[47:0];
            div_sat <= 1'b0;
          end
        end
      end
    end
  end

  // ERROR STREAM
  // Samples 508 to 3583 from the reference, offered with random gaps.
  logic [31:0] x_mem  [SAMPLES];
  logic [39:0] e0_mem [SAMPLES];
  int          str_idx = 0;
  bit          str_active = 1'b0;
  int          gap_pct = 0;
  bit          gate = 1'b1;
  int          str_taken = 0;

  always @(posedge clk) begin
    gate <= ($urandom_range(99) >= gap_pct);
    if (lms_abort) begin
      str_active <= 1'b0;
    end else if (lms_str_start) begin
      str_active <= 1'b1;
      str_idx    <= 0;
    end else if (aln_str_valid && lms_str_ready) begin
      str_taken <= str_taken + 1;
      str_idx   <= str_idx + 1;
      if (str_idx == SAMPLES - 1) str_active <= 1'b0;
    end
  end

  always_comb begin
    aln_str_valid = str_active && gate;
    aln_str_x     = x_mem[str_idx < SAMPLES ? str_idx : 0];
    aln_str_e0    = e0_mem[str_idx < SAMPLES ? str_idx : 0];
    aln_str_last  = str_active && (str_idx == SAMPLES - 1);
  end

  // SNAPSHOTS OF THE WHITENING
  // L is overwritten by W in place, so it is copied when a factorization ends.
  logic [ 23:0] snap_sign [2];
  logic [1151:0] snap_mag  [2];
  logic          phase_q = 1'b0;

  always @(posedge clk) begin
    phase_q <= dut.u_ldl.phase;
    if (dut.u_ldl.phase && !phase_q) begin
      snap_sign[dut.u_ldl.mat] <= dut.u_ldl.lw_sign;
      snap_mag[dut.u_ldl.mat]  <= dut.u_ldl.lw_mag;
    end
  end

  // STATE AFTER EACH PASS
  logic [47*80-1:0] pass_state[TMO_ADP_PASSES_MAX];
  int               pass_seen = 0;

  always @(posedge clk) begin
    if (dut.u_mac.mac_pass_done) begin
      if (pass_seen < TMO_ADP_PASSES_MAX) pass_state[pass_seen] <= dut.mac_state;
      pass_seen <= pass_seen + 1;
    end
  end

  // COEFFICIENT CHANGE
  logic [56:0] dc_re_got[64];
  logic [56:0] dc_im_got[64];
  int          dc_count = 0;
  bit          dc_order_ok = 1'b1;
  bit          dc_last_ok = 1'b1;

  always @(posedge clk) begin
    if (core_dc_valid) begin
      if (core_dc_term != dc_count[5:0]) dc_order_ok <= 1'b0;
      if (core_dc_last != (dc_count == TERMS - 1)) dc_last_ok <= 1'b0;
      dc_re_got[core_dc_term] <= core_dc_re;
      dc_im_got[core_dc_term] <= core_dc_im;
      dc_count <= dc_count + 1;
    end
  end

  // CYCLE WATCHDOG
  // The core's share of a block is well below the whole block's bound, so a
  // block or a whitening that runs past it has hung, and the run stops there.
  string block_name = "";
  int    block_serial = 0;
  int    watched_serial = 0;
  int    block_clocks = 0;

  always @(posedge clk) begin
    if (block_serial != watched_serial) block_clocks = 0;
    else block_clocks++;
    watched_serial = block_serial;
    if (block_clocks > BLOCK_CLOCKS) begin
      $display("FAIL %s: watchdog, the block ran past %0d clocks", block_name, BLOCK_CLOCKS);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tmo_lms_core unit tests stopped by the watchdog");
    end
  end

  task automatic watch(input string tag);
    block_name = tag;
    block_serial++;
  endtask

  // HELPERS
  function automatic longint sext(input logic [63:0] v, input int bits);
    logic [63:0] m;
    m = 64'd1 << (bits - 1);
    v = v & ((bits == 64) ? '1 : ((64'd1 << bits) - 1));
    return longint'((v ^ m) - m);
  endfunction

  function automatic longint signmag(input bit sign, input logic [47:0] mag);
    return sign ? -longint'({16'd0, mag}) : longint'({16'd0, mag});
  endfunction

  function automatic int tri_idx(input int row, input int col);
    return row * (row - 1) / 2 + col;
  endfunction

  task automatic pulse(ref logic sig);
    @(negedge clk);
    sig = 1'b1;
    @(negedge clk);
    sig = 1'b0;
  endtask

  // Waits for a done pulse: 0 the pre-pass, 1 the main passes.
  task automatic wait_for(input int which, input string what, output bit seen);
    int clocks;
    clocks = 0;
    seen   = 1'b0;
    while (clocks < BLOCK_CLOCKS) begin
      @(posedge clk);
      if ((which == 0 && core_pre_done) || (which == 1 && core_run_done)) begin
        seen = 1'b1;
        return;
      end
      clocks++;
    end
    $display("FAIL timeout waiting for %s", what);
  endtask

  // PHASE CHECKS
  task automatic check_prepass(input string tag);
    bit bad;
    bad = 1'b0;
    bad |= mismatch_note({tag, " Px"}, longint'(core_px), lms_ref_value(0, 0, 0));
    bad |= mismatch_note({tag, " Pe"}, longint'(core_pe), lms_ref_value(1, 0, 0));
    bad |= mismatch_note({tag, " BLK_ERR"}, longint'(core_blk_err), lms_ref_value(2, 0, 0));
    check(!bad, {tag, " Px, Pe and BLK_ERR"});
    bad = 1'b0;
    for (int m = 0; m < 28; m++) begin
      bad |= mismatch_note($sformatf("%s order-pair sum %0d", tag, m),
                           sext(64'(dut.pre_sums[m*50+:50]), 50), lms_ref_value(3, 0, m));
    end
    check(!bad, {tag, " the 28 order-pair sums"});
  endtask

  task automatic check_whitening(input string tag);
    int n, base_lw, base_d, size;
    bit bad_l, bad_d, bad_w, bad_wt, bad_g;
    for (int mat = 0; mat < (CROSS_EN ? 2 : 1); mat++) begin
      size    = mat ? 3 : 7;
      base_lw = mat ? 21 : 0;
      base_d  = mat ? 7 : 0;
      bad_l   = 1'b0;
      bad_d   = 1'b0;
      bad_w   = 1'b0;
      bad_wt  = 1'b0;
      bad_g   = 1'b0;
      for (int i = 0; i < size; i++) begin
        for (int j = 0; j < i; j++) begin
          n = base_lw + tri_idx(i, j);
          bad_l |= mismatch_note($sformatf("%s L[%0d][%0d] of matrix %0d", tag, i, j, mat),
                                 signmag(snap_sign[mat][n], snap_mag[mat][n*48+:48]),
                                 lms_ref_value(4, mat, i * 7 + j));
          bad_w |= mismatch_note($sformatf("%s W[%0d][%0d] of matrix %0d", tag, i, j, mat),
                                 signmag(dut.u_ldl.lw_sign[n], dut.u_ldl.lw_mag[n*48+:48]),
                                 lms_ref_value(6, mat, i * 7 + j));
          bad_wt |= mismatch_note($sformatf("%s Wt[%0d][%0d] of matrix %0d", tag, i, j, mat),
                                  sext(64'(dut.u_ldl.wt[n*24+:24]), 24),
                                  lms_ref_value(7, mat, i * 7 + j));
        end
        bad_wt |= mismatch_note($sformatf("%s Wt[%0d][%0d] of matrix %0d", tag, i, i, mat),
                                65536, lms_ref_value(7, mat, i * 7 + i));
        bad_d |= mismatch_note($sformatf("%s D[%0d] of matrix %0d", tag, i, mat),
                               longint'({16'd0, dut.u_ldl.d_mag[(base_d+i)*48+:48]}),
                               lms_ref_value(5, mat, i));
        bad_g |= mismatch_note($sformatf("%s g[%0d] of matrix %0d", tag, i, mat),
                               sext(64'(dut.u_ldl.g_val[(base_d+i)*6+:6]), 6),
                               lms_ref_value(8, mat, i));
      end
      check(!bad_l, $sformatf("%s L of matrix %0d", tag, mat));
      check(!bad_d, $sformatf("%s D of matrix %0d", tag, mat));
      check(!bad_w, $sformatf("%s W of matrix %0d", tag, mat));
      check(!bad_wt, $sformatf("%s Wt of matrix %0d", tag, mat));
      check(!bad_g, $sformatf("%s g of matrix %0d", tag, mat));
    end
  endtask

  task automatic check_passes(input string tag, input int passes);
    bit bad;
    check(pass_seen == passes, $sformatf("%s %0d passes ran (%0d seen)", tag, passes, pass_seen));
    for (int p = 0; p < passes && p < pass_seen; p++) begin
      bad = 1'b0;
      for (int t = 0; t < TERMS; t++) begin
        bad |= mismatch_note($sformatf("%s pass %0d a_re[%0d]", tag, p, t),
                             sext(64'(pass_state[p][t*80+:40]), 40),
                             lms_ref_value(9, 0, p * 47 + t));
        bad |= mismatch_note($sformatf("%s pass %0d a_im[%0d]", tag, p, t),
                             sext(64'(pass_state[p][t*80+40+:40]), 40),
                             lms_ref_value(10, 0, p * 47 + t));
      end
      check(!bad, $sformatf("%s state a after pass %0d", tag, p + 1));
    end
    check(core_vsat == lms_ref_value(13, 0, 0), $sformatf(
          "%s V_SAT %0d (expected %0d)", tag, core_vsat, lms_ref_value(13, 0, 0)));
  endtask

  task automatic check_dc(input string tag);
    bit bad;
    bad = 1'b0;
    check(dc_count == TERMS && dc_order_ok && dc_last_ok, $sformatf(
          "%s %0d dc terms in order with the last flag", tag, dc_count));
    for (int t = 0; t < TERMS; t++) begin
      bad |= mismatch_note($sformatf("%s dc_re[%0d]", tag, t), sext(64'(dc_re_got[t]), 57),
                           lms_ref_value(11, 0, t));
      bad |= mismatch_note($sformatf("%s dc_im[%0d]", tag, t), sext(64'(dc_im_got[t]), 57),
                           lms_ref_value(12, 0, t));
    end
    check(!bad, {tag, " every dc term"});
  endtask

  // ONE BLOCK
  // abort_phase 1 to 4 aborts the pre-pass, whitening, main passes or mapping after
  // abort_after clocks, and the block ends there.
  task automatic run_block(input string tag, input int seed, input int kind, input int level_cdb,
                           input int shift, input longint step, input int passes,
                           input int gaps, input int abort_phase = 0,
                           input int abort_after = 0, input int sum_shift = 0);
    int  reject;
    bit  seen;
    bit  got_reject;
    longint word;
    watch(tag);
    reports = 0;
    reject  = lms_ref_block(seed, kind, level_cdb, CROSS_EN, shift, step, passes, sum_shift);
    for (int s = 0; s < SAMPLES; s++) begin
      word = lms_ref_x(s);
      x_mem[s] = word[31:0];
      word = lms_ref_e0(s);
      e0_mem[s] = word[39:0];
    end
    gap_pct    = gaps;
    lms_shift  = shift[23:0];
    lms_step   = step[34:0];
    lms_passes = passes[2:0];

    // pre-pass
    pulse(lms_pre_start);
    if (abort_phase == 1) begin
      abort_now(tag, abort_after);
      return;
    end
    wait_for(0, {tag, " pre-pass"}, seen);
    check(seen, {tag, " pre-pass ended"});
    if (!seen) return;
    @(negedge clk);
    check_prepass(tag);

    // whitening, from sums shifted down when saturation is wanted
    if (sum_shift != 0) begin
      for (int m = 0; m < 28; m++) made_sums[m*50+:50] = lms_ref_value(16, 0, m);
      force dut.pre_sums = made_sums;
    end
    pulse(lms_whiten_start);
    if (abort_phase == 2) begin
      abort_now(tag, abort_after);
      return;
    end
    whiten_wait(seen, got_reject);
    if (sum_shift != 0) release dut.pre_sums;
    check(seen, {tag, " whitening ended"});
    if (!seen) return;
    check(got_reject == (reject != 0), $sformatf(
          "%s WHITEN rejection %0d (expected %0d)", tag, got_reject, reject));
    if (reject != 0 || got_reject) return;
    @(negedge clk);
    check_whitening(tag);

    // main passes
    pass_seen = 0;
    pulse(lms_run_start);
    if (abort_phase == 3) begin
      abort_now(tag, abort_after);
      return;
    end
    wait_for(1, {tag, " main passes"}, seen);
    check(seen, {tag, " main passes ended"});
    if (!seen) return;
    @(negedge clk);
    check_passes(tag, (passes == 0) ? 1 : (passes > TMO_ADP_PASSES_MAX) ? TMO_ADP_PASSES_MAX : passes);

    // coefficient change
    dc_count    = 0;
    dc_order_ok = 1'b1;
    dc_last_ok  = 1'b1;
    pulse(lms_dc_start);
    if (abort_phase == 4) begin
      abort_now(tag, abort_after);
      return;
    end
    repeat (TERMS + 20) @(posedge clk);
    @(negedge clk);
    check_dc(tag);
    $display("%s: error against double precision: dc %.3e (%.3e with v clipped)", tag,
             lms_ref_dc_rel_err(), lms_ref_dc_rel_err_clip());
    $display("%s: error against double precision: effect of dc %.3e, state a %.3e", tag,
             lms_ref_effect_rel_err(), lms_ref_a_rel_err());
  endtask

  task automatic whiten_wait(output bit seen, output bit got_reject);
    int clocks;
    seen       = 1'b0;
    got_reject = 1'b0;
    clocks     = 0;
    while (clocks < BLOCK_CLOCKS) begin
      @(posedge clk);
      if (core_whiten_done || core_whiten_reject) begin
        seen       = 1'b1;
        got_reject = core_whiten_reject;
        whiten_clocks = clocks;
        return;
      end
      clocks++;
    end
    $display("FAIL timeout waiting for the whitening");
  endtask

  // Aborts after a number of clocks and checks that the core stays silent and idle.
  task automatic abort_now(input string tag, input int after);
    int pulses;
    repeat (after) @(posedge clk);
    @(negedge clk);
    lms_abort = 1'b1;
    @(negedge clk);
    lms_abort = 1'b0;
    pulses = 0;
    repeat (DIV_CLK + 40) begin
      @(posedge clk);
      if (core_pre_done || core_whiten_done || core_whiten_reject || core_run_done
          || core_dc_valid || lms_str_ready)
        pulses++;
    end
    check(pulses == 0 && dut.state == 0, $sformatf("%s abort leaves the core idle", tag));
  endtask

  // WHITENING ALONE
  // The order-pair sums are replaced by made-up ones, which reach the rejection paths.

  task automatic run_whiten(input string tag, input int seed, input int mode,
                            input int want_reject);
    int reject;
    bit seen;
    bit got_reject;
    watch(tag);
    reports = 0;
    reject  = lms_ref_whiten(seed, mode, CROSS_EN);
    if (want_reject >= 0) begin
      check(reject == want_reject, $sformatf("%s reference rejects %0d as planned", tag, reject));
    end
    for (int m = 0; m < 28; m++) made_sums[m*50+:50] = lms_ref_value(3, 0, m);
    force dut.pre_sums = made_sums;
    pulse(lms_whiten_start);
    whiten_wait(seen, got_reject);
    release dut.pre_sums;
    check(seen, {tag, " whitening ended"});
    if (!seen) return;
    check(got_reject == (reject != 0), $sformatf(
          "%s WHITEN rejection %0d (expected %0d)", tag, got_reject, reject));
    if (reject != 0 || got_reject) return;
    @(negedge clk);
    check_whitening(tag);
  endtask

  // CLOCKS PER PHASE
  int t_start;

  task automatic timed_block(input string tag, input int seed, input int kind, input int passes);
    int  reject;
    bit  seen;
    bit  got_reject;
    longint word;
    int t_pre, t_whiten, t_run, t_dc;
    watch(tag);
    reports = 0;
    reject  = lms_ref_block(seed, kind, -1600, CROSS_EN, SHIFT_PROTO, STEP_PROTO, passes, 0);
    for (int s = 0; s < SAMPLES; s++) begin
      word = lms_ref_x(s);
      x_mem[s] = word[31:0];
      word = lms_ref_e0(s);
      e0_mem[s] = word[39:0];
    end
    gap_pct    = 0;
    lms_shift  = SHIFT_PROTO[23:0];
    lms_step   = STEP_PROTO[34:0];
    lms_passes = passes[2:0];
    t_start    = int'($time / 2);
    pulse(lms_pre_start);
    wait_for(0, {tag, " pre-pass"}, seen);
    t_pre = int'($time / 2) - t_start;
    t_start = int'($time / 2);
    pulse(lms_whiten_start);
    whiten_wait(seen, got_reject);
    t_whiten = int'($time / 2) - t_start;
    t_start = int'($time / 2);
    pass_seen = 0;
    pulse(lms_run_start);
    wait_for(1, {tag, " main passes"}, seen);
    t_run = int'($time / 2) - t_start;
    dc_count = 0;
    t_start = int'($time / 2);
    pulse(lms_dc_start);
    while (!(core_dc_valid && core_dc_last)) @(posedge clk);
    t_dc = int'($time / 2) - t_start;
    check(seen && !got_reject, {tag, " timed block ran to the end"});
    $display("%s: clocks pre-pass %0d, whitening %0d, %0d main passes %0d, mapping %0d", tag,
             t_pre, t_whiten, passes, t_run, t_dc);
  endtask

  // TESTS
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // Degenerate blocks, which the whitening rejects.
    run_block("zero input", seed, K_ZERO, -1600, SHIFT_PROTO, STEP_PROTO, 1, 10);
    run_block("single tone", seed, K_TONE, -1600, SHIFT_PROTO, STEP_PROTO, 1, 0);

    // Full blocks.
    run_block("gauss", seed, K_GAUSS, -1600, SHIFT_PROTO, STEP_PROTO, 1, 0);
    run_block("filtered, gaps", seed + 1, K_FILTERED, -1600, SHIFT_PROTO, STEP_PROTO, 2, 30);
    run_block("tones", seed + 2, K_TONES, -1300, 'h754321, STEP_PROTO, 1, 5);
    run_block("edge steps", seed + 3, K_FILTERED, -900, 'h433221, STEP_EDGE, 1, 0);
    run_block("three passes", seed + 6, K_GAUSS, -1600, SHIFT_PROTO, STEP_PROTO, 3, 50);
    run_block("passes field zero", seed + 7, K_TONES, -1600, SHIFT_PROTO, STEP_PROTO, 0, 0);
    run_block("passes field six", seed + 8, K_FILTERED, -1600, SHIFT_PROTO, STEP_PROTO, 6, 0);

    // Saturation: an error far above the reference saturates BLK_ERR, and a whitening made
    // from sums 2^-10 of the block's own with steps of 2^-6 saturates v, e and a.
    run_block("error above reference", seed, K_BIG_ERROR, -4000, SHIFT_PROTO, STEP_PROTO, 1, 0);
    run_block("saturation", seed + 9, K_GAUSS, -1600, SHIFT_PROTO, STEP_FAST, 2, 0, 0, 0, 10);

    // Whitening of made-up sums: well-conditioned and nearly collinear matrices, then an
    // indefinite matrix, Wt saturation, a zero order, D <= 0 near the S50 limit, M' saturation,
    // divider saturation, L saturation and W saturation.
    for (int s = 1; s <= 3; s++) begin
      run_whiten($sformatf("made-up Gram %0d", s), s, 0, 0);
      run_whiten($sformatf("made-up collinear %0d", s), s, 1, 0);
      run_whiten($sformatf("made-up common part %0d", s), s + 3, 8, -1);
    end
    run_whiten("indefinite", seed, 2, 1);
    run_whiten("Wt saturation", seed, 3, 1);
    run_whiten("zero order", seed, 4, 1);
    run_whiten("near the S50 limit", seed, 5, 1);
    run_whiten("M' saturation", seed, 6, 1);
    run_whiten("divider saturation", 1, 7, 1);
    run_whiten("L saturation", 161, 8, 1);
    run_whiten("W saturation", 33, 8, 1);

    // Aborts in every phase, each followed by a clean block.
    run_block("abort pre-pass", seed, K_GAUSS, -1600, SHIFT_PROTO, STEP_PROTO, 1, 0, 1, 700);
    run_block("abort whitening", seed, K_GAUSS, -1600, SHIFT_PROTO, STEP_PROTO, 1, 0, 2, 400);
    run_block("abort main pass", seed, K_GAUSS, -1600, SHIFT_PROTO, STEP_PROTO, 2, 0, 3, 9000);
    run_block("abort mapping", seed, K_GAUSS, -1600, SHIFT_PROTO, STEP_PROTO, 1, 0, 4, 5);
    run_block("after aborts", seed + 4, K_GAUSS, -1600, SHIFT_PROTO, STEP_PROTO, 1, 10);

    timed_block("timing", seed + 5, K_GAUSS, 1);

    // The lower limit H on the whitening must have been taken by some order.
    $display("orders at the whitening limit H: %0d", lms_ref_half_limited());
    check(lms_ref_half_limited() > 0, "an order took the whitening limit H");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
