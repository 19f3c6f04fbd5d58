// Store buffer entry array: granule address, byte mask, interval tag and flags
// of every entry in flops, with the head and tail pointers. A commit marks the
// entries of the committed intervals verified in parallel, and a discard cuts
// the tail back to the first unverified entry, found by comparing each entry
// with its older neighbour instead of a priority chain.
module rdd_vsb_entries (
    clk,
    rst_n,
    rdd_vsb_keep_r2,
    rdd_vsb_alloc_r2,
    rdd_vsb_idx_r2,
    rdd_vsb_gran_r2,
    rdd_vsb_tag_r2,
    rdd_vsb_dev_r2,
    rdd_vsb_mask_r2,
    ivl_commit_valid,
    ivl_commit_tag,
    rdd_vsb_target_tag_q,
    rbk_discard,
    rdd_vsb_free_head,
    rdd_vsb_rd_idx,
    rdd_vsb_rd_verified,
    rdd_vsb_rd_gran,
    rdd_vsb_rd_mask,
    rdd_vsb_rd_dev,
    rdd_vsb_head_gran,
    stg_lookup_line,
    rdd_vsb_entry_hit,
    rdd_vsb_head_q,
    rdd_vsb_tail_q,
    rdd_vsb_count,
    rdd_vsb_count_next
);

  `include "rdd_defs.vh"

  localparam N = RDD_VSB_ENTRIES;
  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;
  localparam STRB_W = RDD_AXI_STRB_W;
  localparam LINE_OFS = RDD_LINE_LSB - RDD_GRAN_LSB;

  input wire clk;
  input wire rst_n;
  input wire [1:0] rdd_vsb_keep_r2;
  input wire [1:0] rdd_vsb_alloc_r2;
  input wire [2*IDX_W-1:0] rdd_vsb_idx_r2;
  input wire [2*RDD_GRAN_W-1:0] rdd_vsb_gran_r2;
  input wire [2*RDD_TAG_W-1:0] rdd_vsb_tag_r2;
  input wire [1:0] rdd_vsb_dev_r2;
  input wire [2*STRB_W-1:0] rdd_vsb_mask_r2;
  input wire ivl_commit_valid;
  input wire [RDD_TAG_W-1:0] ivl_commit_tag;
  input wire [RDD_TAG_W-1:0] rdd_vsb_target_tag_q;
  input wire rbk_discard;
  input wire rdd_vsb_free_head;
  input wire [IDX_W-1:0] rdd_vsb_rd_idx;
  output wire rdd_vsb_rd_verified;
  output wire [RDD_GRAN_W-1:0] rdd_vsb_rd_gran;
  output wire [STRB_W-1:0] rdd_vsb_rd_mask;
  output wire rdd_vsb_rd_dev;
  output wire [RDD_GRAN_W-1:0] rdd_vsb_head_gran;
  input wire [RDD_LINE_W-1:0] stg_lookup_line;
  output reg rdd_vsb_entry_hit;
  output reg [PTR_W-1:0] rdd_vsb_head_q;
  output reg [PTR_W-1:0] rdd_vsb_tail_q;
  output wire [PTR_W-1:0] rdd_vsb_count;
  output wire [PTR_W-1:0] rdd_vsb_count_next;

  reg [N-1:0] rdd_vsb_valid_q;
  reg [N-1:0] rdd_vsb_verified_q;
  reg [N-1:0] rdd_vsb_dev_q;
  reg [RDD_GRAN_W-1:0] rdd_vsb_gran_q[0:N-1];
  reg [STRB_W-1:0] rdd_vsb_mask_q[0:N-1];
  reg [RDD_TAG_W-1:0] rdd_vsb_tag_q[0:N-1];

  wire [IDX_W-1:0] rdd_vsb_head_idx;
  wire [RDD_TAG_W-1:0] rdd_vsb_window;
  reg [N-1:0] rdd_vsb_commit_hit;
  reg [N-1:0] rdd_vsb_verified_eff;
  reg [N-1:0] rdd_vsb_first_open;
  reg [IDX_W-1:0] rdd_vsb_cut_idx;
  wire rdd_vsb_cut_found;
  wire [IDX_W-1:0] rdd_vsb_cut_offset;
  wire [PTR_W-1:0] rdd_vsb_tail_next;
  wire [PTR_W-1:0] rdd_vsb_head_next;
  reg [RDD_TAG_W-1:0] rdd_vsb_tag_offset;
  integer i;

  assign rdd_vsb_head_idx = rdd_vsb_head_q[IDX_W-1:0];

  // Commit window (target, commit], modular
  assign rdd_vsb_window   = ivl_commit_tag - rdd_vsb_target_tag_q;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      rdd_vsb_tag_offset = rdd_vsb_tag_q[i] - rdd_vsb_target_tag_q;
      rdd_vsb_commit_hit[i] = ivl_commit_valid & rdd_vsb_valid_q[i] & ~rdd_vsb_verified_q[i] &
          (rdd_vsb_tag_offset != {RDD_TAG_W{1'b0}}) & (rdd_vsb_tag_offset <= rdd_vsb_window);
    end
    rdd_vsb_verified_eff = rdd_vsb_verified_q | rdd_vsb_commit_hit;
  end

  // First unverified entry
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      rdd_vsb_first_open[i] = rdd_vsb_valid_q[i] & ~rdd_vsb_verified_eff[i] &
          ((rdd_vsb_head_idx == i[IDX_W-1:0]) | rdd_vsb_verified_eff[(i+N-1)%N]);
    end
    rdd_vsb_cut_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      rdd_vsb_cut_idx = rdd_vsb_cut_idx | ({IDX_W{rdd_vsb_first_open[i]}} & i[IDX_W-1:0]);
    end
  end

  assign rdd_vsb_cut_found = |rdd_vsb_first_open;
  assign rdd_vsb_cut_offset = rdd_vsb_cut_idx - rdd_vsb_head_idx;

  // Pointers
  assign rdd_vsb_tail_next = rbk_discard ?
      (rdd_vsb_cut_found ? rdd_vsb_head_q + {1'b0, rdd_vsb_cut_offset} : rdd_vsb_tail_q) :
      rdd_vsb_tail_q + {{IDX_W{1'b0}}, rdd_vsb_alloc_r2[0]} + {{IDX_W{1'b0}}, rdd_vsb_alloc_r2[1]};
  assign rdd_vsb_head_next = rdd_vsb_head_q + {{IDX_W{1'b0}}, rdd_vsb_free_head};
  assign rdd_vsb_count = rdd_vsb_tail_q - rdd_vsb_head_q;
  assign rdd_vsb_count_next = rdd_vsb_tail_next - rdd_vsb_head_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_head_q <= {PTR_W{1'b0}};
      rdd_vsb_tail_q <= {PTR_W{1'b0}};
    end else begin
      rdd_vsb_head_q <= rdd_vsb_head_next;
      rdd_vsb_tail_q <= rdd_vsb_tail_next;
    end
  end

  // Entry flags
  reg [N-1:0] rdd_vsb_valid_next;
  reg [N-1:0] rdd_vsb_verified_next;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      if ((rdd_vsb_alloc_r2[0] && rdd_vsb_idx_r2[0+:IDX_W] == i[IDX_W-1:0]) ||
          (rdd_vsb_alloc_r2[1] && rdd_vsb_idx_r2[IDX_W+:IDX_W] == i[IDX_W-1:0])) begin
        rdd_vsb_valid_next[i] = 1'b1;
        rdd_vsb_verified_next[i] = 1'b0;
      end else if ((rdd_vsb_free_head && rdd_vsb_head_idx == i[IDX_W-1:0]) ||
                   (rbk_discard && !rdd_vsb_verified_eff[i])) begin
        rdd_vsb_valid_next[i] = 1'b0;
        rdd_vsb_verified_next[i] = 1'b0;
      end else begin
        rdd_vsb_valid_next[i] = rdd_vsb_valid_q[i];
        rdd_vsb_verified_next[i] = rdd_vsb_verified_eff[i];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_valid_q <= {N{1'b0}};
      rdd_vsb_verified_q <= {N{1'b0}};
    end else begin
      rdd_vsb_valid_q <= rdd_vsb_valid_next;
      rdd_vsb_verified_q <= rdd_vsb_verified_next;
    end
  end

  // Entry payload
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (rdd_vsb_alloc_r2[0] && rdd_vsb_idx_r2[0+:IDX_W] == i[IDX_W-1:0]) begin
        rdd_vsb_gran_q[i] <= rdd_vsb_gran_r2[0+:RDD_GRAN_W];
        rdd_vsb_tag_q[i]  <= rdd_vsb_tag_r2[0+:RDD_TAG_W];
        rdd_vsb_dev_q[i]  <= rdd_vsb_dev_r2[0];
      end else if (rdd_vsb_alloc_r2[1] && rdd_vsb_idx_r2[IDX_W+:IDX_W] == i[IDX_W-1:0]) begin
        rdd_vsb_gran_q[i] <= rdd_vsb_gran_r2[RDD_GRAN_W+:RDD_GRAN_W];
        rdd_vsb_tag_q[i]  <= rdd_vsb_tag_r2[RDD_TAG_W+:RDD_TAG_W];
        rdd_vsb_dev_q[i]  <= rdd_vsb_dev_r2[1];
      end
    end
  end

  // Byte masks. Lane 1 can merge into the entry that lane 0 opens in the same cycle.
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if ((rdd_vsb_keep_r2[0] && rdd_vsb_idx_r2[0+:IDX_W] == i[IDX_W-1:0]) ||
          (rdd_vsb_keep_r2[1] && rdd_vsb_idx_r2[IDX_W+:IDX_W] == i[IDX_W-1:0])) begin
        rdd_vsb_mask_q[i] <=
            (((rdd_vsb_alloc_r2[0] && rdd_vsb_idx_r2[0+:IDX_W] == i[IDX_W-1:0]) ||
              (rdd_vsb_alloc_r2[1] && rdd_vsb_idx_r2[IDX_W+:IDX_W] == i[IDX_W-1:0])) ?
                 {STRB_W{1'b0}} : rdd_vsb_mask_q[i]) |
            ({STRB_W{rdd_vsb_keep_r2[0] && rdd_vsb_idx_r2[0+:IDX_W] == i[IDX_W-1:0]}} &
             rdd_vsb_mask_r2[0+:STRB_W]) |
            ({STRB_W{rdd_vsb_keep_r2[1] && rdd_vsb_idx_r2[IDX_W+:IDX_W] == i[IDX_W-1:0]}} &
             rdd_vsb_mask_r2[STRB_W+:STRB_W]);
      end
    end
  end

  // Line lookup
  always @* begin
    rdd_vsb_entry_hit = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      rdd_vsb_entry_hit = rdd_vsb_entry_hit |
          (rdd_vsb_valid_q[i] & (rdd_vsb_gran_q[i][RDD_GRAN_W-1:LINE_OFS] == stg_lookup_line));
    end
  end

  // Release and error read ports
  assign rdd_vsb_rd_verified = rdd_vsb_verified_q[rdd_vsb_rd_idx];
  assign rdd_vsb_rd_gran = rdd_vsb_gran_q[rdd_vsb_rd_idx];
  assign rdd_vsb_rd_mask = rdd_vsb_mask_q[rdd_vsb_rd_idx];
  assign rdd_vsb_rd_dev = rdd_vsb_dev_q[rdd_vsb_rd_idx];
  assign rdd_vsb_head_gran = rdd_vsb_gran_q[rdd_vsb_head_idx];

endmodule
