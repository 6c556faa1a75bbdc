// Stimulus, model glue, scoreboard and tests of the top-level testbench.
package tb_pkg;

  `include "tmo_defs.vh"
  `include "tmo_regs.vh"

  // CLOCK PHASES
  // Inputs change and outputs are read away from the rising edge, so the
  // testbench never races the design.
  localparam integer TB_HALF_PERIOD = 10;
  localparam integer TB_TEST_AT = 1;  // after the falling edge
  localparam integer TB_DRIVE_AT = 2;
  localparam integer TB_SAMPLE_AT = 8;

  // LIMITS
  localparam integer TB_MAX_REPORTS = 40;
  localparam integer TB_AXI_TIMEOUT = 3000;
  localparam integer TB_READY_EDGES = 4;  // edges from release to ready
  localparam integer TB_DRAIN_CLOCKS = 48;

  // DATA MODES
  localparam integer TB_DATA_MIXED = 0;
  localparam integer TB_DATA_RANDOM = 1;
  localparam integer TB_DATA_CORNER = 2;
  localparam integer TB_DATA_SMALL = 3;
  localparam integer TB_DATA_CONST = 4;
  localparam integer TB_DATA_GAUSS = 5;

  // TX_ON MODES
  localparam integer TB_TXON_HIGH = 0;
  localparam integer TB_TXON_RUNS = 1;
  localparam integer TB_TXON_FAST = 2;

  // RESPONSES
  localparam integer TB_OKAY = 0;
  localparam integer TB_SLVERR = 2;
  localparam integer TB_VERDICT = -1;
  localparam integer TB_UNKNOWN = -3;

  // MODEL
  import "DPI-C" function void tmo_model_init(
    input int cross_en,
    input int adp_en
  );
  import "DPI-C" function void tmo_model_reset();
  import "DPI-C" function void tmo_model_adp_built(int built);
  import "DPI-C" function void tmo_model_adp_follow(int follow);
  import "DPI-C" function int tmo_model_adp_step(int step);
  import "DPI-C" function void tmo_model_edge(
    input int              tx_valid,
    input longint unsigned tx_data,
    input int              sync,
    input int              tx_on,
    input int              obs_valid,
    input longint unsigned obs_data
  );
  import "DPI-C" function int tmo_model_write(
    input int unsigned addr,
    input int unsigned data,
    input int unsigned wstrb
  );
  import "DPI-C" function int unsigned tmo_model_read(
    input  int unsigned addr,
    output int          resp,
    output int          exact
  );
  import "DPI-C" function int tmo_model_out(output longint unsigned data);
  import "DPI-C" function int tmo_model_push_resp(output int resp);
  import "DPI-C" function int tmo_model_irq();

  // PINS AT ONE EDGE
  typedef struct {
    bit        rst_n;
    bit        tx_valid;
    bit        tx_ready;
    bit [63:0] tx_data;
    bit        sync;
    bit        tx_on;
    bit        obs_valid;
    bit        obs_ready;
    bit [63:0] obs_data;
    bit        awvalid;
    bit        awready;
    bit [11:0] awaddr;
    bit        wvalid;
    bit        wready;
    bit [31:0] wdata;
    bit [3:0]  wstrb;
    bit        bvalid;
    bit        bready;
    bit [1:0]  bresp;
    bit        arvalid;
    bit        arready;
    bit [11:0] araddr;
    bit        rvalid;
    bit        rready;
    bit [31:0] rdata;
    bit [1:0]  rresp;
    bit        eng_arm;
    bit        eng_we;
    bit        eng_push;
  } tb_pins_t;

  // ENGINE STEPS
  // The model leaves the clocks of the capture arm, the first coefficient
  // write and the push request open, so tb_adp_probe copies them here from
  // the ports of tmo_lms.
  bit tb_probe_bound;
  bit tb_probe_arm;
  bit tb_probe_we;
  bit tb_probe_push;

  typedef class tb_env;

  // Signed distance a - b modulo 2^64
  function automatic longint tb_dist(longint unsigned a, longint unsigned b);
    return longint'(a - b);
  endfunction

  // Register address of one coefficient word
  function automatic bit [11:0] tb_coef_addr(int bank, int term, bit im);
    return 12'(TMO_REG_COEF_BASE + bank * TMO_COEF_BANK_STRIDE + 8 * term + (im ? 4 : 0));
  endfunction

  // Byte-lane merge of a register write
  function automatic bit [31:0] tb_merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] bytes;
    for (int b = 0; b < 4; b++) bytes[8*b+:8] = strb[b] ? 8'hFF : 8'h00;
    return (old & ~bytes) | (data & bytes);
  endfunction

  `include "tb_rng.svh"
  `include "tb_axil.svh"
  `include "tb_stream.svh"
  `include "tb_tracker.svh"
  `include "tb_coverage.svh"
  `include "tb_scoreboard.svh"
  `include "tb_test.svh"
  `include "tb_tests_swap.svh"
  `include "tb_tests_adp.svh"
  `include "tb_tests_reset.svh"
  `include "tb_tests_review.svh"
  `include "tb_tests_review2.svh"
  `include "tb_tests_path.svh"
  `include "tb_env.svh"

endpackage
