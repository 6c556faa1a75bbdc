// Start of tmo_dpd from an unknown state: reset, known control outputs, beats and register reads.
module tb_gls_xstart;

  `include "tmo_defs.vh"
  `include "tmo_regs.vh"

  // CLOCK PHASES
  // Inputs change two units after the falling edge and outputs are read two
  // units before the rising edge.
  localparam integer HALF_PERIOD = 10;
  localparam integer DRIVE_AT = 2;
  localparam integer CHECK_AT = 8;

  // LENGTHS
  localparam integer X_CLOCKS = 3;  // every input unknown
  localparam integer RESET_CLOCKS = 5;
  localparam integer WATCH_CLOCKS = 500;  // quiet clocks after the release
  localparam integer READY_EDGES = 4;  // edges from release to the stream readies
  localparam integer BEATS = 8;
  localparam integer WAIT_CLOCKS = 100;
  localparam integer MAX_CLOCKS = 2000;
  localparam integer MAX_REPORTS = 40;

  logic clk = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  // PORTS
  logic        rst_n = 1'bx;
  logic        s_axis_tx_tvalid = 1'bx;
  wire         s_axis_tx_tready;
  logic [63:0] s_axis_tx_tdata = 'x;
  wire         m_axis_tx_tvalid;
  wire  [63:0] m_axis_tx_tdata;
  logic        s_axis_obs_tvalid = 1'bx;
  wire         s_axis_obs_tready;
  logic [63:0] s_axis_obs_tdata = 'x;
  logic        sync = 1'bx;
  logic        tx_on = 1'bx;
  logic        s_axil_awvalid = 1'bx;
  wire         s_axil_awready;
  logic [11:0] s_axil_awaddr = 'x;
  logic        s_axil_wvalid = 1'bx;
  wire         s_axil_wready;
  logic [31:0] s_axil_wdata = 'x;
  logic [ 3:0] s_axil_wstrb = 'x;
  wire         s_axil_bvalid;
  logic        s_axil_bready = 1'bx;
  wire  [ 1:0] s_axil_bresp;
  logic        s_axil_arvalid = 1'bx;
  wire         s_axil_arready;
  logic [11:0] s_axil_araddr = 'x;
  wire         s_axil_rvalid;
  logic        s_axil_rready = 1'bx;
  wire  [31:0] s_axil_rdata;
  wire  [ 1:0] s_axil_rresp;
  wire         irq;

  tmo_dpd u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tvalid (s_axis_tx_tvalid),
      .s_axis_tx_tready (s_axis_tx_tready),
      .s_axis_tx_tdata  (s_axis_tx_tdata),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tdata  (m_axis_tx_tdata),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .s_axis_obs_tdata (s_axis_obs_tdata),
      .sync             (sync),
      .tx_on            (tx_on),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .irq              (irq)
  );

  // CONTROL OUTPUTS
  wire [12:0] control = {
    s_axis_tx_tready,
    s_axis_obs_tready,
    m_axis_tx_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rresp,
    irq
  };
  wire [4:0] readies = {
    s_axis_tx_tready, s_axis_obs_tready, s_axil_awready, s_axil_wready, s_axil_arready
  };

  // STATE OF THE RUN
  int unsigned cycle = 0;
  int reset_checks = 0;
  int released = -1;  // checks since the release, -1 before it
  int errors = 0;
  int unknown_checks = 0;
  int beats_in = 0;
  int beats_out = 0;
  int reads_done = 0;
  bit stream_ready_seen = 1'b0;
  bit read_open = 1'b0;
  bit ar_fire;
  bit r_fire;
  logic [31:0] rdata_seen;
  logic [1:0] rresp_seen;
  bit [TMO_LATENCY-1:0] accept_hist = '0;
  logic [63:0] data_hist[TMO_LATENCY];

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("clock %0d: %s", cycle, text);
  endfunction

  // CHECK OF ONE CLOCK
  // A beat accepted at the edge after check c is on m_axis_tx at check
  // c + 32, one check per clock.
  function automatic void check();
    bit tx_fire;
    ar_fire = 1'b0;
    r_fire  = 1'b0;
    if (rst_n === 1'b0) begin
      if (reset_checks > 0) begin
        if (readies !== 5'b0) fail($sformatf("readies %b in reset", readies));
        if (m_axis_tx_tvalid !== 1'b0) fail("m_axis_tx_tvalid not low in reset");
      end
      reset_checks++;
      return;
    end
    if (released < 0) return;
    released++;

    if ($isunknown(control)) begin
      unknown_checks++;
      fail($sformatf(
           "control outputs unknown: %b (tready, obs tready, tvalid, awready, wready, bvalid, bresp, arready, rvalid, rresp, irq)",
           control
           ));
    end

    if (s_axis_tx_tready === 1'b1) stream_ready_seen = 1'b1;
    if (stream_ready_seen && (s_axis_tx_tready !== 1'b1 || s_axis_obs_tready !== 1'b1))
      fail("a stream ready fell outside reset");
    if (released > READY_EDGES && !stream_ready_seen)
      fail($sformatf("s_axis_tx_tready still low %0d edges after the release", released - 1));
    if (released > READY_EDGES && !read_open && s_axil_arready !== 1'b1)
      fail("s_axil_arready low with no read pending");

    if (m_axis_tx_tvalid !== accept_hist[TMO_LATENCY-1])
      fail($sformatf(
           "m_axis_tx_tvalid %b where the beat history gives %b",
           m_axis_tx_tvalid,
           accept_hist[TMO_LATENCY-1]
           ));
    if (m_axis_tx_tvalid === 1'b1) begin
      beats_out++;
      // At the reset values the output is the input halved and doubled, with
      // halves rounded to even, so even samples pass unchanged.
      if (m_axis_tx_tdata !== data_hist[TMO_LATENCY-1])
        fail($sformatf(
             "output beat 0x%016h, input beat 0x%016h", m_axis_tx_tdata, data_hist[TMO_LATENCY-1]));
    end

    tx_fire = s_axis_tx_tvalid === 1'b1 && s_axis_tx_tready === 1'b1;
    if (tx_fire) beats_in++;
    accept_hist = {accept_hist[TMO_LATENCY-2:0], tx_fire};
    for (int stage = TMO_LATENCY - 1; stage > 0; stage--) data_hist[stage] = data_hist[stage-1];
    data_hist[0] = s_axis_tx_tdata;

    ar_fire = s_axil_arvalid === 1'b1 && s_axil_arready === 1'b1;
    r_fire = s_axil_rvalid === 1'b1 && s_axil_rready === 1'b1;
    if (s_axil_rvalid === 1'b1 && !read_open) fail("s_axil_rvalid with no read accepted");
    if (ar_fire) read_open = 1'b1;
    else if (r_fire) read_open = 1'b0;
    if (r_fire) begin
      rdata_seen = s_axil_rdata;
      rresp_seen = s_axil_rresp;
    end
  endfunction

  // Ends the clock at its check and waits for the next drive point
  task automatic clock();
    #(CHECK_AT - DRIVE_AT);
    check();
    @(negedge clk);
    #(DRIVE_AT);
    cycle++;
    if (cycle > MAX_CLOCKS) begin
      $display("GLS_XSTART cycles=%0d errors=%0d result=FAIL (cycle limit)", cycle, errors);
      $fatal(1, "cycle limit of %0d clocks reached", MAX_CLOCKS);
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, input logic [31:0] expected);
    int waited;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = addr;
    waited = 0;
    do begin
      clock();
      waited++;
    end while (!ar_fire && waited < WAIT_CLOCKS);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 'x;
    if (!ar_fire) begin
      fail($sformatf("read of 0x%03h not accepted in %0d clocks", addr, WAIT_CLOCKS));
      return;
    end
    waited = 0;
    do begin
      clock();
      waited++;
    end while (!r_fire && waited < WAIT_CLOCKS);
    if (!r_fire) begin
      fail($sformatf("no read data for 0x%03h in %0d clocks", addr, WAIT_CLOCKS));
      return;
    end
    reads_done++;
    if (rdata_seen !== expected || rresp_seen !== 2'b00)
      fail($sformatf(
           "read of 0x%03h gave 0x%08h with response %b, expected 0x%08h OKAY",
           addr,
           rdata_seen,
           rresp_seen,
           expected
           ));
  endtask

  // STIMULUS
  initial begin
    @(negedge clk);
    #(DRIVE_AT);

    // unknown start
    repeat (X_CLOCKS) clock();

    // reset, with every valid and ready input low and the data unknown
    rst_n = 1'b0;
    s_axis_tx_tvalid = 1'b0;
    s_axis_obs_tvalid = 1'b0;
    sync = 1'b0;
    tx_on = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    repeat (RESET_CLOCKS) clock();

    // release and quiet clocks
    rst_n = 1'b1;
    released = 0;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    repeat (WATCH_CLOCKS) clock();

    // beats, of even samples
    tx_on = 1'b1;
    for (int beat = 0; beat < BEATS; beat++) begin
      s_axis_tx_tvalid = 1'b1;
      s_axis_tx_tdata  = {16'(1000 * beat), 16'(-300 * beat), 16'(2000 - 78 * beat), 16'(6 * beat)};
      clock();
    end
    s_axis_tx_tvalid = 1'b0;
    s_axis_tx_tdata  = 'x;
    repeat (TMO_LATENCY + 8) clock();

    // register reads
    read_reg(TMO_REG_ID, TMO_ID_VALUE);
    read_reg(TMO_REG_CTRL, TMO_CTRL_RESET);
    repeat (8) clock();

    if (beats_in != BEATS) fail($sformatf("%0d of %0d beats accepted", beats_in, BEATS));
    if (beats_out != beats_in) fail($sformatf("%0d beats in, %0d out", beats_in, beats_out));
    if (reads_done != 2) fail($sformatf("%0d of 2 reads done", reads_done));
    $display(
        "GLS_XSTART cycles=%0d reset_checks=%0d checks_after_release=%0d unknown_checks=%0d beats_in=%0d beats_out=%0d reads=%0d errors=%0d result=%s",
        cycle, reset_checks, released, unknown_checks, beats_in, beats_out, reads_done, errors,
        errors == 0 ? "PASS" : "FAIL");
    if (errors != 0) $fatal(1, "the start from X failed");
    $finish;
  end

endmodule
