// Widths, constants and register offsets of the adaptation side.

// CAPTURE
localparam integer TMO_ADP_CAP_LEN       = 4096;  // samples per block in each stream
localparam integer TMO_ADP_CAP_IDX_W     = 12;    // sample index within a block
localparam integer TMO_ADP_RAM_DEPTH     = 2048;
localparam integer TMO_ADP_RAM_ADDR_W    = 11;
localparam integer TMO_ADP_RAM_W         = 39;
localparam integer TMO_ADP_OBS_EDGES     = 32;    // observation beat edge after the beat carrying S
localparam integer TMO_ADP_WORD_TXON     = 32;    // reference word tag bits above the sample
localparam integer TMO_ADP_WORD_BYP      = 33;
localparam integer TMO_ADP_WORD_BANK     = 34;
localparam integer TMO_ADP_WORD_TXEN     = 35;
localparam integer TMO_ADP_WORD_GAP      = 36;
localparam integer TMO_ADP_EXP_W         = 4;     // 8-bit normalization shift, 0 to 9
localparam integer TMO_ADP_C8_W          = 8;
localparam integer TMO_ADP_C8_MSB        = 6;     // shift = max(0, msb - 6)

// WINDOWS (sample index within the block)
localparam integer TMO_ADP_CORR_START    = 1024;
localparam integer TMO_ADP_CORR_LEN      = 2048;
localparam integer TMO_ADP_CORR_LOG2     = 11;
localparam integer TMO_ADP_LAG_MAX       = 256;
localparam integer TMO_ADP_FINE_MAX      = 258;
localparam integer TMO_ADP_CORRS         = 32;    // coarse lag correlators
localparam integer TMO_ADP_ROUNDS        = 17;
localparam integer TMO_ADP_USE_START     = 512;
localparam integer TMO_ADP_USE_LEN       = 3072;
localparam integer TMO_ADP_WARM          = 4;     // samples fed ahead of the usable range

// CORRELATION
localparam integer TMO_ADP_R8_W          = 28;    // coarse correlation component
localparam integer TMO_ADP_R8SQ_W        = 56;
localparam integer TMO_ADP_LAG_W         = 10;
localparam integer TMO_ADP_RF_W          = 48;    // full-precision component
localparam integer TMO_ADP_RN_W          = 23;    // normalized component for the parabola
localparam integer TMO_ADP_RSQ_W         = 46;
localparam integer TMO_ADP_PX_W          = 43;    // reference power sums
localparam integer TMO_ADP_PWR_SHR       = 11;    // window power to mean power
localparam integer TMO_ADP_PEAK_SHL      = 8;     // PEAK_FRAC is U0.8

// DELAY AND INTERPOLATION
localparam integer TMO_ADP_DLY_W         = 22;    // S22, 12 fractional bits
localparam integer TMO_ADP_DLY_FRAC      = 12;
localparam integer TMO_ADP_DLY_MAX       = 1052672;  // 257 samples
localparam integer TMO_ADP_DLY_HALF      = 2048;  // largest parabola step
localparam integer TMO_ADP_FAR_TAPS      = 8;
localparam integer TMO_ADP_FAR_ORDER     = 4;
localparam integer TMO_ADP_FAR_FIRST     = -3;    // offset of tap 0
localparam integer TMO_ADP_FAR_C_W       = 18;
localparam integer TMO_ADP_FAR_FRAC      = 16;
localparam integer TMO_ADP_MU_W          = 13;    // mu - 1/2, 12 fractional bits
localparam integer TMO_ADP_YQ_W          = 20;    // observation and error samples, S20
localparam integer TMO_ADP_YQ_FRAC       = 2;

// GAIN
localparam integer TMO_ADP_GN_W          = 24;    // normalized lag-0 correlation
localparam integer TMO_ADP_GINV_W        = 24;
localparam integer TMO_ADP_GINV_FRAC     = 18;

