// Clock-level model of the queue side of tmo_in: count, engine push checks, firing, syncs and locks.
module tb_lms_in (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        eng_push_req,
    input  logic        eng_push_bank,
    input  logic [63:0] eng_push_idx,
    input  logic        eng_push_revert,
    input  logic        eng_flush,
    output logic [63:0] in_count,
    output logic [ 1:0] in_bank_lock,
    output logic        in_draining,
    output logic [ 2:0] in_swq_count,
    output logic        in_push_busy,
    output logic        in_sync_busy,
    output logic        in_ev_fire,
    output logic [ 1:0] in_ev_fire_src,
    output logic        in_ev_sync_moved,
    output logic        in_eng_push_done,
    output logic        in_eng_push_ok,
    output logic        in_active_bank,
    output logic        in_beat
);

  import tb_lms_pkg::*;

  localparam logic [1:0] SRC_HOST = 2'd0;
  localparam logic [1:0] SRC_ENGINE = 2'd1;
  localparam logic [1:0] SRC_REVERT = 2'd2;
  localparam int DRAIN_CLK = 20;

  typedef struct {
    logic        bank;
    logic [63:0] idx;
    logic [1:0]  src;
  } entry_t;

  entry_t queue[$];

  logic [63:0] count;
  logic active;
  int drain;
  logic ev_fire;
  logic [1:0] ev_src;
  logic moved_s1;
  logic sync_c1;
  logic sync_c2;
  logic [63:0] sync_l;

  // Push check, as tmo_swq runs it
  logic chk_c1;
  logic chk_c2;
  logic [1:0] chk_src;
  logic chk_bank;
  logic [63:0] chk_idx;
  logic [63:0] chk_count;
  logic chk_had;
  logic [63:0] chk_tail;
  logic chk_force;  // a rejection asked for by the test
  logic eng_req_q;  // request sampled at the last edge, not yet answered

  // Queue view for the unit, updated with the edge like a register
  int q_size;
  logic [1:0] q_targets;

  function automatic longint distance(logic [63:0] a, logic [63:0] b);
    return longint'(a - b);
  endfunction

  wire chk_running = chk_c1 | chk_c2;
  wire chk_engine = chk_src == SRC_ENGINE;
  wire chk_revert = chk_src == SRC_REVERT;
  // The check starts in the clock after the accept edge, while the request
  // is still held.
  wire start_eng = rst_n & eng_req_q & eng_push_req & ~chk_running;
  wire start_cut = start_eng & eng_flush & ~eng_push_revert;
  wire chk_cancel = (chk_running & chk_engine & (eng_flush | moved_s1)) | start_cut;
  wire chk_restart = chk_running & chk_revert & moved_s1;
  wire verdict = chk_c2 & ~chk_restart & ~chk_cancel;

  logic accept;
  always_comb begin
    accept = 1'b0;
    if (verdict) begin
      accept = 1'b1;
      if (q_size >= 4) accept = 1'b0;
      if (distance(chk_idx, chk_count) < 64) accept = 1'b0;
      if (chk_had && distance(chk_idx, chk_tail) < 2) accept = 1'b0;
      if (chk_had && chk_revert) accept = 1'b0;
      if (chk_force) accept = 1'b0;
    end
  end

  logic [1:0] targets;
  always_comb begin
    targets = q_targets;
    if (start_eng) targets[eng_push_bank] = 1'b1;
    else if (chk_running && !chk_cancel) targets[chk_bank] = 1'b1;
  end

  assign in_count         = count;
  assign in_bank_lock     = (active ? 2'b10 : 2'b01) | ((drain > 0) ? (active ? 2'b01 : 2'b10) : 2'b00) |
      targets | force_lock;
  assign in_draining      = (drain > 0) | force_draining;
  assign in_swq_count     = 3'(q_size);
  assign in_push_busy     = start_eng | (chk_running & ~chk_cancel) | force_push_busy;
  assign in_sync_busy     = moved_s1 | sync_c1 | sync_c2;
  assign in_ev_fire       = ev_fire;
  assign in_ev_fire_src   = ev_src;
  assign in_ev_sync_moved = moved_s1;
  assign in_eng_push_done = verdict;
  assign in_eng_push_ok   = accept;
  assign in_active_bank   = active;
  assign in_beat          = rst_n & ~beats_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue.delete();
      count    <= 64'd0;
      active   <= 1'b0;
      drain    <= 0;
      ev_fire  <= 1'b0;
      ev_src   <= SRC_HOST;
      moved_s1 <= 1'b0;
      sync_c1  <= 1'b0;
      sync_c2  <= 1'b0;
      sync_l   <= 64'd0;
      chk_c1   <= 1'b0;
      chk_c2   <= 1'b0;
      chk_src  <= SRC_HOST;
      chk_force <= 1'b0;
      eng_req_q <= 1'b0;
      q_size    <= 0;
      q_targets <= 2'b00;
    end else begin
      automatic bit beat = ~beats_off;
      automatic bit moving = beat && sync_req && (sync_load != count);
      automatic bit quiet = ~moved_s1 & ~sync_c1 & ~sync_c2;
      automatic logic [63:0] first = moving ? sync_load : count;
      automatic bit fire = beat && !moving && quiet && queue.size() > 0 &&
          (queue[0].idx == first || queue[0].idx == first + 1);
      automatic bit rule = sync_c2 & ~moved_s1;
      automatic entry_t fired;
      automatic entry_t kept[$];
      automatic bit had = queue.size() > 0;
      automatic logic [63:0] tail = had ? queue[$].idx : 64'd0;
      automatic logic [1:0] banks = 2'b00;

      if (beat && sync_req) sync_req = 1'b0;

      // Sync check
      moved_s1 <= moving;
      sync_c1  <= moved_s1;
      sync_c2  <= sync_c1;
      if (moving) sync_l <= sync_load;

      // Count
      if (beat) count <= first + 64'd2;

      // Firing
      ev_fire <= fire;
      if (fire) begin
        fired = queue.pop_front();
        ev_src <= fired.src;
        if (fired.bank != active) drain <= DRAIN_CLK;
        else if (drain > 0) drain <= drain - 1;
        active <= fired.bank;
      end else if (drain > 0) begin
        drain <= drain - 1;
      end

      // Flush and the sync rule act on the entries held before this edge
      foreach (queue[slot]) begin
        automatic bit drop = 1'b0;
        if (eng_flush && queue[slot].src == SRC_ENGINE) drop = 1'b1;
        if (rule && queue[slot].src == SRC_ENGINE) drop = 1'b1;
        if (rule && queue[slot].src == SRC_HOST && distance(queue[slot].idx, sync_l) < 64) drop = 1'b1;
        if (!drop) begin
          if (rule && queue[slot].src == SRC_REVERT) queue[slot].idx = sync_l + 64;
          kept.push_back(queue[slot]);
        end
      end
      queue = kept;

      // Check
      eng_req_q <= eng_push_req & ~verdict & ~chk_cancel & ~(eng_flush & ~eng_push_revert);
      chk_c1 <= (start_eng & ~start_cut) | chk_restart;
      chk_c2 <= chk_c1 & ~chk_restart & ~chk_cancel;
      if (start_eng) begin
        chk_src   <= eng_push_revert ? SRC_REVERT : SRC_ENGINE;
        chk_bank  <= eng_push_bank;
        chk_idx   <= eng_push_revert ? count + 64'd66 : eng_push_idx;
        chk_count <= count;
        chk_had   <= had;
        chk_tail  <= tail;
        chk_force <= reject_next > 0;
        if (reject_next > 0) reject_next--;
      end else if (chk_restart) begin
        chk_idx   <= count + 64'd66;
        chk_count <= count;
      end
      if (accept) queue.push_back('{bank: chk_bank, idx: chk_idx, src: chk_src});

      // Host entries put in by a test
      if (host_req) begin
        host_req = 1'b0;
        queue.push_back('{bank: host_bank, idx: host_idx, src: SRC_HOST});
      end

      foreach (queue[slot]) banks[queue[slot].bank] = 1'b1;
      q_size    <= queue.size();
      q_targets <= banks;
    end
  end

endmodule
