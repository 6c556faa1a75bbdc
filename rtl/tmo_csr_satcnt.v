// Saturating count of lane events, cleared by a host write.
module tmo_csr_satcnt #(
    parameter integer LANES = 2,
    parameter integer CNT_W = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             sat_clear,
    input  wire [LANES-1:0] sat_lanes,
    output wire [CNT_W-1:0] sat_count
);

  localparam integer STEP_W = $clog2(LANES + 1);

  reg     [ LANES-1:0] lanes_q;
  reg     [ CNT_W-1:0] count_q;
  reg     [STEP_W-1:0] step;
  integer              lane;

  // LANES SET THIS CLOCK
  always @* begin
    step = {STEP_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      step = step + {{(STEP_W - 1) {1'b0}}, lanes_q[lane]};
    end
  end

  wire [CNT_W:0] count_sum = {1'b0, count_q} + {{(CNT_W + 1 - STEP_W) {1'b0}}, step};

  // COUNT
  // A clear also drops the lanes sampled with it, so events in the clock of
  // the write are not counted.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_q <= {LANES{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else if (sat_clear) begin
      lanes_q <= {LANES{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else begin
      lanes_q <= sat_lanes;
      count_q <= count_sum[CNT_W] ? {CNT_W{1'b1}} : count_sum[CNT_W-1:0];
    end
  end

  assign sat_count = count_q;

endmodule
