// Slot ownership and leak properties of rdd_rcm against the maps its inputs describe
module rdd_rcm_props (
    clk,
    rst_n,
    ivl_alloc_r2,
    ivl_entry_r2,
    ivl_close_r2,
    ivl_close_ckpt_r2,
    ivl_free_valid,
    ivl_free_mask,
    ivl_target_ckpt,
    rbk_restore_live,
    rcm_slot_r2,
    ckpt_rows,
    live_row,
    alloc_row,
    free_vec,
    push,
    push_row,
    queue_cnt,
    queue_entries,
    new_valid_r3,
    new_slot_r3,
    close_r3,
    close_ckpt_r3,
    old_valid_r3,
    old_slot_r3,
    cand_valid,
    cand_row
);

  `include "rdd_defs.vh"

  parameter QUEUE_DEPTH = 8;
  parameter QCNT_W = 4;

  localparam LIMBO_MAX = 6;

  input logic clk;
  input logic rst_n;
  input logic [1:0] ivl_alloc_r2;
  input logic [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  input logic [1:0] ivl_close_r2;
  input logic [RDD_CKPT_W-1:0] ivl_close_ckpt_r2;
  input logic ivl_free_valid;
  input logic [RDD_CKPTS-1:0] ivl_free_mask;
  input logic [RDD_CKPT_W-1:0] ivl_target_ckpt;
  input logic rbk_restore_live;
  input logic [2*RDD_SLOT_W-1:0] rcm_slot_r2;
  input logic [RDD_CKPTS*RDD_SLOTS-1:0] ckpt_rows;
  input logic [RDD_SLOTS-1:0] live_row;
  input logic [RDD_SLOTS-1:0] alloc_row;
  input logic [RDD_SLOTS-1:0] free_vec;
  input logic [RDD_BANKS-1:0] push;
  input logic [RDD_BANKS*RDD_ROW_W-1:0] push_row;
  input logic [RDD_BANKS*QCNT_W-1:0] queue_cnt;
  input logic [RDD_BANKS*QUEUE_DEPTH*RDD_ROW_W-1:0] queue_entries;
  input logic [1:0] new_valid_r3;
  input logic [2*RDD_SLOT_W-1:0] new_slot_r3;
  input logic [1:0] close_r3;
  input logic [RDD_CKPT_W-1:0] close_ckpt_r3;
  input logic [1:0] old_valid_r3;
  input logic [2*RDD_SLOT_W-1:0] old_slot_r3;
  input logic [RDD_BANKS-1:0] cand_valid;
  input logic [RDD_BANKS*RDD_ROW_W-1:0] cand_row;

  // Shadow maps
  logic [RDD_SLOT_W-1:0] live_slot[RDD_MAP_ENTRIES];
  logic [RDD_MAP_ENTRIES-1:0] live_written;
  logic [RDD_SLOT_W-1:0] ckpt_slot[RDD_CKPTS][RDD_MAP_ENTRIES];
  logic [RDD_MAP_ENTRIES-1:0] ckpt_written[RDD_CKPTS];
  logic [RDD_CKPTS-1:0] ckpt_alive;

  logic [RDD_SLOT_W-1:0] after0_slot[RDD_MAP_ENTRIES];
  logic [RDD_SLOT_W-1:0] after1_slot[RDD_MAP_ENTRIES];
  logic [RDD_MAP_ENTRIES-1:0] after0_written;
  logic [RDD_MAP_ENTRIES-1:0] after1_written;
  logic [RDD_SLOTS-1:0] referenced;
  logic [RDD_SLOTS-1:0] queued;
  logic [RDD_SLOTS-1:0] column;
  logic [RDD_SLOTS-1:0] mapped_rows;
  logic [RDD_SLOTS-1:0] live_refs;
  logic [RDD_SLOTS-1:0] ckpt_refs[RDD_CKPTS];
  logic [RDD_SLOTS-1:0] in_queue;
  logic [RDD_SLOTS-1:0] cand_bits;
  logic [RDD_SLOTS-1:0] new_bits;
  logic [RDD_SLOTS-1:0] live_after0;
  logic [RDD_SLOTS-1:0] live_after1;
  logic [RDD_SLOTS-1:0] snap_row;
  logic [RDD_CKPTS-1:0] rows_ok;
  logic live_distinct;
  logic [RDD_CKPTS-1:0] ckpt_distinct;
  int queue_total;
  logic [1:0] exp_old_valid;
  logic [2*RDD_SLOT_W-1:0] exp_old_slot;
  int limbo_cnt[RDD_SLOTS];
  int stuck_cnt[RDD_SLOTS];

  function automatic int slot_index(input logic [RDD_SLOT_W-1:0] slot);
    return int'(slot[RDD_SLOT_W-1:RDD_ROW_W]) * RDD_BANK_SLOTS + int'(slot[RDD_ROW_W-1:0]);
  endfunction

  function automatic logic [RDD_SLOTS-1:0] slot_bit(input logic valid,
                                                   input logic [RDD_SLOT_W-1:0] slot);
    slot_bit = '0;
    if (valid) slot_bit[slot_index(slot)] = 1'b1;
  endfunction

  wire [RDD_SLOT_W-1:0] slot0 = rcm_slot_r2[0+:RDD_SLOT_W];
  wire [RDD_SLOT_W-1:0] slot1 = rcm_slot_r2[RDD_SLOT_W+:RDD_SLOT_W];
  wire [RDD_ENTRY_W-1:0] entry0 = ivl_entry_r2[0+:RDD_ENTRY_W];
  wire [RDD_ENTRY_W-1:0] entry1 = ivl_entry_r2[RDD_ENTRY_W+:RDD_ENTRY_W];

  always_comb begin
    after0_written = live_written;
    after0_slot = live_slot;
    if (ivl_alloc_r2[0] && entry0 < RDD_MAP_ENTRIES) begin
      after0_slot[entry0] = slot0;
      after0_written[entry0] = 1'b1;
    end
    after1_written = after0_written;
    after1_slot = after0_slot;
    if (ivl_alloc_r2[1] && entry1 < RDD_MAP_ENTRIES) begin
      after1_slot[entry1] = slot1;
      after1_written[entry1] = 1'b1;
    end

    referenced = '0;
    for (int entry = 0; entry < RDD_MAP_ENTRIES; entry++) begin
      if (live_written[entry]) referenced[slot_index(live_slot[entry])] = 1'b1;
      for (int ckpt = 0; ckpt < RDD_CKPTS; ckpt++) begin
        if (ckpt_alive[ckpt] && ckpt_written[ckpt][entry]) begin
          referenced[slot_index(ckpt_slot[ckpt][entry])] = 1'b1;
        end
      end
    end

    queued = '0;
    for (int bank = 0; bank < RDD_BANKS; bank++) begin
      for (int pos = 0; pos < QUEUE_DEPTH; pos++) begin
        if (pos < int'(queue_cnt[bank*QCNT_W+:QCNT_W])) begin
          queued[bank*RDD_BANK_SLOTS+int'(queue_entries[(bank*QUEUE_DEPTH+pos)*RDD_ROW_W+:RDD_ROW_W])]
              = 1'b1;
        end
      end
      if (push[bank]) queued[bank*RDD_BANK_SLOTS+int'(push_row[bank*RDD_ROW_W+:RDD_ROW_W])] = 1'b1;
    end

    mapped_rows = live_row;
    for (int ckpt = 0; ckpt < RDD_CKPTS; ckpt++) begin
      mapped_rows |= ckpt_rows[ckpt*RDD_SLOTS+:RDD_SLOTS];
    end
    column = mapped_rows | alloc_row;

    // Slots each map references, and whether any slot appears twice
    live_refs = '0;
    for (int ckpt = 0; ckpt < RDD_CKPTS; ckpt++) ckpt_refs[ckpt] = '0;
    for (int entry = 0; entry < RDD_MAP_ENTRIES; entry++) begin
      if (live_written[entry]) live_refs[slot_index(live_slot[entry])] = 1'b1;
      for (int ckpt = 0; ckpt < RDD_CKPTS; ckpt++) begin
        if (ckpt_written[ckpt][entry]) ckpt_refs[ckpt][slot_index(ckpt_slot[ckpt][entry])] = 1'b1;
      end
    end
    live_distinct = $countones(live_refs) == $countones(live_written);
    for (int ckpt = 0; ckpt < RDD_CKPTS; ckpt++) begin
      ckpt_distinct[ckpt] = $countones(ckpt_refs[ckpt]) == $countones(ckpt_written[ckpt]);
    end

    // Live row with the r3 updates applied, and the snapshot it gives
    new_bits = slot_bit(new_valid_r3[0], new_slot_r3[0+:RDD_SLOT_W]) |
        slot_bit(new_valid_r3[1], new_slot_r3[RDD_SLOT_W+:RDD_SLOT_W]);
    live_after0 = (live_row | slot_bit(new_valid_r3[0], new_slot_r3[0+:RDD_SLOT_W])) &
        ~slot_bit(old_valid_r3[0], old_slot_r3[0+:RDD_SLOT_W]);
    live_after1 = (live_after0 | slot_bit(new_valid_r3[1], new_slot_r3[RDD_SLOT_W+:RDD_SLOT_W])) &
        ~slot_bit(old_valid_r3[1], old_slot_r3[RDD_SLOT_W+:RDD_SLOT_W]);
    case (close_r3)
      RDD_CLOSE_L0: snap_row = live_after0;
      RDD_CLOSE_L1: snap_row = live_after1;
      default: snap_row = live_row;
    endcase

    // Checkpoint rows: empty while a snapshot is on its way, else the live map's own
    for (int ckpt = 0; ckpt < RDD_CKPTS; ckpt++) begin
      if (close_r3 != RDD_CLOSE_NONE && int'(close_ckpt_r3) == ckpt) begin
        rows_ok[ckpt] = ckpt_rows[ckpt*RDD_SLOTS+:RDD_SLOTS] == '0 && snap_row == ckpt_refs[ckpt];
      end else if (ckpt_alive[ckpt]) begin
        rows_ok[ckpt] = ckpt_rows[ckpt*RDD_SLOTS+:RDD_SLOTS] == ckpt_refs[ckpt];
      end else begin
        rows_ok[ckpt] = ckpt_rows[ckpt*RDD_SLOTS+:RDD_SLOTS] == '0;
      end
    end

    // Queue contents and encoder candidates
    in_queue = '0;
    cand_bits = '0;
    queue_total = 0;
    for (int bank = 0; bank < RDD_BANKS; bank++) begin
      for (int pos = 0; pos < QUEUE_DEPTH; pos++) begin
        if (pos < int'(queue_cnt[bank*QCNT_W+:QCNT_W])) begin
          in_queue[bank*RDD_BANK_SLOTS+
                   int'(queue_entries[(bank*QUEUE_DEPTH+pos)*RDD_ROW_W+:RDD_ROW_W])] = 1'b1;
        end
      end
      queue_total += int'(queue_cnt[bank*QCNT_W+:QCNT_W]);
      if (cand_valid[bank]) begin
        cand_bits[bank*RDD_BANK_SLOTS+int'(cand_row[bank*RDD_ROW_W+:RDD_ROW_W])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_written <= '0;
      ckpt_alive <= '0;
      exp_old_valid <= 2'b00;
      for (int ckpt = 0; ckpt < RDD_CKPTS; ckpt++) ckpt_written[ckpt] <= '0;
      for (int slot = 0; slot < RDD_SLOTS; slot++) begin
        limbo_cnt[slot] <= 0;
        stuck_cnt[slot] <= 0;
      end
    end else begin
      exp_old_valid[0] <= ivl_alloc_r2[0] && entry0 < RDD_MAP_ENTRIES && live_written[entry0];
      exp_old_slot[0+:RDD_SLOT_W] <= live_slot[entry0];
      exp_old_valid[1] <= ivl_alloc_r2[1] && entry1 < RDD_MAP_ENTRIES && after0_written[entry1];
      exp_old_slot[RDD_SLOT_W+:RDD_SLOT_W] <= after0_slot[entry1];
      if (rbk_restore_live) begin
        live_written <= ckpt_written[ivl_target_ckpt];
        live_slot <= ckpt_slot[ivl_target_ckpt];
      end else begin
        live_written <= after1_written;
        live_slot <= after1_slot;
      end
      for (int ckpt = 0; ckpt < RDD_CKPTS; ckpt++) begin
        if (ivl_close_r2 != RDD_CLOSE_NONE && int'(ivl_close_ckpt_r2) == ckpt) begin
          ckpt_alive[ckpt] <= 1'b1;
          case (ivl_close_r2)
            RDD_CLOSE_L0: begin
              ckpt_written[ckpt] <= after0_written;
              ckpt_slot[ckpt] <= after0_slot;
            end
            RDD_CLOSE_L1: begin
              ckpt_written[ckpt] <= after1_written;
              ckpt_slot[ckpt] <= after1_slot;
            end
            default: begin
              ckpt_written[ckpt] <= live_written;
              ckpt_slot[ckpt] <= live_slot;
            end
          endcase
        end else if (ivl_free_valid && ivl_free_mask[ckpt]) begin
          ckpt_alive[ckpt] <= 1'b0;
        end
      end
      for (int slot = 0; slot < RDD_SLOTS; slot++) begin
        limbo_cnt[slot] <= (referenced[slot] || queued[slot]) ? 0 : limbo_cnt[slot] + 1;
        stuck_cnt[slot] <= (referenced[slot] || queued[slot] || !column[slot]) ? 0 :
            stuck_cnt[slot] + 1;
      end
    end
  end

  // Hand-out
  a_lane0_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_alloc_r2[0] |-> !referenced[slot_index(slot0)])
  else $error("rdd_rcm_props: lane 0 got slot %0h, which a map still references", slot0);

  a_lane1_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_alloc_r2[1] |-> !referenced[slot_index(slot1)])
  else $error("rdd_rcm_props: lane 1 got slot %0h, which a map still references", slot1);

  a_lanes_differ :
  assert property (@(posedge clk) disable iff (!rst_n) (ivl_alloc_r2 == 2'b11) |-> (slot0 != slot1))
  else $error("rdd_rcm_props: both lanes got slot %0h", slot0);

  // Exclusive ownership: the free supply and the maps never share a slot
  a_free_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n) (referenced & free_vec) == '0)
  else $error("rdd_rcm_props: slots %h are free and referenced", referenced & free_vec);

  a_queued_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n) (referenced & queued) == '0)
  else $error("rdd_rcm_props: slots %h are queued and referenced", referenced & queued);

  a_alloc_row_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_row & mapped_rows) == '0)
  else
    $error("rdd_rcm_props: slots %h are in the allocation row and a map row",
           alloc_row & mapped_rows);

  // Hand-out comes from the prefetch queues
  a_lane0_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_alloc_r2[0] |-> in_queue[slot_index(slot0)])
  else $error("rdd_rcm_props: lane 0 got slot %0h, which no queue holds", slot0);

  a_lane1_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_alloc_r2[1] |-> in_queue[slot_index(slot1)])
  else $error("rdd_rcm_props: lane 1 got slot %0h, which no queue holds", slot1);

  // Matrix and maps agree
  a_old_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      old_valid_r3 == exp_old_valid &&
      (!old_valid_r3[0] || old_slot_r3[0+:RDD_SLOT_W] == exp_old_slot[0+:RDD_SLOT_W]) &&
      (!old_valid_r3[1] ||
       old_slot_r3[RDD_SLOT_W+:RDD_SLOT_W] == exp_old_slot[RDD_SLOT_W+:RDD_SLOT_W]))
  else $error("rdd_rcm_props: replaced slots %h (valid %b) are not the ones the map held",
              old_slot_r3, old_valid_r3);

  a_maps_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) live_distinct && (&ckpt_distinct))
  else $error("rdd_rcm_props: a map holds one slot in two entries");

  a_live_row :
  assert property (@(posedge clk) disable iff (!rst_n) live_after1 == live_refs)
  else $error("rdd_rcm_props: live row %h differs from the live map's slots %h", live_after1,
              live_refs);

  a_ckpt_rows :
  assert property (@(posedge clk) disable iff (!rst_n) &rows_ok)
  else $error("rdd_rcm_props: checkpoint rows %b differ from their maps", rows_ok);

  a_alloc_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_row == (in_queue | new_bits) && (in_queue & new_bits) == '0 &&
      $countones(in_queue) == queue_total &&
      !(new_valid_r3 == 2'b11 && new_slot_r3[0+:RDD_SLOT_W] == new_slot_r3[RDD_SLOT_W+:RDD_SLOT_W]))
  else $error("rdd_rcm_props: allocation row %h is not the queued and r3 slots", alloc_row);

  a_free_unused :
  assert property (@(posedge clk) disable iff (!rst_n) (free_vec & (mapped_rows | new_bits)) == '0)
  else
    $error("rdd_rcm_props: free vector holds slots %h in use", free_vec & (mapped_rows | new_bits));

  a_cand_unused :
  assert property (@(posedge clk) disable iff (!rst_n) (cand_bits & column) == '0)
  else $error("rdd_rcm_props: encoder candidates %h are in use", cand_bits & column);

  // Leaks
  for (genvar slot = 0; slot < RDD_SLOTS; slot++) begin : g_slot
    a_referenced_counted :
    assert property (@(posedge clk) disable iff (!rst_n) referenced[slot] |-> column[slot])
    else $error("rdd_rcm_props: slot %0d is referenced but its column is clear", slot);

    a_no_stuck_column :
    assert property (@(posedge clk) disable iff (!rst_n) stuck_cnt[slot] <= LIMBO_MAX)
    else $error("rdd_rcm_props: slot %0d is unreferenced but its column stays set", slot);

    // A queue that cannot hold a whole bank may leave free slots waiting
    if (QUEUE_DEPTH >= RDD_BANK_SLOTS) begin : g_requeue
      a_requeued :
      assert property (@(posedge clk) disable iff (!rst_n) limbo_cnt[slot] <= LIMBO_MAX)
      else $error("rdd_rcm_props: free slot %0d is not queued again", slot);
    end
  end

endmodule

bind rdd_rcm rdd_rcm_props #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QCNT_W(QCNT_W)
) u_rdd_rcm_props (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_rcm_rst_n),
    .ivl_alloc_r2(ivl_alloc_r2),
    .ivl_entry_r2(ivl_entry_r2),
    .ivl_close_r2(ivl_close_r2),
    .ivl_close_ckpt_r2(ivl_close_ckpt_r2),
    .ivl_free_valid(ivl_free_valid),
    .ivl_free_mask(ivl_free_mask),
    .ivl_target_ckpt(ivl_target_ckpt),
    .rbk_restore_live(rbk_restore_live),
    .rcm_slot_r2(rcm_slot_r2),
    .ckpt_rows(rdd_rcm_ckpt_rows),
    .live_row(rdd_rcm_live_row),
    .alloc_row(rdd_rcm_alloc_row),
    .free_vec(rdd_rcm_free_q),
    .push(rdd_rcm_push),
    .push_row(rdd_rcm_push_row),
    .queue_cnt(rdd_rcm_queue_cnt),
    .queue_entries(rdd_rcm_queue_entries),
    .new_valid_r3(rdd_rcm_new_valid_r3),
    .new_slot_r3(rdd_rcm_new_slot_r3),
    .close_r3(rdd_rcm_close_r3),
    .close_ckpt_r3(rdd_rcm_close_ckpt_r3),
    .old_valid_r3(cps_old_valid_r3),
    .old_slot_r3(cps_old_slot_r3),
    .cand_valid({
      g_bank[3].u_ffs.rdd_rcm_cand_valid_q,
      g_bank[2].u_ffs.rdd_rcm_cand_valid_q,
      g_bank[1].u_ffs.rdd_rcm_cand_valid_q,
      g_bank[0].u_ffs.rdd_rcm_cand_valid_q
    }),
    .cand_row({
      g_bank[3].u_ffs.rdd_rcm_cand_row_q,
      g_bank[2].u_ffs.rdd_rcm_cand_row_q,
      g_bank[1].u_ffs.rdd_rcm_cand_row_q,
      g_bank[0].u_ffs.rdd_rcm_cand_row_q
    })
);
