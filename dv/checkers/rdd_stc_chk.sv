// Bound checker of rdd_stc
module rdd_stc_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    cfg_ivl_len,
    cfg_reserve,
    cfg_idle_close,
    cfg_esc_count,
    cfg_esc_window,
    cfg_irq_en,
    stc_cmp_inject,
    stc_sig_test,
    stc_st_active,
    stc_st_halt,
    stc_boot_done,
    stc_st_miss,
    stc_st_end,
    stc_fault_clear,
    lock,
    stc_cmp_inject_core,
    stc_sig_test_core,
    cmp_mismatch_q,
    cmp_main_out_q,
    cmp_vote_q,
    cmp_vote_core_q,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_vote,
    sig_cmp_vote_core,
    err_mask_valid,
    err_mask_core,
    err_cnt_resync,
    err_rollback_start,
    err_uncorr,
    ivl_target_recoverable,
    rbk_split_q,
    rbk_switch_busy,
    rbk_switch_done,
    err_switch_start,
    cfg_split_en,
    cfg_split_pc,
    stc_mode_req,
    stc_st_busy,
    stc_ret_hold,
    stc_st_rollback,
    rbk_busy,
    stg_main_valid_r1,
    stg_main_cont_r1,
    ivl_mid_instr,
    stc_switch_irq,
    irq_en,
    switch_done_q,
    cnt_switch,
    st_request,
    st_busy,
    st_done,
    st_cmp_detect,
    st_sig_detect,
    st_third_cmp_detect,
    st_third_sig_detect,
    st_main_cmp_detect,
    st_main_sig_detect,
    st_vote
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [RDD_APB_ADDR_W-1:0] paddr;
  input wire [RDD_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [RDD_APB_DATA_W-1:0] prdata;
  input wire pready;
  input wire pslverr;
  input wire [10:0] cfg_ivl_len;
  input wire [7:0] cfg_reserve;
  input wire [15:0] cfg_idle_close;
  input wire [7:0] cfg_esc_count;
  input wire [31:0] cfg_esc_window;
  input wire [3:0] cfg_irq_en;
  input wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  input wire stc_sig_test;
  input wire stc_st_active;
  input wire stc_st_halt;
  input wire stc_boot_done;
  input wire stc_st_miss;
  input wire stc_st_end;
  input wire [3:0] stc_fault_clear;
  input wire lock;
  input wire [RDD_CORE_W-1:0] stc_cmp_inject_core;
  input wire [RDD_CORE_W-1:0] stc_sig_test_core;
  input wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  input wire [RDD_CMP_GROUPS-1:0] cmp_main_out_q;
  input wire [1:0] cmp_vote_q;
  input wire [RDD_CORE_W-1:0] cmp_vote_core_q;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [1:0] sig_cmp_vote;
  input wire [RDD_CORE_W-1:0] sig_cmp_vote_core;
  input wire err_mask_valid;
  input wire [RDD_CORE_W-1:0] err_mask_core;
  input wire [31:0] err_cnt_resync;
  input wire err_rollback_start;
  input wire err_uncorr;
  input wire ivl_target_recoverable;
  input wire rbk_split_q;
  input wire rbk_switch_busy;
  input wire rbk_switch_done;
  input wire err_switch_start;
  input wire cfg_split_en;
  input wire [RDD_XLEN-1:0] cfg_split_pc;
  input wire stc_mode_req;
  input wire stc_st_busy;
  input wire stc_ret_hold;
  input wire stc_st_rollback;
  input wire rbk_busy;
  input wire [1:0] stg_main_valid_r1;
  input wire [1:0] stg_main_cont_r1;
  input wire ivl_mid_instr;
  input wire stc_switch_irq;
  input wire [RDD_FAULT_BITS-1:0] irq_en;
  input wire switch_done_q;
  input wire [31:0] cnt_switch;
  input wire st_request;
  input wire st_busy;
  input wire st_done;
  input wire [RDD_CMP_GROUPS-1:0] st_cmp_detect;
  input wire st_sig_detect;
  input wire [RDD_CMP_GROUPS-1:0] st_third_cmp_detect;
  input wire st_third_sig_detect;
  input wire [RDD_CMP_GROUPS-1:0] st_main_cmp_detect;
  input wire st_main_sig_detect;
  input wire [RDD_APB_DATA_W-1:0] st_vote;

  wire [144:0] config_word = {
    cfg_ivl_len,
    cfg_reserve,
    cfg_idle_close,
    cfg_esc_count,
    cfg_esc_window,
    irq_en,
    cfg_split_en,
    cfg_split_pc
  };
  wire write_done = psel && penable && pready && pwrite;

  // APB host side
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable) |-> $past(
      psel && !(penable && pready)
  ));

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable) |-> ($stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )));

  // APB slave side
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> (rst_n && psel && penable));

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_read_data_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) (prdata != '0) |-> (pready && !pwrite));

  // Lock
  a_lock_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(lock) |-> lock);

  a_config_locked :
  assert property (@(posedge clk) disable iff (!rst_n) $past(lock) |-> $stable(config_word));

  a_config_written :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      config_word
  ) |-> $past(
      write_done && !pslverr
  ));

  a_failed_write_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n) (write_done && pslverr) |=> ($stable(
      config_word
  ) && $stable(
      lock
  )));

  // The clear is driven in the access phase of its own write
  a_fault_clear_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) (stc_fault_clear != 4'd0) |->
      (write_done && !pslverr && paddr == RDD_REG_FAULT && stc_fault_clear == pwdata[3:0]));

  // Split mode registers
  wire mode_write = write_done && !pslverr && paddr == RDD_REG_MODE;
  wire fault_write = write_done && !pslverr && paddr == RDD_REG_FAULT;

  a_irq_en_low :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_irq_en == irq_en[3:0]);

  a_split_pc_even :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_split_pc[0]);

  a_split_dual_only :
  assert property (@(posedge clk) disable iff (!rst_n) (RDD_CORES == 3) |-> !cfg_split_en && !stc_mode_req);

  a_mode_written :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      stc_mode_req
  ) |-> $past(
      mode_write && !err_uncorr
  ));

  a_mode_split_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) (write_done && paddr == RDD_REG_MODE &&
      pwdata[0] && !pslverr) |-> ($past(
      cfg_split_en && ivl_target_recoverable
  ) && RDD_CORES == 2));

  a_mode_zero_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) (write_done && paddr == RDD_REG_MODE &&
      pstrb == 4'hF && !pwdata[0]) |-> !pslverr);

  a_test_refused_in_split :
  assert property (@(posedge clk) disable iff (!rst_n) (write_done && paddr == RDD_REG_CTRL &&
      pwdata[0] && stc_mode_req) |-> pslverr);

  // Switch done status, counter and interrupt
  a_switch_done_set :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_switch_done |=> switch_done_q);

  a_switch_done_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      switch_done_q
  ) |-> $past(
      fault_write && pwdata[RDD_FAULT_SWITCH] && !rbk_switch_done
  ));

  a_switch_done_only_set :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      switch_done_q
  ) |-> $past(
      rbk_switch_done
  ));

  a_cnt_switch :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_switch == $past(
      cnt_switch
  ) + 32'(($past(
      rbk_switch_done
  ) && $past(
      cnt_switch
  ) != 32'hFFFF_FFFF)));

  a_switch_irq :
  assert property (@(posedge clk) disable iff (!rst_n) stc_switch_irq == (switch_done_q && $past(
      irq_en[RDD_FAULT_SWITCH]
  )));

  // Self-test beside a switch
  // rdd_err starts a switch only from a cycle in which stc_st_busy is low, and a requested test
  // raises its halt only from a cycle with no switch started, running or done to split mode.
  a_switch_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) err_switch_start |-> !$past(stc_st_busy));

  a_test_halt_in_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      stc_st_halt
  ) |-> !$past(
      rbk_split_q || rbk_switch_busy || err_switch_start
  ));

  a_test_active_in_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
      stc_st_active |-> !rbk_split_q && !rbk_switch_busy);

  a_busy_covers_halt :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_halt |-> stc_st_busy);

  // Whole instructions at a requested test's halt
  // The r1 records of cycle c are those retired at the main port in c-1, and ivl_mid_instr holds
  // the continued flag of the newest one before them. No record retires from the cycle the halt
  // is raised until the test resumes, and the newest one retired before it is not continued,
  // unless the hold has used up its releases with a recovery target.
  wire newest_continued = stg_main_valid_r1[1] ? stg_main_cont_r1[1] :
      stg_main_valid_r1[0] ? stg_main_cont_r1[0] : ivl_mid_instr;

  a_test_halt_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_halt |=> (stg_main_valid_r1 == 2'b00));

  a_hold_covers_halt :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_halt |-> stc_ret_hold);

  // Releases of a request's hold
  // A hold opens when stc_ret_hold rises without the halt, in W+1 of the request, and lasts until
  // the halt or until stc_ret_hold has been low for two cycles in a row. A single cycle low in
  // between is a release, which raises ready at the main port one cycle later. A rollback holds
  // ready itself, and a request still waiting after it counts its releases afresh. After the last
  // release the first held cycle decides: with a target the halt follows, and without one the
  // request is dropped. A request that arrives in the drop cycle or the one after it starts a
  // hold of its own, which never releases before its own W+3.
  localparam int BOUND_CYCLES = 3 * RDD_ST_RELEASES + 2;
  logic hold_q;
  logic ret_hold_q;
  logic halt_q;
  int unsigned releases_q;
  int unsigned hold_age_q;
  logic hold_target_q;
  logic hold_clean_q;
  logic drop_q;
  int unsigned request_age_q;

  wire recovery_now = rbk_busy || err_rollback_start || err_mask_valid || err_uncorr;
  wire switch_now = rbk_split_q || rbk_switch_busy || err_switch_start;
  // A hold also ends, with no release, at a drop, when the pair turns uncorrectable and when a
  // switch starts
  wire release_now = hold_q && !stc_ret_hold && ret_hold_q && !stc_st_halt && !drop_q &&
      !err_uncorr && !switch_now;
  wire hold_now = (stc_ret_hold && !stc_st_halt) || release_now;
  wire hold_start = hold_now && (!hold_q || drop_q);
  wire [31:0] hold_age = hold_start ? 32'd0 : hold_age_q;
  wire hold_target = ivl_target_recoverable && (hold_start || hold_target_q);
  wire hold_clean = !recovery_now && (hold_start || hold_clean_q);
  wire spent = hold_q && ret_hold_q && !stc_st_halt && releases_q >= RDD_ST_RELEASES;
  wire drop_now = spent && newest_continued && !ivl_target_recoverable && !recovery_now;

  // Cycles since the latest request that found no hold to join
  wire request_fresh = st_request && (!hold_q || drop_q || drop_now);
  wire [31:0] request_age = request_fresh ? 32'd0 : request_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      ret_hold_q <= 1'b0;
      halt_q <= 1'b0;
      releases_q <= 0;
      hold_age_q <= 0;
      hold_target_q <= 1'b0;
      hold_clean_q <= 1'b0;
      drop_q <= 1'b0;
      request_age_q <= 0;
    end else begin
      hold_q <= hold_now;
      ret_hold_q <= stc_ret_hold;
      halt_q <= stc_st_halt;
      hold_age_q <= hold_age + 1;
      hold_target_q <= hold_target;
      hold_clean_q <= hold_clean;
      drop_q <= drop_now;
      request_age_q <= (request_age < 3) ? request_age + 1 : 3;
      if (hold_start || rbk_busy || drop_now) releases_q <= 0;
      else if (release_now) releases_q <= releases_q + 1;
    end
  end

  // No release follows the last one while the hold lasts, outside a recovery
  a_release_count :
  assert property (@(posedge clk) disable iff (!rst_n) (release_now && !rbk_busy &&
      !err_mask_valid) |-> releases_q < RDD_ST_RELEASES);

  // Ready falls in W+2 of a request at the main port and rises again in W+4 at the earliest
  a_release_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) (release_now && !rbk_busy) |->
      request_age >= 2);

  // With a target throughout and no recovery beside it, the halt rises by the bound's cycle
  a_halt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_now && hold_target && hold_clean) |->
      (hold_age < BOUND_CYCLES));

  // The deciding cycle takes a target seen in it, even beside a recovery that has just started
  a_bound_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (spent && ivl_target_recoverable &&
      !err_uncorr) |=> stc_st_halt);

  // Without a target, and with no recovery started by then, the request is dropped in the
  // deciding cycle. The next cycle has no halt and st_done low, st_busy shows only a request
  // that arrived in the drop cycle, and retirement stays held only for that one or for a request
  // arriving in the next cycle itself.
  a_drop_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) drop_now |=> (!stc_st_halt && !st_done &&
      st_busy == $past(
      st_request
  )));

  a_drop_hold :
  assert property (@(posedge clk) disable iff (!rst_n) drop_now |=> (stc_ret_hold == (($past(
      st_request
  ) || st_request) && !err_uncorr && !switch_now)));

  // st_done falls only at a drop
  a_done_falls_at_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(st_done) |-> $past(drop_now));

  // Inside an instruction the halt may rise only at the bound, or with a rollback already
  // started, whose discard drops the part-retired instruction
  a_test_halt_whole :
  assert property (@(posedge clk) disable iff (!rst_n) ($rose(
      stc_st_halt
  ) && !(releases_q >= RDD_ST_RELEASES && $past(
      ivl_target_recoverable
  )) && !$past(
      err_rollback_start || rbk_busy
  )) |=> !newest_continued);

  // Halt inside an instruction
  // No test starts while the main core stands inside an instruction. The start cycle asks for
  // the rollback instead, once, unless a rollback or recovery has started by then. A halt that
  // rises while a rollback runs needs no request, because that rollback's discard drops the
  // part-retired instruction.
  logic inside_q;
  logic halt_rose_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 1'b0;
      halt_rose_q <= 1'b0;
    end else begin
      halt_rose_q <= stc_st_halt && !halt_q;
      if (!stc_st_halt || err_rollback_start || err_mask_valid) inside_q <= 1'b0;
      else if (halt_rose_q && newest_continued && !rbk_busy) inside_q <= 1'b1;
    end
  end

  a_no_test_inside :
  assert property (@(posedge clk) disable iff (!rst_n) (stc_boot_done && $rose(
      stc_st_active
  )) |-> !inside_q);

  a_rollback_request :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_rollback |-> (inside_q &&
      stc_st_halt && !stc_st_active && !err_rollback_start && !err_mask_valid));

  a_rollback_request_once :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_rollback |=> !stc_st_rollback);

  a_rollback_request_after_boot :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_rollback |-> stc_boot_done);

  // Self-test outputs
  a_inject_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stc_cmp_inject != '0) |-> (stc_st_active && $onehot(
      stc_cmp_inject
  )));

  a_sig_test_active :
  assert property (@(posedge clk) disable iff (!rst_n) stc_sig_test |-> stc_st_active);

  a_requested_test_halted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stc_st_active && stc_boot_done) |-> stc_st_halt);

  a_end_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_end |-> (!stc_st_active && $past(
      stc_st_active
  )) ##1 !stc_st_end);

  a_miss_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_miss |-> stc_st_end);

  a_boot_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(stc_boot_done) |-> stc_boot_done);

  // Self-test schedule
  // Group steps of CMP_STEP cycles, each group on every core's copy in turn (checker, third,
  // main; the checker only in the dual build), then one signature step per core in the same
  // order, then the end pulse. The length of a run never varies.
  localparam CMP_STEP = 4;
  localparam CMP_FLAG = 2;
  localparam SIG_STEP = RDD_SIG_TEST_LAT + 2;
  localparam STEP_CORES = (RDD_CORES == 3) ? 3 : 1;
  localparam RUN_CYCLES = 1 + RDD_CMP_GROUPS * STEP_CORES * CMP_STEP + STEP_CORES * SIG_STEP;
  localparam [RDD_CMP_GROUPS-1:0] GROUP_FIRST = 1;
  localparam [RDD_CMP_GROUPS-1:0] GROUP_LAST = 1 << (RDD_CMP_GROUPS - 1);
  localparam [RDD_CORE_W-1:0] CORE_LAST = (RDD_CORES == 3) ? RDD_CORE_MAIN : RDD_CORE_CHK;

  function automatic logic [RDD_CORE_W-1:0] next_core(input logic [RDD_CORE_W-1:0] core);
    if (RDD_CORES != 3) return RDD_CORE_CHK;
    case (core)
      RDD_CORE_CHK: return RDD_CORE_THIRD;
      RDD_CORE_THIRD: return RDD_CORE_MAIN;
      default: return RDD_CORE_CHK;
    endcase
  endfunction

  wire inject_any = (stc_cmp_inject != '0);

  // A requested start is given back in its lead cycle, the first with the mask up, exactly when
  // rdd_err has just started a recovery or found the pair uncorrectable. The boot run always goes on.
  wire give_back = stc_boot_done && (err_rollback_start || err_mask_valid || err_uncorr);

  a_lead_given_back :
  assert property (@(posedge clk) disable iff (!rst_n) ($rose(
      stc_st_active
  ) && give_back) |=> (!stc_st_active && stc_cmp_inject == '0 && !stc_st_end));

  a_lead_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ($rose(
      stc_st_active
  ) && !give_back) |=> stc_st_active);

  a_first_inject :
  assert property (@(posedge clk) disable iff (!rst_n) ($rose(
      stc_st_active
  ) && !give_back) |=> (stc_cmp_inject == GROUP_FIRST && stc_cmp_inject_core == RDD_CORE_CHK));

  a_run_length :
  assert property (@(posedge clk) disable iff (!rst_n) ($rose(
      stc_st_active
  ) && !give_back) |-> ##RUN_CYCLES stc_st_end);

  a_inject_step :
  assert property (@(posedge clk) disable iff (!rst_n) inject_any |-> ##CMP_STEP (inject_any || stc_sig_test));

  a_inject_order :
  assert property (@(posedge clk) disable iff (!rst_n) (inject_any && $past(
      inject_any, CMP_STEP
  )) |-> (stc_cmp_inject_core == next_core(
      $past(stc_cmp_inject_core, CMP_STEP)
  )) && (stc_cmp_inject == (($past(
      stc_cmp_inject_core, CMP_STEP
  ) == CORE_LAST) ? ($past(
      stc_cmp_inject, CMP_STEP
  ) << 1) : $past(
      stc_cmp_inject, CMP_STEP
  ))));

  a_sig_after_groups :
  assert property (@(posedge clk) disable iff (!rst_n) (stc_sig_test && $past(
      inject_any, CMP_STEP
  )) |-> ($past(
      stc_cmp_inject, CMP_STEP
  ) == GROUP_LAST && $past(
      stc_cmp_inject_core, CMP_STEP
  ) == CORE_LAST && stc_sig_test_core == RDD_CORE_CHK));

  a_sig_step :
  assert property (@(posedge clk) disable iff (!rst_n) stc_sig_test |-> ##SIG_STEP (stc_sig_test || stc_st_end));

  a_sig_order :
  assert property (@(posedge clk) disable iff (!rst_n) (stc_sig_test && $past(
      stc_sig_test, SIG_STEP
  )) |-> (stc_sig_test_core == next_core(
      $past(stc_sig_test_core, SIG_STEP)
  )));

  a_end_after_sig :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_end |-> ($past(
      stc_sig_test, SIG_STEP
  ) && $past(
      stc_sig_test_core, SIG_STEP
  ) == CORE_LAST));

  a_inject_core_named :
  assert property (@(posedge clk) disable iff (!rst_n) inject_any |-> (stc_cmp_inject_core < RDD_CORES &&
      (RDD_CORES == 3 || stc_cmp_inject_core == RDD_CORE_CHK)));

  a_sig_core_named :
  assert property (@(posedge clk) disable iff (!rst_n) stc_sig_test |-> (stc_sig_test_core < RDD_CORES &&
      (RDD_CORES == 3 || stc_sig_test_core == RDD_CORE_CHK)));

  // The compare registers take the held main copy for RDD_CORES cycles after reset, and an
  // injection there would never reach the flags
  logic [RDD_CORES-1:0] cmp_primed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmp_primed <= '0;
    else cmp_primed <= {cmp_primed[RDD_CORES-2:0], 1'b1};
  end

  a_inject_primed :
  assert property (@(posedge clk) disable iff (!rst_n) inject_any |-> cmp_primed[RDD_CORES-1]);

  genvar k;
  for (k = 1; k < CMP_STEP; k = k + 1) begin : g_cmp_quiet
    a_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) inject_any |-> ##k (!inject_any && !stc_sig_test));
  end
  for (k = 1; k < SIG_STEP; k = k + 1) begin : g_sig_quiet
    a_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) stc_sig_test |-> ##k (!inject_any && !stc_sig_test));
  end

  // Self-test verdict
  // We grade every step again from the detector outputs. A step runs from its injection or
  // signature test to the next one or to the end pulse, and it passes when every cycle shows
  // exactly what its injection gives two cycles on (or the signature compare RDD_SIG_TEST_LAT
  // cycles on) and nothing else. The lead cycle, the first with the mask up, belongs to the
  // first step. The miss pulse and the result vectors must agree.
  logic [RDD_CMP_GROUPS-1:0] inject_d1;
  logic [RDD_CMP_GROUPS-1:0] inject_d2;
  logic [RDD_CORE_W-1:0] inject_core_d1;
  logic [RDD_CORE_W-1:0] inject_core_d2;
  logic [RDD_SIG_TEST_LAT-1:0] sig_pipe;
  logic [RDD_CORE_W-1:0] sig_core_pipe[RDD_SIG_TEST_LAT];
  logic step_cmp;
  logic step_ok;
  int step_group;
  logic [RDD_CORE_W-1:0] step_core;
  logic active_prev;
  logic lead_q;
  logic graded;
  logic miss_seen;
  logic [RDD_CMP_GROUPS-1:0] grade_cmp[RDD_CORES];
  logic grade_sig[RDD_CORES];

  wire lead_now = stc_st_active && !active_prev;
  wire step_start = (inject_any && !lead_q) || stc_sig_test;

  // Expected detector outputs of this cycle
  logic [1:0] expect_vote;
  logic [RDD_CMP_GROUPS-1:0] expect_main_out;
  logic expect_sig;
  logic [RDD_CORE_W-1:0] expect_sig_core;
  logic out_ok;
  logic sig_ok;
  wire cycle_ok = out_ok && sig_ok;

  // Every cycle of a run checks both detectors: the output compare shows exactly the
  // injection of two cycles before, and a signature compare comes only where a test asks for it
  always_comb begin
    expect_main_out = '0;
    expect_vote = RDD_VOTE_EQUAL;
    if (inject_d2 != '0) begin
      expect_vote = (inject_core_d2 == RDD_CORE_MAIN) ? RDD_VOTE_MAIN : RDD_VOTE_TRAIL;
      if (inject_core_d2 == RDD_CORE_MAIN) expect_main_out = inject_d2;
    end
    expect_sig = sig_pipe[RDD_SIG_TEST_LAT-1];
    expect_sig_core = sig_core_pipe[RDD_SIG_TEST_LAT-1];
    out_ok = (cmp_mismatch_q == inject_d2);
    if (RDD_CORES == 3) begin
      out_ok = out_ok && cmp_vote_q == expect_vote && cmp_main_out_q == expect_main_out &&
          (expect_vote != RDD_VOTE_TRAIL || cmp_vote_core_q == inject_core_d2);
    end
    if (expect_sig) begin
      sig_ok = sig_cmp_valid && sig_cmp_test;
      if (RDD_CORES == 3) begin
        sig_ok = sig_ok && sig_cmp_mismatch == (expect_sig_core == RDD_CORE_MAIN) &&
            sig_cmp_vote == ((expect_sig_core == RDD_CORE_MAIN) ? RDD_VOTE_MAIN :
            RDD_VOTE_TRAIL) &&
            (expect_sig_core == RDD_CORE_MAIN || sig_cmp_vote_core == expect_sig_core);
      end else begin
        sig_ok = sig_ok && sig_cmp_mismatch;
      end
    end else begin
      sig_ok = !sig_cmp_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_d1 <= '0;
      inject_d2 <= '0;
      inject_core_d1 <= '0;
      inject_core_d2 <= '0;
      sig_pipe <= '0;
      foreach (sig_core_pipe[i]) sig_core_pipe[i] <= '0;
      step_cmp <= 1'b0;
      step_ok <= 1'b0;
      step_group <= 0;
      step_core <= '0;
      active_prev <= 1'b0;
      lead_q <= 1'b0;
      graded <= 1'b0;
      miss_seen <= 1'b0;
      foreach (grade_cmp[i]) begin
        grade_cmp[i] <= '0;
        grade_sig[i] <= 1'b0;
      end
    end else begin
      inject_d1 <= stc_cmp_inject;
      inject_d2 <= inject_d1;
      inject_core_d1 <= stc_cmp_inject_core;
      inject_core_d2 <= inject_core_d1;
      sig_pipe <= {sig_pipe[RDD_SIG_TEST_LAT-2:0], stc_sig_test};
      sig_core_pipe[0] <= stc_sig_test_core;
      for (int i = 1; i < RDD_SIG_TEST_LAT; i++) sig_core_pipe[i] <= sig_core_pipe[i-1];
      active_prev <= stc_st_active;

      if (lead_now) begin
        foreach (grade_cmp[i]) begin
          grade_cmp[i] <= '0;
          grade_sig[i] <= 1'b0;
        end
      end else if ((step_start || stc_st_end) && step_cmp) begin
        grade_cmp[step_core][step_group] <= step_ok;
      end else if (step_start || stc_st_end) begin
        grade_sig[step_core] <= step_ok;
      end

      if (inject_any) begin
        step_cmp   <= 1'b1;
        step_core  <= stc_cmp_inject_core;
        step_group <= $clog2(stc_cmp_inject);
      end else if (stc_sig_test) begin
        step_cmp  <= 1'b0;
        step_core <= stc_sig_test_core;
      end
      step_ok <= (lead_now || step_start || step_ok) && cycle_ok;
      if (lead_now) lead_q <= 1'b1;
      else if (inject_any || !stc_st_active) lead_q <= 1'b0;
      graded    <= stc_st_end;
      miss_seen <= stc_st_miss;
    end
  end

  wire all_graded = (&grade_cmp[RDD_CORE_CHK]) && grade_sig[RDD_CORE_CHK] &&
      (RDD_CORES != 3 || ((&grade_cmp[RDD_CORE_MAIN]) && grade_sig[RDD_CORE_MAIN] &&
                          (&grade_cmp[RDD_CORES-1]) && grade_sig[RDD_CORES-1]));

  a_miss_graded :
  assert property (@(posedge clk) disable iff (!rst_n) graded |-> (miss_seen == !all_graded));

  a_result_graded :
  assert property (@(posedge clk) disable iff (!rst_n) graded |-> (st_done &&
      st_cmp_detect == grade_cmp[RDD_CORE_CHK] && st_sig_detect == grade_sig[RDD_CORE_CHK]));

  // Registers of the triple build, and the same offsets left undefined in the dual build
  wire read_done = psel && penable && pready && !pwrite;
  wire triple_offset = (paddr == RDD_REG_CNT_RESYNC) || (paddr == RDD_REG_CORES) ||
      (paddr == RDD_REG_ST_VOTE);

  if (RDD_CORES == 3) begin : g_triple
    a_vote_graded :
    assert property (@(posedge clk) disable iff (!rst_n) graded |-> (
        st_main_cmp_detect == grade_cmp[RDD_CORE_MAIN] &&
        st_main_sig_detect == grade_sig[RDD_CORE_MAIN] &&
        st_third_cmp_detect == grade_cmp[RDD_CORES-1] &&
        st_third_sig_detect == grade_sig[RDD_CORES-1]));

    a_st_vote_word :
    assert property (@(posedge clk) disable iff (!rst_n) st_vote == {16'd0, st_third_sig_detect,
        st_third_cmp_detect, st_main_sig_detect, st_main_cmp_detect});

    a_cores_read :
    assert property (@(posedge clk) disable iff (!rst_n) (read_done && paddr == RDD_REG_CORES) |->
        (!pslverr && prdata == {21'd0, $past(
        err_mask_valid ? err_mask_core : RDD_CORE_MAIN
    ), $past(
        err_mask_valid
    ), 6'd0, 2'd3}));

    a_resync_read :
    assert property (@(posedge clk) disable iff (!rst_n) (read_done && paddr == RDD_REG_CNT_RESYNC)
        |-> (!pslverr && prdata == $past(
        err_cnt_resync
    )));

    a_st_vote_read :
    assert property (@(posedge clk) disable iff (!rst_n) (read_done && paddr == RDD_REG_ST_VOTE)
        |-> (!pslverr && prdata == $past(
        st_vote
    )));

    a_triple_read_only :
    assert property (@(posedge clk) disable iff (!rst_n) (write_done && triple_offset) |-> pslverr);

    a_no_test_masked :
    assert property (@(posedge clk) disable iff (!rst_n) (stc_st_active && $past(
        stc_st_active
    ) && stc_boot_done) |-> !err_mask_valid);
  end else begin : g_dual
    a_triple_undefined :
    assert property (@(posedge clk) disable iff (!rst_n) (psel && penable && pready &&
        triple_offset) |-> (pslverr && prdata == '0));
  end

endmodule

bind rdd_stc rdd_stc_chk u_rdd_stc_chk (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_stc_rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .cfg_ivl_len(cfg_ivl_len),
    .cfg_reserve(cfg_reserve),
    .cfg_idle_close(cfg_idle_close),
    .cfg_esc_count(cfg_esc_count),
    .cfg_esc_window(cfg_esc_window),
    .cfg_irq_en(cfg_irq_en),
    .stc_cmp_inject(stc_cmp_inject),
    .stc_sig_test(stc_sig_test),
    .stc_st_active(stc_st_active),
    .stc_st_halt(stc_st_halt),
    .stc_boot_done(stc_boot_done),
    .stc_st_miss(stc_st_miss),
    .stc_st_end(stc_st_end),
    .stc_fault_clear(stc_fault_clear),
    .lock(rdd_stc_lock),
    .stc_cmp_inject_core(stc_cmp_inject_core),
    .stc_sig_test_core(stc_sig_test_core),
    .cmp_mismatch_q(cmp_mismatch_q),
    .cmp_main_out_q(cmp_main_out_q),
    .cmp_vote_q(cmp_vote_q),
    .cmp_vote_core_q(cmp_vote_core_q),
    .sig_cmp_valid(sig_cmp_valid),
    .sig_cmp_mismatch(sig_cmp_mismatch),
    .sig_cmp_test(sig_cmp_test),
    .sig_cmp_vote(sig_cmp_vote),
    .sig_cmp_vote_core(sig_cmp_vote_core),
    .err_mask_valid(err_mask_valid),
    .err_mask_core(err_mask_core),
    .err_cnt_resync(err_cnt_resync),
    .err_rollback_start(err_rollback_start),
    .err_uncorr(err_uncorr),
    .ivl_target_recoverable(ivl_target_recoverable),
    .rbk_split_q(rbk_split_q),
    .rbk_switch_busy(rbk_switch_busy),
    .rbk_switch_done(rbk_switch_done),
    .err_switch_start(err_switch_start),
    .cfg_split_en(cfg_split_en),
    .cfg_split_pc(cfg_split_pc),
    .stc_mode_req(stc_mode_req),
    .stc_st_busy(stc_st_busy),
    .stc_ret_hold(stc_ret_hold),
    .stc_st_rollback(stc_st_rollback),
    .rbk_busy(rbk_busy),
    .stg_main_valid_r1(stg_main_valid_r1),
    .stg_main_cont_r1(stg_main_cont_r1),
    .ivl_mid_instr(ivl_mid_instr),
    .stc_switch_irq(stc_switch_irq),
    .irq_en(u_regs.rdd_stc_irq_en_q),
    .switch_done_q(u_regs.rdd_stc_switch_done_q),
    .cnt_switch(u_regs.rdd_stc_cnt_switch_q),
    .st_request(rdd_stc_st_request),
    .st_busy(rdd_stc_st_busy),
    .st_done(rdd_stc_st_done),
    .st_cmp_detect(rdd_stc_cmp_detect),
    .st_sig_detect(rdd_stc_sig_detect),
    .st_third_cmp_detect(rdd_stc_third_cmp_detect),
    .st_third_sig_detect(rdd_stc_third_sig_detect),
    .st_main_cmp_detect(rdd_stc_main_cmp_detect),
    .st_main_sig_detect(rdd_stc_main_sig_detect),
    .st_vote(rdd_stc_st_vote)
);
