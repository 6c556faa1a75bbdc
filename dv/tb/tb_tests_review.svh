// Directed tests of review cases: a reset in saturating traffic, syncs at the
// engine's push and around the capture arm, a weak correlation peak and more
// than one main pass.

localparam [11:0] TB_ADP_CAP_START_HI = TMO_REG_ADP_BASE + 12'h00C;
localparam [11:0] TB_ADP_COARSE_LAG = TMO_REG_ADP_BASE + 12'h044;
localparam [11:0] TB_ADP_DELAY = TMO_REG_ADP_BASE + 12'h048;
localparam [11:0] TB_ADP_GINV_RE = TMO_REG_ADP_BASE + 12'h04C;
localparam [11:0] TB_ADP_GINV_IM = TMO_REG_ADP_BASE + 12'h050;
localparam [11:0] TB_ADP_PWR = TMO_REG_ADP_BASE + 12'h054;
localparam [11:0] TB_ADP_LAST_START_LO = TMO_REG_ADP_BASE + 12'h060;

localparam integer TB_ST_IDLE = 0;
localparam integer TB_ST_ARMED = 1;
localparam integer TB_ST_PREPASS = 4;
localparam integer TB_ST_WRITE = 7;
localparam integer TB_ST_PUSH = 8;
localparam integer TB_ST_REVERT = 9;

localparam integer TB_REJ_PEAK = 10;
localparam integer TB_REJ_GAIN = 11;

