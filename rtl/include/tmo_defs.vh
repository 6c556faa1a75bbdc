// Shared widths, stage numbers and basis order of the transmit path.

// BEAT AND SAMPLE
localparam integer TMO_LANES        = 2;
localparam integer TMO_SAMPLE_W     = 16;   // I or Q
localparam integer TMO_CPLX_W       = 32;   // Q in 31:16, I in 15:0
localparam integer TMO_BEAT_W       = 64;
localparam integer TMO_IDX_W        = 64;   // sample counter
localparam integer TMO_HALF_W       = 32;   // counter split for the one-add rule

// STAGE NUMBERS (register count from the input register)
localparam integer TMO_ST_IN        = 1;
localparam integer TMO_ST_ROT       = 2;
localparam integer TMO_ST_CORDIC0   = 3;
localparam integer TMO_ST_GAIN      = 12;
localparam integer TMO_ST_POW2      = 13;
localparam integer TMO_ST_POW4      = 14;
localparam integer TMO_ST_POW6      = 15;
localparam integer TMO_ST_SHIFT     = 16;
localparam integer TMO_ST_BMUL      = 17;
localparam integer TMO_ST_BSAT      = 18;
localparam integer TMO_ST_CMUL      = 19;
localparam integer TMO_ST_CSA0      = 20;   // first carry-save stage of a slice
localparam integer TMO_ST_XSLICE    = 23;   // first carry-save stage across slices
localparam integer TMO_ST_CPA_LO    = 25;
localparam integer TMO_ST_CPA_HI    = 26;
localparam integer TMO_ST_ROUND     = 27;
localparam integer TMO_ST_SEL       = 28;
localparam integer TMO_ST_GMUL      = 29;
localparam integer TMO_ST_GRND      = 30;
localparam integer TMO_ST_GSAT      = 31;
localparam integer TMO_ST_OUT       = 32;
localparam integer TMO_LATENCY      = 32;

// CORDIC MAGNITUDE
localparam integer TMO_CORDIC_ITER  = 9;
localparam integer TMO_CORDIC_FRAC  = 3;    // guard bits below the input LSB
localparam integer TMO_CORDIC_W     = 22;   // signed X and Y
localparam integer TMO_CORDIC_GAIN  = 39797; // round(2^16 / K9), K9 = 1.6467560702
localparam integer TMO_CORDIC_GSHR  = 19;   // 16 gain bits plus the guard bits
localparam integer TMO_ENV_W        = 16;   // |x|, LSB of the input

// POWER TREE
localparam integer TMO_ORDERS       = 6;    // |x|^1 .. |x|^6
localparam integer TMO_POW_W        = 18;   // per-order power after shift
localparam integer TMO_WIDE_W       = 34;   // power before shift, r^k * 2^(33-h_k)
localparam integer TMO_SHIFT_W      = 4;    // per-order left shift, 0..15
localparam integer TMO_SHIFT_BASE   = 16;   // P_k = sat(W_k >> (16 - s_k))

// BASIS
localparam integer TMO_K            = 7;    // orders k = 0..6 per tap
localparam integer TMO_TAPS         = 5;    // m = 0..4
localparam integer TMO_ALIGNED      = 35;
localparam integer TMO_CROSS        = 12;
localparam integer TMO_TERMS_MAX    = 47;
localparam integer TMO_CROSS_K      = 3;    // cross orders 1..3
localparam integer TMO_CROSS_L      = 4;    // l = -2, -1, +1, +2
localparam integer TMO_CENTRE_TAP   = 2;
localparam integer TMO_BASIS_W      = 18;   // S18 basis component
localparam integer TMO_GSUM_W       = 19;   // a+b, c+d, d-c
localparam integer TMO_BSHR         = 17;   // basis = sat18((x * P_k) >> 17)
localparam integer TMO_B0_SHL       = 2;    // basis of order 0 = x << 2
localparam integer TMO_TERM_W       = TMO_BASIS_W * 2 + TMO_GSUM_W;  // {g, b_im, b_re}

