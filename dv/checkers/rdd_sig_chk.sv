// Bound checker of rdd_sig
module rdd_sig_chk (
    clk,
    rst_n,
    stg_main_rec_r1,
    stg_chk_rec_r1,
    stg_third_rec_r1,
    ivl_close_r2,
    ivl_close_tag_r2,
    rbk_discard,
    stc_sig_test,
    stc_sig_test_core,
    err_mask_valid,
    err_mask_core,
    rbk_split_q,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_tag,
    sig_cmp_vote,
    sig_cmp_vote_core,
    main_acc,
    chk_acc,
    third_acc,
    main_sig,
    chk_sig,
    third_sig
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input wire [2*RDD_REC_W-1:0] stg_chk_rec_r1;
  input wire [2*RDD_REC_W-1:0] stg_third_rec_r1;
  input wire [1:0] ivl_close_r2;
  input wire [RDD_TAG_W-1:0] ivl_close_tag_r2;
  input wire rbk_discard;
  input wire stc_sig_test;
  input wire [RDD_CORE_W-1:0] stc_sig_test_core;
  input wire err_mask_valid;
  input wire [RDD_CORE_W-1:0] err_mask_core;
  input wire rbk_split_q;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [RDD_TAG_W-1:0] sig_cmp_tag;
  input wire [1:0] sig_cmp_vote;
  input wire [RDD_CORE_W-1:0] sig_cmp_vote_core;
  input wire [RDD_SIG_W-1:0] main_acc;
  input wire [RDD_SIG_W-1:0] chk_acc;
  input wire [RDD_SIG_W-1:0] third_acc;
  input wire [RDD_SIG_W-1:0] main_sig;
  input wire [RDD_SIG_W-1:0] chk_sig;
  input wire [RDD_SIG_W-1:0] third_sig;

  // Test compare latency, one cycle longer in the triple build
  localparam LAT = RDD_SIG_TEST_LAT;

  // Cycles from the close in r2 to its compare
  localparam CMP_LAT = RDD_CORES;

  wire main_lanes = stg_main_rec_r1[RDD_REC_VALID_BIT] | stg_main_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT];
  wire chk_lanes = stg_chk_rec_r1[RDD_REC_VALID_BIT] | stg_chk_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT];
  wire third_lanes = stg_third_rec_r1[RDD_REC_VALID_BIT] |
      stg_third_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT];
  wire closing = (ivl_close_r2 != RDD_CLOSE_NONE);

  // Close and self-test history, cleared by a discard
  reg [CMP_LAT-1:0] close_history;
  reg [RDD_TAG_W-1:0] tag_history[0:CMP_LAT-1];
  reg [LAT-1:0] test_history;
  reg [RDD_CORE_W-1:0] test_core_history[0:LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_history <= '0;
      test_history  <= '0;
    end else begin
      close_history <= {close_history[CMP_LAT-2:0], closing} & {CMP_LAT{~rbk_discard}};
      test_history  <= {test_history[LAT-2:0], stc_sig_test} & {LAT{~rbk_discard}};
    end
  end

  always @(posedge clk) begin
    tag_history[0] <= ivl_close_tag_r2;
    test_core_history[0] <= stc_sig_test_core;
    for (int k = 1; k < CMP_LAT; k++) tag_history[k] <= tag_history[k-1];
    for (int k = 1; k < LAT; k++) test_core_history[k] <= test_core_history[k-1];
  end

  // Compares follow closes exactly RDD_CORES cycles later, in close order
  a_close_to_cmp :
  assert property (@(posedge clk) disable iff (!rst_n)
      (close_history[CMP_LAT-2] && !rbk_discard) |=> (sig_cmp_valid && !sig_cmp_test));

  a_cmp_from_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sig_cmp_valid && !sig_cmp_test) |-> close_history[CMP_LAT-1]);

  a_cmp_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sig_cmp_valid && !sig_cmp_test) |-> (sig_cmp_tag == tag_history[CMP_LAT-1]));

  a_mismatch_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sig_cmp_mismatch |-> sig_cmp_valid);

  // Self-test compare exactly LAT cycles after the request, always a mismatch
  a_test_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sig_cmp_test == test_history[LAT-1]);

  // The self-test names the core whose test record was flipped
  wire [RDD_CORE_W-1:0] test_core = (RDD_CORES == 3) ? test_core_history[LAT-1] : RDD_CORE_CHK;

  a_test_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sig_cmp_test && !err_mask_valid) |-> (sig_cmp_valid &&
      (sig_cmp_mismatch == (RDD_CORES == 2 || test_core == RDD_CORE_MAIN))));

  a_test_core :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sig_cmp_test && !err_mask_valid && RDD_CORES == 3) |->
      (test_core == RDD_CORE_MAIN ? sig_cmp_vote == RDD_VOTE_MAIN :
      (sig_cmp_vote == RDD_VOTE_TRAIL && sig_cmp_vote_core == test_core)));

  // Nothing may meet the test record in either accumulator
  a_test_quiet_main :
  assert property (@(posedge clk) disable iff (!rst_n)
      (test_history[0] || stc_sig_test) |-> !main_lanes);

  a_test_quiet_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      (test_history[0] || test_history[1]) |-> !closing);

  a_test_quiet_chk :
  assert property (@(posedge clk) disable iff (!rst_n)
      (test_history[1] || test_history[2]) |-> !chk_lanes);

  a_test_quiet_third :
  assert property (@(posedge clk) disable iff (!rst_n)
      (RDD_CORES == 3 && (test_history[2] || test_history[3])) |-> !third_lanes);

  // Main stream keeps lane order
  a_main_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_main_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT] |-> stg_main_rec_r1[RDD_REC_VALID_BIT]);

  // Split mode: every close of the main stream is a match at the lockstep compare cycle, and the
  // checker's records leave its accumulator alone, which only closes reseed
  a_split_no_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_split_q |-> !sig_cmp_mismatch);

  a_split_close_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      (close_history[CMP_LAT-2] && !rbk_discard && rbk_split_q) |=>
      (sig_cmp_valid && !sig_cmp_mismatch && !sig_cmp_test));

  a_split_cmp_from_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sig_cmp_valid && rbk_split_q) |-> (close_history[CMP_LAT-1] && !sig_cmp_test));

  a_split_chk_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rbk_split_q
  ) && !$past(
      rbk_discard
  ) && !$past(
      closing, 2
  )) |-> $stable(
      chk_acc
  ));

  if (RDD_CORES == 3) begin : g_no_split
    a_no_split :
    assert property (@(posedge clk) disable iff (!rst_n) !rbk_split_q);
  end

  // Discard restarts every accumulator
  a_discard_seed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_discard |=> (main_acc == RDD_CRC_SEED && chk_acc == RDD_CRC_SEED &&
      third_acc == RDD_CRC_SEED));

  // Final signatures in the compare cycle
  // The dual build binds the main accumulator's signature, which is final a cycle before the
  // compare, and the triple build binds the held main and checker signatures, which are compared
  // one cycle after they are final.
  reg [RDD_SIG_W-1:0] main_sig_held;
  reg [RDD_SIG_W-1:0] chk_sig_held;

  always @(posedge clk) begin
    main_sig_held <= main_sig;
    chk_sig_held  <= chk_sig;
  end

  wire [RDD_SIG_W-1:0] vote_main_sig = main_sig_held;
  wire [RDD_SIG_W-1:0] vote_chk_sig = (RDD_CORES == 3) ? chk_sig_held : chk_sig;

  // Vote of the three final signatures, leaving out the core masked in the same cycle
  reg [1:0] expect_vote;
  reg [RDD_CORE_W-1:0] expect_core;

  always @* begin
    expect_vote = RDD_VOTE_EQUAL;
    expect_core = RDD_CORE_MAIN;
    if (!sig_cmp_valid) begin
      expect_vote = RDD_VOTE_EQUAL;
    end else if (RDD_CORES == 2 && rbk_split_q) begin
      expect_vote = RDD_VOTE_EQUAL;
    end else if (RDD_CORES == 2) begin
      expect_vote = (vote_main_sig == vote_chk_sig) ? RDD_VOTE_EQUAL : RDD_VOTE_SPLIT;
    end else if (err_mask_valid && err_mask_core == RDD_CORE_MAIN) begin
      expect_vote = (vote_chk_sig == third_sig) ? RDD_VOTE_EQUAL : RDD_VOTE_SPLIT;
    end else if (err_mask_valid && err_mask_core == RDD_CORE_CHK) begin
      expect_vote = (vote_main_sig == third_sig) ? RDD_VOTE_EQUAL : RDD_VOTE_SPLIT;
    end else if (err_mask_valid && err_mask_core == RDD_CORE_THIRD) begin
      expect_vote = (vote_main_sig == vote_chk_sig) ? RDD_VOTE_EQUAL : RDD_VOTE_SPLIT;
    end else if (vote_main_sig == vote_chk_sig && vote_chk_sig == third_sig) begin
      expect_vote = RDD_VOTE_EQUAL;
    end else if (vote_main_sig == vote_chk_sig) begin
      expect_vote = RDD_VOTE_TRAIL;
      expect_core = RDD_CORE_THIRD;
    end else if (vote_main_sig == third_sig) begin
      expect_vote = RDD_VOTE_TRAIL;
      expect_core = RDD_CORE_CHK;
    end else if (vote_chk_sig == third_sig) begin
      expect_vote = RDD_VOTE_MAIN;
    end else begin
      expect_vote = RDD_VOTE_SPLIT;
    end
  end

  a_vote_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      sig_cmp_vote == expect_vote && sig_cmp_vote_core == expect_core)
  else
    $error(
        "rdd_sig: vote %0d core %0d, expected %0d core %0d",
        sig_cmp_vote,
        sig_cmp_vote_core,
        expect_vote,
        expect_core
    );

  // A mismatch is a vote without the main core in the majority
  a_mismatch_vote :
  assert property (@(posedge clk) disable iff (!rst_n)
      sig_cmp_mismatch == (sig_cmp_vote == RDD_VOTE_MAIN || sig_cmp_vote == RDD_VOTE_SPLIT));

  a_masked_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_mask_valid |-> (sig_cmp_vote == RDD_VOTE_EQUAL || sig_cmp_vote == RDD_VOTE_SPLIT));

  a_mask_trailing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (RDD_CORES == 3 && err_mask_valid) |->
      (err_mask_core == RDD_CORE_CHK || err_mask_core == RDD_CORE_THIRD));

