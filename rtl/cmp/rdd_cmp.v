// Per-cycle comparator of the checker outputs against the held main copy
module rdd_cmp (
    clk,
    rst_n,
    stg_cmp_main_h2,
    stg_cmp_chk,
    stc_cmp_inject,
    cmp_mismatch_q
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [RDD_CMP_W-1:0] stg_cmp_main_h2;
  input wire [RDD_CMP_W-1:0] stg_cmp_chk;
  input wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  output wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;

  reg [RDD_CMP_W-1:0] main_q;
  reg [RDD_CMP_W-1:0] chk_q;
  reg [RDD_CMP_GROUPS-1:0] mismatch_q;
  reg [1:0] prime_q;

  // Injection flips the valid bit of a group in the checker copy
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

  // Group compare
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

  // The held main copy carries reset values for two cycles after reset, so the
  // checker copy is loaded from it until that copy has filled.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_q <= {RDD_CMP_W{1'b0}};
      chk_q <= {RDD_CMP_W{1'b0}};
      mismatch_q <= {RDD_CMP_GROUPS{1'b0}};
      prime_q <= 2'b00;
    end else begin
      main_q <= stg_cmp_main_h2;
      chk_q <= prime_q[1] ? (stg_cmp_chk ^ inject_mask) : stg_cmp_main_h2;
      mismatch_q <= differ;
      prime_q <= {prime_q[0], 1'b1};
    end
  end

  assign cmp_mismatch_q = mismatch_q;

endmodule
