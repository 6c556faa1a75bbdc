// Clock-level reference of the ingress unit: sample counter, tx_on, swap queue and bank lock.
package tmo_in_ref_pkg;

  `include "tmo_defs.vh"

  localparam int RING = 1024;  // tx_on samples kept, well past the longest delay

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

  class in_ref;

    // CLOCK k STATE (after edge k)
    longint unsigned        clock_no;
    bit                     ready;
    logic            [63:0] count;
    bit                     sync_held;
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
    bit                     sync_s1;
    logic            [15:0] gain_s1;
    logic            [23:0] shift_s1;

    // TX_ON SAMPLES
    bit                     ring                                        [RING];
    longint unsigned        samples;

    // BANKS AND EVENTS
    bit                     active;
    int                     drain                                       [   2];
    bit                     ev_fire;
    bit                     ev_fire_bank;
    logic            [ 1:0] ev_fire_src;
    bit                     ev_late;

    // QUEUE
    swap_t                  q                                           [   $];

    // PUSH CHECK
    bit                     chk_on;
    bit                     chk_host;
    bit                     chk_bank;
    logic            [ 1:0] chk_src;
    logic            [63:0] chk_idx;
    logic            [63:0] chk_count;
    logic            [63:0] chk_tail;
    bit                     chk_had;
    longint unsigned        chk_start;

    // SYNC CHECK
    bit                     sc_on;
    longint unsigned        sc_edge;
    logic            [63:0] sc_load;

    // CLOCK k DECISIONS
    stim_t                  in;
    bit                     e_busy;
    bit                     e_cancel;
    bit                     e_restart;
    bit                     e_done;
    bit                     e_host;
    logic            [ 1:0] e_rej;
    bit                     e_pending;
    logic            [ 1:0] e_lock;

    // EVENT TALLIES
    int                     n_fire_lane                                 [   2];
    int                     n_rej                                       [   4];
    int                     n_late;
    int                     n_moved;
    int                     n_restart;
    int                     n_cancel;
    int                     n_accept_eng;
    int                     n_revert_moved;

    function new();
      reset();
    endfunction

    function void reset();
      clock_no  = 0;
      ready     = 0;
      count     = '0;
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
      chk_on    = 0;
      chk_host  = 0;
      chk_bank  = 0;
      chk_src   = '0;
      chk_idx   = '0;
      chk_count = '0;
      chk_tail  = '0;
      chk_had   = 0;
      chk_start = 0;
      sc_on     = 0;
      sc_edge   = 0;
      sc_load   = '0;
      e_busy    = 0;
      e_cancel  = 0;
      e_restart = 0;
      e_done    = 0;
      e_host    = 0;
      e_rej     = '0;
      e_pending = 0;
      e_lock    = '0;
    endfunction

    function void clear_tallies();
      n_fire_lane[0] = 0;
      n_fire_lane[1] = 0;
      foreach (n_rej[i]) n_rej[i] = 0;
      n_late         = 0;
      n_moved        = 0;
      n_restart      = 0;
      n_cancel       = 0;
      n_accept_eng   = 0;
      n_revert_moved = 0;
    endfunction

    function int eng_entries();
      int n = 0;
      foreach (q[i]) if (q[i].src != TMO_SRC_HOST) n++;
      return n;
    endfunction

    function void snapshot_check();
      chk_count = count;
      chk_had   = q.size() != 0;
      chk_tail  = chk_had ? q[q.size()-1].idx : '0;
    endfunction

    // EDGE k+1 DECISIONS, from the state and inputs of clock k
    bit           x_beat;
    bit           x_moved;
    logic  [63:0] x_first;
    bit           x_fire;
    bit           x_lane1;
    swap_t        x_fired;
    bit           x_rule;
    bit           x_late;
    bit           x_rev_moved;
    swap_t        x_left      [$];  // queue after this edge, before a push joins

    // CLOCK k: push check, removals, verdict and lock
    function void eval(stim_t s);
      bit apply;
      bit rev_found;
      int rev_pos;
      bit drop[$];

      in        = s;
      e_restart = 0;
      e_done    = 0;
      e_rej     = TMO_REJ_NONE;

      // A sync that moved the count at edge k restarts a check begun at k-1 or k-2.
      if (chk_on && sync_s1 && (clock_no == chk_start + 1 || clock_no == chk_start + 2)) begin
        e_restart = 1;
        chk_start = clock_no;
        snapshot_check();
      end

      e_busy = chk_on;
      // A flush cancels an engine push in check; a revert push runs on.
      e_cancel = chk_on && chk_src == TMO_SRC_ENGINE && s.eng_flush;
      e_pending = sc_on && clock_no >= sc_edge && clock_no <= sc_edge + TMO_SYNC_CLK - 1;

      // BEAT AND FIRING
      x_beat = s.tvalid && ready;
      apply = x_beat && (s.sync || sync_held);
      x_moved = apply && (load_prev != count);
      x_first = apply ? load_prev : count;
      x_fire  = x_beat && !x_moved && !e_pending && q.size() != 0 &&
          (q[0].idx == x_first || q[0].idx == x_first + 64'd1);
      x_lane1 = x_fire && (q[0].idx == x_first + 64'd1);
      if (x_fire) x_fired = q[0];

      // SYNC RULE
      x_rule    = sc_on && (clock_no + 1 == sc_edge + TMO_SYNC_CLK);
      x_late    = 0;
      rev_found = 0;
      rev_pos   = -1;
      drop.delete();
      foreach (q[i]) begin
        bit d = 0;
        if (x_rule) begin
          if (q[i].src == TMO_SRC_ENGINE) d = 1;
          if (q[i].src == TMO_SRC_REVERT) begin
            if (rev_found) d = 1;
            else begin
              rev_found = 1;
              rev_pos   = i;
            end
          end
        end
        drop.push_back(d);
      end
      if (x_rule) begin
        foreach (q[i]) begin
          if (q[i].src == TMO_SRC_HOST) begin
            longint dl = distance(q[i].idx, sc_load);
            if (dl < TMO_MIN_LEAD || (rev_found && dl < TMO_MIN_LEAD + TMO_MIN_GAP)) drop[i] = 1;
          end
          if (drop[i]) x_late = 1;
        end
      end

      // REMOVALS
      x_left.delete();
      foreach (q[i]) begin
        if (x_fire && i == 0) continue;
        if (s.flush_host && q[i].src == TMO_SRC_HOST) continue;
        if (s.eng_flush && q[i].src == TMO_SRC_ENGINE) continue;
        if (drop[i]) continue;
        if (x_rule && i == rev_pos) continue;
        x_left.push_back(q[i]);
      end
      x_rev_moved = x_rule && rev_found;
      if (x_rev_moved) begin
        swap_t r = q[rev_pos];
        r.idx = sc_load + 64'(TMO_MIN_LEAD);
        x_left.push_front(r);
      end

      // VERDICT
      // ORDER holds against the tail at the start of the check and, so the
      // queue stays in order when a sync rule drops that tail, against every
      // entry that survives the sync rule at this edge. Fires and flushes at
      // this edge do not count.
      if (chk_on && !e_cancel && clock_no == chk_start + 2) begin
        bit behind_left = 0;
        foreach (q[i]) begin
          if (drop[i] || (x_rule && i == rev_pos)) continue;
          if (distance(chk_idx, q[i].idx) < TMO_MIN_GAP) behind_left = 1;
        end
        e_done = 1;
        e_host = chk_host;
        if (q.size() == TMO_SWQ_DEPTH) e_rej = TMO_REJ_FULL;
        else if (distance(chk_idx, chk_count) < TMO_MIN_LEAD) e_rej = TMO_REJ_LEAD;
        else if ((chk_had && distance(chk_idx, chk_tail) < TMO_MIN_GAP) || behind_left)
          e_rej = TMO_REJ_ORDER;
      end

      // The checker is free in the clock after a verdict or a cancel.
      if (!chk_on && (s.host_req || (s.eng_req && !(s.eng_flush && !s.eng_revert)))) begin
        chk_on    = 1;
        chk_host  = s.host_req;
        chk_start = clock_no;
        if (s.host_req) begin
          chk_bank = s.host_bank;
          chk_idx  = s.host_idx;
          chk_src  = TMO_SRC_HOST;
        end else begin
          chk_bank = s.eng_bank;
          chk_idx  = s.eng_idx;
          chk_src  = s.eng_revert ? TMO_SRC_REVERT : TMO_SRC_ENGINE;
        end
        snapshot_check();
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
        // A push that joins at the end of a sync check is ruled on with the queue.
        if (x_rule && chk_src == TMO_SRC_ENGINE) begin
          x_late = 1;
        end else if (x_rule && chk_src == TMO_SRC_REVERT) begin
          if (x_rev_moved) begin
            x_late = 1;
          end else begin
            swap_t kept[$];
            foreach (q[i]) begin
              if (q[i].src == TMO_SRC_HOST && distance(
                      q[i].idx, sc_load
                  ) < TMO_MIN_LEAD + TMO_MIN_GAP)
                x_late = 1;
              else kept.push_back(q[i]);
            end
            n.idx = sc_load + 64'(TMO_MIN_LEAD);
            kept.push_front(n);
            q = kept;
            n_revert_moved++;
          end
        end else begin
          q.push_back(n);
        end
      end

      if (e_done) n_rej[e_rej]++;
      if (e_restart) n_restart++;
      if (e_cancel) n_cancel++;
      if (e_done || e_cancel) chk_on = 0;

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
      if (x_moved) n_moved++;

      // SYNC CHECK
      if (x_moved) begin
        sc_on   = 1;
        sc_edge = clock_no + 1;
        sc_load = x_first;
      end else if (x_rule) begin
        sc_on = 0;
      end

      sync_held = !x_beat && (sync_held || s.sync);
      load_prev = s.sync_load;
      ready     = 1;
      clock_no++;
    endfunction

  endclass

endpackage
