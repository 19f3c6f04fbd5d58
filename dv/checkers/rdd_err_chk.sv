// Bound checker of error classification and fault outputs
module rdd_err_chk (
    input wire clk,
    input wire rst_n,
    input wire rbk_busy,
    input wire [7:0] ivl_target_id,
    input wire ivl_head_valid,
    input wire [7:0] ivl_head_id,
    input wire ivl_head_advance,
    input wire err_rollback_start,
    input wire err_uncorr,
    input wire err_freeze,
    input wire err_resync_start,
    input wire [1:0] err_resync_core,
    input wire err_mask_valid,
    input wire err_vote_mask_valid,
    input wire rbk_resume,
    input wire [1:0] err_mask_core,
    input wire [3:0] err_fault_status,
    input wire [31:0] err_first_info,
    input wire [39:0] err_first_addr,
    input wire [31:0] err_cnt_rollback,
    input wire [31:0] err_cnt_mismatch,
    input wire [31:0] err_cnt_after,
    input wire [31:0] err_cnt_latent,
    input wire [31:0] err_cnt_wrerr,
    input wire [31:0] err_cnt_victim,
    input wire [31:0] err_cnt_close,
    input wire [1:0] fault_recovered,
    input wire [1:0] fault_uncorr,
    input wire [1:0] fault_latent,
    input wire err_switch_start,
    input wire err_switch_split,
    input wire rbk_split_q,
    input wire rbk_switch_busy,
    input wire stc_st_halt,
    input wire stc_st_active,
    input wire stc_st_rollback,
    input wire ivl_target_recoverable
);

  `include "rdd_defs.vh"

  function automatic [1:0] rail(input bit on);
    rail = on ? RDD_RAIL_ON : RDD_RAIL_OFF;
  endfunction

  // Dual-rail pairs
  ast_rail_recovered :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_recovered == RDD_RAIL_ON || fault_recovered == RDD_RAIL_OFF);
  ast_rail_uncorr :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_uncorr == RDD_RAIL_ON || fault_uncorr == RDD_RAIL_OFF);
  ast_rail_latent :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_latent == RDD_RAIL_ON || fault_latent == RDD_RAIL_OFF);
  ast_rail_status :
  assert property (@(posedge clk) disable iff (!rst_n) fault_recovered == rail(
      err_fault_status[RDD_FAULT_RECOVERED]
  ) && fault_uncorr == rail(
      err_fault_status[RDD_FAULT_UNCORR]
  ) && fault_latent == rail(
      err_fault_status[RDD_FAULT_LATENT]
  ));

  // Rollback start and uncorrectable
  ast_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_rollback_start |-> !rbk_busy && !err_uncorr);
  ast_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) err_rollback_start |=> !err_rollback_start);
  // A rollback that a requested self-test asks for sets no status bit
  ast_start_status :
  assert property (@(posedge clk) disable iff (!rst_n) err_rollback_start |-> err_freeze && (
      err_fault_status[RDD_FAULT_RECOVERED] || $past(
      stc_st_rollback
  )));
  ast_start_counted :
  assert property (@(posedge clk) disable iff (!rst_n) err_rollback_start |=> (err_cnt_rollback > $past(
      err_cnt_rollback
  ) || $past(
      err_cnt_rollback
  ) == 32'hFFFF_FFFF));

  // The self-test's rollback starts unless the pair is uncorrectable or a recovery runs or
  // starts in the same cycle
  ast_st_rollback_start :
  assert property (@(posedge clk) disable iff (!rst_n) (stc_st_rollback && ivl_target_recoverable &&
      !err_uncorr && !rbk_busy && !err_rollback_start && !err_resync_start && !err_switch_start) |=>
      (err_rollback_start || err_resync_start || err_uncorr));
  // Resynchronization start and mask (triple build, always low in the dual build)
  ast_resync_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) err_resync_start |=> !err_resync_start);
  ast_resync_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_resync_start |-> !rbk_busy && !err_uncorr && !err_rollback_start);
  ast_resync_trailing :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_resync_start |-> err_resync_core == RDD_CORE_CHK || err_resync_core == RDD_CORE_THIRD);
  ast_resync_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_resync_start |-> err_mask_valid && err_mask_core == err_resync_core);
  ast_mask_core_stable :
  assert property (@(posedge clk) disable iff (!rst_n) err_mask_valid && $past(
      err_mask_valid
  ) |-> $stable(
      err_mask_core
  ));
  ast_mask_only_triple :
  assert property (@(posedge clk) disable iff (!rst_n) RDD_CORES == 3 || !err_mask_valid);
  // rdd_cmp votes a cycle ahead of the reported cycle, so its mask ends in the cycle of
  // rbk_resume and the reported mask one cycle later, at the main core's resume
  ast_vote_mask :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> err_vote_mask_valid == (err_mask_valid && !$past(
      rbk_resume
  )));

  ast_uncorr_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) err_uncorr |=> err_uncorr);
  ast_uncorr_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) err_uncorr |-> err_freeze);
  ast_uncorr_status :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      err_uncorr
  ) |-> err_fault_status[RDD_FAULT_UNCORR]);

  // Switch start: a pulse towards the other mode, never beside a rollback start, a self-test
  // or a running switch, and never while uncorrectable
  ast_switch_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) err_switch_start |=> !err_switch_start);
  ast_switch_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_switch_start |-> !err_rollback_start && !err_uncorr && !rbk_switch_busy && !stc_st_active
      && !$past(
      stc_st_halt
  ));
  ast_switch_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_switch_start |-> err_switch_split != rbk_split_q);
  ast_switch_dual :
  assert property (@(posedge clk) disable iff (!rst_n) RDD_CORES == 2 || !err_switch_start);
  ast_switch_no_rollback :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_switch_busy || rbk_split_q |-> !err_rollback_start);

  // During a switch the pending results count until the first classified difference, so
  // err_freeze stays low until then. Counters move two cycles after the detection and the
  // freeze one cycle after it.
  logic sw_run_q;
  logic [31:0] sw_mismatch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_run_q <= 1'b0;
      sw_mismatch_q <= 32'd0;
    end else begin
      if (err_switch_start) begin
        sw_run_q <= 1'b1;
        sw_mismatch_q <= err_cnt_mismatch;
      end else if (!rbk_switch_busy) begin
        sw_run_q <= 1'b0;
      end
    end
  end

  ast_switch_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) sw_run_q && $past(
      sw_run_q
  ) && !err_uncorr && err_cnt_mismatch == sw_mismatch_q &&
      sw_mismatch_q != 32'hFFFF_FFFF |-> !$past(
      err_freeze
  ))
  else $error("rdd_err: freeze during a switch before any difference was classified");

  // Split mode has no compare. The mode is split from D+1 of a switch to split to D of the
  // switch back. Outputs driven up to the first D are reported up to D+2, the switch back
  // reports outputs driven from its D+2 on, and counters change two cycles after the report,
  // so the count holds from D+5 of the switch to split to D+5 of the switch back.
  ast_split_no_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 5
  ) && ($past(
      rbk_split_q, 4
  ) || $past(
      rbk_split_q, 5
  )) |-> err_cnt_mismatch == $past(
      err_cnt_mismatch
  ));

  // The repeat rule takes the head's id as the target a match makes, which
  // counts one up exactly when the head's interval retired an instruction
  ast_head_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_head_valid |-> ivl_head_id == ivl_target_id + 8'(ivl_head_advance));

  // Records and counters
  ast_first_kept :
  assert property (@(posedge clk) disable iff (!rst_n) err_first_info != 32'd0 |=> $stable(
      err_first_info
  ) && $stable(
      err_first_addr
  ));
  ast_counters_grow :
  assert property (@(posedge clk) disable iff (!rst_n) err_cnt_rollback >= $past(
      err_cnt_rollback
  ) && err_cnt_mismatch >= $past(
      err_cnt_mismatch
  ) && err_cnt_after >= $past(
      err_cnt_after
  ) && err_cnt_latent >= $past(
      err_cnt_latent
  ) && err_cnt_wrerr >= $past(
      err_cnt_wrerr
  ) && err_cnt_victim >= $past(
      err_cnt_victim
  ) && err_cnt_close >= $past(
      err_cnt_close
  ));

endmodule

bind rdd_err rdd_err_chk u_err_chk (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_err_rst_n),
    .rbk_busy(rbk_busy),
    .ivl_target_id(ivl_target_id),
    .ivl_head_valid(ivl_head_valid),
    .ivl_head_id(ivl_head_id),
    .ivl_head_advance(ivl_head_advance),
    .err_rollback_start(err_rollback_start),
    .err_uncorr(err_uncorr),
    .err_freeze(err_freeze),
    .err_resync_start(err_resync_start),
    .err_resync_core(err_resync_core),
    .err_mask_valid(err_mask_valid),
    .err_vote_mask_valid(err_vote_mask_valid),
    .rbk_resume(rbk_resume),
    .err_mask_core(err_mask_core),
    .err_fault_status(err_fault_status),
    .err_first_info(err_first_info),
    .err_first_addr(err_first_addr),
    .err_cnt_rollback(err_cnt_rollback),
    .err_cnt_mismatch(err_cnt_mismatch),
    .err_cnt_after(err_cnt_after),
    .err_cnt_latent(err_cnt_latent),
    .err_cnt_wrerr(err_cnt_wrerr),
    .err_cnt_victim(err_cnt_victim),
    .err_cnt_close(err_cnt_close),
    .fault_recovered(fault_recovered),
    .fault_uncorr(fault_uncorr),
    .fault_latent(fault_latent),
    .err_switch_start(err_switch_start),
    .err_switch_split(err_switch_split),
    .rbk_split_q(rbk_split_q),
    .rbk_switch_busy(rbk_switch_busy),
    .stc_st_halt(stc_st_halt),
    .stc_st_active(stc_st_active),
    .stc_st_rollback(stc_st_rollback),
    .ivl_target_recoverable(ivl_target_recoverable)
);
