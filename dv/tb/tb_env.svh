// Clock loop of the testbench: drive, sample, model step and compare.

class tb_env;

  virtual tb_if           vif;
  int                     cross_en;
  int                     adp_en;
  int                     model_adp;
  string                  test_name;
  bit              [63:0] seed;

  tb_stream_driver        stream;
  tb_axil_master          host;
  tb_tracker              trk;
  tb_coverage             cov;
  tb_scoreboard           sb;

  longint unsigned        cycle;
  longint unsigned        max_cycles;
  tb_pins_t               pins;
  bit                     pins_valid;
  bit                     finishing;

  // RESET VIEW
  int                     reset_left;
  int                     since_release;
  bit                     ready_seen;
  longint unsigned        ready_cycle;
  longint unsigned        resets;

  // QUIET CLOCKS, for reads of live registers
  longint unsigned        last_beat_cycle;
  longint unsigned        last_write_cycle;

  // ENGINE STEPS handed to the model
  bit                     follow;
  bit                     step_we_prev;
  bit                     step_push_prev;

  // EVENT TRACE from a given clock, for a failing case
  bit                     trace;
  longint unsigned        trace_from;

  function new(virtual tb_if vif, int cross_en, int adp_en);
    this.vif = vif;
    this.cross_en = cross_en;
    this.adp_en = adp_en;
  endfunction

  function int terms();
    return cross_en != 0 ? TMO_TERMS_MAX : TMO_ALIGNED;
  endfunction

  // Holds rst_n low for the given number of clocks from the next drive
  function void request_reset(int clocks);
    reset_left = clocks;
  endfunction

  task main();
    tb_test test;
    tb_rng  rng_stream;
    tb_rng  rng_host;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    model_adp = adp_en;
    if (!$value$plusargs("MODEL_ADP=%d", model_adp)) model_adp = adp_en;
    trace = $value$plusargs("TRACE_FROM=%d", trace_from);

    rng_stream = new(seed ^ 64'h57AE_A000_0000_0001);
    rng_host = new(seed ^ 64'hA71_0000_0000_0002);
    stream = new(vif, rng_stream);
    host = new(vif, rng_host);
    trk = new();
    cov = new();
    sb = new(vif);
    sb.test_name = test_name;

    test = tb_make_test(test_name, this);
    if (test == null) $fatal(1, "unknown test '%s'", test_name);
    max_cycles = test.max_cycles;
    if ($value$plusargs("MAX_CYCLES=%d", max_cycles)) begin
      $display("%s: cycle limit %0d from the command line", test_name, max_cycles);
    end

    tmo_model_init(cross_en, model_adp);
    tmo_model_adp_built(model_adp);
    follow = model_adp != 0 && adp_en != 0;
`ifdef TB_GATE_LEVEL
    // A netlist has no tmo_lms to probe, so the model takes the open engine
    // steps on its own clock counts.
    follow = 1'b0;
`endif
    tmo_model_adp_follow(int'(follow));
    vif.rst_n = 1'b0;
    vif.s_axis_tx_tvalid = 1'b0;
    vif.s_axis_tx_tdata = '0;
    vif.s_axis_obs_tvalid = 1'b0;
    vif.s_axis_obs_tdata = '0;
    vif.sync = 1'b0;
    vif.tx_on = 1'b0;
    vif.s_axil_awvalid = 1'b0;
    vif.s_axil_awaddr = '0;
    vif.s_axil_wvalid = 1'b0;
    vif.s_axil_wdata = '0;
    vif.s_axil_wstrb = '0;
    vif.s_axil_bready = 1'b0;
    vif.s_axil_arvalid = 1'b0;
    vif.s_axil_araddr = '0;
    vif.s_axil_rready = 1'b0;
    reset_left = 4;

    $display("%s: seed %0d, CROSS_EN %0d, ADP_EN %0d, model adaptation %0d", test_name, seed,
             cross_en, adp_en, model_adp);
    fork
      run_engine();
    join_none

    test.wait_ready();
    test.body();

    // let the last beats and responses come out
    stream.enable = 1'b0;
    for (int i = 0; i < TB_AXI_TIMEOUT && !host.idle(); i++) test.tick();
    test.tick(TB_DRAIN_CLOCKS);
    finish();
  endtask

  // CLOCK LOOP
  task run_engine();
    forever begin
      @(negedge vif.clk);
      if (pins_valid) process_edge(pins);
      #(TB_DRIVE_AT);
      drive();
      #(TB_SAMPLE_AT - TB_DRIVE_AT);
      pins = sample_pins();
      pins_valid = 1'b1;
    end
  endtask

  function void drive();
    bit rst_n;
    rst_n = 1'b1;
    if (reset_left > 0) begin
      reset_left--;
      rst_n = 1'b0;
    end
    if (!rst_n && vif.rst_n === 1'b1) begin
      resets++;
      if (trk.beats > 0 && stream.enable) cov.hit("reset.mid_traffic");
      host.abandon(cycle);
    end
    vif.rst_n = rst_n;
    host.drive(rst_n);
    stream.drive(rst_n, pins.tx_valid && pins.tx_ready, pins.tx_ready, trk.count, trk.sync_held);
  endfunction

  function tb_pins_t sample_pins();
    tb_pins_t p;
    logic [6:0] handshake;
    handshake = {
      vif.s_axis_tx_tready,
      vif.s_axis_obs_tready,
      vif.s_axil_awready,
      vif.s_axil_wready,
      vif.s_axil_arready,
      vif.s_axil_bvalid,
      vif.s_axil_rvalid
    };
    if (vif.rst_n === 1'b1 && $isunknown(handshake))
      sb.fail("a ready or response valid is unknown");
    p.rst_n = vif.rst_n;
    p.tx_valid = vif.s_axis_tx_tvalid;
    p.tx_ready = vif.s_axis_tx_tready;
    p.tx_data = vif.s_axis_tx_tdata;
    p.sync = vif.sync;
    p.tx_on = vif.tx_on;
    p.obs_valid = vif.s_axis_obs_tvalid;
    p.obs_ready = vif.s_axis_obs_tready;
    p.obs_data = vif.s_axis_obs_tdata;
    p.awvalid = vif.s_axil_awvalid;
    p.awready = vif.s_axil_awready;
    p.awaddr = vif.s_axil_awaddr;
    p.wvalid = vif.s_axil_wvalid;
    p.wready = vif.s_axil_wready;
    p.wdata = vif.s_axil_wdata;
    p.wstrb = vif.s_axil_wstrb;
    p.bvalid = vif.s_axil_bvalid;
    p.bready = vif.s_axil_bready;
    p.bresp = vif.s_axil_bresp;
    p.arvalid = vif.s_axil_arvalid;
    p.arready = vif.s_axil_arready;
    p.araddr = vif.s_axil_araddr;
    p.rvalid = vif.s_axil_rvalid;
    p.rready = vif.s_axil_rready;
    p.rdata = vif.s_axil_rdata;
    p.rresp = vif.s_axil_rresp;
    p.eng_arm = tb_probe_arm;
    p.eng_we = tb_probe_we;
    p.eng_push = tb_probe_push;
    return p;
  endfunction

  // ONE EDGE
  function void process_edge(tb_pins_t p);
    tb_axil_op write_acc;
    tb_axil_op read_acc;
    tb_axil_op write_end;
    tb_axil_op read_end;
    bit accepted;
    bit in_reset;
    int resp;
    int exact;
    int out_valid;
    longint unsigned out_data;
    bit [31:0] rdata;

    cycle++;
    sb.cycle = cycle;
    if (cycle > max_cycles && !finishing) begin
      sb.fail($sformatf("watchdog: the test ran past %0d clocks", max_cycles));
      finish();
    end

    // reset and ready
    if (!p.rst_n) begin
      since_release = 0;
      ready_seen = 1'b0;
    end else begin
      since_release++;
    end
    if (p.rst_n && !p.tx_ready) begin
      if (ready_seen) sb.fail("s_axis_tx_tready fell outside reset");
      else if (since_release == TB_READY_EDGES + 1)
        sb.fail($sformatf("s_axis_tx_tready still low %0d edges after the release", since_release));
    end
    if (p.tx_ready && !ready_seen) begin
      ready_seen  = 1'b1;
      ready_cycle = cycle;
    end
    if (p.obs_ready != p.tx_ready) sb.fail("s_axis_obs_tready differs from s_axis_tx_tready");
    in_reset = !p.tx_ready;
    accepted = p.tx_valid && p.tx_ready;

    sb.latency_edge(!p.rst_n, accepted, p.tx_data);
    host.observe(p, cycle, write_acc, read_acc, write_end, read_end);

    if (in_reset) begin
      step_we_prev = 1'b0;
      step_push_prev = 1'b0;
      tmo_model_reset();
      trk.reset();
      sb.idle_outputs();
      if (write_acc != null || read_acc != null) sb.fail("AXI transfer accepted in reset");
      sb.irq_edge(1'(tmo_model_irq()));
      return;
    end

    // MODEL STEP, in the order of the model interface
    tmo_model_edge(int'(accepted), p.tx_data, int'(p.sync), int'(p.tx_on),
                   int'(p.obs_valid && p.obs_ready), p.obs_data);
    trk.edge_seen(cycle, accepted, p.sync);
    if (follow) engine_steps(p);
    if (accepted || p.sync) last_beat_cycle = cycle;

    if (p.bvalid && p.bready) begin
      sb.write_end(write_end);
      if (write_end != null && write_end.resp == 2'(TB_SLVERR)) cov.hit("axi.slverr");
    end
    if (p.rvalid && p.rready) begin
      sb.read_end(read_end, read_end != null && settled(read_end.accept_cycle));
    end
    if (p.bvalid && !p.bready) cov.hit("axi.b_backpressure");
    if (p.rvalid && !p.rready) cov.hit("axi.r_backpressure");

    if (write_acc != null) begin
      if (write_acc.addr == TMO_REG_SWAP_PUSH) begin
        write_acc.push = 1'b1;
        write_acc.push_idx = trk.swap_idx;
        write_acc.push_bank = write_acc.data[TMO_SWP_PUSH_BANK];
      end
      write_acc.exp_resp =
          tmo_model_write(32'(write_acc.addr), write_acc.data, 32'(write_acc.strb));
      trk.write(write_acc.addr, write_acc.data, write_acc.strb);
      last_write_cycle = cycle;
    end
    if (read_acc != null) begin
      rdata = tmo_model_read(32'(read_acc.addr), resp, exact);
      read_acc.exp_data = rdata;
      read_acc.exp_resp = resp;
      read_acc.exp_exact = exact != 0;
      cov.read_seen(read_acc.addr, rdata);
    end
    if (write_acc != null && read_acc != null && write_acc.addr == read_acc.addr) begin
      cov.hit("axi.read_write_same_edge");
    end
    if ((write_acc != null || read_acc != null) && cycle == ready_cycle) begin
      cov.hit("axi.first_after_reset");
    end

    if (tmo_model_push_resp(resp) != 0) begin
      if (host.write_resp != null && host.write_resp.exp_resp == TB_VERDICT) begin
        host.write_resp.exp_resp = resp;
        trk.verdict(resp == TB_OKAY, host.write_resp.push_idx, host.write_resp.push_bank);
      end else begin
        sb.fail("the model gave a push verdict with no host push waiting for one");
      end
    end

    trk.end_edge();
    cov.edge_seen(trk);
    if (trace && cycle >= trace_from) trace_edge(p, write_acc, read_acc);

    out_valid = tmo_model_out(out_data);
    sb.out_edge(out_valid, out_data);
    sb.irq_edge(1'(tmo_model_irq()));

    check_timeouts();
  endfunction

  // The engine steps of the clock that this edge ends
  function void engine_steps(tb_pins_t p);
    bit taken[3];
    string names[3];
    if (!tb_probe_bound) begin
      sb.fail("tb_adp_probe is not bound to tmo_lms, so the model cannot follow the engine");
      follow = 1'b0;
      return;
    end
    taken = '{p.eng_arm, p.eng_we && !step_we_prev, p.eng_push && !step_push_prev};
    names = '{"capture arm", "first coefficient write", "push request"};
    step_we_prev = p.eng_we;
    step_push_prev = p.eng_push;
    for (int k = 0; k < 3; k++) begin
      if (taken[k] && tmo_model_adp_step(k) != 0)
        sb.fail($sformatf("the design took the %s where the model does not expect it", names[k]));
    end
  endfunction

  function void trace_edge(tb_pins_t p, tb_axil_op write_acc, tb_axil_op read_acc);
    string line;
    line = "";
    if (trk.ev_beat) line = {line, $sformatf(" beat i0=0x%016h", trk.ev_i0)};
    if (p.sync) line = {line, " sync high"};
    if (trk.ev_sync) line = {line, trk.ev_moved ? " sync moves" : " sync reloads"};
    if (trk.ev_fire) line = {line, $sformatf(" fire lane %0d", trk.ev_fire_lane)};
    if (trk.ev_late > 0) line = {line, $sformatf(" %0d late", trk.ev_late)};
    if (write_acc != null) line = {line, " ", write_acc.describe()};
    if (read_acc != null) line = {line, " ", read_acc.describe()};
    if (line != "") $display("TB_TRACE %0d:%s", cycle, line);
  endfunction

  // No beat or sync for a pipeline length and no write near the read, so a
  // status or counter read cannot change while it is served
  function bit settled(longint unsigned accept_cycle);
    return accept_cycle > last_beat_cycle + TB_DRAIN_CLOCKS && accept_cycle > last_write_cycle + 8;
  endfunction

  function void check_timeouts();
    tb_axil_op stuck;
    stuck = null;
    if (host.write_cur != null && cycle - host.write_cur.post_cycle > TB_AXI_TIMEOUT)
      stuck = host.write_cur;
    if (host.read_cur != null && cycle - host.read_cur.post_cycle > TB_AXI_TIMEOUT)
      stuck = host.read_cur;
    if (host.write_resp != null && cycle - host.write_resp.accept_cycle > TB_AXI_TIMEOUT)
      stuck = host.write_resp;
    if (host.read_resp != null && cycle - host.read_resp.accept_cycle > TB_AXI_TIMEOUT)
      stuck = host.read_resp;
    if (stuck != null) begin
      sb.fail($sformatf("%s hung for %0d clocks", stuck.describe(), TB_AXI_TIMEOUT));
      host.abandon(cycle);
    end
  endfunction

  // END OF TEST
  function int sim_error_count();
`ifdef VERILATOR
    return $c32("Verilated::threadContextp()->errorCount()");
`else
    return 0;
`endif
  endfunction

  function void finish();
    int sim_errors;
    bit passed;
    finishing = 1'b1;
    sim_errors = sim_error_count();
    passed = sb.errors == 0 && sim_errors == 0;
    cov.report();
    $display(
        "TB_SUMMARY test=%s seed=%0d cross=%0d adp=%0d cycles=%0d beats_in=%0d beats_compared=%0d writes=%0d reads=%0d resp_checks=%0d data_checks=%0d settled_checks=%0d irq_checks=%0d swaps=%0d syncs_moved=%0d resets=%0d errors=%0d intent_errors=%0d sim_errors=%0d result=%s",
        test_name, seed, cross_en, adp_en, cycle, trk.beats, sb.beats_compared, host.writes_done,
        host.reads_done, sb.resp_checks, sb.data_checks, sb.settled_checks, sb.irq_checks,
        trk.fires, trk.moves, resets, sb.errors, sb.intent_errors, sim_errors,
        passed ? "PASS" : "FAIL");
    if (!passed) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

endclass
