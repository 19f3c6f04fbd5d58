// Release properties of rdd_vsb against a model of its entries
module rdd_vsb_props (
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
    vsb_rel_valid,
    vsb_rel_addr,
    vsb_rel_strb,
    stg_rel_ready,
    head_q,
    tail_q,
    rel_q,
    sent_q,
    target_tag_q,
    entry_valid,
    entry_verified,
    entry_gran,
    entry_tag,
    entry_mask,
    read_valid,
    read_gran,
    out_count,
    out_rd,
    out_wr,
    out_gran,
    open_q,
    open_gran
);

  `include "rdd_defs.vh"

  localparam STALL_MAX = 8;
  localparam N = RDD_VSB_ENTRIES;
  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input logic [2*RDD_TAG_W-1:0] ivl_lane_tag_r2;
  input logic [1:0] ivl_close_r2;
  input logic ivl_commit_valid;
  input logic [RDD_TAG_W-1:0] ivl_commit_tag;
  input logic [RDD_TAG_W-1:0] ivl_target_tag;
  input logic rbk_discard;
  input logic err_uncorr;
  input logic vsb_rel_valid;
  input logic [RDD_GRAN_W-1:0] vsb_rel_addr;
  input logic [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  input logic stg_rel_ready;
  input logic [PTR_W-1:0] head_q;
  input logic [PTR_W-1:0] tail_q;
  input logic [PTR_W-1:0] rel_q;
  input logic [PTR_W-1:0] sent_q;
  input logic [RDD_TAG_W-1:0] target_tag_q;
  input logic [N-1:0] entry_valid;
  input logic [N-1:0] entry_verified;
  input logic [RDD_GRAN_W-1:0] entry_gran[N];
  input logic [RDD_TAG_W-1:0] entry_tag[N];
  input logic [RDD_AXI_STRB_W-1:0] entry_mask[N];
  input logic read_valid;
  input logic [RDD_GRAN_W-1:0] read_gran;
  input logic [1:0] out_count;
  input logic out_rd;
  input logic out_wr;
  input logic [RDD_GRAN_W-1:0] out_gran[2];
  input logic open_q;
  input logic [RDD_GRAN_W-1:0] open_gran;

  typedef struct packed {
    logic [RDD_GRAN_W-1:0] gran;
    logic [RDD_AXI_STRB_W-1:0] strb;
    logic [RDD_TAG_W-1:0] tag;
    logic device;
    logic verified;
  } entry_t;

  entry_t entries[$];
  logic tail_open;
  logic [1:0] store_r2;
  logic [RDD_REC_W-1:0] rec_r2[2];
  logic [RDD_TAG_W-1:0] old_target;
  int stall;
  logic head_ok;
  logic head_verified;

  function automatic logic is_buffered(input logic [RDD_REC_W-1:0] rec);
    return rec[RDD_REC_VALID_BIT] && rec[RDD_REC_STORE_BIT] &&
        !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] && !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL];
  endfunction

  // One store into the model, merging only into the open tail
  task automatic add_store(input logic [RDD_REC_W-1:0] rec, input logic [RDD_TAG_W-1:0] tag);
    entry_t entry;
    logic [RDD_GRAN_W-1:0] gran;
    logic [RDD_AXI_STRB_W-1:0] strb;
    logic device;
    gran = rec[RDD_REC_SADDR_LSB+RDD_GRAN_LSB+:RDD_GRAN_W];
    strb = rec[RDD_REC_SADDR_LSB+3] ? {rec[RDD_REC_MASK_LSB+:8], 8'h00} :
        {8'h00, rec[RDD_REC_MASK_LSB+:8]};
    device = rec[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE];
    if (tail_open && entries.size() > 0 && entries[$].gran == gran && entries[$].tag == tag &&
        !entries[$].device && !device && !entries[$].verified) begin
      entries[$].strb = entries[$].strb | strb;
    end else begin
      entry.gran = gran;
      entry.strb = strb;
      entry.tag = tag;
      entry.device = device;
      entry.verified = 1'b0;
      entries.push_back(entry);
    end
    tail_open = 1'b1;
  endtask

  // Buffer entries against the model: position p from the head holds model
  // entry p - sent_q once the sent ones are passed
  logic [PTR_W-1:0] count;
  logic [PTR_W-1:0] issued;
  logic entries_ok;
  logic order_ok;
  logic pipe_ok;
  logic open_ok;

  always_comb begin
    int idx;
    int next;
    int unsent;
    int queued_out;
    logic [RDD_TAG_W-1:0] offset;
    logic [RDD_TAG_W-1:0] next_offset;

    count = tail_q - head_q;
    issued = rel_q - head_q;
    entries_ok = count <= N && sent_q <= issued && issued <= count &&
        int'(count) - int'(sent_q) == entries.size();
    order_ok = 1'b1;
    for (int pos = 0; pos < N; pos++) begin
      idx = (int'(head_q[IDX_W-1:0]) + pos) % N;
      next = (idx + 1) % N;
      unsent = pos - int'(sent_q);
      if (entry_valid[idx] != (pos < int'(count))) entries_ok = 1'b0;
      if (pos < int'(count) && unsent >= 0 && unsent < entries.size()) begin
        if (entry_gran[idx] != entries[unsent].gran || entry_tag[idx] != entries[unsent].tag ||
            entry_mask[idx] != entries[unsent].strb ||
            entry_verified[idx] != entries[unsent].verified) begin
          entries_ok = 1'b0;
        end
      end
      if (pos < int'(issued) && !entry_verified[idx]) entries_ok = 1'b0;

      // Verified entries first, then unverified ones by growing tag
      offset = entry_tag[idx] - target_tag_q;
      next_offset = entry_tag[next] - target_tag_q;
      if (pos < int'(count) && !entry_verified[idx] && !rbk_discard && offset == '0) begin
        order_ok = 1'b0;
      end
      if (pos + 1 < int'(count)) begin
        if (entry_verified[next] && !entry_verified[idx]) order_ok = 1'b0;
        if (!entry_verified[idx] && !entry_verified[next] && offset > next_offset) order_ok = 1'b0;
      end
    end

    // Read stage and output queue carry the next unreleased entries
    pipe_ok = {1'b0, issued} == {1'b0, sent_q} + {3'b000, out_count} + {4'b0000, read_valid} &&
        {1'b0, out_count} + {2'b00, read_valid} <= 3'd2 && out_wr == (out_rd ^ out_count[0]);
    if (out_count != 2'd0 && (entries.size() < 1 || out_gran[out_rd] != entries[0].gran)) begin
      pipe_ok = 1'b0;
    end
    if (out_count == 2'd2 && (entries.size() < 2 || out_gran[!out_rd] != entries[1].gran)) begin
      pipe_ok = 1'b0;
    end
    queued_out = int'(out_count);
    if (read_valid) begin
      if (entries.size() <= queued_out) begin
        pipe_ok = 1'b0;
      end else if (read_gran != entries[queued_out].gran) begin
        pipe_ok = 1'b0;
      end
    end

    // The open tail granule is the newest, unverified entry
    open_ok = open_q == tail_open;
    if (open_q &&
        (entries.size() == 0 || open_gran != entries[$].gran || entries[$].verified)) begin
      open_ok = 1'b0;
    end
  end

  always_comb begin
    head_ok = 1'b0;
    head_verified = 1'b0;
    if (entries.size() > 0) begin
      head_verified = entries[0].verified;
      head_ok = entries[0].verified && entries[0].gran == vsb_rel_addr &&
          entries[0].strb == vsb_rel_strb;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries.delete();
      tail_open = 1'b0;
      store_r2 <= 2'b00;
      old_target <= '0;
      stall <= 0;
    end else begin
      old_target <= ivl_target_tag;

      // Release of the head
      if (vsb_rel_valid && stg_rel_ready && entries.size() > 0) begin
        void'(entries.pop_front());
      end

      // Commit of (old target, commit tag]
      if (ivl_commit_valid) begin
        foreach (entries[idx]) begin
          if ((entries[idx].tag - old_target) != '0 &&
              (entries[idx].tag - old_target) <= (ivl_commit_tag - old_target)) begin
            entries[idx].verified = 1'b1;
          end
        end
      end

      // Stores of r2, lane 0 before the close after lane 0
      if (rbk_discard) begin
        while (entries.size() > 0 && !entries[$].verified) void'(entries.pop_back());
        tail_open = 1'b0;
      end else begin
        if (store_r2[0]) add_store(rec_r2[0], ivl_lane_tag_r2[0+:RDD_TAG_W]);
        if (ivl_close_r2 == RDD_CLOSE_L0) tail_open = 1'b0;
        if (store_r2[1]) add_store(rec_r2[1], ivl_lane_tag_r2[RDD_TAG_W+:RDD_TAG_W]);
        if (ivl_close_r2 == RDD_CLOSE_L1 || ivl_close_r2 == RDD_CLOSE_EMPTY) tail_open = 1'b0;
      end

      store_r2[0] <= is_buffered(stg_main_rec_r1[0+:RDD_REC_W]) && !rbk_discard;
      store_r2[1] <= is_buffered(stg_main_rec_r1[RDD_REC_W+:RDD_REC_W]) && !rbk_discard;
      rec_r2[0] <= stg_main_rec_r1[0+:RDD_REC_W];
      rec_r2[1] <= stg_main_rec_r1[RDD_REC_W+:RDD_REC_W];

      stall <= (head_verified && !vsb_rel_valid && !err_uncorr) ? stall + 1 : 0;
    end
  end

  a_release_verified_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) vsb_rel_valid |-> head_ok)
  else $error("rdd_vsb_props: release of %h is not the oldest verified entry", vsb_rel_addr);

  a_verified_head_goes_out :
  assert property (@(posedge clk) disable iff (!rst_n) stall <= STALL_MAX)
  else $error("rdd_vsb_props: a verified entry waits %0d cycles without a release", stall);

  a_entries_match_model :
  assert property (@(posedge clk) disable iff (!rst_n) entries_ok)
  else $error("rdd_vsb_props: buffer entries (count %0d, sent %0d) differ from the model (%0d)",
              count, sent_q, entries.size());

  a_verified_first :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("rdd_vsb_props: an unverified entry precedes a verified one or its tags go back");

  a_release_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_ok)
  else $error("rdd_vsb_props: release pipeline (issued %0d, out %0d, read %0b) is out of step",
              issued, out_count, read_valid);

  a_open_tail :
  assert property (@(posedge clk) disable iff (!rst_n) open_ok)
  else $error("rdd_vsb_props: open tail granule is not the newest unverified entry");

  a_waiting_head_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      stall <= 2 && (stall == 0 || out_count != 2'd0 || read_valid) &&
      (stall < 2 || out_count != 2'd0))
  else $error("rdd_vsb_props: a verified head waits %0d cycles with nothing read", stall);

endmodule

bind rdd_vsb rdd_vsb_props u_rdd_vsb_props (
    .clk(clk),
    .rst_n(rst_n),
    .stg_main_rec_r1(stg_main_rec_r1),
    .ivl_lane_tag_r2(ivl_lane_tag_r2),
    .ivl_close_r2(ivl_close_r2),
    .ivl_commit_valid(ivl_commit_valid),
    .ivl_commit_tag(ivl_commit_tag),
    .ivl_target_tag(ivl_target_tag),
    .rbk_discard(rbk_discard),
    .err_uncorr(err_uncorr),
    .vsb_rel_valid(vsb_rel_valid),
    .vsb_rel_addr(vsb_rel_addr),
    .vsb_rel_strb(vsb_rel_strb),
    .stg_rel_ready(stg_rel_ready),
    .head_q(rdd_vsb_head_q),
    .tail_q(rdd_vsb_tail_q),
    .rel_q(rdd_vsb_rel_q),
    .sent_q(rdd_vsb_sent_q),
    .target_tag_q(rdd_vsb_target_tag_q),
    .entry_valid(u_entries.rdd_vsb_valid_q),
    .entry_verified(u_entries.rdd_vsb_verified_q),
    .entry_gran(u_entries.rdd_vsb_gran_q),
    .entry_tag(u_entries.rdd_vsb_tag_q),
    .entry_mask(u_entries.rdd_vsb_mask_q),
    .read_valid(u_rel.rdd_vsb_read_valid_q),
    .read_gran(u_rel.rdd_vsb_read_gran_q),
    .out_count(u_rel.rdd_vsb_out_count_q),
    .out_rd(u_rel.rdd_vsb_out_rd_q),
    .out_wr(u_rel.rdd_vsb_out_wr_q),
    .out_gran(u_rel.rdd_vsb_out_gran_q),
    .open_q(u_tail.rdd_vsb_open_q),
    .open_gran(u_tail.rdd_vsb_open_gran_q)
);
