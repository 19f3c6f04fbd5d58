// Full build sizes
localparam RDD_SLOTS = 384;
localparam RDD_BANK_SLOTS = 96;
localparam RDD_INT_ENTRIES = 31;
localparam RDD_FP_ENTRIES = 32;
localparam RDD_CSR_ENTRIES = 32;
localparam RDD_PENDING = 4;
localparam RDD_VSB_ENTRIES = 64;
localparam RDD_VSB_CLOSE_STORES = 32;
localparam RDD_RPL_ENTRIES = 16;
localparam RDD_TAG_W = 4;
// Largest pool reserve per parity group the register file accepts
localparam RDD_RESERVE_MAX = 80;
localparam RDD_RESERVE_RESET = 16;
