// Convolution: coefficient banks, three-multiply complex products and adder trees.
module tmo_cnv #(
    parameter integer CROSS_EN = 1
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 bfg_valid_s18,
    input  wire [         63:0] bfg_data_s18,
    input  wire [          1:0] bfg_bank_s17,
    input  wire [2*47*55-1:0]   bfg_terms_s18,
    output wire [         63:0] cnv_data_s27,
    output wire [          1:0] cnv_sat_s27,
    input  wire [          1:0] in_bank_lock,
    // host write and read
    input  wire                 csr_cf_we,
    input  wire                 csr_cf_bank,
    input  wire [          5:0] csr_cf_addr,
    input  wire                 csr_cf_im,
    input  wire [         17:0] csr_cf_data,
    input  wire                 csr_cf_rd_req,
    input  wire                 csr_cf_rd_bank,
    input  wire [          5:0] csr_cf_rd_addr,
    input  wire                 csr_cf_rd_im,
    output wire                 cnv_cf_rd_valid,
    output wire [         17:0] cnv_cf_rd_data,
    // engine write and read
    input  wire                 eng_cf_we,
    input  wire                 eng_cf_bank,
    input  wire [          5:0] eng_cf_addr,
    input  wire [         17:0] eng_cf_re,
    input  wire [         17:0] eng_cf_im,
    input  wire                 eng_cf_rd_req,
    input  wire                 eng_cf_rd_bank,
    input  wire [          5:0] eng_cf_rd_addr,
    output wire                 cnv_eng_rd_valid,
    output wire [         35:0] cnv_eng_rd_data
);

  `include "tmo_defs.vh"

endmodule
