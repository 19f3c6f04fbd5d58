// Replay log tests: logging, replay, retire and free rules, self-test rewind, full log replay

module tb_rpl;

  `include "rdd_defs.vh"

  localparam N = RDD_RPL_ENTRIES;
  localparam TAG_W = RDD_TAG_W;
  localparam REQ_W = RDD_RPL_REQ_W;
  localparam RESP_W = RDD_RPL_RESP_W;

  typedef struct {
    logic [REQ_W-1:0] req;
    logic [RESP_W-1:0] resp;
    bit complete;
    bit retired;
    logic [TAG_W-1:0] tag;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [2*RDD_REC_W-1:0] stg_main_rec_r1;
  logic [2*TAG_W-1:0] ivl_lane_tag_r2;
  logic ivl_commit_valid;
  logic [TAG_W-1:0] ivl_commit_tag;
  logic [TAG_W-1:0] ivl_target_tag;
  logic stg_rpl_req_valid;
  logic [REQ_W-1:0] stg_rpl_req;
  logic stg_rpl_issue;
  logic stg_rpl_resp_valid;
  logic [RESP_W-1:0] stg_rpl_resp;
  logic rbk_rewind;
  logic stc_st_end;
  wire rpl_ans_valid;
  wire rpl_ans_match;
  wire [RESP_W-1:0] rpl_ans_resp;
  wire rpl_replay_pending;
  wire rpl_full;
  wire rpl_head_excl;
  wire rpl_mismatch;

  rdd_rpl dut (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(stg_main_rec_r1),
      .ivl_lane_tag_r2(ivl_lane_tag_r2),
      .ivl_commit_valid(ivl_commit_valid),
      .ivl_commit_tag(ivl_commit_tag),
      .ivl_target_tag(ivl_target_tag),
      .stg_rpl_req_valid(stg_rpl_req_valid),
      .stg_rpl_req(stg_rpl_req),
      .stg_rpl_issue(stg_rpl_issue),
      .stg_rpl_resp_valid(stg_rpl_resp_valid),
      .stg_rpl_resp(stg_rpl_resp),
      .rbk_rewind(rbk_rewind),
      .stc_st_end(stc_st_end),
      .rpl_ans_valid(rpl_ans_valid),
      .rpl_ans_match(rpl_ans_match),
      .rpl_ans_resp(rpl_ans_resp),
      .rpl_replay_pending(rpl_replay_pending),
      .rpl_full(rpl_full),
      .rpl_head_excl(rpl_head_excl),
      .rpl_mismatch(rpl_mismatch)
  );

  always #1 clk = ~clk;

  // Model
  entry_t log_q[$];
  int ptr;
  int ret;
  bit waiting;
  logic [REQ_W-1:0] last_req;
  logic [TAG_W-1:0] model_target;
  logic [1:0] r2_logged;
  bit exp_ans_valid;
  bit exp_ans_match;
  bit exp_mismatch;
  logic [RESP_W-1:0] exp_ans_resp;
  int errors;
  int cycle;
  int n_answered;
  int n_not_answered;
  int n_waited;
  int n_mismatch;
  int n_freed;
  int n_full;
  int n_kept_unretired;
  int n_excl_head;
  int n_met;
  int n_full_replay;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic bit in_window(logic [TAG_W-1:0] tag, logic [TAG_W-1:0] old_target,
                                   logic [TAG_W-1:0] new_target);
    logic [TAG_W-1:0] off = tag - old_target;
    logic [TAG_W-1:0] win = new_target - old_target;
    return off != 0 && off <= win;
  endfunction

  function automatic bit logged_record(logic [RDD_REC_W-1:0] rec);
    return rec[RDD_REC_VALID_BIT] && !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY] &&
        ((rec[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] && !rec[RDD_REC_STORE_BIT]) ||
         rec[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] || rec[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL]);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > 400000) begin
      $display("TEST FAILED: timeout");
      $fatal(1, "timeout");
    end
    if (rst_n) begin
      // Answer and status registered in the previous cycle
      if (rpl_ans_valid !== exp_ans_valid)
        fail($sformatf("answer valid %0b, model %0b", rpl_ans_valid, exp_ans_valid));
      if (exp_ans_valid) begin
        if (rpl_ans_match !== exp_ans_match)
          fail($sformatf("answer match %0b, model %0b", rpl_ans_match, exp_ans_match));
        if (exp_ans_match && rpl_ans_resp !== exp_ans_resp) fail("answer response differs");
      end
      if (rpl_mismatch !== exp_mismatch)
        fail($sformatf("mismatch %0b, model %0b", rpl_mismatch, exp_mismatch));
      if (rpl_replay_pending !== (ptr != log_q.size()))
        fail($sformatf("pending %0b, model ptr %0d size %0d", rpl_replay_pending, ptr, log_q.size()
             ));
      if (rpl_full !== (log_q.size() == N))
        fail($sformatf("full %0b, model size %0d", rpl_full, log_q.size()));
      if (rpl_head_excl !== (ptr < log_q.size() && log_q[ptr].req[REQ_W-1-:2] == RDD_RPL_EXCL))
        fail("head exclusive flag");
      if (rpl_full) n_full++;
      if (rpl_head_excl) n_excl_head++;

      // Request lookup
      exp_ans_valid = 0;
      exp_ans_match = 0;
      exp_mismatch  = 0;
      exp_ans_resp  = '0;
      if (stg_rpl_req_valid) begin
        last_req = stg_rpl_req;
        exp_ans_valid = ptr != log_q.size();
        if (ptr == log_q.size()) begin
          n_not_answered++;
        end else if (log_q[ptr].req != stg_rpl_req) begin
          exp_mismatch = 1;
          n_mismatch++;
        end else if (log_q[ptr].complete) begin
          exp_ans_match = 1;
          exp_ans_resp  = log_q[ptr].resp;
          ptr++;
          n_answered++;
        end else if (stg_rpl_resp_valid && ptr == log_q.size() - 1) begin
          // The response fills the entry in the request's own cycle
          exp_ans_match = 1;
          exp_ans_resp  = stg_rpl_resp;
          ptr++;
          n_answered++;
          n_met++;
        end else begin
          exp_ans_valid = 0;
          waiting = 1;
          n_waited++;
        end
      end else if (waiting && stg_rpl_resp_valid) begin
        exp_ans_valid = 1;
        exp_ans_match = 1;
        exp_ans_resp = stg_rpl_resp;
        waiting = 0;
        ptr++;
      end

      // Commit frees leading entries retired in the committed intervals
      if (ivl_commit_valid) begin
        foreach (log_q[i])
        if (!log_q[i].retired && in_window(log_q[i].tag, model_target, ivl_commit_tag))
          n_kept_unretired++;
        while (log_q.size() > 0 && log_q[0].retired && in_window(
            log_q[0].tag, model_target, ivl_commit_tag
        )) begin
          void'(log_q.pop_front());
          ptr--;
          ret--;
          n_freed++;
        end
        model_target = ivl_commit_tag;
      end

      // Retirement of the records now in r2
      for (int l = 0; l < 2; l++) begin
        if (r2_logged[l]) begin
          if (ret >= log_q.size()) fail("retirement with no logged entry");
          else begin
            log_q[ret].retired = 1;
            log_q[ret].tag = ivl_lane_tag_r2[l*TAG_W+:TAG_W];
            ret++;
          end
        end
      end
      r2_logged[0] = logged_record(stg_main_rec_r1[0+:RDD_REC_W]);
      r2_logged[1] = logged_record(stg_main_rec_r1[RDD_REC_W+:RDD_REC_W]);

      // Log and fill
      if (stg_rpl_resp_valid) begin
        log_q[$].resp = stg_rpl_resp;
        log_q[$].complete = 1;
      end
      if (stg_rpl_issue) begin
        entry_t e;
        e.req = last_req;
        e.resp = '0;
        e.complete = 0;
        e.retired = 0;
        e.tag = '0;
        if (ptr == log_q.size()) ptr++;
        log_q.push_back(e);
      end

      // Rollback and self-test end
      if (rbk_rewind) begin
        ptr = 0;
        ret = 0;
        waiting = 0;
        foreach (log_q[i]) log_q[i].retired = 0;
      end else if (stc_st_end) begin
        ptr = ret;
        waiting = 0;
      end
    end
  end

  // Stimulus is driven on the falling edge; each task clears only its own pulses
  task automatic tick();
    @(negedge clk);
  endtask

  logic [TAG_W-1:0] open_tag;
  logic [TAG_W-1:0] closed_tag;
  bit closed_valid;

  function automatic logic [REQ_W-1:0] make_req(logic [1:0] kind);
    logic [REQ_W-1:0] r;
    r = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    r[REQ_W-1-:2] = kind;
    return r;
  endfunction

  // Present a request and wait for its answer; returns 0 not answered,
  // 1 answered from the log, 2 mismatch
  task automatic present(logic [REQ_W-1:0] req, output int outcome);
    tick();
    stg_rpl_req_valid = 1'b1;
    stg_rpl_req = req;
    tick();
    stg_rpl_req_valid = 1'b0;
    if (!rpl_ans_valid && !rpl_replay_pending) begin
      outcome = 0;
      return;
    end
    for (int wait_cycles = 0; !rpl_ans_valid; wait_cycles++) begin
      if (wait_cycles == 1000) begin
        fail("replayed request never answered");
        break;
      end
      tick();
    end
    outcome = rpl_ans_match ? 1 : (rpl_mismatch ? 2 : 0);
    if (outcome == 0) fail("log answer that neither matched nor mismatched");
  endtask

  task automatic issue();
    tick();
    stg_rpl_issue = 1'b1;
    tick();
    stg_rpl_issue = 1'b0;
  endtask

  task automatic respond(int latency);
    repeat (latency) tick();
    stg_rpl_resp_valid = 1'b1;
    stg_rpl_resp = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    tick();
    stg_rpl_resp_valid = 1'b0;
  endtask

  task automatic retire_record(logic [1:0] kind, bit lane1);
    logic [RDD_REC_W-1:0] rec = '0;
    rec[RDD_REC_VALID_BIT] = 1'b1;
    case (kind)
      RDD_RPL_DEV_READ: rec[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = 1'b1;
      RDD_RPL_ATOMIC: begin
        rec[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] = 1'b1;
        rec[RDD_REC_STORE_BIT] = 1'b1;
      end
      default: begin
        rec[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL] = 1'b1;
        rec[RDD_REC_STORE_BIT] = 1'b1;
      end
    endcase
    tick();
    if (lane1) stg_main_rec_r1 = {rec, {RDD_REC_W{1'b0}}};
    else stg_main_rec_r1 = {{RDD_REC_W{1'b0}}, rec};
    tick();
    stg_main_rec_r1 = '0;
    ivl_lane_tag_r2 = {open_tag, open_tag};
    tick();
  endtask

  // Records that must not retire a log entry: a boundary record and a device store
  task automatic other_records();
    logic [RDD_REC_W-1:0] rec0 = '0;
    logic [RDD_REC_W-1:0] rec1 = '0;
    rec0[RDD_REC_VALID_BIT] = 1'b1;
    rec0[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY] = 1'b1;
    rec0[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = 1'b1;
    rec1[RDD_REC_VALID_BIT] = 1'b1;
    rec1[RDD_REC_STORE_BIT] = 1'b1;
    rec1[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = 1'b1;
    tick();
    stg_main_rec_r1 = {rec1, rec0};
    tick();
    stg_main_rec_r1 = '0;
    tick();
  endtask

  task automatic close_interval();
    closed_tag = open_tag;
    closed_valid = 1;
    open_tag = open_tag + 1'b1;
  endtask

  task automatic commit_closed();
    if (!closed_valid) return;
    tick();
    ivl_commit_valid = 1'b1;
    ivl_commit_tag = closed_tag;
    ivl_target_tag = closed_tag;
    closed_valid = 0;
    tick();
    ivl_commit_valid = 1'b0;
  endtask

  task automatic st_end();
    tick();
    stc_st_end = 1'b1;
    tick();
    stc_st_end = 1'b0;
  endtask

  // One special access as the fabric port would run it
  task automatic access (logic [REQ_W-1:0] req, bit do_retire);
    int outcome;
    present(req, outcome);
    if (outcome == 0) begin
      repeat ($urandom_range(2)) tick();
      issue();
      respond($urandom_range(6));
    end
    if (do_retire) begin
      repeat ($urandom_range(3)) tick();
      retire_record(req[REQ_W-1-:2], 1'($urandom_range(1)));
    end
  endtask

  task automatic rewind();
    tick();
    rbk_rewind = 1'b1;
    tick();
    rbk_rewind = 1'b0;
    open_tag = model_target + 1'b1;
    closed_valid = 0;
  endtask

  task automatic do_reset();
    tick();
    rst_n = 1'b0;
    log_q.delete();
    ptr = 0;
    ret = 0;
    waiting = 0;
    model_target = '0;
    r2_logged = '0;
    exp_ans_valid = 0;
    exp_mismatch = 0;
    open_tag = 1;
    closed_valid = 0;
    ivl_target_tag = '0;
    repeat (3) tick();
    rst_n = 1'b1;
  endtask

  initial begin
    int dummy;
    int seed;
    int outcome;
    logic [REQ_W-1:0] reqs[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    dummy = $urandom(seed);
    errors = 0;
    cycle = 0;
    stg_main_rec_r1 = '0;
    ivl_lane_tag_r2 = '0;
    ivl_commit_valid = 1'b0;
    ivl_commit_tag = '0;
    ivl_target_tag = '0;
    stg_rpl_req_valid = 1'b0;
    stg_rpl_req = '0;
    stg_rpl_issue = 1'b0;
    stg_rpl_resp_valid = 1'b0;
    stg_rpl_resp = '0;
    rbk_rewind = 1'b0;
    stc_st_end = 1'b0;
    do_reset();

    // Request in the first cycle after reset: not answered
    stg_rpl_req_valid = 1'b1;
    stg_rpl_req = make_req(RDD_RPL_DEV_READ);
    tick();
    stg_rpl_req_valid = 1'b0;
    if (rpl_ans_valid || rpl_mismatch || rpl_replay_pending)
      fail("first request after reset answered by the empty log");
    issue();
    respond(2);
    retire_record(RDD_RPL_DEV_READ, 0);
    close_interval();
    commit_closed();
    repeat (2) tick();
    if (n_freed != 1) fail("first entry not freed by its commit");

    $display("%0d directed: replay", cycle);
    // Log, roll back, replay with a match, then a mismatch
    reqs.delete();
    for (int k = 0; k < 3; k++) begin
      reqs.push_back(make_req(2'(k + 1)));
      access (reqs[k], 1);
    end
    rewind();
    present(reqs[0], outcome);
    if (outcome != 1) fail("replayed request not answered from the log");
    retire_record(reqs[0][REQ_W-1-:2], 0);
    present(make_req(RDD_RPL_ATOMIC), outcome);
    if (outcome != 2) fail("differing request not flagged");
    for (int k = 1; k < 3; k++) begin
      present(reqs[k], outcome);
      if (outcome != 1) fail("replayed request not answered from the log");
      retire_record(reqs[k][REQ_W-1-:2], 1);
    end
    close_interval();
    commit_closed();
    repeat (2) tick();
    if (log_q.size() != 0) fail("replayed entries not freed");

    $display("%0d directed: boundary", cycle);
    // Boundary record retired again after a rollback: the target moves on
    // without the logged instruction retiring, and the entry must stay
    reqs.delete();
    reqs.push_back(make_req(RDD_RPL_DEV_READ));
    access (reqs[0], 1);
    rewind();
    other_records();
    close_interval();
    commit_closed();
    repeat (2) tick();
    if (log_q.size() != 1 || !rpl_replay_pending)
      fail("entry freed although not retired since the rewind");
    present(reqs[0], outcome);
    if (outcome != 1) fail("kept entry not answered after the target moved");
    retire_record(reqs[0][REQ_W-1-:2], 0);
    close_interval();
    commit_closed();
    repeat (2) tick();
    if (log_q.size() != 0) fail("entry not freed after retiring again");

    $display("%0d directed: self-test", cycle);
    // Self-test end with a request abandoned before its response
    reqs.delete();
    reqs.push_back(make_req(RDD_RPL_ATOMIC));
    present(reqs[0], outcome);
    issue();
    st_end();
    respond(1);
    if (!rpl_replay_pending) fail("self-test end did not move the pointer back");
    present(reqs[0], outcome);
    if (outcome != 1) fail("request after self-test not answered from the log");
    retire_record(RDD_RPL_ATOMIC, 0);
    // The same again, with the response still on its way when the request
    // comes back
    reqs.push_back(make_req(RDD_RPL_EXCL));
    present(reqs[1], outcome);
    issue();
    st_end();
    fork
      present(reqs[1], outcome);
      respond(4);
    join
    if (outcome != 1) fail("waiting request not answered when its response arrived");
    retire_record(RDD_RPL_EXCL, 1);
    // And with the request in the cycle its response arrives
    reqs.push_back(make_req(RDD_RPL_DEV_READ));
    present(reqs[2], outcome);
    issue();
    st_end();
    tick();
    stg_rpl_req_valid = 1'b1;
    stg_rpl_req = reqs[2];
    stg_rpl_resp_valid = 1'b1;
    stg_rpl_resp = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    tick();
    stg_rpl_req_valid  = 1'b0;
    stg_rpl_resp_valid = 1'b0;
    if (!rpl_ans_valid || !rpl_ans_match)
      fail("request in the cycle of its response not answered in the next cycle");
    retire_record(RDD_RPL_DEV_READ, 0);
    close_interval();
    commit_closed();
    repeat (2) tick();

    $display("%0d directed: full", cycle);
    // Full, with an exclusive store at the head after a rewind
    for (int k = 0; k < N; k++) begin
      access (make_req(k == 0 ? RDD_RPL_EXCL : RDD_RPL_DEV_READ), 1);
    end
    tick();
    if (!rpl_full) fail("log not full");
    rewind();
    tick();
    if (!rpl_head_excl) fail("exclusive store at the pointer not flagged");
    // Every replayed request is answered while the log stays full
    for (int k = 0; k < N; k++) begin
      if (!rpl_full) fail("log not full while it is replayed");
      present(log_q[k].req, outcome);
      if (outcome != 1) fail("replayed request not answered from the full log");
      else n_full_replay++;
      retire_record(log_q[k].req[REQ_W-1-:2], 1'(k % 2));
    end
    if (rpl_replay_pending) fail("replay pointer short of the tail after the whole log");
    close_interval();
    commit_closed();
    tick();
    if (rpl_full || log_q.size() != 0) fail("replayed full log not freed by its commit");
    do_reset();
    tick();
    tick();
    if (rpl_full || rpl_replay_pending) fail("state left after reset");

    $display("%0d directed: full log freed at once", cycle);
    // One commit frees a whole lap, starting away from index 0
    for (int k = 0; k < 3; k++) access (make_req(RDD_RPL_ATOMIC), 1);
    close_interval();
    commit_closed();
    for (int k = 0; k < N; k++) access (make_req(RDD_RPL_DEV_READ), 1);
    tick();
    if (!rpl_full) fail("log not full");
    begin
      automatic int freed_before = n_freed;
      close_interval();
      commit_closed();
      tick();
      if (n_freed - freed_before != N || rpl_full || rpl_replay_pending)
        fail("full log not emptied by its commit");
    end
    access (make_req(RDD_RPL_EXCL), 1);
    if (log_q.size() != 1) fail("entry after a freed lap not logged");

    $display("%0d random", cycle);
    // Random traffic with rollbacks, self-test ends and commits
    for (int op = 0; op < 3000; op++) begin
      automatic int pick = $urandom_range(99);
      if (pick < 45) begin
        if (ptr < log_q.size()) access (log_q[ptr].req, $urandom_range(3) != 0);
        else if (!rpl_full) access (make_req(2'($urandom_range(3, 1))), $urandom_range(7) != 0);
      end else if (pick < 65) begin
        close_interval();
      end else if (pick < 85) begin
        commit_closed();
      end else if (pick < 90) begin
        rewind();
      end else if (pick < 93) begin
        st_end();
      end else if (pick < 94) begin
        do_reset();
      end else begin
        repeat ($urandom_range(3)) tick();
      end
    end
    repeat (4) tick();

    $display("cycles %0d", cycle);
    $display("answered %0d not answered %0d waited %0d mismatches %0d freed %0d", n_answered,
             n_not_answered, n_waited, n_mismatch, n_freed);
    $display("full cycles %0d, kept unretired at a commit %0d, exclusive at pointer %0d", n_full,
             n_kept_unretired, n_excl_head);
    $display("answered in the response cycle %0d, answered from a full log %0d", n_met,
             n_full_replay);
    if (n_answered == 0 || n_not_answered == 0 || n_waited == 0 || n_mismatch == 0 ||
        n_freed == 0 || n_full == 0 || n_kept_unretired == 0 || n_excl_head == 0 || n_met == 0 ||
        n_full_replay != N)
      fail("a scenario was not reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
