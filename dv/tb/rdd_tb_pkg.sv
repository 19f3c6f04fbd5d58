// Shared testbench types and helpers
package rdd_tb_pkg;
  `include "rdd_defs.vh"

  localparam int unsigned ENTRY_NONE = 255;

  typedef logic [RDD_XLEN-1:0] state_t[RDD_ENTRIES];

  localparam int MAIN = 0;
  localparam int CHK = 1;
  localparam int THIRD = 2;

  // The core that votes last, and its lag behind the main core
  localparam int VOTER = RDD_CORES - 1;
  localparam int LAG = RDD_CORES;

  // Fabric ID fields: the released-store bit on top and the core bit below it
  localparam int FAB_STORE_BIT = RDD_FAB_ID_W - 1;
  localparam int FAB_CORE_BIT = RDD_FAB_ID_W - 2;

  function automatic bit fab_store_id(logic [RDD_FAB_ID_W-1:0] id);
    return id[FAB_STORE_BIT];
  endfunction

  function automatic int fab_core(logic [RDD_FAB_ID_W-1:0] id);
    return int'(id[FAB_CORE_BIT]);
  endfunction

  function automatic logic [RDD_FAB_ID_W-1:0] fab_id(bit store, int core,
                                                     logic [RDD_CORE_ID_W-1:0] core_id);
    logic [RDD_FAB_ID_W-1:0] id;
    id = '0;
    id[FAB_STORE_BIT] = store;
    id[FAB_CORE_BIT] = core[0];
    if (!store) id[RDD_CORE_ID_W-1:0] = core_id;
    return id;
  endfunction

  // Block outputs toward one core, which are exactly its staggered bundle
  typedef struct packed {
    logic ret_ready;
    logic awready;
    logic wready;
    logic bvalid;
    logic [RDD_CORE_ID_W-1:0] bid;
    logic [1:0] bresp;
    logic arready;
    logic rvalid;
    logic [RDD_CORE_ID_W-1:0] rid;
    logic [RDD_AXI_DATA_W-1:0] rdata;
    logic [1:0] rresp;
    logic rlast;
    logic inv_valid;
    logic [RDD_LINE_W-1:0] inv_addr;
    logic [RDD_IRQ_W-1:0] irq;
    logic st_drained;
    logic halt;
    logic dc_inv;
    logic [1:0] rst_we;
    logic [3:0] rst_class;
    logic [9:0] rst_index;
    logic [2*RDD_XLEN-1:0] rst_value;
    logic resume;
    logic [RDD_XLEN-1:0] resume_pc;
    logic resume_excl;
  } core_in_t;

  // Outputs of one core toward the block
  typedef struct packed {
    logic [1:0] ret_valid;
    logic [2*RDD_XLEN-1:0] ret_pc;
    logic [3:0] ret_dst_class;
    logic [9:0] ret_dst_index;
    logic [2*RDD_XLEN-1:0] ret_value;
    logic [1:0] ret_store;
    logic [2*RDD_PADDR_W-1:0] ret_st_addr;
    logic [2*RDD_XLEN-1:0] ret_st_data;
    logic [15:0] ret_st_mask;
    logic [2*RDD_FLAGS_W-1:0] ret_flags;
    logic awvalid;
    logic [RDD_CORE_ID_W-1:0] awid;
    logic [RDD_PADDR_W-1:0] awaddr;
    logic [RDD_AXI_LEN_W-1:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic awlock;
    logic [3:0] awcache;
    logic [2:0] awprot;
    logic [RDD_AXI_USER_W-1:0] awuser;
    logic wvalid;
    logic [RDD_AXI_DATA_W-1:0] wdata;
    logic [RDD_AXI_STRB_W-1:0] wstrb;
    logic wlast;
    logic bready;
    logic arvalid;
    logic [RDD_CORE_ID_W-1:0] arid;
    logic [RDD_PADDR_W-1:0] araddr;
    logic [RDD_AXI_LEN_W-1:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic arlock;
    logic [3:0] arcache;
    logic [2:0] arprot;
    logic rready;
    logic inv_ready;
    logic halt_ack;
    logic restore_ack;
  } core_out_t;

  // One retirement lane as seen on a port
  typedef struct packed {
    logic [RDD_XLEN-1:0] pc;
    logic [1:0] dst_class;
    logic [4:0] dst_index;
    logic [RDD_XLEN-1:0] value;
    logic store;
    logic [RDD_PADDR_W-1:0] st_addr;
    logic [RDD_XLEN-1:0] st_data;
    logic [7:0] st_mask;
    logic [RDD_FLAGS_W-1:0] flags;
  } record_t;

  function automatic logic [RDD_CRC_REC_W-1:0] record_word(record_t rec);
    logic [RDD_CRC_REC_W-1:0] word;
    word = '0;
    word[RDD_REC_PC_LSB+:RDD_XLEN] = rec.pc;
    word[RDD_REC_DCLS_LSB+:2] = rec.dst_class;
    word[RDD_REC_DIDX_LSB+:5] = rec.dst_index;
    word[RDD_REC_VALUE_LSB+:RDD_XLEN] = rec.value;
    word[RDD_REC_STORE_BIT] = rec.store;
    word[RDD_REC_SADDR_LSB+:RDD_PADDR_W] = rec.st_addr;
    word[RDD_REC_SDATA_LSB+:RDD_XLEN] = rec.st_data;
    word[RDD_REC_MASK_LSB+:8] = rec.st_mask;
    word[RDD_REC_FLAGS_LSB+:RDD_FLAGS_W] = rec.flags;
    return word;
  endfunction

  // Bit-serial CRC-64, MSB of the record word first
  function automatic logic [RDD_SIG_W-1:0] crc_fold(logic [RDD_SIG_W-1:0] crc,
                                                    logic [RDD_CRC_REC_W-1:0] word);
    logic feedback;
    for (int b = RDD_CRC_REC_W - 1; b >= 0; b--) begin
      feedback = crc[RDD_SIG_W-1] ^ word[b];
      crc = {crc[RDD_SIG_W-2:0], 1'b0};
      if (feedback) crc = crc ^ RDD_CRC_POLY;
    end
    return crc;
  endfunction

  function automatic logic [RDD_SIG_W-1:0] crc_fold_byte(logic [RDD_SIG_W-1:0] crc,
                                                         logic [7:0] data);
    logic feedback;
    for (int b = 7; b >= 0; b--) begin
      feedback = crc[RDD_SIG_W-1] ^ data[b];
      crc = {crc[RDD_SIG_W-2:0], 1'b0};
      if (feedback) crc = crc ^ RDD_CRC_POLY;
    end
    return crc;
  endfunction

  // Entry of a destination, ENTRY_NONE for none and x0
  function automatic int unsigned entry_of(logic [1:0] dst_class, logic [4:0] dst_index);
    case (dst_class)
      RDD_DST_INT: return (dst_index == 0) ? ENTRY_NONE : int'(dst_index) - 1;
      RDD_DST_FP: return RDD_FP_BASE + int'(dst_index);
      RDD_DST_CSR: return RDD_CSR_BASE + int'(dst_index);
      default: return ENTRY_NONE;
    endcase
  endfunction

  // Class and index a restore write must carry for an entry
  function automatic logic [6:0] entry_target(int unsigned entry);
    if (entry == RDD_PC_ENTRY) return {RDD_DST_NONE, 5'd0};
    if (entry < RDD_FP_BASE) return {RDD_DST_INT, 5'(entry + 1)};
    if (entry < RDD_CSR_BASE) return {RDD_DST_FP, 5'(entry - RDD_FP_BASE)};
    return {RDD_DST_CSR, 5'(entry - RDD_CSR_BASE)};
  endfunction

  function automatic bit is_instruction(record_t rec);
    return !rec.flags[RDD_FLAG_CONT] && !rec.flags[RDD_FLAG_BOUNDARY];
  endfunction

  // A retired store that goes into the store buffer
  function automatic bit is_buffered_store(record_t rec);
    return rec.store && !rec.flags[RDD_FLAG_ATOMIC] && !rec.flags[RDD_FLAG_EXCL];
  endfunction

  function automatic logic [RDD_AXI_DATA_W-1:0] place_data(logic [RDD_PADDR_W-1:0] addr,
                                                           logic [RDD_XLEN-1:0] data);
    return addr[3] ? {data, 64'd0} : {64'd0, data};
  endfunction

  function automatic logic [RDD_AXI_STRB_W-1:0] place_mask(logic [RDD_PADDR_W-1:0] addr,
                                                           logic [7:0] mask);
    return addr[3] ? {mask, 8'd0} : {8'd0, mask};
  endfunction

  function automatic logic [RDD_AXI_DATA_W-1:0] merge_bytes(logic [RDD_AXI_DATA_W-1:0] old_data,
                                                            logic [RDD_AXI_DATA_W-1:0] new_data,
                                                            logic [RDD_AXI_STRB_W-1:0] strb);
    for (int i = 0; i < RDD_AXI_STRB_W; i++) if (strb[i]) old_data[8*i+:8] = new_data[8*i+:8];
    return old_data;
  endfunction

  // Synthetic stream with bursts of fences. After a sweep that writes every entry it repeats a
  // body of random writes (30% with a store) and a burst of boundary and fence pairs, so a
  // two-wide core closes an interval in every cycle of the burst. Each record is a function
  // of its number alone, so a core can restart the stream at any resume PC. With even set,
  // the body writes the even entries in turn and stores nothing, so every checkpoint holds
  // a full parity group of slots of its own.
  function automatic logic [63:0] stream_hash(longint unsigned seed, int number, int salt);
    logic [63:0] z;
    z = 64'(seed) + 64'(number) * 64'h9E37_79B9_7F4A_7C15 + 64'(salt) * 64'hD1B5_4A32_D192_ED03;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [RDD_XLEN-1:0] stream_pc(int number);
    return 64'h8000_0000 + 64'(number) * 4;
  endfunction

  // Record number at which the stream restarts for a resume PC
  function automatic int stream_restart(logic [RDD_XLEN-1:0] resume_pc);
    return int'((resume_pc - 64'h8000_0000) >> 2);
  endfunction

  function automatic record_t burst_record(longint unsigned seed, int number, int body, int pairs,
                                           bit even = 0);
    record_t rec;
    logic [63:0] word;
    int entry;
    int place;
    rec = '0;
    rec.pc = stream_pc(number + 1);
    place = (number < RDD_PC_ENTRY) ? -1 : (number - RDD_PC_ENTRY) % (body + 2 * pairs) - body;
    if (place >= 0) begin
      rec.flags[place[0]?RDD_FLAG_FENCE : RDD_FLAG_BOUNDARY] = 1'b1;
      return rec;
    end
    word  = stream_hash(seed, number, 0);
    entry = (number < RDD_PC_ENTRY) ? number : int'(word[31:0] % RDD_PC_ENTRY);
    if (even && number >= RDD_PC_ENTRY) entry = 2 * (number % ((RDD_PC_ENTRY + 1) / 2));
    {rec.dst_class, rec.dst_index} = entry_target(entry);
    rec.value = stream_hash(seed, number, 1);
    if (number >= RDD_PC_ENTRY && !even && word[47:40] < 8'd77) begin
      rec.store   = 1'b1;
      rec.st_addr = 40'h00_8000_0000 | {24'd0, word[60:48], 3'b000};
      rec.st_data = ~rec.value;
      rec.st_mask = 8'hFF;
    end
    return rec;
  endfunction

  // Atomic result on one 64-bit lane
  function automatic logic [RDD_XLEN-1:0] amo_apply(logic [3:0] op, logic [RDD_XLEN-1:0] old_value,
                                                    logic [RDD_XLEN-1:0] operand, bit word_size);
    logic [RDD_XLEN-1:0] a, b;
    a = old_value;
    b = operand;
    if (word_size) begin
      a = {{32{old_value[31]}}, old_value[31:0]};
      b = {{32{operand[31]}}, operand[31:0]};
    end
    case (op)
      RDD_AMO_SWAP: return operand;
      RDD_AMO_ADD: return a + b;
      RDD_AMO_XOR: return a ^ b;
      RDD_AMO_AND: return a & b;
      RDD_AMO_OR: return a | b;
      RDD_AMO_MIN: return ($signed(a) < $signed(b)) ? a : b;
      RDD_AMO_MAX: return ($signed(a) > $signed(b)) ? a : b;
      RDD_AMO_MINU: return (word_size ? (a[31:0] < b[31:0]) : (a < b)) ? a : b;
      RDD_AMO_MAXU: return (word_size ? (a[31:0] > b[31:0]) : (a > b)) ? a : b;
      default: return old_value;
    endcase
  endfunction
endpackage
