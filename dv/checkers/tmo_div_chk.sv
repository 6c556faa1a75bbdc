// Assertions on the shared divider: no start while busy, fixed latency and the saturated result.
module tmo_div_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        div_start,
    input logic        div_busy,
    input logic        div_done,
    input logic [47:0] div_quo,
    input logic        div_sat
);

  `include "tmo_adp_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  // A run may start from a random state, so nothing is checked before the
  // first edge that sees reset low.
  bit seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  default disable iff (!rst_n || !seen_reset);

  a_start_idle :
  assert property (div_start |-> !div_busy)
  else $error("divider started while busy");

  a_latency :
  assert property (div_start |-> ##TMO_ADP_DIV_CLK div_done)
  else $error("divider result not %0d clocks after its start", TMO_ADP_DIV_CLK);

  // clocks since the last start, held at its limit
  int since_start = TMO_ADP_DIV_CLK + 1;

  always @(posedge clk) begin
    if (div_start) begin
      since_start <= 1;
    end else if (since_start <= TMO_ADP_DIV_CLK) begin
      since_start <= since_start + 1;
    end
  end

  a_done_cause :
  assert property (div_done |-> since_start == TMO_ADP_DIV_CLK)
  else $error("divider result without a start %0d clocks before", TMO_ADP_DIV_CLK);

  a_busy :
  assert property (div_start |=> div_busy [* (TMO_ADP_DIV_CLK - 1)] ##1 !div_busy)
  else $error("divider busy does not span the division");

  a_sat_value :
  assert property (div_done && div_sat |-> div_quo == '1)
  else $error("saturated quotient is not all ones");

endmodule

bind tmo_div tmo_div_chk u_div_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .div_start(div_start),
    .div_busy (div_busy),
    .div_done (div_done),
    .div_quo  (div_quo),
    .div_sat  (div_sat)
);
