// Comparison of the block against the model, edge by edge.

class tb_scoreboard;

  virtual tb_if           vif;
  string                  test_name;

  // TOTALS
  int                     errors;
  int                     intent_errors;
  longint unsigned        out_checks;
  longint unsigned        beats_compared;
  longint unsigned        resp_checks;
  longint unsigned        data_checks;
  longint unsigned        settled_checks;
  longint unsigned        irq_checks;
  longint unsigned        cycle;

  // IRQ SETTLE
  bit                     irq_model      [          3];

  // LATENCY MIRROR, independent of the model
  bit                     accept_hist    [TMO_LATENCY];
  bit              [63:0] data_hist      [TMO_LATENCY];

  // PASS-THROUGH CHECK, armed by a test for bypass at unit gain
  bit                     pass_check;
  longint unsigned        pass_checks;

  // FIXED-FIELD CHECK, armed by a test: every valid output matches under a mask
  bit                     field_check;
  bit              [63:0] field_mask;
  bit              [63:0] field_value;
  longint unsigned        field_checks;

  function new(virtual tb_if vif);
    this.vif = vif;
  endfunction

  function string lanes(bit [63:0] data);
    shortint sample[4];
    for (int i = 0; i < 4; i++) sample[i] = shortint'(data[16*i+:16]);
    return $sformatf(
        "0x%016h (lane 1 %0d, %0d j, lane 0 %0d, %0d j)",
        data,
        sample[2],
        sample[3],
        sample[0],
        sample[1]
    );
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= TB_MAX_REPORTS) $error("%s cycle %0d: %s", test_name, cycle, msg);
    else if (errors == TB_MAX_REPORTS + 1)
      $display("%s: further errors are counted only", test_name);
  endfunction

  // A directed case that did not happen as the test meant it
  function void intent(string msg);
    intent_errors++;
    fail({"test expectation: ", msg});
  endfunction

  // STREAM
  function void latency_edge(bit reset, bit accepted, bit [63:0] data);
    bit want;
    bit [63:0] want_data;
    for (int i = TMO_LATENCY - 1; i > 0; i--) begin
      accept_hist[i] = accept_hist[i-1];
      data_hist[i]   = data_hist[i-1];
    end
    accept_hist[0] = accepted;
    data_hist[0]   = data;
    if (reset) begin
      foreach (accept_hist[i]) accept_hist[i] = 1'b0;
    end

    // Index 0 holds this edge, so index 31 is the beat due out now
    want = accept_hist[TMO_LATENCY-1];
    want_data = data_hist[TMO_LATENCY-1];
    if ($isunknown(vif.m_axis_tx_tvalid)) begin
      fail("m_axis_tx_tvalid is unknown");
    end else if (vif.m_axis_tx_tvalid !== want) begin
      fail($sformatf(
           "latency: m_axis_tx_tvalid %0b, a beat %s accepted 31 edges before",
           vif.m_axis_tx_tvalid,
           want ? "was" : "was not"
           ));
    end
    if (pass_check && want && vif.m_axis_tx_tvalid === 1'b1) begin
      pass_checks++;
      if (vif.m_axis_tx_tdata !== want_data) begin
        intent($sformatf(
               "bypass at unit gain: out %s, in %s", lanes(vif.m_axis_tx_tdata), lanes(want_data)));
      end
    end
  endfunction

  function void out_edge(int exp_valid, longint unsigned exp_data);
    string expected;
    string seen;
    string stimulus;
    out_checks++;
    if (vif.m_axis_tx_tvalid !== 1'(exp_valid)) begin
      fail($sformatf("m_axis_tx_tvalid: expected %0d, seen %b", exp_valid, vif.m_axis_tx_tvalid));
      return;
    end
    if (exp_valid == 0) return;
    beats_compared++;
    if (vif.m_axis_tx_tdata !== exp_data) begin
      expected = lanes(exp_data);
      seen = lanes(vif.m_axis_tx_tdata);
      stimulus = lanes(data_hist[TMO_LATENCY-1]);
      fail($sformatf("m_axis_tx_tdata: expected %s, seen %s, input %s", expected, seen, stimulus));
    end
    if (field_check) begin
      field_checks++;
      if ((vif.m_axis_tx_tdata & field_mask) !== (field_value & field_mask)) begin
        intent($sformatf(
               "output 0x%016h, expected 0x%016h under mask 0x%016h",
               vif.m_axis_tx_tdata,
               field_value,
               field_mask
               ));
      end
    end
  endfunction

  function void idle_outputs();
    if (vif.m_axis_tx_tvalid !== 1'b0) fail("m_axis_tx_tvalid high in reset");
    if (vif.s_axil_bvalid !== 1'b0) fail("s_axil_bvalid high in reset");
    if (vif.s_axil_rvalid !== 1'b0) fail("s_axil_rvalid high in reset");
  endfunction

  // IRQ, compared once the model level has held for three edges
  function void irq_edge(bit level);
    irq_model[2] = irq_model[1];
    irq_model[1] = irq_model[0];
    irq_model[0] = level;
    if ($isunknown(vif.irq)) begin
      fail("irq is unknown");
      return;
    end
    if (irq_model[0] != irq_model[1] || irq_model[1] != irq_model[2]) return;
    irq_checks++;
    if (vif.irq !== irq_model[0]) begin
      fail($sformatf("irq: expected %0b for three edges, seen %b", irq_model[0], vif.irq));
    end
  endfunction

  // AXI RESPONSES
  function void write_end(tb_axil_op op);
    if (op == null) begin
      fail("write response without an accepted write");
      return;
    end
    resp_checks++;
    if (op.exp_resp == TB_VERDICT) begin
      fail($sformatf("%s: BRESP %0d came before the push verdict", op.describe(), op.resp));
    end else if (op.exp_resp == TB_UNKNOWN) begin
      fail($sformatf("%s: BRESP %0d with no expected response", op.describe(), op.resp));
    end else if (int'(op.resp) != op.exp_resp) begin
      fail($sformatf("%s: BRESP expected %0d, seen %0d", op.describe(), op.exp_resp, op.resp));
    end
  endfunction

  // settled: nothing could change the value between accept and data, so a
  // value the model calls live is compared as well
  function void read_end(tb_axil_op op, bit settled);
    if (op == null) begin
      fail("read data without an accepted read");
      return;
    end
    resp_checks++;
    if (int'(op.resp) != op.exp_resp) begin
      fail($sformatf("%s: RRESP expected %0d, seen %0d", op.describe(), op.exp_resp, op.resp));
    end
    if (!op.exp_exact && !settled) return;
    if (op.exp_exact) data_checks++;
    else settled_checks++;
    if (op.rdata != op.exp_data) begin
      fail($sformatf("%s: RDATA expected 0x%08h, seen 0x%08h", op.describe(), op.exp_data, op.rdata
           ));
    end
  endfunction

endclass
