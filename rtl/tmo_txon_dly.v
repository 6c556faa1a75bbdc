// tx_on delay line in samples, advancing with accepted beats.
module tmo_txon_dly (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       txon_beat,
    input  wire       txon_raw,
    input  wire [7:0] txon_delay,
    output wire [1:0] txon_s1
);

  `include "tmo_defs.vh"

  // Past samples, newest in bit 0. A delay of D reaches back D - 1 samples
  // before lane 0, so 255 samples cover the 8-bit setting.
  localparam integer HIST_W = (1 << TMO_TXON_DLY_W) - 1;

  reg  [HIST_W-1:0] history;
  reg  [       1:0] aligned_s1;

  // TAPS
  wire [HIST_W+1:0] line = {history, txon_raw, txon_raw};
  wire [  HIST_W:0] lane1_taps = line[HIST_W:0];
  wire [  HIST_W:0] lane0_taps = line[HIST_W+1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history    <= {HIST_W{1'b0}};
      aligned_s1 <= 2'b00;
    end else if (txon_beat) begin
      history    <= {history[HIST_W-3:0], txon_raw, txon_raw};
      aligned_s1 <= {lane1_taps[txon_delay], lane0_taps[txon_delay]};
    end
  end

  assign txon_s1 = aligned_s1;

endmodule
