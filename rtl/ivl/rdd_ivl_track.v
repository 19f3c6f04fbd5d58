// Pending intervals, target and victimization. Closed intervals wait here in
// close order until their compare arrives. A match of an interval that still
// has its checkpoint moves the target there, a mismatch freezes everything
// until the rollback discards it. A pending checkpoint that is dropped, by a
// close that finds the list full or by victimization, merges its interval into
// the next one, so the list never holds more than RDD_PENDING entries.
module rdd_ivl_track (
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
    open_rec_next,
    track_quiet,
    track_pend_empty,
    track_merged_rec,
    track_merged_stores,
    ivl_close_ckpt_r2,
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
    ivl_tag_room
);

  `include "rdd_defs.vh"

  localparam SETTLE_W = $clog2(RDD_RCM_SETTLE + 1);
  localparam [SETTLE_W-1:0] SETTLE_LOAD = RDD_RCM_SETTLE[SETTLE_W-1:0];
  localparam [RDD_PEND_CNT_W-1:0] PEND_FULL = RDD_PENDING[RDD_PEND_CNT_W-1:0];
  localparam [RDD_PEND_CNT_W-1:0] PEND_ONE = {{(RDD_PEND_CNT_W - 1) {1'b0}}, 1'b1};

  // Tags from the target to the open interval must never wrap. Up to seven can be
  // taken by a mismatch, the intervals behind it and the closes before the halt,
  // so victims, which let the target stand still, stop once the span gets close.
  localparam integer SPAN_RAW = (1 << RDD_TAG_W) - 10;
  localparam [RDD_TAG_W-1:0] VICTIM_SPAN = (SPAN_RAW < 2) ? 2 : SPAN_RAW[RDD_TAG_W-1:0];

  // Drops by a full list have no such limit, so retirement stops instead once the
  // open tag leads by more than ROOM_SPAN. Three closes of records past the port and
  // one unmarked close after them can still follow, so the lead stops at ROOM_SPAN + 5.
  // Without a mismatch the full dual build leads by 9 at most and never stalls here. The
  // full triple build compares a cycle later and can reach 10, a one-cycle stall.
  localparam integer ROOM_RAW = (1 << RDD_TAG_W) - 7;
  localparam [RDD_TAG_W-1:0] ROOM_SPAN = ROOM_RAW[RDD_TAG_W-1:0];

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
  output wire track_quiet;
  output wire track_pend_empty;
  output wire track_merged_rec;
  output wire track_merged_stores;
  output reg [RDD_CKPT_W-1:0] ivl_close_ckpt_r2;
  output reg ivl_free_valid;
  output reg [RDD_CKPTS-1:0] ivl_free_mask;
  output reg ivl_commit_valid;
  output reg [RDD_TAG_W-1:0] ivl_commit_tag;
  output reg ivl_target_valid;
  output reg ivl_target_recoverable;
  output reg [RDD_CKPT_W-1:0] ivl_target_ckpt;
  output reg [RDD_TAG_W-1:0] ivl_target_tag;
  output reg [RDD_TARGET_ID_W-1:0] ivl_target_id;
  output reg ivl_head_valid;
  output wire [RDD_TAG_W-1:0] ivl_head_tag;
  output reg ivl_head_recoverable;
  output reg [RDD_TARGET_ID_W-1:0] ivl_head_id;
  output wire ivl_head_advance;
  output wire ivl_discarded;
  output reg [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  output reg ivl_special_ok;
  output reg ivl_victim_evt;
  output reg ivl_tag_room;

  // Pending list, oldest in entry 0
  reg [RDD_PENDING-1:0] rdd_ivl_pend_valid_q;
  reg [RDD_PENDING-1:0] rdd_ivl_pend_has_ckpt_q;
  reg [RDD_PENDING*RDD_CKPT_W-1:0] rdd_ivl_pend_ckpt_q;
  reg [RDD_PENDING*RDD_TAG_W-1:0] rdd_ivl_pend_tag_q;
  reg [RDD_PENDING-1:0] rdd_ivl_pend_instr_q;
  reg [RDD_PENDING-1:0] rdd_ivl_pend_stores_q;
  reg [RDD_PENDING-1:0] rdd_ivl_pend_bnd_q;

  // Intervals after the newest checkpoint that are no longer pending
  reg rdd_ivl_merged_rec_q;
  reg rdd_ivl_merged_stores_q;
  reg rdd_ivl_merged_instr_q;

  reg rdd_ivl_target_bnd_q;
  reg rdd_ivl_freeze_q;
  reg rdd_ivl_discarded_q;
  reg [SETTLE_W-1:0] rdd_ivl_settle_q;

  // Next state
  reg [RDD_PENDING-1:0] rdd_ivl_pend_valid_n;
  reg [RDD_PENDING-1:0] rdd_ivl_pend_has_ckpt_n;
  reg [RDD_PENDING*RDD_CKPT_W-1:0] rdd_ivl_pend_ckpt_n;
  reg [RDD_PENDING*RDD_TAG_W-1:0] rdd_ivl_pend_tag_n;
  reg [RDD_PENDING-1:0] rdd_ivl_pend_instr_n;
  reg [RDD_PENDING-1:0] rdd_ivl_pend_stores_n;
  reg [RDD_PENDING-1:0] rdd_ivl_pend_bnd_n;
  reg [RDD_PEND_CNT_W-1:0] rdd_ivl_count_n;
  reg [RDD_CKPTS-1:0] rdd_ivl_rows_used;
  reg [RDD_CKPTS-1:0] rdd_ivl_free_n;
  reg [RDD_CKPT_W-1:0] rdd_ivl_snap_ckpt;
  reg [RDD_CKPT_W-1:0] rdd_ivl_first_free;
  reg rdd_ivl_any_free;
  reg [RDD_CKPT_W-1:0] rdd_ivl_release_ckpt;
  reg rdd_ivl_release_valid;
  reg rdd_ivl_new_instr;
  reg rdd_ivl_new_stores;
  reg rdd_ivl_merged_rec_n;
  reg rdd_ivl_merged_stores_n;
  reg rdd_ivl_merged_instr_n;
  reg [RDD_PENDING-1:0] rdd_ivl_push_at;
  integer i;

  wire [RDD_CKPT_W-1:0] rdd_ivl_head_ckpt = rdd_ivl_pend_ckpt_q[RDD_CKPT_W-1:0];
  wire [RDD_TAG_W-1:0] rdd_ivl_head_tag = rdd_ivl_pend_tag_q[RDD_TAG_W-1:0];
  wire rdd_ivl_head_dropped = rdd_ivl_pend_valid_q[0] & ~rdd_ivl_pend_has_ckpt_q[0];

  // The error unit holds its freeze until both restore acknowledges, but an
  // interval closed after the resume must still be compared, so we stop
  // honouring that freeze once the rollback has discarded.
  wire rdd_ivl_err_quiet = err_freeze & ~rdd_ivl_discarded_q;

  // Compare events
  wire rdd_ivl_cmp_act = sig_cmp_valid & ~sig_cmp_test & ~rdd_ivl_err_quiet & ~stc_st_active
      & ~rdd_ivl_freeze_q
      & ~rbk_discard;
  wire rdd_ivl_cmp_bad = rdd_ivl_cmp_act & sig_cmp_mismatch;

  // The mismatch flag arrives late from the signature compare, so it only gates the pop.
  wire rdd_ivl_pop = rdd_ivl_cmp_act & ~sig_cmp_mismatch & rdd_ivl_pend_valid_q[0]
      & (sig_cmp_tag == rdd_ivl_head_tag);
  wire rdd_ivl_target_move = rdd_ivl_pop & rdd_ivl_pend_has_ckpt_q[0];
  wire rdd_ivl_pop_dropped = rdd_ivl_pop & ~rdd_ivl_pend_has_ckpt_q[0];

  // Drops
  wire rdd_ivl_push = close_valid_r1 & ~rbk_discard;
  wire rdd_ivl_forced = rdd_ivl_push & ~rdd_ivl_pop & (ivl_pending_cnt == PEND_FULL);
  wire rdd_ivl_newest_idle = (ivl_pending_cnt == PEND_ONE) & ~open_rec_q;
  wire [RDD_TAG_W-1:0] rdd_ivl_span = close_tag_r1 - ivl_target_tag;
  wire rdd_ivl_victim = rcm_short & (rdd_ivl_settle_q == {SETTLE_W{1'b0}})
      & rdd_ivl_pend_valid_q[0] & rdd_ivl_pend_has_ckpt_q[0]
      & ~rdd_ivl_newest_idle & (rdd_ivl_span <= VICTIM_SPAN) & ~rdd_ivl_push & ~rdd_ivl_pop
          & ~rbk_discard & ~track_quiet & ~stg_main_halt;
  wire rdd_ivl_combine = rdd_ivl_forced | (rdd_ivl_victim & rdd_ivl_pend_valid_q[1]);
  wire rdd_ivl_drop_alone = rdd_ivl_victim & ~rdd_ivl_combine;

  assign track_quiet = rdd_ivl_freeze_q | rdd_ivl_err_quiet | stc_st_active;
  assign track_pend_empty = ~rdd_ivl_pend_valid_q[0];
  assign track_merged_rec = rdd_ivl_merged_rec_q | rdd_ivl_head_dropped;
  assign track_merged_stores = rdd_ivl_merged_stores_q | (rdd_ivl_head_dropped
      & rdd_ivl_pend_stores_q[0]);

  // Rows in use at the start of the cycle
  always @(*) begin
    rdd_ivl_rows_used = {RDD_CKPTS{1'b0}};
    if (ivl_target_valid) rdd_ivl_rows_used[ivl_target_ckpt] = 1'b1;
    for (i = 0; i < RDD_PENDING; i = i + 1) begin
      if (rdd_ivl_pend_valid_q[i] & rdd_ivl_pend_has_ckpt_q[i])
        rdd_ivl_rows_used[rdd_ivl_pend_ckpt_q[i*RDD_CKPT_W+:RDD_CKPT_W]] = 1'b1;
    end
    rdd_ivl_first_free = {RDD_CKPT_W{1'b0}};
    rdd_ivl_any_free   = 1'b0;
    for (i = RDD_CKPTS - 1; i >= 0; i = i - 1) begin
      if (!rdd_ivl_rows_used[i]) begin
        rdd_ivl_first_free = i[RDD_CKPT_W-1:0];
        rdd_ivl_any_free   = 1'b1;
      end
    end
  end

  // A snapshot takes over the row released in this cycle when no other row is free
  always @(*) begin
    rdd_ivl_release_valid = 1'b0;
    rdd_ivl_release_ckpt  = rdd_ivl_head_ckpt;
    if (rdd_ivl_target_move & ivl_target_valid) begin
      rdd_ivl_release_valid = 1'b1;
      rdd_ivl_release_ckpt  = ivl_target_ckpt;
    end else if (rdd_ivl_forced | rdd_ivl_victim) begin
      rdd_ivl_release_valid = 1'b1;
    end
    rdd_ivl_snap_ckpt = rdd_ivl_any_free ? rdd_ivl_first_free : rdd_ivl_release_ckpt;
  end

  always @(*) begin
    rdd_ivl_free_n = {RDD_CKPTS{1'b0}};
    if (rbk_discard) begin
      for (i = 0; i < RDD_PENDING; i = i + 1) begin
        if (rdd_ivl_pend_valid_q[i] & rdd_ivl_pend_has_ckpt_q[i])
          rdd_ivl_free_n[rdd_ivl_pend_ckpt_q[i*RDD_CKPT_W+:RDD_CKPT_W]] = 1'b1;
      end
    end else if (rdd_ivl_release_valid & ~(rdd_ivl_push & ~rdd_ivl_any_free)) begin
      rdd_ivl_free_n[rdd_ivl_release_ckpt] = 1'b1;
    end
  end

  // List update, pop or merge at the head and then push at the tail
  always @(*) begin
    rdd_ivl_pend_valid_n = rdd_ivl_pend_valid_q;
    rdd_ivl_pend_has_ckpt_n = rdd_ivl_pend_has_ckpt_q;
    rdd_ivl_pend_ckpt_n = rdd_ivl_pend_ckpt_q;
    rdd_ivl_pend_tag_n = rdd_ivl_pend_tag_q;
    rdd_ivl_pend_instr_n = rdd_ivl_pend_instr_q;
    rdd_ivl_pend_stores_n = rdd_ivl_pend_stores_q;
    rdd_ivl_pend_bnd_n = rdd_ivl_pend_bnd_q;
    rdd_ivl_merged_rec_n = rdd_ivl_merged_rec_q;
    rdd_ivl_merged_stores_n = rdd_ivl_merged_stores_q;
    rdd_ivl_merged_instr_n = rdd_ivl_merged_instr_q;

    if (rdd_ivl_combine) begin
      rdd_ivl_pend_instr_n[1]  = rdd_ivl_pend_instr_q[1] | rdd_ivl_pend_instr_q[0];
      rdd_ivl_pend_stores_n[1] = rdd_ivl_pend_stores_q[1] | rdd_ivl_pend_stores_q[0];
    end
    if (rdd_ivl_drop_alone) rdd_ivl_pend_has_ckpt_n[0] = 1'b0;
    if (rdd_ivl_pop_dropped) begin
      rdd_ivl_merged_rec_n = 1'b1;
      rdd_ivl_merged_stores_n = rdd_ivl_merged_stores_q | rdd_ivl_pend_stores_q[0];
      rdd_ivl_merged_instr_n = rdd_ivl_merged_instr_q | rdd_ivl_pend_instr_q[0];
    end

    if (rdd_ivl_pop | rdd_ivl_combine) begin
      for (i = 0; i < RDD_PENDING - 1; i = i + 1) begin
        rdd_ivl_pend_valid_n[i] = rdd_ivl_pend_valid_n[i+1];
        rdd_ivl_pend_has_ckpt_n[i] = rdd_ivl_pend_has_ckpt_n[i+1];
        rdd_ivl_pend_ckpt_n[i*RDD_CKPT_W+:RDD_CKPT_W] = rdd_ivl_pend_ckpt_n[(i+1)*RDD_CKPT_W+:RDD_CKPT_W];
        rdd_ivl_pend_tag_n[i*RDD_TAG_W+:RDD_TAG_W] = rdd_ivl_pend_tag_n[(i+1)*RDD_TAG_W+:RDD_TAG_W];
        rdd_ivl_pend_instr_n[i] = rdd_ivl_pend_instr_n[i+1];
        rdd_ivl_pend_stores_n[i] = rdd_ivl_pend_stores_n[i+1];
        rdd_ivl_pend_bnd_n[i] = rdd_ivl_pend_bnd_n[i+1];
      end
      rdd_ivl_pend_valid_n[RDD_PENDING-1] = 1'b0;
      rdd_ivl_pend_has_ckpt_n[RDD_PENDING-1] = 1'b0;
    end

    rdd_ivl_new_instr  = close_instr_r1 | rdd_ivl_merged_instr_n;
    rdd_ivl_new_stores = close_stores_r1 | rdd_ivl_merged_stores_n;
    if (rdd_ivl_pend_valid_n[0] & ~rdd_ivl_pend_has_ckpt_n[0]) begin
      rdd_ivl_new_instr  = rdd_ivl_new_instr | rdd_ivl_pend_instr_n[0];
      rdd_ivl_new_stores = rdd_ivl_new_stores | rdd_ivl_pend_stores_n[0];
    end

    // A dropped head can only be alone, and the new interval takes its place
    rdd_ivl_push_at = {RDD_PENDING{1'b0}};
    rdd_ivl_push_at[0] = ~rdd_ivl_pend_valid_n[0] | ~rdd_ivl_pend_has_ckpt_n[0];
    for (i = 1; i < RDD_PENDING; i = i + 1) begin
      rdd_ivl_push_at[i] = ~rdd_ivl_pend_valid_n[i] & rdd_ivl_pend_valid_n[i-1]
          & rdd_ivl_pend_has_ckpt_n[0];
    end

    if (rdd_ivl_push) begin
      for (i = 0; i < RDD_PENDING; i = i + 1) begin
        if (rdd_ivl_push_at[i]) begin
          rdd_ivl_pend_valid_n[i] = 1'b1;
          rdd_ivl_pend_has_ckpt_n[i] = 1'b1;
          rdd_ivl_pend_ckpt_n[i*RDD_CKPT_W+:RDD_CKPT_W] = rdd_ivl_snap_ckpt;
          rdd_ivl_pend_tag_n[i*RDD_TAG_W+:RDD_TAG_W] = close_tag_r1;
          rdd_ivl_pend_instr_n[i] = rdd_ivl_new_instr;
          rdd_ivl_pend_stores_n[i] = rdd_ivl_new_stores;
          rdd_ivl_pend_bnd_n[i] = close_bnd_r1;
        end
      end
      rdd_ivl_merged_rec_n = 1'b0;
      rdd_ivl_merged_stores_n = 1'b0;
      rdd_ivl_merged_instr_n = 1'b0;
    end

    if (rbk_discard) begin
      rdd_ivl_pend_valid_n = {RDD_PENDING{1'b0}};
      rdd_ivl_pend_has_ckpt_n = {RDD_PENDING{1'b0}};
      rdd_ivl_merged_rec_n = 1'b0;
      rdd_ivl_merged_stores_n = 1'b0;
      rdd_ivl_merged_instr_n = 1'b0;
    end

    rdd_ivl_count_n = {RDD_PEND_CNT_W{1'b0}};
    for (i = 0; i < RDD_PENDING; i = i + 1) begin
      rdd_ivl_count_n = rdd_ivl_count_n + {{(RDD_PEND_CNT_W - 1) {1'b0}}, rdd_ivl_pend_valid_n[i]};
    end
  end

  wire rdd_ivl_target_valid_n = ivl_target_valid | rdd_ivl_target_move;
  wire [RDD_CKPT_W-1:0] rdd_ivl_target_ckpt_n = rdd_ivl_target_move ? rdd_ivl_head_ckpt
      : ivl_target_ckpt;
  wire rdd_ivl_target_bnd_n = rdd_ivl_target_move ? rdd_ivl_pend_bnd_q[0] : rdd_ivl_target_bnd_q;
  wire [RDD_TARGET_ID_W-1:0] rdd_ivl_target_id_n = ivl_target_id
      + {{(RDD_TARGET_ID_W - 1) {1'b0}}, rdd_ivl_target_move & rdd_ivl_pend_instr_q[0]};
  wire rdd_ivl_freeze_n = ~rbk_discard & (rdd_ivl_freeze_q | rdd_ivl_cmp_bad);

  // Target that a match of the oldest pending interval would make. The error
  // unit applies this cycle's match itself, so a match beside a mismatch is
  // classified first without a path through this unit. A head checkpoint is
  // complete from the second cycle after its close, one cycle before its
  // compare can arrive, so the registered completeness is the current one.
  assign ivl_head_tag = rdd_ivl_head_tag;
  assign ivl_head_advance = rdd_ivl_pend_instr_q[0];
  assign ivl_discarded = rdd_ivl_discarded_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_ivl_pend_valid_q <= {RDD_PENDING{1'b0}};
      rdd_ivl_pend_has_ckpt_q <= {RDD_PENDING{1'b0}};
      rdd_ivl_pend_ckpt_q <= {(RDD_PENDING * RDD_CKPT_W) {1'b0}};
      rdd_ivl_pend_tag_q <= {(RDD_PENDING * RDD_TAG_W) {1'b0}};
      rdd_ivl_pend_instr_q <= {RDD_PENDING{1'b0}};
      rdd_ivl_pend_stores_q <= {RDD_PENDING{1'b0}};
      rdd_ivl_pend_bnd_q <= {RDD_PENDING{1'b0}};
      rdd_ivl_merged_rec_q <= 1'b0;
      rdd_ivl_merged_stores_q <= 1'b0;
      rdd_ivl_merged_instr_q <= 1'b0;
      rdd_ivl_target_bnd_q <= 1'b0;
      rdd_ivl_freeze_q <= 1'b0;
      rdd_ivl_discarded_q <= 1'b0;
      rdd_ivl_settle_q <= {SETTLE_W{1'b0}};
      ivl_close_ckpt_r2 <= {RDD_CKPT_W{1'b0}};
      ivl_free_valid <= 1'b0;
      ivl_free_mask <= {RDD_CKPTS{1'b0}};
      ivl_commit_valid <= 1'b0;
      ivl_commit_tag <= {RDD_TAG_W{1'b0}};
      ivl_target_valid <= 1'b0;
      ivl_target_recoverable <= 1'b0;
      ivl_target_ckpt <= {RDD_CKPT_W{1'b0}};
      ivl_target_tag <= {RDD_TAG_W{1'b1}};
      ivl_target_id <= {RDD_TARGET_ID_W{1'b0}};
      ivl_head_valid <= 1'b0;
      ivl_head_recoverable <= 1'b0;
      ivl_head_id <= {RDD_TARGET_ID_W{1'b0}};
      ivl_pending_cnt <= {RDD_PEND_CNT_W{1'b0}};
      ivl_special_ok <= 1'b0;
      ivl_victim_evt <= 1'b0;
      ivl_tag_room <= 1'b1;
    end else begin
      rdd_ivl_pend_valid_q <= rdd_ivl_pend_valid_n;
      rdd_ivl_pend_has_ckpt_q <= rdd_ivl_pend_has_ckpt_n;
      rdd_ivl_pend_ckpt_q <= rdd_ivl_pend_ckpt_n;
      rdd_ivl_pend_tag_q <= rdd_ivl_pend_tag_n;
      rdd_ivl_pend_instr_q <= rdd_ivl_pend_instr_n;
      rdd_ivl_pend_stores_q <= rdd_ivl_pend_stores_n;
      rdd_ivl_pend_bnd_q <= rdd_ivl_pend_bnd_n;
      rdd_ivl_merged_rec_q <= rdd_ivl_merged_rec_n;
      rdd_ivl_merged_stores_q <= rdd_ivl_merged_stores_n;
      rdd_ivl_merged_instr_q <= rdd_ivl_merged_instr_n;
      ivl_pending_cnt <= rdd_ivl_count_n;

      // freeze from a mismatch until the discard
      rdd_ivl_freeze_q <= rdd_ivl_freeze_n;
      if (rbk_discard) rdd_ivl_discarded_q <= 1'b1;
      else if (~err_freeze) rdd_ivl_discarded_q <= 1'b0;

      // victimization waits for rcm_short to show every freed row
      if (rdd_ivl_free_n != {RDD_CKPTS{1'b0}}) rdd_ivl_settle_q <= SETTLE_LOAD;
      else if (rdd_ivl_settle_q != {SETTLE_W{1'b0}}) rdd_ivl_settle_q <= rdd_ivl_settle_q - 1'b1;

      ivl_close_ckpt_r2 <= rdd_ivl_snap_ckpt;
      ivl_free_valid <= rdd_ivl_free_n != {RDD_CKPTS{1'b0}};
      ivl_free_mask <= rdd_ivl_free_n;
      ivl_victim_evt <= rdd_ivl_victim | rdd_ivl_forced;
      ivl_tag_room <= rdd_ivl_span <= ROOM_SPAN;

      // target
      ivl_commit_valid <= rdd_ivl_target_move;
      ivl_commit_tag <= rdd_ivl_head_tag;
      if (rdd_ivl_target_move) begin
        ivl_target_valid <= 1'b1;
        ivl_target_ckpt <= rdd_ivl_head_ckpt;
        ivl_target_tag <= rdd_ivl_head_tag;
        rdd_ivl_target_bnd_q <= rdd_ivl_pend_bnd_q[0];
      end
      ivl_target_id <= rdd_ivl_target_id_n;
      ivl_target_recoverable <= rdd_ivl_target_valid_n & cps_ckpt_complete[rdd_ivl_target_ckpt_n];
      ivl_head_valid <= rdd_ivl_pend_valid_n[0] & rdd_ivl_pend_has_ckpt_n[0] & ~rdd_ivl_freeze_n;
      ivl_head_recoverable <= cps_ckpt_complete[rdd_ivl_pend_ckpt_n[RDD_CKPT_W-1:0]];
      ivl_head_id <= rdd_ivl_target_id_n
          + {{(RDD_TARGET_ID_W - 1) {1'b0}}, rdd_ivl_pend_instr_n[0]};
      ivl_special_ok <= rdd_ivl_target_valid_n & rdd_ivl_target_bnd_n & (rdd_ivl_count_n
          == {RDD_PEND_CNT_W{1'b0}})
          & ~open_rec_next & ~rdd_ivl_merged_rec_n;
    end
  end

endmodule