// Saturating coefficients and traffic in flight when rst_n falls. After the
// release every counter starts from zero and counts only the lanes of beats
// accepted from then on.
class tb_test_reset_sat extends tb_test;

  function new(tb_env env);
    super.new(env, "reset_sat");
  endfunction

  // Corner input with every power shifted by 15 and a coefficient near two,
  // so every lane saturates in all three counters
  task saturate(string what);
    tb_axil_op op;
    longint unsigned fires;
    drain();
    write_reg(TMO_REG_SHIFT, 32'h00FF_FFFF);
    set_coef(1, 0, 131071, 0);
    env.stream.data_mode = TB_DATA_CONST;
    env.stream.const_sample = {16'h7FFF, 16'h7FFF};
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    env.stream.txon_mode = TB_TXON_HIGH;
    fires = env.trk.fires;
    push_expect(1'b1, count() + 100, TB_OKAY, {what, ": swap to the large bank"});
    start_traffic();
    wait_fires(fires + 1, {what, ": swap to the large bank"});
    tick(TMO_LATENCY + 40);
    for (int counter = 0; counter < 3; counter++) begin
      rd(TMO_REG_SAT_BFG + 12'(4 * counter), op);
      if (op.rdata == 32'h0)
        env.sb.intent($sformatf("%s: saturation counter %0d did not count before the reset", what,
                                counter));
    end
  endtask

  // rst_n low for the given clocks with the pipeline full of saturating
  // beats. With beats_after set the same input comes again from the first
  // clock after the release, which saturates only at the output now that
  // the shifts and banks are back at their reset values.
  task reset_in_traffic(int clocks, bit beats_after, string what);
    longint unsigned beats;
    env.request_reset(clocks);
    if (!beats_after) env.stream.enable = 1'b0;
    tick();
    if (env.vif.rst_n !== 1'b0) env.sb.intent({what, ": reset was not asserted"});
    beats = env.trk.beats;
    wait_ready();
    if (beats_after) tick(200);
    drain();
    beats = env.trk.beats - beats;
    if (beats_after && beats == 0) env.sb.intent({what, ": no beat after the release"});
    if (!beats_after && beats != 0)
      env.sb.intent($sformatf("%s: %0d beats after the release", what, beats));

    expect_reg(TMO_REG_SAT_BFG, 32'hFFFF_FFFF, 32'h0, {what, ": SAT_BFG"});
    expect_reg(TMO_REG_SAT_CNV, 32'hFFFF_FFFF, 32'h0, {what, ": SAT_CNV"});
    expect_reg(TMO_REG_SAT_OUT, 32'hFFFF_FFFF, 32'(2 * beats), {what, ": SAT_OUT"});
    expect_reg(TMO_REG_STATUS, 32'h7 << TMO_ST_SAT_BFG, 32'(beats_after) << TMO_ST_SAT_OUT,
               {what, ": STATUS"});
    write_reg(TMO_REG_STATUS, 32'hFFFF_FFFF);
  endtask

  virtual task body();
    int clocks[4] = '{1, 2, 5, 8};
    for (int round = 0; round < 4; round++) begin
      saturate($sformatf("round %0d", round));
      reset_in_traffic(clocks[round], round % 2 == 1,
                       $sformatf("reset of %0d clocks in round %0d", clocks[round], round));
    end
  endtask

endclass

// A train of syncs that move the count, swept over the engine's push from
// its write-back on. Each sync meets the push at another clock: while the
// index is formed, in the check, at the verdict, between the verdict and the
// arm, or after the arm with the entry queued. The engine must abandon the
// push or its entry, push the same swap again and go on, with no halt, no
// rejected push and no abandoned entry firing.
class tb_test_adp_sync_push extends tb_test_adp;

  // Cases reached, from the push request and capture arm of tb_adp_probe
  int              held_at          [8];
  int              after_fall       [16];
  int              verdict_to_arm;
  int              queued;
  int              elsewhere;
  bit              watching;
  bit              push_prev;
  bit              cancelled;
  bit              fall_accepted;
  longint unsigned rise_edge;
  longint unsigned fall_edge;
  longint unsigned arm_edge;

  function new(tb_env env);
    super.new(env, "adp_sync_push");
    max_cycles = 3 * TB_BLOCK_CLOCKS;
  endfunction

  // Classifies every moving sync against the engine's last push request. The
  // pins of an edge show the request and the arm pulse of the clock that the
  // edge ends, and the tracker the sync that moved the count at that edge.
  task watch();
    tb_pins_t p;
    longint unsigned e;
    longint unsigned since;
    while (watching) begin
      tick();
      p = env.pins;
      e = env.cycle;
      if (p.eng_push && !push_prev) begin
        rise_edge = e;
        cancelled = 1'b0;
      end
      if (!p.eng_push && push_prev) begin
        fall_edge = e;
        fall_accepted = !cancelled;
      end
      if (p.eng_arm) arm_edge = e;
      push_prev = p.eng_push;
      if (env.trk.ev_moved) begin
        if (p.eng_push) begin
          cancelled = 1'b1;
          if (e - rise_edge < 8) held_at[e-rise_edge]++;
        end else if (fall_accepted) begin
          since = e - fall_edge;
          after_fall[since < 15 ? since : 15]++;
          if (arm_edge >= fall_edge && arm_edge < e) queued++;
          else verdict_to_arm++;
        end else begin
          elsewhere++;
        end
        fall_accepted = 1'b0;
      end
    end
  endtask

  // Polls ADP_STATUS until the engine is in its write-back or push
  task wait_write_back(string what);
    bit [31:0] value;
    bit exact;
    longint unsigned start;
    start = env.cycle;
    forever begin
      read_status(value, exact);
      if (int'(value[3:0]) == TB_ST_WRITE || int'(value[3:0]) == TB_ST_PUSH) return;
      if (env.cycle - start > longint'(TB_BLOCK_CLOCKS)) begin
        env.sb.intent($sformatf("%s: no write-back seen, last ADP_STATUS 0x%08h", what, value));
        return;
      end
      tick(4);
    end
  endtask

  virtual task body();
    tb_axil_op op;
    bit [31:0] value;
    bit exact;
    longint unsigned idx;
    int period;
    setup_engine();
    tick(200);
    start_cont("continuous start");
    wait_write_back("first block");
    write_reg(TMO_REG_STATUS, 32'hFFFF_FFFF);
    set_sync_load(count() + 64'd100000);
    watching = 1'b1;
    fork
      watch();
    join_none

    // Three syncs at each spacing from 4 to 15 clocks, 180 in all. Every
    // sync after the first moves the count back to the same load value.
    period = 4;
    for (int i = 0; i < 180; i++) begin
      env.stream.sync_next = 1'b1;
      tick(period);
      if (i % 3 == 2) period = period == 15 ? 4 : period + 1;
    end
    expect_status(TMO_ST_SWAP_FIRED, 1'b0, "no abandoned engine entry fired");
    expect_status(TMO_ST_ADP_HALTED, 1'b0, "no halt in the sync train");
    expect_status(TMO_ST_SWAP_REJECTED, 1'b0, "no engine push rejected");
    tick(60);
    watching = 1'b0;
    tick(2);
    $display("%s: moving syncs with the push request held, by clocks from its rise: %p", name,
             held_at);
    $display("%s: moving syncs after an accepted push, by clocks from the verdict: %p", name,
             after_fall);
    $display("%s: %0d syncs up to the arm, %0d with the entry queued, %0d elsewhere", name,
             verdict_to_arm, queued, elsewhere);
    if (held_at[1] + held_at[2] + held_at[3] == 0)
      env.sb.intent("no sync met an engine push in its check");
    if (verdict_to_arm == 0) env.sb.intent("no sync fell between an accepted push and its arm");
    if (queued == 0) env.sb.intent("no sync met a queued engine entry after the arm");

    // the swap pushed after the train fires at its index
    read_status(value, exact);
    if (!value[TB_ADP_BUSY] || value[TB_ADP_HALTED])
      env.sb.intent($sformatf("engine not busy after the sync train, ADP_STATUS 0x%08h", value));
    read64(TB_ADP_LAST_SWAP_LO, idx);
    wait_count_past(idx + 1, "engine swap after the sync train");
    tick(4);
    expect_status(TMO_ST_SWAP_FIRED, 1'b1, "engine swap fired after the sync train");
    expect_active(1, "bank 1 active after the engine swap");
    write_reg(TMO_REG_STATUS, 32'hFFFF_FFFF);

    // the next block goes on to its push
    wait_status(TMO_ST_ADP_DONE, "block after the sync train");
    expect_status(TMO_ST_ADP_HALTED, 1'b0, "no halt in the second block");
    expect_status(TMO_ST_SWAP_REJECTED, 1'b0, "no push rejected in the second block");
    abort("abort after the second block");
    wait_settled("idle after the abort");
    expect_reg(TB_ADP_STATUS, 32'h7FF, 32'h0, "idle and not halted after the abort");
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h2, "two blocks written");
    for (int reason = 1; reason <= TB_REJ_REASONS; reason++) begin
      rd(TB_ADP_REJ_BASE + 12'(4 * (reason - 1)), op);
    end
    read_banks();
  endtask

endclass

// An observation of full-power noise, unrelated to the downlink, fails the
// peak test before any division
class tb_test_adp_peak extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_peak");
    max_cycles = TB_BLOCK_CLOCKS;
  endfunction

  virtual task body();
    tb_axil_op op;
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    env.stream.data_mode = TB_DATA_GAUSS;
    env.stream.obs_loop = 1'b0;
    env.stream.obs_pct = 100;
    write_reg(TMO_REG_SHIFT, TB_ADP_SHIFT);
    fill_shadow();
    tick(200);
    start_single(count() + 400, "single-block start");
    wait_settled("peak rejection");
    expect_rejection(TB_REJ_PEAK, "observation unrelated to the downlink");
    expect_reg(TB_ADP_STATUS, 32'hFFF, 32'h0, "idle and not halted after the rejection");
    expect_reg(TB_ADP_REJ_BASE + 12'(4 * (TB_REJ_GAIN - 1)), 32'hFFFF_FFFF, 32'h0,
               "no GAIN rejection");
    expect_reg(TB_ADP_REJ_BASE + 12'(4 * (TB_REJ_POWER - 1)), 32'hFFFF_FFFF, 32'h0,
               "no POWER rejection");
    rd(TB_ADP_PWR, op);
    if (op.rdata < 32'd10737)
      env.sb.intent($sformatf("PWR %0d below the power floor, so POWER should have come first",
                              op.rdata));
    rd(TB_ADP_COARSE_LAG, op);

    // the delay and gain come from divisions that the peak test stops
    expect_reg(TB_ADP_DELAY, 32'hFFFF_FFFF, 32'h0, "no delay estimate");
    expect_reg(TB_ADP_GINV_RE, 32'hFFFF_FFFF, 32'h0, "no gain estimate, real part");
    expect_reg(TB_ADP_GINV_IM, 32'hFFFF_FFFF, 32'h0, "no gain estimate, imaginary part");
    expect_status(TMO_ST_ADP_DONE, 1'b0, "no candidate");
    expect_status(TMO_ST_ADP_HALTED, 1'b0, "no halt");
    expect_banks("banks after the peak rejection");
  endtask

endclass

// Syncs between the capture arm and the start beat reject the block with
// SYNC, a sync that reloads the count does not, and a start index behind the
// count gives CAP_ERROR alone whatever clock a sync takes around the arm
class tb_test_adp_arm_sync extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_arm_sync");
    max_cycles = 60000;
  endfunction

  // Polls ADP_STATUS until the capture is armed and waits for its start
  task wait_armed(string what);
    bit [31:0] value;
    bit exact;
    for (int i = 0; i < 200; i++) begin
      read_status(value, exact);
      if (int'(value[3:0]) == TB_ST_ARMED) return;
      tick(2);
    end
    env.sb.intent($sformatf("%s: capture not armed, ADP_STATUS 0x%08h", what, value));
  endtask

  // A single-block start at idx and one sync between the arm and the start
  // beat: at once, in the middle of the wait, or on the beat two samples
  // before the start. The data are zero, so a block that is not rejected
  // with SYNC ends with POWER.
  task single(int when, longint load, int reason, string what);
    longint unsigned idx;
    idx = count() + 3000;
    set_sync_load(when == 2 ? idx + load : longint'(load));
    start_single(idx, {what, ": single-block start"});
    wait_armed(what);
    case (when)
      0: sync_on_next_beat();
      1: begin
        tick(700);
        sync_on_next_beat();
      end
      default: begin
        env.stream.sync_at = idx - 2;
        env.stream.sync_at_armed = 1'b1;
      end
    endcase
    wait_idle(what);
    expect_rejection(reason, what);
    expect_reg(TB_ADP_STATUS, 32'hFFF, 32'h0, {what, ": idle and not halted"});
    expect_status(TMO_ST_CAP_ERROR, 1'b0, {what, ": no CAP_ERROR"});
    expect_status(TMO_ST_ADP_DONE, 1'b0, {what, ": no candidate"});
  endtask

  // A start behind the count and a sync pulse offset clocks after the
  // accept edge of the start write (-1: one clock before it)
  task behind(int offset, bit backward, string what);
    tb_axil_op op;
    longint unsigned idx;
    idx = count() - 3000;
    set_sync_load(backward ? count() - 1000 : count() + 20000);
    write64(TB_ADP_CAP_START_LO, idx);
    env.host.zero_wait_pct = 100;
    if (offset < 0) env.stream.sync_next = 1'b1;
    op = post_write(TB_ADP_CTRL, 32'h1);
    while (!op.accepted) tick();
    if (offset >= 0) begin
      tick(offset);
      env.stream.sync_next = 1'b1;
    end
    wait_op(op);
    env.host.zero_wait_pct = 50;
    expect_resp(op, TB_OKAY, {what, ": start"});
    tick(20);
    expect_reg(TB_ADP_STATUS, 32'hFFF, 32'h0, {what, ": idle and not halted"});
    expect_reg(TB_ADP_CTRL, 32'h1, 32'h0, {what, ": ENABLE cleared"});
    expect_status(TMO_ST_CAP_ERROR, 1'b1, {what, ": CAP_ERROR"});
    expect_status(TMO_ST_BLK_REJECTED, 1'b0, {what, ": no rejection"});
    expect_no_rejections(what);
  endtask

  virtual task body();
    bit [31:0] value;
    bit exact;
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    env.stream.obs_pct = 100;
    env.stream.data_mode = TB_DATA_CONST;
    env.stream.const_sample = 32'h0;
    fill_shadow();
    tick(200);

    // start behind the count, with a sync around the arm
    for (int offset = -1; offset <= 5; offset++) begin
      behind(offset, offset % 2 == 0, $sformatf("start behind, sync %0d clocks after the start",
                                                 offset));
    end

    // single block: forward and backward jumps, and a reload
    single(0, count() + 500000, TB_REJ_SYNC, "forward jump after the arm");
    single(1, count() + 1000, TB_REJ_SYNC, "backward jump that leaves the start ahead");
    single(2, 10, TB_REJ_SYNC, "jump on the beat two samples before the start");
    single(2, -2, TB_REJ_POWER, "reload on the beat two samples before the start");

    // continuous: rejected, armed again and the next capture taken
    write_reg(TB_ADP_CAP_LEAD, 32'd4000);
    set_sync_load(count() + 64'd700000);
    start_cont("continuous start");
    wait_armed("continuous arm");
    sync_on_next_beat();
    wait_status(TMO_ST_BLK_REJECTED, "continuous block rejected");
    expect_rejection(TB_REJ_SYNC, "continuous block with a sync after the arm");
    read_status(value, exact);
    if (!value[TB_ADP_BUSY] || value[TB_ADP_HALTED])
      env.sb.intent($sformatf("engine not busy after the rejection, ADP_STATUS 0x%08h", value));
    wait_status(TMO_ST_BLK_REJECTED, "next continuous block rejected");
    expect_rejection(TB_REJ_POWER, "next continuous block");
    abort("abort of the continuous run");
    wait_settled("idle after the continuous run");
    expect_status(TMO_ST_ADP_HALTED, 1'b0, "no halt in the continuous run");
    expect_banks("banks after the rejections");
  endtask

endclass

// The last rejection reason stays in ADP_STATUS until the next accepted
// start, which clears it with the halt state and the flags
class tb_test_adp_reason extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_reason");
  endfunction

  virtual task body();
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    env.stream.obs_pct = 100;
    env.stream.data_mode = TB_DATA_CONST;
    env.stream.const_sample = 32'h0;
    tick(200);
    start_single(count() + 400, "block of zero samples");
    wait_idle("POWER rejection");
    expect_rejection(TB_REJ_POWER, "block of zero samples");
    wait_settled("idle after the rejection");
    expect_reg(TB_ADP_STATUS, 32'hF << TB_ADP_REASON_LSB, 32'(TB_REJ_POWER) << TB_ADP_REASON_LSB,
               "last reason after the rejection");

    // armed far ahead, then aborted
    start_single(count() + 20000, "start far ahead");
    expect_reg(TB_ADP_STATUS, 32'hF << TB_ADP_REASON_LSB, 32'h0,
               "no reason while armed");
    abort("abort of the armed run");
    wait_settled("idle after the abort");
    expect_reg(TB_ADP_STATUS, 32'hF << TB_ADP_REASON_LSB, 32'h0,
               "no reason after the abort");

    // a start behind the count ends with CAP_ERROR
    start_single(count() - 1000, "start behind the count");
    tick(20);
    expect_status(TMO_ST_CAP_ERROR, 1'b1, "CAP_ERROR");
    wait_settled("idle after CAP_ERROR");
    expect_reg(TB_ADP_STATUS, 32'hF << TB_ADP_REASON_LSB, 32'h0,
               "no reason after CAP_ERROR");
  endtask

endclass

// A revert push met by a train of syncs, one every other clock, and by an
// abort in its check, then the revert entry followed by host pushes and a
// sync that moves it. The stream stops with the last sync of the train, so
// the revert joins at the count that sync loaded and waits at the head.
class tb_test_adp_rev_sync extends tb_test_adp;

  bit train;

  function new(tb_env env);
    super.new(env, "adp_rev_sync");
    max_cycles = 3 * TB_BLOCK_CLOCKS;
  endfunction

  // A sync on every other clock while train is set, the last one on a beat
  // after which the stream stops
  task sync_train();
    while (train) begin
      env.stream.sync_next = 1'b1;
      tick(2);
    end
    env.stream.sync_next = 1'b1;
    tick();
    env.stream.enable = 1'b0;
    tick(3);
  endtask

  virtual task body();
    bit [31:0] value;
    bit exact;
    tb_axil_op op;
    longint unsigned load;
    setup_engine();
    tick(200);
    start_cont("continuous start");

    // the second block copies ERR_BOUND 0 and halts on its pre-pass
    wait_state(TB_ST_CAPTURE, "first capture");
    write_reg(TB_ADP_ERR_BOUND, 32'h0);
    wait_status(TMO_ST_ADP_DONE, "first block pushed");
    wait_state(TB_ST_PREPASS, "pre-pass of the second block");

    // syncs from the pre-pass on, so the revert push restarts at each one
    load = count() + 64'd50000;
    set_sync_load(load);
    train = 1'b1;
    fork
      sync_train();
    join_none
    wait_state(TB_ST_REVERT, "revert push", 20000);
    tick(40);
    read_status(value, exact);
    if (int'(value[3:0]) != TB_ST_REVERT || !value[TB_ADP_BUSY])
      env.sb.intent($sformatf("revert push not held by the syncs, ADP_STATUS 0x%08h", value));
    expect_reg(TMO_REG_SWAP_STATUS, 32'h1 << TMO_SWS_PUSH_BUSY, 32'h1 << TMO_SWS_PUSH_BUSY,
               "revert push in check under the syncs");
    wr(TB_ADP_CTRL, 32'h0, op);
    expect_resp(op, TB_OKAY, "abort in the revert check");
    tick(20);
    read_status(value, exact);
    if (!value[TB_ADP_BUSY])
      env.sb.intent($sformatf("engine idle before the revert verdict, ADP_STATUS 0x%08h", value));
    train = 1'b0;
    tick(40);

    // the revert joins, the engine ends the aborted run, and the entry waits
    wait_settled("idle after the revert verdict");
    expect_reg(TB_ADP_STATUS, 32'h7F0, 32'h1 << TB_ADP_REV_PUSHED,
               "not busy, not halted, revert pushed");
    expect_queue(1, 1, "revert entry queued after the abort");
    expect_status(TMO_ST_SWAP_REJECTED, 1'b0, "revert push accepted");

    // host entries behind the revert, then a sync that moves it to L + 64:
    // L + 64 goes with the revert moved, L + 66 and L + 300 stay
    load = count() + 64'd20000;
    push_expect(1'b0, load + 64, TB_OKAY, "host push at L + 64 behind the revert");
    push_expect(1'b1, load + 66, TB_OKAY, "host push at L + 66");
    push_expect(1'b0, load + 300, TB_OKAY, "host push at L + 300");
    expect_queue(4, 1, "revert and three host entries");
    set_sync_load(load);
    tick(4);
    write_reg(TMO_REG_STATUS, 32'hFFFF_FFFF);
    env.stream.sync_gap_next = 1'b1;
    tick(2);
    start_traffic();
    tick(4);
    expect_status(TMO_ST_SWAP_FIRED, 1'b0, "nothing fired before L + 64");
    expect_queue(3, 1, "revert moved, L + 64 dropped");
    expect_status(TMO_ST_SWAP_LATE, 1'b1, "SWAP_LATE for L + 64");
    wait_count_past(load + 302, "last host entry");
    tick(4);
    expect_queue(0, 0, "every entry fired");
    expect_status(TMO_ST_SWAP_FIRED, 1'b1, "revert and host entries fired");
    expect_active(0, "bank 0 active after the last host entry");
    read_banks();
  endtask

endclass

// A block with more than one main pass, compared bit for bit with the model
class tb_test_adp_passes extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_passes");
    max_cycles = 2 * TB_BLOCK_CLOCKS;
  endfunction

  virtual task body();
    tb_axil_op op;
    setup_engine();
    write_reg(TB_ADP_LMS_CFG, 32'h703);
    tick(200);
    start_single(count() + 400, "single-block start with three passes");
    wait_settled("block with three passes", 2 * TB_BLOCK_CLOCKS);
    expect_reg(TB_ADP_STATUS, 32'hFFF, 32'h0, "idle and not halted");
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h1, "one block written");
    expect_reg(TB_ADP_LMS_CFG, 32'hFFFF_FFFF, 32'h703, "LMS_CFG");
    expect_status(TMO_ST_ADP_DONE, 1'b1, "ADP_DONE");
    expect_no_rejections("three passes");
    rd(TB_ADP_BLK_ERR, op);
    rd(TB_ADP_COEF_NORM, op);
    read_banks();
  endtask

endclass

// NAMED REVIEW TESTS
function automatic tb_test tb_make_review_test(string name, tb_env env);
  tb_test_reset_sat reset_sat;
  tb_test_adp_sync_push adp_sync_push;
  tb_test_adp_peak adp_peak;
  tb_test_adp_arm_sync adp_arm_sync;
  tb_test_adp_passes adp_passes;
  tb_test_adp_reason adp_reason;
  tb_test_adp_rev_sync adp_rev_sync;
  case (name)
    "reset_sat": begin
      reset_sat = new(env);
      return reset_sat;
    end
    "adp_sync_push": begin
      adp_sync_push = new(env);
      return adp_sync_push;
    end
    "adp_peak": begin
      adp_peak = new(env);
      return adp_peak;
    end
    "adp_arm_sync": begin
      adp_arm_sync = new(env);
      return adp_arm_sync;
    end
    "adp_passes": begin
      adp_passes = new(env);
      return adp_passes;
    end
    "adp_reason": begin
      adp_reason = new(env);
      return adp_reason;
    end
    "adp_rev_sync": begin
      adp_rev_sync = new(env);
      return adp_rev_sync;
    end
    default: return tb_make_review2_test(name, env);
  endcase
endfunction
