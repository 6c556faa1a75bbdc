// Register offsets and fields of the AXI4-Lite map.

localparam integer TMO_AXIL_ADDR_W  = 12;
localparam integer TMO_AXIL_DATA_W  = 32;
localparam [31:0]  TMO_ID_VALUE     = 32'h544D_4F01;

// OFFSETS
localparam [11:0] TMO_REG_ID            = 12'h000;
localparam [11:0] TMO_REG_FEATURES      = 12'h004;
localparam [11:0] TMO_REG_CTRL          = 12'h008;
localparam [11:0] TMO_REG_STATUS        = 12'h00C;
localparam [11:0] TMO_REG_IRQ_EN        = 12'h010;
localparam [11:0] TMO_REG_TXON_DLY      = 12'h014;
localparam [11:0] TMO_REG_OUT_GAIN      = 12'h018;
localparam [11:0] TMO_REG_SHIFT         = 12'h01C;
localparam [11:0] TMO_REG_SYNC_LOAD_LO  = 12'h020;
localparam [11:0] TMO_REG_SYNC_LOAD_HI  = 12'h024;
localparam [11:0] TMO_REG_COUNT_LO      = 12'h028;
localparam [11:0] TMO_REG_COUNT_HI      = 12'h02C;
localparam [11:0] TMO_REG_SAT_BFG       = 12'h030;
localparam [11:0] TMO_REG_SAT_CNV       = 12'h034;
localparam [11:0] TMO_REG_SAT_OUT       = 12'h038;
localparam [11:0] TMO_REG_SWAP_IDX_LO   = 12'h040;
localparam [11:0] TMO_REG_SWAP_IDX_HI   = 12'h044;
localparam [11:0] TMO_REG_SWAP_PUSH     = 12'h048;
localparam [11:0] TMO_REG_SWAP_CTRL     = 12'h04C;
localparam [11:0] TMO_REG_SWAP_STATUS   = 12'h050;
localparam [11:0] TMO_REG_ADP_BASE      = 12'h100;  // adaptation window, 0x100..0x1FF
localparam [11:0] TMO_REG_COEF_BASE     = 12'h400;  // bank b, term i: 0x400 + 0x200*b + 8*i (+4 for IM)
localparam integer TMO_COEF_BANK_STRIDE = 'h200;

// CTRL
localparam integer TMO_CTRL_TX_EN       = 0;
localparam integer TMO_CTRL_BYPASS      = 1;
localparam [31:0]  TMO_CTRL_RESET       = 32'h0000_0001;

// STATUS, W1C
localparam integer TMO_ST_SWAP_FIRED    = 0;
localparam integer TMO_ST_SWAP_REJECTED = 1;
localparam integer TMO_ST_SWAP_LATE     = 2;
localparam integer TMO_ST_COEF_REFUSED  = 3;
localparam integer TMO_ST_SAT_BFG       = 4;
localparam integer TMO_ST_SAT_CNV       = 5;
localparam integer TMO_ST_SAT_OUT       = 6;
localparam integer TMO_ST_SYNC_MOVED    = 7;
localparam integer TMO_ST_ADP_DONE      = 8;
localparam integer TMO_ST_ADP_REFUSED   = 9;
localparam integer TMO_ST_ADP_HALTED    = 10;
localparam integer TMO_ST_BLK_REJECTED  = 11;
localparam integer TMO_ST_CAP_ERROR     = 12;
localparam integer TMO_STATUS_BITS      = 13;

// FEATURES
localparam integer TMO_FEAT_CROSS       = 0;
localparam integer TMO_FEAT_ADAPT       = 1;
localparam integer TMO_FEAT_NCOEF_LSB   = 8;
localparam integer TMO_FEAT_LAT_LSB     = 16;

// SWAP_PUSH, SWAP_CTRL, SWAP_STATUS
localparam integer TMO_SWP_PUSH_BANK    = 0;
localparam integer TMO_SWP_CTRL_FLUSH   = 0;
localparam integer TMO_SWS_COUNT_LSB    = 0;   // 2:0
localparam integer TMO_SWS_ACTIVE       = 4;
localparam integer TMO_SWS_LOCK0        = 5;
localparam integer TMO_SWS_LOCK1        = 6;
localparam integer TMO_SWS_DRAINING     = 7;
localparam integer TMO_SWS_PUSH_BUSY    = 8;
localparam integer TMO_SWS_SYNC_BUSY    = 9;
localparam integer TMO_SWS_REJ_LSB      = 10;  // 12:10, last rejection reason
localparam integer TMO_SWS_ENG_LSB      = 13;  // 15:13, engine and revert entries held
localparam [2:0]   TMO_SWS_REJ_BUSY     = 3'd4;  // refused while the engine owns the queue

// OUT_GAIN, SHIFT
localparam [31:0]  TMO_GAIN_RESET       = 32'h0000_4000;

// AXI RESPONSES
localparam [1:0]   TMO_RESP_OKAY        = 2'b00;
localparam [1:0]   TMO_RESP_SLVERR      = 2'b10;
