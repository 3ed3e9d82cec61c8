// Shared field layouts, codes and register offsets of Hillsboro-MBIST

// Element format (64 bits, bit 63 makes the parity of the whole element even)
localparam integer HB_EL_W = 64;
localparam integer HB_EL_OPS_LSB = 0;
localparam integer HB_EL_OPS_W = 24;
localparam integer HB_EL_NOPS_LSB = 24;
localparam integer HB_EL_NOPS_W = 3;
localparam integer HB_EL_DIR_BIT = 27;
localparam integer HB_EL_ORDER_BIT = 28;
localparam integer HB_EL_AMODE_LSB = 29;
localparam integer HB_EL_AMODE_W = 2;
localparam integer HB_EL_END_BIT = 31;
localparam integer HB_EL_BG_LSB = 32;
localparam integer HB_EL_BG_W = 4;
localparam integer HB_EL_ISEL_BIT = 36;
localparam integer HB_EL_LOOP_BIT = 37;
localparam integer HB_EL_LVL_BIT = 38;
localparam integer HB_EL_LSTART_LSB = 39;
localparam integer HB_EL_LSTART_W = 6;
localparam integer HB_EL_LCOUNT_LSB = 45;
localparam integer HB_EL_LCOUNT_W = 4;
localparam integer HB_EL_PAUSE_LSB = 49;
localparam integer HB_EL_PAUSE_W = 4;
localparam integer HB_EL_HAMMER_LSB = 53;
localparam integer HB_EL_HAMMER_W = 4;
localparam integer HB_EL_PROW_LSB = 57;
localparam integer HB_EL_PROW_W = 2;
localparam integer HB_EL_PCOL_BIT = 59;
localparam integer HB_EL_PPOL_BIT = 60;
localparam integer HB_EL_SPOL_BIT = 61;
localparam integer HB_EL_RSVD_LSB = 62;
localparam integer HB_EL_RSVD_W = 1;
localparam integer HB_EL_PARITY_BIT = 63;

// Operation code, three bits per operation: {kind[1:0], inv}
localparam integer HB_OP_W = 3;
localparam integer HB_MAX_OPS = 8;
localparam [1:0] HB_OPK_W = 2'd0;
localparam [1:0] HB_OPK_R = 2'd1;
localparam [1:0] HB_OPK_RWC = 2'd2;
localparam [1:0] HB_OPK_PAIR = 2'd3;

// Pair fields of an element as broadcast to the lanes: {SPOL, PPOL, PCOL, PROW[1:0]}. The
// low bit of a pair's operation code is its form: 0 reads the current word and writes the
// partner, 1 writes the current word and reads the partner.
localparam integer HB_PAIR_W = 5;
localparam integer HB_PAIR_PROW_LSB = 0;
localparam integer HB_PAIR_PCOL_BIT = 2;
localparam integer HB_PAIR_PPOL_BIT = 3;
localparam integer HB_PAIR_SPOL_BIT = 4;
localparam [1:0] HB_PROW_RSVD = 2'd3;

// Address modes
localparam [1:0] HB_AMODE_ALL = 2'd0;
localparam [1:0] HB_AMODE_WL = 2'd1;
localparam [1:0] HB_AMODE_NBR = 2'd2;
localparam [1:0] HB_AMODE_RSVD = 2'd3;

// Backgrounds
localparam [3:0] HB_BG_SOLID = 4'd0;
localparam [3:0] HB_BG_CHECKER = 4'd1;
localparam [3:0] HB_BG_ROWSTRIPE = 4'd2;
localparam [3:0] HB_BG_COLSTRIPE = 4'd3;
localparam [3:0] HB_BG_WORD = 4'd4;
localparam [3:0] HB_BG_NPSF_A = 4'd5;
localparam [3:0] HB_BG_NPSF_B = 4'd6;
localparam [3:0] HB_BG_LAST = 4'd6;

// Loop count codes that name a per-memory bound instead of a parameter entry
localparam [3:0] HB_LCOUNT_ROWS = 4'd14;
localparam [3:0] HB_LCOUNT_WBG = 4'd15;

// Program store and parameter table
localparam integer HB_PROG_DEPTH = 64;
localparam integer HB_PROG_AW = 6;
localparam integer HB_PARAM_DEPTH = 16;
localparam integer HB_PARAM_AW = 4;
localparam integer HB_PARAM_W = 32;

// Algorithm select (RUN_CFG.ALG)
localparam [4:0] HB_ALG_MATS = 5'd0;
localparam [4:0] HB_ALG_MATSP = 5'd1;
localparam [4:0] HB_ALG_MATSPP = 5'd2;
localparam [4:0] HB_ALG_MARCHX = 5'd3;
localparam [4:0] HB_ALG_MARCHCM = 5'd4;
localparam [4:0] HB_ALG_MARCHC = 5'd5;
localparam [4:0] HB_ALG_MARCHA = 5'd6;
localparam [4:0] HB_ALG_MARCHB = 5'd7;
localparam [4:0] HB_ALG_PROC1 = 5'd8;
localparam [4:0] HB_ALG_PROC2 = 5'd9;
localparam [4:0] HB_ALG_DISTURB = 5'd10;
localparam [4:0] HB_ALG_TMARCHCM = 5'd11;
localparam [4:0] HB_ALG_TWOPORT = 5'd12;
localparam [4:0] HB_ALG_LAST = 5'd12;
localparam [4:0] HB_ALG_USER = 5'd31;

