// Unit testbench of tmo_in against the clock-level reference.
`timescale 1ns / 1ps

module tb_tmo_in;

  import tmo_in_ref_pkg::*;

  localparam logic [63:0] TOP = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int WAIT_LIMIT = 4000;
  localparam int REPORT_LIMIT = 12;

  typedef enum int {
    BEAT_ALL,
    BEAT_RAND,
    BEAT_NONE
  } beat_mode_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  stim_t        st;
  wire          s_axis_tx_tready;
  wire          in_push_done;
  wire          in_push_ok;
  wire   [ 2:0] in_push_rej;
  wire          in_eng_push_done;
  wire          in_eng_push_ok;
  wire          in_valid_s1;
  wire   [63:0] in_data_s1;
  wire   [63:0] in_idx_s1;
  wire   [ 1:0] in_bank_s1;
  wire   [ 1:0] in_byp_s1;
  wire   [ 1:0] in_txon_s1;
  wire          in_txen_s1;
  wire          in_gap_s1;
  wire          in_sync_s1;
  wire   [15:0] in_gain_s1;
  wire   [23:0] in_shift_s1;
  wire   [63:0] in_count;
  wire          in_active_bank;
  wire   [ 1:0] in_bank_lock;
  wire          in_draining;
  wire   [ 2:0] in_swq_count;
  wire   [ 2:0] in_swq_eng_count;
  wire          in_push_busy;
  wire          in_sync_busy;
  wire          in_ev_fire;
  wire          in_ev_fire_bank;
  wire   [ 1:0] in_ev_fire_src;
  wire          in_ev_late;
  wire          in_ev_sync_moved;

  tmo_in dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tx_tvalid(st.tvalid),
      .s_axis_tx_tready(s_axis_tx_tready),
      .s_axis_tx_tdata (st.tdata),
      .sync            (st.sync),
      .tx_on           (st.tx_on),
      .csr_tx_en       (st.tx_en),
      .csr_bypass      (st.bypass),
      .csr_gain        (st.gain),
      .csr_shift       (st.shift),
      .csr_txon_dly    (st.txon_dly),
      .csr_sync_load   (st.sync_load),
      .csr_push_req    (st.host_req),
      .csr_push_bank   (st.host_bank),
      .csr_push_idx    (st.host_idx),
      .csr_flush_host  (st.flush_host),
      .in_push_done    (in_push_done),
      .in_push_ok      (in_push_ok),
      .in_push_rej     (in_push_rej),
      .eng_push_req    (st.eng_req),
      .eng_push_bank   (st.eng_bank),
      .eng_push_idx    (st.eng_idx),
      .eng_push_revert (st.eng_revert),
      .eng_flush       (st.eng_flush),
      .in_eng_push_done(in_eng_push_done),
      .in_eng_push_ok  (in_eng_push_ok),
      .in_valid_s1     (in_valid_s1),
      .in_data_s1      (in_data_s1),
      .in_idx_s1       (in_idx_s1),
      .in_bank_s1      (in_bank_s1),
      .in_byp_s1       (in_byp_s1),
      .in_txon_s1      (in_txon_s1),
      .in_txen_s1      (in_txen_s1),
      .in_gap_s1       (in_gap_s1),
      .in_sync_s1      (in_sync_s1),
      .in_gain_s1      (in_gain_s1),
      .in_shift_s1     (in_shift_s1),
      .in_count        (in_count),
      .in_active_bank  (in_active_bank),
      .in_bank_lock    (in_bank_lock),
      .in_draining     (in_draining),
      .in_swq_count    (in_swq_count),
      .in_swq_eng_count(in_swq_eng_count),
      .in_push_busy    (in_push_busy),
      .in_sync_busy    (in_sync_busy),
      .in_ev_fire      (in_ev_fire),
      .in_ev_fire_bank (in_ev_fire_bank),
      .in_ev_fire_src  (in_ev_fire_src),
      .in_ev_late      (in_ev_late),
      .in_ev_sync_moved(in_ev_sync_moved)
  );

  // REFERENCE AND COMPARE
  in_ref m = new();
  int    test_errors;
  int    total_passed;
  int    total_failed;
  string test_name;

  // Outputs seen at the last falling edge, for the agents
  logic  seen_push_done;
  logic  [2:0] seen_push_rej;
  logic  seen_eng_done;
  logic  seen_eng_ok;
  logic  seen_eng_cancel;

  function automatic void mismatch(string what, logic [63:0] expected, logic [63:0] got);
    test_errors++;
    if (test_errors <= REPORT_LIMIT) begin
      $display("MISMATCH %s clock %0d: %s expected %0h got %0h", test_name, m.clock_no, what,
               expected, got);
    end
  endfunction

  function automatic void expect_true(bit condition, string what);
    if (!condition) begin
      test_errors++;
      if (test_errors <= REPORT_LIMIT) begin
        $display("EXPECT %s clock %0d: %s", test_name, m.clock_no, what);
      end
    end
  endfunction

  task automatic check_value(string what, logic [63:0] expected, logic [63:0] got);
    if (expected !== got) mismatch(what, expected, got);
  endtask

  task automatic compare();
    check_value("tready", m.ready, s_axis_tx_tready);
    check_value("valid_s1", m.valid_s1, in_valid_s1);
    if (m.valid_s1) begin
      check_value("data_s1", m.data_s1, in_data_s1);
      check_value("idx_s1", m.idx_s1, in_idx_s1);
      check_value("bank_s1", m.bank_s1, in_bank_s1);
      check_value("byp_s1", m.byp_s1, in_byp_s1);
      check_value("txon_s1", m.txon_s1, in_txon_s1);
      check_value("txen_s1", m.txen_s1, in_txen_s1);
      check_value("gap_s1", m.gap_s1, in_gap_s1);
      check_value("sync_s1", m.sync_s1, in_sync_s1);
      check_value("gain_s1", m.gain_s1, in_gain_s1);
      check_value("shift_s1", m.shift_s1, in_shift_s1);
    end
    check_value("count", m.count, in_count);
    check_value("active_bank", m.active, in_active_bank);
    check_value("bank_lock", m.e_lock, in_bank_lock);
    check_value("draining", (m.drain[0] > 0) || (m.drain[1] > 0), in_draining);
    check_value("swq_count", m.q.size(), in_swq_count);
    check_value("swq_eng_count", m.eng_entries(), in_swq_eng_count);
    check_value("push_busy", m.e_busy, in_push_busy);
    check_value("sync_busy", m.e_pending, in_sync_busy);
    check_value("push_done", m.e_done && m.e_host, in_push_done);
    check_value("push_ok", m.e_done && m.e_host && m.e_rej == TMO_REJ_NONE, in_push_ok);
    check_value("push_rej", (m.e_done && m.e_host) ? m.e_rej : TMO_REJ_NONE, in_push_rej);
    check_value("eng_done", m.e_done && !m.e_host, in_eng_push_done);
    check_value("eng_ok", m.e_done && !m.e_host && m.e_rej == TMO_REJ_NONE, in_eng_push_ok);
    check_value("ev_fire", m.ev_fire, in_ev_fire);
    if (m.ev_fire) begin
      check_value("ev_fire_bank", m.ev_fire_bank, in_ev_fire_bank);
      check_value("ev_fire_src", m.ev_fire_src, in_ev_fire_src);
    end
    check_value("ev_late", m.ev_late, in_ev_late);
    check_value("ev_sync_moved", m.sync_s1, in_ev_sync_moved);

    // Queue contents, slot by slot
    for (int slot = 0; slot < TMO_SWQ_DEPTH; slot++) begin
      bit live = slot < m.q.size();
      check_value($sformatf("q_valid[%0d]", slot), live, dut.u_swq.q_valid[slot]);
      if (live) begin
        check_value($sformatf("q_idx[%0d]", slot), m.q[slot].idx, dut.u_swq.q_idx[slot*64+:64]);
        check_value($sformatf("q_bank[%0d]", slot), m.q[slot].bank, dut.u_swq.q_bank[slot]);
        check_value($sformatf("q_src[%0d]", slot), m.q[slot].src, dut.u_swq.q_src[slot*2+:2]);
        check_value($sformatf("q_prev[%0d]", slot), m.q[slot].idx - 64'd1,
                    dut.u_swq.q_prev[slot*64+:64]);
      end
    end
  endtask

  // Optional trace of a window of simulation time, in clocks of 10 ns
  longint trace_from = -1;
  longint trace_to = -1;

  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  function automatic void trace();
    string line;
    line = $sformatf(
        "%0t C=%0h beat=%0b sync=%0b L=%0h moved=%0b pend=%0b chk=%0b/%0d rej=%0d done=%0b q:",
        $time,
        m.count,
        st.tvalid,
        st.sync,
        m.load_prev,
        m.sync_s1,
        m.e_pending,
        m.chk_on,
        m.chk_src,
        m.e_rej,
        m.e_done
    );
    foreach (m.q[i]) line = {line, $sformatf(" %0d/%0h", m.q[i].src, m.q[i].idx)};
    $display("%s", line);
  endfunction

  always @(negedge clk) begin
    seen_eng_cancel = 1'b0;
    if (!rst_n) begin
      m.reset();
    end else begin
      m.eval(st);
      compare();
      seen_eng_cancel = m.e_cancel;
      if ($time / 10 >= trace_from && $time / 10 <= trace_to) trace();
    end
    seen_push_done = in_push_done;
    seen_push_rej  = in_push_rej;
    seen_eng_done  = in_eng_push_done;
    seen_eng_ok    = in_eng_push_ok;
  end

  always @(posedge clk) begin
    if (rst_n) m.commit();
  end

  // STIMULUS STATE
  beat_mode_t       beat_mode;
  int               p_valid;  // percent of clocks with a beat
  bit               traffic;  // random pushes, syncs and flushes
  bit               periodic;  // syncs that reload the running count
  int               period;
  int               period_phase;
  int               p_host;  // per mille per clock
  int               p_eng;
  int               p_revert;  // percent of engine pushes
  int               p_flush_host;
  int               p_flush_eng;
  int               p_sync;
  int               p_load;
  int               p_settings;  // per mille
  int               p_txon_flip;  // percent
  int               host_cool;
  int               eng_cool;  // clocks after a flush before the engine pushes again
  int               eng_cancels;  // engine pushes cancelled in check
  int               sync_hold;  // clocks that sync stays high
  int               p_sync_hold;  // percent of random syncs held high
  logic       [2:0] host_log                                                         [$];
  logic             eng_log                                                          [$];

  function automatic void idle_inputs();
    st        = '0;
    st.tx_en  = 1'b1;
    st.gain   = 16'h4000;
    host_cool = 0;
    eng_cool  = 0;
    sync_hold = 0;
    host_log.delete();
    eng_log.delete();
  endfunction

  function automatic void set_quiet();
    beat_mode    = BEAT_NONE;
    p_valid      = 100;
    traffic      = 0;
    periodic     = 0;
    period       = 64;
    period_phase = 0;
    p_host       = 0;
    p_eng        = 0;
    p_revert     = 0;
    p_flush_host = 0;
    p_flush_eng  = 0;
    p_sync       = 0;
    p_sync_hold  = 0;
    p_load       = 0;
    p_settings   = 0;
    p_txon_flip  = 0;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [63:0] pick_idx();
    int pick = $urandom_range(99);
    if (pick < 30) return m.count + 64'(58 + $urandom_range(12));
    if (pick < 55) return m.count + 64'(64 + $urandom_range(400));
    if (pick < 70 && m.q.size() != 0) return m.q[m.q.size()-1].idx + 64'($urandom_range(4));
    if (pick < 78) return m.count - 64'($urandom_range(2000));
    if (pick < 90) return m.count + 64'(64 + $urandom_range(3000));
    if (pick < 91) return m.count + 64'h8000_0000_0000_0000 - 64'($urandom_range(2));
    if (pick < 92) begin
      // Around the farthest lead, and short of it by what a backward jump can add
      return $urandom_range(
          1
      ) ? m.count + TMO_MAX_LEAD + 64'($urandom_range(
          4
      )) - 64'd2 : m.count + TMO_MAX_LEAD - 64'($urandom_range(
          200000
      ));
    end
    if (pick < 95) begin
      // Far ahead or far behind, so the halves and sections of the distance differ
      logic [63:0] far = (64'd1 << $urandom_range(62, 20)) + 64'($urandom_range(80));
      return $urandom_range(1) ? m.count + far : m.count - far;
    end
    return random64();
  endfunction

  function automatic logic [63:0] pick_load();
    int pick = $urandom_range(99);
    if (pick < 30) return m.count + 64'(2 * $urandom_range(3));
    if (pick < 55) return m.count + 64'($urandom_range(300)) - 64'd150;
    if (pick < 65) return TOP - 64'($urandom_range(300));
    if (pick < 75) return m.count - 64'($urandom_range(100000));
    if (pick < 85) return m.count + 64'($urandom_range(100000));
    return random64();
  endfunction

  // One clock of the agents and the background stimulus, just after the edge
  task automatic tick();
    @(posedge clk);
    #1;

    // Pulses last one clock, unless sync is held
    if (sync_hold > 0) sync_hold--;
    else st.sync = 1'b0;
    st.flush_host = 1'b0;
    st.eng_flush  = 1'b0;

    // A request falls in the clock after its verdict
    if (host_cool > 0) host_cool--;
    if (eng_cool > 0) eng_cool--;
    if (st.host_req && seen_push_done) begin
      st.host_req = 1'b0;
      host_log.push_back(seen_push_rej);
      host_cool = 1;
    end
    if (st.eng_req && seen_eng_done) begin
      st.eng_req = 1'b0;
      eng_log.push_back(seen_eng_ok);
    end

    // The engine withdraws a push that a moving sync cancelled.
    if (st.eng_req && seen_eng_cancel) begin
      st.eng_req = 1'b0;
      eng_cancels++;
      eng_cool = 1;
    end

    case (beat_mode)
      BEAT_ALL:  st.tvalid = 1'b1;
      BEAT_RAND: st.tvalid = $urandom_range(99) < p_valid;
      default:   st.tvalid = 1'b0;
    endcase
    st.tdata = random64();
    if ($urandom_range(99) < p_txon_flip) st.tx_on = !st.tx_on;

    if ($urandom_range(999) < p_settings) begin
      case ($urandom_range(
          5
      ))
        0: st.tx_en = !st.tx_en;
        1: st.bypass = !st.bypass;
        2: st.gain = 16'($urandom());
        3: st.shift = 24'($urandom());
        4: st.txon_dly = 8'($urandom());
        default: st.txon_dly = 8'($urandom_range(3));
      endcase
    end

    if (periodic) begin
      // Load the index the sync beat will have, three clocks ahead of the pulse.
      period_phase++;
      if (period_phase == period - 3) st.sync_load = m.count + 64'd6;
      if (period_phase == period) begin
        st.sync      = 1'b1;
        period_phase = 0;
      end
    end

    if (traffic) begin
      if (!st.host_req && host_cool == 0 && $urandom_range(999) < p_host) begin
        st.host_req  = 1'b1;
        st.host_bank = 1'($urandom());
        st.host_idx  = pick_idx();
      end
      if (!st.eng_req && eng_cool == 0 && $urandom_range(999) < p_eng) begin
        st.eng_req    = 1'b1;
        st.eng_bank   = 1'($urandom());
        st.eng_idx    = pick_idx();
        st.eng_revert = $urandom_range(99) < p_revert;
      end
      if (!st.host_req && $urandom_range(999) < p_flush_host) st.flush_host = 1'b1;
      if ($urandom_range(999) < p_flush_eng) begin
        // An abort withdraws an engine push at the edge before its flush, as
        // tmo_lms does, but a revert push is held until its verdict.
        st.eng_flush = 1'b1;
        if (!st.eng_revert) st.eng_req = 1'b0;
        eng_cool = TMO_PUSH_CLK + 1;
      end
      if (sync_hold == 0 && $urandom_range(999) < p_sync) begin
        st.sync = 1'b1;
        if ($urandom_range(99) < p_sync_hold) sync_hold = $urandom_range(12, 1);
      end
      if ($urandom_range(999) < p_load) st.sync_load = pick_load();
    end
  endtask

  task automatic ticks(int n);
    repeat (n) tick();
  endtask

  // TEST FRAME
  task automatic reset_dut();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic start_test(string name);
    test_name   = name;
    test_errors = 0;
    set_quiet();
    reset_dut();
    m.clear_tallies();
    tick();
  endtask

  task automatic end_test();
    ticks(4);
    if (test_errors == 0) begin
      total_passed++;
      $display("PASS %s", test_name);
    end else begin
      total_failed++;
      $display("FAIL %s: %0d errors", test_name, test_errors);
    end
  endtask

  // PUSH HELPERS
  // The request goes up in the current clock and the helper returns in the
  // clock after the verdict, with the request down again.
  task automatic host_push(logic bank, logic [63:0] idx, output logic [2:0] rej);
    int waited = 0;
    int logged;
    // The host leaves its request low for a clock between pushes.
    host_idle();
    logged       = host_log.size();
    st.host_req  = 1'b1;
    st.host_bank = bank;
    st.host_idx  = idx;
    while (host_log.size() == logged && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    expect_true(host_log.size() > logged, "host push got a verdict");
    rej = (host_log.size() > logged) ? host_log[$] : 3'bxxx;
  endtask

  task automatic host_idle();
    while (host_cool > 0) tick();
  endtask

  task automatic eng_push(logic bank, logic [63:0] idx, logic revert, output logic ok);
    int waited = 0;
    int logged = eng_log.size();
    int cancelled = eng_cancels;
    while (eng_cool > 0) tick();
    st.eng_req    = 1'b1;
    st.eng_bank   = bank;
    st.eng_idx    = idx;
    st.eng_revert = revert;
    while (eng_log.size() == logged && eng_cancels == cancelled && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    expect_true(eng_log.size() > logged, "engine push got a verdict");
    ok = (eng_log.size() > logged) ? eng_log[$] : 1'bx;
  endtask

  task automatic host_push_expect(logic bank, logic [63:0] idx, logic [2:0] want, string what);
    logic [2:0] rej;
    host_push(bank, idx, rej);
    expect_true(rej === want, $sformatf("%s: reason %0d, expected %0d", what, rej, want));
  endtask

  task automatic eng_push_expect(logic bank, logic [63:0] idx, logic revert, logic want,
                                 string what);
    logic ok;
    eng_push(bank, idx, revert, ok);
    expect_true(ok === want, $sformatf("%s: ok %0b, expected %0b", what, ok, want));
  endtask

  // Ticks until a swap fires; the DUT outputs then show the firing beat.
  task automatic wait_fire(output bit seen);
    int waited = 0;
    seen = 0;
    while (!seen && waited < WAIT_LIMIT) begin
      tick();
      waited++;
      seen = in_ev_fire;
    end
    expect_true(seen, "a swap fired");
  endtask

  task automatic expect_fire(logic [63:0] idx0, logic [1:0] banks, string what);
    expect_true(in_ev_fire === 1'b1, {what, ": fired"});
    expect_true(in_idx_s1 === idx0, $sformatf(
                "%s: lane-0 index %0h, expected %0h", what, in_idx_s1, idx0));
    expect_true(in_bank_s1 === banks, $sformatf(
                "%s: bank tags %b, expected %b", what, in_bank_s1, banks));
  endtask

  // Beats at exactly the next n edges; returns in the clock after the last one.
  task automatic beats(int n);
    st.tvalid = 1'b1;
    beat_mode = BEAT_ALL;
    ticks(n - 1);
    beat_mode = BEAT_NONE;
    tick();
  endtask

  // Sets the load and pulses sync three clocks later, during continuous beats.
  task automatic sync_to(logic [63:0] load);
    st.sync_load = load;
    ticks(3);
    st.sync = 1'b1;
    tick();
  endtask

  // Ticks until the reference count reaches the target, within a limit.
  task automatic tick_to_count(logic [63:0] target);
    int waited = 0;
    while (m.count != target && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    expect_true(m.count == target, $sformatf("count reached %0h", target));
  endtask

  task automatic wait_sync_check();
    int waited = 0;
    while ((m.sc_on || m.sync_s1) && waited < 20) begin
      tick();
      waited++;
    end
  endtask

  // DIRECTED CASES
  task automatic test_odd_lane();
    logic [63:0] idx;
    bit seen;
    start_test("odd_lane_swap");
    beat_mode = BEAT_ALL;
    ticks(5);
    idx = m.count + 64'd101;
    host_push_expect(1'b1, idx, TMO_REJ_NONE, "odd push");
    wait_fire(seen);
    expect_fire(idx - 64'd1, 2'b10, "lane-1 fire");
    expect_true(in_active_bank === 1'b1, "bank 1 active after the fire");
    expect_true(in_bank_lock === 2'b11, "old bank drains");
    idx = m.count + 64'd100;
    host_push_expect(1'b0, idx, TMO_REJ_NONE, "even push");
    wait_fire(seen);
    expect_fire(idx, 2'b00, "lane-0 fire");
    ticks(TMO_DRAIN_CLK + 2);
    expect_true(in_bank_lock === 2'b01 && !in_draining, "bank 1 unlocked after draining");
    end_test();
  endtask

  task automatic test_wrap();
    bit seen;
    start_test("counter_wrap_swap");
    beat_mode = BEAT_ALL;
    ticks(3);
    sync_to(TOP - 64'd199);
    wait_sync_check();
    host_push_expect(1'b1, TOP, TMO_REJ_NONE, "push at 2^64-1");
    host_push_expect(1'b0, 64'd1, TMO_REJ_NONE, "push at 1 after the wrap");
    host_push_expect(1'b1, 64'd2, TMO_REJ_ORDER, "push at 2 behind 1");
    wait_fire(seen);
    expect_fire(TOP - 64'd1, 2'b10, "fire on the last odd index");
    tick();
    expect_fire(64'd0, 2'b01, "fire on lane 1 of the wrapped beat");
    expect_true(in_count === 64'd2, "count wrapped to 2");
    // leads measured across the wrap
    beat_mode = BEAT_NONE;
    ticks(2);
    sync_to(TOP - 64'd39);
    beats(1);
    wait_sync_check();
    host_push_expect(1'b0, m.count + 64'd63, TMO_REJ_LEAD, "wrapped lead 63");
    host_push_expect(1'b0, m.count + 64'd64, TMO_REJ_NONE, "wrapped lead 64");
    // Odd count crossing a 32-bit boundary, lane-1 fire on an index with a zero low half
    st.flush_host = 1'b1;
    tick();
    sync_to(64'h0000_0007_FFFF_FF01);
    beats(1);
    wait_sync_check();
    host_push_expect(1'b1, 64'h0000_0008_0000_0000, TMO_REJ_NONE, "push at a zero low half");
    beat_mode = BEAT_ALL;
    wait_fire(seen);
    expect_fire(64'h0000_0007_FFFF_FFFF, 2'b10, "lane-1 fire across the low half");
    end_test();
  endtask

  task automatic test_parity_pairs();
    logic [63:0] n;
    bit seen;
    start_test("consecutive_pairs");
    beat_mode = BEAT_ALL;
    ticks(4);
    n = m.count + 64'd200;
    host_push_expect(1'b1, n, TMO_REJ_NONE, "lane-0 n");
    host_push_expect(1'b0, n + 64'd1, TMO_REJ_ORDER, "n+1 behind n");
    host_push_expect(1'b0, n + 64'd2, TMO_REJ_NONE, "lane-0 n+2");
    wait_fire(seen);
    expect_fire(n, 2'b11, "lane-0 first");
    tick();
    expect_fire(n + 64'd2, 2'b00, "lane-0 second, next beat");
    n = m.count + 64'd201;
    host_push_expect(1'b1, n, TMO_REJ_NONE, "lane-1 n");
    host_push_expect(1'b0, n + 64'd1, TMO_REJ_ORDER, "n+1 behind n");
    host_push_expect(1'b0, n + 64'd2, TMO_REJ_NONE, "lane-1 n+2");
    wait_fire(seen);
    expect_fire(n - 64'd1, 2'b10, "lane-1 first");
    tick();
    expect_fire(n + 64'd1, 2'b01, "lane-1 second, next beat");
    end_test();
  endtask

  task automatic test_sync_jumps();
    logic [63:0] c;
    logic [63:0] load;
    int lates;
    bit seen;
    start_test("sync_jumps_with_entries");
    beat_mode = BEAT_ALL;
    ticks(4);

    // Backward: engine entry dropped, revert to L+64 at the head, hosts kept.
    // Beats pause while the pushes go in, so the revert at C+66 stays queued.
    beat_mode = BEAT_NONE;
    tick();
    c = m.count;
    eng_push_expect(1'b1, c - 64'd5000, 1'b1, 1'b1, "revert with an index behind the count");
    expect_true(dut.u_swq.q_idx[63:0] === c + 64'd66, "revert push placed at C+66");
    eng_push_expect(1'b0, c + 64'd400, 1'b0, 1'b1, "engine 400");
    host_push_expect(1'b1, c + 64'd600, TMO_REJ_NONE, "host 600");
    host_push_expect(1'b0, c + 64'd5000, TMO_REJ_NONE, "host 5000");
    beat_mode = BEAT_ALL;
    load = m.count + 64'd6 - 64'd1000;
    lates = 0;
    sync_to(load);
    for (int i = 0; i < 6; i++) begin
      if (in_ev_late) lates++;
      tick();
    end
    expect_true(lates == 1, "one late pulse for the backward jump");
    expect_true(in_swq_count == 3 && in_swq_eng_count == 1, "revert and two hosts left");
    expect_true(m.q.size() == 3 && m.q[0].src == TMO_SRC_REVERT && m.q[0].idx == load + 64'd64,
                "revert moved to L+64 at the head");
    wait_fire(seen);
    expect_fire(load + 64'd64, 2'b11, "moved revert fires");
    st.flush_host = 1'b1;
    tick();

    // Forward with a revert: host 65 past L is dropped
    beat_mode = BEAT_NONE;
    tick();
    c = m.count;
    eng_push_expect(1'b1, random64(), 1'b1, 1'b1, "revert with a random index");
    expect_true(dut.u_swq.q_idx[63:0] === c + 64'd66, "random-index revert placed at C+66");
    host_push_expect(1'b0, c + 64'd3000, TMO_REJ_NONE, "host 3000");
    beat_mode = BEAT_ALL;
    load = c + 64'd3000 - 64'd65;
    sync_to(load);
    ticks(6);
    expect_true(in_swq_count == 1 && m.q.size() == 1 && m.q[0].src == TMO_SRC_REVERT,
                "only the moved revert is left");
    wait_fire(seen);
    expect_fire(load + 64'd64, 2'b11, "forward revert fires");

    // Forward without a revert: host exactly 64 past L is kept
    c = m.count;
    host_push_expect(1'b0, c + 64'd300, TMO_REJ_NONE, "host 300");
    host_push_expect(1'b0, c + 64'd3000, TMO_REJ_NONE, "host 3000");
    load = c + 64'd3000 - 64'd64;
    sync_to(load);
    ticks(6);
    expect_true(in_swq_count == 1 && m.q.size() == 1 && m.q[0].idx == c + 64'd3000,
                "host 64 past L kept");
    wait_fire(seen);
    expect_fire(c + 64'd3000, 2'b00, "kept host fires");
    end_test();
  endtask

  // Entries due on the sync beat or while its check is pending never fire.
  task automatic test_due_during_sync();
    logic [63:0] h;
    int fires;
    int lates;
    start_test("due_during_sync_check");
    beat_mode = BEAT_ALL;
    ticks(4);
    for (int shift = 0; shift <= 8; shift += 2) begin
      // A sync that jumps the count to just before an entry
      h = m.count + 64'd300;
      host_idle();
      host_push_expect(1'b1, h, TMO_REJ_NONE, "entry ahead");
      st.sync_load = h - 64'd2 - 64'(shift);
      ticks(3);
      st.sync = 1'b1;
      fires   = 0;
      lates   = 0;
      for (int i = 0; i < 8; i++) begin
        tick();
        if (in_ev_fire) fires++;
        if (in_ev_late) lates++;
      end
      expect_true(fires == 0, $sformatf("no fire in the sync check (%0d)", shift));
      expect_true(lates == 1 && in_swq_count == 0, $sformatf("entry dropped late (%0d)", shift));
    end
    // A due swap on the beat of a moving sync
    h = m.count + 64'd200;
    host_idle();
    host_push_expect(1'b1, h, TMO_REJ_NONE, "entry due on the sync beat");
    st.sync_load = h + 64'd1000;
    tick_to_count(h);
    st.sync = 1'b1;
    tick();
    expect_true(in_sync_s1 && !in_ev_fire, "no fire on the beat of a moving sync");
    ticks(6);
    expect_true(in_swq_count == 0 && in_active_bank == 1'b0, "entry dropped, bank unchanged");
    end_test();
  endtask

  // Raises sync so that it is taken at the next edge; the clock after that
  // edge is the first one where a request set now would show.
  task automatic sync_now();
    st.sync = 1'b1;
    tick();
  endtask

  task automatic eng_request(logic bank, logic [63:0] idx, logic revert);
    st.eng_req    = 1'b1;
    st.eng_bank   = bank;
    st.eng_idx    = idx;
    st.eng_revert = revert;
  endtask

  // Ticks until the engine request falls, counting late pulses on the way.
  task automatic eng_settle(output int lates);
    int waited = 0;
    lates = 0;
    while (st.eng_req && waited < 20) begin
      tick();
      if (in_ev_late) lates++;
      waited++;
    end
    repeat (6) begin
      tick();
      if (in_ev_late) lates++;
    end
  endtask

  // A push accepted at the edge of a moving sync is checked against the moved
  // count and joins at the edge where the sync rule acts, which leaves it alone.
  task automatic test_join_at_rule();
    logic [63:0] load;
    logic [63:0] idx;
    int lates;
    int cancels;
    int logged;
    start_test("join_at_sync_rule");
    beat_mode = BEAT_ALL;
    ticks(4);

    // Engine push, which the rule would drop were it in the queue
    load = m.count + 64'd6 - 64'd500;
    st.sync_load = load;
    ticks(3);
    eng_request(1'b1, load + 64'd102, 1'b0);
    sync_now();
    eng_settle(lates);
    expect_true(eng_log.size() == 1 && eng_log[0] === 1'b1, "engine push accepted");
    expect_true(lates == 0 && in_swq_count == 1 && m.q[0].src == TMO_SRC_ENGINE,
                "engine entry joining at the rule edge stays");
    st.eng_flush = 1'b1;
    tick();

    // Revert push checked against the moved count, so it takes L+68
    load = m.count + 64'd6 + 64'd1000;
    st.sync_load = load;
    ticks(3);
    idx = load - 64'd3000;
    eng_request(1'b0, idx, 1'b1);
    sync_now();
    eng_settle(lates);
    beat_mode = BEAT_NONE;
    expect_true(eng_log.size() == 2 && eng_log[1] === 1'b1, "revert push accepted");
    expect_true(lates == 0 && m.q.size() == 1 && dut.u_swq.q_idx[63:0] === load + 64'd68,
                "revert joining at the rule edge placed at L+68 and left alone");

    // A second revert push finds the queue not empty
    eng_push_expect(1'b1, m.count + 64'd1000, 1'b1, 1'b0, "revert push behind an entry");
    expect_true(m.n_rej[TMO_REJ_ORDER] == 1, "revert push rejected for ORDER");
    host_push_expect(1'b1, m.count + 64'd2000, TMO_REJ_NONE, "host behind the revert");

    // Revert push in check runs through a flush, with its request held
    beat_mode = BEAT_NONE;
    ticks(4);
    while (m.q.size() != 0 && m.q[0].src == TMO_SRC_REVERT) begin
      beats(1);
    end
    st.flush_host = 1'b1;
    tick();
    eng_request(1'b0, m.count + 64'd300, 1'b1);
    tick();
    cancels      = eng_cancels;
    logged       = eng_log.size();
    st.eng_flush = 1'b1;
    for (int i = 0; i < 6; i++) tick();
    expect_true(eng_log.size() == logged + 1 && eng_log[$] === 1'b1 && !st.eng_req,
                "revert push answered after the flush");
    expect_true(m.q.size() == 1 && m.q[0].src == TMO_SRC_REVERT && eng_cancels == cancels,
                "revert push finished after the flush");
    end_test();
  endtask

  // Revert pushes whose check a moving sync restarts. The request carries a
  // random index, which the unit ignores.
  task automatic test_revert_restart();
    logic [63:0] load;
    int lates;
    start_test("revert_push_restart");
    beat_mode = BEAT_ALL;
    ticks(4);
    for (int offset = 0; offset <= 2; offset++) begin
      load = m.count + 64'd6 + 64'(2 * offset) + 64'd5000;
      st.sync_load = load;
      ticks(3);
      eng_request(1'b1, random64(), 1'b1);
      tick();
      for (int i = 0; i < offset; i++) tick();
      sync_now();
      eng_settle(lates);
      expect_true(eng_log.size() != 0 && eng_log[$] === 1'b1, $sformatf(
                  "revert push accepted, sync at accept edge + %0d", offset + 1));
      if (offset < 2) begin
        expect_true(m.q.size() == 1 && dut.u_swq.q_idx[63:0] === load + 64'd68 && lates == 0,
                    $sformatf("revert restarted at L+68, offset %0d", offset));
      end else begin
        // The verdict edge leaves the push alone and the rule moves the entry.
        expect_true(m.q.size() == 1 && dut.u_swq.q_idx[63:0] === load + 64'd64 && lates == 0,
                    "revert joined before the rule and moved to L+64");
      end
      while (m.q.size() != 0) tick();
    end

    // Two moving syncs two edges apart restart the check twice, and the
    // index follows the second load.
    load = m.count + 64'd6 + 64'd5000;
    st.sync_load = load;
    ticks(3);
    eng_request(1'b0, random64(), 1'b1);
    tick();
    sync_now();
    st.sync_load = load + 64'd3000;
    tick();
    sync_now();
    eng_settle(lates);
    expect_true(eng_log.size() != 0 && eng_log[$] === 1'b1, "revert push accepted after two syncs");
    expect_true(m.q.size() == 1 && dut.u_swq.q_idx[63:0] === load + 64'd3068 && lates == 0,
                "revert restarted twice, at the second L+68");
    while (m.q.size() != 0) tick();
    expect_true(m.n_revert_repush == 4, $sformatf("four revert restarts, saw %0d", m.n_revert_repush
                ));
    end_test();
  endtask

  // A flush inside the sync check moves entries between the clock that
  // measures them against L and the clock that applies the rule.
  task automatic test_rule_after_flush();
    logic [63:0] c;
    start_test("sync_rule_after_flush");
    beat_mode = BEAT_ALL;
    ticks(4);
    for (int at = 0; at <= 2; at++) begin
      c = m.count;
      host_idle();
      host_push_expect(1'b1, c + 64'd300, TMO_REJ_NONE, "host behind L");
      eng_push_expect(1'b0, c + 64'd1010, 1'b0, 1'b1, "engine near L");
      host_idle();
      host_push_expect(1'b0, c + 64'd5000, TMO_REJ_NONE, "host far past L");
      sync_to(c + 64'd1000);
      ticks(at);
      st.eng_flush = 1'b1;
      ticks(6);
      expect_true(m.q.size() == 1 && m.q[0].idx == c + 64'd5000 && in_swq_count == 1, $sformatf(
                  "far host kept after a flush %0d clocks into the check", at));
      st.flush_host = 1'b1;
      tick();
    end
    end_test();
  endtask

  // Entries near the farthest lead: a backward sync leaves the last one past
  // it and drops it, and a push must still land behind the kept entry.
  task automatic test_order_after_rule();
    logic [63:0] c;
    start_test("order_after_sync_rule");
    beat_mode = BEAT_ALL;
    ticks(4);
    c = m.count;
    eng_push_expect(1'b0, c + 64'd100, 1'b0, 1'b1, "engine entry");
    host_push_expect(1'b1, c + TMO_MAX_LEAD - 64'd2000, TMO_REJ_NONE, "far host");
    host_idle();
    host_push_expect(1'b0, c + TMO_MAX_LEAD, TMO_REJ_NONE, "farthest host");
    st.sync_load = m.count + 64'd6 - 64'd1000;
    ticks(3);
    st.sync = 1'b1;
    ticks(2);
    host_push_expect(1'b1, m.count + 64'd200, TMO_REJ_ORDER, "push below the kept host");
    expect_true(in_swq_count == 1 && m.q.size() == 1 && m.q[0].idx == c + TMO_MAX_LEAD - 64'd2000,
                "only the far host is left");
    end_test();
  endtask

  // The sync pulse goes up `offset` clocks after the request, so the count
  // moves at edge e+1+offset of a check accepted at edge e. An engine push is
  // cancelled there and withdrawn.
  task automatic restart_case(int offset, logic [2:0] want, bit want_late, bit engine);
    logic [63:0] c;
    logic [63:0] idx;
    logic [2:0] rej;
    int lates;
    int waited;
    int logged;
    int cancels;
    c = m.count;
    st.sync_load = c + 64'd6 + 64'(2 * offset) + 64'd20;
    ticks(3);
    idx     = m.count + 64'd70;
    logged  = eng_log.size();
    cancels = eng_cancels;
    // The engine's request is accepted at the edge after its first clock, so
    // it goes up a clock early to meet the sync at the same edge of its check.
    if (engine) begin
      eng_request(1'b1, idx + 64'd2, 1'b0);
      tick();
    end else begin
      st.host_req  = 1'b1;
      st.host_bank = 1'b1;
      st.host_idx  = idx;
    end
    if (offset == 0) st.sync = 1'b1;
    for (int i = 1; i <= offset; i++) begin
      tick();
      if (i == offset) st.sync = 1'b1;
    end
    waited = 0;
    while ((engine ? st.eng_req : st.host_req) && waited < 20) begin
      tick();
      waited++;
    end
    if (engine && offset < 2) begin
      expect_true(eng_log.size() == logged && eng_cancels == cancels + 1, $sformatf(
                  "engine push cancelled without a verdict, offset %0d", offset));
    end else if (engine) begin
      expect_true(eng_log.size() == logged + 1 && eng_log[$] === (want == TMO_REJ_NONE), $sformatf(
                  "engine verdict, offset %0d", offset));
    end else begin
      rej = host_log.size() != 0 ? host_log[$] : 3'bxxx;
      expect_true(rej === want, $sformatf("host restart offset %0d: reason %0d", offset, rej));
    end
    lates = 0;
    for (int i = 0; i < 8; i++) begin
      if (in_ev_late) lates++;
      tick();
    end
    expect_true((lates != 0) == want_late, $sformatf("late after offset %0d", offset));
    st.flush_host = 1'b1;
    st.eng_flush  = 1'b1;
    tick();
    ticks(4);
  endtask

  task automatic test_restart();
    logic [63:0] idx;
    start_test("push_restart_on_sync");
    beat_mode = BEAT_ALL;
    ticks(4);
    restart_case(0, TMO_REJ_LEAD, 1'b0, 1'b0);
    restart_case(1, TMO_REJ_LEAD, 1'b0, 1'b0);
    restart_case(2, TMO_REJ_NONE, 1'b1, 1'b0);
    restart_case(0, TMO_REJ_NONE, 1'b0, 1'b1);
    restart_case(1, TMO_REJ_NONE, 1'b0, 1'b1);
    restart_case(2, TMO_REJ_NONE, 1'b1, 1'b1);
    ticks(4);
    idx = m.count + 64'd70;
    host_push_expect(1'b1, idx, TMO_REJ_NONE, "same lead without a sync");
    expect_true(m.n_restart == 2, $sformatf("two restarts, saw %0d", m.n_restart));
    expect_true(m.n_cancel == 2, $sformatf("two cancels, saw %0d", m.n_cancel));
    end_test();
  endtask

  // A flush at the edge where the rule acts: the entry both remove is late.
  // A flush an edge earlier leaves nothing for the rule.
  task automatic test_rule_flush_edge();
    int lates;
    start_test("sync_rule_and_flush_edge");
    beat_mode = BEAT_ALL;
    ticks(4);
    for (int at = 1; at <= 3; at++) begin
      host_idle();
      host_push_expect(1'b1, m.count + 64'd300, TMO_REJ_NONE, "entry the jump passes");
      sync_to(m.count + 64'd6 + 64'd100000);
      ticks(at - 1);
      st.flush_host = 1'b1;
      lates = 0;
      for (int i = 0; i < 8; i++) begin
        tick();
        if (in_ev_late) lates++;
      end
      expect_true(in_swq_count == 0 && lates == (at == 3), $sformatf(
                  "flush at edge t+%0d: %0d late pulses", at, lates));
    end
    end_test();
  endtask

  // ORDER against the tail that a sync rule leaves. The start tail is not
  // compared and the kept entry is too close. The push is accepted `lag`
  // edges after the sync at t, so the rule acts at the verdict edge (lag 0),
  // inside the check (lags 1 and 2) or before it (lag 3). Lag 4 repeats lag 0
  // with the engine entry flushed in the check, so the slots move before the
  // verdict.
  task automatic test_rule_tail_order();
    logic [63:0] c;
    int waited;
    int logged;
    int wait_clocks;
    start_test("order_against_rule_tail");
    beat_mode = BEAT_ALL;
    ticks(4);
    for (int lag = 0; lag <= 4; lag++) begin
      c = m.count;
      eng_push_expect(1'b0, c + 64'd100, 1'b0, 1'b1, "engine entry");
      host_idle();
      host_push_expect(1'b1, c + TMO_MAX_LEAD - 64'd2000, TMO_REJ_NONE, "far host");
      host_idle();
      host_push_expect(1'b0, c + TMO_MAX_LEAD, TMO_REJ_NONE, "farthest host");
      host_idle();
      sync_to(m.count + 64'd6 - 64'd1000);
      wait_clocks = (lag == 4) ? 0 : lag;
      for (int i = 0; i < wait_clocks; i++) tick();
      logged       = host_log.size();
      st.host_req  = 1'b1;
      st.host_bank = 1'b1;
      st.host_idx  = m.count + 64'd200;
      if (lag == 4) begin
        tick();
        st.eng_flush = 1'b1;
      end
      waited = 0;
      while (host_log.size() == logged && waited < 20) begin
        tick();
        waited++;
      end
      ticks(4);
      expect_true(host_log.size() > logged && host_log[$] == TMO_REJ_ORDER, $sformatf(
                  "ORDER against the rule tail, lag %0d", lag));
      expect_true(m.q.size() == 1 && m.q[0].idx == c + TMO_MAX_LEAD - 64'd2000, $sformatf(
                  "only the far host is left, lag %0d", lag));
      st.flush_host = 1'b1;
      tick();
    end
    end_test();
  endtask

  // Sync is taken on its rising edge, also across gaps and reset.
  task automatic test_sync_level();
    logic [63:0] c;
    int moves;
    start_test("sync_rising_edge");
    beats(4);

    // A level held over beats is one sync.
    c = m.count;
    st.sync_load = c + 64'd1000;
    ticks(3);
    moves     = m.n_moved;
    sync_hold = 9;
    st.sync   = 1'b1;
    beats(6);
    expect_true(m.n_moved == moves + 1 && in_idx_s1 === c + 64'd1000 + 64'd10,
                "level held high taken once");
    ticks(12);

    // A level that rises in a gap applies to the next beat only.
    st.sync_load = m.count + 64'd5000;
    ticks(3);
    sync_hold = 6;
    st.sync   = 1'b1;
    ticks(3);
    moves = m.n_moved;
    beats(5);
    expect_true(m.n_moved == moves + 1, "level from a gap taken once");

    // Two rising edges in one level-free gap count as one sync.
    st.sync_load = m.count + 64'd9000;
    ticks(3);
    st.sync = 1'b1;
    ticks(2);
    st.sync = 1'b1;
    ticks(2);
    moves = m.n_moved;
    beats(2);
    expect_true(m.n_moved == moves + 1 && in_idx_s1 === m.sc_load + 64'd2, "two edges, one sync");

    // High through reset: the first edge after release is an event.
    moves = m.n_moved;
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    idle_inputs();
    st.sync_load = 64'd777;
    st.sync = 1'b1;
    sync_hold = 20;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    ticks(3);
    beats(2);
    expect_true(in_idx_s1 === 64'd779 && m.n_moved == moves + 1,
                "level high through reset taken once");
    end_test();
  endtask

  task automatic test_sync_no_beat();
    logic [63:0] c;
    start_test("sync_without_beat");
    beats(5);
    c = m.count;
    st.sync_load = c + 64'd1000;
    ticks(3);
    st.sync = 1'b1;
    tick();
    tick();
    st.sync = 1'b1;
    tick();
    st.sync_load = c + 64'd3000;
    tick();
    st.sync_load = c + 64'd5000;
    st.tvalid = 1'b1;
    tick();
    st.tvalid = 1'b0;
    expect_true(in_valid_s1 && in_idx_s1 === c + 64'd3000 && in_sync_s1,
                "held sync applied with the load of two clocks before");
    ticks(4);
    beats(1);
    expect_true(in_valid_s1 && in_idx_s1 === c + 64'd3002 && !in_sync_s1, "held sync applied once");
    end_test();
  endtask

  task automatic test_periodic_reload();
    logic [63:0] sync_idx;
    start_test("periodic_reload_swap");
    beat_mode = BEAT_ALL;
    ticks(4);
    for (int round = 0; round < 3; round++) begin
      // Sync pulse in 60 clocks, at the beat with index sync_idx
      sync_idx = m.count + 64'd120;
      st.sync_load = sync_idx;
      host_push_expect(1'b1, sync_idx, TMO_REJ_NONE, "swap on the sync beat");
      host_push_expect(1'b0, sync_idx + 64'd3, TMO_REJ_NONE, "swap on the next beat");
      tick_to_count(sync_idx);
      st.sync = 1'b1;
      tick();
      expect_true(!in_sync_s1 && !in_sync_busy, "reload does not move the count");
      expect_fire(sync_idx, 2'b11, "fire on the reload beat");
      tick();
      expect_fire(sync_idx + 64'd2, 2'b01, "lane-1 fire on the next beat");
    end
    end_test();
  endtask

  task automatic test_leads();
    logic [63:0] c;
    logic [63:0] far_leads[6] = '{
        64'h0000_0001_0000_000A,
        64'h0000_0002_0000_0000,
        64'h0000_8000_0000_0040,
        64'h0001_0000_0000_000A,
        64'h0100_0000_0000_0000,
        64'h3FFF_0000_0000_0040
    };
    start_test("lead_boundaries");
    beat_mode = BEAT_ALL;
    ticks(4);
    host_push_expect(1'b1, m.count + 64'd63, TMO_REJ_LEAD, "moving lead 63");
    host_idle();
    host_push_expect(1'b1, m.count + 64'd64, TMO_REJ_NONE, "moving lead 64");
    st.flush_host = 1'b1;
    tick();
    host_idle();
    host_push_expect(1'b1, m.count + 64'd65, TMO_REJ_NONE, "moving lead 65");
    st.flush_host = 1'b1;
    tick();
    beat_mode = BEAT_NONE;
    ticks(2);
    c = m.count;
    host_push_expect(1'b1, c + 64'd63, TMO_REJ_LEAD, "still lead 63");
    host_push_expect(1'b1, c - 64'd1, TMO_REJ_LEAD, "behind by one");
    host_push_expect(1'b1, c + 64'h8000_0000_0000_0000, TMO_REJ_LEAD, "half the range");
    host_push_expect(1'b1, c + 64'h7FFF_FFFF_FFFF_FFFF, TMO_REJ_FAR, "largest positive lead");
    host_push_expect(1'b1, c + TMO_MAX_LEAD, TMO_REJ_NONE, "largest lead");
    st.flush_host = 1'b1;
    tick();
    host_push_expect(1'b0, c + 64'd64, TMO_REJ_NONE, "still lead 64");
    host_push_expect(1'b0, c + 64'd65, TMO_REJ_ORDER, "order 1");
    host_push_expect(1'b0, c + 64'd66, TMO_REJ_NONE, "order 2");
    host_push_expect(1'b0, c + 64'd66, TMO_REJ_ORDER, "order 0");
    host_push_expect(1'b0, c + 64'd60, TMO_REJ_LEAD, "lead ahead of order");
    // Leads whose halves and 16-bit sections differ
    foreach (far_leads[i]) begin
      st.flush_host = 1'b1;
      tick();
      host_push_expect(1'b0, c + far_leads[i], TMO_REJ_NONE, $sformatf("far lead %0h", far_leads[i]
                       ));
      host_push_expect(1'b0, c - far_leads[i], TMO_REJ_LEAD, $sformatf(
                       "far behind %0h", far_leads[i]));
    end
    end_test();
  endtask

  task automatic test_full();
    logic [63:0] c;
    start_test("full_queue");
    beats(2);
    c = m.count;
    host_push_expect(1'b1, c + 64'd100, TMO_REJ_NONE, "entry 1");
    eng_push_expect(1'b0, c + 64'd200, 1'b0, 1'b1, "entry 2");
    host_push_expect(1'b1, c + 64'd300, TMO_REJ_NONE, "entry 3");
    eng_push_expect(1'b0, c + 64'd400, 1'b0, 1'b1, "entry 4");
    host_push_expect(1'b1, c + 64'd500, TMO_REJ_FULL, "fifth");
    host_push_expect(1'b1, c + 64'd10, TMO_REJ_FULL, "full ahead of lead");
    eng_push_expect(1'b1, c + 64'd500, 1'b0, 1'b0, "engine fifth");
    // Head due on the beat at the verdict edge: the queue stays full.
    beats(50);
    expect_true(m.count == c + 64'd100, "count at the head");
    st.host_req  = 1'b1;
    st.host_bank = 1'b0;
    st.host_idx  = c + 64'd600;
    tick();
    tick();
    st.tvalid = 1'b1;
    tick();
    st.tvalid = 1'b0;
    expect_true(in_ev_fire === 1'b1, "head fired at the verdict edge");
    tick();
    expect_true(host_log.size() != 0 && host_log[$] == TMO_REJ_FULL, "verdict saw a full queue");
    expect_true(in_swq_count == 3, "three entries after the fire");
    host_push_expect(1'b1, c + 64'd600, TMO_REJ_NONE, "room after the fire");
    end_test();
  endtask

  task automatic test_flushes();
    logic [63:0] c;
    int waited;
    bit done_seen;
    bit seen;
    start_test("flushes");
    beats(2);
    c = m.count;
    eng_push_expect(1'b0, c - 64'd1, 1'b1, 1'b1, "revert");
    expect_true(dut.u_swq.q_idx[63:0] === c + 64'd66, "revert placed at C+66 without beats");
    eng_push_expect(1'b1, c + 64'd200, 1'b0, 1'b1, "engine");
    host_push_expect(1'b0, c + 64'd300, TMO_REJ_NONE, "host");
    host_push_expect(1'b1, c + 64'd400, TMO_REJ_NONE, "host");
    st.flush_host = 1'b1;
    tick();
    tick();
    expect_true(in_swq_count == 2 && in_swq_eng_count == 2, "host entries flushed");
    host_push_expect(1'b1, c + 64'd500, TMO_REJ_NONE, "host after flush");
    st.eng_flush = 1'b1;
    tick();
    tick();
    expect_true(in_swq_count == 2 && in_swq_eng_count == 1, "engine flushed, revert kept");

    // Engine push cancelled one and two clocks into its check
    for (int at = 1; at <= 2; at++) begin
      st.eng_req    = 1'b1;
      st.eng_bank   = 1'b1;
      st.eng_idx    = c + 64'd1000;
      st.eng_revert = 1'b0;
      done_seen     = 0;
      for (int i = 0; i < at; i++) begin
        tick();
        done_seen |= seen_eng_done;
      end
      st.eng_flush = 1'b1;
      st.eng_req   = 1'b0;
      waited       = 0;
      while (waited < 6) begin
        tick();
        done_seen |= seen_eng_done;
        waited++;
      end
      expect_true(!done_seen, $sformatf("cancelled engine push gave no verdict (%0d)", at));
      expect_true(in_swq_count == 2 && !in_push_busy, "cancel left the queue alone");
    end

    // Flush at the edge where a host entry fires; the revert goes first.
    st.flush_host = 1'b1;
    tick();
    beat_mode = BEAT_ALL;
    wait_fire(seen);
    beat_mode = BEAT_NONE;
    tick();
    host_push_expect(1'b1, m.count + 64'd100, TMO_REJ_NONE, "host due later");
    waited = 0;
    while (m.q.size() != 0 && m.q[0].idx != m.count && m.q[0].idx != m.count + 64'd1 &&
           waited < WAIT_LIMIT) begin
      beats(1);
      waited++;
    end
    expect_true(m.q.size() != 0 && waited < WAIT_LIMIT, "host entry came due");
    st.flush_host = 1'b1;
    st.tvalid     = 1'b1;
    tick();
    expect_true(in_ev_fire === 1'b1 && in_active_bank === 1'b1, "entry fired at the flush edge");
    expect_true(in_swq_count == 0, "queue empty after the flush");
    end_test();
  endtask

  task automatic test_host_engine_same_clock();
    logic [63:0] c;
    int host_at;
    int eng_at;
    int clock_count;
    start_test("host_and_engine_together");
    beats(2);
    c             = m.count;
    st.host_req   = 1'b1;
    st.host_bank  = 1'b1;
    st.host_idx   = c + 64'd100;
    st.eng_req    = 1'b1;
    st.eng_bank   = 1'b0;
    st.eng_idx    = c + 64'd200;
    st.eng_revert = 1'b0;
    host_at       = -1;
    eng_at        = -1;
    clock_count   = 0;
    while ((st.host_req || st.eng_req) && clock_count < 20) begin
      tick();
      clock_count++;
      if (seen_push_done && host_at < 0) host_at = clock_count - 1;
      if (seen_eng_done && eng_at < 0) eng_at = clock_count - 1;
    end
    expect_true(host_at == 2, $sformatf("host verdict two clocks after the request (%0d)", host_at
                ));
    expect_true(eng_at == 5, $sformatf("engine verdict after the host one (%0d)", eng_at));
    expect_true(in_swq_count == 2, "both entries queued");
    end_test();
  endtask

  // FAR LIMIT
  // Pushes at the farthest lead and past it, from counts where the low half
  // of the distance borrows and where it does not. FAR comes after FULL and
  // LEAD and ahead of ORDER.
  task automatic test_far_limit();
    logic [63:0] c;
    logic [63:0] bases[3] = '{
        64'h0000_0000_0000_1000,
        64'h0000_0001_FFFF_FF80,
        64'hBFFF_FFFF_FFFF_FFC0
    };
    start_test("far_limit");
    beat_mode = BEAT_ALL;
    ticks(4);
    foreach (bases[i]) begin
      beat_mode = BEAT_ALL;
      sync_to(bases[i]);
      wait_sync_check();
      beat_mode = BEAT_NONE;
      ticks(2);
      c = m.count;
      host_push_expect(1'b1, c + TMO_MAX_LEAD, TMO_REJ_NONE, "at the limit");
      host_push_expect(1'b1, c + TMO_MAX_LEAD + 64'd1, TMO_REJ_FAR,
                       "one past the limit, FAR ahead of ORDER");
      host_push_expect(1'b1, c + TMO_MAX_LEAD + 64'd2, TMO_REJ_FAR, "two past the limit");
      host_push_expect(1'b1, c + TMO_MAX_LEAD + 64'h1_0000_0000, TMO_REJ_FAR,
                       "past the limit in the high half");
      host_push_expect(1'b1, c + TMO_MAX_LEAD + 64'hFFFF_FFFF, TMO_REJ_FAR,
                       "past the limit in the low half");
      host_push_expect(1'b1, c + 64'h7FFF_FFFF_FFFF_FFFF, TMO_REJ_FAR, "largest positive lead");
      host_push_expect(1'b1, c + 64'h8000_0000_0000_0000, TMO_REJ_LEAD, "half the range");
      host_push_expect(1'b1, c + TMO_MAX_LEAD - 64'd1, TMO_REJ_ORDER, "one short of the tail");
      st.flush_host = 1'b1;
      tick();
      host_push_expect(1'b0, c + TMO_MAX_LEAD - 64'd1, TMO_REJ_NONE, "one short of the limit");
      host_push_expect(1'b0, c + TMO_MAX_LEAD + 64'd1, TMO_REJ_FAR, "past the limit after a flush");
      host_push_expect(1'b0, c + 64'd60, TMO_REJ_LEAD, "LEAD ahead of ORDER");
      host_idle();
      eng_push_expect(1'b0, c + TMO_MAX_LEAD + 64'd3, 1'b0, 1'b0, "engine push past the limit");
      expect_true(m.q.size() == 1, "only the entry short of the limit is queued");
      st.flush_host = 1'b1;
      tick();
    end
    expect_true(m.n_rej[TMO_REJ_FAR] == 21, $sformatf("FAR verdicts %0d", m.n_rej[TMO_REJ_FAR]));
    end_test();
  endtask

  // A flush during the check of a far push: the full queue empties before the
  // verdict, so the push is refused FAR, not FULL.
  task automatic test_far_flush();
    logic [63:0] c;
    int logged;
    int waited;
    start_test("far_push_flushed_queue");
    beats(2);
    c = m.count;
    for (int i = 0; i < TMO_SWQ_DEPTH; i++) begin
      host_push_expect(1'b1, c + 64'(100 * (i + 1)), TMO_REJ_NONE, "filling entry");
    end
    host_push_expect(1'b0, c + TMO_MAX_LEAD + 64'd1, TMO_REJ_FULL, "FULL ahead of FAR");
    for (int at = 1; at <= 2; at++) begin
      host_idle();
      c = m.count;
      for (int i = m.q.size(); i < TMO_SWQ_DEPTH; i++) begin
        host_push_expect(1'b1, c + 64'(100 * (i + 1)), TMO_REJ_NONE, "refill");
      end
      host_idle();
      logged       = host_log.size();
      st.host_req  = 1'b1;
      st.host_bank = 1'b0;
      st.host_idx  = m.count + TMO_MAX_LEAD + 64'd7;
      ticks(at);
      st.flush_host = 1'b1;
      waited = 0;
      while (host_log.size() == logged && waited < 20) begin
        tick();
        waited++;
      end
      expect_true(host_log.size() > logged && host_log[$] == (at == 1 ? TMO_REJ_FAR : TMO_REJ_FULL),
                  $sformatf("far push with a flush %0d clocks into its check", at));
      expect_true(m.q.size() == 0, "flushed queue stays empty");
    end
    end_test();
  endtask

  // A backward sync leaves an entry more than the limit ahead of L: the rule
  // drops it as late. An entry exactly at the limit from L stays.
  task automatic test_far_after_sync();
    logic [63:0] c;
    logic [63:0] load;
    logic [63:0] far_idx;
    int lates;
    start_test("far_after_sync");
    for (int keep = 0; keep <= 1; keep++) begin
      beats(2);
      c = m.count;
      host_push_expect(1'b1, c + 64'd1000, TMO_REJ_NONE, "near entry");
      far_idx = c + TMO_MAX_LEAD - 64'd500;
      host_push_expect(1'b0, far_idx, TMO_REJ_NONE, "far entry");
      load = far_idx - TMO_MAX_LEAD - (keep ? 64'd0 : 64'd1);
      st.sync_load = load;
      ticks(3);
      st.sync = 1'b1;
      lates = 0;
      beat_mode = BEAT_ALL;
      for (int i = 0; i < 6; i++) begin
        tick();
        if (in_ev_late) lates++;
      end
      beat_mode = BEAT_NONE;
      tick();
      expect_true(lates == !keep, $sformatf("late pulses %0d, keep %0d", lates, keep));
      expect_true(m.q.size() == 1 + keep && m.q[0].idx == c + 64'd1000, $sformatf(
                  "near entry kept, far entry %s", keep ? "kept" : "dropped"));
      st.flush_host = 1'b1;
      tick();
    end
    end_test();
  endtask

  // Entries far apart around a revert, a backward sync that drops the last
  // one beyond the limit, and a push checked in the sync check with a flush
  // of the host entries one clock into its check. The push is accepted `lag`
  // edges after the sync at t. When the flush removes the kept host entry
  // before the rule acts (lag 0) nothing is left to compare and the push
  // joins behind the moved revert; otherwise it is refused ORDER against the
  // kept entry. The queue is in order at the end in every case.
  task automatic test_far_order_flush();
    logic [63:0] c;
    logic [63:0] a_idx;
    logic [2:0] want;
    int logged;
    int waited;
    bit ok;
    start_test("far_order_with_flush");
    for (int flush = 0; flush <= 1; flush++) begin
      for (int lag = 0; lag <= 3; lag++) begin
        beats(2);
        c = m.count;
        eng_push(1'b1, c + 64'd5, 1'b1, ok);
        expect_true(ok && m.q.size() == 1 && m.q[0].idx == c + 64'd66, "revert at C+66");
        a_idx = c + TMO_MAX_LEAD - 64'd10;
        host_push_expect(1'b0, a_idx, TMO_REJ_NONE, "A, ten short of the limit");
        host_push_expect(1'b0, a_idx + 64'd121, TMO_REJ_FAR, "B, 121 after A, past the limit");

        // Forward by 200: B fits, 121 after A.
        beat_mode = BEAT_ALL;
        sync_to(m.count + 64'd6 + 64'd200);
        wait_sync_check();
        beat_mode = BEAT_NONE;
        tick();
        host_push_expect(1'b0, a_idx + 64'd121, TMO_REJ_NONE, "B after the forward sync");
        expect_true(m.q.size() == 3, "revert, A and B queued");

        // Back to c: A stays at the limit less 10, B is past it.
        host_idle();
        st.sync_load = c;
        ticks(3);
        beat_mode = BEAT_ALL;
        st.tvalid = 1'b1;
        st.sync   = 1'b1;
        tick();
        for (int i = 0; i < lag; i++) tick();
        logged       = host_log.size();
        st.host_req  = 1'b1;
        st.host_bank = 1'b1;
        st.host_idx  = c + 64'd100;
        if (flush) begin
          tick();
          st.flush_host = 1'b1;
        end
        waited = 0;
        while (host_log.size() == logged && waited < 20) begin
          tick();
          waited++;
        end
        want = (flush && lag == 0) ? TMO_REJ_NONE : TMO_REJ_ORDER;
        expect_true(host_log.size() > logged && host_log[$] == want, $sformatf(
                    "push at L+100, lag %0d, flush %0d: reason %0d, expected %0d",
                    lag,
                    flush,
                    host_log[$],
                    want
                    ));
        ticks(4);
        beat_mode = BEAT_NONE;
        tick();
        for (int i = 1; i < m.q.size(); i++) begin
          expect_true(distance(m.q[i].idx, m.q[i-1].idx
                      ) >= 2 && (m.q[i].idx - m.count) > (m.q[i-1].idx - m.count), $sformatf(
                      "queue in order at slot %0d, lag %0d, flush %0d", i, lag, flush));
        end
        expect_true(m.q.size() != 0 && m.q[0].src == TMO_SRC_REVERT && m.q[0].idx == c + 64'd64,
                    "revert moved to L+64 at the head");
        st.flush_host = 1'b1;
        tick();
        beat_mode = BEAT_ALL;
        while (m.q.size() != 0 && waited < WAIT_LIMIT) begin
          tick();
          waited++;
        end
        beat_mode = BEAT_NONE;
        tick();
      end
    end
    end_test();
  endtask

  // SYNC AFTER A RESTART
  // A host push sees moving syncs `first` and `first + gap` edges after its
  // accept edge e. The first restarts it, and a second inside the restarted
  // check ends it with SYNC at the edge after it. The verdict is logged in
  // the clock after its edge, so `want_at` counts clocks from the request.
  task automatic sync_pair_case(int first, int gap, logic [2:0] want, int want_at);
    logic [63:0] base;
    int logged;
    int waited;
    base = m.count;
    st.sync_load = base + 64'd1000;
    ticks(3);
    logged       = host_log.size();
    st.host_req  = 1'b1;
    st.host_bank = 1'b0;
    st.host_idx  = base + 64'd100000;
    waited       = 0;
    while (host_log.size() == logged && waited < 20) begin
      if (waited == first - 1 || (gap > 0 && waited == first - 1 + gap)) st.sync = 1'b1;
      if (waited == first) st.sync_load = base + 64'd3000;
      tick();
      waited++;
    end
    expect_true(host_log.size() > logged && host_log[$] == want && waited == want_at, $sformatf(
                "syncs at e+%0d and +%0d: reason %0d after %0d clocks, expected %0d after %0d",
                first,
                gap,
                host_log[$],
                waited,
                want,
                want_at
                ));
    ticks(6);
    st.flush_host = 1'b1;
    tick();
    wait_sync_check();
  endtask

  task automatic test_sync_abort();
    logic [63:0] c;
    int moves;
    int waited;
    bit ok;
    start_test("push_ends_on_second_sync");
    beat_mode = BEAT_ALL;
    ticks(4);
    sync_pair_case(1, 0, TMO_REJ_NONE, 4);
    sync_pair_case(1, 2, TMO_REJ_SYNC, 4);
    sync_pair_case(2, 2, TMO_REJ_SYNC, 5);
    sync_pair_case(1, 3, TMO_REJ_NONE, 4);
    sync_pair_case(2, 3, TMO_REJ_NONE, 5);
    expect_true(m.n_abort == 2, $sformatf("two pushes ended by SYNC, saw %0d", m.n_abort));

    // Syncs every second clock: the host push is answered within five clocks.
    c            = m.count;
    st.host_req  = 1'b1;
    st.host_bank = 1'b1;
    st.host_idx  = c + 64'd100000;
    waited       = 0;
    moves        = m.n_moved;
    while (st.host_req && waited < 40) begin
      st.sync      = waited % 2 == 0;
      st.sync_load = c + 64'(1000 * (waited + 1));
      tick();
      waited++;
    end
    expect_true(!st.host_req && host_log[$] == TMO_REJ_SYNC && waited <= 5, $sformatf(
                "verdict under a run of syncs after %0d clocks", waited));

    // A revert push restarts at every sync and is checked once they stop.
    eng_request(1'b1, c, 1'b1);
    for (int i = 0; i < 16; i++) begin
      st.sync      = i % 2 == 0;
      st.sync_load = c + 64'(2000 * (i + 1));
      tick();
    end
    st.sync = 1'b0;
    eng_push(1'b1, c, 1'b1, ok);
    expect_true(ok && m.n_revert_repush >= 7, $sformatf(
                "revert accepted after %0d restarts", m.n_revert_repush));
    end_test();
  endtask

  // ENGINE ACCEPT EDGE
  // Raises an engine request in this clock, with a beat at every edge, and
  // returns in the clock after its verdict. The request is accepted at the
  // next edge e, the check runs against the count C after e, and the verdict
  // must fall at edge e+3. The index is given as a lead on C.
  task automatic eng_push_at_accept(logic bank, int lead, logic revert, output logic ok,
                                    output logic [63:0] c);
    logic [63:0] start_count;
    int done_at;
    int waited;
    start_count   = m.count;
    st.eng_req    = 1'b1;
    st.eng_bank   = bank;
    st.eng_idx    = start_count + 64'd2 + 64'(lead);
    st.eng_revert = revert;
    tick();
    c = m.count;
    expect_true(c == start_count + 64'd2, "a beat at the accept edge");
    done_at = -1;
    waited  = 0;
    while (done_at < 0 && waited < 8) begin
      if (in_eng_push_done === 1'b1) begin
        done_at = waited;
        ok = in_eng_push_ok;
      end
      tick();
      waited++;
    end
    expect_true(done_at == TMO_PUSH_CLK - 1, $sformatf(
                "engine verdict at edge e+%0d, expected e+%0d", done_at + 1, TMO_PUSH_CLK));
    expect_true(!st.eng_req, "engine request down after its verdict");
  endtask

  task automatic test_eng_accept_edge();
    logic ok;
    logic [63:0] c;
    bit seen;
    start_test("engine_accept_edge");
    beat_mode = BEAT_ALL;
    ticks(4);

    // LEAD is judged against the count after the accept edge.
    eng_push_at_accept(1'b1, TMO_MIN_LEAD - 1, 1'b0, ok, c);
    expect_true(ok === 1'b0 && in_swq_count == 0, "engine push 63 past C rejected");
    eng_push_at_accept(1'b1, TMO_MIN_LEAD, 1'b0, ok, c);
    expect_true(ok === 1'b1 && in_swq_count == 1, "engine push 64 past C accepted");
    wait_fire(seen);
    expect_fire(c + 64'(TMO_MIN_LEAD), 2'b11, "engine swap fires at C + 64");

    // A revert takes C + 66 from the count after its accept edge.
    eng_push_at_accept(1'b0, 0, 1'b1, ok, c);
    expect_true(ok === 1'b1, "revert push accepted");
    expect_true(dut.u_swq.q_idx[63:0] === c + 64'(TMO_MIN_LEAD + TMO_MIN_GAP),
                "revert placed at C + 66");
    wait_fire(seen);
    expect_fire(c + 64'(TMO_MIN_LEAD + TMO_MIN_GAP), 2'b00, "revert fires at C + 66");
    end_test();
  endtask

  // RANDOM RUNS
  task automatic random_knobs(int flavour);
    set_quiet();
    traffic      = 1;
    beat_mode    = BEAT_RAND;
    p_valid      = 80;
    p_host       = 60;
    p_eng        = 40;
    p_revert     = 25;
    p_flush_host = 8;
    p_flush_eng  = 5;
    p_sync       = 4;
    p_sync_hold  = 20;
    p_load       = 20;
    p_settings   = 20;
    p_txon_flip  = 3;
    case (flavour)
      1: begin
        p_valid = 40;
        p_sync  = 15;
      end
      2: begin
        beat_mode = BEAT_ALL;
        p_host    = 200;
        p_eng     = 200;
        p_sync    = 2;
      end
      3: begin
        p_flush_host = 30;
        periodic = 1;
        traffic = 1;
        p_sync = 0;
        p_load = 0;
        beat_mode = BEAT_ALL;
      end
      4: begin
        p_sync      = 30;
        p_load      = 100;
        p_flush_eng = 10;
      end
      6: begin
        beat_mode   = BEAT_ALL;
        p_host      = 300;
        p_sync      = 250;
        p_sync_hold = 0;
        p_load      = 500;
      end
      default: ;
    endcase
  endtask

  task automatic test_random(int flavour, int clocks, ref int tallies[16]);
    start_test($sformatf("random_%0d", flavour));
    random_knobs(flavour);
    if (flavour == 5) begin
      // Start near the wrap of the counter
      beat_mode = BEAT_ALL;
      traffic   = 0;
      sync_to(TOP - 64'd20000);
      random_knobs(0);
    end
    ticks(clocks);
    tallies[0] += m.n_fire_lane[0];
    tallies[1] += m.n_fire_lane[1];
    tallies[2] += m.n_rej[TMO_REJ_FULL];
    tallies[3] += m.n_rej[TMO_REJ_LEAD];
    tallies[4] += m.n_rej[TMO_REJ_ORDER];
    tallies[5] += m.n_late;
    tallies[6] += m.n_moved;
    tallies[7] += m.n_restart;
    tallies[8] += m.n_cancel;
    tallies[9] += m.n_revert_moved;
    tallies[10] += m.n_rule_in_check;
    tallies[11] += m.n_held_level;
    tallies[12] += m.n_revert_repush;
    tallies[13] += m.n_rej[TMO_REJ_FAR];
    tallies[14] += m.n_abort;
    tallies[15] += m.n_far_drop;
    $display("  fires %0d/%0d, rejects full %0d lead %0d far %0d order %0d sync %0d",
             m.n_fire_lane[0], m.n_fire_lane[1], m.n_rej[TMO_REJ_FULL], m.n_rej[TMO_REJ_LEAD],
             m.n_rej[TMO_REJ_FAR], m.n_rej[TMO_REJ_ORDER], m.n_abort);
    $display("  late %0d (beyond the limit %0d), moved %0d, restarts %0d (revert %0d)", m.n_late,
             m.n_far_drop, m.n_moved, m.n_restart, m.n_revert_repush);
    $display("  cancels %0d, reverts moved %0d", m.n_cancel, m.n_revert_moved);
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    start_test("reset_mid_traffic");
    for (int round = 0; round < 4; round++) begin
      random_knobs(round % 3);
      ticks(400 + $urandom_range(400));
      // Reset lands between edges, with requests up
      repeat ($urandom_range(7)) #1;
      rst_n = 1'b0;
      idle_inputs();
      repeat (2) @(posedge clk);
      #1;
      rst_n = 1'b1;
      tick();
    end
    end_test();
  endtask

  // Each listed event must have happened somewhere in the random runs.
  task automatic test_random_reach(int tallies[16]);
    string names[16] = '{
        "lane-0 fires",
        "lane-1 fires",
        "FULL",
        "LEAD",
        "ORDER",
        "late drops",
        "moving syncs",
        "check restarts",
        "engine cancels",
        "reverts moved",
        "sync rules during a push check",
        "beats under a held sync level",
        "revert push restarts",
        "FAR",
        "pushes ended by SYNC",
        "rule drops beyond the limit"
    };
    test_name   = "random_reach";
    test_errors = 0;
    foreach (tallies[i]) expect_true(tallies[i] > 0, {"random runs reached ", names[i]});
    if (test_errors == 0) begin
      total_passed++;
      $display("PASS %s", test_name);
    end else begin
      total_failed++;
      $display("FAIL %s: %0d errors", test_name, test_errors);
    end
  endtask

  initial begin
    int seed;
    int clocks;
    int tallies[16];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("clocks=%d", clocks)) clocks = 20000;
    void'($urandom(seed));
    foreach (tallies[i]) tallies[i] = 0;
    total_passed = 0;
    total_failed = 0;
    idle_inputs();
    set_quiet();

    test_odd_lane();
    test_wrap();
    test_parity_pairs();
    test_sync_jumps();
    test_restart();
    test_due_during_sync();
    test_join_at_rule();
    test_revert_restart();
    test_rule_flush_edge();
    test_rule_tail_order();
    test_sync_level();
    test_order_after_rule();
    test_rule_after_flush();
    test_sync_no_beat();
    test_periodic_reload();
    test_leads();
    test_full();
    test_flushes();
    test_host_engine_same_clock();
    test_eng_accept_edge();
    test_far_limit();
    test_far_flush();
    test_far_after_sync();
    test_far_order_flush();
    test_sync_abort();
    test_reset_mid_traffic();
    for (int flavour = 0; flavour <= 6; flavour++) test_random(flavour, clocks, tallies);
    test_random_reach(tallies);

    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tmo_in unit tests failed");
    $finish;
  end

endmodule
