// Unit testbench of tmo_aln and tmo_div against the C++ reference of the alignment.
`timescale 1ns / 1ps

module tb_tmo_aln;

  import "DPI-C" function void aln_make_block(
    input int  kind,
    input real delay,
    input real gain_db,
    input real phase_deg,
    input real snr_db,
    input real level_dbfs,
    input int  seed
  );
  import "DPI-C" function int aln_ref_word(input int j);
  import "DPI-C" function int aln_obs_word(input int j);
  import "DPI-C" function int aln_exp_ref();
  import "DPI-C" function int aln_exp_obs();
  import "DPI-C" function real aln_true_delay();
  import "DPI-C" function void aln_run_model(
    input int floor_value,
    input int peak_frac,
    input int refine
  );
  import "DPI-C" function int aln_res_reason();
  import "DPI-C" function int aln_res_pwr();
  import "DPI-C" function int aln_res_lag();
  import "DPI-C" function int aln_res_delay();
  import "DPI-C" function int aln_res_ginv_re();
  import "DPI-C" function int aln_res_ginv_im();
  import "DPI-C" function longint aln_res_px();
  import "DPI-C" function longint aln_res_peak();
  import "DPI-C" function longint aln_res_px8();
  import "DPI-C" function longint aln_res_py8();
  import "DPI-C" function int aln_res_peak_limit();
  import "DPI-C" function int aln_res_x(input int n);
  import "DPI-C" function longint aln_res_e0(input int n);
  import "DPI-C" function void aln_print_model();

  localparam int KIND_TONES = 0;
  localparam int KIND_ZERO = 1;
  localparam int KIND_UNRELATED = 2;
  localparam int KIND_CLIPPED = 3;
  localparam int FLOOR_RESET = 10737;
  localparam int PEAK_RESET = 64;
  localparam int ALIGN_LIMIT = 120000;
  localparam int STREAM_FIRST = 508;
  localparam int STREAM_LAST = 3583;
  localparam int REPORT_LIMIT = 20;
  `include "tmo_adp_defs.vh"

  localparam int DIV_CLK = TMO_ADP_DIV_CLK;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // TALLY
  int passed = 0;
  int failed = 0;
  int reports = 0;
  int seed = 1;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < REPORT_LIMIT) begin
        $display("FAIL %s", what);
        reports++;
      end
    end
  endfunction

  // CAPTURE RAM MODEL
  // Read data follows the read by one clock and is junk after an idle clock.
  logic [31:0] ref_mem[4096];
  logic [31:0] obs_mem[4096];
  logic [31:0] cap_ref_data;
  logic [31:0] cap_obs_data;

  // DUT PORTS
  logic lms_aln_start = 1'b0;
  logic lms_aln_abort = 1'b0;
  logic [31:0] lms_power_floor = FLOOR_RESET;
  logic [7:0] lms_peak_frac = PEAK_RESET;
  logic [1:0] lms_refine = 2'd3;
  logic [3:0] cap_ref_exp = 4'd0;
  logic [3:0] cap_obs_exp = 4'd0;
  logic lms_str_start = 1'b0;
  logic lms_str_ready = 1'b0;
  wire aln_ref_rd;
  wire [11:0] aln_ref_addr;
  wire aln_obs_rd;
  wire [11:0] aln_obs_addr;
  wire aln_div_start;
  wire [95:0] aln_div_num;
  wire [47:0] aln_div_den;
  wire div_busy;
  wire div_done;
  wire [47:0] div_quo;
  wire div_sat;
  wire aln_done;
  wire aln_reject;
  wire [3:0] aln_reason;
  wire [9:0] aln_lag;
  wire [21:0] aln_delay;
  wire [23:0] aln_ginv_re;
  wire [23:0] aln_ginv_im;
  wire [31:0] aln_pwr;
  wire aln_str_valid;
  wire [31:0] aln_str_x;
  wire [39:0] aln_str_e0;
  wire aln_str_last;

  always @(posedge clk) begin
    cap_ref_data <= aln_ref_rd ? ref_mem[aln_ref_addr] : $urandom();
    cap_obs_data <= aln_obs_rd ? obs_mem[aln_obs_addr] : $urandom();
  end

  tmo_aln dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lms_aln_start  (lms_aln_start),
      .lms_aln_abort  (lms_aln_abort),
      .lms_power_floor(lms_power_floor),
      .lms_peak_frac  (lms_peak_frac),
      .lms_refine     (lms_refine),
      .cap_ref_exp    (cap_ref_exp),
      .cap_obs_exp    (cap_obs_exp),
      .aln_ref_rd     (aln_ref_rd),
      .aln_ref_addr   (aln_ref_addr),
      .cap_ref_data   (cap_ref_data),
      .aln_obs_rd     (aln_obs_rd),
      .aln_obs_addr   (aln_obs_addr),
      .cap_obs_data   (cap_obs_data),
      .aln_div_start  (aln_div_start),
      .aln_div_num    (aln_div_num),
      .aln_div_den    (aln_div_den),
      .div_done       (div_done),
      .div_quo        (div_quo),
      .div_sat        (div_sat),
      .aln_done       (aln_done),
      .aln_reject     (aln_reject),
      .aln_reason     (aln_reason),
      .aln_lag        (aln_lag),
      .aln_delay      (aln_delay),
      .aln_ginv_re    (aln_ginv_re),
      .aln_ginv_im    (aln_ginv_im),
      .aln_pwr        (aln_pwr),
      .lms_str_start  (lms_str_start),
      .lms_str_ready  (lms_str_ready),
      .aln_str_valid  (aln_str_valid),
      .aln_str_x      (aln_str_x),
      .aln_str_e0     (aln_str_e0),
      .aln_str_last   (aln_str_last)
  );

  // The divider serves the alignment, or the testbench in the divider tests.
  logic div_own = 1'b0;
  logic tb_div_start = 1'b0;
  logic [95:0] tb_div_num = '0;
  logic [47:0] tb_div_den = '0;

  tmo_div u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .div_start(div_own ? tb_div_start : aln_div_start),
      .div_num  (div_own ? tb_div_num : aln_div_num),
      .div_den  (div_own ? tb_div_den : aln_div_den),
      .div_busy (div_busy),
      .div_done (div_done),
      .div_quo  (div_quo),
      .div_sat  (div_sat)
  );

  // DIVIDER TESTS
  task automatic divide(input logic [95:0] num, input logic [47:0] den, input bit back_to_back);
    logic [95:0] quo_full;
    logic [47:0] quo_exp;
    logic sat_exp;
    int clocks;
    if (den == 0 || num[95:48] >= den) begin
      sat_exp = 1'b1;
      quo_exp = '1;
    end else begin
      quo_full = num / {48'd0, den};
      sat_exp = 1'b0;
      quo_exp = quo_full[47:0];
    end
    tb_div_num = num;
    tb_div_den = den;
    tb_div_start = 1'b1;
    @(negedge clk);
    tb_div_start = 1'b0;
    clocks = 1;
    while (!div_done && clocks < 200) begin
      check(div_busy, "divider busy before its result");
      @(negedge clk);
      clocks++;
    end
    check(clocks == DIV_CLK, $sformatf("divider result after %0d clocks", clocks));
    check(!div_busy, "divider not busy with its result");
    check(div_quo == quo_exp && div_sat == sat_exp,
          $sformatf("divider %h / %h gave %h sat %b, expected %h sat %b", num, den, div_quo, div_sat,
                    quo_exp, sat_exp));
    if (!back_to_back) begin
      @(negedge clk);
      check(div_quo == quo_exp && div_sat == sat_exp, "divider result held");
    end
  endtask

  task automatic divider_tests();
    logic [95:0] num;
    logic [47:0] den;
    int kind;
    div_own = 1'b1;
    @(negedge clk);
    divide(96'd100, 48'd0, 1'b0);
    divide('1, 48'd0, 1'b0);
    divide(96'd0, 48'd0, 1'b0);
    divide(96'd0, 48'd7, 1'b0);
    divide({48'd5, 48'd0}, 48'd5, 1'b0);
    divide({48'd4, 48'hFFFF_FFFF_FFFF}, 48'd5, 1'b0);
    divide({48'hFFFF_FFFF_FFFE, 48'hFFFF_FFFF_FFFF}, '1, 1'b1);
    divide('1, '1, 1'b0);
    divide(96'd1 << 58, 48'd2, 1'b0);
    divide(96'd1 << 58, 48'd3, 1'b0);
    for (int trial = 0; trial < 400; trial++) begin
      kind = $urandom_range(0, 4);
      num = {$urandom(), $urandom(), $urandom()};
      den = {$urandom(), $urandom()};
      case (kind)
        0: num = num >> $urandom_range(0, 95);
        1: den = den >> $urandom_range(0, 47);
        2: begin
          den = den | 48'h8000_0000_0000;
          num[95:48] = den - 48'd1 - 48'($urandom_range(0, 3));
        end
        3: num[95:48] = den;
        default: begin
          num = num >> $urandom_range(30, 60);
          den = den >> $urandom_range(0, 30);
        end
      endcase
      divide(num, den, trial % 3 == 0);
    end
    @(negedge clk);
    div_own = 1'b0;
  endtask

  // BLOCK AND SETTINGS
  task automatic load_block(input int kind, input real delay, input real gain_db, input real phase_deg,
                            input real snr_db, input real level_dbfs, input int block_seed);
    aln_make_block(kind, delay, gain_db, phase_deg, snr_db, level_dbfs, block_seed);
    for (int j = 0; j < 4096; j++) begin
      ref_mem[j] = aln_ref_word(j);
      obs_mem[j] = aln_obs_word(j);
    end
    cap_ref_exp = 4'(aln_exp_ref());
    cap_obs_exp = 4'(aln_exp_obs());
  endtask

  task automatic pulse_start();
    lms_aln_start = 1'b1;
    @(negedge clk);
    lms_aln_start = 1'b0;
  endtask

  task automatic pulse_abort();
    lms_aln_abort = 1'b1;
    @(negedge clk);
    lms_aln_abort = 1'b0;
  endtask

  // RESULTS
  real worst_error = 0.0;
  int delay_cases = 0;
  int align_clocks[$];

  bit timeline_shown = 1'b0;

  // Waits for the verdict and compares it. Returns 1 when the block aligned.
  // The first full alignment also prints the clock at which each state starts.
  task automatic run_align(input string name, output bit aligned);
    int clocks;
    int reason_exp;
    real error;
    logic [3:0] last_state;
    string timeline;
    clocks = 0;
    aligned = 1'b0;
    timeline = "";
    pulse_start();
    last_state = dut.state;
    while (!aln_done && !aln_reject && clocks < ALIGN_LIMIT) begin
      @(negedge clk);
      clocks++;
      if (dut.state != last_state) begin
        timeline = {timeline, $sformatf(" %0d@%0d", dut.state, clocks)};
        last_state = dut.state;
      end
    end
    if (aln_done && !timeline_shown && lms_refine == 2'd3) begin
      $display("state timeline (state@clock, 1 coarse 2 taps 3 pass 4 peak 5 parabola 6 gain 7 ready):%s",
               timeline);
      timeline_shown = 1'b1;
    end
    reason_exp = aln_res_reason();
    check(aln_done || aln_reject, {name, ": no verdict"});
    if (!aln_done && !aln_reject) return;
    check(aln_done == (reason_exp == 0), $sformatf("%s: done %b, model reason %0d", name, aln_done,
                                                   reason_exp));
    if (aln_reject) begin
      check(int'(aln_reason) == reason_exp, $sformatf("%s: reason %0d, model %0d", name, aln_reason,
                                                      reason_exp));
    end
    check(aln_pwr == aln_res_pwr(), $sformatf("%s: PWR %0d, model %0d", name, aln_pwr, aln_res_pwr()));
    check(dut.u_coarse.coarse_px == 43'(aln_res_px()), $sformatf("%s: Px %0d, model %0d", name,
                                                             dut.u_coarse.coarse_px, aln_res_px()));
    if (reason_exp == 0 || reason_exp > 9) begin
      check($signed(aln_lag) == aln_res_lag(), $sformatf("%s: lag %0d, model %0d", name,
                                                         $signed(aln_lag), aln_res_lag()));
      // inputs of the peak test, read inside the unit
      check(dut.u_coarse.coarse_peak == 57'(aln_res_peak()), $sformatf(
            "%s: M(p) %0d, model %0d", name, dut.u_coarse.coarse_peak, aln_res_peak()));
      check(dut.u_pow8.pow8_px == 27'(aln_res_px8()) && dut.u_pow8.pow8_py == 27'(aln_res_py8()),
            $sformatf("%s: Px8 Py8 %0d %0d, model %0d %0d", name, dut.u_pow8.pow8_px,
                      dut.u_pow8.pow8_py, aln_res_px8(), aln_res_py8()));
    end
    if (reason_exp == 0) begin
      check($signed(aln_delay) == aln_res_delay(), $sformatf("%s: delay %0d, model %0d", name,
                                                             $signed(aln_delay), aln_res_delay()));
      check($signed(aln_ginv_re) == aln_res_ginv_re() && $signed(aln_ginv_im) == aln_res_ginv_im(),
            $sformatf("%s: Ginv %0d %0d, model %0d %0d", name, $signed(aln_ginv_re),
                      $signed(aln_ginv_im), aln_res_ginv_re(), aln_res_ginv_im()));
      aligned = 1'b1;
      align_clocks.push_back(clocks);
    end
    if (failed != 0 && reports < REPORT_LIMIT) aln_print_model();
    error = $itor($signed(aln_delay)) / 4096.0 - aln_true_delay();
    $display("%s: reason %0d lag %0d delay %0.5f (true %0.3f, error %0.5f) Ginv %0d %0d PWR %0d, %0d clocks",
             name, aln_done ? 0 : aln_reason, $signed(aln_lag), $itor($signed(aln_delay)) / 4096.0,
             aln_true_delay(), aln_done ? error : 0.0, $signed(aln_ginv_re), $signed(aln_ginv_im),
             aln_pwr, clocks);
  endtask

  // One pass of the error stream, with tmo_lms taking a sample with the given chance in percent.
  task automatic run_stream(input string name, input int ready_pct);
    int n;
    int clocks;
    bit ok_x;
    bit ok_e0;
    bit ok_last;
    logic [39:0] e0_exp;
    n = STREAM_FIRST;
    clocks = 0;
    ok_x = 1'b1;
    ok_e0 = 1'b1;
    ok_last = 1'b1;
    lms_str_start = 1'b1;
    @(negedge clk);
    lms_str_start = 1'b0;
    while (n <= STREAM_LAST && clocks < 40000) begin
      lms_str_ready = ($urandom_range(1, 100) <= ready_pct);
      if (aln_str_valid && lms_str_ready) begin
        e0_exp = 40'(aln_res_e0(n));
        if (aln_str_x != 32'(aln_res_x(n))) begin
          if (ok_x) $display("FAIL %s: x(%0d) %h, model %h", name, n, aln_str_x, aln_res_x(n));
          ok_x = 1'b0;
        end
        if (aln_str_e0 != e0_exp) begin
          if (ok_e0) $display("FAIL %s: e0(%0d) %h, model %h", name, n, aln_str_e0, e0_exp);
          ok_e0 = 1'b0;
        end
        if (aln_str_last != (n == STREAM_LAST)) ok_last = 1'b0;
        n++;
      end
      @(negedge clk);
      clocks++;
    end
    lms_str_ready = 1'b0;
    check(n == STREAM_LAST + 1, $sformatf("%s: stream ended at sample %0d", name, n));
    check(ok_x, {name, ": stream x"});
    check(ok_e0, {name, ": stream e0"});
    check(ok_last, {name, ": stream last flag"});
    repeat (20) begin
      check(!aln_str_valid, {name, ": sample after the last one"});
      @(negedge clk);
    end
    $display("%s: stream of %0d samples in %0d clocks (ready %0d%%)", name, n - STREAM_FIRST, clocks,
             ready_pct);
  endtask

  task automatic align_case(input string name, input int kind, input real delay, input real gain_db,
                            input real phase_deg, input real snr_db, input real level_dbfs,
                            input int floor_value, input int peak_frac, input int refine,
                            input int streams, input bit delay_target);
    bit aligned;
    load_block(kind, delay, gain_db, phase_deg, snr_db, level_dbfs, seed++);
    lms_power_floor = floor_value;
    lms_peak_frac = 8'(peak_frac);
    lms_refine = 2'(refine);
    aln_run_model(floor_value, peak_frac, refine);
    run_align(name, aligned);
    if (aligned && delay_target) begin
      real error;
      error = $itor($signed(aln_delay)) / 4096.0 - delay;
      if (error < 0.0) error = -error;
      if (error > worst_error) worst_error = error;
      delay_cases++;
      check(error < 1.0 / 32.0, $sformatf("%s: delay error %0.5f sample", name, error));
    end
    for (int s = 0; s < streams && aligned; s++) begin
      run_stream($sformatf("%s/%0d", name, s), (s == 0) ? 100 : (s == 1) ? 40 : 12);
    end
  endtask

  // PEAK TEST BOUNDARY
  // The block passes at its largest PEAK_FRAC and fails one step above it.
  task automatic peak_edge_case(input string name, input real snr_db);
    bit aligned;
    int limit;
    load_block(KIND_TONES, 33.3, -3.0, 70.0, snr_db, -16.0, seed++);
    aln_run_model(FLOOR_RESET, 0, 0);
    limit = aln_res_peak_limit();
    check(limit >= 0 && limit < 255, $sformatf("%s: peak limit %0d out of range", name, limit));
    lms_power_floor = FLOOR_RESET;
    lms_refine = 2'd0;
    lms_peak_frac = 8'(limit);
    aln_run_model(FLOOR_RESET, limit, 0);
    run_align($sformatf("%s, PEAK_FRAC %0d", name, limit), aligned);
    check(aligned, {name, ": rejected at its peak limit"});
    lms_peak_frac = 8'(limit + 1);
    aln_run_model(FLOOR_RESET, limit + 1, 0);
    run_align($sformatf("%s, PEAK_FRAC %0d", name, limit + 1), aligned);
    check(!aligned && aln_reason == 4'd10, {name, ": passed above its peak limit"});
  endtask

  // ABORT
  // Stops an alignment in the given phase and checks that nothing more
  // comes out. The phase is read inside the unit.
  localparam int AT_COARSE = 0;
  localparam int AT_FINE_PASS = 1;
  localparam int AT_PEAK = 2;
  localparam int AT_PARAB_DIV = 3;
  localparam int AT_REFINE_PASS = 4;
  localparam int AT_GAIN_DIV = 5;
  localparam int AT_STREAM = 6;

  function automatic bit in_phase(input int where);
    case (where)
      AT_COARSE: return dut.state == 4'd1;
      AT_FINE_PASS: return dut.state == 4'd3 && dut.phase == 2'd0;
      AT_PEAK: return dut.u_fine.state == 4'd1;
      AT_PARAB_DIV: return dut.u_fine.state == 4'd12;
      AT_REFINE_PASS: return dut.state == 4'd3 && dut.phase == 2'd1;
      AT_GAIN_DIV: return dut.u_gain.state == 4'd8;
      default: return aln_str_valid;
    endcase
  endfunction

  task automatic abort_case(input string name, input int where, input int after);
    bit aligned;
    int clocks;
    load_block(KIND_TONES, 37.25, -3.0, 70.0, 50.0, -16.0, seed++);
    lms_power_floor = FLOOR_RESET;
    lms_peak_frac = PEAK_RESET;
    lms_refine = 2'd3;
    aln_run_model(FLOOR_RESET, PEAK_RESET, 3);
    if (where == AT_STREAM) begin
      run_align({name, " setup"}, aligned);
      lms_str_start = 1'b1;
      @(negedge clk);
      lms_str_start = 1'b0;
      lms_str_ready = 1'b1;
    end else begin
      pulse_start();
    end
    clocks = 0;
    while (!in_phase(where) && clocks < ALIGN_LIMIT) begin
      @(negedge clk);
      clocks++;
    end
    check(in_phase(where), {name, ": phase not reached"});
    repeat (after) @(negedge clk);
    lms_str_ready = 1'b0;
    check(!aln_done && !aln_reject, {name, ": verdict before the abort"});
    pulse_abort();
    repeat (400) begin
      check(!aln_done && !aln_reject && !aln_str_valid && !aln_ref_rd && !aln_obs_rd,
            {name, ": activity after the abort"});
      @(negedge clk);
    end
    $display("%s: aborted %0d clocks into the phase", name, after);
  endtask

  // SEQUENCE
  initial begin
    int clock_sum;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    divider_tests();

    // delays 0 to 255.5 samples, negative lags, gains and phases
    align_case("delay 0", KIND_TONES, 0.0, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3, 2, 1);
    align_case("delay 1.5", KIND_TONES, 1.5, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3, 1, 1);
    align_case("delay 100.25", KIND_TONES, 100.25, 0.0, -120.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3,
               1, 1);
    align_case("delay 255", KIND_TONES, 255.0, -6.0, 10.0, 60.0, -12.0, FLOOR_RESET, PEAK_RESET, 3, 1, 1);
    align_case("delay 255.5", KIND_TONES, 255.5, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3, 3,
               1);
    align_case("delay 17.77", KIND_TONES, 17.77, 2.0, 170.0, 45.0, -20.0, FLOOR_RESET, PEAK_RESET, 3, 0,
               1);
    align_case("delay 200.125", KIND_TONES, 200.125, -10.0, -45.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET,
               3, 0, 1);
    align_case("delay 63.03", KIND_TONES, 63.03, -3.0, 70.0, 300.0, -16.0, FLOOR_RESET, PEAK_RESET, 3, 0,
               1);
    align_case("delay 128.5 clipped", KIND_CLIPPED, 128.5, -1.0, 30.0, 50.0, -14.0, FLOOR_RESET,
               PEAK_RESET, 3, 1, 1);
    align_case("delay -3.25", KIND_TONES, -3.25, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3, 1,
               0);
    align_case("delay -100.75", KIND_TONES, -100.75, 3.0, -90.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3,
               0, 0);
    align_case("delay -255.5", KIND_TONES, -255.5, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3,
               1, 0);
    align_case("delay 256", KIND_TONES, 256.0, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3, 0, 0);

    // refinement passes and a full-scale block whose error stream saturates
    align_case("refine 0", KIND_TONES, 42.4, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 0, 1, 0);
    align_case("refine 1", KIND_TONES, 42.4, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 1, 0, 0);
    align_case("refine 2", KIND_TONES, 99.9, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 2, 0, 0);
    align_case("loud, gain +20 dB", KIND_TONES, 12.6, 20.0, 15.0, 50.0, -4.0, FLOOR_RESET, PEAK_RESET, 3,
               1, 0);
    align_case("quiet observation", KIND_TONES, 77.7, -40.0, 0.0, 30.0, -16.0, FLOOR_RESET, PEAK_RESET,
               3, 1, 0);
    align_case("observation 25 dB down", KIND_TONES, 177.7, -25.0, -30.0, 40.0, -16.0, FLOOR_RESET,
               PEAK_RESET, 3, 1, 1);

    // rejections
    align_case("low power", KIND_TONES, 10.0, -3.0, 70.0, 50.0, -60.0, FLOOR_RESET, PEAK_RESET, 3, 0, 0);
    align_case("all zero", KIND_ZERO, 0.0, 0.0, 0.0, 300.0, -16.0, FLOOR_RESET, PEAK_RESET, 3, 0, 0);
    align_case("all zero, no floor", KIND_ZERO, 0.0, 0.0, 0.0, 300.0, -16.0, 0, PEAK_RESET, 3, 0, 0);
    align_case("weak peak", KIND_UNRELATED, 0.0, -3.0, 0.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3, 0,
               0);
    align_case("weak peak, low fraction", KIND_UNRELATED, 0.0, -3.0, 0.0, 50.0, -16.0, FLOOR_RESET, 1, 1,
               1, 0);
    align_case("gain too small", KIND_TONES, 5.0, -75.0, 0.0, 300.0, -16.0, FLOOR_RESET, 0, 1, 0, 0);

    peak_edge_case("peak edge, SNR 0 dB", 0.0);
    peak_edge_case("peak edge, SNR -6 dB", -6.0);

    // aborts in each phase, each followed by a full alignment
    abort_case("abort in coarse", AT_COARSE, 9000);
    align_case("after abort in coarse", KIND_TONES, 150.3, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET,
               PEAK_RESET, 3, 1, 1);
    abort_case("abort in fine pass", AT_FINE_PASS, 600);
    abort_case("abort in peak test", AT_PEAK, 3);
    abort_case("abort in parabola division", AT_PARAB_DIV, 20);
    align_case("after abort in a division", KIND_TONES, 3.7, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET,
               PEAK_RESET, 3, 0, 1);
    abort_case("abort in refinement pass", AT_REFINE_PASS, 1500);
    abort_case("abort in gain division", AT_GAIN_DIV, 40);
    abort_case("abort in stream", AT_STREAM, 700);
    align_case("after aborts", KIND_TONES, 222.2, -3.0, 70.0, 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3,
               1, 1);

    // a random sweep of delays inside 0 to 255 samples
    for (int trial = 0; trial < 4; trial++) begin
      real d;
      d = $itor($urandom_range(0, 255 * 64)) / 64.0;
      align_case($sformatf("random delay %0.3f", d), KIND_TONES, d, -3.0, $itor($urandom_range(0, 359)),
                 50.0, -16.0, FLOOR_RESET, PEAK_RESET, 3, 0, 1);
    end

    clock_sum = 0;
    foreach (align_clocks[k]) clock_sum += align_clocks[k];
    $display("delay error over %0d cases within 0 to 255.5 samples: worst %0.5f sample (target 0.03125)",
             delay_cases, worst_error);
    if (align_clocks.size() > 0) begin
      $display("clocks per alignment: mean %0d over %0d alignments", clock_sum / align_clocks.size(),
               align_clocks.size());
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tmo_aln unit tests failed");
    $finish;
  end

endmodule
