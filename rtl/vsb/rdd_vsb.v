// Verified-store buffer. Buffered store records from the main core are merged
// into the open tail granule or given a new entry, tagged with their interval,
// and held until a commit covers their interval. Verified entries are released
// in order as single-beat writes and stay in the buffer, visible to the line
// lookup, until their write response returns. A discard drops every
// unverified entry in one cycle. In split mode the ring becomes two halves:
// the main core's works as in lockstep, and the checker's takes the checker's
// stores untagged and releases each entry as soon as its tail closes.
module rdd_vsb (
    clk,
    rst_n,
    rbk_split_q,
    rbk_switch_busy,
    stg_main_rec_r1,
    stg_chk_rec_r1,
    ivl_lane_tag_r2,
    ivl_close_r2,
    ivl_commit_valid,
    ivl_commit_tag,
    ivl_target_tag,
    rbk_discard,
    err_uncorr,
    stg_lookup_line,
    stg_lookup_next_line,
    vsb_lookup_keep_hit,
    vsb_lookup_next_hit,
    stg_chk_lookup_line,
    stg_chk_lookup_next_line,
    vsb_chk_lookup_keep_hit,
    vsb_chk_lookup_next_hit,
    vsb_rel_valid,
    vsb_rel_addr,
    vsb_rel_data,
    vsb_rel_strb,
    vsb_rel_device,
    vsb_rel_core,
    stg_rel_ready,
    stg_rel_bvalid,
    stg_rel_berr,
    stg_rel_bvalid_chk,
    stg_rel_berr_chk,
    vsb_fence_hold,
    vsb_drained,
    vsb_space_ok,
    vsb_chk_fence_hold,
    vsb_chk_drained,
    vsb_chk_space_ok,
    vsb_all_drained,
    vsb_wr_err_valid,
    vsb_wr_err_addr,
    vsb_wr_err_core
);

  `include "rdd_defs.vh"

  localparam N = RDD_VSB_ENTRIES;
  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;
  localparam STRB_W = RDD_AXI_STRB_W;
  localparam DATA_W = RDD_AXI_DATA_W;
  localparam STAGE_DEPTH = 8;
  localparam STAGE_COUNT_W = $clog2(STAGE_DEPTH) + 1;
  localparam SPACE_W = PTR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire rbk_split_q;
  input wire rbk_switch_busy;
  input wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input wire [2*RDD_REC_W-1:0] stg_chk_rec_r1;
  input wire [2*RDD_TAG_W-1:0] ivl_lane_tag_r2;
  input wire [1:0] ivl_close_r2;
  input wire ivl_commit_valid;
  input wire [RDD_TAG_W-1:0] ivl_commit_tag;
  input wire [RDD_TAG_W-1:0] ivl_target_tag;
  input wire rbk_discard;
  input wire err_uncorr;
  // Line lookups: the line each core's head-read slot holds and the line it
  // loads next, answered in the next cycle (rdd_stg_lookup)
  input wire [RDD_LINE_W-1:0] stg_lookup_line;
  input wire [RDD_LINE_W-1:0] stg_lookup_next_line;
  output wire vsb_lookup_keep_hit;
  output wire vsb_lookup_next_hit;
  input wire [RDD_LINE_W-1:0] stg_chk_lookup_line;
  input wire [RDD_LINE_W-1:0] stg_chk_lookup_next_line;
  output wire vsb_chk_lookup_keep_hit;
  output wire vsb_chk_lookup_next_hit;
  output wire vsb_rel_valid;
  output wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  output wire [DATA_W-1:0] vsb_rel_data;
  output wire [STRB_W-1:0] vsb_rel_strb;
  output wire vsb_rel_device;
  output wire vsb_rel_core;
  input wire stg_rel_ready;
  input wire stg_rel_bvalid;
  input wire stg_rel_berr;
  input wire stg_rel_bvalid_chk;
  input wire stg_rel_berr_chk;
  output wire vsb_fence_hold;
  output wire vsb_drained;
  output wire vsb_space_ok;
  output wire vsb_chk_fence_hold;
  output wire vsb_chk_drained;
  output wire vsb_chk_space_ok;
  output wire vsb_all_drained;
  output wire vsb_wr_err_valid;
  output wire [RDD_PADDR_W-1:0] vsb_wr_err_addr;
  output wire vsb_wr_err_core;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_vsb_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_vsb_rst_n)
  );

  // Layout of the ring. It follows the mode one cycle late, and the cycle in
  // which the two differ puts every pointer back to its base. The mode only
  // changes while the buffer is empty, so nothing is lost there.
  reg  rdd_vsb_split_q;
  reg  rdd_vsb_busy_r1;
  reg  rdd_vsb_busy_r2;
  wire rdd_vsb_split = (RDD_CORES == 2) & rdd_vsb_split_q;
  wire rdd_vsb_split_next = (RDD_CORES == 2) & rbk_split_q;
  wire rdd_vsb_rebase = (RDD_CORES == 2) & (rbk_split_q != rdd_vsb_split_q);

  always @(posedge clk or negedge rdd_vsb_rst_n) begin
    if (!rdd_vsb_rst_n) begin
      rdd_vsb_split_q <= 1'b0;
      rdd_vsb_busy_r1 <= 1'b0;
      rdd_vsb_busy_r2 <= 1'b0;
    end else begin
      rdd_vsb_split_q <= rbk_split_q;
      rdd_vsb_busy_r1 <= rbk_switch_busy;
      rdd_vsb_busy_r2 <= rdd_vsb_busy_r1;
    end
  end

  // Record pipelines of both cores
  wire [1:0] rdd_vsb_store_r1;
  wire [2*RDD_PADDR_W-1:0] rdd_vsb_addr_r1;
  wire [1:0] rdd_vsb_store_r2;
  wire [1:0] rdd_vsb_keep_r2;
  wire [1:0] rdd_vsb_fence_r2;
  wire [1:0] rdd_vsb_bound_r2;
  wire [2*RDD_PADDR_W-1:0] rdd_vsb_addr_r2;
  wire [2*RDD_XLEN-1:0] rdd_vsb_sdata_r2;
  wire [15:0] rdd_vsb_smask_r2;
  wire [1:0] rdd_vsb_dev_r2;
  wire [2*RDD_GRAN_W-1:0] rdd_vsb_gran_r2;
  wire [2*STRB_W-1:0] rdd_vsb_mask_r2;
  wire [2*DATA_W-1:0] rdd_vsb_data_r2;

  wire [1:0] rdd_vsb_chk_store_r1;
  wire [2*RDD_PADDR_W-1:0] rdd_vsb_chk_addr_r1;
  wire [1:0] rdd_vsb_chk_store_r2;
  wire [1:0] rdd_vsb_chk_keep_r2;
  wire [1:0] rdd_vsb_chk_fence_r2;
  wire [1:0] rdd_vsb_chk_bound_r2;
  wire [2*RDD_PADDR_W-1:0] rdd_vsb_chk_addr_r2;
  wire [2*RDD_XLEN-1:0] rdd_vsb_chk_sdata_r2;
  wire [15:0] rdd_vsb_chk_smask_r2;
  wire [1:0] rdd_vsb_chk_dev_r2;
  wire [2*RDD_GRAN_W-1:0] rdd_vsb_chk_gran_r2;
  wire [2*STRB_W-1:0] rdd_vsb_chk_mask_r2;
  wire [2*DATA_W-1:0] rdd_vsb_chk_data_r2;

  rdd_vsb_rec u_rec (
      .clk(clk),
      .rst_n(rdd_vsb_rst_n),
      .rdd_vsb_enable(1'b1),
      .rbk_discard(rbk_discard),
      .rdd_vsb_rec_r1(stg_main_rec_r1),
      .rdd_vsb_store_r1(rdd_vsb_store_r1),
      .rdd_vsb_addr_r1(rdd_vsb_addr_r1),
      .rdd_vsb_store_r2(rdd_vsb_store_r2),
      .rdd_vsb_keep_r2(rdd_vsb_keep_r2),
      .rdd_vsb_fence_r2(rdd_vsb_fence_r2),
      .rdd_vsb_bound_r2(rdd_vsb_bound_r2),
      .rdd_vsb_addr_r2(rdd_vsb_addr_r2),
      .rdd_vsb_sdata_r2(rdd_vsb_sdata_r2),
      .rdd_vsb_smask_r2(rdd_vsb_smask_r2),
      .rdd_vsb_dev_r2(rdd_vsb_dev_r2),
      .rdd_vsb_gran_r2(rdd_vsb_gran_r2),
      .rdd_vsb_mask_r2(rdd_vsb_mask_r2),
      .rdd_vsb_data_r2(rdd_vsb_data_r2)
  );

  rdd_vsb_rec u_chk_rec (
      .clk(clk),
      .rst_n(rdd_vsb_rst_n),
      .rdd_vsb_enable(rdd_vsb_split),
      .rbk_discard(1'b0),
      .rdd_vsb_rec_r1(stg_chk_rec_r1),
      .rdd_vsb_store_r1(rdd_vsb_chk_store_r1),
      .rdd_vsb_addr_r1(rdd_vsb_chk_addr_r1),
      .rdd_vsb_store_r2(rdd_vsb_chk_store_r2),
      .rdd_vsb_keep_r2(rdd_vsb_chk_keep_r2),
      .rdd_vsb_fence_r2(rdd_vsb_chk_fence_r2),
      .rdd_vsb_bound_r2(rdd_vsb_chk_bound_r2),
      .rdd_vsb_addr_r2(rdd_vsb_chk_addr_r2),
      .rdd_vsb_sdata_r2(rdd_vsb_chk_sdata_r2),
      .rdd_vsb_smask_r2(rdd_vsb_chk_smask_r2),
      .rdd_vsb_dev_r2(rdd_vsb_chk_dev_r2),
      .rdd_vsb_gran_r2(rdd_vsb_chk_gran_r2),
      .rdd_vsb_mask_r2(rdd_vsb_chk_mask_r2),
      .rdd_vsb_data_r2(rdd_vsb_chk_data_r2)
  );

  reg [RDD_TAG_W-1:0] rdd_vsb_target_tag_q;

  always @(posedge clk or negedge rdd_vsb_rst_n) begin
    if (!rdd_vsb_rst_n) begin
      rdd_vsb_target_tag_q <= {RDD_TAG_W{1'b0}};
    end else begin
      rdd_vsb_target_tag_q <= ivl_target_tag;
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
  wire [IDX_W-1:0] rdd_vsb_tail_idx;
  wire [IDX_W-1:0] rdd_vsb_tail_idx_next;
  wire [IDX_W-1:0] rdd_vsb_rel_idx;
  wire rdd_vsb_free_head;
  wire rdd_vsb_rd_verified;
  wire [RDD_GRAN_W-1:0] rdd_vsb_rd_gran;
  wire [STRB_W-1:0] rdd_vsb_rd_mask;
  wire rdd_vsb_rd_dev;
  wire [RDD_GRAN_W-1:0] rdd_vsb_head_gran;
  wire rdd_vsb_keep_hit_d;
  wire rdd_vsb_next_hit_d;
  wire rdd_vsb_ram_wr_en;
  wire [IDX_W-1:0] rdd_vsb_ram_wr_addr;
  wire [DATA_W-1:0] rdd_vsb_ram_wr_data;
  wire rdd_vsb_bypass_hit;
  wire [DATA_W-1:0] rdd_vsb_bypass_data;
  wire [STAGE_COUNT_W-1:0] rdd_vsb_stage_count;
  wire rdd_vsb_open_full;
  wire [IDX_W-1:0] rdd_vsb_open_idx;

  wire [1:0] rdd_vsb_chk_alloc_r2;
  wire [2*IDX_W-1:0] rdd_vsb_chk_idx_r2;
  wire [PTR_W-1:0] rdd_vsb_chk_head_q;
  wire [PTR_W-1:0] rdd_vsb_chk_tail_q;
  wire [PTR_W-1:0] rdd_vsb_chk_rel_q;
  wire [PTR_W-1:0] rdd_vsb_chk_sent_q;
  wire [PTR_W-1:0] rdd_vsb_chk_count;
  wire [PTR_W-1:0] rdd_vsb_chk_count_next;
  wire [IDX_W-1:0] rdd_vsb_chk_tail_idx;
  wire [IDX_W-1:0] rdd_vsb_chk_tail_idx_next;
  wire [IDX_W-1:0] rdd_vsb_chk_rel_idx;
  wire rdd_vsb_chk_free_head;
  wire [RDD_GRAN_W-1:0] rdd_vsb_chk_rd_gran;
  wire [STRB_W-1:0] rdd_vsb_chk_rd_mask;
  wire rdd_vsb_chk_rd_dev;
  wire [RDD_GRAN_W-1:0] rdd_vsb_chk_head_gran;
  wire rdd_vsb_chk_keep_hit_d;
  wire rdd_vsb_chk_next_hit_d;
  wire rdd_vsb_chk_ram_wr_en;
  wire [IDX_W-1:0] rdd_vsb_chk_ram_wr_addr;
  wire [DATA_W-1:0] rdd_vsb_chk_ram_wr_data;
  wire rdd_vsb_chk_bypass_hit;
  wire [DATA_W-1:0] rdd_vsb_chk_bypass_data;
  wire [STAGE_COUNT_W-1:0] rdd_vsb_chk_stage_count;
  wire rdd_vsb_chk_open_full;
  wire [IDX_W-1:0] rdd_vsb_chk_open_idx;
  wire rdd_vsb_chk_rel_idle;

  wire rdd_vsb_ram_rd_en;
  wire [IDX_W-1:0] rdd_vsb_ram_rd_addr;
  wire [DATA_W-1:0] rdd_vsb_ram_rd_data;

  // RAM write turns. The checker's staging writes when it is its turn or the
  // main staging is empty.
  reg rdd_vsb_wr_turn_q;
  wire rdd_vsb_wr_req = rdd_vsb_stage_count != {STAGE_COUNT_W{1'b0}};
  wire rdd_vsb_chk_wr_req = rdd_vsb_split & (rdd_vsb_chk_stage_count != {STAGE_COUNT_W{1'b0}});
  wire rdd_vsb_chk_wr_grant = rdd_vsb_chk_wr_req & (~rdd_vsb_wr_req | rdd_vsb_wr_turn_q);

  always @(posedge clk or negedge rdd_vsb_rst_n) begin
    if (!rdd_vsb_rst_n) begin
      rdd_vsb_wr_turn_q <= 1'b0;
    end else if (rdd_vsb_ram_wr_en || rdd_vsb_chk_ram_wr_en) begin
      rdd_vsb_wr_turn_q <= rdd_vsb_ram_wr_en;
    end
  end

  // The checker's tail closes at every boundary record, in every cycle the
  // release side could take it, and from the halt on, after the records
  // that retired before it
  wire [1:0] rdd_vsb_chk_close_r2 = rdd_vsb_chk_bound_r2[0] ? RDD_CLOSE_L0 :
      rdd_vsb_chk_bound_r2[1] ? RDD_CLOSE_L1 : RDD_CLOSE_NONE;
  wire rdd_vsb_chk_close_now = rdd_vsb_chk_rel_idle | rdd_vsb_busy_r2;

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
      .rdd_vsb_close_now(1'b0),
      .rdd_vsb_flush(rdd_vsb_rebase),
      .rdd_vsb_tail_idx(rdd_vsb_tail_idx),
      .rdd_vsb_tail_idx_next(rdd_vsb_tail_idx_next),
      .rdd_vsb_alloc_r2(rdd_vsb_alloc_r2),
      .rdd_vsb_idx_r2(rdd_vsb_idx_r2),
      .rdd_vsb_wr_grant(~rdd_vsb_chk_wr_grant),
      .rdd_vsb_ram_wr_en(rdd_vsb_ram_wr_en),
      .rdd_vsb_ram_wr_addr(rdd_vsb_ram_wr_addr),
      .rdd_vsb_ram_wr_data(rdd_vsb_ram_wr_data),
      .rdd_vsb_bypass_idx(rdd_vsb_rel_idx),
      .rdd_vsb_bypass_hit(rdd_vsb_bypass_hit),
      .rdd_vsb_bypass_data(rdd_vsb_bypass_data),
      .rdd_vsb_stage_count(rdd_vsb_stage_count),
      .rdd_vsb_open_full(rdd_vsb_open_full),
      .rdd_vsb_open_idx(rdd_vsb_open_idx)
  );

  rdd_vsb_tail #(
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_chk_tail (
      .clk(clk),
      .rst_n(rdd_vsb_rst_n),
      .rdd_vsb_keep_r2(rdd_vsb_chk_keep_r2),
      .rdd_vsb_gran_r2(rdd_vsb_chk_gran_r2),
      .rdd_vsb_tag_r2({(2 * RDD_TAG_W) {1'b0}}),
      .rdd_vsb_dev_r2(rdd_vsb_chk_dev_r2),
      .rdd_vsb_mask_r2(rdd_vsb_chk_mask_r2),
      .rdd_vsb_data_r2(rdd_vsb_chk_data_r2),
      .ivl_close_r2(rdd_vsb_chk_close_r2),
      .rbk_discard(1'b0),
      .rdd_vsb_close_now(rdd_vsb_chk_close_now),
      .rdd_vsb_flush(rdd_vsb_rebase),
      .rdd_vsb_tail_idx(rdd_vsb_chk_tail_idx),
      .rdd_vsb_tail_idx_next(rdd_vsb_chk_tail_idx_next),
      .rdd_vsb_alloc_r2(rdd_vsb_chk_alloc_r2),
      .rdd_vsb_idx_r2(rdd_vsb_chk_idx_r2),
      .rdd_vsb_wr_grant(rdd_vsb_chk_wr_grant),
      .rdd_vsb_ram_wr_en(rdd_vsb_chk_ram_wr_en),
      .rdd_vsb_ram_wr_addr(rdd_vsb_chk_ram_wr_addr),
      .rdd_vsb_ram_wr_data(rdd_vsb_chk_ram_wr_data),
      .rdd_vsb_bypass_idx(rdd_vsb_chk_rel_idx),
      .rdd_vsb_bypass_hit(rdd_vsb_chk_bypass_hit),
      .rdd_vsb_bypass_data(rdd_vsb_chk_bypass_data),
      .rdd_vsb_stage_count(rdd_vsb_chk_stage_count),
      .rdd_vsb_open_full(rdd_vsb_chk_open_full),
      .rdd_vsb_open_idx(rdd_vsb_chk_open_idx)
  );

  rdd_vsb_entries u_entries (
      .clk(clk),
      .rst_n(rdd_vsb_rst_n),
      .rdd_vsb_split(rdd_vsb_split),
      .rdd_vsb_rebase(rdd_vsb_rebase),
      .rdd_vsb_keep_r2(rdd_vsb_keep_r2),
      .rdd_vsb_alloc_r2(rdd_vsb_alloc_r2),
      .rdd_vsb_idx_r2(rdd_vsb_idx_r2),
      .rdd_vsb_gran_r2(rdd_vsb_gran_r2),
      .rdd_vsb_tag_r2(ivl_lane_tag_r2),
      .rdd_vsb_dev_r2(rdd_vsb_dev_r2),
      .rdd_vsb_mask_r2(rdd_vsb_mask_r2),
      .rdd_vsb_chk_keep_r2(rdd_vsb_chk_keep_r2),
      .rdd_vsb_chk_alloc_r2(rdd_vsb_chk_alloc_r2),
      .rdd_vsb_chk_idx_r2(rdd_vsb_chk_idx_r2),
      .rdd_vsb_chk_gran_r2(rdd_vsb_chk_gran_r2),
      .rdd_vsb_chk_dev_r2(rdd_vsb_chk_dev_r2),
      .rdd_vsb_chk_mask_r2(rdd_vsb_chk_mask_r2),
      .ivl_commit_valid(ivl_commit_valid),
      .ivl_commit_tag(ivl_commit_tag),
      .rdd_vsb_target_tag_q(rdd_vsb_target_tag_q),
      .rbk_discard(rbk_discard),
      .rdd_vsb_free_head(rdd_vsb_free_head),
      .rdd_vsb_chk_free_head(rdd_vsb_chk_free_head),
      .rdd_vsb_rd_idx(rdd_vsb_rel_idx),
      .rdd_vsb_rd_verified(rdd_vsb_rd_verified),
      .rdd_vsb_rd_gran(rdd_vsb_rd_gran),
      .rdd_vsb_rd_mask(rdd_vsb_rd_mask),
      .rdd_vsb_rd_dev(rdd_vsb_rd_dev),
      .rdd_vsb_chk_rd_idx(rdd_vsb_chk_rel_idx),
      .rdd_vsb_chk_rd_gran(rdd_vsb_chk_rd_gran),
      .rdd_vsb_chk_rd_mask(rdd_vsb_chk_rd_mask),
      .rdd_vsb_chk_rd_dev(rdd_vsb_chk_rd_dev),
      .rdd_vsb_head_gran(rdd_vsb_head_gran),
      .rdd_vsb_chk_head_gran(rdd_vsb_chk_head_gran),
      .rdd_vsb_split_next(rdd_vsb_split_next),
      .stg_lookup_line(stg_lookup_line),
      .stg_lookup_next_line(stg_lookup_next_line),
      .rdd_vsb_keep_hit_d(rdd_vsb_keep_hit_d),
      .rdd_vsb_next_hit_d(rdd_vsb_next_hit_d),
      .stg_chk_lookup_line(stg_chk_lookup_line),
      .stg_chk_lookup_next_line(stg_chk_lookup_next_line),
      .rdd_vsb_chk_keep_hit_d(rdd_vsb_chk_keep_hit_d),
      .rdd_vsb_chk_next_hit_d(rdd_vsb_chk_next_hit_d),
      .rdd_vsb_head_q(rdd_vsb_head_q),
      .rdd_vsb_tail_q(rdd_vsb_tail_q),
      .rdd_vsb_count(rdd_vsb_count),
      .rdd_vsb_count_next(rdd_vsb_count_next),
      .rdd_vsb_tail_idx(rdd_vsb_tail_idx),
      .rdd_vsb_tail_idx_next(rdd_vsb_tail_idx_next),
      .rdd_vsb_chk_head_q(rdd_vsb_chk_head_q),
      .rdd_vsb_chk_tail_q(rdd_vsb_chk_tail_q),
      .rdd_vsb_chk_count(rdd_vsb_chk_count),
      .rdd_vsb_chk_count_next(rdd_vsb_chk_count_next),
      .rdd_vsb_chk_tail_idx(rdd_vsb_chk_tail_idx),
      .rdd_vsb_chk_tail_idx_next(rdd_vsb_chk_tail_idx_next)
  );

  rdd_ram_1r1w #(
      .DEPTH(RDD_VSB_ENTRIES),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk(clk),
      .wr_en(rdd_vsb_ram_wr_en | rdd_vsb_chk_ram_wr_en),
      .wr_addr(rdd_vsb_chk_ram_wr_en ? rdd_vsb_chk_ram_wr_addr : rdd_vsb_ram_wr_addr),
      .wr_data(rdd_vsb_chk_ram_wr_en ? rdd_vsb_chk_ram_wr_data : rdd_vsb_ram_wr_data),
      .rd_en(rdd_vsb_ram_rd_en),
      .rd_addr(rdd_vsb_ram_rd_addr),
      .rd_data(rdd_vsb_ram_rd_data)
  );

  rdd_vsb_rel u_rel (
      .clk(clk),
      .rst_n(rdd_vsb_rst_n),
      .err_uncorr(err_uncorr),
      .rdd_vsb_split(rdd_vsb_split),
      .rdd_vsb_rebase(rdd_vsb_rebase),
      .rdd_vsb_tail_q(rdd_vsb_tail_q),
      .rdd_vsb_rel_q(rdd_vsb_rel_q),
      .rdd_vsb_rel_idx(rdd_vsb_rel_idx),
      .rdd_vsb_rd_verified(rdd_vsb_rd_verified),
      .rdd_vsb_rd_gran(rdd_vsb_rd_gran),
      .rdd_vsb_rd_mask(rdd_vsb_rd_mask),
      .rdd_vsb_rd_dev(rdd_vsb_rd_dev),
      .rdd_vsb_bypass_hit(rdd_vsb_bypass_hit),
      .rdd_vsb_bypass_data(rdd_vsb_bypass_data),
      .rdd_vsb_chk_head_q(rdd_vsb_chk_head_q),
      .rdd_vsb_chk_tail_q(rdd_vsb_chk_tail_q),
      .rdd_vsb_chk_rel_q(rdd_vsb_chk_rel_q),
      .rdd_vsb_chk_rel_idx(rdd_vsb_chk_rel_idx),
      .rdd_vsb_chk_in_tail(rdd_vsb_chk_open_full && (rdd_vsb_chk_open_idx == rdd_vsb_chk_rel_idx)),
      .rdd_vsb_chk_rd_gran(rdd_vsb_chk_rd_gran),
      .rdd_vsb_chk_rd_mask(rdd_vsb_chk_rd_mask),
      .rdd_vsb_chk_rd_dev(rdd_vsb_chk_rd_dev),
      .rdd_vsb_chk_bypass_hit(rdd_vsb_chk_bypass_hit),
      .rdd_vsb_chk_bypass_data(rdd_vsb_chk_bypass_data),
      .rdd_vsb_chk_rel_idle(rdd_vsb_chk_rel_idle),
      .rdd_vsb_ram_rd_en(rdd_vsb_ram_rd_en),
      .rdd_vsb_ram_rd_addr(rdd_vsb_ram_rd_addr),
      .rdd_vsb_ram_rd_data(rdd_vsb_ram_rd_data),
      .rdd_vsb_head_gran(rdd_vsb_head_gran),
      .rdd_vsb_chk_head_gran(rdd_vsb_chk_head_gran),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .vsb_rel_core(vsb_rel_core),
      .stg_rel_ready(stg_rel_ready),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(stg_rel_berr),
      .stg_rel_bvalid_chk(stg_rel_bvalid_chk),
      .stg_rel_berr_chk(stg_rel_berr_chk),
      .rdd_vsb_free_head(rdd_vsb_free_head),
      .rdd_vsb_chk_free_head(rdd_vsb_chk_free_head),
      .rdd_vsb_sent_q(rdd_vsb_sent_q),
      .rdd_vsb_chk_sent_q(rdd_vsb_chk_sent_q),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr),
      .vsb_wr_err_core(vsb_wr_err_core)
  );

  // Line lookups, answered from registers for the next cycle: each line
  // against the entries and the second record stage as they stand after
  // this cycle. The first record stage of the next cycle is the asking unit's
  // own record register, which it compares itself.
  function rec_line_hit;
    input [1:0] store;
    input [2*RDD_LINE_W-1:0] lines;
    input [RDD_LINE_W-1:0] line;
    begin
      rec_line_hit = (store[0] & (lines[0+:RDD_LINE_W] == line)) |
          (store[1] & (lines[RDD_LINE_W+:RDD_LINE_W] == line));
    end
  endfunction

  wire [2*RDD_LINE_W-1:0] rdd_vsb_lines_r1 = {
    rdd_vsb_addr_r1[RDD_PADDR_W+RDD_LINE_LSB+:RDD_LINE_W], rdd_vsb_addr_r1[RDD_LINE_LSB+:RDD_LINE_W]
  };
  wire [2*RDD_LINE_W-1:0] rdd_vsb_chk_lines_r1 = {
    rdd_vsb_chk_addr_r1[RDD_PADDR_W+RDD_LINE_LSB+:RDD_LINE_W],
    rdd_vsb_chk_addr_r1[RDD_LINE_LSB+:RDD_LINE_W]
  };

  wire [1:0] rdd_vsb_store_r2_next = rdd_vsb_store_r1 & ~{2{rbk_discard}};
  reg rdd_vsb_keep_hit_q;
  reg rdd_vsb_next_hit_q;
  reg rdd_vsb_chk_keep_hit_q;
  reg rdd_vsb_chk_next_hit_q;

  always @(posedge clk or negedge rdd_vsb_rst_n) begin
    if (!rdd_vsb_rst_n) begin
      rdd_vsb_keep_hit_q <= 1'b0;
      rdd_vsb_next_hit_q <= 1'b0;
      rdd_vsb_chk_keep_hit_q <= 1'b0;
      rdd_vsb_chk_next_hit_q <= 1'b0;
    end else begin
      rdd_vsb_keep_hit_q <= rdd_vsb_keep_hit_d | rec_line_hit(
          rdd_vsb_store_r2_next, rdd_vsb_lines_r1, stg_lookup_line
      );
      rdd_vsb_next_hit_q <= rdd_vsb_next_hit_d | rec_line_hit(
          rdd_vsb_store_r2_next, rdd_vsb_lines_r1, stg_lookup_next_line
      );
      rdd_vsb_chk_keep_hit_q <= rdd_vsb_chk_keep_hit_d | rec_line_hit(
          rdd_vsb_chk_store_r1, rdd_vsb_chk_lines_r1, stg_chk_lookup_line
      );
      rdd_vsb_chk_next_hit_q <= rdd_vsb_chk_next_hit_d | rec_line_hit(
          rdd_vsb_chk_store_r1, rdd_vsb_chk_lines_r1, stg_chk_lookup_next_line
      );
    end
  end

  assign vsb_lookup_keep_hit = rdd_vsb_keep_hit_q;
  assign vsb_lookup_next_hit = rdd_vsb_next_hit_q;
  assign vsb_chk_lookup_keep_hit = rdd_vsb_chk_keep_hit_q;
  assign vsb_chk_lookup_next_hit = rdd_vsb_chk_next_hit_q;

  // Status of each half. A half whose staging side holds nothing and has
  // no store on its way leaves the RAM write port to the other.
  wire rdd_vsb_main_quiet = (rdd_vsb_stage_count == {STAGE_COUNT_W{1'b0}}) & ~rdd_vsb_open_full &
      (rdd_vsb_keep_r2 == 2'b00) & (rdd_vsb_store_r1 == 2'b00);
  wire rdd_vsb_chk_quiet = (rdd_vsb_chk_stage_count == {STAGE_COUNT_W{1'b0}}) &
      ~rdd_vsb_chk_open_full & (rdd_vsb_chk_keep_r2 == 2'b00) & (rdd_vsb_chk_store_r1 == 2'b00);

  rdd_vsb_status #(
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_status (
      .clk(clk),
      .rst_n(rdd_vsb_rst_n),
      .rdd_vsb_split(rdd_vsb_split),
      .rdd_vsb_size(rdd_vsb_split ? RDD_VSB_HALF[SPACE_W-1:0] : N[SPACE_W-1:0]),
      .rdd_vsb_store_r1(rdd_vsb_store_r1),
      .rdd_vsb_store_r2(rdd_vsb_store_r2),
      .rdd_vsb_keep_r2(rdd_vsb_keep_r2),
      .rdd_vsb_fence_r2(rdd_vsb_fence_r2),
      .rdd_vsb_alloc0_r2(rdd_vsb_alloc_r2[0]),
      .rdd_vsb_free_head(rdd_vsb_free_head),
      .rbk_discard(rbk_discard),
      .rdd_vsb_count(rdd_vsb_count),
      .rdd_vsb_count_next(rdd_vsb_count_next),
      .rdd_vsb_stage_count(rdd_vsb_stage_count),
      .rdd_vsb_open_full(rdd_vsb_open_full),
      .rdd_vsb_other_quiet(rdd_vsb_chk_quiet),
      .rdd_vsb_space_ok(vsb_space_ok),
      .rdd_vsb_fence_hold(vsb_fence_hold),
      .rdd_vsb_drained(vsb_drained)
  );

  rdd_vsb_status #(
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_chk_status (
      .clk(clk),
      .rst_n(rdd_vsb_rst_n),
      .rdd_vsb_split(1'b1),
      .rdd_vsb_size(RDD_VSB_HALF[SPACE_W-1:0]),
      .rdd_vsb_store_r1(rdd_vsb_chk_store_r1),
      .rdd_vsb_store_r2(rdd_vsb_chk_store_r2),
      .rdd_vsb_keep_r2(rdd_vsb_chk_keep_r2),
      .rdd_vsb_fence_r2(rdd_vsb_chk_fence_r2),
      .rdd_vsb_alloc0_r2(rdd_vsb_chk_alloc_r2[0]),
      .rdd_vsb_free_head(rdd_vsb_chk_free_head),
      .rbk_discard(1'b0),
      .rdd_vsb_count(rdd_vsb_chk_count),
      .rdd_vsb_count_next(rdd_vsb_chk_count_next),
      .rdd_vsb_stage_count(rdd_vsb_chk_stage_count),
      .rdd_vsb_open_full(rdd_vsb_chk_open_full),
      .rdd_vsb_other_quiet(rdd_vsb_main_quiet),
      .rdd_vsb_space_ok(vsb_chk_space_ok),
      .rdd_vsb_fence_hold(vsb_chk_fence_hold),
      .rdd_vsb_drained(vsb_chk_drained)
  );

  // Whole buffer empty after this cycle, every response in, nothing in either
  // record pipeline
  reg rdd_vsb_all_drained_q;

  always @(posedge clk or negedge rdd_vsb_rst_n) begin
    if (!rdd_vsb_rst_n) begin
      rdd_vsb_all_drained_q <= 1'b1;
    end else begin
      rdd_vsb_all_drained_q <= (rdd_vsb_count_next == {PTR_W{1'b0}}) &
          (rdd_vsb_chk_count_next == {PTR_W{1'b0}}) & (rdd_vsb_store_r1 == 2'b00) &
          (rdd_vsb_chk_store_r1 == 2'b00);
    end
  end

  assign vsb_all_drained = rdd_vsb_all_drained_q;

  // Signals kept for the bound checkers and the proofs
  wire rdd_vsb_unused = ^{
    rdd_vsb_addr_r1,
    rdd_vsb_addr_r2,
    rdd_vsb_sdata_r2,
    rdd_vsb_smask_r2,
    rdd_vsb_bound_r2,
    rdd_vsb_chk_addr_r1,
    rdd_vsb_chk_addr_r2,
    rdd_vsb_chk_sdata_r2,
    rdd_vsb_chk_smask_r2,
    rdd_vsb_head_q,
    rdd_vsb_rel_q,
    rdd_vsb_sent_q,
    rdd_vsb_open_idx,
    rdd_vsb_chk_head_q,
    rdd_vsb_chk_rel_q,
    rdd_vsb_chk_sent_q
  };

endmodule
