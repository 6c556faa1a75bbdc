localparam [11:0] TB_ADP_PEAK_FRAC = TMO_REG_ADP_BASE + 12'h01C;

localparam integer TB_ADP_VSAT = 16;
localparam integer TB_ADP_CSAT = 17;

// Largest and smallest S18 coefficient
localparam integer TB_COEF_MAX = 131071;
localparam integer TB_COEF_MIN = -131072;

// Last sample of a capture block, counted from its start S
localparam integer TB_CAP_LAST = 4095;

// Stimulus of the gain estimate with Q = 2^47
localparam integer TB_Q47_MEAN = 4096;  // mean of the window's real part
localparam integer TB_Q47_EDGE = 12000;  // real part of x(1024) less the mean
localparam integer TB_Q47_OBS = -16384;  // both parts of the observation

// Engine tests whose stimulus is chosen beat by beat. A process sets the
// constant sample of each beat from its offset to the start index, so both
// lanes of a beat carry the same sample.
class tb_test_adp_beats extends tb_test_adp;

  longint unsigned start;
  bit              feeding;

  function new(tb_env env, string name);
    super.new(env, name);
    max_cycles = 2 * TB_BLOCK_CLOCKS;
  endfunction

  // Sum of four uniform draws in [-spread, spread]
  function int spread_sample(int spread);
    int sum;
    sum = 0;
    for (int i = 0; i < 4; i++) sum += rng.range(-spread, spread);
    return sum;
  endfunction

  function bit [31:0] pack(int re, int im);
    return {16'(im), 16'(re)};
  endfunction

  // Sample of the beat whose lane 0 lies offset samples after the start
  virtual function bit [31:0] beat_sample(longint offset);
    return pack(spread_sample(2000), spread_sample(2000));
  endfunction

  // The driver draws the next beat after the tests act, so the sample set
  // here goes to the beat that the running count names
  task feed();
    while (feeding) begin
      env.stream.const_sample = beat_sample(tb_dist(count(), start));
      tick();
    end
  endtask

  task start_feed(longint unsigned idx);
    start = idx;
    env.stream.data_mode = TB_DATA_CONST;
    feeding = 1'b1;
    fork
      feed();
    join_none
  endtask

  // One single block from start to its write-back, with no rejection
  task block_written(string what);
    wait_settled(what);
    feeding = 1'b0;
    expect_reg(TB_ADP_STATUS, 32'hFFF, 32'h0, {what, ": idle and not halted"});
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h1, {what, ": one block written"});
    expect_status(TMO_ST_ADP_DONE, 1'b1, {what, ": ADP_DONE"});
    expect_status(TMO_ST_BLK_REJECTED, 1'b0, {what, ": no rejection"});
    expect_no_rejections(what);
  endtask

  // Results of the block, each compared with the model
  task read_results();
    tb_axil_op op;
    rd(TB_ADP_COARSE_LAG, op);
    rd(TB_ADP_DELAY, op);
    rd(TB_ADP_GINV_RE, op);
    rd(TB_ADP_GINV_IM, op);
    rd(TB_ADP_PWR, op);
    rd(TB_ADP_BLK_ERR, op);
    rd(TB_ADP_COEF_NORM, op);
    read_banks();
  endtask

endclass

// A sync that moves the count on one of the last beats of a single block.
// The SYNC rule covers the beats up to the one that carries S + 4095, so a
// sync there abandons the block, and a sync on any later beat leaves the
// block to run on to its write-back. On a lane-1 start the beat that carries
// S + 4096 also carries S + 4095.
class tb_test_adp_sync_end extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_sync_end");
    max_cycles = 2 * TB_BLOCK_CLOCKS + 40000;
  endfunction

  task run(int lane, int offset, string what);
    longint unsigned idx;
    longint unsigned beat;
    longint unsigned moves;
    int clocks;
    bit rejected;
    tb_axil_op op;

    // the stream has no gaps, so every beat's lane 0 has the parity of the count
    idx = count() + 2000 + lane;
    beat = idx + offset - ((lane + offset) % 2);
    rejected = tb_dist(beat, idx + TB_CAP_LAST) <= 0;
    set_sync_load(count() + 64'd1000000);
    write_reg(TMO_REG_STATUS, 32'hFFFF_FFFF);
    start_single(idx, {what, ": single-block start"});
    moves = env.trk.moves;
    env.stream.sync_at = beat;
    env.stream.sync_at_armed = 1'b1;
    for (clocks = 0; clocks < 8000 && env.stream.sync_at_armed; clocks++) tick();
    tick(2);
    if (env.trk.moves != moves + 1)
      env.sb.intent($sformatf("%s: %0d syncs moved the count, one aimed at the beat of 0x%016h",
                              what, env.trk.moves - moves, beat));
    expect_status(TMO_ST_SYNC_MOVED, 1'b1, {what, ": SYNC_MOVED"});

    if (rejected) begin
      wait_idle(what);
      expect_rejection(TB_REJ_SYNC, what);
      expect_reg(TB_ADP_STATUS, 32'hFFF, 32'h0, {what, ": idle and not halted"});
      expect_status(TMO_ST_ADP_DONE, 1'b0, {what, ": no candidate"});
      expect_banks({what, ": banks unchanged"});
    end else begin
      wait_settled(what);
      expect_reg(TB_ADP_STATUS, 32'hFFF, 32'h0, {what, ": idle and not halted"});
      expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h1, {what, ": one block written"});
      expect_status(TMO_ST_ADP_DONE, 1'b1, {what, ": ADP_DONE"});
      expect_status(TMO_ST_BLK_REJECTED, 1'b0, {what, ": no rejection"});
      expect_no_rejections(what);
      expect_reg(TB_ADP_LAST_START_LO, 32'hFFFF_FFFF, idx[31:0], {what, ": LAST_START"});
      for (bit [11:0] addr = TB_ADP_COARSE_LAG; addr <= TB_ADP_COEF_NORM; addr += 12'h4) begin
        rd(addr, op);
      end
      read_banks();
    end
  endtask

  virtual task body();
    setup_engine();
    fill_shadow();
    tick(200);

    // rejections first, while bank 1 still holds what the test wrote
    run(0, 4094, "lane-0 start, sync on the beat of S + 4094");
    run(0, 4095, "lane-0 start, sync on the beat of S + 4095");
    run(1, 4094, "lane-1 start, sync on the beat of S + 4094");
    run(1, 4095, "lane-1 start, sync on the beat of S + 4095");
    run(1, 4096, "lane-1 start, sync on the beat of S + 4095 and S + 4096");

    // the beat after the last one of the block
    run(0, 4096, "lane-0 start, sync on the beat of S + 4096 and S + 4097");
    run(1, 4097, "lane-1 start, sync on the beat of S + 4097");
  endtask

endclass

// One beat far above the rest of the block saturates the whitened basis in
// the LMS, which sets V_SAT. The other beats are spread around zero with
// about a tenth of full scale, and the observation follows the downlink.
class tb_test_adp_vsat extends tb_test_adp_beats;

  function new(tb_env env);
    super.new(env, "adp_vsat");
  endfunction

  virtual function bit [31:0] beat_sample(longint offset);
    if (offset == 2000) return pack(32767, 0);
    return pack(spread_sample(2000), spread_sample(2000));
  endfunction

  virtual task body();
    setup_engine();
    write_reg(TB_ADP_NORM_BOUND, 32'hFFFF_FFFF);
    tick(200);
    start_feed(count() + 1000);
    start_single(start, "single-block start");
    block_written("block with one beat at full scale");
    expect_reg(TB_ADP_STATUS, 32'h1 << TB_ADP_VSAT, 32'h1 << TB_ADP_VSAT, "V_SAT");
    read_results();
  endtask

endclass

// The engine's own bank holds every coefficient at the S18 limit, with
// signs that alternate by term and part. The leakage of LEAK_SHIFT 31 is
// zero there, so any change that points outward saturates the candidate,
// which sets C_SAT. The change does not depend on the bank, because the
// observation follows the DPD input.
class tb_test_adp_csat extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_csat");
    max_cycles = 2 * TB_BLOCK_CLOCKS;
  endfunction

  virtual task body();
    tb_axil_op op;
    longint unsigned fires;
    setup_engine();
    write_reg(TB_ADP_LMS_CFG, 32'h1F01);
    write_reg(TB_ADP_NORM_BOUND, 32'hFFFF_FFFF);
    for (int term = 0; term < env.terms(); term++) begin
      if (term % 2 == 0) set_coef(1, term, TB_COEF_MAX, TB_COEF_MIN);
      else set_coef(1, term, TB_COEF_MIN, TB_COEF_MAX);
    end
    fires = env.trk.fires;
    push_expect(1'b1, count() + 200, TB_OKAY, "swap to the bank at the limits");
    wait_fires(fires + 1, "swap to the bank at the limits");
    tick(40);
    expect_active(1, "bank 1 active");

    start_single(count() + 400, "single-block start");
    wait_settled("block on the bank at the limits");
    expect_reg(TB_ADP_STATUS, 32'hFFF, 32'h0, "idle and not halted");
    expect_reg(TB_ADP_STATUS, 32'h1 << TB_ADP_CSAT, 32'h1 << TB_ADP_CSAT, "C_SAT");
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h1, "one block written");
    expect_status(TMO_ST_ADP_DONE, 1'b1, "ADP_DONE");
    expect_no_rejections("block on the bank at the limits");
    rd(TB_ADP_BLK_ERR, op);
    rd(TB_ADP_COEF_NORM, op);
    read_banks();
  endtask

endclass

// A gain estimate whose Q is exactly 2^47, the largest value of U48. The
// observation is the constant b = -16384 (1 + j), so every lag correlates
// alike, the coarse lag is -256 and the interpolated observation is 4b. The
// window W holds pairs of beats x and 2 mu - x, so its sum is exactly
// 2048 mu with mu = 4096, and R0 = 4b conj(2^23) = -2^39 (1 + j). With
// k = 16 both parts of Rn are -2^23. The beat that carries S + 3072 is
// smaller than the one at S + 1024, so |R(p - 1)| < |R(p)| = |R(p + 1)|
// and the parabola gives the half sample, whose Farrow taps sum to one.
class tb_test_adp_gain_q47 extends tb_test_adp_beats;

  bit         holding;
  int         pair_re;
  int         pair_im;
  longint     window_power;

  function new(tb_env env);
    super.new(env, "adp_gain_q47");
  endfunction

  // Samples of W come in pairs of beats that sum to 2 mu
  virtual function bit [31:0] beat_sample(longint offset);
    longint beat;
    int re;
    int im;
    if (offset == 3072) return pack(TB_Q47_MEAN - TB_Q47_EDGE, 3000);
    if (offset < 1024 || offset > 3070) return pack(spread_sample(3000), spread_sample(3000));
    beat = (offset - 1024) / 2;
    if (beat % 2 == 0) begin
      pair_re = beat == 0 ? TB_Q47_EDGE : spread_sample(3000);
      pair_im = beat == 0 ? 3000 : spread_sample(3000);
      re = TB_Q47_MEAN + pair_re;
      im = pair_im;
    end else begin
      re = TB_Q47_MEAN - pair_re;
      im = -pair_im;
    end
    window_power += 2 * (longint'(re) * re + longint'(im) * im);
    return pack(re, im);
  endfunction

  // The driver sets the observation just before this, in the same clock
  task hold_observation();
    while (holding) begin
      @(negedge env.vif.clk);
      #(TB_DRIVE_AT + 1);
      env.vif.s_axis_obs_tvalid = 1'b1;
      env.vif.s_axis_obs_tdata = {pack(TB_Q47_OBS, TB_Q47_OBS), pack(TB_Q47_OBS, TB_Q47_OBS)};
    end
  endtask

  virtual task body();
    longint ginv;
    setup_engine();
    env.stream.obs_loop = 1'b0;
    env.stream.obs_pct = 100;
    write_reg(TB_ADP_PEAK_FRAC, 32'd8);
    write_reg(TB_ADP_ERR_BOUND, 32'hFFFF_FFFF);
    write_reg(TB_ADP_NORM_BOUND, 32'hFFFF_FFFF);
    holding = 1'b1;
    fork
      hold_observation();
    join_none
    tick(200);
    start_feed(count() + 1000);
    start_single(start, "single-block start");
    block_written("block with Q = 2^47");
    holding = 1'b0;

    // Ginv_re = -floor(2^23 Px 2^4 / 2^47) and Ginv_im its negative
    ginv = window_power >>> 20;
    $display("%s: window power %0d, expected GINV_RE %0d and GINV_IM %0d", name, window_power,
             -ginv, ginv);
    expect_reg(TB_ADP_COARSE_LAG, 32'hFFFF_FFFF, 32'hFFFF_FF00, "coarse lag -256");
    expect_reg(TB_ADP_DELAY, 32'hFFFF_FFFF, 32'(-256 * 4096 + 2048), "delay -255.5");
    expect_reg(TB_ADP_PWR, 32'hFFFF_FFFF, 32'(window_power >>> 11), "PWR");
    expect_reg(TB_ADP_GINV_RE, 32'h00FF_FFFF, 32'(-ginv), "GINV_RE from Q = 2^47");
    expect_reg(TB_ADP_GINV_IM, 32'h00FF_FFFF, 32'(ginv), "GINV_IM from Q = 2^47");
    read_results();
  endtask

endclass

// NAMED TESTS OF THE SECOND REVIEW SET
function automatic tb_test tb_make_review2_test(string name, tb_env env);
  tb_test_adp_sync_end adp_sync_end;
  tb_test_adp_vsat adp_vsat;
  tb_test_adp_csat adp_csat;
  tb_test_adp_gain_q47 adp_gain_q47;
  case (name)
    "adp_sync_end": begin
      adp_sync_end = new(env);
      return adp_sync_end;
    end
    "adp_vsat": begin
      adp_vsat = new(env);
      return adp_vsat;
    end
    "adp_csat": begin
      adp_csat = new(env);
      return adp_csat;
    end
    "adp_gain_q47": begin
      adp_gain_q47 = new(env);
      return adp_gain_q47;
    end
    default: return null;
  endcase
endfunction
