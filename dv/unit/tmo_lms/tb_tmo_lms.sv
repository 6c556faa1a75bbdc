// Unit testbench of tmo_lms with models of the capture, alignment, queue, banks and arithmetic.
`timescale 1ns / 1ps

module tb_tmo_lms #(
    parameter int CROSS_EN = 1
);

  import tb_lms_pkg::*;

  localparam int TERMS = (CROSS_EN != 0) ? 47 : 35;
  localparam int WAIT_LIMIT = 20000;
  localparam int REPORT_LIMIT = 20;
  localparam int BLOCK_CLOCKS = 150000;  // the specification's bound on one block

  // Window offsets
  localparam logic [7:0] R_CTRL = 8'h00;
  localparam logic [7:0] R_STATUS = 8'h04;
  localparam logic [7:0] R_CAP_START_LO = 8'h08;
  localparam logic [7:0] R_CAP_START_HI = 8'h0C;
  localparam logic [7:0] R_CAP_LEAD = 8'h10;
  localparam logic [7:0] R_SWAP_LEAD = 8'h14;
  localparam logic [7:0] R_POWER_FLOOR = 8'h18;
  localparam logic [7:0] R_PEAK_FRAC = 8'h1C;
  localparam logic [7:0] R_ALN_CFG = 8'h20;
  localparam logic [7:0] R_LMS_CFG = 8'h24;
  localparam logic [7:0] R_STEP_LO = 8'h28;
  localparam logic [7:0] R_STEP_HI = 8'h2C;
  localparam logic [7:0] R_ERR_BOUND = 8'h30;
  localparam logic [7:0] R_NORM_BOUND = 8'h34;
  localparam logic [7:0] R_BLOCKS = 8'h40;
  localparam logic [7:0] R_COARSE_LAG = 8'h44;
  localparam logic [7:0] R_DELAY = 8'h48;
  localparam logic [7:0] R_GINV_RE = 8'h4C;
  localparam logic [7:0] R_GINV_IM = 8'h50;
  localparam logic [7:0] R_PWR = 8'h54;
  localparam logic [7:0] R_BLK_ERR = 8'h58;
  localparam logic [7:0] R_COEF_NORM = 8'h5C;
  localparam logic [7:0] R_LAST_START_LO = 8'h60;
  localparam logic [7:0] R_LAST_START_HI = 8'h64;
  localparam logic [7:0] R_LAST_SWAP_LO = 8'h68;
  localparam logic [7:0] R_LAST_SWAP_HI = 8'h6C;
  localparam logic [7:0] R_REJ_BASE = 8'h80;

  // Events and states
  localparam int EV_DONE = 0;
  localparam int EV_REFUSED = 1;
  localparam int EV_HALTED = 2;
  localparam int EV_REJECTED = 3;
  localparam int EV_CAP_ERROR = 4;
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_ARMED = 4'd1;
  localparam logic [3:0] ST_LMS = 4'd6;
  localparam logic [3:0] ST_WRITE = 4'd7;
  localparam logic [3:0] ST_PUSH = 4'd8;
  localparam logic [3:0] ST_REVERT = 4'd9;
  localparam logic [3:0] ST_HALTED = 4'd10;
  localparam logic [2:0] HALT_ERROR = 3'd1;
  localparam logic [2:0] HALT_NORM = 3'd2;
  localparam logic [2:0] HALT_LOCK = 3'd3;
  localparam logic [2:0] HALT_PUSH = 3'd4;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // WINDOW
  logic        csr_adp_wr = 1'b0;
  logic        csr_adp_rd = 1'b0;
  logic [ 7:0] csr_adp_addr = 8'd0;
  logic [31:0] csr_adp_wdata = 32'd0;
  wire         adp_ack;
  wire  [31:0] adp_rdata;
  wire         adp_err;
  wire         adp_busy;
  wire  [ 4:0] adp_events;

  // QUEUE SIDE
  wire  [63:0] in_count;
  wire  [ 1:0] in_bank_lock;
  wire         in_draining;
  wire  [ 2:0] in_swq_count;
  wire         in_push_busy;
  wire         in_sync_busy;
  wire         in_ev_fire;
  wire  [ 1:0] in_ev_fire_src;
  wire         in_ev_sync_moved;
  wire         in_eng_push_done;
  wire         in_eng_push_ok;
  wire         in_active_bank;
  wire         in_beat;
  wire         eng_push_req;
  wire         eng_push_bank;
  wire  [63:0] eng_push_idx;
  wire         eng_push_revert;
  wire         eng_flush;

  // BANKS
  wire         eng_cf_we;
  wire         eng_cf_bank;
  wire  [ 5:0] eng_cf_addr;
  wire  [17:0] eng_cf_re;
  wire  [17:0] eng_cf_im;
  wire         eng_cf_rd_req;
  wire         eng_cf_rd_bank;
  wire  [ 5:0] eng_cf_rd_addr;
  wire         cnv_eng_rd_valid;
  wire  [35:0] cnv_eng_rd_data;

  // CAPTURE AND ALIGNMENT
  wire         lms_cap_arm;
  wire  [63:0] lms_cap_start;
  wire         lms_cap_disarm;
  wire         cap_armed;
  wire         cap_running;
  wire         cap_done;
  wire         cap_reject;
  wire  [ 3:0] cap_reason;
  wire         cap_error;
  wire         cap_bank;
  wire  [23:0] cap_shift;
  wire         lms_aln_start;
  wire         lms_aln_abort;
  wire  [31:0] lms_power_floor;
  wire  [ 7:0] lms_peak_frac;
  wire  [ 1:0] lms_refine;
  wire         aln_done;
  wire         aln_reject;
  wire  [ 3:0] aln_reason;
  wire  [ 9:0] aln_lag;
  wire  [21:0] aln_delay;
  wire  [23:0] aln_ginv_re;
  wire  [23:0] aln_ginv_im;
  wire  [31:0] aln_pwr;
  wire         lms_str_start;
  wire         lms_str_ready;
  wire         lms_div_start;
  wire  [95:0] lms_div_num;
  wire  [47:0] lms_div_den;

  tmo_lms #(
      .CROSS_EN(CROSS_EN)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_adp_wr      (csr_adp_wr),
      .csr_adp_rd      (csr_adp_rd),
      .csr_adp_addr    (csr_adp_addr),
      .csr_adp_wdata   (csr_adp_wdata),
      .adp_ack         (adp_ack),
      .adp_rdata       (adp_rdata),
      .adp_err         (adp_err),
      .adp_busy        (adp_busy),
      .adp_events      (adp_events),
      .in_count        (in_count),
      .in_bank_lock    (in_bank_lock),
      .in_draining     (in_draining),
      .in_swq_count    (in_swq_count),
      .in_push_busy    (in_push_busy),
      .in_sync_busy    (in_sync_busy),
      .in_ev_fire      (in_ev_fire),
      .in_ev_fire_src  (in_ev_fire_src),
      .in_ev_sync_moved(in_ev_sync_moved),
      .in_eng_push_done(in_eng_push_done),
      .in_eng_push_ok  (in_eng_push_ok),
      .eng_push_req    (eng_push_req),
      .eng_push_bank   (eng_push_bank),
      .eng_push_idx    (eng_push_idx),
      .eng_push_revert (eng_push_revert),
      .eng_flush       (eng_flush),
      .eng_cf_we       (eng_cf_we),
      .eng_cf_bank     (eng_cf_bank),
      .eng_cf_addr     (eng_cf_addr),
      .eng_cf_re       (eng_cf_re),
      .eng_cf_im       (eng_cf_im),
      .eng_cf_rd_req   (eng_cf_rd_req),
      .eng_cf_rd_bank  (eng_cf_rd_bank),
      .eng_cf_rd_addr  (eng_cf_rd_addr),
      .cnv_eng_rd_valid(cnv_eng_rd_valid),
      .cnv_eng_rd_data (cnv_eng_rd_data),
      .lms_cap_arm     (lms_cap_arm),
      .lms_cap_start   (lms_cap_start),
      .lms_cap_disarm  (lms_cap_disarm),
      .cap_armed       (cap_armed),
      .cap_running     (cap_running),
      .cap_done        (cap_done),
      .cap_reject      (cap_reject),
      .cap_reason      (cap_reason),
      .cap_error       (cap_error),
      .cap_bank        (cap_bank),
      .cap_shift       (cap_shift),
      .lms_aln_start   (lms_aln_start),
      .lms_aln_abort   (lms_aln_abort),
      .lms_power_floor (lms_power_floor),
      .lms_peak_frac   (lms_peak_frac),
      .lms_refine      (lms_refine),
      .aln_done        (aln_done),
      .aln_reject      (aln_reject),
      .aln_reason      (aln_reason),
      .aln_lag         (aln_lag),
      .aln_delay       (aln_delay),
      .aln_ginv_re     (aln_ginv_re),
      .aln_ginv_im     (aln_ginv_im),
      .aln_pwr         (aln_pwr),
      .lms_str_start   (lms_str_start),
      .lms_str_ready   (lms_str_ready),
      .aln_str_valid   (1'b0),
      .aln_str_x       (32'd0),
      .aln_str_e0      (40'd0),
      .aln_str_last    (1'b0),
      .lms_div_start   (lms_div_start),
      .lms_div_num     (lms_div_num),
      .lms_div_den     (lms_div_den),
      .div_done        (1'b0),
      .div_quo         (48'd0),
      .div_sat         (1'b0)
  );

  tb_lms_in u_in (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_push_req    (eng_push_req),
      .eng_push_bank   (eng_push_bank),
      .eng_push_idx    (eng_push_idx),
      .eng_push_revert (eng_push_revert),
      .eng_flush       (eng_flush),
      .in_count        (in_count),
      .in_bank_lock    (in_bank_lock),
      .in_draining     (in_draining),
      .in_swq_count    (in_swq_count),
      .in_push_busy    (in_push_busy),
      .in_sync_busy    (in_sync_busy),
      .in_ev_fire      (in_ev_fire),
      .in_ev_fire_src  (in_ev_fire_src),
      .in_ev_sync_moved(in_ev_sync_moved),
      .in_eng_push_done(in_eng_push_done),
      .in_eng_push_ok  (in_eng_push_ok),
      .in_active_bank  (in_active_bank),
      .in_beat         (in_beat)
  );

  tb_lms_cnv #(
      .TERMS(TERMS)
  ) u_cnv (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_bank_lock    (in_bank_lock),
      .eng_cf_we       (eng_cf_we),
      .eng_cf_bank     (eng_cf_bank),
      .eng_cf_addr     (eng_cf_addr),
      .eng_cf_re       (eng_cf_re),
      .eng_cf_im       (eng_cf_im),
      .eng_cf_rd_req   (eng_cf_rd_req),
      .eng_cf_rd_bank  (eng_cf_rd_bank),
      .eng_cf_rd_addr  (eng_cf_rd_addr),
      .cnv_eng_rd_valid(cnv_eng_rd_valid),
      .cnv_eng_rd_data (cnv_eng_rd_data)
  );

  tb_lms_cap u_cap (
      .clk             (clk),
      .rst_n           (rst_n),
      .lms_cap_arm     (lms_cap_arm),
      .lms_cap_start   (lms_cap_start),
      .lms_cap_disarm  (lms_cap_disarm),
      .in_count        (in_count),
      .in_beat         (in_beat),
      .in_ev_sync_moved(in_ev_sync_moved),
      .in_active_bank  (in_active_bank),
      .cap_armed       (cap_armed),
      .cap_running     (cap_running),
      .cap_done        (cap_done),
      .cap_reject      (cap_reject),
      .cap_reason      (cap_reason),
      .cap_error       (cap_error),
      .cap_bank        (cap_bank),
      .cap_shift       (cap_shift)
  );

  tb_lms_aln u_aln (
      .clk          (clk),
      .rst_n        (rst_n),
      .lms_aln_start(lms_aln_start),
      .lms_aln_abort(lms_aln_abort),
      .aln_done     (aln_done),
      .aln_reject   (aln_reject),
      .aln_reason   (aln_reason),
      .aln_lag      (aln_lag),
      .aln_delay    (aln_delay),
      .aln_ginv_re  (aln_ginv_re),
      .aln_ginv_im  (aln_ginv_im),
      .aln_pwr      (aln_pwr)
  );

  // MONITORS
  int          ev_count   [5];
  int          flushes;
  int          engine_fires;
  int          pushes;
  int          verdicts;
  logic [63:0] count_r1;
  logic [63:0] count_r2;
  logic        req_prev;
  logic        arm_prev;
  logic [63:0] push_count_r2;  // count two clocks before the last request rose
  logic [63:0] arm_count_r2;
  logic [63:0] last_push_idx;
  logic        last_push_bank;
  logic        last_push_revert;
  logic        last_verdict_ok;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int bit_index = 0; bit_index < 5; bit_index++) begin
        if (adp_events[bit_index]) ev_count[bit_index]++;
      end
      if (eng_flush) flushes++;
      if (in_ev_fire && in_ev_fire_src == 2'd1) engine_fires++;
      if (eng_push_req && !req_prev) begin
        pushes++;
        push_count_r2    = count_r2;
        last_push_idx    = eng_push_idx;
        last_push_bank   = eng_push_bank;
        last_push_revert = eng_push_revert;
      end
      if (in_eng_push_done) begin
        verdicts++;
        last_verdict_ok = in_eng_push_ok;
      end
      if (lms_cap_arm && !arm_prev) arm_count_r2 = count_r2;
    end
    req_prev <= eng_push_req;
    arm_prev <= lms_cap_arm;
    count_r2 <= count_r1;
    count_r1 <= in_count;
  end

  // CHECKS
  int test_errors;
  int total_passed;
  int total_failed;
  int reports;

  task automatic check(bit ok, string what);
    if (!ok) begin
      test_errors++;
      if (reports < REPORT_LIMIT) $display("  FAIL at %0t: %s", $time, what);
      reports++;
    end
  endtask

  task automatic check_eq(logic [63:0] seen, logic [63:0] wanted, string what);
    check(seen === wanted, $sformatf("%s: 0x%0h, expected 0x%0h", what, seen, wanted));
  endtask

  // WINDOW ACCESS
  task automatic win_write(logic [7:0] addr, logic [31:0] data, output bit err);
    @(negedge clk);
    csr_adp_wr    = 1'b1;
    csr_adp_addr  = addr;
    csr_adp_wdata = data;
    @(negedge clk);
    csr_adp_wr = 1'b0;
    check(adp_ack === 1'b1, $sformatf("write to 0x%02h not answered in the next clock", addr));
    err = adp_err;
  endtask

  task automatic win_wr(logic [7:0] addr, logic [31:0] data);
    bit err;
    win_write(addr, data, err);
    check(!err, $sformatf("write to 0x%02h answered with SLVERR", addr));
  endtask

  task automatic win_read(logic [7:0] addr, output logic [31:0] data);
    @(negedge clk);
    csr_adp_rd   = 1'b1;
    csr_adp_addr = addr;
    @(negedge clk);
    csr_adp_rd = 1'b0;
    check(adp_ack === 1'b1, $sformatf("read of 0x%02h not answered in the next clock", addr));
    check(adp_err === 1'b0, $sformatf("read of 0x%02h answered with SLVERR", addr));
    data = adp_rdata;
  endtask

  task automatic expect_reg(logic [7:0] addr, logic [31:0] wanted, string what);
    logic [31:0] data;
    win_read(addr, data);
    check_eq(data, wanted, what);
  endtask

  function automatic logic [31:0] status_now();
    return {14'd0, dut.seq_csat, dut.seq_vsat, dut.seq_last_rej, dut.seq_prev, dut.seq_rev_fail,
            dut.seq_reverted, dut.seq_halt_reason, dut.seq_state == ST_HALTED, dut.seq_busy,
            dut.seq_state};
  endfunction

  // WAITS
  task automatic wait_event(int index, int since, string what);
    int clocks = 0;
    while (ev_count[index] <= since && clocks < WAIT_LIMIT) begin
      @(negedge clk);
      clocks++;
    end
    check(ev_count[index] > since, $sformatf("timed out waiting for %s", what));
  endtask

  task automatic wait_idle(string what);
    int clocks = 0;
    while (adp_busy && clocks < WAIT_LIMIT) begin
      @(negedge clk);
      clocks++;
    end
    check(!adp_busy, $sformatf("engine still busy: %s", what));
    // Events of the last clock are counted at its closing edge
    @(negedge clk);
  endtask

  task automatic wait_push(string what);
    int clocks = 0;
    while (!eng_push_req && clocks < WAIT_LIMIT) begin
      @(negedge clk);
      clocks++;
    end
    check(eng_push_req, $sformatf("no push request: %s", what));
  endtask

  task automatic wait_state(logic [3:0] state, string what);
    int clocks = 0;
    while (dut.seq_state != state && clocks < WAIT_LIMIT) begin
      @(negedge clk);
      clocks++;
    end
    check(dut.seq_state == state, $sformatf("state %0d not reached: %s", state, what));
  endtask

  task automatic idle_clocks(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  // SETUP
  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    clear_knobs();
    for (int bank = 0; bank < 2; bank++) begin
      for (int term = 0; term < 64; term++) begin
        bank_re[bank][term] = 18'(term * 3 + bank);
        bank_im[bank][term] = 18'(-term * 5 - bank);
      end
    end
    for (int index = 0; index < 5; index++) ev_count[index] = 0;
    flushes      = 0;
    engine_fires = 0;
    pushes       = 0;
    verdicts     = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Random coefficients in both banks and a random change per term
  task automatic random_block(int dc_kind_max);
    for (int bank = 0; bank < 2; bank++) begin
      for (int term = 0; term < TERMS; term++) begin
        case ($urandom_range(0, 5))
          0: bank_re[bank][term] = 18'h1FFFF;
          1: bank_re[bank][term] = 18'h20000;
          default: bank_re[bank][term] = 18'($urandom());
        endcase
        case ($urandom_range(0, 5))
          0: bank_im[bank][term] = 18'h20000;
          1: bank_im[bank][term] = 18'h1FFFF;
          default: bank_im[bank][term] = 18'($urandom());
        endcase
      end
    end
    for (int term = 0; term < TERMS; term++) begin
      dc_re[term] = rand_dc($urandom_range(0, dc_kind_max));
      dc_im[term] = rand_dc($urandom_range(0, dc_kind_max));
    end
  endtask

  // Expected candidates and norm for the block bank as it is now
  longint exp_re[TERMS_MAX];
  longint exp_im[TERMS_MAX];
  longint exp_norm;
  bit     exp_csat;

  task automatic expect_candidates(int bank, int leak);
    longint sum = 0;
    exp_csat = 1'b0;
    for (int term = 0; term < TERMS; term++) begin
      bit sat = 1'b0;
      exp_re[term] = ref_cand(longint'(bank_re[bank][term]), dc_re[term], leak, sat);
      exp_im[term] = ref_cand(longint'(bank_im[bank][term]), dc_im[term], leak, sat);
      exp_csat |= sat;
      sum += exp_re[term] * exp_re[term] + exp_im[term] * exp_im[term];
    end
    exp_norm = sum >>> 9;
  endtask

  task automatic check_written(int bank, string what);
    int wrong = 0;
    for (int term = 0; term < TERMS; term++) begin
      if (longint'(bank_re[bank][term]) != exp_re[term] ||
          longint'(bank_im[bank][term]) != exp_im[term]) begin
        if (wrong < 3) begin
          check(0, $sformatf("%s: term %0d is (%0d, %0d), expected (%0d, %0d)", what, term,
                             bank_re[bank][term], bank_im[bank][term], exp_re[term], exp_im[term]));
        end
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("%s: %0d terms wrong", what, wrong));
  endtask

  task automatic open_bounds();
    win_wr(R_ERR_BOUND, 32'hFFFF_FFFF);
    win_wr(R_NORM_BOUND, 32'hFFFF_FFFF);
  endtask

  // Switch the active bank with a host entry before a run
  task automatic make_active(int bank);
    if (in_active_bank != bank) begin
      @(negedge clk);
      host_bank = bank[0];
      host_idx  = in_count + 80;
      host_req  = 1'b1;
      while (in_active_bank != bank) @(negedge clk);
    end
    while (in_draining || in_swq_count != 0) @(negedge clk);
  endtask

  task automatic start_single(logic [63:0] start);
    win_wr(R_CAP_START_LO, start[31:0]);
    win_wr(R_CAP_START_HI, start[63:32]);
    win_wr(R_CTRL, 32'h1);
  endtask

  task automatic start_cont();
    win_wr(R_CTRL, 32'h3);
  endtask

  task automatic abort();
    win_wr(R_CTRL, 32'h0);
  endtask

  // TESTS
  typedef struct {
    logic [7:0]  addr;
    logic [31:0] mask;
  } rw_t;

  task automatic test_reset_values();
    logic [7:0] unlisted[] = '{8'h38, 8'h3C, 8'h70, 8'h7C, 8'hB0, 8'hC0, 8'hFC};
    expect_reg(R_CTRL, 32'h0, "CTRL");
    expect_reg(R_STATUS, 32'h0, "STATUS");
    expect_reg(R_CAP_START_LO, 32'h0, "CAP_START_LO");
    expect_reg(R_CAP_START_HI, 32'h0, "CAP_START_HI");
    expect_reg(R_CAP_LEAD, 32'd1024, "CAP_LEAD");
    expect_reg(R_SWAP_LEAD, 32'd1024, "SWAP_LEAD");
    expect_reg(R_POWER_FLOOR, 32'd10737, "POWER_FLOOR");
    expect_reg(R_PEAK_FRAC, 32'd64, "PEAK_FRAC");
    expect_reg(R_ALN_CFG, 32'h3, "ALN_CFG");
    expect_reg(R_LMS_CFG, 32'h701, "LMS_CFG");
    expect_reg(R_STEP_LO, 32'h0D0B_0B0B, "STEP_LO");
    expect_reg(R_STEP_HI, 32'h0016_1310, "STEP_HI");
    expect_reg(R_ERR_BOUND, 32'h0019_999A, "ERR_BOUND");
    expect_reg(R_NORM_BOUND, 32'h1000_0000, "NORM_BOUND");
    for (logic [7:0] addr = R_BLOCKS; addr <= R_LAST_SWAP_HI; addr += 4) begin
      expect_reg(addr, 32'h0, $sformatf("result at 0x%02h", addr));
    end
    for (int reason = 1; reason <= 12; reason++) begin
      expect_reg(R_REJ_BASE + 8'(4 * (reason - 1)), 32'h0, $sformatf("counter %0d", reason));
    end
    foreach (unlisted[index]) begin
      expect_reg(unlisted[index], 32'h0, $sformatf("unlisted 0x%02h", unlisted[index]));
    end
    check_eq(lms_power_floor, 32'd10737, "power floor copy");
    check_eq(lms_peak_frac, 8'd64, "peak copy");
    check_eq(lms_refine, 2'd3, "refine copy");
  endtask

  task automatic test_register_rw();
    rw_t regs[] = '{
        '{R_CAP_START_LO, 32'hFFFF_FFFF},
        '{R_CAP_START_HI, 32'hFFFF_FFFF},
        '{R_CAP_LEAD, 32'h0000_FFFF},
        '{R_SWAP_LEAD, 32'h0000_FFFF},
        '{R_POWER_FLOOR, 32'hFFFF_FFFF},
        '{R_PEAK_FRAC, 32'h0000_00FF},
        '{R_ALN_CFG, 32'h0000_0003},
        '{R_LMS_CFG, 32'h0000_1F07},
        '{R_STEP_LO, 32'h1F1F_1F1F},
        '{R_STEP_HI, 32'h001F_1F1F},
        '{R_ERR_BOUND, 32'hFFFF_FFFF},
        '{R_NORM_BOUND, 32'hFFFF_FFFF}
    };
    logic [31:0] values[$];
    logic [7:0] ro[] = '{R_STATUS, R_BLOCKS, R_COARSE_LAG, R_DELAY, R_PWR, R_COEF_NORM,
                         R_LAST_SWAP_HI, 8'h38, 8'hB0};
    for (int round = 0; round < 3; round++) begin
      values.delete();
      foreach (regs[index]) begin
        logic [31:0] value = (round == 0) ? 32'hFFFF_FFFF : ((round == 1) ? 32'h0 : $urandom());
        values.push_back(value);
        win_wr(regs[index].addr, value);
      end
      foreach (regs[index]) begin
        expect_reg(regs[index].addr, values[index] & regs[index].mask,
                   $sformatf("read back of 0x%02h", regs[index].addr));
      end
    end
    win_wr(R_CTRL, 32'h2);
    expect_reg(R_CTRL, 32'h2, "CONT read back");
    check(!adp_busy, "a write of CONT alone started the engine");
    win_wr(R_CTRL, 32'hFFFF_FFFC);
    expect_reg(R_CTRL, 32'h0, "CTRL unlisted bits");
    foreach (ro[index]) begin
      win_wr(ro[index], 32'hFFFF_FFFF);
      expect_reg(ro[index], 32'h0, $sformatf("read-only 0x%02h after a write", ro[index]));
    end
    // Unaligned offsets reach the word that holds them
    win_wr(R_PEAK_FRAC + 8'd3, 32'h5A);
    expect_reg(R_PEAK_FRAC + 8'd1, 32'h5A, "unaligned PEAK_FRAC");
  endtask

  task automatic test_refusals(string which);
    bit err;
    logic [31:0] status;
    int refused = ev_count[EV_REFUSED];
    win_wr(R_CTRL, 32'h0);
    case (which)
      "queue": begin
        @(negedge clk);
        host_bank = 1'b1;
        host_idx  = in_count + 4000;
        host_req  = 1'b1;
        idle_clocks(2);
      end
      "drain": begin
        @(negedge clk);
        force_draining = 1'b1;
      end
      default: begin
        @(negedge clk);
        force_push_busy = 1'b1;
      end
    endcase
    win_read(R_STATUS, status);
    win_write(R_CTRL, 32'h3, err);
    check(err, $sformatf("start with %s not refused", which));
    check(adp_events == 5'b00010, "ADP_REFUSED not in the clock of the answer");
    @(negedge clk);
    check(ev_count[EV_REFUSED] == refused + 1, "no ADP_REFUSED for a refused start");
    idle_clocks(2);
    check(!adp_busy, "refused start made the engine busy");
    expect_reg(R_CTRL, 32'h0, "CTRL after a refused start");
    expect_reg(R_STATUS, status, "STATUS after a refused start");
    check(cap_armed == 1'b0 && lms_cap_arm == 1'b0, "refused start armed a capture");
    @(negedge clk);
    force_draining  = 1'b0;
    force_push_busy = 1'b0;
  endtask

  task automatic test_refused_start();
    do_reset();
    test_refusals("queue");
    do_reset();
    test_refusals("drain");
    do_reset();
    test_refusals("push");
    // With the cause gone the same write starts the engine
    win_wr(R_CTRL, 32'h3);
    @(negedge clk);
    check(adp_busy, "start after the cause cleared");
    abort();
  endtask

  task automatic test_single_flow(int leak, int dc_kind_max, int bank, bit norm_tight);
    int done = ev_count[EV_DONE];
    int halted = ev_count[EV_HALTED];
    logic [31:0] norm_bound;
    int pushes_before = pushes;
    int writes_before;
    make_active(bank);
    random_block(dc_kind_max);
    expect_candidates(bank, leak);
    norm_bound = norm_tight ? 32'(exp_norm - $urandom_range(0, 1)) : 32'hFFFF_FFFF;
    if (exp_norm > 64'hFFFF_FFFF) norm_bound = 32'hFFFF_FFFF;
    win_wr(R_LMS_CFG, 32'(leak << 8) | 32'd2);
    win_wr(R_NORM_BOUND, norm_bound);
    win_wr(R_ERR_BOUND, 32'h0100_0000);
    dc_gap = $urandom_range(0, 3);
    blk_errs.push_back(32'h0100_0000);
    writes_before = cf_writes[1 - bank];
    start_single(in_count + 200);
    wait_idle("single block");
    check(cap_bank_seen == bank, "capture bank");
    check_eq(seen_shift, cap_shift_val, "lms_shift");
    check_eq(seen_passes, 3'd2, "lms_passes");
    expect_reg(R_COEF_NORM, 32'(exp_norm), "COEF_NORM");
    if (longint'(norm_bound) < exp_norm) begin
      check(ev_count[EV_HALTED] == halted + 1, "no halt on the norm bound");
      check(dut.seq_halt_reason == HALT_NORM, "halt reason is not NORM");
      check(cf_writes[1-bank] == writes_before, "writes despite the norm halt");
      expect_reg(R_CTRL, 32'h0, "CTRL after the norm halt");
      check(dut.seq_state == ST_HALTED, "not halted after the norm bound");
    end else begin
      check(ev_count[EV_DONE] == done + 1, "no ADP_DONE for the block");
      check(ev_count[EV_HALTED] == halted, "halted");
      check(cf_writes[1-bank] == writes_before + TERMS, "write count");
      check_written(1 - bank, "candidate");
      expect_reg(R_BLOCKS, 32'd1, "BLOCKS");
      expect_reg(R_STATUS, {14'd0, exp_csat, 17'd0}, "STATUS after a single block");
    end
    check(pushes == pushes_before, "single block pushed a swap");
  endtask

  task automatic test_single_results();
    logic [63:0] start;
    do_reset();
    win_wr(R_STEP_LO, 32'h0C0A_0908);
    win_wr(R_STEP_HI, 32'h0013_1211);
    win_wr(R_LMS_CFG, 32'h0000_0700);
    win_wr(R_POWER_FLOOR, 32'h1234_5678);
    win_wr(R_PEAK_FRAC, 32'h99);
    win_wr(R_ALN_CFG, 32'h2);
    blk_errs.push_back(32'h0012_3456);
    start = in_count + 300;
    start_single(start);
    @(negedge clk);
    check(adp_busy, "busy after the start");
    expect_reg(R_CTRL, 32'h1, "ENABLE reads as busy");
    wait_idle("results block");
    expect_reg(R_CTRL, 32'h0, "ENABLE clears at the end of a single block");
    expect_reg(R_COARSE_LAG, {{22{aln_lag_val[9]}}, aln_lag_val}, "COARSE_LAG");
    expect_reg(R_DELAY, {{10{aln_delay_val[21]}}, aln_delay_val}, "DELAY");
    expect_reg(R_GINV_RE, {{8{aln_ginv_re_val[23]}}, aln_ginv_re_val}, "GINV_RE");
    expect_reg(R_GINV_IM, {{8{aln_ginv_im_val[23]}}, aln_ginv_im_val}, "GINV_IM");
    expect_reg(R_PWR, aln_pwr_val, "PWR");
    expect_reg(R_BLK_ERR, 32'h0012_3456, "BLK_ERR");
    expect_reg(R_LAST_START_LO, start[31:0], "LAST_START_LO");
    expect_reg(R_LAST_START_HI, start[63:32], "LAST_START_HI");
    check_eq(seen_step, {5'h13, 5'h12, 5'h11, 5'h0C, 5'h0A, 5'h09, 5'h08}, "lms_step");
    check_eq(seen_passes, 3'd1, "passes 0 act as 1");
    check_eq(lms_power_floor, 32'h1234_5678, "power floor copy");
    check_eq(lms_peak_frac, 8'h99, "peak copy");
    check_eq(lms_refine, 2'd2, "refine copy");
    check(ev_count[EV_DONE] == 1, "one ADP_DONE");
    // Passes above four act as four
    win_wr(R_LMS_CFG, 32'h0000_0707);
    start_single(in_count + 300);
    wait_idle("second block");
    check_eq(seen_passes, 3'd3, "passes 7 act as 3");
    expect_reg(R_BLOCKS, 32'd1, "BLOCKS restarts at each start");
  endtask

  task automatic test_writeback_random(int rounds);
    do_reset();
    for (int round = 0; round < rounds; round++) begin
      int leak = (round < 4) ? round * 6 : $urandom_range(0, 31);
      int kinds = (round % 3 == 0) ? 1 : 4;
      test_single_flow(leak, kinds, $urandom_range(0, 1), 1'b0);
      if (test_errors != 0) break;
    end
  endtask

  task automatic test_norm_bound();
    do_reset();
    test_single_flow(7, 1, 0, 1'b1);
    do_reset();
    test_single_flow(9, 1, 1, 1'b1);
  endtask

  // Continuous mode through three accepted pushes
  task automatic test_cont_flow();
    int bank_before;
    logic [63:0] push_idx;
    do_reset();
    win_wr(R_CAP_LEAD, 32'd10);
    win_wr(R_SWAP_LEAD, 32'd100);
    open_bounds();
    start_cont();
    idle_clocks(4);
    check_eq(cap_start_seen, arm_count_r2 + 64, "first arm at count plus 64");
    for (int block = 0; block < 3; block++) begin
      int done = ev_count[EV_DONE];
      random_block(1);
      wait_push($sformatf("block %0d", block));
      @(negedge clk);
      bank_before = cap_bank_seen;
      check_eq(last_push_idx, push_count_r2 + 128, "push index is count plus 128");
      check(last_push_bank == !bank_before[0], "push to the other bank");
      check(!last_push_revert, "push marked revert");
      push_idx = last_push_idx;
      wait_event(EV_DONE, done, "DONE on the accepted push");
      idle_clocks(2);
      check_eq(cap_start_seen, push_idx, "next capture armed at the swap index");
      expect_reg(R_LAST_SWAP_LO, push_idx[31:0], "LAST_SWAP_LO");
      expect_reg(R_LAST_SWAP_HI, push_idx[63:32], "LAST_SWAP_HI");
      if (block == 0) begin
        logic [31:0] status;
        win_read(R_STATUS, status);
        check_eq(status & ~32'h0002_0000, 32'h0000_0011, "STATUS before any fire");
      end
    end
    expect_reg(R_BLOCKS, 32'd3, "BLOCKS after three blocks");
    wait_state(ST_LMS, "fourth block");
    check(engine_fires >= 2, "engine swaps fired");
    check(status_now()[11], "previous set exists after a fire");
    check(cap_bank_seen == last_push_bank, "the block starts on the new bank");
    abort();
    @(negedge clk);
    check(!adp_busy, "busy after the abort");
    check(flushes == 1, "one eng_flush for the abort");
    check(core_aborts == 1, "arithmetic not aborted");
  endtask

  task automatic test_lock_halt(bit during);
    int halted;
    int writes;
    do_reset();
    halted = ev_count[EV_HALTED];
    open_bounds();
    random_block(1);
    writes = cf_writes[1];
    start_single(in_count + 200);
    if (!during) begin
      wait_state(ST_WRITE, "write-back");
      @(negedge clk);
      force_lock = 2'b10;
    end else begin
      int clocks = 0;
      while (!(eng_cf_we && eng_cf_addr == 6'd5) && clocks < WAIT_LIMIT) begin
        @(negedge clk);
        clocks++;
      end
      force_lock = 2'b10;
    end
    wait_idle("lock halt");
    check(ev_count[EV_HALTED] == halted + 1, "no halt on the lock");
    check(dut.seq_halt_reason == HALT_LOCK, "halt reason is not LOCK");
    check(dut.seq_state == ST_HALTED, "state is not HALTED");
    if (!during) begin
      check(cf_writes[1] == writes && cf_dropped == 0, "writes despite the lock");
    end else begin
      check(cf_writes[1] == writes + 5, "writes before the lock");
      check(cf_dropped == 1, "exactly one write into the locked bank");
    end
    begin
      logic [31:0] status;
      win_read(R_STATUS, status);
      check_eq(status & ~32'h0002_0000, 32'h0000_00EA, "STATUS after a LOCK halt");
    end
    @(negedge clk);
    force_lock = 2'b00;
  endtask

  task automatic test_push_halt();
    do_reset();
    win_wr(R_CAP_LEAD, 32'd64);
    win_wr(R_SWAP_LEAD, 32'd128);
    open_bounds();
    reject_next = 1;
    start_cont();
    wait_idle("push rejection");
    check(dut.seq_state == ST_HALTED && dut.seq_halt_reason == HALT_PUSH, "no PUSH halt");
    check(ev_count[EV_HALTED] == 1 && ev_count[EV_DONE] == 0, "events of a PUSH halt");
    check(ev_count[EV_REJECTED] == 0, "PUSH halt counted as a rejection");
    expect_reg(R_CTRL, 32'h2, "CTRL after a PUSH halt");
    check(!eng_push_req, "request held after the verdict");
    // A halted engine starts again
    start_cont();
    @(negedge clk);
    check(adp_busy && dut.seq_halt_reason == 3'd0, "restart after a halt");
    abort();
  endtask

  // A sync cancels the engine push in check: SYNC rejection and a new push
  // A count-moving sync from the forming of I to the arm pulse: the engine
  // withdraws, flushes and pushes the same swap again, counting nothing.
  // The sync is seen in the request clock plus at. The check starts at 1, the
  // verdict falls at 3, and at 4 is the arm clock after an accepted verdict.
  // Back moves the count backwards, so the withdrawn arm finds its start
  // ahead rather than behind.
  task automatic test_sync_restart(int at, bit back);
    int clocks = 0;
    logic bank;
    do_reset();
    win_wr(R_CAP_LEAD, 32'd64);
    win_wr(R_SWAP_LEAD, 32'd200);
    open_bounds();
    start_cont();
    while (dut.u_seq.form_q != 2'd2 || dut.seq_state != ST_PUSH) begin
      @(negedge clk);
      clocks++;
      if (clocks > WAIT_LIMIT) break;
    end
    repeat (at) @(negedge clk);
    sync_load = back ? in_count - 64'd5000 : in_count + 64'd5000;
    sync_req = 1'b1;
    @(negedge clk);
    bank = eng_push_bank;
    if (at == 4) begin
      check(lms_cap_arm && !eng_push_req, "no arm pulse in the clock of the sync");
      check(verdicts == 1 && last_verdict_ok, "first push not accepted before the sync");
    end else begin
      check(eng_push_req, "no request in the clock of the sync");
    end
    check(in_ev_sync_moved, "sync not seen in the planned clock");
    @(negedge clk);
    check(!eng_push_req && eng_flush && lms_cap_disarm,
          "request not withdrawn and flushed after the sync");
    @(negedge clk);
    check(!cap_armed, "capture left armed after the restart");
    wait_push("repeated push");
    check(!in_sync_busy, "pushed during the sync check");
    @(negedge clk);
    check(pushes == 2, "the swap was not pushed again");
    check(last_push_bank == bank, "the repeated push names another bank");
    check_eq(last_push_idx, push_count_r2 + 200, "repeated push index");
    while (verdicts < ((at == 4) ? 2 : 1)) @(negedge clk);
    idle_clocks(3);
    check(last_verdict_ok, "repeated push not accepted");
    check(ev_count[EV_DONE] == 1, "one DONE for the candidate");
    check(ev_count[EV_REJECTED] == 0, "the restart counted a rejection");
    check(flushes == 1, "one flush for the restart");
    check(in_swq_count == 1, "queue does not hold exactly the repeated swap");
    check_eq(cap_start_seen, last_push_idx, "armed at the new index");
    expect_reg(R_REJ_BASE + 8'd20, 32'd0, "REJ_SYNC");
    expect_reg(R_LAST_SWAP_LO, last_push_idx[31:0], "LAST_SWAP of the repeated push");
    abort();
  endtask

  // A sync drops the queued engine swap: the capture is rejected and the swap pushed again
  task automatic test_sync_capture();
    int rejected;
    logic [63:0] first_idx;
    do_reset();
    win_wr(R_CAP_LEAD, 32'd64);
    win_wr(R_SWAP_LEAD, 32'd600);
    open_bounds();
    start_cont();
    wait_event(EV_DONE, 0, "first push accepted");
    first_idx = last_push_idx;
    idle_clocks(20);
    check(in_swq_count == 1, "engine entry queued");
    rejected = ev_count[EV_REJECTED];
    sync_load = in_count + 64'd50000;
    sync_req = 1'b1;
    wait_event(EV_REJECTED, rejected, "SYNC rejection of the armed capture");
    check(cap_reason == 4'd6 && dut.seq_last_rej == 4'd6, "capture rejection is not SYNC");
    wait_push("push after the sync");
    check(!in_sync_busy, "pushed during the sync check");
    @(negedge clk);
    check(in_swq_count == 0, "old engine entry still queued");
    check(pushes == 2 && last_push_idx != first_idx, "swap not pushed again");
    check_eq(last_push_idx, push_count_r2 + 600, "repeated push index");
    while (verdicts < 2) @(negedge clk);
    idle_clocks(2);
    check(last_verdict_ok, "repeated push not accepted");
    check(ev_count[EV_DONE] == 1, "a second DONE for the same candidate");
    check_eq(cap_start_seen, last_push_idx, "armed at the repeated index");
    check(engine_fires == 0 && !status_now()[11],
          $sformatf("previous set without a fire (%0d fires)", engine_fires));
    abort();
  endtask

  task automatic test_error_halt(string mode);
    int halted;
    logic [63:0] eng_first_idx;
    do_reset();
    win_wr(R_CAP_LEAD, 32'd64);
    win_wr(R_SWAP_LEAD, 32'd128);
    win_wr(R_NORM_BOUND, 32'hFFFF_FFFF);
    win_wr(R_ERR_BOUND, 32'h0019_999A);
    halted = ev_count[EV_HALTED];
    case (mode)
      "single": begin
        blk_errs.push_back(32'h0019_999A);  // equal to the bound passes
        start_single(in_count + 200);
        wait_idle("block at the bound");
        check(ev_count[EV_DONE] == 1 && ev_count[EV_HALTED] == halted, "error at the bound halted");
        blk_errs.push_back(32'h0019_999B);
        start_single(in_count + 200);
        wait_idle("error halt");
        check(pushes == 0, "single block pushed a revert");
      end
      "first": begin
        blk_errs.push_back(32'hFFFF_FFFF);
        start_cont();
        wait_idle("error halt in the first block");
        check(pushes == 0, "revert without a previous set");
      end
      default: begin
        blk_errs.push_back(32'h0000_0001);
        blk_errs.push_back(32'h0100_0000);
        if (mode == "revert_fail") reject_next = 0;
        start_cont();
        wait_event(EV_DONE, 0, "first block");
        eng_first_idx = last_push_idx;
        wait_state(ST_REVERT, "revert");
        if (mode == "revert_fail") reject_next = 1;
        wait_idle("revert halt");
        check(pushes == 2, "no revert push");
        check(last_push_revert, "last push is not a revert");
        check(last_push_bank == !cap_bank_seen[0], "revert names the block bank");
        check(status_now()[11], "previous set flag");
        if (mode == "revert_fail") begin
          check(status_now()[10] && status_now()[9], "REV_FAIL or revert pushed not set");
        end else begin
          check(status_now()[9] && !status_now()[10], "revert pushed flag not set");
          check(in_swq_count == 1, "revert entry not queued");
        end
        expect_reg(R_LAST_SWAP_LO, eng_first_idx[31:0], "LAST_SWAP keeps the engine push");
      end
    endcase
    check(ev_count[EV_HALTED] == halted + 1, "no ADP_HALTED");
    check(dut.seq_state == ST_HALTED && dut.seq_halt_reason == HALT_ERROR, "not halted with ERROR");
    check(cf_writes[0] + cf_writes[1] == ((mode == "single" || mode == "first") ?
                                          ((mode == "single") ? TERMS : 0) : TERMS),
          "writes of an ERROR block");
    check(!eng_push_req, "request left up after the halt");
  endtask

  // Abort with the engine swap queued, or in the clock it fires
  task automatic test_abort_queued(bit at_fire);
    logic [63:0] idx;
    logic bank;
    do_reset();
    win_wr(R_CAP_LEAD, 32'd64);
    win_wr(R_SWAP_LEAD, 32'd2001);
    open_bounds();
    start_cont();
    wait_event(EV_DONE, 0, "push accepted");
    idx = last_push_idx;
    bank = last_push_bank;
    idle_clocks(3);
    check(in_swq_count == 1, "engine entry not queued");
    if (at_fire) begin
      // The write is taken at the edge ending the clock in which it is set up,
      // and its answer falls in the clock whose edge fires the entry.
      while (!(in_count + 2 == idx || in_count + 3 == idx)) @(negedge clk);
      csr_adp_wr    = 1'b1;
      csr_adp_addr  = R_CTRL;
      csr_adp_wdata = 32'h0;
      @(negedge clk);
      csr_adp_wr = 1'b0;
      check(eng_flush && adp_ack, "flush not in the clock of the answer");
      @(negedge clk);
      check(in_ev_fire && in_ev_fire_src == 2'd1, "the swap at the flush edge did not fire");
      check(in_active_bank == bank, "the fired swap did not take effect");
    end else begin
      abort();
      check(eng_flush, "no flush in the clock of the answer");
      @(negedge clk);
      check(engine_fires == 0, "engine entry fired");
    end
    check(in_swq_count == 0, "engine entry survived the flush");
    check(!adp_busy && !cap_armed && !eng_push_req, "engine not at rest after the abort");
    check(dut.seq_state == ST_IDLE, "state after the abort");
    check(!status_now()[11], "previous set raised by a fire after the abort");
    expect_reg(R_CTRL, 32'h0, "CTRL after the abort");
    check(flushes == 1, "flush count");
  endtask

  // Abort while a revert push is in check: the revert is held to its verdict
  task automatic test_abort_revert();
    int halted;
    do_reset();
    win_wr(R_CAP_LEAD, 32'd64);
    win_wr(R_SWAP_LEAD, 32'd128);
    win_wr(R_NORM_BOUND, 32'hFFFF_FFFF);
    win_wr(R_ERR_BOUND, 32'h0010_0000);
    blk_errs.push_back(32'h0000_0001);
    blk_errs.push_back(32'h0100_0000);
    start_cont();
    wait_event(EV_DONE, 0, "first block");
    halted = ev_count[EV_HALTED];
    while (!(eng_push_req && eng_push_revert)) @(negedge clk);
    // A sync restarts the revert check, so the abort lands inside it
    sync_load = in_count + 64'd300;
    sync_req = 1'b1;
    abort();
    check(eng_flush, "no flush for the abort");
    check(eng_push_req && eng_push_revert, "revert request dropped by the abort");
    check(adp_busy, "engine not busy while its revert is in check");
    wait_idle("revert verdict after the abort");
    check(verdicts == 2, "revert verdict count");
    check(last_verdict_ok && status_now()[9], "revert after the abort not accepted");
    check(dut.seq_state == ST_IDLE, "state after the revert verdict");
    check(ev_count[EV_HALTED] == halted, "halt raised after the abort");
    check(!eng_push_req, "request left up");
    check(in_swq_count == 1, "revert entry lost");
    // A start is refused until the revert fires, and the next run owns its own verdicts
    begin
      bit err;
      win_write(R_CTRL, 32'h3, err);
      check(err, "start accepted with the revert queued");
    end
    while (in_swq_count != 0 || in_draining) @(negedge clk);
    blk_errs.push_back(32'h0000_0001);
    halted = ev_count[EV_DONE];
    start_cont();
    wait_event(EV_DONE, halted, "block of the next run");
    check(verdicts == 3 && last_verdict_ok,
          $sformatf("next run's push verdict (%0d verdicts, ok %0d)", verdicts, last_verdict_ok));
    abort();
  endtask

  task automatic test_rejections();
    int rejected;
    do_reset();
    for (int reason = 1; reason <= 12; reason++) begin
      rejected = ev_count[EV_REJECTED];
      if (reason <= 8) cap_outcomes.push_back(reason);
      else if (reason <= 11) aln_outcomes.push_back(reason);
      else whiten_outcomes.push_back(1);
      aln_pwr_val = 32'(reason * 1000);
      aln_lag_val = 10'(reason);
      aln_delay_val = 22'(reason * 7);
      start_single(in_count + 100);
      wait_idle($sformatf("rejection %0d", reason));
      check(ev_count[EV_REJECTED] == rejected + 1, $sformatf("no BLK_REJECTED for %0d", reason));
      check(dut.seq_last_rej == 4'(reason), $sformatf("last rejection for %0d", reason));
      expect_reg(R_REJ_BASE + 8'(4 * (reason - 1)), 32'd1, $sformatf("counter %0d", reason));
      if (reason == 9) begin
        expect_reg(R_PWR, 32'd9000, "PWR of a POWER block");
        expect_reg(R_COARSE_LAG, 32'd0, "COARSE_LAG kept on POWER");
      end
      if (reason == 10) expect_reg(R_COARSE_LAG, 32'd10, "COARSE_LAG of a PEAK block");
      if (reason == 11) expect_reg(R_DELAY, 32'd77, "DELAY of a GAIN block");
    end
    check(ev_count[EV_DONE] == 0 && cf_writes[1] == 0, "a rejected block was written");
    expect_reg(R_CTRL, 32'h0, "ENABLE after a rejection in single mode");
    win_wr(R_REJ_BASE + 8'd4, 32'h1234);
    expect_reg(R_REJ_BASE + 8'd4, 32'd0, "counter cleared by a write");
    expect_reg(R_REJ_BASE + 8'd8, 32'd1, "neighbour counter kept");
    // Continuous: a rejection arms again at the count plus CAP_LEAD
    win_wr(R_CAP_LEAD, 32'd300);
    cap_outcomes.push_back(1);
    start_cont();
    rejected = ev_count[EV_REJECTED];
    wait_event(EV_REJECTED, rejected, "continuous rejection");
    idle_clocks(5);
    check(adp_busy, "continuous run ended on a rejection");
    check(cap_arms == 2 + 12, "capture not armed again");
    check_eq(cap_start_seen, arm_count_r2 + 300, "re-arm index");
    expect_reg(R_REJ_BASE, 32'd2, "TXON counter after two");
    abort();
  endtask

  task automatic test_cap_error();
    do_reset();
    idle_clocks(100);
    start_single(in_count - 10);
    wait_idle("CAP_ERROR");
    check(ev_count[EV_CAP_ERROR] == 1, "no CAP_ERROR");
    check(ev_count[EV_REJECTED] == 0 && ev_count[EV_HALTED] == 0, "other events on CAP_ERROR");
    check(dut.seq_state == ST_IDLE, "state after CAP_ERROR");
    expect_reg(R_CTRL, 32'h0, "ENABLE after CAP_ERROR");
  endtask

  // A setting written while busy applies from the next block
  task automatic test_settings_next_block();
    do_reset();
    win_wr(R_CAP_LEAD, 32'd64);
    win_wr(R_SWAP_LEAD, 32'd128);
    open_bounds();
    win_wr(R_STEP_LO, 32'h0101_0101);
    start_cont();
    wait_state(ST_LMS, "first block");
    win_wr(R_STEP_LO, 32'h0202_0202);
    check(seen_step[19:0] == 20'h0_8421, "first block step");
    wait_event(EV_DONE, 0, "first push");
    wait_state(ST_LMS, "second block");
    check(seen_step[19:0] == 20'h1_0842, "second block step");
    abort();
  endtask

  // Reset in the middle of a run, with an access in the first clock after it
  task automatic test_reset_midrun();
    logic [31:0] data;
    int done;
    do_reset();
    win_wr(R_CAP_LEAD, 32'd64);
    open_bounds();
    start_cont();
    wait_state(ST_WRITE, "write-back");
    idle_clocks(40);
    #2 rst_n = 1'b0;
    #21;
    clear_knobs();
    @(negedge clk);
    check(!adp_busy && !eng_push_req && !eng_cf_we && !eng_cf_rd_req && !adp_ack,
          "outputs in reset");
    rst_n = 1'b1;
    csr_adp_rd   = 1'b1;
    csr_adp_addr = R_STATUS;
    @(negedge clk);
    csr_adp_rd = 1'b0;
    check(adp_ack && adp_rdata == 32'h0, "read in the first clock after reset");
    win_read(R_CTRL, data);
    check_eq(data, 32'h0, "CTRL after reset");
    win_read(R_CAP_LEAD, data);
    check_eq(data, 32'd1024, "CAP_LEAD after reset");
    done = ev_count[EV_DONE];
    start_single(in_count + 100);
    wait_idle("block after reset");
    check(ev_count[EV_DONE] == done + 1, "no block after reset");
  endtask

  // CYCLE WATCHDOG
  // Every test ends a block or leaves the engine idle well within one block's
  // bound, so that many clocks without an engine event mean a hang. The run
  // stops there as a failure rather than waiting for a wall-clock limit.
  string test_name = "";
  int    test_serial = 0;
  int    watched_serial = 0;
  int    quiet_clocks = 0;

  always @(posedge clk) begin
    if (adp_events != 5'd0 || test_serial != watched_serial) quiet_clocks = 0;
    else quiet_clocks++;
    watched_serial = test_serial;
    if (quiet_clocks > BLOCK_CLOCKS) begin
      $display("  FAIL at %0t: watchdog, no engine event in %0d clocks", $time, BLOCK_CLOCKS);
      $display("FAIL %s (watchdog)", test_name);
      $display("%0d passed, %0d failed", total_passed, total_failed + 1);
      $fatal(1, "tmo_lms unit tests stopped by the watchdog");
    end
  end

  // RUNNER
  task automatic run(string name);
    test_errors  = 0;
    reports      = 0;
    test_name    = name;
    test_serial++;
    case (name)
      "reset_values": begin
        do_reset();
        test_reset_values();
      end
      "register_rw": begin
        do_reset();
        test_register_rw();
      end
      "refused_start": test_refused_start();
      "refused_host_swap": begin
        do_reset();
        test_refusals("queue");
      end
      "single_results": test_single_results();
      "writeback_random": test_writeback_random(16);
      "norm_bound": test_norm_bound();
      "cont_flow": test_cont_flow();
      "lock_before": test_lock_halt(1'b0);
      "lock_during": test_lock_halt(1'b1);
      "push_halt": test_push_halt();
      "sync_at_request": test_sync_restart(0, 1'b0);
      "sync_at_accept": test_sync_restart(1, 1'b0);
      "sync_in_check": test_sync_restart(2, 1'b1);
      "sync_at_verdict": test_sync_restart(3, 1'b0);
      "sync_at_arm": test_sync_restart(4, 1'b0);
      "sync_at_arm_back": test_sync_restart(4, 1'b1);
      "sync_capture": test_sync_capture();
      "error_single": test_error_halt("single");
      "error_first": test_error_halt("first");
      "error_revert": test_error_halt("revert");
      "error_revert_fail": test_error_halt("revert_fail");
      "abort_queued": test_abort_queued(1'b0);
      "abort_at_fire": test_abort_queued(1'b1);
      "abort_revert": test_abort_revert();
      "rejections": test_rejections();
      "cap_error": test_cap_error();
      "settings_next_block": test_settings_next_block();
      "reset_midrun": test_reset_midrun();
      default: check(0, $sformatf("unknown test %s", name));
    endcase
    test_errors += model_errors;
    if (test_errors == 0) begin
      total_passed++;
      $display("PASS %s", name);
    end else begin
      total_failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  string names[] = '{
      "reset_values",
      "register_rw",
      "refused_start",
      "refused_host_swap",
      "single_results",
      "writeback_random",
      "norm_bound",
      "cont_flow",
      "lock_before",
      "lock_during",
      "push_halt",
      "sync_at_request",
      "sync_at_accept",
      "sync_in_check",
      "sync_at_verdict",
      "sync_at_arm",
      "sync_at_arm_back",
      "sync_capture",
      "error_single",
      "error_first",
      "error_revert",
      "error_revert_fail",
      "abort_queued",
      "abort_at_fire",
      "abort_revert",
      "rejections",
      "cap_error",
      "settings_next_block",
      "reset_midrun"
  };

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    total_passed = 0;
    total_failed = 0;
    clear_knobs();
    foreach (names[index]) run(names[index]);
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tmo_lms unit tests failed");
    $finish;
  end

endmodule
