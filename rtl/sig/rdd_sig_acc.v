// CRC-64 signature accumulator for one core's retirement stream.
// Each valid lane folds its record bits [254:0] into the running CRC, lane 0 first, and a close
// takes the signature after lane 0, after lane 1 or from the register as it stands. The data term
// of each lane is computed once. The two-lane result is the lane-0 result advanced by one record
// plus the lane-1 term, and the lane-1 restart is the advanced seed plus that same term.
module rdd_sig_acc (
    clk,
    rst_n,
    rec,
    close,
    save,
    test,
    discard,
    sig_q
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] rec;
  input wire [1:0] close;
  input wire save;
  input wire test;
  input wire discard;
  output reg [RDD_SIG_W-1:0] sig_q;

  localparam STATE_LSB = RDD_CRC_REC_W - RDD_SIG_W;

  // Row of the CRC matrix for one output bit
  // Bit j of the row is bit bit_index of A^j * POLY, where A shifts the register by one bit with
  // no input. That is the effect of a record bit with j bits after it. Bits [254:191] also form
  // the row of A^255, which advances the state by one record, because A^255 e_k = A^(191+k) * POLY.
  function [RDD_CRC_REC_W-1:0] crc_row;
    input integer bit_index;
    reg [RDD_SIG_W-1:0] column;
    integer j;
    begin
      column = RDD_CRC_POLY;
      for (j = 0; j < RDD_CRC_REC_W; j = j + 1) begin
        crc_row[j] = |(column & ({{(RDD_SIG_W - 1) {1'b0}}, 1'b1} << bit_index));
        column = {column[RDD_SIG_W-2:0], 1'b0} ^
            (column[RDD_SIG_W-1] ? RDD_CRC_POLY : {RDD_SIG_W{1'b0}});
      end
    end
  endfunction

  reg [RDD_SIG_W-1:0] rdd_sig_acc_q;
  reg [RDD_SIG_W-1:0] rdd_sig_save_q;
  reg [RDD_SIG_W-1:0] rdd_sig_acc_d;
  reg [RDD_SIG_W-1:0] rdd_sig_sig_d;

  wire rdd_sig_valid0 = rec[RDD_REC_VALID_BIT];
  wire rdd_sig_valid1 = rec[RDD_REC_W+RDD_REC_VALID_BIT];
  wire [RDD_CRC_REC_W-1:0] rdd_sig_lane0 = rec[RDD_CRC_REC_W-1:0];
  wire [RDD_CRC_REC_W-1:0] rdd_sig_lane1 = rec[RDD_REC_W+RDD_CRC_REC_W-1:RDD_REC_W];

  wire [RDD_SIG_W-1:0] rdd_sig_data0;
  wire [RDD_SIG_W-1:0] rdd_sig_data1;
  wire [RDD_SIG_W-1:0] rdd_sig_adv_acc;
  wire [RDD_SIG_W-1:0] rdd_sig_adv_lane0;
  wire [RDD_SIG_W-1:0] rdd_sig_restart;
  wire [RDD_SIG_W-1:0] rdd_sig_after0;
  wire [RDD_SIG_W-1:0] rdd_sig_after1;

  // Linear terms
  genvar i;
  generate
    for (i = 0; i < RDD_SIG_W; i = i + 1) begin : g_row
      localparam [RDD_CRC_REC_W-1:0] ROW = crc_row(i);
      localparam SEED_ADVANCED = ^(RDD_CRC_SEED & ROW[RDD_CRC_REC_W-1:STATE_LSB]);

      assign rdd_sig_data0[i] = ^(rdd_sig_lane0 & ROW);
      assign rdd_sig_data1[i] = ^(rdd_sig_lane1 & ROW);
      assign rdd_sig_adv_acc[i] = ^(rdd_sig_acc_q & ROW[RDD_CRC_REC_W-1:STATE_LSB]);
      assign rdd_sig_adv_lane0[i] = ^(rdd_sig_after0 & ROW[RDD_CRC_REC_W-1:STATE_LSB]);
      assign rdd_sig_restart[i] = SEED_ADVANCED ^ rdd_sig_data1[i];
    end
  endgenerate

  // Lane results
  assign rdd_sig_after0 = rdd_sig_valid0 ? (rdd_sig_adv_acc ^ rdd_sig_data0) : rdd_sig_acc_q;
  assign rdd_sig_after1 = rdd_sig_valid1 ? (rdd_sig_adv_lane0 ^ rdd_sig_data1) : rdd_sig_after0;

  // Next state
  always @* begin
    rdd_sig_acc_d = rdd_sig_after1;
    if (discard | save) begin
      rdd_sig_acc_d = RDD_CRC_SEED;
    end else if (test) begin
      rdd_sig_acc_d = rdd_sig_save_q;
    end else begin
      case (close)
        RDD_CLOSE_L0: rdd_sig_acc_d = rdd_sig_valid1 ? rdd_sig_restart : RDD_CRC_SEED;
        RDD_CLOSE_L1: rdd_sig_acc_d = RDD_CRC_SEED;
        RDD_CLOSE_EMPTY: rdd_sig_acc_d = RDD_CRC_SEED;
        default: ;
      endcase
    end
  end

  // Signature
  // The self-test record closes after lane 0. Keep the select free of discard and save, which
  // only gate the load, to keep the two-lane path short.
  always @* begin
    if (!test && (close == RDD_CLOSE_L1)) begin
      rdd_sig_sig_d = rdd_sig_after1;
    end else if (!test && (close == RDD_CLOSE_EMPTY)) begin
      rdd_sig_sig_d = rdd_sig_acc_q;
    end else begin
      rdd_sig_sig_d = rdd_sig_after0;
    end
  end

  wire rdd_sig_sig_load = ~discard & ~save & (test | (close != RDD_CLOSE_NONE));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_sig_acc_q <= RDD_CRC_SEED;
      sig_q <= {RDD_SIG_W{1'b0}};
    end else begin
      rdd_sig_acc_q <= rdd_sig_acc_d;
      if (rdd_sig_sig_load) begin
        sig_q <= rdd_sig_sig_d;
      end
    end
  end

  // Self-test save
  always @(posedge clk) begin
    if (save) begin
      rdd_sig_save_q <= rdd_sig_acc_q;
    end
  end

endmodule
