// Bound checks of the output stage: latency, empty beats, zeroing and bypass.
module tmo_out_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid_s1,
    input logic [63:0] in_data_s1,
    input logic [ 1:0] in_byp_s1,
    input logic [ 1:0] in_txon_s1,
    input logic        in_txen_s1,
    input logic [15:0] in_gain_s1,
    input logic        m_axis_tx_tvalid,
    input logic [63:0] m_axis_tx_tdata,
    input logic [ 1:0] out_sat_s31
);

  localparam int LAT = 31;  // stage 1 to stage 32
  localparam logic [15:0] GAIN_ONE = 16'd16384;

  // SHADOW PIPELINE
  // Entry k holds what stage k+2 should carry. The valid bits reset with the
  // block, because beats in flight at reset are lost.
  typedef struct packed {
    logic [63:0] data;
    logic [1:0]  byp;
    logic [1:0]  txon;
    logic        txen;
    logic [15:0] gain;
  } beat_t;

  logic  [LAT-1:0] shadow_valid;
  beat_t           shadow       [LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid <= {shadow_valid[LAT-2:0], in_valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    shadow[0] <= '{in_data_s1, in_byp_s1, in_txon_s1, in_txen_s1, in_gain_s1};
    for (int k = 1; k < LAT; k++) begin
      shadow[k] <= shadow[k-1];
    end
  end

  wire          valid_s31 = shadow_valid[LAT-2];
  wire   [ 1:0] byp_s31 = shadow[LAT-2].byp;
  wire   [15:0] gain_s31 = shadow[LAT-2].gain;
  wire          valid_s32 = shadow_valid[LAT-1];
  beat_t        beat_s32;

  assign beat_s32 = shadow[LAT-1];

  // LATENCY
  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tx_tvalid == valid_s32)
  else $error("output valid is not the input valid delayed %0d clocks", LAT);

  a_empty_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tx_tvalid |-> m_axis_tx_tdata == '0)
  else $error("output data not zero on an empty beat");

  a_sat_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat_s31 != '0 |-> valid_s31)
  else $error("output saturation flagged on an empty beat");

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane

    // ZEROING
    a_zeroed :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tx_tvalid && !(beat_s32.txon[lane] && beat_s32.txen) |->
        m_axis_tx_tdata[lane*32+:32] == '0)
    else $error("lane %0d not zeroed with tx_on or TX_EN low", lane);

    // BYPASS AT UNIT GAIN
    a_bypass_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tx_tvalid && beat_s32.byp[lane] && beat_s32.gain == GAIN_ONE &&
        beat_s32.txon[lane] && beat_s32.txen |->
        m_axis_tx_tdata[lane*32+:32] == beat_s32.data[lane*32+:32])
    else $error("lane %0d bypass at unit gain is not exact", lane);

    a_bypass_no_sat :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_s31 && byp_s31[lane] && gain_s31 == GAIN_ONE |-> !out_sat_s31[lane])
    else $error("lane %0d bypass at unit gain saturated", lane);
  end

endmodule

bind tmo_out tmo_out_chk u_out_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid_s1     (in_valid_s1),
    .in_data_s1      (in_data_s1),
    .in_byp_s1       (in_byp_s1),
    .in_txon_s1      (in_txon_s1),
    .in_txen_s1      (in_txen_s1),
    .in_gain_s1      (in_gain_s1),
    .m_axis_tx_tvalid(m_axis_tx_tvalid),
    .m_axis_tx_tdata (m_axis_tx_tdata),
    .out_sat_s31     (out_sat_s31)
);
