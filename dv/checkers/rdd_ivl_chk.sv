// Invariants of the interval controller
module rdd_ivl_chk (
    clk,
    rst_n,
    stg_main_rec_r1,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_tag,
    stg_main_halt,
    stc_st_active,
    rbk_discard,
    rbk_split_q,
    ivl_close_r2,
    ivl_close_tag_r2,
    ivl_close_ckpt_r2,
    ivl_alloc_r2,
    ivl_lane_tag_r2,
    ivl_free_valid,
    ivl_free_mask,
    ivl_commit_valid,
    ivl_commit_tag,
    ivl_target_valid,
    ivl_target_ckpt,
    ivl_target_tag,
    ivl_target_id,
    ivl_head_valid,
    ivl_head_tag,
    ivl_head_id,
    ivl_head_advance,
    ivl_pending_cnt,
    ivl_special_ok,
    ivl_victim_evt,
    ivl_close_evt,
    track_merged_q,
    track_pend_valid_q,
    track_pend_instr_q,
    open_tag_q,
    resync_close_r1
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [RDD_TAG_W-1:0] sig_cmp_tag;
  input wire stg_main_halt;
  input wire stc_st_active;
  input wire rbk_discard;
  input wire rbk_split_q;
  input wire [1:0] ivl_close_r2;
  input wire [RDD_TAG_W-1:0] ivl_close_tag_r2;
  input wire [RDD_CKPT_W-1:0] ivl_close_ckpt_r2;
  input wire [1:0] ivl_alloc_r2;
  input wire [2*RDD_TAG_W-1:0] ivl_lane_tag_r2;
  input wire ivl_free_valid;
  input wire [RDD_CKPTS-1:0] ivl_free_mask;
  input wire ivl_commit_valid;
  input wire [RDD_TAG_W-1:0] ivl_commit_tag;
  input wire ivl_target_valid;
  input wire [RDD_CKPT_W-1:0] ivl_target_ckpt;
  input wire [RDD_TAG_W-1:0] ivl_target_tag;
  input wire [RDD_TARGET_ID_W-1:0] ivl_target_id;
  input wire ivl_head_valid;
  input wire [RDD_TAG_W-1:0] ivl_head_tag;
  input wire [RDD_TARGET_ID_W-1:0] ivl_head_id;
  input wire ivl_head_advance;
  input wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  input wire ivl_special_ok;
  input wire ivl_victim_evt;
  input wire ivl_close_evt;
  input wire [2:0] track_merged_q;
  input wire [RDD_PENDING-1:0] track_pend_valid_q;
  input wire [RDD_PENDING-1:0] track_pend_instr_q;
  input wire [RDD_TAG_W-1:0] open_tag_q;
  input wire resync_close_r1;

  localparam TW = RDD_TAG_W;
  // Largest lead of the open tag over the target's that the tag-room stall allows
  localparam int TAG_LEAD_MAX = (1 << TW) - 2;

  // Record of the closing cycle, one stage behind the decision
  reg [2*RDD_REC_W-1:0] rec_r2;
  reg [TW-1:0] exp_tag_q;
  reg mid_instr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_r2 <= '0;
      exp_tag_q <= '0;
      mid_instr_q <= 1'b0;
    end else begin
      rec_r2 <= stg_main_rec_r1;
      if (rbk_discard) mid_instr_q <= 1'b0;
      else if (stg_main_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT])
        mid_instr_q <= stg_main_rec_r1[RDD_REC_W+RDD_REC_FLAGS_LSB+RDD_FLAG_CONT];
      else if (stg_main_rec_r1[RDD_REC_VALID_BIT])
        mid_instr_q <= stg_main_rec_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_CONT];
      if (rbk_discard) exp_tag_q <= ivl_target_tag + 1'b1;
      else if (ivl_close_r2 != RDD_CLOSE_NONE) exp_tag_q <= ivl_close_tag_r2 + 1'b1;
    end
  end

  wire valid0_r2 = rec_r2[RDD_REC_VALID_BIT];
  wire valid1_r2 = rec_r2[RDD_REC_W+RDD_REC_VALID_BIT];
  wire cont0_r2 = rec_r2[RDD_REC_FLAGS_LSB+RDD_FLAG_CONT];
  wire cont1_r2 = rec_r2[RDD_REC_W+RDD_REC_FLAGS_LSB+RDD_FLAG_CONT];
  wire closing = ivl_close_r2 != RDD_CLOSE_NONE;

  // close position and its record
  a_close_evt :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_close_evt == closing);
  a_close_l0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_close_r2 == RDD_CLOSE_L0 |-> valid0_r2 && !cont0_r2);
  a_close_l1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_close_r2 == RDD_CLOSE_L1 |-> valid1_r2 && !cont1_r2);
  a_close_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_close_r2 == RDD_CLOSE_EMPTY |-> !valid0_r2 && !valid1_r2);
  // The record before the close point must end its instruction. For an empty
  // close that is the newest record of an earlier cycle. A discard clears it,
  // because the rollback resumes after a whole instruction.
  a_close_whole_instr :
  assert property (@(posedge clk) disable iff (!rst_n) closing |->
      !((ivl_close_r2 == RDD_CLOSE_L0) ? cont0_r2
      : (ivl_close_r2 == RDD_CLOSE_L1) ? cont1_r2 : mid_instr_q));
  // The resynchronization close of the triple build is the one made under halt
  a_empty_not_halted :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_close_r2 == RDD_CLOSE_EMPTY && !$past(
      resync_close_r1
  ) |-> !$past(
      stg_main_halt || stc_st_active
  ));
  a_lane1_alone :
  assert property (@(posedge clk) disable iff (!rst_n) valid1_r2 |-> valid0_r2);
  // The core issues an atomic or exclusive store only after its boundary record
  // has retired, so the flagged record is the oldest of its cycle.
  a_special_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_main_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT] |->
      !stg_main_rec_r1[RDD_REC_W+RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] &&
      !stg_main_rec_r1[RDD_REC_W+RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL]);

  // tags
  a_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) closing |-> ivl_close_tag_r2 == exp_tag_q);
  a_lane0_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid0_r2 |-> ivl_lane_tag_r2[TW-1:0] == ivl_close_tag_r2);
  a_lane1_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid1_r2 |-> ivl_lane_tag_r2[2*TW-1:TW] == ivl_close_tag_r2
          + TW'(ivl_close_r2 == RDD_CLOSE_L0));
  a_alloc0_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_alloc_r2[0] |-> valid0_r2);
  a_alloc1_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_alloc_r2[1] |-> valid1_r2);

  a_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      closing && ivl_target_valid |-> ivl_close_tag_r2 != ivl_target_tag);
  // Before the first target the lead counts from the reset value of the target tag
  a_tag_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      TW'(open_tag_q - ivl_target_tag) != '0 && TW'(open_tag_q - ivl_target_tag) <= TAG_LEAD_MAX);

  // pending list and rows
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_pending_cnt <= RDD_PENDING);
  a_free_mask :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_free_valid == (ivl_free_mask != '0));
  a_free_not_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_free_valid && ivl_target_valid |-> !ivl_free_mask[ivl_target_ckpt]);
  a_snap_not_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      closing && ivl_target_valid |-> ivl_close_ckpt_r2 != ivl_target_ckpt);
  a_snap_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
      closing && ivl_free_valid |-> !ivl_free_mask[ivl_close_ckpt_r2]);
  // A drop by a full list can hand its row straight to the new snapshot
  a_victim_frees :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_victim_evt |-> ivl_free_valid || closing);
  a_victim_not_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_victim_evt && !closing |-> !$past(
      stg_main_halt || stc_st_active || rbk_discard
  ));
  // Only a head that was dropped alone pops into the merged flags, and the next
  // push clears them, so they are never set beside a pending entry.
  a_merged_list_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_merged_q != '0 |-> track_pend_valid_q == '0);
  // Every interval ends after a whole instruction and the core retires the
  // announced instruction, or a trap, after each boundary record. An interval
  // without instructions therefore holds only a boundary record, and two of them
  // never follow each other.
  for (genvar p = 0; p < RDD_PENDING - 1; p++) begin : g_bare_pair
    a_no_bare_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_pend_valid_q[p+1] |-> track_pend_instr_q[p] || track_pend_instr_q[p+1]);
  end
  a_one_victim :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_victim_evt && ivl_free_valid |->
      $countones(
      ivl_free_mask
  ) == 1);

  // commit only on a match of that tag
  a_commit_match :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_commit_valid |-> $past(
      sig_cmp_valid && !sig_cmp_mismatch && !sig_cmp_test
  ) && $past(
      sig_cmp_tag
  ) == ivl_commit_tag);
  a_commit_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_commit_valid |-> ivl_target_valid && ivl_target_tag == ivl_commit_tag);
  a_target_stays :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ivl_target_valid
  ) && !ivl_commit_valid |-> ivl_target_valid && $stable(
      ivl_target_ckpt
  ) && $stable(
      ivl_target_tag
  ));

  // The error unit classifies against the head's registered target when a match
  // comes, so the target that a match makes must be exactly that one.
  a_head_becomes_target :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_commit_valid |-> $past(
      ivl_head_valid
  ) && $past(
      ivl_head_tag
  ) == ivl_target_tag && $past(
      ivl_head_id
  ) == ivl_target_id);
  a_head_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_head_id == ivl_target_id + RDD_TARGET_ID_W'(ivl_head_advance));
  a_head_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_head_valid |-> ivl_pending_cnt != 0);

  // Store-entry close
  // We count the open interval's buffer entries from the r2 records under the merge rule of the
  // store buffer. After a whole instruction the count stays below the close limit of the mode the
  // records were decided in, half the lockstep one in split mode.
  localparam GRAN_LSB = RDD_REC_SADDR_LSB + RDD_GRAN_LSB;

  reg split_r2;
  reg discard_r2;
  reg [7:0] entries_q;
  reg tail_valid_q;
  reg tail_dev_q;
  reg [RDD_GRAN_W-1:0] tail_gran_q;

  reg [7:0] entries_d;
  reg tail_valid_d;
  reg tail_dev_d;
  reg [RDD_GRAN_W-1:0] tail_gran_d;

  always @* begin
    entries_d = entries_q;
    tail_valid_d = tail_valid_q;
    tail_dev_d = tail_dev_q;
    tail_gran_d = tail_gran_q;
    if (discard_r2) begin
      entries_d = '0;
      tail_valid_d = 1'b0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        logic [RDD_REC_W-1:0] rec;
        logic buffered;
        logic dev;
        logic [RDD_GRAN_W-1:0] gran;
        rec = rec_r2[lane*RDD_REC_W+:RDD_REC_W];
        buffered = rec[RDD_REC_VALID_BIT] && rec[RDD_REC_STORE_BIT] &&
            !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] && !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL];
        dev = rec[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE];
        gran = rec[GRAN_LSB+:RDD_GRAN_W];
        if (buffered) begin
          if (!(tail_valid_d && tail_gran_d == gran && !tail_dev_d && !dev))
            entries_d = entries_d + 8'd1;
          tail_valid_d = 1'b1;
          tail_dev_d   = dev;
          tail_gran_d  = gran;
        end
        if ((lane == 0 && ivl_close_r2 == RDD_CLOSE_L0) ||
            (lane == 1 && ivl_close_r2 != RDD_CLOSE_NONE && ivl_close_r2 != RDD_CLOSE_L0)) begin
          entries_d = '0;
          tail_valid_d = 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_r2 <= 1'b0;
      discard_r2 <= 1'b0;
      entries_q <= '0;
      tail_valid_q <= 1'b0;
      tail_dev_q <= 1'b0;
      tail_gran_q <= '0;
    end else begin
      split_r2 <= rbk_split_q;
      discard_r2 <= rbk_discard;
      entries_q <= entries_d;
      tail_valid_q <= tail_valid_d;
      tail_dev_q <= tail_dev_d;
      tail_gran_q <= tail_gran_d;
    end
  end

  wire [7:0] entry_limit = split_r2 ? 8'(RDD_VSB_SPLIT_CLOSE_STORES) : 8'(RDD_VSB_CLOSE_STORES);

  a_store_close :
  assert property (@(posedge clk) disable iff (!rst_n) (entries_d >= entry_limit) |-> mid_instr_q)
  else
    $error(
        "rdd_ivl: %0d store entries after a whole instruction, limit %0d", entries_d, entry_limit
    );

  if (RDD_CORES == 3) begin : g_no_split
    a_no_split :
    assert property (@(posedge clk) disable iff (!rst_n) !rbk_split_q);
  end

  // special requests
  a_special_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_special_ok |-> ivl_pending_cnt == 0 && ivl_target_valid);

