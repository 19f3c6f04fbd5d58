// Unit test of the triple-build output vote of rdd_cmp against a model of the vote table
`timescale 1ns / 1ps
module tb_cmp_vote;

  `include "rdd_defs.vh"

  localparam W = RDD_CMP_W;

  // The unit leaves reset one clock after its rst_n rises
  localparam RESET_STAGE = 1;
  localparam G = RDD_CMP_GROUPS;
  localparam int GroupLsb[G] = '{
      RDD_CMP_AR_LSB,
      RDD_CMP_AW_LSB,
      RDD_CMP_W_LSB,
      RDD_CMP_RESP_LSB,
      RDD_CMP_RET_LSB,
      RDD_CMP_ACK_LSB,
      RDD_CMP_INV_LSB
  };
  localparam int GroupW[G] = '{
      RDD_CMP_AR_W,
      RDD_CMP_AW_W,
      RDD_CMP_W_W,
      RDD_CMP_RESP_W,
      RDD_CMP_RET_W,
      RDD_CMP_ACK_W,
      RDD_CMP_INV_W
  };

  // Ways a group's copies can differ in one cycle
  typedef enum int {
    SAME,
    DIFF_MAIN,
    DIFF_CHK,
    DIFF_THIRD,
    DIFF_ALL,
    DIFF_TWO_ALIKE
  } shape_t;

  // One cycle's inputs as the model sees them
  typedef struct {
    logic [W-1:0] main;
    logic [W-1:0] chk;
    logic [W-1:0] third;
    bit primed;
    bit mask_valid;
    logic [1:0] mask_core;
  } cycle_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic [W-1:0] main_vec = '0;
  logic [W-1:0] chk_vec = '0;
  logic [W-1:0] third_vec = '0;
  logic [G-1:0] inject = '0;
  logic [RDD_CORE_W-1:0] inject_core = RDD_CORE_CHK;
  logic mask_valid = 1'b0;
  logic [RDD_CORE_W-1:0] mask_core = RDD_CORE_CHK;

  wire [G-1:0] mismatch;
  wire [G-1:0] main_out;
  wire [1:0] vote;
  wire [RDD_CORE_W-1:0] vote_core;

  rdd_cmp u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .stg_cmp_main_h2(main_vec),
      .stg_cmp_chk(chk_vec),
      .stg_cmp_third(third_vec),
      .stc_cmp_inject(inject),
      .stc_cmp_inject_core(inject_core),
      .err_vote_mask_valid(mask_valid),
      .err_mask_core(mask_core),
      .rbk_split_q(1'b0),
      .cmp_mismatch_q(mismatch),
      .cmp_main_out_q(main_out),
      .cmp_vote_q(vote),
      .cmp_vote_core_q(vote_core)
  );

  int cycle = 0;
  int since_reset = 0;
  cycle_t history[$];

  // Coverage counts
  int n_vote[4] = '{0, 0, 0, 0};
  int n_trail_chk = 0;
  int n_trail_third = 0;
  int n_masked_split = 0;
  int n_masked_equal = 0;
  int n_inject[3] = '{0, 0, 0};
  int n_priming_hidden = 0;
  int n_reset = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, reason);
  endtask

  function automatic logic [W-1:0] group_field(input logic [W-1:0] vec, input int g);
    logic [W-1:0] field = '0;
    for (int b = 0; b < GroupW[g]; b++) field[b] = vec[GroupLsb[g]+b];
    return field;
  endfunction

  // Vote of one group: 0 equal, 1 trailing core named in core, 2 main outvoted, 3 no majority
  function automatic void group_vote(input cycle_t c, input int g, output logic [1:0] outcome,
                                     output logic [1:0] core);
    logic [W-1:0] m = group_field(c.main, g);
    logic [W-1:0] k = group_field(c.chk, g);
    logic [W-1:0] t = group_field(c.third, g);
    core = RDD_CORE_MAIN;
    if (!c.primed) begin
      outcome = RDD_VOTE_EQUAL;
    end else if (c.mask_valid) begin
      // The masked core is left out and the pair left has no majority when it differs
      case (c.mask_core)
        RDD_CORE_CHK: outcome = (m == t) ? RDD_VOTE_EQUAL : RDD_VOTE_SPLIT;
        RDD_CORE_THIRD: outcome = (m == k) ? RDD_VOTE_EQUAL : RDD_VOTE_SPLIT;
        default: outcome = (k == t) ? RDD_VOTE_EQUAL : RDD_VOTE_SPLIT;
      endcase
    end else if (m == k && m == t) begin
      outcome = RDD_VOTE_EQUAL;
    end else if (m == k) begin
      outcome = RDD_VOTE_TRAIL;
      core = RDD_CORE_THIRD;
    end else if (m == t) begin
      outcome = RDD_VOTE_TRAIL;
      core = RDD_CORE_CHK;
    end else if (k == t) begin
      outcome = RDD_VOTE_MAIN;
    end else begin
      outcome = RDD_VOTE_SPLIT;
    end
  endfunction

  // Cycle outcome over all groups
  function automatic void cycle_vote(input cycle_t c, output logic [G-1:0] flags,
                                     output logic [G-1:0] out_flags, output logic [1:0] outcome,
                                     output logic [1:0] core);
    bit named[3] = '{0, 0, 0};
    bit split = 0;
    int count;
    for (int g = 0; g < G; g++) begin
      logic [1:0] group_outcome;
      logic [1:0] group_core;
      group_vote(c, g, group_outcome, group_core);
      flags[g] = group_outcome != RDD_VOTE_EQUAL;
      out_flags[g] = group_outcome == RDD_VOTE_MAIN || group_outcome == RDD_VOTE_SPLIT;
      case (group_outcome)
        RDD_VOTE_TRAIL: named[group_core] = 1;
        RDD_VOTE_MAIN: named[RDD_CORE_MAIN] = 1;
        RDD_VOTE_SPLIT: split = 1;
        default: ;
      endcase
    end
    count = named[0] + named[1] + named[2];
    core  = RDD_CORE_MAIN;
    if (split || count > 1) outcome = RDD_VOTE_SPLIT;
    else if (named[RDD_CORE_MAIN]) outcome = RDD_VOTE_MAIN;
    else if (count == 1) begin
      outcome = RDD_VOTE_TRAIL;
      core = named[RDD_CORE_CHK] ? RDD_CORE_CHK : RDD_CORE_THIRD;
    end else outcome = RDD_VOTE_EQUAL;
  endfunction

  // Outputs of the cycle that just ended, from the inputs of two cycles before and the mask of
  // the cycle after those
  task automatic check_outputs();
    cycle_t c;
    logic [G-1:0] flags;
    logic [G-1:0] out_flags;
    logic [1:0] outcome;
    logic [1:0] core;
    if (history.size() < 2) begin
      if (mismatch !== '0 || vote !== RDD_VOTE_EQUAL) fail("vote before two cycles of inputs");
      return;
    end
    c = history[history.size()-2];
    c.mask_valid = history[history.size()-1].mask_valid;
    c.mask_core = history[history.size()-1].mask_core;
    cycle_vote(c, flags, out_flags, outcome, core);
    if (mismatch !== flags) fail($sformatf("group flags %b, model %b", mismatch, flags));
    if (main_out !== out_flags) fail($sformatf("main-out flags %b, model %b", main_out, out_flags));
    if (vote !== outcome) fail($sformatf("vote %0d, model %0d", vote, outcome));
    if (outcome == RDD_VOTE_TRAIL && vote_core !== core)
      fail($sformatf("vote names core %0d, model %0d", vote_core, core));
    n_vote[outcome]++;
    if (outcome == RDD_VOTE_TRAIL && core == RDD_CORE_CHK) n_trail_chk++;
    if (outcome == RDD_VOTE_TRAIL && core == RDD_CORE_THIRD) n_trail_third++;
    if (c.mask_valid && outcome == RDD_VOTE_SPLIT) n_masked_split++;
    if (c.mask_valid && outcome == RDD_VOTE_EQUAL && c.primed) begin
      for (int g = 0; g < G; g++) begin
        if (group_field(
                c.main, g
            ) != group_field(
                c.chk, g
            ) || group_field(
                c.main, g
            ) != group_field(
                c.third, g
            )) begin
          n_masked_equal++;
          break;
        end
      end
    end
  endtask

  // Copies of the cycle as the comparator must see them, with the injected valid flips
  function automatic cycle_t applied();
    cycle_t c;
    logic [W-1:0] flips = '0;
    c.main = main_vec;
    c.chk = chk_vec;
    c.third = third_vec;
    c.primed = since_reset >= RESET_STAGE + RDD_CORES;
    c.mask_valid = mask_valid;
    c.mask_core = mask_core;
    for (int g = 0; g < G; g++) flips[GroupLsb[g]] = inject[g];
    if (c.primed) begin
      case (inject_core)
        RDD_CORE_MAIN: c.main ^= flips;
        RDD_CORE_CHK: c.chk ^= flips;
        RDD_CORE_THIRD: c.third ^= flips;
        default: ;
      endcase
      if (inject != '0 && inject_core <= RDD_CORE_THIRD) n_inject[inject_core]++;
    end else if (main_vec != chk_vec || main_vec != third_vec) begin
      n_priming_hidden++;
    end
    return c;
  endfunction

  // Random compare vector, payload zero while a group's valid is low
  function automatic logic [W-1:0] random_vec();
    logic [W-1:0] vec;
    for (int i = 0; i < W; i += 32) vec[i+:32] = $urandom;
    for (int g = 0; g < G; g++) begin
      if ($urandom % 3 == 0) begin
        for (int b = 0; b < GroupW[g]; b++) vec[GroupLsb[g]+b] = 1'b0;
      end else begin
        vec[GroupLsb[g]] = 1'b1;
      end
    end
    return vec;
  endfunction

  function automatic int random_bit(input int g);
    return GroupLsb[g] + ($urandom % GroupW[g]);
  endfunction

  // Copies of one cycle with each group given its shape
  task automatic drive(input shape_t shape[G]);
    logic [W-1:0] base = random_vec();
    logic [W-1:0] m = base;
    logic [W-1:0] k = base;
    logic [W-1:0] t = base;
    for (int g = 0; g < G; g++) begin
      int b = random_bit(g);
      int other = random_bit(g);
      case (shape[g])
        DIFF_MAIN: m[b] = ~m[b];
        DIFF_CHK: k[b] = ~k[b];
        DIFF_THIRD: t[b] = ~t[b];
        DIFF_TWO_ALIKE: begin
          k[b] = ~k[b];
          t[b] = ~t[b];
        end
        DIFF_ALL: begin
          // Two different flips, or one flip each side of a one-bit group
          if (GroupW[g] == 1) begin
            k[b] = ~k[b];
          end else begin
            while (other == b) other = random_bit(g);
            k[b] = ~k[b];
            t[other] = ~t[other];
          end
        end
        default: ;
      endcase
    end
    main_vec  <= m;
    chk_vec   <= k;
    third_vec <= t;
  endtask

  // One clock: check, record the inputs, then drive the next cycle
  task automatic tick(input shape_t shape[G]);
    @(posedge clk);
    if (rst_n) begin
      check_outputs();
      history.push_back(applied());
      if (history.size() > 4) void'(history.pop_front());
      since_reset++;
    end else begin
      if (mismatch !== '0 || vote !== RDD_VOTE_EQUAL || main_out !== '0)
        fail("vote outputs during reset");
      history.delete();
      since_reset = 0;
    end
    cycle++;
    drive(shape);
  endtask

  function automatic void all_same(output shape_t shape[G]);
    for (int g = 0; g < G; g++) shape[g] = SAME;
  endfunction

  task automatic quiet(input int cycles);
    shape_t shape[G];
    all_same(shape);
    repeat (cycles) tick(shape);
  endtask

  // Random shapes, a group differing with the given percentage
  task automatic random_cycles(input int cycles, input int percent);
    shape_t shape[G];
    repeat (cycles) begin
      for (int g = 0; g < G; g++) begin
        shape[g] = SAME;
        if ($urandom % 100 < percent) shape[g] = shape_t'(1 + $urandom % 5);
      end
      tick(shape);
    end
  endtask

  // Every group with one shape alone, spaced so each vote stands alone
  task automatic each_group(input shape_t one);
    shape_t shape[G];
    for (int g = 0; g < G; g++) begin
      all_same(shape);
      shape[g] = one;
      tick(shape);
      quiet(3);
    end
  endtask

  initial begin
    shape_t shape[G];
    shape_t kinds[5] = '{DIFF_MAIN, DIFF_CHK, DIFF_THIRD, DIFF_ALL, DIFF_TWO_ALIKE};
    void'($urandom(32'd20250711));

    // Reset starts with a falling edge, so the asynchronous reset takes effect
    #1 rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Differences in the first cycles after reset are not compared
    random_cycles(6, 60);
    quiet(4);

    // Each group with each core differing, all three differing and both trailing cores alike
    foreach (kinds[k]) each_group(kinds[k]);

    // Two groups in one cycle with every pair of shapes
    foreach (kinds[a]) begin
      foreach (kinds[b]) begin
        int first = $urandom % G;
        int second = (first + 1 + $urandom % (G - 1)) % G;
        all_same(shape);
        shape[first]  = kinds[a];
        shape[second] = kinds[b];
        tick(shape);
        quiet(2);
      end
    end

    // Masked checker, then masked third core, including the cycles the mask changes
    for (int masked = RDD_CORE_CHK; masked <= RDD_CORE_THIRD; masked++) begin
      mask_core <= masked[RDD_CORE_W-1:0];
      quiet(1);
      mask_valid <= 1'b1;
      foreach (kinds[k]) each_group(kinds[k]);
      random_cycles(200, 20);
      mask_valid <= 1'b0;
      random_cycles(3, 40);
      quiet(3);
    end

    // Injection into every core's copy of every group, alone and on top of a difference
    for (int core = RDD_CORE_MAIN; core <= RDD_CORE_THIRD; core++) begin
      inject_core <= core[RDD_CORE_W-1:0];
      for (int g = 0; g < G; g++) begin
        inject <= '0;
        inject[g] <= 1'b1;
        quiet(1);
        inject <= '0;
        quiet(3);
      end
      inject <= {G{1'b1}};
      random_cycles(20, 10);
      inject <= '0;
      quiet(3);
    end

    // Random traffic with the mask and injection moving
    for (int k = 0; k < 40; k++) begin
      mask_valid <= ($urandom % 4 == 0);
      mask_core <= ($urandom % 2) ? RDD_CORE_CHK : RDD_CORE_THIRD;
      inject <= ($urandom % 3 == 0) ? G'($urandom) : '0;
      inject_core <= RDD_CORE_W'($urandom % 3);
      random_cycles(1 + $urandom % 30, 15);
    end
    mask_valid <= 1'b0;
    inject <= '0;

    // Reset in mid-traffic, then differences and injection while the held copy fills
    for (int k = 0; k < 3; k++) begin
      random_cycles(50, 20);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      if (mismatch !== '0 || vote !== RDD_VOTE_EQUAL) fail("vote outputs during reset");
      history.delete();
      since_reset = 0;
      inject_core <= RDD_CORE_MAIN;
      inject <= {G{1'b1}};
      rst_n <= 1'b1;
      n_reset++;
      random_cycles(2, 80);
      inject <= '0;
      random_cycles(8, 80);
      quiet(3);
    end

    random_cycles(2000, 10);
    quiet(4);

    $display("votes equal %0d, trailing %0d (checker %0d, third %0d), main %0d, no majority %0d",
             n_vote[0], n_vote[1], n_trail_chk, n_trail_third, n_vote[2], n_vote[3]);
    $display("masked: no majority %0d, masked core alone differing %0d; injections %0d %0d %0d",
             n_masked_split, n_masked_equal, n_inject[0], n_inject[1], n_inject[2]);
    $display("differences hidden while priming %0d, resets %0d", n_priming_hidden, n_reset);
    if (n_trail_chk < 50 || n_trail_third < 50 || n_vote[2] < 50 || n_vote[3] < 200 ||
        n_masked_split < 50 || n_masked_equal < 20 || n_inject[0] < 7 || n_inject[1] < 7 ||
        n_inject[2] < 7 || n_priming_hidden < 6 || n_reset != 3)
      fail("stimulus did not reach every case");
    $display("TEST PASSED");
    $finish;
  end

endmodule
