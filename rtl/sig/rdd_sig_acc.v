// CRC-64 signature accumulator for one core's retirement stream.
// Each valid lane folds its record bits [254:0] into the running CRC, lane 0 first, and a close
// takes the signature after lane 0, after lane 1 or from the state as it stands. The state enters
// lane 0 as an XOR onto the record's top 64 bits, where a state bit and a record bit have the same
// effect, so only lane 1 needs the state-advance matrix. With COMPARES the new signature is also
// compared with one or two others in the cycle it forms.
module rdd_sig_acc (
    clk,
    rst_n,
    rec,
    close,
    save,
    test,
    discard,
    compare_sig,
    sig_q,
    differ_q
);

  `include "rdd_defs.vh"

  // Data terms registered before the fold (1), or folded in the cycle the records arrive (0)
  parameter TERM_STAGE = 0;

  // Signatures of compare_sig to compare with as the signature forms (0 to 2), low one first
  parameter COMPARES = 0;

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] rec;
  input wire [1:0] close;
  input wire save;
  input wire test;
  input wire discard;
  input wire [2*RDD_SIG_W-1:0] compare_sig;
  output reg [RDD_SIG_W-1:0] sig_q;
  output wire [1:0] differ_q;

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

  // Row of A^-255, which takes a state back by one record
  // A row vector r times A^-1 is r shifted up by one, with the parity of r against INVERSE_TAPS
  // entering at the bottom. A is invertible because the polynomial has its x^0 term.
  localparam [RDD_SIG_W-1:0] INVERSE_TAPS = {1'b1, RDD_CRC_POLY[RDD_SIG_W-1:1]};

  function [RDD_SIG_W-1:0] crc_inverse_row;
    input integer bit_index;
    integer j;
    begin
      crc_inverse_row = {{(RDD_SIG_W - 1) {1'b0}}, 1'b1} << bit_index;
      for (j = 0; j < RDD_CRC_REC_W; j = j + 1) begin
        crc_inverse_row = {crc_inverse_row[RDD_SIG_W-2:0], ^(crc_inverse_row & INVERSE_TAPS)};
      end
    end
  endfunction

  reg [RDD_SIG_W-1:0] rdd_sig_acc_q;
  reg [RDD_SIG_W-1:0] rdd_sig_save_q;
  reg [RDD_SIG_W-1:0] rdd_sig_acc_d;
  reg [RDD_SIG_W-1:0] rdd_sig_sig_d;

  wire [RDD_CRC_REC_W-1:0] rdd_sig_lane0 = rec[RDD_CRC_REC_W-1:0];
  wire [RDD_CRC_REC_W-1:0] rdd_sig_lane1 = rec[RDD_REC_W+RDD_CRC_REC_W-1:RDD_REC_W];

  wire [RDD_SIG_W-1:0] rdd_sig_low0_term;
  wire [RDD_SIG_W-1:0] rdd_sig_lane1_term;
  wire [1:0] rdd_sig_valid;
  wire [RDD_SIG_W-1:0] rdd_sig_low0;
  wire [RDD_SIG_W-1:0] rdd_sig_top0;
  wire [RDD_SIG_W-1:0] rdd_sig_data1;
  wire [RDD_SIG_W-1:0] rdd_sig_fold0;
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

      assign rdd_sig_low0_term[i] = ^(rdd_sig_lane0[STATE_LSB-1:0] & ROW[STATE_LSB-1:0]);
      assign rdd_sig_lane1_term[i] = ^(rdd_sig_lane1 & ROW);
      assign rdd_sig_fold0[i] = ^((rdd_sig_top0 ^ rdd_sig_acc_q) & ROW[RDD_CRC_REC_W-1:STATE_LSB]);
      assign rdd_sig_adv_lane0[i] = ^(rdd_sig_after0 & ROW[RDD_CRC_REC_W-1:STATE_LSB]);
      assign rdd_sig_restart[i] = SEED_ADVANCED ^ rdd_sig_data1[i];
    end
  endgenerate

  // Term stage
  generate
    if (TERM_STAGE) begin : g_term_stage
      reg [1:0] valid_q;
      reg [RDD_SIG_W-1:0] low0_q;
      reg [RDD_SIG_W-1:0] top0_q;
      reg [RDD_SIG_W-1:0] data1_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 2'b00;
        end else begin
          valid_q <= {rec[RDD_REC_W+RDD_REC_VALID_BIT], rec[RDD_REC_VALID_BIT]};
        end
      end

      always @(posedge clk) begin
        low0_q  <= rdd_sig_low0_term;
        top0_q  <= rdd_sig_lane0[RDD_CRC_REC_W-1:STATE_LSB];
        data1_q <= rdd_sig_lane1_term;
      end

      assign rdd_sig_valid = valid_q;
      assign rdd_sig_low0  = low0_q;
      assign rdd_sig_top0  = top0_q;
      assign rdd_sig_data1 = data1_q;
    end else begin : g_term_direct
      assign rdd_sig_valid = {rec[RDD_REC_W+RDD_REC_VALID_BIT], rec[RDD_REC_VALID_BIT]};
      assign rdd_sig_low0  = rdd_sig_low0_term;
      assign rdd_sig_top0  = rdd_sig_lane0[RDD_CRC_REC_W-1:STATE_LSB];
      assign rdd_sig_data1 = rdd_sig_lane1_term;
    end
  endgenerate

  // Lane results
  assign rdd_sig_after0 = rdd_sig_valid[0] ? (rdd_sig_low0 ^ rdd_sig_fold0) : rdd_sig_acc_q;
  assign rdd_sig_after1 = rdd_sig_valid[1] ? (rdd_sig_adv_lane0 ^ rdd_sig_data1) : rdd_sig_after0;

  // Next state
  always @* begin
    rdd_sig_acc_d = rdd_sig_after1;
    if (discard | save) begin
      rdd_sig_acc_d = RDD_CRC_SEED;
    end else if (test) begin
      rdd_sig_acc_d = rdd_sig_save_q;
    end else begin
      case (close)
        RDD_CLOSE_L0: rdd_sig_acc_d = rdd_sig_valid[1] ? rdd_sig_restart : RDD_CRC_SEED;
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

  // Compares as the signature forms
  // A two-lane close gives A^255 * after0 ^ data1, and that advance is the deepest tree of the
  // cycle. For that case we compare after0 with A^-255 * (data1 ^ compare_sig) instead, which
  // moves the advance onto the data side, in parallel with lane 0, so the compare adds only its
  // own XOR and OR trees.
  generate
    if (COMPARES > 0) begin : g_compare
      reg [1:0] differ_r;

      wire two_lanes = rdd_sig_sig_load & ~test & (close == RDD_CLOSE_L1) & rdd_sig_valid[1];
      wire [RDD_SIG_W-1:0] direct_sig = !rdd_sig_sig_load ? sig_q :
          (!test && (close == RDD_CLOSE_EMPTY)) ? rdd_sig_acc_q : rdd_sig_after0;
      wire [1:0] differ_d;

      genvar k;
      for (k = 0; k < COMPARES; k = k + 1) begin : g_sig
        wire [RDD_SIG_W-1:0] reference = compare_sig[k*RDD_SIG_W+:RDD_SIG_W];
        wire [RDD_SIG_W-1:0] data_reference = rdd_sig_data1 ^ reference;
        wire [RDD_SIG_W-1:0] lane0_target;

        for (i = 0; i < RDD_SIG_W; i = i + 1) begin : g_row
          localparam [RDD_SIG_W-1:0] INVERSE_ROW = crc_inverse_row(i);

          assign lane0_target[i] = ^(data_reference & INVERSE_ROW);
        end

        assign differ_d[k] = two_lanes ? |(rdd_sig_after0 ^ lane0_target) :
            |(direct_sig ^ reference);
      end

      for (k = COMPARES; k < 2; k = k + 1) begin : g_spare
        assign differ_d[k] = 1'b0;

        wire unused = ^compare_sig[k*RDD_SIG_W+:RDD_SIG_W];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          differ_r <= 2'b00;
        end else begin
          differ_r <= differ_d;
        end
      end

      assign differ_q = differ_r;
    end else begin : g_no_compare
      assign differ_q = 2'b00;

      wire unused = ^compare_sig;
    end
  endgenerate

  // Self-test save
  always @(posedge clk) begin
    if (save) begin
      rdd_sig_save_q <= rdd_sig_acc_q;
    end
  end

endmodule
