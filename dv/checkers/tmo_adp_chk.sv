// Assertions on the ports of tmo_adp: the banks the engine writes and the queue after a flush.
module tmo_adp_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       adp_busy,
    // stage 1 and queue
    input logic       in_valid_s1,
    input logic [1:0] in_bank_s1,
    input logic [1:0] in_bank_lock,
    input logic [2:0] in_swq_count,
    input logic       in_ev_fire,
    input logic [1:0] in_ev_fire_src,
    input logic       in_eng_push_done,
    input logic       in_eng_push_ok,
    // engine
    input logic       eng_push_req,
    input logic       eng_push_revert,
    input logic       eng_flush,
    input logic       eng_cf_we,
    input logic       eng_cf_bank
);

  `include "tmo_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  // A run may start from a random state, so nothing is checked before the
  // first edge that sees reset low.
  bit seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  default disable iff (!rst_n || !seen_reset);

  // ACTIVE BANK
  // The lane-1 tag of a stage-1 beat names the active bank after any swap in
  // that beat, and bank 0 is active after reset.
  logic active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (in_valid_s1) begin
      active_q <= in_bank_s1[1];
    end
  end

  wire active_now = in_valid_s1 ? in_bank_s1[1] : active_q;

  a_wr_not_active :
  assert property (eng_cf_we |-> eng_cf_bank != active_now)
  else $error("engine write to the active bank %0d", eng_cf_bank);

  a_wr_owned :
  assert property (eng_cf_we |-> adp_busy)
  else $error("engine write while the engine is not busy");

  // REVERT ENTRIES
  // A revert entry joins on an accepted revert verdict and leaves when it
  // fires. A flush and a sync never remove it.
  logic [2:0] revert_entries;

  wire revert_joins = in_eng_push_done && in_eng_push_ok && eng_push_revert;
  wire revert_fires = in_ev_fire && in_ev_fire_src == TMO_SRC_REVERT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      revert_entries <= 3'd0;
    end else begin
      revert_entries <= revert_entries + 3'(revert_joins) - 3'(revert_fires);
    end
  end

  a_revert_one :
  assert property (revert_entries <= 3'd1)
  else $error("%0d revert entries in the queue", revert_entries);

  // The engine owns the queue while it is busy, so after eng_flush only a
  // revert entry may be left
  a_flush_empties :
  assert property (eng_flush |=> in_swq_count == revert_entries)
  else $error("%0d entries after eng_flush, %0d of them reverts", in_swq_count, revert_entries);

  // No engine entry is left from the flush until the next one joins.
  // in_ev_fire follows its edge by a clock, so the clock after the flush may
  // still show an entry that fired at the flush edge.
  wire engine_fires = in_ev_fire && in_ev_fire_src == TMO_SRC_ENGINE;
  wire engine_joins = in_eng_push_done && in_eng_push_ok && !eng_push_revert;
  bit  engine_gone;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_gone <= 1'b0;
    end else if (eng_flush) begin
      engine_gone <= 1'b1;
    end else if (engine_joins) begin
      engine_gone <= 1'b0;
    end
  end

  a_no_fire_after_flush :
  assert property (engine_fires |-> !$past(engine_gone))
  else $error("an engine entry fired after eng_flush");

  a_flush_drops_push :
  assert property (eng_flush && !eng_push_revert |=> !eng_push_req)
  else $error("engine push request held after eng_flush");

endmodule

bind tmo_adp tmo_adp_chk u_adp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .adp_busy        (adp_busy),
    .in_valid_s1     (in_valid_s1),
    .in_bank_s1      (in_bank_s1),
    .in_bank_lock    (in_bank_lock),
    .in_swq_count    (in_swq_count),
    .in_ev_fire      (in_ev_fire),
    .in_ev_fire_src  (in_ev_fire_src),
    .in_eng_push_done(in_eng_push_done),
    .in_eng_push_ok  (in_eng_push_ok),
    .eng_push_req    (eng_push_req),
    .eng_push_revert (eng_push_revert),
    .eng_flush       (eng_flush),
    .eng_cf_we       (eng_cf_we),
    .eng_cf_bank     (eng_cf_bank)
);
