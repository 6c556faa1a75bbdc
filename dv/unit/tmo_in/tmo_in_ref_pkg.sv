// Clock-level reference of the ingress unit: sample counter, tx_on, swap queue and bank lock.
package tmo_in_ref_pkg;

  `include "tmo_defs.vh"

  localparam int RING = 1024;  // tx_on samples kept, well past the longest delay
  localparam longint MAX_LEAD = longint'(TMO_MAX_LEAD);

  typedef struct packed {
    logic [1:0]  src;
    logic        bank;
    logic [63:0] idx;
  } swap_t;

  // Inputs of one clock
  typedef struct packed {
    logic        tvalid;
    logic [63:0] tdata;
    logic        sync;
    logic        tx_on;
    logic        tx_en;
    logic        bypass;
    logic [15:0] gain;
    logic [23:0] shift;
    logic [7:0]  txon_dly;
    logic [63:0] sync_load;
    logic        host_req;
    logic        host_bank;
    logic [63:0] host_idx;
    logic        flush_host;
    logic        eng_req;
    logic        eng_bank;
    logic [63:0] eng_idx;
    logic        eng_revert;
    logic        eng_flush;
  } stim_t;

  // d(a, b): a - b modulo 2^64 read as signed
  function automatic longint distance(logic [63:0] a, logic [63:0] b);
    return $signed(a - b);
  endfunction

  // Clock k runs from edge k to edge k+1. eval() takes the state after edge k
  // and the inputs of clock k, and gives the outputs of clock k and the
  // decisions for edge k+1. commit() applies them at edge k+1.
  class in_ref;

    // STATE AFTER EDGE k
    longint unsigned        clock_no;
    bit                     ready;
    logic            [63:0] count;
    bit                     sync_prev;  // sync level at the last edge that could take a beat
    bit                     sync_held;  // sync event waiting for a beat
    logic            [63:0] load_prev;  // SYNC_LOAD in the clock before

    // STAGE 1
    bit                     valid_s1;
    logic            [63:0] data_s1;
    logic            [63:0] idx_s1;
    logic            [ 1:0] bank_s1;
    logic            [ 1:0] byp_s1;
    logic            [ 1:0] txon_s1;
    bit                     txen_s1;
    bit                     gap_s1;
    bit                     sync_s1;  // the beat at edge k moved the count
    logic            [15:0] gain_s1;
    logic            [23:0] shift_s1;

    // TX_ON SAMPLES
    bit                     ring                                                             [RING];
    longint unsigned        samples;

    // BANKS AND EVENTS
    bit                     active;
    int                     drain                                                            [   2];
    bit                     ev_fire;
    bit                     ev_fire_bank;
    logic            [ 1:0] ev_fire_src;
    bit                     ev_late;

    // QUEUE
    swap_t                  q                                                                [   $];

    // ENGINE REQUEST, sampled at edge k and neither answered nor cancelled
    bit                     eng_req_q;

    // PUSH CHECK, accepted at edge chk_start
    bit                     chk_on;
    bit                     chk_host;
    bit                     chk_bank;
    logic            [ 1:0] chk_src;
    logic            [63:0] chk_idx;
    logic            [63:0] chk_count;
    logic            [63:0] chk_tail;
    bit                     chk_had;  // a tail to compare, with no sync check running
    bit                     chk_any;  // queue not empty, for a revert push
    bit                     chk_again;  // a host push restarted once
    bit                     chk_rule_had;  // a sync rule acted during the check
    logic            [63:0] chk_rule_tail;
    longint unsigned        chk_start;

    // SYNC CHECK, started at edge sc_edge
    bit                     sc_on;
    longint unsigned        sc_edge;
    logic            [63:0] sc_load;

    // OUTPUTS OF CLOCK k
    stim_t                  in;
    bit                     e_busy;
    bit                     e_cancel;
    bit                     e_restart;
    bit                     e_abort;
    bit                     e_done;
    bit                     e_host;
    logic            [ 2:0] e_rej;
    bit                     e_pending;
    logic            [ 1:0] e_lock;

    // EVENT TALLIES
    int                     n_fire_lane                                                      [   2];
    int                     n_rej                                                            [   8];
    int                     n_late;
    int                     n_far_drop;  // host entries the rule dropped beyond the limit
    int                     n_moved;
    int                     n_restart;
    int                     n_abort;
    int                     n_cancel;
    int                     n_accept_eng;
    int                     n_revert_moved;
    int                     n_revert_repush;
    int                     n_rule_in_check;
    int                     n_held_level;

    function new();
      reset();
    endfunction

    function void reset();
      clock_no  = 0;
      ready     = 0;
      count     = '0;
      sync_prev = 0;
      sync_held = 0;
      load_prev = '0;
      valid_s1  = 0;
      data_s1   = '0;
      idx_s1    = '0;
      bank_s1   = '0;
      byp_s1    = '0;
      txon_s1   = '0;
      txen_s1   = 0;
      gap_s1    = 0;
      sync_s1   = 0;
      gain_s1   = '0;
      shift_s1  = '0;
      samples   = 0;
      foreach (ring[i]) ring[i] = 0;
      active       = 0;
      drain[0]     = 0;
      drain[1]     = 0;
      ev_fire      = 0;
      ev_fire_bank = 0;
      ev_fire_src  = '0;
      ev_late      = 0;
      q.delete();
      eng_req_q     = 0;
      chk_on        = 0;
      chk_host      = 0;
      chk_bank      = 0;
      chk_src       = '0;
      chk_idx       = '0;
      chk_count     = '0;
      chk_tail      = '0;
      chk_had       = 0;
      chk_any       = 0;
      chk_again     = 0;
      chk_rule_had  = 0;
      chk_rule_tail = '0;
      chk_start     = 0;
      sc_on         = 0;
      sc_edge       = 0;
      sc_load       = '0;
      e_busy        = 0;
      e_cancel      = 0;
      e_restart     = 0;
      e_abort       = 0;
      e_done        = 0;
      e_host        = 0;
      e_rej         = '0;
      e_pending     = 0;
      e_lock        = '0;
    endfunction

    function void clear_tallies();
      n_fire_lane[0] = 0;
      n_fire_lane[1] = 0;
      foreach (n_rej[i]) n_rej[i] = 0;
      n_late          = 0;
      n_far_drop      = 0;
      n_moved         = 0;
      n_restart       = 0;
      n_abort         = 0;
      n_cancel        = 0;
      n_accept_eng    = 0;
      n_revert_moved  = 0;
      n_revert_repush = 0;
      n_rule_in_check = 0;
      n_held_level    = 0;
    endfunction

    function int eng_entries();
      int n = 0;
      foreach (q[i]) if (q[i].src != TMO_SRC_HOST) n++;
      return n;
    endfunction

    // The check starts against the count and the queue after the accept edge.
    // While a sync check runs, those entries are not compared, only the tail
    // that its rule leaves. A revert push takes C + 66 at every start and
    // restart.
    function void snapshot_check(bit pending);
      chk_start    = clock_no;
      chk_count    = count;
      chk_any      = q.size() != 0;
      chk_had      = chk_any && !pending;
      chk_tail     = chk_had ? q[q.size()-1].idx : '0;
      chk_rule_had = 0;
      if (chk_src == TMO_SRC_REVERT) chk_idx = count + 64'(TMO_MIN_LEAD + TMO_MIN_GAP);
    endfunction

    // DECISIONS FOR EDGE k+1
    bit           x_beat;
    bit           x_event;
    bit           x_moved;
    logic  [63:0] x_first;
    bit           x_fire;
    bit           x_lane1;
    swap_t        x_fired;
    bit           x_rule;
    bit           x_late;
    int           x_far_drops;
    bit           x_rev_moved;
    swap_t        x_ruled     [$];  // what the sync rule leaves of the queue
    swap_t        x_left      [$];  // queue after the edge, before a push joins

    function void eval(stim_t s);
      bit apply;
      bit in_window;
      bit drop[$];

      in = s;
      e_restart = 0;
      e_abort = 0;
      e_cancel = 0;
      e_done = 0;
      e_rej = TMO_REJ_NONE;
      e_pending = sc_on && clock_no >= sc_edge && clock_no < sc_edge + TMO_SYNC_CLK;

      // BEAT, SYNC AND FIRING
      x_beat = s.tvalid && ready;
      x_event = s.sync && !sync_prev && ready;
      apply = x_beat && (x_event || sync_held);
      x_moved = apply && (load_prev != count);
      x_first = apply ? load_prev : count;
      x_fire  = x_beat && !x_moved && !e_pending && q.size() != 0 &&
          (q[0].idx == x_first || q[0].idx == x_first + 64'd1);
      x_lane1 = x_fire && (q[0].idx == x_first + 64'd1);
      if (x_fire) x_fired = q[0];

      // SYNC RULE AT EDGE k+1, on the entries held now
      x_rule      = sc_on && (clock_no + 1 == sc_edge + TMO_SYNC_CLK);
      x_late      = 0;
      x_far_drops = 0;
      x_rev_moved = 0;
      drop.delete();
      x_ruled.delete();
      if (x_rule) foreach (q[i]) if (q[i].src == TMO_SRC_REVERT) x_rev_moved = 1;
      foreach (q[i]) begin
        bit d = 0;
        swap_t e = q[i];
        if (x_rule) begin
          longint dl = distance(e.idx, sc_load);
          if (e.src == TMO_SRC_ENGINE) d = 1;
          if (e.src == TMO_SRC_HOST && (dl < TMO_MIN_LEAD || dl > MAX_LEAD ||
                                        (x_rev_moved && dl < TMO_MIN_LEAD + TMO_MIN_GAP)))
            d = 1;
          if (e.src == TMO_SRC_HOST && dl > MAX_LEAD) x_far_drops++;
          if (e.src == TMO_SRC_REVERT) e.idx = sc_load + 64'(TMO_MIN_LEAD);
          if (d) x_late = 1;
          else x_ruled.push_back(e);
        end
        drop.push_back(d);
      end

      // A moving sync at the edge after the accept edge or the one after that
      // restarts a host or revert push and cancels an engine push. A host
      // push restarts once, and a second such sync ends it with SYNC.
      in_window = chk_on && sync_s1 && (clock_no == chk_start + 1 || clock_no == chk_start + 2);
      if (chk_on && chk_src == TMO_SRC_ENGINE && (s.eng_flush || in_window)) e_cancel = 1;
      // A cancel by the sync at edge k frees the bank in clock k; a flush
      // cancels at the edge that samples it.
      e_busy = chk_on && !(in_window && chk_src == TMO_SRC_ENGINE);
      if (in_window && chk_src == TMO_SRC_HOST && chk_again) begin
        e_abort = 1;
      end else if (in_window && chk_src != TMO_SRC_ENGINE) begin
        e_restart = 1;
        if (chk_src == TMO_SRC_HOST) chk_again = 1;
        snapshot_check(1'b1);
      end

      if (e_abort) begin
        e_done = 1;
        e_host = chk_host;
        e_rej  = TMO_REJ_SYNC;
      end

      // VERDICT AT EDGE k+1, with the tail left by a rule at the same edge
      if (chk_on && !e_cancel && !e_abort && clock_no == chk_start + TMO_PUSH_CLK - 1) begin
        bit rule_had = chk_rule_had;
        logic [63:0] rule_tail = chk_rule_tail;
        if (x_rule) begin
          rule_had  = x_ruled.size() != 0;
          rule_tail = rule_had ? x_ruled[x_ruled.size()-1].idx : '0;
        end
        e_done = 1;
        e_host = chk_host;
        if (q.size() == TMO_SWQ_DEPTH) e_rej = TMO_REJ_FULL;
        else if (distance(chk_idx, chk_count) < TMO_MIN_LEAD) e_rej = TMO_REJ_LEAD;
        else if (distance(chk_idx, chk_count) > MAX_LEAD) e_rej = TMO_REJ_FAR;
        else if ((chk_had && distance(
                chk_idx, chk_tail
            ) < TMO_MIN_GAP) || (rule_had && distance(
                chk_idx, rule_tail
            ) < TMO_MIN_GAP) || (chk_any && chk_src == TMO_SRC_REVERT))
          e_rej = TMO_REJ_ORDER;
      end

      // REMOVALS AT EDGE k+1
      x_left.delete();
      foreach (q[i]) begin
        swap_t e = q[i];
        if (x_fire && i == 0) continue;
        if (s.flush_host && e.src == TMO_SRC_HOST) continue;
        if (s.eng_flush && e.src == TMO_SRC_ENGINE) continue;
        if (drop[i]) continue;
        if (x_rule && e.src == TMO_SRC_REVERT) e.idx = sc_load + 64'(TMO_MIN_LEAD);
        x_left.push_back(e);
      end

      // A free checker takes a new push, the host first. The engine's request
      // was accepted at edge k, so it starts now against the count after k if
      // it is still held, and a flush in this clock cancels it at edge k+1.
      if (!chk_on && (s.host_req || (eng_req_q && s.eng_req))) begin
        chk_on   = 1;
        chk_host = s.host_req;
        if (s.host_req) begin
          chk_bank = s.host_bank;
          chk_idx  = s.host_idx;
          chk_src  = TMO_SRC_HOST;
        end else begin
          chk_bank = s.eng_bank;
          chk_idx  = s.eng_idx;
          chk_src  = s.eng_revert ? TMO_SRC_REVERT : TMO_SRC_ENGINE;
          if (s.eng_flush && !s.eng_revert) e_cancel = 1;
        end
        chk_again = 0;
        snapshot_check(e_pending);
        e_busy = 1;
      end

      e_lock = '0;
      e_lock[active] = 1;
      for (int b = 0; b < 2; b++) if (drain[b] > 0) e_lock[b] = 1;
      foreach (q[i]) e_lock[q[i].bank] = 1;
      if (e_busy) e_lock[chk_bank] = 1;
    endfunction

    // EDGE k+1
    function void commit();
      stim_t s = in;

      q = x_left;
      if (x_rev_moved) n_revert_moved++;
      if (e_done && e_rej == TMO_REJ_NONE) begin
        swap_t n;
        n.src  = chk_src;
        n.bank = chk_bank;
        n.idx  = chk_idx;
        if (!chk_host) n_accept_eng++;
        q.push_back(n);
      end
      if (e_done) n_rej[e_rej]++;
      if (e_restart) begin
        n_restart++;
        if (chk_src == TMO_SRC_REVERT) n_revert_repush++;
      end
      if (e_abort) n_abort++;
      if (e_cancel) n_cancel++;
      if (e_done || e_cancel) chk_on = 0;
      // A request that meets an abort in its own clock is not taken.
      eng_req_q = s.eng_req && !(e_done && !e_host) && !e_cancel &&
          !(s.eng_flush && !s.eng_revert);

      // A rule that acts while a check runs gives it a second tail.
      if (x_rule && chk_on) begin
        chk_rule_had  = x_ruled.size() != 0;
        chk_rule_tail = chk_rule_had ? x_ruled[x_ruled.size()-1].idx : '0;
        n_rule_in_check++;
      end

      // COUNTER AND STAGE 1
      if (x_beat) begin
        logic [63:0] n0;
        bit lane0_bank, lane1_bank;
        longint unsigned d = 64'(s.txon_dly);
        count             = x_first + 64'd2;
        lane0_bank        = (x_fire && !x_lane1) ? x_fired.bank : active;
        lane1_bank        = x_fire ? x_fired.bank : active;
        n0                = samples;
        ring[n0%RING]     = s.tx_on;
        ring[(n0+1)%RING] = s.tx_on;
        samples += 2;
        txon_s1[0] = (n0 >= d) ? ring[(n0-d)%RING] : 1'b0;
        txon_s1[1] = (n0 + 1 >= d) ? ring[(n0+1-d)%RING] : 1'b0;
        data_s1    = s.tdata;
        idx_s1     = x_first;
        bank_s1    = {lane1_bank, lane0_bank};
        byp_s1     = {2{s.bypass}};
        txen_s1    = s.tx_en;
        gap_s1     = !valid_s1;
        gain_s1    = s.gain;
        shift_s1   = s.shift;
      end
      valid_s1 = x_beat;
      sync_s1  = x_moved;

      // ACTIVE BANK AND DRAIN
      for (int b = 0; b < 2; b++) if (drain[b] > 0) drain[b]--;
      if (x_fire && x_fired.bank != active) drain[active] = TMO_DRAIN_CLK;
      if (x_fire) active = x_fired.bank;

      // EVENTS
      ev_fire = x_fire;
      if (x_fire) begin
        ev_fire_bank = x_fired.bank;
        ev_fire_src  = x_fired.src;
        n_fire_lane[x_lane1]++;
      end
      ev_late = x_late;
      if (x_late) n_late++;
      n_far_drop += x_far_drops;
      if (x_moved) n_moved++;
      if (s.sync && sync_prev && x_beat) n_held_level++;

      // SYNC CHECK: a moving sync starts one, also at the edge where one acts
      if (x_moved) begin
        sc_on   = 1;
        sc_edge = clock_no + 1;
        sc_load = x_first;
      end else if (x_rule) begin
        sc_on = 0;
      end

      sync_held = !x_beat && (sync_held || x_event);
      sync_prev = s.sync && ready;
      load_prev = s.sync_load;
      ready     = 1;
      clock_no++;
    endfunction

  endclass

endpackage
