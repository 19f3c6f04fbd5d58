// Unit test of the dual-build rdd_cmp around split mode, against a model of the compare window
`timescale 1ns / 1ps
module tb_cmp_split;

  `include "rdd_defs.vh"

  localparam W = RDD_CMP_W;
  localparam G = RDD_CMP_GROUPS;

  // The unit leaves reset one clock after its rst_n rises
  localparam RESET_STAGE = 1;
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

  // One output cycle as the model sees it: both copies, the injection and the mode
  typedef struct {
    logic [W-1:0] main;
    logic [W-1:0] chk;
    logic [G-1:0] inject;
    bit since_reset_ok;
    bit split;
  } cycle_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic [W-1:0] main_vec = '0;
  logic [W-1:0] chk_vec = '0;
  logic [G-1:0] inject = '0;
  logic split = 1'b0;

  wire [G-1:0] mismatch;
  wire [G-1:0] main_out;
  wire [1:0] vote;
  wire [RDD_CORE_W-1:0] vote_core;

  rdd_cmp u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .stg_cmp_main_h2(main_vec),
      .stg_cmp_chk(chk_vec),
      .stg_cmp_third('0),
      .stc_cmp_inject(inject),
      .stc_cmp_inject_core(RDD_CORE_CHK),
      .err_vote_mask_valid(1'b0),
      .err_mask_core(RDD_CORE_CHK),
      .rbk_split_q(split),
      .cmp_mismatch_q(mismatch),
      .cmp_main_out_q(main_out),
      .cmp_vote_q(vote),
      .cmp_vote_core_q(vote_core)
  );

  int cycle = 0;
  int since_reset = 0;
  cycle_t history[$];

  // Coverage counts
  int n_reported = 0;
  int n_hidden_split = 0;
  int n_hidden_after = 0;
  int n_reported_last = 0;
  int n_reported_first = 0;
  int n_inject_hidden = 0;
  int n_switch = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, reason);
  endtask

  function automatic logic [W-1:0] group_field(input logic [W-1:0] vec, input int g);
    logic [W-1:0] field = '0;
    for (int b = 0; b < GroupW[g]; b++) field[b] = vec[GroupLsb[g]+b];
    return field;
  endfunction

  // An output driven in cycle t is compared when the held main copy has filled after reset and
  // the mode is lockstep in t and in t-1, because the main copy of t was driven in t-2 and the
  // mode changes only at the end of a cycle. Two cycles later its group flags show.
  task automatic check_outputs();
    cycle_t c;
    bit prev_split;
    bit compared;
    logic [G-1:0] flags;
    if (history.size() < 2) begin
      if (mismatch !== '0 || vote !== RDD_VOTE_EQUAL) fail("flags before two cycles of inputs");
      return;
    end
    c = history[history.size()-2];
    prev_split = (history.size() >= 3) ? history[history.size()-3].split : 1'b0;
    compared = c.since_reset_ok && !c.split && !prev_split;
    for (int g = 0; g < G; g++) begin
      logic [W-1:0] chk_field = group_field(c.chk, g);
      chk_field[0] ^= c.inject[g];
      flags[g] = compared && (group_field(c.main, g) != chk_field);
    end
    if (mismatch !== flags) fail($sformatf("group flags %b, model %b", mismatch, flags));
    if (main_out !== flags) fail($sformatf("main-out flags %b, model %b", main_out, flags));
    if (vote !== ((flags != 0) ? RDD_VOTE_SPLIT : RDD_VOTE_EQUAL) || vote_core !== RDD_CORE_MAIN)
      fail($sformatf("vote %0d core %0d for flags %b", vote, vote_core, flags));

    // What the window did with a difference
    if (c.since_reset_ok && (c.main != c.chk || c.inject != 0)) begin
      if (compared) begin
        n_reported++;
        if (history.size() >= 1 && history[history.size()-1].split) n_reported_last++;
        if (history.size() >= 4 && history[history.size()-4].split) n_reported_first++;
      end else if (c.split) begin
        n_hidden_split++;
        if (c.inject != 0) n_inject_hidden++;
      end else begin
        n_hidden_after++;
      end
    end
  endtask

  function automatic cycle_t applied();
    cycle_t c;
    c.main = main_vec;
    c.chk = chk_vec;
    c.inject = inject;
    c.since_reset_ok = since_reset >= RESET_STAGE + RDD_CORES;
    c.split = split;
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

  // One clock: check, record the inputs, then drive the next cycle, a group differing with the
  // given percentage
  task automatic tick(input int percent);
    logic [W-1:0] base;
    logic [W-1:0] k;
    @(posedge clk);
    if (rst_n) begin
      check_outputs();
      history.push_back(applied());
      if (history.size() > 5) void'(history.pop_front());
      since_reset++;
    end else begin
      if (mismatch !== '0 || vote !== RDD_VOTE_EQUAL) fail("flags during reset");
      history.delete();
      since_reset = 0;
    end
    cycle++;
    base = random_vec();
    k = base;
    for (int g = 0; g < G; g++) begin
      if ($urandom % 100 < percent) begin
        int b = GroupLsb[g] + ($urandom % GroupW[g]);
        k[b] = ~k[b];
      end
    end
    main_vec <= base;
    chk_vec  <= k;
  endtask

  task automatic run(input int cycles, input int percent);
    repeat (cycles) tick(percent);
  endtask

  initial begin
    void'($urandom(32'd20260115));
    #1 rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run(200, 10);

    // Every group differing in each cycle around both mode changes
    for (int k = 0; k < 30; k++) begin
      run(2 + $urandom % 6, 100);
      split <= 1'b1;
      n_switch++;
      run(1 + $urandom % 12, 100);
      split <= 1'b0;
      n_switch++;
    end
    run(20, 10);

    // Injection beside the mode changes
    for (int k = 0; k < 20; k++) begin
      inject <= G'($urandom);
      split  <= ($urandom % 2);
      run(1 + $urandom % 4, 0);
      inject <= '0;
      run(1 + $urandom % 3, 0);
    end
    split <= 1'b0;
    run(10, 0);

    // Random traffic with random mode changes
    for (int k = 0; k < 400; k++) begin
      split <= ($urandom % 3 == 0);
      run(1 + $urandom % 20, 20);
    end
    split <= 1'b0;
    run(10, 10);

    // Reset in split mode, and the first cycles after it
    for (int k = 0; k < 3; k++) begin
      split <= 1'b1;
      run(20, 40);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      if (mismatch !== '0 || vote !== RDD_VOTE_EQUAL) fail("flags during reset");
      history.delete();
      since_reset = 0;
      split <= 1'b0;
      rst_n <= 1'b1;
      run(30, 50);
    end

    $display("reported %0d (in the last lockstep cycles %0d, first after split %0d)", n_reported,
             n_reported_last, n_reported_first);
    $display("hidden in split mode %0d (injections %0d), in the cycle after it %0d, switches %0d",
             n_hidden_split, n_inject_hidden, n_hidden_after, n_switch);
    if (n_reported < 500 || n_reported_last < 20 || n_reported_first < 20 || n_hidden_split < 200
        || n_hidden_after < 40 || n_inject_hidden < 5)
      fail("stimulus did not reach every case");
    $display("TEST PASSED");
    $finish;
  end

endmodule
