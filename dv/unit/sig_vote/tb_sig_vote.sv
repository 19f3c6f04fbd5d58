// Unit test of the triple-build signature vote of rdd_sig against bit-serial CRC models
`timescale 1ns / 1ps
module tb_sig_vote;

  `include "rdd_defs.vh"

  localparam W = RDD_REC_W;
  localparam CW = RDD_CRC_REC_W;
  localparam [63:0] CHECK_123456789 = 64'h9D13_A61C_0E5B_0FF5;

  // Ways one record can be corrupted on its way to the cores' ports
  typedef enum int {
    CLEAN,
    FLIP_MAIN,
    FLIP_CHK,
    FLIP_THIRD,
    FLIP_TRAIL_ALIKE,
    FLIP_TRAIL_APART
  } flip_t;

  typedef struct {
    int cycle;
    logic [63:0] sig;
    logic [RDD_TAG_W-1:0] tag;
    bit dirty;
  } entry_t;

  typedef struct {
    int cycle;
    logic [1:0] core;
  } test_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // DUT inputs, driven with nonblocking assignments at the clock edge
  logic [2*W-1:0] main_rec = '0;
  logic [2*W-1:0] chk_rec = '0;
  logic [2*W-1:0] third_rec = '0;
  logic [2:0] rec_dirty = '0;
  logic [1:0] close = RDD_CLOSE_NONE;
  logic [RDD_TAG_W-1:0] tag = '0;
  logic discard = 1'b0;
  logic sig_test = 1'b0;
  logic [RDD_CORE_W-1:0] sig_test_core = RDD_CORE_CHK;
  logic mask_valid = 1'b0;
  logic [RDD_CORE_W-1:0] mask_core = RDD_CORE_CHK;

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
      .stg_third_rec_r1(third_rec),
      .ivl_close_r2(close),
      .ivl_close_tag_r2(tag),
      .rbk_discard(discard),
      .stc_sig_test(sig_test),
      .stc_sig_test_core(sig_test_core),
      .err_mask_valid(mask_valid),
      .err_mask_core(mask_core),
      .rbk_split_q(1'b0),
      .sig_cmp_valid(cmp_valid),
      .sig_cmp_mismatch(cmp_mismatch),
      .sig_cmp_test(cmp_test),
      .sig_cmp_tag(cmp_tag),
      .sig_cmp_vote(cmp_vote),
      .sig_cmp_vote_core(cmp_vote_core)
  );

  // Model: one accumulator per core, each a queue of the signatures it closed
  int cycle = 0;
  logic [63:0] main_sig_held;
  logic [63:0] chk_sig_held;

  // Cycles in which a signature vote is due, counted from the third core's port
  int vote_due[$];
  logic [63:0] state[3];
  bit dirty[3];
  entry_t queue[3][$];
  test_t test_queue[$];
  logic [2*W-1:0] main_rec_prev;
  logic [1:0] close_prev;
  logic [1:0] close_prev2;
  logic [RDD_TAG_W-1:0] tag_prev;
  logic [RDD_TAG_W-1:0] tag_prev2;
  logic [RDD_TAG_W-1:0] next_tag;

  // Records on their way to the trailing cores, newest first
  logic [2*W-1:0] lag[3];
  flip_t lag_flip[3];
  int lag_position[3];
  int lag_other[3];

  // Stimulus controls
  int record_percent = 70;
  int close_percent = 20;
  int empty_percent = 5;
  int flip_permille = 0;
  flip_t flip_kind = CLEAN;

  // Coverage counts
  int n_vote[4] = '{0, 0, 0, 0};
  int n_trail[3] = '{0, 0, 0};
  int n_masked[4] = '{0, 0, 0, 0};
  int n_test[3] = '{0, 0, 0};
  int n_close[4] = '{0, 0, 0, 0};
  int n_dropped = 0;
  int n_discard = 0;
  int n_reset = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, reason);
  endtask

  function automatic logic [63:0] crc_bits(input logic [63:0] crc, input logic [CW-1:0] data);
    for (int i = CW - 1; i >= 0; i--) begin
      logic feedback = crc[63] ^ data[i];
      crc = {crc[62:0], 1'b0} ^ (feedback ? RDD_CRC_POLY : 64'd0);
    end
    return crc;
  endfunction

  function automatic logic [63:0] crc_text(input logic [63:0] crc, input string text);
    for (int b = 0; b < text.len(); b++) begin
      for (int i = 7; i >= 0; i--) begin
        logic feedback = crc[63] ^ text[b][i];
        crc = {crc[62:0], 1'b0} ^ (feedback ? RDD_CRC_POLY : 64'd0);
      end
    end
    return crc;
  endfunction

  function automatic logic [W-1:0] random_lane();
    logic [W-1:0] lane;
    for (int i = 0; i < W / 32; i++) lane[i*32+:32] = $urandom;
    return lane;
  endfunction

  // One accumulator step of core k; returns 1 and the signature when the close produced one
  function automatic bit fold(input int k, input logic [2*W-1:0] rec, input bit rec_is_dirty,
                              input logic [1:0] code, output logic [63:0] sig,
                              output bit sig_dirty);
    bit v0 = rec[RDD_REC_VALID_BIT];
    bit v1 = rec[W+RDD_REC_VALID_BIT];
    sig = '0;
    sig_dirty = 0;
    if (code == RDD_CLOSE_EMPTY) begin
      sig = state[k];
      sig_dirty = dirty[k];
      state[k] = RDD_CRC_SEED;
      dirty[k] = 0;
      return 1;
    end
    if (v0) state[k] = crc_bits(state[k], rec[CW-1:0]);
    if (v0 || v1) dirty[k] |= rec_is_dirty;
    if (code == RDD_CLOSE_L0) begin
      sig = state[k];
      sig_dirty = dirty[k];
      state[k] = RDD_CRC_SEED;
      dirty[k] = v1 && rec_is_dirty;
    end
    if (v1) state[k] = crc_bits(state[k], rec[W+CW-1:W]);
    if (code == RDD_CLOSE_L1) begin
      sig = state[k];
      sig_dirty = dirty[k];
      state[k] = RDD_CRC_SEED;
      dirty[k] = 0;
    end
    return code != RDD_CLOSE_NONE;
  endfunction

  // Vote of three signatures, leaving out a masked core
  function automatic void vote_of(input logic [63:0] sig[3], input bit masked,
                                  input logic [1:0] masked_core, output logic [1:0] outcome,
                                  output logic [1:0] core);
    core = RDD_CORE_MAIN;
    if (masked) begin
      int a = (masked_core == RDD_CORE_MAIN) ? RDD_CORE_CHK : RDD_CORE_MAIN;
      int b = (masked_core == RDD_CORE_THIRD) ? RDD_CORE_CHK : RDD_CORE_THIRD;
      outcome = (sig[a] == sig[b]) ? RDD_VOTE_EQUAL : RDD_VOTE_SPLIT;
    end else if (sig[0] == sig[1] && sig[0] == sig[2]) begin
      outcome = RDD_VOTE_EQUAL;
    end else if (sig[0] == sig[1]) begin
      outcome = RDD_VOTE_TRAIL;
      core = RDD_CORE_THIRD;
    end else if (sig[0] == sig[2]) begin
      outcome = RDD_VOTE_TRAIL;
      core = RDD_CORE_CHK;
    end else if (sig[1] == sig[2]) begin
      outcome = RDD_VOTE_MAIN;
    end else begin
      outcome = RDD_VOTE_SPLIT;
    end
  endfunction

  task automatic model_reset();
    for (int k = 0; k < 3; k++) begin
      state[k] = RDD_CRC_SEED;
      dirty[k] = 0;
      queue[k].delete();
      lag[k] = '0;
      lag_flip[k] = CLEAN;
      lag_position[k] = 0;
      lag_other[k] = 0;
    end
    test_queue.delete();
    vote_due.delete();
    main_rec_prev = '0;
    close_prev = RDD_CLOSE_NONE;
    close_prev2 = RDD_CLOSE_NONE;
    tag_prev = '0;
    tag_prev2 = '0;
  endtask

  // Outputs of the cycle that just ended
  task automatic check_outputs();
    bit expect_close = queue[0].size() > 0 && queue[0][0].cycle == cycle;
    bit expect_test = test_queue.size() > 0 && test_queue[0].cycle == cycle;
    bit due = vote_due.size() > 0 && vote_due[0] == cycle;
    bit voted = cmp_valid && !cmp_test;

    // Every vote output of a close in T+2 and in no other cycle
    if (due) void'(vote_due.pop_front());
    if (due && !voted) fail("no signature vote in T+2 of the third core's last record");
    if (voted && !due) fail("signature vote outside T+2 of the third core's last record");
    for (int k = 0; k < 3; k++) begin
      if (queue[k].size() > 0 && queue[k][0].cycle < cycle)
        fail($sformatf("signature of core %0d left behind", k));
      if ((queue[k].size() > 0 && queue[k][0].cycle == cycle) != expect_close)
        fail("model accumulators out of step");
    end
    if (expect_close && expect_test) fail("stimulus put a close on the self-test");
    if (expect_close) begin
      entry_t e[3];
      logic [63:0] sig[3];
      logic [1:0] outcome;
      logic [1:0] core;
      for (int k = 0; k < 3; k++) begin
        e[k]   = queue[k].pop_front();
        sig[k] = e[k].sig;
      end
      if (!e[0].dirty && !e[1].dirty && !e[2].dirty && (sig[0] != sig[1] || sig[0] != sig[2]))
        fail("model streams differ without a corrupted record");
      vote_of(sig, mask_valid, mask_core, outcome, core);
      if (!cmp_valid || cmp_test) fail("missing signature compare");
      if (cmp_tag !== e[0].tag) fail($sformatf("tag %0d, expected %0d", cmp_tag, e[0].tag));
      if (main_sig_held !== sig[0])
        fail($sformatf("main signature %h, model %h", main_sig_held, sig[0]));
      if (chk_sig_held !== sig[1])
        fail($sformatf("checker signature %h, model %h", chk_sig_held, sig[1]));
      if (u_dut.g_vote.rdd_sig_third_sig_r5 !== sig[2])
        fail($sformatf("third signature %h, model %h", u_dut.g_vote.rdd_sig_third_sig_r5, sig[2]));
      if (cmp_vote !== outcome || (outcome == RDD_VOTE_TRAIL && cmp_vote_core !== core))
        fail($sformatf(
             "vote %0d core %0d, model %0d core %0d", cmp_vote, cmp_vote_core, outcome, core));
      if (cmp_mismatch !== (outcome == RDD_VOTE_MAIN || outcome == RDD_VOTE_SPLIT))
        fail($sformatf("mismatch %0b for vote %0d", cmp_mismatch, outcome));
      if (mask_valid) n_masked[outcome]++;
      else n_vote[outcome]++;
      if (!mask_valid && outcome == RDD_VOTE_TRAIL) n_trail[core]++;
    end else if (expect_test) begin
      test_t t = test_queue.pop_front();
      logic [1:0] outcome = (t.core == RDD_CORE_MAIN) ? RDD_VOTE_MAIN : RDD_VOTE_TRAIL;
      if (!(cmp_valid && cmp_test)) fail("self-test compare missing");
      if (cmp_tag !== '0) fail("self-test compare carries a nonzero tag");
      if (cmp_vote !== outcome || (outcome == RDD_VOTE_TRAIL && cmp_vote_core !== t.core))
        fail($sformatf("self-test of core %0d: vote %0d core %0d", t.core, cmp_vote, cmp_vote_core
             ));
      if (cmp_mismatch !== (t.core == RDD_CORE_MAIN))
        fail($sformatf("self-test of core %0d: mismatch %0b", t.core, cmp_mismatch));
      n_test[t.core]++;
    end else begin
      if (cmp_valid || cmp_test || cmp_mismatch || cmp_vote !== RDD_VOTE_EQUAL ||
          cmp_vote_core !== RDD_CORE_MAIN)
        fail("unexpected signature compare");
    end
  endtask

  // Model step for the cycle that just ended
  task automatic model_cycle();
    logic [63:0] sig;
    bit sig_dirty;

    if (discard) begin
      // Trailing records still on their way were folded by the main core before the discard, so
      // the first interval after it may differ on a trailing core
      for (int k = 0; k < 3; k++) begin
        state[k] = RDD_CRC_SEED;
        dirty[k] = (k != RDD_CORE_MAIN);
        while (queue[k].size() > 0 && queue[k][$].cycle > cycle) begin
          void'(queue[k].pop_back());
          if (k == 0) n_dropped++;
        end
      end
      while (test_queue.size() > 0 && test_queue[$].cycle > cycle) void'(test_queue.pop_back());
      n_discard++;
    end else begin
      // Main folds in r2 with the close, the checker one cycle and the third core two cycles later
      if (fold(0, main_rec_prev, 1'b0, close, sig, sig_dirty))
        queue[0].push_back('{cycle + 3, sig, tag, sig_dirty});
      if (fold(1, chk_rec, rec_dirty[1], close_prev, sig, sig_dirty))
        queue[1].push_back('{cycle + 2, sig, tag_prev, sig_dirty});
      if (fold(2, third_rec, rec_dirty[2], close_prev2, sig, sig_dirty))
        queue[2].push_back('{cycle + 1, sig, tag_prev2, sig_dirty});
      // Test latency of the triple build
      if (sig_test) test_queue.push_back('{cycle + RDD_SIG_TEST_LAT, sig_test_core});
    end

    main_rec_prev = main_rec;
    close_prev2 = discard ? RDD_CLOSE_NONE : close_prev;
    close_prev = discard ? RDD_CLOSE_NONE : close;
    tag_prev2 = tag_prev;
    tag_prev = tag;
  endtask

  function automatic logic [2*W-1:0] flip_lane_bit(input logic [2*W-1:0] rec, input int lane,
                                                   input int position);
    rec[lane*W+position] = ~rec[lane*W+position];
    return rec;
  endfunction

  // One clock: check, step the model, then drive the next cycle
  task automatic tick(input bit records, input bit closes, input bit do_discard, input bit do_test,
                      input logic [1:0] test_core = RDD_CORE_CHK);
    logic [2*W-1:0] rec;
    logic [2*W-1:0] main_out;
    logic [2*W-1:0] chk_out;
    logic [2*W-1:0] third_out;
    logic [2:0] dirty_out;
    flip_t flip;
    logic [1:0] code;
    int roll;
    int lane;
    int position;
    int other;

    @(posedge clk);
    if (rst_n) begin
      check_outputs();
      model_cycle();
      // The main and checker signatures are voted one cycle after they are final
      main_sig_held = u_dut.g_vote.rdd_sig_main_sig_r4;
      chk_sig_held  = u_dut.rdd_sig_chk_sig_r4;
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
    n_close[code]++;

    // The record now in r1 was on the main port last cycle, and its third-core copy is on its port
    // two cycles from now (T). An empty close decided now has the same T. Either is voted in T+2,
    // which is the check three ticks on. A discard drops every vote not yet out.
    if (do_discard) begin
      while (vote_due.size() > 0 && vote_due[$] > cycle) void'(vote_due.pop_back());
    end else if (code != RDD_CLOSE_NONE) begin
      vote_due.push_back(cycle + 3);
    end

    // Corruption of the new record, applied to each core's copy as it reaches that port
    flip = CLEAN;
    if (rec[RDD_REC_VALID_BIT] && ($urandom % 1000) < flip_permille) begin
      flip = (flip_kind == CLEAN) ? flip_t'(1 + $urandom % 5) : flip_kind;
    end
    lane = (rec[W+RDD_REC_VALID_BIT] && $urandom % 2) ? 1 : 0;
    position = $urandom % CW;
    other = (position + 1 + $urandom % (CW - 1)) % CW;

    main_out = rec;
    if (flip == FLIP_MAIN) main_out = flip_lane_bit(rec, lane, position);

    // The checker's copy is the record of two cycles before, the third core's of three
    chk_out   = lag[1];
    third_out = lag[2];
    dirty_out = 3'b000;
    if (lag_flip[1] inside {FLIP_CHK, FLIP_TRAIL_ALIKE, FLIP_TRAIL_APART}) begin
      chk_out = flip_lane_bit(chk_out, 0, lag_position[1]);
      dirty_out[1] = 1'b1;
    end
    if (lag_flip[2] inside {FLIP_THIRD, FLIP_TRAIL_ALIKE}) begin
      third_out = flip_lane_bit(third_out, 0, lag_position[2]);
      dirty_out[2] = 1'b1;
    end
    if (lag_flip[2] == FLIP_TRAIL_APART) begin
      third_out = flip_lane_bit(third_out, 0, lag_other[2]);
      dirty_out[2] = 1'b1;
    end

    // The main flip counts as dirty on the trailing copies, which hold the original
    dirty_out[1] |= (lag_flip[1] == FLIP_MAIN);
    dirty_out[2] |= (lag_flip[2] == FLIP_MAIN);

    for (int k = 2; k > 0; k--) begin
      lag[k] = lag[k-1];
      lag_flip[k] = lag_flip[k-1];
      lag_position[k] = lag_position[k-1];
      lag_other[k] = lag_other[k-1];
    end
    lag[0] = rec;
    lag_flip[0] = flip;
    lag_position[0] = position;
    lag_other[0] = other;

    main_rec <= main_out;
    chk_rec <= chk_out;
    third_rec <= third_out;
    rec_dirty <= dirty_out;
    close <= code;
    if (code != RDD_CLOSE_NONE) begin
      tag <= next_tag;
      next_tag = next_tag + 1'b1;
    end
    discard <= do_discard;
    sig_test <= do_test;
    sig_test_core <= test_core;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick(1, 1, 0, 0);
  endtask

  // Let every stream drain with no close
  task automatic drain(input int cycles);
    repeat (cycles) tick(0, 0, 0, 0);
  endtask

  // Self-test of one core with an open interval on both sides of it
  task automatic self_test_episode(input logic [1:0] core);
    drain($urandom % 4);
    tick(0, 0, 0, 1, core);
    drain(7 + $urandom % 3);
  endtask

  // Discard with a close in flight at each stage, or an empty close in the discard cycle
  task automatic discard_episode(input int delay);
    if (delay < 0) begin
      drain(4);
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
    drain(5);
  endtask

  initial begin
    void'($urandom(32'd20250712));
    if (crc_text(RDD_CRC_SEED, "123456789") != CHECK_123456789)
      fail("reference CRC model disagrees with the CRC-64 check value");
    model_reset();
    next_tag = '0;

    // Reset starts with a falling edge, so the asynchronous reset takes effect
    #1 rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Clean streams, short intervals
    run(1000);

    // One kind of corruption at a time, then all mixed
    for (int kind = FLIP_MAIN; kind <= FLIP_TRAIL_APART; kind++) begin
      flip_kind = flip_t'(kind);
      flip_permille = 40;
      run(600);
    end
    flip_kind = CLEAN;
    run(1500);
    flip_permille = 0;
    drain(6);

    // Checker masked, then third core masked, with every kind of corruption
    for (int masked = RDD_CORE_CHK; masked <= RDD_CORE_THIRD; masked++) begin
      mask_core  <= masked[RDD_CORE_W-1:0];
      mask_valid <= 1'b1;
      flip_permille = 40;
      run(1200);
      flip_permille = 0;
      drain(6);
      mask_valid <= 1'b0;
      run(100);
    end

    // Mask moving during traffic
    flip_permille = 30;
    for (int k = 0; k < 40; k++) begin
      mask_valid <= ($urandom % 3 == 0);
      mask_core  <= ($urandom % 2) ? RDD_CORE_CHK : RDD_CORE_THIRD;
      run(5 + $urandom % 40);
    end
    mask_valid <= 1'b0;
    flip_permille = 0;
    drain(6);

    // Self-test of every accumulator inside long intervals
    close_percent = 2;
    empty_percent = 1;
    for (int k = 0; k < 12; k++) begin
      run(40 + $urandom % 60);
      self_test_episode(k % 3);
      flip_permille = (k % 4 == 3) ? 20 : 0;
    end
    flip_permille = 0;
    close_percent = 20;
    empty_percent = 5;
    run(200);

    // Discards: a close dropped at each stage in flight, and after its compare
    for (int k = 0; k < 20; k++) begin
      run(30 + $urandom % 40);
      discard_episode(k % 6 - 1);
    end

    // Back-to-back closes and empty closes with corruption
    close_percent = 100;
    empty_percent = 100;
    flip_permille = 30;
    run(400);
    close_percent = 20;
    empty_percent = 5;

    // Reset in mid-traffic
    for (int k = 0; k < 3; k++) begin
      run(100 + $urandom % 100);
      rst_n <= 1'b0;
      main_rec <= '0;
      chk_rec <= '0;
      third_rec <= '0;
      close <= RDD_CLOSE_NONE;
      repeat (3) @(posedge clk);
      model_reset();
      rst_n <= 1'b1;
      n_reset++;
      run(150);
    end

    run(1000);
    flip_permille = 0;
    drain(8);

    $display("votes equal %0d, trailing %0d (checker %0d, third %0d), main %0d, no majority %0d",
             n_vote[0], n_vote[1], n_trail[1], n_trail[2], n_vote[2], n_vote[3]);
    $display("masked votes equal %0d, no majority %0d; self-tests %0d %0d %0d", n_masked[0],
             n_masked[3], n_test[0], n_test[1], n_test[2]);
    $display("closes L0 %0d, L1 %0d, empty %0d; discards %0d, dropped %0d", n_close[1], n_close[2],
             n_close[3], n_discard, n_dropped);
    if (n_vote[0] < 500 || n_trail[1] < 30 || n_trail[2] < 30 || n_vote[2] < 30 ||
        n_vote[3] < 10 || n_masked[0] < 100 || n_masked[3] < 30 || n_masked[1] != 0 ||
        n_masked[2] != 0 || n_test[0] != 4 || n_test[1] != 4 || n_test[2] != 4 ||
        n_close[3] < 50 || n_dropped < 5 || n_reset != 3)
      fail("stimulus did not reach every case");
    $display("TEST PASSED");
    $finish;
  end

endmodule
