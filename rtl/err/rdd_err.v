// Error classification, switch start, fault outputs, records and counters
module rdd_err (
    clk,
    rst_n,
    cmp_mismatch_q,
    cmp_vote_q,
    cmp_vote_core_q,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_tag,
    sig_cmp_vote,
    sig_cmp_vote_core,
    ivl_target_recoverable,
    ivl_target_tag,
    ivl_target_id,
    ivl_head_valid,
    ivl_head_tag,
    ivl_head_recoverable,
    ivl_head_id,
    ivl_head_advance,
    ivl_discarded,
    ivl_resync_rollback,
    ivl_victim_evt,
    ivl_close_evt,
    rbk_discard,
    rbk_busy,
    rbk_window,
    rbk_halted,
    rbk_halt_timeout,
    rbk_restore_timeout,
    rbk_done,
    rbk_resume,
    cps_rd_valid,
    cps_rd_pair,
    cps_rd_sbe,
    cps_rd_dbe,
    rpl_mismatch,
    vsb_wr_err_valid,
    vsb_wr_err_addr,
    vsb_wr_err_core,
    stc_st_active,
    stc_st_halt,
    stc_st_busy,
    stc_switch_irq,
    stc_st_miss,
    stc_st_rollback,
    stc_fault_clear,
    stc_mode_req,
    cfg_split_en,
    cfg_esc_count,
    cfg_esc_window,
    cfg_irq_en,
    rbk_split_q,
    rbk_switch_busy,
    err_rollback_start,
    err_uncorr,
    err_freeze,
    err_resync_start,
    err_resync_core,
    err_mask_valid,
    err_vote_mask_valid,
    err_mask_core,
    err_switch_start,
    err_switch_split,
    err_fault_status,
    err_first_info,
    err_first_addr,
    err_last_info,
    err_last_addr,
    err_cnt_rollback,
    err_cnt_mismatch,
    err_cnt_after,
    err_cnt_latent,
    err_cnt_wrerr,
    err_cnt_victim,
    err_cnt_close,
    err_cnt_resync,
    fault_recovered,
    fault_uncorr,
    fault_latent,
    fault_irq
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  input wire [1:0] cmp_vote_q;
  input wire [RDD_CORE_W-1:0] cmp_vote_core_q;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [RDD_TAG_W-1:0] sig_cmp_tag;
  input wire [1:0] sig_cmp_vote;
  input wire [RDD_CORE_W-1:0] sig_cmp_vote_core;
  input wire ivl_target_recoverable;
  input wire [RDD_TAG_W-1:0] ivl_target_tag;
  input wire [RDD_TARGET_ID_W-1:0] ivl_target_id;
  input wire ivl_head_valid;
  input wire [RDD_TAG_W-1:0] ivl_head_tag;
  input wire ivl_head_recoverable;
  input wire [RDD_TARGET_ID_W-1:0] ivl_head_id;
  input wire ivl_head_advance;
  input wire ivl_discarded;
  input wire ivl_resync_rollback;
  input wire ivl_victim_evt;
  input wire ivl_close_evt;
  input wire rbk_discard;
  input wire rbk_busy;
  input wire rbk_window;
  // A mismatch between cores halted for a self-test can be a pending interval
  // that fails to verify, which is recovered like any other, so the halted
  // state does not change a class.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rbk_halted;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rbk_halt_timeout;
  input wire rbk_restore_timeout;
  input wire rbk_done;
  input wire rbk_resume;
  input wire cps_rd_valid;
  input wire [RDD_PAIR_W-1:0] cps_rd_pair;
  input wire [1:0] cps_rd_sbe;
  input wire [1:0] cps_rd_dbe;
  input wire rpl_mismatch;
  input wire vsb_wr_err_valid;
  input wire [RDD_PADDR_W-1:0] vsb_wr_err_addr;
  input wire vsb_wr_err_core;
  input wire stc_st_active;
  input wire stc_st_halt;
  input wire stc_st_busy;
  input wire stc_switch_irq;
  input wire stc_st_miss;
  input wire stc_st_rollback;
  input wire [3:0] stc_fault_clear;
  input wire stc_mode_req;
  input wire cfg_split_en;
  input wire [7:0] cfg_esc_count;
  input wire [31:0] cfg_esc_window;
  input wire [3:0] cfg_irq_en;
  input wire rbk_split_q;
  input wire rbk_switch_busy;
  output wire err_rollback_start;
  output wire err_uncorr;
  output wire err_freeze;
  output wire err_resync_start;
  output wire [RDD_CORE_W-1:0] err_resync_core;
  output wire err_mask_valid;
  output wire err_vote_mask_valid;
  output wire [RDD_CORE_W-1:0] err_mask_core;
  output wire err_switch_start;
  output wire err_switch_split;
  output wire [3:0] err_fault_status;
  output wire [31:0] err_first_info;
  output wire [RDD_PADDR_W-1:0] err_first_addr;
  output wire [31:0] err_last_info;
  output wire [RDD_PADDR_W-1:0] err_last_addr;
  output wire [31:0] err_cnt_rollback;
  output wire [31:0] err_cnt_mismatch;
  output wire [31:0] err_cnt_after;
  output wire [31:0] err_cnt_latent;
  output wire [31:0] err_cnt_wrerr;
  output wire [31:0] err_cnt_victim;
  output wire [31:0] err_cnt_close;
  output wire [31:0] err_cnt_resync;
  output wire [1:0] fault_recovered;
  output wire [1:0] fault_uncorr;
  output wire [1:0] fault_latent;
  output wire fault_irq;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_err_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_err_rst_n)
  );

  wire [3:0] rdd_err_set;
  wire rdd_err_evt_valid_q;
  wire rdd_err_evt_first_q;
  wire [31:0] rdd_err_evt_info_q;
  wire [RDD_PADDR_W-1:0] rdd_err_evt_addr_q;
  wire [1:0] rdd_err_inc_rollback;
  wire rdd_err_inc_resync_q;
  wire rdd_err_inc_mismatch_q;
  wire rdd_err_inc_after_q;
  wire [1:0] rdd_err_inc_latent_q;
  wire rdd_err_inc_wrerr_q;

  rdd_err_class u_class (
      .clk(clk),
      .rst_n(rdd_err_rst_n),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_vote_q(cmp_vote_q),
      .cmp_vote_core_q(cmp_vote_core_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_tag(sig_cmp_tag),
      .sig_cmp_vote(sig_cmp_vote),
      .sig_cmp_vote_core(sig_cmp_vote_core),
      .ivl_target_recoverable(ivl_target_recoverable),
      .ivl_target_tag(ivl_target_tag),
      .ivl_target_id(ivl_target_id),
      .ivl_head_valid(ivl_head_valid),
      .ivl_head_tag(ivl_head_tag),
      .ivl_head_recoverable(ivl_head_recoverable),
      .ivl_head_id(ivl_head_id),
      .ivl_head_advance(ivl_head_advance),
      .ivl_discarded(ivl_discarded),
      .ivl_resync_rollback(ivl_resync_rollback),
      .rbk_discard(rbk_discard),
      .rbk_busy(rbk_busy),
      .rbk_window(rbk_window),
      .rbk_halt_timeout(rbk_halt_timeout),
      .rbk_restore_timeout(rbk_restore_timeout),
      .rbk_done(rbk_done),
      .rbk_resume(rbk_resume),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_sbe(cps_rd_sbe),
      .cps_rd_dbe(cps_rd_dbe),
      .rpl_mismatch(rpl_mismatch),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr),
      .vsb_wr_err_core(vsb_wr_err_core),
      .stc_st_active(stc_st_active),
      .stc_st_halt(stc_st_halt),
      .stc_st_busy(stc_st_busy),
      .stc_st_miss(stc_st_miss),
      .stc_st_rollback(stc_st_rollback),
      .stc_mode_req(stc_mode_req),
      .cfg_split_en(cfg_split_en),
      .cfg_esc_count(cfg_esc_count),
      .cfg_esc_window(cfg_esc_window),
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .err_freeze(err_freeze),
      .err_resync_start(err_resync_start),
      .err_resync_core(err_resync_core),
      .err_mask_valid(err_mask_valid),
      .err_vote_mask_valid(err_vote_mask_valid),
      .err_mask_core(err_mask_core),
      .err_switch_start(err_switch_start),
      .err_switch_split(err_switch_split),
      .rdd_err_set(rdd_err_set),
      .rdd_err_evt_valid_q(rdd_err_evt_valid_q),
      .rdd_err_evt_first_q(rdd_err_evt_first_q),
      .rdd_err_evt_info_q(rdd_err_evt_info_q),
      .rdd_err_evt_addr_q(rdd_err_evt_addr_q),
      .rdd_err_inc_rollback(rdd_err_inc_rollback),
      .rdd_err_inc_resync_q(rdd_err_inc_resync_q),
      .rdd_err_inc_mismatch_q(rdd_err_inc_mismatch_q),
      .rdd_err_inc_after_q(rdd_err_inc_after_q),
      .rdd_err_inc_latent_q(rdd_err_inc_latent_q),
      .rdd_err_inc_wrerr_q(rdd_err_inc_wrerr_q)
  );

  rdd_err_log u_log (
      .clk(clk),
      .rst_n(rdd_err_rst_n),
      .rdd_err_evt_valid_q(rdd_err_evt_valid_q),
      .rdd_err_evt_first_q(rdd_err_evt_first_q),
      .rdd_err_evt_info_q(rdd_err_evt_info_q),
      .rdd_err_evt_addr_q(rdd_err_evt_addr_q),
      .rdd_err_inc_rollback(rdd_err_inc_rollback),
      .rdd_err_inc_resync_q(rdd_err_inc_resync_q),
      .rdd_err_inc_mismatch_q(rdd_err_inc_mismatch_q),
      .rdd_err_inc_after_q(rdd_err_inc_after_q),
      .rdd_err_inc_latent_q(rdd_err_inc_latent_q),
      .rdd_err_inc_wrerr_q(rdd_err_inc_wrerr_q),
      .ivl_victim_evt(ivl_victim_evt),
      .ivl_close_evt(ivl_close_evt),
      .err_first_info(err_first_info),
      .err_first_addr(err_first_addr),
      .err_last_info(err_last_info),
      .err_last_addr(err_last_addr),
      .err_cnt_rollback(err_cnt_rollback),
      .err_cnt_mismatch(err_cnt_mismatch),
      .err_cnt_after(err_cnt_after),
      .err_cnt_latent(err_cnt_latent),
      .err_cnt_wrerr(err_cnt_wrerr),
      .err_cnt_victim(err_cnt_victim),
      .err_cnt_close(err_cnt_close),
      .err_cnt_resync(err_cnt_resync)
  );

  wire rdd_err_fault_irq;

  rdd_err_fault u_fault (
      .clk(clk),
      .rst_n(rdd_err_rst_n),
      .rdd_err_set(rdd_err_set),
      .stc_fault_clear(stc_fault_clear),
      .cfg_irq_en(cfg_irq_en),
      .err_fault_status(err_fault_status),
      .fault_recovered(fault_recovered),
      .fault_uncorr(fault_uncorr),
      .fault_latent(fault_latent),
      .fault_irq(rdd_err_fault_irq)
  );

  // Switch done is a cause of the interrupt in rdd_stc's FAULT bit 4
  assign fault_irq = rdd_err_fault_irq | stc_switch_irq;

endmodule
