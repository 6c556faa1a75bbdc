// The tmo_lms unit testbench in a build without cross terms.
`timescale 1ns / 1ps

module tb_tmo_lms_nocross;

  tb_tmo_lms #(
      .CROSS_EN(0)
  ) u_tb ();

endmodule
