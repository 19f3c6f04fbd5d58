// Replay log of device reads, atomics and exclusive stores. Each request sent
// to the fabric is appended at the tail with its response, and the replay
// pointer answers re-executed requests from the log after a rollback. An
// entry is freed from the head once its instruction has retired since the
// last rewind and a commit has passed the interval it retired in.
module rdd_rpl (
    clk,
    rst_n,
    stg_main_rec_r1,
    ivl_lane_tag_r2,
    ivl_commit_valid,
    ivl_commit_tag,
    ivl_target_tag,
    stg_rpl_req_valid,
    stg_rpl_req,
    stg_rpl_issue,
    stg_rpl_resp_valid,
    stg_rpl_resp,
    rbk_rewind,
    stc_st_end,
    rpl_ans_valid,
    rpl_ans_match,
    rpl_ans_resp,
    rpl_replay_pending,
    rpl_full,
    rpl_head_excl,
    rpl_mismatch
);

  `include "rdd_defs.vh"

  localparam N = RDD_RPL_ENTRIES;
  localparam IDX_W = RDD_RPL_IDX_W;
  localparam PTR_W = RDD_RPL_IDX_W + 1;
  localparam KIND_LSB = RDD_RPL_REQ_W - 2;

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input wire [2*RDD_TAG_W-1:0] ivl_lane_tag_r2;
  input wire ivl_commit_valid;
  input wire [RDD_TAG_W-1:0] ivl_commit_tag;
  input wire [RDD_TAG_W-1:0] ivl_target_tag;
  input wire stg_rpl_req_valid;
  input wire [RDD_RPL_REQ_W-1:0] stg_rpl_req;
  input wire stg_rpl_issue;
  input wire stg_rpl_resp_valid;
  input wire [RDD_RPL_RESP_W-1:0] stg_rpl_resp;
  input wire rbk_rewind;
  input wire stc_st_end;
  output reg rpl_ans_valid;
  output reg rpl_ans_match;
  output reg [RDD_RPL_RESP_W-1:0] rpl_ans_resp;
  output reg rpl_replay_pending;
  output reg rpl_full;
  output reg rpl_head_excl;
  output reg rpl_mismatch;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_rpl_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_rpl_rst_n)
  );

  // Log entries
  reg [RDD_RPL_REQ_W-1:0] rdd_rpl_req_q[0:N-1];
  reg [RDD_RPL_RESP_W-1:0] rdd_rpl_resp_q[0:N-1];
  reg [RDD_TAG_W-1:0] rdd_rpl_tag_q[0:N-1];
  reg [N-1:0] rdd_rpl_complete_q;
  reg [N-1:0] rdd_rpl_retired_q;

  // Pointers: head <= retired <= replay <= tail
  reg [PTR_W-1:0] rdd_rpl_head_q;
  reg [PTR_W-1:0] rdd_rpl_ret_q;
  reg [PTR_W-1:0] rdd_rpl_ptr_q;
  reg [PTR_W-1:0] rdd_rpl_tail_q;
  reg rdd_rpl_wait_q;
  reg [RDD_RPL_REQ_W-1:0] rdd_rpl_last_req_q;
  reg [RDD_TAG_W-1:0] rdd_rpl_target_tag_q;

  // Retirement of logged instructions in r2. A device store is buffered, not
  // logged, so only a device record without a store counts.
  wire [RDD_REC_W-1:0] rdd_rpl_rec0_r1 = stg_main_rec_r1[0+:RDD_REC_W];
  wire [RDD_REC_W-1:0] rdd_rpl_rec1_r1 = stg_main_rec_r1[RDD_REC_W+:RDD_REC_W];
  wire [1:0] rdd_rpl_logged_r1;
  reg [1:0] rdd_rpl_logged_r2;

  assign rdd_rpl_logged_r1[0] = rdd_rpl_rec0_r1[RDD_REC_VALID_BIT] &
      ~rdd_rpl_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY] &
      ((rdd_rpl_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] & ~rdd_rpl_rec0_r1[RDD_REC_STORE_BIT]) |
       rdd_rpl_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] |
       rdd_rpl_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL]);
  assign rdd_rpl_logged_r1[1] = rdd_rpl_rec1_r1[RDD_REC_VALID_BIT] &
      ~rdd_rpl_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY] &
      ((rdd_rpl_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] & ~rdd_rpl_rec1_r1[RDD_REC_STORE_BIT]) |
       rdd_rpl_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] |
       rdd_rpl_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL]);

  always @(posedge clk or negedge rdd_rpl_rst_n) begin
    if (!rdd_rpl_rst_n) begin
      rdd_rpl_logged_r2 <= 2'b00;
      rdd_rpl_target_tag_q <= {RDD_TAG_W{1'b0}};
    end else begin
      rdd_rpl_logged_r2 <= rdd_rpl_logged_r1;
      rdd_rpl_target_tag_q <= ivl_target_tag;
    end
  end

  wire [IDX_W-1:0] rdd_rpl_head_idx = rdd_rpl_head_q[IDX_W-1:0];
  wire [IDX_W-1:0] rdd_rpl_ret_idx = rdd_rpl_ret_q[IDX_W-1:0];
  wire [IDX_W-1:0] rdd_rpl_ptr_idx = rdd_rpl_ptr_q[IDX_W-1:0];
  wire [IDX_W-1:0] rdd_rpl_tail_idx = rdd_rpl_tail_q[IDX_W-1:0];
  wire [IDX_W-1:0] rdd_rpl_newest_idx = rdd_rpl_tail_idx - {{(IDX_W - 1) {1'b0}}, 1'b1};
  wire [PTR_W-1:0] rdd_rpl_count = rdd_rpl_tail_q - rdd_rpl_head_q;
  wire rdd_rpl_empty = rdd_rpl_count == {PTR_W{1'b0}};
  wire rdd_rpl_is_full = rdd_rpl_count == N[PTR_W-1:0];
  wire rdd_rpl_restart = rbk_rewind | stc_st_end;

  // Request lookup at the replay pointer
  wire rdd_rpl_avail = rdd_rpl_ptr_q != rdd_rpl_tail_q;
  wire rdd_rpl_same = stg_rpl_req == rdd_rpl_req_q[rdd_rpl_ptr_idx];
  wire rdd_rpl_req_ok = stg_rpl_req_valid & ~rdd_rpl_restart;
  wire rdd_rpl_ans_log = rdd_rpl_req_ok & rdd_rpl_avail & rdd_rpl_same &
      rdd_rpl_complete_q[rdd_rpl_ptr_idx];
  wire rdd_rpl_ans_diff = rdd_rpl_req_ok & rdd_rpl_avail & ~rdd_rpl_same;
  wire rdd_rpl_ask_open = rdd_rpl_req_ok & rdd_rpl_avail & rdd_rpl_same &
      ~rdd_rpl_complete_q[rdd_rpl_ptr_idx];

  // A request that matched an entry still waiting for its response is
  // answered in the cycle after that response fills the entry. The response
  // can arrive in the same cycle as the request, so we take it from the port
  // then instead of starting to wait for one that has already passed.
  wire rdd_rpl_resp_ok = stg_rpl_resp_valid & ~rdd_rpl_empty;
  wire rdd_rpl_fill_ptr = rdd_rpl_resp_ok & (rdd_rpl_ptr_idx == rdd_rpl_newest_idx);
  wire rdd_rpl_wait_start = rdd_rpl_ask_open & ~rdd_rpl_fill_ptr;
  wire rdd_rpl_ans_fill = ((rdd_rpl_wait_q & rdd_rpl_resp_ok) |
      (rdd_rpl_ask_open & rdd_rpl_fill_ptr)) & ~rdd_rpl_restart;
  wire rdd_rpl_advance = rdd_rpl_ans_log | rdd_rpl_ans_fill;
  wire rdd_rpl_issue_ok = stg_rpl_issue & ~rdd_rpl_is_full;

  // Retirements mark the oldest entries not yet retired
  wire rdd_rpl_ret0 = rdd_rpl_logged_r2[0] & (rdd_rpl_ret_q != rdd_rpl_tail_q);
  wire [PTR_W-1:0] rdd_rpl_ret_a = rdd_rpl_ret_q + {{IDX_W{1'b0}}, rdd_rpl_ret0};
  wire rdd_rpl_ret1 = rdd_rpl_logged_r2[1] & (rdd_rpl_ret_a != rdd_rpl_tail_q);
  wire [PTR_W-1:0] rdd_rpl_ret_b = rdd_rpl_ret_a + {{IDX_W{1'b0}}, rdd_rpl_ret1};
  wire [IDX_W-1:0] rdd_rpl_ret_a_idx = rdd_rpl_ret_a[IDX_W-1:0];

  // Commit frees the leading retired entries whose interval is in the window.
  // ivl_commit_tag comes late in the cycle, so we pick the new head directly
  // instead of counting the freed entries. It is the first entry that stays,
  // searched from the head index up and, if none stays there, from index 0.
  wire [RDD_TAG_W-1:0] rdd_rpl_window = ivl_commit_tag - rdd_rpl_target_tag_q;
  reg [RDD_TAG_W-1:0] rdd_rpl_tag_offset;
  reg [IDX_W-1:0] rdd_rpl_slot_offset;
  reg [N-1:0] rdd_rpl_live;
  reg [N-1:0] rdd_rpl_at_head;
  reg [N-1:0] rdd_rpl_excl;
  reg [N-1:0] rdd_rpl_stays;
  reg [N-1:0] rdd_rpl_stays_upper;
  reg [N-1:0] rdd_rpl_first_upper;
  reg [N-1:0] rdd_rpl_first_any;
  reg rdd_rpl_seen_upper;
  reg rdd_rpl_seen_any;
  integer i;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      rdd_rpl_tag_offset = rdd_rpl_tag_q[i] - rdd_rpl_target_tag_q;
      rdd_rpl_slot_offset = i[IDX_W-1:0] - rdd_rpl_head_idx;
      rdd_rpl_live[i] = {1'b0, rdd_rpl_slot_offset} < rdd_rpl_count;
      rdd_rpl_at_head[i] = rdd_rpl_head_idx == i[IDX_W-1:0];
      rdd_rpl_excl[i] = rdd_rpl_req_q[i][KIND_LSB+:2] == RDD_RPL_EXCL;
      rdd_rpl_stays[i] = ~ivl_commit_valid | ~rdd_rpl_retired_q[i] |
          (rdd_rpl_tag_offset == {RDD_TAG_W{1'b0}}) | (rdd_rpl_tag_offset > rdd_rpl_window) |
          ~rdd_rpl_live[i];
      rdd_rpl_stays_upper[i] = rdd_rpl_stays[i] & (i[IDX_W-1:0] >= rdd_rpl_head_idx);
    end
    rdd_rpl_seen_upper = 1'b0;
    rdd_rpl_seen_any   = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      rdd_rpl_first_upper[i] = rdd_rpl_stays_upper[i] & ~rdd_rpl_seen_upper;
      rdd_rpl_first_any[i] = rdd_rpl_stays[i] & ~rdd_rpl_seen_any;
      rdd_rpl_seen_upper = rdd_rpl_seen_upper | rdd_rpl_stays_upper[i];
      rdd_rpl_seen_any = rdd_rpl_seen_any | rdd_rpl_stays[i];
    end
  end

  // New head index, with the wrap bit flipped when the search wrapped. If no
  // entry stays, the log was full and the head moves on by a whole lap.
  wire [N-1:0] rdd_rpl_head_first = rdd_rpl_seen_upper ? rdd_rpl_first_upper : rdd_rpl_first_any;
  reg [IDX_W-1:0] rdd_rpl_head_first_idx;

  always @* begin
    rdd_rpl_head_first_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (rdd_rpl_head_first[i]) begin
        rdd_rpl_head_first_idx = rdd_rpl_head_first_idx | i[IDX_W-1:0];
      end
    end
  end

  wire [IDX_W-1:0] rdd_rpl_head_next_idx = rdd_rpl_seen_any ? rdd_rpl_head_first_idx :
      rdd_rpl_head_idx;
  wire rdd_rpl_head_next_lap = rdd_rpl_head_q[IDX_W] ^ ~rdd_rpl_seen_upper;

  // Pointer updates
  wire [PTR_W-1:0] rdd_rpl_head_next = {rdd_rpl_head_next_lap, rdd_rpl_head_next_idx};
  wire [PTR_W-1:0] rdd_rpl_tail_next = rdd_rpl_tail_q + {{IDX_W{1'b0}}, rdd_rpl_issue_ok};
  wire [PTR_W-1:0] rdd_rpl_ret_next = rbk_rewind ? rdd_rpl_head_next : rdd_rpl_ret_b;
  reg [PTR_W-1:0] rdd_rpl_ptr_run;

  always @* begin
    if (stc_st_end) begin
      rdd_rpl_ptr_run = rdd_rpl_ret_b;
    end else begin
      rdd_rpl_ptr_run = rdd_rpl_ptr_q + {{IDX_W{1'b0}}, rdd_rpl_advance} +
          {{IDX_W{1'b0}}, rdd_rpl_issue_ok & ~rdd_rpl_avail};
    end
  end

  wire [PTR_W-1:0] rdd_rpl_ptr_next = rbk_rewind ? rdd_rpl_head_next : rdd_rpl_ptr_run;

  always @(posedge clk or negedge rdd_rpl_rst_n) begin
    if (!rdd_rpl_rst_n) begin
      rdd_rpl_head_q <= {PTR_W{1'b0}};
      rdd_rpl_ret_q  <= {PTR_W{1'b0}};
      rdd_rpl_ptr_q  <= {PTR_W{1'b0}};
      rdd_rpl_tail_q <= {PTR_W{1'b0}};
      rdd_rpl_wait_q <= 1'b0;
    end else begin
      rdd_rpl_head_q <= rdd_rpl_head_next;
      rdd_rpl_ret_q <= rdd_rpl_ret_next;
      rdd_rpl_ptr_q <= rdd_rpl_ptr_next;
      rdd_rpl_tail_q <= rdd_rpl_tail_next;
      rdd_rpl_wait_q <= ~rdd_rpl_restart & (rdd_rpl_wait_start | (rdd_rpl_wait_q & ~rdd_rpl_resp_ok));
    end
  end

  // Entry flags
  reg [N-1:0] rdd_rpl_complete_next;
  reg [N-1:0] rdd_rpl_retired_next;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      if (rdd_rpl_issue_ok && rdd_rpl_tail_idx == i[IDX_W-1:0]) begin
        rdd_rpl_complete_next[i] = 1'b0;
      end else if (rdd_rpl_resp_ok && rdd_rpl_newest_idx == i[IDX_W-1:0]) begin
        rdd_rpl_complete_next[i] = 1'b1;
      end else begin
        rdd_rpl_complete_next[i] = rdd_rpl_complete_q[i];
      end
      if (rbk_rewind || (rdd_rpl_issue_ok && rdd_rpl_tail_idx == i[IDX_W-1:0])) begin
        rdd_rpl_retired_next[i] = 1'b0;
      end else if ((rdd_rpl_ret0 && rdd_rpl_ret_idx == i[IDX_W-1:0]) ||
                   (rdd_rpl_ret1 && rdd_rpl_ret_a_idx == i[IDX_W-1:0])) begin
        rdd_rpl_retired_next[i] = 1'b1;
      end else begin
        rdd_rpl_retired_next[i] = rdd_rpl_retired_q[i];
      end
    end
  end

  always @(posedge clk or negedge rdd_rpl_rst_n) begin
    if (!rdd_rpl_rst_n) begin
      rdd_rpl_complete_q <= {N{1'b0}};
      rdd_rpl_retired_q  <= {N{1'b0}};
    end else begin
      rdd_rpl_complete_q <= rdd_rpl_complete_next;
      rdd_rpl_retired_q  <= rdd_rpl_retired_next;
    end
  end

  // Entry payload
  always @(posedge clk) begin
    if (stg_rpl_req_valid) begin
      rdd_rpl_last_req_q <= stg_rpl_req;
    end
    if (rdd_rpl_issue_ok) begin
      rdd_rpl_req_q[rdd_rpl_tail_idx] <= rdd_rpl_last_req_q;
    end
    if (rdd_rpl_resp_ok) begin
      rdd_rpl_resp_q[rdd_rpl_newest_idx] <= stg_rpl_resp;
    end
    if (rdd_rpl_ret0) begin
      rdd_rpl_tag_q[rdd_rpl_ret_idx] <= ivl_lane_tag_r2[0+:RDD_TAG_W];
    end
    if (rdd_rpl_ret1) begin
      rdd_rpl_tag_q[rdd_rpl_ret_a_idx] <= ivl_lane_tag_r2[RDD_TAG_W+:RDD_TAG_W];
    end
  end

  // Status after the commit, taken from the head pick rather than from the
  // new head pointer to keep the encoder off the commit path. A rewind leaves
  // entries to replay when one stays or a request is logged, and a commit that
  // frees the head entry leaves the log short of full.
  wire rdd_rpl_head_stays = |(rdd_rpl_at_head & rdd_rpl_stays);
  wire rdd_rpl_left = |(rdd_rpl_live & rdd_rpl_stays);
  wire rdd_rpl_excl_first = |(rdd_rpl_head_first & rdd_rpl_excl);
  wire rdd_rpl_rewind_pending = rdd_rpl_left | rdd_rpl_issue_ok;
  wire rdd_rpl_run_pending = rdd_rpl_ptr_run != rdd_rpl_tail_next;
  wire [IDX_W-1:0] rdd_rpl_ptr_run_idx = rdd_rpl_ptr_run[IDX_W-1:0];

  // Answer and status registers
  always @(posedge clk or negedge rdd_rpl_rst_n) begin
    if (!rdd_rpl_rst_n) begin
      rpl_ans_valid <= 1'b0;
      rpl_ans_match <= 1'b0;
      rpl_ans_resp <= {RDD_RPL_RESP_W{1'b0}};
      rpl_mismatch <= 1'b0;
      rpl_replay_pending <= 1'b0;
      rpl_full <= 1'b0;
      rpl_head_excl <= 1'b0;
    end else begin
      // A request that finds the pointer at the tail gets no answer, which tells
      // rdd_stg to send it to the fabric
      rpl_ans_valid <= rdd_rpl_ans_log | rdd_rpl_ans_diff | rdd_rpl_ans_fill;
      rpl_ans_match <= rdd_rpl_advance;
      if (rdd_rpl_ans_fill) begin
        rpl_ans_resp <= stg_rpl_resp;
      end else if (rdd_rpl_ans_log) begin
        rpl_ans_resp <= rdd_rpl_resp_q[rdd_rpl_ptr_idx];
      end else begin
        rpl_ans_resp <= {RDD_RPL_RESP_W{1'b0}};
      end
      rpl_mismatch <= rdd_rpl_ans_diff;
      if (rbk_rewind) begin
        rpl_replay_pending <= rdd_rpl_rewind_pending;
        rpl_head_excl <= rdd_rpl_rewind_pending & rdd_rpl_excl_first;
      end else begin
        rpl_replay_pending <= rdd_rpl_run_pending;
        rpl_head_excl <= rdd_rpl_run_pending & rdd_rpl_excl[rdd_rpl_ptr_run_idx];
      end
      rpl_full <= rdd_rpl_head_stays & ((rdd_rpl_tail_next - rdd_rpl_head_q) == N[PTR_W-1:0]);
    end
  end

  // Record fields the log does not use
  wire rdd_rpl_unused = ^{
    rdd_rpl_rec0_r1[RDD_REC_W-2:RDD_REC_STORE_BIT+1],
    rdd_rpl_rec1_r1[RDD_REC_W-2:RDD_REC_STORE_BIT+1],
    rdd_rpl_rec0_r1[RDD_REC_STORE_BIT-1:RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL+1],
    rdd_rpl_rec1_r1[RDD_REC_STORE_BIT-1:RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL+1],
    rdd_rpl_rec0_r1[RDD_REC_FLAGS_LSB+:RDD_FLAG_BOUNDARY],
    rdd_rpl_rec1_r1[RDD_REC_FLAGS_LSB+:RDD_FLAG_BOUNDARY],
    rdd_rpl_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE],
    rdd_rpl_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE]
  };

endmodule
