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

  localparam CNT_W = $clog2(RDD_BANK_SLOTS + 1);
  localparam GROUP_CNT_W = CNT_W + 1;
  localparam CMP_W = (GROUP_CNT_W > 8) ? GROUP_CNT_W : 8;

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
  reg [RDD_BANKS*CNT_W-1:0] bank_free_d;
  wire [CMP_W-1:0] group0_free;
  wire [CMP_W-1:0] group1_free;
  wire [CMP_W-1:0] reserve;

  // Column OR
  always @(*) begin : column_or
    integer ckpt;

    used = live_row | alloc_row;
    for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
      used = used | ckpt_rows[ckpt*RDD_SLOTS+:RDD_SLOTS];
    end
  end

  // Bank counts
  always @(*) begin : bank_counts
    integer bank;

    for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
      bank_free_d[bank*CNT_W+:CNT_W] = count_ones(free_q[bank*RDD_BANK_SLOTS+:RDD_BANK_SLOTS]);
    end
  end

  // Group counts against the reserve
  assign group0_free = {{(CMP_W - CNT_W) {1'b0}}, bank_free_q[0*CNT_W+:CNT_W]} +
      {{(CMP_W - CNT_W) {1'b0}}, bank_free_q[1*CNT_W+:CNT_W]};
  assign group1_free = {{(CMP_W - CNT_W) {1'b0}}, bank_free_q[2*CNT_W+:CNT_W]} +
      {{(CMP_W - CNT_W) {1'b0}}, bank_free_q[3*CNT_W+:CNT_W]};
  assign reserve = {{(CMP_W - 8) {1'b0}}, cfg_reserve};

  // The reset values describe the empty matrix, so the pipeline is
  // consistent from the first cycle.
  always @(posedge clk or negedge rst_n) begin : pipe_regs
    integer bank;

    if (!rst_n) begin
      free_q <= {RDD_SLOTS{1'b1}};
      for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
        bank_free_q[bank*CNT_W+:CNT_W] <= RDD_BANK_SLOTS[CNT_W-1:0];
      end
      short_q <= 1'b0;
    end else begin
      free_q <= ~used;
      bank_free_q <= bank_free_d;
      short_q <= (group0_free < reserve) || (group1_free < reserve);
    end
  end

endmodule
