// Replayed request that finds its log entry still waiting for the response
module tb_rpl_wait;

  `include "rdd_defs.vh"

  localparam REQ_W = RDD_RPL_REQ_W;
  localparam RESP_W = RDD_RPL_RESP_W;
  localparam TAG_W = RDD_TAG_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic stg_rpl_req_valid = 1'b0;
  logic [REQ_W-1:0] stg_rpl_req = '0;
  logic stg_rpl_issue = 1'b0;
  logic stg_rpl_resp_valid = 1'b0;
  logic [RESP_W-1:0] stg_rpl_resp = '0;
  logic stc_st_end = 1'b0;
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
      .stg_main_rec_r1({2 * RDD_REC_W{1'b0}}),
      .ivl_lane_tag_r2({2 * TAG_W{1'b0}}),
      .ivl_commit_valid(1'b0),
      .ivl_commit_tag({TAG_W{1'b0}}),
      .ivl_target_tag({TAG_W{1'b0}}),
      .stg_rpl_req_valid(stg_rpl_req_valid),
      .stg_rpl_req(stg_rpl_req),
      .stg_rpl_issue(stg_rpl_issue),
      .stg_rpl_resp_valid(stg_rpl_resp_valid),
      .stg_rpl_resp(stg_rpl_resp),
      .rbk_rewind(1'b0),
      .stc_st_end(stc_st_end),
      .rpl_ans_valid(rpl_ans_valid),
      .rpl_ans_match(rpl_ans_match),
      .rpl_ans_resp(rpl_ans_resp),
      .rpl_replay_pending(rpl_replay_pending),
      .rpl_full(rpl_full),
      .rpl_head_excl(rpl_head_excl),
      .rpl_mismatch(rpl_mismatch)
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle++;

  task automatic fail(input string reason);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, reason);
  endtask

  task automatic tick();
    @(negedge clk);
  endtask

  // One request logged and sent, abandoned at a requested self-test before its response, so
  // the replay pointer stands on an entry that is still waiting
  task automatic abandoned_request(input logic [REQ_W-1:0] req);
    rst_n = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    tick();
    stg_rpl_req_valid = 1'b1;
    stg_rpl_req = req;
    tick();
    stg_rpl_req_valid = 1'b0;
    tick();
    stg_rpl_issue = 1'b1;
    tick();
    stg_rpl_issue = 1'b0;
    stc_st_end = 1'b1;
    tick();
    stc_st_end = 1'b0;
    tick();
    if (!rpl_replay_pending) fail("self-test end left no entry to replay");
  endtask

  // The request comes back LEAD cycles after the response (negative: before it). The answer
  // must come in the cycle after the later of the two, with the response that arrived.
  task automatic replay(input int lead);
    logic [REQ_W-1:0] req = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    logic [RESP_W-1:0] resp = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    int req_at;
    int resp_at;
    int answer_at = -1;
    req[REQ_W-1-:2] = RDD_RPL_DEV_READ;
    abandoned_request(req);
    req_at  = lead < 0 ? 0 : lead;
    resp_at = lead < 0 ? -lead : 0;
    for (int step = 0; step < 12; step++) begin
      stg_rpl_req_valid = step == req_at;
      stg_rpl_req = req;
      stg_rpl_resp_valid = step == resp_at;
      stg_rpl_resp = resp;
      tick();
      if (rpl_ans_valid) begin
        if (answer_at >= 0) fail("answered twice");
        answer_at = step;
        if (!rpl_ans_match || rpl_ans_resp !== resp)
          fail($sformatf("request %0d cycles after the response: wrong answer", lead));
      end
      if (rpl_mismatch) fail("replayed request flagged as different");
    end
    stg_rpl_req_valid  = 1'b0;
    stg_rpl_resp_valid = 1'b0;
    if (answer_at != (req_at > resp_at ? req_at : resp_at))
      fail($sformatf(
           "request %0d cycles after the response: answer in step %0d, expected step %0d",
           lead,
           answer_at,
           req_at > resp_at ? req_at : resp_at
           ));
  endtask

  initial begin
    void'($urandom(32'd4711));
    for (int lead = -3; lead <= 2; lead++) begin
      $display("[%0d] request %0d cycles after the response", cycle, lead);
      replay(lead);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
