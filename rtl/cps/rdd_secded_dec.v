// Hsiao (72,64) SECDED check and correction
module rdd_secded_dec (
    data,
    check,
    data_fixed,
    sbe,
    dbe
);

  `include "rdd_defs.vh"

  input wire [RDD_XLEN-1:0] data;
  input wire [7:0] check;
  output wire [RDD_XLEN-1:0] data_fixed;
  output wire sbe;
  output wire dbe;

  localparam [63:0] ROW0 = 64'hF100_0000_001F_FFFF;
  localparam [63:0] ROW1 = 64'hE300_000F_FFE0_003F;
  localparam [63:0] ROW2 = 64'hC700_3FF0_03E0_07C1;
  localparam [63:0] ROW3 = 64'h8F0F_C0F0_3C20_7842;
  localparam [63:0] ROW4 = 64'h1F71_C711_C443_8884;
  localparam [63:0] ROW5 = 64'h3EB6_5926_488C_9108;
  localparam [63:0] ROW6 = 64'h7CDA_AA4A_9115_2210;
  localparam [63:0] ROW7 = 64'hF8ED_348D_221A_4420;

  wire [7:0] check_calc;
  wire [7:0] syndrome;
  wire [RDD_XLEN-1:0] flip;
  wire check_bit_error;

  rdd_secded_enc u_enc (
      .data (data),
      .check(check_calc)
  );

  assign syndrome = check ^ check_calc;

  // Column match per data bit
  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < RDD_XLEN; bit_idx = bit_idx + 1) begin : g_col
      assign flip[bit_idx] = (syndrome == {
        ROW7[bit_idx],
        ROW6[bit_idx],
        ROW5[bit_idx],
        ROW4[bit_idx],
        ROW3[bit_idx],
        ROW2[bit_idx],
        ROW1[bit_idx],
        ROW0[bit_idx]
      });
    end
  endgenerate

  // A weight-one syndrome is an error in a stored check bit.
  assign check_bit_error = (syndrome != 8'd0) && ((syndrome & (syndrome - 8'd1)) == 8'd0);

  assign data_fixed = data ^ flip;
  assign sbe = (|flip) || check_bit_error;
  assign dbe = (syndrome != 8'd0) && !sbe;

endmodule
