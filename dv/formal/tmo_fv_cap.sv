// Proof harness: a capture block writes every RAM address exactly once, at a small block size.
module tmo_fv_cap #(
    parameter integer ADDR_W = 3
) (
    input wire              clk,
    input wire              rst_n,
    input wire              wr_clear,
    input wire              wr_load,
    input wire              wr_beat,
    input wire              wr_keep,
    input wire              wr_odd,
    input wire [      38:0] wr_lane0,
    input wire [      38:0] wr_lane1,
    input wire [ADDR_W-1:0] watch_addr
);

  localparam integer COUNT_W = ADDR_W + 2;
  localparam [COUNT_W-1:0] SAMPLES = 2 ** (ADDR_W + 1);

  wire              wr_complete;
  wire              wr_we0;
  wire              wr_we1;
  wire [ADDR_W-1:0] wr_addr0;
  wire [ADDR_W-1:0] wr_addr1;

  tmo_cap_wr #(
      .ADDR_W(ADDR_W),
      .WIDTH (39)
  ) u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_clear   (wr_clear),
      .wr_load    (wr_load),
      .wr_beat    (wr_beat),
      .wr_keep    (wr_keep),
      .wr_odd     (wr_odd),
      .wr_lane0   (wr_lane0),
      .wr_lane1   (wr_lane1),
      .wr_lanes   (),
      .wr_complete(wr_complete),
      .wr_we0     (wr_we0),
      .wr_addr0   (wr_addr0),
      .wr_data0   (),
      .wr_we1     (wr_we1),
      .wr_addr1   (wr_addr1),
      .wr_data1   (),
      .wr_exp     ()
  );

  // RESET IN THE FIRST CLOCK ONLY
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // BLOCK STATE, AS tmo_cap DRIVES IT
  // An arm stops the old block in its own clock, the lane order is fixed by
  // the first beat, a stopped block takes no more beats until the next arm,
  // and once the first beat is in, every load is a beat until the block is
  // complete.
  reg              block_on = 1'b0;
  reg              stopped = 1'b0;
  reg              odd_q = 1'b0;
  reg [COUNT_W-1:0] beats_seen = {COUNT_W{1'b0}};
  reg [ADDR_W-1:0] watch_q;

  always @(posedge clk) begin
    watch_q <= watch_addr;
    if (!rst_n || wr_clear) begin
      block_on   <= 1'b0;
      stopped    <= 1'b0;
      beats_seen <= {COUNT_W{1'b0}};
    end else begin
      if (wr_beat) begin
        block_on   <= 1'b1;
        odd_q      <= block_on ? odd_q : wr_odd;
        beats_seen <= beats_seen + 1'b1;
      end
      if (wr_beat && !wr_keep) begin
        stopped <= 1'b1;
      end
    end
  end

  always @* begin
    assume (rst_n == started);
    if (started) begin
      assume (watch_addr == watch_q);
    end
    assume (!wr_beat || wr_load);
    assume (!(wr_clear && wr_keep));
    if (!wr_clear) begin
      assume (!(block_on && wr_beat && wr_odd != odd_q));
      assume (!(stopped && wr_beat));
      assume (!(wr_complete && wr_beat));
      assume (!(block_on && !wr_complete && wr_load && !wr_beat));
    end
  end

  // WRITES TO THE WATCHED ADDRESS
  reg [1:0] hits0 = 2'd0;
  reg [1:0] hits1 = 2'd0;
  reg       done_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || wr_clear) begin
      hits0 <= 2'd0;
      hits1 <= 2'd0;
    end else begin
      if (wr_we0 && wr_addr0 == watch_addr && hits0 != 2'd3) begin
        hits0 <= hits0 + 2'd1;
      end
      if (wr_we1 && wr_addr1 == watch_addr && hits1 != 2'd3) begin
        hits1 <= hits1 + 2'd1;
      end
    end
    done_q <= rst_n & ~wr_clear & wr_complete;
  end

  // PROPERTIES
  // The last write lands in the first clock that shows the block complete.
  always @(posedge clk) begin
    if (started) begin
      assert (hits0 <= 2'd1 && hits1 <= 2'd1);
      assert (!wr_complete || beats_seen == SAMPLES / 2 + {{(COUNT_W - 1) {1'b0}}, odd_q});
      if (done_q && !stopped) begin
        assert (hits0 == 2'd1 && hits1 == 2'd1);
      end
    end
  end

endmodule
