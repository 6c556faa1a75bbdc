// Clock-level reference of the capture, kept in sample indices rather than beats.
package tmo_cap_ref_pkg;

  localparam int BLOCK = 4096;  // samples per stream
  localparam int WORDS = 2048;  // words per RAM
  localparam int OBS_EDGES = 32;  // edges from the start beat to observation sample 0
  localparam int GAIN_TAIL = 32;  // clocks of the OUT_GAIN window after the last beat
  localparam int CODES = 8;

  // Reason codes
  localparam int R_TXON = 1;
  localparam int R_BYPASS = 2;
  localparam int R_BANK = 3;
  localparam int R_TX_GAP = 4;
  localparam int R_OBS_GAP = 5;
  localparam int R_SYNC = 6;
  localparam int R_GAIN_WR = 7;
  localparam int R_SHIFT = 8;

  // Inputs of one clock
  typedef struct packed {
    logic        valid;
    logic [63:0] data;
    logic [63:0] idx;
    logic [1:0]  bank;
    logic [1:0]  byp;
    logic [1:0]  txon;
    logic        txen;
    logic        gap;
    logic        sync;
    logic [23:0] shift;
    logic [63:0] count;
    logic        obs_valid;
    logic [63:0] obs_data;
    logic        gain_wr;
    logic        arm;
    logic [63:0] start;
    logic        disarm;
    logic        ref_rd;
    logic [11:0] ref_addr;
    logic        obs_rd;
    logic [11:0] obs_addr;
  } cap_in_t;

  typedef enum int {
    S_IDLE,
    S_ARMED,
    S_RUN
  } cap_state_t;

  // Reference word: sample, then tx_on, bypass, bank, TX_EN and gap from bit 32
  function automatic logic [38:0] ref_word(logic [31:0] sample, logic txon, logic byp, logic bank,
                                           logic txen, logic gap);
    return {2'b00, gap, txen, bank, byp, txon, sample};
  endfunction

  // max(0, lead - 6) over the one's-complement magnitudes
  function automatic int norm_shift(logic [15:0] magnitudes);
    for (int pos = 15; pos >= 0; pos--) begin
      if (magnitudes[pos]) return (pos > 6) ? pos - 6 : 0;
    end
    return 0;
  endfunction

  function automatic logic [15:0] ones_magnitude(logic [15:0] value);
    return value[15] ? ~value : value;
  endfunction

  class cap_ref;
    // Expected outputs of the current clock
    bit ready;
    bit armed;
    bit running;
    bit done;
    bit reject;
    logic [3:0] reason;
    bit error;
    bit filled;  // a block is captured and not yet re-armed
    bit ref_rd_valid;
    bit obs_rd_valid;
    logic [31:0] ref_rd_data;
    logic [31:0] obs_rd_data;
    bit blk_bank;
    logic [23:0] blk_shift;
    int ref_exp;
    int obs_exp;

    // Run state
    cap_state_t state;
    logic [63:0] s_idx;
    logic [63:0] c_arm;
    bit check;  // the clock after an arm compares S with C
    longint clock_no;
    longint t_start;  // start clock
    bit odd;  // S on lane 1
    longint ref_last_clock;  // stage-1 clock of the beat carrying S + 4095
    longint obs_last_clock;  // clock whose observation beat carries sample 4095
    int ref_count;
    int obs_count;
    logic [38:0] ref_mem[2][WORDS];
    logic [38:0] obs_mem[2][WORDS];

    // Tallies
    int n_done;
    int n_error;
    int n_disarm;
    int n_reject[CODES+1];

    function new();
      reset();
      clock_no = 0;
      clear_tallies();
    endfunction

    function void clear_tallies();
      n_done   = 0;
      n_error  = 0;
      n_disarm = 0;
      foreach (n_reject[code]) n_reject[code] = 0;
    endfunction

    // Reset leaves the RAM contents alone.
    function void reset();
      ready          = 1'b0;
      armed          = 1'b0;
      running        = 1'b0;
      done           = 1'b0;
      reject         = 1'b0;
      reason         = 4'd0;
      error          = 1'b0;
      filled         = 1'b0;
      ref_rd_valid   = 1'b0;
      obs_rd_valid   = 1'b0;
      blk_bank       = 1'b0;
      blk_shift      = '0;
      state          = S_IDLE;
      check          = 1'b0;
      ref_last_clock = -1;
      obs_last_clock = -1;
    endfunction

    function int lowest(bit [CODES:1] seen);
      for (int code = 1; code <= CODES; code++) begin
        if (seen[code]) return code;
      end
      return 0;
    endfunction

    function void finish_block();
      logic [15:0] ref_bits = '0;
      logic [15:0] obs_bits = '0;
      for (int ram = 0; ram < 2; ram++) begin
        for (int word = 0; word < WORDS; word++) begin
          ref_bits |= ones_magnitude(ref_mem[ram][word][15:0]);
          ref_bits |= ones_magnitude(ref_mem[ram][word][31:16]);
          obs_bits |= ones_magnitude(obs_mem[ram][word][15:0]);
          obs_bits |= ones_magnitude(obs_mem[ram][word][31:16]);
        end
      end
      ref_exp = norm_shift(ref_bits);
      obs_exp = norm_shift(obs_bits);
    endfunction

    // One clock: inputs of clock k in, expected outputs of clock k + 1 out.
    function void step(cap_in_t inp);
      bit               was_check = check;
      bit     [CODES:1] seen = '0;
      bit               started = 1'b0;
      bit               live;
      int               ref_j              [$];
      logic   [   38:0] ref_w              [$];
      int               obs_j              [$];
      logic   [   31:0] obs_w              [$];
      longint           ref_last = -1;
      longint           obs_last = -1;
      bit               next_done = 1'b0;
      bit               next_reject = 1'b0;
      bit               next_error = 1'b0;
      int               next_reason = 0;

      // Reads are served outside a capture; only a captured block is defined.
      ref_rd_valid = inp.ref_rd && state != S_RUN && filled;
      obs_rd_valid = inp.obs_rd && state != S_RUN && filled;
      if (ref_rd_valid) ref_rd_data = ref_mem[inp.ref_addr[0]][inp.ref_addr[11:1]][31:0];
      if (obs_rd_valid) obs_rd_data = obs_mem[inp.obs_addr[0]][inp.obs_addr[11:1]][31:0];

      check = 1'b0;
      if (inp.arm) begin
        state          = S_ARMED;
        s_idx          = inp.start;
        c_arm          = inp.count;
        check          = 1'b1;
        filled         = 1'b0;
        ref_last_clock = -1;
        obs_last_clock = -1;
        ref_count      = 0;
        obs_count      = 0;
      end else if (inp.disarm) begin
        if (state != S_IDLE) n_disarm++;
        state = S_IDLE;
      end else if (was_check && $signed(s_idx - c_arm) < 0) begin
        // Behind at arming: nothing else of this clock counts.
        next_error = 1'b1;
        state      = S_IDLE;
        n_error++;
      end else if (state != S_IDLE) begin
        // SYNC: every beat from the arm up to the one carrying S + 4095
        if (inp.valid && inp.sync && ref_last_clock < 0) seen[R_SYNC] = 1'b1;

        if (state == S_ARMED && inp.valid) begin
          if (inp.idx == s_idx) begin
            started = 1'b1;
            odd     = 1'b0;
          end else if (inp.idx + 64'd1 == s_idx) begin
            started = 1'b1;
            odd     = 1'b1;
          end
          if (started) begin
            t_start   = clock_no;
            blk_bank  = inp.bank[odd];
            blk_shift = inp.shift;
          end
        end
        live = started || state == S_RUN;

        if (live && inp.gain_wr) seen[R_GAIN_WR] = 1'b1;

        // Reference: every beat up to the one carrying S + 4095
        if (live && inp.valid && ref_last_clock < 0) begin
          bit in_block = 1'b0;
          for (int lane = 0; lane < 2; lane++) begin
            logic [63:0] j = inp.idx + 64'(lane) - s_idx;
            if (j < 64'(BLOCK)) begin
              in_block = 1'b1;
              if (!inp.txon[lane]) seen[R_TXON] = 1'b1;
              if (inp.byp[lane]) seen[R_BYPASS] = 1'b1;
              if (inp.bank[lane] != blk_bank) seen[R_BANK] = 1'b1;
              ref_j.push_back(int'(j));
              ref_w.push_back(ref_word(
                              inp.data[lane*32+:32],
                              inp.txon[lane],
                              inp.byp[lane],
                              inp.bank[lane],
                              inp.txen,
                              inp.gap
                              ));
              if (j == 64'(BLOCK - 1)) ref_last = clock_no;
            end
          end
          if (in_block) begin
            if (!inp.txen) seen[R_TXON] = 1'b1;
            if (!started && inp.gap) seen[R_TX_GAP] = 1'b1;
            if (!started && inp.shift != blk_shift) seen[R_SHIFT] = 1'b1;
          end
        end

        // Observation: beat b is accepted at edge t + 32 + b, which ends clock t + 31 + b
        if (state == S_RUN && obs_last_clock < 0) begin
          longint beat_no = clock_no + 1 - (t_start + OBS_EDGES);
          if (beat_no >= 0) begin
            if (!inp.obs_valid) begin
              seen[R_OBS_GAP] = 1'b1;
            end else begin
              for (int lane = 0; lane < 2; lane++) begin
                longint j = 2 * beat_no + lane - odd;
                if (j >= 0 && j < BLOCK) begin
                  obs_j.push_back(int'(j));
                  obs_w.push_back(inp.obs_data[lane*32+:32]);
                  if (j == BLOCK - 1) obs_last = clock_no;
                end
              end
            end
          end
        end

        if (seen != 0) begin
          next_reject = 1'b1;
          next_reason = lowest(seen);
          state       = S_IDLE;
          n_reject[next_reason]++;
        end else begin
          foreach (ref_j[i]) ref_mem[ref_j[i]%2][ref_j[i]/2] = ref_w[i];
          foreach (obs_j[i]) obs_mem[obs_j[i]%2][obs_j[i]/2] = {7'd0, obs_w[i]};
          ref_count += ref_j.size();
          obs_count += obs_j.size();
          if (ref_last >= 0) ref_last_clock = ref_last;
          if (obs_last >= 0) obs_last_clock = obs_last;
          if (started) begin
            state = S_RUN;
          end else if (state == S_RUN && ref_last_clock >= 0 && obs_last_clock >= 0 &&
                       clock_no >= obs_last_clock + 1 && clock_no >= ref_last_clock + GAIN_TAIL) begin
            // Done in the clock after the last observation write
            next_done = 1'b1;
            state     = S_IDLE;
            filled    = 1'b1;
            finish_block();
            n_done++;
          end
        end
      end

      clock_no++;
      ready   = 1'b1;
      armed   = state == S_ARMED;
      running = state == S_RUN;
      done    = next_done;
      reject  = next_reject;
      reason  = 4'(next_reason);
      error   = next_error;
    endfunction

  endclass

endpackage
