// Rollback and halt sequencer.
// We hold both cores in halt at boot, for a requested self-test, during a
// rollback and for good after an uncorrectable error. A rollback waits for each
// core's own halt acknowledge and then runs one fixed schedule (discard,
// invalidate, restore reads turned into restore writes, live map restore and
// replay rewind) before it resumes at the restored PC, so only the
// acknowledge waits change its length. In the triple build a
// resynchronization runs the same schedule on all three cores, starting no
// earlier than the compare of its own close in S+6. A switch between lockstep
// and split mode runs the rollback schedule too, with waits for the pending
// results, the cores' outstanding requests and the store-buffer drain, and we
// hold the mode register that every other unit follows.
module rdd_rbk (
    clk,
    rst_n,
    err_rollback_start,
    err_resync_start,
    err_switch_start,
    err_switch_split,
    err_uncorr,
    err_freeze,
    stg_main_halt_ack_q,
    stg_chk_halt_ack_q,
    stg_third_halt_ack_q,
    stg_main_restore_ack_q,
    stg_chk_restore_ack_q,
    stg_third_restore_ack_q,
    stg_core_idle,
    ivl_target_valid,
    ivl_pending_cnt,
    vsb_all_drained,
    cps_wr_idle,
    cps_live_pc,
    cps_rd_valid,
    cps_rd_pair,
    cps_rd_value,
    rpl_head_excl,
    stc_st_halt,
    stc_boot_done,
    cfg_split_pc,
    rbk_halt_req,
    rbk_dc_inv,
    rbk_rst_we,
    rbk_rst_class,
    rbk_rst_index,
    rbk_rst_value,
    rbk_resume,
    rbk_resume_pc,
    rbk_resume_excl,
    rbk_discard,
    rbk_rd_valid,
    rbk_rd_pair,
    rbk_restore_live,
    rbk_rewind,
    rbk_busy,
    rbk_window,
    rbk_halted,
    rbk_halt_timeout,
    rbk_restore_timeout,
    rbk_done,
    rbk_split_q,
    rbk_switch_busy,
    rbk_switch_done,
    rbk_chk_resume_pc,
    mode_split
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire err_rollback_start;
  input wire err_switch_start;
  input wire err_switch_split;
  input wire err_uncorr;
  input wire err_freeze;
  input wire stg_main_halt_ack_q;
  input wire stg_chk_halt_ack_q;
  input wire stg_main_restore_ack_q;
  input wire stg_chk_restore_ack_q;
  // The third core and the resynchronization exist only in the triple build
  /* verilator lint_off UNUSEDSIGNAL */
  input wire err_resync_start;
  input wire stg_third_halt_ack_q;
  input wire stg_third_restore_ack_q;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bound checker looks at the target valid bit, because rdd_err
  // never starts a rollback without a recoverable target.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ivl_target_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  // The bound checker holds cps_wr_idle high at the discard, the schedule
  // itself never waits for it.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire cps_wr_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire stg_core_idle;
  input wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  input wire vsb_all_drained;
  input wire [RDD_XLEN-1:0] cfg_split_pc;
  input wire [RDD_XLEN-1:0] cps_live_pc;
  input wire cps_rd_valid;
  input wire [RDD_PAIR_W-1:0] cps_rd_pair;
  input wire [2*RDD_XLEN-1:0] cps_rd_value;
  input wire rpl_head_excl;
  input wire stc_st_halt;
  input wire stc_boot_done;
  output wire rbk_halt_req;
  output wire rbk_dc_inv;
  output wire [1:0] rbk_rst_we;
  output wire [3:0] rbk_rst_class;
  output wire [9:0] rbk_rst_index;
  output wire [2*RDD_XLEN-1:0] rbk_rst_value;
  output wire rbk_resume;
  output wire [RDD_XLEN-1:0] rbk_resume_pc;
  output wire rbk_resume_excl;
  output wire rbk_discard;
  output wire rbk_rd_valid;
  output wire [RDD_PAIR_W-1:0] rbk_rd_pair;
  output wire rbk_restore_live;
  output wire rbk_rewind;
  output wire rbk_busy;
  output wire rbk_window;
  output wire rbk_halted;
  output wire rbk_halt_timeout;
  output wire rbk_restore_timeout;
  output wire rbk_done;
  output wire rbk_split_q;
  output wire rbk_switch_busy;
  output wire rbk_switch_done;
  output wire [RDD_XLEN-1:0] rbk_chk_resume_pc;
  output wire [1:0] mode_split;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_rbk_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_rbk_rst_n)
  );

  // Cycles from err_rollback_start to rbk_resume without a halt wait, which
  // happens when both cores were already halted: 56 in the full build, 12 in
  // the reduced one.
  localparam RBK_CYCLES = RDD_PAIRS + RDD_CPS_RD_LAT + 5;

  // Restore schedule, step 0 is the cycle after the halt wait ends
  localparam STEP_DISCARD = 0;
  localparam STEP_INV = 1;
  localparam STEP_READ = 2;
  localparam STEP_READ_LAST = STEP_READ + RDD_PAIRS - 1;
  localparam STEP_LIVE = RBK_CYCLES - 3;
  localparam STEP_W = $clog2(STEP_LIVE + 1);

  // Cycles from halt or resume leaving rdd_rbk to the core's answer in its
  // acknowledge register. The bundle and the acknowledge register at the port
  // add one cycle each, and a trailing core's delay line adds its stagger.
  localparam MAIN_ACK_LAG = 2;
  localparam CHK_ACK_LAG = MAIN_ACK_LAG + RDD_CHK_STAGGER;
  localparam THIRD_ACK_LAG = MAIN_ACK_LAG + RDD_THIRD_STAGGER;

  // Acknowledge bounds, counted from the cycle halt or resume leaves rdd_rbk
  localparam HALT_MAIN_LIMIT = RDD_HALT_ACK_MAX + MAIN_ACK_LAG;
  localparam HALT_CHK_LIMIT = RDD_HALT_ACK_MAX + CHK_ACK_LAG;
  localparam RESTORE_MAIN_LIMIT = RDD_RESTORE_ACK_MAX + MAIN_ACK_LAG;
  localparam RESTORE_CHK_LIMIT = RDD_RESTORE_ACK_MAX + CHK_ACK_LAG;
  localparam HALT_THIRD_LIMIT = RDD_HALT_ACK_MAX + THIRD_ACK_LAG;
  localparam RESTORE_THIRD_LIMIT = RDD_RESTORE_ACK_MAX + THIRD_ACK_LAG;
  localparam HALT_LAST_LIMIT = (RDD_CORES == 3) ? HALT_THIRD_LIMIT : HALT_CHK_LIMIT;
  localparam RESTORE_LAST_LIMIT = (RDD_CORES == 3) ? RESTORE_THIRD_LIMIT : RESTORE_CHK_LIMIT;
  localparam TIMER_W = $clog2(
      (HALT_LAST_LIMIT > RESTORE_LAST_LIMIT ? HALT_LAST_LIMIT : RESTORE_LAST_LIMIT) + 1
  );

  // Halt fall age, saturating at all ones, and the age from which each core's
  // acknowledge register shows the core's answer to low halt
  localparam AGE_W = $clog2(THIRD_ACK_LAG + 1);
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] MAIN_LOW_AGE = MAIN_ACK_LAG[AGE_W-1:0];
  localparam [AGE_W-1:0] CHK_LOW_AGE = CHK_ACK_LAG[AGE_W-1:0];
  localparam [AGE_W-1:0] THIRD_LOW_AGE = THIRD_ACK_LAG[AGE_W-1:0];

  // A resynchronization compares its own close in S+6, so its fixed schedule
  // starts no earlier than that cycle
  localparam [2:0] RESYNC_FLOOR = 3'd6;

  localparam integer PAIR_LAST = RDD_PAIRS - 1;

  // States
  localparam [3:0] ST_BOOT = 4'd0;
  localparam [3:0] ST_IDLE = 4'd1;
  localparam [3:0] ST_HALT = 4'd2;
  localparam [3:0] ST_RESTORE = 4'd3;
  localparam [3:0] ST_RESUME = 4'd4;
  localparam [3:0] ST_ACK_WAIT = 4'd5;
  localparam [3:0] ST_TEST_HALT = 4'd6;
  localparam [3:0] ST_DEAD = 4'd7;
  localparam [3:0] ST_DRAIN = 4'd8;

  reg [3:0] rdd_rbk_state_q;
  reg [3:0] rdd_rbk_state_next;
  reg rdd_rbk_test_q;
  reg [STEP_W-1:0] rdd_rbk_step_q;
  reg [STEP_W-1:0] rdd_rbk_step_next;
  reg [TIMER_W-1:0] rdd_rbk_halt_timer_q;
  reg [TIMER_W-1:0] rdd_rbk_restore_timer_q;
  reg rdd_rbk_main_seen_q;
  reg rdd_rbk_chk_seen_q;
  reg rdd_rbk_main_seen_old_q;
  reg rdd_rbk_main_owed_q;
  reg rdd_rbk_chk_owed_q;
  reg [AGE_W-1:0] rdd_rbk_fall_age_q;
  reg rdd_rbk_main_low_q;
  reg rdd_rbk_chk_low_q;
  reg rdd_rbk_halt_q;
  reg rdd_rbk_discard_q;
  reg rdd_rbk_dc_inv_q;
  reg rdd_rbk_rd_valid_q;
  reg [RDD_PAIR_W-1:0] rdd_rbk_rd_pair_q;
  reg rdd_rbk_live_q;
  reg rdd_rbk_resume_q;
  reg rdd_rbk_done_q;
  reg rdd_rbk_busy_q;
  reg rdd_rbk_window_q;
  reg rdd_rbk_halted_q;
  reg rdd_rbk_halt_to_q;
  reg rdd_rbk_restore_to_q;
  reg [RDD_XLEN-1:0] rdd_rbk_resume_pc_q;
  reg rdd_rbk_switch_q;
  reg rdd_rbk_to_split_q;
  reg rdd_rbk_split_q;
  reg rdd_rbk_sw_busy_q;
  reg rdd_rbk_sw_done_q;
  reg rdd_rbk_resumed_q;
  reg rdd_rbk_resumed_old_q;
  reg rdd_rbk_done_owed_q;
  reg rdd_rbk_mode_p_q;
  reg rdd_rbk_mode_n_q;

  // Terms that differ in the triple build
  wire rdd_rbk_start;
  wire rdd_rbk_halt_settled;
  wire rdd_rbk_all_seen;
  wire rdd_rbk_third_seen;
  wire rdd_rbk_any_owed;
  wire rdd_rbk_third_halt_late;
  wire rdd_rbk_third_restore_late;
  wire rdd_rbk_window_next;

  // Halt acknowledges
  // A core that still owes the restore acknowledge of a self-test resume may
  // show a stale halt acknowledge, so we take it only once the restore one is in.
  // The boot halt ends without a resume, and a core may hold its acknowledge
  // for a while after it. Once halt has fallen for the first time since reset,
  // a core's acknowledge counts only after it has been low at the core's port
  // in or after the first cycle of low halt there, which is a low seen from
  // the core's acknowledge lag on.
  wire rdd_rbk_halt_held = (rdd_rbk_fall_age_q == {AGE_W{1'b0}}) & rbk_halt_req;
  wire rdd_rbk_main_ack = stg_main_halt_ack_q & ~rdd_rbk_main_owed_q &
      (rdd_rbk_main_low_q | rdd_rbk_halt_held);
  wire rdd_rbk_chk_ack = stg_chk_halt_ack_q & ~rdd_rbk_chk_owed_q &
      (rdd_rbk_chk_low_q | rdd_rbk_halt_held);

  // Seen acknowledges are dropped in any cycle without halt
  wire rdd_rbk_main_seen = (rdd_rbk_main_seen_q & rbk_halt_req) | rdd_rbk_main_ack;
  wire rdd_rbk_chk_seen = (rdd_rbk_chk_seen_q & rbk_halt_req) | rdd_rbk_chk_ack;

  // In split mode halt and resume reach both cores in the same cycle, so the
  // checker's deadlines are the main core's
  wire [TIMER_W-1:0] rdd_rbk_halt_chk_limit = rdd_rbk_split_q ?
      HALT_MAIN_LIMIT[TIMER_W-1:0] : HALT_CHK_LIMIT[TIMER_W-1:0];
  wire [TIMER_W-1:0] rdd_rbk_restore_chk_limit = rdd_rbk_split_q ?
      RESTORE_MAIN_LIMIT[TIMER_W-1:0] : RESTORE_CHK_LIMIT[TIMER_W-1:0];

  wire rdd_rbk_halt_wait = (rdd_rbk_state_q == ST_HALT) | (rdd_rbk_state_q == ST_TEST_HALT);
  wire rdd_rbk_halt_late = rdd_rbk_halt_wait &
      (((rdd_rbk_halt_timer_q == HALT_MAIN_LIMIT[TIMER_W-1:0]) & ~rdd_rbk_main_seen) |
       ((rdd_rbk_halt_timer_q == rdd_rbk_halt_chk_limit) & ~rdd_rbk_chk_seen))
      | rdd_rbk_third_halt_late;

  // Restore acknowledges
  wire rdd_rbk_main_owed = rdd_rbk_main_owed_q & ~stg_main_restore_ack_q;
  wire rdd_rbk_chk_owed = rdd_rbk_chk_owed_q & ~stg_chk_restore_ack_q;
  wire rdd_rbk_restore_late = (rdd_rbk_state_q != ST_DEAD) &
      (((rdd_rbk_restore_timer_q == RESTORE_MAIN_LIMIT[TIMER_W-1:0]) & rdd_rbk_main_owed) |
       ((rdd_rbk_restore_timer_q == rdd_rbk_restore_chk_limit) & rdd_rbk_chk_owed)
      | rdd_rbk_third_restore_late);

  // Switch waits
  // rdd_err starts a switch only while no rollback or self-test runs or waits,
  // which leaves us idle or waiting for the restore acknowledges of the sequence
  // before. A switch to split keeps its pending intervals, so the wait also ends
  // only once none is pending or rdd_err has classified a difference, after which
  // the younger results no longer count. Going back to lockstep it also waits
  // until no core request is outstanding. The split-mode halt reaches both cores
  // at once, so there the two-cycle rule of the lockstep halt wait does not apply.
  wire rdd_rbk_sw_start = err_switch_start & (RDD_CORES == 2) &
      ((rdd_rbk_state_q == ST_IDLE) | (rdd_rbk_state_q == ST_ACK_WAIT));
  wire rdd_rbk_sw_acks = rdd_rbk_split_q ? (rdd_rbk_main_seen & rdd_rbk_chk_seen) :
      rdd_rbk_halt_settled;
  wire rdd_rbk_sw_results = (ivl_pending_cnt == {RDD_PEND_CNT_W{1'b0}}) | err_freeze;
  wire rdd_rbk_sw_settled = rdd_rbk_sw_acks & rdd_rbk_sw_results &
      (rdd_rbk_to_split_q | stg_core_idle);
  wire rdd_rbk_settled = rdd_rbk_switch_q ? rdd_rbk_sw_settled : rdd_rbk_halt_settled;
  wire rdd_rbk_drain_wait = rdd_rbk_switch_q & ~vsb_all_drained;

  // A self-test resume gives way to a rollback started in the same cycle
  wire rdd_rbk_resume_now = rdd_rbk_resume_q & ~rdd_rbk_start & ~err_uncorr;

  // A self-test requested during a sequence, or from R+1 of its resume on, halts the cores from
  // R+2 on, whatever the restore acknowledges. Its halt acknowledges count only after them, and
  // rbk_done still follows the last one.
  wire rdd_rbk_test_after = stc_st_halt & ~rdd_rbk_resumed_q & ~rdd_rbk_resumed_old_q;


  // Next state
  always @(*) begin
    rdd_rbk_state_next = rdd_rbk_state_q;
    rdd_rbk_step_next  = {STEP_W{1'b0}};
    case (rdd_rbk_state_q)
      ST_BOOT: begin
        if (stc_boot_done) rdd_rbk_state_next = ST_IDLE;
      end
      ST_IDLE: begin
        if (rdd_rbk_start | rdd_rbk_sw_start) rdd_rbk_state_next = ST_HALT;
        else if (stc_st_halt) rdd_rbk_state_next = ST_TEST_HALT;
      end
      ST_HALT: begin
        if (rdd_rbk_settled) rdd_rbk_state_next = ST_RESTORE;
      end
      ST_RESTORE: begin
        if (rdd_rbk_step_q == STEP_LIVE[STEP_W-1:0]) rdd_rbk_state_next = ST_RESUME;
        else if ((rdd_rbk_step_q == STEP_DISCARD[STEP_W-1:0]) & rdd_rbk_drain_wait)
          rdd_rbk_state_next = ST_DRAIN;
        else rdd_rbk_step_next = rdd_rbk_step_q + 1'b1;
      end
      ST_DRAIN: begin
        if (vsb_all_drained) begin
          rdd_rbk_state_next = ST_RESTORE;
          rdd_rbk_step_next  = STEP_INV[STEP_W-1:0];
        end
      end
      ST_RESUME: begin
        if (rdd_rbk_start & rdd_rbk_test_q) rdd_rbk_state_next = ST_HALT;
        else rdd_rbk_state_next = ST_ACK_WAIT;
      end
      ST_ACK_WAIT: begin
        if ((rdd_rbk_start & rdd_rbk_test_q) | rdd_rbk_sw_start) rdd_rbk_state_next = ST_HALT;
        else if (rdd_rbk_test_after) rdd_rbk_state_next = ST_TEST_HALT;
        else if (~rdd_rbk_any_owed) rdd_rbk_state_next = ST_IDLE;
      end
      ST_TEST_HALT: begin
        if (rdd_rbk_start) rdd_rbk_state_next = ST_HALT;
        else if (~stc_st_halt & rdd_rbk_main_seen & rdd_rbk_chk_seen)
          rdd_rbk_state_next = rdd_rbk_third_seen ? ST_RESUME : ST_TEST_HALT;
      end
      default: rdd_rbk_state_next = ST_DEAD;
    endcase
    if (err_uncorr | rdd_rbk_halt_late | rdd_rbk_restore_late) rdd_rbk_state_next = ST_DEAD;
  end

  wire rdd_rbk_halting_next = (rdd_rbk_state_next == ST_BOOT) |
      (rdd_rbk_state_next == ST_HALT) | (rdd_rbk_state_next == ST_RESTORE) |
      (rdd_rbk_state_next == ST_DRAIN) | (rdd_rbk_state_next == ST_TEST_HALT) |
      (rdd_rbk_state_next == ST_DEAD);
  // The acknowledges are kept through a resume cycle, which a rollback
  // started in that same cycle cancels. They are also kept from the boot halt
  // into a recovery started in the first cycle after it, because halt then
  // never falls.
  wire rdd_rbk_seen_keep = (rdd_rbk_halting_next | (rdd_rbk_state_next == ST_RESUME) |
                            (rdd_rbk_state_q == ST_BOOT)) & rbk_halt_req;
  wire rdd_rbk_enter_halt = (rdd_rbk_state_next == ST_HALT) & (rdd_rbk_state_q != ST_HALT);
  wire rdd_rbk_enter_test = (rdd_rbk_state_next == ST_TEST_HALT) &
      (rdd_rbk_state_q != ST_TEST_HALT);
  wire rdd_rbk_in_restore_next = rdd_rbk_state_next == ST_RESTORE;
  wire rdd_rbk_test_next = (rdd_rbk_state_q == ST_TEST_HALT) ? 1'b1 :
      (rdd_rbk_state_q == ST_RESTORE) ? 1'b0 : rdd_rbk_test_q;
  wire rdd_rbk_done_due = ((rdd_rbk_state_q == ST_ACK_WAIT) & ~rdd_rbk_test_q) |
      rdd_rbk_done_owed_q;
  wire rdd_rbk_done_next = rdd_rbk_done_due & ~rdd_rbk_any_owed &
      ((rdd_rbk_state_next == ST_IDLE) | (rdd_rbk_state_next == ST_TEST_HALT));
  wire rdd_rbk_done_owed_next = rdd_rbk_done_due & rdd_rbk_any_owed &
      (rdd_rbk_state_next == ST_TEST_HALT);
  wire rdd_rbk_rollback_next = (rdd_rbk_state_next == ST_HALT) |
      (rdd_rbk_state_next == ST_RESTORE) | (rdd_rbk_state_next == ST_DRAIN) |
      (((rdd_rbk_state_next == ST_RESUME) | (rdd_rbk_state_next == ST_ACK_WAIT)) &
       ~rdd_rbk_test_next);

  generate
    if (RDD_CORES == 3) begin : g_triple
      reg third_seen_q;
      reg third_owed_q;
      reg third_low_q;
      reg main_seen_old2_q;
      reg resync_q;
      reg [2:0] age_q;
      reg settled_q;

      wire third_ack = stg_third_halt_ack_q & ~third_owed_q & (third_low_q | rdd_rbk_halt_held);
      wire third_seen = (third_seen_q & rbk_halt_req) | third_ack;
      wire third_owed = third_owed_q & ~stg_third_restore_ack_q;

      // The vote meets the three copies at the third core, one cycle after the
      // checker's and three after the main core's, so the halt wait ends once
      // each acknowledge has been seen at that distance.
      wire settled = third_seen & rdd_rbk_chk_seen_q & main_seen_old2_q;
      wire floor_ok = ~resync_q | (age_q >= RESYNC_FLOOR);

      assign rdd_rbk_start = err_rollback_start | err_resync_start;
      assign rdd_rbk_halt_settled = settled & floor_ok;
      assign rdd_rbk_all_seen = rdd_rbk_main_seen & rdd_rbk_chk_seen & third_seen;
      assign rdd_rbk_third_seen = third_seen;
      assign rdd_rbk_any_owed = rdd_rbk_main_owed | rdd_rbk_chk_owed | third_owed;
      assign rdd_rbk_third_halt_late = rdd_rbk_halt_wait &
          (rdd_rbk_halt_timer_q == HALT_THIRD_LIMIT[TIMER_W-1:0]) & ~third_seen;
      assign rdd_rbk_third_restore_late = (rdd_rbk_state_q != ST_DEAD) &
          (rdd_rbk_restore_timer_q == RESTORE_THIRD_LIMIT[TIMER_W-1:0]) & third_owed;

      // The after-effect window ends with the halt wait, also when the schedule
      // of a resynchronization still waits for its close compare
      wire settled_now = settled_q | ((rdd_rbk_state_q == ST_HALT) & settled);
      assign rdd_rbk_window_next = (rdd_rbk_state_next == ST_HALT) & ~settled_now;

      always @(posedge clk or negedge rdd_rbk_rst_n) begin
        if (!rdd_rbk_rst_n) begin
          third_seen_q <= 1'b0;
          third_owed_q <= 1'b0;
          third_low_q <= 1'b0;
          main_seen_old2_q <= 1'b0;
          resync_q <= 1'b0;
          age_q <= 3'd0;
          settled_q <= 1'b0;
        end else begin
          third_seen_q <= rdd_rbk_seen_keep & third_seen;
          main_seen_old2_q <= rdd_rbk_seen_keep & rdd_rbk_main_seen_old_q;
          if (rdd_rbk_state_next == ST_DEAD) third_owed_q <= 1'b0;
          else if (rdd_rbk_resume_now) third_owed_q <= 1'b1;
          else third_owed_q <= third_owed;
          if (~stg_third_halt_ack_q & (rdd_rbk_fall_age_q >= THIRD_LOW_AGE)) third_low_q <= 1'b1;

          if (rdd_rbk_enter_halt) resync_q <= err_resync_start & ~err_rollback_start;
          if (rdd_rbk_enter_halt) age_q <= 3'd1;
          else if (age_q != 3'd7) age_q <= age_q + 3'd1;
          settled_q <= (rdd_rbk_state_next == ST_HALT) & settled_now;
        end
      end
    end else begin : g_dual
      // The checker's compare of the main core lags by two cycles, so the halt
      // wait ends two cycles after the main acknowledge at the earliest. Until then
      // a diverged checker can still show differences that belong to the first fault.
      assign rdd_rbk_start = err_rollback_start;
      assign rdd_rbk_halt_settled = rdd_rbk_chk_seen & rdd_rbk_main_seen_old_q;
      assign rdd_rbk_all_seen = rdd_rbk_main_seen & rdd_rbk_chk_seen;
      assign rdd_rbk_third_seen = 1'b1;
      assign rdd_rbk_any_owed = rdd_rbk_main_owed | rdd_rbk_chk_owed;
      assign rdd_rbk_third_halt_late = 1'b0;
      assign rdd_rbk_third_restore_late = 1'b0;
      assign rdd_rbk_window_next = rdd_rbk_state_next == ST_HALT;
    end
  endgenerate

  // Sequencer state
  always @(posedge clk or negedge rdd_rbk_rst_n) begin
    if (!rdd_rbk_rst_n) begin
      rdd_rbk_state_q <= ST_BOOT;
      rdd_rbk_test_q  <= 1'b0;
      rdd_rbk_step_q  <= {STEP_W{1'b0}};
    end else begin
      rdd_rbk_state_q <= rdd_rbk_state_next;
      rdd_rbk_test_q  <= rdd_rbk_test_next;
      rdd_rbk_step_q  <= rdd_rbk_step_next;
    end
  end

  // Acknowledge tracking
  always @(posedge clk or negedge rdd_rbk_rst_n) begin
    if (!rdd_rbk_rst_n) begin
      rdd_rbk_main_seen_q <= 1'b0;
      rdd_rbk_chk_seen_q <= 1'b0;
      rdd_rbk_main_seen_old_q <= 1'b0;
      rdd_rbk_halt_timer_q <= {TIMER_W{1'b0}};
      rdd_rbk_main_owed_q <= 1'b0;
      rdd_rbk_chk_owed_q <= 1'b0;
      rdd_rbk_restore_timer_q <= {TIMER_W{1'b0}};
      rdd_rbk_fall_age_q <= {AGE_W{1'b0}};
      rdd_rbk_main_low_q <= 1'b0;
      rdd_rbk_chk_low_q <= 1'b0;
    end else begin
      rdd_rbk_main_seen_q <= rdd_rbk_seen_keep & rdd_rbk_main_seen;
      rdd_rbk_chk_seen_q <= rdd_rbk_seen_keep & rdd_rbk_chk_seen;
      rdd_rbk_main_seen_old_q <= rdd_rbk_seen_keep & rdd_rbk_main_seen_q;

      // Age of the first halt fall since reset, and a low acknowledge after it
      if (((rdd_rbk_fall_age_q != {AGE_W{1'b0}}) | ~rbk_halt_req) & (rdd_rbk_fall_age_q != AGE_MAX))
        rdd_rbk_fall_age_q <= rdd_rbk_fall_age_q + 1'b1;
      if (~stg_main_halt_ack_q & (rdd_rbk_fall_age_q >= MAIN_LOW_AGE)) rdd_rbk_main_low_q <= 1'b1;
      if (~stg_chk_halt_ack_q & (rdd_rbk_fall_age_q >= CHK_LOW_AGE)) rdd_rbk_chk_low_q <= 1'b1;

      // err_rollback_start raises halt in its own cycle, a self-test one cycle later
      if (rdd_rbk_enter_halt) rdd_rbk_halt_timer_q <= {{(TIMER_W - 1) {1'b0}}, 1'b1};
      else if (rdd_rbk_enter_test) rdd_rbk_halt_timer_q <= {TIMER_W{1'b0}};
      else if (rdd_rbk_halt_timer_q != HALT_LAST_LIMIT[TIMER_W-1:0])
        rdd_rbk_halt_timer_q <= rdd_rbk_halt_timer_q + 1'b1;

      if (rdd_rbk_state_next == ST_DEAD) begin
        rdd_rbk_main_owed_q <= 1'b0;
        rdd_rbk_chk_owed_q  <= 1'b0;
      end else if (rdd_rbk_resume_now) begin
        rdd_rbk_main_owed_q <= 1'b1;
        rdd_rbk_chk_owed_q  <= 1'b1;
      end else begin
        rdd_rbk_main_owed_q <= rdd_rbk_main_owed;
        rdd_rbk_chk_owed_q  <= rdd_rbk_chk_owed;
      end

      if (rdd_rbk_resume_now) rdd_rbk_restore_timer_q <= {{(TIMER_W - 1) {1'b0}}, 1'b1};
      else if (rdd_rbk_restore_timer_q != RESTORE_LAST_LIMIT[TIMER_W-1:0])
        rdd_rbk_restore_timer_q <= rdd_rbk_restore_timer_q + 1'b1;
    end
  end

  // Step outputs and status
  always @(posedge clk or negedge rdd_rbk_rst_n) begin
    if (!rdd_rbk_rst_n) begin
      rdd_rbk_halt_q <= 1'b1;
      rdd_rbk_discard_q <= 1'b0;
      rdd_rbk_dc_inv_q <= 1'b0;
      rdd_rbk_rd_valid_q <= 1'b0;
      rdd_rbk_rd_pair_q <= {RDD_PAIR_W{1'b0}};
      rdd_rbk_live_q <= 1'b0;
      rdd_rbk_resume_q <= 1'b0;
      rdd_rbk_done_q <= 1'b0;
      rdd_rbk_done_owed_q <= 1'b0;
      rdd_rbk_busy_q <= 1'b0;
      rdd_rbk_window_q <= 1'b0;
      rdd_rbk_halted_q <= 1'b0;
      rdd_rbk_halt_to_q <= 1'b0;
      rdd_rbk_restore_to_q <= 1'b0;
    end else begin
      rdd_rbk_halt_q <= rdd_rbk_halting_next;
      rdd_rbk_discard_q <= rdd_rbk_in_restore_next &
          (rdd_rbk_step_next == STEP_DISCARD[STEP_W-1:0]);
      rdd_rbk_dc_inv_q <= rdd_rbk_in_restore_next & (rdd_rbk_step_next == STEP_INV[STEP_W-1:0]);
      rdd_rbk_rd_valid_q <= rdd_rbk_in_restore_next &
          (rdd_rbk_step_next >= STEP_READ[STEP_W-1:0]) &
          (rdd_rbk_step_next <= STEP_READ_LAST[STEP_W-1:0]);
      if (~rdd_rbk_in_restore_next) rdd_rbk_rd_pair_q <= {RDD_PAIR_W{1'b0}};
      else if (rdd_rbk_rd_valid_q) rdd_rbk_rd_pair_q <= rdd_rbk_rd_pair_q + 1'b1;
      rdd_rbk_live_q <= rdd_rbk_in_restore_next & (rdd_rbk_step_next == STEP_LIVE[STEP_W-1:0]);
      rdd_rbk_resume_q <= rdd_rbk_state_next == ST_RESUME;
      rdd_rbk_done_q <= rdd_rbk_done_next;
      rdd_rbk_done_owed_q <= rdd_rbk_done_owed_next;
      rdd_rbk_busy_q <= rdd_rbk_rollback_next | rdd_rbk_done_next | rdd_rbk_done_owed_next;
      rdd_rbk_window_q <= rdd_rbk_window_next;
      rdd_rbk_halted_q <= rdd_rbk_halting_next & rdd_rbk_all_seen;
      rdd_rbk_halt_to_q <= rdd_rbk_halt_late & ~err_uncorr;
      rdd_rbk_restore_to_q <= rdd_rbk_restore_late & ~err_uncorr;
    end
  end

  // Resume PC, the last restore read carries it in lane 1
  always @(posedge clk or negedge rdd_rbk_rst_n) begin
    if (!rdd_rbk_rst_n) begin
      rdd_rbk_resume_pc_q <= {RDD_XLEN{1'b0}};
    end else if ((rdd_rbk_state_q == ST_RESTORE) & cps_rd_valid & (cps_rd_pair == PAIR_LAST[RDD_PAIR_W-1:0])) begin
      rdd_rbk_resume_pc_q <= cps_rd_value[2*RDD_XLEN-1:RDD_XLEN];
    end else if ((rdd_rbk_state_q == ST_TEST_HALT) & (rdd_rbk_state_next == ST_RESUME)) begin
      rdd_rbk_resume_pc_q <= cps_live_pc;
    end
  end

  // Mode and switch status
  // The mode changes at the end of the drain wait, with both cores halted and
  // the store buffer empty. Its dual-rail copy rises with the switch to split
  // and falls when the switch back resumes the main core.
  wire rdd_rbk_drain_end = rdd_rbk_switch_q & vsb_all_drained & (rdd_rbk_state_next != ST_DEAD) &
      (((rdd_rbk_state_q == ST_RESTORE) & (rdd_rbk_step_q == STEP_DISCARD[STEP_W-1:0])) |
       (rdd_rbk_state_q == ST_DRAIN));
  wire rdd_rbk_mode_set = rdd_rbk_sw_start & err_switch_split;
  wire rdd_rbk_mode_clear = rdd_rbk_resume_now & rdd_rbk_switch_q & ~rdd_rbk_to_split_q;

  always @(posedge clk or negedge rdd_rbk_rst_n) begin
    if (!rdd_rbk_rst_n) begin
      rdd_rbk_switch_q <= 1'b0;
      rdd_rbk_to_split_q <= 1'b0;
      rdd_rbk_split_q <= RDD_MODE_LOCKSTEP;
      rdd_rbk_resumed_q <= 1'b0;
      rdd_rbk_resumed_old_q <= 1'b0;
      rdd_rbk_sw_busy_q <= 1'b0;
      rdd_rbk_sw_done_q <= 1'b0;
      rdd_rbk_mode_p_q <= 1'b0;
      rdd_rbk_mode_n_q <= 1'b1;
    end else begin
      if (rdd_rbk_sw_start) begin
        rdd_rbk_switch_q   <= 1'b1;
        rdd_rbk_to_split_q <= err_switch_split;
      end else if ((rdd_rbk_state_next == ST_IDLE) | (rdd_rbk_state_next == ST_TEST_HALT)) begin
        rdd_rbk_switch_q <= 1'b0;
      end
      if (rdd_rbk_drain_end) rdd_rbk_split_q <= rdd_rbk_to_split_q;

      // The main core sees the resume one cycle after us, in R
      rdd_rbk_resumed_q <= rdd_rbk_resume_now;
      rdd_rbk_resumed_old_q <= rdd_rbk_resumed_q;
      rdd_rbk_sw_busy_q <= rdd_rbk_sw_start | (rdd_rbk_sw_busy_q & ~rdd_rbk_resumed_q);
      rdd_rbk_sw_done_q <= rdd_rbk_sw_busy_q & rdd_rbk_resumed_q;

      if (rdd_rbk_mode_set | rdd_rbk_mode_clear) begin
        rdd_rbk_mode_p_q <= rdd_rbk_mode_set;
        rdd_rbk_mode_n_q <= ~rdd_rbk_mode_set;
      end
    end
  end

  // Restore writes
  localparam [7:0] FP_BASE = RDD_FP_BASE[7:0];
  localparam [7:0] CSR_BASE = RDD_CSR_BASE[7:0];
  localparam [7:0] PC_ENTRY = RDD_PC_ENTRY[7:0];

  function [6:0] entry_target;
    input [RDD_ENTRY_W-1:0] entry;
    reg [7:0] number;
    begin
      number = {{(8 - RDD_ENTRY_W) {1'b0}}, entry};
      if (number < FP_BASE) entry_target = {RDD_DST_INT, number[4:0] + 5'd1};
      else if (number < CSR_BASE) entry_target = {RDD_DST_FP, number[4:0] - FP_BASE[4:0]};
      else if (number < PC_ENTRY) entry_target = {RDD_DST_CSR, number[4:0] - CSR_BASE[4:0]};
      else entry_target = {RDD_DST_NONE, 5'd0};
    end
  endfunction

  wire [RDD_ENTRY_W-1:0] rdd_rbk_entry_even = {cps_rd_pair, 1'b0};
  wire [RDD_ENTRY_W-1:0] rdd_rbk_entry_odd = {cps_rd_pair, 1'b1};
  wire [6:0] rdd_rbk_lane0 = entry_target(rdd_rbk_entry_even);
  wire [6:0] rdd_rbk_lane1 = entry_target(rdd_rbk_entry_odd);
  wire rdd_rbk_write = (rdd_rbk_state_q == ST_RESTORE) & cps_rd_valid & ~err_uncorr;

  assign rbk_rst_we = {2{rdd_rbk_write}};
  assign rbk_rst_class = {rdd_rbk_lane1[6:5], rdd_rbk_lane0[6:5]};
  assign rbk_rst_index = {rdd_rbk_lane1[4:0], rdd_rbk_lane0[4:0]};
  assign rbk_rst_value = cps_rd_value;

  // Restore port
  assign rbk_halt_req = rdd_rbk_halt_q | rdd_rbk_start | rdd_rbk_sw_start | err_uncorr;
  assign rbk_dc_inv = rdd_rbk_dc_inv_q & ~err_uncorr;
  assign rbk_resume = rdd_rbk_resume_now;
  assign rbk_resume_pc = rdd_rbk_resume_pc_q;
  assign rbk_resume_excl = rdd_rbk_resume_now & rpl_head_excl;

  // Unit events and status
  assign rbk_discard = rdd_rbk_discard_q;
  assign rbk_rd_valid = rdd_rbk_rd_valid_q;
  assign rbk_rd_pair = rdd_rbk_rd_pair_q;
  assign rbk_restore_live = rdd_rbk_live_q;
  assign rbk_rewind = rdd_rbk_live_q;
  assign rbk_busy = rdd_rbk_busy_q;
  assign rbk_window = rdd_rbk_window_q;
  assign rbk_halted = rdd_rbk_halted_q;
  assign rbk_halt_timeout = rdd_rbk_halt_to_q;
  assign rbk_restore_timeout = rdd_rbk_restore_to_q;
  assign rbk_done = rdd_rbk_done_q;

  // Split mode
  assign rbk_split_q = rdd_rbk_split_q;
  assign rbk_switch_busy = rdd_rbk_sw_busy_q;
  assign rbk_switch_done = rdd_rbk_sw_done_q;
  assign rbk_chk_resume_pc = (rdd_rbk_switch_q & rdd_rbk_to_split_q) ? cfg_split_pc :
      rdd_rbk_resume_pc_q;
  assign mode_split = {rdd_rbk_mode_p_q, rdd_rbk_mode_n_q};

endmodule
