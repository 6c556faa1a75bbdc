// Unit testbench of tmo_cap against the clock-level reference.
`timescale 1ns / 1ps

module tb_tmo_cap;

  import tmo_cap_ref_pkg::*;

  localparam int WAIT_LIMIT = 12000;
  localparam int REPORT_LIMIT = 12;

  typedef enum int {
    RES_NONE,
    RES_DONE,
    RES_REJECT,
    RES_ERROR
  } result_t;

  // Changes the transmit source makes at a sample, on the beat that carries it
  typedef enum int {
    EV_TXON_LOW,    // tx_on low for that sample alone
    EV_TXON_OFF,    // tx_on low from that sample on
    EV_BYPASS,      // BYPASS set from that beat on
    EV_TXEN_CLEAR,  // TX_EN clear from that beat on
    EV_SWAP,        // the other bank from that sample on
    EV_SHIFT,       // SHIFT changed from that beat on
    EV_GAP,         // no beat in the clock before that beat
    EV_SYNC,        // a sync loads the value on that beat
    EV_FULL_SCALE   // the sample is -32768 + j(-32768)
  } ev_kind_t;

  typedef struct {
    ev_kind_t    kind;
    logic [63:0] sample;
    logic [63:0] value;
  } src_ev_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  cap_in_t        st;
  wire            s_axis_obs_tready;
  wire            cap_armed;
  wire            cap_running;
  wire            cap_done;
  wire            cap_reject;
  wire     [ 3:0] cap_reason;
  wire            cap_error;
  wire            cap_bank;
  wire     [23:0] cap_shift;
  wire     [ 3:0] cap_ref_exp;
  wire     [ 3:0] cap_obs_exp;
  wire     [31:0] cap_ref_data;
  wire     [31:0] cap_obs_data;

  tmo_cap dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid_s1      (st.valid),
      .in_data_s1       (st.data),
      .in_idx_s1        (st.idx),
      .in_bank_s1       (st.bank),
      .in_byp_s1        (st.byp),
      .in_txon_s1       (st.txon),
      .in_txen_s1       (st.txen),
      .in_gap_s1        (st.gap),
      .in_sync_s1       (st.sync),
      .in_shift_s1      (st.shift),
      .in_count         (st.count),
      .s_axis_obs_tvalid(st.obs_valid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .s_axis_obs_tdata (st.obs_data),
      .csr_gain_wr      (st.gain_wr),
      .lms_cap_arm      (st.arm),
      .lms_cap_start    (st.start),
      .lms_cap_disarm   (st.disarm),
      .cap_armed        (cap_armed),
      .cap_running      (cap_running),
      .cap_done         (cap_done),
      .cap_reject       (cap_reject),
      .cap_reason       (cap_reason),
      .cap_error        (cap_error),
      .cap_bank         (cap_bank),
      .cap_shift        (cap_shift),
      .cap_ref_exp      (cap_ref_exp),
      .cap_obs_exp      (cap_obs_exp),
      .aln_ref_rd       (st.ref_rd),
      .aln_ref_addr     (st.ref_addr),
      .cap_ref_data     (cap_ref_data),
      .aln_obs_rd       (st.obs_rd),
      .aln_obs_addr     (st.obs_addr),
      .cap_obs_data     (cap_obs_data)
  );

  // REFERENCE AND COMPARE
  bit      verbose = 1'b0;  // one line per random block
  cap_ref  m = new();
  int      test_errors;
  int      total_passed;
  int      total_failed;
  string   test_name;
  longint  clock_no;
  result_t last_result;
  int      last_reason;
  int      results_seen;

  function automatic void fail_note(string what);
    test_errors++;
    if (test_errors <= REPORT_LIMIT) begin
      $display("MISMATCH %s clock %0d: %s", test_name, clock_no, what);
    end
  endfunction

  task automatic check_value(string what, logic [63:0] expected, logic [63:0] got);
    if (expected !== got) fail_note($sformatf("%s expected %0h got %0h", what, expected, got));
  endtask

  function automatic void expect_true(bit condition, string what);
    if (!condition) fail_note(what);
  endfunction

  task automatic compare();
    check_value("obs_tready", m.ready, s_axis_obs_tready);
    check_value("armed", m.armed, cap_armed);
    check_value("running", m.running, cap_running);
    check_value("done", m.done, cap_done);
    check_value("reject", m.reject, cap_reject);
    check_value("reason", m.reason, cap_reason);
    check_value("error", m.error, cap_error);
    if (m.filled) begin
      check_value("bank", m.blk_bank, cap_bank);
      check_value("shift", m.blk_shift, cap_shift);
      check_value("ref_exp", m.ref_exp, cap_ref_exp);
      check_value("obs_exp", m.obs_exp, cap_obs_exp);
    end
    if (m.ref_rd_valid) check_value("ref_data", m.ref_rd_data, cap_ref_data);
    if (m.obs_rd_valid) check_value("obs_data", m.obs_rd_data, cap_obs_data);
  endtask

  always @(negedge clk) begin
    clock_no++;
    if (!rst_n) begin
      m.reset();
      compare();
    end else begin
      compare();
      if (cap_done || cap_reject || cap_error) begin
        results_seen++;
        last_result = cap_done ? RES_DONE : cap_reject ? RES_REJECT : RES_ERROR;
        last_reason = cap_reason;
      end
      m.step(st);
    end
  end

  // TRANSMIT SOURCE
  // A model of tmo_in's stage 1: indices in order, gap flags, syncs that
  // move the count, tags and settings sampled per beat.
  logic    [63:0] src_count;
  bit             src_prev_valid;
  bit             src_ready;  // tmo_in's ready, a clock after the release
  bit             src_ready_prev;
  bit             sync_pending;
  logic    [63:0] sync_load;
  bit             set_txon;
  bit             set_txen;
  bit             set_bypass;
  logic    [23:0] set_shift;
  bit             active_bank;
  int             p_valid;  // percent of clocks with a beat
  int             p_obs;  // percent of clocks with an observation beat
  int             ref_amp;  // right shift of the random samples
  int             obs_amp;
  src_ev_t        src_evs                                                 [$];

  // Start tracking for the clock offsets of a test
  logic    [63:0] tgt_start;
  bit             tgt_armed;
  longint         t0_clock;  // clock of the beat carrying S, or -1
  longint         rel;  // clocks since that beat

  function automatic logic [15:0] rand_sample(int amp);
    logic signed [15:0] value = 16'($urandom());
    return 16'(value >>> amp);
  endfunction

  function automatic bit ev_hits(src_ev_t ev, logic [63:0] idx, output int lane);
    logic [63:0] offset = ev.sample - idx;
    lane = int'(offset[0]);
    return offset < 64'd2;
  endfunction

  // One beat of stage 1, with the source events that fall on it
  task automatic make_beat();
    logic [ 1:0] txon;
    logic [ 1:0] bank;
    int          lane;
    bit          moved;
    logic [63:0] idx = sync_pending ? sync_load : src_count;

    moved = sync_pending && (sync_load != src_count);
    if (verbose && sync_pending)
      $display("sync at %0h load %0h moved %0b", src_count, sync_load, moved);
    sync_pending = 1'b0;
    txon = {set_txon, set_txon};
    bank = {active_bank, active_bank};
    st.data = {
      rand_sample(ref_amp), rand_sample(ref_amp), rand_sample(ref_amp), rand_sample(ref_amp)
    };

    for (int i = 0; i < src_evs.size(); i++) begin
      if (ev_hits(src_evs[i], idx, lane)) begin
        case (src_evs[i].kind)
          EV_TXON_LOW: txon[lane] = 1'b0;
          EV_TXON_OFF: begin
            set_txon = 1'b0;
            txon[1]  = 1'b0;
            if (lane == 0) txon[0] = 1'b0;
          end
          EV_BYPASS: set_bypass = 1'b1;
          EV_TXEN_CLEAR: set_txen = 1'b0;
          EV_SWAP: begin
            active_bank = !active_bank;
            bank[1] = active_bank;
            if (lane == 0) bank[0] = active_bank;
          end
          EV_SHIFT: set_shift = src_evs[i].value[23:0];
          EV_FULL_SCALE: st.data[lane*32+:32] = 32'h8000_8000;
          default: ;
        endcase
      end
    end

    st.valid = 1'b1;
    st.idx = idx;
    st.sync = moved;
    st.gap = !src_prev_valid;
    st.txon = txon;
    st.bank = bank;
    st.byp = {set_bypass, set_bypass};
    st.txen = set_txen;
    st.shift = set_shift;
    src_count = idx + 64'd2;

    if (tgt_armed && t0_clock < 0 && (idx == tgt_start || idx + 64'd1 == tgt_start)) begin
      t0_clock = clock_no + 1;
    end
  endtask

  // Inputs of the next clock, set just after its edge
  task automatic tick();
    bit beat;
    bit skip = 1'b0;
    int lane;

    @(posedge clk);
    #1;
    src_ready_prev = src_ready;
    src_ready      = rst_n;

    // Pulses last one clock
    st.arm         = 1'b0;
    st.disarm      = 1'b0;
    st.gain_wr     = 1'b0;
    st.ref_rd      = 1'b0;
    st.obs_rd      = 1'b0;

    // A beat reaches stage 1 a clock after tmo_in takes it.
    beat           = rst_n && src_ready_prev && ($urandom_range(99) < p_valid);
    for (int i = 0; i < src_evs.size(); i++) begin
      if (src_evs[i].kind == EV_GAP && ev_hits(src_evs[i], src_count, lane)) begin
        skip = 1'b1;
        src_evs.delete(i);
        break;
      end
    end
    if (beat && !skip) begin
      for (int i = 0; i < src_evs.size(); i++) begin
        if (src_evs[i].kind == EV_SYNC && ev_hits(src_evs[i], src_count, lane)) begin
          sync_pending = 1'b1;
          sync_load    = src_evs[i].value;
          src_evs.delete(i);
          break;
        end
      end
      make_beat();
    end else begin
      st.valid = 1'b0;
      st.sync  = 1'b0;
    end
    src_prev_valid = st.valid;
    st.count = src_count;

    st.obs_valid = $urandom_range(99) < p_obs;
    st.obs_data = {
      rand_sample(obs_amp), rand_sample(obs_amp), rand_sample(obs_amp), rand_sample(obs_amp)
    };

    rel = (t0_clock < 0) ? -1 : clock_no + 1 - t0_clock;
  endtask

  task automatic ticks(int n);
    repeat (n) tick();
  endtask

  // TEST FRAME
  function automatic void quiet_source();
    p_valid    = 100;
    p_obs      = 100;
    set_txon   = 1'b1;
    set_txen   = 1'b1;
    set_bypass = 1'b0;
    ref_amp    = $urandom_range(9);
    obs_amp    = $urandom_range(9);
    src_evs.delete();
    tgt_armed = 1'b0;
    t0_clock  = -1;
    rel       = -1;
  endfunction

  task automatic reset_dut();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    st = '0;
    st.txen = 1'b1;
    src_count = 64'd0;
    src_prev_valid = 1'b0;
    src_ready = 1'b0;
    sync_pending = 1'b0;
    set_shift = 24'd0;
    active_bank = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic start_test(string name, bit with_reset = 1'b1);
    test_name   = name;
    test_errors = 0;
    quiet_source();
    if (with_reset) reset_dut();
    tick();
    ticks(2);
  endtask

  task automatic end_test();
    ticks(2);
    if (test_errors == 0) begin
      total_passed++;
      $display("PASS %s", test_name);
    end else begin
      total_failed++;
      $display("FAIL %s: %0d errors", test_name, test_errors);
    end
  endtask

  // CAPTURE HELPERS
  // Arms in the current clock; S is given relative to the count of this clock.
  task automatic arm_at(logic [63:0] start);
    st.arm    = 1'b1;
    st.start  = start;
    tgt_start = start;
    tgt_armed = 1'b1;
    t0_clock  = -1;
  endtask

  // Returns just after the edge that ends the clock of the result pulse.
  task automatic wait_result(output result_t kind, output int code, input int limit = WAIT_LIMIT);
    int seen = results_seen;
    int waited = 0;
    while (results_seen == seen && waited < limit) begin
      tick();
      waited++;
    end
    if (results_seen == seen) begin
      kind = RES_NONE;
      code = 0;
    end else begin
      kind = last_result;
      code = last_reason;
    end
  endtask

  task automatic tick_to_rel(longint target);
    int waited = 0;
    while (rel != target && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    expect_true(rel == target, $sformatf("reached clock %0d after the start beat", target));
  endtask

  function automatic string kind_name(result_t kind, int code);
    case (kind)
      RES_DONE:   return "done";
      RES_ERROR:  return "CAP_ERROR";
      RES_REJECT: return $sformatf("reject %0d", code);
      default:    return "no result";
    endcase
  endfunction

  task automatic expect_result(result_t want, int want_code = 0, int limit = WAIT_LIMIT);
    result_t kind;
    int code;
    wait_result(kind, code, limit);
    expect_true(kind == want && (want != RES_REJECT || code == want_code), $sformatf(
                "result %s, expected %s", kind_name(kind, code), kind_name(want, want_code)));
  endtask

  // Reads every sample through the alignment ports, or a random few, then
  // compares the whole words of the four RAMs.
  task automatic read_back(bit all);
    int reads = all ? BLOCK : 64;
    for (int i = 0; i < reads; i++) begin
      tick();
      st.ref_rd   = 1'b1;
      st.obs_rd   = 1'b1;
      st.ref_addr = all ? 12'(i) : 12'($urandom());
      st.obs_addr = all ? 12'(BLOCK - 1 - i) : 12'($urandom());
    end
    tick();
    check_words();
  endtask

  task automatic check_words();
    int wrong = 0;
    for (int word = 0; word < WORDS; word++) begin
      if (dut.u_ref_ram0.g_array.mem[word] !== m.ref_mem[0][word]) wrong++;
      if (dut.u_ref_ram1.g_array.mem[word] !== m.ref_mem[1][word]) wrong++;
      if (dut.u_obs_ram0.g_array.mem[word] !== m.obs_mem[0][word]) wrong++;
      if (dut.u_obs_ram1.g_array.mem[word] !== m.obs_mem[1][word]) wrong++;
    end
    expect_true(wrong == 0, $sformatf("%0d RAM words differ from the reference", wrong));
  endtask

  // Arms with S at the given offset from the count, waits for the result and
  // checks it. A done block is read back.
  task automatic capture(longint offset, result_t want, int want_code = 0, bit read_all = 1'b0);
    arm_at(src_count + 64'(offset));
    expect_result(want, want_code);
    if (want == RES_DONE && last_result == RES_DONE) read_back(read_all);
  endtask

  // DIRECTED TESTS
  task automatic test_lane0();
    start_test("start on lane 0");
    capture(200, RES_DONE, 0, 1'b1);
    expect_true(m.odd == 1'b0, "the block started on lane 0");
    end_test();
  endtask

  task automatic test_lane1();
    start_test("start on lane 1");
    capture(201, RES_DONE, 0, 1'b1);
    expect_true(m.odd == 1'b1, "the block started on lane 1");
    end_test();
  endtask

  task automatic test_next_beat();
    start_test("start on the first beats after the arm");
    // S = C is lane 0 and S = C + 1 lane 1 of the beat in stage 1 in the
    // clock after the arm, while the compare is still running.
    capture(0, RES_DONE);
    ticks(5);
    capture(1, RES_DONE);
    ticks(5);
    capture(3, RES_DONE);
    end_test();
  endtask

  task automatic test_behind();
    start_test("start already behind");
    capture(-1, RES_ERROR);
    capture(-2, RES_ERROR);
    capture(-3, RES_ERROR);
    capture(-5000, RES_ERROR);
    arm_at(src_count - 64'h8000_0000_0000_0000);
    expect_result(RES_ERROR);
    // A disarm in the compare clock leaves no result.
    begin
      int seen = results_seen;
      arm_at(src_count - 64'd7);
      tick();
      st.disarm = 1'b1;
      ticks(10);
      expect_true(results_seen == seen, "disarm in the compare clock leaves no result");
    end
    // Most positive distance: armed and waiting
    arm_at(src_count + 64'h7FFF_FFFF_FFFF_FFFF);
    ticks(50);
    expect_true(cap_armed, "armed for a start far ahead");
    st.disarm = 1'b1;
    tick();
    ticks(2);
    expect_true(!cap_armed, "disarmed");
    end_test();
  endtask

  task automatic test_halves();
    result_t kind;
    int code;
    start_test("indices across the counter halves and the wrap");
    // Low half of S zero on lane 1, so index + 1 carries into the high half
    src_evs.push_back('{EV_SYNC, src_count + 64'd4, 64'h0000_0004_FFFF_FF01});
    ticks(8);
    arm_at(64'h0000_0005_0000_0000);
    expect_result(RES_DONE);
    expect_true(m.odd == 1'b1, "the block started on lane 1");
    ticks(3);
    arm_at(64'h0000_0004_FFFF_FFFF);
    expect_result(RES_ERROR);
    // A count just below the high-half step and S just above it
    src_evs.push_back('{EV_SYNC, src_count + 64'd4, 64'h0000_0007_FFFF_FFE0});
    ticks(8);
    arm_at(64'h0000_0008_0000_0020);
    expect_result(RES_DONE);
    // A block that runs over the wrap of the count
    src_evs.push_back('{EV_SYNC, src_count + 64'd4, 64'hFFFF_FFFF_FFFF_F000});
    ticks(8);
    arm_at(64'hFFFF_FFFF_FFFF_FF01);
    expect_result(RES_DONE);
    read_back(1'b0);
    // S = 0 on lane 1, carried by the beat whose index is 2^64 - 1
    src_evs.push_back('{EV_SYNC, src_count + 64'd4, 64'hFFFF_FFFF_FFFF_FFE1});
    ticks(6);
    arm_at(64'h0000_0000_0000_0000);
    expect_result(RES_DONE);
    expect_true(m.odd == 1'b1, "the block at index 0 started on lane 1");
    ticks(3);
    // Behind across the wrap
    src_evs.push_back('{EV_SYNC, src_count + 64'd4, 64'h0000_0000_0000_0000});
    ticks(8);
    arm_at(64'hFFFF_FFFF_FFFF_FFFF);
    expect_result(RES_ERROR);
    end_test();
  endtask

  task automatic test_txon();
    start_test("downlink to uplink switch inside the block");
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_TXON_OFF, src_count + 64'd300 + 64'd3001, 0});
    expect_result(RES_REJECT, R_TXON);
    set_txon = 1'b1;
    ticks(4);
    arm_at(src_count + 64'd301);
    src_evs.push_back('{EV_TXON_LOW, src_count + 64'd301 + 64'd4095, 0});
    expect_result(RES_REJECT, R_TXON);
    ticks(4);
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_TXEN_CLEAR, src_count + 64'd300 + 64'd17, 0});
    expect_result(RES_REJECT, R_TXON);
    set_txen = 1'b1;
    end_test();
  endtask

  task automatic test_bypass();
    start_test("bypass toggled inside the block");
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_BYPASS, src_count + 64'd300 + 64'd1500, 0});
    expect_result(RES_REJECT, R_BYPASS);
    set_bypass = 1'b0;
    end_test();
  endtask

  task automatic test_bank();
    start_test("bank change inside the block");
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_SWAP, src_count + 64'd300 + 64'd2049, 0});
    expect_result(RES_REJECT, R_BANK);
    ticks(4);
    // A swap on lane 1 of the start beat splits the block's first two samples.
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_SWAP, src_count + 64'd300 + 64'd1, 0});
    expect_result(RES_REJECT, R_BANK);
    ticks(4);
    // A swap at S on lane 1 leaves only lane 0, outside the block, on the old bank.
    arm_at(src_count + 64'd301);
    src_evs.push_back('{EV_SWAP, src_count + 64'd301, 0});
    expect_result(RES_DONE);
    expect_true(cap_bank == active_bank, "cap_bank is the bank of sample S");
    read_back(1'b0);
    end_test();
  endtask

  task automatic test_lane_edges();
    start_test("lane-1 block ignores the samples outside it");
    arm_at(src_count + 64'd401);
    src_evs.push_back('{EV_TXON_LOW, src_count + 64'd400, 0});
    src_evs.push_back('{EV_TXON_LOW, src_count + 64'd401 + 64'd4096, 0});
    src_evs.push_back('{EV_SWAP, src_count + 64'd401 + 64'd4096, 0});
    src_evs.push_back('{EV_FULL_SCALE, src_count + 64'd401 + 64'd4095, 0});
    expect_result(RES_DONE);
    expect_true(cap_ref_exp == 4'd8, "full-scale sample gives the largest shift");
    read_back(1'b1);
    end_test();
  endtask

  task automatic test_tx_gap();
    start_test("one-clock transmit gap inside the block");
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_GAP, src_count + 64'd300 + 64'd1000, 0});
    expect_result(RES_REJECT, R_TX_GAP);
    ticks(4);
    // A gap just before the start beat and one after the last beat do not count.
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_GAP, src_count + 64'd300, 0});
    src_evs.push_back('{EV_GAP, src_count + 64'd300 + 64'd4096, 0});
    expect_result(RES_DONE);
    read_back(1'b0);
    end_test();
  endtask

  task automatic test_tx_stall();
    start_test("transmit stall longer than the loop");
    // The observation side ends first and the capture waits for the next
    // beat, which carries the gap flag.
    arm_at(src_count + 64'd300);
    tick_to_rel(2000);
    p_valid = 0;
    ticks(150);
    expect_true(cap_running, "still running without the last beats");
    p_valid = 100;
    expect_result(RES_REJECT, R_TX_GAP);
    end_test();
  endtask

  task automatic test_obs_gap();
    start_test("observation gap");
    arm_at(src_count + 64'd300);
    tick_to_rel(31 + 700);
    st.obs_valid = 1'b0;
    expect_result(RES_REJECT, R_OBS_GAP);
    ticks(4);
    // Gaps before the first and after the last observation beat do not count.
    arm_at(src_count + 64'd301);
    tick_to_rel(30);
    st.obs_valid = 1'b0;
    tick_to_rel(31 + 2048);
    expect_true(cap_running, "the last observation beat of a lane-1 block is still due");
    tick();
    st.obs_valid = 1'b0;
    expect_result(RES_DONE);
    read_back(1'b0);
    ticks(4);
    // The last observation beat of a lane-1 block
    arm_at(src_count + 64'd301);
    tick_to_rel(31 + 2048);
    st.obs_valid = 1'b0;
    expect_result(RES_REJECT, R_OBS_GAP);
    end_test();
  endtask

  task automatic test_sync();
    start_test("sync that moves the count");
    arm_at(src_count + 64'd600);
    src_evs.push_back('{EV_SYNC, src_count + 64'd100, src_count + 64'd2000});
    expect_result(RES_REJECT, R_SYNC);
    ticks(4);
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_SYNC, src_count + 64'd300 + 64'd2500, 64'h1234_5678_0000_0000});
    expect_result(RES_REJECT, R_SYNC);
    ticks(4);
    // The start beat itself carries a sync that lands on S.
    arm_at(src_count + 64'd5000);
    src_evs.push_back('{EV_SYNC, src_count + 64'd100, src_count + 64'd5000});
    expect_result(RES_REJECT, R_SYNC);
    ticks(4);
    // A sync after the last beat, while the observation is still coming in
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_SYNC, src_count + 64'd300 + 64'd4100, 64'h77});
    expect_result(RES_DONE);
    read_back(1'b0);
    ticks(4);
    // A sync that reloads the running count changes nothing.
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_SYNC, src_count + 64'd300 + 64'd1000, src_count + 64'd300 + 64'd1000});
    expect_result(RES_DONE);
    end_test();
  endtask

  // Arms a block at the given lead with a sync that moves the count on the
  // beat that carries sample S + offset.
  task automatic sync_on_sample(longint lead, longint offset, result_t want);
    arm_at(src_count + 64'(lead));
    src_evs.push_back('{EV_SYNC, tgt_start + 64'(offset), 64'h0000_0123_0000_0000});
    expect_result(want, R_SYNC);
    if (want == RES_DONE && last_result == RES_DONE) read_back(1'b0);
    ticks(4);
  endtask

  // The same with the sync on the stage-1 beat of a clock after the start clock
  task automatic sync_on_clock(longint lead, longint clock, result_t want);
    arm_at(src_count + 64'(lead));
    tick_to_rel(clock - 1);
    src_evs.push_back('{EV_SYNC, src_count, 64'h0000_0456_0000_0000});
    tick();
    expect_true(cap_running, $sformatf("running in clock %0d after the start clock", clock));
    expect_result(want, R_SYNC);
    if (want == RES_DONE && last_result == RES_DONE) read_back(1'b0);
    ticks(4);
  endtask

  task automatic test_sync_end();
    start_test("sync around the end of the block");
    // Lane-0 block: S + 4094 and S + 4095 share the last beat.
    sync_on_sample(300, 4094, RES_REJECT);
    sync_on_sample(300, 4095, RES_REJECT);
    sync_on_sample(300, 4096, RES_DONE);
    // Lane-1 block: S + 4095 and S + 4096 share the last beat.
    sync_on_sample(301, 4094, RES_REJECT);
    sync_on_sample(301, 4095, RES_REJECT);
    sync_on_sample(301, 4096, RES_REJECT);
    sync_on_sample(301, 4097, RES_DONE);
    // In the clock of the last observation beat and in the clock after it
    sync_on_clock(300, 31 + 2047, RES_DONE);
    sync_on_clock(300, 31 + 2048, RES_DONE);
    sync_on_clock(301, 31 + 2048, RES_DONE);
    sync_on_clock(301, 31 + 2049, RES_DONE);
    end_test();
  endtask

  task automatic test_gain();
    start_test("OUT_GAIN write while the block is in the pipeline");
    // After the last beat, with its samples still in the datapath
    arm_at(src_count + 64'd300);
    tick_to_rel(2047 + 20);
    st.gain_wr = 1'b1;
    expect_result(RES_REJECT, R_GAIN_WR);
    ticks(4);
    // In the start clock
    arm_at(src_count + 64'd300);
    tick_to_rel(0);
    st.gain_wr = 1'b1;
    expect_result(RES_REJECT, R_GAIN_WR);
    ticks(4);
    // The last clock of the window of a lane-1 block
    arm_at(src_count + 64'd301);
    tick_to_rel(2048 + 32);
    st.gain_wr = 1'b1;
    expect_result(RES_REJECT, R_GAIN_WR);
    ticks(4);
    // The clock before the start clock and the clock of the done pulse
    arm_at(src_count + 64'd300);
    while (t0_clock < 0) begin
      tick();
      st.gain_wr = !cap_running;
      if (t0_clock >= 0) st.gain_wr = 1'b0;
    end
    tick_to_rel(2047 + 33);
    st.gain_wr = 1'b1;
    expect_true(cap_done, "done in the clock after the window");
    expect_result(RES_DONE);
    end_test();
  endtask

  task automatic test_shift();
    start_test("SHIFT change");
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_SHIFT, src_count + 64'd300 + 64'd3000, 64'h00A_BCD});
    expect_result(RES_REJECT, R_SHIFT);
    ticks(4);
    // A change between blocks is legal, and the new value is reported.
    arm_at(src_count + 64'd300);
    expect_result(RES_DONE);
    expect_true(cap_shift == set_shift, "cap_shift is the SHIFT of the start beat");
    end_test();
  endtask

  task automatic test_lowest();
    start_test("lowest code among those seen first");
    set_shift = 24'h123456;
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_SHIFT, src_count + 64'd300 + 64'd1000, 64'h654321});
    src_evs.push_back('{EV_BYPASS, src_count + 64'd300 + 64'd1000, 0});
    src_evs.push_back('{EV_SWAP, src_count + 64'd300 + 64'd1000, 0});
    expect_result(RES_REJECT, R_BYPASS);
    set_bypass = 1'b0;
    ticks(4);
    // The earlier condition wins over a lower code seen later.
    arm_at(src_count + 64'd300);
    src_evs.push_back('{EV_TXON_LOW, src_count + 64'd300 + 64'd1002, 0});
    tick_to_rel(500);
    st.gain_wr = 1'b1;
    expect_result(RES_REJECT, R_GAIN_WR);
    ticks(4);
    // Observation gap and OUT_GAIN write in one clock
    arm_at(src_count + 64'd300);
    tick_to_rel(100);
    st.gain_wr   = 1'b1;
    st.obs_valid = 1'b0;
    expect_result(RES_REJECT, R_OBS_GAP);
    end_test();
  endtask

  task automatic test_disarm();
    int seen;
    int waited = 0;
    start_test("disarm while armed and in mid-capture");
    seen = results_seen;
    arm_at(src_count + 64'd300);
    ticks(20);
    st.disarm = 1'b1;
    tick();
    expect_true(!cap_armed, "disarm ends the wait");
    ticks(200);
    arm_at(src_count + 64'd300);
    tick_to_rel(1500);
    st.disarm = 1'b1;
    tick();
    expect_true(!cap_running, "disarm stops the capture");
    ticks(3000);
    expect_true(results_seen == seen, "a disarmed run has no result");
    // Back to back: the next block is armed in the clock of the done pulse.
    arm_at(src_count + 64'd301);
    while (!cap_done && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    expect_true(cap_done, "first block done");
    arm_at(src_count + 64'd500);
    tick();
    expect_result(RES_DONE);
    read_back(1'b0);
    end_test();
  endtask

  task automatic test_reset();
    start_test("reset in mid-capture");
    arm_at(src_count + 64'd300);
    tick_to_rel(1200);
    rst_n = 1'b0;
    ticks(3);
    src_count      = 64'd0;
    src_prev_valid = 1'b0;
    sync_pending   = 1'b0;
    tgt_armed      = 1'b0;
    // An arm and an observation beat in the clock of the release
    rst_n          = 1'b1;
    arm_at(64'd100);
    st.obs_valid = 1'b1;
    st.count     = 64'd0;
    expect_result(RES_DONE);
    read_back(1'b1);
    end_test();
  endtask

  // RANDOM BLOCKS
  task automatic random_block();
    int pick = $urandom_range(99);
    longint lead = $urandom_range(600, 0);
    longint cut = -1;
    result_t kind;
    int events;
    int waited = 0;
    int seen;
    bit stop = 1'b0;

    ref_amp = $urandom_range(10);
    obs_amp = $urandom_range(10);
    p_valid = ($urandom_range(19) == 0) ? 99 : 100;
    p_obs   = ($urandom_range(19) == 0) ? 99 : 100;

    if (pick < 8) begin
      arm_at(src_count - 64'($urandom_range(3000)));
    end else begin
      arm_at(src_count + 64'(lead));
    end

    // Source events at random samples of the block and around it
    events = $urandom_range(99);
    events = (events < 50) ? 0 : (events < 85) ? 1 : 2;
    for (int ev = 0; ev < events; ev++) begin
      ev_kind_t kind_pick = ($urandom_range(
          4
      ) == 0) ? EV_SYNC : ev_kind_t'($urandom_range(
          EV_FULL_SCALE
      ));
      logic [63:0] at = tgt_start + 64'($urandom_range(4100)) - 64'd2;
      logic [63:0] value = (kind_pick == EV_SYNC) ? (($urandom_range(
          1
      ) == 0) ? at : at + 64'($urandom_range(
          100000
      ))) : 64'($urandom());
      src_evs.push_back('{kind_pick, at, value});
      if (verbose) $display("event %s at %0h value %0h", kind_pick.name(), at, value);
    end
    if ($urandom_range(9) == 0) cut = $urandom_range(2100);

    // Waits for the result, with an occasional OUT_GAIN write or disarm
    seen = results_seen;
    while (results_seen == seen && !stop && waited < WAIT_LIMIT) begin
      tick();
      waited++;
      if (rel >= 0 && $urandom_range(19999) == 0) st.gain_wr = 1'b1;
      if ((cut >= 0 && rel == cut) || (rel < 0 && waited == 5000)) begin
        st.disarm = 1'b1;
        stop = 1'b1;
      end
    end
    kind = (results_seen == seen) ? RES_NONE : last_result;
    if (verbose) begin
      string line = $sformatf(
          "block S=%0h lead=%0d cut=%0d result %s:",
          tgt_start,
          lead,
          cut,
          kind_name(
              kind, last_reason
          )
      );
      foreach (src_evs[i])
      line = {
        line, $sformatf(" %s@%0d", src_evs[i].kind.name(), $signed(src_evs[i].sample - tgt_start))
      };
      $display("%s", line);
    end
    ticks(2);
    if (kind == RES_DONE) begin
      read_back(1'b0);
    end
    // Settings go back to normal for the next block, and now and then a sync
    // takes the count somewhere else.
    src_evs.delete();
    if ($urandom_range(4) == 0) begin
      logic [63:0] far = {$urandom(), $urandom()};
      if ($urandom_range(1) == 0) far[31:0] = 32'hFFFF_FFFF - 32'($urandom_range(3000));
      src_evs.push_back('{EV_SYNC, src_count + 64'd2, far});
      ticks(3);
      src_evs.delete();
    end
    set_txon   = 1'b1;
    set_txen   = 1'b1;
    set_bypass = 1'b0;
    if (!cap_armed && !cap_running) ticks($urandom_range(40));
    else begin
      st.disarm = 1'b1;
      ticks(3);
    end
  endtask

  task automatic test_random(int blocks);
    start_test($sformatf("random blocks (%0d)", blocks));
    m.clear_tallies();
    for (int block = 0; block < blocks; block++) begin
      random_block();
    end
    $display(
        "random blocks: %0d done, %0d CAP_ERROR, %0d disarmed, rejections %0d %0d %0d %0d %0d %0d %0d %0d",
        m.n_done, m.n_error, m.n_disarm, m.n_reject[1], m.n_reject[2], m.n_reject[3],
        m.n_reject[4], m.n_reject[5], m.n_reject[6], m.n_reject[7], m.n_reject[8]);
    expect_true(m.n_done > blocks / 4, "a quarter of the random blocks completes");
    end_test();
  endtask

  // MAIN
  int seed = 1;
  int blocks = 150;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("blocks=%d", blocks));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    clock_no = 0;
    st = '0;

    test_lane0();
    test_lane1();
    test_next_beat();
    test_behind();
    test_halves();
    test_txon();
    test_bypass();
    test_bank();
    test_lane_edges();
    test_tx_gap();
    test_tx_stall();
    test_obs_gap();
    test_sync();
    test_sync_end();
    test_gain();
    test_shift();
    test_lowest();
    test_disarm();
    test_reset();
    test_random(blocks);

    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $error("tmo_cap unit test failed");
    $finish;
  end

endmodule
