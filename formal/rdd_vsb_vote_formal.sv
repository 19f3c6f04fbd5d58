// Proof harness for the signature vote's release path, rdd_ivl with rdd_vsb, reduced triple build
module rdd_vsb_vote_formal (
    input wire clk,
    input wire [1:0] valid_pick,
    input wire [1:0] store_pick,
    input wire [1:0] cont_pick,
    input wire [1:0] boundary_pick,
    input wire [1:0] device_pick,
    input wire [1:0] fence_pick,
    input wire [15:0] mask_pick,
    input wire [10:0] ivl_len_pick,
    input wire [15:0] idle_close_pick,
    input wire rcm_slot_ok,
    input wire rcm_short,
    input wire [2:0] ckpt_complete_pick,
    input wire read_held_pick,
    input wire [1:0] vote_pick,
    input wire start_pick,
    input wire resync_pick,
    input wire discard_pick,
    input wire resume_pick,
    input wire freeze_pick,
    input wire thaw_pick,
    input wire rel_ready_pick,
    input wire bvalid_pick,
    input wire berr_pick,
    input wire [33:0] lookup_line_pick
);

  `include "rdd_defs.vh"

  localparam [1:0] PHASE_RUN = 2'd0;
  localparam [1:0] PHASE_HALT = 2'd1;
  localparam [1:0] PHASE_RESTORE = 2'd2;

  // Vote of a tag since it last opened
  localparam [1:0] TAG_OPEN = 2'd0;
  localparam [1:0] TAG_EQUAL = 2'd1;
  localparam [1:0] TAG_TRAIL = 2'd2;
  localparam [1:0] TAG_AGAINST = 2'd3;

  localparam TAGS = 1 << RDD_TAG_W;

  // Reset in the first cycle only
  reg  reset_done = 1'b0;
  wire rst_n = reset_done;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  // Configuration, held from the reset cycle
  reg [10:0] cfg_ivl_len;
  reg [15:0] cfg_idle_close;

  always @(posedge clk) begin
    if (!reset_done) begin
      cfg_ivl_len <= ivl_len_pick;
      cfg_idle_close <= idle_close_pick;
    end
  end

  // Units
  wire [2*RDD_REC_W-1:0] rec_r1;
  wire sig_cmp_valid;
  wire sig_cmp_mismatch;
  wire [RDD_TAG_W-1:0] sig_cmp_tag;
  wire rbk_halt_req;
  wire main_halt;
  wire err_freeze;
  wire rbk_discard;
  wire err_resync_start;

  wire [1:0] ivl_close_r2;
  wire [RDD_TAG_W-1:0] ivl_close_tag_r2;
  wire [RDD_CKPT_W-1:0] ivl_close_ckpt_r2;
  wire [1:0] ivl_alloc_r2;
  wire [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  wire [2*RDD_TAG_W-1:0] ivl_lane_tag_r2;
  wire ivl_free_valid;
  wire [RDD_CKPTS-1:0] ivl_free_mask;
  wire ivl_commit_valid;
  wire [RDD_TAG_W-1:0] ivl_commit_tag;
  wire ivl_target_valid;
  wire ivl_target_recoverable;
  wire [RDD_CKPT_W-1:0] ivl_target_ckpt;
  wire [RDD_TAG_W-1:0] ivl_target_tag;
  wire [RDD_TARGET_ID_W-1:0] ivl_target_id;
  wire ivl_head_valid;
  wire [RDD_TAG_W-1:0] ivl_head_tag;
  wire ivl_head_recoverable;
  wire [RDD_TARGET_ID_W-1:0] ivl_head_id;
  wire ivl_head_advance;
  wire ivl_discarded;
  wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  wire ivl_special_ok;
  wire ivl_victim_evt;
  wire ivl_close_evt;
  wire ivl_resync_rollback;
  wire ivl_tag_room;

  wire vsb_rel_valid;
  wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  wire [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  wire [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  wire vsb_rel_device;
  wire vsb_fence_hold;
  wire vsb_drained;
  wire vsb_space_ok;
  wire vsb_wr_err_valid;
  wire [RDD_PADDR_W-1:0] vsb_wr_err_addr;
  wire stg_rel_bvalid;

  rdd_ivl u_ivl (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(rec_r1),
      .cfg_ivl_len(cfg_ivl_len),
      .cfg_idle_close(cfg_idle_close),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(1'b0),
      .sig_cmp_tag(sig_cmp_tag),
      .rcm_short(rcm_short),
      .cps_ckpt_complete(ckpt_complete_pick),
      .cps_live_complete(1'b1),
      .rcm_slot_ok(rcm_slot_ok),
      .vsb_space_ok(vsb_space_ok),
      .rbk_halt_req(rbk_halt_req),
      .stg_main_halt(main_halt),
      .stg_read_held(read_held_pick),
      .err_freeze(err_freeze),
      .rbk_discard(rbk_discard),
      .rbk_done(1'b0),
      .stc_st_active(1'b0),
      .err_resync_start(err_resync_start),
      .rbk_split_q(1'b0),
      .ivl_close_r2(ivl_close_r2),
      .ivl_close_tag_r2(ivl_close_tag_r2),
      .ivl_close_ckpt_r2(ivl_close_ckpt_r2),
      .ivl_alloc_r2(ivl_alloc_r2),
      .ivl_entry_r2(ivl_entry_r2),
      .ivl_lane_tag_r2(ivl_lane_tag_r2),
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
      .ivl_close_evt(ivl_close_evt),
      .ivl_resync_rollback(ivl_resync_rollback),
      .ivl_tag_room(ivl_tag_room),
      .stc_ret_hold(1'b0),
      .ivl_mid_instr()
  );

  rdd_vsb u_vsb (
      .clk(clk),
      .rst_n(rst_n),
      .rbk_split_q(1'b0),
      .rbk_switch_busy(1'b0),
      .stg_main_rec_r1(rec_r1),
      .stg_chk_rec_r1({(2 * RDD_REC_W) {1'b0}}),
      .ivl_lane_tag_r2(ivl_lane_tag_r2),
      .ivl_close_r2(ivl_close_r2),
      .ivl_commit_valid(ivl_commit_valid),
      .ivl_commit_tag(ivl_commit_tag),
      .ivl_target_tag(ivl_target_tag),
      .rbk_discard(rbk_discard),
      .err_uncorr(1'b0),
      .stg_lookup_line(lookup_line_pick),
      .stg_lookup_next_line(lookup_line_pick),
      .vsb_lookup_keep_hit(),
      .vsb_lookup_next_hit(),
      .stg_chk_lookup_line({RDD_LINE_W{1'b0}}),
      .stg_chk_lookup_next_line({RDD_LINE_W{1'b0}}),
      .vsb_chk_lookup_keep_hit(),
      .vsb_chk_lookup_next_hit(),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .vsb_rel_core(),
      .stg_rel_ready(rel_ready_pick),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(berr_pick),
      .stg_rel_bvalid_chk(1'b0),
      .stg_rel_berr_chk(1'b0),
      .vsb_fence_hold(vsb_fence_hold),
      .vsb_drained(vsb_drained),
      .vsb_space_ok(vsb_space_ok),
      .vsb_chk_fence_hold(),
      .vsb_chk_drained(),
      .vsb_chk_space_ok(),
      .vsb_all_drained(),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr),
      .vsb_wr_err_core()
  );

  // Write responses come only for sent stores
  wire rel_fire = vsb_rel_valid && rel_ready_pick;
  reg [3:0] sent_open_q;

  assign stg_rel_bvalid = bvalid_pick && (sent_open_q != 4'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_open_q <= 4'd0;
    end else begin
      sent_open_q <= sent_open_q + {3'b000, rel_fire} - {3'b000, stg_rel_bvalid};
    end
  end

  // rdd_err and rdd_rbk. A rollback or resynchronization starts only in
  // normal running, raises halt in its own cycle and discards once, later in
  // the halt. The freeze of rdd_err rises with a rollback start or during a
  // halt, and falls only after the discard.

  reg [1:0] phase_q;
  reg halt_resync_q;
  reg [2:0] halt_age_q;
  reg freeze_q;
  reg thaw_ok_q;
  reg main_halt_q;

  // The discard of a rollback comes no earlier than S + 2, after the halt
  // wait, and the one of a resynchronization no earlier than S + 7, after the
  // compare of its own close
  wire start = (phase_q == PHASE_RUN) && !freeze_q && start_pick;
  wire discard_ok = (halt_age_q >= (halt_resync_q ? 3'd7 : 3'd2));

  assign err_resync_start = start && resync_pick;
  assign rbk_halt_req = start || (phase_q != PHASE_RUN);
  assign rbk_discard = (phase_q == PHASE_HALT) && discard_ok && discard_pick;
  assign err_freeze = freeze_q;
  assign main_halt = main_halt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_RUN;
      halt_resync_q <= 1'b0;
      halt_age_q <= 3'd0;
      freeze_q <= 1'b0;
      thaw_ok_q <= 1'b0;
      main_halt_q <= 1'b0;
    end else begin
      main_halt_q <= rbk_halt_req;
      if (start) begin
        halt_resync_q <= resync_pick;
        halt_age_q <= 3'd1;
      end else if (halt_age_q != 3'd7) begin
        halt_age_q <= halt_age_q + 3'd1;
      end
      case (phase_q)
        PHASE_RUN: if (start) phase_q <= PHASE_HALT;
        PHASE_HALT: if (rbk_discard) phase_q <= PHASE_RESTORE;
        default: if (resume_pick) phase_q <= PHASE_RUN;
      endcase
      if ((start && !resync_pick) || (phase_q == PHASE_HALT && freeze_pick)) begin
        freeze_q  <= 1'b1;
        thaw_ok_q <= 1'b0;
      end else if (freeze_q && thaw_ok_q && thaw_pick) begin
        freeze_q <= 1'b0;
      end
      if (rbk_discard) begin
        thaw_ok_q <= 1'b1;
      end
    end
  end

  // Retirement port. Ready is registered like the bundle's, from the terms
  // rdd_stg takes from these units, and a record is on the main port only
  // while it is high. Each store's granule is the tag of the interval it
  // belongs to, which is the tag its close will carry: the open tag of
  // rdd_ivl, or the next one for lane 1 behind a close after lane 0.

  reg ready_q;
  reg [1:0] valid_r1_q;
  reg [1:0] store_r1_q;
  reg [1:0] cont_r1_q;
  reg [1:0] boundary_r1_q;
  reg [1:0] device_r1_q;
  reg [1:0] fence_r1_q;
  reg [15:0] mask_r1_q;

  wire [1:0] port_valid = {valid_pick[1] & valid_pick[0], valid_pick[0]} & {2{ready_q}};
  wire [RDD_TAG_W-1:0] open_tag = u_ivl.u_close.rdd_ivl_open_tag_q;
  wire [RDD_TAG_W-1:0] lane1_tag = open_tag +
      {{(RDD_TAG_W - 1) {1'b0}}, u_ivl.u_close.rdd_ivl_close_l0_r1};
  reg [RDD_REC_W-1:0] rec_lane[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      valid_r1_q <= 2'b00;
    end else begin
      ready_q <= vsb_space_ok && rcm_slot_ok && ivl_tag_room && !rbk_halt_req;
      valid_r1_q <= port_valid;
    end
  end

  always @(posedge clk) begin
    store_r1_q <= store_pick & ~boundary_pick;
    cont_r1_q <= cont_pick;
    boundary_r1_q <= boundary_pick;
    device_r1_q <= device_pick;
    fence_r1_q <= fence_pick;
    mask_r1_q <= mask_pick;
  end

  always @(*) begin : build_records
    integer lane;

    for (lane = 0; lane < 2; lane = lane + 1) begin
      rec_lane[lane] = {RDD_REC_W{1'b0}};
      rec_lane[lane][RDD_REC_VALID_BIT] = valid_r1_q[lane];
      rec_lane[lane][RDD_REC_STORE_BIT] = store_r1_q[lane];
      rec_lane[lane][RDD_REC_FLAGS_LSB+RDD_FLAG_CONT] = cont_r1_q[lane];
      rec_lane[lane][RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY] = boundary_r1_q[lane];
      rec_lane[lane][RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = device_r1_q[lane];
      rec_lane[lane][RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE] = fence_r1_q[lane];
      rec_lane[lane][RDD_REC_MASK_LSB+:8] = mask_r1_q[lane*8+:8];
    end
    rec_lane[0][RDD_REC_SADDR_LSB+RDD_GRAN_LSB+:RDD_TAG_W] = open_tag;
    rec_lane[1][RDD_REC_SADDR_LSB+RDD_GRAN_LSB+:RDD_TAG_W] = lane1_tag;
  end

  assign rec_r1 = {rec_lane[1], rec_lane[0]};

  // rdd_sig: the compare of every close counts four cycles after the close,
  // in T+2 of the third core, and a discard drops every compare in flight.
  // The vote is free, and the interval mismatches exactly when the main core
  // is outvoted or no two cores agree.

  reg [3:1] cmp_valid_q;
  reg [RDD_TAG_W-1:0] cmp_tag_q[1:3];

  wire [1:0] sig_vote = cmp_valid_q[3] ? vote_pick : RDD_VOTE_EQUAL;
  wire vote_against = (sig_vote == RDD_VOTE_MAIN) || (sig_vote == RDD_VOTE_SPLIT);

  assign sig_cmp_valid = cmp_valid_q[3];
  assign sig_cmp_tag = cmp_tag_q[3];
  assign sig_cmp_mismatch = cmp_valid_q[3] && vote_against;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= 3'b000;
    end else begin
      cmp_valid_q <= {cmp_valid_q[2:1], ivl_close_r2 != RDD_CLOSE_NONE} & {3{!rbk_discard}};
    end
  end

  always @(posedge clk) begin
    cmp_tag_q[1] <= ivl_close_tag_r2;
    cmp_tag_q[2] <= cmp_tag_q[1];
    cmp_tag_q[3] <= cmp_tag_q[2];
  end

  // Vote of every tag since it last became the open tag

  reg [1:0] tag_vote_q[0:TAGS-1];
  reg [RDD_TAG_W-1:0] open_tag_q;

  always @(posedge clk or negedge rst_n) begin : tag_votes
    integer tag;

    if (!rst_n) begin
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        tag_vote_q[tag] <= TAG_OPEN;
      end
      open_tag_q <= {RDD_TAG_W{1'b0}};
    end else begin
      open_tag_q <= open_tag;
      if (sig_cmp_valid && !rbk_discard) begin
        tag_vote_q[sig_cmp_tag] <= vote_against ? TAG_AGAINST :
            (sig_vote == RDD_VOTE_TRAIL) ? TAG_TRAIL : TAG_EQUAL;
      end
      if (open_tag != open_tag_q) begin
        tag_vote_q[open_tag] <= TAG_OPEN;
      end
    end
  end

  wire [RDD_TAG_W-1:0] rel_tag = vsb_rel_addr[RDD_TAG_W-1:0];
  wire [1:0] rel_vote = tag_vote_q[rel_tag];

  // An entry is approved when it turns verified on a vote with the main core
  // in the majority, and loses the approval when a new store takes it. Tags wrap, so the vote of a tag says nothing about an
  // entry that waits for release while its tag comes round again. The
  // approval therefore follows the entry through the release read and the
  // output queue to the fabric port.

  localparam IDX_W = RDD_VSB_IDX_W;

  wire [RDD_VSB_ENTRIES-1:0] commit_hit = u_vsb.u_entries.rdd_vsb_commit_hit;
  wire [1:0] alloc = u_vsb.rdd_vsb_alloc_r2;
  wire [2*IDX_W-1:0] alloc_idx = u_vsb.rdd_vsb_idx_r2;
  wire [IDX_W-1:0] rel_idx = u_vsb.rdd_vsb_rel_q[IDX_W-1:0];
  wire out_rd = u_vsb.u_rel.rdd_vsb_out_rd_q;
  wire out_wr = u_vsb.u_rel.rdd_vsb_out_wr_q;

  reg [RDD_VSB_ENTRIES-1:0] approved_q;
  reg read_approved_q;
  reg [1:0] out_approved_q;
  reg [RDD_VSB_ENTRIES-1:0] entry_vote_ok;
  wire entry_ok = &(entry_vote_ok | ~commit_hit);

  always @(*) begin : entry_votes
    integer idx;
    reg [1:0] vote;

    for (idx = 0; idx < RDD_VSB_ENTRIES; idx = idx + 1) begin
      vote = tag_vote_q[u_vsb.u_entries.rdd_vsb_tag_q[idx]];
      entry_vote_ok[idx] = (vote == TAG_EQUAL) || (vote == TAG_TRAIL);
    end
  end

  always @(posedge clk or negedge rst_n) begin : approvals
    integer idx;

    if (!rst_n) begin
      approved_q <= {RDD_VSB_ENTRIES{1'b0}};
      read_approved_q <= 1'b0;
      out_approved_q <= 2'b00;
    end else begin
      for (idx = 0; idx < RDD_VSB_ENTRIES; idx = idx + 1) begin
        if (commit_hit[idx]) begin
          approved_q[idx] <= entry_vote_ok[idx];
        end
        if ((alloc[0] && alloc_idx[0+:IDX_W] == idx[IDX_W-1:0]) ||
            (alloc[1] && alloc_idx[IDX_W+:IDX_W] == idx[IDX_W-1:0])) begin
          approved_q[idx] <= 1'b0;
        end
      end
      if (u_vsb.u_rel.rdd_vsb_issue) begin
        read_approved_q <= approved_q[rel_idx];
      end
      if (u_vsb.u_rel.rdd_vsb_read_valid_q) begin
        out_approved_q[out_wr] <= read_approved_q;
      end
    end
  end

  // Induction invariants

  // Newest tag whose compare has arrived since the last discard
  reg [RDD_TAG_W-1:0] checked_q;
  reg [1:0] warm_q;

  // The buffer's copy of the target takes the one of rdd_ivl in the cycle
  // after both units leave their reset stages
  always @(posedge clk) begin
    if (!reset_done) begin
      warm_q <= 2'd0;
    end else if (warm_q != 2'd2) begin
      warm_q <= warm_q + 2'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= {RDD_TAG_W{1'b1}};
    end else if (rbk_discard) begin
      checked_q <= ivl_target_tag;
    end else if (sig_cmp_valid) begin
      checked_q <= sig_cmp_tag;
    end
  end

  wire [RDD_TAG_W-1:0] target_tag = ivl_target_tag;

  // Lead of the open interval over the target in the last three cycles, for
  // the tag room that rdd_ivl turns into the retirement ready
  localparam [RDD_TAG_W-1:0] ROOM_SPAN = (1 << RDD_TAG_W) - 7;
  localparam [RDD_TAG_W-1:0] LEAD_MAX = (1 << RDD_TAG_W) - 2;

  reg [RDD_TAG_W-1:0] lead_q[1:3];

  // Closes that can still come once the lead is past the tag room: one for
  // the records in r1, one for those on the port, one for a ready that the
  // tag room still lets through, and one unmarked close after the last record
  wire more_records = (valid_r1_q != 2'b00) || ready_q || ivl_tag_room;
  wire [4:0] closes_left = {4'd0, valid_r1_q != 2'b00} + {4'd0, ready_q} + {4'd0, ivl_tag_room} +
      {4'd0, more_records || u_ivl.u_close.open_rec_q || u_ivl.u_track.track_merged_rec};
  reg discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q[1] <= 4'd1;
      lead_q[2] <= 4'd1;
      lead_q[3] <= 4'd1;
      discard_q <= 1'b0;
    end else begin
      lead_q[1] <= open_tag - ivl_target_tag;
      lead_q[2] <= lead_q[1];
      lead_q[3] <= lead_q[2];
      discard_q <= rbk_discard;
    end
  end
  wire close_r2_valid = ivl_close_r2 != RDD_CLOSE_NONE;
  wire [RDD_TAG_W-1:0] after_3 = checked_q + {{(RDD_TAG_W - 1) {1'b0}}, cmp_valid_q[3]};
  wire [RDD_TAG_W-1:0] after_2 = after_3 + {{(RDD_TAG_W - 1) {1'b0}}, cmp_valid_q[2]};
  wire [RDD_TAG_W-1:0] after_1 = after_2 + {{(RDD_TAG_W - 1) {1'b0}}, cmp_valid_q[1]};
  wire [RDD_TAG_W-1:0] after_0 = after_1 + {{(RDD_TAG_W - 1) {1'b0}}, close_r2_valid};
  wire [RDD_TAG_W-1:0] checked_span = checked_q - target_tag;
  wire [RDD_TAG_W-1:0] open_span = open_tag - target_tag;
  wire ivl_frozen = u_ivl.u_track.rdd_ivl_freeze_q;
  wire ivl_quiet = err_freeze && !ivl_discarded;
  wire ivl_acts = !ivl_frozen && !ivl_quiet;
  wire [RDD_TAG_W-1:0] commit_span = ivl_commit_tag - u_vsb.rdd_vsb_target_tag_q;
  wire [IDX_W:0] vsb_count = u_vsb.rdd_vsb_tail_q - u_vsb.rdd_vsb_head_q;
  wire [IDX_W:0] vsb_issued = u_vsb.rdd_vsb_rel_q - u_vsb.rdd_vsb_head_q;
  wire [IDX_W-1:0] last_idx = u_vsb.rdd_vsb_tail_q[IDX_W-1:0] - 1'b1;
  wire [4:0] space_used = {1'b0, vsb_count} + {4'd0, u_vsb.rdd_vsb_store_r1[0]} +
      {4'd0, u_vsb.rdd_vsb_store_r1[1]} + {4'd0, u_vsb.rdd_vsb_store_r2[0]} +
      {4'd0, u_vsb.rdd_vsb_store_r2[1]} + {3'd0, ready_q, 1'b0} + {3'd0, vsb_space_ok, 1'b0};

  always @(*) begin : invariants
    integer tag;
    integer idx;
    integer slot;
    reg [RDD_TAG_W-1:0] offset;
    reg [IDX_W-1:0] pos;
    reg [RDD_TAG_W-1:0] entry_span;

    if (reset_done) begin
      // Neighbour models
      assert (phase_q != 2'd3);
      if (phase_q != PHASE_RUN) assert (main_halt_q && !ready_q);
      if (phase_q == PHASE_HALT && halt_age_q >= 3'd2) assert (valid_r1_q == 2'b00);
      if (phase_q == PHASE_RESTORE) begin
        assert (valid_r1_q == 2'b00);
        assert (!u_ivl.u_close.open_rec_q && !u_ivl.u_track.rdd_ivl_merged_rec_q);
        assert (u_ivl.u_track.rdd_ivl_pend_valid_q == {RDD_PENDING{1'b0}});
        assert (cmp_valid_q == 3'b000 && !close_r2_valid);
        assert (checked_q == target_tag && open_tag == target_tag + 1'b1);
      end
      if (u_ivl.u_close.g_resync.start_r1) begin
        assert (phase_q == PHASE_HALT && halt_resync_q && halt_age_q == 3'd1);
      end
      if (u_ivl.u_close.g_resync.start_r2) begin
        assert (phase_q == PHASE_HALT && halt_resync_q && halt_age_q == 3'd2);
      end
      if (freeze_q && !thaw_ok_q) assert (phase_q == PHASE_HALT);
      if (freeze_q && thaw_ok_q) assert (ivl_discarded);

      // Compares in flight carry the next tags in close order
      if (cmp_valid_q[3]) assert (cmp_tag_q[3] == checked_q + 1'b1);
      if (cmp_valid_q[2]) assert (cmp_tag_q[2] == after_3 + 1'b1);
      if (cmp_valid_q[1]) assert (cmp_tag_q[1] == after_2 + 1'b1);
      if (close_r2_valid) assert (ivl_close_tag_r2 == after_1 + 1'b1);
      assert (open_tag == after_0 + 1'b1);
      assert (checked_span < open_span);
      assert (open_span != 4'd0);
      if (warm_q != 2'd2) begin
        assert (open_tag == 4'd0 && target_tag == 4'hF && checked_q == 4'hF);
        assert (u_ivl.u_track.rdd_ivl_pend_valid_q == {RDD_PENDING{1'b0}});
        assert (cmp_valid_q == 3'b000 && !close_r2_valid && !ivl_commit_valid);
        assert (valid_r1_q == 2'b00 && !ready_q && vsb_count == 0);
        assert (!u_ivl.u_close.open_rec_q && !u_ivl.u_track.rdd_ivl_merged_rec_q);
      end
      begin
        assert (ivl_tag_room == (lead_q[1] <= ROOM_SPAN));
        if (discard_q) begin
          assert (open_span == 4'd1);
        end else begin
          assert ({1'b0, open_span} <= {1'b0, lead_q[1]} + {4'd0, close_r2_valid});
        end
        assert ({1'b0, lead_q[1]} <= {1'b0, lead_q[2]} + 5'd1);
        assert ({1'b0, lead_q[2]} <= {1'b0, lead_q[3]} + 5'd1);
        if (ready_q) assert (lead_q[2] <= ROOM_SPAN);
        if (open_span > ROOM_SPAN) assert ({1'b0, open_span} + closes_left <= {1'b0, LEAD_MAX});
        if (u_ivl.u_track.track_merged_rec) assert (open_span <= ROOM_SPAN);
        if (valid_r1_q != 2'b00) assert (lead_q[3] <= ROOM_SPAN);
      end

      // Every tag checked since the target has the main core in the majority,
      // while rdd_ivl still takes compares
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        offset = tag[RDD_TAG_W-1:0] - target_tag;
        if (ivl_acts && offset != {RDD_TAG_W{1'b0}} && offset <= checked_span) begin
          assert (tag_vote_q[tag] == TAG_EQUAL || tag_vote_q[tag] == TAG_TRAIL);
        end
      end

      // Pending intervals of rdd_ivl have not been checked yet
      for (slot = 0; slot < RDD_PENDING; slot = slot + 1) begin
        offset = u_ivl.u_track.rdd_ivl_pend_tag_q[slot*RDD_TAG_W+:RDD_TAG_W] - target_tag;
        if (u_ivl.u_track.rdd_ivl_pend_valid_q[slot]) begin
          assert (offset < open_span);
          if (ivl_acts) assert (offset > checked_span);
        end
      end
      if (u_ivl.u_track.rdd_ivl_pend_valid_q[1]) begin
        assert (u_ivl.u_track.rdd_ivl_pend_valid_q[0]);
        assert (u_ivl.u_track.rdd_ivl_pend_tag_q[RDD_TAG_W+:RDD_TAG_W] - target_tag >
                u_ivl.u_track.rdd_ivl_pend_tag_q[0+:RDD_TAG_W] - target_tag);
      end

      // The buffer's copy of the target, and the window a commit opens
      if (ivl_commit_valid) begin
        assert (ivl_commit_tag == target_tag);
        assert (commit_span != {RDD_TAG_W{1'b0}});
        for (tag = 0; tag < TAGS; tag = tag + 1) begin
          offset = tag[RDD_TAG_W-1:0] - u_vsb.rdd_vsb_target_tag_q;
          if (offset != {RDD_TAG_W{1'b0}} && offset <= commit_span) begin
            assert (tag_vote_q[tag] == TAG_EQUAL || tag_vote_q[tag] == TAG_TRAIL);
          end
        end
      end else if (warm_q == 2'd2) begin
        assert (u_vsb.rdd_vsb_target_tag_q == target_tag);
      end

      // Buffer structure, and the space that ready and vsb_space_ok stand for
      assert (space_used <= RDD_VSB_ENTRIES);
      assert (vsb_issued <= vsb_count);
      assert ({1'b0, vsb_issued} == {1'b0, u_vsb.rdd_vsb_sent_q} +
              {3'b000, u_vsb.u_rel.rdd_vsb_out_count_q} +
              {4'b0000, u_vsb.u_rel.rdd_vsb_read_valid_q});
      assert ({1'b0, u_vsb.u_rel.rdd_vsb_out_count_q} +
              {2'b00, u_vsb.u_rel.rdd_vsb_read_valid_q} <= 3'd2);
      assert (out_wr == (out_rd ^ u_vsb.u_rel.rdd_vsb_out_count_q[0]));
      for (idx = 0; idx < RDD_VSB_ENTRIES; idx = idx + 1) begin
        pos = idx[IDX_W-1:0] - u_vsb.rdd_vsb_head_q[IDX_W-1:0];
        assert (u_vsb.u_entries.rdd_vsb_valid_q[idx] == ({1'b0, pos} < vsb_count));
        if ({1'b0, pos} < vsb_issued) begin
          assert (u_vsb.u_entries.rdd_vsb_verified_q[idx]);
        end
        if (u_vsb.u_entries.rdd_vsb_verified_q[idx]) begin
          assert (u_vsb.u_entries.rdd_vsb_valid_q[idx]);
        end
        // Verified entries come first, and tags grow towards the tail
        if ({1'b0, pos} + 1'b1 < vsb_count) begin
          if (u_vsb.u_entries.rdd_vsb_verified_q[(idx+1)%RDD_VSB_ENTRIES]) begin
            assert (u_vsb.u_entries.rdd_vsb_verified_q[idx]);
          end else if (!u_vsb.u_entries.rdd_vsb_verified_q[idx]) begin
            assert (u_vsb.u_entries.rdd_vsb_tag_q[idx] - u_vsb.rdd_vsb_target_tag_q <=
                    u_vsb.u_entries.rdd_vsb_tag_q[(idx+1)%RDD_VSB_ENTRIES] -
                    u_vsb.rdd_vsb_target_tag_q);
          end
        end
      end
      if (u_vsb.rdd_vsb_store_r2[0] && vsb_count != 0 && !u_vsb.u_entries.rdd_vsb_verified_q[last_idx]) begin
        assert (u_vsb.u_entries.rdd_vsb_tag_q[last_idx] - u_vsb.rdd_vsb_target_tag_q <=
                ivl_lane_tag_r2[0+:RDD_TAG_W] - u_vsb.rdd_vsb_target_tag_q);
      end
      if (u_vsb.rdd_vsb_store_r2[1]) begin
        assert (ivl_lane_tag_r2[0+:RDD_TAG_W] - u_vsb.rdd_vsb_target_tag_q <=
                ivl_lane_tag_r2[RDD_TAG_W+:RDD_TAG_W] - u_vsb.rdd_vsb_target_tag_q);
      end

      // Unverified entries belong to intervals after the target, verified ones
      // are approved
      for (idx = 0; idx < RDD_VSB_ENTRIES; idx = idx + 1) begin
        offset = u_vsb.u_entries.rdd_vsb_tag_q[idx] - u_vsb.rdd_vsb_target_tag_q;
        entry_span = u_vsb.u_entries.rdd_vsb_tag_q[idx] - target_tag;
        if (u_vsb.u_entries.rdd_vsb_valid_q[idx]) begin
          // The buffer's tag is the one the interval's close carries
          assert (u_vsb.u_entries.rdd_vsb_gran_q[idx] ==
                  {{(RDD_GRAN_W - RDD_TAG_W) {1'b0}}, u_vsb.u_entries.rdd_vsb_tag_q[idx]});
          if (u_vsb.u_entries.rdd_vsb_verified_q[idx]) begin
            assert (approved_q[idx]);
          end else begin
            assert ((offset != {RDD_TAG_W{1'b0}} && ivl_commit_valid && offset <= commit_span) ||
                    (entry_span != {RDD_TAG_W{1'b0}} && entry_span <= open_span));
          end
        end
      end
      if (u_vsb.u_rel.rdd_vsb_read_valid_q) assert (read_approved_q);
      if (u_vsb.u_rel.rdd_vsb_out_count_q != 2'd0) assert (out_approved_q[out_rd]);
      if (u_vsb.u_rel.rdd_vsb_out_count_q == 2'd2) assert (out_approved_q[!out_rd]);
    end
  end

  // Covers: a store released on a vote that outvoted a trailing core, the open
  // tag 14 ahead of the target, a store of an interval whose checkpoint was
  // dropped released by a later match, and a release after a store was
  // discarded on a vote against the main core

  reg merged_commit;
  reg against_buffered;
  reg against_dropped_q;

  always @(*) begin : buffered_tags
    integer idx;
    reg [RDD_TAG_W-1:0] offset;

    merged_commit = 1'b0;
    against_buffered = 1'b0;
    for (idx = 0; idx < RDD_VSB_ENTRIES; idx = idx + 1) begin
      offset = u_vsb.u_entries.rdd_vsb_tag_q[idx] - u_vsb.rdd_vsb_target_tag_q;
      if (u_vsb.u_entries.rdd_vsb_valid_q[idx] && !u_vsb.u_entries.rdd_vsb_verified_q[idx]) begin
        if (ivl_commit_valid && offset != {RDD_TAG_W{1'b0}} &&
            offset < ivl_commit_tag - u_vsb.rdd_vsb_target_tag_q) begin
          merged_commit = 1'b1;
        end
        if (tag_vote_q[u_vsb.u_entries.rdd_vsb_tag_q[idx]] == TAG_AGAINST) begin
          against_buffered = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      against_dropped_q <= 1'b0;
    end else if (rbk_discard && against_buffered) begin
      against_dropped_q <= 1'b1;
    end
  end

  always @(*) begin
    if (reset_done) begin
      cover (vsb_rel_valid && rel_vote == TAG_TRAIL);
      cover (open_span == LEAD_MAX && phase_q == PHASE_RUN);
      cover (merged_commit);
      cover (against_dropped_q && vsb_rel_valid);
    end
  end

  // Properties: an entry turns verified only on a vote with the main core in
  // the majority, every store released carries that approval, and the open tag
  // leads the target by no more than the interface allows

  always @(*) begin
    if (reset_done) begin
      assert (open_span <= LEAD_MAX);
      assert (entry_ok);
      if (vsb_rel_valid) begin
        assert (out_approved_q[out_rd]);
      end
    end
  end

endmodule
