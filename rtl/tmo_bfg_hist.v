// Sample history that takes in one beat of samples on every valid beat.
module tmo_bfg_hist #(
    parameter integer LANES = 2,
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   hist_en,
    input  wire [LANES*WIDTH-1:0] hist_cur,   // newest sample on top
    output wire [DEPTH*WIDTH-1:0] hist_next,  // contents after this clock
    output reg  [DEPTH*WIDTH-1:0] hist_q      // oldest sample at bit 0
);

  wire [DEPTH*WIDTH-1:0] hist_shifted;

  generate
    if (DEPTH > LANES) begin : g_keep
      assign hist_shifted = {hist_cur, hist_q[DEPTH*WIDTH-1:LANES*WIDTH]};
    end else begin : g_refill
      assign hist_shifted = hist_cur[LANES*WIDTH-1-:DEPTH*WIDTH];
    end
  endgenerate

  assign hist_next = hist_en ? hist_shifted : hist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= {DEPTH * WIDTH{1'b0}};
    end else begin
      hist_q <= hist_next;
    end
  end

endmodule
