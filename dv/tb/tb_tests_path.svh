// Directed tests of the registers, the datapath limits, reset, and the random test.

// Reset values, then read and write of every register
class tb_test_regs extends tb_test;

  // No beats at all, so that nothing sets a status bit behind the test
  function new(tb_env env);
    super.new(env, "regs");
    env.stream.enable = 1'b0;
  endfunction

  task check_rw(bit [11:0] addr, bit [31:0] mask, string what);
    tb_axil_op op;
    bit [31:0] value;
    bit [31:0] data;
    bit [3:0] strb;
    rd(addr, op);
    value = op.rdata;
    for (int i = 0; i < 6; i++) begin
      data = rng.next32();
      strb = i < 2 ? 4'hF : 4'(rng.below(16));
      wr(addr, data, op, strb);
      expect_resp(op, TB_OKAY, what);
      value = tb_merge(value, data, strb) & mask;
      expect_reg(addr, 32'hFFFF_FFFF, value, $sformatf("%s after a write with strobe %b", what, strb
                 ));
    end
  endtask

  virtual task body();
    int choice;
    tb_axil_op op;
    bit [31:0] data;
    int terms;
    terms = env.terms();
    stop_traffic();

    // RESET VALUES
    expect_reg(TMO_REG_ID, 32'hFFFF_FFFF, TMO_ID_VALUE, "ID");
    expect_reg(TMO_REG_FEATURES, 32'h00FF_FF01, {
               8'h0, 8'(TMO_LATENCY), 8'(terms), 7'h0, 1'(env.cross_en)}, "FEATURES");
    expect_reg(TMO_REG_CTRL, 32'hFFFF_FFFF, TMO_CTRL_RESET, "CTRL reset");
    expect_reg(TMO_REG_STATUS, 32'hFFFF_FFFF, 32'h0, "STATUS reset");
    expect_reg(TMO_REG_IRQ_EN, 32'hFFFF_FFFF, 32'h0, "IRQ_EN reset");
    expect_reg(TMO_REG_TXON_DLY, 32'hFFFF_FFFF, 32'h0, "TXON_DLY reset");
    expect_reg(TMO_REG_OUT_GAIN, 32'hFFFF_FFFF, TMO_GAIN_RESET, "OUT_GAIN reset");
    expect_reg(TMO_REG_SHIFT, 32'hFFFF_FFFF, 32'h0, "SHIFT reset");
    expect_reg(TMO_REG_SYNC_LOAD_LO, 32'hFFFF_FFFF, 32'h0, "SYNC_LOAD_LO reset");
    expect_reg(TMO_REG_SYNC_LOAD_HI, 32'hFFFF_FFFF, 32'h0, "SYNC_LOAD_HI reset");
    expect_reg(TMO_REG_COUNT_LO, 32'hFFFF_FFFF, 32'h0, "COUNT_LO reset");
    expect_reg(TMO_REG_COUNT_HI, 32'hFFFF_FFFF, 32'h0, "COUNT_HI reset");
    expect_reg(TMO_REG_SAT_BFG, 32'hFFFF_FFFF, 32'h0, "SAT_BFG reset");
    expect_reg(TMO_REG_SAT_CNV, 32'hFFFF_FFFF, 32'h0, "SAT_CNV reset");
    expect_reg(TMO_REG_SAT_OUT, 32'hFFFF_FFFF, 32'h0, "SAT_OUT reset");
    expect_reg(TMO_REG_SWAP_IDX_LO, 32'hFFFF_FFFF, 32'h0, "SWAP_IDX_LO reset");
    expect_reg(TMO_REG_SWAP_IDX_HI, 32'hFFFF_FFFF, 32'h0, "SWAP_IDX_HI reset");
    expect_reg(TMO_REG_SWAP_STATUS, 32'h0000_1C77, 32'h0000_0020,
               "SWAP_STATUS reset: empty, bank 0 active and locked");

    // EVERY ADDRESS, against the model
    env.host.valid_wait_max = 2;
    for (int addr = 0; addr < 4096; addr += 4) rd(12'(addr), op);
    for (int term = 0; term < 64; term++) begin
      expect_reg(tb_coef_addr(0, term, 1'b0), 32'hFFFF_FFFF, 32'h0, "bank 0 reset");
      expect_reg(tb_coef_addr(1, term, 1'b1), 32'hFFFF_FFFF, 32'h0, "bank 1 reset");
    end

    // READ-WRITE REGISTERS
    check_rw(TMO_REG_CTRL, 32'h3, "CTRL");
    check_rw(TMO_REG_IRQ_EN, 32'h1FFF, "IRQ_EN");
    check_rw(TMO_REG_TXON_DLY, 32'hFF, "TXON_DLY");
    check_rw(TMO_REG_OUT_GAIN, 32'hFFFF, "OUT_GAIN");
    check_rw(TMO_REG_SHIFT, 32'hFF_FFFF, "SHIFT");
    check_rw(TMO_REG_SYNC_LOAD_LO, 32'hFFFF_FFFF, "SYNC_LOAD_LO");
    check_rw(TMO_REG_SYNC_LOAD_HI, 32'hFFFF_FFFF, "SYNC_LOAD_HI");
    check_rw(TMO_REG_SWAP_IDX_LO, 32'hFFFF_FFFF, "SWAP_IDX_LO");
    check_rw(TMO_REG_SWAP_IDX_HI, 32'hFFFF_FFFF, "SWAP_IDX_HI");
    write_reg(TMO_REG_IRQ_EN, 32'h0);
    write_reg(TMO_REG_CTRL, TMO_CTRL_RESET);
    write_reg(TMO_REG_OUT_GAIN, TMO_GAIN_RESET);
    write_reg(TMO_REG_SHIFT, 32'h0);
    write_reg(TMO_REG_TXON_DLY, 32'h0);

    // ADDRESS BITS 1:0 are not decoded
    for (int low = 1; low < 4; low++) begin
      expect_reg(TMO_REG_ID | 12'(low), 32'hFFFF_FFFF, TMO_ID_VALUE, "ID at an unaligned address");
      wr(TMO_REG_TXON_DLY | 12'(low), 32'(low + 8'h50), op);
      expect_resp(op, TB_OKAY, "write to an unaligned address");
      expect_reg(TMO_REG_TXON_DLY, 32'hFFFF_FFFF, 32'(low + 8'h50), "TXON_DLY written unaligned");
    end
    write_reg(TMO_REG_TXON_DLY, 32'h0);

    // READ-ONLY REGISTERS ignore writes
    for (int i = 0; i < 3; i++) begin
      wr(TMO_REG_ID, rng.next32(), op);
      wr(TMO_REG_FEATURES, rng.next32(), op);
      wr(TMO_REG_COUNT_LO, rng.next32(), op);
      wr(TMO_REG_COUNT_HI, rng.next32(), op);
      wr(TMO_REG_SWAP_STATUS, rng.next32(), op);
    end
    expect_reg(TMO_REG_ID, 32'hFFFF_FFFF, TMO_ID_VALUE, "ID after writes");
    expect_reg(TMO_REG_COUNT_HI, 32'hFFFF_FFFF, 32'h0, "COUNT_HI after writes");

    // RESERVED ADDRESSES read as zero and ignore writes with OKAY
    for (int i = 0; i < 40; i++) begin
      choice = int'(rng.below(4));
      case (choice)
        0: data = 32'(12'h03C);
        1: data = 32'(12'h058 + 4 * rng.below(42));
        2: data = 32'(12'h200 + 4 * rng.below(128));
        default: data = 32'(12'h800 + 4 * rng.below(512));
      endcase
      wr(12'(data), rng.next32(), op, 4'(rng.below(16)));
      expect_resp(op, TB_OKAY, $sformatf("write to reserved 0x%03h", data[11:0]));
      expect_reg(12'(data), 32'hFFFF_FFFF, 32'h0, "reserved address");
    end

    // COEFFICIENTS, bank 1 is free after reset
    for (int term = 0; term < 64; term++) begin
      for (int im = 0; im < 2; im++) begin
        data = rng.next32();
        wr(tb_coef_addr(1, term, 1'(im)), data, op, rng.chance(70) ? 4'hF : 4'(rng.below(16)));
        expect_resp(op, TB_OKAY, $sformatf("write to bank 1 term %0d", term));
        expect_reg(tb_coef_addr(1, term, 1'(im)), 32'hFFFF_FFFF,
                   term < terms ? {{14{data[17]}}, data[17:0]} : 32'h0, $sformatf(
                   "bank 1 term %0d %s", term, im ? "IM" : "RE"));
      end
    end
    for (int term = 0; term < terms; term += 5) begin
      wr(tb_coef_addr(0, term, 1'b0), rng.next32(), op);
      expect_resp(op, TB_SLVERR, $sformatf("write to the active bank 0, term %0d", term));
      expect_reg(tb_coef_addr(0, term, 1'b0), 32'hFFFF_FFFF, 32'h0, "bank 0 unchanged");
    end

    // STATUS and the interrupt
    expect_reg(TMO_REG_STATUS, 32'hFFFF_FF8F, 32'h1 << TMO_ST_COEF_REFUSED,
               "STATUS after refusals");
    write_reg(TMO_REG_IRQ_EN, 32'h1 << TMO_ST_COEF_REFUSED);
    tick(4);
    if (env.vif.irq !== 1'b1) env.sb.intent("irq low with COEF_REFUSED set and enabled");
    wr(TMO_REG_STATUS, 32'h1 << TMO_ST_COEF_REFUSED, op, 4'hE);
    expect_reg(TMO_REG_STATUS, 32'hFFFF_FF8F, 32'h1 << TMO_ST_COEF_REFUSED,
               "W1C with the byte strobe clear keeps the bit");
    write_reg(TMO_REG_STATUS, 32'h1 << TMO_ST_COEF_REFUSED);
    expect_reg(TMO_REG_STATUS, 32'hFFFF_FF8F, 32'h0, "W1C clears the bit");
    tick(4);
    if (env.vif.irq !== 1'b0) env.sb.intent("irq high with COEF_REFUSED clear");

    // COUNTERS clear on any write, whatever the strobe
    for (int c = 0; c < 3; c++) begin
      wr(TMO_REG_SAT_BFG + 12'(4 * c), rng.next32(), op, 4'h0);
      expect_resp(op, TB_OKAY, "counter write");
      expect_reg(TMO_REG_SAT_BFG + 12'(4 * c), 32'hFFFF_FFFF, 32'h0, "counter after a write");
    end

    // action registers with the queue empty
    write_reg(TMO_REG_SWAP_CTRL, 32'hFFFF_FFFF);
    expect_entries(0, "flush of an empty queue");
    tick(10);
  endtask

endclass

// A read and a write to one address accepted in one clock
class tb_test_rw_same extends tb_test;

  function new(tb_env env);
    super.new(env, "rw_same");
  endfunction

  virtual task body();
    tb_axil_op rop;
    tb_axil_op wop;
    tb_axil_op op;
    bit [11:0] addr;
    bit [31:0] mask;
    bit [31:0] old_value;
    int hits;
    int offset;
    stop_traffic();
    load_bank(1);
    env.host.zero_wait_pct = 100;
    env.host.split_pct = 0;
    env.host.bready_pct = 100;
    env.host.rready_pct = 100;
    hits = 0;
    offset = 0;
    for (int i = 0; i < 48; i++) begin
      case (i % 8)
        0: begin
          addr = TMO_REG_CTRL;
          mask = 32'h3;
        end
        1: begin
          addr = TMO_REG_OUT_GAIN;
          mask = 32'hFFFF;
        end
        2: begin
          addr = TMO_REG_SHIFT;
          mask = 32'hFF_FFFF;
        end
        3: begin
          addr = TMO_REG_TXON_DLY;
          mask = 32'hFF;
        end
        4: begin
          addr = TMO_REG_SYNC_LOAD_LO;
          mask = 32'hFFFF_FFFF;
        end
        5: begin
          addr = tb_coef_addr(1, int'(rng.below(env.terms())), 1'b0);
          mask = 32'hFFFF_FFFF;
        end
        6: begin
          addr = TMO_REG_STATUS;
          mask = 32'hFFFF_FFFF;
        end
        default: begin
          addr = TMO_REG_SAT_OUT;
          mask = 32'hFFFF_FFFF;
        end
      endcase
      rd(addr, op);
      old_value = op.rdata;

      // try each offset of ARVALID against AWVALID until one meets
      wop = post_write(addr, rng.next32() & (i % 8 == 0 ? 32'h1 : 32'hFFFF_FFFF));
      if (offset > 0) tick(offset);
      rop = post_read(addr);
      wait_op(wop);
      wait_op(rop);
      if (wop.accept_cycle == rop.accept_cycle) begin
        hits++;
        if ((rop.rdata & mask) != (old_value & mask) && addr != TMO_REG_STATUS)
          env.sb.intent($sformatf(
                        "read of 0x%03h in the clock of a write gave 0x%08h, previously 0x%08h",
                        addr,
                        rop.rdata,
                        old_value
                        ));
      end else begin
        offset = (offset + 1) % 3;
      end
    end
    $display("%s: %0d of 48 read and write pairs met in one clock", name, hits);
    if (hits == 0) $display("%s: the read and write were never accepted in one clock", name);
    write_reg(TMO_REG_CTRL, TMO_CTRL_RESET);
    write_reg(TMO_REG_OUT_GAIN, TMO_GAIN_RESET);
    write_reg(TMO_REG_SHIFT, 32'h0);
    write_reg(TMO_REG_TXON_DLY, 32'h0);
    env.host.zero_wait_pct = 50;
    start_traffic();
    tick(200);
  endtask

endclass

// Full-scale peaks with large shifts saturate |x|^6 and are counted
class tb_test_sat_bfg extends tb_test;

  function new(tb_env env);
    super.new(env, "sat_bfg");
  endfunction

  virtual task body();
    tb_axil_op op;
    stop_traffic();
    write_reg(TMO_REG_SHIFT, 32'hFF_FFFF);
    env.stream.data_mode = TB_DATA_CORNER;
    env.stream.gap_pct   = 10;
    start_traffic();
    tick(300);
    drain();
    rd(TMO_REG_SAT_BFG, op);
    if (op.rdata == 0) env.sb.intent("SAT_BFG did not count full-scale peaks at shift 15");
    expect_status(TMO_ST_SAT_BFG, 1'b1, "STATUS.SAT_BFG at shift 15");
    write_reg(TMO_REG_SAT_BFG, 32'h0);
    expect_reg(TMO_REG_SAT_BFG, 32'hFFFF_FFFF, 32'h0, "SAT_BFG after a clear");

    // r reaches sqrt(2), so no order saturates at shift 0
    write_reg(TMO_REG_SHIFT, 32'h0);
    start_traffic();
    tick(300);
    drain();
    expect_reg(TMO_REG_SAT_BFG, 32'hFFFF_FFFF, 32'h0, "SAT_BFG at shift 0");

    // only |x|^6 shifted up
    write_reg(TMO_REG_SHIFT, 32'hF0_0000);
    start_traffic();
    tick(300);
    drain();
    rd(TMO_REG_SAT_BFG, op);
    if (op.rdata == 0) env.sb.intent("SAT_BFG did not count |x|^6 alone at shift 15");

    // clears in mid-traffic, then random shifts on random data
    write_reg(TMO_REG_SHIFT, 32'hFF_FFFF);
    start_traffic();
    for (int i = 0; i < 6; i++) begin
      tick(rng.range(5, 60));
      write_reg(TMO_REG_SAT_BFG, rng.next32());
    end
    drain();
    rd(TMO_REG_SAT_BFG, op);
    env.stream.data_mode = TB_DATA_MIXED;
    for (int i = 0; i < 8; i++) begin
      random_setting();
      write_reg(TMO_REG_SHIFT, rng.next32());
      start_traffic();
      tick(rng.range(50, 200));
    end
    drain();
    rd(TMO_REG_SAT_BFG, op);
    rd(TMO_REG_SAT_CNV, op);
    rd(TMO_REG_SAT_OUT, op);
  endtask

endclass

// Every basis and coefficient at the extreme that maximizes the real part
class tb_test_worst_sum extends tb_test;

  function new(tb_env env);
    super.new(env, "worst_sum");
  endfunction

  task one_case(int bank, bit [31:0] sample, int re, int im, bit [15:0] expect_i, string what);
    longint unsigned fires;
    stop_traffic();
    tick(TMO_DRAIN_CLK + 10);
    for (int term = 0; term < env.terms(); term++) set_coef(bank, term, re, im);
    env.stream.data_mode = TB_DATA_CONST;
    env.stream.const_sample = sample;
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    env.stream.txon_mode = TB_TXON_HIGH;
    fires = env.trk.fires;
    push_expect(1'(bank), count() + 100, TB_OKAY, {what, ": swap"});
    start_traffic();
    wait_fires(fires + 1, what);
    tick(TMO_LATENCY + 2 * TMO_TAPS + 4);
    env.sb.field_mask  = 64'h0000_FFFF_0000_FFFF;
    env.sb.field_value = {16'h0, expect_i, 16'h0, expect_i};
    env.sb.field_check = 1'b1;
    tick(100);
    env.sb.field_check = 1'b0;
  endtask

  virtual task body();
    longint unsigned checks;
    write_reg(TMO_REG_SHIFT, 32'hFF_FFFF);
    checks = env.sb.field_checks;
    one_case(1, {16'h8000, 16'h8000}, -131072, 131071, 16'h7FFF,
             "corner -1-j, every term at the largest real part");
    one_case(0, {16'h8000, 16'h8000}, 131071, -131072, 16'h8000,
             "corner -1-j, every term at the smallest real part");
    one_case(1, {16'h7FFF, 16'h7FFF}, 131071, -131072, 16'h7FFF,
             "corner 1+j, every term at the largest real part");
    if (env.sb.field_checks - checks < 200)
      env.sb.intent("too few full-scale outputs were checked");
    drain();
    expect_status(TMO_ST_SAT_CNV, 1'b1, "SAT_CNV from the worst-case sums");
  endtask

endclass

// Large carry-save rows that cancel, and rounding ties, checked against the
// specification's arithmetic as well as the model
class tb_test_cnv_cancel extends tb_test;

  localparam longint unsigned PowSat = 262143;  // P_k saturated at U18

  int coef_re[TMO_TERMS_MAX];
  int coef_im[TMO_TERMS_MAX];
  int bank;

  function new(tb_env env);
    super.new(env, "cnv_cancel");
  endfunction

  function int order_of(int term);
    if (term < TMO_ALIGNED) return term % (TMO_ORDERS + 1);
    return (term - TMO_ALIGNED) / 4 + 1;
  endfunction

  // Basis of one component once the history holds five equal samples and
  // every power is saturated
  function longint basis(int x, int k);
    if (k == 0) return longint'(x) * 4;
    return (longint'(x) * longint'(PowSat)) >>> 17;
  endfunction

  function bit [15:0] sat16(longint v, ref bit sat);
    if (v > 32767) begin
      sat = 1'b1;
      return 16'h7FFF;
    end
    if (v < -32768) begin
      sat = 1'b1;
      return 16'h8000;
    end
    return 16'(v);
  endfunction

  // Stage 19 to stage 31 at unit gain, from the specification
  function bit [31:0] expected_lane(int xi, int xq, ref bit cnv_sat, ref bit out_sat);
    longint acc_re;
    longint acc_im;
    longint a;
    longint b;
    longint c;
    longint d;
    longint k1;
    longint k2;
    longint k3;
    longint q;
    longint rem;
    longint y[2];
    bit [15:0] o[2];
    acc_re = longint'(xi) * 65536;
    acc_im = longint'(xq) * 65536;
    for (int term = 0; term < env.terms(); term++) begin
      a = basis(xi, order_of(term));
      b = basis(xq, order_of(term));
      c = coef_re[term];
      d = coef_im[term];
      k1 = (c * (a + b)) >>> 2;
      k2 = (a * (d - c)) >>> 2;
      k3 = (b * (c + d)) >>> 2;
      acc_re += k1 - k3;
      acc_im += k1 + k2;
    end
    for (int part = 0; part < 2; part++) begin
      q   = (part == 0 ? acc_re : acc_im) >>> 17;
      rem = (part == 0 ? acc_re : acc_im) - q * 131072;
      if (rem > 65536 || (rem == 65536 && q[0])) q++;
      y[part] = longint'(shortint'(sat16(q, cnv_sat)));
      o[part] = sat16(2 * y[part], out_sat);
    end
    return {o[1], o[0]};
  endfunction

  // Coefficients of one order alternate between +(re, im) and -(re, im), so
  // with equal bases every pair cancels up to the floors of its products. An
  // odd one out gets zero.
  function void pair_order(int k, int re, int im);
    int seen;
    int last;
    seen = 0;
    last = -1;
    for (int term = 0; term < env.terms(); term++) begin
      if (order_of(term) != k) continue;
      coef_re[term] = seen % 2 == 0 ? re : -re;
      coef_im[term] = seen % 2 == 0 ? im : -im;
      last = term;
      seen++;
    end
    if (seen % 2 == 1) begin
      coef_re[last] = 0;
      coef_im[last] = 0;
    end
  endfunction

  task run_case(int xi, int xq, string what);
    longint unsigned fires;
    bit [31:0] lane;
    shortint out_i;
    shortint out_q;
    bit cnv_sat;
    bit out_sat;
    longint unsigned checks;
    cnv_sat = 1'b0;
    out_sat = 1'b0;
    lane = expected_lane(xi, xq, cnv_sat, out_sat);
    out_i = lane[15:0];
    out_q = lane[31:16];
    $display("%s: %s, x = %0d %0d j, expected %0d %0d j, cnv_sat %0d out_sat %0d", name, what, xi, xq,
             out_i, out_q, cnv_sat, out_sat);

    stop_traffic();
    tick(TMO_DRAIN_CLK + 10);
    for (int term = 0; term < env.terms(); term++) set_coef(bank, term, coef_re[term], coef_im[term]);
    env.stream.data_mode = TB_DATA_CONST;
    env.stream.const_sample = {16'(xq), 16'(xi)};
    fires = env.trk.fires;
    push_expect(1'(bank), count() + 100, TB_OKAY, {what, ": swap"});
    start_traffic();
    wait_fires(fires + 1, what);
    tick(TMO_LATENCY + 2 * TMO_TAPS + 4);
    checks = env.sb.field_checks;
    env.sb.field_mask  = 64'hFFFF_FFFF_FFFF_FFFF;
    env.sb.field_value = {lane, lane};
    env.sb.field_check = 1'b1;
    tick(60);
    env.sb.field_check = 1'b0;
    if (env.sb.field_checks - checks < 40) env.sb.intent({what, ": too few outputs were checked"});
    bank = 1 - bank;
  endtask

  virtual task body();
    stop_traffic();
    write_reg(TMO_REG_SHIFT, 32'hFF_FFFF);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    env.stream.txon_mode = TB_TXON_HIGH;
    bank = 1;

    // a = b = c = d = -2^17 on two order-0 terms: k1 = k3 = 2^33 and p_re = 0.
    // Two more order-0 terms take most of p_im back, and the order-1 to
    // order-6 rows of about 2^32 cancel in pairs.
    foreach (coef_re[term]) begin
      coef_re[term] = 0;
      coef_im[term] = 0;
    end
    for (int k = 1; k <= TMO_ORDERS; k++) pair_order(k, 131071, 131071);
    coef_re[0] = -131072;
    coef_im[0] = -131072;
    coef_re[7] = -131072;
    coef_im[7] = -131072;
    coef_re[14] = 131071;
    coef_im[14] = 131071;
    coef_re[21] = 131071;
    coef_im[21] = 131071;
    run_case(-32768, -32768, "rows at full scale that cancel");

    // Coefficients in multiples of four make every product exact, so the
    // pairs cancel exactly and acc = x << 16: ties on I and Q, q even and
    // positive, q odd and negative, then q even and negative, q odd and positive
    for (int k = 0; k <= TMO_ORDERS; k++) pair_order(k, 131068, 4);
    run_case(32765, -32765, "ties with q even positive and q odd negative");
    for (int k = 0; k <= TMO_ORDERS; k++) pair_order(k, -65536, 131068);
    run_case(-32767, 32763, "ties with q even negative and q odd positive");

    // With b_k = 65533 and odd coefficients every pair of order 1 and up
    // leaves -1 in the imaginary part from its floors, so Q falls below the
    // tie while I = 32767 rounds up to 16384 and saturates at the output
    for (int k = 0; k <= TMO_ORDERS; k++) pair_order(k, k == 0 ? 0 : 131071, k == 0 ? 0 : 131071);
    run_case(32767, 32767, "floors of the products below a tie");

    drain();
    expect_status(TMO_ST_SAT_OUT, 1'b1, "SAT_OUT from 32767 rounded up");
  endtask

endclass

// Saturation counters at the convolution output and at the output
class tb_test_sat_cnt extends tb_test;

  function new(tb_env env);
    super.new(env, "sat_cnt");
  endfunction

  virtual task body();
    tb_axil_op op;
    longint unsigned fires;
    longint unsigned beats;
    drain();
    write_reg(TMO_REG_SAT_CNV, 32'h0);
    write_reg(TMO_REG_SAT_OUT, 32'h0);
    write_reg(TMO_REG_STATUS, 32'hFFFF_FFFF);

    // Zero coefficients and I = 32767 give y = 16384 and w = 32768, which
    // saturates at the output at a gain of one. Q = -32768 gives w = -32768
    // and does not.
    env.stream.data_mode = TB_DATA_CONST;
    env.stream.const_sample = {16'h8000, 16'h7FFF};
    env.stream.gap_pct = 15;
    env.stream.txon_mode = TB_TXON_HIGH;
    beats = env.trk.beats;
    start_traffic();
    tick(TMO_LATENCY + 8);
    env.sb.field_mask  = 64'hFFFF_FFFF_FFFF_FFFF;
    env.sb.field_value = {16'h8000, 16'h7FFF, 16'h8000, 16'h7FFF};
    env.sb.field_check = 1'b1;
    tick(200);
    drain();
    env.sb.field_check = 1'b0;
    beats = env.trk.beats - beats;
    expect_reg(TMO_REG_SAT_OUT, 32'hFFFF_FFFF, 32'(2 * beats),
               "SAT_OUT counts both lanes of 32767 at zero coefficients");
    expect_reg(TMO_REG_SAT_CNV, 32'hFFFF_FFFF, 32'h0, "no SAT_CNV at zero coefficients");
    expect_status(TMO_ST_SAT_OUT, 1'b1, "STATUS.SAT_OUT at zero coefficients");
    expect_status(TMO_ST_SAT_CNV, 1'b0, "STATUS.SAT_CNV clear at zero coefficients");
    write_reg(TMO_REG_SAT_OUT, 32'h0);

    // identity plus about two times x gives 1.5 x at the convolution output
    set_coef(1, 0, 131071, 0);
    env.stream.data_mode = TB_DATA_CORNER;
    env.stream.gap_pct = 15;
    fires = env.trk.fires;
    push_expect(1'b1, count() + 100, TB_OKAY, "swap to the large bank");
    start_traffic();
    wait_fires(fires + 1, "swap to the large bank");
    tick(300);
    drain();
    rd(TMO_REG_SAT_CNV, op);
    if (op.rdata == 0) env.sb.intent("SAT_CNV did not count");
    expect_status(TMO_ST_SAT_CNV, 1'b1, "STATUS.SAT_CNV");

    // gain near four saturates the output
    write_reg(TMO_REG_OUT_GAIN, 32'hFFFF);
    env.stream.data_mode = TB_DATA_MIXED;
    start_traffic();
    tick(300);
    drain();
    rd(TMO_REG_SAT_OUT, op);
    if (op.rdata == 0) env.sb.intent("SAT_OUT did not count at gain four");
    expect_status(TMO_ST_SAT_OUT, 1'b1, "STATUS.SAT_OUT");

    // lanes zeroed by tx_on or TX_EN still count
    write_reg(TMO_REG_SAT_OUT, 32'h0);
    env.stream.txon_mode = TB_TXON_FAST;
    start_traffic();
    tick(200);
    write_reg(TMO_REG_CTRL, 32'h0);
    tick(200);
    drain();
    rd(TMO_REG_SAT_OUT, op);
    write_reg(TMO_REG_CTRL, TMO_CTRL_RESET);

    // clears that meet counting lanes
    start_traffic();
    for (int i = 0; i < 12; i++) begin
      tick(rng.range(1, 40));
      write_reg(TMO_REG_SAT_CNV + 12'(4 * rng.below(2)), rng.next32());
    end
    drain();
    rd(TMO_REG_SAT_CNV, op);
    rd(TMO_REG_SAT_OUT, op);
    rd(TMO_REG_STATUS, op);
  endtask

endclass

// Bypass, TX_EN, gain and shift changed in traffic
class tb_test_bypass extends tb_test;

  function new(tb_env env);
    super.new(env, "bypass");
  endfunction

  virtual task body();
    bit [31:0] ctrl;
    longint unsigned fires;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 20;
    env.stream.txon_mode = TB_TXON_RUNS;
    env.stream.txon_run_max = 300;
    fires = env.trk.fires;
    push_expect(1'b1, count() + 100, TB_OKAY, "swap to the loaded bank");
    start_traffic();
    wait_fires(fires + 1, "swap to the loaded bank");
    for (int i = 0; i < 50; i++) begin
      tick(rng.range(1, 80));
      ctrl = 32'h0;
      ctrl[TMO_CTRL_TX_EN] = rng.chance(85);
      ctrl[TMO_CTRL_BYPASS] = i % 2 == 0;
      write_reg(TMO_REG_CTRL, ctrl);
      if (rng.chance(30)) write_reg(TMO_REG_OUT_GAIN, 32'(rng.range(0, 32'h7FFF)));
      if (rng.chance(20)) write_reg(TMO_REG_SHIFT, rng.next32());
    end
    tick(100);
  endtask

endclass

// 32 clocks in both banks and in bypass, with every kind of gap
class tb_test_latency extends tb_test;

  function new(tb_env env);
    super.new(env, "latency");
  endfunction

  virtual task body();
    longint unsigned fires;
    env.stream.gap_pct = 30;
    env.stream.burst_gap_permille = 20;
    env.stream.burst_gap_max = 60;
    tick(400);

    // bank 1
    load_bank(1);
    fires = env.trk.fires;
    push_expect(1'b1, count() + 200, TB_OKAY, "swap to bank 1");
    wait_fires(fires + 1, "swap to bank 1");
    tick(400);

    // bypass at unit gain passes the input exactly
    env.stream.txon_mode = TB_TXON_HIGH;
    write_reg(TMO_REG_CTRL, 32'h3);
    tick(TMO_LATENCY + 8);
    env.sb.pass_check = 1'b1;
    tick(400);
    env.sb.pass_check = 1'b0;
    if (env.sb.pass_checks < 100) env.sb.intent("too few bypassed beats were checked");

    // back to bank 0 inside bypass, then out of bypass
    fires = env.trk.fires;
    push_expect(1'b0, count() + 200, TB_OKAY, "swap to bank 0 in bypass");
    wait_fires(fires + 1, "swap to bank 0 in bypass");
    write_reg(TMO_REG_CTRL, 32'h1);
    env.stream.gap_pct = 70;
    tick(300);
    env.stream.gap_pct = 0;
    env.stream.burst_gap_permille = 0;
    tick(200);
    env.stream.gap_pct = 50;
    tick(200);
  endtask

endclass

// tx_on patterns and TXON_DLY changes
class tb_test_txon extends tb_test;

  function new(tb_env env);
    super.new(env, "txon");
  endfunction

  virtual task body();
    longint unsigned fires;
    bit [31:0] delay;
    int choice;
    stop_traffic();
    load_bank(1);
    env.stream.gap_pct = 20;
    env.stream.txon_mode = TB_TXON_RUNS;
    env.stream.txon_run_max = 60;
    fires = env.trk.fires;
    push_expect(1'b1, count() + 100, TB_OKAY, "swap to the loaded bank");
    start_traffic();
    wait_fires(fires + 1, "swap to the loaded bank");
    for (int i = 0; i < 30; i++) begin
      choice = int'(rng.below(8));
      case (choice)
        0: delay = 0;
        1: delay = 1;
        2: delay = 2;
        3: delay = 3;
        4: delay = 255;
        5: delay = 254;
        default: delay = rng.next32();
      endcase
      write_reg(TMO_REG_TXON_DLY, delay);
      if (i == 15) env.stream.txon_mode = TB_TXON_FAST;
      tick(rng.range(20, 400));
    end
  endtask

endclass

// Reset in mid-traffic, with an access in the first clock after the release
class tb_test_reset_mid extends tb_test;

  function new(tb_env env);
    super.new(env, "reset_mid");
  endfunction

  virtual task body();
    tb_axil_op write_first;
    tb_axil_op read_first;
    tb_axil_op op;
    bit [31:0] gain;
    for (int i = 0; i < 6; i++) begin
      random_stream();
      env.stream.sync_permille = 0;
      start_traffic();
      load_bank(1);
      random_host(rng.range(200, 800));

      // transfers in flight when the reset comes
      op = post_write(TMO_REG_SWAP_PUSH, 32'h1);
      op = post_write(tb_coef_addr(1, 2, 1'b0), rng.next32());
      op = post_read(TMO_REG_SWAP_STATUS);
      tick(rng.range(0, 4));
      env.request_reset(rng.range(1, 8));
      tick();
      if (env.vif.rst_n !== 1'b0) env.sb.intent("reset was not asserted");

      // the first accesses after the release
      gain = 32'(rng.range(1, 32'hFFFF));
      env.host.zero_wait_pct = 100;
      write_first = post_write(TMO_REG_OUT_GAIN, gain);
      read_first = post_read(TMO_REG_ID);
      wait_op(write_first);
      wait_op(read_first);
      env.host.zero_wait_pct = 50;
      expect_resp(write_first, TB_OKAY, "first write after reset");
      expect_resp(read_first, TB_OKAY, "first read after reset");
      if (read_first.rdata != TMO_ID_VALUE)
        env.sb.intent($sformatf("first read after reset gave 0x%08h", read_first.rdata));
      if (read_first.accept_cycle != env.ready_cycle)
        env.sb.intent($sformatf(
                      "first read accepted %0d clocks after the readies rose",
                      read_first.accept_cycle - env.ready_cycle
                      ));
      if (write_first.accept_cycle > env.ready_cycle + 2)
        env.sb.intent($sformatf(
                      "first write accepted %0d clocks after the readies rose",
                      write_first.accept_cycle - env.ready_cycle
                      ));
      expect_reg(TMO_REG_OUT_GAIN, 32'hFFFF_FFFF, gain & 32'hFFFF,
                 "OUT_GAIN written first after reset");
      expect_reg(TMO_REG_CTRL, 32'hFFFF_FFFF, TMO_CTRL_RESET, "CTRL reset again");
      expect_reg(TMO_REG_SWAP_STATUS, 32'h7, 32'h0, "queue empty after reset");
      tick(rng.range(40, 200));
    end
  endtask

endclass

// Everything at once on random settings
class tb_test_random extends tb_test;

  longint unsigned clocks = 40000;
  int              resets = 2;

  function new(tb_env env, string name = "random");
    super.new(env, name);
    max_cycles = 200000;
  endfunction

  virtual task body();
    longint unsigned end_cycle;
    longint unsigned plus_clocks;
    if ($value$plusargs("CLOCKS=%d", plus_clocks)) clocks = plus_clocks;
    end_cycle = env.cycle + clocks;
    random_stream();
    fork
      random_host(clocks);
      begin
        while (env.cycle < end_cycle) begin
          tick(rng.range(300, 3000));
          random_stream();
        end
      end
      begin
        for (int i = 0; i < resets; i++) begin
          tick(rng.range(1000, int'(clocks / (resets + 1))));
          env.request_reset(rng.range(1, 8));
        end
      end
    join
  endtask

endclass

// The random test, short, for a run from a random initial state
class tb_test_rand_init extends tb_test_random;

  function new(tb_env env);
    super.new(env, "rand_init");
    clocks = 8000;
    resets = 1;
  endfunction

endclass

// NAMED TESTS
function automatic tb_test tb_make_test(string name, tb_env env);
  tb_test_swap_odd swap_odd;
  tb_test_swap_wrap swap_wrap;
  tb_test_push_order push_order;
  tb_test_sync_jump sync_jump;
  tb_test_sync_reload sync_reload;
  tb_test_sync_in_check sync_in_check;
  tb_test_flush_far flush_far;
  tb_test_order_rule order_rule;
  tb_test_far_push far_push;
  tb_test_far_order far_order;
  tb_test_push_syncs push_syncs;
  tb_test_sync_gap sync_gap;
  tb_test_shadow_write shadow_write;
  tb_test_regs regs;
  tb_test_rw_same rw_same;
  tb_test_sat_bfg sat_bfg;
  tb_test_worst_sum worst_sum;
  tb_test_sat_cnt sat_cnt;
  tb_test_cnv_cancel cnv_cancel;
  tb_test_bypass bypass;
  tb_test_latency latency;
  tb_test_txon txon;
  tb_test_reset_mid reset_mid;
  tb_test_random rnd;
  tb_test_rand_init rand_init;
  case (name)
    "swap_odd": begin
      swap_odd = new(env);
      return swap_odd;
    end
    "swap_wrap": begin
      swap_wrap = new(env);
      return swap_wrap;
    end
    "push_order": begin
      push_order = new(env);
      return push_order;
    end
    "sync_jump": begin
      sync_jump = new(env);
      return sync_jump;
    end
    "sync_reload": begin
      sync_reload = new(env);
      return sync_reload;
    end
    "sync_in_check": begin
      sync_in_check = new(env);
      return sync_in_check;
    end
    "flush_far": begin
      flush_far = new(env);
      return flush_far;
    end
    "order_rule": begin
      order_rule = new(env);
      return order_rule;
    end
    "far_push": begin
      far_push = new(env);
      return far_push;
    end
    "far_order": begin
      far_order = new(env);
      return far_order;
    end
    "push_syncs": begin
      push_syncs = new(env);
      return push_syncs;
    end
    "sync_gap": begin
      sync_gap = new(env);
      return sync_gap;
    end
    "shadow_write": begin
      shadow_write = new(env);
      return shadow_write;
    end
    "regs": begin
      regs = new(env);
      return regs;
    end
    "rw_same": begin
      rw_same = new(env);
      return rw_same;
    end
    "sat_bfg": begin
      sat_bfg = new(env);
      return sat_bfg;
    end
    "worst_sum": begin
      worst_sum = new(env);
      return worst_sum;
    end
    "sat_cnt": begin
      sat_cnt = new(env);
      return sat_cnt;
    end
    "cnv_cancel": begin
      cnv_cancel = new(env);
      return cnv_cancel;
    end
    "bypass": begin
      bypass = new(env);
      return bypass;
    end
    "latency": begin
      latency = new(env);
      return latency;
    end
    "txon": begin
      txon = new(env);
      return txon;
    end
    "reset_mid": begin
      reset_mid = new(env);
      return reset_mid;
    end
    "random": begin
      rnd = new(env);
      return rnd;
    end
    "rand_init": begin
      rand_init = new(env);
      return rand_init;
    end
    default: return tb_make_adp_test(name, env);
  endcase
endfunction