// CONVOLUTION
localparam integer TMO_COEF_W       = 18;   // S18, 16 fractional bits
localparam integer TMO_COEF_FRAC    = 16;
localparam integer TMO_COEF_ADDR_W  = 6;
localparam integer TMO_CSLOT_W      = TMO_COEF_W + TMO_GSUM_W * 2;  // {c+d, d-c, c}
localparam integer TMO_PROD_W       = 37;   // 18 x 19 signed
localparam integer TMO_PDROP        = 2;    // LSBs dropped from each product
localparam integer TMO_PTRUNC_W     = 35;   // product after the drop
localparam integer TMO_GSUM_X_W     = 20;   // a+b sign-extended for radix-4 recoding
localparam integer TMO_ACC_W        = 40;
localparam integer TMO_ACC_LO_W     = 20;   // lower half of the final add
localparam integer TMO_ID_SHL       = 16;   // identity term = x << 16
localparam integer TMO_SLICE_TERMS  = 8;
localparam integer TMO_SLICES_MAX   = 6;
localparam integer TMO_CSA_LEVELS   = 3;    // 3:2 compressor levels a stage
localparam integer TMO_SLICE_STAGES = 3;    // stages 20 to 22
localparam integer TMO_XSLICE_STAGES = 2;   // stages 23 and 24
localparam integer TMO_ACC_SHR      = 17;   // round to LSB = two input LSBs

// OUTPUT
localparam integer TMO_WIDE_OUT_W   = 17;   // input scale, after bypass select
localparam integer TMO_GAIN_W       = 16;   // U2.14
localparam integer TMO_GAIN_FRAC    = 14;
localparam integer TMO_GAIN_ONE     = 16384;
localparam integer TMO_GPROD_W      = 33;

// INGRESS AND SWAP QUEUE
localparam integer TMO_TXON_DLY_W   = 8;    // 0..255 samples
localparam integer TMO_TXON_HIST    = 258;  // delay line depth in samples
localparam integer TMO_SWQ_DEPTH    = 4;
localparam integer TMO_SWQ_CNT_W    = 3;
localparam integer TMO_MIN_LEAD     = 64;   // samples
localparam integer TMO_MIN_GAP      = 2;    // samples after the tail entry
localparam integer TMO_FAR_SHIFT    = 2;    // farthest lead is 2^(count width - 2)
localparam [63:0]  TMO_MAX_LEAD     = 64'h4000_0000_0000_0000;  // 2^62 samples
localparam integer TMO_DRAIN_CLK    = 20;   // clocks a bank stays locked after it stops being active
localparam integer TMO_SRC_W        = 2;
localparam [1:0]   TMO_SRC_HOST     = 2'd0;
localparam [1:0]   TMO_SRC_ENGINE   = 2'd1;
localparam [1:0]   TMO_SRC_REVERT   = 2'd2;
localparam integer TMO_REJ_W        = 3;    // SWAP_STATUS reason codes, BUSY is tmo_csr's
localparam [2:0]   TMO_REJ_NONE     = 3'd0;
localparam [2:0]   TMO_REJ_FULL     = 3'd1;
localparam [2:0]   TMO_REJ_LEAD     = 3'd2;
localparam [2:0]   TMO_REJ_ORDER    = 3'd3;
localparam [2:0]   TMO_REJ_FAR      = 3'd5;
localparam [2:0]   TMO_REJ_SYNC     = 3'd6;

// DISTANCE FLAGS OF THE HIGH HALF (tmo_swq_dist)
localparam integer TMO_DIST_BORROW   = 0;  // the low half borrows
localparam integer TMO_DIST_NEG      = 1;  // sign, without and with the borrow
localparam integer TMO_DIST_NEG_DEC  = 2;
localparam integer TMO_DIST_ZERO     = 3;  // high half zero
localparam integer TMO_DIST_ZERO_DEC = 4;
localparam integer TMO_DIST_TOP      = 5;  // bit of the farthest lead
localparam integer TMO_DIST_TOP_DEC  = 6;
localparam integer TMO_DIST_REST     = 7;  // any high-half bit below it
localparam integer TMO_DIST_REST_DEC = 8;
localparam integer TMO_DIST_W        = 9;

// EVENT COUNTS PER CLOCK (one bit per lane)
localparam integer TMO_CNT_W        = 32;

// QUEUE CHECK TIMING (clocks from acceptance to verdict)
localparam integer TMO_PUSH_CLK     = 3;
localparam integer TMO_SYNC_CLK     = 3;
