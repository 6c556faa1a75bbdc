// Capture of 4,096 reference and observation samples from start index S, with the block checks.
module tmo_cap (
    input  wire        clk,
    input  wire        rst_n,
    // stage-1 beat
    input  wire        in_valid_s1,
    input  wire [63:0] in_data_s1,
    input  wire [63:0] in_idx_s1,
    input  wire [ 1:0] in_bank_s1,
    input  wire [ 1:0] in_byp_s1,
    input  wire [ 1:0] in_txon_s1,
    input  wire        in_txen_s1,
    input  wire        in_gap_s1,
    input  wire        in_sync_s1,
    input  wire [23:0] in_shift_s1,
    input  wire [63:0] in_count,
    // observation stream
    input  wire        s_axis_obs_tvalid,
    output wire        s_axis_obs_tready,
    input  wire [63:0] s_axis_obs_tdata,
    input  wire        csr_gain_wr,
    // control and result
    input  wire        lms_cap_arm,
    input  wire [63:0] lms_cap_start,
    input  wire        lms_cap_disarm,
    output wire        cap_armed,
    output wire        cap_running,
    output wire        cap_done,
    output wire        cap_reject,
    output wire [ 3:0] cap_reason,
    output wire        cap_error,
    output wire        cap_bank,
    output wire [23:0] cap_shift,
    output wire [ 3:0] cap_ref_exp,
    output wire [ 3:0] cap_obs_exp,
    // reads for the alignment
    input  wire        aln_ref_rd,
    input  wire [11:0] aln_ref_addr,
    output wire [31:0] cap_ref_data,
    input  wire        aln_obs_rd,
    input  wire [11:0] aln_obs_addr,
    output wire [31:0] cap_obs_data
);

  `include "tmo_defs.vh"
  `include "tmo_adp_defs.vh"

  localparam integer IDX_W = TMO_IDX_W;
  localparam integer HALF_W = TMO_HALF_W;
  localparam integer CPLX_W = TMO_CPLX_W;
  localparam integer SHIFT_W = TMO_ORDERS * TMO_SHIFT_W;
  localparam integer WORD_W = TMO_ADP_RAM_W;
  localparam integer TAG_W = WORD_W - CPLX_W;
  localparam integer DEPTH = TMO_ADP_RAM_DEPTH;
  localparam integer ADDR_W = TMO_ADP_RAM_ADDR_W;
  localparam integer REASON_W = TMO_ADP_REASON_W;
  localparam integer EXP_W = TMO_ADP_EXP_W;

  // The first observation beat is taken 31 clocks after the start clock, and
  // the tick stops there.
  localparam integer TICK_W = $clog2(TMO_ADP_OBS_EDGES);
  localparam integer OBS_WAIT = TMO_ADP_OBS_EDGES - 1;
  localparam [TICK_W-1:0] OBS_TICK = OBS_WAIT[TICK_W-1:0];
  localparam [TICK_W-1:0] TICK_ONE = 1;

  // STATES
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_ARMED = 2'd1;
  localparam [STATE_W-1:0] ST_RUN = 2'd2;

  // OBSERVATION READY
  reg obs_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_ready <= 1'b0;
    end else begin
      obs_ready <= 1'b1;
    end
  end

  wire obs_beat = s_axis_obs_tvalid & obs_ready;

  // ARMING
  // S and C are loaded straight from the ports, with only the load enable in
  // front of the registers, so that hold repair has setup room on these
  // paths. The sign of S - C is formed in the next clock from both high-half
  // results, picked by the borrow of the low half, so no carry runs over more
  // than 32 bits.
  reg [IDX_W-1:0] start_idx;  // S
  reg [IDX_W-1:0] count_arm;  // C
  reg check;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check     <= 1'b0;
      start_idx <= {IDX_W{1'b0}};
    end else begin
      check <= lms_cap_arm;
      if (lms_cap_arm) begin
        start_idx <= lms_cap_start;
      end
    end
  end

  always @(posedge clk) begin
    if (lms_cap_arm) begin
      count_arm <= in_count;
    end
  end

  wire [HALF_W:0] diff_lo = {1'b0, start_idx[HALF_W-1:0]} - {1'b0, count_arm[HALF_W-1:0]};
  wire [HALF_W-1:0] diff_hi = start_idx[IDX_W-1:HALF_W] - count_arm[IDX_W-1:HALF_W];
  wire [HALF_W-1:0] diff_hi_less = start_idx[IDX_W-1:HALF_W] + ~count_arm[IDX_W-1:HALF_W];
  wire diff_negative = diff_lo[HALF_W] ? diff_hi_less[HALF_W-1] : diff_hi[HALF_W-1];
  wire behind = check & diff_negative;

  // START MATCH
  // A lane-1 start is a beat whose index is S - 1, tested as index + 1 = S
  // bit by bit. The two then differ in a run of low bits, below whose top
  // bit the index holds ones, and at whose top bit S holds the one.
  function one_before;
    input [IDX_W-1:0] idx;
    input [IDX_W-1:0] target;
    reg [IDX_W-1:0] diff;
    integer bit_no;
    begin
      diff       = idx ^ target;
      one_before = diff[0];
      for (bit_no = 0; bit_no < IDX_W - 1; bit_no = bit_no + 1) begin
        if (diff[bit_no+1] & ~(idx[bit_no] & ~target[bit_no])) begin
          one_before = 1'b0;
        end
        if (diff[bit_no] & ~diff[bit_no+1] & ~target[bit_no]) begin
          one_before = 1'b0;
        end
      end
    end
  endfunction

  wire match0 = in_idx_s1 == start_idx;
  wire match1 = one_before(in_idx_s1, start_idx);

  reg [STATE_W-1:0] state;
  wire armed = state == ST_ARMED;
  wire running = state == ST_RUN;
  wire start = armed & in_valid_s1 & (match0 | match1);

  // BLOCK SETTINGS
  reg odd;  // S is on lane 1
  reg bank;
  reg [SHIFT_W-1:0] shift;
  reg [TICK_W-1:0] tick;

  wire ref_odd = start ? match1 : odd;
  wire ref_bank = start ? (match1 ? in_bank_s1[1] : in_bank_s1[0]) : bank;

  // REFERENCE WORDS
  function [WORD_W-1:0] ref_word;
    input [CPLX_W-1:0] sample;
    input txon;
    input byp;
    input bank_tag;
    input txen;
    input gap;
    begin
      ref_word                    = {{TAG_W{1'b0}}, sample};
      ref_word[TMO_ADP_WORD_TXON] = txon;
      ref_word[TMO_ADP_WORD_BYP]  = byp;
      ref_word[TMO_ADP_WORD_BANK] = bank_tag;
      ref_word[TMO_ADP_WORD_TXEN] = txen;
      ref_word[TMO_ADP_WORD_GAP]  = gap;
    end
  endfunction

  wire [WORD_W-1:0] ref_word0 = ref_word(
      in_data_s1[CPLX_W-1:0], in_txon_s1[0], in_byp_s1[0], in_bank_s1[0], in_txen_s1, in_gap_s1
  );
  wire [WORD_W-1:0] ref_word1 = ref_word(
      in_data_s1[2*CPLX_W-1:CPLX_W],
      in_txon_s1[1],
      in_byp_s1[1],
      in_bank_s1[1],
      in_txen_s1,
      in_gap_s1
  );
  wire [WORD_W-1:0] obs_word0 = {{TAG_W{1'b0}}, s_axis_obs_tdata[CPLX_W-1:0]};
  wire [WORD_W-1:0] obs_word1 = {{TAG_W{1'b0}}, s_axis_obs_tdata[2*CPLX_W-1:CPLX_W]};

  // BLOCK CHECKS
  // Every condition is judged on the inputs of one clock, so the lowest code
  // among those seen first is the one reported.
  wire ref_complete;
  wire obs_complete;
  wire [1:0] ref_lanes;

  wire ref_load = (armed | running) & in_valid_s1;
  wire ref_beat = start | (running & in_valid_s1 & ~ref_complete);
  wire obs_window = running & (tick == OBS_TICK) & ~obs_complete;
  wire [1:0] lanes = ref_lanes & {ref_beat, ref_beat};
  wire [1:0] bank_moved = {in_bank_s1[1] != ref_bank, in_bank_s1[0] != ref_bank};

  wire seen_txon = |(lanes & ~in_txon_s1) | (ref_beat & ~in_txen_s1);
  wire seen_byp = |(lanes & in_byp_s1);
  wire seen_bank = |(lanes & bank_moved);
  wire seen_tx_gap = ref_beat & ~start & in_gap_s1;
  wire seen_obs_gap = obs_window & ~obs_beat;
  // A sync after the beat that carries S + 4095 is let through, because the
  // observation is timed in clocks from the start beat and no index is used.
  wire seen_sync = in_sync_s1 & ((armed & in_valid_s1) | ref_beat);
  wire seen_gain = (start | running) & csr_gain_wr;
  wire seen_shift = ref_beat & ~start & (in_shift_s1 != shift);
  wire seen = seen_txon | seen_byp | seen_bank | seen_tx_gap | seen_obs_gap | seen_sync |
      seen_gain | seen_shift;

  wire [REASON_W-1:0] reason = seen_txon ? TMO_ADP_REJ_TXON :
                               seen_byp ? TMO_ADP_REJ_BYPASS :
                               seen_bank ? TMO_ADP_REJ_BANK :
                               seen_tx_gap ? TMO_ADP_REJ_TX_GAP :
                               seen_obs_gap ? TMO_ADP_REJ_OBS_GAP :
                               seen_sync ? TMO_ADP_REJ_SYNC :
                               seen_gain ? TMO_ADP_REJ_GAIN_WR :
                               TMO_ADP_REJ_SHIFT;

  // OUTCOME
  // An arm restarts the unit and a disarm stops it, ahead of any result. A
  // start behind the count wins over anything seen in its compare clock.
  wire abort = lms_cap_arm | lms_cap_disarm;
  wire fail = behind & ~abort;
  wire reject = (armed | running) & seen & ~abort & ~behind;
  wire done = running & ref_complete & obs_complete & ~seen & ~abort;
  wire keep = ~(abort | behind | seen);

  wire obs_take = obs_window & obs_beat;

  reg done_q;
  reg reject_q;
  reg [REASON_W-1:0] reason_q;
  reg error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= ST_IDLE;
      done_q   <= 1'b0;
      reject_q <= 1'b0;
      reason_q <= TMO_ADP_REJ_NONE;
      error_q  <= 1'b0;
    end else begin
      if (lms_cap_arm) begin
        state <= ST_ARMED;
      end else if (lms_cap_disarm | fail | reject | done) begin
        state <= ST_IDLE;
      end else if (start) begin
        state <= ST_RUN;
      end
      done_q   <= done;
      reject_q <= reject;
      reason_q <= reject ? reason : TMO_ADP_REJ_NONE;
      error_q  <= fail;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd   <= 1'b0;
      bank  <= 1'b0;
      shift <= {SHIFT_W{1'b0}};
      tick  <= {TICK_W{1'b0}};
    end else begin
      if (start) begin
        odd   <= match1;
        bank  <= ref_bank;
        shift <= in_shift_s1;
      end
      if (lms_cap_arm) begin
        tick <= {TICK_W{1'b0}};
      end else if (start) begin
        tick <= TICK_ONE;
      end else if (running & (tick != OBS_TICK)) begin
        tick <= tick + TICK_ONE;
      end
    end
  end

  // WRITE SEQUENCES
  wire              ref_we0;
  wire              ref_we1;
  wire [ADDR_W-1:0] ref_addr0;
  wire [ADDR_W-1:0] ref_addr1;
  wire [WORD_W-1:0] ref_data0;
  wire [WORD_W-1:0] ref_data1;
  wire [ EXP_W-1:0] ref_exp;
  wire [       1:0] obs_lanes;
  wire              obs_we0;
  wire              obs_we1;
  wire [ADDR_W-1:0] obs_addr0;
  wire [ADDR_W-1:0] obs_addr1;
  wire [WORD_W-1:0] obs_data0;
  wire [WORD_W-1:0] obs_data1;
  wire [ EXP_W-1:0] obs_exp;

  tmo_cap_wr #(
      .ADDR_W(ADDR_W),
      .WIDTH (WORD_W)
  ) u_ref_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_clear   (lms_cap_arm),
      .wr_load    (ref_load),
      .wr_beat    (ref_beat),
      .wr_keep    (keep),
      .wr_odd     (ref_odd),
      .wr_lane0   (ref_word0),
      .wr_lane1   (ref_word1),
      .wr_lanes   (ref_lanes),
      .wr_complete(ref_complete),
      .wr_we0     (ref_we0),
      .wr_addr0   (ref_addr0),
      .wr_data0   (ref_data0),
      .wr_we1     (ref_we1),
      .wr_addr1   (ref_addr1),
      .wr_data1   (ref_data1),
      .wr_exp     (ref_exp)
  );

  tmo_cap_wr #(
      .ADDR_W(ADDR_W),
      .WIDTH (WORD_W)
  ) u_obs_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_clear   (lms_cap_arm),
      .wr_load    (obs_take),
      .wr_beat    (obs_take),
      .wr_keep    (keep),
      .wr_odd     (odd),
      .wr_lane0   (obs_word0),
      .wr_lane1   (obs_word1),
      .wr_lanes   (obs_lanes),
      .wr_complete(obs_complete),
      .wr_we0     (obs_we0),
      .wr_addr0   (obs_addr0),
      .wr_data0   (obs_data0),
      .wr_we1     (obs_we1),
      .wr_addr1   (obs_addr1),
      .wr_data1   (obs_data1),
      .wr_exp     (obs_exp)
  );

  // RAM PORTS
  // Reads from the alignment are served only while no capture runs, and a
  // write register is only loaded for a running capture, so the two never
  // meet on a RAM.
  wire              ref_rd = aln_ref_rd & ~running;
  wire              obs_rd = aln_obs_rd & ~running;
  wire [ADDR_W-1:0] ref_rd_addr = aln_ref_addr[ADDR_W:1];
  wire [ADDR_W-1:0] obs_rd_addr = aln_obs_addr[ADDR_W:1];

  wire              ref_ce0 = ref_we0 | (ref_rd & ~aln_ref_addr[0]);
  wire              ref_ce1 = ref_we1 | (ref_rd & aln_ref_addr[0]);
  wire              obs_ce0 = obs_we0 | (obs_rd & ~aln_obs_addr[0]);
  wire              obs_ce1 = obs_we1 | (obs_rd & aln_obs_addr[0]);
  wire [ADDR_W-1:0] ref_ram_addr0 = ref_we0 ? ref_addr0 : ref_rd_addr;
  wire [ADDR_W-1:0] ref_ram_addr1 = ref_we1 ? ref_addr1 : ref_rd_addr;
  wire [ADDR_W-1:0] obs_ram_addr0 = obs_we0 ? obs_addr0 : obs_rd_addr;
  wire [ADDR_W-1:0] obs_ram_addr1 = obs_we1 ? obs_addr1 : obs_rd_addr;
  wire [WORD_W-1:0] ref_rdata0;
  wire [WORD_W-1:0] ref_rdata1;
  wire [WORD_W-1:0] obs_rdata0;
  wire [WORD_W-1:0] obs_rdata1;

  tmo_ram_sp #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .WIDTH (WORD_W)
  ) u_ref_ram0 (
      .clk      (clk),
      .ram_ce   (ref_ce0),
      .ram_we   (ref_we0),
      .ram_addr (ref_ram_addr0),
      .ram_wdata(ref_data0),
      .ram_rdata(ref_rdata0)
  );

  tmo_ram_sp #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .WIDTH (WORD_W)
  ) u_ref_ram1 (
      .clk      (clk),
      .ram_ce   (ref_ce1),
      .ram_we   (ref_we1),
      .ram_addr (ref_ram_addr1),
      .ram_wdata(ref_data1),
      .ram_rdata(ref_rdata1)
  );

  tmo_ram_sp #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .WIDTH (WORD_W)
  ) u_obs_ram0 (
      .clk      (clk),
      .ram_ce   (obs_ce0),
      .ram_we   (obs_we0),
      .ram_addr (obs_ram_addr0),
      .ram_wdata(obs_data0),
      .ram_rdata(obs_rdata0)
  );

  tmo_ram_sp #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .WIDTH (WORD_W)
  ) u_obs_ram1 (
      .clk      (clk),
      .ram_ce   (obs_ce1),
      .ram_we   (obs_we1),
      .ram_addr (obs_ram_addr1),
      .ram_wdata(obs_data1),
      .ram_rdata(obs_rdata1)
  );

  // READ DATA
  reg ref_rd_odd;
  reg obs_rd_odd;

  always @(posedge clk) begin
    if (ref_rd) begin
      ref_rd_odd <= aln_ref_addr[0];
    end
    if (obs_rd) begin
      obs_rd_odd <= aln_obs_addr[0];
    end
  end

  // Tags are kept in the RAM for inspection, and the observation lanes are
  // all taken while the window is open.
  wire unused_tags = ^{
    ref_rdata0[WORD_W-1:CPLX_W],
    ref_rdata1[WORD_W-1:CPLX_W],
    obs_rdata0[WORD_W-1:CPLX_W],
    obs_rdata1[WORD_W-1:CPLX_W],
    obs_lanes
  };

  // OUTPUTS
  assign s_axis_obs_tready = obs_ready;
  assign cap_armed         = armed;
  assign cap_running       = running;
  assign cap_done          = done_q;
  assign cap_reject        = reject_q;
  assign cap_reason        = reason_q;
  assign cap_error         = error_q;
  assign cap_bank          = bank;
  assign cap_shift         = shift;
  assign cap_ref_exp       = ref_exp;
  assign cap_obs_exp       = obs_exp;
  assign cap_ref_data      = ref_rd_odd ? ref_rdata1[CPLX_W-1:0] : ref_rdata0[CPLX_W-1:0];
  assign cap_obs_data      = obs_rd_odd ? obs_rdata1[CPLX_W-1:0] : obs_rdata0[CPLX_W-1:0];

endmodule
