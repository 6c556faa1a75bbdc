// Directed tests of the adaptation engine seen from the top level.

localparam [11:0] TB_ADP_CTRL = TMO_REG_ADP_BASE + 12'h000;
localparam [11:0] TB_ADP_STATUS = TMO_REG_ADP_BASE + 12'h004;
localparam [11:0] TB_ADP_CAP_START_LO = TMO_REG_ADP_BASE + 12'h008;
localparam [11:0] TB_ADP_CAP_LEAD = TMO_REG_ADP_BASE + 12'h010;
localparam [11:0] TB_ADP_SWAP_LEAD = TMO_REG_ADP_BASE + 12'h014;
localparam [11:0] TB_ADP_ALN_CFG = TMO_REG_ADP_BASE + 12'h020;
localparam [11:0] TB_ADP_LMS_CFG = TMO_REG_ADP_BASE + 12'h024;
localparam [11:0] TB_ADP_ERR_BOUND = TMO_REG_ADP_BASE + 12'h030;
localparam [11:0] TB_ADP_NORM_BOUND = TMO_REG_ADP_BASE + 12'h034;
localparam [11:0] TB_ADP_BLOCKS = TMO_REG_ADP_BASE + 12'h040;
localparam [11:0] TB_ADP_BLK_ERR = TMO_REG_ADP_BASE + 12'h058;
localparam [11:0] TB_ADP_COEF_NORM = TMO_REG_ADP_BASE + 12'h05C;
localparam [11:0] TB_ADP_LAST_SWAP_LO = TMO_REG_ADP_BASE + 12'h068;
localparam [11:0] TB_ADP_REJ_BASE = TMO_REG_ADP_BASE + 12'h080;

localparam integer TB_ADP_BUSY = 4;
localparam integer TB_ADP_HALTED = 5;
localparam integer TB_ADP_HALT_LSB = 6;
localparam integer TB_ADP_REV_PUSHED = 9;
localparam integer TB_ADP_REV_FAIL = 10;
localparam integer TB_ADP_PREV_SET = 11;
localparam integer TB_ADP_TERMS = 8;  // terms filled and read back
localparam integer TB_ADP_REASON_LSB = 12;

localparam integer TB_ADP_CONT = 32'h3;

// ADP_STATUS state field
localparam integer TB_ST_CAPTURE = 2;
localparam integer TB_ST_ALIGN = 3;
localparam integer TB_ST_LMS = 6;
localparam integer TB_ST_HALTED = 10;

localparam integer TB_HALT_ERROR = 1;
localparam integer TB_HALT_NORM = 2;

localparam integer TB_REJ_TXON = 1;
localparam integer TB_REJ_BYPASS = 2;
localparam integer TB_REJ_TX_GAP = 4;
localparam integer TB_REJ_SYNC = 6;
localparam integer TB_REJ_GAIN_WR = 7;
localparam integer TB_REJ_POWER = 9;
localparam integer TB_REJ_REASONS = 12;

// Orders 1 to 6 at shifts 2, 4, 5, 8, 9 and 11
localparam [31:0] TB_ADP_SHIFT = 32'h00B9_8542;

// A whole block with REFINE 0 and one main pass, with room for the lead
localparam integer TB_BLOCK_CLOCKS = 90000;

