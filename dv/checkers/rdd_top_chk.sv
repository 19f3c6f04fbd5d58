// Invariants that span units
module rdd_top_chk (
    clk,
    rst_n,
    rpl_wait_start,
    main_ret_valid,
    main_ret_ready,
    main_ret_store,
    main_ret_flags,
    main_st_drained,
    chk_st_drained
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire rpl_wait_start;
  input wire [1:0] main_ret_valid;
  input wire main_ret_ready;
  input wire [1:0] main_ret_store;
  input wire [2*RDD_FLAGS_W-1:0] main_ret_flags;
  input wire main_st_drained;
  input wire chk_st_drained;

  // rdd_stg waits one cycle for a log answer and then sends the request to the
  // fabric, so it must never ask about an entry whose response is still out.
  // It cannot, because a new special request starts only after the previous
  // one's response is logged.
  a_no_ask_while_logging :
  assert property (@(posedge clk) disable iff (!rst_n) !rpl_wait_start);

  // Drain latency of a buffered store
  wire [1:0] lane_special = {
    main_ret_flags[RDD_FLAGS_W+RDD_FLAG_ATOMIC] | main_ret_flags[RDD_FLAGS_W+RDD_FLAG_EXCL],
    main_ret_flags[RDD_FLAG_ATOMIC] | main_ret_flags[RDD_FLAG_EXCL]
  };
  wire buffered_store = main_ret_ready & |(main_ret_valid & main_ret_store & ~lane_special);

  a_drained_falls_after_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffered_store |-> ##3 !main_st_drained ##2 !chk_st_drained);

  a_drained_falls_only_after_store :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      main_st_drained
  ) |-> $past(
      buffered_store, 3
  ));

endmodule

bind rdd_top rdd_top_chk u_rdd_top_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .rpl_wait_start(u_rpl.rdd_rpl_wait_start),
    .main_ret_valid(main_ret_valid),
    .main_ret_ready(main_ret_ready),
    .main_ret_store(main_ret_store),
    .main_ret_flags(main_ret_flags),
    .main_st_drained(main_st_drained),
    .chk_st_drained(chk_st_drained)
);
