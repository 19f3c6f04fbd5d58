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
    chk_st_drained,
    err_match,
    ivl_target_move,
    ivl_target_valid,
    ivl_target_recoverable,
    ivl_target_ckpt,
    ivl_head_recoverable,
    ivl_head_ckpt,
    cps_ckpt_complete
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
  input wire err_match;
  input wire ivl_target_move;
  input wire ivl_target_valid;
  input wire ivl_target_recoverable;
  input wire [RDD_CKPT_W-1:0] ivl_target_ckpt;
  input wire ivl_head_recoverable;
  input wire [RDD_CKPT_W-1:0] ivl_head_ckpt;
  input wire [RDD_CKPTS-1:0] cps_ckpt_complete;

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

  // Match first. rdd_err applies a match of the oldest pending interval on its
  // own, from registered copies of the target and of the head, so it must take
  // exactly the matches that move the target in rdd_ivl, and the registered
  // completeness must be the current one. A checkpoint's completeness is settled
  // two cycles after its close, before its compare can arrive.
  a_match_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) err_match == ivl_target_move);
  a_head_complete_at_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_target_move |-> ivl_head_recoverable == cps_ckpt_complete[ivl_head_ckpt]);
  a_target_complete_now :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_target_recoverable == (ivl_target_valid && cps_ckpt_complete[ivl_target_ckpt]));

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
    .chk_st_drained(chk_st_drained),
    .err_match(u_err.u_class.rdd_err_match),
    .ivl_target_move(u_ivl.u_track.rdd_ivl_target_move),
    .ivl_target_valid(ivl_target_valid),
    .ivl_target_recoverable(ivl_target_recoverable),
    .ivl_target_ckpt(ivl_target_ckpt),
    .ivl_head_recoverable(ivl_head_recoverable),
    .ivl_head_ckpt(u_ivl.u_track.rdd_ivl_pend_ckpt_q[RDD_CKPT_W-1:0]),
    .cps_ckpt_complete(cps_ckpt_complete)
);
