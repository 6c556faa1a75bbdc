// Model of the coefficient banks as the engine sees them: two-clock reads, writes dropped when locked.
module tb_lms_cnv #(
    parameter int TERMS = 47
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [ 1:0] in_bank_lock,
    input  logic        eng_cf_we,
    input  logic        eng_cf_bank,
    input  logic [ 5:0] eng_cf_addr,
    input  logic [17:0] eng_cf_re,
    input  logic [17:0] eng_cf_im,
    input  logic        eng_cf_rd_req,
    input  logic        eng_cf_rd_bank,
    input  logic [ 5:0] eng_cf_rd_addr,
    output logic        cnv_eng_rd_valid,
    output logic [35:0] cnv_eng_rd_data
);

  import tb_lms_pkg::*;

  logic        p1_valid;
  logic [35:0] p1_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid         <= 1'b0;
      cnv_eng_rd_valid <= 1'b0;
      cnv_eng_rd_data  <= 36'd0;
    end else begin
      p1_valid         <= eng_cf_rd_req;
      cnv_eng_rd_valid <= p1_valid;
      if (eng_cf_rd_req) begin
        p1_data <= (eng_cf_rd_addr < TERMS) ?
            {bank_im[eng_cf_rd_bank][eng_cf_rd_addr], bank_re[eng_cf_rd_bank][eng_cf_rd_addr]} : 36'd0;
      end
      if (p1_valid) cnv_eng_rd_data <= p1_data;
      if (eng_cf_we) begin
        if (in_bank_lock[eng_cf_bank] || eng_cf_addr >= TERMS) begin
          cf_dropped++;
        end else begin
          bank_re[eng_cf_bank][eng_cf_addr] = eng_cf_re;
          bank_im[eng_cf_bank][eng_cf_addr] = eng_cf_im;
          cf_writes[eng_cf_bank]++;
        end
      end
    end
  end

endmodule