// Engine owners
localparam [1:0] HB_OWN_NONE = 2'd0;
localparam [1:0] HB_OWN_POR = 2'd1;
localparam [1:0] HB_OWN_MFG = 2'd2;
localparam [1:0] HB_OWN_SAFE = 2'd3;

// Register offsets (byte addresses, 32-bit registers)
localparam integer HB_REG_AW = 12;
localparam [11:0] HB_REG_ID = 12'h000;
localparam [11:0] HB_REG_BUILD = 12'h004;
localparam [11:0] HB_REG_CMD = 12'h008;
localparam [11:0] HB_REG_RUN_CFG = 12'h00C;
localparam [11:0] HB_REG_GROUP_EN = 12'h010;
localparam [11:0] HB_REG_MEM_EN = 12'h014;
localparam [11:0] HB_REG_BUDGET = 12'h018;
localparam [11:0] HB_REG_WDOG = 12'h01C;
localparam [11:0] HB_REG_STATUS = 12'h020;
localparam [11:0] HB_REG_ERR = 12'h024;
localparam [11:0] HB_REG_MEM_DONE = 12'h028;
localparam [11:0] HB_REG_MEM_FAIL = 12'h02C;
localparam [11:0] HB_REG_MEM_SKIP = 12'h030;
localparam [11:0] HB_REG_MEM_UNREP = 12'h034;
localparam [11:0] HB_REG_MEM_REPAIRED = 12'h038;
localparam [11:0] HB_REG_IRQ_EN = 12'h03C;
localparam [11:0] HB_REG_ERR_INFO = 12'h040;
localparam [11:0] HB_REG_SCRATCH = 12'h044;
localparam [11:0] HB_REG_MEM_PORTS = 12'h048;
localparam [11:0] HB_REG_LOG_STATUS = 12'h050;
localparam [11:0] HB_REG_LOG_FREE = 12'h054;
localparam [11:0] HB_REG_FUSE_STATUS = 12'h060;
localparam [11:0] HB_REG_SAFE_CTRL = 12'h070;
localparam [11:0] HB_REG_SAFE_PERIOD = 12'h074;
localparam [11:0] HB_REG_SAFE_MASK = 12'h078;
localparam [11:0] HB_REG_SAFE_GNT_TO = 12'h07C;
localparam [11:0] HB_REG_SAFE_STATUS = 12'h080;
localparam [11:0] HB_REG_SAFE_FAILED = 12'h084;
localparam [11:0] HB_REG_SAFE_SKIPPED = 12'h088;
localparam [11:0] HB_REG_MEM_STAT = 12'h100;
localparam [11:0] HB_REG_REPAIR = 12'h200;
localparam [11:0] HB_REG_PROG = 12'h400;
localparam [11:0] HB_REG_PARAM = 12'h600;
localparam [11:0] HB_REG_LOG = 12'h800;
localparam [11:0] HB_REG_SPARE = 12'hC00;

// CMD bits (write-only, read as zero)
localparam integer HB_CMD_START = 0;
localparam integer HB_CMD_ABORT = 1;
localparam integer HB_CMD_FUSE_APPEND = 4;
localparam integer HB_CMD_REPAIR_APPLY = 5;

// RUN_CFG fields
localparam integer HB_RUN_ALG_LSB = 0;
localparam integer HB_RUN_ALG_W = 5;
localparam integer HB_RUN_USTART_LSB = 8;
localparam integer HB_RUN_USTART_W = 6;
localparam integer HB_RUN_LOG_BIT = 16;
localparam integer HB_RUN_BIRA_BIT = 17;
localparam integer HB_RUN_REPAIR_BIT = 18;

// STATUS bits
localparam integer HB_ST_BUSY = 0;
localparam integer HB_ST_DONE = 1;
localparam integer HB_ST_PASS = 2;
localparam integer HB_ST_ABORTED = 3;
localparam integer HB_ST_READY = 4;
localparam integer HB_ST_READY_PASS = 5;
localparam integer HB_ST_POR_RAN = 6;
localparam integer HB_ST_LOG_WAIT = 7;
localparam integer HB_ST_OWNER_LSB = 8;
localparam integer HB_ST_ELEM_LSB = 16;
localparam integer HB_ST_GROUP_LSB = 24;