// DIVIDER
localparam integer TMO_ADP_DIV_NUM_W     = 96;
localparam integer TMO_ADP_DIV_DEN_W     = 48;
localparam integer TMO_ADP_DIV_QUO_W     = 48;
localparam integer TMO_ADP_DIV_CLK       = 98;    // start to result

// PRE-PASS
localparam integer TMO_ADP_MOMENTS       = 28;    // order pairs j <= k of the 7 x 7 matrix
localparam integer TMO_ADP_MOM_W         = 50;
localparam integer TMO_ADP_PE_W          = 51;
localparam integer TMO_ADP_ERR_FRAC      = 24;    // BLK_ERR is U8.24

// WHITENING
localparam integer TMO_ADP_LDL_W         = 48;    // S48, 40 fractional bits
localparam integer TMO_ADP_LDL_FRAC      = 40;
localparam integer TMO_ADP_WT_W          = 24;    // S24, 16 fractional bits
localparam integer TMO_ADP_WT_FRAC       = 16;
localparam integer TMO_ADP_V_W           = 18;
localparam integer TMO_ADP_G_BASE        = 18;
localparam integer TMO_ADP_G_MIN         = -13;
localparam integer TMO_ADP_G_HALF_MIN    = -4;    // lower limit H on (d_k + 1) >>> 1
localparam integer TMO_ADP_X_EXP0        = 2;     // b_0 = x << 2

// LMS
localparam integer TMO_ADP_A_W           = 40;    // whitened update, 20 fractional bits
localparam integer TMO_ADP_A_FRAC        = 20;
localparam integer TMO_ADP_A_SHR         = 16;    // the prediction uses a >>> 16
localparam integer TMO_ADP_AP_W          = 24;
localparam integer TMO_ADP_P_SHR         = 14;
localparam integer TMO_ADP_STEP_W        = 5;
localparam integer TMO_ADP_STEP_MIN      = 6;
localparam integer TMO_ADP_STEP_BASE     = 6;     // update shift = STEP_SHIFT - 6
localparam integer TMO_ADP_UPD_DLY       = 2;     // samples between an update and its use
localparam integer TMO_ADP_CLK_PER_SMP   = 8;
localparam integer TMO_ADP_MACS          = 16;
localparam integer TMO_ADP_PASSES_MAX    = 3;
localparam integer TMO_ADP_WB_SHR        = 22;    // write-back from all of a, shift 22 + g_k
localparam integer TMO_ADP_WB_DC_W       = 57;    // change, 8 fractional bits
localparam integer TMO_ADP_DC_FRAC       = 8;
localparam integer TMO_ADP_WB_PASSES     = 3;     // passes per write-back product
localparam integer TMO_ADP_WB_PIECE_W    = 17;    // unsigned pieces of a in passes 0 and 1

// WRITE-BACK AND SCHEDULING
localparam integer TMO_ADP_LEAK_W        = 5;
localparam integer TMO_ADP_LEAK_MIN      = 7;
localparam integer TMO_ADP_NORM_W        = 41;
localparam integer TMO_ADP_NORM_SHR      = 9;
localparam integer TMO_ADP_LEAD_W        = 16;
localparam integer TMO_ADP_CAP_LEAD_MIN  = 64;
localparam integer TMO_ADP_SWAP_LEAD_MIN = 128;

// ENGINE STATES
localparam integer TMO_ADP_STATE_W       = 4;
localparam [3:0]   TMO_ADP_ST_IDLE       = 4'd0;
localparam [3:0]   TMO_ADP_ST_ARMED      = 4'd1;
localparam [3:0]   TMO_ADP_ST_CAPTURE    = 4'd2;
localparam [3:0]   TMO_ADP_ST_ALIGN      = 4'd3;
localparam [3:0]   TMO_ADP_ST_PREPASS    = 4'd4;
localparam [3:0]   TMO_ADP_ST_WHITEN     = 4'd5;
localparam [3:0]   TMO_ADP_ST_LMS        = 4'd6;
localparam [3:0]   TMO_ADP_ST_WRITE      = 4'd7;
localparam [3:0]   TMO_ADP_ST_PUSH       = 4'd8;
localparam [3:0]   TMO_ADP_ST_REVERT     = 4'd9;
localparam [3:0]   TMO_ADP_ST_HALTED     = 4'd10;

