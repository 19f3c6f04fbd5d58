// Invariants that span units
module rdd_top_chk (
    clk,
    rst_n,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_tag,
    sig_cmp_vote,
    ivl_close_r2,
    ivl_close_tag_r2,
    ivl_open_tag,
    rbk_discard,
    rbk_halt_req,
    err_rollback_start,
    err_resync_start,
    err_freeze,
    err_uncorr,
    err_mask_valid,
    err_mask_core,
    vsb_commit_hit,
    vsb_alloc,
    vsb_alloc_idx,
    vsb_tags,
    vsb_rel_idx,
    vsb_issue,
    vsb_read_valid,
    vsb_out_rd,
    vsb_out_wr,
    vsb_rel_valid,
    vsb_rel_core,
    rbk_split_q,
    rpl_wait_start,
    main_ret_valid,
    main_ret_ready,
    main_ret_store,
    main_ret_flags,
    main_st_drained,
    chk_st_drained,
    chk_ret_valid,
    chk_ret_ready,
    chk_ret_store,
    chk_ret_flags,
    err_match,
    ivl_target_move,
    ivl_target_valid,
    ivl_target_recoverable,
    ivl_target_ckpt,
    ivl_target_tag,
    ivl_quiet,
    ivl_head_recoverable,
    ivl_head_ckpt,
    cps_ckpt_complete,
    cmp_vote_q,
    cmp_mismatch_q,
    stc_st_active,
    rbk_busy,
    main_resume,
    fab_arvalid,
    fab_arready,
    fab_arid,
    fab_awvalid,
    fab_awready,
    fab_awid,
    unit_rst_n,
    lookup_line,
    lookup_hit,
    chk_lookup_line,
    chk_lookup_hit,
    vsb_split,
    vsb_valid,
    vsb_gran,
    vsb_store_r1,
    vsb_addr_r1,
    vsb_store_r2,
    vsb_addr_r2,
    vsb_chk_store_r1,
    vsb_chk_addr_r1,
    vsb_chk_store_r2,
    vsb_chk_addr_r2
);

  `include "rdd_defs.vh"

  localparam UNITS = 11;

  input wire clk;
  input wire rst_n;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [RDD_TAG_W-1:0] sig_cmp_tag;
  input wire [1:0] sig_cmp_vote;
  input wire [1:0] ivl_close_r2;
  input wire [RDD_TAG_W-1:0] ivl_close_tag_r2;
  input wire [RDD_TAG_W-1:0] ivl_open_tag;
  input wire rbk_discard;
  input wire rbk_halt_req;
  input wire err_rollback_start;
  input wire err_resync_start;
  input wire err_freeze;
  input wire err_uncorr;
  input wire err_mask_valid;
  input wire [RDD_CORE_W-1:0] err_mask_core;
  input wire [RDD_VSB_ENTRIES-1:0] vsb_commit_hit;
  input wire [1:0] vsb_alloc;
  input wire [2*RDD_VSB_IDX_W-1:0] vsb_alloc_idx;
  input wire [RDD_TAG_W-1:0] vsb_tags[RDD_VSB_ENTRIES];
  input wire [RDD_VSB_IDX_W-1:0] vsb_rel_idx;
  input wire vsb_issue;
  input wire vsb_read_valid;
  input wire vsb_out_rd;
  input wire vsb_out_wr;
  input wire vsb_rel_valid;
  input wire vsb_rel_core;
  input wire rbk_split_q;
  input wire rpl_wait_start;
  input wire [1:0] main_ret_valid;
  input wire main_ret_ready;
  input wire [1:0] main_ret_store;
  input wire [2*RDD_FLAGS_W-1:0] main_ret_flags;
  input wire main_st_drained;
  input wire chk_st_drained;
  input wire [1:0] chk_ret_valid;
  input wire chk_ret_ready;
  input wire [1:0] chk_ret_store;
  input wire [2*RDD_FLAGS_W-1:0] chk_ret_flags;
  input wire err_match;
  input wire ivl_target_move;
  input wire ivl_target_valid;
  input wire ivl_target_recoverable;
  input wire [RDD_CKPT_W-1:0] ivl_target_ckpt;
  input wire [RDD_TAG_W-1:0] ivl_target_tag;
  input wire ivl_quiet;
  input wire ivl_head_recoverable;
  input wire [RDD_CKPT_W-1:0] ivl_head_ckpt;
  input wire [RDD_CKPTS-1:0] cps_ckpt_complete;
  input wire [1:0] cmp_vote_q;
  input wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  input wire stc_st_active;
  input wire rbk_busy;
  input wire main_resume;
  input wire fab_arvalid;
  input wire fab_arready;
  input wire [RDD_FAB_ID_W-1:0] fab_arid;
  input wire fab_awvalid;
  input wire fab_awready;
  input wire [RDD_FAB_ID_W-1:0] fab_awid;
  input wire [UNITS-1:0] unit_rst_n;
  input wire [RDD_LINE_W-1:0] lookup_line;
  input wire lookup_hit;
  input wire [RDD_LINE_W-1:0] chk_lookup_line;
  input wire chk_lookup_hit;
  input wire vsb_split;
  input wire [RDD_VSB_ENTRIES-1:0] vsb_valid;
  input wire [RDD_GRAN_W-1:0] vsb_gran[RDD_VSB_ENTRIES];
  input wire [1:0] vsb_store_r1;
  input wire [2*RDD_PADDR_W-1:0] vsb_addr_r1;
  input wire [1:0] vsb_store_r2;
  input wire [2*RDD_PADDR_W-1:0] vsb_addr_r2;
  input wire [1:0] vsb_chk_store_r1;
  input wire [2*RDD_PADDR_W-1:0] vsb_chk_addr_r1;
  input wire [1:0] vsb_chk_store_r2;
  input wire [2*RDD_PADDR_W-1:0] vsb_chk_addr_r2;

  // Release on a majority vote. Every interval tag keeps the vote of its
  // signatures since it last became the open tag. A buffer entry may turn
  // verified only on a vote with the main core in the majority. The approval
  // is cleared when a new store takes the entry and follows it through the
  // release read and the output queue, because a tag comes round again while
  // a verified entry can still wait.
  localparam [1:0] TagOpen = 2'd0;
  localparam [1:0] TagEqual = 2'd1;
  localparam [1:0] TagTrail = 2'd2;
  localparam [1:0] TagAgainst = 2'd3;

  logic [1:0] tag_vote_q[1 << RDD_TAG_W];
  logic [RDD_TAG_W-1:0] open_tag_q;
  logic [RDD_VSB_ENTRIES-1:0] approved_q;
  logic read_approved_q;
  logic [1:0] out_approved_q;
  logic [RDD_VSB_ENTRIES-1:0] entry_vote_ok;

  wire sig_real = sig_cmp_valid && !sig_cmp_test;
  wire vote_against = (sig_cmp_vote == RDD_VOTE_MAIN) || (sig_cmp_vote == RDD_VOTE_SPLIT);

  always_comb begin
    for (int idx = 0; idx < RDD_VSB_ENTRIES; idx++) begin
      entry_vote_ok[idx] = (tag_vote_q[vsb_tags[idx]] == TagEqual) ||
          (tag_vote_q[vsb_tags[idx]] == TagTrail);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < (1 << RDD_TAG_W); tag++) tag_vote_q[tag] <= TagOpen;
      open_tag_q <= '0;
      approved_q <= '0;
      read_approved_q <= 1'b0;
      out_approved_q <= 2'b00;
    end else begin
      open_tag_q <= ivl_open_tag;
      if (sig_real && !rbk_discard) begin
        tag_vote_q[sig_cmp_tag] <= vote_against ? TagAgainst :
            (sig_cmp_vote == RDD_VOTE_TRAIL) ? TagTrail : TagEqual;
      end
      if (ivl_open_tag != open_tag_q) tag_vote_q[ivl_open_tag] <= TagOpen;
      for (int idx = 0; idx < RDD_VSB_ENTRIES; idx++) begin
        if (vsb_commit_hit[idx]) approved_q[idx] <= entry_vote_ok[idx];
        if ((vsb_alloc[0] && vsb_alloc_idx[0+:RDD_VSB_IDX_W] == idx) ||
            (vsb_alloc[1] && vsb_alloc_idx[RDD_VSB_IDX_W+:RDD_VSB_IDX_W] == idx)) begin
          approved_q[idx] <= 1'b0;
        end
      end
      if (vsb_issue) read_approved_q <= approved_q[vsb_rel_idx];
      if (vsb_read_valid) out_approved_q[vsb_out_wr] <= read_approved_q;
    end
  end

  a_verify_on_majority :
  assert property (@(posedge clk) disable iff (!rst_n) (vsb_commit_hit & ~entry_vote_ok) == '0)
  else $error("rdd_vsb: entry verified on an interval whose vote went against the main core");
  // Split mode has no compare, and its halves do not follow this model of the
  // release pipeline, so the check runs in lockstep only
  a_release_on_majority :
  assert property (@(posedge clk) disable iff (!rst_n)
      vsb_rel_valid && !vsb_rel_core && !rbk_split_q |-> out_approved_q[vsb_out_rd])
  else $error("rdd_vsb: store released from an interval without a majority for the main core");

  // What the release proof assumes of rdd_sig and rdd_err. Every close is
  // compared four cycles later unless a discard drops it, the interval
  // mismatches exactly when the main core is outvoted or no two cores agree,
  // the freeze rises only with a rollback, a halt or the uncorrectable state
  // and falls only after a discard, no recovery starts while it is up, and the
  // main core is never the masked one.
  localparam int CmpLag = RDD_CORES;

  logic [3:1] close_h;
  logic [RDD_TAG_W-1:0] close_tag_h[1:3];
  logic discarded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_h <= '0;
      discarded_q <= 1'b0;
    end else begin
      close_h <= {close_h[2:1], ivl_close_r2 != RDD_CLOSE_NONE} & {3{!rbk_discard}};
      close_tag_h[1] <= ivl_close_tag_r2;
      close_tag_h[2] <= close_tag_h[1];
      close_tag_h[3] <= close_tag_h[2];
      if (rbk_discard) discarded_q <= 1'b1;
      else if (!err_freeze) discarded_q <= 1'b0;
    end
  end

  a_compare_follows_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sig_cmp_valid && !sig_cmp_test) == close_h[CmpLag] &&
      (!close_h[CmpLag] || sig_cmp_tag == close_tag_h[CmpLag]));
  a_mismatch_is_vote :
  assert property (@(posedge clk) disable iff (!rst_n)
      sig_cmp_mismatch == (sig_cmp_valid && vote_against));
  a_freeze_rises :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      err_freeze
  ) |-> err_rollback_start || rbk_halt_req || err_uncorr);
  a_freeze_falls :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(err_freeze) |-> $past(discarded_q));
  a_start_not_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_rollback_start || err_resync_start |-> !$past(
      err_freeze
  ));
  a_mask_trailing :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_mask_valid |-> err_mask_core != RDD_CORE_MAIN);

  // rdd_stg waits one cycle for a log answer and then sends the request to the
  // fabric, so it must never ask about an entry whose response is still out.
  // It cannot, because a new special request starts only after the previous
  // one's response is logged.
  a_no_ask_while_logging :
  assert property (@(posedge clk) disable iff (!rst_n) !rpl_wait_start);

  // Drain latency of a buffered store
  wire [1:0] lane_special = {
    main_ret_flags[RDD_FLAGS_W+RDD_FLAG_ATOMIC] | main_ret_flags[RDD_FLAGS_W+RDD_FLAG_EXCL],
    main_ret_flags[RDD_FLAG_ATOMIC] | main_ret_flags[RDD_FLAG_EXCL]
  };
  wire buffered_store = main_ret_ready & |(main_ret_valid & main_ret_store & ~lane_special);

  a_drained_falls_after_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffered_store && !rbk_split_q |-> ##3 !main_st_drained ##2 !chk_st_drained);

  // In split mode each core's st_drained covers its own half with the same latency
  wire [1:0] chk_lane_special = {
    chk_ret_flags[RDD_FLAGS_W+RDD_FLAG_ATOMIC] | chk_ret_flags[RDD_FLAGS_W+RDD_FLAG_EXCL],
    chk_ret_flags[RDD_FLAG_ATOMIC] | chk_ret_flags[RDD_FLAG_EXCL]
  };
  wire chk_buffered_store = chk_ret_ready & |(chk_ret_valid & chk_ret_store & ~chk_lane_special);

  a_split_main_drained_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffered_store && rbk_split_q |-> ##3 !main_st_drained);
  a_split_chk_drained_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_buffered_store && rbk_split_q |-> ##3 !chk_st_drained);

  a_drained_falls_only_after_store :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      main_st_drained
  ) |-> $past(
      buffered_store, 3
  ));

  // Match first. rdd_err applies a match of the oldest pending interval on its
  // own, from registered copies of the target and of the head, so it must take
  // exactly the matches that move the target in rdd_ivl, and the registered
  // completeness must be the current one. A checkpoint's completeness is settled
  // two cycles after its close, before its compare can arrive.
  a_match_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) err_match == ivl_target_move);
  a_head_complete_at_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_target_move |-> ivl_head_recoverable == cps_ckpt_complete[ivl_head_ckpt]);
  a_target_complete_now :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_target_recoverable == (ivl_target_valid && cps_ckpt_complete[ivl_target_ckpt]));

  // Tag lead of the full builds. Their pending list never fills while compares
  // are taken, so only a victim (at a lead of 2^RDD_TAG_W - 10 or less) lets the
  // target stand still, and the next match comes after at most RDD_CORES + 1
  // more closes. The lead then stays within 9 in the dual build, below its tag
  // room, and within 10 in the triple build.
  localparam int FullLeadMax = (1 << RDD_TAG_W) - 10 + RDD_CORES + 1;

  generate
    if (RDD_PENDING >= 4) begin : g_full_lead
      a_full_tag_lead :
      assert property (@(posedge clk) disable iff (!rst_n)
          !ivl_quiet |-> RDD_TAG_W'(ivl_open_tag - ivl_target_tag) <= FullLeadMax);
    end
  endgenerate

  // Request block. A classified difference (an output or signature mismatch in
  // the dual build, any vote outcome but equal in the triple build, outside
  // self-test) blocks new core requests at the fabric port from its T+2 through
  // the main core's resume. A request is new when its valid was not already up
  // and waiting for ready in the previous cycle.
  logic block_q;
  logic ar_stalled_q;
  logic aw_stalled_q;

  wire sig_event = sig_cmp_valid && !sig_cmp_test &&
      ((RDD_CORES == 3) ? (sig_cmp_vote != RDD_VOTE_EQUAL) : sig_cmp_mismatch);
  wire vote_event = !stc_st_active && ((cmp_mismatch_q != '0) || sig_event);
  wire block = vote_event || block_q;
  wire ar_new = fab_arvalid && !fab_arid[RDD_FAB_ID_W-1] && !ar_stalled_q;
  wire aw_new = fab_awvalid && !fab_awid[RDD_FAB_ID_W-1] && !aw_stalled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= 1'b0;
      ar_stalled_q <= 1'b0;
      aw_stalled_q <= 1'b0;
    end else begin
      block_q <= block && !main_resume;
      ar_stalled_q <= fab_arvalid && !fab_arready;
      aw_stalled_q <= fab_awvalid && !fab_awready;
    end
  end

  a_vote_blocks_ar :
  assert property (@(posedge clk) disable iff (!rst_n) block |-> !ar_new)
  else $error("rdd_stg: new core read on the fabric port inside a request block");
  a_vote_blocks_aw :
  assert property (@(posedge clk) disable iff (!rst_n) block |-> !aw_new)
  else $error("rdd_stg: new core write on the fabric port inside a request block");

  // What the rdd_stg_vote proof assumes of rdd_err and rdd_rbk
  a_vote_halts :
  assert property (@(posedge clk) disable iff (!rst_n) block_q |-> rbk_halt_req || rbk_busy)
  else $error("rdd_rbk: halt and busy both low inside a request block");

  // Line lookups. The store buffer answers a head read's lookup from registers,
  // for the line the slot holds and the line it loads next, and the staging
  // unit picks one and adds the stores of its record register. The hit it acts
  // on must be the line's hit against the buffer as it stands in this cycle:
  // a valid entry of the core's part of the ring on that line, or a buffered
  // store on it in either record stage.
  function automatic logic stage_hit(logic [1:0] store, logic [2*RDD_PADDR_W-1:0] addr,
                                     logic [RDD_LINE_W-1:0] line);
    return (store[0] && addr[RDD_LINE_LSB+:RDD_LINE_W] == line) ||
        (store[1] && addr[RDD_PADDR_W+RDD_LINE_LSB+:RDD_LINE_W] == line);
  endfunction

  logic exp_lookup_hit;
  logic exp_chk_lookup_hit;

  always_comb begin
    exp_lookup_hit = stage_hit(vsb_store_r1, vsb_addr_r1, lookup_line) ||
        stage_hit(vsb_store_r2, vsb_addr_r2, lookup_line);
    exp_chk_lookup_hit = stage_hit(vsb_chk_store_r1, vsb_chk_addr_r1, chk_lookup_line) ||
        stage_hit(vsb_chk_store_r2, vsb_chk_addr_r2, chk_lookup_line);
    for (int idx = 0; idx < RDD_VSB_ENTRIES; idx++) begin
      if (vsb_valid[idx]) begin
        if (vsb_split && idx >= RDD_VSB_HALF) begin
          exp_chk_lookup_hit |= vsb_gran[idx][RDD_GRAN_W-1-:RDD_LINE_W] == chk_lookup_line;
        end else begin
          exp_lookup_hit |= vsb_gran[idx][RDD_GRAN_W-1-:RDD_LINE_W] == lookup_line;
        end
      end
    end
  end

  a_lookup_now :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_hit == exp_lookup_hit)
  else $error("rdd_top: main lookup hit %b, buffer now %b", lookup_hit, exp_lookup_hit);

  a_chk_lookup_now :
  assert property (@(posedge clk) disable iff (!rst_n) chk_lookup_hit == exp_chk_lookup_hit)
  else $error("rdd_top: checker lookup hit %b, buffer now %b", chk_lookup_hit, exp_chk_lookup_hit);

  // Unit reset stages
  // Every unit leaves reset in the same cycle, one clock after the synchronizer, and enters it
  // with the synchronizer. The stage flops can power up high in simulation, so the first edge
  // is not checked.
  reg clocked = 1'b0;
  reg rst_n_q;

  always @(posedge clk) begin
    clocked <= 1'b1;
    rst_n_q <= rst_n;
  end

  a_unit_resets_equal :
  assert property (@(posedge clk) disable iff (!clocked) unit_rst_n == {UNITS{unit_rst_n[0]}})
  else $error("rdd_top: unit resets differ (%b)", unit_rst_n);

  a_unit_reset_one_late :
  assert property (@(posedge clk) disable iff (!clocked) unit_rst_n[0] == (rst_n && rst_n_q))
  else
    $error(
        "rdd_top: unit reset %b, synchronized reset %b now and %b a cycle ago",
        unit_rst_n[0],
        rst_n,
        rst_n_q
    );

endmodule

bind rdd_top rdd_top_chk u_rdd_top_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .sig_cmp_valid(sig_cmp_valid),
    .sig_cmp_mismatch(sig_cmp_mismatch),
    .sig_cmp_test(sig_cmp_test),
    .sig_cmp_tag(sig_cmp_tag),
    .sig_cmp_vote(sig_cmp_vote),
    .ivl_close_r2(ivl_close_r2),
    .ivl_close_tag_r2(ivl_close_tag_r2),
    .ivl_open_tag(u_ivl.u_close.rdd_ivl_open_tag_q),
    .rbk_discard(rbk_discard),
    .rbk_halt_req(rbk_halt_req),
    .err_rollback_start(err_rollback_start),
    .err_resync_start(err_resync_start),
    .err_freeze(err_freeze),
    .err_uncorr(err_uncorr),
    .err_mask_valid(err_mask_valid),
    .err_mask_core(err_mask_core),
    .vsb_commit_hit(u_vsb.u_entries.rdd_vsb_commit_hit),
    .vsb_alloc(u_vsb.rdd_vsb_alloc_r2),
    .vsb_alloc_idx(u_vsb.rdd_vsb_idx_r2),
    .vsb_tags(u_vsb.u_entries.rdd_vsb_tag_q),
    .vsb_rel_idx(u_vsb.rdd_vsb_rel_q[RDD_VSB_IDX_W-1:0]),
    .vsb_issue(u_vsb.u_rel.rdd_vsb_issue),
    .vsb_read_valid(u_vsb.u_rel.rdd_vsb_read_valid_q),
    .vsb_out_rd(u_vsb.u_rel.rdd_vsb_out_rd_q),
    .vsb_out_wr(u_vsb.u_rel.rdd_vsb_out_wr_q),
    .vsb_rel_valid(vsb_rel_valid),
    .vsb_rel_core(vsb_rel_core),
    .rbk_split_q(rbk_split_q),
    .rpl_wait_start(u_rpl.rdd_rpl_wait_start),
    .main_ret_valid(main_ret_valid),
    .main_ret_ready(main_ret_ready),
    .main_ret_store(main_ret_store),
    .main_ret_flags(main_ret_flags),
    .main_st_drained(main_st_drained),
    .chk_st_drained(chk_st_drained),
    .chk_ret_valid(chk_ret_valid),
    .chk_ret_ready(chk_ret_ready),
    .chk_ret_store(chk_ret_store),
    .chk_ret_flags(chk_ret_flags),
    .err_match(u_err.u_class.rdd_err_match),
    .ivl_target_move(u_ivl.u_track.rdd_ivl_target_move),
    .ivl_target_valid(ivl_target_valid),
    .ivl_target_recoverable(ivl_target_recoverable),
    .ivl_target_ckpt(ivl_target_ckpt),
    .ivl_target_tag(ivl_target_tag),
    .ivl_quiet(u_ivl.u_track.track_quiet),
    .ivl_head_recoverable(ivl_head_recoverable),
    .ivl_head_ckpt(u_ivl.u_track.rdd_ivl_pend_ckpt_q[RDD_CKPT_W-1:0]),
    .cps_ckpt_complete(cps_ckpt_complete),
    .cmp_vote_q(cmp_vote_q),
    .cmp_mismatch_q(cmp_mismatch_q),
    .stc_st_active(stc_st_active),
    .rbk_busy(rbk_busy),
    .main_resume(main_resume),
    .fab_arvalid(fab_arvalid),
    .fab_arready(fab_arready),
    .fab_arid(fab_arid),
    .fab_awvalid(fab_awvalid),
    .fab_awready(fab_awready),
    .fab_awid(fab_awid),
    .unit_rst_n({
      u_stc.rdd_stc_rst_n,
      u_err.rdd_err_rst_n,
      u_rbk.rdd_rbk_rst_n,
      u_rpl.rdd_rpl_rst_n,
      u_vsb.rdd_vsb_rst_n,
      u_cps.rdd_cps_rst_n,
      u_rcm.rdd_rcm_rst_n,
      u_ivl.rdd_ivl_rst_n,
      u_sig.rdd_sig_rst_n,
      u_cmp.rdd_cmp_rst_n,
      u_stg.rdd_stg_rst_n
    }),
    .lookup_line(stg_lookup_line),
    .lookup_hit(u_stg.main_lookup_hit),
    .chk_lookup_line(stg_chk_lookup_line),
    .chk_lookup_hit(u_stg.chk_lookup_hit),
    .vsb_split(u_vsb.rdd_vsb_split),
    .vsb_valid(u_vsb.u_entries.rdd_vsb_valid_q),
    .vsb_gran(u_vsb.u_entries.rdd_vsb_gran_q),
    .vsb_store_r1(u_vsb.rdd_vsb_store_r1),
    .vsb_addr_r1(u_vsb.rdd_vsb_addr_r1),
    .vsb_store_r2(u_vsb.rdd_vsb_store_r2),
    .vsb_addr_r2(u_vsb.rdd_vsb_addr_r2),
    .vsb_chk_store_r1(u_vsb.rdd_vsb_chk_store_r1),
    .vsb_chk_addr_r1(u_vsb.rdd_vsb_chk_addr_r1),
    .vsb_chk_store_r2(u_vsb.rdd_vsb_chk_store_r2),
    .vsb_chk_addr_r2(u_vsb.rdd_vsb_chk_addr_r2)
);
