// Model of tmo_cap's control side: arming check, start on the index, outcome chosen by the test.
module tb_lms_cap (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        lms_cap_arm,
    input  logic [63:0] lms_cap_start,
    input  logic        lms_cap_disarm,
    input  logic [63:0] in_count,
    input  logic        in_beat,
    input  logic        in_ev_sync_moved,
    input  logic        in_active_bank,
    output logic        cap_armed,
    output logic        cap_running,
    output logic        cap_done,
    output logic        cap_reject,
    output logic [ 3:0] cap_reason,
    output logic        cap_error,
    output logic        cap_bank,
    output logic [23:0] cap_shift
);

  import tb_lms_pkg::*;

  logic [63:0] start;
  int          error_wait;
  int          run_left;
  int          bank_wait;

  assign cap_shift = cap_shift_val;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_armed   <= 1'b0;
      cap_running <= 1'b0;
      cap_done    <= 1'b0;
      cap_reject  <= 1'b0;
      cap_reason  <= 4'd0;
      cap_error   <= 1'b0;
      cap_bank    <= 1'b0;
      error_wait  = 0;
      run_left    = 0;
      bank_wait   = 0;
    end else begin
      cap_done   <= 1'b0;
      cap_reject <= 1'b0;
      cap_error  <= 1'b0;

      if (bank_wait > 0) begin
        bank_wait--;
        if (bank_wait == 0) begin
          cap_bank <= in_active_bank;
          cap_bank_seen = in_active_bank;
        end
      end

      if (lms_cap_disarm) begin
        cap_armed   <= 1'b0;
        cap_running <= 1'b0;
        error_wait = 0;
      end else if (lms_cap_arm) begin
        cap_arms++;
        start = lms_cap_start;
        cap_start_seen = lms_cap_start;
        if (cap_force_error || longint'(lms_cap_start - in_count) < 0) begin
          error_wait = 3;
        end else begin
          cap_armed <= 1'b1;
        end
      end else if (error_wait > 0) begin
        error_wait--;
        if (error_wait == 0) cap_error <= 1'b1;
      end else if ((cap_armed || cap_running) && in_ev_sync_moved) begin
        cap_armed   <= 1'b0;
        cap_running <= 1'b0;
        cap_reject  <= 1'b1;
        cap_reason  <= 4'd6;
      end else if (cap_armed && in_beat && (in_count == start || in_count + 1 == start)) begin
        cap_armed   <= 1'b0;
        cap_running <= 1'b1;
        run_left  = cap_run_clocks;
        bank_wait = 1;
      end else if (cap_running) begin
        run_left--;
        if (run_left <= 0) begin
          automatic int outcome = (cap_outcomes.size() > 0) ? cap_outcomes.pop_front() : 0;
          cap_running <= 1'b0;
          if (outcome == 0) begin
            cap_done <= 1'b1;
          end else begin
            cap_reject <= 1'b1;
            cap_reason <= 4'(outcome);
          end
        end
      end
    end
  end

endmodule
