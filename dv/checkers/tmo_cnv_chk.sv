// Bound checks of the coefficient banks, lane coefficient registers, read ports and the 40-bit sum.
module tmo_cnv_chk #(
    parameter integer CROSS_EN = 1,
    parameter integer TERMS    = (CROSS_EN != 0) ? 47 : 35
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  bfg_valid_s18,
    input logic [           1:0] bfg_bank_s17,
    input logic [           1:0] in_bank_lock,
    input logic [           1:0] cnv_sat_s27,
    input logic                  valid_s26,
    // read ports
    input logic                  csr_cf_rd_req,
    input logic                  csr_cf_rd_bank,
    input logic [           5:0] csr_cf_rd_addr,
    input logic                  csr_cf_rd_im,
    input logic                  cnv_cf_rd_valid,
    input logic [          17:0] cnv_cf_rd_data,
    input logic                  eng_cf_rd_req,
    input logic                  eng_cf_rd_bank,
    input logic [           5:0] eng_cf_rd_addr,
    input logic                  cnv_eng_rd_valid,
    input logic [          35:0] cnv_eng_rd_data,
    // bank state
    input logic [   2*TERMS-1:0] re_we,
    input logic [   2*TERMS-1:0] im_we,
    input logic [   2*TERMS-1:0] sum_pend_q,
    input logic [2*TERMS*18-1:0] bank_re_q,
    input logic [2*TERMS*18-1:0] bank_im_q,
    input logic [2*TERMS*19-1:0] bank_sum_q,
    input logic [2*TERMS*19-1:0] bank_diff_q,
    input logic [2*TERMS*56-1:0] coef_s18,
    // datapath
    input logic [     2*47*55-1:0] bfg_terms_s18,
    input logic [            63:0] bfg_data_s18,
    input logic [         4*40-1:0] acc_s26          // {im, re} of each lane
);

  `include "tmo_defs.vh"

  localparam integer SLOT_W = 56;
  localparam integer BANK_W = TERMS * SLOT_W;
  localparam integer RD_LAT = 2;
  localparam integer CNV_LAT = 9;  // stage 18 to stage 27

  // WARM-UP
  // Checks that look back are held off until the window lies after reset.
  localparam int WARM = 63;
  int cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles <= 0;
    end else if (cycles < WARM) begin
      cycles <= cycles + 1;
    end
  end

  // EXPECTED CONTENTS
  logic [2*BANK_W-1:0] slot;
  logic [2*TERMS*19-1:0] sum_expect;
  logic [2*TERMS*19-1:0] diff_expect;
  logic [1:0][TERMS-1:0] bank_we;
  logic [1:0][TERMS-1:0] bank_pend;

  always_comb begin
    for (int e = 0; e < 2 * TERMS; e++) begin
      logic signed [18:0] re;
      logic signed [18:0] im;
      re = 19'(signed'(bank_re_q[e*18+:18]));
      im = 19'(signed'(bank_im_q[e*18+:18]));
      sum_expect[e*19+:19] = im + re;
      diff_expect[e*19+:19] = im - re;
      slot[e*SLOT_W+:SLOT_W] = {bank_sum_q[e*19+:19], bank_diff_q[e*19+:19], bank_re_q[e*18+:18]};
    end
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < TERMS; t++) begin
        bank_we[b][t]   = re_we[b*TERMS+t] | im_we[b*TERMS+t];
        bank_pend[b][t] = sum_pend_q[b*TERMS+t];
      end
    end
  end

  function automatic logic [17:0] part(input logic bank, input logic [5:0] addr, input logic im);
    int e;
    if (int'(addr) >= TERMS) return '0;
    e = int'(bank) * TERMS + int'(addr);
    return im ? bank_im_q[e*18+:18] : bank_re_q[e*18+:18];
  endfunction

  logic [17:0] host_expect;
  logic [35:0] eng_expect;

  always_comb begin
    host_expect = part(csr_cf_rd_bank, csr_cf_rd_addr, csr_cf_rd_im);
    eng_expect = {
      part(eng_cf_rd_bank, eng_cf_rd_addr, 1'b1), part(eng_cf_rd_bank, eng_cf_rd_addr, 1'b0)
    };
  end

  // ONE BANK PER SAMPLE
  // Every lane register holds exactly the bank that its tag named one clock
  // before, for all terms at once.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        cycles > 0 |-> coef_s18[lane*BANK_W+:BANK_W] ==
        $past(
        bfg_bank_s17[lane] ? slot[BANK_W+:BANK_W] : slot[0+:BANK_W]
    ))
    else $error("lane %0d coefficient register is not one bank", lane);
  end

  // LOCK
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_no_locked_write :
    assert property (@(posedge clk) disable iff (!rst_n) (|bank_we[bank]) |-> !in_bank_lock[bank])
    else $error("write enable on locked bank %0d", bank);

    a_no_locked_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        cycles > 0 && (|bank_pend[bank]) |-> !$past(
        in_bank_lock[bank]
    ))
    else $error("sum update on bank %0d after a locked clock", bank);

    a_locked_stable :
    assert property (@(posedge clk) disable iff (!rst_n) cycles > 0 && in_bank_lock[bank] && $past(
        in_bank_lock[bank]
    ) |=> slot[bank*BANK_W+:BANK_W] == $past(
        slot[bank*BANK_W+:BANK_W]
    ) && bank_im_q[bank*TERMS*18+:TERMS*18] == $past(
        bank_im_q[bank*TERMS*18+:TERMS*18]
    ))
    else $error("bank %0d changed while locked", bank);
  end

  // STORED SUMS
  for (genvar e = 0; e < 2 * TERMS; e++) begin : g_entry
    a_sums :
    assert property (@(posedge clk) disable iff (!rst_n)
        !sum_pend_q[e] |-> bank_sum_q[e*19+:19] == sum_expect[e*19+:19] &&
        bank_diff_q[e*19+:19] == diff_expect[e*19+:19])
    else $error("stored sums of entry %0d do not match", e);
  end

  // READ PORTS
  a_host_rd_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles >= RD_LAT |-> cnv_cf_rd_valid == $past(
      csr_cf_rd_req, RD_LAT
  ))
  else $error("host read not answered once after %0d clocks", RD_LAT);

  a_host_rd_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles >= RD_LAT && cnv_cf_rd_valid |-> cnv_cf_rd_data == $past(
      host_expect, RD_LAT
  ))
  else $error("host read data differs from the stored value");

  a_eng_rd_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles >= RD_LAT |-> cnv_eng_rd_valid == $past(
      eng_cf_rd_req, RD_LAT
  ))
  else $error("engine read not answered once after %0d clocks", RD_LAT);

  a_eng_rd_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles >= RD_LAT && cnv_eng_rd_valid |-> cnv_eng_rd_data == $past(
      eng_expect, RD_LAT
  ))
  else $error("engine read data differs from the stored value");

  // VALID AND SATURATION
  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) cycles >= CNV_LAT - 1 |-> valid_s26 == $past(
      bfg_valid_s18, CNV_LAT - 1
  ))
  else $error("stage-26 valid is not the stage-18 valid");

  a_sat_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles >= CNV_LAT && cnv_sat_s27 != 2'b00 |-> $past(
      bfg_valid_s18, CNV_LAT
  ))
  else $error("saturation flagged on an empty beat");

  // EXACT SUM
  // The resolved sum of stage 26 must equal, modulo 2^40, the exact sum of
  // the identity and the products of the stage-18 operands, whatever they
  // hold. Where every basis sum and stored coefficient sum is consistent,
  // the exact sum must also lie in S40, so the modulo never wraps it.
  localparam int SUM_LAT = 8;  // stage 18 to stage 26
  localparam longint ACC_MAX = longint'(1) << (TMO_ACC_W - 1);

  function automatic longint floor4(input longint value);
    return value >>> TMO_PDROP;
  endfunction

  longint exact_s18[2][2];
  logic   consistent_s18;

  always_comb begin
    consistent_s18 = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      longint sum_re;
      longint sum_im;
      sum_re = longint'(signed'(bfg_data_s18[lane*32+:16])) <<< TMO_ID_SHL;
      sum_im = longint'(signed'(bfg_data_s18[lane*32+16+:16])) <<< TMO_ID_SHL;
      for (int t = 0; t < TERMS; t++) begin
        logic [54:0] slot_b;
        logic [55:0] slot_c;
        longint a, b, g, c, diff, csum, k1, k2, k3;
        slot_b = bfg_terms_s18[(lane*47+t)*55+:55];
        slot_c = coef_s18[(lane*TERMS+t)*56+:56];
        a = longint'(signed'(slot_b[0+:18]));
        b = longint'(signed'(slot_b[18+:18]));
        g = longint'(signed'(slot_b[36+:19]));
        c = longint'(signed'(slot_c[0+:18]));
        diff = longint'(signed'(slot_c[18+:19]));
        csum = longint'(signed'(slot_c[37+:19]));
        k1 = floor4(c * g);
        k2 = floor4(a * diff);
        k3 = floor4(b * csum);
        sum_re += k1 - k3;
        sum_im += k1 + k2;
        if (g != a + b || csum - c != diff + c) consistent_s18 = 1'b0;
      end
      exact_s18[lane][0] = sum_re;
      exact_s18[lane][1] = sum_im;
    end
  end

  longint exact_pipe[SUM_LAT][2][2];
  logic [SUM_LAT-1:0] consistent_pipe;
  logic [SUM_LAT-1:0] known_pipe;

  always_ff @(posedge clk) begin
    exact_pipe[0] <= exact_s18;
    consistent_pipe[0] <= consistent_s18;
    known_pipe[0] <= !$isunknown({bfg_terms_s18, bfg_data_s18, coef_s18});
    for (int s = 1; s < SUM_LAT; s++) begin
      exact_pipe[s] <= exact_pipe[s-1];
      consistent_pipe[s] <= consistent_pipe[s-1];
      known_pipe[s] <= known_pipe[s-1];
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_sum_lane
    for (genvar part = 0; part < 2; part++) begin : g_sum_part
      longint exact_s26;
      logic [TMO_ACC_W-1:0] acc;
      assign exact_s26 = exact_pipe[SUM_LAT-1][lane][part];
      assign acc = acc_s26[(2*lane+part)*TMO_ACC_W+:TMO_ACC_W];

      a_sum_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          cycles >= SUM_LAT + 1 && known_pipe[SUM_LAT-1] |->
          acc == exact_s26[TMO_ACC_W-1:0])
      else $error("lane %0d part %0d: sum %h, exact sum %0d", lane, part, acc, exact_s26);

      a_sum_fits :
      assert property (@(posedge clk) disable iff (!rst_n)
          cycles >= SUM_LAT + 1 && known_pipe[SUM_LAT-1] && consistent_pipe[SUM_LAT-1] |->
          -ACC_MAX <= exact_s26 && exact_s26 < ACC_MAX)
      else $error("lane %0d part %0d: exact sum %0d leaves S40", lane, part, exact_s26);
    end
  end

endmodule

bind tmo_cnv tmo_cnv_chk #(
    .CROSS_EN(CROSS_EN)
) u_cnv_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bfg_valid_s18   (bfg_valid_s18),
    .bfg_bank_s17    (bfg_bank_s17),
    .in_bank_lock    (in_bank_lock),
    .cnv_sat_s27     (cnv_sat_s27),
    .valid_s26       (valid_s26),
    .csr_cf_rd_req   (csr_cf_rd_req),
    .csr_cf_rd_bank  (csr_cf_rd_bank),
    .csr_cf_rd_addr  (csr_cf_rd_addr),
    .csr_cf_rd_im    (csr_cf_rd_im),
    .cnv_cf_rd_valid (cnv_cf_rd_valid),
    .cnv_cf_rd_data  (cnv_cf_rd_data),
    .eng_cf_rd_req   (eng_cf_rd_req),
    .eng_cf_rd_bank  (eng_cf_rd_bank),
    .eng_cf_rd_addr  (eng_cf_rd_addr),
    .cnv_eng_rd_valid(cnv_eng_rd_valid),
    .cnv_eng_rd_data (cnv_eng_rd_data),
    .re_we           (u_bank.re_we),
    .im_we           (u_bank.im_we),
    .sum_pend_q      (u_bank.sum_pend_q),
    .bank_re_q       (u_bank.bank_re_q),
    .bank_im_q       (u_bank.bank_im_q),
    .bank_sum_q      (u_bank.bank_sum_q),
    .bank_diff_q     (u_bank.bank_diff_q),
    .coef_s18        (coef_s18),
    .bfg_terms_s18   (bfg_terms_s18),
    .bfg_data_s18    (bfg_data_s18),
    .acc_s26         ({
        g_lane[1].g_part[1].acc,
        g_lane[1].g_part[0].acc,
        g_lane[0].g_part[1].acc,
        g_lane[0].g_part[0].acc
    })
);

// PRODUCT ROWS AND RANGE
module tmo_cnv_slice_chk #(
    parameter integer TERMS   = 8,
    parameter integer SLOT_W  = 55,
    parameter integer CSLOT_W = 56,
    parameter integer ACC_W   = 40
) (
    input logic                       clk,
    input logic [   TERMS*SLOT_W-1:0] bfg_terms_s18,
    input logic [  TERMS*CSLOT_W-1:0] cnv_coef_s18,
    input logic [4*TERMS*ACC_W-1:0] rows_re,
    input logic [4*TERMS*ACC_W-1:0] rows_im
);

  `include "tmo_defs.vh"

  localparam int B_W = TMO_BASIS_W;
  localparam int G_W = TMO_GSUM_W;
  localparam int C_W = TMO_COEF_W;
  localparam int K_W = TMO_PTRUNC_W;

  // Both parts of c*a - b*d and c*b + a*d are at most 2^35 in magnitude, so
  // p_re and p_im after the drop lie within 2^33. The S40 sum relies on it.
  localparam longint BOUND = longint'(1) << (TMO_PROD_W - 2 - TMO_PDROP);

  // The two rows of each product add up to the product plus the bias of its
  // recoding, shifted down by two. The constant row of tmo_cnv takes the
  // biases off again.
  localparam longint BIAS_K1 = ((longint'(1) << TMO_GSUM_X_W) - 1) / 3 * (longint'(1) << C_W);
  localparam longint BIAS_K23 = ((longint'(1) << B_W) - 1) / 3 * (longint'(1) << G_W);

  // The bound holds only for a slot whose stored sums match its parts and a
  // basis whose sum matches its components. A stored sum trails its part by
  // one clock after a write, which the bank lock keeps away from the active
  // bank. The checks are carried in flops, since $past of this comb logic
  // gave misaligned values in Verilator.
  // A run from a random state starts with random stage registers, so the
  // checks wait until two clocks of real slots have passed.
  bit [1:0] warm = 2'd0;

  always_ff @(posedge clk) begin
    if (warm != 2'd3) warm <= warm + 2'd1;
  end

  for (genvar term = 0; term < TERMS; term++) begin : g_term
    longint a, b, g, c, diff, csum;
    logic   slot_ok_s18;
    logic   known_s18;
    longint rows_k1_s18;
    longint rows_k2_s18;
    longint rows_k3_s18;
    longint p_re_s18;
    longint p_im_s18;
    logic   slot_ok_s19;
    logic   known_s19;
    longint rows_k1_s19;
    longint rows_k2_s19;
    longint rows_k3_s19;
    longint p_re_s19;
    longint p_im_s19;
    longint seen_k1;
    longint seen_k2;
    longint seen_k3;
    logic [K_W-1:0] k3_sum_row;
    logic [K_W-1:0] k3_carry_row;
    logic   in_range_s19;
    logic   rows_ok_s19;

    always_comb begin
      a = longint'(signed'(bfg_terms_s18[term*SLOT_W+:B_W]));
      b = longint'(signed'(bfg_terms_s18[term*SLOT_W+B_W+:B_W]));
      g = longint'(signed'(bfg_terms_s18[term*SLOT_W+2*B_W+:G_W]));
      c = longint'(signed'(cnv_coef_s18[term*CSLOT_W+:C_W]));
      diff = longint'(signed'(cnv_coef_s18[term*CSLOT_W+C_W+:G_W]));
      csum = longint'(signed'(cnv_coef_s18[term*CSLOT_W+C_W+G_W+:G_W]));
      slot_ok_s18 = g == a + b && csum - c == diff + c;
      known_s18 = !$isunknown(
          {bfg_terms_s18[term*SLOT_W+:SLOT_W], cnv_coef_s18[term*CSLOT_W+:CSLOT_W]}
      );
      rows_k1_s18 = (c * g + BIAS_K1) >>> TMO_PDROP;
      rows_k2_s18 = (a * diff + BIAS_K23) >>> TMO_PDROP;
      rows_k3_s18 = (b * csum + BIAS_K23) >>> TMO_PDROP;
      p_re_s18 = ((c * g) >>> TMO_PDROP) - ((b * csum) >>> TMO_PDROP);
      p_im_s18 = ((c * g) >>> TMO_PDROP) + ((a * diff) >>> TMO_PDROP);
    end

    always_ff @(posedge clk) begin
      slot_ok_s19 <= slot_ok_s18;
      known_s19   <= known_s18;
      rows_k1_s19 <= rows_k1_s18;
      rows_k2_s19 <= rows_k2_s18;
      rows_k3_s19 <= rows_k3_s18;
      p_re_s19    <= p_re_s18;
      p_im_s19    <= p_im_s18;
    end

    // The k3 rows enter the real part as complements.
    always_comb begin
      seen_k1 = longint'(rows_im[(4*term)*ACC_W+:K_W]) + longint'(rows_im[(4*term+1)*ACC_W+:K_W]);
      seen_k2 = longint'(rows_im[(4*term+2)*ACC_W+:K_W]) +
          longint'(rows_im[(4*term+3)*ACC_W+:K_W]);
      k3_sum_row = ~rows_re[(4*term+2)*ACC_W+:K_W];
      k3_carry_row = ~rows_re[(4*term+3)*ACC_W+:K_W];
      seen_k3 = longint'(k3_sum_row) + longint'(k3_carry_row);
      rows_ok_s19 = seen_k1 == rows_k1_s19 && seen_k2 == rows_k2_s19 && seen_k3 == rows_k3_s19 &&
          rows_re[(4*term)*ACC_W+:2*ACC_W] == rows_im[(4*term)*ACC_W+:2*ACC_W];
      in_range_s19 = -BOUND <= p_re_s19 && p_re_s19 <= BOUND &&
          -BOUND <= p_im_s19 && p_im_s19 <= BOUND;
    end

    a_product_rows :
    assert property (@(posedge clk) warm == 2'd3 && known_s19 === 1'b1 |-> rows_ok_s19)
    else $error("term %0d product rows (%0d, %0d, %0d) differ from (%0d, %0d, %0d)", term,
                seen_k1, seen_k2, seen_k3, rows_k1_s19, rows_k2_s19, rows_k3_s19);

    a_product_range :
    assert property (@(posedge clk) warm == 2'd3 && slot_ok_s19 === 1'b1 |-> in_range_s19)
    else $error("term %0d product (%0d, %0d) is out of range", term, p_re_s19, p_im_s19);
  end

