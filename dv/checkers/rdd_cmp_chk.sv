// Bound checker of rdd_cmp: group flags and votes exactly two cycles after a difference
module rdd_cmp_chk (
    input logic clk,
    input logic rst_n,
    input logic [288:0] stg_cmp_main_h2,
    input logic [288:0] stg_cmp_chk,
    input logic [288:0] stg_cmp_third,
    input logic [6:0] stc_cmp_inject,
    input logic [1:0] stc_cmp_inject_core,
    input logic err_vote_mask_valid,
    input logic [1:0] err_mask_core,
    input logic rbk_split_q,
    input logic [6:0] cmp_mismatch_q,
    input logic [6:0] cmp_main_out_q,
    input logic [1:0] cmp_vote_q,
    input logic [1:0] cmp_vote_core_q
);

`ifdef RDD_TRIPLE
  localparam int Cores = 3;
`else
  localparam int Cores = 2;
`endif

  // Group boundaries of the compare vector
  localparam int GroupLsb[7] = '{0, 66, 136, 282, 284, 286, 288};
  localparam int GroupW[7] = '{66, 70, 146, 2, 2, 2, 1};

  // Core numbers and vote codes
  localparam logic [1:0] Main = 2'd0;
  localparam logic [1:0] Chk = 2'd1;
  localparam logic [1:0] Third = 2'd2;
  localparam logic [1:0] Equal = 2'd0;
  localparam logic [1:0] Trail = 2'd1;
  localparam logic [1:0] MainOut = 2'd2;
  localparam logic [1:0] Split = 2'd3;

  // Pairwise equality of each group's copies, with the injected valid flips
  logic [6:0] same_main_chk;
  logic [6:0] same_main_third;
  logic [6:0] same_chk_third;

  always_comb begin
    for (int g = 0; g < 7; g++) begin
      logic [145:0] main_group;
      logic [145:0] chk_group;
      logic [145:0] third_group;
      main_group  = '0;
      chk_group   = '0;
      third_group = '0;
      for (int b = 0; b < GroupW[g]; b++) begin
        main_group[b]  = stg_cmp_main_h2[GroupLsb[g]+b];
        chk_group[b]   = stg_cmp_chk[GroupLsb[g]+b];
        third_group[b] = stg_cmp_third[GroupLsb[g]+b];
      end
      if (Cores == 2 || stc_cmp_inject_core == Chk) chk_group[0] ^= stc_cmp_inject[g];
      if (Cores == 3 && stc_cmp_inject_core == Main) main_group[0] ^= stc_cmp_inject[g];
      if (Cores == 3 && stc_cmp_inject_core == Third) third_group[0] ^= stc_cmp_inject[g];
      same_main_chk[g]   = (main_group == chk_group);
      same_main_third[g] = (main_group == third_group);
      same_chk_third[g]  = (chk_group == third_group);
    end
  end

  // Nothing is compared while the held main copy fills after reset, for outputs driven in split
  // mode, and for those of the cycle right after it
  logic [Cores-1:0] primed;
  logic split_1;
  wire compared = primed[Cores-1] && !rbk_split_q && !split_1;
  logic [6:0] same_main_chk_1;
  logic [6:0] same_main_third_1;
  logic [6:0] same_chk_third_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed <= '0;
      split_1 <= 1'b0;
      same_main_chk_1 <= '1;
      same_main_third_1 <= '1;
      same_chk_third_1 <= '1;
    end else begin
      primed <= {primed[Cores-2:0], 1'b1};
      split_1 <= rbk_split_q;
      same_main_chk_1 <= compared ? same_main_chk : '1;
      same_main_third_1 <= (compared && Cores == 3) ? same_main_third : '1;
      same_chk_third_1 <= (compared && Cores == 3) ? same_chk_third : '1;
    end
  end

  // Vote of each group in T+1, under the mask of that cycle
  logic [1:0] group_vote[7];
  logic [1:0] group_core[7];

  always_comb begin
    for (int g = 0; g < 7; g++) begin
      group_core[g] = Main;
      if (Cores == 2) begin
        group_vote[g] = same_main_chk_1[g] ? Equal : Split;
      end else if (err_vote_mask_valid && err_mask_core inside {Main, Chk, Third}) begin
        bit pair_same;
        case (err_mask_core)
          Main: pair_same = same_chk_third_1[g];
          Chk: pair_same = same_main_third_1[g];
          default: pair_same = same_main_chk_1[g];
        endcase
        group_vote[g] = pair_same ? Equal : Split;
      end else begin
        case ({
          same_main_chk_1[g], same_main_third_1[g], same_chk_third_1[g]
        })
          3'b111:  group_vote[g] = Equal;
          3'b100: begin
            group_vote[g] = Trail;
            group_core[g] = Third;
          end
          3'b010: begin
            group_vote[g] = Trail;
            group_core[g] = Chk;
          end
          3'b001:  group_vote[g] = MainOut;
          default: group_vote[g] = Split;
        endcase
      end
    end
  end

  // Cycle outcome from the plan's table
  logic [6:0] expect_mismatch_1;
  logic [6:0] expect_main_out_1;
  logic [1:0] expect_vote_1;
  logic [1:0] expect_core_1;

  always_comb begin
    bit named_main;
    bit named_chk;
    bit named_third;
    bit no_majority;
    named_main  = 0;
    named_chk   = 0;
    named_third = 0;
    no_majority = 0;
    for (int g = 0; g < 7; g++) begin
      expect_mismatch_1[g] = group_vote[g] != Equal;
      expect_main_out_1[g] = group_vote[g] inside {MainOut, Split};
      if (group_vote[g] == Split) no_majority = 1;
      if (group_vote[g] == MainOut) named_main = 1;
      if (group_vote[g] == Trail && group_core[g] == Chk) named_chk = 1;
      if (group_vote[g] == Trail && group_core[g] == Third) named_third = 1;
    end
    expect_core_1 = Main;
    if (no_majority || (int'(named_main) + int'(named_chk) + int'(named_third)) > 1) begin
      expect_vote_1 = Split;
    end else if (named_main) begin
      expect_vote_1 = MainOut;
    end else if (named_chk || named_third) begin
      expect_vote_1 = Trail;
      expect_core_1 = named_chk ? Chk : Third;
    end else begin
      expect_vote_1 = Equal;
    end
  end

  logic [6:0] expect_mismatch_2;
  logic [6:0] expect_main_out_2;
  logic [1:0] expect_vote_2;
  logic [1:0] expect_core_2;
  logic mask_valid_1;
  logic [1:0] mask_core_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_mismatch_2 <= '0;
      expect_main_out_2 <= '0;
      expect_vote_2 <= Equal;
      expect_core_2 <= Main;
      mask_valid_1 <= 1'b0;
      mask_core_1 <= Main;
    end else begin
      expect_mismatch_2 <= expect_mismatch_1;
      expect_main_out_2 <= expect_main_out_1;
      expect_vote_2 <= expect_vote_1;
      expect_core_2 <= expect_core_1;
      mask_valid_1 <= err_vote_mask_valid;
      mask_core_1 <= err_mask_core;
    end
  end

  // Outputs against the model
  a_flag_t2 :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_mismatch_q == expect_mismatch_2)
  else
    $error(
        "rdd_cmp: flags %b, expected %b two cycles after the difference",
        cmp_mismatch_q,
        expect_mismatch_2
    );

  a_main_out_t2 :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_main_out_q == expect_main_out_2)
  else $error("rdd_cmp: main-out flags %b, expected %b", cmp_main_out_q, expect_main_out_2);

  a_vote_t2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_vote_q == expect_vote_2 && (cmp_vote_q != Trail || cmp_vote_core_q == expect_core_2))
  else
    $error(
        "rdd_cmp: vote %0d core %0d, expected %0d core %0d",
        cmp_vote_q,
        cmp_vote_core_q,
        expect_vote_2,
        expect_core_2
    );

  // Cycle outcome against the group flags of the same cycle
  a_vote_equal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmp_vote_q == Equal) == (cmp_mismatch_q == '0));

  a_main_out_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (cmp_main_out_q & ~cmp_mismatch_q) == '0);

  a_trail_main_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_vote_q == Trail |-> cmp_main_out_q == '0 && cmp_vote_core_q inside {Chk, Third});

  a_main_every_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_vote_q == MainOut |-> cmp_main_out_q == cmp_mismatch_q);

  a_core_only_trail :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_vote_q != Trail |-> cmp_vote_core_q == Main);

  // A masked core is never named, and the pair left has only equal or no majority
  a_masked_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_valid_1 |-> cmp_vote_q inside {Equal, Split});

  a_named_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mask_valid_1 && cmp_vote_q == Trail) |-> cmp_vote_core_q != mask_core_1);

  // Only an outvoted trailing core is ever masked
  if (Cores == 3) begin : g_mask
    a_mask_trailing :
    assert property (@(posedge clk) disable iff (!rst_n)
        err_vote_mask_valid |-> err_mask_core inside {Chk, Third});
  end

  // No difference of an output driven in split mode or in the cycle after it is reported
  a_split_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (cmp_mismatch_q != '0) |-> !$past(
      rbk_split_q, 2
  ) && !$past(
      rbk_split_q, 3
  ));

  a_split_quiet_now :
  assert property (@(posedge clk) disable iff (!rst_n) (rbk_split_q && $past(
      rbk_split_q, 2
  )) |-> cmp_mismatch_q == '0 && cmp_vote_q == Equal);

  if (Cores == 3) begin : g_no_split
    a_no_split :
    assert property (@(posedge clk) disable iff (!rst_n) !rbk_split_q);
  end

  // The dual build reports every difference as no majority
  if (Cores == 2) begin : g_pair
    a_pair_vote :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmp_main_out_q == cmp_mismatch_q && cmp_vote_q inside {Equal, Split});
  end

  // The unit's reset stage can power up low in a two-state simulator, and then no reset edge
  // reaches the flops before the first clock, so the check starts at the second edge.
  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) clocked && !rst_n |-> cmp_mismatch_q == '0 && cmp_vote_q == Equal);

endmodule

bind rdd_cmp rdd_cmp_chk u_rdd_cmp_chk (
    .*,
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_cmp_rst_n)
);
