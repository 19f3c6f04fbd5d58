// Reduced build sizes for proofs
localparam RDD_SLOTS = 16;
localparam RDD_BANK_SLOTS = 4;
localparam RDD_INT_ENTRIES = 7;
localparam RDD_FP_ENTRIES = 0;
localparam RDD_CSR_ENTRIES = 0;
localparam RDD_PENDING = 2;
localparam RDD_VSB_ENTRIES = 8;
localparam RDD_VSB_CLOSE_STORES = 4;
localparam RDD_RPL_ENTRIES = 4;
localparam RDD_TAG_W = 4;
// Largest pool reserve per parity group the register file accepts
localparam RDD_RESERVE_MAX = 2;
localparam RDD_RESERVE_RESET = 1;
