// Free vector, per-bank free counts and the pool-short flag. The column OR
// of the rows is registered as the free vector, and in the same cycle every
// run of PART_SLOTS columns is counted, so the bank counts a cycle later only
// add a few partial counts. The short flag compares the group sums one cycle
// after that.
module rdd_rcm_free (
    clk,
    rst_n,
    ckpt_rows,
    live_row,
    alloc_row,
    cfg_reserve,
    free_q,
    bank_free_q,
    short_q
);

  `include "rdd_defs.vh"

  parameter QUEUE_DEPTH = 8;

  localparam CNT_W = $clog2(RDD_BANK_SLOTS + 1);
  localparam GROUP_CNT_W = CNT_W + 1;
  localparam CMP_W = ((GROUP_CNT_W > 8) ? GROUP_CNT_W : 8) + 1;
  localparam [CMP_W-1:0] QUEUE_SLOTS = 2 * QUEUE_DEPTH;

  // Partial counts
  localparam PART_SLOTS = ((RDD_BANK_SLOTS % 16) == 0) ? 16 : RDD_BANK_SLOTS;
  localparam PARTS = RDD_BANK_SLOTS / PART_SLOTS;
  localparam PART_W = $clog2(PART_SLOTS + 1);
  localparam BANK_PARTS_W = PARTS * PART_W;
  localparam [PART_W-1:0] PART_FULL = PART_SLOTS[PART_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [RDD_CKPTS*RDD_SLOTS-1:0] ckpt_rows;
  input wire [RDD_SLOTS-1:0] live_row;
  input wire [RDD_SLOTS-1:0] alloc_row;
  input wire [7:0] cfg_reserve;
  output reg [RDD_SLOTS-1:0] free_q;
  output reg [RDD_BANKS*CNT_W-1:0] bank_free_q;
  output reg short_q;

  function [PART_W-1:0] count_ones;
    input [PART_SLOTS-1:0] bits;
    integer idx;
    begin
      count_ones = {PART_W{1'b0}};
      for (idx = 0; idx < PART_SLOTS; idx = idx + 1) begin
        count_ones = count_ones + {{(PART_W - 1) {1'b0}}, bits[idx]};
      end
    end
  endfunction

  function [CNT_W-1:0] add_parts;
    input [BANK_PARTS_W-1:0] parts;
    reg [CNT_W-1:0] value;
    integer part;
    begin
      add_parts = {CNT_W{1'b0}};
      for (part = 0; part < PARTS; part = part + 1) begin
        value = {CNT_W{1'b0}};
        value[PART_W-1:0] = parts[part*PART_W+:PART_W];
        add_parts = add_parts + value;
      end
    end
  endfunction

  reg [RDD_SLOTS-1:0] used;
  reg [RDD_SLOTS-1:0] free_d;
  reg [RDD_BANKS*BANK_PARTS_W-1:0] free_part_d;
  reg [RDD_BANKS*BANK_PARTS_W-1:0] unref_part_d;
  reg [RDD_BANKS*BANK_PARTS_W-1:0] rdd_rcm_free_part_q;
  reg [RDD_BANKS*BANK_PARTS_W-1:0] rdd_rcm_unref_part_q;
  reg [RDD_BANKS*CNT_W-1:0] bank_free_d;
  reg [RDD_BANKS*CNT_W-1:0] bank_unref_d;
  reg [RDD_BANKS*CNT_W-1:0] bank_unref_q;
  wire [CMP_W-1:0] group0_unref;
  wire [CMP_W-1:0] group1_unref;
  wire [CMP_W-1:0] reserve;

  // Column OR of the map rows
  always @(*) begin : column_or
    integer ckpt;

    used = live_row;
    for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
      used = used | ckpt_rows[ckpt*RDD_SLOTS+:RDD_SLOTS];
    end
    free_d = ~(used | alloc_row);
  end

  // Partial counts
  always @(*) begin : part_counts
    integer part;

    for (part = 0; part < RDD_BANKS * PARTS; part = part + 1) begin
      free_part_d[part*PART_W+:PART_W]  = count_ones(free_d[part*PART_SLOTS+:PART_SLOTS]);
      unref_part_d[part*PART_W+:PART_W] = count_ones(~used[part*PART_SLOTS+:PART_SLOTS]);
    end
  end

  // Bank counts
  always @(*) begin : bank_counts
    integer bank;

    for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
      bank_free_d[bank*CNT_W+:CNT_W] =
          add_parts(rdd_rcm_free_part_q[bank*BANK_PARTS_W+:BANK_PARTS_W]);
      bank_unref_d[bank*CNT_W+:CNT_W] =
          add_parts(rdd_rcm_unref_part_q[bank*BANK_PARTS_W+:BANK_PARTS_W]);
    end
  end

  // The short test counts the slots no map references and takes the prefetch
  // queues as full whatever they hold, so its count follows from the maps alone.
  // A count below zero stands as zero, so a reserve of 0 is never short.
  assign group0_unref = {{(CMP_W - CNT_W) {1'b0}}, bank_unref_q[0*CNT_W+:CNT_W]} +
      {{(CMP_W - CNT_W) {1'b0}}, bank_unref_q[1*CNT_W+:CNT_W]};
  assign group1_unref = {{(CMP_W - CNT_W) {1'b0}}, bank_unref_q[2*CNT_W+:CNT_W]} +
      {{(CMP_W - CNT_W) {1'b0}}, bank_unref_q[3*CNT_W+:CNT_W]};
  assign reserve = {{(CMP_W - 8) {1'b0}}, cfg_reserve} + QUEUE_SLOTS;

  // The reset values describe the empty matrix, so the pipeline is
  // consistent from the first cycle.
  always @(posedge clk or negedge rst_n) begin : pipe_regs
    integer bank;

    if (!rst_n) begin
      free_q <= {RDD_SLOTS{1'b1}};
      rdd_rcm_free_part_q <= {(RDD_BANKS * PARTS) {PART_FULL}};
      rdd_rcm_unref_part_q <= {(RDD_BANKS * PARTS) {PART_FULL}};
      for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
        bank_free_q[bank*CNT_W+:CNT_W]  <= RDD_BANK_SLOTS[CNT_W-1:0];
        bank_unref_q[bank*CNT_W+:CNT_W] <= RDD_BANK_SLOTS[CNT_W-1:0];
      end
      short_q <= 1'b0;
    end else begin
      free_q <= free_d;
      rdd_rcm_free_part_q <= free_part_d;
      rdd_rcm_unref_part_q <= unref_part_d;
      bank_free_q <= bank_free_d;
      bank_unref_q <= bank_unref_d;
      short_q <= (cfg_reserve != 8'd0) && ((group0_unref < reserve) || (group1_unref < reserve));
    end
  end

endmodule
