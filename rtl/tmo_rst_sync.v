// Reset synchronizer: asserts asynchronously, releases on the second clock edge.
module tmo_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg [1:0] rst_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_pipe <= 2'b00;
    end else begin
      rst_pipe <= {rst_pipe[0], 1'b1};
    end
  end

  assign rst_sync_n = rst_pipe[1];

endmodule