endmodule

bind tmo_cnv_slice tmo_cnv_slice_chk #(
    .TERMS  (TERMS),
    .SLOT_W (SLOT_W),
    .CSLOT_W(CSLOT_W),
    .ACC_W  (ACC_W)
) u_slice_chk (
    .clk          (clk),
    .bfg_terms_s18(bfg_terms_s18),
    .cnv_coef_s18 (cnv_coef_s18),
    .rows_re      (rows_re),
    .rows_im      (rows_im)
);

// COEFFICIENTS OF ONE BANK
// Twin of the formal proof bank: a sample in stage 18 holds, in every term of
// its lane, the stored parts and sums of the bank that its tag names, as the
// write rules leave that bank (a write to a locked bank or to an absent term
// is dropped, and the engine wins an entry that both ports write).
module tmo_cnv_bank_fv_chk #(
    parameter int TERMS = 47
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         bfg_valid_s18,
    input logic [                  1:0] bfg_bank_s17,
    input logic [                  1:0] in_bank_lock,
    input logic                         csr_cf_we,
    input logic                         csr_cf_bank,
    input logic [                  5:0] csr_cf_addr,
    input logic                         csr_cf_im,
    input logic [                 17:0] csr_cf_data,
    input logic                         eng_cf_we,
    input logic                         eng_cf_bank,
    input logic [                  5:0] eng_cf_addr,
    input logic [                 17:0] eng_cf_re,
    input logic [                 17:0] eng_cf_im,
    input logic [2*TERMS*56-1:0]        coef_s18
);

  `include "tmo_defs.vh"

  localparam int C_W = TMO_COEF_W;
  localparam int CSLOT_W = TMO_CSLOT_W;

  logic signed [C_W-1:0] want_re[2][TERMS];
  logic signed [C_W-1:0] want_im[2][TERMS];
  logic        [    1:0] bank_s18;
  logic [2*TERMS*CSLOT_W-1:0] coef_want;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_re  <= '{default: '0};
      want_im  <= '{default: '0};
      bank_s18 <= 2'b00;
    end else begin
      bank_s18 <= bfg_bank_s17;
      if (csr_cf_we && !in_bank_lock[csr_cf_bank] && csr_cf_addr < TERMS) begin
        if (csr_cf_im) begin
          want_im[csr_cf_bank][csr_cf_addr] <= csr_cf_data;
        end else begin
          want_re[csr_cf_bank][csr_cf_addr] <= csr_cf_data;
        end
      end
      if (eng_cf_we && !in_bank_lock[eng_cf_bank] && eng_cf_addr < TERMS) begin
        want_re[eng_cf_bank][eng_cf_addr] <= eng_cf_re;
        want_im[eng_cf_bank][eng_cf_addr] <= eng_cf_im;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int term = 0; term < TERMS; term++) begin
        logic signed [C_W:0] part_re;
        logic signed [C_W:0] part_im;
        part_re = want_re[bank_s18[lane]][term];
        part_im = want_im[bank_s18[lane]][term];
        coef_want[(lane*TERMS+term)*CSLOT_W+:CSLOT_W] = {
          part_im + part_re, part_im - part_re, part_re[C_W-1:0]
        };
      end
    end
  end

  a_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) bfg_valid_s18 |-> coef_s18 == coef_want)
  else $error("stage-18 coefficients differ from bank %0d and %0d", bank_s18[0], bank_s18[1]);

endmodule

bind tmo_cnv tmo_cnv_bank_fv_chk #(
    .TERMS(TERMS)
) u_cnv_bank_fv_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bfg_valid_s18(bfg_valid_s18),
    .bfg_bank_s17 (bfg_bank_s17),
    .in_bank_lock (in_bank_lock),
    .csr_cf_we    (csr_cf_we),
    .csr_cf_bank  (csr_cf_bank),
    .csr_cf_addr  (csr_cf_addr),
    .csr_cf_im    (csr_cf_im),
    .csr_cf_data  (csr_cf_data),
    .eng_cf_we    (eng_cf_we),
    .eng_cf_bank  (eng_cf_bank),
    .eng_cf_addr  (eng_cf_addr),
    .eng_cf_re    (eng_cf_re),
    .eng_cf_im    (eng_cf_im),
    .coef_s18     (coef_s18)
);
