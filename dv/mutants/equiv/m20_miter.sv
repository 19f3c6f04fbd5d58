// Miter of the rollback sequencer with and without mutant m20
module m20_miter (
    clk,
    rst_n,
    err_rollback_start,
    err_uncorr,
    stg_main_halt_ack_q,
    stg_chk_halt_ack_q,
    stg_main_restore_ack_q,
    stg_chk_restore_ack_q,
    err_resync_start,
    stg_third_halt_ack_q,
    stg_third_restore_ack_q,
    ivl_target_valid,
    cps_wr_idle,
    cps_live_pc,
    cps_rd_valid,
    cps_rd_pair,
    cps_rd_value,
    rpl_head_excl,
    stc_st_halt,
    stc_boot_done,
    err_switch_start,
    err_switch_split,
    err_freeze,
    stg_core_idle,
    ivl_pending_cnt,
    vsb_all_drained,
    cfg_split_pc
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire err_rollback_start;
  input wire err_uncorr;
  input wire stg_main_halt_ack_q;
  input wire stg_chk_halt_ack_q;
  input wire stg_main_restore_ack_q;
  input wire stg_chk_restore_ack_q;
  input wire err_resync_start;
  input wire stg_third_halt_ack_q;
  input wire stg_third_restore_ack_q;
  input wire ivl_target_valid;
  input wire cps_wr_idle;
  input wire [RDD_XLEN-1:0] cps_live_pc;
  input wire cps_rd_valid;
  input wire [RDD_PAIR_W-1:0] cps_rd_pair;
  input wire [2*RDD_XLEN-1:0] cps_rd_value;
  input wire rpl_head_excl;
  input wire stc_st_halt;
  input wire stc_boot_done;
  input wire err_switch_start;
  input wire err_switch_split;
  input wire err_freeze;
  input wire stg_core_idle;
  input wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  input wire vsb_all_drained;
  input wire [RDD_XLEN-1:0] cfg_split_pc;

  wire orig_rbk_halt_req;
  wire orig_rbk_dc_inv;
  wire [1:0] orig_rbk_rst_we;
  wire [3:0] orig_rbk_rst_class;
  wire [9:0] orig_rbk_rst_index;
  wire [2*RDD_XLEN-1:0] orig_rbk_rst_value;
  wire orig_rbk_resume;
  wire [RDD_XLEN-1:0] orig_rbk_resume_pc;
  wire orig_rbk_resume_excl;
  wire orig_rbk_discard;
  wire orig_rbk_rd_valid;
  wire [RDD_PAIR_W-1:0] orig_rbk_rd_pair;
  wire orig_rbk_restore_live;
  wire orig_rbk_rewind;
  wire orig_rbk_busy;
  wire orig_rbk_window;
  wire orig_rbk_halted;
  wire orig_rbk_halt_timeout;
  wire orig_rbk_restore_timeout;
  wire orig_rbk_done;
  wire orig_rbk_split_q;
  wire orig_rbk_switch_busy;
  wire orig_rbk_switch_done;
  wire [RDD_XLEN-1:0] orig_rbk_chk_resume_pc;
  wire [1:0] orig_mode_split;

  wire mut_rbk_halt_req;
  wire mut_rbk_dc_inv;
  wire [1:0] mut_rbk_rst_we;
  wire [3:0] mut_rbk_rst_class;
  wire [9:0] mut_rbk_rst_index;
  wire [2*RDD_XLEN-1:0] mut_rbk_rst_value;
  wire mut_rbk_resume;
  wire [RDD_XLEN-1:0] mut_rbk_resume_pc;
  wire mut_rbk_resume_excl;
  wire mut_rbk_discard;
  wire mut_rbk_rd_valid;
  wire [RDD_PAIR_W-1:0] mut_rbk_rd_pair;
  wire mut_rbk_restore_live;
  wire mut_rbk_rewind;
  wire mut_rbk_busy;
  wire mut_rbk_window;
  wire mut_rbk_halted;
  wire mut_rbk_halt_timeout;
  wire mut_rbk_restore_timeout;
  wire mut_rbk_done;
  wire mut_rbk_split_q;
  wire mut_rbk_switch_busy;
  wire mut_rbk_switch_done;
  wire [RDD_XLEN-1:0] mut_rbk_chk_resume_pc;
  wire [1:0] mut_mode_split;

  rdd_rbk u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .stg_main_halt_ack_q(stg_main_halt_ack_q),
      .stg_chk_halt_ack_q(stg_chk_halt_ack_q),
      .stg_main_restore_ack_q(stg_main_restore_ack_q),
      .stg_chk_restore_ack_q(stg_chk_restore_ack_q),
      .err_resync_start(err_resync_start),
      .stg_third_halt_ack_q(stg_third_halt_ack_q),
      .stg_third_restore_ack_q(stg_third_restore_ack_q),
      .ivl_target_valid(ivl_target_valid),
      .cps_wr_idle(cps_wr_idle),
      .cps_live_pc(cps_live_pc),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value(cps_rd_value),
      .rpl_head_excl(rpl_head_excl),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .err_switch_start(err_switch_start),
      .err_switch_split(err_switch_split),
      .err_freeze(err_freeze),
      .stg_core_idle(stg_core_idle),
      .ivl_pending_cnt(ivl_pending_cnt),
      .vsb_all_drained(vsb_all_drained),
      .cfg_split_pc(cfg_split_pc),
      .rbk_halt_req(orig_rbk_halt_req),
      .rbk_dc_inv(orig_rbk_dc_inv),
      .rbk_rst_we(orig_rbk_rst_we),
      .rbk_rst_class(orig_rbk_rst_class),
      .rbk_rst_index(orig_rbk_rst_index),
      .rbk_rst_value(orig_rbk_rst_value),
      .rbk_resume(orig_rbk_resume),
      .rbk_resume_pc(orig_rbk_resume_pc),
      .rbk_resume_excl(orig_rbk_resume_excl),
      .rbk_discard(orig_rbk_discard),
      .rbk_rd_valid(orig_rbk_rd_valid),
      .rbk_rd_pair(orig_rbk_rd_pair),
      .rbk_restore_live(orig_rbk_restore_live),
      .rbk_rewind(orig_rbk_rewind),
      .rbk_busy(orig_rbk_busy),
      .rbk_window(orig_rbk_window),
      .rbk_halted(orig_rbk_halted),
      .rbk_halt_timeout(orig_rbk_halt_timeout),
      .rbk_restore_timeout(orig_rbk_restore_timeout),
      .rbk_done(orig_rbk_done),
      .rbk_split_q(orig_rbk_split_q),
      .rbk_switch_busy(orig_rbk_switch_busy),
      .rbk_switch_done(orig_rbk_switch_done),
      .rbk_chk_resume_pc(orig_rbk_chk_resume_pc),
      .mode_split(orig_mode_split)
  );

  rdd_rbk_m20 u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .stg_main_halt_ack_q(stg_main_halt_ack_q),
      .stg_chk_halt_ack_q(stg_chk_halt_ack_q),
      .stg_main_restore_ack_q(stg_main_restore_ack_q),
      .stg_chk_restore_ack_q(stg_chk_restore_ack_q),
      .err_resync_start(err_resync_start),
      .stg_third_halt_ack_q(stg_third_halt_ack_q),
      .stg_third_restore_ack_q(stg_third_restore_ack_q),
      .ivl_target_valid(ivl_target_valid),
      .cps_wr_idle(cps_wr_idle),
      .cps_live_pc(cps_live_pc),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value(cps_rd_value),
      .rpl_head_excl(rpl_head_excl),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .err_switch_start(err_switch_start),
      .err_switch_split(err_switch_split),
      .err_freeze(err_freeze),
      .stg_core_idle(stg_core_idle),
      .ivl_pending_cnt(ivl_pending_cnt),
      .vsb_all_drained(vsb_all_drained),
      .cfg_split_pc(cfg_split_pc),
      .rbk_halt_req(mut_rbk_halt_req),
      .rbk_dc_inv(mut_rbk_dc_inv),
      .rbk_rst_we(mut_rbk_rst_we),
      .rbk_rst_class(mut_rbk_rst_class),
      .rbk_rst_index(mut_rbk_rst_index),
      .rbk_rst_value(mut_rbk_rst_value),
      .rbk_resume(mut_rbk_resume),
      .rbk_resume_pc(mut_rbk_resume_pc),
      .rbk_resume_excl(mut_rbk_resume_excl),
      .rbk_discard(mut_rbk_discard),
      .rbk_rd_valid(mut_rbk_rd_valid),
      .rbk_rd_pair(mut_rbk_rd_pair),
      .rbk_restore_live(mut_rbk_restore_live),
      .rbk_rewind(mut_rbk_rewind),
      .rbk_busy(mut_rbk_busy),
      .rbk_window(mut_rbk_window),
      .rbk_halted(mut_rbk_halted),
      .rbk_halt_timeout(mut_rbk_halt_timeout),
      .rbk_restore_timeout(mut_rbk_restore_timeout),
      .rbk_done(mut_rbk_done),
      .rbk_split_q(mut_rbk_split_q),
      .rbk_switch_busy(mut_rbk_switch_busy),
      .rbk_switch_done(mut_rbk_switch_done),
      .rbk_chk_resume_pc(mut_rbk_chk_resume_pc),
      .mode_split(mut_mode_split)
  );

  // Reset in the first cycle, free after it
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @(*) begin
    if (first) assume (!rst_n);
  end

  // Every output in every cycle
  always @(*) begin
    assert (orig_rbk_halt_req == mut_rbk_halt_req);
    assert (orig_rbk_dc_inv == mut_rbk_dc_inv);
    assert (orig_rbk_rst_we == mut_rbk_rst_we);
    assert (orig_rbk_rst_class == mut_rbk_rst_class);
    assert (orig_rbk_rst_index == mut_rbk_rst_index);
    assert (orig_rbk_rst_value == mut_rbk_rst_value);
    assert (orig_rbk_resume == mut_rbk_resume);
    assert (orig_rbk_resume_pc == mut_rbk_resume_pc);
    assert (orig_rbk_resume_excl == mut_rbk_resume_excl);
    assert (orig_rbk_discard == mut_rbk_discard);
    assert (orig_rbk_rd_valid == mut_rbk_rd_valid);
    assert (orig_rbk_rd_pair == mut_rbk_rd_pair);
    assert (orig_rbk_restore_live == mut_rbk_restore_live);
    assert (orig_rbk_rewind == mut_rbk_rewind);
    assert (orig_rbk_busy == mut_rbk_busy);
    assert (orig_rbk_window == mut_rbk_window);
    assert (orig_rbk_halted == mut_rbk_halted);
    assert (orig_rbk_halt_timeout == mut_rbk_halt_timeout);
    assert (orig_rbk_restore_timeout == mut_rbk_restore_timeout);
    assert (orig_rbk_done == mut_rbk_done);
    assert (orig_rbk_split_q == mut_rbk_split_q);
    assert (orig_rbk_switch_busy == mut_rbk_switch_busy);
    assert (orig_rbk_switch_done == mut_rbk_switch_done);
    assert (orig_rbk_chk_resume_pc == mut_rbk_chk_resume_pc);
    assert (orig_mode_split == mut_mode_split);
  end

  // Strengthening, proved with the outputs. Every flop of the two copies is equal in every
  // cycle, except the mutated one, which must be equal whenever the schedule reads it.
  always @(*) begin
    if (u_orig.rdd_rbk_state_q == u_orig.ST_RESTORE)
      assert (u_orig.rdd_rbk_step_q == u_mut.rdd_rbk_step_q);
    assert (u_orig.u_rst_stage.rst_q == u_mut.u_rst_stage.rst_q);
    assert (u_orig.rdd_rbk_state_q == u_mut.rdd_rbk_state_q);
    assert (u_orig.rdd_rbk_test_q == u_mut.rdd_rbk_test_q);
    assert (u_orig.rdd_rbk_halt_timer_q == u_mut.rdd_rbk_halt_timer_q);
    assert (u_orig.rdd_rbk_restore_timer_q == u_mut.rdd_rbk_restore_timer_q);
    assert (u_orig.rdd_rbk_main_seen_q == u_mut.rdd_rbk_main_seen_q);
    assert (u_orig.rdd_rbk_chk_seen_q == u_mut.rdd_rbk_chk_seen_q);
    assert (u_orig.rdd_rbk_main_seen_old_q == u_mut.rdd_rbk_main_seen_old_q);
    assert (u_orig.rdd_rbk_main_owed_q == u_mut.rdd_rbk_main_owed_q);
    assert (u_orig.rdd_rbk_chk_owed_q == u_mut.rdd_rbk_chk_owed_q);
    assert (u_orig.rdd_rbk_fall_age_q == u_mut.rdd_rbk_fall_age_q);
    assert (u_orig.rdd_rbk_main_low_q == u_mut.rdd_rbk_main_low_q);
    assert (u_orig.rdd_rbk_chk_low_q == u_mut.rdd_rbk_chk_low_q);
    assert (u_orig.rdd_rbk_halt_q == u_mut.rdd_rbk_halt_q);
    assert (u_orig.rdd_rbk_discard_q == u_mut.rdd_rbk_discard_q);
    assert (u_orig.rdd_rbk_dc_inv_q == u_mut.rdd_rbk_dc_inv_q);
    assert (u_orig.rdd_rbk_rd_valid_q == u_mut.rdd_rbk_rd_valid_q);
    assert (u_orig.rdd_rbk_rd_pair_q == u_mut.rdd_rbk_rd_pair_q);
    assert (u_orig.rdd_rbk_live_q == u_mut.rdd_rbk_live_q);
    assert (u_orig.rdd_rbk_resume_q == u_mut.rdd_rbk_resume_q);
    assert (u_orig.rdd_rbk_done_q == u_mut.rdd_rbk_done_q);
    assert (u_orig.rdd_rbk_busy_q == u_mut.rdd_rbk_busy_q);
    assert (u_orig.rdd_rbk_window_q == u_mut.rdd_rbk_window_q);
    assert (u_orig.rdd_rbk_halted_q == u_mut.rdd_rbk_halted_q);
    assert (u_orig.rdd_rbk_halt_to_q == u_mut.rdd_rbk_halt_to_q);
    assert (u_orig.rdd_rbk_restore_to_q == u_mut.rdd_rbk_restore_to_q);
    assert (u_orig.rdd_rbk_resume_pc_q == u_mut.rdd_rbk_resume_pc_q);
    assert (u_orig.rdd_rbk_switch_q == u_mut.rdd_rbk_switch_q);
    assert (u_orig.rdd_rbk_to_split_q == u_mut.rdd_rbk_to_split_q);
    assert (u_orig.rdd_rbk_split_q == u_mut.rdd_rbk_split_q);
    assert (u_orig.rdd_rbk_resumed_q == u_mut.rdd_rbk_resumed_q);
    assert (u_orig.rdd_rbk_resumed_old_q == u_mut.rdd_rbk_resumed_old_q);
    assert (u_orig.rdd_rbk_done_owed_q == u_mut.rdd_rbk_done_owed_q);
    assert (u_orig.rdd_rbk_sw_busy_q == u_mut.rdd_rbk_sw_busy_q);
    assert (u_orig.rdd_rbk_sw_done_q == u_mut.rdd_rbk_sw_done_q);
    assert (u_orig.rdd_rbk_mode_p_q == u_mut.rdd_rbk_mode_p_q);
    assert (u_orig.rdd_rbk_mode_n_q == u_mut.rdd_rbk_mode_n_q);
  end

  generate
    if (RDD_CORES == 3) begin : g_triple
      always @(*) begin
        assert (u_orig.g_triple.third_seen_q == u_mut.g_triple.third_seen_q);
        assert (u_orig.g_triple.third_owed_q == u_mut.g_triple.third_owed_q);
        assert (u_orig.g_triple.third_low_q == u_mut.g_triple.third_low_q);
        assert (u_orig.g_triple.main_seen_old2_q == u_mut.g_triple.main_seen_old2_q);
        assert (u_orig.g_triple.resync_q == u_mut.g_triple.resync_q);
        assert (u_orig.g_triple.age_q == u_mut.g_triple.age_q);
        assert (u_orig.g_triple.settled_q == u_mut.g_triple.settled_q);
      end
    end
  endgenerate

endmodule