endmodule

bind rdd_ivl rdd_ivl_chk u_ivl_chk (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_ivl_rst_n),
    .stg_main_rec_r1(stg_main_rec_r1),
    .sig_cmp_valid(sig_cmp_valid),
    .sig_cmp_mismatch(sig_cmp_mismatch),
    .sig_cmp_test(sig_cmp_test),
    .sig_cmp_tag(sig_cmp_tag),
    .stg_main_halt(stg_main_halt),
    .stc_st_active(stc_st_active),
    .rbk_discard(rbk_discard),
    .rbk_split_q(rbk_split_q),
    .ivl_close_r2(ivl_close_r2),
    .ivl_close_tag_r2(ivl_close_tag_r2),
    .ivl_close_ckpt_r2(ivl_close_ckpt_r2),
    .ivl_alloc_r2(ivl_alloc_r2),
    .ivl_lane_tag_r2(ivl_lane_tag_r2),
    .ivl_free_valid(ivl_free_valid),
    .ivl_free_mask(ivl_free_mask),
    .ivl_commit_valid(ivl_commit_valid),
    .ivl_commit_tag(ivl_commit_tag),
    .ivl_target_valid(ivl_target_valid),
    .ivl_target_ckpt(ivl_target_ckpt),
    .ivl_target_tag(ivl_target_tag),
    .ivl_target_id(ivl_target_id),
    .ivl_head_valid(ivl_head_valid),
    .ivl_head_tag(ivl_head_tag),
    .ivl_head_id(ivl_head_id),
    .ivl_head_advance(ivl_head_advance),
    .ivl_pending_cnt(ivl_pending_cnt),
    .ivl_special_ok(ivl_special_ok),
    .ivl_victim_evt(ivl_victim_evt),
    .ivl_close_evt(ivl_close_evt),
    .track_merged_q({
      u_track.rdd_ivl_merged_instr_q, u_track.rdd_ivl_merged_stores_q, u_track.rdd_ivl_merged_rec_q
    }),
    .track_pend_valid_q(u_track.rdd_ivl_pend_valid_q),
    .track_pend_instr_q(u_track.rdd_ivl_pend_instr_q),
    .open_tag_q(u_close.rdd_ivl_open_tag_q),
    .resync_close_r1(u_close.rdd_ivl_resync_close_r1)
);
