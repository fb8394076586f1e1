// Stream identification and FRER: register offsets, table words and pipeline operations

// Stream identification region: entry e at e * 0x10
localparam [11:0] ICN_SID_REG_STRIDE     = 12'h010;
localparam [1:0]  ICN_SID_REG_MAC_LO     = 2'd0;
localparam [1:0]  ICN_SID_REG_MAC_HI     = 2'd1;
localparam [1:0]  ICN_SID_REG_CTRL       = 2'd2;
// full-size table, the default of the top's SID_ENTRIES
localparam        ICN_SID_ENTRIES        = 128;
localparam        ICN_HANDLE_W           = 7;

// FRER region
localparam [11:0] ICN_FRER_REG_SELECT    = 12'h000;
localparam [11:0] ICN_FRER_REG_PORT_RTAG = 12'h004;
localparam [11:0] ICN_FRER_REG_LATENT    = 12'h010;
localparam [11:0] ICN_FRER_REG_WINDOW    = 12'h100;
localparam [11:0] ICN_FRER_REG_COUNT     = 12'h120;
// full-size table, the default of the top's FRER_FUNCS
localparam        ICN_FRER_FUNCS         = 128;
localparam        ICN_FRER_COUNTERS      = 8;

// Window registers, by word index from ICN_FRER_REG_WINDOW
localparam [2:0] ICN_FRER_WIN_CTRL       = 3'd0;
localparam [2:0] ICN_FRER_WIN_RESET_MSEC = 3'd1;
localparam [2:0] ICN_FRER_WIN_LAT_DIFF   = 3'd2;
localparam [2:0] ICN_FRER_WIN_LAT_PERIOD = 3'd3;
localparam [2:0] ICN_FRER_WIN_STATE      = 3'd4;
localparam [2:0] ICN_FRER_WIN_HISTORY    = 3'd5;
localparam [2:0] ICN_FRER_WIN_GEN_SEQ    = 3'd6;
localparam [2:0] ICN_FRER_WIN_CMD        = 3'd7;

// Counters of a recovery function
localparam ICN_FRER_CNT_PASSED        = 0;
localparam ICN_FRER_CNT_DISCARDED     = 1;
localparam ICN_FRER_CNT_OUT_OF_ORDER  = 2;
localparam ICN_FRER_CNT_ROGUE         = 3;
localparam ICN_FRER_CNT_LOST          = 4;
localparam ICN_FRER_CNT_TAGLESS       = 5;
localparam ICN_FRER_CNT_RESETS        = 6;
localparam ICN_FRER_CNT_LATENT_RESETS = 7;

// Function modes
localparam [1:0] ICN_FRER_MODE_OFF  = 2'd0;
localparam [1:0] ICN_FRER_MODE_GEN  = 2'd1;
localparam [1:0] ICN_FRER_MODE_RCVY = 2'd2;

// Configuration word
localparam ICN_FRER_C_MODE_LSB     = 0;
localparam ICN_FRER_C_INDIV_BIT    = 2;
localparam ICN_FRER_C_NOSEQ_BIT    = 3;
localparam ICN_FRER_C_LATENT_BIT   = 4;
localparam ICN_FRER_C_HLM1_LSB     = 5;   // history length - 1
localparam ICN_FRER_C_PATHS_LSB    = 10;
localparam ICN_FRER_C_RESET_LSB    = 13;
localparam ICN_FRER_C_LDIFF_LSB    = 29;
localparam ICN_FRER_C_LPERIOD_LSB  = 45;
localparam ICN_FRER_C_LRESET_LSB   = 61;
localparam ICN_FRER_C_W            = 77;

// State word
localparam ICN_FRER_S_TAKE_ANY_BIT = 0;
localparam ICN_FRER_S_RECOV_LSB    = 1;
localparam ICN_FRER_S_HIST_LSB     = 17;
localparam ICN_FRER_S_FILL_LSB     = 49;  // history positions taken since the last reset
localparam ICN_FRER_S_REMAIN_LSB   = 55;
localparam ICN_FRER_S_GEN_LSB      = 71;
localparam ICN_FRER_S_DIFF_LSB     = 87;  // latent error difference
localparam ICN_FRER_S_TEST_LSB     = 119; // ticks to the next latent error test
localparam ICN_FRER_S_LRST_LSB     = 135; // ticks to the next latent error reset
localparam ICN_FRER_S_W            = 151;

// Pipeline operations
localparam [2:0] ICN_FRER_OP_FRAME = 3'd0;
localparam [2:0] ICN_FRER_OP_TICK  = 3'd1;
localparam [2:0] ICN_FRER_OP_INIT  = 3'd2;
localparam [2:0] ICN_FRER_OP_READ  = 3'd3;
localparam [2:0] ICN_FRER_OP_WRITE = 3'd4;
localparam [2:0] ICN_FRER_OP_CMD   = 3'd5;

// Slots of four: frames enter in the first, background operations three cycles later
localparam [1:0] ICN_FRER_FRAME_SLOT = 2'd0;
localparam [1:0] ICN_FRER_BG_SLOT    = 2'd3;
