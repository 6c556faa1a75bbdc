// Registered carry-save reduction: up to three 3:2 levels a stage, down to two rows.
module tmo_cnv_tree #(
    parameter integer ROWS   = 32,
    parameter integer WIDTH  = 40,
    parameter integer STAGES = 3
) (
    input  wire                  clk,
    input  wire [ROWS*WIDTH-1:0] tree_rows,
    output wire [   2*WIDTH-1:0] tree_out    // sum and carry rows, registered STAGES times
);

  `include "tmo_defs.vh"

  // A level of n rows leaves 2 * (n / 3) + n % 3.
  function integer level_rows;
    input integer rows;
    input integer level;
    integer step;
    begin
      level_rows = rows;
      for (step = 0; step < level; step = step + 1) begin
        level_rows = 2 * (level_rows / 3) + level_rows % 3;
      end
    end
  endfunction

  function integer stage_base;
    input integer rows;
    input integer depth;
    integer step;
    begin
      stage_base = 0;
      for (step = 0; step < depth; step = step + 1) begin
        stage_base = stage_base + level_rows(rows, TMO_CSA_LEVELS * step);
      end
    end
  endfunction

  localparam integer TOTAL = stage_base(ROWS, STAGES + 1);
  localparam integer LAST = stage_base(ROWS, STAGES);
  localparam integer LAST_ROWS = level_rows(ROWS, TMO_CSA_LEVELS * STAGES);

  // Stage s reads its rows at stage_base(s) and writes its registers at
  // stage_base(s + 1).
  wire [TOTAL*WIDTH-1:0] row;

  assign row[0+:ROWS*WIDTH] = tree_rows;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam integer IN_ROWS = level_rows(ROWS, TMO_CSA_LEVELS * stage);
      localparam integer OUT_ROWS = level_rows(ROWS, TMO_CSA_LEVELS * (stage + 1));
      localparam integer IN_BASE = stage_base(ROWS, stage);
      localparam integer OUT_BASE = stage_base(ROWS, stage + 1);

      wire [OUT_ROWS*WIDTH-1:0] reduced;
      reg  [OUT_ROWS*WIDTH-1:0] reduced_q;

      tmo_cnv_csa #(
          .ROWS    (IN_ROWS),
          .WIDTH   (WIDTH),
          .LEVELS  (TMO_CSA_LEVELS),
          .OUT_ROWS(OUT_ROWS)
      ) u_csa (
          .csa_rows(row[IN_BASE*WIDTH+:IN_ROWS*WIDTH]),
          .csa_out (reduced)
      );

      always @(posedge clk) begin
        reduced_q <= reduced;
      end

      assign row[OUT_BASE*WIDTH+:OUT_ROWS*WIDTH] = reduced_q;
    end
  endgenerate

  // OUTPUT
  // The caller sizes STAGES so that at most two rows are left.
  generate
    if (LAST_ROWS == 2) begin : g_two
      assign tree_out = row[LAST*WIDTH+:2*WIDTH];
    end else begin : g_one
      assign tree_out = {{WIDTH{1'b0}}, row[LAST*WIDTH+:WIDTH]};
    end
  endgenerate

endmodule
