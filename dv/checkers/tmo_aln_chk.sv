// Assertions on the alignment unit: verdicts, the error stream handshake and its FIFO, shared units.
module tmo_aln_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lms_aln_start,
    input logic        lms_aln_abort,
    input logic        aln_ref_rd,
    input logic        aln_obs_rd,
    input logic        aln_div_start,
    input logic [95:0] aln_div_num,
    input logic [47:0] aln_div_den,
    input logic        div_done,
    input logic        aln_done,
    input logic        aln_reject,
    input logic [ 3:0] aln_reason,
    input logic        lms_str_start,
    input logic        lms_str_ready,
    input logic        aln_str_valid,
    input logic [31:0] aln_str_x,
    input logic [39:0] aln_str_e0,
    input logic        aln_str_last,
    // internals
    input logic [ 3:0] state,
    input logic        div_pending,
    input logic [ 4:0] fifo_held,
    input logic [ 4:0] fifo_owed,
    input logic        fifo_push,
    input logic        coarse_sq_valid,
    input logic        fine_sq_valid,
    input logic        gain_sq_valid,
    input logic        wmul_start,
    input logic        wmul_run,
    input logic        rg_busy,
    input logic        load_coarse,
    input logic        load_pass,
    input logic        load_stream
);

  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_READY = 4'd7;
  localparam logic [3:0] ST_STREAM = 4'd8;
  localparam int DEPTH = 16;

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

  wire clear = lms_aln_start || lms_aln_abort;

  // VERDICTS
  a_one_verdict :
  assert property (!(aln_done && aln_reject))
  else $error("alignment done and rejected together");

  a_done_pulse :
  assert property (aln_done |=> !aln_done)
  else $error("aln_done longer than one clock");

  a_reject_pulse :
  assert property (aln_reject |=> !aln_reject)
  else $error("aln_reject longer than one clock");

  a_reason :
  assert property (aln_reject |-> aln_reason inside {4'd9, 4'd10, 4'd11})
  else $error("rejection reason %0d is not an alignment reason", aln_reason);

  a_done_ready :
  assert property (aln_done |-> state == ST_READY)
  else $error("aln_done outside the ready state");

  a_reject_idle :
  assert property (aln_reject |-> state == ST_IDLE)
  else $error("aln_reject outside the idle state");

  // ABORT
  a_abort_reads :
  assert property (lms_aln_abort |=> !aln_ref_rd && !aln_obs_rd && !aln_str_valid && state == ST_IDLE)
  else $error("reads or stream after an abort");

  // READS
  a_ref_with_obs :
  assert property (aln_ref_rd |-> aln_obs_rd)
  else $error("reference read without its observation read");

  a_one_load :
  assert property ($onehot0({load_coarse, load_pass, load_stream}))
  else $error("two read plans loaded together");

  a_load_idle :
  assert property (load_coarse || load_pass || load_stream |-> !rg_busy)
  else $error("read plan loaded while reads are running");

  // ERROR STREAM
  a_str_start :
  assert property (lms_str_start |-> state == ST_READY)
  else $error("lms_str_start outside the ready state");

  a_str_hold :
  assert property (aln_str_valid && !lms_str_ready && !clear |=>
                   aln_str_valid && $stable(aln_str_x) && $stable(aln_str_e0) && $stable(aln_str_last))
  else $error("stream sample changed before tmo_lms took it");

  a_str_state :
  assert property (aln_str_valid |-> state == ST_STREAM)
  else $error("stream sample outside a stream");

  a_str_last :
  assert property (aln_str_valid && lms_str_ready && aln_str_last |=> !aln_str_valid)
  else $error("stream sample after the last one");

  // FIFO
  a_fifo_held :
  assert property (fifo_held <= fifo_owed && fifo_owed <= DEPTH)
  else $error("FIFO holds %0d entries for %0d reads in flight", fifo_held, fifo_owed);

  a_fifo_room :
  assert property (fifo_push |-> fifo_held < DEPTH)
  else $error("FIFO write while full");

  // SHARED UNITS
  a_div_start :
  assert property (aln_div_start |-> !div_pending)
  else $error("divider request while one is pending");

  a_div_quiet :
  assert property (!aln_div_start |-> aln_div_num == '0 && aln_div_den == '0)
  else $error("divider operands driven without a request");

  a_sq_owner :
  assert property ($onehot0({coarse_sq_valid, fine_sq_valid, gain_sq_valid}))
  else $error("two requests to the squarer in one clock");

  a_wmul_start :
  assert property (wmul_start |-> !wmul_run)
  else $error("wide multiply started while running");

endmodule

bind tmo_aln tmo_aln_chk u_aln_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lms_aln_start  (lms_aln_start),
    .lms_aln_abort  (lms_aln_abort),
    .aln_ref_rd     (aln_ref_rd),
    .aln_obs_rd     (aln_obs_rd),
    .aln_div_start  (aln_div_start),
    .aln_div_num    (aln_div_num),
    .aln_div_den    (aln_div_den),
    .div_done       (div_done),
    .aln_done       (aln_done),
    .aln_reject     (aln_reject),
    .aln_reason     (aln_reason),
    .lms_str_start  (lms_str_start),
    .lms_str_ready  (lms_str_ready),
    .aln_str_valid  (aln_str_valid),
    .aln_str_x      (aln_str_x),
    .aln_str_e0     (aln_str_e0),
    .aln_str_last   (aln_str_last),
    .state          (state),
    .div_pending    (div_pending),
    .fifo_held      (u_err.held),
    .fifo_owed      (u_err.owed),
    .fifo_push      (u_err.push),
    .coarse_sq_valid(coarse_sq_valid),
    .fine_sq_valid  (fine_sq_valid),
    .gain_sq_valid  (gain_sq_valid),
    .wmul_start     (wmul_start),
    .wmul_run       (u_wmul.run),
    .rg_busy        (rg_busy),
    .load_coarse    (load_coarse),
    .load_pass      (load_pass),
    .load_stream    (load_stream)
);
