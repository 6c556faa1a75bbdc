// Model of tmo_aln's control side: a result or a rejection some clocks after the start.
module tb_lms_aln (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        lms_aln_start,
    input  logic        lms_aln_abort,
    output logic        aln_done,
    output logic        aln_reject,
    output logic [ 3:0] aln_reason,
    output logic [ 9:0] aln_lag,
    output logic [21:0] aln_delay,
    output logic [23:0] aln_ginv_re,
    output logic [23:0] aln_ginv_im,
    output logic [31:0] aln_pwr
);

  import tb_lms_pkg::*;

  int left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_done    <= 1'b0;
      aln_reject  <= 1'b0;
      aln_reason  <= 4'd0;
      aln_lag     <= 10'd0;
      aln_delay   <= 22'd0;
      aln_ginv_re <= 24'd0;
      aln_ginv_im <= 24'd0;
      aln_pwr     <= 32'd0;
      left = 0;
    end else begin
      aln_done   <= 1'b0;
      aln_reject <= 1'b0;
      if (lms_aln_abort) begin
        left = 0;
      end else if (lms_aln_start) begin
        left = aln_clocks;
      end else if (left > 0) begin
        left--;
        if (left == 0) begin
          automatic int outcome = (aln_outcomes.size() > 0) ? aln_outcomes.pop_front() : 0;
          aln_lag     <= aln_lag_val;
          aln_delay   <= aln_delay_val;
          aln_ginv_re <= aln_ginv_re_val;
          aln_ginv_im <= aln_ginv_im_val;
          aln_pwr     <= aln_pwr_val;
          if (outcome == 0) begin
            aln_done <= 1'b1;
          end else begin
            aln_reject <= 1'b1;
            aln_reason <= 4'(outcome);
          end
        end
      end
    end
  end

endmodule
