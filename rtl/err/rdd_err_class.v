// Error classification.
// Every detection arrives in T+2 and is classified in that cycle from a few
// registered facts (rollback running, after-effect window, the previous
// rollback's target and the escalation state) and from the target as it stands
// after any match of the same cycle. rdd_ivl gives the target and the target
// that a match of its oldest pending interval would make, both from registers,
// and we pick between them here from the signature compare. The rollback start,
// the sticky uncorrectable flag and the status set vector all take effect in
// T+3.
// The winning event of the cycle and the counter increments are registered here
// and written into records and counters one cycle later. In the triple build a
// trailing core outvoted alone starts a resynchronization instead of a rollback,
// and we mask that core from the start until the main core's resume.
// The dual build also starts the switches between lockstep and split mode here.
// A switch keeps its pending intervals, so the first difference classified in
// its halt wait is recovered without a rollback start, and the rollback's
// window, escalation and repeat rules leave it alone.
// A requested self-test that had to halt the main core inside an instruction asks
// for a rollback to the target in its start cycle. That rollback starts like a
// recovered one but is counted only, like a resynchronization that becomes one.
module rdd_err_class (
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
    rbk_discard,
    rbk_busy,
    rbk_window,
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
    stc_st_miss,
    stc_st_rollback,
    stc_mode_req,
    cfg_split_en,
    cfg_esc_count,
    cfg_esc_window,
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
    rdd_err_set,
    rdd_err_evt_valid_q,
    rdd_err_evt_first_q,
    rdd_err_evt_info_q,
    rdd_err_evt_addr_q,
    rdd_err_inc_rollback,
    rdd_err_inc_resync_q,
    rdd_err_inc_mismatch_q,
    rdd_err_inc_after_q,
    rdd_err_inc_latent_q,
    rdd_err_inc_wrerr_q
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  // The vote inputs and the resynchronization's events carry nothing in the dual build
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] cmp_vote_q;
  input wire [RDD_CORE_W-1:0] cmp_vote_core_q;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [RDD_TAG_W-1:0] sig_cmp_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] sig_cmp_vote;
  input wire [RDD_CORE_W-1:0] sig_cmp_vote_core;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ivl_target_recoverable;
  input wire [RDD_TAG_W-1:0] ivl_target_tag;
  input wire [RDD_TARGET_ID_W-1:0] ivl_target_id;
  input wire ivl_head_valid;
  input wire [RDD_TAG_W-1:0] ivl_head_tag;
  input wire ivl_head_recoverable;
  input wire [RDD_TARGET_ID_W-1:0] ivl_head_id;
  input wire ivl_head_advance;
  input wire ivl_discarded;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ivl_resync_rollback;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rbk_discard;
  input wire rbk_busy;
  input wire rbk_window;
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
  input wire stc_st_miss;
  input wire stc_st_rollback;
  input wire stc_mode_req;
  input wire cfg_split_en;
  input wire [7:0] cfg_esc_count;
  input wire [31:0] cfg_esc_window;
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
  output wire [3:0] rdd_err_set;
  output reg rdd_err_evt_valid_q;
  output reg rdd_err_evt_first_q;
  output reg [31:0] rdd_err_evt_info_q;
  output reg [RDD_PADDR_W-1:0] rdd_err_evt_addr_q;
  output wire [1:0] rdd_err_inc_rollback;
  output wire rdd_err_inc_resync_q;
  output reg rdd_err_inc_mismatch_q;
  output reg rdd_err_inc_after_q;
  output reg [1:0] rdd_err_inc_latent_q;
  output reg rdd_err_inc_wrerr_q;

  reg rdd_err_start_q;
  reg rdd_err_uncorr_q;
  reg rdd_err_freeze_q;
  reg rdd_err_last_valid_q;
  reg [RDD_TARGET_ID_W-1:0] rdd_err_last_id_q;
  reg [7:0] rdd_err_esc_count_q;
  reg [31:0] rdd_err_esc_timer_q;
  reg rdd_err_esc_open_q;
  reg rdd_err_esc_hit_q;
  reg rdd_err_seq_q;
  reg rdd_err_resume_q;
  reg rdd_err_sw_start_q;
  reg rdd_err_sw_split_q;
  reg rdd_err_sw_run_q;
  reg rdd_err_sw_diff_q;
  reg rdd_err_sw_rec_q;

  // Terms of the triple build, constant in the dual build
  wire [RDD_CMP_GROUPS-1:0] rdd_err_cmp_groups;
  wire rdd_err_sig_hit;
  wire rdd_err_trail;
  wire [RDD_CORE_W-1:0] rdd_err_vote_field;
  wire rdd_err_resync_begin_q;
  wire rdd_err_first_diff;
  wire rdd_err_resync_evt;
  wire rdd_err_conv_evt;

  // Self-test gate
  // rdd_stc gives a requested start back in its lead cycle, the first one under the mask, when
  // we have just started a recovery or the pair is uncorrectable. We look at the same registers,
  // so whatever the cores report in that cycle is classified as well.
  reg rdd_err_st_prev_q;
  wire rdd_err_st_given_back = stc_st_active & ~rdd_err_st_prev_q &
      (rdd_err_start_q | err_mask_valid | rdd_err_uncorr_q);
  wire rdd_err_st_masked = stc_st_active & ~rdd_err_st_given_back;

  // Compare detections, ignored while self-test drives them. Split mode has no
  // compare, so flags reported there are dropped too, except in its first two
  // cycles, which still carry outputs driven in lockstep up to D.
  wire rdd_err_cmp_hit = |rdd_err_cmp_groups;
  reg [1:0] rdd_err_split_age_q;
  wire rdd_err_split_quiet = rbk_split_q & (&rdd_err_split_age_q);
  wire rdd_err_mismatch = (rdd_err_cmp_hit | rdd_err_sig_hit) & ~rdd_err_st_masked &
      ~rdd_err_split_quiet;

  // Match of the oldest pending interval, taken under the same terms as in
  // rdd_ivl. Our freeze stops its compares only until the rollback's discard.
  wire rdd_err_match = sig_cmp_valid & ~sig_cmp_test & ivl_head_valid
      & (sig_cmp_tag == ivl_head_tag) & ~(rdd_err_freeze_q & ~ivl_discarded) & ~stc_st_active
      & ~rbk_discard & ~sig_cmp_mismatch;

  // Target after this cycle's match
  wire rdd_err_target_recoverable = rdd_err_match ? ivl_head_recoverable : ivl_target_recoverable;
  wire [RDD_TAG_W-1:0] rdd_err_target_tag = rdd_err_match ? ivl_head_tag : ivl_target_tag;
  wire [RDD_TARGET_ID_W-1:0] rdd_err_target_id = rdd_err_match ? ivl_head_id : ivl_target_id;
  wire rdd_err_advance = rdd_err_match & ivl_head_advance;

  // Detector of the mismatch, lowest compare group first
  reg [4:0] rdd_err_det_src;
  reg [RDD_TAG_W-1:0] rdd_err_det_tag;
  integer group;
  always @(*) begin
    rdd_err_det_src = RDD_SRC_SIG;
    rdd_err_det_tag = sig_cmp_tag;
    for (group = RDD_CMP_GROUPS - 1; group >= 0; group = group - 1) begin
      if (rdd_err_cmp_groups[group]) begin
        rdd_err_det_src = group[4:0];
        rdd_err_det_tag = rdd_err_target_tag;
      end
    end
  end

  // Mismatch class
  // Our own start pulse stands in for rbk_busy and rbk_window in the one cycle
  // before rdd_rbk has registered them. During a switch rbk_window covers its
  // halt wait up to A, and the first difference from S to A is recovered.
  wire rdd_err_in_window = (rbk_window & ~rdd_err_sw_run_q) | rdd_err_start_q |
      rdd_err_resync_begin_q;
  wire rdd_err_in_rollback = rbk_busy | rdd_err_start_q | rdd_err_resync_begin_q |
      rdd_err_sw_start_q;
  wire rdd_err_sw_window = rdd_err_sw_start_q | (rdd_err_sw_run_q & rbk_window);
  wire rdd_err_sw_first = rdd_err_mismatch & ~rdd_err_uncorr_q & rdd_err_sw_window &
      ~rdd_err_sw_diff_q;
  wire rdd_err_sw_rec = rdd_err_sw_first & rdd_err_target_recoverable;
  // A match in this cycle is applied before the mismatch, so a target that
  // advances now is a new one for the repeat rule.
  wire rdd_err_same_target = rdd_err_last_valid_q & (ivl_target_id == rdd_err_last_id_q);
  wire rdd_err_repeat = rdd_err_same_target & ~rdd_err_advance;
  wire rdd_err_esc_fresh = cfg_esc_count == 8'd1;
  wire rdd_err_escalate = rdd_err_esc_open_q ? rdd_err_esc_hit_q : rdd_err_esc_fresh;

  wire rdd_err_mm_after = rdd_err_mismatch & ~rdd_err_uncorr_q &
      ((rdd_err_in_window & ~rdd_err_first_diff) | (rdd_err_sw_window & rdd_err_sw_diff_q));
  wire rdd_err_mm_rec = rdd_err_mismatch & ~rdd_err_uncorr_q & ~rdd_err_in_rollback &
      ~rdd_err_trail & rdd_err_target_recoverable & ~rdd_err_repeat & ~rdd_err_escalate;
  wire rdd_err_mm_resync = rdd_err_mismatch & ~rdd_err_uncorr_q & ~rdd_err_in_rollback &
      rdd_err_trail & rdd_err_target_recoverable & ~rdd_err_escalate;
  wire rdd_err_mm_conv = rdd_err_first_diff & rdd_err_target_recoverable & ~rdd_err_repeat &
      ~rdd_err_escalate;
  wire rdd_err_mm_unc = rdd_err_mismatch & ~rdd_err_mm_after & ~rdd_err_mm_rec &
      ~rdd_err_mm_resync & ~rdd_err_mm_conv & ~rdd_err_sw_rec;

  // A resynchronization restores the majority's own state, so the repeat rule
  // leaves it alone. The first difference of one is a rollback and takes it.
  reg [4:0] rdd_err_unc_src;
  always @(*) begin
    if (rdd_err_uncorr_q | (rdd_err_in_rollback & ~rdd_err_first_diff))
      rdd_err_unc_src = rdd_err_det_src;
    else if (~rdd_err_target_recoverable) rdd_err_unc_src = RDD_SRC_NO_TARGET;
    else if (rdd_err_repeat & ~rdd_err_trail) rdd_err_unc_src = RDD_SRC_REPEAT;
    else rdd_err_unc_src = RDD_SRC_ESCALATE;
    // The first difference of a switch is uncorrectable only without a target
    if (rdd_err_sw_first) rdd_err_unc_src = RDD_SRC_NO_TARGET;
  end

  // Other detections
  wire rdd_err_dbe = cps_rd_valid & (|cps_rd_dbe);
  wire rdd_err_sbe = cps_rd_valid & (|cps_rd_sbe);
  wire rdd_err_other_unc = rbk_halt_timeout | rbk_restore_timeout | rdd_err_dbe | rpl_mismatch;

  wire rdd_err_unc_evt = rdd_err_mm_unc | rdd_err_other_unc;
  wire rdd_err_rec_evt = rdd_err_mm_rec & ~rdd_err_other_unc;
  wire rdd_err_latent_evt = rdd_err_sbe | stc_st_miss;
  wire rdd_err_recovered = rdd_err_rec_evt | rdd_err_resync_evt | rdd_err_conv_evt;
  wire rdd_err_rollback_evt = rdd_err_rec_evt | rdd_err_conv_evt;
  wire rdd_err_sw_rec_evt = rdd_err_sw_rec & ~rdd_err_other_unc;

  // Self-test rollback, yielding to every other event of the cycle
  wire rdd_err_st_rollback = stc_st_rollback & ~rdd_err_uncorr_q & ~rdd_err_unc_evt &
      ~rdd_err_recovered & ~rdd_err_in_rollback & rdd_err_target_recoverable;

  assign rdd_err_set[RDD_FAULT_RECOVERED] = rdd_err_recovered | rdd_err_sw_rec_evt;
  assign rdd_err_set[RDD_FAULT_UNCORR] = rdd_err_unc_evt;
  assign rdd_err_set[RDD_FAULT_LATENT] = rdd_err_latent_evt;
  assign rdd_err_set[RDD_FAULT_WRERR] = vsb_wr_err_valid;

  // Triple build: vote outcome, resynchronization and the masked core
  generate
    if (RDD_CORES == 3) begin : g_triple
      reg [1:0] vote;
      reg [RDD_CORE_W-1:0] vote_core;
      reg begin_q;
      reg [RDD_CORE_W-1:0] core_q;
      reg run_q;
      reg conv_q;
      reg [2:0] age_q;
      reg mask_q;
      reg vote_mask_q;
      reg [RDD_CORE_W-1:0] mask_core_q;
      reg resume_q;
      reg inc_resync_q;
      reg inc_conv_q;
      reg inc_cont_q;

      // Output vote reported in S
      // rdd_cmp formed it in S-1, before our mask reached it, so we leave the masked core out
      // here. Only that core outvoted alone is then no difference, and every other outcome is a
      // difference of the voting pair.
      wire cmp_late = begin_q & (cmp_vote_q == RDD_VOTE_TRAIL) & (cmp_vote_core_q == mask_core_q);
      wire [1:0] cmp_vote = cmp_late ? RDD_VOTE_EQUAL
          : (begin_q & (cmp_vote_q != RDD_VOTE_EQUAL)) ? RDD_VOTE_SPLIT : cmp_vote_q;
      wire [RDD_CORE_W-1:0] cmp_vote_core = begin_q ? RDD_CORE_MAIN : cmp_vote_core_q;
      assign rdd_err_cmp_groups = cmp_mismatch_q & {RDD_CMP_GROUPS{~cmp_late}};

      // The signature vote joins the output vote as one more group
      wire sig_event = sig_cmp_valid & ~sig_cmp_test & (sig_cmp_vote != RDD_VOTE_EQUAL);
      always @(*) begin
        if (~sig_event) begin
          vote = cmp_vote;
          vote_core = cmp_vote_core;
        end else if (cmp_vote == RDD_VOTE_EQUAL) begin
          vote = sig_cmp_vote;
          vote_core = sig_cmp_vote_core;
        end else if ((cmp_vote == sig_cmp_vote) & ((cmp_vote != RDD_VOTE_TRAIL)
            | (cmp_vote_core == sig_cmp_vote_core))) begin
          vote = cmp_vote;
          vote_core = cmp_vote_core;
        end else begin
          vote = RDD_VOTE_SPLIT;
          vote_core = RDD_CORE_MAIN;
        end
      end

      assign rdd_err_sig_hit = sig_event;
      assign rdd_err_trail = vote == RDD_VOTE_TRAIL;
      assign rdd_err_vote_field = (vote == RDD_VOTE_TRAIL) ? vote_core
          : (vote == RDD_VOTE_SPLIT) ? 2'd3 : 2'd0;

      // The first difference between the two voting cores makes the sequence a
      // rollback. An output difference counts until the halt wait ends, a
      // signature compare up to S+6, because its interval retired before the halt.
      wire running = begin_q | run_q;
      wire sig_open = begin_q | (run_q & (age_q <= 3'd6));
      assign rdd_err_resync_begin_q = begin_q;
      assign rdd_err_first_diff = rdd_err_mismatch & ~rdd_err_uncorr_q & running & ~conv_q &
          (rdd_err_in_window | (sig_event & sig_open));
      assign rdd_err_resync_evt = rdd_err_mm_resync & ~rdd_err_other_unc;
      assign rdd_err_conv_evt = rdd_err_mm_conv & ~rdd_err_other_unc;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          begin_q <= 1'b0;
          core_q <= RDD_CORE_MAIN;
          run_q <= 1'b0;
          conv_q <= 1'b0;
          age_q <= 3'd0;
          mask_q <= 1'b0;
          vote_mask_q <= 1'b0;
          mask_core_q <= RDD_CORE_MAIN;
          resume_q <= 1'b0;
          inc_resync_q <= 1'b0;
          inc_conv_q <= 1'b0;
          inc_cont_q <= 1'b0;
        end else begin
          begin_q <= rdd_err_resync_evt;
          if (rdd_err_resync_evt) core_q <= vote_core;
          run_q  <= begin_q | (run_q & ~rbk_done);
          conv_q <= running & ~rbk_done & (conv_q | rdd_err_conv_evt);
          if (begin_q) age_q <= 3'd1;
          else if (run_q & (age_q != 3'd7)) age_q <= age_q + 3'd1;

          // Masks of the reported cycles S to the main core's resume at its port
          // rdd_sig votes in the reported cycle and rdd_cmp a cycle before it, so the mask of
          // rdd_cmp ends one cycle earlier. Its start in S-1 is made up for above.
          resume_q <= rbk_resume;
          mask_q <= rdd_err_resync_evt | (mask_q & ~resume_q);
          vote_mask_q <= (rdd_err_resync_evt | vote_mask_q) & ~rbk_resume;
          if (rdd_err_resync_evt) mask_core_q <= vote_core;

          inc_resync_q <= rdd_err_resync_evt;
          inc_conv_q   <= rdd_err_conv_evt;
          inc_cont_q   <= ivl_resync_rollback & ~rdd_err_uncorr_q;
        end
      end

      assign err_resync_start = begin_q;
      assign err_resync_core = core_q;
      assign err_mask_valid = mask_q;
      assign err_vote_mask_valid = vote_mask_q;
      assign err_mask_core = mask_core_q;
      assign rdd_err_inc_resync_q = inc_resync_q;
      assign rdd_err_inc_rollback = {1'b0, rdd_err_start_q | rdd_err_sw_rec_q} + {1'b0, inc_conv_q} +
          {1'b0, inc_cont_q};
    end else begin : g_dual
      assign rdd_err_cmp_groups = cmp_mismatch_q;
      assign rdd_err_sig_hit = sig_cmp_valid & sig_cmp_mismatch & ~sig_cmp_test;
      assign rdd_err_trail = 1'b0;
      assign rdd_err_vote_field = {RDD_CORE_W{1'b0}};
      assign rdd_err_resync_begin_q = 1'b0;
      assign rdd_err_first_diff = 1'b0;
      assign rdd_err_resync_evt = 1'b0;
      assign rdd_err_conv_evt = 1'b0;
      assign err_resync_start = 1'b0;
      assign err_resync_core = RDD_CORE_MAIN;
      assign err_mask_valid = 1'b0;
      assign err_vote_mask_valid = 1'b0;
      assign err_mask_core = RDD_CORE_MAIN;
      assign rdd_err_inc_resync_q = 1'b0;
      assign rdd_err_inc_rollback = {1'b0, rdd_err_start_q | rdd_err_sw_rec_q};
    end
  endgenerate

  // Entry of a SECDED error, lane 0 first
  wire rdd_err_ecc_lane = rdd_err_dbe ? ~cps_rd_dbe[0] : ~cps_rd_sbe[0];
  wire [RDD_PADDR_W-1:0] rdd_err_ecc_addr = {
    {(RDD_PADDR_W - RDD_PAIR_W - 1) {1'b0}}, cps_rd_pair, rdd_err_ecc_lane
  };

  // Event of the cycle, most severe first
  reg rdd_err_evt_valid;
  reg rdd_err_evt_first;
  reg [3:0] rdd_err_evt_class;
  reg [4:0] rdd_err_evt_src;
  reg [RDD_TAG_W-1:0] rdd_err_evt_tag;
  reg [RDD_PADDR_W-1:0] rdd_err_evt_addr;
  always @(*) begin
    rdd_err_evt_valid = 1'b1;
    rdd_err_evt_first = 1'b1;
    rdd_err_evt_class = RDD_CLS_UNCORR;
    rdd_err_evt_src   = rdd_err_det_src;
    rdd_err_evt_tag   = rdd_err_target_tag;
    rdd_err_evt_addr  = {RDD_PADDR_W{1'b0}};
    if (rdd_err_mm_unc) begin
      rdd_err_evt_src = rdd_err_unc_src;
      rdd_err_evt_tag = rdd_err_det_tag;
    end else if (rbk_halt_timeout) begin
      rdd_err_evt_src = RDD_SRC_HALT_TO;
    end else if (rbk_restore_timeout) begin
      rdd_err_evt_src = RDD_SRC_RESTORE_TO;
    end else if (rdd_err_dbe) begin
      rdd_err_evt_src  = RDD_SRC_SECDED_DB;
      rdd_err_evt_addr = rdd_err_ecc_addr;
    end else if (rpl_mismatch) begin
      rdd_err_evt_src = RDD_SRC_REPLAY;
    end else if (rdd_err_mm_rec | rdd_err_mm_resync | rdd_err_mm_conv | rdd_err_sw_rec) begin
      rdd_err_evt_class = RDD_CLS_RECOVERED;
      rdd_err_evt_tag   = rdd_err_det_tag;
    end else if (rdd_err_mm_after) begin
      rdd_err_evt_class = RDD_CLS_AFTER;
      rdd_err_evt_tag   = rdd_err_det_tag;
    end else if (rdd_err_sbe) begin
      rdd_err_evt_class = RDD_CLS_LATENT;
      rdd_err_evt_src   = RDD_SRC_SECDED_SB;
      rdd_err_evt_addr  = rdd_err_ecc_addr;
    end else if (vsb_wr_err_valid) begin
      rdd_err_evt_class = RDD_CLS_WRERR;
      rdd_err_evt_src   = RDD_SRC_WRERR;
      rdd_err_evt_tag   = {RDD_TAG_W{1'b0}};
      rdd_err_evt_addr  = vsb_wr_err_addr;
    end else if (stc_st_miss) begin
      rdd_err_evt_first = 1'b0;
      rdd_err_evt_class = RDD_CLS_LATENT;
      rdd_err_evt_src   = RDD_SRC_SELFTEST;
    end else begin
      rdd_err_evt_valid = 1'b0;
    end
  end

  reg [3:0] rdd_err_evt_tag4;
  always @(*) begin
    rdd_err_evt_tag4 = 4'd0;
    rdd_err_evt_tag4[RDD_TAG_W-1:0] = rdd_err_evt_tag;
  end

  // Vote events and write errors name the core in bits 25:24, every other
  // record leaves them 0
  wire rdd_err_evt_vote = rdd_err_mm_unc | (~rdd_err_other_unc & rdd_err_mismatch);
  wire rdd_err_evt_wrerr = rdd_err_evt_valid & (rdd_err_evt_class == RDD_CLS_WRERR);
  wire [RDD_CORE_W-1:0] rdd_err_evt_core = rdd_err_evt_vote ? rdd_err_vote_field
      : rdd_err_evt_wrerr ? {{(RDD_CORE_W - 1) {1'b0}}, vsb_wr_err_core} : {RDD_CORE_W{1'b0}};
  wire [31:0] rdd_err_evt_info = {
    6'd0, rdd_err_evt_core, 4'd0, rdd_err_evt_tag4, 3'd0, rdd_err_evt_src, 4'd0, rdd_err_evt_class
  };

  // Switch start
  // A switch starts when the requested mode differs from the mode and nothing
  // else runs or is about to start. A rollback or self-test holds it off until
  // the second cycle after that sequence's resume, and a rollback classified in
  // this cycle wins. The triple build has no split mode.
  wire rdd_err_sw_want = (RDD_CORES == 2) &
      (stc_mode_req ? (~rbk_split_q & cfg_split_en) : rbk_split_q);
  wire rdd_err_sw_block = rdd_err_uncorr_q | rdd_err_unc_evt | rdd_err_rec_evt |
      rdd_err_start_q | rdd_err_seq_q | rdd_err_resume_q | stc_st_halt | stc_st_active |
      stc_st_busy | rdd_err_sw_start_q | rbk_switch_busy;
  wire rdd_err_sw_begin = rdd_err_sw_want & ~rdd_err_sw_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_err_seq_q <= 1'b0;
      rdd_err_resume_q <= 1'b0;
      rdd_err_split_age_q <= 2'b00;
      rdd_err_sw_start_q <= 1'b0;
      rdd_err_sw_split_q <= 1'b0;
      rdd_err_sw_run_q <= 1'b0;
      rdd_err_sw_diff_q <= 1'b0;
      rdd_err_sw_rec_q <= 1'b0;
    end else begin
      rdd_err_seq_q <= rdd_err_rec_evt | stc_st_halt | (rdd_err_seq_q & ~rbk_resume);
      rdd_err_split_age_q <= {rdd_err_split_age_q[0], rbk_split_q};
      rdd_err_resume_q <= rbk_resume;
      rdd_err_sw_start_q <= rdd_err_sw_begin;
      if (rdd_err_sw_begin) rdd_err_sw_split_q <= stc_mode_req;
      rdd_err_sw_run_q  <= rdd_err_sw_start_q | (rdd_err_sw_run_q & ~rbk_done);
      rdd_err_sw_diff_q <= ~rdd_err_sw_begin & (rdd_err_sw_diff_q | rdd_err_sw_first);
      rdd_err_sw_rec_q  <= rdd_err_sw_rec_evt;
    end
  end

  // Classification state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_err_start_q <= 1'b0;
      rdd_err_uncorr_q <= 1'b0;
      rdd_err_freeze_q <= 1'b0;
      rdd_err_last_valid_q <= 1'b0;
      rdd_err_last_id_q <= {RDD_TARGET_ID_W{1'b0}};
      rdd_err_st_prev_q <= 1'b0;
    end else begin
      rdd_err_st_prev_q <= stc_st_active;
      rdd_err_start_q <= rdd_err_rec_evt | rdd_err_st_rollback;
      rdd_err_uncorr_q <= rdd_err_uncorr_q | rdd_err_unc_evt;
      // A switch can start while the rollback before it still waits for its
      // restore acknowledges, and its pending results must count again
      rdd_err_freeze_q <= rdd_err_rollback_evt | rdd_err_st_rollback | rdd_err_unc_evt |
          rdd_err_uncorr_q | rdd_err_sw_first | (rdd_err_freeze_q & ~rbk_done & ~rdd_err_sw_begin);
      // The target id wraps, so we forget the last target as soon as it
      // advances. A later wrap back to the same id is then a new target.
      if (rdd_err_rollback_evt) begin
        rdd_err_last_valid_q <= 1'b1;
        rdd_err_last_id_q <= rdd_err_target_id;
      end else if (~rdd_err_same_target | rdd_err_advance) begin
        rdd_err_last_valid_q <= 1'b0;
      end
    end
  end

  // Escalation window and count
  // The window covers the classification cycle of its first rollback and the
  // cfg_esc_window - 1 cycles after it. Whether the next rollback would reach
  // the count is worked out a cycle ahead from the next count, so a change of
  // cfg_esc_count takes effect one cycle late.
  wire [7:0] rdd_err_esc_count_next = ~rdd_err_recovered ? rdd_err_esc_count_q :
      ~rdd_err_esc_open_q ? 8'd1 :
      (&rdd_err_esc_count_q) ? rdd_err_esc_count_q : rdd_err_esc_count_q + 8'd1;
  wire [8:0] rdd_err_esc_reach = {1'b0, rdd_err_esc_count_next} + 9'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_err_esc_count_q <= 8'd0;
      rdd_err_esc_timer_q <= 32'd0;
      rdd_err_esc_open_q  <= 1'b0;
      rdd_err_esc_hit_q   <= 1'b0;
    end else begin
      rdd_err_esc_count_q <= rdd_err_esc_count_next;
      if (rdd_err_recovered & ~rdd_err_esc_open_q) begin
        rdd_err_esc_timer_q <= (cfg_esc_window == 32'd0) ? 32'd0 : cfg_esc_window - 32'd1;
        rdd_err_esc_open_q  <= cfg_esc_window > 32'd1;
      end else begin
        if (rdd_err_esc_open_q) rdd_err_esc_timer_q <= rdd_err_esc_timer_q - 32'd1;
        rdd_err_esc_open_q <= |rdd_err_esc_timer_q[31:1];
      end
      rdd_err_esc_hit_q <= (cfg_esc_count != 8'd0) & (rdd_err_esc_reach >= {1'b0, cfg_esc_count});
    end
  end

  // Event and increments for records and counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_err_evt_valid_q <= 1'b0;
      rdd_err_evt_first_q <= 1'b0;
      rdd_err_evt_info_q <= 32'd0;
      rdd_err_evt_addr_q <= {RDD_PADDR_W{1'b0}};
      rdd_err_inc_mismatch_q <= 1'b0;
      rdd_err_inc_after_q <= 1'b0;
      rdd_err_inc_latent_q <= 2'd0;
      rdd_err_inc_wrerr_q <= 1'b0;
    end else begin
      rdd_err_evt_valid_q <= rdd_err_evt_valid;
      rdd_err_evt_first_q <= rdd_err_evt_valid & rdd_err_evt_first;
      rdd_err_evt_info_q <= rdd_err_evt_info;
      rdd_err_evt_addr_q <= rdd_err_evt_addr;
      rdd_err_inc_mismatch_q <= rdd_err_mismatch;
      rdd_err_inc_after_q <= rdd_err_mm_after;
      rdd_err_inc_latent_q <= {1'b0, rdd_err_sbe} + {1'b0, stc_st_miss};
      rdd_err_inc_wrerr_q <= vsb_wr_err_valid;
    end
  end

  assign err_rollback_start = rdd_err_start_q;
  assign err_uncorr = rdd_err_uncorr_q;
  assign err_freeze = rdd_err_freeze_q;
  assign err_switch_start = rdd_err_sw_start_q;
  assign err_switch_split = rdd_err_sw_split_q;

endmodule
