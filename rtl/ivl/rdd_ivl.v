// Interval controller. It decides where each interval closes, hands out the
// tags, slot needs and snapshot index of every retirement cycle, and tracks the
// target and the pending intervals between their close and their compare.
// Matches move the target and commit stores, a mismatch freezes the unit until
// the rollback discards everything after the target.
module rdd_ivl (
    clk,
    rst_n,
    stg_main_rec_r1,
    cfg_ivl_len,
    cfg_idle_close,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_tag,
    rcm_short,
    cps_ckpt_complete,
    cps_live_complete,
    rcm_slot_ok,
    vsb_space_ok,
    rbk_halt_req,
    stc_ret_hold,
    stg_main_halt,
    stg_read_held,
    err_freeze,
    rbk_discard,
    rbk_done,
    err_resync_start,
    stc_st_active,
    rbk_split_q,
    ivl_close_r2,
    ivl_close_tag_r2,
    ivl_close_ckpt_r2,
    ivl_alloc_r2,
    ivl_entry_r2,
    ivl_lane_tag_r2,
    ivl_free_valid,
    ivl_free_mask,
    ivl_commit_valid,
    ivl_commit_tag,
    ivl_target_valid,
    ivl_target_recoverable,
    ivl_target_ckpt,
    ivl_target_tag,
    ivl_target_id,
    ivl_head_valid,
    ivl_head_tag,
    ivl_head_recoverable,
    ivl_head_id,
    ivl_head_advance,
    ivl_discarded,
    ivl_pending_cnt,
    ivl_special_ok,
    ivl_victim_evt,
    ivl_close_evt,
    ivl_resync_rollback,
    ivl_mid_instr,
    ivl_tag_room
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input wire [10:0] cfg_ivl_len;
  input wire [15:0] cfg_idle_close;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [RDD_TAG_W-1:0] sig_cmp_tag;
  input wire rcm_short;
  input wire [RDD_CKPTS-1:0] cps_ckpt_complete;
  // Completeness comes per checkpoint, and the end of a rollback needs no action here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire cps_live_complete;
  input wire rbk_done;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rcm_slot_ok;
  input wire vsb_space_ok;
  input wire rbk_halt_req;
  input wire stc_ret_hold;
  input wire stg_main_halt;
  input wire stg_read_held;
  input wire err_freeze;
  input wire rbk_discard;
  input wire stc_st_active;
  input wire err_resync_start;
  input wire rbk_split_q;
  output wire [1:0] ivl_close_r2;
  output wire [RDD_TAG_W-1:0] ivl_close_tag_r2;
  output wire [RDD_CKPT_W-1:0] ivl_close_ckpt_r2;
  output wire [1:0] ivl_alloc_r2;
  output wire [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  output wire [2*RDD_TAG_W-1:0] ivl_lane_tag_r2;
  output wire ivl_free_valid;
  output wire [RDD_CKPTS-1:0] ivl_free_mask;
  output wire ivl_commit_valid;
  output wire [RDD_TAG_W-1:0] ivl_commit_tag;
  output wire ivl_target_valid;
  output wire ivl_target_recoverable;
  output wire [RDD_CKPT_W-1:0] ivl_target_ckpt;
  output wire [RDD_TAG_W-1:0] ivl_target_tag;
  output wire [RDD_TARGET_ID_W-1:0] ivl_target_id;
  output wire ivl_head_valid;
  output wire [RDD_TAG_W-1:0] ivl_head_tag;
  output wire ivl_head_recoverable;
  output wire [RDD_TARGET_ID_W-1:0] ivl_head_id;
  output wire ivl_head_advance;
  output wire ivl_discarded;
  output wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  output wire ivl_special_ok;
  output wire ivl_victim_evt;
  output wire ivl_close_evt;
  output wire ivl_resync_rollback;
  output wire ivl_mid_instr;
  output wire ivl_tag_room;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_ivl_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_ivl_rst_n)
  );

  wire rdd_ivl_close_valid_r1;
  wire [RDD_TAG_W-1:0] rdd_ivl_close_tag_r1;
  wire rdd_ivl_close_bnd_r1;
  wire rdd_ivl_close_instr_r1;
  wire rdd_ivl_close_stores_r1;
  wire rdd_ivl_open_rec_q;
  wire rdd_ivl_open_rec_next;
  wire rdd_ivl_quiet;
  wire rdd_ivl_pend_empty;
  wire rdd_ivl_merged_rec;
  wire rdd_ivl_merged_stores;

  rdd_ivl_close u_close (
      .clk(clk),
      .rst_n(rdd_ivl_rst_n),
      .stg_main_rec_r1(stg_main_rec_r1),
      .cfg_ivl_len(cfg_ivl_len),
      .cfg_idle_close(cfg_idle_close),
      .rcm_slot_ok(rcm_slot_ok),
      .vsb_space_ok(vsb_space_ok),
      .rbk_halt_req(rbk_halt_req),
      .stc_ret_hold(stc_ret_hold),
      .stg_main_halt(stg_main_halt),
      .stg_read_held(stg_read_held),
      .rbk_discard(rbk_discard),
      .err_resync_start(err_resync_start),
      .rbk_split_q(rbk_split_q),
      .ivl_target_tag(ivl_target_tag),
      .track_quiet(rdd_ivl_quiet),
      .track_pend_empty(rdd_ivl_pend_empty),
      .track_merged_rec(rdd_ivl_merged_rec),
      .track_merged_stores(rdd_ivl_merged_stores),
      .track_tag_room(ivl_tag_room),
      .close_valid_r1(rdd_ivl_close_valid_r1),
      .close_tag_r1(rdd_ivl_close_tag_r1),
      .close_bnd_r1(rdd_ivl_close_bnd_r1),
      .close_instr_r1(rdd_ivl_close_instr_r1),
      .close_stores_r1(rdd_ivl_close_stores_r1),
      .open_rec_q(rdd_ivl_open_rec_q),
      .open_rec_next(rdd_ivl_open_rec_next),
      .ivl_close_r2(ivl_close_r2),
      .ivl_close_tag_r2(ivl_close_tag_r2),
      .ivl_alloc_r2(ivl_alloc_r2),
      .ivl_entry_r2(ivl_entry_r2),
      .ivl_lane_tag_r2(ivl_lane_tag_r2),
      .ivl_close_evt(ivl_close_evt),
      .ivl_resync_rollback(ivl_resync_rollback),
      .ivl_mid_instr(ivl_mid_instr)
  );

  rdd_ivl_track u_track (
      .clk(clk),
      .rst_n(rdd_ivl_rst_n),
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
      .close_valid_r1(rdd_ivl_close_valid_r1),
      .close_tag_r1(rdd_ivl_close_tag_r1),
      .close_bnd_r1(rdd_ivl_close_bnd_r1),
      .close_instr_r1(rdd_ivl_close_instr_r1),
      .close_stores_r1(rdd_ivl_close_stores_r1),
      .open_rec_q(rdd_ivl_open_rec_q),
      .open_rec_next(rdd_ivl_open_rec_next),
      .track_quiet(rdd_ivl_quiet),
      .track_pend_empty(rdd_ivl_pend_empty),
      .track_merged_rec(rdd_ivl_merged_rec),
      .track_merged_stores(rdd_ivl_merged_stores),
      .ivl_close_ckpt_r2(ivl_close_ckpt_r2),
      .ivl_free_valid(ivl_free_valid),
      .ivl_free_mask(ivl_free_mask),
      .ivl_commit_valid(ivl_commit_valid),
      .ivl_commit_tag(ivl_commit_tag),
      .ivl_target_valid(ivl_target_valid),
      .ivl_target_recoverable(ivl_target_recoverable),
      .ivl_target_ckpt(ivl_target_ckpt),
      .ivl_target_tag(ivl_target_tag),
      .ivl_target_id(ivl_target_id),
      .ivl_head_valid(ivl_head_valid),
      .ivl_head_tag(ivl_head_tag),
      .ivl_head_recoverable(ivl_head_recoverable),
      .ivl_head_id(ivl_head_id),
      .ivl_head_advance(ivl_head_advance),
      .ivl_discarded(ivl_discarded),
      .ivl_pending_cnt(ivl_pending_cnt),
      .ivl_special_ok(ivl_special_ok),
      .ivl_victim_evt(ivl_victim_evt),
      .ivl_tag_room(ivl_tag_room)
  );

endmodule
