// Release properties of rdd_vsb against a model of its entries, in lockstep.
// The model empties in split mode, where rdd_vsb_chk checks each half.
module rdd_vsb_props (
    clk,
    rst_n,
    split,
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
    vsb_rel_data,
    vsb_rel_strb,
    vsb_rel_device,
    stg_rel_ready,
    vsb_space_ok,
    store_r1,
    keep_r2,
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
    entry_dev,
    read_valid,
    read_gran,
    read_mask,
    read_dev,
    read_bypass,
    read_bypass_data,
    ram_rd_data,
    out_count,
    out_rd,
    out_wr,
    out_gran,
    out_mask,
    out_data,
    out_dev,
    open_q,
    open_gran,
    open_full,
    open_idx,
    open_dev,
    open_data,
    stage_rd,
    stage_wr,
    stage_count,
    stage_idx,
    stage_data,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data
);

  `include "rdd_defs.vh"

  localparam STALL_MAX = 8;
  localparam N = RDD_VSB_ENTRIES;
  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;
  localparam STRB_W = RDD_AXI_STRB_W;
  localparam DATA_W = RDD_AXI_DATA_W;
  localparam STAGE_DEPTH = 8;
  localparam STAGE_W = 3;

  input logic clk;
  input logic rst_n;
  input logic split;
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
  input logic [DATA_W-1:0] vsb_rel_data;
  input logic [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  input logic vsb_rel_device;
  input logic stg_rel_ready;
  input logic vsb_space_ok;
  input logic [1:0] store_r1;
  input logic [1:0] keep_r2;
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
  input logic [N-1:0] entry_dev;
  input logic read_valid;
  input logic [RDD_GRAN_W-1:0] read_gran;
  input logic [STRB_W-1:0] read_mask;
  input logic read_dev;
  input logic read_bypass;
  input logic [DATA_W-1:0] read_bypass_data;
  input logic [DATA_W-1:0] ram_rd_data;
  input logic [1:0] out_count;
  input logic out_rd;
  input logic out_wr;
  input logic [RDD_GRAN_W-1:0] out_gran[2];
  input logic [STRB_W-1:0] out_mask[2];
  input logic [DATA_W-1:0] out_data[2];
  input logic [1:0] out_dev;
  input logic open_q;
  input logic [RDD_GRAN_W-1:0] open_gran;
  input logic open_full;
  input logic [IDX_W-1:0] open_idx;
  input logic open_dev;
  input logic [DATA_W-1:0] open_data;
  input logic [STAGE_W-1:0] stage_rd;
  input logic [STAGE_W-1:0] stage_wr;
  input logic [STAGE_W:0] stage_count;
  input logic [IDX_W-1:0] stage_idx[STAGE_DEPTH];
  input logic [DATA_W-1:0] stage_data[STAGE_DEPTH];
  input logic ram_wr_en;
  input logic [IDX_W-1:0] ram_wr_addr;
  input logic [DATA_W-1:0] ram_wr_data;

  typedef struct packed {
    logic [RDD_GRAN_W-1:0] gran;
    logic [RDD_AXI_STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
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

  // Bytes of NEW where STRB is set, OLD elsewhere
  function automatic logic [DATA_W-1:0] merge_bytes(input logic [DATA_W-1:0] old_data,
                                                    input logic [DATA_W-1:0] new_data,
                                                    input logic [STRB_W-1:0] strb);
    for (int b = 0; b < STRB_W; b++) if (strb[b]) old_data[8*b+:8] = new_data[8*b+:8];
    return old_data;
  endfunction

  // True when A and B agree on every byte STRB enables
  function automatic logic same_bytes(input logic [DATA_W-1:0] a, input logic [DATA_W-1:0] b,
                                      input logic [STRB_W-1:0] strb);
    return merge_bytes(a, b, strb) == a;
  endfunction

  function automatic logic is_buffered(input logic [RDD_REC_W-1:0] rec);
    return rec[RDD_REC_VALID_BIT] && rec[RDD_REC_STORE_BIT] &&
        !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] && !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL];
  endfunction

  // One store into the model, merging only into the open tail
  task automatic add_store(input logic [RDD_REC_W-1:0] rec, input logic [RDD_TAG_W-1:0] tag);
    entry_t entry;
    logic [RDD_GRAN_W-1:0] gran;
    logic [RDD_AXI_STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
    logic device;
    gran = rec[RDD_REC_SADDR_LSB+RDD_GRAN_LSB+:RDD_GRAN_W];
    strb = rec[RDD_REC_SADDR_LSB+3] ? {rec[RDD_REC_MASK_LSB+:8], 8'h00} :
        {8'h00, rec[RDD_REC_MASK_LSB+:8]};
    data = rec[RDD_REC_SADDR_LSB+3] ? {rec[RDD_REC_SDATA_LSB+:RDD_XLEN], {RDD_XLEN{1'b0}}} :
        {{RDD_XLEN{1'b0}}, rec[RDD_REC_SDATA_LSB+:RDD_XLEN]};
    device = rec[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE];
    if (tail_open && entries.size() > 0 && entries[$].gran == gran && entries[$].tag == tag &&
        !entries[$].device && !device && !entries[$].verified) begin
      entries[$].strb = entries[$].strb | strb;
      entries[$].data = merge_bytes(entries[$].data, data, strb);
    end else begin
      entry.gran = gran;
      entry.strb = strb;
      entry.data = merge_bytes('0, data, strb);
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
            entry_mask[idx] != entries[unsent].strb || entry_dev[idx] != entries[unsent].device ||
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

  // Data RAM contents as written through its port
  logic [DATA_W-1:0] ram_image[N];

  always_ff @(posedge clk) begin
    if (ram_wr_en) ram_image[ram_wr_addr] <= ram_wr_data;
  end

  // Merged bytes of every entry: in the tail register until it is staged,
  // then in the youngest staged copy, then in the RAM
  logic [4:0] stage_used;
  logic stage_ok;
  logic data_ok;
  logic tail_ok;
  logic pipe_data_ok;

  always_comb begin
    int unsent;
    int idx;
    int queued_out;
    logic [DATA_W-1:0] staged;
    logic [STAGE_W-1:0] slot;

    stage_used = 5'(stage_count) + 5'(open_full) + 5'(keep_r2[0]) + 5'(keep_r2[1]);
    stage_ok = stage_count <= STAGE_DEPTH && stage_wr == stage_rd + stage_count[STAGE_W-1:0] &&
        stage_used <= 5'd8 && stage_used + {3'd0, vsb_space_ok, 1'b0} <= 5'd8 &&
        stage_used + 5'(store_r1[0]) + 5'(store_r1[1]) + {3'd0, vsb_space_ok, 1'b0} <= 5'd9;

    data_ok = 1'b1;
    for (int pos = 0; pos < N; pos++) begin
      idx = (int'(head_q[IDX_W-1:0]) + pos) % N;
      unsent = pos - int'(sent_q);
      if (pos < int'(count) && unsent >= 0 && unsent < entries.size() &&
          !(open_full && open_idx == IDX_W'(idx))) begin
        staged = ram_image[idx];
        for (int k = 0; k < STAGE_DEPTH; k++) begin
          slot = stage_rd + STAGE_W'(k);
          if (k < int'(stage_count) && stage_idx[slot] == IDX_W'(idx)) staged = stage_data[slot];
        end
        if (!same_bytes(staged, entries[unsent].data, entries[unsent].strb)) data_ok = 1'b0;
      end
    end

    tail_ok = !open_q || open_full;
    if (open_full) begin
      if (count == '0 || entries.size() == 0 || open_idx != IDX_W'(tail_q - 1'b1) ||
          entries[$].verified || open_dev != entries[$].device ||
          !same_bytes(
              open_data, entries[$].data, entries[$].strb
          )) begin
        tail_ok = 1'b0;
      end
    end

    pipe_data_ok = 1'b1;
    if (out_count != 2'd0 && entries.size() >= 1 &&
        (out_mask[out_rd] != entries[0].strb || out_dev[out_rd] != entries[0].device ||
         !same_bytes(
            out_data[out_rd], entries[0].data, entries[0].strb
        ))) begin
      pipe_data_ok = 1'b0;
    end
    if (out_count == 2'd2 && entries.size() >= 2 &&
        (out_mask[!out_rd] != entries[1].strb || out_dev[!out_rd] != entries[1].device ||
         !same_bytes(
            out_data[!out_rd], entries[1].data, entries[1].strb
        ))) begin
      pipe_data_ok = 1'b0;
    end
    queued_out = int'(out_count);
    if (read_valid && entries.size() > queued_out &&
        (read_mask != entries[queued_out].strb || read_dev != entries[queued_out].device ||
         !same_bytes(
            read_bypass ? read_bypass_data : ram_rd_data,
            entries[queued_out].data,
            entries[queued_out].strb
        ))) begin
      pipe_data_ok = 1'b0;
    end
  end

  always_comb begin
    head_ok = 1'b0;
    head_verified = 1'b0;
    if (entries.size() > 0) begin
      head_verified = entries[0].verified;
      head_ok = entries[0].verified && entries[0].gran == vsb_rel_addr &&
          entries[0].strb == vsb_rel_strb && entries[0].device == vsb_rel_device &&
          same_bytes(vsb_rel_data, entries[0].data, entries[0].strb);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries.delete();
      tail_open = 1'b0;
      store_r2 <= 2'b00;
      old_target <= '0;
      stall <= 0;
    end else if (split) begin
      // The buffer is empty whenever the mode changes, so the model restarts empty
      entries.delete();
      tail_open = 1'b0;
      store_r2 <= 2'b00;
      old_target <= ivl_target_tag;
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
  assert property (@(posedge clk) disable iff (!rst_n || split) vsb_rel_valid |-> head_ok)
  else $error("rdd_vsb_props: release of %h is not the oldest verified entry", vsb_rel_addr);

  a_verified_head_goes_out :
  assert property (@(posedge clk) disable iff (!rst_n || split) stall <= STALL_MAX)
  else $error("rdd_vsb_props: a verified entry waits %0d cycles without a release", stall);

  a_entries_match_model :
  assert property (@(posedge clk) disable iff (!rst_n || split) entries_ok)
  else
    $error(
        "rdd_vsb_props: buffer entries (count %0d, sent %0d) differ from the model (%0d)",
        count,
        sent_q,
        entries.size()
    );

  a_verified_first :
  assert property (@(posedge clk) disable iff (!rst_n || split) order_ok)
  else $error("rdd_vsb_props: an unverified entry precedes a verified one or its tags go back");

  a_release_pipe :
  assert property (@(posedge clk) disable iff (!rst_n || split) pipe_ok)
  else
    $error(
        "rdd_vsb_props: release pipeline (issued %0d, out %0d, read %0b) is out of step",
        issued,
        out_count,
        read_valid
    );

  a_open_tail :
  assert property (@(posedge clk) disable iff (!rst_n || split) open_ok)
  else $error("rdd_vsb_props: open tail granule is not the newest unverified entry");

  a_staging_bound :
  assert property (@(posedge clk) disable iff (!rst_n || split) stage_ok)
  else
    $error(
        "rdd_vsb_props: staging count %0d (used %0d) exceeds what the ready allows",
        stage_count,
        stage_used
    );

  a_staged_data :
  assert property (@(posedge clk) disable iff (!rst_n || split) data_ok)
  else $error("rdd_vsb_props: staged or RAM bytes of an entry differ from its merged stores");

  a_tail_register :
  assert property (@(posedge clk) disable iff (!rst_n || split) tail_ok)
  else $error("rdd_vsb_props: tail register is not the newest unverified entry with its bytes");

  a_release_pipe_data :
  assert property (@(posedge clk) disable iff (!rst_n || split) pipe_data_ok)
  else $error("rdd_vsb_props: read stage or output queue bytes differ from the entry");

  a_waiting_head_moves :
  assert property (@(posedge clk) disable iff (!rst_n || split)
      stall <= 2 && (stall == 0 || out_count != 2'd0 || read_valid) &&
      (stall < 2 || out_count != 2'd0))
  else $error("rdd_vsb_props: a verified head waits %0d cycles with nothing read", stall);

endmodule

bind rdd_vsb rdd_vsb_props u_rdd_vsb_props (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_vsb_rst_n),
    .split(rdd_vsb_split),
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
    .vsb_rel_data(vsb_rel_data),
    .vsb_rel_strb(vsb_rel_strb),
    .vsb_rel_device(vsb_rel_device),
    .stg_rel_ready(stg_rel_ready),
    .vsb_space_ok(vsb_space_ok),
    .store_r1(rdd_vsb_store_r1),
    .keep_r2(rdd_vsb_keep_r2),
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
    .entry_dev(u_entries.rdd_vsb_dev_q),
    .read_valid(u_rel.rdd_vsb_read_valid_q),
    .read_gran(u_rel.rdd_vsb_read_gran_q),
    .read_mask(u_rel.rdd_vsb_read_mask_q),
    .read_dev(u_rel.rdd_vsb_read_dev_q),
    .read_bypass(u_rel.rdd_vsb_read_bypass_q),
    .read_bypass_data(u_rel.rdd_vsb_read_bypass_data_q),
    .ram_rd_data(rdd_vsb_ram_rd_data),
    .out_count(u_rel.rdd_vsb_out_count_q),
    .out_rd(u_rel.rdd_vsb_out_rd_q),
    .out_wr(u_rel.rdd_vsb_out_wr_q),
    .out_gran(u_rel.rdd_vsb_out_gran_q),
    .out_mask(u_rel.rdd_vsb_out_mask_q),
    .out_data(u_rel.rdd_vsb_out_data_q),
    .out_dev(u_rel.rdd_vsb_out_dev_q),
    .open_q(u_tail.rdd_vsb_open_q),
    .open_gran(u_tail.rdd_vsb_open_gran_q),
    .open_full(u_tail.rdd_vsb_open_full_q),
    .open_idx(u_tail.rdd_vsb_open_idx_q),
    .open_dev(u_tail.rdd_vsb_open_dev_q),
    .open_data(u_tail.rdd_vsb_open_data_q),
    .stage_rd(u_tail.rdd_vsb_stage_rd_q),
    .stage_wr(u_tail.rdd_vsb_stage_wr_q),
    .stage_count(u_tail.rdd_vsb_stage_count_q),
    .stage_idx(u_tail.rdd_vsb_stage_idx_q),
    .stage_data(u_tail.rdd_vsb_stage_data_q),
    .ram_wr_en(rdd_vsb_ram_wr_en),
    .ram_wr_addr(rdd_vsb_ram_wr_addr),
    .ram_wr_data(rdd_vsb_ram_wr_data)
);
