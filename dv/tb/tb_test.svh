// Base of the named tests, with the host and stream steps they share.

class tb_test;

  tb_env           env;
  tb_rng           rng;
  string           name;
  longint unsigned max_cycles = 150000;

  function new(tb_env env, string name);
    this.env = env;
    this.name = name;
    rng = new(env.seed ^ 64'h7E57_0000_0000_0001);
  endfunction

  virtual task body();
  endtask

  // TIME
  task tick(int clocks = 1);
    repeat (clocks) begin
      @(negedge env.vif.clk);
      #(TB_TEST_AT);
    end
  endtask

  function longint unsigned count();
    return env.trk.count;
  endfunction

  // HOST ACCESS
  function tb_axil_op post_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    tb_axil_op op;
    op = new(1'b1, addr, data, strb);
    env.host.post(op, env.cycle);
    return op;
  endfunction

  function tb_axil_op post_read(bit [11:0] addr);
    tb_axil_op op;
    op = new(1'b0, addr, 32'h0, 4'h0);
    env.host.post(op, env.cycle);
    return op;
  endfunction

  task wait_op(tb_axil_op op);
    while (!op.done) tick();
  endtask

  task wr(bit [11:0] addr, bit [31:0] data, output tb_axil_op op, input bit [3:0] strb = 4'hF);
    op = post_write(addr, data, strb);
    wait_op(op);
  endtask

  task rd(bit [11:0] addr, output tb_axil_op op);
    op = post_read(addr);
    wait_op(op);
  endtask

  task write_reg(bit [11:0] addr, bit [31:0] data);
    tb_axil_op op;
    wr(addr, data, op);
  endtask

  task write64(bit [11:0] addr, bit [63:0] value);
    write_reg(addr, value[31:0]);
    write_reg(addr + 12'h4, value[63:32]);
  endtask

  task set_coef(int bank, int term, int re, int im);
    write_reg(tb_coef_addr(bank, term, 1'b0), 32'(re));
    write_reg(tb_coef_addr(bank, term, 1'b1), 32'(im));
  endtask

  // Clocks from posting a write with no VALID delay to its accept edge
  task automatic write_latency_measure(output int clocks);
    tb_axil_op op;
    int keep;
    keep = env.host.zero_wait_pct;
    env.host.zero_wait_pct = 100;
    op = post_write(TMO_REG_IRQ_EN, 32'h0, 4'h0);
    wait_op(op);
    env.host.zero_wait_pct = keep;
    clocks = int'(op.accept_cycle - op.post_cycle);
  endtask

  task push(bit bank, longint unsigned idx, output tb_axil_op op);
    write64(TMO_REG_SWAP_IDX_LO, idx);
    wr(TMO_REG_SWAP_PUSH, {31'h0, bank}, op);
  endtask

  task push_expect(bit bank, longint unsigned idx, int resp, string what);
    tb_axil_op op;
    push(bank, idx, op);
    expect_resp(op, resp, what);
  endtask

  task set_sync_load(longint unsigned value);
    write64(TMO_REG_SYNC_LOAD_LO, value);
  endtask

  // EXPECTATIONS OF THE TEST ITSELF
  function void expect_resp(tb_axil_op op, int resp, string what);
    if (op.abandoned) env.sb.intent({what, ": the transfer was abandoned"});
    else if (int'(op.resp) != resp)
      env.sb.intent($sformatf("%s: response %0d, expected %0d", what, op.resp, resp));
  endfunction

  // STATUS, SWAP_STATUS and the counters may follow an event by two clocks, so
  // a read of them waits three clocks first
  task expect_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, string what);
    tb_axil_op op;
    if (addr == TMO_REG_STATUS || addr == TMO_REG_SWAP_STATUS ||
        (addr >= TMO_REG_SAT_BFG && addr <= TMO_REG_SAT_OUT))
      tick(3);
    rd(addr, op);
    expect_resp(op, TB_OKAY, what);
    if (!op.abandoned && (op.rdata & mask) != (value & mask)) begin
      env.sb.intent($sformatf(
                    "%s: read 0x%03h gave 0x%08h, expected 0x%08h under mask 0x%08h",
                    what,
                    addr,
                    op.rdata,
                    value,
                    mask
                    ));
    end
  endtask

  task expect_reason(int reason, string what);
    expect_reg(TMO_REG_SWAP_STATUS, 32'h7 << TMO_SWS_REJ_LSB, reason << TMO_SWS_REJ_LSB, what);
  endtask

  task expect_entries(int entries, string what);
    expect_reg(TMO_REG_SWAP_STATUS, 32'h7, entries, what);
  endtask

  // Reads STATUS, checks the named bit and clears it
  task expect_status(int bit_index, bit value, string what);
    expect_reg(TMO_REG_STATUS, 32'h1 << bit_index, 32'(value) << bit_index, what);
    write_reg(TMO_REG_STATUS, 32'h1 << bit_index);
  endtask

  // STREAM
  task stop_traffic();
    env.stream.enable = 1'b0;
    tick(3);
  endtask

  task start_traffic();
    env.stream.enable = 1'b1;
  endtask

  task drain();
    stop_traffic();
    tick(TB_DRAIN_CLOCKS);
  endtask

  task wait_ready();
    while (!env.ready_seen) tick();
  endtask

  // Waits until the running count has passed idx
  task wait_count_past(longint unsigned idx, string what, int limit = 20000);
    int clocks;
    for (clocks = 0; clocks < limit; clocks++) begin
      if (tb_dist(count(), idx) > 0) break;
      tick();
    end
    if (clocks >= limit)
      env.sb.intent($sformatf("%s: count 0x%016h never passed 0x%016h", what, count(), idx));
  endtask

  task wait_fires(longint unsigned fires, string what, int limit = 20000);
    int clocks;
    clocks = 0;
    while (env.trk.fires < fires && clocks < limit) begin
      tick();
      clocks++;
    end
    if (clocks >= limit)
      env.sb.intent($sformatf("%s: %0d swaps fired, %0d expected", what, env.trk.fires, fires));
  endtask

  // Pulse sync on the next beat and wait until it is taken
  task sync_on_next_beat();
    env.stream.sync_beat_next = 1'b1;
    while (env.stream.sync_beat_next) tick();
    tick();
  endtask

  // BANK CONTENTS
  function int random_coef();
    int pick;
    pick = int'(rng.below(100));
    if (pick < 50) return rng.range(-4096, 4096);
    if (pick < 80) return rng.range(-131072, 131071);
    if (pick < 90) return 131071;
    return -131072;
  endfunction

  // A moderate set that changes the output visibly without saturating it
  task load_bank(int bank);
    set_coef(bank, 0, 32'sh4000, -32'sh2000);
    set_coef(bank, 1, -32'sh1800, 32'sh0c00);
    set_coef(bank, 2, 32'sh0800, 32'sh0400);
    set_coef(bank, 7, 32'sh1000, -32'sh0800);
    set_coef(bank, 14, -32'sh0600, 32'sh0300);
    if (env.cross_en != 0) begin
      set_coef(bank, 35, 32'sh0500, 32'sh0200);
      set_coef(bank, 46, -32'sh0300, 32'sh0700);
    end
  endtask

  // RANDOM HOST TRAFFIC
  task random_host(longint unsigned clocks);
    longint unsigned end_cycle;
    end_cycle = env.cycle + clocks;
    while (env.cycle < end_cycle) begin
      random_host_op();
      tick(rng.range(0, 12));
    end
  endtask

  task random_host_op();
    int pick;
    int term;
    bit [11:0] addr;
    tb_axil_op op;
    tb_axil_op other;
    pick = int'(rng.below(100));
    if (pick < 10) begin
      random_setting();
    end else if (pick < 28) begin
      term = rng.chance(85) ? rng.below(env.terms()) : rng.below(64);
      addr = tb_coef_addr(rng.below(2), term, rng.chance(50));
      wr(addr, 32'(random_coef()), op, rng.chance(80) ? 4'hF : 4'(rng.below(16)));
    end else if (pick < 42) begin
      random_push();
    end else if (pick < 45) begin
      wr(TMO_REG_SWAP_CTRL, rng.chance(80) ? 32'h1 : rng.next32(), op);
    end else if (pick < 53) begin
      random_sync();
    end else if (pick < 57) begin
      wr(TMO_REG_STATUS, rng.next32(), op, 4'(rng.below(16)));
    end else if (pick < 60) begin
      wr(TMO_REG_SAT_BFG + 12'(4 * rng.below(3)), rng.next32(), op, 4'(rng.below(16)));
    end else if (pick < 62) begin
      wr(TMO_REG_IRQ_EN, rng.next32(), op, 4'(rng.below(16)));
    end else if (pick < 66) begin
      op = post_read(random_address());
      other = post_write(op.addr, rng.next32(), 4'(rng.below(16)));
      wait_op(op);
      wait_op(other);
    end else begin
      rd(random_address(), op);
    end
  endtask

  // Address bits 1:0 are not decoded, so a few reads and writes carry them
  function bit [11:0] random_address();
    int pick;
    bit [11:0] addr;
    pick = int'(rng.below(100));
    if (pick < 10) addr = 12'(4 * rng.below(1024));
    else if (pick < 30) addr = tb_coef_addr(rng.below(2), rng.below(64), rng.chance(50));
    else if (pick < 40) addr = TMO_REG_ADP_BASE + 12'(4 * rng.below(64));
    else addr = 12'(4 * rng.below(21));
    if (rng.chance(5)) addr[1:0] = 2'(rng.range(1, 3));
    return addr;
  endfunction

  task random_setting();
    tb_axil_op op;
    int choice;
    bit [31:0] value;
    bit [3:0] strb;
    strb   = rng.chance(80) ? 4'hF : 4'(rng.below(16));
    choice = int'(rng.below(4));
    case (choice)
      0: begin
        value = rng.next32() & ~32'h3;
        value[TMO_CTRL_TX_EN] = rng.chance(90);
        value[TMO_CTRL_BYPASS] = rng.chance(25);
        wr(TMO_REG_CTRL, value, op, strb);
      end
      1: begin
        choice = int'(rng.below(10));
        case (choice)
          0, 1: value = 32'hFFFF;
          2: value = 32'h0;
          3, 4: value = rng.next32();
          default: value = 32'(rng.range(32'h3000, 32'h5000));
        endcase
        wr(TMO_REG_OUT_GAIN, value, op, strb);
      end
      2: begin
        value = 0;
        for (int k = 0; k < TMO_ORDERS; k++) begin
          value[4*k+:4] = rng.chance(70) ? 4'(rng.below(7)) : 4'(rng.below(16));
        end
        wr(TMO_REG_SHIFT, value, op, strb);
      end
      default: begin
        value = rng.chance(30) ? 32'h0 : rng.next32();
        wr(TMO_REG_TXON_DLY, value, op, strb);
      end
    endcase
  endtask

  task random_push();
    longint unsigned idx;
    longint unsigned base;
    tb_axil_op op;
    tb_axil_op burst[$];
    int pick;
    pick = int'(rng.below(100));
    base = count() + 150 + rng.below(1000);
    if (env.trk.queue_idx.size() > 0 && tb_dist(env.trk.tail() + 2, base) > 0) begin
      base = env.trk.tail() + 2 + rng.below(200);
    end
    if (pick < 55) begin
      idx = base;
    end else if (pick < 70) begin
      idx = count() + rng.range(40, 110);
    end else if (pick < 80) begin
      idx = count() - rng.below(2000);
    end else if (pick < 90) begin
      idx = env.trk.queue_idx.size() > 0 ? env.trk.tail() + 2 - rng.below(5) : count();
    end else begin
      // five back to back, the last one or two meet a full queue
      for (int i = 0; i < 5; i++) begin
        write64(TMO_REG_SWAP_IDX_LO, base + 300 * i);
        burst.push_back(post_write(TMO_REG_SWAP_PUSH, rng.below(2)));
      end
      foreach (burst[i]) wait_op(burst[i]);
      return;
    end
    push(rng.below(2), idx, op);
  endtask

  task random_sync();
    longint unsigned value;
    int choice;
    if (rng.chance(50)) begin
      // reload: the beat that takes the pulse already has this index
      value = count() + 2 * rng.range(60, 200);
      set_sync_load(value);
      env.stream.sync_at = value;
      env.stream.sync_at_armed = 1'b1;
      return;
    end
    choice = int'(rng.below(4));
    case (choice)
      0: value = count() + longint'(rng.range(-5000, 5000));
      1: value = {rng.next32(), rng.next32()};
      2: value = 64'hFFFF_FFFF_FFFF_FFFF - rng.below(3000);
      default: value = count() + longint'(2 * rng.range(-2000, 2000) + 1);
    endcase
    set_sync_load(value);
    if (rng.chance(50)) env.stream.sync_next = 1'b1;
    else env.stream.sync_gap_next = 1'b1;
  endtask

  task random_stream();
    env.stream.gap_pct = rng.chance(30) ? 0 : rng.range(0, 60);
    env.stream.burst_gap_permille = rng.range(0, 20);
    env.stream.data_mode = rng.range(TB_DATA_MIXED, TB_DATA_GAUSS);
    env.stream.const_sample = rng.next32();
    env.stream.sync_permille = rng.chance(50) ? 0 : rng.range(1, 8);
    env.stream.txon_mode = rng.range(TB_TXON_HIGH, TB_TXON_FAST);
    env.stream.txon_run_max = rng.range(1, 400);
    env.host.valid_wait_max = rng.range(0, 6);
    env.host.zero_wait_pct = rng.range(0, 100);
    env.host.split_pct = rng.range(0, 60);
    env.host.bready_pct = rng.range(20, 100);
    env.host.rready_pct = rng.range(20, 100);
  endtask

endclass
