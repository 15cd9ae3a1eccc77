// Register map of the APB block, shared by the register block and its parts.

// REGISTER GROUPS
localparam GRP_GLB = 0;  // 0x0000 global registers
localparam GRP_CLS = 1;  // 0x0100 per-class plain registers
localparam GRP_THR = 2;  // 0x0200 threshold shadows
localparam GRP_THA = 3;  // 0x0300 active thresholds
localparam GRP_RMP = 4;  // 0x0800 remap shadow
localparam GRP_RMA = 5;  // 0x0A00 active remap
localparam GRP_CNT = 6;  // 0x1000 counters
localparam GRP_SCH = 7;  // 0x4000 schedule shadow
localparam GRP_SCA = 8;  // 0x6000 active schedule
localparam NUM_GRPS = 9;

// COMMIT TABLES, bit order of COMMIT and of csr_commit_pending
localparam TBL_SCHED = 0;
localparam TBL_REMAP = 1;
localparam TBL_THR = 2;

// GLOBAL REGISTER WORDS
localparam GLB_ID = 0;
localparam GLB_CONFIG = 1;
localparam GLB_CTRL = 2;
localparam GLB_STATUS = 3;
localparam GLB_COMMIT = 4;
localparam GLB_ERR_STATUS = 5;
localparam GLB_ERR_ENABLE = 6;
localparam GLB_FREE_CELLS = 7;
localparam GLB_EPOCH_LO = 8;
localparam GLB_EPOCH_HI = 9;
localparam GLB_GUARD_NS = 10;
localparam GLB_NUM_SLOTS = 11;
localparam GLB_TIME_PER_BYTE = 12;
localparam GLB_WIRE_OVERHEAD = 13;
localparam GLB_PRESELECT_NS = 14;
localparam GLB_HANDBACK_NS = 15;
localparam GLB_SHARED_FLOOR = 16;
localparam GLB_MIN_SHARED = 17;
localparam GLB_LOSSY_FLOOR = 18;
localparam GLB_EPOCH_LO_ACT = 24;
localparam GLB_EPOCH_HI_ACT = 25;
localparam GLB_GUARD_NS_ACT = 26;
localparam GLB_NUM_SLOTS_ACT = 27;
localparam GLB_SHARED_FLOOR_ACT = 28;
localparam GLB_MIN_SHARED_ACT = 29;

// PER-CLASS WORDS
localparam CLS_PRIO = 0;
localparam CLS_WDRR_QUANTUM = 1;
localparam CLS_STARVE_NS = 2;
localparam CLS_PAUSE_QUANTA = 3;
localparam CLS_LOSSLESS = 4;
localparam CLS_XOFF_THR = 5;
localparam CLS_XON_THR = 6;
localparam CLS_ALPHA_HEADROOM = 7;
localparam HEADROOM_FIELD_LSB = 16;

// ERR_STATUS BITS
localparam ERR_DUP_ROW = 0;
localparam ERR_THR_REFUSED = 1;
localparam ERR_HEADROOM = 2;
localparam ERR_APB = 3;
localparam ERR_W = 4;
