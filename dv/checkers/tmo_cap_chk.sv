// Assertions on the capture: arm and result handshake, RAM phases and addresses, observation ready.
module tmo_cap_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_obs_tready,
    input logic        lms_cap_arm,
    input logic        lms_cap_disarm,
    input logic        cap_armed,
    input logic        cap_running,
    input logic        cap_done,
    input logic        cap_reject,
    input logic [ 3:0] cap_reason,
    input logic        cap_error,
    input logic        aln_ref_rd,
    input logic        aln_obs_rd,
    input logic        in_valid_s1,
    input logic        in_sync_s1,
    input logic        ref_complete,
    // RAMs in the order REF0, REF1, OBS0, OBS1
    input logic [ 3:0] ram_ce,
    input logic [ 3:0] ram_we,
    input logic [43:0] ram_addr
);

  `include "tmo_adp_defs.vh"

  localparam int RAMS = 4;
  localparam int ADDR_W = TMO_ADP_RAM_ADDR_W;
  localparam int DEPTH = TMO_ADP_RAM_DEPTH;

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

  // OBSERVATION READY
  // The sampled seen_reset is low at the first edge in reset, before which a
  // reset held from time zero has not cleared anything.
  a_ready_reset :
  assert property (disable iff (!seen_reset) seen_reset && !rst_n |-> !s_axis_obs_tready)
  else $error("s_axis_obs_tready high in reset");

  a_ready_high :
  assert property ($past(rst_n) |-> s_axis_obs_tready)
  else $error("s_axis_obs_tready low outside reset");

  // ARM AND RESULT
  // A run lasts from its arm to its one result: done, reject, error or a
  // disarm. The result pulse follows the clock that decides it.
  wire  result = cap_done | cap_reject | cap_error;
  logic pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else begin
      pending <= lms_cap_arm | (pending & ~(lms_cap_disarm | result));
    end
  end

  a_arm_alone :
  assert property (!(lms_cap_arm && lms_cap_disarm))
  else $error("arm and disarm in one clock");

  a_arm_free :
  assert property (lms_cap_arm |-> !pending || result)
  else $error("arm while a run waits for its result");

  a_one_result :
  assert property ($onehot0({cap_done, cap_reject, cap_error}))
  else $error("several results in one clock");

  a_result_owned :
  assert property (result |-> pending)
  else $error("result without an armed run");

  a_result_ends :
  assert property (result |-> !cap_armed && !cap_running)
  else $error("the capture is still busy in the clock of its result");

  a_busy_owned :
  assert property (cap_armed || cap_running |-> pending)
  else $error("capture busy without an arm");

  a_one_state :
  assert property (!(cap_armed && cap_running))
  else $error("capture armed and running at once");

  a_armed_next :
  assert property (lms_cap_arm |=> cap_armed)
  else $error("not armed in the clock after the arm");

  a_run_from_armed :
  assert property ($rose(cap_running) |-> $past(cap_armed))
  else $error("capture started without being armed");

  a_done_from_run :
  assert property (cap_done |-> $past(cap_running))
  else $error("done without a running capture");

  a_error_timing :
  assert property (cap_error |-> $past(lms_cap_arm, 2))
  else $error("CAP_ERROR not in the second clock after its arm");

  a_reason :
  assert property (cap_reject ? (cap_reason >= TMO_ADP_REJ_TXON && cap_reason <= TMO_ADP_REJ_SHIFT) :
                                cap_reason == TMO_ADP_REJ_NONE)
  else $error("rejection reason %0d with reject %0b", cap_reason, cap_reject);

  // SYNC SCOPE
  // A sync on a beat from the arm up to the one that carries S + 4095 ends the
  // run, and a SYNC rejection has no other cause.
  wire sync_in_scope = in_valid_s1 && in_sync_s1 && (cap_armed || (cap_running && !ref_complete));

  a_sync_ends :
  assert property (sync_in_scope && !lms_cap_arm && !lms_cap_disarm |=> cap_reject || cap_error)
  else $error("a sync inside the block did not end the run");

  a_sync_reason :
  assert property (cap_reject && cap_reason == TMO_ADP_REJ_SYNC |-> $past(sync_in_scope))
  else $error("SYNC rejection without a sync inside the block");

  // READS
  // The alignment reads only a captured block, between its done and the
  // next arm.
  logic filled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= 1'b0;
    end else if (lms_cap_arm) begin
      filled <= 1'b0;
    end else if (cap_done) begin
      filled <= 1'b1;
    end
  end

  a_read_idle :
  assert property (aln_ref_rd || aln_obs_rd |-> !cap_running)
  else $error("alignment read while a capture runs");

  a_read_filled :
  assert property (aln_ref_rd || aln_obs_rd |-> filled || cap_done)
  else $error("alignment read of a block that was not captured");

  // RAM ACCESSES
  // Each RAM is written in address order from zero, exactly DEPTH words a
  // block, and only while the capture runs.
  logic [ADDR_W:0] written[RAMS];

  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
    wire [ADDR_W-1:0] addr = ram_addr[ram*ADDR_W+:ADDR_W];
    wire read = ram_ce[ram] && !ram_we[ram];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written[ram] <= '0;
      end else if (lms_cap_arm) begin
        written[ram] <= '0;
      end else if (ram_we[ram]) begin
        written[ram] <= written[ram] + 1'b1;
      end
    end

    a_we_ce :
    assert property (ram_we[ram] |-> ram_ce[ram])
    else $error("RAM %0d write without its enable", ram);

    a_write_running :
    assert property (ram_we[ram] |-> cap_running)
    else $error("RAM %0d written outside a capture", ram);

    a_read_outside :
    assert property (read |-> !cap_running)
    else $error("RAM %0d read while a capture runs", ram);

    a_addr_range :
    assert property (ram_ce[ram] |-> int'(addr) < DEPTH)
    else $error("RAM %0d address %0d out of range", ram, addr);

    a_write_order :
    assert property (ram_we[ram] |-> {1'b0, addr} == written[ram])
    else $error("RAM %0d wrote address %0d after %0d words", ram, addr, written[ram]);

    a_write_count :
    assert property (cap_done |-> int'(written[ram]) == DEPTH)
    else $error("RAM %0d holds %0d words at done", ram, written[ram]);
  end

endmodule

bind tmo_cap tmo_cap_chk u_cap_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_obs_tready(s_axis_obs_tready),
    .lms_cap_arm      (lms_cap_arm),
    .lms_cap_disarm   (lms_cap_disarm),
    .cap_armed        (cap_armed),
    .cap_running      (cap_running),
    .cap_done         (cap_done),
    .cap_reject       (cap_reject),
    .cap_reason       (cap_reason),
    .cap_error        (cap_error),
    .aln_ref_rd       (aln_ref_rd),
    .aln_obs_rd       (aln_obs_rd),
    .in_valid_s1      (in_valid_s1),
    .in_sync_s1       (in_sync_s1),
    .ref_complete     (ref_complete),
    .ram_ce           ({obs_ce1, obs_ce0, ref_ce1, ref_ce0}),
    .ram_we           ({obs_we1, obs_we0, ref_we1, ref_we0}),
    .ram_addr         ({obs_ram_addr1, obs_ram_addr0, ref_ram_addr1, ref_ram_addr0})
);

// WRITES PER ADDRESS
// Twin of the formal proofs cap_addr3 and cap_addr4, here at the full block
// size: a block writes no address of either RAM twice, and a block whose
// beats were all kept has written every address exactly once when it is
// complete.
module tmo_cap_wr_fv_chk #(
    parameter int ADDR_W = 11
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_clear,
    input logic              wr_beat,
    input logic              wr_keep,
    input logic              wr_complete,
    input logic              wr_we0,
    input logic [ADDR_W-1:0] wr_addr0,
    input logic              wr_we1,
    input logic [ADDR_W-1:0] wr_addr1
);

  localparam int WORDS = 2 ** ADDR_W;

  bit written0[WORDS];
  bit written1[WORDS];
  logic twice0;
  logic twice1;
  logic stopped;
  logic complete_q;
  int missing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twice0     <= 1'b0;
      twice1     <= 1'b0;
      stopped    <= 1'b0;
      complete_q <= 1'b0;
      written0   <= '{default: 1'b0};
      written1   <= '{default: 1'b0};
    end else if (wr_clear) begin
      twice0     <= 1'b0;
      twice1     <= 1'b0;
      stopped    <= 1'b0;
      complete_q <= 1'b0;
      written0   <= '{default: 1'b0};
      written1   <= '{default: 1'b0};
    end else begin
      complete_q <= wr_complete;
      stopped    <= stopped | (wr_beat & ~wr_keep);
      twice0     <= wr_we0 && written0[wr_addr0];
      twice1     <= wr_we1 && written1[wr_addr1];
      if (wr_we0) begin
        written0[wr_addr0] <= 1'b1;
      end
      if (wr_we1) begin
        written1[wr_addr1] <= 1'b1;
      end
    end
  end

  always_comb begin
    missing = 0;
    for (int word = 0; word < WORDS; word++) begin
      missing += (written0[word] ? 0 : 1) + (written1[word] ? 0 : 1);
    end
  end

  a_written_once :
  assert property (@(posedge clk) disable iff (!rst_n) !twice0 && !twice1)
  else $error("a capture address was written twice in one block");

  // The last write lands in the first clock that shows the block complete.
  a_block_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete_q && !stopped && !wr_clear |-> missing == 0)
  else $error("a complete block left %0d addresses unwritten", missing);

endmodule

bind tmo_cap_wr tmo_cap_wr_fv_chk #(
    .ADDR_W(ADDR_W)
) u_cap_wr_fv_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .wr_clear   (wr_clear),
    .wr_beat    (wr_beat),
    .wr_keep    (wr_keep),
    .wr_complete(wr_complete),
    .wr_we0     (wr_we0),
    .wr_addr0   (wr_addr0),
    .wr_we1     (wr_we1),
    .wr_addr1   (wr_addr1)
);
