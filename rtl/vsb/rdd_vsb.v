// Verified-store buffer. Buffered store records from the main core are merged
// into the open tail granule or given a new entry, tagged with their interval,
// and held until a commit covers their interval. Verified entries are released
// in order as single-beat writes and stay in the buffer, visible to the line
// lookup, until their write response returns. A discard drops every
// unverified entry in one cycle.
module rdd_vsb (
    clk,
    rst_n,
    stg_main_rec_r1,
    ivl_lane_tag_r2,
    ivl_close_r2,
    ivl_commit_valid,
    ivl_commit_tag,
    ivl_target_tag,
    rbk_discard,
    err_uncorr,
    stg_lookup_line,
    vsb_lookup_hit,
    vsb_rel_valid,
    vsb_rel_addr,
    vsb_rel_data,
    vsb_rel_strb,
    vsb_rel_device,
    stg_rel_ready,
    stg_rel_bvalid,
    stg_rel_berr,
    vsb_fence_hold,
    vsb_drained,
    vsb_space_ok,
    vsb_wr_err_valid,
    vsb_wr_err_addr
);

  `include "rdd_defs.vh"

  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;
  localparam STRB_W = RDD_AXI_STRB_W;
  localparam DATA_W = RDD_AXI_DATA_W;
  localparam STAGE_DEPTH = 8;
  localparam STAGE_COUNT_W = $clog2(STAGE_DEPTH) + 1;
  localparam SPACE_W = PTR_W + 1;
  // Stores that can reach the port after vsb_space_ok is computed and before
  // the ready it feeds falls: three port cycles of two lanes.
  localparam [SPACE_W-1:0] ARRIVAL_STORES = 6;
  // Staging writes guaranteed to drain while those stores come in
  localparam [SPACE_W-1:0] STAGE_DRAIN = 3;

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input wire [2*RDD_TAG_W-1:0] ivl_lane_tag_r2;
  input wire [1:0] ivl_close_r2;
  input wire ivl_commit_valid;
  input wire [RDD_TAG_W-1:0] ivl_commit_tag;
  input wire [RDD_TAG_W-1:0] ivl_target_tag;
  input wire rbk_discard;
  input wire err_uncorr;
  input wire [RDD_LINE_W-1:0] stg_lookup_line;
  output wire vsb_lookup_hit;
  output wire vsb_rel_valid;
  output wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  output wire [DATA_W-1:0] vsb_rel_data;
  output wire [STRB_W-1:0] vsb_rel_strb;
  output wire vsb_rel_device;
  input wire stg_rel_ready;
  input wire stg_rel_bvalid;
  input wire stg_rel_berr;
  output wire vsb_fence_hold;
  output wire vsb_drained;
  output wire vsb_space_ok;
  output wire vsb_wr_err_valid;
  output wire [RDD_PADDR_W-1:0] vsb_wr_err_addr;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_vsb_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_vsb_rst_n)
  );

  // Record decode in r1
  wire [RDD_REC_W-1:0] rdd_vsb_rec0_r1 = stg_main_rec_r1[0+:RDD_REC_W];
  wire [RDD_REC_W-1:0] rdd_vsb_rec1_r1 = stg_main_rec_r1[RDD_REC_W+:RDD_REC_W];
  wire [1:0] rdd_vsb_store_r1;
  wire [1:0] rdd_vsb_fence_r1;
  wire [2*RDD_PADDR_W-1:0] rdd_vsb_addr_r1;

  assign rdd_vsb_store_r1[0] = rdd_vsb_rec0_r1[RDD_REC_VALID_BIT] &
      rdd_vsb_rec0_r1[RDD_REC_STORE_BIT] & ~rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] &
      ~rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL];
  assign rdd_vsb_store_r1[1] = rdd_vsb_rec1_r1[RDD_REC_VALID_BIT] &
      rdd_vsb_rec1_r1[RDD_REC_STORE_BIT] & ~rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] &
      ~rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL];
  assign rdd_vsb_fence_r1[0] = rdd_vsb_rec0_r1[RDD_REC_VALID_BIT] &
      rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE];
  assign rdd_vsb_fence_r1[1] = rdd_vsb_rec1_r1[RDD_REC_VALID_BIT] &
      rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE];
  assign rdd_vsb_addr_r1 = {
    rdd_vsb_rec1_r1[RDD_REC_SADDR_LSB+:RDD_PADDR_W], rdd_vsb_rec0_r1[RDD_REC_SADDR_LSB+:RDD_PADDR_W]
  };

  // Record register into r2, emptied by a discard
  reg [1:0] rdd_vsb_store_r2;
  reg [1:0] rdd_vsb_fence_r2;
  reg [2*RDD_PADDR_W-1:0] rdd_vsb_addr_r2;
  reg [2*RDD_XLEN-1:0] rdd_vsb_sdata_r2;
  reg [15:0] rdd_vsb_smask_r2;
  reg [1:0] rdd_vsb_dev_r2;
  reg [RDD_TAG_W-1:0] rdd_vsb_target_tag_q;

  always @(posedge clk or negedge rdd_vsb_rst_n) begin
    if (!rdd_vsb_rst_n) begin
      rdd_vsb_store_r2 <= 2'b00;
      rdd_vsb_fence_r2 <= 2'b00;
      rdd_vsb_target_tag_q <= {RDD_TAG_W{1'b0}};
    end else begin
      rdd_vsb_store_r2 <= rdd_vsb_store_r1 & ~{2{rbk_discard}};
      rdd_vsb_fence_r2 <= rdd_vsb_fence_r1 & ~{2{rbk_discard}};
      rdd_vsb_target_tag_q <= ivl_target_tag;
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

  // Lane granules in r2: the doubleword goes to the half given by address bit 3
  wire [1:0] rdd_vsb_keep_r2 = rdd_vsb_store_r2 & ~{2{rbk_discard}};
  reg [2*RDD_GRAN_W-1:0] rdd_vsb_gran_r2;
  reg [2*STRB_W-1:0] rdd_vsb_mask_r2;
  reg [2*DATA_W-1:0] rdd_vsb_data_r2;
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

  // Submodule connections
  wire [1:0] rdd_vsb_alloc_r2;
  wire [2*IDX_W-1:0] rdd_vsb_idx_r2;
  wire [PTR_W-1:0] rdd_vsb_head_q;
  wire [PTR_W-1:0] rdd_vsb_tail_q;
  wire [PTR_W-1:0] rdd_vsb_rel_q;
  wire [PTR_W-1:0] rdd_vsb_sent_q;
  wire [PTR_W-1:0] rdd_vsb_count;
  wire [PTR_W-1:0] rdd_vsb_count_next;
  wire rdd_vsb_free_head;
  wire rdd_vsb_rd_verified;
  wire [RDD_GRAN_W-1:0] rdd_vsb_rd_gran;
  wire [STRB_W-1:0] rdd_vsb_rd_mask;
  wire rdd_vsb_rd_dev;
  wire [RDD_GRAN_W-1:0] rdd_vsb_head_gran;
  wire rdd_vsb_entry_hit;
  wire rdd_vsb_ram_wr_en;
  wire [IDX_W-1:0] rdd_vsb_ram_wr_addr;
  wire [DATA_W-1:0] rdd_vsb_ram_wr_data;
  wire rdd_vsb_ram_rd_en;
  wire [DATA_W-1:0] rdd_vsb_ram_rd_data;
  wire rdd_vsb_bypass_hit;
  wire [DATA_W-1:0] rdd_vsb_bypass_data;
  wire [STAGE_COUNT_W-1:0] rdd_vsb_stage_count;
  wire rdd_vsb_open_full;

  rdd_vsb_tail #(
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_tail (
      .clk(clk),
      .rst_n(rdd_vsb_rst_n),
      .rdd_vsb_keep_r2(rdd_vsb_keep_r2),
      .rdd_vsb_gran_r2(rdd_vsb_gran_r2),
      .rdd_vsb_tag_r2(ivl_lane_tag_r2),
      .rdd_vsb_dev_r2(rdd_vsb_dev_r2),
      .rdd_vsb_mask_r2(rdd_vsb_mask_r2),
      .rdd_vsb_data_r2(rdd_vsb_data_r2),
      .ivl_close_r2(ivl_close_r2),
      .rbk_discard(rbk_discard),
      .rdd_vsb_tail_idx(rdd_vsb_tail_q[IDX_W-1:0]),
      .rdd_vsb_alloc_r2(rdd_vsb_alloc_r2),
      .rdd_vsb_idx_r2(rdd_vsb_idx_r2),
      .rdd_vsb_ram_wr_en(rdd_vsb_ram_wr_en),
      .rdd_vsb_ram_wr_addr(rdd_vsb_ram_wr_addr),
      .rdd_vsb_ram_wr_data(rdd_vsb_ram_wr_data),
      .rdd_vsb_bypass_idx(rdd_vsb_rel_q[IDX_W-1:0]),
      .rdd_vsb_bypass_hit(rdd_vsb_bypass_hit),
      .rdd_vsb_bypass_data(rdd_vsb_bypass_data),
      .rdd_vsb_stage_count(rdd_vsb_stage_count),
      .rdd_vsb_open_full(rdd_vsb_open_full)
  );

  rdd_vsb_entries u_entries (
      .clk(clk),
      .rst_n(rdd_vsb_rst_n),
      .rdd_vsb_keep_r2(rdd_vsb_keep_r2),
      .rdd_vsb_alloc_r2(rdd_vsb_alloc_r2),
      .rdd_vsb_idx_r2(rdd_vsb_idx_r2),
      .rdd_vsb_gran_r2(rdd_vsb_gran_r2),
      .rdd_vsb_tag_r2(ivl_lane_tag_r2),
      .rdd_vsb_dev_r2(rdd_vsb_dev_r2),
      .rdd_vsb_mask_r2(rdd_vsb_mask_r2),
      .ivl_commit_valid(ivl_commit_valid),
      .ivl_commit_tag(ivl_commit_tag),
      .rdd_vsb_target_tag_q(rdd_vsb_target_tag_q),
      .rbk_discard(rbk_discard),
      .rdd_vsb_free_head(rdd_vsb_free_head),
      .rdd_vsb_rd_idx(rdd_vsb_rel_q[IDX_W-1:0]),
      .rdd_vsb_rd_verified(rdd_vsb_rd_verified),
      .rdd_vsb_rd_gran(rdd_vsb_rd_gran),
      .rdd_vsb_rd_mask(rdd_vsb_rd_mask),
      .rdd_vsb_rd_dev(rdd_vsb_rd_dev),
      .rdd_vsb_head_gran(rdd_vsb_head_gran),
      .stg_lookup_line(stg_lookup_line),
      .rdd_vsb_entry_hit(rdd_vsb_entry_hit),
      .rdd_vsb_head_q(rdd_vsb_head_q),
      .rdd_vsb_tail_q(rdd_vsb_tail_q),
      .rdd_vsb_count(rdd_vsb_count),
      .rdd_vsb_count_next(rdd_vsb_count_next)
  );

  rdd_ram_1r1w #(
      .DEPTH(RDD_VSB_ENTRIES),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk(clk),
      .wr_en(rdd_vsb_ram_wr_en),
      .wr_addr(rdd_vsb_ram_wr_addr),
      .wr_data(rdd_vsb_ram_wr_data),
      .rd_en(rdd_vsb_ram_rd_en),
      .rd_addr(rdd_vsb_rel_q[IDX_W-1:0]),
      .rd_data(rdd_vsb_ram_rd_data)
  );

  rdd_vsb_rel u_rel (
      .clk(clk),
      .rst_n(rdd_vsb_rst_n),
      .err_uncorr(err_uncorr),
      .rdd_vsb_tail_q(rdd_vsb_tail_q),
      .rdd_vsb_rel_q(rdd_vsb_rel_q),
      .rdd_vsb_rd_verified(rdd_vsb_rd_verified),
      .rdd_vsb_rd_gran(rdd_vsb_rd_gran),
      .rdd_vsb_rd_mask(rdd_vsb_rd_mask),
      .rdd_vsb_rd_dev(rdd_vsb_rd_dev),
      .rdd_vsb_bypass_hit(rdd_vsb_bypass_hit),
      .rdd_vsb_bypass_data(rdd_vsb_bypass_data),
      .rdd_vsb_ram_rd_en(rdd_vsb_ram_rd_en),
      .rdd_vsb_ram_rd_data(rdd_vsb_ram_rd_data),
      .rdd_vsb_head_gran(rdd_vsb_head_gran),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .stg_rel_ready(stg_rel_ready),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(stg_rel_berr),
      .rdd_vsb_free_head(rdd_vsb_free_head),
      .rdd_vsb_sent_q(rdd_vsb_sent_q),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr)
  );

  // Line lookup over the buffer and both pipeline stages
  assign vsb_lookup_hit = rdd_vsb_entry_hit |
      (rdd_vsb_store_r1[0] & (rdd_vsb_addr_r1[RDD_LINE_LSB+:RDD_LINE_W] == stg_lookup_line)) |
      (rdd_vsb_store_r1[1] &
       (rdd_vsb_addr_r1[RDD_PADDR_W+RDD_LINE_LSB+:RDD_LINE_W] == stg_lookup_line)) |
      (rdd_vsb_store_r2[0] & (rdd_vsb_addr_r2[RDD_LINE_LSB+:RDD_LINE_W] == stg_lookup_line)) |
      (rdd_vsb_store_r2[1] &
       (rdd_vsb_addr_r2[RDD_PADDR_W+RDD_LINE_LSB+:RDD_LINE_W] == stg_lookup_line));

  // Space for the stores that may still arrive
  wire [SPACE_W-1:0] rdd_vsb_inflight = {{(SPACE_W - 1) {1'b0}}, rdd_vsb_store_r1[0]} +
      {{(SPACE_W - 1) {1'b0}}, rdd_vsb_store_r1[1]} + {{(SPACE_W - 1) {1'b0}}, rdd_vsb_keep_r2[0]} +
      {{(SPACE_W - 1) {1'b0}}, rdd_vsb_keep_r2[1]};
  wire [SPACE_W-1:0] rdd_vsb_free_entries = RDD_VSB_ENTRIES[SPACE_W-1:0] - {1'b0, rdd_vsb_count};
  wire [SPACE_W+1:0] rdd_vsb_stage_need = {{(SPACE_W + 2 - STAGE_COUNT_W) {1'b0}}, rdd_vsb_stage_count} +
      {{(SPACE_W + 1) {1'b0}}, rdd_vsb_open_full} + {2'b00, rdd_vsb_inflight} +
      {2'b00, ARRIVAL_STORES} - {2'b00, STAGE_DRAIN};
  wire rdd_vsb_space_d = ({1'b0, rdd_vsb_free_entries} >= ({1'b0, rdd_vsb_inflight} + {1'b0, ARRIVAL_STORES})) &
      (rdd_vsb_stage_need <= STAGE_DEPTH[SPACE_W+1:0]);

  // Entries older than the youngest fence still waiting for a response
  reg [PTR_W-1:0] rdd_vsb_fence_count_q;
  reg [PTR_W-1:0] rdd_vsb_fence_count_next;
  wire [PTR_W-1:0] rdd_vsb_fence_base = rdd_vsb_fence_count_q -
      {{IDX_W{1'b0}}, rdd_vsb_free_head & (rdd_vsb_fence_count_q != {PTR_W{1'b0}})};
  wire [PTR_W-1:0] rdd_vsb_older_lane0 = rdd_vsb_count - {{IDX_W{1'b0}}, rdd_vsb_free_head};
  wire [PTR_W-1:0] rdd_vsb_older_lane1 = rdd_vsb_older_lane0 + {{IDX_W{1'b0}}, rdd_vsb_alloc_r2[0]};

  always @* begin
    if (rbk_discard) begin
      rdd_vsb_fence_count_next = (rdd_vsb_fence_base < rdd_vsb_count_next) ? rdd_vsb_fence_base :
          rdd_vsb_count_next;
    end else if (rdd_vsb_fence_r2[1]) begin
      rdd_vsb_fence_count_next = rdd_vsb_older_lane1;
    end else if (rdd_vsb_fence_r2[0]) begin
      rdd_vsb_fence_count_next = rdd_vsb_older_lane0;
    end else begin
      rdd_vsb_fence_count_next = rdd_vsb_fence_base;
    end
  end

  // Status registers
  reg rdd_vsb_fence_hold_q;
  reg rdd_vsb_drained_q;
  reg rdd_vsb_space_ok_q;

  always @(posedge clk or negedge rdd_vsb_rst_n) begin
    if (!rdd_vsb_rst_n) begin
      rdd_vsb_fence_count_q <= {PTR_W{1'b0}};
      rdd_vsb_fence_hold_q <= 1'b0;
      rdd_vsb_drained_q <= 1'b1;
      rdd_vsb_space_ok_q <= 1'b0;
    end else begin
      rdd_vsb_fence_count_q <= rdd_vsb_fence_count_next;
      rdd_vsb_fence_hold_q <= rdd_vsb_fence_count_next != {PTR_W{1'b0}};
      rdd_vsb_drained_q <= (rdd_vsb_store_r1 == 2'b00) & (rdd_vsb_store_r2 == 2'b00) &
          (rdd_vsb_count == {PTR_W{1'b0}});
      rdd_vsb_space_ok_q <= rdd_vsb_space_d;
    end
  end

  assign vsb_fence_hold = rdd_vsb_fence_hold_q;
  assign vsb_drained = rdd_vsb_drained_q;
  assign vsb_space_ok = rdd_vsb_space_ok_q;

  // Record fields the buffer does not use
  wire rdd_vsb_unused = ^{
    rdd_vsb_rec0_r1[RDD_REC_W-2:RDD_REC_VALUE_LSB],
    rdd_vsb_rec1_r1[RDD_REC_W-2:RDD_REC_VALUE_LSB],
    rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+:3],
    rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+:3],
    rdd_vsb_rec0_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_TRAP],
    rdd_vsb_rec1_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_TRAP],
    rdd_vsb_head_q,
    rdd_vsb_sent_q,
    rdd_vsb_rel_q[PTR_W-1]
  };

endmodule
