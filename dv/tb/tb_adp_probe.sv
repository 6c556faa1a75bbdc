// Copies the open engine steps of tmo_lms to the testbench package.
module tb_adp_probe (
    input logic lms_cap_arm,
    input logic eng_cf_we,
    input logic eng_push_req
);

  initial tb_pkg::tb_probe_bound = 1'b1;

  always @(lms_cap_arm or eng_cf_we or eng_push_req) begin
    tb_pkg::tb_probe_arm  = lms_cap_arm === 1'b1;
    tb_pkg::tb_probe_we   = eng_cf_we === 1'b1;
    tb_pkg::tb_probe_push = eng_push_req === 1'b1;
  end

endmodule

bind tmo_lms tb_adp_probe u_tb_adp_probe (
    .lms_cap_arm (lms_cap_arm),
    .eng_cf_we   (eng_cf_we),
    .eng_push_req(eng_push_req)
);
