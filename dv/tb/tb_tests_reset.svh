// Resets in the middle of adaptation: rst_n, and the engine's own reset by
// clearing the adaptation enable.

// Clearing ENABLE mid capture, mid alignment and mid LMS pass, each followed
// at once by a new start, and a full block after the last one
class tb_test_adp_restart extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_restart");
    max_cycles = 3 * TB_BLOCK_CLOCKS;
  endfunction

  // The abort and the new start posted together, so the start is accepted
  // as soon as the abort has its response
  task abort_restart(string what);
    tb_axil_op abort_op;
    tb_axil_op start_op;
    bit [31:0] value;
    bit exact;
    abort_op = post_write(TB_ADP_CTRL, 32'h0);
    start_op = post_write(TB_ADP_CTRL, TB_ADP_CONT);
    wait_op(abort_op);
    wait_op(start_op);
    expect_resp(abort_op, TB_OKAY, {what, ": abort"});
    expect_resp(start_op, TB_OKAY, {what, ": start at once"});
    if (start_op.accept_cycle > abort_op.done_cycle + 4)
      env.sb.intent($sformatf("%s: start accepted %0d clocks after the abort response", what,
                              start_op.accept_cycle - abort_op.done_cycle));
    read_status(value, exact);
    if (!value[TB_ADP_BUSY] || value[TB_ADP_HALTED])
      env.sb.intent($sformatf("%s: engine not busy after the new start, ADP_STATUS 0x%08h", what,
                              value));
    expect_status(TMO_ST_ADP_REFUSED, 1'b0, {what, ": start not refused"});
  endtask

  virtual task body();
    bit [31:0] value;
    bit exact;
    tb_axil_op op;
    setup_engine();
    fill_shadow();
    tick(200);
    start_cont("first start");

    wait_state(TB_ST_CAPTURE, "first capture");
    tick(500);
    abort_restart("mid capture");

    wait_state(TB_ST_ALIGN, "alignment");
    tick(5000);
    abort_restart("mid alignment");

    wait_state(TB_ST_LMS, "LMS pass");
    tick(5000);
    abort_restart("mid LMS pass");
    expect_banks("banks after three aborts");

    // the block after the last start runs to its swap
    wait_status(TMO_ST_ADP_DONE, "block after the restarts");
    rd(TB_ADP_BLOCKS, op);
    if (op.rdata != 32'h1) env.sb.intent($sformatf("BLOCKS %0d after the push", op.rdata));
    read_status(value, exact);
    if (!value[TB_ADP_BUSY] || value[TB_ADP_HALTED])
      env.sb.intent($sformatf("engine not busy after the push, ADP_STATUS 0x%08h", value));
    tick(400);
    expect_status(TMO_ST_SWAP_FIRED, 1'b1, "engine swap fired");
    expect_status(TMO_ST_ADP_HALTED, 1'b0, "no halt");
    expect_status(TMO_ST_BLK_REJECTED, 1'b0, "no rejection");
    expect_active(1, "bank 1 active after the swap");
    abort("abort at the end");
    wait_settled("idle at the end");
    expect_no_rejections("restarts");
    read_banks();
  endtask

endclass

// rst_n asserted alone during a capture and during an LMS pass, each with a
// write in flight, then a read, a write and a beat in the first clock after
// the release, and a full block after the second reset
class tb_test_adp_reset extends tb_test_adp;

  function new(tb_env env);
    super.new(env, "adp_reset");
    max_cycles = 3 * TB_BLOCK_CLOCKS;
  endfunction

  task reset_with_write(string what);
    tb_axil_op in_flight;
    tb_axil_op write_first;
    tb_axil_op read_first;
    bit [31:0] gain;
    in_flight = post_write(TB_ADP_ERR_BOUND, 32'h0);
    while (!in_flight.started) tick();
    env.request_reset(rng.range(1, 6));
    tick();
    if (env.vif.rst_n !== 1'b0) env.sb.intent({what, ": reset was not asserted"});

    gain = 32'(rng.range(32'h3000, 32'h5000));
    env.host.zero_wait_pct = 100;
    write_first = post_write(TMO_REG_OUT_GAIN, gain);
    read_first = post_read(TB_ADP_STATUS);
    wait_ready();
    if (env.last_beat_cycle != env.ready_cycle)
      env.sb.intent({what, ": no beat accepted at the edge where the readies rose"});
    wait_op(write_first);
    wait_op(read_first);
    env.host.zero_wait_pct = 50;
    if (!in_flight.abandoned) env.sb.intent({what, ": the write in flight was answered"});
    expect_resp(write_first, TB_OKAY, {what, ": first write"});
    expect_resp(read_first, TB_OKAY, {what, ": first read"});
    if (read_first.rdata != 32'h0)
      env.sb.intent($sformatf("%s: ADP_STATUS 0x%08h after reset", what, read_first.rdata));
    if (read_first.accept_cycle != env.ready_cycle)
      env.sb.intent($sformatf("%s: first read accepted %0d clocks after the readies rose", what,
                              read_first.accept_cycle - env.ready_cycle));
    if (write_first.accept_cycle > env.ready_cycle + 2)
      env.sb.intent($sformatf("%s: first write accepted %0d clocks after the readies rose", what,
                              write_first.accept_cycle - env.ready_cycle));

    // reset values again, the engine idle and both banks clear
    expect_reg(TB_ADP_CTRL, 32'hFFFF_FFFF, 32'h0, {what, ": ADP_CTRL"});
    expect_reg(TB_ADP_ERR_BOUND, 32'hFFFF_FFFF, 32'h0019_999A, {what, ": ERR_BOUND"});
    expect_reg(TB_ADP_ALN_CFG, 32'hFFFF_FFFF, 32'h3, {what, ": ALN_CFG"});
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h0, {what, ": BLOCKS"});
    expect_reg(TMO_REG_OUT_GAIN, 32'hFFFF, gain, {what, ": OUT_GAIN written first"});
    expect_reg(TMO_REG_STATUS, 32'hFFFF_FFFF, 32'h0, {what, ": STATUS"});
    expect_queue(0, 0, {what, ": queue"});
    expect_active(0, {what, ": bank 0 active"});
    for (int term = 0; term < TB_ADP_TERMS; term++) begin
      expect_reg(tb_coef_addr(1, term, 1'b0), 32'hFFFF_FFFF, 32'h0, {what, ": bank 1 cleared"});
    end
  endtask

  virtual task body();
    bit [31:0] value;
    bit exact;
    setup_engine();
    fill_shadow();
    tick(200);
    start_cont("first start");
    wait_state(TB_ST_CAPTURE, "capture");
    tick(700);
    reset_with_write("reset mid capture");

    setup_engine();
    fill_shadow();
    tick(200);
    start_cont("second start");
    wait_state(TB_ST_LMS, "LMS pass");
    tick(3000);
    reset_with_write("reset mid LMS pass");

    // a full block after the reset
    setup_engine();
    tick(200);
    start_cont("third start");
    wait_status(TMO_ST_ADP_DONE, "block after the resets");
    read_status(value, exact);
    if (!value[TB_ADP_BUSY] || value[TB_ADP_HALTED])
      env.sb.intent($sformatf("engine not busy after the push, ADP_STATUS 0x%08h", value));
    tick(400);
    expect_status(TMO_ST_SWAP_FIRED, 1'b1, "engine swap fired");
    expect_active(1, "bank 1 active after the swap");
    abort("abort at the end");
    wait_settled("idle at the end");
    expect_reg(TB_ADP_BLOCKS, 32'hFFFF_FFFF, 32'h1, "one block written");
    expect_no_rejections("after the resets");
    read_banks();
  endtask

endclass

// NAMED RESET TESTS
function automatic tb_test tb_make_reset_test(string name, tb_env env);
  tb_test_adp_restart adp_restart;
  tb_test_adp_reset adp_reset;
  case (name)
    "adp_restart": begin
      adp_restart = new(env);
      return adp_restart;
    end
    "adp_reset": begin
      adp_reset = new(env);
      return adp_reset;
    end
    default: return tb_make_review_test(name, env);
  endcase
endfunction
