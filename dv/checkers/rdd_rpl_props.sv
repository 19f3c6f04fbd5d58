// Replay properties of rdd_rpl: nothing sent twice, every replay gets its own logged result
module rdd_rpl_props (
    clk,
    rst_n,
    stg_rpl_req_valid,
    stg_rpl_req,
    stg_rpl_issue,
    stg_rpl_resp_valid,
    stg_rpl_resp,
    rpl_ans_valid,
    rpl_ans_match,
    rpl_ans_resp,
    rpl_replay_pending,
    rpl_full,
    ptr_q,
    tail_q,
    complete_q
);

  `include "rdd_defs.vh"

  localparam N = RDD_RPL_ENTRIES;
  localparam IDX_W = RDD_RPL_IDX_W;
  localparam PTR_W = RDD_RPL_IDX_W + 1;

  input logic clk;
  input logic rst_n;
  input logic stg_rpl_req_valid;
  input logic [RDD_RPL_REQ_W-1:0] stg_rpl_req;
  input logic stg_rpl_issue;
  input logic stg_rpl_resp_valid;
  input logic [RDD_RPL_RESP_W-1:0] stg_rpl_resp;
  input logic rpl_ans_valid;
  input logic rpl_ans_match;
  input logic [RDD_RPL_RESP_W-1:0] rpl_ans_resp;
  input logic rpl_replay_pending;
  input logic rpl_full;
  input logic [PTR_W-1:0] ptr_q;
  input logic [PTR_W-1:0] tail_q;
  input logic [N-1:0] complete_q;

  // Shadow of what went to the fabric and what came back, by log position
  logic [RDD_RPL_REQ_W-1:0] sent_req[N];
  logic [RDD_RPL_RESP_W-1:0] sent_resp[N];
  logic [IDX_W-1:0] shadow_tail;
  logic [RDD_RPL_REQ_W-1:0] asked_req;
  logic [IDX_W-1:0] asked_idx;
  logic asked_at_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_tail   <= '0;
      asked_at_tail <= 1'b1;
    end else begin
      if (stg_rpl_req_valid) begin
        asked_req <= stg_rpl_req;
        asked_idx <= ptr_q[IDX_W-1:0];
        asked_at_tail <= !rpl_replay_pending;
      end
      if (stg_rpl_issue && !rpl_full) begin
        sent_req[shadow_tail] <= asked_req;
        shadow_tail <= shadow_tail + 1'b1;
      end
      if (stg_rpl_resp_valid) sent_resp[shadow_tail-1'b1] <= stg_rpl_resp;
    end
  end

  // Nothing reaches the fabric twice
  a_issue_new :
  assert property (@(posedge clk) disable iff (!rst_n) stg_rpl_issue |-> asked_at_tail)
  else $error("rdd_rpl_props: a request that the log holds was sent again");

  a_replay_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_rpl_req_valid && ptr_q != tail_q && complete_q[ptr_q[IDX_W-1:0]] |=> rpl_ans_valid)
  else $error("rdd_rpl_props: a logged request got no answer, so it would go out again");

  // A replay returns the result logged for the same request
  a_answer_own_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_ans_valid && rpl_ans_match |->
      asked_req == sent_req[asked_idx] && rpl_ans_resp == sent_resp[asked_idx])
  else $error("rdd_rpl_props: answer does not carry the result logged for its request");

endmodule

bind rdd_rpl rdd_rpl_props u_rdd_rpl_props (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_rpl_rst_n),
    .stg_rpl_req_valid(stg_rpl_req_valid),
    .stg_rpl_req(stg_rpl_req),
    .stg_rpl_issue(stg_rpl_issue),
    .stg_rpl_resp_valid(stg_rpl_resp_valid),
    .stg_rpl_resp(stg_rpl_resp),
    .rpl_ans_valid(rpl_ans_valid),
    .rpl_ans_match(rpl_ans_match),
    .rpl_ans_resp(rpl_ans_resp),
    .rpl_replay_pending(rpl_replay_pending),
    .rpl_full(rpl_full),
    .ptr_q(rdd_rpl_ptr_q),
    .tail_q(rdd_rpl_tail_q),
    .complete_q(rdd_rpl_complete_q)
);
