// Write sequence of one capture stream into its two RAMs, with the stream's lead.
module tmo_cap_wr #(
    parameter integer ADDR_W = 11,
    parameter integer WIDTH  = 39
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              wr_clear,     // a new block is armed
    input  wire              wr_load,      // a beat that may belong to the block
    input  wire              wr_beat,      // the beat belongs to the block
    input  wire              wr_keep,      // the block goes on, so the beat is written
    input  wire              wr_odd,       // sample 0 is on lane 1
    input  wire [ WIDTH-1:0] wr_lane0,
    input  wire [ WIDTH-1:0] wr_lane1,
    output wire [       1:0] wr_lanes,     // lanes of the next beat that belong to the block
    output wire              wr_complete,  // every sample of the block is in the write registers
    output wire              wr_we0,       // RAM 0 takes the even samples
    output wire [ADDR_W-1:0] wr_addr0,
    output wire [ WIDTH-1:0] wr_data0,
    output wire              wr_we1,       // RAM 1 takes the odd samples
    output wire [ADDR_W-1:0] wr_addr1,
    output wire [ WIDTH-1:0] wr_data1,
    output reg  [       3:0] wr_exp        // 8-bit normalization shift
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  localparam integer COUNT_W = ADDR_W + 1;
  localparam integer S_W = TMO_SAMPLE_W;
  localparam integer MAG_W = TMO_SAMPLE_W - 1;
  localparam integer EXP_W = TMO_ADP_EXP_W;
  localparam integer EXP_MSB = TMO_ADP_C8_MSB;
  localparam [COUNT_W-1:0] LAST_EVEN = {1'b0, {ADDR_W{1'b1}}};
  localparam [COUNT_W-1:0] LAST_ODD = {1'b1, {ADDR_W{1'b0}}};

  // BEAT COUNT AND LANES
  // An odd block starts on lane 1 of its first beat and ends on lane 0 of an
  // extra beat. Lane 1 then feeds RAM 0 and lane 0 feeds RAM 1. Only the
  // write enables wait for wr_keep, which comes late in the clock, because a
  // block that stops is not read and the count restarts at the next arm.
  reg  [COUNT_W-1:0] beats;
  reg                complete;

  wire               first = beats == {COUNT_W{1'b0}};
  wire               last = wr_odd ? beats == LAST_ODD : beats == LAST_EVEN;
  wire               lane0_in = ~(wr_odd & first);
  wire               lane1_in = ~(wr_odd & last);
  wire               put0 = wr_odd ? lane1_in : lane0_in;
  wire               put1 = wr_odd ? lane0_in : lane1_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats    <= {COUNT_W{1'b0}};
      complete <= 1'b0;
    end else if (wr_clear) begin
      beats    <= {COUNT_W{1'b0}};
      complete <= 1'b0;
    end else if (wr_beat) begin
      beats    <= beats + 1'b1;
      complete <= complete | last;
    end
  end

  // WRITE REGISTERS
  // The lanes are registered as they come and swapped behind the registers,
  // so the start match, which is late in the clock, reaches only the enables
  // and the lane order bit. A load that is not a beat of the block writes
  // nothing. On an odd block RAM 1 writes word n - 1 on beat n, which is the
  // word number of the beat before.
  reg              we0;
  reg              we1;
  reg              odd;
  reg [ADDR_W-1:0] word;
  reg [ADDR_W-1:0] word_prev;
  reg [ WIDTH-1:0] lane0;
  reg [ WIDTH-1:0] lane1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we0 <= 1'b0;
      we1 <= 1'b0;
      odd <= 1'b0;
    end else begin
      we0 <= wr_beat & wr_keep & put0;
      we1 <= wr_beat & wr_keep & put1;
      odd <= wr_odd;
    end
  end

  always @(posedge clk) begin
    if (wr_load) begin
      word      <= beats[ADDR_W-1:0];
      word_prev <= word;
      lane0     <= wr_lane0;
      lane1     <= wr_lane1;
    end
  end

  wire [ADDR_W-1:0] addr0 = word;
  wire [ADDR_W-1:0] addr1 = odd ? word_prev : word;
  wire [ WIDTH-1:0] data0 = odd ? lane1 : lane0;
  wire [ WIDTH-1:0] data1 = odd ? lane0 : lane1;

  // LEAD
  function [MAG_W-1:0] magnitude;
    input [S_W-1:0] value;
    begin
      magnitude = value[MAG_W-1:0] ^ {MAG_W{value[S_W-1]}};
    end
  endfunction

  wire [MAG_W-1:0] mag0 = magnitude(data0[S_W-1:0]) | magnitude(data0[2*S_W-1:S_W]);
  wire [MAG_W-1:0] mag1 = magnitude(data1[S_W-1:0]) | magnitude(data1[2*S_W-1:S_W]);
  reg  [MAG_W-1:0] lead_bits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_bits <= {MAG_W{1'b0}};
    end else if (wr_clear) begin
      lead_bits <= {MAG_W{1'b0}};
    end else begin
      lead_bits <= lead_bits | ({MAG_W{we0}} & mag0) | ({MAG_W{we1}} & mag1);
    end
  end

  // SHIFT, max(0, lead - 6)
  integer pos;

  always @* begin
    wr_exp = {EXP_W{1'b0}};
    for (pos = EXP_MSB + 1; pos < MAG_W; pos = pos + 1) begin
      if (lead_bits[pos]) begin
        wr_exp = pos[EXP_W-1:0] - EXP_MSB[EXP_W-1:0];
      end
    end
  end

  // OUTPUTS
  assign wr_lanes    = {lane1_in, lane0_in};
  assign wr_complete = complete;
  assign wr_we0      = we0;
  assign wr_addr0    = addr0;
  assign wr_data0    = data0;
  assign wr_we1      = we1;
  assign wr_addr1    = addr1;
  assign wr_data1    = data1;

endmodule
