// Capture RAM macro for gate-level runs, with the behaviour of the RAM wrapper's own array.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  localparam integer DEPTH = 2048;
  localparam integer WIDTH = 39;

  // The platform's own model ORs a write into the old word and clears the
  // read data in clocks without an access, so it does not stand for the
  // array that the RTL runs simulate. This one replaces the word on a write
  // and holds the read data until the next read.
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rdata <= mem[addr_in];
      end
    end
  end

  assign rd_out = rdata;

endmodule
