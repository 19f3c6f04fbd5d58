// Open tail granule and staging FIFO of one half of the store buffer. Each
// store either merges into the open tail or opens a new entry, and the granule
// it replaces moves into the staging FIFO, which writes one granule into the
// data RAM in each cycle the write port is granted. The release side looks up
// granules that have not reached the RAM yet.
module rdd_vsb_tail (
    clk,
    rst_n,
    rdd_vsb_keep_r2,
    rdd_vsb_gran_r2,
    rdd_vsb_tag_r2,
    rdd_vsb_dev_r2,
    rdd_vsb_mask_r2,
    rdd_vsb_data_r2,
    ivl_close_r2,
    rbk_discard,
    rdd_vsb_close_now,
    rdd_vsb_flush,
    rdd_vsb_tail_idx,
    rdd_vsb_tail_idx_next,
    rdd_vsb_alloc_r2,
    rdd_vsb_idx_r2,
    rdd_vsb_wr_grant,
    rdd_vsb_ram_wr_en,
    rdd_vsb_ram_wr_addr,
    rdd_vsb_ram_wr_data,
    rdd_vsb_bypass_idx,
    rdd_vsb_bypass_hit,
    rdd_vsb_bypass_data,
    rdd_vsb_stage_count,
    rdd_vsb_open_full,
    rdd_vsb_open_idx
);

  `include "rdd_defs.vh"

  parameter STAGE_DEPTH = 8;

  localparam IDX_W = RDD_VSB_IDX_W;
  localparam STRB_W = RDD_AXI_STRB_W;
  localparam DATA_W = RDD_AXI_DATA_W;
  localparam STAGE_W = $clog2(STAGE_DEPTH);
  localparam COUNT_W = STAGE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [1:0] rdd_vsb_keep_r2;
  input wire [2*RDD_GRAN_W-1:0] rdd_vsb_gran_r2;
  input wire [2*RDD_TAG_W-1:0] rdd_vsb_tag_r2;
  input wire [1:0] rdd_vsb_dev_r2;
  input wire [2*STRB_W-1:0] rdd_vsb_mask_r2;
  input wire [2*DATA_W-1:0] rdd_vsb_data_r2;
  input wire [1:0] ivl_close_r2;
  input wire rbk_discard;
  input wire rdd_vsb_close_now;
  input wire rdd_vsb_flush;
  input wire [IDX_W-1:0] rdd_vsb_tail_idx;
  input wire [IDX_W-1:0] rdd_vsb_tail_idx_next;
  output wire [1:0] rdd_vsb_alloc_r2;
  output wire [2*IDX_W-1:0] rdd_vsb_idx_r2;
  input wire rdd_vsb_wr_grant;
  output wire rdd_vsb_ram_wr_en;
  output wire [IDX_W-1:0] rdd_vsb_ram_wr_addr;
  output wire [DATA_W-1:0] rdd_vsb_ram_wr_data;
  input wire [IDX_W-1:0] rdd_vsb_bypass_idx;
  output reg rdd_vsb_bypass_hit;
  output reg [DATA_W-1:0] rdd_vsb_bypass_data;
  output wire [COUNT_W-1:0] rdd_vsb_stage_count;
  output wire rdd_vsb_open_full;
  output wire [IDX_W-1:0] rdd_vsb_open_idx;

  // Byte merge
  function [DATA_W-1:0] merge_bytes;
    input [DATA_W-1:0] old_data;
    input [DATA_W-1:0] new_data;
    input [STRB_W-1:0] strb;
    integer b;
    begin
      for (b = 0; b < STRB_W; b = b + 1) begin
        merge_bytes[8*b+:8] = strb[b] ? new_data[8*b+:8] : old_data[8*b+:8];
      end
    end
  endfunction

  // Tail granule: full while it holds a granule not yet staged, open while
  // stores may still merge into it
  reg rdd_vsb_open_full_q;
  reg rdd_vsb_open_q;
  reg [IDX_W-1:0] rdd_vsb_open_idx_q;
  reg [RDD_GRAN_W-1:0] rdd_vsb_open_gran_q;
  reg [RDD_TAG_W-1:0] rdd_vsb_open_tag_q;
  reg rdd_vsb_open_dev_q;
  reg [DATA_W-1:0] rdd_vsb_open_data_q;

  // Staging FIFO
  reg [IDX_W-1:0] rdd_vsb_stage_idx_q[0:STAGE_DEPTH-1];
  reg [DATA_W-1:0] rdd_vsb_stage_data_q[0:STAGE_DEPTH-1];
  reg [STAGE_W-1:0] rdd_vsb_stage_rd_q;
  reg [STAGE_W-1:0] rdd_vsb_stage_wr_q;
  reg [COUNT_W-1:0] rdd_vsb_stage_count_q;

  wire [RDD_GRAN_W-1:0] rdd_vsb_gran0_r2 = rdd_vsb_gran_r2[0+:RDD_GRAN_W];
  wire [RDD_GRAN_W-1:0] rdd_vsb_gran1_r2 = rdd_vsb_gran_r2[RDD_GRAN_W+:RDD_GRAN_W];
  wire [RDD_TAG_W-1:0] rdd_vsb_tag0_r2 = rdd_vsb_tag_r2[0+:RDD_TAG_W];
  wire [RDD_TAG_W-1:0] rdd_vsb_tag1_r2 = rdd_vsb_tag_r2[RDD_TAG_W+:RDD_TAG_W];
  wire [DATA_W-1:0] rdd_vsb_data0_r2 = rdd_vsb_data_r2[0+:DATA_W];
  wire [DATA_W-1:0] rdd_vsb_data1_r2 = rdd_vsb_data_r2[DATA_W+:DATA_W];
  wire [STRB_W-1:0] rdd_vsb_mask0_r2 = rdd_vsb_mask_r2[0+:STRB_W];
  wire [STRB_W-1:0] rdd_vsb_mask1_r2 = rdd_vsb_mask_r2[STRB_W+:STRB_W];
  wire rdd_vsb_close_lane0_r2 = ivl_close_r2 == RDD_CLOSE_L0;
  wire rdd_vsb_close_lane1_r2 = (ivl_close_r2 == RDD_CLOSE_L1) | (ivl_close_r2 == RDD_CLOSE_EMPTY);

  // A close before lane 0 ends the tail that the earlier cycles left open
  wire rdd_vsb_open_eff = rdd_vsb_open_q & ~rdd_vsb_close_now;

  // Lane 0 against the tail
  wire rdd_vsb_merge0_r2 = rdd_vsb_keep_r2[0] & rdd_vsb_open_eff & (rdd_vsb_gran0_r2 == rdd_vsb_open_gran_q) &
      (rdd_vsb_tag0_r2 == rdd_vsb_open_tag_q) & ~rdd_vsb_dev_r2[0] & ~rdd_vsb_open_dev_q;
  wire rdd_vsb_alloc0_r2 = rdd_vsb_keep_r2[0] & ~rdd_vsb_merge0_r2;
  wire [IDX_W-1:0] rdd_vsb_idx_a_r2 = rdd_vsb_alloc0_r2 ? rdd_vsb_tail_idx : rdd_vsb_open_idx_q;
  wire [RDD_GRAN_W-1:0] rdd_vsb_gran_a_r2 = rdd_vsb_alloc0_r2 ? rdd_vsb_gran0_r2 : rdd_vsb_open_gran_q;
  wire [RDD_TAG_W-1:0] rdd_vsb_tag_a_r2 = rdd_vsb_alloc0_r2 ? rdd_vsb_tag0_r2 : rdd_vsb_open_tag_q;
  wire rdd_vsb_dev_a_r2 = rdd_vsb_alloc0_r2 ? rdd_vsb_dev_r2[0] : rdd_vsb_open_dev_q;
  wire [DATA_W-1:0] rdd_vsb_data_a_r2 = rdd_vsb_alloc0_r2 ? rdd_vsb_data0_r2 :
      rdd_vsb_merge0_r2 ? merge_bytes(
      rdd_vsb_open_data_q, rdd_vsb_data0_r2, rdd_vsb_mask0_r2
  ) : rdd_vsb_open_data_q;
  wire rdd_vsb_full_a_r2 = rdd_vsb_alloc0_r2 | rdd_vsb_open_full_q;
  wire rdd_vsb_open_a_r2 = (rdd_vsb_alloc0_r2 | rdd_vsb_open_eff) & ~rdd_vsb_close_lane0_r2;

  // Lane 1 against the tail left by lane 0
  wire rdd_vsb_merge1_r2 = rdd_vsb_keep_r2[1] & rdd_vsb_open_a_r2 & (rdd_vsb_gran1_r2 == rdd_vsb_gran_a_r2) & (rdd_vsb_tag1_r2 == rdd_vsb_tag_a_r2) &
      ~rdd_vsb_dev_r2[1] & ~rdd_vsb_dev_a_r2;
  wire rdd_vsb_alloc1_r2 = rdd_vsb_keep_r2[1] & ~rdd_vsb_merge1_r2;
  wire [IDX_W-1:0] rdd_vsb_alloc1_idx_r2 = rdd_vsb_alloc0_r2 ? rdd_vsb_tail_idx_next :
      rdd_vsb_tail_idx;
  wire [IDX_W-1:0] rdd_vsb_idx_b_r2 = rdd_vsb_alloc1_r2 ? rdd_vsb_alloc1_idx_r2 : rdd_vsb_idx_a_r2;
  wire [RDD_GRAN_W-1:0] rdd_vsb_gran_b_r2 = rdd_vsb_alloc1_r2 ? rdd_vsb_gran1_r2 : rdd_vsb_gran_a_r2;
  wire [RDD_TAG_W-1:0] rdd_vsb_tag_b_r2 = rdd_vsb_alloc1_r2 ? rdd_vsb_tag1_r2 : rdd_vsb_tag_a_r2;
  wire rdd_vsb_dev_b_r2 = rdd_vsb_alloc1_r2 ? rdd_vsb_dev_r2[1] : rdd_vsb_dev_a_r2;
  wire [DATA_W-1:0] rdd_vsb_data_b_r2 = rdd_vsb_alloc1_r2 ? rdd_vsb_data1_r2 : rdd_vsb_merge1_r2 ? merge_bytes(
      rdd_vsb_data_a_r2, rdd_vsb_data1_r2, rdd_vsb_mask1_r2
  ) : rdd_vsb_data_a_r2;
  wire rdd_vsb_open_b_r2 = (rdd_vsb_alloc1_r2 | rdd_vsb_open_a_r2) & ~rdd_vsb_close_lane1_r2;

  assign rdd_vsb_alloc_r2 = {rdd_vsb_alloc1_r2, rdd_vsb_alloc0_r2};
  assign rdd_vsb_idx_r2   = {rdd_vsb_idx_b_r2, rdd_vsb_idx_a_r2};

  // Staging pushes. A closed tail with no store behind it is staged one cycle
  // late, which keeps the pushes to two a cycle when both lanes open entries
  // and the interval closes after lane 1.
  wire rdd_vsb_late_push = ~rdd_vsb_alloc0_r2 & ~rdd_vsb_alloc1_r2 & rdd_vsb_open_full_q & (~rdd_vsb_open_eff | rbk_discard);
  wire rdd_vsb_push_first = rdd_vsb_alloc0_r2 ? rdd_vsb_open_full_q : (rdd_vsb_alloc1_r2 ? rdd_vsb_full_a_r2 : rdd_vsb_late_push);
  wire [DATA_W-1:0] rdd_vsb_push_first_data = rdd_vsb_alloc0_r2 ? rdd_vsb_open_data_q : rdd_vsb_data_a_r2;
  wire rdd_vsb_push_second = rdd_vsb_alloc0_r2 & rdd_vsb_alloc1_r2;
  wire rdd_vsb_stage_pop = (rdd_vsb_stage_count_q != {COUNT_W{1'b0}}) & rdd_vsb_wr_grant;
  wire [STAGE_W-1:0] rdd_vsb_stage_wr_next = rdd_vsb_stage_wr_q + {{(STAGE_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_open_full_q <= 1'b0;
      rdd_vsb_open_q <= 1'b0;
    end else if (rbk_discard || rdd_vsb_flush) begin
      rdd_vsb_open_full_q <= 1'b0;
      rdd_vsb_open_q <= 1'b0;
    end else begin
      rdd_vsb_open_full_q <= rdd_vsb_alloc0_r2 | rdd_vsb_alloc1_r2 | (rdd_vsb_open_full_q & ~rdd_vsb_late_push);
      rdd_vsb_open_q <= rdd_vsb_open_b_r2;
    end
  end

  always @(posedge clk) begin
    rdd_vsb_open_idx_q  <= rdd_vsb_idx_b_r2;
    rdd_vsb_open_gran_q <= rdd_vsb_gran_b_r2;
    rdd_vsb_open_tag_q  <= rdd_vsb_tag_b_r2;
    rdd_vsb_open_dev_q  <= rdd_vsb_dev_b_r2;
    rdd_vsb_open_data_q <= rdd_vsb_data_b_r2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_stage_rd_q <= {STAGE_W{1'b0}};
      rdd_vsb_stage_wr_q <= {STAGE_W{1'b0}};
      rdd_vsb_stage_count_q <= {COUNT_W{1'b0}};
    end else if (rdd_vsb_flush) begin
      rdd_vsb_stage_rd_q <= {STAGE_W{1'b0}};
      rdd_vsb_stage_wr_q <= {STAGE_W{1'b0}};
      rdd_vsb_stage_count_q <= {COUNT_W{1'b0}};
    end else begin
      rdd_vsb_stage_rd_q <= rdd_vsb_stage_rd_q + {{(STAGE_W - 1) {1'b0}}, rdd_vsb_stage_pop};
      rdd_vsb_stage_wr_q <= rdd_vsb_stage_wr_q + {{(STAGE_W - 1) {1'b0}}, rdd_vsb_push_first} +
          {{(STAGE_W - 1) {1'b0}}, rdd_vsb_push_second};
      rdd_vsb_stage_count_q <= rdd_vsb_stage_count_q + {{(COUNT_W - 1) {1'b0}}, rdd_vsb_push_first} +
          {{(COUNT_W - 1) {1'b0}}, rdd_vsb_push_second} - {{(COUNT_W - 1) {1'b0}}, rdd_vsb_stage_pop};
    end
  end

  always @(posedge clk) begin
    if (rdd_vsb_push_first) begin
      rdd_vsb_stage_idx_q[rdd_vsb_stage_wr_q]  <= rdd_vsb_open_idx_q;
      rdd_vsb_stage_data_q[rdd_vsb_stage_wr_q] <= rdd_vsb_push_first_data;
    end else if (rdd_vsb_push_second) begin
      rdd_vsb_stage_idx_q[rdd_vsb_stage_wr_q]  <= rdd_vsb_idx_a_r2;
      rdd_vsb_stage_data_q[rdd_vsb_stage_wr_q] <= rdd_vsb_data_a_r2;
    end
    if (rdd_vsb_push_first && rdd_vsb_push_second) begin
      rdd_vsb_stage_idx_q[rdd_vsb_stage_wr_next]  <= rdd_vsb_idx_a_r2;
      rdd_vsb_stage_data_q[rdd_vsb_stage_wr_next] <= rdd_vsb_data_a_r2;
    end
  end

  // RAM write from the staging head in a granted cycle
  assign rdd_vsb_ram_wr_en   = rdd_vsb_stage_pop;
  assign rdd_vsb_ram_wr_addr = rdd_vsb_stage_idx_q[rdd_vsb_stage_rd_q];
  assign rdd_vsb_ram_wr_data = rdd_vsb_stage_data_q[rdd_vsb_stage_rd_q];

  // Release bypass. Staging can still hold the granule of a discarded entry
  // whose index was reused, so the youngest match wins. The tail register
  // needs no bypass. A closed tail is staged in the cycle after its close,
  // before a commit can have marked it verified, and the checker's half does
  // not read an entry while the tail register holds it.
  reg [STAGE_W-1:0] rdd_vsb_stage_slot;
  integer k;

  always @* begin
    rdd_vsb_bypass_hit  = 1'b0;
    rdd_vsb_bypass_data = rdd_vsb_stage_data_q[rdd_vsb_stage_rd_q];
    for (k = 0; k < STAGE_DEPTH; k = k + 1) begin
      rdd_vsb_stage_slot = rdd_vsb_stage_rd_q + k[STAGE_W-1:0];
      if ((k < rdd_vsb_stage_count_q) &&
          (rdd_vsb_stage_idx_q[rdd_vsb_stage_slot] == rdd_vsb_bypass_idx)) begin
        rdd_vsb_bypass_hit  = 1'b1;
        rdd_vsb_bypass_data = rdd_vsb_stage_data_q[rdd_vsb_stage_slot];
      end
    end
  end

  assign rdd_vsb_stage_count = rdd_vsb_stage_count_q;
  assign rdd_vsb_open_full   = rdd_vsb_open_full_q;
  assign rdd_vsb_open_idx    = rdd_vsb_open_idx_q;

endmodule
