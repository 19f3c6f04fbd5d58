// Bound checker of rdd_sig
module rdd_sig_chk (
    clk,
    rst_n,
    stg_main_rec_r1,
    stg_chk_rec_r1,
    ivl_close_r2,
    ivl_close_tag_r2,
    rbk_discard,
    stc_sig_test,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_tag,
    main_acc,
    chk_acc
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input wire [2*RDD_REC_W-1:0] stg_chk_rec_r1;
  input wire [1:0] ivl_close_r2;
  input wire [RDD_TAG_W-1:0] ivl_close_tag_r2;
  input wire rbk_discard;
  input wire stc_sig_test;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [RDD_TAG_W-1:0] sig_cmp_tag;
  input wire [RDD_SIG_W-1:0] main_acc;
  input wire [RDD_SIG_W-1:0] chk_acc;

  localparam LAT = RDD_SIG_TEST_LAT;

  wire main_lanes = stg_main_rec_r1[RDD_REC_VALID_BIT] | stg_main_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT];
  wire chk_lanes = stg_chk_rec_r1[RDD_REC_VALID_BIT] | stg_chk_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT];
  wire closing = (ivl_close_r2 != RDD_CLOSE_NONE);

  // Close and self-test history, cleared by a discard
  reg [1:0] close_history;
  reg [RDD_TAG_W-1:0] tag_history[0:1];
  reg [LAT-1:0] test_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_history <= 2'b00;
      test_history  <= '0;
    end else begin
      close_history <= {close_history[0], closing} & {2{~rbk_discard}};
      test_history  <= {test_history[LAT-2:0], stc_sig_test} & {LAT{~rbk_discard}};
    end
  end

  always @(posedge clk) begin
    tag_history[0] <= ivl_close_tag_r2;
    tag_history[1] <= tag_history[0];
  end

  // Compares follow closes exactly two cycles later, in close order
  a_close_to_cmp :
  assert property (@(posedge clk) disable iff (!rst_n)
      (close_history[0] && !rbk_discard) |=> (sig_cmp_valid && !sig_cmp_test));

  a_cmp_from_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sig_cmp_valid && !sig_cmp_test) |-> close_history[1]);

  a_cmp_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sig_cmp_valid && !sig_cmp_test) |-> (sig_cmp_tag == tag_history[1]));

  a_mismatch_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sig_cmp_mismatch |-> sig_cmp_valid);

  // Self-test compare exactly LAT cycles after the request, always a mismatch
  a_test_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sig_cmp_test == test_history[LAT-1]);

  a_test_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      sig_cmp_test |-> (sig_cmp_valid && sig_cmp_mismatch));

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

  // Main stream keeps lane order
  a_main_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_main_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT] |-> stg_main_rec_r1[RDD_REC_VALID_BIT]);

  // Discard restarts both accumulators
  a_discard_seed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_discard |=> (main_acc == RDD_CRC_SEED && chk_acc == RDD_CRC_SEED));

endmodule

bind rdd_sig rdd_sig_chk u_rdd_sig_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stg_main_rec_r1(stg_main_rec_r1),
    .stg_chk_rec_r1(stg_chk_rec_r1),
    .ivl_close_r2(ivl_close_r2),
    .ivl_close_tag_r2(ivl_close_tag_r2),
    .rbk_discard(rbk_discard),
    .stc_sig_test(stc_sig_test),
    .sig_cmp_valid(sig_cmp_valid),
    .sig_cmp_mismatch(sig_cmp_mismatch),
    .sig_cmp_test(sig_cmp_test),
    .sig_cmp_tag(sig_cmp_tag),
    .main_acc(u_main_acc.rdd_sig_acc_q),
    .chk_acc(u_chk_acc.rdd_sig_acc_q)
);
