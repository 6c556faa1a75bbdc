// Adaptation window registers, block settings, results and rejection counters.
module tmo_lms_regs (
    input  wire        clk,
    input  wire        rst_n,
    // window access
    input  wire        csr_adp_wr,
    input  wire        csr_adp_rd,
    input  wire [ 7:0] csr_adp_addr,
    input  wire [31:0] csr_adp_wdata,
    output wire        adp_ack,
    output wire [31:0] adp_rdata,
    output wire        adp_err,
    // start check
    input  wire [ 2:0] in_swq_count,
    input  wire        in_push_busy,
    input  wire        in_draining,
    // control to the sequencer
    output wire        reg_start,
    output wire        reg_start_cont,
    output wire        reg_abort,
    output wire        reg_ev_refused,
    output wire [63:0] reg_cap_start,
    output wire [15:0] reg_cap_lead,
    // block settings, copied when a capture is armed
    input  wire        seq_arm,
    input  wire [63:0] seq_arm_idx,
    output wire [31:0] blk_power_floor,
    output wire [ 7:0] blk_peak_frac,
    output wire [ 1:0] blk_refine,
    output wire [ 2:0] blk_passes,
    output wire [ 4:0] blk_leak,
    output wire [34:0] blk_step,
    output wire [15:0] blk_swap_lead,
    output wire [31:0] blk_err_bound,
    output wire [31:0] blk_norm_bound,
    // engine state
    input  wire        seq_busy,
    input  wire [ 3:0] seq_state,
    input  wire [ 2:0] seq_halt_reason,
    input  wire        seq_reverted,
    input  wire        seq_rev_fail,
    input  wire        seq_prev,
    input  wire [ 3:0] seq_last_rej,
    input  wire        seq_vsat,
    input  wire        seq_csat,
    // result updates
    input  wire        seq_upd_pwr,
    input  wire        seq_upd_lag,
    input  wire        seq_upd_delay,
    input  wire        seq_upd_ginv,
    input  wire [31:0] aln_pwr,
    input  wire [ 9:0] aln_lag,
    input  wire [21:0] aln_delay,
    input  wire [23:0] aln_ginv_re,
    input  wire [23:0] aln_ginv_im,
    input  wire        seq_upd_blk_err,
    input  wire [31:0] core_blk_err,
    input  wire        wb_norm_valid,
    input  wire [31:0] wb_norm,
    input  wire        seq_upd_blocks,
    input  wire        seq_upd_swap,
    input  wire [63:0] seq_swap_idx,
    input  wire        seq_rej,
    input  wire [ 3:0] seq_rej_reason
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  localparam integer DATA_W = 32;
  localparam integer IDX_W = TMO_IDX_W;
  localparam integer HALF_W = TMO_HALF_W;
  localparam integer WORD_W = 6;  // word offset, address bits 7:2
  localparam integer LEAD_W = TMO_ADP_LEAD_W;
  localparam integer STEP_W = TMO_ADP_STEP_W;
  localparam integer ORDERS = TMO_K;
  localparam integer LEAK_W = TMO_ADP_LEAK_W;
  localparam integer PASS_W = 3;
  localparam integer REFINE_W = 2;
  localparam integer PEAK_W = 8;
  localparam integer REASONS = TMO_ADP_REASONS;
  localparam integer REASON_W = TMO_ADP_REASON_W;
  localparam integer LAG_W = TMO_ADP_LAG_W;
  localparam integer DLY_W = TMO_ADP_DLY_W;
  localparam integer GINV_W = TMO_ADP_GINV_W;
  localparam [PASS_W-1:0] PASSES_MAX = TMO_ADP_PASSES_MAX[PASS_W-1:0];
  localparam [ORDERS*STEP_W-1:0] STEP_RESET = {
    TMO_ADP_STEP_HI_RESET[20:16],
    TMO_ADP_STEP_HI_RESET[12:8],
    TMO_ADP_STEP_HI_RESET[4:0],
    TMO_ADP_STEP_LO_RESET[28:24],
    TMO_ADP_STEP_LO_RESET[20:16],
    TMO_ADP_STEP_LO_RESET[12:8],
    TMO_ADP_STEP_LO_RESET[4:0]
  };

  // Word offsets of the window
  localparam [WORD_W-1:0] W_CTRL = TMO_ADP_REG_CTRL[7:2];
  localparam [WORD_W-1:0] W_STATUS = TMO_ADP_REG_STATUS[7:2];
  localparam [WORD_W-1:0] W_CAP_START_LO = TMO_ADP_REG_CAP_START_LO[7:2];
  localparam [WORD_W-1:0] W_CAP_START_HI = TMO_ADP_REG_CAP_START_HI[7:2];
  localparam [WORD_W-1:0] W_CAP_LEAD = TMO_ADP_REG_CAP_LEAD[7:2];
  localparam [WORD_W-1:0] W_SWAP_LEAD = TMO_ADP_REG_SWAP_LEAD[7:2];
  localparam [WORD_W-1:0] W_POWER_FLOOR = TMO_ADP_REG_POWER_FLOOR[7:2];
  localparam [WORD_W-1:0] W_PEAK_FRAC = TMO_ADP_REG_PEAK_FRAC[7:2];
  localparam [WORD_W-1:0] W_ALN_CFG = TMO_ADP_REG_ALN_CFG[7:2];
  localparam [WORD_W-1:0] W_LMS_CFG = TMO_ADP_REG_LMS_CFG[7:2];
  localparam [WORD_W-1:0] W_STEP_LO = TMO_ADP_REG_STEP_LO[7:2];
  localparam [WORD_W-1:0] W_STEP_HI = TMO_ADP_REG_STEP_HI[7:2];
  localparam [WORD_W-1:0] W_ERR_BOUND = TMO_ADP_REG_ERR_BOUND[7:2];
  localparam [WORD_W-1:0] W_NORM_BOUND = TMO_ADP_REG_NORM_BOUND[7:2];
  localparam [WORD_W-1:0] W_BLOCKS = TMO_ADP_REG_BLOCKS[7:2];
  localparam [WORD_W-1:0] W_COARSE_LAG = TMO_ADP_REG_COARSE_LAG[7:2];
  localparam [WORD_W-1:0] W_DELAY = TMO_ADP_REG_DELAY[7:2];
  localparam [WORD_W-1:0] W_GINV_RE = TMO_ADP_REG_GINV_RE[7:2];
  localparam [WORD_W-1:0] W_GINV_IM = TMO_ADP_REG_GINV_IM[7:2];
  localparam [WORD_W-1:0] W_PWR = TMO_ADP_REG_PWR[7:2];
  localparam [WORD_W-1:0] W_BLK_ERR = TMO_ADP_REG_BLK_ERR[7:2];
  localparam [WORD_W-1:0] W_COEF_NORM = TMO_ADP_REG_COEF_NORM[7:2];
  localparam [WORD_W-1:0] W_LAST_START_LO = TMO_ADP_REG_LAST_START_LO[7:2];
  localparam [WORD_W-1:0] W_LAST_START_HI = TMO_ADP_REG_LAST_START_HI[7:2];
  localparam [WORD_W-1:0] W_LAST_SWAP_LO = TMO_ADP_REG_LAST_SWAP_LO[7:2];
  localparam [WORD_W-1:0] W_LAST_SWAP_HI = TMO_ADP_REG_LAST_SWAP_HI[7:2];
  localparam [WORD_W-1:0] W_REJ_FIRST = TMO_ADP_REG_REJ_BASE[7:2];

  // ACCESS DECODE
  wire [WORD_W-1:0] word = csr_adp_addr[7:2];
  wire wr_ctrl = csr_adp_wr & (word == W_CTRL);
  wire enable_bit = csr_adp_wdata[TMO_ADP_CTRL_ENABLE];
  wire start_free = (in_swq_count == {TMO_SWQ_CNT_W{1'b0}}) & ~in_push_busy & ~in_draining;
  wire start_try = wr_ctrl & enable_bit & ~seq_busy;
  wire start_ok = start_try & start_free;
  wire start_refused = start_try & ~start_free;
  wire abort = wr_ctrl & ~enable_bit & seq_busy;

  // HOST SETTINGS
  reg ctrl_cont;
  reg [IDX_W-1:0] cap_start;
  reg [LEAD_W-1:0] cap_lead;
  reg [LEAD_W-1:0] swap_lead;
  reg [DATA_W-1:0] power_floor;
  reg [PEAK_W-1:0] peak_frac;
  reg [REFINE_W-1:0] refine;
  reg [PASS_W-1:0] passes;
  reg [LEAK_W-1:0] leak;
  reg [ORDERS*STEP_W-1:0] step;
  reg [DATA_W-1:0] err_bound;
  reg [DATA_W-1:0] norm_bound;

  wire [DATA_W-1:0] wdata = csr_adp_wdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_cont   <= 1'b0;
      cap_start   <= {IDX_W{1'b0}};
      cap_lead    <= TMO_ADP_CAP_LEAD_RESET[LEAD_W-1:0];
      swap_lead   <= TMO_ADP_SWAP_LEAD_RESET[LEAD_W-1:0];
      power_floor <= TMO_ADP_FLOOR_RESET;
      peak_frac   <= TMO_ADP_PEAK_RESET[PEAK_W-1:0];
      refine      <= TMO_ADP_ALN_RESET[REFINE_W-1:0];
      passes      <= TMO_ADP_LMS_RESET[PASS_W-1:0];
      leak        <= TMO_ADP_LMS_RESET[TMO_ADP_LMS_LEAK_LSB+:LEAK_W];
      step        <= STEP_RESET;
      err_bound   <= TMO_ADP_ERR_RESET;
      norm_bound  <= TMO_ADP_NORM_RESET;
    end else if (csr_adp_wr) begin
      // A refused start leaves every register as it was.
      if (wr_ctrl & ~start_refused) begin
        ctrl_cont <= wdata[TMO_ADP_CTRL_CONT];
      end
      if (word == W_CAP_START_LO) begin
        cap_start[HALF_W-1:0] <= wdata;
      end
      if (word == W_CAP_START_HI) begin
        cap_start[IDX_W-1:HALF_W] <= wdata;
      end
      if (word == W_CAP_LEAD) begin
        cap_lead <= wdata[LEAD_W-1:0];
      end
      if (word == W_SWAP_LEAD) begin
        swap_lead <= wdata[LEAD_W-1:0];
      end
      if (word == W_POWER_FLOOR) begin
        power_floor <= wdata;
      end
      if (word == W_PEAK_FRAC) begin
        peak_frac <= wdata[PEAK_W-1:0];
      end
      if (word == W_ALN_CFG) begin
        refine <= wdata[TMO_ADP_ALN_REFINE_LSB+:REFINE_W];
      end
      if (word == W_LMS_CFG) begin
        passes <= wdata[TMO_ADP_LMS_PASSES_LSB+:PASS_W];
        leak   <= wdata[TMO_ADP_LMS_LEAK_LSB+:LEAK_W];
      end
      if (word == W_STEP_LO) begin
        step[0*STEP_W+:STEP_W] <= wdata[0*TMO_ADP_STEP_FIELD+:STEP_W];
        step[1*STEP_W+:STEP_W] <= wdata[1*TMO_ADP_STEP_FIELD+:STEP_W];
        step[2*STEP_W+:STEP_W] <= wdata[2*TMO_ADP_STEP_FIELD+:STEP_W];
        step[3*STEP_W+:STEP_W] <= wdata[3*TMO_ADP_STEP_FIELD+:STEP_W];
      end
      if (word == W_STEP_HI) begin
        step[4*STEP_W+:STEP_W] <= wdata[0*TMO_ADP_STEP_FIELD+:STEP_W];
        step[5*STEP_W+:STEP_W] <= wdata[1*TMO_ADP_STEP_FIELD+:STEP_W];
        step[6*STEP_W+:STEP_W] <= wdata[2*TMO_ADP_STEP_FIELD+:STEP_W];
      end
      if (word == W_ERR_BOUND) begin
        err_bound <= wdata;
      end
      if (word == W_NORM_BOUND) begin
        norm_bound <= wdata;
      end
    end
  end

  // BLOCK COPIES
  wire passes_low = passes == {PASS_W{1'b0}};
  wire passes_high = passes > PASSES_MAX;
  wire [PASS_W-1:0] passes_used = passes_low ? {{(PASS_W - 1) {1'b0}}, 1'b1} :
      (passes_high ? PASSES_MAX : passes);

  reg [DATA_W-1:0] copy_power_floor;
  reg [PEAK_W-1:0] copy_peak_frac;
  reg [REFINE_W-1:0] copy_refine;
  reg [PASS_W-1:0] copy_passes;
  reg [LEAK_W-1:0] copy_leak;
  reg [ORDERS*STEP_W-1:0] copy_step;
  reg [LEAD_W-1:0] copy_swap_lead;
  reg [DATA_W-1:0] copy_err_bound;
  reg [DATA_W-1:0] copy_norm_bound;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_power_floor <= TMO_ADP_FLOOR_RESET;
      copy_peak_frac   <= TMO_ADP_PEAK_RESET[PEAK_W-1:0];
      copy_refine      <= TMO_ADP_ALN_RESET[REFINE_W-1:0];
      copy_passes      <= TMO_ADP_LMS_RESET[PASS_W-1:0];
      copy_leak        <= TMO_ADP_LMS_RESET[TMO_ADP_LMS_LEAK_LSB+:LEAK_W];
      copy_step        <= STEP_RESET;
      copy_swap_lead   <= TMO_ADP_SWAP_LEAD_RESET[LEAD_W-1:0];
      copy_err_bound   <= TMO_ADP_ERR_RESET;
      copy_norm_bound  <= TMO_ADP_NORM_RESET;
    end else if (seq_arm) begin
      copy_power_floor <= power_floor;
      copy_peak_frac   <= peak_frac;
      copy_refine      <= refine;
      copy_passes      <= passes_used;
      copy_leak        <= leak;
      copy_step        <= step;
      copy_swap_lead   <= swap_lead;
      copy_err_bound   <= err_bound;
      copy_norm_bound  <= norm_bound;
    end
  end

  // RESULTS
  reg [DATA_W-1:0] blocks;
  reg [ LAG_W-1:0] res_lag;
  reg [ DLY_W-1:0] res_delay;
  reg [GINV_W-1:0] res_ginv_re;
  reg [GINV_W-1:0] res_ginv_im;
  reg [DATA_W-1:0] res_pwr;
  reg [DATA_W-1:0] res_blk_err;
  reg [DATA_W-1:0] res_norm;
  reg [ IDX_W-1:0] last_start;
  reg [ IDX_W-1:0] last_swap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks      <= {DATA_W{1'b0}};
      res_lag     <= {LAG_W{1'b0}};
      res_delay   <= {DLY_W{1'b0}};
      res_ginv_re <= {GINV_W{1'b0}};
      res_ginv_im <= {GINV_W{1'b0}};
      res_pwr     <= {DATA_W{1'b0}};
      res_blk_err <= {DATA_W{1'b0}};
      res_norm    <= {DATA_W{1'b0}};
      last_start  <= {IDX_W{1'b0}};
      last_swap   <= {IDX_W{1'b0}};
    end else begin
      if (start_ok) begin
        blocks <= {DATA_W{1'b0}};
      end else if (seq_upd_blocks & ~(&blocks)) begin
        blocks <= blocks + 1'b1;
      end
      if (seq_upd_pwr) begin
        res_pwr <= aln_pwr;
      end
      if (seq_upd_lag) begin
        res_lag <= aln_lag;
      end
      if (seq_upd_delay) begin
        res_delay <= aln_delay;
      end
      if (seq_upd_ginv) begin
        res_ginv_re <= aln_ginv_re;
        res_ginv_im <= aln_ginv_im;
      end
      if (seq_upd_blk_err) begin
        res_blk_err <= core_blk_err;
      end
      if (wb_norm_valid) begin
        res_norm <= wb_norm;
      end
      if (seq_arm) begin
        last_start <= seq_arm_idx;
      end
      if (seq_upd_swap) begin
        last_swap <= seq_swap_idx;
      end
    end
  end

  // REJECTION COUNTERS
  // The rejection is registered first, so one shared incrementer serves all
  // twelve counters. A write to the counter in that clock wins.
  reg rej_q;
  reg [REASON_W-1:0] rej_reason_q;
  reg [REASONS*DATA_W-1:0] rej_count;

  reg [DATA_W-1:0] rej_old;
  integer old_slot;

  always @* begin
    rej_old = {DATA_W{1'b0}};
    for (old_slot = 0; old_slot < REASONS; old_slot = old_slot + 1) begin
      if (rej_reason_q == old_slot[REASON_W-1:0] + 1'b1) begin
        rej_old = rej_count[old_slot*DATA_W+:DATA_W];
      end
    end
  end

  wire [  DATA_W:0] rej_sum = {1'b0, rej_old} + 1'b1;
  wire [DATA_W-1:0] rej_new = rej_sum[DATA_W] ? rej_old : rej_sum[DATA_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_q        <= 1'b0;
      rej_reason_q <= {REASON_W{1'b0}};
    end else begin
      rej_q <= seq_rej;
      if (seq_rej) begin
        rej_reason_q <= seq_rej_reason;
      end
    end
  end

  genvar reason;
  generate
    for (reason = 0; reason < REASONS; reason = reason + 1) begin : g_rej
      localparam [WORD_W-1:0] W_SELF = W_REJ_FIRST + reason[WORD_W-1:0];
      localparam [REASON_W-1:0] CODE = reason[REASON_W-1:0] + 1'b1;

      wire clear = csr_adp_wr & (word == W_SELF);
      wire bump = rej_q & (rej_reason_q == CODE);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rej_count[reason*DATA_W+:DATA_W] <= {DATA_W{1'b0}};
        end else if (clear) begin
          rej_count[reason*DATA_W+:DATA_W] <= {DATA_W{1'b0}};
        end else if (bump) begin
          rej_count[reason*DATA_W+:DATA_W] <= rej_new;
        end
      end
    end
  endgenerate

  // STATUS WORD
  wire [DATA_W-1:0] status_word;

  assign status_word[TMO_ADP_STS_STATE_LSB+:TMO_ADP_STATE_W] = seq_state;
  assign status_word[TMO_ADP_STS_BUSY] = seq_busy;
  assign status_word[TMO_ADP_STS_HALTED] = seq_state == TMO_ADP_ST_HALTED;
  assign status_word[TMO_ADP_STS_HALT_LSB+:TMO_ADP_HALT_W] = seq_halt_reason;
  assign status_word[TMO_ADP_STS_REVERTED] = seq_reverted;
  assign status_word[TMO_ADP_STS_REV_FAIL] = seq_rev_fail;
  assign status_word[TMO_ADP_STS_PREV] = seq_prev;
  assign status_word[TMO_ADP_STS_REJ_LSB+:REASON_W] = seq_last_rej;
  assign status_word[TMO_ADP_STS_V_SAT] = seq_vsat;
  assign status_word[TMO_ADP_STS_C_SAT] = seq_csat;
  assign status_word[DATA_W-1:TMO_ADP_STS_C_SAT+1] = {(DATA_W - TMO_ADP_STS_C_SAT - 1) {1'b0}};

  // READ MUX
  reg [DATA_W-1:0] read_word;
  integer read_slot;

  always @* begin
    read_word = {DATA_W{1'b0}};
    case (word)
      W_CTRL: begin
        read_word[TMO_ADP_CTRL_ENABLE] = seq_busy;
        read_word[TMO_ADP_CTRL_CONT]   = ctrl_cont;
      end
      W_STATUS: read_word = status_word;
      W_CAP_START_LO: read_word = cap_start[HALF_W-1:0];
      W_CAP_START_HI: read_word = cap_start[IDX_W-1:HALF_W];
      W_CAP_LEAD: read_word[LEAD_W-1:0] = cap_lead;
      W_SWAP_LEAD: read_word[LEAD_W-1:0] = swap_lead;
      W_POWER_FLOOR: read_word = power_floor;
      W_PEAK_FRAC: read_word[PEAK_W-1:0] = peak_frac;
      W_ALN_CFG: read_word[TMO_ADP_ALN_REFINE_LSB+:REFINE_W] = refine;
      W_LMS_CFG: begin
        read_word[TMO_ADP_LMS_PASSES_LSB+:PASS_W] = passes;
        read_word[TMO_ADP_LMS_LEAK_LSB+:LEAK_W]   = leak;
      end
      W_STEP_LO: begin
        read_word[0*TMO_ADP_STEP_FIELD+:STEP_W] = step[0*STEP_W+:STEP_W];
        read_word[1*TMO_ADP_STEP_FIELD+:STEP_W] = step[1*STEP_W+:STEP_W];
        read_word[2*TMO_ADP_STEP_FIELD+:STEP_W] = step[2*STEP_W+:STEP_W];
        read_word[3*TMO_ADP_STEP_FIELD+:STEP_W] = step[3*STEP_W+:STEP_W];
      end
      W_STEP_HI: begin
        read_word[0*TMO_ADP_STEP_FIELD+:STEP_W] = step[4*STEP_W+:STEP_W];
        read_word[1*TMO_ADP_STEP_FIELD+:STEP_W] = step[5*STEP_W+:STEP_W];
        read_word[2*TMO_ADP_STEP_FIELD+:STEP_W] = step[6*STEP_W+:STEP_W];
      end
      W_ERR_BOUND: read_word = err_bound;
      W_NORM_BOUND: read_word = norm_bound;
      W_BLOCKS: read_word = blocks;
      W_COARSE_LAG: read_word = {{(DATA_W - LAG_W) {res_lag[LAG_W-1]}}, res_lag};
      W_DELAY: read_word = {{(DATA_W - DLY_W) {res_delay[DLY_W-1]}}, res_delay};
      W_GINV_RE: read_word = {{(DATA_W - GINV_W) {res_ginv_re[GINV_W-1]}}, res_ginv_re};
      W_GINV_IM: read_word = {{(DATA_W - GINV_W) {res_ginv_im[GINV_W-1]}}, res_ginv_im};
      W_PWR: read_word = res_pwr;
      W_BLK_ERR: read_word = res_blk_err;
      W_COEF_NORM: read_word = res_norm;
      W_LAST_START_LO: read_word = last_start[HALF_W-1:0];
      W_LAST_START_HI: read_word = last_start[IDX_W-1:HALF_W];
      W_LAST_SWAP_LO: read_word = last_swap[HALF_W-1:0];
      W_LAST_SWAP_HI: read_word = last_swap[IDX_W-1:HALF_W];
      default: begin
        for (read_slot = 0; read_slot < REASONS; read_slot = read_slot + 1) begin
          if (word == W_REJ_FIRST + read_slot[WORD_W-1:0]) begin
            read_word = rej_count[read_slot*DATA_W+:DATA_W];
          end
        end
      end
    endcase
  end

  // RESPONSE
  reg ack_q;
  reg err_q;
  reg refused_q;
  reg [DATA_W-1:0] rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q     <= 1'b0;
      err_q     <= 1'b0;
      refused_q <= 1'b0;
      rdata_q   <= {DATA_W{1'b0}};
    end else begin
      ack_q     <= csr_adp_wr | csr_adp_rd;
      err_q     <= start_refused;
      refused_q <= start_refused;
      if (csr_adp_rd) begin
        rdata_q <= read_word;
      end
    end
  end

  // Byte offsets within a word reach the word that holds them.
  wire unused_byte = ^csr_adp_addr[1:0];

  // OUTPUTS
  assign adp_ack         = ack_q;
  assign adp_rdata       = rdata_q;
  assign adp_err         = err_q;
  assign reg_start       = start_ok;
  assign reg_start_cont  = wdata[TMO_ADP_CTRL_CONT];
  assign reg_abort       = abort;
  assign reg_ev_refused  = refused_q;
  assign reg_cap_start   = cap_start;
  assign reg_cap_lead    = cap_lead;
  assign blk_power_floor = copy_power_floor;
  assign blk_peak_frac   = copy_peak_frac;
  assign blk_refine      = copy_refine;
  assign blk_passes      = copy_passes;
  assign blk_leak        = copy_leak;
  assign blk_step        = copy_step;
  assign blk_swap_lead   = copy_swap_lead;
  assign blk_err_bound   = copy_err_bound;
  assign blk_norm_bound  = copy_norm_bound;

endmodule
