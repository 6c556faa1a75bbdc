// Two-stage read mux over both coefficient banks.
module tmo_cnv_rd #(
    parameter integer TERMS  = 47,
    parameter integer DATA_W = 18
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cnv_rd_req,
    input  wire                      cnv_rd_bank,
    input  wire [               5:0] cnv_rd_addr,
    input  wire [2*TERMS*DATA_W-1:0] cnv_rd_entry,  // bank 1 above bank 0
    output reg                       cnv_rd_valid,
    output reg  [        DATA_W-1:0] cnv_rd_data
);

  // GROUPS
  // The first stage picks one of 32 terms in each half of each bank. Terms
  // past the end of a bank are padded with zero, so an absent address reads
  // as zero without a compare.
  localparam integer GROUP = 32;
  localparam integer GROUPS = 4;  // {bank, address bit 5}

  wire [GROUPS*GROUP*DATA_W-1:0] padded;

  genvar group;
  genvar slot;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      for (slot = 0; slot < GROUP; slot = slot + 1) begin : g_slot
        localparam integer TERM = (group % 2) * GROUP + slot;
        localparam integer BANK = group / 2;
        if (TERM < TERMS) begin : g_term
          assign padded[(group*GROUP+slot)*DATA_W+:DATA_W] =
              cnv_rd_entry[(BANK*TERMS+TERM)*DATA_W+:DATA_W];
        end else begin : g_absent
          assign padded[(group*GROUP+slot)*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        end
      end
    end
  endgenerate

  // FIRST STAGE
  reg                      req_p1;
  reg  [              1:0] group_p1;
  wire [GROUPS*DATA_W-1:0] cand_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_p1 <= 1'b0;
    end else begin
      req_p1 <= cnv_rd_req;
    end
  end

  always @(posedge clk) begin
    if (cnv_rd_req) begin
      group_p1 <= {cnv_rd_bank, cnv_rd_addr[5]};
    end
  end

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_cand
      wire [GROUP*DATA_W-1:0] entries = padded[group*GROUP*DATA_W+:GROUP*DATA_W];
      reg  [      DATA_W-1:0] cand;

      always @(posedge clk) begin
        if (cnv_rd_req) begin
          cand <= entries[cnv_rd_addr[4:0]*DATA_W+:DATA_W];
        end
      end

      assign cand_p1[group*DATA_W+:DATA_W] = cand;
    end
  endgenerate

  // SECOND STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnv_rd_valid <= 1'b0;
      cnv_rd_data  <= {DATA_W{1'b0}};
    end else begin
      cnv_rd_valid <= req_p1;
      if (req_p1) begin
        cnv_rd_data <= cand_p1[group_p1*DATA_W+:DATA_W];
      end
    end
  end

endmodule
