// Saturation counter at a narrow width, so that its stop is reached.
`timescale 1ns / 1ps

module tb_tmo_csr_satcnt;

  // The register counts at 32 bits. Four bits reach the same stop at all ones
  // within a few clocks.
  localparam int LANES = 2;
  localparam int CNT_W = 4;
  localparam int CLOCKS = 4000;
  localparam longint unsigned STOP = (64'd1 << CNT_W) - 1;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             sat_clear = 1'b0;
  logic [LANES-1:0] sat_lanes = '0;
  logic [CNT_W-1:0] sat_count;

  tmo_csr_satcnt #(
      .LANES(LANES),
      .CNT_W(CNT_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .sat_clear(sat_clear),
      .sat_lanes(sat_lanes),
      .sat_count(sat_count)
  );

  always #1 clk = ~clk;

  // REFERENCE
  // Lanes are counted one clock after they are sampled, up to all ones. A
  // clear empties the count and drops the lanes sampled with it.
  longint unsigned expected;
  int              pending;
  int              n_pass = 0;
  int              n_fail = 0;
  int              stops = 0;
  int              overshoots = 0;

  function automatic int ones(logic [LANES-1:0] lanes);
    int total = 0;
    for (int lane = 0; lane < LANES; lane++) total += lanes[lane];
    return total;
  endfunction

  task automatic check(string what);
    if (longint'(sat_count) == expected) n_pass++;
    else begin
      n_fail++;
      $display("FAIL %s: count %0d, expected %0d", what, sat_count, expected);
    end
  endtask

  // STIMULUS
  // Runs of busy lanes fill the counter, and clears come at random, some of
  // them with lanes set in the same clock.
  int unsigned seed = 1;
  int          busy_pct;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    expected = 0;
    pending  = 0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;

    for (int clock = 0; clock < CLOCKS; clock++) begin
      if (clock % 200 == 0) busy_pct = $urandom_range(10, 100);
      @(negedge clk);
      check("count");
      sat_clear = ($urandom_range(0, 99) < 2);
      sat_lanes = '0;
      for (int lane = 0; lane < LANES; lane++) sat_lanes[lane] = ($urandom_range(0, 99) < busy_pct);
      @(posedge clk);
      #0.1;
      if (sat_clear) begin
        expected = 0;
        pending  = 0;
      end else begin
        if (expected + pending > STOP) overshoots++;
        expected = (expected + pending > STOP) ? STOP : expected + pending;
        if (expected == STOP) stops++;
        pending = ones(sat_lanes);
      end
    end

    // Reset in mid-count empties it
    @(negedge clk);
    rst_n = 1'b0;
    #0.2 expected = 0;
    check("reset");
    @(negedge clk);
    rst_n = 1'b1;

    if (stops == 0 || overshoots == 0) begin
      n_fail++;
      $display("FAIL the counter was never driven past its stop (%0d stops, %0d overshoots)", stops,
               overshoots);
    end
    $display("tmo_csr_satcnt: %0d clocks at the stop, %0d sums past it", stops, overshoots);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tmo_csr_satcnt unit test failed");
    $finish;
  end

endmodule
