// Redondo-DCLS shared definitions, included inside every module body.
`include "rdd_cfg.vh"

// Core count: the triple build defines RDD_TRIPLE in its file list, because
// the third core's ports sit in the port lists ahead of this include
`ifdef RDD_TRIPLE
localparam RDD_CORES = 3;
`else
localparam RDD_CORES = 2;
`endif

// Derived sizes
localparam RDD_BANKS = 4;
localparam RDD_GROUP_SLOTS = RDD_SLOTS / 2;
localparam RDD_ROW_W = $clog2(RDD_BANK_SLOTS);
localparam RDD_SLOT_W = 2 + RDD_ROW_W;
localparam RDD_ENTRIES = RDD_INT_ENTRIES + RDD_FP_ENTRIES + RDD_CSR_ENTRIES + 1;
localparam RDD_MAP_ENTRIES = RDD_ENTRIES - 1;
localparam RDD_PC_ENTRY = RDD_ENTRIES - 1;
localparam RDD_ENTRY_W = $clog2(RDD_ENTRIES);
localparam RDD_PAIRS = RDD_ENTRIES / 2;
localparam RDD_PAIR_W = $clog2(RDD_PAIRS);
localparam RDD_CKPTS = RDD_PENDING + 1;
localparam RDD_CKPT_W = $clog2(RDD_CKPTS);
localparam RDD_PEND_CNT_W = $clog2(RDD_PENDING + 1);
localparam RDD_VSB_IDX_W = $clog2(RDD_VSB_ENTRIES);
localparam RDD_RPL_IDX_W = $clog2(RDD_RPL_ENTRIES);

// Entry bases
localparam RDD_FP_BASE = RDD_INT_ENTRIES;
localparam RDD_CSR_BASE = RDD_INT_ENTRIES + RDD_FP_ENTRIES;

// Word widths
localparam RDD_XLEN = 64;
localparam RDD_PADDR_W = 40;
localparam RDD_AXI_DATA_W = 128;
localparam RDD_AXI_STRB_W = 16;
localparam RDD_CORE_ID_W = 4;
localparam RDD_FAB_ID_W = 6;
localparam RDD_AXI_LEN_W = 8;
localparam RDD_AXI_USER_W = 4;
localparam RDD_LINE_LSB = 6;
localparam RDD_LINE_W = RDD_PADDR_W - RDD_LINE_LSB;
localparam RDD_GRAN_LSB = 4;
localparam RDD_GRAN_W = RDD_PADDR_W - RDD_GRAN_LSB;
localparam RDD_IRQ_W = 16;
localparam RDD_APB_ADDR_W = 12;
localparam RDD_APB_DATA_W = 32;

// Destination classes
localparam [1:0] RDD_DST_NONE = 2'd0;
localparam [1:0] RDD_DST_INT = 2'd1;
localparam [1:0] RDD_DST_FP = 2'd2;
localparam [1:0] RDD_DST_CSR = 2'd3;

// Record flags
localparam RDD_FLAGS_W = 7;
localparam RDD_FLAG_CONT = 0;
localparam RDD_FLAG_BOUNDARY = 1;
localparam RDD_FLAG_FENCE = 2;
localparam RDD_FLAG_DEVICE = 3;
localparam RDD_FLAG_ATOMIC = 4;
localparam RDD_FLAG_EXCL = 5;
localparam RDD_FLAG_TRAP = 6;

// Lane record fields, valid on top, CRC over everything below it
localparam RDD_REC_FLAGS_LSB = 0;
localparam RDD_REC_MASK_LSB = 7;
localparam RDD_REC_SDATA_LSB = 15;
localparam RDD_REC_SADDR_LSB = 79;
localparam RDD_REC_STORE_BIT = 119;
localparam RDD_REC_VALUE_LSB = 120;
localparam RDD_REC_DIDX_LSB = 184;
localparam RDD_REC_DCLS_LSB = 189;
localparam RDD_REC_PC_LSB = 191;
localparam RDD_REC_VALID_BIT = 255;
localparam RDD_REC_W = 256;
localparam RDD_CRC_REC_W = 255;

// Signatures
localparam RDD_SIG_W = 64;
localparam [63:0] RDD_CRC_POLY = 64'h42F0_E1EB_A9EA_3693;
localparam [63:0] RDD_CRC_SEED = 64'hFFFF_FFFF_FFFF_FFFF;

// Close position of an interval within a retirement cycle
localparam [1:0] RDD_CLOSE_NONE = 2'd0;
localparam [1:0] RDD_CLOSE_L0 = 2'd1;
localparam [1:0] RDD_CLOSE_L1 = 2'd2;
localparam [1:0] RDD_CLOSE_EMPTY = 2'd3;

// Fabric IDs: bit 5 marks a released store, bit 4 names the core (0 main, 1 checker)
localparam RDD_FAB_ID_STORE_BIT = 5;
localparam RDD_FAB_ID_CORE_BIT = 4;
localparam RDD_FAB_ID_STORE = 6'b10_0000;
localparam RDD_FAB_ID_STORE_CHK = 6'b11_0000;

