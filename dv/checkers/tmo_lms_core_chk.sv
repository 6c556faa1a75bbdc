// Bound checks of the adaptation arithmetic: stream, queues, divider, multiplier sharing, phases.
module tmo_lms_core_chk #(
    parameter int CROSS_EN = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] state,
    input logic        lms_abort,
    input logic        lms_pre_start,
    input logic        lms_whiten_start,
    input logic        lms_run_start,
    input logic        lms_dc_start,
    input logic        core_pre_done,
    input logic        core_whiten_done,
    input logic        core_whiten_reject,
    input logic        core_run_done,
    input logic        core_dc_valid,
    input logic [ 5:0] core_dc_term,
    input logic        core_dc_last,
    input logic        lms_str_start,
    input logic        lms_str_ready,
    input logic        aln_str_valid,
    input logic        aln_str_last,
    input logic        basis_push,
    input logic        basis_full,
    input logic        basis_empty,
    input logic [ 2:0] basis_count,
    input logic        e0_push,
    input logic        e0_full,
    input logic        e0_empty,
    input logic        fifo_pop,
    input logic        own_s18,
    input logic        bfg_valid_s18,
    input logic        lms_div_start,
    input logic        pre_div_start,
    input logic        ldl_div_start,
    input logic        div_done,
    input logic        pre_busy,
    input logic        ldl_busy,
    input logic        mac_busy,
    input logic        dc_busy,
    input logic        pre_ops,
    input logic        ldl_ops,
    input logic        mac_ops,
    input logic        dc_ops,
    input logic [11:0] frame,
    input logic        frame_on,
    input logic [ 2:0] slot
);

  `include "tmo_adp_defs.vh"

  localparam int SAMPLES = 3076;
  localparam int FRAMES = 3080;
  localparam int TERMS = CROSS_EN ? 47 : 35;
  localparam int DIV_CLK = TMO_ADP_DIV_CLK;
  localparam int DC_CLOCKS = TERMS + 16;  // issue of every term and the pipeline behind it

  default clocking cb @(posedge clk);
  endclocking

  // Checks start once a reset has been seen, so a run from a random state stays quiet.
  bit seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  default disable iff (!rst_n || !seen_reset);

  // STREAM
  int  taken;
  wire accept = lms_str_ready & aln_str_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken <= 0;
    else if (lms_str_start || lms_abort) taken <= 0;
    else if (accept) taken <= taken + 1;
  end

  a_ready_after_start :
  assert property (lms_str_start |-> !lms_str_ready)
  else $error("a sample was taken in the clock of the stream start");

  a_ready_in_phase :
  assert property (lms_str_ready |-> state == 3'd1 || state == 3'd3)
  else $error("the stream is taken outside the pre-pass and the main passes");

  a_stream_length :
  assert property (accept |-> taken < SAMPLES)
  else $error("more than 3,076 samples taken in one pass");

  a_stream_last :
  assert property (accept && aln_str_last |-> taken == SAMPLES - 1)
  else $error("the last sample of the stream is not sample 3,076 of the pass");

  // QUEUES
  a_basis_overflow :
  assert property (basis_push |-> !basis_full || fifo_pop)
  else $error("basis queue written while full");

  a_e0_overflow :
  assert property (e0_push |-> !e0_full || fifo_pop)
  else $error("e0 queue written while full");

  a_pop_empty :
  assert property (fifo_pop |-> !basis_empty && !e0_empty)
  else $error("a queue popped while empty");

  a_basis_count :
  assert property (basis_count <= 3'd4)
  else $error("basis queue count out of range");

  // Every sample of this pass comes out of the basis generator as a valid beat.
  a_bfg_beat :
  assert property (own_s18 |-> bfg_valid_s18)
  else $error("a sample of the pass left the basis generator without a valid beat");

  // DIVIDER
  bit div_out;
  int div_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_out <= 1'b0;
      div_age <= 0;
    end else if (lms_div_start) begin
      div_out <= 1'b1;
      div_age <= 0;
    end else if (div_out) begin
      div_age <= div_age + 1;
      if (div_done || div_age > DIV_CLK + 2) div_out <= 1'b0;
    end
  end

  a_div_single :
  assert property (lms_div_start |-> !div_out)
  else $error("divider started with a request outstanding");

  a_div_owner :
  assert property (!(pre_div_start && ldl_div_start))
  else $error("both divider clients started together");

  // MULTIPLIER ARRAY
  // The operand buses are ORed, so at most one phase may drive them.
  a_ops_exclusive :
  assert property ($onehot0({pre_ops, ldl_ops, mac_ops, dc_ops}))
  else $error("two phases drive the multiplier operands in one clock");

  a_busy_exclusive :
  assert property ($onehot0({pre_busy, ldl_busy, mac_busy, dc_busy}))
  else $error("two phases of the arithmetic are active together");

  // PHASES
  a_pre_done :
  assert property (core_pre_done |-> state == 3'd1)
  else $error("pre-pass done outside the pre-pass");

  a_whiten_end :
  assert property (!(core_whiten_done && core_whiten_reject))
  else $error("whitening both done and rejected");

  a_whiten_done :
  assert property (core_whiten_done || core_whiten_reject |-> state == 3'd2)
  else $error("whitening result outside the whitening phase");

  a_run_done :
  assert property (core_run_done |-> !$past(lms_abort))
  else $error("main passes reported done after an abort");

  a_start_idle :
  assert property (lms_pre_start || lms_whiten_start || lms_run_start || lms_dc_start
                   |-> state == 3'd0)
  else $error("a phase was started while another one runs");

  // FRAMES
  a_frame_range :
  assert property (frame_on |-> frame < FRAMES)
  else $error("frame index past the last frame");

  a_frame_slots :
  assert property (frame_on && slot != 3'd7 && !lms_abort |=> frame_on && slot == $past(slot) + 3'd1)
  else $error("a frame was cut short");

  // COEFFICIENT CHANGE
  int dc_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dc_next <= 0;
    else if (lms_dc_start || lms_abort) dc_next <= 0;
    else if (core_dc_valid) dc_next <= dc_next + 1;
  end

  a_dc_order :
  assert property (core_dc_valid |-> core_dc_term == dc_next[5:0] && core_dc_term < TERMS)
  else $error("dc terms out of order");

  a_dc_last :
  assert property (core_dc_valid |-> core_dc_last == (core_dc_term == TERMS - 1))
  else $error("dc last flag not on the last term");

  a_dc_phase :
  assert property (core_dc_valid |-> state == 3'd4)
  else $error("dc term outside the mapping phase");

  // The terms leave the pipeline one a clock, and the last one a fixed latency after the start.
  a_dc_burst :
  assert property (core_dc_valid && !core_dc_last && !lms_abort |=> core_dc_valid || lms_abort)
  else $error("a gap between dc terms");

  a_dc_clocks :
  assert property (lms_dc_start && state == 3'd0 && !lms_abort
                   |-> ##[1:DC_CLOCKS] (core_dc_valid && core_dc_last) || lms_abort)
  else $error("the mapping ran past %0d clocks", DC_CLOCKS);

  // KNOWN VALUES
  a_known :
  assert property (!$isunknown(
      {core_pre_done, core_whiten_done, core_whiten_reject, core_run_done, core_dc_valid,
       lms_str_start, lms_str_ready, lms_div_start}
  ))
  else $error("a control output is unknown");

endmodule

bind tmo_lms_core tmo_lms_core_chk #(
    .CROSS_EN(CROSS_EN)
) u_tmo_lms_core_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .state             (state),
    .lms_abort         (lms_abort),
    .lms_pre_start     (lms_pre_start),
    .lms_whiten_start  (lms_whiten_start),
    .lms_run_start     (lms_run_start),
    .lms_dc_start      (lms_dc_start),
    .core_pre_done     (core_pre_done),
    .core_whiten_done  (core_whiten_done),
    .core_whiten_reject(core_whiten_reject),
    .core_run_done     (core_run_done),
    .core_dc_valid     (core_dc_valid),
    .core_dc_term      (core_dc_term),
    .core_dc_last      (core_dc_last),
    .lms_str_start     (lms_str_start),
    .lms_str_ready     (lms_str_ready),
    .aln_str_valid     (aln_str_valid),
    .aln_str_last      (aln_str_last),
    .basis_push        (own_s18 & mode_run),
    .basis_full        (basis_full),
    .basis_empty       (basis_empty),
    .basis_count       (basis_count),
    .e0_push           (accept_run),
    .e0_full           (e0_full),
    .e0_empty          (e0_empty),
    .fifo_pop          (fifo_pop),
    .own_s18           (own_s18),
    .bfg_valid_s18     (bfg_valid_s18),
    .lms_div_start     (lms_div_start),
    .pre_div_start     (pre_div_start),
    .ldl_div_start     (ldl_div_start),
    .div_done          (div_done),
    .pre_busy          (u_pre.state != 2'd0),
    .ldl_busy          (u_ldl.state != 3'd0),
    .mac_busy          (u_mac.running),
    .dc_busy           (u_dc.busy),
    .pre_ops           (|{pre_mul_x, pre_mul_y}),
    .ldl_ops           (|{ldl_mul_x, ldl_mul_y}),
    .mac_ops           (|{mac_mul_x, mac_mul_y}),
    .dc_ops            (|{dc_mul_x, dc_mul_y}),
    .frame             (u_mac.frame),
    .frame_on          (u_mac.frame_on),
    .slot              (u_mac.slot)
);
