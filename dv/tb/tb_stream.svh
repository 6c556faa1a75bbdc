// Transmit and observation stream driver with gaps, sync pulses and tx_on patterns.

class tb_stream_driver;

  virtual tb_if vif;
  tb_rng rng;

  // KNOBS
  bit enable = 1'b1;
  int gap_pct = 10;
  int burst_gap_permille = 5;
  int burst_gap_max = 40;
  int data_mode = TB_DATA_MIXED;
  bit [31:0] const_sample;
  int sync_permille = 0;
  int txon_mode = TB_TXON_HIGH;
  int txon_run_max = 200;
  int obs_pct = 90;

  // OBSERVATION LOOP
  // The observation repeats the transmit input, compressed and scaled, at
  // obs_delay beats behind the edge where the output would be seen. It
  // needs a stream without gaps to line up.
  bit obs_loop;
  int obs_delay = 3;
  int obs_comp_shift = 33;
  bit [63:0] obs_hist[$];

  // ONE-SHOT REQUESTS
  bit sync_next;  // pulse in the next clock, beat or not
  bit sync_gap_next;  // pulse in the next clock, without a beat
  bit sync_beat_next;  // pulse with the next beat
  bit sync_at_armed;  // pulse on the beat whose lane 0 index is sync_at
  longint unsigned sync_at;
  int sync_hold;  // clocks to hold sync high from the next one
  bit last_pulse;

  // STATE
  bit valid;
  bit [63:0] data;
  bit txon_level;
  int txon_left;
  int gap_left;
  longint unsigned beats_offered;

  function new(virtual tb_if vif, tb_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function bit [15:0] corner();
    int choice;
    choice = int'(rng.below(10));
    case (choice)
      0: return 16'h7FFF;
      1: return 16'h8000;
      2: return 16'h8001;
      3: return 16'h0000;
      4: return 16'h0001;
      5: return 16'hFFFF;
      6: return 16'h4000;
      7: return 16'hC000;
      8: return 16'h7FFE;
      default: return rng.chance(50) ? 16'h7FFF : 16'h8000;
    endcase
  endfunction

  // Sum of four uniform draws, close to the amplitude spread of OFDM
  function bit [15:0] gauss();
    int sum;
    sum = 0;
    for (int i = 0; i < 4; i++) sum += rng.range(-12000, 12000);
    if (sum > 32767) sum = 32767;
    if (sum < -32768) sum = -32768;
    return 16'(sum);
  endfunction

  function bit [15:0] component();
    int pick;
    case (data_mode)
      TB_DATA_RANDOM: return 16'(rng.next32());
      TB_DATA_CORNER: return corner();
      TB_DATA_SMALL:  return 16'(rng.range(-600, 600));
      TB_DATA_GAUSS:  return gauss();
      default: begin
        pick = int'(rng.below(100));
        if (pick < 50) return gauss();
        if (pick < 70) return 16'(rng.next32());
        if (pick < 85) return corner();
        return 16'(rng.range(-600, 600));
      end
    endcase
  endfunction

  function bit [31:0] sample ();
    if (data_mode == TB_DATA_CONST) return const_sample;
    return {component(), component()};
  endfunction

  function void next_txon();
    if (txon_mode == TB_TXON_HIGH) begin
      txon_level = 1'b1;
      return;
    end
    if (txon_left > 0) begin
      txon_left--;
      return;
    end
    txon_level = ~txon_level;
    if (txon_mode == TB_TXON_FAST) txon_left = rng.range(0, 3);
    else txon_left = rng.range(0, txon_run_max);
  endfunction

  // A mild compressing amplifier at three quarters of unit gain
  function bit [31:0] amplify(bit [31:0] s);
    longint i;
    longint q;
    longint p;
    i = longint'($signed(s[15:0]));
    q = longint'($signed(s[31:16]));
    p = i * i + q * q;
    i = ((3 * i) >>> 2) - ((i * p) >>> obs_comp_shift);
    q = ((3 * q) >>> 2) - ((q * p) >>> obs_comp_shift);
    return {16'(q), 16'(i)};
  endfunction

  function void drive(bit rst_n, bit taken, bit ready, longint unsigned count, bit held);
    bit [63:0] last_data;
    last_data = data;
    drive_stream(rst_n, taken, ready, count, held);
    if (!rst_n) begin
      obs_hist.delete();
    end else begin
      obs_hist.push_back(taken && obs_loop ? {amplify(last_data[63:32]), amplify(last_data[31:0])} : 64'h0);
      while (obs_hist.size() > 32 + obs_delay) void'(obs_hist.pop_front());
    end
    if (obs_loop && rst_n) begin
      vif.s_axis_obs_tvalid = 1'b1;
      vif.s_axis_obs_tdata  = obs_hist.size() == 32 + obs_delay ? obs_hist[0] : 64'h0;
    end
  endfunction

  // DRIVE
  // count and held describe the running count after the last edge, so that
  // a pulse can be aimed at the beat of a given index.
  function void drive_stream(bit rst_n, bit taken, bit ready, longint unsigned count, bit held);
    bit beat;
    bit pulse;

    vif.s_axis_obs_tvalid = 1'b0;
    vif.s_axis_obs_tdata = {rng.next32(), rng.next32()};
    vif.sync = 1'b0;
    if (!rst_n) begin
      last_pulse = 1'b0;
      valid = 1'b0;
      vif.s_axis_tx_tvalid = 1'b0;
      vif.s_axis_tx_tdata = {rng.next32(), rng.next32()};
      vif.tx_on = 1'b0;
      return;
    end

    // A beat offered while tready was low stays until it is taken
    if (valid && !taken) begin
      last_pulse = 1'b0;
      vif.s_axis_tx_tvalid = 1'b1;
      vif.s_axis_tx_tdata = data;
      vif.tx_on = txon_level;
      return;
    end

    // GAP OR BEAT
    if (!enable) begin
      beat = 1'b0;
    end else if (gap_left > 0) begin
      gap_left--;
      beat = 1'b0;
    end else if (rng.chance_permille(burst_gap_permille)) begin
      gap_left = rng.range(1, burst_gap_max);
      beat = 1'b0;
    end else begin
      beat = !rng.chance(gap_pct);
    end

    // SYNC
    // The block takes a sync on its rising edge, so an aimed pulse waits for
    // a clock after a low one.
    pulse = 1'b0;
    if (ready && !last_pulse) begin
      if (sync_next) begin
        pulse = 1'b1;
        sync_next = 1'b0;
      end
      if (sync_gap_next) begin
        pulse = 1'b1;
        sync_gap_next = 1'b0;
        beat = 1'b0;
      end
      if (sync_beat_next && beat) begin
        pulse = 1'b1;
        sync_beat_next = 1'b0;
      end
      if (sync_at_armed && beat && !held && count == sync_at) begin
        pulse = 1'b1;
        sync_at_armed = 1'b0;
      end
    end
    if (sync_at_armed && tb_dist(count, sync_at) > 0) sync_at_armed = 1'b0;
    if (ready && sync_hold > 0) begin
      pulse = 1'b1;
      sync_hold--;
    end
    if (ready) begin
      if (rng.chance_permille(sync_permille)) pulse = 1'b1;
    end

    valid = beat;
    if (beat) begin
      data = {sample (), sample ()};
      next_txon();
      beats_offered++;
    end
    vif.s_axis_tx_tvalid = beat;
    vif.s_axis_tx_tdata = beat ? data : {rng.next32(), rng.next32()};
    vif.tx_on = beat ? txon_level : rng.chance(50);
    vif.sync = pulse;
    last_pulse = pulse;
    vif.s_axis_obs_tvalid = rng.chance(obs_pct);
  endfunction

endclass