// Engine steps shared by the adaptation tests
class tb_test_adp extends tb_test;

  int bank_values[TB_ADP_TERMS][2];

  function new(tb_env env, string name);
    super.new(env, name);
    max_cycles = 60000;
  endfunction

  // Single-block start at idx, checked for OKAY
  task start_single(longint unsigned idx, string what);
    tb_axil_op op;
    write64(TB_ADP_CAP_START_LO, idx);
    wr(TB_ADP_CTRL, 32'h1, op);
    expect_resp(op, TB_OKAY, what);
  endtask

  task start_refused(string what);
    tb_axil_op op;
    wr(TB_ADP_CTRL, 32'h1, op);
    expect_resp(op, TB_SLVERR, what);
    expect_status(TMO_ST_ADP_REFUSED, 1'b1, what);
  endtask

  task abort(string what);
    write_reg(TB_ADP_CTRL, 32'h0);
    tick(4);
    expect_reg(TB_ADP_STATUS, 32'h1 << TB_ADP_BUSY, 32'h0, what);
  endtask

  // Waits for the run to end, at most limit clocks
  task wait_idle(string what, int limit = 20000);
    tb_axil_op op;
    int clocks;
    for (clocks = 0; clocks < limit; clocks += 50) begin
      rd(TB_ADP_STATUS, op);
      if (!op.rdata[TB_ADP_BUSY]) break;
      tick(50);
    end
    if (clocks >= limit) env.sb.intent($sformatf("%s: the engine still busy", what));
  endtask

  task expect_rejection(int reason, string what);
    tick(3);
    expect_reg(TB_ADP_STATUS, 32'hF << TB_ADP_REASON_LSB, 32'(reason) << TB_ADP_REASON_LSB,
               {what, ": last reason"});
    expect_reg(TB_ADP_REJ_BASE + 12'(4 * (reason - 1)), 32'hFFFF_FFFF, 32'h1,
               {what, ": rejection counter"});
    write_reg(TB_ADP_REJ_BASE + 12'(4 * (reason - 1)), 32'h0);
    expect_status(TMO_ST_BLK_REJECTED, 1'b1, {what, ": BLK_REJECTED"});
  endtask

  // A block that reaches the write-back: a stream without gaps, an
  // observation that follows it, REFINE 0 and one main pass
  task setup_engine();
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    env.stream.data_mode = TB_DATA_GAUSS;
    env.stream.obs_loop = 1'b1;
    write_reg(TMO_REG_SHIFT, TB_ADP_SHIFT);
    write_reg(TB_ADP_ALN_CFG, 32'h0);
    write_reg(TB_ADP_LMS_CFG, 32'h701);
    write_reg(TB_ADP_CAP_LEAD, 32'd64);
    write_reg(TB_ADP_SWAP_LEAD, 32'd128);
  endtask

  task start_cont(string what);
    tb_axil_op op;
    wr(TB_ADP_CTRL, TB_ADP_CONT, op);
    expect_resp(op, TB_OKAY, what);
  endtask

  task read_status(output bit [31:0] value, output bit exact);
    tb_axil_op op;
    rd(TB_ADP_STATUS, op);
    value = op.rdata;
    exact = op.exp_exact;
  endtask

  // Waits for the design to show the state, polling ADP_STATUS
  task wait_state(int state, string what, int limit = TB_BLOCK_CLOCKS);
    bit [31:0] value;
    bit exact;
    longint unsigned start;
    start = env.cycle;
    forever begin
      read_status(value, exact);
      if (int'(value[3:0]) == state) return;
      if (env.cycle - start > longint'(limit)) begin
        env.sb.intent($sformatf("%s: state %0d never seen, last ADP_STATUS 0x%08h", what, state,
                                value));
        return;
      end
      tick(16);
    end
  endtask

  // Waits until the engine is idle or halted in the design and in the model,
  // so that every later read of the window is compared
  task wait_settled(string what, int limit = TB_BLOCK_CLOCKS);
    bit [31:0] value;
    bit exact;
    longint unsigned start;
    start = env.cycle;
    forever begin
      read_status(value, exact);
      if (!value[TB_ADP_BUSY] && exact) return;
      if (env.cycle - start > longint'(limit)) begin
        env.sb.intent($sformatf("%s: engine not settled, last ADP_STATUS 0x%08h, model %s", what,
                                value, exact ? "settled" : "busy"));
        return;
      end
      tick(64);
    end
  endtask

  // Waits for a STATUS bit without clearing it
  task wait_status(int bit_index, string what, int limit = TB_BLOCK_CLOCKS);
    tb_axil_op op;
    longint unsigned start;
    start = env.cycle;
    forever begin
      rd(TMO_REG_STATUS, op);
      if (op.rdata[bit_index]) return;
      if (env.cycle - start > longint'(limit)) begin
        env.sb.intent($sformatf("%s: STATUS bit %0d never set", what, bit_index));
        return;
      end
      tick(64);
    end
  endtask

  // ADP_STATUS fields of a halt
  task expect_halt(int reason, bit revert, bit prev_set, string what);
    bit [31:0] mask;
    bit [31:0] value;
    mask = 32'hF | (32'h1 << TB_ADP_BUSY) | (32'h1 << TB_ADP_HALTED) | (32'h7 << TB_ADP_HALT_LSB) |
        (32'h1 << TB_ADP_REV_PUSHED) | (32'h1 << TB_ADP_REV_FAIL) | (32'h1 << TB_ADP_PREV_SET);
    value = 32'(TB_ST_HALTED) | (32'h1 << TB_ADP_HALTED) | (32'(reason) << TB_ADP_HALT_LSB) |
        (32'(revert) << TB_ADP_REV_PUSHED) | (32'(prev_set) << TB_ADP_PREV_SET);
    expect_reg(TB_ADP_STATUS, mask, value, {what, ": ADP_STATUS"});
    expect_reg(TB_ADP_CTRL, 32'h1, 32'h0, {what, ": ENABLE cleared by the halt"});
  endtask

  // irq follows STATUS and IRQ_EN for one bit that is set
  task expect_irq(int bit_index, string what);
    write_reg(TMO_REG_IRQ_EN, 32'h1 << bit_index);
    tick(4);
    if (env.vif.irq !== 1'b1) env.sb.intent({what, ": irq low with the bit set and enabled"});
    write_reg(TMO_REG_IRQ_EN, 32'h0);
    tick(4);
    if (env.vif.irq !== 1'b0) env.sb.intent({what, ": irq high with IRQ_EN clear"});
  endtask

  task expect_queue(int entries, int engine, string what);
    expect_reg(TMO_REG_SWAP_STATUS, 32'h7 | (32'h7 << TMO_SWS_ENG_LSB),
               32'(entries) | (32'(engine) << TMO_SWS_ENG_LSB), what);
  endtask

  task expect_active(int bank, string what);
    expect_reg(TMO_REG_SWAP_STATUS, 32'h1 << TMO_SWS_ACTIVE, 32'(bank) << TMO_SWS_ACTIVE, what);
  endtask

  // No rejection of any reason was counted
  task expect_no_rejections(string what);
    for (int reason = 1; reason <= TB_REJ_REASONS; reason++) begin
      expect_reg(TB_ADP_REJ_BASE + 12'(4 * (reason - 1)), 32'hFFFF_FFFF, 32'h0,
                 $sformatf("%s: rejections of reason %0d", what, reason));
    end
  endtask

  // Every term of both banks, compared against the model on each read
  task read_banks();
    tb_axil_op op;
    for (int bank = 0; bank < 2; bank++) begin
      for (int term = 0; term < env.terms(); term++) begin
        rd(tb_coef_addr(bank, term, 1'b0), op);
        rd(tb_coef_addr(bank, term, 1'b1), op);
      end
    end
  endtask

  task read64(bit [11:0] addr, output longint unsigned value);
    tb_axil_op low;
    tb_axil_op high;
    rd(addr, low);
    rd(addr + 12'h4, high);
    value = {high.rdata, low.rdata};
  endtask

  // Stops the stream so that the next beat carries idx
  task stop_before(longint unsigned idx, string what);
    longint unsigned start;
    start = env.cycle;
    while (tb_dist(idx, count()) > 1) begin
      if (tb_dist(idx, count()) < 0 || env.cycle - start > 200000) begin
        env.sb.intent($sformatf("%s: count 0x%016h went past 0x%016h", what, count(), idx));
        return;
      end
      tick();
    end
    env.stream.enable = 1'b0;
  endtask

  // The shadow bank filled from the test, so a later read shows any engine write
  task fill_shadow();
    for (int term = 0; term < TB_ADP_TERMS; term++) begin
      bank_values[term][0] = random_coef();
      bank_values[term][1] = random_coef();
      set_coef(1, term, bank_values[term][0], bank_values[term][1]);
    end
  endtask

  // Bank 0 is active after reset and holds zeros, bank 1 what fill_shadow wrote
  task expect_banks(string what);
    for (int term = 0; term < TB_ADP_TERMS; term++) begin
      for (int part = 0; part < 2; part++) begin
        expect_reg(tb_coef_addr(0, term, 1'(part)), 32'hFFFF_FFFF, 32'h0, what);
        expect_reg(tb_coef_addr(1, term, 1'(part)), 32'h0003_FFFF,
                   32'(bank_values[term][part]), what);
      end
    end
  endtask

endclass

// Host writes and pushes refused while the engine owns the banks and queue
class tb_test_adp_own extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_own");
  endfunction

  virtual task body();
    tb_axil_op op;
    longint unsigned fires;
    fill_shadow();
    tick(200);

    // busy with a capture far ahead
    start_single(count() + 20000, "single-block start");
    expect_reg(TB_ADP_STATUS, 32'h1 << TB_ADP_BUSY, 32'h1 << TB_ADP_BUSY, "busy after the start");
    wr(tb_coef_addr(1, 1, 1'b0), 32'h123, op);
    expect_resp(op, TB_SLVERR, "coefficient write while busy");
    expect_status(TMO_ST_COEF_REFUSED, 1'b1, "COEF_REFUSED while busy");
    push_expect(1'b1, count() + 400, TB_SLVERR, "host push while busy");
    expect_reason(TMO_SWS_REJ_BUSY, "push reason while busy");
    expect_entries(0, "queue empty after the refused push");
    expect_status(TMO_ST_SWAP_REJECTED, 1'b1, "SWAP_REJECTED while busy");
    abort("abort of the armed run");

    // refused with a host swap pending
    push_expect(1'b1, count() + 3000, TB_OKAY, "host push after the abort");
    start_refused("start with a host swap pending");
    expect_reg(TB_ADP_STATUS, 32'h1 << TB_ADP_BUSY, 32'h0, "idle after the refused start");
    fires = env.trk.fires;
    wait_fires(fires + 1, "host swap");

    // refused while the old bank drains
    push_expect(1'b0, count() + 200, TB_OKAY, "second host push");
    fires = env.trk.fires;
    env.host.zero_wait_pct = 100;
    wait_fires(fires + 1, "second host swap");
    start_refused("start while the old bank drains");
    env.host.zero_wait_pct = 50;
    tick(200);

    // the banks are the host's again
    start_single(count() + 20000, "second start");
    abort("second abort");
    expect_banks("banks after the aborts");
  endtask

endclass

// One single-block capture with one fault, rejected with its reason
class tb_test_adp_reject extends tb_test_adp;

  int reason;

  function new(tb_env env, string name, int reason);
    super.new(env, name);
    this.reason = reason;
  endfunction

  // The fault, in the middle of the window that starts at idx
  virtual task fault(longint unsigned idx);
  endtask

  virtual task body();
    longint unsigned idx;
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    env.stream.obs_pct = 100;
    fill_shadow();
    tick(200);
    idx = count() + 2000;
    start_single(idx, "single-block start");
    fault(idx);
    wait_idle("rejected run");
    expect_rejection(reason, name);
    expect_reg(TB_ADP_STATUS, 32'h1 << TB_ADP_BUSY, 32'h0, "idle after the rejection");
    expect_status(TMO_ST_ADP_DONE, 1'b0, "no candidate after the rejection");
    expect_banks("banks after the rejection");
  endtask

endclass

// tx_on falls inside the window
class tb_test_adp_txon extends tb_test_adp_reject;

  function new(tb_env env);
    super.new(env, "adp_txon", TB_REJ_TXON);
  endfunction

  virtual task fault(longint unsigned idx);
    wait_count_past(idx + 1500, "window middle");
    env.stream.txon_run_max = 3000;
    env.stream.txon_left = 0;
    env.stream.txon_mode = TB_TXON_RUNS;
    wait_idle("run with tx_on low");
    env.stream.txon_mode = TB_TXON_HIGH;
  endtask

endclass

// BYPASS set and cleared inside the window
class tb_test_adp_bypass extends tb_test_adp_reject;

  function new(tb_env env);
    super.new(env, "adp_bypass", TB_REJ_BYPASS);
  endfunction

  virtual task fault(longint unsigned idx);
    wait_count_past(idx + 1500, "window middle");
    write_reg(TMO_REG_CTRL, (32'h1 << TMO_CTRL_TX_EN) | (32'h1 << TMO_CTRL_BYPASS));
    tick(20);
    write_reg(TMO_REG_CTRL, TMO_CTRL_RESET);
  endtask

endclass

// A single clock without a beat inside the window
class tb_test_adp_gap extends tb_test_adp_reject;

  function new(tb_env env);
    super.new(env, "adp_gap", TB_REJ_TX_GAP);
  endfunction

  virtual task fault(longint unsigned idx);
    wait_count_past(idx + 1500, "window middle");
    env.stream.gap_left = 1;
  endtask

endclass

// A sync pulse with the capture armed
class tb_test_adp_sync extends tb_test_adp_reject;

  function new(tb_env env);
    super.new(env, "adp_sync", TB_REJ_SYNC);
  endfunction

  virtual task fault(longint unsigned idx);
    wait_count_past(idx + 1500, "window middle");
    sync_on_next_beat();
  endtask

endclass

// Constant downlink samples below the power floor
class tb_test_adp_power extends tb_test_adp_reject;

  bit [31:0] level;

  function new(tb_env env, string name, bit [31:0] level);
    super.new(env, name, TB_REJ_POWER);
    this.level = level;
    env.stream.data_mode = TB_DATA_CONST;
    env.stream.const_sample = level;
  endfunction

endclass

// The first block after a start exceeds ERR_BOUND and halts with no swap,
// since there is no previous set to go back to
class tb_test_adp_err_first extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_err_first");
    max_cycles = 2 * TB_BLOCK_CLOCKS;
  endfunction

  virtual task body();
    tb_axil_op op;
    setup_engine();
    fill_shadow();
    write_reg(TB_ADP_ERR_BOUND, 32'h0);
    tick(200);
    start_cont("continuous start");
    wait_settled("halt on the first block");

    expect_halt(TB_HALT_ERROR, 1'b0, 1'b0, "error halt");
    rd(TB_ADP_BLK_ERR, op);
    if (op.rdata == 32'h0) env.sb.intent("BLK_ERR is zero, so the bound of zero was not exceeded");
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h0, "no block written");
    expect_reg(TMO_REG_STATUS, 32'h1 << TMO_ST_ADP_HALTED, 32'h1 << TMO_ST_ADP_HALTED,
               "ADP_HALTED raised");
    expect_irq(TMO_ST_ADP_HALTED, "ADP_HALTED");
    expect_status(TMO_ST_ADP_HALTED, 1'b1, "ADP_HALTED");
    expect_status(TMO_ST_ADP_DONE, 1'b0, "no ADP_DONE");
    expect_status(TMO_ST_SWAP_FIRED, 1'b0, "no swap fired");
    expect_queue(0, 0, "no revert pushed");
    expect_active(0, "bank 0 still active");
    expect_banks("banks after the halt");
    expect_no_rejections("error halt");
  endtask

endclass

// A block exceeds ERR_BOUND after an engine swap has fired, so the engine
// pushes a revert to the previous set before it halts
class tb_test_adp_revert extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_revert");
    max_cycles = 3 * TB_BLOCK_CLOCKS;
  endfunction

  virtual task body();
    setup_engine();
    tick(200);
    start_cont("continuous start");

    // the first block copied the reset bound when it was armed, the second
    // takes zero
    wait_state(TB_ST_CAPTURE, "first capture");
    write_reg(TB_ADP_ERR_BOUND, 32'h0);
    wait_status(TMO_ST_ADP_DONE, "first block pushed");
    wait_settled("halt on the second block", 2 * TB_BLOCK_CLOCKS);
    tick(200);

    expect_halt(TB_HALT_ERROR, 1'b1, 1'b1, "error halt with a previous set");
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h1, "one block written");
    expect_irq(TMO_ST_ADP_HALTED, "ADP_HALTED");
    expect_status(TMO_ST_ADP_HALTED, 1'b1, "ADP_HALTED");
    expect_status(TMO_ST_ADP_DONE, 1'b1, "ADP_DONE of the first block");
    expect_status(TMO_ST_SWAP_FIRED, 1'b1, "engine swap and revert fired");
    expect_status(TMO_ST_SWAP_REJECTED, 1'b0, "no push rejected");
    expect_queue(0, 0, "revert fired and left the queue");
    expect_active(0, "bank 0, the previous set, active again");
    read_banks();
    expect_no_rejections("error halt after a swap");
  endtask

endclass

// A candidate over NORM_BOUND is dropped and nothing is written
class tb_test_adp_norm extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_norm");
    max_cycles = 2 * TB_BLOCK_CLOCKS;
  endfunction

  virtual task body();
    tb_axil_op op;
    setup_engine();
    fill_shadow();
    write_reg(TB_ADP_NORM_BOUND, 32'h0);
    tick(200);
    start_single(count() + 400, "single-block start");
    wait_settled("halt on the norm");

    expect_halt(TB_HALT_NORM, 1'b0, 1'b0, "norm halt");
    rd(TB_ADP_COEF_NORM, op);
    if (op.rdata == 32'h0) env.sb.intent("COEF_NORM is zero, so the bound of zero was not exceeded");
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h0, "no block written");
    expect_irq(TMO_ST_ADP_HALTED, "ADP_HALTED");
    expect_status(TMO_ST_ADP_HALTED, 1'b1, "ADP_HALTED");
    expect_status(TMO_ST_ADP_DONE, 1'b0, "no ADP_DONE");
    expect_queue(0, 0, "queue empty");
    expect_banks("banks after the norm halt");
    expect_no_rejections("norm halt");
  endtask

endclass

// Host writes and pushes refused in every busy phase of a real block, then
// an abort with the engine's swap queued: the entry goes and never fires
class tb_test_adp_abort extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_abort");
    max_cycles = 2 * TB_BLOCK_CLOCKS;
  endfunction

  task refused_in(int state, string what);
    tb_axil_op op;
    wait_state(state, what);
    wr(tb_coef_addr(1, 3, 1'b1), 32'h155, op);
    expect_resp(op, TB_SLVERR, {what, ": coefficient write"});
    expect_status(TMO_ST_COEF_REFUSED, 1'b1, {what, ": COEF_REFUSED"});
    push_expect(1'b1, count() + 5000, TB_SLVERR, {what, ": host push"});
    expect_reason(TMO_SWS_REJ_BUSY, {what, ": push reason"});
    write_reg(TMO_REG_STATUS, 32'h1 << TMO_ST_SWAP_REJECTED);
  endtask

  virtual task body();
    longint unsigned idx;
    setup_engine();
    write_reg(TB_ADP_SWAP_LEAD, 32'd8192);
    tick(200);
    start_cont("continuous start");
    refused_in(TB_ST_CAPTURE, "capture");
    refused_in(TB_ST_ALIGN, "alignment");
    refused_in(TB_ST_LMS, "LMS pass");
    wait_status(TMO_ST_ADP_DONE, "engine push accepted");
    expect_queue(1, 1, "engine entry queued");
    read64(TB_ADP_LAST_SWAP_LO, idx);

    // the capture armed at the swap index is busy too
    push_expect(1'b0, idx + 400, TB_SLVERR, "host push with the engine entry queued");
    abort("abort with the engine entry queued");
    expect_queue(0, 0, "engine entry flushed");
    wait_count_past(idx + 200, "engine swap index");
    expect_status(TMO_ST_SWAP_FIRED, 1'b0, "flushed swap never fired");
    expect_active(0, "bank 0 still active");
    wait_settled("idle after the abort");
    expect_reg(TB_ADP_STATUS, 32'hFFF, 32'h0, "idle and not halted after the abort");
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h1, "one block written");
    read_banks();
  endtask

endclass

// An abort that the engine takes in the clock where its swap fires lets the
// swap take effect, and one a clock earlier flushes it. The stream waits in
// front of the swap index, so that the beat that carries it is accepted a
// chosen number of edges after the abort write.
class tb_test_adp_fire_edge extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_fire_edge");
    max_cycles = 3 * TB_BLOCK_CLOCKS;
  endfunction

  // The abort answer comes in the clock after the window write, which is the
  // clock after the accept edge, so the flush acts two edges after it
  task abort_at_swap(int edges_after, bit fires, int bank, string what);
    longint unsigned idx;
    tb_axil_op op;
    start_cont({what, ": continuous start"});
    wait_status(TMO_ST_ADP_DONE, {what, ": engine push accepted"});
    write_reg(TMO_REG_STATUS, 32'h1 << TMO_ST_ADP_DONE);
    expect_queue(1, 1, {what, ": engine entry queued"});
    read64(TB_ADP_LAST_SWAP_LO, idx);

    stop_before(idx, {what, ": stream held before the swap"});
    tick(8);
    env.host.zero_wait_pct = 100;
    op = post_write(TB_ADP_CTRL, 32'h0);
    while (!op.accepted) tick();
    tick(edges_after - 1);
    start_traffic();
    wait_op(op);
    env.host.zero_wait_pct = 50;
    expect_resp(op, TB_OKAY, {what, ": abort"});
    tick(8);
    expect_status(TMO_ST_SWAP_FIRED, fires, {what, ": SWAP_FIRED"});
    expect_active(bank, {what, ": active bank"});
    expect_queue(0, 0, {what, ": queue empty"});
    wait_settled({what, ": idle after the abort"});
    expect_reg(TB_ADP_STATUS, 32'hFFF, 32'h0, {what, ": idle and not halted"});
    read_banks();
  endtask

  virtual task body();
    setup_engine();
    write_reg(TB_ADP_SWAP_LEAD, 32'd4096);
    tick(200);
    abort_at_swap(3, 1'b0, 0, "abort a clock before the swap");
    abort_at_swap(2, 1'b1, 1, "abort in the clock of the swap");
  endtask

endclass

// An OUT_GAIN write in the middle of a continuous capture rejects that block
// with GAIN_WR, and the next block goes on to its swap
class tb_test_adp_gain_wr extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_gain_wr");
    max_cycles = 2 * TB_BLOCK_CLOCKS;
  endfunction

  virtual task body();
    bit [31:0] value;
    bit exact;
    setup_engine();
    tick(200);
    start_cont("continuous start");
    wait_state(TB_ST_CAPTURE, "first capture");
    tick(1000);
    write_reg(TMO_REG_OUT_GAIN, 32'h3800);
    wait_status(TMO_ST_BLK_REJECTED, "block rejected");
    expect_rejection(TB_REJ_GAIN_WR, "OUT_GAIN written in the capture");
    read_status(value, exact);
    if (!value[TB_ADP_BUSY] || value[TB_ADP_HALTED])
      env.sb.intent($sformatf("engine not busy after the rejection, ADP_STATUS 0x%08h", value));

    wait_status(TMO_ST_ADP_DONE, "next block pushed");
    expect_status(TMO_ST_ADP_HALTED, 1'b0, "no halt");
    write_reg(TMO_REG_STATUS, 32'h1 << TMO_ST_ADP_DONE);
    read_status(value, exact);
    if (!value[TB_ADP_BUSY] || value[TB_ADP_HALTED])
      env.sb.intent($sformatf("engine not busy after the push, ADP_STATUS 0x%08h", value));
    expect_reg(TMO_REG_OUT_GAIN, 32'hFFFF, 32'h3800, "OUT_GAIN kept");
    tick(400);
    expect_status(TMO_ST_SWAP_FIRED, 1'b1, "engine swap fired");
    expect_active(1, "bank 1 active after the swap");
    abort("abort after the second block");
    wait_settled("idle after the abort");
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h1, "one block written");
    expect_reg(TB_ADP_REJ_BASE + 12'(4 * (TB_REJ_GAIN_WR - 1)), 32'hFFFF_FFFF, 32'h0,
               "GAIN_WR counter cleared");
    read_banks();
  endtask

endclass

// NAMED ADAPTATION TESTS
function automatic tb_test tb_make_adp_test(string name, tb_env env);
  tb_test_adp_own adp_own;
  tb_test_adp_txon adp_txon;
  tb_test_adp_bypass adp_bypass;
  tb_test_adp_gap adp_gap;
  tb_test_adp_sync adp_sync;
  tb_test_adp_power adp_power;
  tb_test_adp_err_first adp_err_first;
  tb_test_adp_revert adp_revert;
  tb_test_adp_norm adp_norm;
  tb_test_adp_abort adp_abort;
  tb_test_adp_fire_edge adp_fire_edge;
  tb_test_adp_gain_wr adp_gain_wr;
  case (name)
    "adp_own": begin
      adp_own = new(env);
      return adp_own;
    end
    "adp_txon": begin
      adp_txon = new(env);
      return adp_txon;
    end
    "adp_bypass": begin
      adp_bypass = new(env);
      return adp_bypass;
    end
    "adp_gap": begin
      adp_gap = new(env);
      return adp_gap;
    end
    "adp_sync": begin
      adp_sync = new(env);
      return adp_sync;
    end
    // I and Q of 73 give 10,658 LSB^2, just under -50 dBFS
    "adp_zero", "adp_low": begin
      adp_power = new(env, name, name == "adp_zero" ? 32'h0 : 32'h0049_0049);
      return adp_power;
    end
    "adp_err_first": begin
      adp_err_first = new(env);
      return adp_err_first;
    end
    "adp_revert": begin
      adp_revert = new(env);
      return adp_revert;
    end
    "adp_norm": begin
      adp_norm = new(env);
      return adp_norm;
    end
    "adp_abort": begin
      adp_abort = new(env);
      return adp_abort;
    end
    "adp_fire_edge": begin
      adp_fire_edge = new(env);
      return adp_fire_edge;
    end
    "adp_gain_wr": begin
      adp_gain_wr = new(env);
      return adp_gain_wr;
    end
    default: return tb_make_reset_test(name, env);
  endcase
endfunction
