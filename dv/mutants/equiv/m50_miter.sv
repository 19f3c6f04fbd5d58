// Miter of the pending-interval tracker with and without mutant m50
module m50_miter (
    clk,
    rst_n,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_tag,
    rcm_short,
    cps_ckpt_complete,
    err_freeze,
    rbk_discard,
    stc_st_active,
    stg_main_halt,
    close_valid_r1,
    close_tag_r1,
    close_bnd_r1,
    close_instr_r1,
    close_stores_r1,
    open_rec_q,
    open_rec_next
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [RDD_TAG_W-1:0] sig_cmp_tag;
  input wire rcm_short;
  input wire [RDD_CKPTS-1:0] cps_ckpt_complete;
  input wire err_freeze;
  input wire rbk_discard;
  input wire stc_st_active;
  input wire stg_main_halt;
  input wire close_valid_r1;
  input wire [RDD_TAG_W-1:0] close_tag_r1;
  input wire close_bnd_r1;
  input wire close_instr_r1;
  input wire close_stores_r1;
  input wire open_rec_q;
  input wire open_rec_next;

  wire orig_track_quiet;
  wire orig_track_pend_empty;
  wire orig_track_merged_rec;
  wire orig_track_merged_stores;
  wire [RDD_CKPT_W-1:0] orig_ivl_close_ckpt_r2;
  wire orig_ivl_free_valid;
  wire [RDD_CKPTS-1:0] orig_ivl_free_mask;
  wire orig_ivl_commit_valid;
  wire [RDD_TAG_W-1:0] orig_ivl_commit_tag;
  wire orig_ivl_target_valid;
  wire orig_ivl_target_recoverable;
  wire [RDD_CKPT_W-1:0] orig_ivl_target_ckpt;
  wire [RDD_TAG_W-1:0] orig_ivl_target_tag;
  wire [RDD_TARGET_ID_W-1:0] orig_ivl_target_id;
  wire orig_ivl_head_valid;
  wire [RDD_TAG_W-1:0] orig_ivl_head_tag;
  wire orig_ivl_head_recoverable;
  wire [RDD_TARGET_ID_W-1:0] orig_ivl_head_id;
  wire orig_ivl_head_advance;
  wire orig_ivl_discarded;
  wire [RDD_PEND_CNT_W-1:0] orig_ivl_pending_cnt;
  wire orig_ivl_special_ok;
  wire orig_ivl_victim_evt;
  wire orig_ivl_tag_room;

  wire mut_track_quiet;
  wire mut_track_pend_empty;
  wire mut_track_merged_rec;
  wire mut_track_merged_stores;
  wire [RDD_CKPT_W-1:0] mut_ivl_close_ckpt_r2;
  wire mut_ivl_free_valid;
  wire [RDD_CKPTS-1:0] mut_ivl_free_mask;
  wire mut_ivl_commit_valid;
  wire [RDD_TAG_W-1:0] mut_ivl_commit_tag;
  wire mut_ivl_target_valid;
  wire mut_ivl_target_recoverable;
  wire [RDD_CKPT_W-1:0] mut_ivl_target_ckpt;
  wire [RDD_TAG_W-1:0] mut_ivl_target_tag;
  wire [RDD_TARGET_ID_W-1:0] mut_ivl_target_id;
  wire mut_ivl_head_valid;
  wire [RDD_TAG_W-1:0] mut_ivl_head_tag;
  wire mut_ivl_head_recoverable;
  wire [RDD_TARGET_ID_W-1:0] mut_ivl_head_id;
  wire mut_ivl_head_advance;
  wire mut_ivl_discarded;
  wire [RDD_PEND_CNT_W-1:0] mut_ivl_pending_cnt;
  wire mut_ivl_special_ok;
  wire mut_ivl_victim_evt;
  wire mut_ivl_tag_room;

  rdd_ivl_track u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_tag(sig_cmp_tag),
      .rcm_short(rcm_short),
      .cps_ckpt_complete(cps_ckpt_complete),
      .err_freeze(err_freeze),
      .rbk_discard(rbk_discard),
      .stc_st_active(stc_st_active),
      .stg_main_halt(stg_main_halt),
      .close_valid_r1(close_valid_r1),
      .close_tag_r1(close_tag_r1),
      .close_bnd_r1(close_bnd_r1),
      .close_instr_r1(close_instr_r1),
      .close_stores_r1(close_stores_r1),
      .open_rec_q(open_rec_q),
      .open_rec_next(open_rec_next),
      .track_quiet(orig_track_quiet),
      .track_pend_empty(orig_track_pend_empty),
      .track_merged_rec(orig_track_merged_rec),
      .track_merged_stores(orig_track_merged_stores),
      .ivl_close_ckpt_r2(orig_ivl_close_ckpt_r2),
      .ivl_free_valid(orig_ivl_free_valid),
      .ivl_free_mask(orig_ivl_free_mask),
      .ivl_commit_valid(orig_ivl_commit_valid),
      .ivl_commit_tag(orig_ivl_commit_tag),
      .ivl_target_valid(orig_ivl_target_valid),
      .ivl_target_recoverable(orig_ivl_target_recoverable),
      .ivl_target_ckpt(orig_ivl_target_ckpt),
      .ivl_target_tag(orig_ivl_target_tag),
      .ivl_target_id(orig_ivl_target_id),
      .ivl_head_valid(orig_ivl_head_valid),
      .ivl_head_tag(orig_ivl_head_tag),
      .ivl_head_recoverable(orig_ivl_head_recoverable),
      .ivl_head_id(orig_ivl_head_id),
      .ivl_head_advance(orig_ivl_head_advance),
      .ivl_discarded(orig_ivl_discarded),
      .ivl_pending_cnt(orig_ivl_pending_cnt),
      .ivl_special_ok(orig_ivl_special_ok),
      .ivl_victim_evt(orig_ivl_victim_evt),
      .ivl_tag_room(orig_ivl_tag_room)
  );

  rdd_ivl_track_m50 u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_tag(sig_cmp_tag),
      .rcm_short(rcm_short),
      .cps_ckpt_complete(cps_ckpt_complete),
      .err_freeze(err_freeze),
      .rbk_discard(rbk_discard),
      .stc_st_active(stc_st_active),
      .stg_main_halt(stg_main_halt),
      .close_valid_r1(close_valid_r1),
      .close_tag_r1(close_tag_r1),
      .close_bnd_r1(close_bnd_r1),
      .close_instr_r1(close_instr_r1),
      .close_stores_r1(close_stores_r1),
      .open_rec_q(open_rec_q),
      .open_rec_next(open_rec_next),
      .track_quiet(mut_track_quiet),
      .track_pend_empty(mut_track_pend_empty),
      .track_merged_rec(mut_track_merged_rec),
      .track_merged_stores(mut_track_merged_stores),
      .ivl_close_ckpt_r2(mut_ivl_close_ckpt_r2),
      .ivl_free_valid(mut_ivl_free_valid),
      .ivl_free_mask(mut_ivl_free_mask),
      .ivl_commit_valid(mut_ivl_commit_valid),
      .ivl_commit_tag(mut_ivl_commit_tag),
      .ivl_target_valid(mut_ivl_target_valid),
      .ivl_target_recoverable(mut_ivl_target_recoverable),
      .ivl_target_ckpt(mut_ivl_target_ckpt),
      .ivl_target_tag(mut_ivl_target_tag),
      .ivl_target_id(mut_ivl_target_id),
      .ivl_head_valid(mut_ivl_head_valid),
      .ivl_head_tag(mut_ivl_head_tag),
      .ivl_head_recoverable(mut_ivl_head_recoverable),
      .ivl_head_id(mut_ivl_head_id),
      .ivl_head_advance(mut_ivl_head_advance),
      .ivl_discarded(mut_ivl_discarded),
      .ivl_pending_cnt(mut_ivl_pending_cnt),
      .ivl_special_ok(mut_ivl_special_ok),
      .ivl_victim_evt(mut_ivl_victim_evt),
      .ivl_tag_room(mut_ivl_tag_room)
  );

  // Both copies start in reset, later resets are free
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Every output in every cycle
  always @(*) begin
    assert (orig_track_quiet == mut_track_quiet);
    assert (orig_track_pend_empty == mut_track_pend_empty);
    assert (orig_track_merged_rec == mut_track_merged_rec);
    assert (orig_track_merged_stores == mut_track_merged_stores);
    assert (orig_ivl_close_ckpt_r2 == mut_ivl_close_ckpt_r2);
    assert (orig_ivl_free_valid == mut_ivl_free_valid);
    assert (orig_ivl_free_mask == mut_ivl_free_mask);
    assert (orig_ivl_commit_valid == mut_ivl_commit_valid);
    assert (orig_ivl_commit_tag == mut_ivl_commit_tag);
    assert (orig_ivl_target_valid == mut_ivl_target_valid);
    assert (orig_ivl_target_recoverable == mut_ivl_target_recoverable);
    assert (orig_ivl_target_ckpt == mut_ivl_target_ckpt);
    assert (orig_ivl_target_tag == mut_ivl_target_tag);
    assert (orig_ivl_target_id == mut_ivl_target_id);
    assert (orig_ivl_head_valid == mut_ivl_head_valid);
    assert (orig_ivl_head_tag == mut_ivl_head_tag);
    assert (orig_ivl_head_recoverable == mut_ivl_head_recoverable);
    assert (orig_ivl_head_id == mut_ivl_head_id);
    assert (orig_ivl_head_advance == mut_ivl_head_advance);
    assert (orig_ivl_discarded == mut_ivl_discarded);
    assert (orig_ivl_pending_cnt == mut_ivl_pending_cnt);
    assert (orig_ivl_special_ok == mut_ivl_special_ok);
    assert (orig_ivl_victim_evt == mut_ivl_victim_evt);
    assert (orig_ivl_tag_room == mut_ivl_tag_room);
  end

endmodule
