// Invalidation queues toward the cores. In lockstep every invalidation goes
// to the main core's queue, and the checker sees it through the delay line.
// In split mode the core mask names the queues that take it. While a switch
// runs every invalidation is accepted and dropped, and both queues are kept
// empty.
module rdd_stg_inv (
    clk,
    rst_n,
    run,
    split,
    inv_drop,
    fab_inv_valid,
    fab_inv_ready,
    fab_inv_addr,
    fab_inv_core,
    inv_pop,
    inv_head,
    inv_empty,
    chk_inv_pop,
    chk_inv_head,
    chk_inv_empty
);

  `include "rdd_defs.vh"

  localparam INV_DEPTH = 4;
  localparam CNT_W = $clog2(INV_DEPTH + 1);
  localparam SPLIT_BUILD = (RDD_CORES == 2);

  // Bits of the core mask
  localparam MASK_MAIN = 0;
  localparam MASK_CHK = 1;

  input wire clk;
  input wire rst_n;
  input wire run;
  input wire split;
  input wire inv_drop;
  input wire fab_inv_valid;
  output wire fab_inv_ready;
  input wire [RDD_LINE_W-1:0] fab_inv_addr;
  input wire [1:0] fab_inv_core;
  input wire inv_pop;
  output wire [RDD_LINE_W-1:0] inv_head;
  output wire inv_empty;
  input wire chk_inv_pop;
  output wire [RDD_LINE_W-1:0] chk_inv_head;
  output wire chk_inv_empty;

  wire split_on = SPLIT_BUILD & split;
  wire dropping = SPLIT_BUILD & inv_drop;

  // Destination and handshake
  // The ready follows the mask in the same cycle in split mode, so an
  // invalidation for one core never waits on the other core's queue.
  reg  main_room_q;
  reg  chk_room_q;

  wire to_main = !split_on | fab_inv_core[MASK_MAIN];
  wire to_chk = split_on & fab_inv_core[MASK_CHK];
  wire named_room = (!to_main | main_room_q) & (!to_chk | chk_room_q);

  assign fab_inv_ready = run & (dropping | named_room);

  wire take = fab_inv_valid & fab_inv_ready & !dropping;
  wire main_push = take & to_main;
  wire chk_push = take & to_chk;

  // Queues
  // Full flags are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire main_full;
  wire chk_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CNT_W-1:0] main_count;
  wire [CNT_W-1:0] chk_count;

  rdd_fifo #(
      .WIDTH(RDD_LINE_W),
      .DEPTH(INV_DEPTH)
  ) u_main_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(dropping),
      .push(main_push),
      .push_data(fab_inv_addr),
      .pop(inv_pop),
      .pop_data(inv_head),
      .empty(inv_empty),
      .full(main_full),
      .count(main_count)
  );

  rdd_fifo #(
      .WIDTH(RDD_LINE_W),
      .DEPTH(INV_DEPTH)
  ) u_chk_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(dropping),
      .push(chk_push),
      .push_data(fab_inv_addr),
      .pop(chk_inv_pop),
      .pop_data(chk_inv_head),
      .empty(chk_inv_empty),
      .full(chk_full),
      .count(chk_count)
  );

  // Space for one more in the next cycle, a pop not counted
  wire [CNT_W:0] main_fill = {1'b0, main_count} + {{CNT_W{1'b0}}, main_push};
  wire [CNT_W:0] chk_fill = {1'b0, chk_count} + {{CNT_W{1'b0}}, chk_push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_room_q <= 1'b0;
      chk_room_q  <= 1'b0;
    end else begin
      main_room_q <= (main_fill < INV_DEPTH);
      chk_room_q  <= (chk_fill < INV_DEPTH);
    end
  end

endmodule
