// Kogge-Stone adder of two unsigned words, modulo 2^WIDTH.
module tmo_bfg_add #(
    parameter integer WIDTH = 34
) (
    input  wire [WIDTH-1:0] add_a,
    input  wire [WIDTH-1:0] add_b,
    output wire [WIDTH-1:0] add_sum
);

  // The prefix tree is written out because synthesis otherwise builds the
  // final add of a product as a partly rippled chain.
  function integer prefix_levels;
    input integer width;
    integer span;
    begin
      prefix_levels = 0;
      for (span = 1; span < width; span = span * 2) begin
        prefix_levels = prefix_levels + 1;
      end
    end
  endfunction

  localparam integer LEVELS = prefix_levels(WIDTH);

  // GENERATE AND PROPAGATE
  // The last level's propagate bits and top generate bit go unread.
  // verilator lint_off UNUSEDSIGNAL
  wire [(LEVELS+1)*WIDTH-1:0] gen;
  wire [(LEVELS+1)*WIDTH-1:0] prop;
  // verilator lint_on UNUSEDSIGNAL

  assign gen[0+:WIDTH]  = add_a & add_b;
  assign prop[0+:WIDTH] = add_a ^ add_b;

  // PREFIX LEVELS
  genvar level;
  genvar bit_index;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
        localparam integer SPAN = 1 << level;
        localparam integer HERE = level * WIDTH + bit_index;
        localparam integer NEXT = (level + 1) * WIDTH + bit_index;

        if (bit_index < SPAN) begin : g_pass
          assign gen[NEXT]  = gen[HERE];
          assign prop[NEXT] = prop[HERE];
        end else begin : g_merge
          assign gen[NEXT]  = gen[HERE] | (prop[HERE] & gen[HERE-SPAN]);
          assign prop[NEXT] = prop[HERE] & prop[HERE-SPAN];
        end
      end
    end
  endgenerate

  // SUM
  wire [WIDTH-1:0] carry = {gen[LEVELS*WIDTH+:WIDTH-1], 1'b0};

  assign add_sum = prop[0+:WIDTH] ^ carry;

endmodule
