// Hsiao (72,64) SECDED check-bit generator
module rdd_secded_enc (
    data,
    check
);

  `include "rdd_defs.vh"

  input wire [RDD_XLEN-1:0] data;
  output wire [7:0] check;

  // Row masks of the parity-check matrix. Every data column has odd weight
  // (56 of weight three, 8 of weight five) and every row holds 26 ones.
  localparam [63:0] ROW0 = 64'hF100_0000_001F_FFFF;
  localparam [63:0] ROW1 = 64'hE300_000F_FFE0_003F;
  localparam [63:0] ROW2 = 64'hC700_3FF0_03E0_07C1;
  localparam [63:0] ROW3 = 64'h8F0F_C0F0_3C20_7842;
  localparam [63:0] ROW4 = 64'h1F71_C711_C443_8884;
  localparam [63:0] ROW5 = 64'h3EB6_5926_488C_9108;
  localparam [63:0] ROW6 = 64'h7CDA_AA4A_9115_2210;
  localparam [63:0] ROW7 = 64'hF8ED_348D_221A_4420;

  assign check[0] = ^(data & ROW0);
  assign check[1] = ^(data & ROW1);
  assign check[2] = ^(data & ROW2);
  assign check[3] = ^(data & ROW3);
  assign check[4] = ^(data & ROW4);
  assign check[5] = ^(data & ROW5);
  assign check[6] = ^(data & ROW6);
  assign check[7] = ^(data & ROW7);

endmodule
