// Retirement port register of one core, both lanes packed as records
module rdd_stg_ret (
    clk,
    rst_n,
    ret_valid,
    ret_pc,
    ret_dst_class,
    ret_dst_index,
    ret_value,
    ret_store,
    ret_st_addr,
    ret_st_data,
    ret_st_mask,
    ret_flags,
    ret_ready,
    rec_r1
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [1:0] ret_valid;
  input wire [2*RDD_XLEN-1:0] ret_pc;
  input wire [3:0] ret_dst_class;
  input wire [9:0] ret_dst_index;
  input wire [2*RDD_XLEN-1:0] ret_value;
  input wire [1:0] ret_store;
  input wire [2*RDD_PADDR_W-1:0] ret_st_addr;
  input wire [2*RDD_XLEN-1:0] ret_st_data;
  input wire [15:0] ret_st_mask;
  input wire [2*RDD_FLAGS_W-1:0] ret_flags;
  input wire ret_ready;
  output wire [2*RDD_REC_W-1:0] rec_r1;

  localparam FIELDS_W = RDD_REC_W - 1;

  reg [1:0] valid_r1;
  reg [2*FIELDS_W-1:0] fields_r1;

  // Valid follows the ready this core saw
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 2'b00;
    end else begin
      valid_r1 <= ret_valid & {2{ret_ready}};
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      always @(posedge clk) begin
        fields_r1[lane*FIELDS_W+:FIELDS_W] <= {
          ret_pc[lane*RDD_XLEN+:RDD_XLEN],
          ret_dst_class[lane*2+:2],
          ret_dst_index[lane*5+:5],
          ret_value[lane*RDD_XLEN+:RDD_XLEN],
          ret_store[lane],
          ret_st_addr[lane*RDD_PADDR_W+:RDD_PADDR_W],
          ret_st_data[lane*RDD_XLEN+:RDD_XLEN],
          ret_st_mask[lane*8+:8],
          ret_flags[lane*RDD_FLAGS_W+:RDD_FLAGS_W]
        };
      end

      assign rec_r1[lane*RDD_REC_W+:RDD_REC_W] = {
        valid_r1[lane], fields_r1[lane*FIELDS_W+:FIELDS_W]
      };
    end
  endgenerate

endmodule
