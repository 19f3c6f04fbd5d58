// Two-out-of-three vote of one compare from its three pairwise differences
module rdd_vote3 (
    differ_main_chk,
    differ_main_third,
    differ_chk_third,
    mask_valid,
    mask_core,
    vote,
    vote_core
);

  `include "rdd_defs.vh"

  input wire differ_main_chk;
  input wire differ_main_third;
  input wire differ_chk_third;
  input wire mask_valid;
  input wire [RDD_CORE_W-1:0] mask_core;
  output reg [1:0] vote;
  output reg [RDD_CORE_W-1:0] vote_core;

  // Mask decode
  wire mask_main = mask_valid & (mask_core == RDD_CORE_MAIN);
  wire mask_chk = mask_valid & (mask_core == RDD_CORE_CHK);
  wire mask_third = mask_valid & (mask_core == RDD_CORE_THIRD);
  wire masked = mask_main | mask_chk | mask_third;

  // A masked core leaves a pair, whose difference has no majority
  wire pair_differ = (mask_main & differ_chk_third) | (mask_chk & differ_main_third) |
      (mask_third & differ_main_chk);

  always @* begin
    vote = RDD_VOTE_EQUAL;
    vote_core = RDD_CORE_MAIN;
    if (masked) begin
      vote = pair_differ ? RDD_VOTE_SPLIT : RDD_VOTE_EQUAL;
    end else if (!differ_main_chk && !differ_main_third) begin
      vote = RDD_VOTE_EQUAL;
    end else if (!differ_main_chk) begin
      vote = RDD_VOTE_TRAIL;
      vote_core = RDD_CORE_THIRD;
    end else if (!differ_main_third) begin
      vote = RDD_VOTE_TRAIL;
      vote_core = RDD_CORE_CHK;
    end else if (!differ_chk_third) begin
      vote = RDD_VOTE_MAIN;
    end else begin
      vote = RDD_VOTE_SPLIT;
    end
  end

endmodule
