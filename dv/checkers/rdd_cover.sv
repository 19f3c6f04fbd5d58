// Cover points of the top-level test plan
module rdd_cover (
    clk,
    rst_n,
    close_l0,
    close_l1,
    close_empty,
    bnd0,
    bnd1,
    last0,
    cnt0,
    cnt1,
    ivl_len,
    st0,
    st1,
    held_close,
    idle_close,
    stall_close,
    close_forced,
    match_behind,
    ivl_victim_evt,
    ivl_commit_valid,
    rbk_discard,
    err_rollback_start,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    ivl_close_r2,
    cmp_mismatch_q,
    stc_st_active,
    mm_rec,
    mm_after,
    mm_unc,
    unc_src,
    rbk_busy,
    sbe,
    dbe,
    rpl_ans_valid,
    rpl_ans_match,
    rpl_replay_pending,
    irq_lines,
    rbk_resume,
    rbk_resume_excl,
    vsb_wr_err_valid,
    vsb_rel_valid,
    stg_rel_ready,
    stg_read_held,
    vsb_fence_hold,
    sp_start,
    rcm_slot_ok,
    vsb_space_ok,
    rcm_short,
    psel,
    penable,
    pready,
    pslverr,
    lock,
    stc_fault_clear,
    st_request,
    stc_st_end,
    st_boot,
    fab_inv_valid,
    fab_inv_ready,
    main_inv_valid,
    main_inv_ready,
    main_irq,
    vote_out_main,
    vote_out_chk,
    vote_out_third,
    cmp_vote_q,
    sig_cmp_vote,
    sig_cmp_vote_core,
    err_resync_start,
    err_resync_core,
    err_resync_conv,
    main_halt,
    main_ret_ready,
    third_rst_we,
    resync_due,
    resync_close,
    resync_fallback,
    rbk_restore_next,
    rbk_resync,
    rbk_settled_early
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire close_l0;
  input wire close_l1;
  input wire close_empty;
  input wire bnd0;
  input wire bnd1;
  input wire last0;
  input wire [11:0] cnt0;
  input wire [11:0] cnt1;
  input wire [11:0] ivl_len;
  input wire [7:0] st0;
  input wire [7:0] st1;
  input wire held_close;
  input wire idle_close;
  input wire stall_close;
  input wire close_forced;
  input wire match_behind;
  input wire ivl_victim_evt;
  input wire ivl_commit_valid;
  input wire rbk_discard;
  input wire err_rollback_start;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [1:0] ivl_close_r2;
  input wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  input wire stc_st_active;
  input wire mm_rec;
  input wire mm_after;
  input wire mm_unc;
  input wire [4:0] unc_src;
  input wire rbk_busy;
  input wire sbe;
  input wire dbe;
  input wire rpl_ans_valid;
  input wire rpl_ans_match;
  input wire rpl_replay_pending;
  input wire [RDD_IRQ_W-1:0] irq_lines;
  input wire rbk_resume;
  input wire rbk_resume_excl;
  input wire vsb_wr_err_valid;
  input wire vsb_rel_valid;
  input wire stg_rel_ready;
  input wire stg_read_held;
  input wire vsb_fence_hold;
  input wire sp_start;
  input wire rcm_slot_ok;
  input wire vsb_space_ok;
  input wire rcm_short;
  input wire psel;
  input wire penable;
  input wire pready;
  input wire pslverr;
  input wire lock;
  input wire [3:0] stc_fault_clear;
  input wire st_request;
  input wire stc_st_end;
  input wire st_boot;
  input wire fab_inv_valid;
  input wire fab_inv_ready;
  input wire main_inv_valid;
  input wire main_inv_ready;
  input wire [RDD_IRQ_W-1:0] main_irq;
  input wire [RDD_CMP_GROUPS-1:0] vote_out_main;
  input wire [RDD_CMP_GROUPS-1:0] vote_out_chk;
  input wire [RDD_CMP_GROUPS-1:0] vote_out_third;
  input wire [1:0] cmp_vote_q;
  input wire [1:0] sig_cmp_vote;
  input wire [RDD_CORE_W-1:0] sig_cmp_vote_core;
  input wire err_resync_start;
  input wire [RDD_CORE_W-1:0] err_resync_core;
  input wire err_resync_conv;
  input wire main_halt;
  input wire main_ret_ready;
  input wire [1:0] third_rst_we;
  input wire resync_due;
  input wire resync_close;
  input wire resync_fallback;
  input wire rbk_restore_next;
  input wire rbk_resync;
  input wire rbk_settled_early;

  // Close reasons of the r1 decision
  wire len0 = cnt0 >= ivl_len;
  wire len1 = cnt1 >= ivl_len;
  wire full0 = st0 >= RDD_VSB_CLOSE_STORES;
  wire full1 = st1 >= RDD_VSB_CLOSE_STORES;
  wire close_by_len = (close_l0 & ~bnd0 & len0) | (close_l1 & ~bnd1 & len1);
  wire close_by_stores = (close_l0 & ~bnd0 & full0) | (close_l1 & ~bnd1 & full1);
  wire close_by_bnd = (close_l0 & bnd0) | (close_l1 & bnd1);
  wire close_moved = close_l1 & bnd1 & ~bnd0 & last0 & (len0 | full0);
  wire sig_bad = sig_cmp_valid & sig_cmp_mismatch & ~sig_cmp_test;

  // A match left the target where it was (its checkpoint was dropped or merged away), so the
  // target is older than the newest match until the next commit
  reg behind_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) behind_q <= 1'b0;
    else if (ivl_commit_valid | rbk_discard) behind_q <= 1'b0;
    else if (match_behind) behind_q <= 1'b1;
  end

  // A requested self-test ended and no rollback has run since
  reg after_selftest_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_selftest_q <= 1'b0;
    else if (rbk_discard) after_selftest_q <= 1'b0;
    else if (stc_st_end & ~st_boot) after_selftest_q <= 1'b1;
  end

  // Cycles since a reset release that was not the first
  bit up_once;
  bit rereset;
  initial begin
    up_once = 1'b0;
    rereset = 1'b0;
  end
  always @(negedge rst_n) if (up_once) rereset <= 1'b1;
  always @(posedge clk) if (rst_n) up_once <= 1'b1;
  reg [3:0] since_reset_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset_q <= 4'd0;
    else if (since_reset_q != 4'hF) since_reset_q <= since_reset_q + 4'd1;
  end
  wire early_after_rereset = rereset & (since_reset_q < 4'd8);

  reg [RDD_IRQ_W-1:0] main_irq_q;
  always @(posedge clk) main_irq_q <= main_irq;

  // program_*
  c_close_length :
  cover property (@(posedge clk) disable iff (!rst_n) close_by_len);
  c_close_stores :
  cover property (@(posedge clk) disable iff (!rst_n) close_by_stores);
  c_close_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) close_by_bnd);
  c_close_moved_past_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) close_moved);
  c_close_lane0_with_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) ivl_close_r2 == RDD_CLOSE_L0 && last0);
  c_close_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) ivl_close_r2 == RDD_CLOSE_L1);
  c_close_held_read :
  cover property (@(posedge clk) disable iff (!rst_n) close_empty && held_close);
  c_close_idle :
  cover property (@(posedge clk) disable iff (!rst_n) close_empty && idle_close && !held_close);
  c_close_slot_stall :
  cover property (@(posedge clk) disable iff (!rst_n) close_empty && stall_close);
  c_close_pending_full :
  cover property (@(posedge clk) disable iff (!rst_n) close_forced);
  c_store_release :
  cover property (@(posedge clk) disable iff (!rst_n) vsb_rel_valid && stg_rel_ready);
  c_read_held_on_store :
  cover property (@(posedge clk) disable iff (!rst_n) stg_read_held);
  c_fence_hold :
  cover property (@(posedge clk) disable iff (!rst_n) vsb_fence_hold);
  c_special_request :
  cover property (@(posedge clk) disable iff (!rst_n) sp_start);

  // cmp_*
  c_cmp_ar :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmp_mismatch_q[RDD_GRP_AR] && !stc_st_active && mm_rec);
  c_cmp_aw :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmp_mismatch_q[RDD_GRP_AW] && !stc_st_active && mm_rec);
  c_cmp_w :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmp_mismatch_q[RDD_GRP_W] && !stc_st_active && mm_rec);
  c_cmp_resp :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmp_mismatch_q[RDD_GRP_RESP] && !stc_st_active && mm_rec);
  c_cmp_ret :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmp_mismatch_q[RDD_GRP_RET] && !stc_st_active && mm_rec);
  c_cmp_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmp_mismatch_q[RDD_GRP_ACK] && !stc_st_active && mm_rec);
  c_cmp_inv :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmp_mismatch_q[RDD_GRP_INV] && !stc_st_active && mm_rec);

  // sig_*, no_target, repeat_target, fault_in_rollback, after_effect
  c_sig_recovered :
  cover property (@(posedge clk) disable iff (!rst_n) sig_bad && mm_rec);
  c_rollback_start :
  cover property (@(posedge clk) disable iff (!rst_n) err_rollback_start);
  c_uncorr_no_target :
  cover property (@(posedge clk) disable iff (!rst_n) mm_unc && unc_src == RDD_SRC_NO_TARGET);
  c_uncorr_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) mm_unc && unc_src == RDD_SRC_REPEAT);
  c_uncorr_in_rollback :
  cover property (@(posedge clk) disable iff (!rst_n) mm_unc && rbk_busy);
  c_after_effect :
  cover property (@(posedge clk) disable iff (!rst_n) mm_after);

  // merged
  c_victim :
  cover property (@(posedge clk) disable iff (!rst_n) ivl_victim_evt);
  c_rollback_older_target :
  cover property (@(posedge clk) disable iff (!rst_n) err_rollback_start && behind_q);

  // device_replay, device_replay_repeat, excl_replay, selftest_device
  c_replay_answer :
  cover property (@(posedge clk) disable iff (!rst_n) rpl_ans_valid && rpl_ans_match);
  c_irq_held_for_replay :
  cover property (@(posedge clk) disable iff (!rst_n) rpl_replay_pending && irq_lines != '0);
  c_resume_excl :
  cover property (@(posedge clk) disable iff (!rst_n) rbk_resume && rbk_resume_excl);
  c_replay_after_selftest :
  cover property (@(posedge clk) disable iff (!rst_n)
                  rpl_ans_valid && rpl_ans_match && after_selftest_q);

  // close_at_mismatch
  c_close_at_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) sig_bad && ivl_close_r2 != RDD_CLOSE_NONE);

  // write_error, secded_*
  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) vsb_wr_err_valid);
  c_secded_single :
  cover property (@(posedge clk) disable iff (!rst_n) sbe);
  c_secded_double :
  cover property (@(posedge clk) disable iff (!rst_n) dbe);

  // registers
  c_apb_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);
  c_apb_lock :
  cover property (@(posedge clk) disable iff (!rst_n) lock);
  c_fault_clear :
  cover property (@(posedge clk) disable iff (!rst_n) stc_fault_clear != 4'd0);

  // selftest
  c_selftest_request :
  cover property (@(posedge clk) disable iff (!rst_n) st_request);
  c_selftest_request_end :
  cover property (@(posedge clk) disable iff (!rst_n) stc_st_end && !st_boot);

  // reset
  c_apb_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) early_after_rereset && psel);
  c_inv_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
                  early_after_rereset && fab_inv_valid && fab_inv_ready);

  // traffic
  c_core_invalidation :
  cover property (@(posedge clk) disable iff (!rst_n) main_inv_valid && main_inv_ready);
  c_core_irq_change :
  cover property (@(posedge clk) disable iff (!rst_n) main_irq != main_irq_q);

  // stall
  c_stall_slots :
  cover property (@(posedge clk) disable iff (!rst_n) !rcm_slot_ok);
  c_stall_store_space :
  cover property (@(posedge clk) disable iff (!rst_n) !vsb_space_ok);
  c_pool_short :
  cover property (@(posedge clk) disable iff (!rst_n) rcm_short);

  // Triple build: vote outcomes and the resynchronization
  if (RDD_CORES == 3) begin : g_triple
    // Group outcomes registered to the cycle of cmp_mismatch_q, outside self-test
    reg [RDD_CMP_GROUPS-1:0] out_main_q;
    reg [RDD_CMP_GROUPS-1:0] out_chk_q;
    reg [RDD_CMP_GROUPS-1:0] out_third_q;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_main_q  <= '0;
        out_chk_q   <= '0;
        out_third_q <= '0;
      end else begin
        out_main_q  <= vote_out_main;
        out_chk_q   <= vote_out_chk;
        out_third_q <= vote_out_third;
      end
    end
    wire [RDD_CMP_GROUPS-1:0] main_out = out_main_q & {RDD_CMP_GROUPS{~stc_st_active}};
    wire [RDD_CMP_GROUPS-1:0] chk_out = out_chk_q & {RDD_CMP_GROUPS{~stc_st_active}};
    wire [RDD_CMP_GROUPS-1:0] third_out = out_third_q & {RDD_CMP_GROUPS{~stc_st_active}};
    wire sig_vote = sig_cmp_valid & ~sig_cmp_test;

    // A resynchronization from its start to its resume, until it turns into a rollback
    reg resync_q;
    reg main_halt_q;
    reg restore_q;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        resync_q <= 1'b0;
        main_halt_q <= 1'b0;
        restore_q <= 1'b0;
      end else begin
        if (err_resync_start) resync_q <= 1'b1;
        else if (rbk_resume | err_resync_conv | resync_fallback) resync_q <= 1'b0;
        main_halt_q <= main_halt;
        restore_q   <= rbk_restore_next;
      end
    end
    wire sched_start = rbk_restore_next & ~restore_q & rbk_resync;

    // outvote_*, vote_*
    c_vote_equal :
    cover property (@(posedge clk) disable iff (!rst_n)
                    sig_vote && sig_cmp_vote == RDD_VOTE_EQUAL && cmp_vote_q == RDD_VOTE_EQUAL);
    c_vote_main_ar :
    cover property (@(posedge clk) disable iff (!rst_n) main_out[RDD_GRP_AR]);
    c_vote_main_aw :
    cover property (@(posedge clk) disable iff (!rst_n) main_out[RDD_GRP_AW]);
    c_vote_main_w :
    cover property (@(posedge clk) disable iff (!rst_n) main_out[RDD_GRP_W]);
    c_vote_main_resp :
    cover property (@(posedge clk) disable iff (!rst_n) main_out[RDD_GRP_RESP]);
    c_vote_main_ret :
    cover property (@(posedge clk) disable iff (!rst_n) main_out[RDD_GRP_RET]);
    c_vote_main_ack :
    cover property (@(posedge clk) disable iff (!rst_n) main_out[RDD_GRP_ACK]);
    c_vote_main_inv :
    cover property (@(posedge clk) disable iff (!rst_n) main_out[RDD_GRP_INV]);
    c_vote_main_sig :
    cover property (@(posedge clk) disable iff (!rst_n) sig_vote && sig_cmp_vote == RDD_VOTE_MAIN);
    c_vote_chk_ar :
    cover property (@(posedge clk) disable iff (!rst_n) chk_out[RDD_GRP_AR]);
    c_vote_chk_aw :
    cover property (@(posedge clk) disable iff (!rst_n) chk_out[RDD_GRP_AW]);
    c_vote_chk_w :
    cover property (@(posedge clk) disable iff (!rst_n) chk_out[RDD_GRP_W]);
    c_vote_chk_resp :
    cover property (@(posedge clk) disable iff (!rst_n) chk_out[RDD_GRP_RESP]);
    c_vote_chk_ret :
    cover property (@(posedge clk) disable iff (!rst_n) chk_out[RDD_GRP_RET]);
    c_vote_chk_ack :
    cover property (@(posedge clk) disable iff (!rst_n) chk_out[RDD_GRP_ACK]);
    c_vote_chk_inv :
    cover property (@(posedge clk) disable iff (!rst_n) chk_out[RDD_GRP_INV]);
    c_vote_chk_sig :
    cover property (@(posedge clk) disable iff (!rst_n)
                    sig_vote && sig_cmp_vote == RDD_VOTE_TRAIL && sig_cmp_vote_core == RDD_CORE_CHK);
    c_vote_third_ar :
    cover property (@(posedge clk) disable iff (!rst_n) third_out[RDD_GRP_AR]);
    c_vote_third_aw :
    cover property (@(posedge clk) disable iff (!rst_n) third_out[RDD_GRP_AW]);
    c_vote_third_w :
    cover property (@(posedge clk) disable iff (!rst_n) third_out[RDD_GRP_W]);
    c_vote_third_resp :
    cover property (@(posedge clk) disable iff (!rst_n) third_out[RDD_GRP_RESP]);
    c_vote_third_ret :
    cover property (@(posedge clk) disable iff (!rst_n) third_out[RDD_GRP_RET]);
    c_vote_third_ack :
    cover property (@(posedge clk) disable iff (!rst_n) third_out[RDD_GRP_ACK]);
    c_vote_third_inv :
    cover property (@(posedge clk) disable iff (!rst_n) third_out[RDD_GRP_INV]);
    c_vote_third_sig :
    cover property (@(posedge clk) disable iff (!rst_n)
                    sig_vote && sig_cmp_vote == RDD_VOTE_TRAIL && sig_cmp_vote_core == RDD_CORE_THIRD);
    c_vote_split :
    cover property (@(posedge clk) disable iff (!rst_n)
                    cmp_vote_q == RDD_VOTE_SPLIT && !stc_st_active);
    c_vote_sig_split :
    cover property (@(posedge clk) disable iff (!rst_n) sig_vote && sig_cmp_vote == RDD_VOTE_SPLIT);

    // resync_*
    c_resync_start_chk :
    cover property (@(posedge clk) disable iff (!rst_n)
                    err_resync_start && err_resync_core == RDD_CORE_CHK);
    c_resync_start_third :
    cover property (@(posedge clk) disable iff (!rst_n)
                    err_resync_start && err_resync_core == RDD_CORE_THIRD);
    c_resync_halt :
    cover property (@(posedge clk) disable iff (!rst_n)
                    resync_q && main_halt && !main_halt_q && !main_ret_ready);
    c_resync_close :
    cover property (@(posedge clk) disable iff (!rst_n) resync_due && resync_close);
    c_resync_no_close :
    cover property (@(posedge clk) disable iff (!rst_n)
                    resync_due && !resync_close && !resync_fallback);
    c_resync_continued :
    cover property (@(posedge clk) disable iff (!rst_n) resync_fallback);
    c_resync_to_rollback :
    cover property (@(posedge clk) disable iff (!rst_n) err_resync_conv);
    c_resync_sched_floor :
    cover property (@(posedge clk) disable iff (!rst_n) resync_q && sched_start && rbk_settled_early);
    c_resync_sched_ack :
    cover property (@(posedge clk) disable iff (!rst_n) resync_q && sched_start && !rbk_settled_early);
    c_resync_restore :
    cover property (@(posedge clk) disable iff (!rst_n) resync_q && third_rst_we != 2'b00);
    c_resync_resume :
    cover property (@(posedge clk) disable iff (!rst_n) resync_q && rbk_resume);
  end

endmodule

bind rdd_top rdd_cover u_rdd_cover (
    .clk(clk),
    .rst_n(rst_sync_n),
    .close_l0(u_ivl.u_close.rdd_ivl_close_l0_r1),
    .close_l1(u_ivl.u_close.rdd_ivl_close_l1_r1),
    .close_empty(u_ivl.u_close.rdd_ivl_close_empty_r1),
    .bnd0(u_ivl.u_close.rdd_ivl_bnd0_r1),
    .bnd1(u_ivl.u_close.rdd_ivl_bnd1_r1),
    .last0(u_ivl.u_close.rdd_ivl_last0_r1),
    .cnt0(u_ivl.u_close.rdd_ivl_cnt0_r1),
    .cnt1(u_ivl.u_close.rdd_ivl_cnt1_r1),
    .ivl_len(u_ivl.u_close.rdd_ivl_len_r1),
    .st0(u_ivl.u_close.rdd_ivl_st0_r1),
    .st1(u_ivl.u_close.rdd_ivl_st1_r1),
    .held_close(u_ivl.u_close.rdd_ivl_held_close_r1),
    .idle_close(u_ivl.u_close.rdd_ivl_idle_close_r1),
    .stall_close(u_ivl.u_close.rdd_ivl_stall_close_r1),
    .close_forced(u_ivl.u_track.rdd_ivl_forced),
    .match_behind(u_ivl.u_track.rdd_ivl_cmp_act & ~sig_cmp_mismatch & ~u_ivl.u_track.rdd_ivl_target_move),
    .ivl_victim_evt(ivl_victim_evt),
    .ivl_commit_valid(ivl_commit_valid),
    .rbk_discard(rbk_discard),
    .err_rollback_start(err_rollback_start),
    .sig_cmp_valid(sig_cmp_valid),
    .sig_cmp_mismatch(sig_cmp_mismatch),
    .sig_cmp_test(sig_cmp_test),
    .ivl_close_r2(ivl_close_r2),
    .cmp_mismatch_q(cmp_mismatch_q),
    .stc_st_active(stc_st_active),
    .mm_rec(u_err.u_class.rdd_err_mm_rec),
    .mm_after(u_err.u_class.rdd_err_mm_after),
    .mm_unc(u_err.u_class.rdd_err_mm_unc),
    .unc_src(u_err.u_class.rdd_err_unc_src),
    .rbk_busy(rbk_busy),
    .sbe(u_err.u_class.rdd_err_sbe),
    .dbe(u_err.u_class.rdd_err_dbe),
    .rpl_ans_valid(rpl_ans_valid),
    .rpl_ans_match(rpl_ans_match),
    .rpl_replay_pending(rpl_replay_pending),
    .irq_lines(irq_lines),
    .rbk_resume(rbk_resume),
    .rbk_resume_excl(rbk_resume_excl),
    .vsb_wr_err_valid(vsb_wr_err_valid),
    .vsb_rel_valid(vsb_rel_valid),
    .stg_rel_ready(stg_rel_ready),
    .stg_read_held(stg_read_held),
    .vsb_fence_hold(vsb_fence_hold),
    .sp_start(u_stg.u_issue.sp_start),
    .rcm_slot_ok(rcm_slot_ok),
    .vsb_space_ok(vsb_space_ok),
    .rcm_short(rcm_short),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr),
    .lock(u_stc.u_regs.lock),
    .stc_fault_clear(stc_fault_clear),
    .st_request(u_stc.u_regs.st_request),
    .stc_st_end(stc_st_end),
    .st_boot(u_stc.u_test.rdd_stc_boot_q),
    .fab_inv_valid(fab_inv_valid),
    .fab_inv_ready(fab_inv_ready),
    .main_inv_valid(main_inv_valid),
    .main_inv_ready(main_inv_ready),
    .main_irq(main_irq),
`ifdef RDD_TRIPLE
    .vote_out_main(u_cmp.g_vote.out_main),
    .vote_out_chk(u_cmp.g_vote.out_chk),
    .vote_out_third(u_cmp.g_vote.out_third),
    .resync_due(u_ivl.u_close.g_resync.start_r2 & ~rbk_discard),
    .rbk_resync(u_rbk.g_triple.resync_q),
    .rbk_settled_early(u_rbk.g_triple.settled_q),
    .third_rst_we(third_rst_we),
`else
    .vote_out_main('0),
    .vote_out_chk('0),
    .vote_out_third('0),
    .resync_due(1'b0),
    .rbk_resync(1'b0),
    .rbk_settled_early(1'b0),
    .third_rst_we(2'b00),
`endif
    .cmp_vote_q(cmp_vote_q),
    .sig_cmp_vote(sig_cmp_vote),
    .sig_cmp_vote_core(sig_cmp_vote_core),
    .err_resync_start(err_resync_start),
    .err_resync_core(err_resync_core),
    .err_resync_conv(u_err.u_class.rdd_err_conv_evt),
    .main_halt(main_halt),
    .main_ret_ready(main_ret_ready),
    .resync_close(u_ivl.u_close.rdd_ivl_resync_close_r1),
    .resync_fallback(ivl_resync_rollback),
    .rbk_restore_next(u_rbk.rdd_rbk_in_restore_next)
);
