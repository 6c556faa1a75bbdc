// Levels of 3:2 carry-save compressors on unsigned rows, modulo 2^WIDTH.
module tmo_cnv_csa #(
    parameter integer ROWS     = 3,
    parameter integer WIDTH    = 40,
    parameter integer LEVELS   = 3,   // at most, fewer once two rows are left
    parameter integer OUT_ROWS = 2    // rows after LEVELS levels, as the caller counts them
) (
    input  wire [    ROWS*WIDTH-1:0] csa_rows,
    output wire [OUT_ROWS*WIDTH-1:0] csa_out
);

  // LEVEL SIZES
  // Each level takes its rows in groups of three through full adders and
  // passes the one or two left over, so a level of n rows leaves
  // 2 * (n / 3) + n % 3.
  function integer level_rows;
    input integer rows;
    input integer depth;
    integer step;
    begin
      level_rows = rows;
      for (step = 0; step < depth; step = step + 1) begin
        level_rows = 2 * (level_rows / 3) + level_rows % 3;
      end
    end
  endfunction

  function integer level_count;
    input integer rows;
    integer left;
    begin
      level_count = 0;
      left = rows;
      while (left > 2) begin
        left = 2 * (left / 3) + left % 3;
        level_count = level_count + 1;
      end
    end
  endfunction

  function integer level_base;
    input integer rows;
    input integer depth;
    integer step;
    begin
      level_base = 0;
      for (step = 0; step < depth; step = step + 1) begin
        level_base = level_base + level_rows(rows, step);
      end
    end
  endfunction

  localparam integer NEEDED = level_count(ROWS);
  localparam integer DONE = (LEVELS < NEEDED) ? LEVELS : NEEDED;
  localparam integer TOTAL = level_base(ROWS, DONE + 1);
  localparam integer LAST = level_base(ROWS, DONE);

  wire [TOTAL*WIDTH-1:0] row;

  assign row[0+:ROWS*WIDTH] = csa_rows;

  // FULL-ADDER LEVELS
  genvar level;
  genvar group;

  generate
    for (level = 0; level < DONE; level = level + 1) begin : g_level
      localparam integer IN_BASE = level_base(ROWS, level);
      localparam integer IN_ROWS = level_rows(ROWS, level);
      localparam integer OUT_BASE = level_base(ROWS, level + 1);
      localparam integer GROUPS = IN_ROWS / 3;
      localparam integer LEFT = IN_ROWS % 3;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] a = row[(IN_BASE+3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] b = row[(IN_BASE+3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] c = row[(IN_BASE+3*group+2)*WIDTH+:WIDTH];
        wire [WIDTH-2:0] low_a = a[WIDTH-2:0];
        wire [WIDTH-2:0] low_b = b[WIDTH-2:0];
        wire [WIDTH-2:0] low_c = c[WIDTH-2:0];
        wire [WIDTH-2:0] majority = (low_a & low_b) | (low_a & low_c) | (low_b & low_c);

        // The carry out of the top column is dropped, which is the modulo.
        assign row[(OUT_BASE+2*group)*WIDTH+:WIDTH]   = a ^ b ^ c;
        assign row[(OUT_BASE+2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
      end

      if (LEFT > 0) begin : g_pass
        assign row[(OUT_BASE+2*GROUPS)*WIDTH+:LEFT*WIDTH] =
            row[(IN_BASE+3*GROUPS)*WIDTH+:LEFT*WIDTH];
      end
    end
  endgenerate

  assign csa_out = row[LAST*WIDTH+:OUT_ROWS*WIDTH];

endmodule
