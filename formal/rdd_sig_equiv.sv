// Equivalence harness: rdd_sig against a reference copy of an earlier source (rdd_sig_ref)
module rdd_sig_equiv (
    clk,
    rst_pick,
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
    rbk_split_q
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_pick;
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

  // Reset in the first cycle, free after it
  reg  reset_done = 1'b0;
  wire rst_n = reset_done && rst_pick;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  // Both copies on the same inputs
  wire sig_cmp_valid;
  wire sig_cmp_mismatch;
  wire sig_cmp_test;
  wire [RDD_TAG_W-1:0] sig_cmp_tag;
  wire [1:0] sig_cmp_vote;
  wire [RDD_CORE_W-1:0] sig_cmp_vote_core;
  wire ref_cmp_valid;
  wire ref_cmp_mismatch;
  wire ref_cmp_test;
  wire [RDD_TAG_W-1:0] ref_cmp_tag;
  wire [1:0] ref_cmp_vote;
  wire [RDD_CORE_W-1:0] ref_cmp_vote_core;

  rdd_sig u_sig (
      .clk(clk),
      .rst_n(rst_n),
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
      .sig_cmp_vote_core(sig_cmp_vote_core)
  );

  rdd_sig_ref u_ref (
      .clk(clk),
      .rst_n(rst_n),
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
      .sig_cmp_valid(ref_cmp_valid),
      .sig_cmp_mismatch(ref_cmp_mismatch),
      .sig_cmp_test(ref_cmp_test),
      .sig_cmp_tag(ref_cmp_tag),
      .sig_cmp_vote(ref_cmp_vote),
      .sig_cmp_vote_core(ref_cmp_vote_core)
  );

  // Ports
  always @(*) begin
    assert (sig_cmp_valid == ref_cmp_valid);
    assert (sig_cmp_mismatch == ref_cmp_mismatch);
    assert (sig_cmp_test == ref_cmp_test);
    assert (sig_cmp_tag == ref_cmp_tag);
    assert (sig_cmp_vote == ref_cmp_vote);
    assert (sig_cmp_vote_core == ref_cmp_vote_core);
  end

`ifndef RDD_TRIPLE
  // Self-test saves seen since the start
  reg main_saved_q = 1'b0;
  reg chk_saved_q = 1'b0;

  // Main signature of the cycle before, which the registered difference was formed against
  reg [RDD_SIG_W-1:0] main_sig_held_q = {RDD_SIG_W{1'b0}};

  always @(posedge clk) begin
    if (u_ref.rdd_sig_test_r1) main_saved_q <= 1'b1;
    if (u_ref.rdd_sig_test_r2) chk_saved_q <= 1'b1;
    main_sig_held_q <= u_ref.u_main_acc.sig_q;
  end

  // Register correspondence of the dual build
  // Flops without reset (term stage, self-test save) only match once they have been loaded.
  always @(*) begin
    if (reset_done) begin
      assert (u_sig.u_rst_stage.rst_q == u_ref.u_rst_stage.rst_q);
      assert (u_sig.rdd_sig_test_r1 == u_ref.rdd_sig_test_r1);
      assert (u_sig.rdd_sig_test_r2 == u_ref.rdd_sig_test_r2);
      assert (u_sig.rdd_sig_test_r3 == u_ref.rdd_sig_test_r3);
      assert (u_sig.rdd_sig_test_r4 == u_ref.rdd_sig_test_r4);
      assert (u_sig.rdd_sig_close_r3 == u_ref.rdd_sig_close_r3);
      assert (u_sig.rdd_sig_tag_r3 == u_ref.rdd_sig_tag_r3);
      assert (u_sig.rdd_sig_valid_r4 == u_ref.rdd_sig_valid_r4);
      assert (u_sig.rdd_sig_tag_r4 == u_ref.rdd_sig_tag_r4);

      // Main accumulator
      assert (u_sig.u_main_acc.rdd_sig_acc_q == u_ref.u_main_acc.rdd_sig_acc_q);
      assert (u_sig.u_main_acc.sig_q == u_ref.u_main_acc.sig_q);
      assert (u_sig.u_main_acc.g_term_stage.valid_q == u_ref.u_main_acc.g_term_stage.valid_q);
      assert (u_sig.u_main_acc.g_term_stage.low0_q == u_ref.u_main_acc.g_term_stage.low0_q);
      assert (u_sig.u_main_acc.g_term_stage.top0_q == u_ref.u_main_acc.g_term_stage.top0_q);
      assert (u_sig.u_main_acc.g_term_stage.data1_q == u_ref.u_main_acc.g_term_stage.data1_q);
      if (main_saved_q) assert (u_sig.u_main_acc.rdd_sig_save_q == u_ref.u_main_acc.rdd_sig_save_q);
      if (u_ref.rdd_sig_test_r2) assert (main_saved_q);

      // Checker accumulator
      assert (u_sig.u_chk_acc.rdd_sig_acc_q == u_ref.u_chk_acc.rdd_sig_acc_q);
      assert (u_sig.u_chk_acc.sig_q == u_ref.u_chk_acc.sig_q);
      if (chk_saved_q) assert (u_sig.u_chk_acc.rdd_sig_save_q == u_ref.u_chk_acc.rdd_sig_save_q);
      if (u_ref.rdd_sig_test_r3) assert (chk_saved_q);

      // Registered difference against the held pair of the reference
      if (u_ref.rdd_sig_valid_r4) begin
        assert (u_sig.u_chk_acc.g_compare.differ_r[0] ==
                (main_sig_held_q != u_ref.u_chk_acc.sig_q));
      end
    end
  end

`endif

endmodule