// REJECTION REASONS
localparam integer TMO_ADP_REASON_W      = 4;
localparam [3:0]   TMO_ADP_REJ_NONE      = 4'd0;
localparam [3:0]   TMO_ADP_REJ_TXON      = 4'd1;
localparam [3:0]   TMO_ADP_REJ_BYPASS    = 4'd2;
localparam [3:0]   TMO_ADP_REJ_BANK      = 4'd3;
localparam [3:0]   TMO_ADP_REJ_TX_GAP    = 4'd4;
localparam [3:0]   TMO_ADP_REJ_OBS_GAP   = 4'd5;
localparam [3:0]   TMO_ADP_REJ_SYNC      = 4'd6;
localparam [3:0]   TMO_ADP_REJ_GAIN_WR   = 4'd7;
localparam [3:0]   TMO_ADP_REJ_SHIFT     = 4'd8;
localparam [3:0]   TMO_ADP_REJ_POWER     = 4'd9;
localparam [3:0]   TMO_ADP_REJ_PEAK      = 4'd10;
localparam [3:0]   TMO_ADP_REJ_GAIN      = 4'd11;
localparam [3:0]   TMO_ADP_REJ_WHITEN    = 4'd12;
localparam integer TMO_ADP_REASONS       = 12;

// HALT REASONS
localparam integer TMO_ADP_HALT_W        = 3;
localparam [2:0]   TMO_ADP_HALT_NONE     = 3'd0;
localparam [2:0]   TMO_ADP_HALT_ERROR    = 3'd1;
localparam [2:0]   TMO_ADP_HALT_NORM     = 3'd2;
localparam [2:0]   TMO_ADP_HALT_LOCK     = 3'd3;
localparam [2:0]   TMO_ADP_HALT_PUSH     = 3'd4;

// EVENTS (adp_events, STATUS bits 8 to 12)
localparam integer TMO_ADP_EV_DONE       = 0;
localparam integer TMO_ADP_EV_REFUSED    = 1;
localparam integer TMO_ADP_EV_HALTED     = 2;
localparam integer TMO_ADP_EV_REJECTED   = 3;
localparam integer TMO_ADP_EV_CAP_ERROR  = 4;

