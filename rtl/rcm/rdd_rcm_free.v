// Free vector, per-bank free counts and the pool-short flag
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

  input wire clk;
  input wire rst_n;
  input wire [RDD_CKPTS*RDD_SLOTS-1:0] ckpt_rows;
  input wire [RDD_SLOTS-1:0] live_row;
  input wire [RDD_SLOTS-1:0] alloc_row;
  input wire [7:0] cfg_reserve;
  output reg [RDD_SLOTS-1:0] free_q;
  output reg [RDD_BANKS*CNT_W-1:0] bank_free_q;
  output reg short_q;

  function [CNT_W-1:0] count_ones;
    input [RDD_BANK_SLOTS-1:0] bits;
    integer idx;
    begin
      count_ones = {CNT_W{1'b0}};
      for (idx = 0; idx < RDD_BANK_SLOTS; idx = idx + 1) begin
        count_ones = count_ones + {{(CNT_W - 1) {1'b0}}, bits[idx]};
      end
    end
  endfunction

  reg [RDD_SLOTS-1:0] used;
  reg [RDD_SLOTS-1:0] unref_q;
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
  end

  // Bank counts
  always @(*) begin : bank_counts
    integer bank;

    for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
      bank_free_d[bank*CNT_W+:CNT_W]  = count_ones(free_q[bank*RDD_BANK_SLOTS+:RDD_BANK_SLOTS]);
      bank_unref_d[bank*CNT_W+:CNT_W] = count_ones(unref_q[bank*RDD_BANK_SLOTS+:RDD_BANK_SLOTS]);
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
      free_q  <= {RDD_SLOTS{1'b1}};
      unref_q <= {RDD_SLOTS{1'b1}};
      for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
        bank_free_q[bank*CNT_W+:CNT_W]  <= RDD_BANK_SLOTS[CNT_W-1:0];
        bank_unref_q[bank*CNT_W+:CNT_W] <= RDD_BANK_SLOTS[CNT_W-1:0];
      end
      short_q <= 1'b0;
    end else begin
      free_q <= ~(used | alloc_row);
      unref_q <= ~used;
      bank_free_q <= bank_free_d;
      bank_unref_q <= bank_unref_d;
      short_q <= (cfg_reserve != 8'd0) && ((group0_unref < reserve) || (group1_unref < reserve));
    end
  end

endmodule