// AWUSER atomic opcodes
localparam [3:0] RDD_AMO_NONE = 4'd0;
localparam [3:0] RDD_AMO_SWAP = 4'd1;
localparam [3:0] RDD_AMO_ADD = 4'd2;
localparam [3:0] RDD_AMO_XOR = 4'd3;
localparam [3:0] RDD_AMO_AND = 4'd4;
localparam [3:0] RDD_AMO_OR = 4'd5;
localparam [3:0] RDD_AMO_MIN = 4'd6;
localparam [3:0] RDD_AMO_MAX = 4'd7;
localparam [3:0] RDD_AMO_MINU = 4'd8;
localparam [3:0] RDD_AMO_MAXU = 4'd9;

// Compare groups
localparam RDD_CMP_GROUPS = 7;
localparam RDD_GRP_AR = 0;
localparam RDD_GRP_AW = 1;
localparam RDD_GRP_W = 2;
localparam RDD_GRP_RESP = 3;
localparam RDD_GRP_RET = 4;
localparam RDD_GRP_ACK = 5;
localparam RDD_GRP_INV = 6;

// Compare vector, each group {payload, valid} with valid in bit 0 and payload zero while valid is low
localparam RDD_CMP_AR_LSB = 0;
localparam RDD_CMP_AR_W = 66;
localparam RDD_CMP_AW_LSB = 66;
localparam RDD_CMP_AW_W = 70;
localparam RDD_CMP_W_LSB = 136;
localparam RDD_CMP_W_W = 146;
localparam RDD_CMP_RESP_LSB = 282;
localparam RDD_CMP_RESP_W = 2;
localparam RDD_CMP_RET_LSB = 284;
localparam RDD_CMP_RET_W = 2;
localparam RDD_CMP_ACK_LSB = 286;
localparam RDD_CMP_ACK_W = 2;
localparam RDD_CMP_INV_LSB = 288;
localparam RDD_CMP_INV_W = 1;
localparam RDD_CMP_W = 289;

// Core numbers in votes, masks, records and self-test
localparam RDD_CORE_W = 2;
localparam [1:0] RDD_CORE_MAIN = 2'd0;
localparam [1:0] RDD_CORE_CHK = 2'd1;
localparam [1:0] RDD_CORE_THIRD = 2'd2;

// Vote outcome of one group, one signature compare or one cycle
localparam [1:0] RDD_VOTE_EQUAL = 2'd0;
localparam [1:0] RDD_VOTE_TRAIL = 2'd1;
localparam [1:0] RDD_VOTE_MAIN = 2'd2;
localparam [1:0] RDD_VOTE_SPLIT = 2'd3;

// Fault classes and sources in error records
localparam [3:0] RDD_CLS_NONE = 4'd0;
localparam [3:0] RDD_CLS_RECOVERED = 4'd1;
localparam [3:0] RDD_CLS_UNCORR = 4'd2;
localparam [3:0] RDD_CLS_LATENT = 4'd3;
localparam [3:0] RDD_CLS_WRERR = 4'd4;
localparam [3:0] RDD_CLS_AFTER = 4'd5;
localparam [4:0] RDD_SRC_CMP_AR = 5'd0;
localparam [4:0] RDD_SRC_CMP_AW = 5'd1;
localparam [4:0] RDD_SRC_CMP_W = 5'd2;
localparam [4:0] RDD_SRC_CMP_RESP = 5'd3;
localparam [4:0] RDD_SRC_CMP_RET = 5'd4;
localparam [4:0] RDD_SRC_CMP_ACK = 5'd5;
localparam [4:0] RDD_SRC_CMP_INV = 5'd6;
localparam [4:0] RDD_SRC_SIG = 5'd8;
localparam [4:0] RDD_SRC_SECDED_SB = 5'd9;
localparam [4:0] RDD_SRC_SECDED_DB = 5'd10;
localparam [4:0] RDD_SRC_SELFTEST = 5'd11;
localparam [4:0] RDD_SRC_REPLAY = 5'd12;
localparam [4:0] RDD_SRC_WRERR = 5'd13;
localparam [4:0] RDD_SRC_HALT_TO = 5'd14;
localparam [4:0] RDD_SRC_RESTORE_TO = 5'd15;
localparam [4:0] RDD_SRC_ESCALATE = 5'd16;
localparam [4:0] RDD_SRC_REPEAT = 5'd17;
localparam [4:0] RDD_SRC_NO_TARGET = 5'd18;

// Dual-rail fault pairs {p, n}
localparam [1:0] RDD_RAIL_ON = 2'b10;
localparam [1:0] RDD_RAIL_OFF = 2'b01;