// REGISTER OFFSETS (bytes within the window at 0x100)
localparam [7:0]   TMO_ADP_REG_CTRL        = 8'h00;
localparam [7:0]   TMO_ADP_REG_STATUS      = 8'h04;
localparam [7:0]   TMO_ADP_REG_CAP_START_LO = 8'h08;
localparam [7:0]   TMO_ADP_REG_CAP_START_HI = 8'h0C;
localparam [7:0]   TMO_ADP_REG_CAP_LEAD    = 8'h10;
localparam [7:0]   TMO_ADP_REG_SWAP_LEAD   = 8'h14;
localparam [7:0]   TMO_ADP_REG_POWER_FLOOR = 8'h18;
localparam [7:0]   TMO_ADP_REG_PEAK_FRAC   = 8'h1C;
localparam [7:0]   TMO_ADP_REG_ALN_CFG     = 8'h20;
localparam [7:0]   TMO_ADP_REG_LMS_CFG     = 8'h24;
localparam [7:0]   TMO_ADP_REG_STEP_LO     = 8'h28;
localparam [7:0]   TMO_ADP_REG_STEP_HI     = 8'h2C;
localparam [7:0]   TMO_ADP_REG_ERR_BOUND   = 8'h30;
localparam [7:0]   TMO_ADP_REG_NORM_BOUND  = 8'h34;
localparam [7:0]   TMO_ADP_REG_BLOCKS      = 8'h40;
localparam [7:0]   TMO_ADP_REG_COARSE_LAG  = 8'h44;
localparam [7:0]   TMO_ADP_REG_DELAY       = 8'h48;
localparam [7:0]   TMO_ADP_REG_GINV_RE     = 8'h4C;
localparam [7:0]   TMO_ADP_REG_GINV_IM     = 8'h50;
localparam [7:0]   TMO_ADP_REG_PWR         = 8'h54;
localparam [7:0]   TMO_ADP_REG_BLK_ERR     = 8'h58;
localparam [7:0]   TMO_ADP_REG_COEF_NORM   = 8'h5C;
localparam [7:0]   TMO_ADP_REG_LAST_START_LO = 8'h60;
localparam [7:0]   TMO_ADP_REG_LAST_START_HI = 8'h64;
localparam [7:0]   TMO_ADP_REG_LAST_SWAP_LO  = 8'h68;
localparam [7:0]   TMO_ADP_REG_LAST_SWAP_HI  = 8'h6C;
localparam [7:0]   TMO_ADP_REG_REJ_BASE    = 8'h80;  // counter of reason r at 0x80 + 4(r - 1)

// ADP_CTRL
localparam integer TMO_ADP_CTRL_ENABLE   = 0;
localparam integer TMO_ADP_CTRL_CONT     = 1;

// ADP_STATUS
localparam integer TMO_ADP_STS_STATE_LSB = 0;     // 3:0
localparam integer TMO_ADP_STS_BUSY      = 4;
localparam integer TMO_ADP_STS_HALTED    = 5;
localparam integer TMO_ADP_STS_HALT_LSB  = 6;     // 8:6
localparam integer TMO_ADP_STS_REVERTED  = 9;
localparam integer TMO_ADP_STS_REV_FAIL  = 10;
localparam integer TMO_ADP_STS_PREV      = 11;
localparam integer TMO_ADP_STS_REJ_LSB   = 12;    // 15:12
localparam integer TMO_ADP_STS_V_SAT     = 16;
localparam integer TMO_ADP_STS_C_SAT     = 17;

// FIELDS
localparam integer TMO_ADP_ALN_REFINE_LSB = 0;    // 1:0
localparam integer TMO_ADP_LMS_PASSES_LSB = 0;    // 2:0
localparam integer TMO_ADP_LMS_LEAK_LSB  = 8;     // 12:8
localparam integer TMO_ADP_STEP_FIELD    = 8;     // one byte per order, 4:0 used

// RESET VALUES
localparam [31:0]  TMO_ADP_CAP_LEAD_RESET  = 32'd1024;
localparam [31:0]  TMO_ADP_SWAP_LEAD_RESET = 32'd1024;
localparam [31:0]  TMO_ADP_FLOOR_RESET     = 32'd10737;      // -50 dBFS mean power
localparam [31:0]  TMO_ADP_PEAK_RESET      = 32'd64;         // 0.25
localparam [31:0]  TMO_ADP_ALN_RESET       = 32'h0000_0003;  // three refinement passes
localparam [31:0]  TMO_ADP_LMS_RESET       = 32'h0000_0701;  // one pass, LEAK_SHIFT 7
localparam [31:0]  TMO_ADP_STEP_LO_RESET   = 32'h0D0B_0B0B;  // orders 3..0
localparam [31:0]  TMO_ADP_STEP_HI_RESET   = 32'h0016_1310;  // orders 6..4
localparam [31:0]  TMO_ADP_ERR_RESET       = 32'h0019_999A;  // -10 dB
localparam [31:0]  TMO_ADP_NORM_RESET      = 32'h1000_0000;  // 32 in coefficient units squared
