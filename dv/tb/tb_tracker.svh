// Running count and host swap entries as the stimulus meant them, for aiming and coverage.

// Only the tests read this mirror. It aims syncs and pushes and tells which
// case was reached. Every expected value still comes from the model.
class tb_tracker;

  // COUNTER
  longint unsigned        count;
  bit                     sync_held;
  bit                     sync_prev;
  int                     held_pulses;
  bit              [63:0] load_reg;
  bit              [63:0] load_d1;
  bit              [63:0] load_d2;

  // REGISTER MIRRORS
  bit              [63:0] swap_idx;
  bit              [31:0] ctrl;
  bit              [31:0] gain;
  bit              [31:0] txon_dly;

  // HOST SWAP ENTRIES
  longint unsigned        queue_idx        [$];
  bit                     queue_bank       [$];
  bit                     check_pending;
  longint unsigned        check_end;
  bit              [63:0] check_load;
  bit                     push_in_check;
  longint unsigned        push_cycle;
  bit                     flush_pending;
  longint unsigned        last_move_cycle;
  longint unsigned        now;

  // TOTALS
  longint unsigned        beats;
  longint unsigned        fires;
  longint unsigned        lates;
  longint unsigned        moves;
  longint unsigned        reloads;
  longint unsigned        last_fire_beat;
  int                     last_fire_lane;
  longint unsigned        last_fire_cycle;
  int                     gap_run;

  // EVENTS OF THE LAST EDGE
  bit                     ev_beat;
  longint unsigned        ev_i0;
  bit                     ev_sync;
  bit                     ev_sync_in_gap;
  bit                     ev_moved;
  bit                     ev_multi_pulse;
  bit                     ev_move_in_check;
  bit                     ev_fire;
  int                     ev_fire_lane;
  bit                     ev_fire_next;
  bit                     ev_fire_wrap;
  int                     ev_gap;
  int                     ev_late;
  bit                     ev_flush_entries;

  function new();
    reset();
  endfunction

  function void reset();
    count = 0;
    sync_held = 1'b0;
    sync_prev = 1'b0;
    held_pulses = 0;
    load_reg = 0;
    load_d1 = 0;
    load_d2 = 0;
    swap_idx = 0;
    ctrl = TMO_CTRL_RESET;
    gain = TMO_GAIN_RESET;
    txon_dly = 0;
    queue_idx.delete();
    queue_bank.delete();
    check_pending = 1'b0;
    push_in_check = 1'b0;
    flush_pending = 1'b0;
    gap_run = 0;
    clear_events();
  endfunction

  function void clear_events();
    ev_beat = 1'b0;
    ev_sync = 1'b0;
    ev_sync_in_gap = 1'b0;
    ev_moved = 1'b0;
    ev_multi_pulse = 1'b0;
    ev_move_in_check = 1'b0;
    ev_fire = 1'b0;
    ev_fire_lane = 0;
    ev_fire_next = 1'b0;
    ev_fire_wrap = 1'b0;
    ev_gap = -1;
    ev_late = 0;
    ev_flush_entries = 1'b0;
  endfunction

  function longint unsigned tail();
    return queue_idx[queue_idx.size()-1];
  endfunction

  // BEAT AND SYNC AT ONE EDGE
  // A sync event is a rising edge of sync between two clock edges.
  function void edge_seen(longint unsigned cycle, bit beat, bit sync);
    bit applies;
    bit event_now;
    bit blocked;
    longint unsigned i0;
    clear_events();
    now = cycle;
    event_now = sync && !sync_prev;
    sync_prev = sync;

    // No entry fires from the moving beat to the edge that ends the check,
    // and at that edge the rule acts on the entries held before it.
    blocked = check_pending;
    if (check_pending && cycle >= check_end) begin
      check_pending = 1'b0;
      for (int i = queue_idx.size() - 1; i >= 0; i--) begin
        if (tb_dist(queue_idx[i], check_load) < TMO_MIN_LEAD ||
            tb_dist(queue_idx[i], check_load) > 64'sh4000_0000_0000_0000) begin
          queue_idx.delete(i);
          queue_bank.delete(i);
          ev_late++;
          lates++;
        end
      end
    end

    if (!beat) begin
      if (event_now) begin
        sync_held = 1'b1;
        held_pulses++;
      end
      gap_run++;
      apply_flush();
      return;
    end

    applies = event_now || sync_held;
    i0 = applies ? load_d2 : count;
    ev_beat = 1'b1;
    ev_i0 = i0;
    ev_gap = gap_run;
    gap_run = 0;
    if (applies) begin
      ev_sync = 1'b1;
      ev_sync_in_gap = !event_now;
      ev_multi_pulse = held_pulses + (event_now ? 1 : 0) > 1;
      ev_moved = load_d2 != count;
      if (ev_moved) begin
        moves++;
        last_move_cycle = cycle;
        ev_move_in_check = push_in_check && cycle > push_cycle && cycle < push_cycle + TMO_PUSH_CLK;
        check_pending = 1'b1;
        check_end = cycle + TMO_SYNC_CLK;
        check_load = load_d2;
        blocked = 1'b1;
      end else begin
        reloads++;
      end
    end

    // head fires on lane 0 or lane 1
    if (!blocked && queue_idx.size() > 0) begin
      if (queue_idx[0] == i0 || queue_idx[0] == i0 + 1) begin
        ev_fire = 1'b1;
        ev_fire_lane = (queue_idx[0] == i0) ? 0 : 1;
        ev_fire_next = fires > 0 && last_fire_beat + 1 == beats;
        ev_fire_wrap = i0 == 64'hFFFF_FFFF_FFFF_FFFE || i0 == 0;
        fires++;
        last_fire_beat  = beats;
        last_fire_lane  = ev_fire_lane;
        last_fire_cycle = cycle;
        queue_idx.pop_front();
        queue_bank.pop_front();
      end
    end

    count = i0 + 2;
    sync_held = 1'b0;
    held_pulses = 0;
    beats++;
    apply_flush();
  endfunction

  // A FLUSH takes the host entries one edge after its accept edge, after any
  // firing at that edge
  function void apply_flush();
    if (!flush_pending) return;
    flush_pending = 1'b0;
    ev_flush_entries = queue_idx.size() > 0;
    queue_idx.delete();
    queue_bank.delete();
  endfunction

  // HOST WRITE ACCEPTED AT THE EDGE
  function void write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    case (addr)
      TMO_REG_SYNC_LOAD_LO: load_reg[31:0] = tb_merge(load_reg[31:0], data, strb);
      TMO_REG_SYNC_LOAD_HI: load_reg[63:32] = tb_merge(load_reg[63:32], data, strb);
      TMO_REG_SWAP_IDX_LO: swap_idx[31:0] = tb_merge(swap_idx[31:0], data, strb);
      TMO_REG_SWAP_IDX_HI: swap_idx[63:32] = tb_merge(swap_idx[63:32], data, strb);
      TMO_REG_CTRL: ctrl = tb_merge(ctrl, data, strb) & 32'h3;
      TMO_REG_OUT_GAIN: gain = tb_merge(gain, data, strb) & 32'hFFFF;
      TMO_REG_TXON_DLY: txon_dly = tb_merge(txon_dly, data, strb) & 32'hFF;
      TMO_REG_SWAP_PUSH: begin
        push_in_check = 1'b1;
        push_cycle = now;
      end
      TMO_REG_SWAP_CTRL: begin
        if (data[TMO_SWP_CTRL_FLUSH]) flush_pending = 1'b1;
      end
      default: ;
    endcase
  endfunction

  function void verdict(bit ok, longint unsigned idx, bit bank);
    push_in_check = 1'b0;
    if (ok) begin
      queue_idx.push_back(idx);
      queue_bank.push_back(bank);
    end
  endfunction

  function void end_edge();
    load_d2 = load_d1;
    load_d1 = load_reg;
  endfunction

endclass