// Fixed latencies and bounds
// The trailing cores' stagger behind the main core. rdd_stg builds it from its
// own delay registers, so these values must change together with that line.
localparam RDD_CHK_STAGGER = 2;
localparam RDD_THIRD_STAGGER = 3;
localparam RDD_HALT_ACK_MAX = 64;
// Raises of retirement ready that a requested self-test grants a part-retired instruction
// before it halts inside it and rolls back first, given a recovery target
localparam RDD_ST_RELEASES = 4;
localparam RDD_RESTORE_ACK_MAX = 64;
localparam RDD_RCM_SETTLE = 4;
localparam RDD_CPS_RD_LAT = 3;
// The signature self-test answers one cycle later in the triple build, where the third
// accumulator takes the test record last
localparam RDD_SIG_TEST_LAT = RDD_CORES + 2;

// Replay log request and response words
localparam [1:0] RDD_RPL_DEV_READ = 2'd1;
localparam [1:0] RDD_RPL_ATOMIC = 2'd2;
localparam [1:0] RDD_RPL_EXCL = 2'd3;
localparam RDD_RPL_REQ_W = 197;
localparam RDD_RPL_RESP_W = 132;
localparam RDD_TARGET_ID_W = 8;

// APB register offsets
localparam [11:0] RDD_REG_ID = 12'h000;
localparam [11:0] RDD_REG_CTRL = 12'h004;
localparam [11:0] RDD_REG_IVL_LEN = 12'h008;
localparam [11:0] RDD_REG_RESERVE = 12'h00C;
localparam [11:0] RDD_REG_IDLE_CLOSE = 12'h010;
localparam [11:0] RDD_REG_ESC_COUNT = 12'h014;
localparam [11:0] RDD_REG_ESC_WINDOW = 12'h018;
localparam [11:0] RDD_REG_IRQ_EN = 12'h01C;
localparam [11:0] RDD_REG_STATUS = 12'h020;
localparam [11:0] RDD_REG_FAULT = 12'h024;
localparam [11:0] RDD_REG_ST_RESULT = 12'h028;
localparam [11:0] RDD_REG_FIRST_INFO = 12'h030;
localparam [11:0] RDD_REG_FIRST_ADDR_LO = 12'h034;
localparam [11:0] RDD_REG_FIRST_ADDR_HI = 12'h038;
localparam [11:0] RDD_REG_LAST_INFO = 12'h040;
localparam [11:0] RDD_REG_LAST_ADDR_LO = 12'h044;
localparam [11:0] RDD_REG_LAST_ADDR_HI = 12'h048;
localparam [11:0] RDD_REG_CNT_ROLLBACK = 12'h050;
localparam [11:0] RDD_REG_CNT_MISMATCH = 12'h054;
localparam [11:0] RDD_REG_CNT_AFTER = 12'h058;
localparam [11:0] RDD_REG_CNT_LATENT = 12'h05C;
localparam [11:0] RDD_REG_CNT_WRERR = 12'h060;
localparam [11:0] RDD_REG_CNT_VICTIM = 12'h064;
localparam [11:0] RDD_REG_CNT_CLOSE = 12'h068;
// Triple build only
localparam [11:0] RDD_REG_CNT_RESYNC = 12'h06C;
localparam [11:0] RDD_REG_CORES = 12'h070;
localparam [11:0] RDD_REG_ST_VOTE = 12'h074;
// Split mode
localparam [11:0] RDD_REG_SPLIT_CFG = 12'h078;
localparam [11:0] RDD_REG_SPLIT_PC_LO = 12'h07C;
localparam [11:0] RDD_REG_SPLIT_PC_HI = 12'h080;
localparam [11:0] RDD_REG_MODE = 12'h084;
localparam [11:0] RDD_REG_CNT_SWITCH = 12'h088;
localparam [31:0] RDD_ID_VALUE = 32'h5244_4C01;

// Register reset values and limits
localparam RDD_IVL_LEN_MIN = 32;
localparam RDD_IVL_LEN_MAX = 1024;
localparam RDD_IVL_LEN_RESET = 256;
localparam RDD_IDLE_CLOSE_RESET = 64;
localparam RDD_ESC_COUNT_RESET = 4;
localparam [31:0] RDD_ESC_WINDOW_RESET = 32'h0010_0000;

// Fault status bits
localparam RDD_FAULT_RECOVERED = 0;
localparam RDD_FAULT_UNCORR = 1;
localparam RDD_FAULT_LATENT = 2;
localparam RDD_FAULT_WRERR = 3;
localparam RDD_FAULT_SWITCH = 4;
localparam RDD_FAULT_BITS = 5;

// Status bits of split mode
localparam RDD_STATUS_SPLIT = 12;
localparam RDD_STATUS_SWITCH = 13;

// Modes and the store buffer halves of split mode
localparam RDD_MODE_LOCKSTEP = 1'b0;
localparam RDD_MODE_SPLIT = 1'b1;
localparam RDD_VSB_HALF = RDD_VSB_ENTRIES / 2;
localparam RDD_VSB_SPLIT_CLOSE_STORES = RDD_VSB_CLOSE_STORES / 2;
