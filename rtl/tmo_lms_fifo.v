// Small first-in first-out buffer in flops with the head word always on the output.
module tmo_lms_fifo #(
    parameter integer WIDTH = 40,
    parameter integer PTR_W = 2,
    parameter integer DEPTH = 1 << PTR_W  // pointers wrap, so the depth is a power of two
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_clear,
    input  wire             fifo_push,
    input  wire [WIDTH-1:0] fifo_wdata,
    input  wire             fifo_pop,
    output wire [WIDTH-1:0] fifo_head,
    output wire             fifo_empty,
    output wire             fifo_full,
    output wire [  PTR_W:0] fifo_count
);

  reg [DEPTH*WIDTH-1:0] words;
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [PTR_W:0] count;

  wire do_push = fifo_push & ~fifo_full;
  wire do_pop = fifo_pop & ~fifo_empty;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {(PTR_W + 1) {1'b0}};
    end else if (fifo_clear) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (do_pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + {{PTR_W{1'b0}}, do_push} - {{PTR_W{1'b0}}, do_pop};
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (do_push) begin
      words[wr_ptr*WIDTH+:WIDTH] <= fifo_wdata;
    end
  end

  assign fifo_head  = words[rd_ptr*WIDTH+:WIDTH];
  assign fifo_empty = (count == {(PTR_W + 1) {1'b0}});
  assign fifo_full  = (count == DEPTH[PTR_W:0]);
  assign fifo_count = count;

endmodule
