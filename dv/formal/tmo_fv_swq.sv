// Proof harness: swap queue entries fire once, in order, exactly at their sample index.
module tmo_fv_swq #(
    parameter integer IDX_W  = 64,
    parameter integer PICK_W = (IDX_W > 16) ? 10 : IDX_W
) (
    input wire              clk,
    input wire              rst_n,
    input wire              s_axis_tx_tvalid,
    input wire              sync,
    input wire [PICK_W-1:0] sync_load_pick,
    input wire              csr_push_req,
    input wire              csr_push_bank,
    input wire [PICK_W-1:0] push_idx_pick,
    input wire              csr_flush_host,
    input wire              eng_push_req,
    input wire              eng_push_bank,
    input wire [PICK_W-1:0] eng_idx_pick,
    input wire              eng_push_revert,
    input wire              eng_flush,
    input wire              watch_pick
);

  `include "tmo_defs.vh"

  localparam [2:0] DEPTH = TMO_SWQ_DEPTH;
  localparam [1:0] VERDICT_AGE = TMO_PUSH_CLK - 1;
  localparam [1:0] ENG_VERDICT_AGE = TMO_PUSH_CLK;

  localparam signed [IDX_W-1:0] LEAD = TMO_MIN_LEAD;
  localparam signed [IDX_W-1:0] BEHIND = TMO_MIN_LEAD + TMO_MIN_GAP;
  localparam signed [IDX_W-1:0] GAP = TMO_MIN_GAP;
  localparam signed [IDX_W-1:0] FAR = {2'b01, {(IDX_W - 2) {1'b0}}};  // 2^(IDX_W - 2)

  wire             s_axis_tx_tready;
  wire             in_push_done;
  wire             in_push_ok;
  wire [      2:0] in_push_rej;
  wire             in_eng_push_done;
  wire             in_eng_push_ok;
  wire             in_valid_s1;
  wire [IDX_W-1:0] in_idx_s1;
  wire [      1:0] in_bank_s1;
  wire             in_sync_s1;
  wire [IDX_W-1:0] in_count;
  wire [      2:0] in_swq_count;
  wire             in_sync_busy;
  wire             in_ev_fire;
  wire             in_ev_fire_bank;
  wire [      1:0] in_ev_fire_src;
  wire             in_ev_late;

  tmo_in #(
      .IDX_W(IDX_W)
  ) u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tvalid (s_axis_tx_tvalid),
      .s_axis_tx_tready (s_axis_tx_tready),
      .s_axis_tx_tdata  (64'd0),
      .sync             (sync),
      .tx_on            (1'b1),
      .csr_tx_en        (1'b1),
      .csr_bypass       (1'b0),
      .csr_gain         (16'd0),
      .csr_shift        (24'd0),
      .csr_txon_dly     (8'd0),
      .csr_sync_load    (csr_sync_load),
      .csr_push_req     (csr_push_req),
      .csr_push_bank    (csr_push_bank),
      .csr_push_idx     (csr_push_idx),
      .csr_flush_host   (csr_flush_host),
      .in_push_done     (in_push_done),
      .in_push_ok       (in_push_ok),
      .in_push_rej      (in_push_rej),
      .eng_push_req     (eng_push_req),
      .eng_push_bank    (eng_push_bank),
      .eng_push_idx     (eng_push_idx),
      .eng_push_revert  (eng_push_revert),
      .eng_flush        (eng_flush),
      .in_eng_push_done (in_eng_push_done),
      .in_eng_push_ok   (in_eng_push_ok),
      .in_valid_s1      (in_valid_s1),
      .in_data_s1       (),
      .in_idx_s1        (in_idx_s1),
      .in_bank_s1       (in_bank_s1),
      .in_byp_s1        (),
      .in_txon_s1       (),
      .in_txen_s1       (),
      .in_gap_s1        (),
      .in_sync_s1       (in_sync_s1),
      .in_gain_s1       (),
      .in_shift_s1      (),
      .in_count         (in_count),
      .in_active_bank   (),
      .in_bank_lock     (),
      .in_draining      (),
      .in_swq_count     (in_swq_count),
      .in_swq_eng_count (),
      .in_push_busy     (),
      .in_sync_busy     (in_sync_busy),
      .in_ev_fire       (in_ev_fire),
      .in_ev_fire_bank  (in_ev_fire_bank),
      .in_ev_fire_src   (in_ev_fire_src),
      .in_ev_late       (in_ev_late),
      .in_ev_sync_moved ()
  );

  // RESET IN THE FIRST CLOCK ONLY
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // LAST CLOCK'S INPUTS AND OUTPUTS
  // The effect of each edge is judged in the clock after it, from stage 1.
  reg             host_req_q = 1'b0;
  reg             host_bank_q;
  reg [IDX_W-1:0] host_idx_q;
  reg             eng_req_q = 1'b0;
  reg             eng_bank_q;
  reg [IDX_W-1:0] eng_idx_q;
  reg             eng_revert_q;
  reg             push_ok_q = 1'b0;
  reg             eng_ok_q = 1'b0;
  reg             pick_q = 1'b0;
  reg             host_done_q = 1'b0;
  reg             eng_done_q = 1'b0;
  reg             flush_host_q = 1'b0;
  reg             eng_flush_q = 1'b0;
  reg             sync_busy_q = 1'b0;
  reg [      2:0] entries_q = 3'd0;

  always @(posedge clk) begin
    host_req_q   <= csr_push_req;
    host_bank_q  <= csr_push_bank;
    host_idx_q   <= csr_push_idx;
    eng_req_q    <= eng_push_req;
    eng_bank_q   <= eng_push_bank;
    eng_idx_q    <= eng_push_idx;
    eng_revert_q <= eng_push_revert;
    push_ok_q    <= in_push_ok;
    eng_ok_q     <= in_eng_push_ok;
    pick_q       <= watch_pick;
    host_done_q  <= in_push_done;
    eng_done_q   <= in_eng_push_done;
    flush_host_q <= csr_flush_host;
    eng_flush_q  <= eng_flush;
    sync_busy_q  <= in_sync_busy;
    entries_q    <= in_swq_count;
  end

  // INDEX REGIONS
  // Above 16 bits, loads and pushes lie in the last 256 samples below one
  // of four points: 2^8, 2^(IDX_W/2) (the carry between the halves),
  // 2^(IDX_W-1) and 2^IDX_W (the wrap). The low byte is free and the region
  // is picked by the top two bits of each input. With 64 free bits the
  // solver stalls after eight clocks. At 16 bits every index is free.
  localparam integer LOW_W = 8;

  function [IDX_W-1:0] region;
    input [LOW_W+1:0] pick;
    begin
      case (pick[LOW_W+1:LOW_W])
        2'd0: region = {{(IDX_W - LOW_W) {1'b0}}, pick[LOW_W-1:0]};
        2'd1: region = {{(IDX_W / 2) {1'b0}}, {(IDX_W / 2 - LOW_W) {1'b1}}, pick[LOW_W-1:0]};
        2'd2: region = {1'b0, {(IDX_W - LOW_W - 1) {1'b1}}, pick[LOW_W-1:0]};
        default: region = {{(IDX_W - LOW_W) {1'b1}}, pick[LOW_W-1:0]};
      endcase
    end
  endfunction

  wire [IDX_W-1:0] csr_sync_load;
  wire [IDX_W-1:0] csr_push_idx;
  wire [IDX_W-1:0] eng_push_idx;

  generate
    if (PICK_W < IDX_W) begin : g_region
      assign csr_sync_load = region(sync_load_pick);
      assign csr_push_idx  = region(push_idx_pick);
      assign eng_push_idx  = region(eng_idx_pick);
    end else begin : g_free
      assign csr_sync_load = sync_load_pick;
      assign csr_push_idx  = push_idx_pick;
      assign eng_push_idx  = eng_idx_pick;
    end
  endgenerate

  // PUSHERS, AS tmo_csr AND tmo_lms DRIVE THEM
  // A request holds its fields until its verdict and falls in the clock
  // after it. The host and the engine never wait together, so a host push
  // waits out an engine check that was just withdrawn. The engine
  // withdraws a push when a sync moves the count, and flushes its entries
  // in the next clock, or when its own flush cancels the push.
  wire eng_waits = eng_push_req & ~in_eng_push_done & ~eng_push_revert;
  reg  eng_restart_q = 1'b0;
  reg  eng_cancel_q = 1'b0;
  reg  eng_req_qq = 1'b0;

  always @(posedge clk) begin
    eng_req_qq    <= eng_req_q;
    eng_restart_q <= eng_waits & in_sync_s1;
    eng_cancel_q  <= eng_waits & (in_sync_s1 | eng_flush);
  end

  always @* begin
    assume (rst_n == started);
`ifdef TMO_FV_FIRE
    // The firing proof has no sync and no engine, and a beat in every clock.
    assume (!sync && !eng_push_req && !eng_flush && (s_axis_tx_tvalid || !started));