endmodule

bind rdd_sig rdd_sig_chk u_rdd_sig_chk (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_sig_rst_n),
    .stg_main_rec_r1(stg_main_rec_r1),
    .stg_chk_rec_r1(stg_chk_rec_r1),
    .stg_third_rec_r1(stg_third_rec_r1),
    .ivl_close_r2(ivl_close_r2),
    .ivl_close_tag_r2(ivl_close_tag_r2),
    .rbk_discard(rbk_discard),
    .stc_sig_test(stc_sig_test),
    .stc_sig_test_core(stc_sig_test_core),
    .err_mask_valid(err_mask_valid),
    .err_mask_core(err_mask_core),
    .rbk_split_q(rbk_split_q),
    .sig_cmp_valid(sig_cmp_valid),
    .sig_cmp_mismatch(sig_cmp_mismatch),
    .sig_cmp_test(sig_cmp_test),
    .sig_cmp_tag(sig_cmp_tag),
    .sig_cmp_vote(sig_cmp_vote),
    .sig_cmp_vote_core(sig_cmp_vote_core),
    .main_acc(u_main_acc.rdd_sig_acc_q),
    .chk_acc(u_chk_acc.rdd_sig_acc_q),
`ifdef RDD_TRIPLE
    .third_acc(g_vote.u_third_acc.rdd_sig_acc_q),
    .main_sig(g_vote.rdd_sig_main_sig_r4),
    .chk_sig(rdd_sig_chk_sig_r4),
    .third_sig(g_vote.rdd_sig_third_sig_r5)
`else
    .third_acc(64'hFFFF_FFFF_FFFF_FFFF),
    .main_sig(rdd_sig_main_sig_r3),
    .chk_sig(rdd_sig_chk_sig_r4),
    .third_sig(64'd0)
`endif
);
