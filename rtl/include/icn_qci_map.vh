// Stream filtering and policing: sizes, region 11 offsets, table words and operations

// full-size filters, gates and meters, the defaults of the top's QCI_FILTERS, QCI_GATES and
// QCI_METERS
localparam ICN_QCI_FILTERS  = 128;
localparam ICN_QCI_GATES    = 16;
localparam ICN_QCI_METERS   = 64;
localparam ICN_QCI_ENTRIES  = 8;
localparam ICN_QCI_COUNTERS = 6;
localparam ICN_QCI_CNT_W    = 32;

// Slots of the 4-cycle round
localparam [1:0] ICN_QCI_FRAME_SLOT = 2'd0;
localparam [1:0] ICN_QCI_SW_SLOT    = 2'd1;
localparam [1:0] ICN_QCI_TAKE_SLOT  = 2'd1;
localparam [1:0] ICN_QCI_BG_SLOT    = 2'd3;

// Pipeline operations
localparam [2:0] ICN_QCI_OP_FRAME   = 3'd0;
localparam [2:0] ICN_QCI_OP_INIT    = 3'd1;
localparam [2:0] ICN_QCI_OP_REFRESH = 3'd2;
localparam [2:0] ICN_QCI_OP_MREAD   = 3'd3;
localparam [2:0] ICN_QCI_OP_MWRITE  = 3'd4;
localparam [2:0] ICN_QCI_OP_FCLEAR  = 3'd5;
localparam [2:0] ICN_QCI_OP_GCLEAR  = 3'd6;

// Meter fields, numbered as the meter window's words
localparam [2:0] ICN_QCI_MF_CIR      = 3'd0;
localparam [2:0] ICN_QCI_MF_CBS      = 3'd1;
localparam [2:0] ICN_QCI_MF_EIR      = 3'd2;
localparam [2:0] ICN_QCI_MF_EBS      = 3'd3;
localparam [2:0] ICN_QCI_MF_CTRL     = 3'd4;
localparam [2:0] ICN_QCI_MF_STATUS   = 3'd5;
localparam [2:0] ICN_QCI_MF_C_TOKENS = 3'd6;
localparam [2:0] ICN_QCI_MF_E_TOKENS = 3'd7;

// Meter settings word
localparam ICN_QCI_RATE_W      = 24;
localparam ICN_QCI_BURST_W     = 20;
localparam ICN_QCI_FRAC_W      = 16;
localparam ICN_QCI_MC_CIR_LSB  = 0;
localparam ICN_QCI_MC_CBS_LSB  = 24;
localparam ICN_QCI_MC_EIR_LSB  = 44;
localparam ICN_QCI_MC_EBS_LSB  = 68;
localparam ICN_QCI_MC_CF_BIT   = 88;
localparam ICN_QCI_MC_CM_BIT   = 89;
localparam ICN_QCI_MC_DOY_BIT  = 90;
localparam ICN_QCI_MC_MAFR_BIT = 91;
localparam ICN_QCI_MC_W        = 92;

// Meter bucket word: bytes with 16 fraction bits
localparam ICN_QCI_TOK_W       = 36;
localparam ICN_QCI_MS_C_LSB    = 0;
localparam ICN_QCI_MS_E_LSB    = 36;
localparam ICN_QCI_MS_RED_BIT  = 72;
localparam ICN_QCI_MS_W        = 73;

// Filter key and control, as held by the match unit
localparam ICN_QCI_FK_VALID_BIT  = 0;
localparam ICN_QCI_FK_HANDLE_LSB = 1;
localparam ICN_QCI_FK_HWILD_BIT  = 8;
localparam ICN_QCI_FK_PRI_LSB    = 9;
localparam ICN_QCI_FK_PWILD_BIT  = 12;
localparam ICN_QCI_FK_W          = 13;
localparam ICN_QCI_FC_SDU_LSB    = 0;
localparam ICN_QCI_FC_GATE_LSB   = 11;
localparam ICN_QCI_FC_METER_LSB  = 15;
localparam ICN_QCI_FC_MEN_BIT    = 21;
localparam ICN_QCI_FC_BEN_BIT    = 22;
localparam ICN_QCI_FC_W          = 23;

// Gate list entry word
localparam ICN_QCI_GE_OPEN_BIT  = 0;
localparam ICN_QCI_GE_IPV_LSB   = 1;
localparam ICN_QCI_GE_IPVV_BIT  = 4;
localparam ICN_QCI_GE_IVL_LSB   = 5;
localparam ICN_QCI_GE_OCT_LSB   = 35;
localparam ICN_QCI_GE_W         = 63;
localparam ICN_QCI_OCT_W        = 28;
localparam ICN_QCI_IVL_MIN      = 100;
localparam ICN_QCI_IVL_MAX      = 999999999;

// Gate change check: a base time closer than this to the time bus is refused
localparam ICN_QCI_LEAD_NS      = 1500;

// Region 11 offsets
localparam [11:0] ICN_QCI_REG_FILTER_SELECT = 12'h000;
localparam [11:0] ICN_QCI_REG_GATE_SELECT   = 12'h004;
localparam [11:0] ICN_QCI_REG_METER_SELECT  = 12'h008;
localparam [11:0] ICN_QCI_REG_FILTER_KEY    = 12'h100;
localparam [11:0] ICN_QCI_REG_FILTER_CTRL   = 12'h104;
localparam [11:0] ICN_QCI_REG_FILTER_STATUS = 12'h108;
localparam [11:0] ICN_QCI_REG_FILTER_COUNT  = 12'h120;
localparam [11:0] ICN_QCI_REG_GATE_CTRL     = 12'h200;
localparam [11:0] ICN_QCI_REG_GATE_STATUS   = 12'h204;
localparam [11:0] ICN_QCI_REG_GATE_CMD      = 12'h208;
localparam [11:0] ICN_QCI_REG_GATE_ERRORS   = 12'h20C;
localparam [11:0] ICN_QCI_REG_ADMIN_SEC_HI  = 12'h210;
localparam [11:0] ICN_QCI_REG_ADMIN_SEC_LO  = 12'h214;
localparam [11:0] ICN_QCI_REG_ADMIN_NS      = 12'h218;
localparam [11:0] ICN_QCI_REG_ADMIN_CYCLE   = 12'h21C;
localparam [11:0] ICN_QCI_REG_ADMIN_LEN     = 12'h220;
localparam [11:0] ICN_QCI_REG_OPER_SEC_HI   = 12'h230;
localparam [11:0] ICN_QCI_REG_OPER_SEC_LO   = 12'h234;
localparam [11:0] ICN_QCI_REG_OPER_NS       = 12'h238;
localparam [11:0] ICN_QCI_REG_OPER_CYCLE    = 12'h23C;
localparam [11:0] ICN_QCI_REG_OPER_LEN      = 12'h240;
localparam [11:0] ICN_QCI_REG_ADMIN_ENTRY   = 12'h280;
localparam [11:0] ICN_QCI_REG_OPER_ENTRY    = 12'h300;
localparam [11:0] ICN_QCI_REG_METER         = 12'h400;
