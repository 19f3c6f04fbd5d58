// Store record pipeline of one core. Buffered store records are decoded in r1,
// registered into r2 and turned into a granule with its byte mask and data, the
// doubleword going to the half that address bit 3 names. A discard empties r2.
module rdd_vsb_rec (
    clk,
    rst_n,
    rdd_vsb_enable,
    rbk_discard,
    rdd_vsb_rec_r1,
    rdd_vsb_store_r1,
    rdd_vsb_addr_r1,
    rdd_vsb_store_r2,
    rdd_vsb_keep_r2,
    rdd_vsb_fence_r2,
    rdd_vsb_bound_r2,
    rdd_vsb_addr_r2,
    rdd_vsb_sdata_r2,
    rdd_vsb_smask_r2,
    rdd_vsb_dev_r2,
    rdd_vsb_gran_r2,
    rdd_vsb_mask_r2,
    rdd_vsb_data_r2
);

  `include "rdd_defs.vh"

  localparam STRB_W = RDD_AXI_STRB_W;
  localparam DATA_W = RDD_AXI_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire rdd_vsb_enable;
  input wire rbk_discard;
  input wire [2*RDD_REC_W-1:0] rdd_vsb_rec_r1;
  output wire [1:0] rdd_vsb_store_r1;
  output wire [2*RDD_PADDR_W-1:0] rdd_vsb_addr_r1;
  output reg [1:0] rdd_vsb_store_r2;
  output wire [1:0] rdd_vsb_keep_r2;
  output reg [1:0] rdd_vsb_fence_r2;
  output reg [1:0] rdd_vsb_bound_r2;
  output reg [2*RDD_PADDR_W-1:0] rdd_vsb_addr_r2;
  output reg [2*RDD_XLEN-1:0] rdd_vsb_sdata_r2;
  output reg [15:0] rdd_vsb_smask_r2;
  output reg [1:0] rdd_vsb_dev_r2;
  output reg [2*RDD_GRAN_W-1:0] rdd_vsb_gran_r2;
  output reg [2*STRB_W-1:0] rdd_vsb_mask_r2;
  output reg [2*DATA_W-1:0] rdd_vsb_data_r2;

  // Record decode in r1
  wire [RDD_REC_W-1:0] rdd_vsb_rec0_r1 = rdd_vsb_rec_r1[0+:RDD_REC_W];
  wire [RDD_REC_W-1:0] rdd_vsb_rec1_r1 = rdd_vsb_rec_r1[RDD_REC_W+:RDD_REC_W];
  wire [1:0] rdd_vsb_valid_r1 = {
    rdd_vsb_rec1_r1[RDD_REC_VALID_BIT], rdd_vsb_rec0_r1[RDD_REC_VALID_BIT]
  } & {2{rdd_vsb_enable}};
  wire [1:0] rdd_vsb_fence_r1;
  wire [1:0] rdd_vsb_bound_r1;

  assign rdd_vsb_store_r1[0] = rdd_vsb_valid_r1[0] & rdd_vsb_rec0_r1[RDD_REC_STORE_BIT] &
      ~rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] &
      ~rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL];
  assign rdd_vsb_store_r1[1] = rdd_vsb_valid_r1[1] & rdd_vsb_rec1_r1[RDD_REC_STORE_BIT] &
      ~rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] &
      ~rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL];
  assign rdd_vsb_fence_r1 = rdd_vsb_valid_r1 & {
    rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE],
    rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE]
  };
  assign rdd_vsb_bound_r1 = rdd_vsb_valid_r1 & {
    rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY],
    rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY]
  };
  assign rdd_vsb_addr_r1 = {
    rdd_vsb_rec1_r1[RDD_REC_SADDR_LSB+:RDD_PADDR_W], rdd_vsb_rec0_r1[RDD_REC_SADDR_LSB+:RDD_PADDR_W]
  };

  // Record register into r2, emptied by a discard
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_store_r2 <= 2'b00;
      rdd_vsb_fence_r2 <= 2'b00;
      rdd_vsb_bound_r2 <= 2'b00;
    end else begin
      rdd_vsb_store_r2 <= rdd_vsb_store_r1 & ~{2{rbk_discard}};
      rdd_vsb_fence_r2 <= rdd_vsb_fence_r1 & ~{2{rbk_discard}};
      rdd_vsb_bound_r2 <= rdd_vsb_bound_r1 & ~{2{rbk_discard}};
    end
  end

  always @(posedge clk) begin
    rdd_vsb_addr_r2 <= rdd_vsb_addr_r1;
    rdd_vsb_sdata_r2 <= {
      rdd_vsb_rec1_r1[RDD_REC_SDATA_LSB+:RDD_XLEN], rdd_vsb_rec0_r1[RDD_REC_SDATA_LSB+:RDD_XLEN]
    };
    rdd_vsb_smask_r2 <= {
      rdd_vsb_rec1_r1[RDD_REC_MASK_LSB+:8], rdd_vsb_rec0_r1[RDD_REC_MASK_LSB+:8]
    };
    rdd_vsb_dev_r2 <= {
      rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE],
      rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE]
    };
  end

  // Lane granules in r2
  assign rdd_vsb_keep_r2 = rdd_vsb_store_r2 & ~{2{rbk_discard}};
  reg [RDD_XLEN-1:0] rdd_vsb_dword_r2;
  integer lane;
  integer b;

  always @* begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      rdd_vsb_gran_r2[lane*RDD_GRAN_W+:RDD_GRAN_W] =
          rdd_vsb_addr_r2[lane*RDD_PADDR_W+RDD_GRAN_LSB+:RDD_GRAN_W];
      for (b = 0; b < 8; b = b + 1) begin
        rdd_vsb_dword_r2[8*b+:8] = rdd_vsb_sdata_r2[lane*RDD_XLEN+8*b+:8] &
            {8{rdd_vsb_smask_r2[lane*8+b]}};
      end
      if (rdd_vsb_addr_r2[lane*RDD_PADDR_W+3]) begin
        rdd_vsb_mask_r2[lane*STRB_W+:STRB_W] = {rdd_vsb_smask_r2[lane*8+:8], 8'h00};
        rdd_vsb_data_r2[lane*DATA_W+:DATA_W] = {rdd_vsb_dword_r2, {RDD_XLEN{1'b0}}};
      end else begin
        rdd_vsb_mask_r2[lane*STRB_W+:STRB_W] = {8'h00, rdd_vsb_smask_r2[lane*8+:8]};
        rdd_vsb_data_r2[lane*DATA_W+:DATA_W] = {{RDD_XLEN{1'b0}}, rdd_vsb_dword_r2};
      end
    end
  end

  // Record fields the buffer does not use
  wire rdd_vsb_unused = ^{
    rdd_vsb_rec0_r1[RDD_REC_W-2:RDD_REC_VALUE_LSB],
    rdd_vsb_rec1_r1[RDD_REC_W-2:RDD_REC_VALUE_LSB],
    rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_CONT],
    rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_CONT],
    rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_TRAP],
    rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_TRAP]
  };

endmodule
