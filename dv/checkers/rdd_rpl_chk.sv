// Assertions on the replay log
module rdd_rpl_chk (
    clk,
    rst_n,
    stg_rpl_req_valid,
    stg_rpl_issue,
    stg_rpl_resp_valid,
    rbk_rewind,
    stc_st_end,
    rpl_ans_valid,
    rpl_ans_match,
    rpl_mismatch,
    rpl_full,
    head_q,
    ret_q,
    ptr_q,
    tail_q,
    wait_q,
    complete_q,
    retired_q,
    ans_log,
    commit_valid,
    commit_tag,
    target_tag_q,
    tag_q,
    head_next
);

  `include "rdd_defs.vh"

  localparam N = RDD_RPL_ENTRIES;
  localparam IDX_W = RDD_RPL_IDX_W;
  localparam PTR_W = RDD_RPL_IDX_W + 1;

  input logic clk;
  input logic rst_n;
  input logic stg_rpl_req_valid;
  input logic stg_rpl_issue;
  input logic stg_rpl_resp_valid;
  input logic rbk_rewind;
  input logic stc_st_end;
  input logic rpl_ans_valid;
  input logic rpl_ans_match;
  input logic rpl_mismatch;
  input logic rpl_full;
  input logic [PTR_W-1:0] head_q;
  input logic [PTR_W-1:0] ret_q;
  input logic [PTR_W-1:0] ptr_q;
  input logic [PTR_W-1:0] tail_q;
  input logic wait_q;
  input logic [N-1:0] complete_q;
  input logic [N-1:0] retired_q;
  input logic ans_log;
  input logic commit_valid;
  input logic [RDD_TAG_W-1:0] commit_tag;
  input logic [RDD_TAG_W-1:0] target_tag_q;
  input logic [RDD_TAG_W-1:0] tag_q[N];
  input logic [PTR_W-1:0] head_next;

  logic [PTR_W-1:0] count;
  logic [PTR_W-1:0] free_count;
  logic [PTR_W-1:0] leading_done;
  logic freed_retired;
  logic retired_prefix;
  logic [IDX_W-1:0] newest;

  assign count = tail_q - head_q;
  assign free_count = head_next - head_q;
  assign newest = tail_q[IDX_W-1:0] - 1'b1;

  // Leading entries a commit frees, counted one by one from the head
  always_comb begin
    automatic logic run = commit_valid;
    automatic logic [RDD_TAG_W-1:0] window = commit_tag - target_tag_q;
    leading_done = '0;
    for (int j = 0; j < N; j++) begin
      automatic logic [IDX_W-1:0] idx = IDX_W'(head_q[IDX_W-1:0] + IDX_W'(j));
      automatic logic [RDD_TAG_W-1:0] offset = tag_q[idx] - target_tag_q;
      run = run && PTR_W'(j) < count && retired_q[idx] && offset != '0 && offset <= window;
      if (run) leading_done++;
    end
  end

  always_comb begin
    freed_retired  = 1'b1;
    retired_prefix = 1'b1;
    for (int j = 0; j < N; j++) begin
      automatic logic [IDX_W-1:0] idx = IDX_W'(head_q[IDX_W-1:0] + IDX_W'(j));
      if (PTR_W'(j) < free_count && !retired_q[idx]) freed_retired = 1'b0;
      if (PTR_W'(j) < count && retired_q[idx] != (PTR_W'(j) < PTR_W'(ret_q - head_q)))
        retired_prefix = 1'b0;
    end
  end

  // Pointer order
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= PTR_W'(N))
  else $error("rpl: more than %0d entries", N);

  a_ptr_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(ret_q - head_q) <= PTR_W'(ptr_q - head_q) && PTR_W'(ptr_q - head_q) <= count)
  else $error("rpl: pointers out of order");

  a_retired_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) retired_prefix)
  else $error("rpl: retired flags disagree with the retire pointer");

  // Freeing
  a_free_leading :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == leading_done)
  else $error("rpl: commit freed %0d entries, %0d lead the log", free_count, leading_done);

  a_free_retired :
  assert property (@(posedge clk) disable iff (!rst_n) freed_retired)
  else $error("rpl: entry freed before its instruction retired");

  a_free_replayed :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= PTR_W'(ptr_q - head_q))
  else $error("rpl: entry freed before it was replayed");

  // Answers come only from complete entries
  a_answer_complete :
  assert property (@(posedge clk) disable iff (!rst_n) ans_log |-> complete_q[ptr_q[IDX_W-1:0]])
  else $error("rpl: answer from an incomplete entry");

  a_wait_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_q |-> ptr_q != tail_q && ptr_q[IDX_W-1:0] == newest && !complete_q[newest])
  else $error("rpl: waiting on an entry other than the newest incomplete one");

  a_answer_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_rpl_resp_valid && !rbk_rewind && !stc_st_end &&
      (wait_q || (stg_rpl_req_valid && ptr_q != tail_q)) |=> rpl_ans_valid)
  else $error("rpl: request waiting on an entry not answered after its response");

  a_answer_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_ans_valid |-> !(rpl_ans_match && rpl_mismatch))
  else $error("rpl: answer both matched and mismatched");

  a_no_answer_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_rpl_req_valid && ptr_q == tail_q |=> !rpl_ans_valid)
  else $error("rpl: answer for a request that found the pointer at the tail");

  a_mismatch_answer :
  assert property (@(posedge clk) disable iff (!rst_n) rpl_mismatch |-> rpl_ans_valid)
  else $error("rpl: mismatch without an answer");

  // Requests and responses follow the protocol
  a_req_once :
  assert property (@(posedge clk) disable iff (!rst_n) stg_rpl_req_valid |-> !wait_q)
  else $error("rpl: request while another waits for its response");

  a_req_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_rpl_req_valid |-> !rbk_rewind && !stc_st_end)
  else $error("rpl: request in the cycle of a rewind");

  a_issue_space :
  assert property (@(posedge clk) disable iff (!rst_n) stg_rpl_issue |-> !rpl_full && !stg_rpl_resp_valid)
  else $error("rpl: request logged while full or with a response");

  a_resp_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_rpl_resp_valid |-> count != '0 && !complete_q[newest])
  else $error("rpl: response with no entry waiting for it");

endmodule

bind rdd_rpl rdd_rpl_chk u_rdd_rpl_chk (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_rpl_rst_n),
    .stg_rpl_req_valid(stg_rpl_req_valid),
    .stg_rpl_issue(stg_rpl_issue),
    .stg_rpl_resp_valid(stg_rpl_resp_valid),
    .rbk_rewind(rbk_rewind),
    .stc_st_end(stc_st_end),
    .rpl_ans_valid(rpl_ans_valid),
    .rpl_ans_match(rpl_ans_match),
    .rpl_mismatch(rpl_mismatch),
    .rpl_full(rpl_full),
    .head_q(rdd_rpl_head_q),
    .ret_q(rdd_rpl_ret_q),
    .ptr_q(rdd_rpl_ptr_q),
    .tail_q(rdd_rpl_tail_q),
    .wait_q(rdd_rpl_wait_q),
    .complete_q(rdd_rpl_complete_q),
    .retired_q(rdd_rpl_retired_q),
    .ans_log(rdd_rpl_ans_log),
    .commit_valid(ivl_commit_valid),
    .commit_tag(ivl_commit_tag),
    .target_tag_q(rdd_rpl_target_tag_q),
    .tag_q(rdd_rpl_tag_q),
    .head_next(rdd_rpl_head_next)
);
