// Retirement signatures of both cores and their compare at a fixed latency.
// The main accumulator folds its records one stage after the port register, in r2 with the close
// decision, and the checker accumulator folds its own records one cycle later with that decision
// delayed. The main signature is held one more cycle, so both final signatures sit in registers
// in the same cycle, T+2 after the checker's last record of the interval, where we compare them.
module rdd_sig (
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
    sig_cmp_tag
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
  output wire sig_cmp_valid;
  output wire sig_cmp_mismatch;
  output wire sig_cmp_test;
  output wire [RDD_TAG_W-1:0] sig_cmp_tag;

  // Self-test record
  // Both paths take this record in lane 0. The checker copy has one bit inverted, so a working
  // path always reports a mismatch, because a single-bit change never leaves a CRC unchanged.
  localparam [RDD_CRC_REC_W-1:0] TEST_DATA = {7'h2D, {31{8'h96}}};
  localparam TEST_FLIP_BIT = RDD_REC_VALUE_LSB;
  localparam [RDD_CRC_REC_W-1:0] TEST_FLIP = {{(RDD_CRC_REC_W - 1) {1'b0}}, 1'b1} << TEST_FLIP_BIT;

  reg [1:0] rdd_sig_main_valid_r2;
  reg [2*RDD_CRC_REC_W-1:0] rdd_sig_main_data_r2;
  reg rdd_sig_test_r1;
  reg rdd_sig_test_r2;
  reg rdd_sig_test_r3;
  reg rdd_sig_test_r4;
  reg [1:0] rdd_sig_close_r3;
  reg [RDD_TAG_W-1:0] rdd_sig_tag_r3;
  reg rdd_sig_valid_r4;
  reg [RDD_TAG_W-1:0] rdd_sig_tag_r4;
  reg [RDD_SIG_W-1:0] rdd_sig_main_sig_r4;

  wire [RDD_SIG_W-1:0] rdd_sig_main_sig_r3;
  wire [RDD_SIG_W-1:0] rdd_sig_chk_sig_r4;
  wire rdd_sig_close_valid_r3 = (rdd_sig_close_r3 != RDD_CLOSE_NONE) | rdd_sig_test_r3;

  // Main record stage r2
  // The self-test record replaces the port register contents. The cores are halted then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_sig_main_valid_r2 <= 2'b00;
    end else if (rdd_sig_test_r1) begin
      rdd_sig_main_valid_r2 <= 2'b01;
    end else begin
      rdd_sig_main_valid_r2 <= {
        stg_main_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT], stg_main_rec_r1[RDD_REC_VALID_BIT]
      };
    end
  end

  always @(posedge clk) begin
    rdd_sig_main_data_r2[RDD_CRC_REC_W-1:0] <= rdd_sig_test_r1 ?
        TEST_DATA : stg_main_rec_r1[RDD_CRC_REC_W-1:0];
    rdd_sig_main_data_r2[2*RDD_CRC_REC_W-1:RDD_CRC_REC_W] <=
        stg_main_rec_r1[RDD_REC_W+RDD_CRC_REC_W-1:RDD_REC_W];
  end

  wire [2*RDD_REC_W-1:0] rdd_sig_main_rec_r2 = {
    rdd_sig_main_valid_r2[1],
    rdd_sig_main_data_r2[2*RDD_CRC_REC_W-1:RDD_CRC_REC_W],
    rdd_sig_main_valid_r2[0],
    rdd_sig_main_data_r2[RDD_CRC_REC_W-1:0]
  };

  // Checker record with the test record in lane 0
  wire [2*RDD_REC_W-1:0] rdd_sig_chk_rec = rdd_sig_test_r3 ?
      {stg_chk_rec_r1[2*RDD_REC_W-1:RDD_REC_W], 1'b1, TEST_DATA ^ TEST_FLIP} : stg_chk_rec_r1;

  // Close and self-test pipeline
  // A discard drops every close that has not yet reached the compare outputs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_sig_test_r1 <= 1'b0;
      rdd_sig_test_r2 <= 1'b0;
      rdd_sig_test_r3 <= 1'b0;
      rdd_sig_test_r4 <= 1'b0;
      rdd_sig_close_r3 <= RDD_CLOSE_NONE;
      rdd_sig_tag_r3 <= {RDD_TAG_W{1'b0}};
      rdd_sig_valid_r4 <= 1'b0;
      rdd_sig_tag_r4 <= {RDD_TAG_W{1'b0}};
      rdd_sig_main_sig_r4 <= {RDD_SIG_W{1'b0}};
    end else begin
      rdd_sig_test_r1  <= stc_sig_test & ~rbk_discard;
      rdd_sig_test_r2  <= rdd_sig_test_r1 & ~rbk_discard;
      rdd_sig_test_r3  <= rdd_sig_test_r2 & ~rbk_discard;
      rdd_sig_test_r4  <= rdd_sig_test_r3 & ~rbk_discard;
      rdd_sig_close_r3 <= rbk_discard ? RDD_CLOSE_NONE : ivl_close_r2;
      rdd_sig_tag_r3   <= ivl_close_tag_r2;
      rdd_sig_valid_r4 <= rdd_sig_close_valid_r3 & ~rbk_discard;
      if (rdd_sig_close_valid_r3) begin
        rdd_sig_tag_r4 <= rdd_sig_test_r3 ? {RDD_TAG_W{1'b0}} : rdd_sig_tag_r3;
        rdd_sig_main_sig_r4 <= rdd_sig_main_sig_r3;
      end
    end
  end

  // Accumulators
  rdd_sig_acc u_main_acc (
      .clk(clk),
      .rst_n(rst_n),
      .rec(rdd_sig_main_rec_r2),
      .close(ivl_close_r2),
      .save(rdd_sig_test_r1),
      .test(rdd_sig_test_r2),
      .discard(rbk_discard),
      .sig_q(rdd_sig_main_sig_r3)
  );

  rdd_sig_acc u_chk_acc (
      .clk(clk),
      .rst_n(rst_n),
      .rec(rdd_sig_chk_rec),
      .close(rdd_sig_close_r3),
      .save(rdd_sig_test_r2),
      .test(rdd_sig_test_r3),
      .discard(rbk_discard),
      .sig_q(rdd_sig_chk_sig_r4)
  );

  // Compare in T+2
  assign sig_cmp_valid = rdd_sig_valid_r4;
  assign sig_cmp_mismatch = rdd_sig_valid_r4 & (rdd_sig_main_sig_r4 != rdd_sig_chk_sig_r4);
  assign sig_cmp_test = rdd_sig_test_r4;
  assign sig_cmp_tag = rdd_sig_tag_r4;

endmodule
