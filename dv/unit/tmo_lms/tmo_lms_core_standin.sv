// Stand-in for the adaptation arithmetic: answers each phase some clocks later with values the test chose.
module tmo_lms_core #(
    parameter integer CROSS_EN = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [23:0] lms_shift,
    input  wire [34:0] lms_step,
    input  wire [ 2:0] lms_passes,
    input  wire        lms_abort,
    input  wire        lms_pre_start,
    output logic       core_pre_done,
    output wire [42:0] core_px,
    output wire [50:0] core_pe,
    output logic [31:0] core_blk_err,
    input  wire        lms_whiten_start,
    output logic       core_whiten_done,
    output logic       core_whiten_reject,
    input  wire        lms_run_start,
    output logic       core_run_done,
    input  wire        lms_dc_start,
    output logic       core_dc_valid,
    output logic [ 5:0] core_dc_term,
    output logic [56:0] core_dc_re,
    output logic [56:0] core_dc_im,
    output logic       core_dc_last,
    output wire        core_vsat,
    output wire        lms_str_start,
    output wire        lms_str_ready,
    input  wire        aln_str_valid,
    input  wire [31:0] aln_str_x,
    input  wire [39:0] aln_str_e0,
    input  wire        aln_str_last,
    output wire        lms_div_start,
    output wire [95:0] lms_div_num,
    output wire [47:0] lms_div_den,
    input  wire        div_done,
    input  wire [47:0] div_quo,
    input  wire        div_sat
);

  import tb_lms_pkg::*;

  localparam int TERMS = (CROSS_EN != 0) ? 47 : 35;

  typedef enum int {
    PH_IDLE,
    PH_PRE,
    PH_WHITEN,
    PH_RUN,
    PH_DC
  } phase_t;

  phase_t phase;
  int     left;
  int     term;

  assign core_px       = 43'd0;
  assign core_pe       = 51'd0;
  assign core_vsat     = core_vsat_val;
  assign lms_str_start = 1'b0;
  assign lms_str_ready = 1'b0;
  assign lms_div_start = 1'b0;
  assign lms_div_num   = 96'd0;
  assign lms_div_den   = 48'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase = PH_IDLE;
      left  = 0;
      term  = 0;
      core_pre_done      <= 1'b0;
      core_blk_err       <= 32'd0;
      core_whiten_done   <= 1'b0;
      core_whiten_reject <= 1'b0;
      core_run_done      <= 1'b0;
      core_dc_valid      <= 1'b0;
      core_dc_term       <= 6'd0;
      core_dc_re         <= 57'd0;
      core_dc_im         <= 57'd0;
      core_dc_last       <= 1'b0;
    end else begin
      core_pre_done      <= 1'b0;
      core_whiten_done   <= 1'b0;
      core_whiten_reject <= 1'b0;
      core_run_done      <= 1'b0;
      core_dc_valid      <= 1'b0;
      core_dc_last       <= 1'b0;
      if (lms_abort) begin
        core_aborts++;
        phase = PH_IDLE;
      end else if (lms_pre_start) begin
        seen_shift  = lms_shift;
        seen_step   = lms_step;
        seen_passes = lms_passes;
        phase = PH_PRE;
        left  = core_clocks;
      end else if (lms_whiten_start) begin
        phase = PH_WHITEN;
        left  = core_clocks;
      end else if (lms_run_start) begin
        phase = PH_RUN;
        left  = core_clocks;
      end else if (lms_dc_start) begin
        phase = PH_DC;
        left  = dc_hold;
        term  = 0;
      end else if (phase != PH_IDLE) begin
        if (left > 0) begin
          left--;
        end else begin
          case (phase)
            PH_PRE: begin
              core_pre_done <= 1'b1;
              core_blk_err  <= (blk_errs.size() > 0) ? blk_errs.pop_front() : 32'd0;
              phase = PH_IDLE;
            end
            PH_WHITEN: begin
              automatic int outcome = (whiten_outcomes.size() > 0) ? whiten_outcomes.pop_front() : 0;
              if (outcome == 0) core_whiten_done <= 1'b1;
              else core_whiten_reject <= 1'b1;
              phase = PH_IDLE;
            end
            PH_RUN: begin
              core_run_done <= 1'b1;
              phase = PH_IDLE;
            end
            PH_DC: begin
              core_dc_valid <= 1'b1;
              core_dc_term  <= 6'(term);
              core_dc_re    <= dc_re[term][56:0];
              core_dc_im    <= dc_im[term][56:0];
              core_dc_last  <= term == TERMS - 1;
              term++;
              left = (dc_gap > 0) ? $urandom_range(0, dc_gap) : 0;
              if (term == TERMS) phase = PH_IDLE;
            end
            default: phase = PH_IDLE;
          endcase
        end
      end
    end
  end

  wire unused_inputs = ^{aln_str_valid, aln_str_x, aln_str_e0, aln_str_last, div_done, div_quo, div_sat};

endmodule
