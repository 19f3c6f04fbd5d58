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
    cps_ckpt_complete,
    unit_rst_n
);

  `include "rdd_defs.vh"

  localparam UNITS = 11;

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
  input wire [UNITS-1:0] unit_rst_n;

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

  // Unit reset stages
  // Every unit leaves reset in the same cycle, one clock after the synchronizer, and enters it
  // with the synchronizer. The stage flops can power up high in simulation, so the first edge
  // is not checked.
  reg clocked = 1'b0;
  reg rst_n_q;

  always @(posedge clk) begin
    clocked <= 1'b1;
    rst_n_q <= rst_n;
  end

  a_unit_resets_equal :
  assert property (@(posedge clk) disable iff (!clocked) unit_rst_n == {UNITS{unit_rst_n[0]}})
  else $error("rdd_top: unit resets differ (%b)", unit_rst_n);

  a_unit_reset_one_late :
  assert property (@(posedge clk) disable iff (!clocked) unit_rst_n[0] == (rst_n && rst_n_q))
  else
    $error(
        "rdd_top: unit reset %b, synchronized reset %b now and %b a cycle ago",
        unit_rst_n[0],
        rst_n,
        rst_n_q
    );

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
    .cps_ckpt_complete(cps_ckpt_complete),
    .unit_rst_n({
      u_stc.rdd_stc_rst_n,
      u_err.rdd_err_rst_n,
      u_rbk.rdd_rbk_rst_n,
      u_rpl.rdd_rpl_rst_n,
      u_vsb.rdd_vsb_rst_n,
      u_cps.rdd_cps_rst_n,
      u_rcm.rdd_rcm_rst_n,
      u_ivl.rdd_ivl_rst_n,
      u_sig.rdd_sig_rst_n,
      u_cmp.rdd_cmp_rst_n,
      u_stg.rdd_stg_rst_n
    })
);
