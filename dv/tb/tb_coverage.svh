// Cover points of the top-level tests, as covergroups and as named hit counts.

covergroup tb_cg_swap with function sample (int lane, bit odd_count, bit next_beat, bit wrap);
  cp_lane: coverpoint lane {bins lane0 = {0}; bins lane1 = {1};}
  cp_odd_count: coverpoint odd_count;
  cp_next_beat: coverpoint next_beat;
  cp_wrap: coverpoint wrap;
  x_lane_count: cross cp_lane, cp_odd_count;
endgroup

covergroup tb_cg_reject with function sample (int reason);
  cp_reason: coverpoint reason {
    bins full = {TMO_REJ_FULL}; bins lead = {TMO_REJ_LEAD}; bins order = {TMO_REJ_ORDER};
  }
endgroup

covergroup tb_cg_sync with function sample (bit moved, bit in_gap, bit multi, bit in_check);
  cp_moved: coverpoint moved;
  cp_in_gap: coverpoint in_gap;
  cp_multi: coverpoint multi;
  cp_in_check: coverpoint in_check;
  x_moved_gap: cross cp_moved, cp_in_gap;
endgroup

covergroup tb_cg_sat with function sample (int point);
  cp_point: coverpoint point {bins bfg = {0}; bins cnv = {1}; bins out = {2};}
endgroup

covergroup tb_cg_beat with function sample (
    bit bypass, bit tx_en, bit gain_high, bit txon_delayed, int gap
);
  cp_bypass: coverpoint bypass;
  cp_tx_en: coverpoint tx_en;
  cp_gain_high: coverpoint gain_high;
  cp_txon_delayed: coverpoint txon_delayed;
  cp_gap: coverpoint gap {
    bins none = {0};
    bins one = {1};
    bins short_gap = {[2 : 3]};
    bins middle_gap = {[4 : 15]};
    bins long_gap = {[16 : $]};
  }
  x_bypass_gap: cross cp_bypass, cp_gap;
endgroup

class tb_coverage;

  int hits[string];
  tb_cg_swap cg_swap;
  tb_cg_reject cg_reject;
  tb_cg_sync cg_sync;
  tb_cg_sat cg_sat;
  tb_cg_beat cg_beat;
  bit last_bypass;

  // Every point the test plan names, so that a missed one is listed
  string points[$] = '{
      "swap.lane0",
      "swap.lane1",
      "swap.odd_count",
      "swap.next_beat",
      "swap.wrap",
      "swap.late_drop",
      "reject.full",
      "reject.lead",
      "reject.order",
      "sync.moved_beat",
      "sync.moved_gap",
      "sync.reload_beat",
      "sync.reload_gap",
      "sync.multi_pulse",
      "sync.move_in_push_check",
      "sat.bfg",
      "sat.cnv",
      "sat.out",
      "mode.bypass",
      "mode.bypass_toggle",
      "mode.tx_en_off",
      "mode.gain_above_one",
      "mode.txon_delayed",
      "gap.none",
      "gap.one",
      "gap.short",
      "gap.medium",
      "gap.long",
      "flush.entries",
      "axi.slverr",
      "axi.b_backpressure",
      "axi.r_backpressure",
      "axi.read_write_same_edge",
      "axi.first_after_reset",
      "reset.mid_traffic"
  };

  function new();
    cg_swap = new();
    cg_reject = new();
    cg_sync = new();
    cg_sat = new();
    cg_beat = new();
  endfunction

  function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function int count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  function void edge_seen(tb_tracker trk);
    bit bypass;
    if (trk.ev_late > 0) hit("swap.late_drop");
    if (trk.ev_flush_entries) hit("flush.entries");
    if (!trk.ev_beat) return;

    bypass = trk.ctrl[TMO_CTRL_BYPASS];
    cg_beat.sample(bypass, trk.ctrl[TMO_CTRL_TX_EN], trk.gain > TMO_GAIN_ONE, trk.txon_dly != 0,
                   trk.ev_gap);
    if (bypass) hit("mode.bypass");
    if (bypass != last_bypass && trk.beats > 1) hit("mode.bypass_toggle");
    last_bypass = bypass;
    if (!trk.ctrl[TMO_CTRL_TX_EN]) hit("mode.tx_en_off");
    if (trk.gain > TMO_GAIN_ONE) hit("mode.gain_above_one");
    if (trk.txon_dly != 0) hit("mode.txon_delayed");
    if (trk.ev_gap == 0) hit("gap.none");
    else if (trk.ev_gap == 1) hit("gap.one");
    else if (trk.ev_gap < 4) hit("gap.short");
    else if (trk.ev_gap < 16) hit("gap.medium");
    else hit("gap.long");

    if (trk.ev_sync) begin
      cg_sync.sample(trk.ev_moved, trk.ev_sync_in_gap, trk.ev_multi_pulse, trk.ev_move_in_check);
      // One literal per name, because Verilator pads the shorter side of a
      // ternary between string literals with spaces
      if (trk.ev_moved && trk.ev_sync_in_gap) hit("sync.moved_gap");
      else if (trk.ev_moved) hit("sync.moved_beat");
      else if (trk.ev_sync_in_gap) hit("sync.reload_gap");
      else hit("sync.reload_beat");
      if (trk.ev_multi_pulse) hit("sync.multi_pulse");
      if (trk.ev_move_in_check) hit("sync.move_in_push_check");
    end

    if (trk.ev_fire) begin
      cg_swap.sample(trk.ev_fire_lane, trk.ev_i0[0], trk.ev_fire_next, trk.ev_fire_wrap);
      hit(trk.ev_fire_lane == 0 ? "swap.lane0" : "swap.lane1");
      if (trk.ev_i0[0]) hit("swap.odd_count");
      if (trk.ev_fire_next) hit("swap.next_beat");
      if (trk.ev_fire_wrap) hit("swap.wrap");
    end
  endfunction

  // Values the model expects for a read, which stay put after the event
  function void read_seen(bit [11:0] addr, bit [31:0] value);
    bit [2:0] reason;
    case (addr)
      TMO_REG_SWAP_STATUS: begin
        reason = value[TMO_SWS_REJ_LSB+:3];
        if (reason == 3'(TMO_REJ_FULL)) hit("reject.full");
        if (reason == 3'(TMO_REJ_LEAD)) hit("reject.lead");
        if (reason == 3'(TMO_REJ_ORDER)) hit("reject.order");
        if (reason != 0) cg_reject.sample(int'(reason));
      end
      TMO_REG_STATUS: begin
        for (int point = 0; point < 3; point++) begin
          if (value[TMO_ST_SAT_BFG+point]) sat_seen(point);
        end
      end
      TMO_REG_SAT_BFG: if (value != 0) sat_seen(0);
      TMO_REG_SAT_CNV: if (value != 0) sat_seen(1);
      TMO_REG_SAT_OUT: if (value != 0) sat_seen(2);
      default: ;
    endcase
  endfunction

  function void sat_seen(int point);
    cg_sat.sample(point);
    case (point)
      0: hit("sat.bfg");
      1: hit("sat.cnv");
      default: hit("sat.out");
    endcase
  endfunction

  function void report();
    int missed;
    missed = 0;
    foreach (points[i]) begin
      if (count(points[i]) == 0) missed++;
    end
    $display("TB_COVER %0d of %0d points hit", points.size() - missed, points.size());
    foreach (points[i]) begin
      $display("TB_COVER %-26s %0d", points[i], count(points[i]));
    end
  endfunction

endclass
