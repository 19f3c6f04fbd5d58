// Per-cycle comparator of the trailing cores' outputs against the held main copy.
// The copies of one cycle are registered in T+1, compared group by group and the flags registered
// in T+2. In the triple build stg_cmp_main_h2 carries the main copy held three cycles,
// stg_cmp_chk the checker copy held one cycle and stg_cmp_third the live third copy, and each
// group is voted from three pairwise compares, then the cycle outcome is formed over all groups.
module rdd_cmp (
    clk,
    rst_n,
    stg_cmp_main_h2,
    stg_cmp_chk,
    stg_cmp_third,
    stc_cmp_inject,
    stc_cmp_inject_core,
    err_vote_mask_valid,
    err_mask_core,
    rbk_split_q,
    cmp_mismatch_q,
    cmp_main_out_q,
    cmp_vote_q,
    cmp_vote_core_q
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [RDD_CMP_W-1:0] stg_cmp_main_h2;
  input wire [RDD_CMP_W-1:0] stg_cmp_chk;
  input wire [RDD_CMP_W-1:0] stg_cmp_third;
  input wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  input wire [RDD_CORE_W-1:0] stc_cmp_inject_core;
  input wire err_vote_mask_valid;
  input wire [RDD_CORE_W-1:0] err_mask_core;
  input wire rbk_split_q;
  output wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  output wire [RDD_CMP_GROUPS-1:0] cmp_main_out_q;
  output wire [1:0] cmp_vote_q;
  output wire [RDD_CORE_W-1:0] cmp_vote_core_q;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_cmp_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_cmp_rst_n)
  );

  // Group fields of the compare vector
  function integer group_lsb;
    input integer group;
    begin
      case (group)
        RDD_GRP_AR: group_lsb = RDD_CMP_AR_LSB;
        RDD_GRP_AW: group_lsb = RDD_CMP_AW_LSB;
        RDD_GRP_W: group_lsb = RDD_CMP_W_LSB;
        RDD_GRP_RESP: group_lsb = RDD_CMP_RESP_LSB;
        RDD_GRP_RET: group_lsb = RDD_CMP_RET_LSB;
        RDD_GRP_ACK: group_lsb = RDD_CMP_ACK_LSB;
        default: group_lsb = RDD_CMP_INV_LSB;
      endcase
    end
  endfunction

  function integer group_width;
    input integer group;
    begin
      case (group)
        RDD_GRP_AR: group_width = RDD_CMP_AR_W;
        RDD_GRP_AW: group_width = RDD_CMP_AW_W;
        RDD_GRP_W: group_width = RDD_CMP_W_W;
        RDD_GRP_RESP: group_width = RDD_CMP_RESP_W;
        RDD_GRP_RET: group_width = RDD_CMP_RET_W;
        RDD_GRP_ACK: group_width = RDD_CMP_ACK_W;
        default: group_width = RDD_CMP_INV_W;
      endcase
    end
  endfunction

  reg [RDD_CMP_W-1:0] main_q;
  reg [RDD_CMP_W-1:0] chk_q;
  reg [RDD_CMP_GROUPS-1:0] mismatch_q;
  reg [RDD_CORES-1:0] prime_q;
  reg split_hold_q;

  wire [RDD_CMP_W-1:0] main_d;
  wire [RDD_CMP_W-1:0] chk_d;
  wire [RDD_CMP_GROUPS-1:0] mismatch_d;

  // Injection flips the valid bit of a group in one core's copy
  wire [RDD_CMP_W-1:0] inject_mask = ({{(RDD_CMP_W - 1) {1'b0}}, stc_cmp_inject[RDD_GRP_AR]}
                                      << RDD_CMP_AR_LSB) |
                                     ({{(RDD_CMP_W - 1) {1'b0}}, stc_cmp_inject[RDD_GRP_AW]}
                                      << RDD_CMP_AW_LSB) |
                                     ({{(RDD_CMP_W - 1) {1'b0}}, stc_cmp_inject[RDD_GRP_W]}
                                      << RDD_CMP_W_LSB) |
                                     ({{(RDD_CMP_W - 1) {1'b0}}, stc_cmp_inject[RDD_GRP_RESP]}
                                      << RDD_CMP_RESP_LSB) |
                                     ({{(RDD_CMP_W - 1) {1'b0}}, stc_cmp_inject[RDD_GRP_RET]}
                                      << RDD_CMP_RET_LSB) |
                                     ({{(RDD_CMP_W - 1) {1'b0}}, stc_cmp_inject[RDD_GRP_ACK]}
                                      << RDD_CMP_ACK_LSB) |
                                     ({{(RDD_CMP_W - 1) {1'b0}}, stc_cmp_inject[RDD_GRP_INV]}
                                      << RDD_CMP_INV_LSB);

  // Main against checker
  wire [RDD_CMP_GROUPS-1:0] differ;

  assign differ[RDD_GRP_AR] = main_q[RDD_CMP_AR_LSB+:RDD_CMP_AR_W] !=
                              chk_q[RDD_CMP_AR_LSB+:RDD_CMP_AR_W];
  assign differ[RDD_GRP_AW] = main_q[RDD_CMP_AW_LSB+:RDD_CMP_AW_W] !=
                              chk_q[RDD_CMP_AW_LSB+:RDD_CMP_AW_W];
  assign differ[RDD_GRP_W] = main_q[RDD_CMP_W_LSB+:RDD_CMP_W_W] !=
                             chk_q[RDD_CMP_W_LSB+:RDD_CMP_W_W];
  assign differ[RDD_GRP_RESP] = main_q[RDD_CMP_RESP_LSB+:RDD_CMP_RESP_W] !=
                                chk_q[RDD_CMP_RESP_LSB+:RDD_CMP_RESP_W];
  assign differ[RDD_GRP_RET] = main_q[RDD_CMP_RET_LSB+:RDD_CMP_RET_W] !=
                               chk_q[RDD_CMP_RET_LSB+:RDD_CMP_RET_W];
  assign differ[RDD_GRP_ACK] = main_q[RDD_CMP_ACK_LSB+:RDD_CMP_ACK_W] !=
                               chk_q[RDD_CMP_ACK_LSB+:RDD_CMP_ACK_W];
  assign differ[RDD_GRP_INV] = main_q[RDD_CMP_INV_LSB+:RDD_CMP_INV_W] !=
                               chk_q[RDD_CMP_INV_LSB+:RDD_CMP_INV_W];

  // The held main copy carries reset values for RDD_CORES cycles after reset, so the trailing
  // copies are loaded from it until that copy has filled. Split mode loads them the same way,
  // and so does the cycle after it, which restarts the compare with outputs driven two cycles
  // after the mode changed back.
  wire primed = prime_q[RDD_CORES-1] & ~rbk_split_q & ~split_hold_q;

  always @(posedge clk or negedge rdd_cmp_rst_n) begin
    if (!rdd_cmp_rst_n) begin
      main_q <= {RDD_CMP_W{1'b0}};
      chk_q <= {RDD_CMP_W{1'b0}};
      mismatch_q <= {RDD_CMP_GROUPS{1'b0}};
      prime_q <= {RDD_CORES{1'b0}};
      split_hold_q <= 1'b0;
    end else begin
      main_q <= main_d;
      chk_q <= chk_d;
      mismatch_q <= mismatch_d;
      prime_q <= {prime_q[RDD_CORES-2:0], 1'b1};
      split_hold_q <= rbk_split_q;
    end
  end

  assign cmp_mismatch_q = mismatch_q;

  generate
    if (RDD_CORES == 3) begin : g_vote
      reg [RDD_CMP_W-1:0] third_q;
      reg [RDD_CMP_GROUPS-1:0] main_out_q;
      reg [1:0] vote_q;
      reg [RDD_CORE_W-1:0] vote_core_q;

      // Injection into the named copy
      wire inject_main = primed & (stc_cmp_inject_core == RDD_CORE_MAIN);
      wire inject_chk = stc_cmp_inject_core == RDD_CORE_CHK;
      wire inject_third = stc_cmp_inject_core == RDD_CORE_THIRD;

      assign main_d = stg_cmp_main_h2 ^ (inject_mask & {RDD_CMP_W{inject_main}});
      assign chk_d = primed ? (stg_cmp_chk ^ (inject_mask & {RDD_CMP_W{inject_chk}})) :
          stg_cmp_main_h2;
      wire [RDD_CMP_W-1:0] third_d = primed ?
          (stg_cmp_third ^ (inject_mask & {RDD_CMP_W{inject_third}})) : stg_cmp_main_h2;

      // Group votes
      wire [RDD_CMP_GROUPS-1:0] differ_third;
      wire [RDD_CMP_GROUPS-1:0] differ_trail;
      wire [RDD_CMP_GROUPS-1:0] out_chk;
      wire [RDD_CMP_GROUPS-1:0] out_third;
      wire [RDD_CMP_GROUPS-1:0] out_main;
      wire [RDD_CMP_GROUPS-1:0] split;

      genvar g;
      for (g = 0; g < RDD_CMP_GROUPS; g = g + 1) begin : g_group
        localparam LSB = group_lsb(g);
        localparam WIDTH = group_width(g);

        wire [1:0] group_vote;
        wire [RDD_CORE_W-1:0] group_core;

        assign differ_third[g] = main_q[LSB+:WIDTH] != third_q[LSB+:WIDTH];
        assign differ_trail[g] = chk_q[LSB+:WIDTH] != third_q[LSB+:WIDTH];

        rdd_vote3 u_vote (
            .differ_main_chk(differ[g]),
            .differ_main_third(differ_third[g]),
            .differ_chk_third(differ_trail[g]),
            .mask_valid(err_vote_mask_valid),
            .mask_core(err_mask_core),
            .vote(group_vote),
            .vote_core(group_core)
        );

        assign out_chk[g] = (group_vote == RDD_VOTE_TRAIL) & (group_core == RDD_CORE_CHK);
        assign out_third[g] = (group_vote == RDD_VOTE_TRAIL) & (group_core == RDD_CORE_THIRD);
        assign out_main[g] = group_vote == RDD_VOTE_MAIN;
        assign split[g] = group_vote == RDD_VOTE_SPLIT;
      end

      // Cycle outcome
      wire any_chk = |out_chk;
      wire any_third = |out_third;
      wire any_main = |out_main;
      wire any_split = |split;
      wire cores_named_2 = (any_chk & any_third) | (any_main & (any_chk | any_third));

      reg [1:0] vote_d;
      reg [RDD_CORE_W-1:0] vote_core_d;

      always @* begin
        vote_d = RDD_VOTE_EQUAL;
        vote_core_d = RDD_CORE_MAIN;
        if (any_split | cores_named_2) begin
          vote_d = RDD_VOTE_SPLIT;
        end else if (any_main) begin
          vote_d = RDD_VOTE_MAIN;
        end else if (any_chk) begin
          vote_d = RDD_VOTE_TRAIL;
          vote_core_d = RDD_CORE_CHK;
        end else if (any_third) begin
          vote_d = RDD_VOTE_TRAIL;
          vote_core_d = RDD_CORE_THIRD;
        end
      end

      assign mismatch_d = out_chk | out_third | out_main | split;

      always @(posedge clk or negedge rdd_cmp_rst_n) begin
        if (!rdd_cmp_rst_n) begin
          third_q <= {RDD_CMP_W{1'b0}};
          main_out_q <= {RDD_CMP_GROUPS{1'b0}};
          vote_q <= RDD_VOTE_EQUAL;
          vote_core_q <= RDD_CORE_MAIN;
        end else begin
          third_q <= third_d;
          main_out_q <= out_main | split;
          vote_q <= vote_d;
          vote_core_q <= vote_core_d;
        end
      end

      assign cmp_main_out_q = main_out_q;
      assign cmp_vote_q = vote_q;
      assign cmp_vote_core_q = vote_core_q;
    end else begin : g_pair
      // With two cores every difference has no majority
      assign main_d = stg_cmp_main_h2;
      assign chk_d = primed ? (stg_cmp_chk ^ inject_mask) : stg_cmp_main_h2;
      assign mismatch_d = differ;

      assign cmp_main_out_q = mismatch_q;
      assign cmp_vote_q = (|mismatch_q) ? RDD_VOTE_SPLIT : RDD_VOTE_EQUAL;
      assign cmp_vote_core_q = RDD_CORE_MAIN;

      wire unused = ^{stg_cmp_third, stc_cmp_inject_core, err_vote_mask_valid, err_mask_core};
    end
  endgenerate

endmodule
