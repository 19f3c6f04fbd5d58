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
    stg_rel_ready
);

  `include "rdd_defs.vh"

  localparam STALL_MAX = 8;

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
    .stg_rel_ready(stg_rel_ready)
);
