// Shared testbench types and helpers
package rdd_tb_pkg;
  `include "rdd_defs.vh"

  localparam int unsigned ENTRY_NONE = 255;

  typedef logic [RDD_XLEN-1:0] state_t[RDD_ENTRIES];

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
