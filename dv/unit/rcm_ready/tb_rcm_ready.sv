// rdd_rcm and rdd_cps: slot ready under sustained two-slot retirement into one
// parity group, with the live map and a target checkpoint holding disjoint slots
`timescale 1ns / 1ps

module tb_rcm_ready;

  `include "rdd_defs.vh"

  localparam int WARMUP = 40;
  localparam int SUSTAIN = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Retirement pipeline: the ready register at the port, r1 and the r2 decode
  logic port_ready;
  logic [2*RDD_REC_W-1:0] rec_r1;
  logic [1:0] alloc_r2;
  logic [2*RDD_ENTRY_W-1:0] entry_r2;
  logic [1:0] close_r2;

  wire [2*RDD_SLOT_W-1:0] rcm_slot_r2;
  wire rcm_slot_ok;
  wire rcm_short;
  wire [1:0] cps_old_valid_r3;
  wire [2*RDD_SLOT_W-1:0] cps_old_slot_r3;
  wire [RDD_CKPTS-1:0] cps_ckpt_complete;
  wire cps_live_complete;
  wire [RDD_XLEN-1:0] cps_live_pc;
  wire cps_wr_idle;
  wire cps_rd_valid;
  wire [RDD_PAIR_W-1:0] cps_rd_pair;
  wire [2*RDD_XLEN-1:0] cps_rd_value;
  wire [1:0] cps_rd_sbe;
  wire [1:0] cps_rd_dbe;

  rdd_rcm u_rcm (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(rec_r1),
      .ivl_alloc_r2(alloc_r2),
      .ivl_entry_r2(entry_r2),
      .ivl_close_r2(close_r2),
      .ivl_close_ckpt_r2({RDD_CKPT_W{1'b0}}),
      .cps_old_valid_r3(cps_old_valid_r3),
      .cps_old_slot_r3(cps_old_slot_r3),
      .ivl_free_valid(1'b0),
      .ivl_free_mask({RDD_CKPTS{1'b0}}),
      .ivl_target_ckpt({RDD_CKPT_W{1'b0}}),
      .rbk_restore_live(1'b0),
      .cfg_reserve(8'd0),
      .rcm_slot_r2(rcm_slot_r2),
      .rcm_slot_ok(rcm_slot_ok),
      .rcm_short(rcm_short)
  );

  rdd_cps u_cps (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(rec_r1),
      .ivl_alloc_r2(alloc_r2),
      .ivl_entry_r2(entry_r2),
      .ivl_close_r2(close_r2),
      .ivl_close_ckpt_r2({RDD_CKPT_W{1'b0}}),
      .rcm_slot_r2(rcm_slot_r2),
      .ivl_target_ckpt({RDD_CKPT_W{1'b0}}),
      .rbk_rd_valid(1'b0),
      .rbk_rd_pair({RDD_PAIR_W{1'b0}}),
      .rbk_restore_live(1'b0),
      .cps_old_valid_r3(cps_old_valid_r3),
      .cps_old_slot_r3(cps_old_slot_r3),
      .cps_ckpt_complete(cps_ckpt_complete),
      .cps_live_complete(cps_live_complete),
      .cps_live_pc(cps_live_pc),
      .cps_wr_idle(cps_wr_idle),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value(cps_rd_value),
      .cps_rd_sbe(cps_rd_sbe),
      .cps_rd_dbe(cps_rd_dbe)
  );

  // Destination of a map entry
  function automatic logic [6:0] entry_dst(input int entry);
    if (entry < RDD_FP_BASE) return {RDD_DST_INT, 5'(entry + 1)};
    if (entry < RDD_CSR_BASE) return {RDD_DST_FP, 5'(entry - RDD_FP_BASE)};
    return {RDD_DST_CSR, 5'(entry - RDD_CSR_BASE)};
  endfunction

  function automatic logic [RDD_REC_W-1:0] write_rec(input int entry, input int number);
    logic [RDD_REC_W-1:0] word;
    logic [6:0] dst;
    dst = entry_dst(entry);
    word = '0;
    word[RDD_REC_VALID_BIT] = 1'b1;
    word[RDD_REC_DCLS_LSB+:2] = dst[6:5];
    word[RDD_REC_DIDX_LSB+:5] = dst[4:0];
    word[RDD_REC_VALUE_LSB+:64] = 64'(number);
    word[RDD_REC_PC_LSB+:64] = 64'h8000_0000 + 64'(4 * number);
    return word;
  endfunction

  function automatic logic [RDD_ENTRY_W-1:0] entry_of(input logic [RDD_REC_W-1:0] word);
    logic [1:0] cls;
    logic [4:0] index;
    cls   = word[RDD_REC_DCLS_LSB+:2];
    index = word[RDD_REC_DIDX_LSB+:5];
    case (cls)
      RDD_DST_INT: return RDD_ENTRY_W'(index - 1);
      RDD_DST_FP: return RDD_ENTRY_W'(RDD_FP_BASE + index);
      default: return RDD_ENTRY_W'(RDD_CSR_BASE + index);
    endcase
  endfunction

  // Entries to retire, two a cycle whenever the port is ready
  int entries[$];
  int number;
  bit close_at_end;
  int low_cycles;
  int measure_from;
  logic [2*RDD_REC_W-1:0] port_rec;
  bit port_close;
  bit close_r1;

  always @(negedge clk) begin
    if (!rst_n) begin
      port_ready = 1'b0;
      port_rec = '0;
      port_close = 1'b0;
      rec_r1 = '0;
      close_r1 = 1'b0;
      alloc_r2 = '0;
      entry_r2 = '0;
      close_r2 = RDD_CLOSE_NONE;
    end else begin
      // r2 from the r1 records of the cycle before, r1 from the port
      alloc_r2 = {rec_r1[RDD_REC_W+RDD_REC_VALID_BIT], rec_r1[RDD_REC_VALID_BIT]};
      entry_r2 = {entry_of(rec_r1[RDD_REC_W+:RDD_REC_W]), entry_of(rec_r1[0+:RDD_REC_W])};
      close_r2 = close_r1 ? RDD_CLOSE_L1 : RDD_CLOSE_NONE;
      rec_r1 = port_rec;
      close_r1 = port_close;

      // records on the port in a cycle where its ready register is high
      port_rec = '0;
      port_close = 1'b0;
      if (port_ready && entries.size() >= 2) begin
        int first;
        int second;
        first = entries.pop_front();
        second = entries.pop_front();
        port_rec = {write_rec(second, number + 1), write_rec(first, number)};
        number += 2;
        port_close = close_at_end && entries.size() == 0;
      end
      if (measure_from > 0 && cycle >= measure_from && !port_ready) low_cycles++;
      port_ready = rcm_slot_ok;
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain();
    int guard = 0;
    while (entries.size() > 0 && guard < 1000) begin
      @(negedge clk);
      guard++;
    end
    wait_cycles(10);
  endtask

  initial begin
    number = 0;
    close_at_end = 1'b0;
    measure_from = 0;
    low_cycles = 0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(4);

    // every entry once, closing into checkpoint row 0, which stands as the target
    for (int entry = 0; entry < RDD_MAP_ENTRIES; entry++) entries.push_back(entry);
    if (entries.size() % 2 != 0) entries.push_back(0);
    close_at_end = 1'b1;
    drain();
    close_at_end = 1'b0;
    if (!cps_ckpt_complete[0]) begin
      errors++;
      $display("TEST FAILED: the target checkpoint is not complete");
    end

    // every entry again, so the live map and the target hold disjoint slots
    for (int entry = 0; entry < RDD_MAP_ENTRIES; entry++) entries.push_back(entry);
    if (entries.size() % 2 != 0) entries.push_back(2);
    drain();

    // two writes a cycle into the even group only
    for (int i = 0; i < SUSTAIN; i++) entries.push_back((2 * i) % (RDD_MAP_ENTRIES + 1));
    measure_from = cycle + WARMUP;
    drain();
    measure_from = 0;

    $display("tb_rcm_ready: ready low in %0d of the cycles of %0d even-group pairs", low_cycles,
             SUSTAIN / 2);
    if (low_cycles != 0) begin
      errors++;
      $display("TEST FAILED: the slot ready fell with %0d unreferenced slots in the group",
               RDD_GROUP_SLOTS - 2 * ((RDD_MAP_ENTRIES + 1) / 2));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
