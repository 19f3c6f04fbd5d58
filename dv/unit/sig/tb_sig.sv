// Unit test of rdd_sig against a bit-serial CRC model, in lockstep and in split mode
`timescale 1ns / 1ps
module tb_sig;

  `include "rdd_defs.vh"

  localparam W = RDD_REC_W;
  localparam CW = RDD_CRC_REC_W;
  localparam [63:0] CHECK_123456789 = 64'h9D13_A61C_0E5B_0FF5;

  typedef struct {
    int cycle;
    logic [63:0] sig;
    logic [RDD_TAG_W-1:0] tag;
    bit dirty;
    bit split;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT inputs, driven with nonblocking assignments at the clock edge
  logic [2*W-1:0] main_rec = '0;
  logic [2*W-1:0] chk_rec = '0;
  logic [1:0] chk_corrupt = 2'b00;
  logic [1:0] close = RDD_CLOSE_NONE;
  logic [RDD_TAG_W-1:0] tag = '0;
  logic discard = 1'b0;
  logic sig_test = 1'b0;
  logic split = 1'b0;
  bit split_next = 0;

  wire cmp_valid;
  wire cmp_mismatch;
  wire cmp_test;
  wire [RDD_TAG_W-1:0] cmp_tag;
  wire [1:0] cmp_vote;
  wire [RDD_CORE_W-1:0] cmp_vote_core;

  rdd_sig u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(main_rec),
      .stg_chk_rec_r1(chk_rec),
      .stg_third_rec_r1('0),
      .ivl_close_r2(close),
      .ivl_close_tag_r2(tag),
      .rbk_discard(discard),
      .stc_sig_test(sig_test),
      .stc_sig_test_core(RDD_CORE_CHK),
      .err_mask_valid(1'b0),
      .err_mask_core(RDD_CORE_CHK),
      .rbk_split_q(split),
      .sig_cmp_valid(cmp_valid),
      .sig_cmp_mismatch(cmp_mismatch),
      .sig_cmp_test(cmp_test),
      .sig_cmp_tag(cmp_tag),
      .sig_cmp_vote(cmp_vote),
      .sig_cmp_vote_core(cmp_vote_core)
  );

  // Model
  int cycle = 0;
  logic [63:0] main_state;
  logic [63:0] chk_state;
  bit chk_dirty;
  entry_t main_queue[$];
  entry_t chk_queue[$];
  int test_queue[$];
  logic [2*W-1:0] main_rec_prev;
  logic [1:0] close_prev;
  logic [RDD_TAG_W-1:0] tag_prev;
  logic [RDD_TAG_W-1:0] next_tag;
  logic [63:0] main_sig_held;

  // Stimulus controls
  int record_percent = 70;
  int close_percent = 20;
  int empty_percent = 5;
  int corrupt_permille = 0;

  // Coverage counts
  int n_compare = 0;
  int n_mismatch = 0;
  int n_test = 0;
  int n_l0 = 0;
  int n_l0_restart = 0;
  int n_l1 = 0;
  int n_empty = 0;
  int n_dropped = 0;
  int n_discard = 0;
  int n_corrupt = 0;
  int n_reset = 0;
  int n_split_match = 0;
  int n_split_differ = 0;
  int n_switch = 0;
  int n_after_switch = 0;
  int after_switch_left = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, reason);
  endtask

  function automatic logic [63:0] crc_bits(input logic [63:0] state, input logic [CW-1:0] data);
    logic feedback;
    for (int i = CW - 1; i >= 0; i--) begin
      feedback = state[63] ^ data[i];
      state = {state[62:0], 1'b0} ^ (feedback ? RDD_CRC_POLY : 64'd0);
    end
    return state;
  endfunction

  function automatic logic [63:0] crc_bytes(input logic [63:0] state, input string text);
    logic feedback;
    for (int b = 0; b < text.len(); b++) begin
      for (int i = 7; i >= 0; i--) begin
        feedback = state[63] ^ text[b][i];
        state = {state[62:0], 1'b0} ^ (feedback ? RDD_CRC_POLY : 64'd0);
      end
    end
    return state;
  endfunction

  function automatic logic [W-1:0] random_lane();
    logic [W-1:0] lane;
    for (int i = 0; i < W / 32; i++) lane[i*32+:32] = $urandom;
    return lane;
  endfunction

  // One accumulator step; returns 1 when the close produced a signature
  function automatic bit fold(inout logic [63:0] state, inout bit dirty, input logic [2*W-1:0] rec,
                              input logic [1:0] corrupt, input logic [1:0] code,
                              output logic [63:0] sig, output bit sig_dirty);
    bit v0 = rec[RDD_REC_VALID_BIT];
    bit v1 = rec[W+RDD_REC_VALID_BIT];
    sig = '0;
    sig_dirty = 0;
    if (code == RDD_CLOSE_EMPTY) begin
      sig = state;
      sig_dirty = dirty;
      state = RDD_CRC_SEED;
      dirty = 0;
      return 1;
    end
    if (v0) begin
      state = crc_bits(state, rec[CW-1:0]);
      dirty |= corrupt[0];
    end
    if (code == RDD_CLOSE_L0) begin
      sig = state;
      sig_dirty = dirty;
      state = RDD_CRC_SEED;
      dirty = 0;
    end
    if (v1) begin
      state = crc_bits(state, rec[W+CW-1:W]);
      dirty |= corrupt[1];
    end
    if (code == RDD_CLOSE_L1) begin
      sig = state;
      sig_dirty = dirty;
      state = RDD_CRC_SEED;
      dirty = 0;
    end
    return code != RDD_CLOSE_NONE;
  endfunction

  task automatic model_reset();
    main_state = RDD_CRC_SEED;
    chk_state  = RDD_CRC_SEED;
    chk_dirty  = 0;
    main_queue.delete();
    chk_queue.delete();
    test_queue.delete();
    main_rec_prev = '0;
    close_prev = RDD_CLOSE_NONE;
    tag_prev = '0;
  endtask

  // Outputs of the cycle that just ended
  task automatic check_outputs();
    bit expect_close = main_queue.size() > 0 && main_queue[0].cycle == cycle;
    bit expect_chk = chk_queue.size() > 0 && chk_queue[0].cycle == cycle;
    bit expect_test = test_queue.size() > 0 && test_queue[0] == cycle;
    if (main_queue.size() > 0 && main_queue[0].cycle < cycle) fail("main signature left behind");
    if (chk_queue.size() > 0 && chk_queue[0].cycle < cycle) fail("checker signature left behind");
    if (expect_close != expect_chk) fail("model streams out of step");
    if (expect_close && expect_test) fail("stimulus put a close on the self-test");
    if (expect_close) begin
      entry_t m = main_queue.pop_front();
      entry_t c = chk_queue.pop_front();
      bit differ = (m.sig != c.sig);
      // In split mode every close of the main stream is reported as a match
      bit expect_mismatch = differ && !c.split;
      if (m.split != c.split) fail("model streams closed in different modes");
      if (c.split) begin
        if (differ) n_split_differ++;
        n_split_match++;
      end else if (differ != c.dirty) begin
        fail($sformatf("model CRC missed a corrupted record (differ %0b dirty %0b)", differ, c.dirty
             ));
      end
      if (!cmp_valid || cmp_test) fail("missing signature compare");
      if (cmp_tag !== m.tag) fail($sformatf("tag %0d, expected %0d", cmp_tag, m.tag));
      if (cmp_mismatch !== expect_mismatch)
        fail($sformatf("mismatch %0b, expected %0b", cmp_mismatch, expect_mismatch));
      if (cmp_vote !== (expect_mismatch ? RDD_VOTE_SPLIT : RDD_VOTE_EQUAL) ||
          cmp_vote_core !== RDD_CORE_MAIN)
        fail($sformatf("vote %0d core %0d for a two-core compare", cmp_vote, cmp_vote_core));
      if (!c.split && after_switch_left > 0) begin
        n_after_switch++;
        after_switch_left--;
      end
      if (main_sig_held !== m.sig)
        fail($sformatf("main signature %h, model %h", main_sig_held, m.sig));
      if (u_dut.rdd_sig_chk_sig_r4 !== c.sig)
        fail($sformatf("checker signature %h, model %h", u_dut.rdd_sig_chk_sig_r4, c.sig));
      n_compare++;
      if (differ) n_mismatch++;
    end else if (expect_test) begin
      void'(test_queue.pop_front());
      if (!(cmp_valid && cmp_test && cmp_mismatch)) fail("self-test compare missing");
      if (cmp_vote !== RDD_VOTE_SPLIT) fail("self-test compare is not reported as no majority");
      if (cmp_tag !== '0) fail("self-test compare carries a nonzero tag");
      n_test++;
    end else begin
      if (cmp_valid || cmp_test || cmp_mismatch) fail("unexpected signature compare");
      if (cmp_vote !== RDD_VOTE_EQUAL) fail("vote without a compare");
    end
  endtask

  // Model step for the cycle that just ended
  task automatic model_cycle();
    logic [63:0] sig;
    bit sig_dirty;
    bit unused_dirty;

    if (discard) begin
      main_state = RDD_CRC_SEED;
      chk_state  = RDD_CRC_SEED;
      chk_dirty  = 0;
      while (main_queue.size() > 0 && main_queue[$].cycle > cycle) begin
        void'(main_queue.pop_back());
        n_dropped++;
      end
      while (chk_queue.size() > 0 && chk_queue[$].cycle > cycle) void'(chk_queue.pop_back());
      while (test_queue.size() > 0 && test_queue[$] > cycle) void'(test_queue.pop_back());
      n_discard++;
    end else begin
      // The checker's records are left out in split mode
      logic [2*W-1:0] chk_taken = chk_rec;
      if (split) begin
        chk_taken[RDD_REC_VALID_BIT]   = 1'b0;
        chk_taken[W+RDD_REC_VALID_BIT] = 1'b0;
      end
      unused_dirty = 0;
      if (fold(main_state, unused_dirty, main_rec_prev, 2'b00, close, sig, sig_dirty))
        main_queue.push_back('{cycle + 2, sig, tag, 0, split});
      if (fold(chk_state, chk_dirty, chk_taken, chk_corrupt, close_prev, sig, sig_dirty))
        chk_queue.push_back('{cycle + 1, sig, tag_prev, sig_dirty, split});
      if (sig_test) test_queue.push_back(cycle + RDD_SIG_TEST_LAT);
    end

    main_rec_prev = main_rec;
    close_prev = discard ? RDD_CLOSE_NONE : close;
    tag_prev = tag;
  endtask

  // One clock: check, step the model, then drive the next cycle
  task automatic tick(input bit records, input bit closes, input bit do_discard, input bit do_test);
    logic [2*W-1:0] rec;
    logic [2*W-1:0] lagged;
    logic [1:0] corrupt;
    logic [1:0] code;
    int roll;
    int flip;

    @(posedge clk);
    lagged = main_rec_prev;
    if (rst_n) begin
      check_outputs();
      model_cycle();
      // The main signature is final one cycle before its compare
      main_sig_held = u_dut.rdd_sig_main_sig_r3;
    end else begin
      if (cmp_valid || cmp_test) fail("compare during reset");
      model_reset();
    end
    cycle++;

    rec = '0;
    if (records && ($urandom % 100) < record_percent) begin
      rec[W-1:0] = random_lane();
      rec[RDD_REC_VALID_BIT] = 1'b1;
      if (($urandom % 100) < 60) begin
        rec[2*W-1:W] = random_lane();
        rec[W+RDD_REC_VALID_BIT] = 1'b1;
      end
    end

    // Close for the record now in r1, which reaches r2 next cycle
    code = RDD_CLOSE_NONE;
    roll = $urandom % 100;
    if (closes) begin
      if (main_rec[W+RDD_REC_VALID_BIT]) begin
        if (roll < close_percent / 2) code = RDD_CLOSE_L0;
        else if (roll < close_percent) code = RDD_CLOSE_L1;
      end else if (main_rec[RDD_REC_VALID_BIT]) begin
        if (roll < close_percent) code = RDD_CLOSE_L0;
      end else if (roll < empty_percent) begin
        code = RDD_CLOSE_EMPTY;
      end
    end
    case (code)
      RDD_CLOSE_L0: begin
        n_l0++;
        if (main_rec[W+RDD_REC_VALID_BIT]) n_l0_restart++;
      end
      RDD_CLOSE_L1: n_l1++;
      RDD_CLOSE_EMPTY: n_empty++;
      default: ;
    endcase

    // Checker stream two cycles behind, with a flipped bit now and then. In split mode the
    // checker retires a program of its own, and nothing while halted.
    corrupt = 2'b00;
    if (split_next) begin
      lagged = '0;
      if (records && ($urandom % 100) < 60) begin
        lagged[W-1:0] = random_lane();
        lagged[RDD_REC_VALID_BIT] = 1'b1;
        if (($urandom % 100) < 50) begin
          lagged[2*W-1:W] = random_lane();
          lagged[W+RDD_REC_VALID_BIT] = 1'b1;
        end
      end
    end
    for (int lane = 0; lane < 2 && !split_next; lane++) begin
      if (lagged[lane*W+RDD_REC_VALID_BIT] && ($urandom % 1000) < corrupt_permille) begin
        flip = lane * W + ($urandom % CW);
        lagged[flip] = ~lagged[flip];
        corrupt[lane] = 1'b1;
        n_corrupt++;
      end
    end

    main_rec <= rec;
    chk_rec <= lagged;
    chk_corrupt <= corrupt;
    close <= code;
    if (code != RDD_CLOSE_NONE) begin
      tag <= next_tag;
      next_tag = next_tag + 1'b1;
    end
    discard  <= do_discard;
    sig_test <= do_test;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick(1, 1, 0, 0);
  endtask

  // Let both streams drain with no close
  task automatic drain(input int cycles);
    repeat (cycles) tick(0, 0, 0, 0);
  endtask

  // Self-test with an open interval on both sides of it
  task automatic self_test_episode();
    int gap = $urandom % 4;
    drain(gap);
    tick(0, 0, 0, 1);
    drain(6 + $urandom % 3);
  endtask

  // Discard with a close in flight or an open interval, then restart
  task automatic discard_episode(input int delay);
    if (delay < 0) begin
      // Empty close in the discard cycle, both streams already quiet
      drain(3);
      empty_percent = 100;
      tick(0, 1, 1, 0);
      empty_percent = 5;
    end else begin
      record_percent = 100;
      tick(1, 1, 0, 0);
      record_percent = 70;
      close_percent  = 100;
      tick(0, 1, 0, 0);
      close_percent = 20;
      drain(delay);
      tick(0, 0, 1, 0);
    end
    drain(4);
  endtask

  // A switch: the pair halts and every pending interval resolves, the discard, a drain wait,
  // the mode change at the end of D, and the restore before the resume
  task automatic switch_episode(input bit to_split);
    drain(3 + $urandom % 4);
    tick(0, 0, 1, 0);
    drain($urandom % 4);
    split <= to_split;
    split_next = to_split;
    drain(2 + $urandom % 3);
    n_switch++;
    if (!to_split) after_switch_left = 20;
  endtask

  initial begin
    void'($urandom(32'd20250611));
    if (crc_bytes(64'hFFFF_FFFF_FFFF_FFFF, "123456789") != CHECK_123456789)
      fail("reference CRC model disagrees with the CRC-64 check value");
    model_reset();
    next_tag = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Short intervals, clean checker
    run(1500);

    // Short intervals, corrupted checker records
    corrupt_permille = 15;
    run(2500);

    // Long intervals with self-tests in the middle
    corrupt_permille = 0;
    close_percent = 2;
    empty_percent = 1;
    for (int k = 0; k < 12; k++) begin
      run(40 + $urandom % 60);
      self_test_episode();
      if (k % 3 == 2) corrupt_permille = 20;
      else corrupt_permille = 0;
    end
    corrupt_permille = 0;
    close_percent = 20;
    empty_percent = 5;
    run(200);

    // Discards: close dropped in flight, and after the compare
    for (int k = 0; k < 16; k++) begin
      run(30 + $urandom % 40);
      discard_episode(k % 5 - 1);
    end

    // Discard with an open interval and no close
    for (int k = 0; k < 6; k++) begin
      close_percent = 1;
      run(50);
      drain(2);
      tick(0, 0, 1, 0);
      close_percent = 20;
      drain(3);
    end

    // Back-to-back closes and empty closes
    close_percent = 100;
    empty_percent = 100;
    run(300);
    close_percent = 20;
    empty_percent = 5;

    // Reset in mid-traffic
    for (int k = 0; k < 3; k++) begin
      run(100 + $urandom % 100);
      rst_n <= 1'b0;
      main_rec <= '0;
      chk_rec <= '0;
      close <= RDD_CLOSE_NONE;
      repeat (3) @(posedge clk);
      model_reset();
      rst_n <= 1'b1;
      n_reset++;
      run(150);
    end

    corrupt_permille = 10;
    run(1000);
    drain(8);

    // Split mode: every close is a match at the lockstep compare cycle, whatever the checker
    // retires, and after the switch back both accumulators start from the discard
    for (int k = 0; k < 8; k++) begin
      corrupt_permille = 0;
      run(50 + $urandom % 50);
      switch_episode(1);
      close_percent = (k % 2) ? 2 : 20;
      run(300 + $urandom % 200);
      close_percent = 20;
      switch_episode(0);
      corrupt_permille = (k % 3 == 0) ? 30 : 0;
      run(150);
    end
    corrupt_permille = 0;
    drain(8);

    $display("compares %0d, mismatches %0d, self-tests %0d, corrupted records %0d", n_compare,
             n_mismatch, n_test, n_corrupt);
    $display("closes L0 %0d (restart %0d), L1 %0d, empty %0d; discards %0d, dropped %0d", n_l0,
             n_l0_restart, n_l1, n_empty, n_discard, n_dropped);
    $display("split mode: matches %0d (signatures differing %0d), switches %0d, compares after %0d",
             n_split_match, n_split_differ, n_switch, n_after_switch);
    if (n_compare < 1000 || n_mismatch < 30 || n_test != 12 || n_l0_restart < 100 ||
        n_empty < 50 || n_dropped < 3 || n_reset != 3 || n_split_match < 250 ||
        n_split_differ < 250 || n_switch != 16 || n_after_switch < 100)
      fail("stimulus did not reach every case");
    $display("TEST PASSED");
    $finish;
  end

endmodule
