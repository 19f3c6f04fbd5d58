// Reference-count matrix and free-slot supply. A slot is free when its column
// is clear in every checkpoint row, the live row and the allocation row.
// Per-bank find-first encoders fill small prefetch queues, and r2 takes up to
// two slots a cycle from the queue heads of each lane's parity group. New
// slots move from the allocation row to the live row in r3, in the same
// cycle as the slots they replace leave it, and snapshots are copied then too.
module rdd_rcm (
    clk,
    rst_n,
    stg_main_rec_r1,
    ivl_alloc_r2,
    ivl_entry_r2,
    ivl_close_r2,
    ivl_close_ckpt_r2,
    cps_old_valid_r3,
    cps_old_slot_r3,
    ivl_free_valid,
    ivl_free_mask,
    ivl_target_ckpt,
    rbk_restore_live,
    cfg_reserve,
    rcm_slot_r2,
    rcm_slot_ok,
    rcm_short
);

  `include "rdd_defs.vh"

  localparam QUEUE_DEPTH = (RDD_BANK_SLOTS < 8) ? RDD_BANK_SLOTS : 8;
  localparam QCNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam FREE_CNT_W = $clog2(RDD_BANK_SLOTS + 1);
  localparam SUM_W = FREE_CNT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input wire [1:0] ivl_alloc_r2;
  // The group comes from the record parity registered here, and the entry
  // is read only by the bound checker, which compares the two.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] ivl_close_r2;
  input wire [RDD_CKPT_W-1:0] ivl_close_ckpt_r2;
  input wire [1:0] cps_old_valid_r3;
  input wire [2*RDD_SLOT_W-1:0] cps_old_slot_r3;
  input wire ivl_free_valid;
  input wire [RDD_CKPTS-1:0] ivl_free_mask;
  input wire [RDD_CKPT_W-1:0] ivl_target_ckpt;
  input wire rbk_restore_live;
  input wire [7:0] cfg_reserve;
  output wire [2*RDD_SLOT_W-1:0] rcm_slot_r2;
  output reg rcm_slot_ok;
  output wire rcm_short;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_rcm_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_rcm_rst_n)
  );

  // Entry parity of a retiring destination, from the entry numbering
  function lane_parity;
    input [1:0] dst_class;
    input index_lsb;
    begin
      case (dst_class)
        RDD_DST_INT: lane_parity = ~index_lsb;
        RDD_DST_FP: lane_parity = index_lsb ^ RDD_FP_BASE[0];
        default: lane_parity = index_lsb ^ RDD_CSR_BASE[0];
      endcase
    end
  endfunction

  function lane_needs_slot;
    input valid;
    input [1:0] dst_class;
    input [4:0] dst_index;
    begin
      lane_needs_slot = valid && (dst_class != RDD_DST_NONE) &&
          !((dst_class == RDD_DST_INT) && (dst_index == 5'd0));
    end
  endfunction

  // Matrix rows
  wire [RDD_CKPTS*RDD_SLOTS-1:0] rdd_rcm_ckpt_rows;
  wire [RDD_SLOTS-1:0] rdd_rcm_live_row;
  wire [RDD_SLOTS-1:0] rdd_rcm_alloc_row;

  // Free supply
  wire [RDD_SLOTS-1:0] rdd_rcm_free_q;
  wire [RDD_BANKS*FREE_CNT_W-1:0] rdd_rcm_bank_free_q;
  wire [RDD_BANKS-1:0] rdd_rcm_push;
  wire [RDD_BANKS*RDD_ROW_W-1:0] rdd_rcm_push_row;
  wire [RDD_BANKS*QCNT_W-1:0] rdd_rcm_queue_cnt;
  // Queue contents are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDD_BANKS*QUEUE_DEPTH*RDD_ROW_W-1:0] rdd_rcm_queue_entries;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RDD_BANKS*RDD_ROW_W-1:0] rdd_rcm_head0;
  wire [RDD_BANKS*RDD_ROW_W-1:0] rdd_rcm_head1;
  wire [RDD_BANKS*2-1:0] rdd_rcm_pop_cnt;
  reg [RDD_BANKS*QCNT_W-1:0] queue_cnt_next;

  // r2 choice
  wire [1:0] rdd_rcm_want_g0_r2;
  wire [1:0] rdd_rcm_want_g1_r2;
  wire [1:0] rdd_rcm_hi_g0_r2;
  wire [1:0] rdd_rcm_hi_g1_r2;
  wire [2*RDD_ROW_W-1:0] rdd_rcm_row_g0_r2;
  wire [2*RDD_ROW_W-1:0] rdd_rcm_row_g1_r2;
  reg [1:0] rdd_rcm_prefer_hi_q;
  wire [SUM_W-1:0] room_lo_g0;
  wire [SUM_W-1:0] room_hi_g0;
  wire [SUM_W-1:0] room_lo_g1;
  wire [SUM_W-1:0] room_hi_g1;

  // Bank write backlog, mirrors the write holding registers of the pool
  reg [RDD_BANKS*2-1:0] rdd_rcm_backlog_q;
  reg [RDD_BANKS*2-1:0] backlog_next;

  // Grant history
  reg rdd_rcm_granted_prev2_q;
  wire [1:0] rdd_rcm_demand_g0_r1;
  wire [1:0] rdd_rcm_demand_g1_r1;
  wire rdd_rcm_ok_g0;
  wire rdd_rcm_ok_g1;

  // Lane parity, the group of each lane's entry
  reg [1:0] rdd_rcm_parity_r2;

  // r3 stage
  reg [1:0] rdd_rcm_new_valid_r3;
  reg [2*RDD_SLOT_W-1:0] rdd_rcm_new_slot_r3;
  reg [1:0] rdd_rcm_close_r3;
  reg [RDD_CKPT_W-1:0] rdd_rcm_close_ckpt_r3;

  wire [RDD_REC_W-1:0] rec0_r1;
  wire [RDD_REC_W-1:0] rec1_r1;
  wire [1:0] need_r1;
  wire [1:0] parity_r1;

  genvar bank_idx;

  rdd_rcm_matrix u_matrix (
      .clk(clk),
      .rst_n(rdd_rcm_rst_n),
      .push_valid(rdd_rcm_push),
      .push_row(rdd_rcm_push_row),
      .new_valid_r3(rdd_rcm_new_valid_r3),
      .new_slot_r3(rdd_rcm_new_slot_r3),
      .old_valid_r3(cps_old_valid_r3),
      .old_slot_r3(cps_old_slot_r3),
      .close_r3(rdd_rcm_close_r3),
      .close_ckpt_r3(rdd_rcm_close_ckpt_r3),
      .free_valid(ivl_free_valid),
      .free_mask(ivl_free_mask),
      .restore_live(rbk_restore_live),
      .target_ckpt(ivl_target_ckpt),
      .ckpt_rows(rdd_rcm_ckpt_rows),
      .live_row(rdd_rcm_live_row),
      .alloc_row(rdd_rcm_alloc_row)
  );

  rdd_rcm_free #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_free (
      .clk(clk),
      .rst_n(rdd_rcm_rst_n),
      .ckpt_rows(rdd_rcm_ckpt_rows),
      .live_row(rdd_rcm_live_row),
      .alloc_row(rdd_rcm_alloc_row),
      .cfg_reserve(cfg_reserve),
      .free_q(rdd_rcm_free_q),
      .bank_free_q(rdd_rcm_bank_free_q),
      .short_q(rcm_short)
  );

  // Per-bank encoders and queues
  generate
    for (bank_idx = 0; bank_idx < RDD_BANKS; bank_idx = bank_idx + 1) begin : g_bank
      rdd_rcm_ffs u_ffs (
          .clk(clk),
          .rst_n(rdd_rcm_rst_n),
          .free_bank(rdd_rcm_free_q[bank_idx*RDD_BANK_SLOTS+:RDD_BANK_SLOTS]),
          .alloc_bank(rdd_rcm_alloc_row[bank_idx*RDD_BANK_SLOTS+:RDD_BANK_SLOTS]),
          .queue_room(rdd_rcm_queue_cnt[bank_idx*QCNT_W+:QCNT_W] < QUEUE_DEPTH[QCNT_W-1:0]),
          .push_valid(rdd_rcm_push[bank_idx]),
          .push_row(rdd_rcm_push_row[bank_idx*RDD_ROW_W+:RDD_ROW_W])
      );

      rdd_rcm_queue #(
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rdd_rcm_rst_n),
          .push(rdd_rcm_push[bank_idx]),
          .push_row(rdd_rcm_push_row[bank_idx*RDD_ROW_W+:RDD_ROW_W]),
          .pop_cnt(rdd_rcm_pop_cnt[bank_idx*2+:2]),
          .head0(rdd_rcm_head0[bank_idx*RDD_ROW_W+:RDD_ROW_W]),
          .head1(rdd_rcm_head1[bank_idx*RDD_ROW_W+:RDD_ROW_W]),
          .count(rdd_rcm_queue_cnt[bank_idx*QCNT_W+:QCNT_W]),
          .entries(rdd_rcm_queue_entries[bank_idx*QUEUE_DEPTH*RDD_ROW_W+:QUEUE_DEPTH*RDD_ROW_W])
      );
    end
  endgenerate

  // Slot choice in r2
  assign rdd_rcm_want_g0_r2 = ivl_alloc_r2 & ~rdd_rcm_parity_r2;
  assign rdd_rcm_want_g1_r2 = ivl_alloc_r2 & rdd_rcm_parity_r2;

  rdd_rcm_pick #(
      .CNT_W(QCNT_W)
  ) u_pick_g0 (
      .want(rdd_rcm_want_g0_r2),
      .count_lo(rdd_rcm_queue_cnt[0*QCNT_W+:QCNT_W]),
      .count_hi(rdd_rcm_queue_cnt[1*QCNT_W+:QCNT_W]),
      .head0_lo(rdd_rcm_head0[0*RDD_ROW_W+:RDD_ROW_W]),
      .head1_lo(rdd_rcm_head1[0*RDD_ROW_W+:RDD_ROW_W]),
      .head0_hi(rdd_rcm_head0[1*RDD_ROW_W+:RDD_ROW_W]),
      .head1_hi(rdd_rcm_head1[1*RDD_ROW_W+:RDD_ROW_W]),
      .prefer_hi(rdd_rcm_prefer_hi_q[0]),
      .lane_hi(rdd_rcm_hi_g0_r2),
      .lane_row(rdd_rcm_row_g0_r2),
      .pop_lo(rdd_rcm_pop_cnt[0*2+:2]),
      .pop_hi(rdd_rcm_pop_cnt[1*2+:2])
  );

  rdd_rcm_pick #(
      .CNT_W(QCNT_W)
  ) u_pick_g1 (
      .want(rdd_rcm_want_g1_r2),
      .count_lo(rdd_rcm_queue_cnt[2*QCNT_W+:QCNT_W]),
      .count_hi(rdd_rcm_queue_cnt[3*QCNT_W+:QCNT_W]),
      .head0_lo(rdd_rcm_head0[2*RDD_ROW_W+:RDD_ROW_W]),
      .head1_lo(rdd_rcm_head1[2*RDD_ROW_W+:RDD_ROW_W]),
      .head0_hi(rdd_rcm_head0[3*RDD_ROW_W+:RDD_ROW_W]),
      .head1_hi(rdd_rcm_head1[3*RDD_ROW_W+:RDD_ROW_W]),
      .prefer_hi(rdd_rcm_prefer_hi_q[1]),
      .lane_hi(rdd_rcm_hi_g1_r2),
      .lane_row(rdd_rcm_row_g1_r2),
      .pop_lo(rdd_rcm_pop_cnt[2*2+:2]),
      .pop_hi(rdd_rcm_pop_cnt[3*2+:2])
  );

  assign rcm_slot_r2[0+:RDD_SLOT_W] = rdd_rcm_parity_r2[0] ?
      {1'b1, rdd_rcm_hi_g1_r2[0], rdd_rcm_row_g1_r2[0+:RDD_ROW_W]} :
      {1'b0, rdd_rcm_hi_g0_r2[0], rdd_rcm_row_g0_r2[0+:RDD_ROW_W]};
  assign rcm_slot_r2[RDD_SLOT_W+:RDD_SLOT_W] = rdd_rcm_parity_r2[1] ?
      {1'b1, rdd_rcm_hi_g1_r2[1], rdd_rcm_row_g1_r2[RDD_ROW_W+:RDD_ROW_W]} :
      {1'b0, rdd_rcm_hi_g0_r2[1], rdd_rcm_row_g0_r2[RDD_ROW_W+:RDD_ROW_W]};

  // Queue occupancy and bank backlog after this cycle
  always @(*) begin : next_counts
    integer bank;

    for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
      queue_cnt_next[bank*QCNT_W+:QCNT_W] = rdd_rcm_queue_cnt[bank*QCNT_W+:QCNT_W] -
          {{(QCNT_W - 2) {1'b0}}, rdd_rcm_pop_cnt[bank*2+:2]} +
          {{(QCNT_W - 1) {1'b0}}, rdd_rcm_push[bank]};
      if ((rdd_rcm_backlog_q[bank*2+:2] + rdd_rcm_pop_cnt[bank*2+:2]) == 2'd0) begin
        backlog_next[bank*2+:2] = 2'd0;
      end else begin
        backlog_next[bank*2+:2] = rdd_rcm_backlog_q[bank*2+:2] + rdd_rcm_pop_cnt[bank*2+:2] - 2'd1;
      end
    end
  end

  // Worst-case demand of the r1 records
  assign rec0_r1 = stg_main_rec_r1[0+:RDD_REC_W];
  assign rec1_r1 = stg_main_rec_r1[RDD_REC_W+:RDD_REC_W];
  assign need_r1[0] = lane_needs_slot(
      rec0_r1[RDD_REC_VALID_BIT], rec0_r1[RDD_REC_DCLS_LSB+:2], rec0_r1[RDD_REC_DIDX_LSB+:5]
  );
  assign need_r1[1] = lane_needs_slot(
      rec1_r1[RDD_REC_VALID_BIT], rec1_r1[RDD_REC_DCLS_LSB+:2], rec1_r1[RDD_REC_DIDX_LSB+:5]
  );
  assign parity_r1[0] = lane_parity(rec0_r1[RDD_REC_DCLS_LSB+:2], rec0_r1[RDD_REC_DIDX_LSB]);
  assign parity_r1[1] = lane_parity(rec1_r1[RDD_REC_DCLS_LSB+:2], rec1_r1[RDD_REC_DIDX_LSB]);
  assign rdd_rcm_demand_g0_r1 = {1'b0, need_r1[0] && !parity_r1[0]} +
      {1'b0, need_r1[1] && !parity_r1[1]};
  assign rdd_rcm_demand_g1_r1 = {1'b0, need_r1[0] && parity_r1[0]} +
      {1'b0, need_r1[1] && parity_r1[1]};

  rdd_rcm_grant #(
      .CNT_W(QCNT_W)
  ) u_grant_g0 (
      .count_lo(queue_cnt_next[0*QCNT_W+:QCNT_W]),
      .count_hi(queue_cnt_next[1*QCNT_W+:QCNT_W]),
      .backlog_lo(backlog_next[0*2+:2]),
      .backlog_hi(backlog_next[1*2+:2]),
      .demand_r1(rdd_rcm_demand_g0_r1),
      .granted_prev(rcm_slot_ok),
      .granted_prev2(rdd_rcm_granted_prev2_q),
      .ok(rdd_rcm_ok_g0)
  );

  rdd_rcm_grant #(
      .CNT_W(QCNT_W)
  ) u_grant_g1 (
      .count_lo(queue_cnt_next[2*QCNT_W+:QCNT_W]),
      .count_hi(queue_cnt_next[3*QCNT_W+:QCNT_W]),
      .backlog_lo(backlog_next[2*2+:2]),
      .backlog_hi(backlog_next[3*2+:2]),
      .demand_r1(rdd_rcm_demand_g1_r1),
      .granted_prev(rcm_slot_ok),
      .granted_prev2(rdd_rcm_granted_prev2_q),
      .ok(rdd_rcm_ok_g1)
  );

  // Unreferenced slots per bank, free columns plus queued rows
  assign room_lo_g0 = {1'b0, rdd_rcm_bank_free_q[0*FREE_CNT_W+:FREE_CNT_W]} +
      {{(SUM_W - QCNT_W) {1'b0}}, rdd_rcm_queue_cnt[0*QCNT_W+:QCNT_W]};
  assign room_hi_g0 = {1'b0, rdd_rcm_bank_free_q[1*FREE_CNT_W+:FREE_CNT_W]} +
      {{(SUM_W - QCNT_W) {1'b0}}, rdd_rcm_queue_cnt[1*QCNT_W+:QCNT_W]};
  assign room_lo_g1 = {1'b0, rdd_rcm_bank_free_q[2*FREE_CNT_W+:FREE_CNT_W]} +
      {{(SUM_W - QCNT_W) {1'b0}}, rdd_rcm_queue_cnt[2*QCNT_W+:QCNT_W]};
  assign room_hi_g1 = {1'b0, rdd_rcm_bank_free_q[3*FREE_CNT_W+:FREE_CNT_W]} +
      {{(SUM_W - QCNT_W) {1'b0}}, rdd_rcm_queue_cnt[3*QCNT_W+:QCNT_W]};

  // Registered state
  always @(posedge clk or negedge rdd_rcm_rst_n) begin
    if (!rdd_rcm_rst_n) begin
      rcm_slot_ok <= 1'b0;
      rdd_rcm_granted_prev2_q <= 1'b0;
      rdd_rcm_backlog_q <= {(RDD_BANKS * 2) {1'b0}};
      rdd_rcm_prefer_hi_q <= 2'b00;
      rdd_rcm_parity_r2 <= 2'b00;
      rdd_rcm_new_valid_r3 <= 2'b00;
      rdd_rcm_new_slot_r3 <= {(2 * RDD_SLOT_W) {1'b0}};
      rdd_rcm_close_r3 <= RDD_CLOSE_NONE;
      rdd_rcm_close_ckpt_r3 <= {RDD_CKPT_W{1'b0}};
    end else begin
      rcm_slot_ok <= rdd_rcm_ok_g0 && rdd_rcm_ok_g1;
      rdd_rcm_granted_prev2_q <= rcm_slot_ok;
      rdd_rcm_backlog_q <= backlog_next;
      rdd_rcm_prefer_hi_q[0] <= room_hi_g0 > room_lo_g0;
      rdd_rcm_prefer_hi_q[1] <= room_hi_g1 > room_lo_g1;
      rdd_rcm_parity_r2 <= parity_r1;
      rdd_rcm_new_valid_r3 <= ivl_alloc_r2;
      rdd_rcm_new_slot_r3 <= rcm_slot_r2;
      rdd_rcm_close_r3 <= ivl_close_r2;
      rdd_rcm_close_ckpt_r3 <= ivl_close_ckpt_r2;
    end
  end

endmodule
