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
    main_irq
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
    .main_irq(main_irq)
);