// ERR bits (sticky, write one to clear)
localparam integer HB_ERR_W = 11;
localparam integer HB_ERR_PROG = 0;
localparam integer HB_ERR_WDOG = 1;
localparam integer HB_ERR_BUDGET = 2;
localparam integer HB_ERR_GNT = 3;
localparam integer HB_ERR_PORT = 4;
localparam integer HB_ERR_RELEASE = 5;
localparam integer HB_ERR_FUSE = 6;
localparam integer HB_ERR_REPAIR = 7;
localparam integer HB_ERR_UNREP = 8;
localparam integer HB_ERR_SAFE = 9;
localparam integer HB_ERR_LOG = 10;

// MEM_STAT fields
localparam integer HB_MS_COUNT_W = 16;
localparam integer HB_MS_FAIL = 16;
localparam integer HB_MS_DONE = 17;
localparam integer HB_MS_SKIP = 18;
localparam integer HB_MS_UNREP = 19;
localparam integer HB_MS_REPAIRED = 20;

// TAP
localparam integer HB_IR_W = 4;
localparam [3:0] HB_IR_IDCODE = 4'h1;
localparam [3:0] HB_IR_REGACC = 4'h8;
localparam [3:0] HB_IR_BYPASS = 4'hF;
localparam [31:0] HB_IDCODE = 32'h1B15_7A5B;
localparam integer HB_RA_DR_W = 44;
localparam integer HB_RA_MIN_IDLE = 4;

// Identification
localparam [15:0] HB_ID_MAGIC = 16'h4842;
localparam [7:0] HB_ID_VERSION = 8'h01;

// Interrupt enables (IRQ_EN)
localparam integer HB_IRQ_DONE = 0;
localparam integer HB_IRQ_LOG = 1;
localparam integer HB_IRQ_SAFE = 2;

// In-field manager registers
localparam integer HB_SAFE_CTRL_EN = 0;
localparam integer HB_SAFE_CTRL_SELFCHECK = 1;
localparam integer HB_SAFE_CTRL_BIT_LSB = 8;
localparam integer HB_SAFE_CTRL_BIT_W = 7;
localparam integer HB_SAFE_ST_LAST_LSB = 0;
localparam integer HB_SAFE_ST_CODE_LSB = 8;
localparam integer HB_SAFE_ST_ACTIVE = 16;
localparam integer HB_SAFE_ST_AMEM_LSB = 24;
localparam [3:0] HB_ALARM_NONE = 4'd0;
localparam [3:0] HB_ALARM_SIGNATURE = 4'd1;
localparam [3:0] HB_ALARM_CMP_CHECK = 4'd2;
localparam [3:0] HB_ALARM_SIG_CHECK = 4'd3;

// Transparent test signature: x^72 + x^66 + x^25 + x^19 + 1
localparam integer HB_MISR_W = 72;
localparam [71:0] HB_MISR_POLY = 72'h04_0000_0000_0208_0001;

// Diagnosis log entry, eight words per slot
localparam integer HB_LOG_WORDS = 8;
localparam integer HB_LOG_SEQ_W = 8;
localparam integer HB_LOG_W0_SEQ_LSB = 0;
localparam integer HB_LOG_W0_MEM_LSB = 8;
localparam integer HB_LOG_W0_ELEM_LSB = 16;
localparam integer HB_LOG_W0_OP_LSB = 24;
localparam integer HB_LOG_W0_VALID = 31;
localparam integer HB_LOG_W1_ADDR_LSB = 0;
localparam integer HB_LOG_W1_ITER_LSB = 16;
localparam integer HB_LOG_BITS_MAX = 72;

// LOG_STATUS and LOG_FREE
localparam integer HB_LS_COUNT_LSB = 0;
localparam integer HB_LS_COUNT_W = 6;
localparam integer HB_LS_NEXT_LSB = 8;

// Repair table entry as REPAIR[i][s] shows it
localparam integer HB_TARGET_W = 13;
localparam integer HB_REP_VALID = 16;
localparam integer HB_REP_FUSED = 17;

// Fuse record: payload in word 2k, its complement and the commit field in word 2k+1
localparam integer HB_FR_PAYLOAD_W = 20;
localparam integer HB_FR_MEM_LSB = 0;
localparam integer HB_FR_MEM_W = 5;
localparam integer HB_FR_SPARE_LSB = 5;
localparam integer HB_FR_SPARE_W = 2;
localparam integer HB_FR_TARGET_LSB = 7;
localparam integer HB_FR_COMMIT_LO = 30;
localparam integer HB_FR_COMMIT_HI = 31;
localparam integer HB_FUSE_PGM_TIMEOUT = 256;

// FUSE_STATUS
localparam integer HB_FS_BUSY = 0;
localparam integer HB_FS_LOADED = 1;
localparam integer HB_FS_USED_LSB = 8;
localparam integer HB_FS_BAD_LSB = 16;

// ERR_INFO
localparam integer HB_EI_PORT_MEM_LSB = 0;
localparam integer HB_EI_REPAIR_MEM_LSB = 8;

// Lane read tag: element context (a ring of four per lane), operation index, pin address
localparam integer HB_CTX_W = 2;
localparam integer HB_CTX_DEPTH = 4;
