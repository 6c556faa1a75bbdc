// Delay and gain alignment of the captured block, and the error stream for the LMS.
module tmo_aln (
    input  wire        clk,
    input  wire        rst_n,
    // control and copied settings
    input  wire        lms_aln_start,
    input  wire        lms_aln_abort,
    input  wire [31:0] lms_power_floor,
    input  wire [ 7:0] lms_peak_frac,
    input  wire [ 1:0] lms_refine,
    input  wire [ 3:0] cap_ref_exp,
    input  wire [ 3:0] cap_obs_exp,
    // capture reads
    output wire        aln_ref_rd,
    output wire [11:0] aln_ref_addr,
    input  wire [31:0] cap_ref_data,
    output wire        aln_obs_rd,
    output wire [11:0] aln_obs_addr,
    input  wire [31:0] cap_obs_data,
    // divider
    output wire        aln_div_start,
    output wire [95:0] aln_div_num,
    output wire [47:0] aln_div_den,
    input  wire        div_done,
    input  wire [47:0] div_quo,
    input  wire        div_sat,
    // results
    output wire        aln_done,
    output wire        aln_reject,
    output wire [ 3:0] aln_reason,
    output wire [ 9:0] aln_lag,
    output wire [21:0] aln_delay,
    output wire [23:0] aln_ginv_re,
    output wire [23:0] aln_ginv_im,
    output wire [31:0] aln_pwr,
    // error stream
    input  wire        lms_str_start,
    input  wire        lms_str_ready,
    output wire        aln_str_valid,
    output wire [31:0] aln_str_x,
    output wire [39:0] aln_str_e0,
    output wire        aln_str_last
);

  `include "tmo_adp_defs.vh"

  localparam integer ADDR_W = TMO_ADP_CAP_IDX_W;
  localparam integer CPLX_W = 32;
  localparam integer LAG_W = TMO_ADP_LAG_W;
  localparam integer D_W = TMO_ADP_DLY_W;
  localparam integer F_W = TMO_ADP_DLY_FRAC;
  localparam integer G_W = TMO_ADP_GINV_W;
  localparam integer PX_W = TMO_ADP_PX_W;
  localparam integer PWR_W = 32;
  localparam integer ROUND_W = 5;
  localparam integer PRE_W = 5;
  localparam integer PAIR_W = 12;
  localparam integer GAP_W = 3;
  localparam integer CORRS = TMO_ADP_CORRS;
  localparam integer TAPS = TMO_ADP_FAR_TAPS;

  // READ PLAN
  // A coarse round preloads the 31 observation samples ahead of its first
  // product. A pass over the interpolator preloads the 7 taps ahead of the
  // newest one. Rounds are 31 + 2,048 + 8 clocks apart.
  localparam integer COARSE_PRE_N = CORRS - 1;
  localparam integer FAR_PRE_N = TAPS - 1;
  localparam integer PASS_PAIRS_N = TMO_ADP_CORR_LEN + 1;  // n = 1024 to 3072
  localparam integer STREAM_PAIRS_N = TMO_ADP_USE_LEN + TMO_ADP_WARM;
  localparam integer STREAM_START_N = TMO_ADP_USE_START - TMO_ADP_WARM;
  localparam integer COARSE_OBS0_N = TMO_ADP_CORR_START - TMO_ADP_LAG_MAX;
  localparam integer PASS_OBS0_N = TMO_ADP_CORR_START + TMO_ADP_FAR_FIRST;
  localparam integer STREAM_OBS0_N = STREAM_START_N + TMO_ADP_FAR_FIRST;
  localparam [ROUND_W-1:0] ROUNDS = TMO_ADP_ROUNDS[ROUND_W-1:0];
  localparam [PRE_W-1:0] COARSE_PRE = COARSE_PRE_N[PRE_W-1:0];
  localparam [PRE_W-1:0] FAR_PRE = FAR_PRE_N[PRE_W-1:0];
  localparam [PAIR_W-1:0] COARSE_PAIRS = TMO_ADP_CORR_LEN[PAIR_W-1:0];
  localparam [PAIR_W-1:0] PASS_PAIRS = PASS_PAIRS_N[PAIR_W-1:0];
  localparam [PAIR_W-1:0] STREAM_PAIRS = STREAM_PAIRS_N[PAIR_W-1:0];
  localparam [ADDR_W-1:0] WIN_START = TMO_ADP_CORR_START[ADDR_W-1:0];
  localparam [ADDR_W-1:0] STREAM_START = STREAM_START_N[ADDR_W-1:0];
  localparam [ADDR_W-1:0] COARSE_OBS0 = COARSE_OBS0_N[ADDR_W-1:0];
  localparam [ADDR_W-1:0] PASS_OBS0 = PASS_OBS0_N[ADDR_W-1:0];
  localparam [ADDR_W-1:0] STREAM_OBS0 = STREAM_OBS0_N[ADDR_W-1:0];
  localparam [GAP_W-1:0] ROUND_GAP = 3'd7;
  localparam [ADDR_W-1:0] ONE_ADDR = 1;
  localparam [PAIR_W-1:0] ONE_PAIR = 1;
  localparam [PRE_W-1:0] ONE_PRE = 1;
  localparam [ROUND_W-1:0] ONE_ROUND = 1;

  // STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_COARSE = 4'd1;
  localparam [3:0] ST_TAPS = 4'd2;
  localparam [3:0] ST_PASS = 4'd3;
  localparam [3:0] ST_PEAK = 4'd4;
  localparam [3:0] ST_PARAB = 4'd5;
  localparam [3:0] ST_GAIN = 4'd6;
  localparam [3:0] ST_READY = 4'd7;
  localparam [3:0] ST_STREAM = 4'd8;

  localparam [1:0] PH_FINE = 2'd0;
  localparam [1:0] PH_REFINE = 2'd1;
  localparam [1:0] PH_GAIN = 2'd2;

  wire aln_clear = lms_aln_start | lms_aln_abort;

  // SUBMODULE OUTPUTS
  wire [PX_W-1:0] coarse_px;
  wire coarse_done;
  wire [LAG_W-1:0] coarse_lag;
  wire [56:0] coarse_peak;
  wire coarse_sq_valid;
  wire [27:0] coarse_sq_re;
  wire [27:0] coarse_sq_im;
  wire far_taps_done;
  wire [CPLX_W-1:0] far_centre_c2;
  wire far_valid_c8;
  wire far_first_c8;
  wire far_last_c8;
  wire [19:0] far_re_c8;
  wire [19:0] far_im_c8;
  wire [CPLX_W-1:0] far_ref_c8;
  wire [19:0] far_re_c7;
  wire [19:0] far_im_c7;
  wire [CPLX_W-1:0] far_ref_c7;
  wire [26:0] pow8_px;
  wire [26:0] pow8_py;
  wire corr_done;
  wire [47:0] corr_m1_re;
  wire [47:0] corr_m1_im;
  wire [47:0] corr_0_re;
  wire [47:0] corr_0_im;
  wire [47:0] corr_p1_re;
  wire [47:0] corr_p1_im;
  wire corr_str_valid_c9;
  wire corr_str_last_c9;
  wire [255:0] corr_str_prod_c9;
  wire [CPLX_W-1:0] corr_str_ref_c9;
  wire err_credit;
  wire err_done;
  wire fine_peak_done;
  wire fine_peak_ok;
  wire fine_done;
  wire [D_W-1:0] fine_delay;
  wire fine_wmul_start;
  wire [47:0] fine_wmul_a;
  wire [31:0] fine_wmul_b;
  wire fine_sq_valid;
  wire [27:0] fine_sq_re;
  wire [27:0] fine_sq_im;
  wire fine_div_start;
  wire [95:0] fine_div_num;
  wire [47:0] fine_div_den;
  wire gain_done;
  wire gain_ok;
  wire [G_W-1:0] gain_ginv_re;
  wire [G_W-1:0] gain_ginv_im;
  wire [G_W-1:0] gain_gc_im;
  wire gain_wmul_start;
  wire [47:0] gain_wmul_a;
  wire [31:0] gain_wmul_b;
  wire gain_sq_valid;
  wire [27:0] gain_sq_re;
  wire [27:0] gain_sq_im;
  wire gain_div_start;
  wire [95:0] gain_div_num;
  wire [47:0] gain_div_den;
  wire wmul_done;
  wire [79:0] wmul_prod;
  wire sq_valid;
  wire [56:0] sq_mag;

  // COPIED SETTINGS
  reg [PWR_W-1:0] floor_reg;
  reg [7:0] peak_frac_reg;
  reg [3:0] ref_exp_reg;
  reg [3:0] obs_exp_reg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_reg     <= {PWR_W{1'b0}};
      peak_frac_reg <= 8'd0;
      ref_exp_reg   <= 4'd0;
      obs_exp_reg   <= 4'd0;
    end else if (lms_aln_start) begin
      floor_reg     <= lms_power_floor;
      peak_frac_reg <= lms_peak_frac;
      ref_exp_reg   <= cap_ref_exp;
      obs_exp_reg   <= cap_obs_exp;
    end
  end

  // SEQUENCER STATE
  reg [3:0] state;
  reg [1:0] phase;
  reg [1:0] refine_left;
  reg [ROUND_W-1:0] round;
  reg [GAP_W-1:0] gap;
  reg coarse_go;
  reg far_unit_go;
  reg far_horner_go;
  reg pass_go;
  reg pow8_go;
  reg peak_go;
  reg parab_go;
  reg gain_go;
  reg done_pulse;
  reg reject_pulse;
  reg [3:0] reason;
  reg div_pending;
  reg stream_mode;  // state is ST_STREAM, in a flop of its own

  // RESULTS
  reg [LAG_W-1:0] lag_reg;
  reg [D_W-1:0] delay_reg;
  reg [G_W-1:0] ginv_re_reg;
  reg [G_W-1:0] ginv_im_reg;
  reg [G_W-1:0] gc_im_reg;
  reg [PWR_W-1:0] pwr_reg;

  // READ GENERATOR
  reg [PRE_W-1:0] pre_left;
  reg [PAIR_W-1:0] pair_left;
  reg [ADDR_W-1:0] obs_next;
  reg [ADDR_W-1:0] ref_next;
  reg first_next;
  reg throttle;
  reg round0;
  reg plan_coarse;
  reg obs_rd_c0;
  reg ref_rd_c0;
  reg [ADDR_W-1:0] obs_addr_c0;
  reg [ADDR_W-1:0] ref_addr_c0;
  reg pre_c0;
  reg pair_c0;
  reg first_c0;
  reg last_c0;
  reg round0_c0;
  reg coarse_c0;

  wire rg_busy = (pre_left != {PRE_W{1'b0}}) | (pair_left != {PAIR_W{1'b0}});
  wire do_pre = pre_left != {PRE_W{1'b0}};
  wire do_pair = ~do_pre & (pair_left != {PAIR_W{1'b0}}) & (~throttle | err_credit);
  wire err_issue = do_pair & throttle;

  // Observation start of a pass, base + P - 3 with P = D >>> 12
  wire [ADDR_W-1:0] delay_int = {{(ADDR_W - (D_W - F_W)) {delay_reg[D_W-1]}}, delay_reg[D_W-1:F_W]};
  wire [ADDR_W-1:0] pass_obs0 = PASS_OBS0 + delay_int;
  wire [ADDR_W-1:0] stream_obs0 = STREAM_OBS0 + delay_int;
  wire [ADDR_W-1:0] coarse_obs0 = COARSE_OBS0 + {{(ADDR_W - ROUND_W - 5) {1'b0}}, round, 5'd0};

  wire power_low = coarse_px[PX_W-1:PX_W-PWR_W] < floor_reg;

  // Loads of the read generator, decided by the sequencer below
  reg load_coarse;
  reg load_pass;
  reg load_stream;

  always @* begin
    load_coarse = 1'b0;
    load_pass   = 1'b0;
    load_stream = 1'b0;
    case (state)
      ST_COARSE: begin
        load_coarse = ~rg_busy && gap == {GAP_W{1'b0}} && ~coarse_go && round != ROUNDS &&
                      ~(round == ONE_ROUND && power_low);
      end
      ST_TAPS: begin
        load_pass = far_taps_done;
      end
      ST_READY: begin
        load_stream = lms_str_start;
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_left    <= {PRE_W{1'b0}};
      pair_left   <= {PAIR_W{1'b0}};
      obs_next    <= {ADDR_W{1'b0}};
      ref_next    <= {ADDR_W{1'b0}};
      first_next  <= 1'b0;
      throttle    <= 1'b0;
      round0      <= 1'b0;
      plan_coarse <= 1'b0;
      obs_rd_c0   <= 1'b0;
      ref_rd_c0   <= 1'b0;
      obs_addr_c0 <= {ADDR_W{1'b0}};
      ref_addr_c0 <= {ADDR_W{1'b0}};
      pre_c0      <= 1'b0;
      pair_c0     <= 1'b0;
      first_c0    <= 1'b0;
      last_c0     <= 1'b0;
      round0_c0   <= 1'b0;
      coarse_c0   <= 1'b0;
    end else if (aln_clear) begin
      pre_left    <= {PRE_W{1'b0}};
      pair_left   <= {PAIR_W{1'b0}};
      first_next  <= 1'b0;
      throttle    <= 1'b0;
      round0      <= 1'b0;
      plan_coarse <= 1'b0;
      obs_rd_c0   <= 1'b0;
      ref_rd_c0   <= 1'b0;
      pre_c0      <= 1'b0;
      pair_c0     <= 1'b0;
      first_c0    <= 1'b0;
      last_c0     <= 1'b0;
      round0_c0   <= 1'b0;
      coarse_c0   <= 1'b0;
    end else begin
      obs_rd_c0   <= do_pre | do_pair;
      ref_rd_c0   <= do_pair;
      obs_addr_c0 <= obs_next;
      ref_addr_c0 <= ref_next;
      pre_c0      <= do_pre;
      pair_c0     <= do_pair;
      first_c0    <= do_pair & first_next;
      last_c0     <= do_pair & (pair_left == ONE_PAIR);
      round0_c0   <= round0;
      coarse_c0   <= plan_coarse;
      if (load_coarse) begin
        pre_left    <= COARSE_PRE;
        pair_left   <= COARSE_PAIRS;
        obs_next    <= coarse_obs0;
        ref_next    <= WIN_START;
        first_next  <= 1'b1;
        throttle    <= 1'b0;
        round0      <= round == {ROUND_W{1'b0}};
        plan_coarse <= 1'b1;
      end else if (load_pass) begin
        pre_left    <= FAR_PRE;
        pair_left   <= PASS_PAIRS;
        obs_next    <= pass_obs0;
        ref_next    <= WIN_START;
        first_next  <= 1'b1;
        throttle    <= 1'b0;
        round0      <= 1'b0;
        plan_coarse <= 1'b0;
      end else if (load_stream) begin
        pre_left    <= FAR_PRE;
        pair_left   <= STREAM_PAIRS;
        obs_next    <= stream_obs0;
        ref_next    <= STREAM_START;
        first_next  <= 1'b1;
        throttle    <= 1'b1;
        round0      <= 1'b0;
        plan_coarse <= 1'b0;
      end else begin
        if (do_pre) begin
          pre_left <= pre_left - ONE_PRE;
          obs_next <= obs_next + ONE_ADDR;
        end
        if (do_pair) begin
          pair_left  <= pair_left - ONE_PAIR;
          obs_next   <= obs_next + ONE_ADDR;
          ref_next   <= ref_next + ONE_ADDR;
          first_next <= 1'b0;
        end
      end
    end
  end

  // READ DATA
  reg pre_c1;
  reg pair_c1;
  reg first_c1;
  reg last_c1;
  reg round0_c1;
  reg coarse_c1;
  reg pre_c2;
  reg pair_c2;
  reg first_c2;
  reg last_c2;
  reg round0_c2;
  reg coarse_c2;
  reg [CPLX_W-1:0] ref_c2;
  reg [CPLX_W-1:0] obs_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_c1    <= 1'b0;
      pair_c1   <= 1'b0;
      first_c1  <= 1'b0;
      last_c1   <= 1'b0;
      round0_c1 <= 1'b0;
      coarse_c1 <= 1'b0;
      pre_c2    <= 1'b0;
      pair_c2   <= 1'b0;
      first_c2  <= 1'b0;
      last_c2   <= 1'b0;
      round0_c2 <= 1'b0;
      coarse_c2 <= 1'b0;
    end else if (aln_clear) begin
      pre_c1    <= 1'b0;
      pair_c1   <= 1'b0;
      first_c1  <= 1'b0;
      last_c1   <= 1'b0;
      round0_c1 <= 1'b0;
      coarse_c1 <= 1'b0;
      pre_c2    <= 1'b0;
      pair_c2   <= 1'b0;
      first_c2  <= 1'b0;
      last_c2   <= 1'b0;
      round0_c2 <= 1'b0;
      coarse_c2 <= 1'b0;
    end else begin
      pre_c1    <= pre_c0;
      pair_c1   <= pair_c0;
      first_c1  <= first_c0;
      last_c1   <= last_c0;
      round0_c1 <= round0_c0;
      coarse_c1 <= coarse_c0;
      pre_c2    <= pre_c1;
      pair_c2   <= pair_c1;
      first_c2  <= first_c1;
      last_c2   <= last_c1;
      round0_c2 <= round0_c1;
      coarse_c2 <= coarse_c1;
    end
  end

  always @(posedge clk) begin
    ref_c2 <= cap_ref_data;
    obs_c2 <= cap_obs_data;
  end

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      phase         <= PH_FINE;
      refine_left   <= 2'd0;
      round         <= {ROUND_W{1'b0}};
      gap           <= {GAP_W{1'b0}};
      coarse_go     <= 1'b0;
      far_unit_go   <= 1'b0;
      far_horner_go <= 1'b0;
      pass_go       <= 1'b0;
      pow8_go       <= 1'b0;
      peak_go       <= 1'b0;
      parab_go      <= 1'b0;
      gain_go       <= 1'b0;
      done_pulse    <= 1'b0;
      reject_pulse  <= 1'b0;
      reason        <= TMO_ADP_REJ_NONE;
    end else begin
      coarse_go     <= 1'b0;
      far_unit_go   <= 1'b0;
      far_horner_go <= 1'b0;
      pass_go       <= 1'b0;
      pow8_go       <= 1'b0;
      peak_go       <= 1'b0;
      parab_go      <= 1'b0;
      gain_go       <= 1'b0;
      done_pulse    <= 1'b0;
      reject_pulse  <= 1'b0;
      if (lms_aln_abort) begin
        state <= ST_IDLE;
      end else if (lms_aln_start) begin
        state       <= ST_COARSE;
        phase       <= PH_FINE;
        refine_left <= lms_refine;
        round       <= {ROUND_W{1'b0}};
        gap         <= {GAP_W{1'b0}};
        coarse_go   <= 1'b1;
      end else begin
        if (load_coarse) begin
          gap <= ROUND_GAP;
        end else if (!rg_busy && gap != {GAP_W{1'b0}}) begin
          gap <= gap - {{(GAP_W - 1) {1'b0}}, 1'b1};
        end
        case (state)
          ST_COARSE: begin
            if (load_coarse) begin
              round <= round + ONE_ROUND;
            end
            if (~rg_busy && gap == {GAP_W{1'b0}} && round == ONE_ROUND && power_low) begin
              state        <= ST_IDLE;
              reject_pulse <= 1'b1;
              reason       <= TMO_ADP_REJ_POWER;
            end else if (coarse_done) begin
              state       <= ST_TAPS;
              far_unit_go <= 1'b1;
            end
          end
          ST_TAPS: begin
            if (far_taps_done) begin
              state   <= ST_PASS;
              pass_go <= 1'b1;
              pow8_go <= phase == PH_FINE;
            end
          end
          ST_PASS: begin
            if (corr_done) begin
              case (phase)
                PH_FINE: begin
                  state   <= ST_PEAK;
                  peak_go <= 1'b1;
                end
                PH_REFINE: begin
                  state    <= ST_PARAB;
                  parab_go <= 1'b1;
                end
                default: begin
                  state   <= ST_GAIN;
                  gain_go <= 1'b1;
                end
              endcase
            end
          end
          ST_PEAK: begin
            if (fine_peak_done) begin
              if (fine_peak_ok) begin
                state    <= ST_PARAB;
                parab_go <= 1'b1;
              end else begin
                state        <= ST_IDLE;
                reject_pulse <= 1'b1;
                reason       <= TMO_ADP_REJ_PEAK;
              end
            end
          end
          ST_PARAB: begin
            if (fine_done) begin
              state         <= ST_TAPS;
              far_horner_go <= 1'b1;
              if (refine_left != 2'd0) begin
                phase       <= PH_REFINE;
                refine_left <= refine_left - 2'd1;
              end else begin
                phase <= PH_GAIN;
              end
            end
          end
          ST_GAIN: begin
            if (gain_done) begin
              state <= gain_ok ? ST_READY : ST_IDLE;
              if (gain_ok) begin
                done_pulse <= 1'b1;
              end else begin
                reject_pulse <= 1'b1;
                reason       <= TMO_ADP_REJ_GAIN;
              end
            end
          end
          ST_READY: begin
            if (lms_str_start) begin
              state <= ST_STREAM;
            end
          end
          ST_STREAM: begin
            if (err_done) begin
              state <= ST_READY;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // STREAM MODE
  // The next value is formed apart, so the correlator can choose its operands
  // a clock ahead.
  wire stream_next = ~lms_aln_abort & ~lms_aln_start &
                     ((state == ST_READY & lms_str_start) |
                      (stream_mode & ~(state == ST_STREAM & err_done)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_mode <= 1'b0;
    end else begin
      stream_mode <= stream_next;
    end
  end

  // RESULT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_reg     <= {LAG_W{1'b0}};
      delay_reg   <= {D_W{1'b0}};
      ginv_re_reg <= {G_W{1'b0}};
      ginv_im_reg <= {G_W{1'b0}};
      gc_im_reg   <= {G_W{1'b0}};
      pwr_reg     <= {PWR_W{1'b0}};
    end else begin
      if (state == ST_COARSE && round == ONE_ROUND && ~rg_busy && gap == {GAP_W{1'b0}}) begin
        pwr_reg <= coarse_px[PX_W-1:PX_W-PWR_W];
      end
      if (state == ST_COARSE && coarse_done) begin
        lag_reg   <= coarse_lag;
        delay_reg <= {coarse_lag, {F_W{1'b0}}};
      end
      if (state == ST_PARAB && fine_done) begin
        delay_reg <= fine_delay;
      end
      if (state == ST_GAIN && gain_done && gain_ok) begin
        ginv_re_reg <= gain_ginv_re;
        ginv_im_reg <= gain_ginv_im;
        gc_im_reg   <= gain_gc_im;
      end
    end
  end

  // DIVIDER OWNERSHIP
  // A division cut short by an abort still finishes, so a new request waits for it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_pending <= 1'b0;
    end else if (aln_div_start) begin
      div_pending <= 1'b1;
    end else if (div_done) begin
      div_pending <= 1'b0;
    end
  end

  wire aln_div_free = ~div_pending;

  // SHARED UNITS
  wire sq_in_valid = coarse_sq_valid | fine_sq_valid | gain_sq_valid;
  wire [27:0] sq_coarse_re = {28{coarse_sq_valid}} & coarse_sq_re;
  wire [27:0] sq_coarse_im = {28{coarse_sq_valid}} & coarse_sq_im;
  wire [27:0] sq_fine_re = {28{fine_sq_valid}} & fine_sq_re;
  wire [27:0] sq_fine_im = {28{fine_sq_valid}} & fine_sq_im;
  wire [27:0] sq_gain_re = {28{gain_sq_valid}} & gain_sq_re;
  wire [27:0] sq_gain_im = {28{gain_sq_valid}} & gain_sq_im;
  wire [27:0] sq_in_re = sq_coarse_re | sq_fine_re | sq_gain_re;
  wire [27:0] sq_in_im = sq_coarse_im | sq_fine_im | sq_gain_im;

  tmo_aln_sq u_sq (
      .clk        (clk),
      .rst_n      (rst_n),
      .aln_clear  (aln_clear),
      .sq_in_valid(sq_in_valid),
      .sq_in_re   (sq_in_re),
      .sq_in_im   (sq_in_im),
      .sq_valid   (sq_valid),
      .sq_mag     (sq_mag)
  );

  wire wmul_start = fine_wmul_start | gain_wmul_start;
  wire [47:0] wmul_a = fine_wmul_start ? fine_wmul_a : gain_wmul_a;
  wire [31:0] wmul_b = fine_wmul_start ? fine_wmul_b : gain_wmul_b;

  tmo_aln_wmul u_wmul (
      .clk       (clk),
      .rst_n     (rst_n),
      .aln_clear (aln_clear),
      .wmul_start(wmul_start),
      .wmul_a    (wmul_a),
      .wmul_b    (wmul_b),
      .wmul_done (wmul_done),
      .wmul_prod (wmul_prod)
  );

  // COARSE SEARCH
  tmo_aln_coarse u_coarse (
      .clk            (clk),
      .rst_n          (rst_n),
      .aln_clear      (aln_clear),
      .coarse_start   (coarse_go),
      .aln_ref_c2     (ref_c2),
      .aln_obs_c2     (obs_c2),
      .aln_pre_c2     (pre_c2 & coarse_c2),
      .aln_pair_c2    (pair_c2 & coarse_c2),
      .aln_last_c2    (last_c2),
      .aln_round0_c2  (round0_c2),
      .aln_ref_exp    (ref_exp_reg),
      .aln_obs_exp    (obs_exp_reg),
      .coarse_sq_valid(coarse_sq_valid),
      .coarse_sq_re   (coarse_sq_re),
      .coarse_sq_im   (coarse_sq_im),
      .sq_valid       (sq_valid),
      .sq_mag         (sq_mag),
      .coarse_px      (coarse_px),
      .coarse_done    (coarse_done),
      .coarse_lag     (coarse_lag),
      .coarse_peak    (coarse_peak)
  );

  // INTERPOLATOR
  tmo_aln_farrow u_farrow (
      .clk          (clk),
      .rst_n        (rst_n),
      .aln_clear    (aln_clear),
      .far_unit     (far_unit_go),
      .far_horner   (far_horner_go),
      .far_mu       (delay_reg[F_W-1:0]),
      .far_taps_done(far_taps_done),
      .aln_ref_c2   (ref_c2),
      .aln_obs_c2   (obs_c2),
      .aln_pre_c2   (pre_c2 & ~coarse_c2),
      .aln_pair_c2  (pair_c2 & ~coarse_c2),
      .aln_first_c2 (first_c2),
      .aln_last_c2  (last_c2),
      .far_centre_c2(far_centre_c2),
      .far_valid_c8 (far_valid_c8),
      .far_first_c8 (far_first_c8),
      .far_last_c8  (far_last_c8),
      .far_re_c8    (far_re_c8),
      .far_im_c8    (far_im_c8),
      .far_ref_c8   (far_ref_c8),
      .far_re_c7    (far_re_c7),
      .far_im_c7    (far_im_c7),
      .far_ref_c7   (far_ref_c7)
  );

  // The 8-bit powers are summed in the fine pass only.
  wire fine_phase = phase == PH_FINE;

  tmo_aln_pow8 u_pow8 (
      .clk          (clk),
      .rst_n        (rst_n),
      .aln_clear    (aln_clear),
      .pow8_start   (pow8_go),
      .aln_ref_c2   (ref_c2),
      .far_centre_c2(far_centre_c2),
      .aln_pair_c2  (pair_c2 & ~coarse_c2 & fine_phase),
      .aln_last_c2  (last_c2),
      .aln_ref_exp  (ref_exp_reg),
      .aln_obs_exp  (obs_exp_reg),
      .pow8_px      (pow8_px),
      .pow8_py      (pow8_py)
  );

  // CORRELATIONS AND ERROR STREAM
  tmo_aln_corr3 u_corr3 (
      .clk              (clk),
      .rst_n            (rst_n),
      .aln_clear        (aln_clear),
      .corr_start       (pass_go),
      .corr_stream      (stream_mode),
      .corr_stream_next (stream_next),
      .corr_gc_re       (ginv_re_reg),
      .corr_gc_im       (gc_im_reg),
      .far_valid_c8     (far_valid_c8),
      .far_first_c8     (far_first_c8),
      .far_last_c8      (far_last_c8),
      .far_re_c8        (far_re_c8),
      .far_im_c8        (far_im_c8),
      .far_ref_c8       (far_ref_c8),
      .far_re_c7        (far_re_c7),
      .far_im_c7        (far_im_c7),
      .far_ref_c7       (far_ref_c7),
      .corr_done        (corr_done),
      .corr_m1_re       (corr_m1_re),
      .corr_m1_im       (corr_m1_im),
      .corr_0_re        (corr_0_re),
      .corr_0_im        (corr_0_im),
      .corr_p1_re       (corr_p1_re),
      .corr_p1_im       (corr_p1_im),
      .corr_str_valid_c9(corr_str_valid_c9),
      .corr_str_last_c9 (corr_str_last_c9),
      .corr_str_prod_c9 (corr_str_prod_c9),
      .corr_str_ref_c9  (corr_str_ref_c9)
  );

  tmo_aln_err u_err (
      .clk              (clk),
      .rst_n            (rst_n),
      .aln_clear        (aln_clear),
      .corr_str_valid_c9(corr_str_valid_c9),
      .corr_str_last_c9 (corr_str_last_c9),
      .corr_str_prod_c9 (corr_str_prod_c9),
      .corr_str_ref_c9  (corr_str_ref_c9),
      .err_issue        (err_issue),
      .err_credit       (err_credit),
      .err_done         (err_done),
      .lms_str_ready    (lms_str_ready),
      .aln_str_valid    (aln_str_valid),
      .aln_str_x        (aln_str_x),
      .aln_str_e0       (aln_str_e0),
      .aln_str_last     (aln_str_last)
  );

  // PEAK TEST, PARABOLA AND GAIN
  tmo_aln_fine u_fine (
      .clk             (clk),
      .rst_n           (rst_n),
      .aln_clear       (aln_clear),
      .fine_peak_start (peak_go),
      .coarse_peak     (coarse_peak),
      .pow8_px         (pow8_px),
      .pow8_py         (pow8_py),
      .aln_peak_frac   (peak_frac_reg),
      .fine_peak_done  (fine_peak_done),
      .fine_peak_ok    (fine_peak_ok),
      .fine_parab_start(parab_go),
      .fine_refine     (phase == PH_REFINE),
      .coarse_lag      (lag_reg),
      .aln_delay_now   (delay_reg),
      .corr_m1_re      (corr_m1_re),
      .corr_m1_im      (corr_m1_im),
      .corr_0_re       (corr_0_re),
      .corr_0_im       (corr_0_im),
      .corr_p1_re      (corr_p1_re),
      .corr_p1_im      (corr_p1_im),
      .fine_done       (fine_done),
      .fine_delay      (fine_delay),
      .fine_wmul_start (fine_wmul_start),
      .fine_wmul_a     (fine_wmul_a),
      .fine_wmul_b     (fine_wmul_b),
      .wmul_done       (wmul_done),
      .wmul_prod       (wmul_prod),
      .fine_sq_valid   (fine_sq_valid),
      .fine_sq_re      (fine_sq_re),
      .fine_sq_im      (fine_sq_im),
      .sq_valid        (sq_valid),
      .sq_mag          (sq_mag),
      .aln_div_free    (aln_div_free),
      .fine_div_start  (fine_div_start),
      .fine_div_num    (fine_div_num),
      .fine_div_den    (fine_div_den),
      .div_done        (div_done),
      .div_quo         (div_quo),
      .div_sat         (div_sat)
  );

  tmo_aln_gain u_gain (
      .clk            (clk),
      .rst_n          (rst_n),
      .aln_clear      (aln_clear),
      .gain_start     (gain_go),
      .corr_0_re      (corr_0_re),
      .corr_0_im      (corr_0_im),
      .coarse_px      (coarse_px),
      .gain_done      (gain_done),
      .gain_ok        (gain_ok),
      .gain_ginv_re   (gain_ginv_re),
      .gain_ginv_im   (gain_ginv_im),
      .gain_gc_im     (gain_gc_im),
      .gain_wmul_start(gain_wmul_start),
      .gain_wmul_a    (gain_wmul_a),
      .gain_wmul_b    (gain_wmul_b),
      .wmul_done      (wmul_done),
      .wmul_prod      (wmul_prod),
      .gain_sq_valid  (gain_sq_valid),
      .gain_sq_re     (gain_sq_re),
      .gain_sq_im     (gain_sq_im),
      .sq_valid       (sq_valid),
      .sq_mag         (sq_mag),
      .aln_div_free   (aln_div_free),
      .gain_div_start (gain_div_start),
      .gain_div_num   (gain_div_num),
      .gain_div_den   (gain_div_den),
      .div_done       (div_done),
      .div_quo        (div_quo),
      .div_sat        (div_sat)
  );

  // tmo_adp ORs the requests of both clients, so the operands are zero
  // outside the clock of a start.
  wire [95:0] div_num_fine = {96{fine_div_start}} & fine_div_num;
  wire [95:0] div_num_gain = {96{gain_div_start}} & gain_div_num;
  wire [47:0] div_den_fine = {48{fine_div_start}} & fine_div_den;
  wire [47:0] div_den_gain = {48{gain_div_start}} & gain_div_den;

  assign aln_div_start = fine_div_start | gain_div_start;
  assign aln_div_num   = div_num_fine | div_num_gain;
  assign aln_div_den   = div_den_fine | div_den_gain;

  // OUTPUTS
  assign aln_ref_rd    = ref_rd_c0;
  assign aln_ref_addr  = ref_addr_c0;
  assign aln_obs_rd    = obs_rd_c0;
  assign aln_obs_addr  = obs_addr_c0;
  assign aln_done      = done_pulse;
  assign aln_reject    = reject_pulse;
  assign aln_reason    = reason;
  assign aln_lag       = lag_reg;
  assign aln_delay     = delay_reg;
  assign aln_ginv_re   = ginv_re_reg;
  assign aln_ginv_im   = ginv_im_reg;
  assign aln_pwr       = pwr_reg;

endmodule
