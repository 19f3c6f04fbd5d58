// Self-test sequencer for the comparator groups and the signature path.
// A test runs once after reset and again on each software request, which first halts the pair
// and waits for every pending interval to resolve. We then force a difference into one compare
// group at a time and into the signature path, and check that each shows up in exactly the
// expected cycle and nowhere else. The outcome is kept for the status registers, and a miss
// raises one latent-fault pulse when the test ends. The triple build repeats each group step and
// the signature step for the checker's, the third core's and the main core's copy in turn, and
// every step also checks that the vote names the core that got the difference.
// A requested test spends its start cycle unmasked, so rdd_err classifies whatever the cores
// report there. In the lead cycle after it we read rdd_err's registered outcome and give the
// start back if it began a recovery or found the pair uncorrectable.
module rdd_stc_test (
    clk,
    rst_n,
    st_request,
    cmp_mismatch_q,
    cmp_main_out_q,
    cmp_vote_q,
    cmp_vote_core_q,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_vote,
    sig_cmp_vote_core,
    ivl_pending_cnt,
    rbk_busy,
    rbk_halted,
    rbk_split_q,
    rbk_switch_busy,
    err_rollback_start,
    err_uncorr,
    err_switch_start,
    err_mask_valid,
    stg_main_valid_r1,
    stg_main_cont_r1,
    ivl_mid_instr,
    ivl_target_recoverable,
    stc_cmp_inject,
    stc_cmp_inject_core,
    stc_sig_test,
    stc_sig_test_core,
    stc_st_active,
    stc_st_halt,
    stc_boot_done,
    stc_st_miss,
    stc_st_end,
    stc_st_busy,
    stc_ret_hold,
    stc_st_rollback,
    st_busy,
    st_done,
    st_pass,
    st_cmp_detect,
    st_sig_detect,
    st_third_cmp_detect,
    st_third_sig_detect,
    st_main_cmp_detect,
    st_main_sig_detect
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire st_request;
  input wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  // Vote outcomes and the resynchronization mask, read only in the triple build
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDD_CMP_GROUPS-1:0] cmp_main_out_q;
  input wire [1:0] cmp_vote_q;
  input wire [RDD_CORE_W-1:0] cmp_vote_core_q;
  input wire [1:0] sig_cmp_vote;
  input wire [RDD_CORE_W-1:0] sig_cmp_vote_core;
  input wire err_mask_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  input wire rbk_busy;
  input wire rbk_halted;
  input wire rbk_split_q;
  input wire rbk_switch_busy;
  input wire err_rollback_start;
  input wire err_uncorr;
  input wire err_switch_start;
  input wire [1:0] stg_main_valid_r1;
  input wire [1:0] stg_main_cont_r1;
  input wire ivl_mid_instr;
  input wire ivl_target_recoverable;
  output reg [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  output wire [RDD_CORE_W-1:0] stc_cmp_inject_core;
  output reg stc_sig_test;
  output wire [RDD_CORE_W-1:0] stc_sig_test_core;
  output wire stc_st_active;
  output reg stc_st_halt;
  output reg stc_boot_done;
  output reg stc_st_miss;
  output reg stc_st_end;
  output wire stc_st_busy;
  output wire stc_ret_hold;
  output wire stc_st_rollback;
  output wire st_busy;
  output reg st_done;
  output reg st_pass;
  output reg [RDD_CMP_GROUPS-1:0] st_cmp_detect;
  output reg st_sig_detect;
  output wire [RDD_CMP_GROUPS-1:0] st_third_cmp_detect;
  output wire st_third_sig_detect;
  output wire [RDD_CMP_GROUPS-1:0] st_main_cmp_detect;
  output wire st_main_sig_detect;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_LEAD = 3'd2;
  localparam [2:0] ST_CMP = 3'd3;
  localparam [2:0] ST_SIG = 3'd4;
  localparam [2:0] ST_FINISH = 3'd5;
  localparam [2:0] ST_START = 3'd6;

  // Each group gets four cycles: inject, quiet, flag, quiet
  localparam SLOT_W = 2;
  localparam [SLOT_W-1:0] SLOT_FLAG = 2'd2;
  localparam [SLOT_W-1:0] SLOT_LAST = 2'd3;
  localparam GROUP_W = 3;
  localparam [GROUP_W-1:0] GROUP_LAST = RDD_CMP_GROUPS - 1;

  // The signature check runs one cycle past the expected compare
  localparam SIG_CNT_W = 3;
  localparam [SIG_CNT_W-1:0] SIG_FLAG = RDD_SIG_TEST_LAT;
  localparam [SIG_CNT_W-1:0] SIG_LAST = RDD_SIG_TEST_LAT + 1;

  localparam RELEASE_W = $clog2(RDD_ST_RELEASES + 1);
  localparam [RELEASE_W-1:0] RELEASE_LAST = RDD_ST_RELEASES;

  reg [2:0] rdd_stc_state_q;
  reg rdd_stc_boot_q;
  reg rdd_stc_request_q;
  reg [GROUP_W-1:0] rdd_stc_group_q;
  reg [SLOT_W-1:0] rdd_stc_slot_q;
  reg [SIG_CNT_W-1:0] rdd_stc_sig_cnt_q;
  reg rdd_stc_ok_q;
  reg [RDD_CMP_GROUPS-1:0] rdd_stc_cmp_seen_q;
  reg rdd_stc_sig_seen_q;
  reg rdd_stc_active_q;
  reg rdd_stc_quiet_q;
  reg rdd_stc_release_q;
  reg [RELEASE_W-1:0] rdd_stc_releases_q;
  reg rdd_stc_fallback_q;

  // Pass control, constant in the dual build
  wire rdd_stc_core_chk;
  wire rdd_stc_core_last;
  wire rdd_stc_cmp_vote_hit;
  wire rdd_stc_sig_flag_ok;
  wire rdd_stc_vote_seen;
  wire rdd_stc_vote_prior_seen;
  wire rdd_stc_masked;
  wire rdd_stc_cmp_primed;

  wire [RDD_CMP_GROUPS-1:0] rdd_stc_group_bit = {{(RDD_CMP_GROUPS - 1) {1'b0}}, 1'b1} << rdd_stc_group_q;
  wire [RDD_CMP_GROUPS-1:0] rdd_stc_group_next_bit = rdd_stc_group_bit << 1;
  wire rdd_stc_pending_zero = (ivl_pending_cnt == {RDD_PEND_CNT_W{1'b0}});
  wire rdd_stc_ready = rbk_halted & ~rbk_busy & ~err_rollback_start & rdd_stc_pending_zero &
      ~rdd_stc_masked;

  // Hand-back of a requested start
  // rdd_err answers a detection one cycle later, and rbk_busy follows the start pulse by one
  // more, so we look at the pulse and the mask. A recovery started in the start cycle came from
  // the cycle before it, and one started in the lead cycle came from the start cycle. Either way
  // we wait for it to resume. An uncorrectable pair drops the request instead.
  wire rdd_stc_give_back = err_rollback_start | rdd_stc_masked;
  wire rdd_stc_requested_lead = (rdd_stc_state_q == ST_LEAD) & ~rdd_stc_boot_q;
  wire rdd_stc_enter_lead = ((rdd_stc_state_q == ST_IDLE) & rdd_stc_boot_q & rdd_stc_cmp_primed) |
      ((rdd_stc_state_q == ST_START) & ~rdd_stc_give_back & ~rdd_stc_fallback_q & ~err_uncorr);
  assign stc_st_active = rdd_stc_active_q;

  // Cycle checks
  // Outside its flag cycle a step expects quiet detectors, so a difference from the cores while
  // the mask is up fails the step it falls in. The lead cycle counts with the first step.
  wire [RDD_CMP_GROUPS-1:0] rdd_stc_cmp_expect = (rdd_stc_slot_q == SLOT_FLAG) ?
      rdd_stc_group_bit : {RDD_CMP_GROUPS{1'b0}};
  wire rdd_stc_out_hit = (cmp_mismatch_q == rdd_stc_cmp_expect) & rdd_stc_cmp_vote_hit;
  wire rdd_stc_cmp_hit = rdd_stc_out_hit & ~sig_cmp_valid;
  wire rdd_stc_sig_hit = ((rdd_stc_sig_cnt_q == SIG_FLAG) ?
      (sig_cmp_valid & sig_cmp_test & rdd_stc_sig_flag_ok) : ~sig_cmp_valid) & rdd_stc_out_hit;
  wire rdd_stc_step_first = (rdd_stc_group_q == {GROUP_W{1'b0}}) & rdd_stc_core_chk;
  wire rdd_stc_all_seen = (&rdd_stc_cmp_seen_q) & rdd_stc_sig_seen_q & rdd_stc_vote_seen;

  assign st_busy = (rdd_stc_state_q != ST_IDLE) | rdd_stc_request_q | rdd_stc_boot_q;

  // Switches
  // A request waits in ST_IDLE while the pair is in split mode or a switch has started. rdd_err
  // starts no switch while stc_st_busy is high, and that covers a waiting request only in
  // lockstep, so in any cycle at most one of the two sequences can start.
  wire rdd_stc_switch_hold = rbk_split_q | rbk_switch_busy | err_switch_start;
  assign stc_st_busy = rdd_stc_boot_q | stc_st_halt | (rdd_stc_request_q & ~rbk_split_q);

  // Instruction boundary
  // The halt reaches the main port two cycles after stc_st_halt, too late to see the records
  // retired meanwhile. So a request first holds retirement ready low, and we raise the halt only
  // in a cycle whose port ready was low and whose newest main record ends its instruction. The
  // hold stays up until rdd_rbk takes the halt. While the newest record is continued we drop the
  // hold for one cycle in three, at most RDD_ST_RELEASES times. A core can keep one record out
  // of step in every open cycle, so after the last release we halt inside the instruction all the
  // same when a recovery target exists, and in the start cycle ask rdd_err for a rollback to the
  // target instead of testing. Without a target we drop the request there and clear st_done. A
  // rollback or resynchronization that starts by then takes the place of either.
  wire rdd_stc_newest_cont = stg_main_valid_r1[1] ? stg_main_cont_r1[1] :
      stg_main_valid_r1[0] ? stg_main_cont_r1[0] : ivl_mid_instr;
  wire rdd_stc_idle_free = (rdd_stc_state_q == ST_IDLE) & ~rdd_stc_boot_q & ~rdd_stc_switch_hold &
      ~err_uncorr;
  wire rdd_stc_holding = (st_request | rdd_stc_request_q) & rdd_stc_idle_free;
  // A target that appears after the last release cancels a release already planned, so the
  // halt comes in the first held cycle that sees it.
  wire rdd_stc_spent = (rdd_stc_releases_q == RELEASE_LAST);
  wire rdd_stc_bound = rdd_stc_spent & ivl_target_recoverable;
  wire rdd_stc_open = rdd_stc_release_q & ~rdd_stc_bound;
  assign stc_ret_hold = (rdd_stc_holding & ~rdd_stc_open) | stc_st_halt;
  wire rdd_stc_boundary = rdd_stc_quiet_q & ~rdd_stc_open & (~rdd_stc_newest_cont | rdd_stc_bound);
  wire rdd_stc_drop = rdd_stc_idle_free & rdd_stc_request_q & rdd_stc_quiet_q & ~rdd_stc_open &
      rdd_stc_newest_cont & rdd_stc_spent & ~ivl_target_recoverable & ~rdd_stc_give_back &
      ~rbk_busy;
  assign stc_st_rollback = (rdd_stc_state_q == ST_START) & rdd_stc_fallback_q & ~rdd_stc_give_back;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_stc_state_q <= ST_IDLE;
      rdd_stc_boot_q <= 1'b1;
      rdd_stc_request_q <= 1'b0;
      rdd_stc_group_q <= {GROUP_W{1'b0}};
      rdd_stc_slot_q <= {SLOT_W{1'b0}};
      rdd_stc_sig_cnt_q <= {SIG_CNT_W{1'b0}};
      rdd_stc_ok_q <= 1'b0;
      rdd_stc_cmp_seen_q <= {RDD_CMP_GROUPS{1'b0}};
      rdd_stc_sig_seen_q <= 1'b0;
      stc_cmp_inject <= {RDD_CMP_GROUPS{1'b0}};
      stc_sig_test <= 1'b0;
      rdd_stc_active_q <= 1'b0;
      rdd_stc_quiet_q <= 1'b0;
      rdd_stc_release_q <= 1'b0;
      rdd_stc_releases_q <= {RELEASE_W{1'b0}};
      rdd_stc_fallback_q <= 1'b0;
      stc_st_halt <= 1'b0;
      stc_boot_done <= 1'b0;
      stc_st_miss <= 1'b0;
      stc_st_end <= 1'b0;
      st_done <= 1'b0;
      st_pass <= 1'b0;
      st_cmp_detect <= {RDD_CMP_GROUPS{1'b0}};
      st_sig_detect <= 1'b0;
    end else begin
      stc_cmp_inject <= {RDD_CMP_GROUPS{1'b0}};
      stc_sig_test <= 1'b0;
      stc_st_miss <= 1'b0;
      stc_st_end <= 1'b0;

      // Port ready low in the next cycle: our hold, a sequence of rdd_rbk or its halt
      rdd_stc_quiet_q <= stc_ret_hold | rbk_busy | rdd_stc_boot_q | (rdd_stc_state_q != ST_IDLE);
      // Port ready is still low in the drop cycle and the one after it. A release needs the
      // registered request and never follows a drop, so a request arriving then gets a whole hold.
      rdd_stc_release_q <= rdd_stc_newest_cont & rdd_stc_quiet_q & ~rdd_stc_release_q &
          ~rdd_stc_bound & rdd_stc_request_q & ~rdd_stc_drop;

      // Releases of the hold, counted again after a rollback
      if (~rdd_stc_holding | rbk_busy | rdd_stc_drop) begin
        rdd_stc_releases_q <= {RELEASE_W{1'b0}};
      end else if (rdd_stc_release_q & (rdd_stc_releases_q != RELEASE_LAST)) begin
        rdd_stc_releases_q <= rdd_stc_releases_q + 1'b1;
      end
      if (rdd_stc_give_back | (rdd_stc_state_q != ST_WAIT)) begin
        rdd_stc_fallback_q <= 1'b0;
      end

      if (st_request) begin
        rdd_stc_request_q <= 1'b1;
      end
      if (rdd_stc_enter_lead) begin
        rdd_stc_state_q <= ST_LEAD;
        rdd_stc_active_q <= 1'b1;
        rdd_stc_group_q <= {GROUP_W{1'b0}};
        rdd_stc_slot_q <= {SLOT_W{1'b0}};
        rdd_stc_cmp_seen_q <= {RDD_CMP_GROUPS{1'b0}};
        rdd_stc_sig_seen_q <= 1'b0;
      end

      case (rdd_stc_state_q)
        ST_IDLE: begin
          if (!rdd_stc_boot_q && rdd_stc_request_q &&
              (err_uncorr || rdd_stc_drop || (!rdd_stc_switch_hold && rdd_stc_boundary))) begin
            // An uncorrectable pair stays halted until reset, so a request then is dropped
            rdd_stc_request_q <= st_request;
            if (rdd_stc_drop) begin
              st_done <= 1'b0;
            end else if (!err_uncorr) begin
              rdd_stc_state_q <= ST_WAIT;
              stc_st_halt <= 1'b1;
              // A rollback that starts now or has just started restores a whole instruction
              rdd_stc_fallback_q <= rdd_stc_newest_cont & ~err_rollback_start & ~rbk_busy;
            end
          end
        end

        ST_WAIT: begin
          if (err_uncorr) begin
            rdd_stc_state_q <= ST_IDLE;
            stc_st_halt <= 1'b0;
          end else if (rdd_stc_ready) begin
            rdd_stc_state_q <= ST_START;
          end
        end

        // Start cycle, still unmasked. After a halt inside an instruction we wait for its rollback.
        ST_START: begin
          if (err_uncorr) begin
            rdd_stc_state_q <= ST_IDLE;
            stc_st_halt <= 1'b0;
          end else if (rdd_stc_give_back | rdd_stc_fallback_q) begin
            rdd_stc_state_q <= ST_WAIT;
          end
        end

        // One quiet cycle with the mask up before the first injection
        ST_LEAD: begin
          if (rdd_stc_requested_lead & err_uncorr) begin
            rdd_stc_state_q <= ST_IDLE;
            rdd_stc_active_q <= 1'b0;
            stc_st_halt <= 1'b0;
          end else if (rdd_stc_requested_lead & rdd_stc_give_back) begin
            rdd_stc_state_q  <= ST_WAIT;
            rdd_stc_active_q <= 1'b0;
          end else begin
            rdd_stc_state_q <= ST_CMP;
            rdd_stc_ok_q <= rdd_stc_cmp_hit;
            stc_cmp_inject <= {{(RDD_CMP_GROUPS - 1) {1'b0}}, 1'b1};
          end
        end

        ST_CMP: begin
          rdd_stc_slot_q <= rdd_stc_slot_q + 1'b1;
          rdd_stc_ok_q <= (((rdd_stc_slot_q == {SLOT_W{1'b0}}) & ~rdd_stc_step_first) |
                           rdd_stc_ok_q) & rdd_stc_cmp_hit;
          if (rdd_stc_slot_q == SLOT_LAST) begin
            if (rdd_stc_core_chk) begin
              rdd_stc_cmp_seen_q <= rdd_stc_cmp_seen_q |
                  ((rdd_stc_ok_q & rdd_stc_cmp_hit) ? rdd_stc_group_bit : {RDD_CMP_GROUPS{1'b0}});
            end
            if (!rdd_stc_core_last) begin
              stc_cmp_inject <= rdd_stc_group_bit;
            end else if (rdd_stc_group_q == GROUP_LAST) begin
              rdd_stc_state_q <= ST_SIG;
              rdd_stc_sig_cnt_q <= {SIG_CNT_W{1'b0}};
              stc_sig_test <= 1'b1;
            end else begin
              rdd_stc_group_q <= rdd_stc_group_q + 1'b1;
              stc_cmp_inject  <= rdd_stc_group_next_bit;
            end
          end
        end

        ST_SIG: begin
          rdd_stc_sig_cnt_q <= rdd_stc_sig_cnt_q + 1'b1;
          rdd_stc_ok_q <= ((rdd_stc_sig_cnt_q == {SIG_CNT_W{1'b0}}) | rdd_stc_ok_q) &
              rdd_stc_sig_hit;
          if ((rdd_stc_sig_cnt_q == SIG_LAST) & rdd_stc_core_chk) begin
            rdd_stc_sig_seen_q <= rdd_stc_ok_q & rdd_stc_sig_hit;
          end
          if ((rdd_stc_sig_cnt_q == SIG_LAST) & rdd_stc_core_last) begin
            rdd_stc_state_q <= ST_FINISH;
            rdd_stc_active_q <= 1'b0;
            stc_st_end <= 1'b1;
            stc_st_miss <= ~((&rdd_stc_cmp_seen_q) & rdd_stc_vote_prior_seen & rdd_stc_ok_q &
                             rdd_stc_sig_hit);
            if (rdd_stc_boot_q) begin
              stc_boot_done <= 1'b1;
            end else begin
              stc_st_halt <= 1'b0;
            end
          end else if (rdd_stc_sig_cnt_q == SIG_LAST) begin
            rdd_stc_sig_cnt_q <= {SIG_CNT_W{1'b0}};
            stc_sig_test <= 1'b1;
          end
        end

        ST_FINISH: begin
          rdd_stc_state_q <= ST_IDLE;
          rdd_stc_boot_q <= 1'b0;
          st_done <= 1'b1;
          st_pass <= rdd_stc_all_seen;
          st_cmp_detect <= rdd_stc_cmp_seen_q;
          st_sig_detect <= rdd_stc_sig_seen_q;
        end

        default: rdd_stc_state_q <= ST_IDLE;
      endcase
    end
  end

  generate
    if (RDD_CORES == 3) begin : g_triple
      reg [RDD_CORE_W-1:0] core_q;
      reg primed_q;
      reg [RDD_CMP_GROUPS-1:0] third_cmp_seen_q;
      reg third_sig_seen_q;
      reg [RDD_CMP_GROUPS-1:0] main_cmp_seen_q;
      reg main_sig_seen_q;
      reg [RDD_CMP_GROUPS-1:0] third_cmp_detect_q;
      reg third_sig_detect_q;
      reg [RDD_CMP_GROUPS-1:0] main_cmp_detect_q;
      reg main_sig_detect_q;

      wire cmp_slot_end = (rdd_stc_state_q == ST_CMP) & (rdd_stc_slot_q == SLOT_LAST);
      wire sig_slot_end = (rdd_stc_state_q == ST_SIG) & (rdd_stc_sig_cnt_q == SIG_LAST);
      wire core_main = (core_q == RDD_CORE_MAIN);
      wire core_third = (core_q == RDD_CORE_THIRD);
      wire [RDD_CMP_GROUPS-1:0] cmp_slot_seen = (rdd_stc_ok_q & rdd_stc_cmp_hit) ?
          rdd_stc_group_bit : {RDD_CMP_GROUPS{1'b0}};
      wire sig_slot_seen = rdd_stc_ok_q & rdd_stc_sig_hit;

      // Expected vote
      // A difference in the main copy outvotes the main core, and one in a trailing copy names
      // that core. Every other cycle of a slot must show an equal vote.
      wire [1:0] vote_expect = core_main ? RDD_VOTE_MAIN : RDD_VOTE_TRAIL;
      wire cmp_vote_named = (cmp_vote_q == vote_expect) & (core_main | (cmp_vote_core_q == core_q));
      wire [RDD_CMP_GROUPS-1:0] main_out_expect = core_main ? rdd_stc_cmp_expect :
          {RDD_CMP_GROUPS{1'b0}};
      wire cmp_vote_ok = (rdd_stc_slot_q == SLOT_FLAG) ? cmp_vote_named :
          (cmp_vote_q == RDD_VOTE_EQUAL);
      wire sig_vote_named = (sig_cmp_vote == vote_expect) &
          (core_main | (sig_cmp_vote_core == core_q));

      assign rdd_stc_core_chk = (core_q == RDD_CORE_CHK);
      assign rdd_stc_core_last = core_main;
      assign rdd_stc_cmp_vote_hit = cmp_vote_ok & (cmp_main_out_q == main_out_expect);

      // An outvoted trailing core still leaves a matching interval
      assign rdd_stc_sig_flag_ok = (sig_cmp_mismatch == core_main) & sig_vote_named;
      assign rdd_stc_vote_prior_seen = rdd_stc_sig_seen_q & (&third_cmp_seen_q) &
          third_sig_seen_q & (&main_cmp_seen_q);
      assign rdd_stc_vote_seen = (&third_cmp_seen_q) & third_sig_seen_q & (&main_cmp_seen_q) &
          main_sig_seen_q;
      assign rdd_stc_masked = err_mask_valid;
      assign rdd_stc_cmp_primed = primed_q;
      assign stc_cmp_inject_core = core_q;
      assign stc_sig_test_core = core_q;
      assign st_third_cmp_detect = third_cmp_detect_q;
      assign st_third_sig_detect = third_sig_detect_q;
      assign st_main_cmp_detect = main_cmp_detect_q;
      assign st_main_sig_detect = main_sig_detect_q;

      // The compare registers load the held main copy for three cycles after reset, one more
      // than in the dual build, and drop any injection meanwhile. We hold the boot run back by
      // that cycle so its first injection reaches a live compare.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          primed_q <= 1'b0;
        end else begin
          primed_q <= 1'b1;
        end
      end

      // Core order of every step: checker, third, main
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          core_q <= RDD_CORE_CHK;
          third_cmp_seen_q <= {RDD_CMP_GROUPS{1'b0}};
          third_sig_seen_q <= 1'b0;
          main_cmp_seen_q <= {RDD_CMP_GROUPS{1'b0}};
          main_sig_seen_q <= 1'b0;
          third_cmp_detect_q <= {RDD_CMP_GROUPS{1'b0}};
          third_sig_detect_q <= 1'b0;
          main_cmp_detect_q <= {RDD_CMP_GROUPS{1'b0}};
          main_sig_detect_q <= 1'b0;
        end else begin
          if (rdd_stc_enter_lead) begin
            core_q <= RDD_CORE_CHK;
            third_cmp_seen_q <= {RDD_CMP_GROUPS{1'b0}};
            third_sig_seen_q <= 1'b0;
            main_cmp_seen_q <= {RDD_CMP_GROUPS{1'b0}};
            main_sig_seen_q <= 1'b0;
          end
          if (cmp_slot_end | sig_slot_end) begin
            core_q <= core_main ? RDD_CORE_CHK :
                (rdd_stc_core_chk ? RDD_CORE_THIRD : RDD_CORE_MAIN);
          end
          if (cmp_slot_end & core_third) begin
            third_cmp_seen_q <= third_cmp_seen_q | cmp_slot_seen;
          end
          if (cmp_slot_end & core_main) begin
            main_cmp_seen_q <= main_cmp_seen_q | cmp_slot_seen;
          end
          if (sig_slot_end & core_third) begin
            third_sig_seen_q <= sig_slot_seen;
          end
          if (sig_slot_end & core_main) begin
            main_sig_seen_q <= sig_slot_seen;
          end
          if (rdd_stc_state_q == ST_FINISH) begin
            third_cmp_detect_q <= third_cmp_seen_q;
            third_sig_detect_q <= third_sig_seen_q;
            main_cmp_detect_q  <= main_cmp_seen_q;
            main_sig_detect_q  <= main_sig_seen_q;
          end
        end
      end
    end else begin : g_dual
      assign rdd_stc_core_chk = 1'b1;
      assign rdd_stc_core_last = 1'b1;
      assign rdd_stc_cmp_vote_hit = 1'b1;
      assign rdd_stc_sig_flag_ok = sig_cmp_mismatch;
      assign rdd_stc_vote_prior_seen = 1'b1;
      assign rdd_stc_vote_seen = 1'b1;
      assign rdd_stc_masked = 1'b0;
      assign rdd_stc_cmp_primed = 1'b1;
      assign stc_cmp_inject_core = RDD_CORE_CHK;
      assign stc_sig_test_core = RDD_CORE_CHK;
      assign st_third_cmp_detect = {RDD_CMP_GROUPS{1'b0}};
      assign st_third_sig_detect = 1'b0;
      assign st_main_cmp_detect = {RDD_CMP_GROUPS{1'b0}};
      assign st_main_sig_detect = 1'b0;
    end
  endgenerate

endmodule
