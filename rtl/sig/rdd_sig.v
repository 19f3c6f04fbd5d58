// Retirement signatures of every core and their compare at a fixed latency.
// The main accumulator takes its data terms from the port register and folds them in r2 with the
// close decision, and the checker accumulator folds its own records one cycle later with that
// decision delayed. The checker accumulator compares its signature with the main one as it forms
// in T+1 and registers the difference, so the compare reaches the outputs from a register in T+2
// after the checker's last record of the interval. The triple build adds a third accumulator one
// more cycle behind that compares its signature with the held main and checker ones the same way,
// and votes the three registered differences in T+2 of the third core.
module rdd_sig (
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
    sig_cmp_vote_core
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
  output wire sig_cmp_valid;
  output wire sig_cmp_mismatch;
  output wire sig_cmp_test;
  output wire [RDD_TAG_W-1:0] sig_cmp_tag;
  output wire [1:0] sig_cmp_vote;
  output wire [RDD_CORE_W-1:0] sig_cmp_vote_core;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_sig_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_sig_rst_n)
  );

  // Self-test record
  // Every path takes this record in lane 0. One copy has one bit inverted (the checker's in the
  // dual build, the named core's in the triple build), so a working path always reports that
  // core, because a single-bit change never leaves a CRC unchanged.
  localparam [RDD_CRC_REC_W-1:0] TEST_DATA = {7'h2D, {31{8'h96}}};
  localparam TEST_FLIP_BIT = RDD_REC_VALUE_LSB;
  localparam [RDD_CRC_REC_W-1:0] TEST_FLIP = {{(RDD_CRC_REC_W - 1) {1'b0}}, 1'b1} << TEST_FLIP_BIT;

  reg rdd_sig_test_r1;
  reg rdd_sig_test_r2;
  reg rdd_sig_test_r3;
  reg rdd_sig_test_r4;
  reg [1:0] rdd_sig_close_r3;
  reg [RDD_TAG_W-1:0] rdd_sig_tag_r3;
  reg rdd_sig_valid_r4;
  reg [RDD_TAG_W-1:0] rdd_sig_tag_r4;

  wire [RDD_SIG_W-1:0] rdd_sig_main_sig_r3;
  wire [RDD_SIG_W-1:0] rdd_sig_chk_sig_r4;
  wire [1:0] rdd_sig_main_differ_unused;
  wire [1:0] rdd_sig_chk_differ_r4;
  wire [RDD_CRC_REC_W-1:0] rdd_sig_main_test;
  wire [RDD_CRC_REC_W-1:0] rdd_sig_chk_test;
  wire rdd_sig_close_valid_r3 = (rdd_sig_close_r3 != RDD_CLOSE_NONE) | rdd_sig_test_r3;

  // Main record with the test record in lane 0
  // The self-test record replaces the port register contents and lane 1 is dropped. The cores are
  // halted then.
  wire [2*RDD_REC_W-1:0] rdd_sig_main_rec_r1 = rdd_sig_test_r1 ?
      {1'b0, stg_main_rec_r1[2*RDD_REC_W-2:RDD_REC_W], 1'b1, rdd_sig_main_test} : stg_main_rec_r1;

  // Checker record with the test record in lane 0
  // In split mode the checker runs a program of its own, so its valids are dropped and its
  // accumulator only follows the main stream's closes. The valids select the fold, away from
  // the data terms.
  wire rdd_sig_chk_split;
  wire [2*RDD_REC_W-1:0] rdd_sig_chk_port = {
    stg_chk_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT] & ~rdd_sig_chk_split,
    stg_chk_rec_r1[2*RDD_REC_W-2:RDD_REC_W],
    stg_chk_rec_r1[RDD_REC_VALID_BIT] & ~rdd_sig_chk_split,
    stg_chk_rec_r1[RDD_REC_W-2:0]
  };
  wire [2*RDD_REC_W-1:0] rdd_sig_chk_rec = rdd_sig_test_r3 ?
      {rdd_sig_chk_port[2*RDD_REC_W-1:RDD_REC_W], 1'b1, rdd_sig_chk_test} : rdd_sig_chk_port;

  // Close and self-test pipeline
  // A discard drops every close that has not yet reached the compare outputs.
  always @(posedge clk or negedge rdd_sig_rst_n) begin
    if (!rdd_sig_rst_n) begin
      rdd_sig_test_r1  <= 1'b0;
      rdd_sig_test_r2  <= 1'b0;
      rdd_sig_test_r3  <= 1'b0;
      rdd_sig_test_r4  <= 1'b0;
      rdd_sig_close_r3 <= RDD_CLOSE_NONE;
      rdd_sig_tag_r3   <= {RDD_TAG_W{1'b0}};
      rdd_sig_valid_r4 <= 1'b0;
      rdd_sig_tag_r4   <= {RDD_TAG_W{1'b0}};
    end else begin
      rdd_sig_test_r1  <= stc_sig_test & ~rbk_discard;
      rdd_sig_test_r2  <= rdd_sig_test_r1 & ~rbk_discard;
      rdd_sig_test_r3  <= rdd_sig_test_r2 & ~rbk_discard;
      rdd_sig_test_r4  <= rdd_sig_test_r3 & ~rbk_discard;
      rdd_sig_close_r3 <= rbk_discard ? RDD_CLOSE_NONE : ivl_close_r2;
      rdd_sig_tag_r3   <= ivl_close_tag_r2;
      rdd_sig_valid_r4 <= rdd_sig_close_valid_r3 & ~rbk_discard;
      if (rdd_sig_close_valid_r3) begin
        rdd_sig_tag_r4 <= rdd_sig_test_r3 ? {RDD_TAG_W{1'b0}} : rdd_sig_tag_r3;
      end
    end
  end

  // Accumulators
  // The main records reach the port register a cycle before their close, so the main accumulator
  // computes its data terms there and registers them into r2.
  rdd_sig_acc #(
      .TERM_STAGE(1)
  ) u_main_acc (
      .clk(clk),
      .rst_n(rdd_sig_rst_n),
      .rec(rdd_sig_main_rec_r1),
      .close(ivl_close_r2),
      .save(rdd_sig_test_r1),
      .test(rdd_sig_test_r2),
      .discard(rbk_discard),
      .compare_sig({2 * RDD_SIG_W{1'b0}}),
      .sig_q(rdd_sig_main_sig_r3),
      .differ_q(rdd_sig_main_differ_unused)
  );

  // The checker accumulator compares with the main signature only in the dual build. The
  // triple build compares the held pair a cycle later beside the third core's compares.
  rdd_sig_acc #(
      .COMPARES(RDD_CORES == 3 ? 0 : 1)
  ) u_chk_acc (
      .clk(clk),
      .rst_n(rdd_sig_rst_n),
      .rec(rdd_sig_chk_rec),
      .close(rdd_sig_close_r3),
      .save(rdd_sig_test_r2),
      .test(rdd_sig_test_r3),
      .discard(rbk_discard),
      .compare_sig({{RDD_SIG_W{1'b0}}, rdd_sig_main_sig_r3}),
      .sig_q(rdd_sig_chk_sig_r4),
      .differ_q(rdd_sig_chk_differ_r4)
  );

  generate
    if (RDD_CORES == 3) begin : g_vote
      reg [RDD_CORE_W-1:0] rdd_sig_test_core_r1;
      reg [RDD_CORE_W-1:0] rdd_sig_test_core_r2;
      reg [RDD_CORE_W-1:0] rdd_sig_test_core_r3;
      reg [RDD_CORE_W-1:0] rdd_sig_test_core_r4;
      reg [1:0] rdd_sig_close_r4;
      reg [RDD_SIG_W-1:0] rdd_sig_main_sig_r4;
      reg rdd_sig_test_r5;
      reg rdd_sig_valid_r5;
      reg [RDD_TAG_W-1:0] rdd_sig_tag_r5;
      reg rdd_sig_differ_r5;

      wire [RDD_SIG_W-1:0] rdd_sig_third_sig_r5;
      wire rdd_sig_differ_third_r5;
      wire rdd_sig_differ_trail_r5;
      wire unused = ^{rdd_sig_chk_differ_r4, rbk_split_q};

      // The triple build has no split mode
      assign rdd_sig_chk_split = 1'b0;

      // Test records, flipped in the named core's copy
      assign rdd_sig_main_test = TEST_DATA ^
          (TEST_FLIP & {RDD_CRC_REC_W{rdd_sig_test_core_r1 == RDD_CORE_MAIN}});
      assign rdd_sig_chk_test = TEST_DATA ^
          (TEST_FLIP & {RDD_CRC_REC_W{rdd_sig_test_core_r3 == RDD_CORE_CHK}});
      wire [RDD_CRC_REC_W-1:0] rdd_sig_third_test = TEST_DATA ^
          (TEST_FLIP & {RDD_CRC_REC_W{rdd_sig_test_core_r4 == RDD_CORE_THIRD}});

      wire [2*RDD_REC_W-1:0] rdd_sig_third_rec = rdd_sig_test_r4 ?
          {stg_third_rec_r1[2*RDD_REC_W-1:RDD_REC_W], 1'b1, rdd_sig_third_test} :
          stg_third_rec_r1;

      // Third accumulator and its compares
      // The third core's signature only forms in T+1, so its accumulator compares it there with
      // the main and checker signatures and registers the two differences with it. That keeps the
      // vote path into rdd_ivl and rdd_err down to the mask and the vote.
      rdd_sig_acc #(
          .COMPARES(2)
      ) u_third_acc (
          .clk(clk),
          .rst_n(rdd_sig_rst_n),
          .rec(rdd_sig_third_rec),
          .close(rdd_sig_close_r4),
          .save(rdd_sig_test_r3),
          .test(rdd_sig_test_r4),
          .discard(rbk_discard),
          .compare_sig({rdd_sig_chk_sig_r4, rdd_sig_main_sig_r4}),
          .sig_q(rdd_sig_third_sig_r5),
          .differ_q({rdd_sig_differ_trail_r5, rdd_sig_differ_third_r5})
      );

      // Third close stage and the main against checker difference
      always @(posedge clk or negedge rdd_sig_rst_n) begin
        if (!rdd_sig_rst_n) begin
          rdd_sig_test_core_r1 <= RDD_CORE_MAIN;
          rdd_sig_test_core_r2 <= RDD_CORE_MAIN;
          rdd_sig_test_core_r3 <= RDD_CORE_MAIN;
          rdd_sig_test_core_r4 <= RDD_CORE_MAIN;
          rdd_sig_close_r4 <= RDD_CLOSE_NONE;
          rdd_sig_main_sig_r4 <= {RDD_SIG_W{1'b0}};
          rdd_sig_test_r5 <= 1'b0;
          rdd_sig_valid_r5 <= 1'b0;
          rdd_sig_tag_r5 <= {RDD_TAG_W{1'b0}};
          rdd_sig_differ_r5 <= 1'b0;
        end else begin
          rdd_sig_test_core_r1 <= stc_sig_test_core;
          rdd_sig_test_core_r2 <= rdd_sig_test_core_r1;
          rdd_sig_test_core_r3 <= rdd_sig_test_core_r2;
          rdd_sig_test_core_r4 <= rdd_sig_test_core_r3;
          rdd_sig_close_r4 <= rbk_discard ? RDD_CLOSE_NONE : rdd_sig_close_r3;
          if (rdd_sig_close_valid_r3) begin
            rdd_sig_main_sig_r4 <= rdd_sig_main_sig_r3;
          end
          rdd_sig_test_r5  <= rdd_sig_test_r4 & ~rbk_discard;
          rdd_sig_valid_r5 <= rdd_sig_valid_r4 & ~rbk_discard;
          if (rdd_sig_valid_r4) begin
            rdd_sig_tag_r5 <= rdd_sig_tag_r4;
            rdd_sig_differ_r5 <= rdd_sig_main_sig_r4 != rdd_sig_chk_sig_r4;
          end
        end
      end

      // Vote in T+2
      // The mask applies in the vote cycle itself.
      wire [1:0] rdd_sig_vote;
      wire [RDD_CORE_W-1:0] rdd_sig_vote_core;

      rdd_vote3 u_vote (
          .differ_main_chk(rdd_sig_differ_r5),
          .differ_main_third(rdd_sig_differ_third_r5),
          .differ_chk_third(rdd_sig_differ_trail_r5),
          .mask_valid(err_mask_valid),
          .mask_core(err_mask_core),
          .vote(rdd_sig_vote),
          .vote_core(rdd_sig_vote_core)
      );

      assign sig_cmp_valid = rdd_sig_valid_r5;
      assign sig_cmp_mismatch = rdd_sig_valid_r5 &
          ((rdd_sig_vote == RDD_VOTE_MAIN) | (rdd_sig_vote == RDD_VOTE_SPLIT));
      assign sig_cmp_test = rdd_sig_test_r5;
      assign sig_cmp_tag = rdd_sig_tag_r5;
      assign sig_cmp_vote = rdd_sig_valid_r5 ? rdd_sig_vote : RDD_VOTE_EQUAL;
      assign sig_cmp_vote_core = rdd_sig_valid_r5 ? rdd_sig_vote_core : RDD_CORE_MAIN;
    end else begin : g_pair
      assign rdd_sig_main_test = TEST_DATA;
      assign rdd_sig_chk_test = TEST_DATA ^ TEST_FLIP;

      // Compare in T+2
      // With two cores a mismatch has no majority. In split mode every close of the main stream
      // reports a match. The mode changes only while both cores are halted after a discard, so
      // no close is in flight then and the current mode is the one of the close.
      assign rdd_sig_chk_split = rbk_split_q;
      assign sig_cmp_valid = rdd_sig_valid_r4;
      assign sig_cmp_mismatch = rdd_sig_valid_r4 & rdd_sig_chk_differ_r4[0] & ~rbk_split_q;
      assign sig_cmp_test = rdd_sig_test_r4;
      assign sig_cmp_tag = rdd_sig_tag_r4;
      assign sig_cmp_vote = sig_cmp_mismatch ? RDD_VOTE_SPLIT : RDD_VOTE_EQUAL;
      assign sig_cmp_vote_core = RDD_CORE_MAIN;

      // Only the bound checker and the unit test read the checker signature here
      wire unused = ^{
        stg_third_rec_r1,
        stc_sig_test_core,
        err_mask_valid,
        err_mask_core,
        rdd_sig_chk_sig_r4,
        rdd_sig_chk_differ_r4[1]
      };
    end
  endgenerate

endmodule
