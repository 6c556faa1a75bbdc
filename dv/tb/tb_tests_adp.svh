// Directed tests of the adaptation engine seen from the top level.

localparam [11:0] TB_ADP_CTRL = TMO_REG_ADP_BASE + 12'h000;
localparam [11:0] TB_ADP_STATUS = TMO_REG_ADP_BASE + 12'h004;
localparam [11:0] TB_ADP_CAP_START_LO = TMO_REG_ADP_BASE + 12'h008;
localparam [11:0] TB_ADP_REJ_BASE = TMO_REG_ADP_BASE + 12'h080;

localparam integer TB_ADP_BUSY = 4;
localparam integer TB_ADP_TERMS = 8;  // terms filled and read back
localparam integer TB_ADP_REASON_LSB = 12;

localparam integer TB_REJ_TXON = 1;
localparam integer TB_REJ_BYPASS = 2;
localparam integer TB_REJ_TX_GAP = 4;
localparam integer TB_REJ_SYNC = 6;
localparam integer TB_REJ_POWER = 9;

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

// NAMED ADAPTATION TESTS
function automatic tb_test tb_make_adp_test(string name, tb_env env);
  tb_test_adp_own adp_own;
  tb_test_adp_txon adp_txon;
  tb_test_adp_bypass adp_bypass;
  tb_test_adp_gap adp_gap;
  tb_test_adp_sync adp_sync;
  tb_test_adp_power adp_power;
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
    default: return null;
  endcase
endfunction
