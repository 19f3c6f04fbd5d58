// Store buffer entry array: granule address, byte mask, interval tag and flags
// of every entry in flops, with the head and tail pointers of each half. A
// commit marks the entries of the committed intervals verified in parallel, and
// a discard cuts the main tail back to the first unverified entry, found by
// comparing each entry with its older neighbour instead of a priority chain.
// In lockstep the main core owns the whole ring. In split mode it owns the
// lower half and the checker the upper half, whose entries carry no tag and
// are never verified, committed or discarded.
module rdd_vsb_entries (
    clk,
    rst_n,
    rdd_vsb_split,
    rdd_vsb_rebase,
    rdd_vsb_keep_r2,
    rdd_vsb_alloc_r2,
    rdd_vsb_idx_r2,
    rdd_vsb_gran_r2,
    rdd_vsb_tag_r2,
    rdd_vsb_dev_r2,
    rdd_vsb_mask_r2,
    rdd_vsb_chk_keep_r2,
    rdd_vsb_chk_alloc_r2,
    rdd_vsb_chk_idx_r2,
    rdd_vsb_chk_gran_r2,
    rdd_vsb_chk_dev_r2,
    rdd_vsb_chk_mask_r2,
    ivl_commit_valid,
    ivl_commit_tag,
    rdd_vsb_target_tag_q,
    rbk_discard,
    rdd_vsb_free_head,
    rdd_vsb_chk_free_head,
    rdd_vsb_rd_idx,
    rdd_vsb_rd_verified,
    rdd_vsb_rd_gran,
    rdd_vsb_rd_mask,
    rdd_vsb_rd_dev,
    rdd_vsb_chk_rd_idx,
    rdd_vsb_chk_rd_gran,
    rdd_vsb_chk_rd_mask,
    rdd_vsb_chk_rd_dev,
    rdd_vsb_head_gran,
    rdd_vsb_chk_head_gran,
    rdd_vsb_split_next,
    stg_lookup_line,
    stg_lookup_next_line,
    rdd_vsb_keep_hit_d,
    rdd_vsb_next_hit_d,
    stg_chk_lookup_line,
    stg_chk_lookup_next_line,
    rdd_vsb_chk_keep_hit_d,
    rdd_vsb_chk_next_hit_d,
    rdd_vsb_head_q,
    rdd_vsb_tail_q,
    rdd_vsb_count,
    rdd_vsb_count_next,
    rdd_vsb_tail_idx,
    rdd_vsb_tail_idx_next,
    rdd_vsb_chk_head_q,
    rdd_vsb_chk_tail_q,
    rdd_vsb_chk_count,
    rdd_vsb_chk_count_next,
    rdd_vsb_chk_tail_idx,
    rdd_vsb_chk_tail_idx_next
);

  `include "rdd_defs.vh"

  localparam N = RDD_VSB_ENTRIES;
  localparam HALF = RDD_VSB_HALF;
  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;
  localparam STRB_W = RDD_AXI_STRB_W;
  localparam LINE_OFS = RDD_LINE_LSB - RDD_GRAN_LSB;

  input wire clk;
  input wire rst_n;
  input wire rdd_vsb_split;
  input wire rdd_vsb_rebase;
  input wire [1:0] rdd_vsb_keep_r2;
  input wire [1:0] rdd_vsb_alloc_r2;
  input wire [2*IDX_W-1:0] rdd_vsb_idx_r2;
  input wire [2*RDD_GRAN_W-1:0] rdd_vsb_gran_r2;
  input wire [2*RDD_TAG_W-1:0] rdd_vsb_tag_r2;
  input wire [1:0] rdd_vsb_dev_r2;
  input wire [2*STRB_W-1:0] rdd_vsb_mask_r2;
  input wire [1:0] rdd_vsb_chk_keep_r2;
  input wire [1:0] rdd_vsb_chk_alloc_r2;
  input wire [2*IDX_W-1:0] rdd_vsb_chk_idx_r2;
  input wire [2*RDD_GRAN_W-1:0] rdd_vsb_chk_gran_r2;
  input wire [1:0] rdd_vsb_chk_dev_r2;
  input wire [2*STRB_W-1:0] rdd_vsb_chk_mask_r2;
  input wire ivl_commit_valid;
  input wire [RDD_TAG_W-1:0] ivl_commit_tag;
  input wire [RDD_TAG_W-1:0] rdd_vsb_target_tag_q;
  input wire rbk_discard;
  input wire rdd_vsb_free_head;
  input wire rdd_vsb_chk_free_head;
  input wire [IDX_W-1:0] rdd_vsb_rd_idx;
  output wire rdd_vsb_rd_verified;
  output wire [RDD_GRAN_W-1:0] rdd_vsb_rd_gran;
  output wire [STRB_W-1:0] rdd_vsb_rd_mask;
  output wire rdd_vsb_rd_dev;
  input wire [IDX_W-1:0] rdd_vsb_chk_rd_idx;
  output wire [RDD_GRAN_W-1:0] rdd_vsb_chk_rd_gran;
  output wire [STRB_W-1:0] rdd_vsb_chk_rd_mask;
  output wire rdd_vsb_chk_rd_dev;
  output wire [RDD_GRAN_W-1:0] rdd_vsb_head_gran;
  output wire [RDD_GRAN_W-1:0] rdd_vsb_chk_head_gran;
  input wire rdd_vsb_split_next;
  input wire [RDD_LINE_W-1:0] stg_lookup_line;
  input wire [RDD_LINE_W-1:0] stg_lookup_next_line;
  output reg rdd_vsb_keep_hit_d;
  output reg rdd_vsb_next_hit_d;
  input wire [RDD_LINE_W-1:0] stg_chk_lookup_line;
  input wire [RDD_LINE_W-1:0] stg_chk_lookup_next_line;
  output reg rdd_vsb_chk_keep_hit_d;
  output reg rdd_vsb_chk_next_hit_d;
  output reg [PTR_W-1:0] rdd_vsb_head_q;
  output reg [PTR_W-1:0] rdd_vsb_tail_q;
  output wire [PTR_W-1:0] rdd_vsb_count;
  output wire [PTR_W-1:0] rdd_vsb_count_next;
  output wire [IDX_W-1:0] rdd_vsb_tail_idx;
  output wire [IDX_W-1:0] rdd_vsb_tail_idx_next;
  output reg [PTR_W-1:0] rdd_vsb_chk_head_q;
  output reg [PTR_W-1:0] rdd_vsb_chk_tail_q;
  output wire [PTR_W-1:0] rdd_vsb_chk_count;
  output wire [PTR_W-1:0] rdd_vsb_chk_count_next;
  output wire [IDX_W-1:0] rdd_vsb_chk_tail_idx;
  output wire [IDX_W-1:0] rdd_vsb_chk_tail_idx_next;

  // Entry index of a pointer: the whole ring, or one half of it
  function [IDX_W-1:0] entry_index;
    input [IDX_W-1:0] ptr;
    input split;
    input upper;
    begin
      entry_index = split ? {upper, ptr[IDX_W-2:0]} : ptr[IDX_W-1:0];
    end
  endfunction

  reg [N-1:0] rdd_vsb_valid_q;
  reg [N-1:0] rdd_vsb_verified_q;
  reg [N-1:0] rdd_vsb_dev_q;
  reg [RDD_GRAN_W-1:0] rdd_vsb_gran_q[0:N-1];
  reg [STRB_W-1:0] rdd_vsb_mask_q[0:N-1];
  reg [RDD_TAG_W-1:0] rdd_vsb_tag_q[0:N-1];

  wire [IDX_W-1:0] rdd_vsb_head_idx;
  wire [IDX_W-1:0] rdd_vsb_chk_head_idx;
  wire [RDD_TAG_W-1:0] rdd_vsb_window;
  reg [N-1:0] rdd_vsb_main_entry;
  reg [N-1:0] rdd_vsb_commit_hit;
  reg [N-1:0] rdd_vsb_verified_eff;
  reg [N-1:0] rdd_vsb_first_open;
  reg [IDX_W-1:0] rdd_vsb_cut_idx;
  wire rdd_vsb_cut_found;
  wire [IDX_W-1:0] rdd_vsb_cut_offset;
  wire [PTR_W-1:0] rdd_vsb_tail_next;
  wire [PTR_W-1:0] rdd_vsb_head_next;
  wire [PTR_W-1:0] rdd_vsb_chk_tail_next;
  wire [PTR_W-1:0] rdd_vsb_chk_head_next;
  reg [RDD_TAG_W-1:0] rdd_vsb_tag_offset;
  integer i;

  assign rdd_vsb_head_idx = entry_index(rdd_vsb_head_q[IDX_W-1:0], rdd_vsb_split, 1'b0);
  assign rdd_vsb_chk_head_idx = entry_index(rdd_vsb_chk_head_q[IDX_W-1:0], 1'b1, 1'b1);
  assign rdd_vsb_tail_idx = entry_index(rdd_vsb_tail_q[IDX_W-1:0], rdd_vsb_split, 1'b0);
  assign rdd_vsb_tail_idx_next = entry_index(
      rdd_vsb_tail_q[IDX_W-1:0] + {{(IDX_W - 1) {1'b0}}, 1'b1}, rdd_vsb_split, 1'b0
  );
  assign rdd_vsb_chk_tail_idx = entry_index(rdd_vsb_chk_tail_q[IDX_W-1:0], 1'b1, 1'b1);
  assign rdd_vsb_chk_tail_idx_next = entry_index(
      rdd_vsb_chk_tail_q[IDX_W-1:0] + {{(IDX_W - 1) {1'b0}}, 1'b1}, 1'b1, 1'b1
  );

  // Owner of each entry
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      rdd_vsb_main_entry[i] = (i < HALF) | ~rdd_vsb_split;
    end
  end

  // Writers of the upper half: the main lanes, or the checker's in split mode
  wire [1:0] rdd_vsb_up_keep_r2 = rdd_vsb_split ? rdd_vsb_chk_keep_r2 : rdd_vsb_keep_r2;
  wire [1:0] rdd_vsb_up_alloc_r2 = rdd_vsb_split ? rdd_vsb_chk_alloc_r2 : rdd_vsb_alloc_r2;
  wire [2*IDX_W-1:0] rdd_vsb_up_idx_r2 = rdd_vsb_split ? rdd_vsb_chk_idx_r2 : rdd_vsb_idx_r2;
  wire [2*RDD_GRAN_W-1:0] rdd_vsb_up_gran_r2 = rdd_vsb_split ? rdd_vsb_chk_gran_r2 :
      rdd_vsb_gran_r2;
  wire [2*RDD_TAG_W-1:0] rdd_vsb_up_tag_r2 = rdd_vsb_split ? {(2 * RDD_TAG_W) {1'b0}} :
      rdd_vsb_tag_r2;
  wire [1:0] rdd_vsb_up_dev_r2 = rdd_vsb_split ? rdd_vsb_chk_dev_r2 : rdd_vsb_dev_r2;
  wire [2*STRB_W-1:0] rdd_vsb_up_mask_r2 = rdd_vsb_split ? rdd_vsb_chk_mask_r2 : rdd_vsb_mask_r2;

  // Per entry and lane: a new entry here, or a store into it
  reg [N-1:0] rdd_vsb_new0;
  reg [N-1:0] rdd_vsb_new1;
  reg [N-1:0] rdd_vsb_put0;
  reg [N-1:0] rdd_vsb_put1;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      if (i < HALF) begin
        rdd_vsb_new0[i] = rdd_vsb_alloc_r2[0] && rdd_vsb_idx_r2[0+:IDX_W] == i[IDX_W-1:0];
        rdd_vsb_new1[i] = rdd_vsb_alloc_r2[1] && rdd_vsb_idx_r2[IDX_W+:IDX_W] == i[IDX_W-1:0];
        rdd_vsb_put0[i] = rdd_vsb_keep_r2[0] && rdd_vsb_idx_r2[0+:IDX_W] == i[IDX_W-1:0];
        rdd_vsb_put1[i] = rdd_vsb_keep_r2[1] && rdd_vsb_idx_r2[IDX_W+:IDX_W] == i[IDX_W-1:0];
      end else begin
        rdd_vsb_new0[i] = rdd_vsb_up_alloc_r2[0] && rdd_vsb_up_idx_r2[0+:IDX_W] == i[IDX_W-1:0];
        rdd_vsb_new1[i] = rdd_vsb_up_alloc_r2[1] && rdd_vsb_up_idx_r2[IDX_W+:IDX_W] == i[IDX_W-1:0];
        rdd_vsb_put0[i] = rdd_vsb_up_keep_r2[0] && rdd_vsb_up_idx_r2[0+:IDX_W] == i[IDX_W-1:0];
        rdd_vsb_put1[i] = rdd_vsb_up_keep_r2[1] && rdd_vsb_up_idx_r2[IDX_W+:IDX_W] == i[IDX_W-1:0];
      end
    end
  end

  // Commit window (target, commit], modular
  assign rdd_vsb_window = ivl_commit_tag - rdd_vsb_target_tag_q;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      rdd_vsb_tag_offset = rdd_vsb_tag_q[i] - rdd_vsb_target_tag_q;
      rdd_vsb_commit_hit[i] = ivl_commit_valid & rdd_vsb_main_entry[i] & rdd_vsb_valid_q[i] &
          ~rdd_vsb_verified_q[i] & (rdd_vsb_tag_offset != {RDD_TAG_W{1'b0}}) &
          (rdd_vsb_tag_offset <= rdd_vsb_window);
    end
    rdd_vsb_verified_eff = rdd_vsb_verified_q | rdd_vsb_commit_hit;
  end

  // First unverified entry of the main ring, whose lowest entry follows the
  // top of the lower half in split mode
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      rdd_vsb_first_open[i] = rdd_vsb_main_entry[i] & rdd_vsb_valid_q[i] &
          ~rdd_vsb_verified_eff[i] & ((rdd_vsb_head_idx == i[IDX_W-1:0]) |
          ((i == 0) ? (rdd_vsb_split ? rdd_vsb_verified_eff[HALF-1] : rdd_vsb_verified_eff[N-1]) :
           rdd_vsb_verified_eff[(i+N-1)%N]));
    end
    rdd_vsb_cut_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      rdd_vsb_cut_idx = rdd_vsb_cut_idx | ({IDX_W{rdd_vsb_first_open[i]}} & i[IDX_W-1:0]);
    end
  end

  wire [IDX_W-1:0] rdd_vsb_cut_span = rdd_vsb_cut_idx - rdd_vsb_head_idx;

  assign rdd_vsb_cut_found = |rdd_vsb_first_open;
  assign rdd_vsb_cut_offset = rdd_vsb_split ? {1'b0, rdd_vsb_cut_span[IDX_W-2:0]} :
      rdd_vsb_cut_span;

  // Pointers
  assign rdd_vsb_tail_next = rbk_discard ?
      (rdd_vsb_cut_found ? rdd_vsb_head_q + {1'b0, rdd_vsb_cut_offset} : rdd_vsb_tail_q) :
      rdd_vsb_tail_q + {{IDX_W{1'b0}}, rdd_vsb_alloc_r2[0]} + {{IDX_W{1'b0}}, rdd_vsb_alloc_r2[1]};
  assign rdd_vsb_head_next = rdd_vsb_head_q + {{IDX_W{1'b0}}, rdd_vsb_free_head};
  assign rdd_vsb_count = rdd_vsb_tail_q - rdd_vsb_head_q;
  assign rdd_vsb_count_next = rdd_vsb_tail_next - rdd_vsb_head_next;

  assign rdd_vsb_chk_tail_next = rdd_vsb_chk_tail_q + {{IDX_W{1'b0}}, rdd_vsb_chk_alloc_r2[0]} +
      {{IDX_W{1'b0}}, rdd_vsb_chk_alloc_r2[1]};
  assign rdd_vsb_chk_head_next = rdd_vsb_chk_head_q + {{IDX_W{1'b0}}, rdd_vsb_chk_free_head};
  assign rdd_vsb_chk_count = rdd_vsb_chk_tail_q - rdd_vsb_chk_head_q;
  assign rdd_vsb_chk_count_next = rdd_vsb_chk_tail_next - rdd_vsb_chk_head_next;

  // Both halves start from their bases after a mode change
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_head_q <= {PTR_W{1'b0}};
      rdd_vsb_tail_q <= {PTR_W{1'b0}};
      rdd_vsb_chk_head_q <= {PTR_W{1'b0}};
      rdd_vsb_chk_tail_q <= {PTR_W{1'b0}};
    end else if (rdd_vsb_rebase) begin
      rdd_vsb_head_q <= {PTR_W{1'b0}};
      rdd_vsb_tail_q <= {PTR_W{1'b0}};
      rdd_vsb_chk_head_q <= {PTR_W{1'b0}};
      rdd_vsb_chk_tail_q <= {PTR_W{1'b0}};
    end else begin
      rdd_vsb_head_q <= rdd_vsb_head_next;
      rdd_vsb_tail_q <= rdd_vsb_tail_next;
      rdd_vsb_chk_head_q <= rdd_vsb_chk_head_next;
      rdd_vsb_chk_tail_q <= rdd_vsb_chk_tail_next;
    end
  end

  // Entry flags
  reg [N-1:0] rdd_vsb_valid_next;
  reg [N-1:0] rdd_vsb_verified_next;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      if (rdd_vsb_new0[i] || rdd_vsb_new1[i]) begin
        rdd_vsb_valid_next[i] = 1'b1;
        rdd_vsb_verified_next[i] = 1'b0;
      end else if ((rdd_vsb_free_head && rdd_vsb_head_idx == i[IDX_W-1:0]) ||
                   (rdd_vsb_chk_free_head && rdd_vsb_chk_head_idx == i[IDX_W-1:0]) ||
                   (rbk_discard && rdd_vsb_main_entry[i] && !rdd_vsb_verified_eff[i])) begin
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
      if (rdd_vsb_new0[i]) begin
        rdd_vsb_gran_q[i] <= (i < HALF) ? rdd_vsb_gran_r2[0+:RDD_GRAN_W] :
            rdd_vsb_up_gran_r2[0+:RDD_GRAN_W];
        rdd_vsb_tag_q[i] <= (i < HALF) ? rdd_vsb_tag_r2[0+:RDD_TAG_W] :
            rdd_vsb_up_tag_r2[0+:RDD_TAG_W];
        rdd_vsb_dev_q[i] <= (i < HALF) ? rdd_vsb_dev_r2[0] : rdd_vsb_up_dev_r2[0];
      end else if (rdd_vsb_new1[i]) begin
        rdd_vsb_gran_q[i] <= (i < HALF) ? rdd_vsb_gran_r2[RDD_GRAN_W+:RDD_GRAN_W] :
            rdd_vsb_up_gran_r2[RDD_GRAN_W+:RDD_GRAN_W];
        rdd_vsb_tag_q[i] <= (i < HALF) ? rdd_vsb_tag_r2[RDD_TAG_W+:RDD_TAG_W] :
            rdd_vsb_up_tag_r2[RDD_TAG_W+:RDD_TAG_W];
        rdd_vsb_dev_q[i] <= (i < HALF) ? rdd_vsb_dev_r2[1] : rdd_vsb_up_dev_r2[1];
      end
    end
  end

  // Byte masks. Lane 1 can merge into the entry that lane 0 opens in the same cycle.
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (rdd_vsb_put0[i] || rdd_vsb_put1[i]) begin
        rdd_vsb_mask_q[i] <= ((rdd_vsb_new0[i] || rdd_vsb_new1[i]) ? {STRB_W{1'b0}} :
            rdd_vsb_mask_q[i]) |
            ({STRB_W{rdd_vsb_put0[i]}} &
             ((i < HALF) ? rdd_vsb_mask_r2[0+:STRB_W] : rdd_vsb_up_mask_r2[0+:STRB_W])) |
            ({STRB_W{rdd_vsb_put1[i]}} &
             ((i < HALF) ? rdd_vsb_mask_r2[STRB_W+:STRB_W] : rdd_vsb_up_mask_r2[STRB_W+:STRB_W]));
      end
    end
  end

  // Line lookups of the next cycle, two comparators an entry: the line each
  // slot holds and the line it loads next, against the entry as it stands
  // after this cycle. The upper half compares with the checker's lines in
  // split mode. A store entering an entry is compared in its lane, once a
  // half, and the entry picks that result late, because the allocation
  // comes from the tail's merge decision on this cycle's tags.
  wire [RDD_LINE_W-1:0] rdd_vsb_up_keep_line = rdd_vsb_split_next ? stg_chk_lookup_line :
      stg_lookup_line;
  wire [RDD_LINE_W-1:0] rdd_vsb_up_next_line = rdd_vsb_split_next ? stg_chk_lookup_next_line :
      stg_lookup_next_line;

  // Lane compares, lower half [1:0] and upper half [3:2]
  wire [3:0] rdd_vsb_lane_keep = {
    rdd_vsb_up_gran_r2[RDD_GRAN_W+LINE_OFS+:RDD_LINE_W] == rdd_vsb_up_keep_line,
    rdd_vsb_up_gran_r2[LINE_OFS+:RDD_LINE_W] == rdd_vsb_up_keep_line,
    rdd_vsb_gran_r2[RDD_GRAN_W+LINE_OFS+:RDD_LINE_W] == stg_lookup_line,
    rdd_vsb_gran_r2[LINE_OFS+:RDD_LINE_W] == stg_lookup_line
  };
  wire [3:0] rdd_vsb_lane_next = {
    rdd_vsb_up_gran_r2[RDD_GRAN_W+LINE_OFS+:RDD_LINE_W] == rdd_vsb_up_next_line,
    rdd_vsb_up_gran_r2[LINE_OFS+:RDD_LINE_W] == rdd_vsb_up_next_line,
    rdd_vsb_gran_r2[RDD_GRAN_W+LINE_OFS+:RDD_LINE_W] == stg_lookup_next_line,
    rdd_vsb_gran_r2[LINE_OFS+:RDD_LINE_W] == stg_lookup_next_line
  };
  reg [1:0] rdd_vsb_keep_in;
  reg [1:0] rdd_vsb_next_in;
  reg rdd_vsb_keep_match;
  reg rdd_vsb_next_match;

  always @* begin
    rdd_vsb_keep_hit_d = 1'b0;
    rdd_vsb_next_hit_d = 1'b0;
    rdd_vsb_chk_keep_hit_d = 1'b0;
    rdd_vsb_chk_next_hit_d = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      rdd_vsb_keep_in = (i < HALF) ? rdd_vsb_lane_keep[1:0] : rdd_vsb_lane_keep[3:2];
      rdd_vsb_next_in = (i < HALF) ? rdd_vsb_lane_next[1:0] : rdd_vsb_lane_next[3:2];
      rdd_vsb_keep_match = rdd_vsb_new0[i] ? rdd_vsb_keep_in[0] :
          rdd_vsb_new1[i] ? rdd_vsb_keep_in[1] : (rdd_vsb_gran_q[i][RDD_GRAN_W-1:LINE_OFS] ==
          ((i < HALF) ? stg_lookup_line : rdd_vsb_up_keep_line));
      rdd_vsb_next_match = rdd_vsb_new0[i] ? rdd_vsb_next_in[0] :
          rdd_vsb_new1[i] ? rdd_vsb_next_in[1] : (rdd_vsb_gran_q[i][RDD_GRAN_W-1:LINE_OFS] ==
          ((i < HALF) ? stg_lookup_next_line : rdd_vsb_up_next_line));
      if ((i < HALF) || !rdd_vsb_split_next) begin
        rdd_vsb_keep_hit_d = rdd_vsb_keep_hit_d | (rdd_vsb_valid_next[i] & rdd_vsb_keep_match);
        rdd_vsb_next_hit_d = rdd_vsb_next_hit_d | (rdd_vsb_valid_next[i] & rdd_vsb_next_match);
      end else begin
        rdd_vsb_chk_keep_hit_d = rdd_vsb_chk_keep_hit_d |
            (rdd_vsb_valid_next[i] & rdd_vsb_keep_match);
        rdd_vsb_chk_next_hit_d = rdd_vsb_chk_next_hit_d |
            (rdd_vsb_valid_next[i] & rdd_vsb_next_match);
      end
    end
  end

  // Release and error read ports
  assign rdd_vsb_rd_verified = rdd_vsb_verified_q[rdd_vsb_rd_idx];
  assign rdd_vsb_rd_gran = rdd_vsb_gran_q[rdd_vsb_rd_idx];
  assign rdd_vsb_rd_mask = rdd_vsb_mask_q[rdd_vsb_rd_idx];
  assign rdd_vsb_rd_dev = rdd_vsb_dev_q[rdd_vsb_rd_idx];
  assign rdd_vsb_chk_rd_gran = rdd_vsb_gran_q[rdd_vsb_chk_rd_idx];
  assign rdd_vsb_chk_rd_mask = rdd_vsb_mask_q[rdd_vsb_chk_rd_idx];
  assign rdd_vsb_chk_rd_dev = rdd_vsb_dev_q[rdd_vsb_chk_rd_idx];
  assign rdd_vsb_head_gran = rdd_vsb_gran_q[rdd_vsb_head_idx];
  assign rdd_vsb_chk_head_gran = rdd_vsb_gran_q[rdd_vsb_chk_head_idx];

endmodule
