// Square of an unsigned word from its pair products, modulo 2^OUT_W.
module tmo_bfg_sq #(
    parameter integer X_W   = 18,
    parameter integer OUT_W = 36
) (
    input  wire [  X_W-1:0] sq_x_a,  // two equal copies of the operand
    input  wire [  X_W-1:0] sq_x_b,
    output wire [OUT_W-1:0] sq_prod
);

  // x^2 is the sum of x_i at weight 2^(2i) and of x_i x_j at 2^(i+j+1) for
  // every pair i < j. x_i and the pair x_(i-1) x_i share weight 2^(2i), and
  // are put as x_i & ~x_(i-1) there and x_(i-1) x_i one weight up, which
  // takes a bit off the tallest column. The bits of each column are stacked
  // from row 0 up, so the rows are as many as the tallest column. Odd
  // columns read one operand copy and even columns the other, which halves
  // the load on every operand bit.
  function integer pair_first;
    input integer place;
    begin
      pair_first = (place > X_W) ? place - X_W : 0;
    end
  endfunction

  function integer pair_count;
    input integer place;
    integer last;
    begin
      last = (place - 2) / 2;
      if (place < 2 || last < pair_first(place)) begin
        pair_count = 0;
      end else begin
        pair_count = last - pair_first(place) + 1;
      end
    end
  endfunction

  // Pairs left in a column once x_(i-1) x_i has moved up.
  function integer kept_pairs;
    input integer place;
    begin
      if (place % 2 == 0 && place >= 2 && place / 2 < X_W) begin
        kept_pairs = pair_count(place) - 1;
      end else begin
        kept_pairs = pair_count(place);
      end
    end
  endfunction

  // A column holds x_i & ~x_(i-1) (or x_0) when even, and the moved pair when odd.
  function integer has_extra;
    input integer place;
    begin
      if (place % 2 == 0) begin
        has_extra = (place / 2 < X_W) ? 1 : 0;
      end else begin
        has_extra = (place >= 3 && (place - 1) / 2 < X_W) ? 1 : 0;
      end
    end
  endfunction

  function integer row_count;
    input integer width;
    integer place;
    begin
      row_count = 2;
      for (place = 0; place < width; place = place + 1) begin
        if (kept_pairs(place) + has_extra(place) > row_count) begin
          row_count = kept_pairs(place) + has_extra(place);
        end
      end
    end
  endfunction

  localparam integer ROWS = row_count(OUT_W);

  wire [ROWS*OUT_W-1:0] pp_rows;

  // PAIR PRODUCTS
  genvar row;
  genvar column;
  generate
    for (column = 0; column < OUT_W; column = column + 1) begin : g_column
      localparam integer PAIRS = kept_pairs(column);
      localparam integer EXTRA = has_extra(column);
      localparam integer HALF = column / 2;

      // A column reads only the operand bits of its own pairs.
      // verilator lint_off UNUSEDSIGNAL
      wire [X_W-1:0] x = (column % 2 == 1) ? sq_x_a : sq_x_b;
      // verilator lint_on UNUSEDSIGNAL

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam integer LOW = pair_first(column) + row;
        localparam integer HIGH = column - 1 - LOW;

        if (row < PAIRS) begin : g_pair
          assign pp_rows[row*OUT_W+column] = x[LOW] & x[HIGH];
        end else if (row == PAIRS && EXTRA != 0 && column == 0) begin : g_square_first
          assign pp_rows[row*OUT_W+column] = x[0];
        end else if (row == PAIRS && EXTRA != 0 && column % 2 == 0) begin : g_square
          assign pp_rows[row*OUT_W+column] = x[HALF] & ~x[HALF-1];
        end else if (row == PAIRS && EXTRA != 0) begin : g_moved
          assign pp_rows[row*OUT_W+column] = x[HALF-1] & x[HALF];
        end else begin : g_empty
          assign pp_rows[row*OUT_W+column] = 1'b0;
        end
      end
    end
  endgenerate

  // REDUCTION AND FINAL ADD
  wire [2*OUT_W-1:0] reduced;

  tmo_cnv_csa #(
      .ROWS    (ROWS),
      .WIDTH   (OUT_W),
      .LEVELS  (ROWS),
      .OUT_ROWS(2)
  ) u_csa (
      .csa_rows(pp_rows),
      .csa_out (reduced)
  );

  tmo_bfg_add #(
      .WIDTH(OUT_W)
  ) u_add (
      .add_a  (reduced[0+:OUT_W]),
      .add_b  (reduced[OUT_W+:OUT_W]),
      .add_sum(sq_prod)
  );

endmodule
