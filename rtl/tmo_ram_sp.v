// Single-port RAM: one access per clock, read data in the clock after the read.
module tmo_ram_sp #(
    parameter integer DEPTH  = 2048,
    parameter integer ADDR_W = 11,
    parameter integer WIDTH  = 39
) (
    input  wire              clk,
    input  wire              ram_ce,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  // MACRO SELECTION
  // The platform's model of the macro ORs a write into the old word, so
  // simulation never defines TMO_RAM_MACRO and always runs the array below.
`ifdef TMO_RAM_MACRO
  localparam integer MACRO_DEPTH = 2048;
  localparam integer MACRO_ADDR_W = 11;
  localparam integer MACRO_WIDTH = 39;
  localparam integer USE_MACRO = (DEPTH == MACRO_DEPTH) && (ADDR_W == MACRO_ADDR_W) &&
      (WIDTH == MACRO_WIDTH);
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
`ifdef TMO_RAM_MACRO
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ram_ce),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (ram_wdata),
          .rd_out (ram_rdata)
      );
`endif
    end else begin : g_array
      localparam integer FIRST_WORD = 0;
      localparam integer LAST_WORD = DEPTH - 1;

      reg [WIDTH-1:0] mem[FIRST_WORD:LAST_WORD];
      reg [WIDTH-1:0] rdata;

      always @(posedge clk) begin
        if (ram_ce) begin
          if (ram_we) begin
            mem[ram_addr] <= ram_wdata;
          end else begin
            rdata <= mem[ram_addr];
          end
        end
      end

      assign ram_rdata = rdata;
    end
  endgenerate

endmodule
