// Bound assertions for rdd_rcm
module rdd_rcm_chk (
    clk,
    rst_n,
    ivl_alloc_r2,
    ivl_entry_r2,
    rcm_slot_r2,
    ckpt_rows,
    live_row,
    alloc_row,
    push,
    push_row,
    pop_cnt,
    queue_cnt,
    queue_entries,
    backlog,
    free_q
);

  `include "rdd_defs.vh"

  parameter QUEUE_DEPTH = 8;
  parameter QCNT_W = 4;

  input logic clk;
  input logic rst_n;
  input logic [1:0] ivl_alloc_r2;
  input logic [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  input logic [2*RDD_SLOT_W-1:0] rcm_slot_r2;
  input logic [RDD_CKPTS*RDD_SLOTS-1:0] ckpt_rows;
  input logic [RDD_SLOTS-1:0] live_row;
  input logic [RDD_SLOTS-1:0] alloc_row;
  input logic [RDD_BANKS-1:0] push;
  input logic [RDD_BANKS*RDD_ROW_W-1:0] push_row;
  input logic [RDD_BANKS*2-1:0] pop_cnt;
  input logic [RDD_BANKS*QCNT_W-1:0] queue_cnt;
  input logic [RDD_BANKS*QUEUE_DEPTH*RDD_ROW_W-1:0] queue_entries;
  input logic [RDD_BANKS*2-1:0] backlog;
  input logic [RDD_SLOTS-1:0] free_q;

  function automatic int slot_index(input logic [RDD_SLOT_W-1:0] slot);
    return int'(slot[RDD_SLOT_W-1:RDD_ROW_W]) * RDD_BANK_SLOTS + int'(slot[RDD_ROW_W-1:0]);
  endfunction

  function automatic logic referenced(input int idx);
    logic hit;
    hit = live_row[idx];
    for (int ckpt = 0; ckpt < RDD_CKPTS; ckpt++) begin
      hit |= ckpt_rows[ckpt*RDD_SLOTS+idx];
    end
    return hit;
  endfunction

  function automatic logic lane_slot_ok(input int lane);
    logic [ RDD_SLOT_W-1:0] slot;
    logic [RDD_ENTRY_W-1:0] entry;
    slot  = rcm_slot_r2[lane*RDD_SLOT_W+:RDD_SLOT_W];
    entry = ivl_entry_r2[lane*RDD_ENTRY_W+:RDD_ENTRY_W];
    return (slot[RDD_ROW_W-1:0] < RDD_BANK_SLOTS) && (slot[RDD_SLOT_W-1] == entry[0]) &&
        !referenced(
        slot_index(slot)
    ) && alloc_row[slot_index(
        slot
    )];
  endfunction

  function automatic logic queue_consistent(input int bank);
    int count;
    logic [RDD_ROW_W-1:0] row_a;
    logic [RDD_ROW_W-1:0] row_b;
    count = int'(queue_cnt[bank*QCNT_W+:QCNT_W]);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i < count) begin
        row_a = queue_entries[(bank*QUEUE_DEPTH+i)*RDD_ROW_W+:RDD_ROW_W];
        if (!alloc_row[bank*RDD_BANK_SLOTS+int'(row_a)] || referenced(
                bank * RDD_BANK_SLOTS + int'(row_a)
            )) begin
          return 1'b0;
        end
        for (int j = i + 1; j < QUEUE_DEPTH; j++) begin
          if (j < count) begin
            row_b = queue_entries[(bank*QUEUE_DEPTH+j)*RDD_ROW_W+:RDD_ROW_W];
            if (row_a == row_b) begin
              return 1'b0;
            end
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // Hand-out
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n) ivl_alloc_r2[lane] |-> lane_slot_ok(lane))
    else
      $error(
          "rdd_rcm_chk: lane %0d slot %0h is referenced or not allocated",
          lane,
          rcm_slot_r2[lane*RDD_SLOT_W+:RDD_SLOT_W]
      );
  end

  a_two_slots_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ivl_alloc_r2 == 2'b11) |-> (rcm_slot_r2[0+:RDD_SLOT_W] != rcm_slot_r2[RDD_SLOT_W+:RDD_SLOT_W]))
  else $error("rdd_rcm_chk: both lanes got slot %0h", rcm_slot_r2[0+:RDD_SLOT_W]);

  // Queues and encoders
  for (genvar bank = 0; bank < RDD_BANKS; bank++) begin : g_bank
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_cnt[bank*2+:2] <= queue_cnt[bank*QCNT_W+:QCNT_W])
    else $error("rdd_rcm_chk: bank %0d queue underflow", bank);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_cnt[bank*QCNT_W+:QCNT_W] <= QUEUE_DEPTH)
    else $error("rdd_rcm_chk: bank %0d queue overflow", bank);

    a_queue_unique :
    assert property (@(posedge clk) disable iff (!rst_n) queue_consistent(bank))
    else $error("rdd_rcm_chk: bank %0d queue holds a duplicate or referenced row", bank);

    a_push_free :
    assert property (@(posedge clk) disable iff (!rst_n) push[bank] |-> !referenced(
        bank * RDD_BANK_SLOTS + int'(push_row[bank*RDD_ROW_W+:RDD_ROW_W])
    ) && !alloc_row[bank*RDD_BANK_SLOTS+int'(push_row[bank*RDD_ROW_W+:RDD_ROW_W])])
    else
      $error(
          "rdd_rcm_chk: bank %0d pushed row %0d which is not free",
          bank,
          push_row[bank*RDD_ROW_W+:RDD_ROW_W]
      );

    a_backlog :
    assert property (@(posedge clk) disable iff (!rst_n)
        ({1'b0, backlog[bank*2+:2]} + {1'b0, pop_cnt[bank*2+:2]}) <= 3'd2)
    else $error("rdd_rcm_chk: bank %0d takes more writes than its holding register", bank);
  end

  // A slot is never both queued or in flight and referenced by a map
  a_alloc_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_row & (live_row | ckpt_or())) == '0)
  else $error("rdd_rcm_chk: allocation row overlaps a map row");

  // The free vector is the complement of the column OR one cycle earlier, from the first
  // cycle after reset on
  a_free_vector :
  assert property (@(posedge clk) disable iff (!rst_n) free_q == ~$past(
      live_row | ckpt_or() | alloc_row
  ))
  else $error("rdd_rcm_chk: free vector differs from the column OR of the rows");

  function automatic logic [RDD_SLOTS-1:0] ckpt_or();
    logic [RDD_SLOTS-1:0] acc;
    acc = '0;
    for (int ckpt = 0; ckpt < RDD_CKPTS; ckpt++) begin
      acc |= ckpt_rows[ckpt*RDD_SLOTS+:RDD_SLOTS];
    end
    return acc;
  endfunction

endmodule

bind rdd_rcm rdd_rcm_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QCNT_W(QCNT_W)
) u_rdd_rcm_chk (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_rcm_rst_n),
    .ivl_alloc_r2(ivl_alloc_r2),
    .ivl_entry_r2(ivl_entry_r2),
    .rcm_slot_r2(rcm_slot_r2),
    .ckpt_rows(rdd_rcm_ckpt_rows),
    .live_row(rdd_rcm_live_row),
    .alloc_row(rdd_rcm_alloc_row),
    .push(rdd_rcm_push),
    .push_row(rdd_rcm_push_row),
    .pop_cnt(rdd_rcm_pop_cnt),
    .queue_cnt(rdd_rcm_queue_cnt),
    .queue_entries(rdd_rcm_queue_entries),
    .backlog(rdd_rcm_backlog_q),
    .free_q(rdd_rcm_free_q)
);