`endif
    assume (started || !(csr_push_req || eng_push_req));
    assume (!(csr_push_req && (eng_push_req || eng_req_q || eng_req_qq)));
    if (started && host_req_q && !host_done_q) begin
      assume (csr_push_req && csr_push_bank == host_bank_q && csr_push_idx == host_idx_q);
    end
    if (host_done_q) begin
      assume (!csr_push_req);
    end
    if (started && eng_req_q && !eng_done_q && !eng_cancel_q) begin
      assume (eng_push_req && eng_push_bank == eng_bank_q && eng_push_idx == eng_idx_q &&
              eng_push_revert == eng_revert_q);
    end
    if (eng_done_q || eng_cancel_q) begin
      assume (!eng_push_req);
    end
    if (eng_restart_q) begin
      assume (eng_flush);
    end
  end

  // SYNC RULE TIMING, FROM THE MOVING SYNCS SEEN IN STAGE 1
  reg             rule_c1 = 1'b0;
  reg             rule_c2 = 1'b0;
  reg             rule_q = 1'b0;
  reg [IDX_W-1:0] rule_load;
  reg             revert_held = 1'b0;
  reg             revert_held_q = 1'b0;
  wire            rule_now = rule_c2 & ~in_sync_s1;

  always @(posedge clk) begin
    rule_c1       <= in_sync_s1;
    rule_c2       <= rule_c1 & ~in_sync_s1;
    rule_q        <= rule_now;
    revert_held_q <= revert_held;
    if (in_sync_s1) begin
      rule_load <= in_idx_s1;
    end
  end

  // A revert entry stays until it fires, and only an empty queue takes one.
  always @* begin
    revert_held = revert_held_q;
    if (in_ev_fire && in_ev_fire_src == TMO_SRC_REVERT) begin
      revert_held = 1'b0;
    end
    if (eng_ok_q && eng_revert_q) begin
      revert_held = 1'b1;
    end
  end

  // WATCHED ENTRY
  // One host or engine entry, picked freely when it joins the queue.
  reg w_valid_q = 1'b0;
  reg w_bank;
  reg [1:0] w_src;
  reg [IDX_W-1:0] w_idx;
  reg w_valid;

  wire host_join = push_ok_q;
  wire eng_join = eng_ok_q & ~eng_revert_q;
  wire w_join = pick_q & ~w_valid_q & (host_join | eng_join);
  wire [IDX_W-1:0] join_idx = host_join ? host_idx_q : eng_idx_q;
  wire [IDX_W-1:0] w_idx_now = w_join ? join_idx : w_idx;
  wire signed [IDX_W-1:0] w_lead = w_idx_now - in_count;
  wire signed [IDX_W-1:0] w_from_beat = w_idx - in_idx_s1;
  wire signed [IDX_W-1:0] w_from_load = w_idx - rule_load;
  wire signed [IDX_W-1:0] join_from_w = join_idx - w_idx;

  wire w_lane0 = w_idx == in_idx_s1;
  wire w_lane1 = w_idx == in_idx_s1 + 1'b1;
  wire w_due = w_valid_q & in_valid_s1 & ~in_sync_s1 & ~sync_busy_q & (w_lane0 | w_lane1);
  wire w_flushed = w_valid_q & ((flush_host_q & w_src == TMO_SRC_HOST) |
      (eng_flush_q & w_src == TMO_SRC_ENGINE));
  wire w_ruled = w_valid_q & rule_q & ((w_src == TMO_SRC_ENGINE) | (w_from_load < LEAD) |
      (w_from_load > FAR) | (revert_held_q & (w_from_load < BEHIND)));

  wire w_stays = w_valid_q & ~w_due & ~w_flushed & ~w_ruled;

  always @* begin
    w_valid = w_stays | w_join;
  end

  always @(posedge clk) begin
    w_valid_q <= w_valid;
    if (w_join) begin
      w_idx  <= join_idx;
      w_bank <= host_join ? host_bank_q : eng_bank_q;
      w_src  <= host_join ? TMO_SRC_HOST : TMO_SRC_ENGINE;
    end
  end

  // VERDICT AGE
  // Counted from the first clock of a request, and again from a moving sync,
  // which restarts a host or revert check. A host check restarts once, and a
  // second moving sync ends it at once with SYNC. An engine push that a sync
  // or a flush cancelled gets no verdict. The engine's first clock is the one
  // before its accept edge, so its verdict comes a clock later than the
  // host's, and a revert that a sync restarts counts from that sync's pulse.
  reg [1:0] host_age_q = 2'd0;
  reg       host_again_q = 1'b0;
  reg [1:0] eng_age_q = 2'd0;
  reg       eng_clean_q = 1'b0;
  wire host_live = host_req_q & ~host_done_q;
  wire host_abort = host_live & host_again_q & in_sync_s1;
  wire host_again = host_live & (host_again_q | in_sync_s1);
  wire [1:0] host_age = (!host_live || in_sync_s1) ? 2'd0 : host_age_q + 2'd1;
  wire [1:0] eng_age = (!eng_req_q || eng_done_q) ? 2'd0 :
      (eng_revert_q && in_sync_s1) ? 2'd1 : eng_age_q + 2'd1;
  wire eng_clean = (eng_age == 2'd0 || eng_clean_q) && (eng_push_revert || (!in_sync_s1 && !eng_flush));

  always @(posedge clk) begin
    host_age_q   <= host_age;
    host_again_q <= host_again;
    eng_age_q    <= eng_age;
    eng_clean_q  <= eng_clean;
  end

  // OCCUPANCY
  wire quiet = ~flush_host_q & ~eng_flush_q & ~rule_q;
  wire [2:0] joined = {2'd0, push_ok_q | eng_ok_q};
  wire [2:0] fired = {2'd0, in_ev_fire};

  // PROPERTIES
  // Three proofs share the harness. The occupancy and verdicts are proved
  // for all clocks, and the watched entry, which is far slower to solve, to
  // 10 clocks. An entry can fire no earlier than 34 clocks after reset,
  // because a push must lead the count by 64 samples, so the firing checks
  // run alone to 37 clocks, with the restrictions above.
  always @(posedge clk) begin
    if (started) begin
`ifdef TMO_FV_FIRE
      // each entry fires at its own index, on the right lane and bank
      if (w_due) begin
        assert (in_ev_fire && in_ev_fire_bank == w_bank && in_ev_fire_src == w_src);
        assert (in_bank_s1[1] == w_bank && (w_lane1 || in_bank_s1[0] == w_bank));
      end

      // an entry that fires ahead of the watched one lies before it
      if (w_valid_q && in_ev_fire && !w_due) begin
        assert (w_from_beat >= GAP);
      end

      // and the watched entry leaves the queue when it fires
      if (w_due && quiet) begin
        assert (in_swq_count == entries_q + joined - 3'd1);
      end
`endif
`ifdef TMO_FV_WATCH
      // a later entry joins behind the watched one, and a revert only alone
      if (w_stays && (host_join || eng_join)) begin
        assert (join_from_w >= GAP);
      end
      if (eng_ok_q && eng_revert_q) begin
        assert (!w_stays);
      end

      // the watched entry is never behind the count, nor farther than the
      // far limit, outside a sync check
      if (w_valid && !in_sync_busy) begin
        assert (w_lead >= 0 && w_lead <= FAR);
      end

      // a dropped entry is reported
      if (w_ruled) begin
        assert (in_ev_late);
      end
`endif
`ifdef TMO_FV_OCCUPANCY
      // entries leave only by firing, a flush or the sync rule
      assert (in_swq_count <= DEPTH);
      assert (in_swq_count <= entries_q + joined - fired);
      if (quiet) begin
        assert (in_swq_count == entries_q + joined - fired);
      end
`endif
`ifdef TMO_FV_COUNT
      // verdicts
      assert (!in_push_done || host_age == VERDICT_AGE || host_abort);
      assert (!(csr_push_req && host_age == VERDICT_AGE) || in_push_done);
      assert (!host_abort || (in_push_done && in_push_rej == TMO_REJ_SYNC));
      assert (!in_push_done || host_abort || in_push_rej != TMO_REJ_SYNC);
      assert (!in_eng_push_done || eng_age == ENG_VERDICT_AGE);
      assert (!(eng_push_req && eng_age == ENG_VERDICT_AGE && eng_clean) || in_eng_push_done);
`endif
    end
  end

endmodule
