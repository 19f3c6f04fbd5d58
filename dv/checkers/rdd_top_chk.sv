// Invariants that span units
module rdd_top_chk (
    clk,
    rst_n,
    rpl_wait_start
);
  input wire clk;
  input wire rst_n;
  input wire rpl_wait_start;

  // rdd_stg waits one cycle for a log answer and then sends the request to the
  // fabric, so it must never ask about an entry whose response is still out.
  // It cannot, because a new special request starts only after the previous
  // one's response is logged.
  a_no_ask_while_logging :
  assert property (@(posedge clk) disable iff (!rst_n) !rpl_wait_start);

endmodule

bind rdd_top rdd_top_chk u_rdd_top_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .rpl_wait_start(u_rpl.rdd_rpl_wait_start)
);
