// Directed tests of the swap queue, the sample counter and sync.

localparam integer TB_SWAP_REJ_FAR = 5;
localparam integer TB_SWAP_REJ_SYNC = 6;
localparam longint unsigned TB_MAX_LEAD = 64'h4000_0000_0000_0000;

// Swaps landing on either lane, with the count even and then odd
class tb_test_swap_odd extends tb_test;

  function new(tb_env env);
    super.new(env, "swap_odd");
  endfunction

  virtual task body();
    longint unsigned idx;
    longint unsigned fires;
    int lane;
    bit bank;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    start_traffic();
    tick(20);

    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        set_sync_load(count() + 501);
        sync_on_next_beat();
        if (count() % 2 != 1) env.sb.intent("the count did not become odd");
        env.stream.gap_pct = 25;
      end
      for (int k = 0; k < 4; k++) begin
        lane  = (k == 0 || k == 3) ? 1 : 0;
        bank  = k % 2 == 0;
        fires = env.trk.fires;
        idx   = count() + 300;
        if (32'(idx - count()) % 2 != lane) idx++;
        push_expect(bank, idx, TB_OKAY, $sformatf("push to bank %0d at 0x%016h", bank, idx));
        wait_fires(fires + 1, "swap");
        if (env.trk.last_fire_lane != lane) begin
          env.sb.intent($sformatf(
                        "swap at 0x%016h fired on lane %0d, meant for lane %0d",
                        idx,
                        env.trk.last_fire_lane,
                        lane
                        ));
        end
        tick(10);
        expect_status(TMO_ST_SWAP_FIRED, 1'b1, "SWAP_FIRED after a swap");
      end
    end

    // a swap to the bank already active changes nothing but the queue
    fires = env.trk.fires;
    push_expect(1'b0, count() + 300, TB_OKAY, "push to the active bank");
    wait_fires(fires + 1, "swap to the active bank");
    tick(40);
  endtask

endclass

// Swaps on both sides of the counter wrap, and the distance checks across it
class tb_test_swap_wrap extends tb_test;

  function new(tb_env env);
    super.new(env, "swap_wrap");
  endfunction

  virtual task body();
    longint unsigned fires;
    longint unsigned start;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    set_sync_load(64'hFFFF_FFFF_FFFF_FE70);
    start_traffic();
    sync_on_next_beat();
    stop_traffic();

    fires = env.trk.fires;
    push_expect(1'b1, 64'hFFFF_FFFF_FFFF_FFFF, TB_OKAY, "push at 2^64-1");
    push_expect(1'b0, 64'h1, TB_OKAY, "push at 1, two samples after 2^64-1");
    push_expect(1'b1, 64'd100, TB_OKAY, "push at 100");
    start_traffic();
    wait_fires(fires + 3, "swaps across the wrap");
    if (env.cov.count("swap.wrap") == 0) env.sb.intent("no swap fired on the wrap beats");
    if (env.cov.count("swap.next_beat") == 0)
      env.sb.intent("2^64-1 and 1 did not fire in consecutive beats");

    // lead and order measured across the wrap while the count holds still
    set_sync_load(64'hFFFF_FFFF_FFFF_FFD8);
    sync_on_next_beat();
    stop_traffic();
    start = count();
    push_expect(1'b0, start + 58, TB_SLVERR, "push 58 samples ahead across the wrap");
    expect_reason(TMO_REJ_LEAD, "LEAD across the wrap");
    push_expect(1'b0, start + 64, TB_OKAY, "push exactly 64 samples ahead across the wrap");
    push_expect(1'b1, start + 65, TB_SLVERR, "push one sample after the tail");
    expect_reason(TMO_REJ_ORDER, "ORDER across the wrap");
    push_expect(1'b1, start + 66, TB_OKAY, "push two samples after the tail");
    fires = env.trk.fires;
    start_traffic();
    wait_fires(fires + 2, "swaps just after the wrap");
    tick(40);
  endtask

endclass

// Pushes at n and n+1, n and n+2 on each lane, and every rejection reason
class tb_test_push_order extends tb_test;

  function new(tb_env env);
    super.new(env, "push_order");
  endfunction

  virtual task body();
    tb_axil_op op;
    longint unsigned idx;
    longint unsigned fires;
    longint unsigned start;
    int next_beat;
    int latency;
    longint unsigned fire_edge;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    start_traffic();
    tick(20);

    for (int lane = 0; lane < 2; lane++) begin
      fires = env.trk.fires;
      next_beat = env.cov.count("swap.next_beat");
      idx = count() + 400 + 64'(lane);
      push_expect(1'b1, idx, TB_OKAY, "push at n");
      push_expect(1'b0, idx + 1, TB_SLVERR, "push at n+1");
      expect_reason(TMO_REJ_ORDER, "ORDER for n+1");
      expect_status(TMO_ST_SWAP_REJECTED, 1'b1, "SWAP_REJECTED for n+1");
      push_expect(1'b0, idx + 2, TB_OKAY, "push at n+2");
      wait_fires(fires + 2, "n and n+2");
      if (env.trk.last_fire_lane != lane)
        env.sb.intent($sformatf("n+2 fired on lane %0d", env.trk.last_fire_lane));
      if (env.cov.count("swap.next_beat") == next_beat)
        env.sb.intent("n and n+2 did not fire in consecutive beats");
    end

    // LEAD, with the count held still
    stop_traffic();
    start = count();
    push_expect(1'b1, start + 63, TB_SLVERR, "push 63 samples ahead");
    expect_reason(TMO_REJ_LEAD, "LEAD at 63");
    push_expect(1'b1, start - 1, TB_SLVERR, "push one sample behind");
    expect_reason(TMO_REJ_LEAD, "LEAD behind");
    push_expect(1'b1, start + 64, TB_OKAY, "push 64 samples ahead");

    // ORDER, and LEAD before ORDER
    push_expect(1'b0, start + 64, TB_SLVERR, "push at the tail");
    expect_reason(TMO_REJ_ORDER, "ORDER at the tail");
    push_expect(1'b0, start + 60, TB_SLVERR, "push behind the tail and inside the lead");
    expect_reason(TMO_REJ_LEAD, "LEAD ahead of ORDER");
    push_expect(1'b0, start + 65, TB_SLVERR, "push one after the tail");
    expect_reason(TMO_REJ_ORDER, "ORDER one after the tail");

    // FULL, and FULL before LEAD
    push_expect(1'b0, start + 66, TB_OKAY, "second entry");
    push_expect(1'b1, start + 68, TB_OKAY, "third entry");
    push_expect(1'b0, start + 70, TB_OKAY, "fourth entry");
    expect_entries(4, "four entries");
    push_expect(1'b1, start + 72, TB_SLVERR, "fifth entry");
    expect_reason(TMO_REJ_FULL, "FULL");
    push_expect(1'b1, start + 10, TB_SLVERR, "full queue and inside the lead");
    expect_reason(TMO_REJ_FULL, "FULL ahead of LEAD");
    expect_entries(4, "still four entries");

    // the four fire in consecutive beats
    fires = env.trk.fires;
    start_traffic();
    wait_fires(fires + 4, "four queued swaps");
    stop_traffic();
    expect_entries(0, "queue empty after the swaps");

    // a full queue stays full for a verdict at the edge where the head fires
    write_latency_measure(latency);
    start = count();
    push_expect(1'b1, start + 300, TB_OKAY, "first of four");
    push_expect(1'b0, start + 302, TB_OKAY, "second of four");
    push_expect(1'b1, start + 304, TB_OKAY, "third of four");
    push_expect(1'b0, start + 306, TB_OKAY, "fourth of four");
    write64(TMO_REG_SWAP_IDX_LO, start + 1000);
    env.host.zero_wait_pct = 100;
    fires = env.trk.fires;
    start_traffic();
    while (tb_dist(count(), start + 300 - 64'(2 * (latency + TMO_PUSH_CLK - 1))) < 0) tick();
    op = post_write(TMO_REG_SWAP_PUSH, 32'h1);
    fire_edge = 0;
    while (!op.done) begin
      tick();
      if (fire_edge == 0 && env.trk.fires > fires) fire_edge = env.trk.last_fire_cycle;
    end
    env.host.zero_wait_pct = 50;
    if (op.accept_cycle + TMO_PUSH_CLK != fire_edge)
      env.sb.intent($sformatf(
                    "the verdict edge %0d did not meet the firing edge %0d",
                    op.accept_cycle + TMO_PUSH_CLK,
                    fire_edge
                    ));
    expect_resp(op, TB_SLVERR, "push whose verdict meets a firing head");
    expect_reason(TMO_REJ_FULL, "FULL at the firing edge");
    wait_fires(fires + 4, "queue drained");
    tick(30);
  endtask

endclass

// Sync moving the count forward and backward with entries queued
class tb_test_sync_jump extends tb_test;

  function new(tb_env env);
    super.new(env, "sync_jump");
  endfunction

  virtual task body();
    tb_axil_op op;
    longint unsigned start;
    longint unsigned load;
    longint unsigned fires;
    int latency;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    start_traffic();
    tick(10);

    // forward: two entries fall behind the new count, one stays 64 ahead
    stop_traffic();
    start = count();
    load  = start + 1100;
    push_expect(1'b1, start + 300, TB_OKAY, "entry that the jump passes");
    push_expect(1'b0, load + 62, TB_OKAY, "entry 62 samples after the load value");
    push_expect(1'b1, load + 64, TB_OKAY, "entry 64 samples after the load value");
    expect_entries(3, "three entries before the jump");
    set_sync_load(load);
    start_traffic();
    sync_on_next_beat();
    tick(2 * TMO_SYNC_CLK);
    stop_traffic();
    expect_entries(1, "one entry after the forward jump");
    expect_status(TMO_ST_SWAP_LATE, 1'b1, "SWAP_LATE after the forward jump");
    expect_status(TMO_ST_SYNC_MOVED, 1'b1, "SYNC_MOVED after the forward jump");
    fires = env.trk.fires;
    start_traffic();
    wait_fires(fires + 1, "entry that survived the jump");

    // backward: both entries stay, now far ahead
    stop_traffic();
    start = count();
    push_expect(1'b0, start + 400, TB_OKAY, "first entry before the backward jump");
    push_expect(1'b1, start + 2000, TB_OKAY, "second entry before the backward jump");
    set_sync_load(start - 5000);
    start_traffic();
    sync_on_next_beat();
    tick(2 * TMO_SYNC_CLK);
    stop_traffic();
    expect_entries(2, "both entries after the backward jump");
    expect_status(TMO_ST_SWAP_LATE, 1'b0, "no SWAP_LATE after the backward jump");
    write_reg(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
    expect_entries(0, "flush after the backward jump");

    // forward again, with the pulse in a clock without a beat
    env.stream.gap_pct = 40;
    start = count();
    push_expect(1'b1, start + 300, TB_OKAY, "entry before a jump from a gap clock");
    set_sync_load(start + 100000);
    start_traffic();
    tick(5);
    env.stream.sync_gap_next = 1'b1;
    tick(30);
    stop_traffic();
    expect_entries(0, "entry dropped by a jump from a gap clock");
    expect_status(TMO_ST_SWAP_LATE, 1'b1, "SWAP_LATE after a jump from a gap clock");

    // a moving sync on the beat of a due swap: nothing fires, the entry stays
    // because it is far ahead of the new count, and fires later
    env.stream.gap_pct = 0;
    start = count();
    load = start + 300;
    push_expect(1'b1, load, TB_OKAY, "entry due on the beat of a moving sync");
    set_sync_load(load - 1000);
    fires = env.trk.fires;
    env.stream.sync_at = load;
    env.stream.sync_at_armed = 1'b1;
    start_traffic();
    while (env.stream.sync_at_armed && tb_dist(count(), load) <= 0) tick();
    tick(2 * TMO_SYNC_CLK);
    if (env.trk.fires != fires) env.sb.intent("a swap fired on the beat of a moving sync");
    stop_traffic();
    expect_entries(1, "the entry stays after a moving sync on its beat");
    start_traffic();
    wait_fires(fires + 1, "the entry fires when the count comes round");
    stop_traffic();

    // FLUSH that removes at t+3, where the check ends: the entry that both
    // remove sets SWAP_LATE. One that removes at t+2 leaves nothing to drop.
    write_latency_measure(latency);
    for (int remove_at = TMO_SYNC_CLK; remove_at >= TMO_SYNC_CLK - 1; remove_at--) begin
      start = count();
      push_expect(1'b1, start + 300, TB_OKAY, "entry that a jump and a flush both aim at");
      write_reg(TMO_REG_STATUS, 32'h1 << TMO_ST_SWAP_LATE);
      set_sync_load(start + 100000);
      env.host.zero_wait_pct = 100;
      start_traffic();
      env.stream.sync_beat_next = 1'b1;
      if (remove_at - latency > 0) tick(remove_at - latency);
      op = post_write(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
      wait_op(op);
      if (op.accept_cycle + 1 != env.trk.last_move_cycle + 64'(remove_at))
        env.sb.intent($sformatf(
                      "the flush accepted at edge %0d removes at %0d, meant the sync edge %0d + %0d",
                      op.accept_cycle,
                      op.accept_cycle + 1,
                      env.trk.last_move_cycle,
                      remove_at
                      ));
      stop_traffic();
      env.host.zero_wait_pct = 50;
      expect_entries(0, $sformatf("jump and a flush removing at t+%0d", remove_at));
      expect_status(TMO_ST_SWAP_LATE, remove_at == TMO_SYNC_CLK, $sformatf(
                    "SWAP_LATE with a flush removing at t+%0d", remove_at));
    end

    // two moving syncs two beats apart, the second restarts the check
    env.stream.gap_pct = 0;
    start = count();
    load = start + 1000;
    push_expect(1'b0, load + 100, TB_OKAY, "entry that only the first jump keeps");
    push_expect(1'b1, load + 1100, TB_OKAY, "entry that both jumps keep");
    set_sync_load(load);
    tick(3);
    env.host.zero_wait_pct = 100;
    op = post_write(TMO_REG_SYNC_LOAD_LO, 32'(load + 1000));
    while (!op.accepted && !op.done) tick();
    env.stream.sync_beat_next = 1'b1;
    start_traffic();
    tick(2);
    env.stream.sync_beat_next = 1'b1;
    wait_op(op);
    tick(2 * TMO_SYNC_CLK);
    stop_traffic();
    env.host.zero_wait_pct = 50;
    if (env.trk.moves < 2) env.sb.intent("fewer than two jumps");
    expect_entries(1, "the second jump restarts the check with its own value");
    write_reg(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
    tick(20);
  endtask

endclass

// Periodic sync that reloads the running count, with swaps on and after its beat
class tb_test_sync_reload extends tb_test;

  function new(tb_env env);
    super.new(env, "sync_reload");
  endfunction

  virtual task body();
    longint unsigned load;
    longint unsigned fires;
    longint unsigned reloads;
    bit bank;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    start_traffic();
    tick(10);
    write_reg(TMO_REG_STATUS, 32'hFFFF_FFFF);

    for (int i = 0; i < 6; i++) begin
      if (i == 3) env.stream.gap_pct = 30;
      load = count() + 400;
      bank = i % 2 == 0;
      fires = env.trk.fires;
      reloads = env.trk.reloads;
      set_sync_load(load);
      push_expect(bank, load, TB_OKAY, "swap on the beat of the sync");
      push_expect(!bank, load + 3, TB_OKAY, "swap on the beat after the sync");
      env.stream.sync_at = load;
      env.stream.sync_at_armed = 1'b1;
      wait_fires(fires + 2, "swaps around a reloading sync");
      if (env.trk.reloads != reloads + 1) env.sb.intent("the sync did not land on its beat");
    end
    stop_traffic();
    expect_status(TMO_ST_SYNC_MOVED, 1'b0, "no SYNC_MOVED from reloading syncs");
    expect_status(TMO_ST_SWAP_LATE, 1'b0, "no SWAP_LATE from reloading syncs");
    tick(20);
  endtask

endclass

// A sync that moves the count while a push is in its check
class tb_test_sync_in_check extends tb_test;

  function new(tb_env env);
    super.new(env, "sync_in_check");
  endfunction

  // Pushes, then pulses sync on the beat delay clocks after the accept edge
  task push_with_sync(longint unsigned idx, int delay, int latency, output tb_axil_op op);
    write64(TMO_REG_SWAP_IDX_LO, idx);
    env.host.zero_wait_pct = 100;
    op = post_write(TMO_REG_SWAP_PUSH, 32'h1);
    if (latency + delay > 1) tick(latency + delay - 1);
    env.stream.sync_beat_next = 1'b1;
    wait_op(op);
    env.host.zero_wait_pct = 50;
    if (env.trk.last_move_cycle != op.accept_cycle + delay) begin
      env.sb.intent($sformatf(
                    "sync moved the count at edge %0d, meant %0d",
                    env.trk.last_move_cycle,
                    op.accept_cycle + delay
                    ));
    end
  endtask

  virtual task body();
    tb_axil_op op;
    int latency;
    int in_check;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    write_latency_measure(latency);
    start_traffic();
    tick(10);

    // A sync at the accept edge is part of the checked count, one inside the
    // check restarts it, and one at the verdict edge leaves the verdict alone.
    for (int delay = 0; delay <= TMO_PUSH_CLK; delay++) begin
      in_check = env.cov.count("sync.move_in_push_check");
      set_sync_load(count() + 100000);
      push_with_sync(count() + 400, delay, latency, op);
      if (delay < TMO_PUSH_CLK) begin
        expect_resp(op, TB_SLVERR, $sformatf("push with the count moved past it, delay %0d", delay
                    ));
        expect_reason(TMO_REJ_LEAD, "LEAD against the moved count");
      end else begin
        expect_resp(op, TB_OKAY, "push whose verdict meets a moving sync");
        tick(2 * TMO_SYNC_CLK);
        stop_traffic();
        expect_entries(0, "the sync rule drops the entry that joined at its edge");
        expect_status(TMO_ST_SWAP_LATE, 1'b1,
                      "SWAP_LATE for the entry that joined at the sync edge");
        start_traffic();
      end
      if ((delay > 0 && delay < TMO_PUSH_CLK) != (env.cov.count(
              "sync.move_in_push_check"
          ) > in_check))
        env.sb.intent($sformatf("push check and sync overlap wrongly for delay %0d", delay));

      set_sync_load(count() - 100000);
      push_with_sync(count() + 20, delay, latency, op);
      expect_resp(op, delay < TMO_PUSH_CLK ? TB_OKAY : TB_SLVERR, $sformatf(
                  "push late against the old count, count moved back, delay %0d", delay));
      write_reg(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
      tick(10);
    end
    tick(20);
  endtask

endclass

// A backward sync strands a host entry, FLUSH removes it
class tb_test_flush_far extends tb_test;

  function new(tb_env env);
    super.new(env, "flush_far");
  endfunction

  virtual task body();
    longint unsigned start;
    longint unsigned fires;
    int latency;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    set_sync_load(64'd1_000_000);
    start_traffic();
    sync_on_next_beat();
    tick(10);

    push_expect(1'b1, count() + 3000, TB_OKAY, "entry far ahead");
    set_sync_load(64'd200);
    sync_on_next_beat();
    tick(2 * TMO_SYNC_CLK);
    stop_traffic();
    expect_entries(1, "the entry survives the backward sync");

    start = count();
    push_expect(1'b1, start + 100, TB_SLVERR, "push near the new count behind the stranded entry");
    expect_reason(TMO_REJ_ORDER, "ORDER behind the stranded entry");
    write_reg(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
    expect_entries(0, "FLUSH removes the stranded entry");
    push_expect(1'b1, start + 100, TB_OKAY, "push near the new count after the flush");
    push_expect(1'b0, start + 200, TB_OKAY, "second push near the new count");
    fires = env.trk.fires;
    start_traffic();
    wait_fires(fires + 2, "swaps after the flush");

    // FLUSH accepted one edge before the head fires, then at the edge where it
    // fires. The flush acts one edge after its accept edge, and an entry that
    // fires there takes effect.
    write_latency_measure(latency);
    for (int ahead = 1; ahead >= 0; ahead--) flush_near_fire(ahead, latency);
    tick(40);
  endtask

  // Two entries in consecutive beats, the first due ahead edges after the
  // accept edge of the FLUSH
  task flush_near_fire(int ahead, int latency);
    tb_axil_op op;
    longint unsigned start;
    longint unsigned fires;
    longint unsigned first_fire;
    stop_traffic();
    start = count();
    push_expect(1'b1, start + 100, TB_OKAY, "entry due near the flush");
    push_expect(1'b0, start + 102, TB_OKAY, "entry due on the next beat");
    env.host.zero_wait_pct = 100;
    fires = env.trk.fires;
    start_traffic();
    while (tb_dist(count(), start + 100 - 64'(2 * (latency + ahead - 1))) < 0) tick();
    op = post_write(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
    first_fire = 0;
    while (!op.done) begin
      tick();
      if (first_fire == 0 && env.trk.fires > fires) first_fire = env.trk.last_fire_cycle;
    end
    env.host.zero_wait_pct = 50;
    if (op.accept_cycle + 64'(ahead) != first_fire)
      env.sb.intent($sformatf(
                    "the flush at edge %0d missed the firing edge %0d by %0d",
                    op.accept_cycle,
                    first_fire,
                    ahead
                    ));
    tick(10);
    stop_traffic();
    expect_entries(0, $sformatf("the flush %0d edges before the head fires", ahead));
    if (env.trk.fires != fires + 64'(2 - ahead))
      env.sb.intent($sformatf(
                    "%0d of the entries fired with a flush %0d edges before the head, expected %0d",
                    env.trk.fires - fires,
                    ahead,
                    2 - ahead
                    ));
  endtask

endclass

// ORDER against the tail that a sync rule leaves while a push is in check
class tb_test_order_rule extends tb_test;

  function new(tb_env env);
    super.new(env, "order_rule");
  endfunction

  // A sits 2^62 - 10 past the load value L and B 121 after it, so after a
  // backward sync to L B lies beyond the FAR limit and the rule at t+3 drops
  // it. A push at L + 100 accepted at t to t+2 is compared with A, the last
  // host entry that the rule keeps, and one accepted at t+3 with A, the last
  // entry held then.
  virtual task body();
    tb_axil_op op;
    longint unsigned start;
    longint unsigned load;
    longint unsigned far_entry;
    int latency;
    stop_traffic();
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    write_latency_measure(latency);

    for (int delay = 0; delay <= TMO_SYNC_CLK; delay++) begin
      start = count();
      load = start - 1000;
      far_entry = load + TB_MAX_LEAD - 10;
      push_expect(1'b1, far_entry, TB_OKAY, "entry a quarter of the counter ahead");
      push_expect(1'b1, far_entry + 121, TB_OKAY, "entry that the sync rule drops");
      write64(TMO_REG_SWAP_IDX_LO, load + 100);
      set_sync_load(load);
      env.host.zero_wait_pct = 100;
      start_traffic();
      env.stream.sync_beat_next = 1'b1;
      if (delay + 1 - latency > 0) tick(delay + 1 - latency);
      op = post_write(TMO_REG_SWAP_PUSH, 32'h0);
      wait_op(op);
      env.host.zero_wait_pct = 50;
      if (op.accept_cycle != env.trk.last_move_cycle + 64'(delay))
        env.sb.intent($sformatf(
                      "push accepted at edge %0d, meant the sync edge %0d + %0d",
                      op.accept_cycle,
                      env.trk.last_move_cycle,
                      delay
                      ));
      stop_traffic();
      expect_resp(op, TB_SLVERR, $sformatf("push %0d edges after the sync", delay));
      expect_reason(TMO_REJ_ORDER, $sformatf(
                    "ORDER against the tail the rule left, delay %0d", delay));
      expect_entries(1, "the far entry alone");
      expect_status(TMO_ST_SWAP_LATE, 1'b1, "SWAP_LATE for the entry beyond the limit");
      write_reg(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
      expect_entries(0, "flush of the far entry");
    end
    tick(20);
  endtask

endclass

// Pushes at the FAR limit and past it, at plain, carrying and wrapping
// counts, and the sync rule at the limit
class tb_test_far_push extends tb_test;

  function new(tb_env env);
    super.new(env, "far_push");
  endfunction

  task flush_all(string what);
    write_reg(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
    expect_entries(0, what);
  endtask

  // The count holds still while the traffic is stopped
  task limits_at(longint unsigned load, string where);
    longint unsigned start;
    set_sync_load(load);
    start_traffic();
    sync_on_next_beat();
    stop_traffic();
    tick(2 * TMO_SYNC_CLK);
    start = count();
    push_expect(1'b1, start + TB_MAX_LEAD, TB_OKAY, {"push exactly 2^62 ahead, ", where});
    push_expect(1'b0, start + TB_MAX_LEAD + 1, TB_SLVERR, {"push 2^62 + 1 ahead, ", where});
    expect_reason(TB_SWAP_REJ_FAR, {"FAR ahead of ORDER, ", where});
    expect_status(TMO_ST_SWAP_REJECTED, 1'b1, {"SWAP_REJECTED for FAR, ", where});
    push_expect(1'b0, start + TB_MAX_LEAD - 1, TB_SLVERR, {"push one behind the entry at the limit, ", where
                });
    expect_reason(TMO_REJ_ORDER, {"ORDER one behind the entry at the limit, ", where});
    expect_entries(1, {"the entry at the limit alone, ", where});
    flush_all({"flush of the entry at the limit, ", where});
    push_expect(1'b0, start + TB_MAX_LEAD + 64'hFFFF_FFFF, TB_SLVERR, {"push 2^62 + 2^32 - 1 ahead, ",
                where});
    expect_reason(TB_SWAP_REJ_FAR, {"FAR with a full lower half, ", where});
    push_expect(1'b0, start + 64'h7FFF_FFFF_FFFF_FFFF, TB_SLVERR, {"push 2^63 - 1 ahead, ", where});
    expect_reason(TB_SWAP_REJ_FAR, {"FAR at 2^63 - 1, ", where});
    push_expect(1'b0, start + 64'h8000_0000_0000_0000, TB_SLVERR, {"push 2^63 ahead, ", where});
    expect_reason(TMO_REJ_LEAD, {"LEAD at 2^63, which reads as behind, ", where});
    push_expect(1'b1, start + 64, TB_OKAY, {"push 64 ahead after the refusals, ", where});
    flush_all({"flush after the refusals, ", where});
  endtask

  virtual task body();
    longint unsigned start;
    longint unsigned entry;
    stop_traffic();
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    start_traffic();
    tick(10);

    limits_at(64'd5000, "count near zero");
    limits_at(64'h0000_0000_FFFF_FFC0, "lower half about to carry");
    limits_at(64'hFFFF_FFFF_FFFF_FFC0, "limit across the counter wrap");
    limits_at(64'hBFFF_FFFF_FFFF_FFF0, "limit just past the wrap");

    // FULL before FAR
    start = count();
    for (int i = 0; i < 4; i++)
      push_expect(1'(i % 2), start + 200 + 64'(2 * i), TB_OKAY, "entry of a full queue");
    push_expect(1'b1, start + TB_MAX_LEAD + 7, TB_SLVERR, "far push into a full queue");
    expect_reason(TMO_REJ_FULL, "FULL ahead of FAR");
    flush_all("flush of the full queue");

    // A backward sync leaves an entry exactly 2^62 ahead of L, which stays,
    // or one sample more, which the rule drops and counts as late
    for (int past = 0; past <= 1; past++) begin
      write_reg(TMO_REG_STATUS, 32'h1 << TMO_ST_SWAP_LATE);
      start = count();
      entry = start + TB_MAX_LEAD - 100;
      push_expect(1'b1, entry, TB_OKAY, "entry 2^62 - 100 ahead");
      set_sync_load(entry - TB_MAX_LEAD - 64'(past));
      start_traffic();
      sync_on_next_beat();
      tick(2 * TMO_SYNC_CLK);
      stop_traffic();
      expect_entries(1 - past, $sformatf("entry 2^62 + %0d ahead of the load value", past));
      expect_status(TMO_ST_SWAP_LATE, 1'(past), $sformatf(
                    "SWAP_LATE for an entry 2^62 + %0d ahead of the load value", past));
      flush_all("flush after the backward sync");
    end
    tick(20);
  endtask

endclass

// The pushes of the case in which the queue lost its order, now refused FAR,
// and a far tail flushed just before a push
class tb_test_far_order extends tb_test;

  function new(tb_env env);
    super.new(env, "far_order");
  endfunction

  virtual task body();
    longint unsigned start;
    longint unsigned load;
    longint unsigned far_entry;
    longint unsigned fires;
    tb_axil_op op;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    start_traffic();
    tick(10);
    stop_traffic();

    // A at L + 2^63 - 10 and B 121 after it, pushed 1000 samples after L
    start = count();
    load = start - 1000;
    far_entry = load + 64'h7FFF_FFFF_FFFF_FFF6;
    push_expect(1'b1, far_entry, TB_SLVERR, "entry half the counter ahead");
    expect_reason(TB_SWAP_REJ_FAR, "FAR for the entry half the counter ahead");
    push_expect(1'b1, far_entry + 121, TB_SLVERR, "entry 121 after it");
    expect_reason(TB_SWAP_REJ_FAR, "FAR for the entry after it");
    expect_entries(0, "neither far entry joined");

    // after the backward sync a push near the new count joins and fires
    set_sync_load(load);
    start_traffic();
    sync_on_next_beat();
    tick(2 * TMO_SYNC_CLK);
    stop_traffic();
    start = count();
    push_expect(1'b1, start + 100, TB_OKAY, "push near the new count");
    push_expect(1'b0, start + 102, TB_OKAY, "push on the next beat");
    fires = env.trk.fires;
    start_traffic();
    wait_fires(fires + 2, "the two entries near the new count");
    stop_traffic();
    expect_entries(0, "queue empty after the swaps");

    // A tail at the limit, flushed by the last write before the push: the
    // push one sample after it is compared with nothing and joins
    start = count();
    push_expect(1'b0, start + TB_MAX_LEAD - 1, TB_OKAY, "tail one sample below the limit");
    push_expect(1'b1, start + TB_MAX_LEAD, TB_SLVERR, "push one after the tail");
    expect_reason(TMO_REJ_ORDER, "ORDER one after the far tail");
    env.host.zero_wait_pct = 100;
    write64(TMO_REG_SWAP_IDX_LO, start + TB_MAX_LEAD);
    write_reg(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
    wr(TMO_REG_SWAP_PUSH, 32'h1, op);
    env.host.zero_wait_pct = 50;
    expect_resp(op, TB_OKAY, "push at the limit right after the flush of the tail");
    expect_entries(1, "the push at the limit alone");
    push_expect(1'b0, start + TB_MAX_LEAD + 2, TB_SLVERR, "push two after the entry at the limit");
    expect_reason(TB_SWAP_REJ_FAR, "FAR two after the entry at the limit");
    write_reg(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
    expect_entries(0, "flush of the entry at the limit");
    tick(20);
  endtask

endclass

// A second sync that moves the count in a restarted host check ends it with SYNC
class tb_test_push_syncs extends tb_test;

  function new(tb_env env);
    super.new(env, "push_syncs");
  endfunction

  virtual task body();
    tb_axil_op op;
    int latency;
    longint unsigned moves;
    stop_traffic();
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    write_latency_measure(latency);
    start_traffic();
    tick(10);

    // first sync at e + delay, the second two edges later, both loading L
    for (int delay = 1; delay < TMO_PUSH_CLK; delay++) begin
      set_sync_load(count() + 100000);
      write64(TMO_REG_SWAP_IDX_LO, count() + 100500);
      moves = env.trk.moves;
      env.host.zero_wait_pct = 100;
      op = post_write(TMO_REG_SWAP_PUSH, 32'h1);
      if (latency + delay > 1) tick(latency + delay - 1);
      env.stream.sync_beat_next = 1'b1;
      while (env.stream.sync_beat_next) tick();
      env.stream.sync_beat_next = 1'b1;
      wait_op(op);
      env.host.zero_wait_pct = 50;
      if (env.trk.moves != moves + 2)
        env.sb.intent($sformatf("%0d syncs moved the count, meant two", env.trk.moves - moves));
      else if (env.trk.last_move_cycle != op.accept_cycle + 64'(delay + 2))
        env.sb.intent($sformatf(
                      "the second sync moved the count at edge %0d, meant %0d",
                      env.trk.last_move_cycle,
                      op.accept_cycle + 64'(delay + 2)
                      ));
      expect_resp(op, TB_SLVERR, $sformatf("push with two syncs in its check, delay %0d", delay));
      expect_reason(TB_SWAP_REJ_SYNC, $sformatf("SYNC after the second sync, delay %0d", delay));
      stop_traffic();
      expect_entries(0, "nothing joined");
      start_traffic();
      tick(10);
    end

    // one sync alone still restarts the check, and the push joins
    set_sync_load(count() + 200000);
    write64(TMO_REG_SWAP_IDX_LO, count() + 200500);
    env.host.zero_wait_pct = 100;
    op = post_write(TMO_REG_SWAP_PUSH, 32'h1);
    if (latency > 0) tick(latency);
    env.stream.sync_beat_next = 1'b1;
    wait_op(op);
    env.host.zero_wait_pct = 50;
    expect_resp(op, TB_OKAY, "push with one sync in its check");
    stop_traffic();
    expect_entries(1, "the restarted push joined");
    write_reg(TMO_REG_SWAP_CTRL, 32'h1 << TMO_SWP_CTRL_FLUSH);
    tick(20);
  endtask

endclass

// Sync pulses in clocks without a beat, several before one beat
class tb_test_sync_gap extends tb_test;

  function new(tb_env env);
    super.new(env, "sync_gap");
  endfunction

  virtual task body();
    longint unsigned fires;
    longint unsigned moves;
    env.stream.gap_pct = 50;
    tick(20);

    // one pulse in a gap clock applies to the next beat
    set_sync_load(64'd10000);
    moves = env.trk.moves;
    env.stream.sync_gap_next = 1'b1;
    tick(20);
    if (env.trk.moves != moves + 1) env.sb.intent("a pulse in a gap clock did not move the count");
    stop_traffic();
    expect_reg(TMO_REG_COUNT_LO, 32'hFFFF_FFFF, count(), "COUNT_LO after a pulse in a gap clock");
    expect_reg(TMO_REG_COUNT_HI, 32'hFFFF_FFFF, count() >> 32,
               "COUNT_HI after a pulse in a gap clock");

    // two pulses before one beat, SYNC_LOAD changed in between
    set_sync_load(64'd20000);
    env.stream.sync_next = 1'b1;
    tick(3);
    set_sync_load(64'd30000);
    env.stream.sync_next = 1'b1;
    tick(5);
    start_traffic();
    tick(10);
    stop_traffic();
    if (env.cov.count("sync.multi_pulse") == 0)
      env.sb.intent("two pulses were not held for one beat");
    expect_reg(TMO_REG_COUNT_LO, 32'hFFFF_FFFF, count(), "COUNT_LO after two pulses");
    if (tb_dist(count(), 64'd30000) <= 0 || tb_dist(count(), 64'd30000) > 40)
      env.sb.intent($sformatf("count %0d after two pulses, expected just above 30000", count()));

    // a pulse held over many gap clocks and one with the beat count once
    set_sync_load(64'd40000);
    env.stream.sync_next = 1'b1;
    tick(8);
    env.stream.gap_pct = 0;
    start_traffic();
    env.stream.sync_beat_next = 1'b1;
    tick(10);
    stop_traffic();
    expect_reg(TMO_REG_COUNT_LO, 32'hFFFF_FFFF, count(),
               "COUNT_LO after a held pulse and a beat pulse");

    // a level held high over gaps and beats is one sync, also when its last
    // clocks have no beat; several rounds, since the gaps fall at random
    env.stream.gap_pct = 50;
    for (int round = 0; round < 8; round++) begin
      set_sync_load(64'd60000 + 64'(1000 * round));
      moves = env.trk.moves;
      env.stream.sync_hold = rng.range(3, 14);
      start_traffic();
      tick(30);
      stop_traffic();
      if (env.trk.moves != moves + 1)
        env.sb.intent($sformatf("a level held high was not taken as one sync, round %0d", round));
      expect_reg(TMO_REG_COUNT_LO, 32'hFFFF_FFFF, count(), $sformatf(
                 "COUNT_LO after a level held high, round %0d", round));
    end

    // a reloading pulse in a gap clock changes nothing
    set_sync_load(count());
    env.stream.sync_next = 1'b1;
    tick(4);
    start_traffic();
    tick(4);
    stop_traffic();
    expect_status(TMO_ST_SYNC_MOVED, 1'b1, "SYNC_MOVED from the earlier jumps");
    set_sync_load(count());
    env.stream.sync_next = 1'b1;
    tick(4);
    start_traffic();
    tick(4);
    stop_traffic();
    expect_status(TMO_ST_SYNC_MOVED, 1'b0, "no SYNC_MOVED from a reloading pulse in a gap clock");

    // a swap after a jump from a gap clock fires at its index
    stop_traffic();
    load_bank(1);
    set_sync_load(64'd50000);
    env.stream.gap_pct = 40;
    env.stream.sync_gap_next = 1'b1;
    start_traffic();
    tick(10);
    stop_traffic();
    fires = env.trk.fires;
    push_expect(1'b1, count() + 101, TB_OKAY, "swap after a jump from a gap clock");
    start_traffic();
    wait_fires(fires + 1, "swap after a jump from a gap clock");
    tick(40);
  endtask

endclass

// Host write to the shadow bank while a swap to it is pending, and the drain lock
class tb_test_shadow_write extends tb_test;

  function new(tb_env env);
    super.new(env, "shadow_write");
  endfunction

  virtual task body();
    tb_axil_op op;
    longint unsigned fires;
    longint unsigned fire_edge;
    int latency;
    bit bank;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    start_traffic();
    tick(10);

    fires = env.trk.fires;
    push_expect(1'b1, count() + 2000, TB_OKAY, "swap to bank 1");
    wr(tb_coef_addr(1, 0, 1'b0), 32'h0001_2345, op);
    expect_resp(op, TB_SLVERR, "write to bank 1 with a swap to it pending");
    expect_status(TMO_ST_COEF_REFUSED, 1'b1, "COEF_REFUSED after the refused write");
    expect_reg(tb_coef_addr(1, 0, 1'b0), 32'hFFFF_FFFF, 32'h0000_4000, "bank 1 unchanged");
    wr(tb_coef_addr(0, 3, 1'b1), 32'h0000_0100, op);
    expect_resp(op, TB_SLVERR, "write to the active bank 0");
    wait_fires(fires + 1, "swap to bank 1");

    // bank 0 drains for TMO_DRAIN_CLK clocks after the swap
    env.host.zero_wait_pct = 100;
    wr(tb_coef_addr(0, 0, 1'b0), 32'h0000_0100, op);
    expect_resp(op, TB_SLVERR, "write to bank 0 while it drains");
    tick(TMO_DRAIN_CLK + 10);
    wr(tb_coef_addr(0, 0, 1'b0), 32'h0000_0100, op);
    expect_resp(op, TB_OKAY, "write to bank 0 after the drain");
    expect_reg(tb_coef_addr(0, 0, 1'b0), 32'hFFFF_FFFF, 32'h0000_0100, "bank 0 took the write");
    wr(tb_coef_addr(1, 1, 1'b1), 32'h0000_0100, op);
    expect_resp(op, TB_SLVERR, "write to the active bank 1");
    env.host.zero_wait_pct = 50;

    // writes to the bank that stopped being active, accepted k edges after the swap
    write_latency_measure(latency);
    env.host.zero_wait_pct = 100;
    for (int k = TMO_DRAIN_CLK - 2; k <= TMO_DRAIN_CLK + 3; k++) begin
      bank  = env.trk.fires % 2 == 1;  // bank 1 is active after an odd number of swaps
      fires = env.trk.fires;
      push_expect(!bank, count() + 200, TB_OKAY, "swap for the drain sweep");
      while (env.trk.fires == fires) tick();
      fire_edge = env.trk.last_fire_cycle;
      tick(k - latency);
      wr(tb_coef_addr(bank, 5, 1'b0), 32'(k), op);
      if (op.accept_cycle != fire_edge + k)
        env.sb.intent($sformatf(
                      "drain sweep write accepted %0d edges after the swap, meant %0d",
                      op.accept_cycle - fire_edge,
                      k
                      ));
      expect_resp(op, k <= TMO_DRAIN_CLK ? TB_SLVERR : TB_OKAY, $sformatf(
                  "write %0d edges after its bank stopped being active", k));
    end
    env.host.zero_wait_pct = 50;

    // a swap back to bank 0 uses its new contents
    fires = env.trk.fires;
    push_expect(1'b0, count() + 300, TB_OKAY, "swap back to bank 0");
    wr(tb_coef_addr(0, 1, 1'b0), 32'h0000_0200, op);
    expect_resp(op, TB_SLVERR, "write to bank 0 with a swap to it pending");
    wait_fires(fires + 1, "swap back to bank 0");
    tick(40);
  endtask

endclass
