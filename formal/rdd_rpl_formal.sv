// Proof harness for rdd_rpl on the reduced build
module rdd_rpl_formal (
    input wire clk,
    input wire start_pick,
    input wire send_pick,
    input wire resp_pick,
    input wire [3:0] resp_data_pick,
    input wire retire_pick,
    input wire close_pick,
    input wire commit_pick,
    input wire commit_two_pick,
    input wire halt_pick,
    input wire test_pick,
    input wire resume_pick,
    input wire [3:0] watch_pick
);

  `include "rdd_defs.vh"

  localparam SEQ_W = 4;
  localparam SEQ_LSB = 0;
  localparam DATA_LSB = 8;
  localparam RETIRE_GAP = 3;

  // Special request states of the stg model
  localparam [2:0] SP_IDLE = 3'd0;
  localparam [2:0] SP_ASK = 3'd1;
  localparam [2:0] SP_ANS = 3'd2;
  localparam [2:0] SP_SEND = 3'd3;
  localparam [2:0] SP_WAIT = 3'd4;

  localparam [1:0] PHASE_RUN = 2'd0;
  localparam [1:0] PHASE_ROLLBACK = 2'd1;
  localparam [1:0] PHASE_TEST = 2'd2;

  // Reset in the first cycle only
  reg  reset_done = 1'b0;
  wire rst_n = reset_done;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  // Watched request, fixed from reset on
  reg [SEQ_W-1:0] watch_seq;

  always @(posedge clk) begin
    if (!reset_done) begin
      watch_seq <= watch_pick;
    end
  end

  reg [2*RDD_REC_W-1:0] rec_r1;
  reg [2*RDD_TAG_W-1:0] lane_tag_r2;
  reg commit_valid;
  reg [RDD_TAG_W-1:0] commit_tag;
  reg [RDD_TAG_W-1:0] target_tag;
  reg req_valid;
  reg [RDD_RPL_REQ_W-1:0] req_word;
  reg issue;
  reg resp_valid;
  reg [RDD_RPL_RESP_W-1:0] resp_word;
  reg rewind;
  reg st_end;

  wire rpl_ans_valid;
  wire rpl_ans_match;
  wire [RDD_RPL_RESP_W-1:0] rpl_ans_resp;
  wire rpl_replay_pending;
  wire rpl_full;
  wire rpl_head_excl;
  wire rpl_mismatch;

  rdd_rpl u_rpl (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(rec_r1),
      .ivl_lane_tag_r2(lane_tag_r2),
      .ivl_commit_valid(commit_valid),
      .ivl_commit_tag(commit_tag),
      .ivl_target_tag(target_tag),
      .stg_rpl_req_valid(req_valid),
      .stg_rpl_req(req_word),
      .stg_rpl_issue(issue),
      .stg_rpl_resp_valid(resp_valid),
      .stg_rpl_resp(resp_word),
      .rbk_rewind(rewind),
      .stc_st_end(st_end),
      .rpl_ans_valid(rpl_ans_valid),
      .rpl_ans_match(rpl_ans_match),
      .rpl_ans_resp(rpl_ans_resp),
      .rpl_replay_pending(rpl_replay_pending),
      .rpl_full(rpl_full),
      .rpl_head_excl(rpl_head_excl),
      .rpl_mismatch(rpl_mismatch)
  );

  // Core and ivl model. Every special instruction has the next sequence
  // number, carried in its request and in the response the fabric gives it.
  // A special starts only with the target at the boundary just before it,
  // and a rollback resumes at the target, so after one the core re-executes
  // from the oldest special that is not yet committed.

  reg [1:0] phase_q;
  reg [SEQ_W-1:0] pc_q;
  reg [SEQ_W-1:0] committed_q;
  reg [SEQ_W-1:0] issued_q;
  reg have_q;
  reg open_empty_q;
  reg [RDD_TAG_W-1:0] open_tag_q;
  reg [RDD_TAG_W-1:0] ret_tag_q;
  reg [RDD_TAG_W-1:0] tag_r1;
  reg [2:0] ret_age_q;
  reg [2:0] sp_state_q;
  reg [SEQ_W-1:0] sp_seq_q;
  reg sp_cancel_q;
  reg watch_seen_q;
  reg [3:0] watch_data_q;

  wire running = (phase_q == PHASE_RUN);
  wire flush = !running;
  wire sp_quiet = (sp_state_q == SP_IDLE) || (sp_state_q == SP_WAIT);
  wire settled = (ret_age_q >= RETIRE_GAP[2:0]);
  wire [RDD_TAG_W-1:0] pending = open_tag_q - target_tag - 1'b1;
  wire special_ok = open_empty_q && (pending == {RDD_TAG_W{1'b0}}) && (committed_q == pc_q);

  wire do_start = running && start_pick && (sp_state_q == SP_IDLE) && !have_q && special_ok &&
      settled;
  wire got_answer = (sp_state_q == SP_ANS) && !sp_cancel_q && !flush && rpl_ans_valid &&
      rpl_ans_match;
  // The log is asked whatever its fill, and only a request it did not answer
  // waits for room
  wire do_send = (sp_state_q == SP_SEND) && !flush && !rpl_full && send_pick;
  wire do_resp = (sp_state_q == SP_WAIT) && resp_pick;
  wire got_resp = do_resp && !sp_cancel_q && !flush;
  wire do_retire = running && have_q && retire_pick;
  // A boundary record retired again after a rollback closes an empty interval
  wire do_close = running && close_pick && !do_retire && (pending != 4'd2);
  wire do_halt = running && (halt_pick || test_pick) && !do_retire && !do_close;
  wire do_resume = !running && resume_pick && sp_quiet && settled;
  wire do_rewind = do_resume && (phase_q == PHASE_ROLLBACK);
  wire do_st_end = do_resume && (phase_q == PHASE_TEST);

  // Commits take one or two closed intervals. The retired special counts as
  // committed once its interval is.
  wire [RDD_TAG_W-1:0] commit_cnt = (commit_two_pick && pending == 4'd2) ? 4'd2 : 4'd1;
  wire [RDD_TAG_W-1:0] commit_tag_next = target_tag + commit_cnt;
  wire do_commit = running && commit_pick && (pending != 4'd0) && settled;
  wire commits_special = (pc_q != committed_q) && ((ret_tag_q - target_tag) <= commit_cnt);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_RUN;
      pc_q <= {SEQ_W{1'b0}};
      committed_q <= {SEQ_W{1'b0}};
      issued_q <= {SEQ_W{1'b0}};
      have_q <= 1'b0;
      open_empty_q <= 1'b1;
      open_tag_q <= {{(RDD_TAG_W - 1) {1'b0}}, 1'b1};
      ret_tag_q <= {RDD_TAG_W{1'b0}};
      ret_age_q <= RETIRE_GAP[2:0];
      sp_state_q <= SP_IDLE;
      sp_seq_q <= {SEQ_W{1'b0}};
      sp_cancel_q <= 1'b0;
      rec_r1 <= {(2 * RDD_REC_W) {1'b0}};
      tag_r1 <= {RDD_TAG_W{1'b0}};
      lane_tag_r2 <= {(2 * RDD_TAG_W) {1'b0}};
      commit_valid <= 1'b0;
      commit_tag <= {RDD_TAG_W{1'b0}};
      target_tag <= {RDD_TAG_W{1'b0}};
      req_valid <= 1'b0;
      req_word <= {RDD_RPL_REQ_W{1'b0}};
      issue <= 1'b0;
      resp_valid <= 1'b0;
      resp_word <= {RDD_RPL_RESP_W{1'b0}};
      rewind <= 1'b0;
      st_end <= 1'b0;
      watch_seen_q <= 1'b0;
      watch_data_q <= 4'd0;
    end else begin
      req_valid <= 1'b0;
      issue <= 1'b0;
      resp_valid <= 1'b0;

      // stg special request sequence
      case (sp_state_q)
        SP_IDLE: begin
          if (do_start) begin
            sp_state_q <= SP_ASK;
            sp_seq_q <= pc_q;
            sp_cancel_q <= 1'b0;
            req_valid <= 1'b1;
            req_word <= {RDD_RPL_DEV_READ, {(RDD_RPL_REQ_W - 2 - SEQ_W) {1'b0}}, pc_q};
          end
        end
        SP_ASK: begin
          sp_state_q <= SP_ANS;
          if (flush) begin
            sp_cancel_q <= 1'b1;
          end
        end
        SP_ANS: begin
          if (sp_cancel_q || flush || rpl_ans_valid) begin
            sp_state_q <= SP_IDLE;
          end else begin
            sp_state_q <= SP_SEND;
          end
        end
        SP_SEND: begin
          if (flush) begin
            sp_state_q <= SP_IDLE;
          end else if (do_send) begin
            sp_state_q <= SP_WAIT;
            issue <= 1'b1;
          end
        end
        default: begin
          if (flush) begin
            sp_cancel_q <= 1'b1;
          end
          if (do_resp) begin
            sp_state_q <= SP_IDLE;
            resp_valid <= 1'b1;
            resp_word <= {
              {(RDD_RPL_RESP_W - DATA_LSB - 4) {1'b0}},
              resp_data_pick,
              {(DATA_LSB - SEQ_W) {1'b0}},
              sp_seq_q
            };
            if (sp_seq_q == watch_seq) begin
              watch_seen_q <= 1'b1;
              watch_data_q <= resp_data_pick;
            end
          end
        end
      endcase
      if (do_send) begin
        issued_q <= issued_q + 1'b1;
      end

      // Core: the response arrives, then the instruction retires
      if (do_halt) begin
        have_q <= 1'b0;
      end else if (got_answer || got_resp) begin
        have_q <= 1'b1;
      end else if (do_retire) begin
        have_q <= 1'b0;
      end

      rec_r1 <= {(2 * RDD_REC_W) {1'b0}};
      rec_r1[RDD_REC_VALID_BIT] <= do_retire;
      rec_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] <= 1'b1;
      tag_r1 <= open_tag_q;
      lane_tag_r2 <= {{RDD_TAG_W{1'b0}}, tag_r1};
      if (do_retire) begin
        pc_q <= pc_q + 1'b1;
        ret_tag_q <= open_tag_q;
        ret_age_q <= 3'd0;
        open_empty_q <= 1'b0;
      end else if (!settled) begin
        ret_age_q <= ret_age_q + 3'd1;
      end

      // Boundary closes and commits
      if (do_close) begin
        open_tag_q   <= open_tag_q + 1'b1;
        open_empty_q <= 1'b1;
      end
      commit_valid <= do_commit;
      commit_tag   <= commit_tag_next;
      if (do_commit) begin
        target_tag <= commit_tag_next;
        if (commits_special) begin
          committed_q <= pc_q;
        end
      end

      // Halt, then a rollback to the target or the end of a self-test
      rewind <= do_rewind;
      st_end <= do_st_end;
      if (do_halt) begin
        phase_q <= halt_pick ? PHASE_ROLLBACK : PHASE_TEST;
      end
      if (do_resume) begin
        phase_q <= PHASE_RUN;
      end
      if (do_rewind) begin
        pc_q <= committed_q;
        open_tag_q <= target_tag + 1'b1;
        open_empty_q <= 1'b1;
      end
    end
  end

  // Induction invariants. Every special goes out only once all older ones are
  // committed, and its commit frees it, so the log never holds more than the
  // newest special.

  localparam PTR_W = RDD_RPL_IDX_W + 1;

  reg [SEQ_W-1:0] committed_log_q;

  // The log frees a committed special one cycle after the commit is decided
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_log_q <= {SEQ_W{1'b0}};
    end else begin
      committed_log_q <= committed_q;
    end
  end

  wire [SEQ_W-1:0] issued_log = issued_q - {{(SEQ_W - 1) {1'b0}}, issue};
  wire [PTR_W-1:0] log_count = u_rpl.rdd_rpl_tail_q - u_rpl.rdd_rpl_head_q;
  wire [PTR_W-1:0] ptr_offset = u_rpl.rdd_rpl_ptr_q - u_rpl.rdd_rpl_head_q;
  wire [PTR_W-1:0] ret_offset = u_rpl.rdd_rpl_ret_q - u_rpl.rdd_rpl_head_q;
  wire [RDD_RPL_IDX_W-1:0] head_idx = u_rpl.rdd_rpl_head_q[RDD_RPL_IDX_W-1:0];
  wire [SEQ_W-1:0] ptr_seq = committed_log_q + {{(SEQ_W - PTR_W) {1'b0}}, ptr_offset};
  wire [SEQ_W-1:0] pc_ahead = pc_q - committed_q;
  wire [SEQ_W-1:0] pc_log_ahead = pc_q - committed_log_q;
  wire [RDD_RPL_REQ_W-1:0] head_req = u_rpl.rdd_rpl_req_q[head_idx];
  wire [RDD_RPL_RESP_W-1:0] head_resp = u_rpl.rdd_rpl_resp_q[head_idx];
  wire head_complete = u_rpl.rdd_rpl_complete_q[head_idx];
  wire head_retired = u_rpl.rdd_rpl_retired_q[head_idx];
  wire in_flight = (sp_state_q == SP_WAIT && !issue) || resp_valid;

  always @(*) begin
    if (reset_done) begin
      // Harness bookkeeping
      assert (phase_q != 2'd3);
      assert (sp_state_q <= SP_WAIT);
      assert (pc_ahead <= 4'd1);
      assert ((issued_q - committed_q) <= 4'd1);
      assert ((issued_q - pc_q) <= 4'd1);
      assert (pending <= 4'd2);
      assert (req_valid == (sp_state_q == SP_ASK));
      if (issue) assert (sp_state_q == SP_WAIT);
      if (resp_valid) assert (sp_state_q == SP_IDLE);
      if (sp_state_q != SP_IDLE) begin
        assert (sp_seq_q == committed_q && pc_q == committed_q && !have_q);
      end
      if (sp_state_q == SP_SEND) assert (issued_q == sp_seq_q && !sp_cancel_q);
      if (sp_state_q == SP_WAIT) assert (issued_q == sp_seq_q + 1'b1);
      if (sp_state_q == SP_ASK || sp_state_q == SP_ANS) assert (!sp_cancel_q || flush);
      if (have_q) assert (running && issued_q == pc_q + 1'b1);
      if (pc_ahead != 4'd0) begin
        assert ((ret_tag_q - target_tag) != 4'd0);
        assert ((ret_tag_q - target_tag) <= (open_tag_q - target_tag));
        if (open_empty_q) assert (ret_tag_q != open_tag_q);
      end

      assert (rec_r1[RDD_REC_W+:RDD_REC_W] == {RDD_REC_W{1'b0}});
      if (rec_r1[RDD_REC_VALID_BIT]) assert (ret_age_q == 3'd0);
      assert (!u_rpl.rdd_rpl_logged_r2[1]);
      if (u_rpl.rdd_rpl_logged_r2[0]) assert (ret_age_q == 3'd1);

      // Log contents
      assert (!u_rpl.rdd_rpl_wait_q);
      assert ({{(SEQ_W - PTR_W) {1'b0}}, log_count} == issued_log - committed_log_q);
      assert (ret_offset <= ptr_offset);
      assert (ptr_offset <= log_count);
      if (sp_state_q == SP_SEND || (sp_state_q == SP_WAIT && issue)) begin
        assert (u_rpl.rdd_rpl_last_req_q ==
                {RDD_RPL_DEV_READ, {(RDD_RPL_REQ_W - 2 - SEQ_W) {1'b0}}, sp_seq_q});
      end
      if (log_count != 0) begin
        assert (head_req == {RDD_RPL_DEV_READ, {(RDD_RPL_REQ_W - 2 - SEQ_W) {1'b0}}, committed_log_q});
        assert (head_complete == !in_flight);
        if (head_complete) begin
          assert (head_resp[SEQ_LSB+:SEQ_W] == committed_log_q);
          assert (head_resp[RDD_RPL_RESP_W-1:DATA_LSB+4] == 0);
          assert (head_resp[DATA_LSB-1:SEQ_W] == 0);
          if (watch_seen_q && committed_log_q == watch_seq) begin
            assert (head_resp[DATA_LSB+:4] == watch_data_q);
          end
        end
        if (pc_log_ahead == 4'd0 && !rewind) assert (!head_retired && ret_offset == 0);
        if (pc_log_ahead != 4'd0 && ret_age_q >= 3'd2) begin
          assert (head_retired && ret_offset == 1);
          assert (u_rpl.rdd_rpl_tag_q[head_idx] == ret_tag_q);
        end
      end

      // Replay pointer against the core
      if (rewind || st_end) begin
        // Pointer moves at the end of this cycle
      end else if (running) begin
        if (sp_state_q == SP_IDLE) assert (ptr_seq == pc_q + {3'd0, have_q});
        if (sp_state_q == SP_ASK) assert (ptr_seq == pc_q);
        if (sp_state_q == SP_ANS) assert (ptr_seq == pc_q + {3'd0, rpl_ans_valid && rpl_ans_match});
        if (sp_state_q == SP_SEND) assert (ptr_offset == log_count);
        if (sp_state_q == SP_WAIT && !sp_cancel_q) assert (ptr_offset == log_count);
        if (sp_state_q == SP_WAIT && sp_cancel_q) assert (ptr_seq == pc_q);
      end else begin
        assert ((ptr_seq - pc_q) <= 4'd1);
      end
    end
  end

  // Properties

  wire [SEQ_W-1:0] ask_seq = req_word[SEQ_LSB+:SEQ_W];
  wire [SEQ_W-1:0] ans_seq = rpl_ans_resp[SEQ_LSB+:SEQ_W];
  wire [3:0] ans_data = rpl_ans_resp[DATA_LSB+:4];
  wire [SEQ_W-1:0] behind = issued_q - sp_seq_q;
  wire logged_before = (behind != {SEQ_W{1'b0}}) && (behind <= 4'd8);

  always @(*) begin
    if (reset_done) begin
      // Nothing reaches the fabric twice
      if (issue) begin
        assert (sp_seq_q + 1'b1 == issued_q);
      end
      if (sp_state_q == SP_ANS && !sp_cancel_q) begin
        assert (!rpl_mismatch);
        if (logged_before) begin
          assert (rpl_ans_valid && rpl_ans_match);
        end
      end

      // A logged result is returned for its own request
      if (rpl_ans_valid && rpl_ans_match) begin
        assert (ans_seq == sp_seq_q);
        if (watch_seen_q && sp_seq_q == watch_seq) begin
          assert (ans_data == watch_data_q);
        end
      end

      // The core never runs ahead of what the fabric has seen
      assert ((issued_q - pc_q) <= 4'd1);
    end
  end

endmodule
