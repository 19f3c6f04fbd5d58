// Reference-count bit matrix: checkpoint rows, live row and allocation row
module rdd_rcm_matrix (
    clk,
    rst_n,
    push_valid,
    push_row,
    new_valid_r3,
    new_slot_r3,
    old_valid_r3,
    old_slot_r3,
    close_r3,
    close_ckpt_r3,
    free_valid,
    free_mask,
    restore_live,
    target_ckpt,
    ckpt_rows,
    live_row,
    alloc_row
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [RDD_BANKS-1:0] push_valid;
  input wire [RDD_BANKS*RDD_ROW_W-1:0] push_row;
  input wire [1:0] new_valid_r3;
  input wire [2*RDD_SLOT_W-1:0] new_slot_r3;
  input wire [1:0] old_valid_r3;
  input wire [2*RDD_SLOT_W-1:0] old_slot_r3;
  input wire [1:0] close_r3;
  input wire [RDD_CKPT_W-1:0] close_ckpt_r3;
  input wire free_valid;
  input wire [RDD_CKPTS-1:0] free_mask;
  input wire restore_live;
  input wire [RDD_CKPT_W-1:0] target_ckpt;
  output wire [RDD_CKPTS*RDD_SLOTS-1:0] ckpt_rows;
  output wire [RDD_SLOTS-1:0] live_row;
  output wire [RDD_SLOTS-1:0] alloc_row;

  function [RDD_SLOTS-1:0] slot_bit;
    input valid;
    input [RDD_SLOT_W-1:0] slot;
    integer bank;
    integer row;
    begin
      slot_bit = {RDD_SLOTS{1'b0}};
      for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
        for (row = 0; row < RDD_BANK_SLOTS; row = row + 1) begin
          if (valid && (slot[RDD_SLOT_W-1:RDD_ROW_W] == bank[1:0]) &&
              (slot[RDD_ROW_W-1:0] == row[RDD_ROW_W-1:0])) begin
            slot_bit[bank*RDD_BANK_SLOTS+row] = 1'b1;
          end
        end
      end
    end
  endfunction

  reg  [RDD_SLOTS-1:0] rdd_rcm_ckpt_q  [0:RDD_CKPTS-1];
  reg  [RDD_SLOTS-1:0] rdd_rcm_live_q;
  reg  [RDD_SLOTS-1:0] rdd_rcm_alloc_q;

  wire [RDD_SLOTS-1:0] new0_bit;
  wire [RDD_SLOTS-1:0] new1_bit;
  wire [RDD_SLOTS-1:0] old0_bit;
  wire [RDD_SLOTS-1:0] old1_bit;
  wire [RDD_SLOTS-1:0] live_after0;
  wire [RDD_SLOTS-1:0] live_after1;
  reg  [RDD_SLOTS-1:0] snap_row;
  reg  [RDD_SLOTS-1:0] push_bits;
  reg  [RDD_SLOTS-1:0] target_row;

  assign new0_bit = slot_bit(new_valid_r3[0], new_slot_r3[0+:RDD_SLOT_W]);
  assign new1_bit = slot_bit(new_valid_r3[1], new_slot_r3[RDD_SLOT_W+:RDD_SLOT_W]);
  assign old0_bit = slot_bit(old_valid_r3[0], old_slot_r3[0+:RDD_SLOT_W]);
  assign old1_bit = slot_bit(old_valid_r3[1], old_slot_r3[RDD_SLOT_W+:RDD_SLOT_W]);

  // Live row after each lane. Lane 1 may replace the slot lane 0 just took,
  // so lane 0 is applied first and each new slot sets its bit in the same
  // cycle as the replaced slot loses its own.
  assign live_after0 = (rdd_rcm_live_q | new0_bit) & ~old0_bit;
  assign live_after1 = (live_after0 | new1_bit) & ~old1_bit;

  // Snapshot source
  always @(*) begin
    case (close_r3)
      RDD_CLOSE_L0: snap_row = live_after0;
      RDD_CLOSE_L1: snap_row = live_after1;
      default: snap_row = rdd_rcm_live_q;
    endcase
  end

  // Restore source
  always @(*) begin : snapshot_source
    integer ckpt;

    target_row = {RDD_SLOTS{1'b0}};
    for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
      if (target_ckpt == ckpt[RDD_CKPT_W-1:0]) begin
        target_row = rdd_rcm_ckpt_q[ckpt];
      end
    end
  end

  // Queue pushes
  always @(*) begin : queue_pushes
    integer bank;

    push_bits = {RDD_SLOTS{1'b0}};
    for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
      push_bits = push_bits |
          slot_bit(push_valid[bank], {bank[1:0], push_row[bank*RDD_ROW_W+:RDD_ROW_W]});
    end
  end

  // A free in the cycle of a snapshot into the same row wins, because the
  // snapshot belongs to a close one cycle older than the free.
  always @(posedge clk or negedge rst_n) begin : row_regs
    integer ckpt;

    if (!rst_n) begin
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        rdd_rcm_ckpt_q[ckpt] <= {RDD_SLOTS{1'b0}};
      end
      rdd_rcm_live_q  <= {RDD_SLOTS{1'b0}};
      rdd_rcm_alloc_q <= {RDD_SLOTS{1'b0}};
    end else begin
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        if (free_valid && free_mask[ckpt]) begin
          rdd_rcm_ckpt_q[ckpt] <= {RDD_SLOTS{1'b0}};
        end else if ((close_r3 != RDD_CLOSE_NONE) && (close_ckpt_r3 == ckpt[RDD_CKPT_W-1:0])) begin
          rdd_rcm_ckpt_q[ckpt] <= snap_row;
        end
      end

      if (restore_live) begin
        rdd_rcm_live_q <= target_row;
      end else begin
        rdd_rcm_live_q <= live_after1;
      end

      rdd_rcm_alloc_q <= (rdd_rcm_alloc_q & ~new0_bit & ~new1_bit) | push_bits;
    end
  end

  genvar row_idx;
  generate
    for (row_idx = 0; row_idx < RDD_CKPTS; row_idx = row_idx + 1) begin : g_ckpt
      assign ckpt_rows[row_idx*RDD_SLOTS+:RDD_SLOTS] = rdd_rcm_ckpt_q[row_idx];
    end
  endgenerate

  assign live_row  = rdd_rcm_live_q;
  assign alloc_row = rdd_rcm_alloc_q;

endmodule
