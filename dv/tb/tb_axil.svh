// AXI4-Lite transfers and the master that drives them with random timing.

class tb_axil_op;

  bit                     write;
  bit              [11:0] addr;
  bit              [31:0] data;
  bit              [ 3:0] strb;

  // SWAP_PUSH bookkeeping
  bit                     push;
  longint unsigned        push_idx;
  bit                     push_bank;

  // PROGRESS
  bit                     started;
  bit                     accepted;
  bit                     done;
  bit                     abandoned;
  longint unsigned        post_cycle;
  longint unsigned        accept_cycle;
  longint unsigned        done_cycle;

  // SEEN AT THE PORTS
  bit              [ 1:0] resp;
  bit              [31:0] rdata;

  // EXPECTED FROM THE MODEL
  int                     exp_resp;
  bit              [31:0] exp_data;
  bit                     exp_exact;

  function new(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    this.write = write;
    this.addr  = addr;
    this.data  = data;
    this.strb  = strb;
    exp_resp   = TB_UNKNOWN;
  endfunction

  function string describe();
    string where;
    where = accepted ? $sformatf(" accepted at edge %0d", accept_cycle) : "";
    if (write) return $sformatf("write 0x%03h data 0x%08h strb %b%s", addr, data, strb, where);
    return $sformatf("read 0x%03h%s", addr, where);
  endfunction

endclass

class tb_axil_master;

  virtual tb_if vif;
  tb_rng rng;

  tb_axil_op write_queue[$];
  tb_axil_op read_queue[$];
  tb_axil_op write_cur;  // address and data phase
  tb_axil_op read_cur;
  tb_axil_op write_resp;  // accepted, response outstanding
  tb_axil_op read_resp;

  // TIMING KNOBS
  int valid_wait_max = 3;
  int zero_wait_pct = 50;
  int split_pct = 20;  // AWVALID and WVALID in different clocks
  int bready_pct = 80;
  int rready_pct = 80;

  // CHANNEL STATE
  bit aw_done;
  bit w_done;
  int aw_wait;
  int w_wait;
  int ar_wait;
  bit rst_seen;  // rst_n at the previous drive
  longint unsigned writes_done;
  longint unsigned reads_done;

  function new(virtual tb_if vif, tb_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void post(tb_axil_op op, longint unsigned cycle);
    op.post_cycle = cycle;
    if (op.write) write_queue.push_back(op);
    else read_queue.push_back(op);
  endfunction

  function bit idle();
    return write_queue.size() == 0 && read_queue.size() == 0 && write_cur == null &&
        read_cur == null && write_resp == null && read_resp == null;
  endfunction

  function int pick_wait();
    if (rng.chance(zero_wait_pct)) return 0;
    return rng.range(0, valid_wait_max);
  endfunction

  // Reset drops every transfer in flight and every one queued, as a master in
  // the same reset would
  function void abandon(longint unsigned cycle);
    tb_axil_op ops[$];
    ops = {write_queue, read_queue};
    write_queue.delete();
    read_queue.delete();
    ops.push_back(write_cur);
    ops.push_back(read_cur);
    ops.push_back(write_resp);
    ops.push_back(read_resp);
    foreach (ops[i]) begin
      if (ops[i] != null) begin
        ops[i].abandoned = 1'b1;
        ops[i].done = 1'b1;
        ops[i].done_cycle = cycle;
      end
    end
    write_cur  = null;
    read_cur   = null;
    write_resp = null;
    read_resp  = null;
  endfunction

  // DRIVE
  function void drive(bit rst_n);
    bit release_now;
    release_now = rst_n && !rst_seen;
    rst_seen = rst_n;

    // Junk on every payload that is not valid
    vif.s_axil_awaddr = 12'(rng.next32());
    vif.s_axil_wdata = rng.next32();
    vif.s_axil_wstrb = 4'(rng.next32());
    vif.s_axil_araddr = 12'(rng.next32());
    vif.s_axil_awvalid = 1'b0;
    vif.s_axil_wvalid = 1'b0;
    vif.s_axil_arvalid = 1'b0;
    vif.s_axil_bready = rng.chance(bready_pct);
    vif.s_axil_rready = rng.chance(rready_pct);
    if (!rst_n || release_now) begin
      vif.s_axil_bready = 1'b0;
      vif.s_axil_rready = 1'b0;
      return;
    end

    // WRITE CHANNELS
    if (write_cur == null && write_queue.size() > 0) begin
      write_cur = write_queue.pop_front();
      write_cur.started = 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      aw_wait = pick_wait();
      w_wait = rng.chance(split_pct) ? pick_wait() : aw_wait;
    end
    if (write_cur != null) begin
      if (!aw_done && aw_wait == 0) begin
        vif.s_axil_awvalid = 1'b1;
        vif.s_axil_awaddr  = write_cur.addr;
      end
      if (!w_done && w_wait == 0) begin
        vif.s_axil_wvalid = 1'b1;
        vif.s_axil_wdata  = write_cur.data;
        vif.s_axil_wstrb  = write_cur.strb;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
    end

    // READ CHANNEL
    if (read_cur == null && read_queue.size() > 0) begin
      read_cur = read_queue.pop_front();
      read_cur.started = 1'b1;
      ar_wait = pick_wait();
    end
    if (read_cur != null) begin
      if (ar_wait == 0) begin
        vif.s_axil_arvalid = 1'b1;
        vif.s_axil_araddr  = read_cur.addr;
      end
      if (ar_wait > 0) ar_wait--;
    end
  endfunction

  // HANDSHAKES AT ONE EDGE
  // Returns the transfers accepted and completed at the edge.
  function void observe(tb_pins_t p, longint unsigned cycle, output tb_axil_op write_acc,
                        output tb_axil_op read_acc, output tb_axil_op write_end,
                        output tb_axil_op read_end);
    write_acc = null;
    read_acc  = null;
    write_end = null;
    read_end  = null;

    // responses first, they belong to earlier transfers
    if (p.bvalid && p.bready) begin
      write_end = write_resp;
      if (write_resp != null) begin
        write_resp.resp = p.bresp;
        write_resp.done = 1'b1;
        write_resp.done_cycle = cycle;
        writes_done++;
        write_resp = null;
      end
    end
    if (p.rvalid && p.rready) begin
      read_end = read_resp;
      if (read_resp != null) begin
        read_resp.resp = p.rresp;
        read_resp.rdata = p.rdata;
        read_resp.done = 1'b1;
        read_resp.done_cycle = cycle;
        reads_done++;
        read_resp = null;
      end
    end

    if (write_cur != null) begin
      if (p.awvalid && p.awready) aw_done = 1'b1;
      if (p.wvalid && p.wready) w_done = 1'b1;
      if (aw_done && w_done) begin
        write_cur.accepted = 1'b1;
        write_cur.accept_cycle = cycle;
        write_acc = write_cur;
        write_resp = write_cur;
        write_cur = null;
      end
    end
    if (read_cur != null && p.arvalid && p.arready) begin
      read_cur.accepted = 1'b1;
      read_cur.accept_cycle = cycle;
      read_acc = read_cur;
      read_resp = read_cur;
      read_cur = null;
    end
  endfunction

endclass
