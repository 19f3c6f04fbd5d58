// Check that the inverse rows of rdd_sig_acc undo the lane-1 advance (A^255 * A^-255 = I)
module rdd_sig_inverse;
  `include "rdd_defs.vh"

  // Unconnected: only its constant functions are called
  rdd_sig_acc #(.COMPARES(1)) u_acc ();

  reg [RDD_CRC_REC_W-1:0] row;
  reg [RDD_SIG_W-1:0] inverse[0:RDD_SIG_W-1];
  reg [RDD_SIG_W-1:0] product;
  integer i;
  integer k;
  integer errors;

  initial begin
    errors = 0;
    for (k = 0; k < RDD_SIG_W; k = k + 1) begin
      inverse[k] = u_acc.crc_inverse_row(k);
    end

    // Row i of the product is the sum of the inverse rows that row i of A^255 selects
    for (i = 0; i < RDD_SIG_W; i = i + 1) begin
      row = u_acc.crc_row(i);
      product = {RDD_SIG_W{1'b0}};
      for (k = 0; k < RDD_SIG_W; k = k + 1) begin
        if (row[RDD_CRC_REC_W-RDD_SIG_W+k]) begin
          product = product ^ inverse[k];
        end
      end
      if (product !== ({{(RDD_SIG_W - 1) {1'b0}}, 1'b1} << i)) begin
        errors = errors + 1;
      end
    end

    if (errors == 0) begin
      $display("PASS A^255 * A^-255 = I");
    end else begin
      $display("FAIL %0d rows of A^255 * A^-255 differ from the identity", errors);
    end
    $finish;
  end
endmodule
