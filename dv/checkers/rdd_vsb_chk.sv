// Assertions on the verified-store buffer, per half in split mode
module rdd_vsb_chk (
    clk,
    rst_n,
    rbk_split_q,
    split_q,
    rebase,
    rbk_discard,
    err_uncorr,
    vsb_rel_valid,
    vsb_rel_addr,
    vsb_rel_data,
    vsb_rel_strb,
    vsb_rel_device,
    vsb_rel_core,
    stg_rel_ready,
    stg_rel_bvalid,
    stg_rel_bvalid_chk,
    vsb_all_drained,
    head_q,
    tail_q,
    rel_q,
    sent_q,
    chk_head_q,
    chk_tail_q,
    chk_rel_q,
    chk_sent_q,
    valid_q,
    verified_q,
    entry_gran,
    entry_mask,
    entry_dev,
    issue,
    chk_issue,
    want,
    chk_want,
    room,
    open_q,
    open_full_q,
    open_idx_q,
    chk_open_full_q,
    chk_open_idx_q,
    stage_count_q,
    chk_stage_count_q,
    wr_en,
    chk_wr_en,
    read_valid_q,
    out_count_q,
    store_r1,
    store_r2,
    chk_store_r1,
    chk_store_r2
);

  `include "rdd_defs.vh"

  localparam N = RDD_VSB_ENTRIES;
  localparam HALF = RDD_VSB_HALF;
  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;
  localparam STAGE_DEPTH = 8;

  input logic clk;
  input logic rst_n;
  input logic rbk_split_q;
  input logic split_q;
  input logic rebase;
  input logic rbk_discard;
  input logic err_uncorr;
  input logic vsb_rel_valid;
  input logic [RDD_GRAN_W-1:0] vsb_rel_addr;
  input logic [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  input logic [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  input logic vsb_rel_device;
  input logic vsb_rel_core;
  input logic stg_rel_ready;
  input logic stg_rel_bvalid;
  input logic stg_rel_bvalid_chk;
  input logic vsb_all_drained;
  input logic [PTR_W-1:0] head_q;
  input logic [PTR_W-1:0] tail_q;
  input logic [PTR_W-1:0] rel_q;
  input logic [PTR_W-1:0] sent_q;
  input logic [PTR_W-1:0] chk_head_q;
  input logic [PTR_W-1:0] chk_tail_q;
  input logic [PTR_W-1:0] chk_rel_q;
  input logic [PTR_W-1:0] chk_sent_q;
  input logic [N-1:0] valid_q;
  input logic [N-1:0] verified_q;
  input logic [RDD_GRAN_W-1:0] entry_gran[N];
  input logic [RDD_AXI_STRB_W-1:0] entry_mask[N];
  input logic [N-1:0] entry_dev;
  input logic issue;
  input logic chk_issue;
  input logic want;
  input logic chk_want;
  input logic room;
  input logic open_q;
  input logic open_full_q;
  input logic [IDX_W-1:0] open_idx_q;
  input logic chk_open_full_q;
  input logic [IDX_W-1:0] chk_open_idx_q;
  input logic [$clog2(STAGE_DEPTH):0] stage_count_q;
  input logic [$clog2(STAGE_DEPTH):0] chk_stage_count_q;
  input logic wr_en;
  input logic chk_wr_en;
  input logic read_valid_q;
  input logic [1:0] out_count_q;
  input logic [1:0] store_r1;
  input logic [1:0] store_r2;
  input logic [1:0] chk_store_r1;
  input logic [1:0] chk_store_r2;

  // Ring of each half: the whole buffer in lockstep, the lower half for the
  // main core and the upper for the checker in split mode
  function automatic logic [IDX_W-1:0] slot(input logic [PTR_W-1:0] ptr, input int j,
                                            input bit upper);
    logic [PTR_W-1:0] p = PTR_W'(ptr + PTR_W'(j));
    return split_q ? {upper, p[IDX_W-2:0]} : p[IDX_W-1:0];
  endfunction

  logic [PTR_W-1:0] count;
  logic [PTR_W-1:0] chk_count;
  logic [PTR_W-1:0] released;
  logic [PTR_W-1:0] chk_released;
  logic handshake;
  logic main_send;
  logic chk_send;
  logic [IDX_W-1:0] send_idx;
  logic [IDX_W-1:0] chk_send_idx;
  logic [IDX_W-1:0] rel_idx;
  logic [IDX_W-1:0] chk_rel_idx;
  logic prefix_ok;
  logic valid_ok;
  int main_size;

  assign count = tail_q - head_q;
  assign chk_count = chk_tail_q - chk_head_q;
  assign released = rel_q - head_q;
  assign chk_released = chk_rel_q - chk_head_q;
  assign handshake = vsb_rel_valid & stg_rel_ready;
  assign main_send = handshake & !vsb_rel_core;
  assign chk_send = handshake & vsb_rel_core;
  assign send_idx = slot(head_q, int'(sent_q), 1'b0);
  assign chk_send_idx = slot(chk_head_q, int'(chk_sent_q), 1'b1);
  assign rel_idx = slot(rel_q, 0, 1'b0);
  assign chk_rel_idx = slot(chk_rel_q, 0, 1'b1);
  assign main_size = split_q ? HALF : N;

  // Occupancy and pointer order of each half: head <= sent <= released <= tail
  always_comb begin
    logic [N-1:0] expect_valid;
    prefix_ok = 1'b1;
    expect_valid = '0;
    for (int j = 0; j < N; j++) begin
      if (j < main_size && PTR_W'(j) < count) expect_valid[slot(head_q, j, 1'b0)] = 1'b1;
      if (split_q && j < HALF && PTR_W'(j) < chk_count)
        expect_valid[slot(chk_head_q, j, 1'b1)] = 1'b1;
    end
    valid_ok = expect_valid == valid_q;
    for (int j = 0; j < main_size; j++) begin
      automatic logic [IDX_W-1:0] idx = slot(head_q, j, 1'b0);
      automatic logic [IDX_W-1:0] prev = slot(head_q, j - 1, 1'b0);
      if (verified_q[idx] && !valid_q[idx]) prefix_ok = 1'b0;
      if (j > 0 && verified_q[idx] && !verified_q[prev]) prefix_ok = 1'b0;
    end
    if (split_q && verified_q[N-1:HALF] != '0) prefix_ok = 1'b0;
  end

  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= PTR_W'(main_size) && chk_count <= PTR_W'(HALF))
  else $error("vsb: more entries than the half holds (main %0d checker %0d)", count, chk_count);

  a_checker_half_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !split_q |-> chk_count == '0 && chk_released == '0 && chk_sent_q == '0 &&
      chk_stage_count_q == '0 && !chk_open_full_q)
  else $error("vsb: checker half in use in lockstep");

  a_valid_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_ok)
  else $error("vsb: entry valid flags disagree with the heads and tails");

  a_verified_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) prefix_ok)
  else
    $error(
        "vsb: verified entries are not a prefix of the main ring (head %0d tail %0d valid %h verified %h)",
        head_q,
        tail_q,
        valid_q,
        verified_q
    );

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      released <= count && sent_q <= released && chk_released <= chk_count &&
      chk_sent_q <= chk_released)
  else $error("vsb: release pointer outside its half");

  a_stage_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_count_q <= STAGE_DEPTH && chk_stage_count_q <= STAGE_DEPTH)
  else $error("vsb: staging FIFO overflow");

  // Only releasable entries are read, each once in order of its half
  a_issue_verified :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> verified_q[rel_idx] && rel_q != tail_q)
  else $error("vsb: unverified entry read for release");

  a_issue_checker :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_issue |-> split_q && chk_rel_q != chk_tail_q && !issue)
  else $error("vsb: checker read outside its half or beside a main read");

  a_send_verified :
  assert property (@(posedge clk) disable iff (!rst_n)
      main_send |-> verified_q[send_idx] && sent_q < released)
  else $error("vsb: release of an entry that is not verified or not read");

  a_send_checker :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_send |-> split_q && chk_sent_q < chk_released)
  else $error("vsb: checker release of an entry not read");

  // Each core's release is the next entry of its half, as it stands
  a_release_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      vsb_rel_valid |-> (vsb_rel_core ?
      (vsb_rel_addr == entry_gran[chk_send_idx] && vsb_rel_strb == entry_mask[chk_send_idx] &&
       vsb_rel_device == entry_dev[chk_send_idx] && valid_q[chk_send_idx]) :
      (vsb_rel_addr == entry_gran[send_idx] && vsb_rel_strb == entry_mask[send_idx] &&
       vsb_rel_device == entry_dev[send_idx] && valid_q[send_idx])))
  else $error("vsb: release of %h is not the next entry of core %0d", vsb_rel_addr, vsb_rel_core);

  a_tail_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(issue && open_full_q) || open_idx_q != rel_idx) &&
      (!(chk_issue && chk_open_full_q) || chk_open_idx_q != chk_rel_idx))
  else $error("vsb: release read of a granule still in the tail register");

  a_open_unverified :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> !verified_q[open_idx_q])
  else $error("vsb: open tail entry is verified");

  // No entry goes out twice: each is marked at its release until its response
  logic [N-1:0] out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else begin
      if (rebase) out_q <= '0;
      else begin
        if (stg_rel_bvalid && sent_q != '0) out_q[slot(head_q, 0, 1'b0)] <= 1'b0;
        if (stg_rel_bvalid_chk && split_q && chk_sent_q != '0)
          out_q[slot(chk_head_q, 0, 1'b1)] <= 1'b0;
        if (main_send) out_q[send_idx] <= 1'b1;
        if (chk_send) out_q[chk_send_idx] <= 1'b1;
      end
    end
  end

  a_released_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!main_send || !out_q[send_idx]) && (!chk_send || !out_q[chk_send_idx]))
  else $error("vsb: entry released twice");

  // RAM turns: a half with something to write or read gets the port when the
  // other has nothing, and the turn alternates while both have something
  logic wr_last_chk_q;
  logic rd_last_chk_q;
  logic wr_req;
  logic chk_wr_req;

  assign wr_req = stage_count_q != '0;
  assign chk_wr_req = split_q && chk_stage_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_last_chk_q <= 1'b0;
      rd_last_chk_q <= 1'b0;
    end else begin
      if (wr_en || chk_wr_en) wr_last_chk_q <= chk_wr_en;
      if (issue || chk_issue) rd_last_chk_q <= chk_issue;
    end
  end

  a_write_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_en && chk_wr_en) && (!wr_en || wr_req) && (!chk_wr_en || chk_wr_req))
  else $error("vsb: RAM write turn given twice or to an empty staging FIFO");

  a_write_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req || chk_wr_req |-> wr_en || chk_wr_en)
  else $error("vsb: RAM write port idle while a staging FIFO waits");

  a_write_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req && chk_wr_req |-> chk_wr_en == !wr_last_chk_q)
  else $error("vsb: RAM write turn did not alternate");

  a_read_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (want || chk_want) && room |-> issue || chk_issue)
  else $error("vsb: release read idle while a half has an entry");

  a_read_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
      want && chk_want && room |-> chk_issue == !rd_last_chk_q)
  else $error("vsb: release read turn did not alternate");

  // The mode changes only with the whole buffer empty, every response in,
  // and the halves start from their bases after it
  a_switch_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_split_q != split_q |-> count == '0 && chk_count == '0 && store_r1 == '0 &&
      store_r2 == '0 && chk_store_r1 == '0 && chk_store_r2 == '0 && out_count_q == '0 &&
      !read_valid_q && vsb_all_drained)
  else $error("vsb: mode change with entries in the buffer");

  a_switch_bases :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebase |=> head_q == '0 && tail_q == '0 && rel_q == '0 && chk_head_q == '0 &&
      chk_tail_q == '0 && chk_rel_q == '0 && stage_count_q == '0 && chk_stage_count_q == '0)
  else $error("vsb: a half did not start from its base after the mode change");

  // Handshakes and responses
  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      vsb_rel_valid && !stg_rel_ready && !err_uncorr |=> vsb_rel_valid || err_uncorr)
  else $error("vsb: release valid dropped without ready");

  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      vsb_rel_valid && !stg_rel_ready |=> !vsb_rel_valid ||
      ($stable(
      vsb_rel_addr
  ) && $stable(
      vsb_rel_data
  ) && $stable(
      vsb_rel_strb
  ) && $stable(
      vsb_rel_device
  ) && $stable(
      vsb_rel_core
  )))
  else $error("vsb: release payload changed while waiting");

  a_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_uncorr |-> !vsb_rel_valid && !issue && !chk_issue)
  else $error("vsb: release after uncorrectable");

  a_resp_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!stg_rel_bvalid || sent_q != '0) && (!stg_rel_bvalid_chk || split_q && chk_sent_q != '0))
  else $error("vsb: write response with no store of that core outstanding");

  a_resp_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(stg_rel_bvalid && stg_rel_bvalid_chk))
  else $error("vsb: two write responses in one cycle");

  a_discard_keeps_sent :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_discard |=> rel_q - head_q <= count)
  else $error("vsb: discard dropped a released entry");

endmodule

bind rdd_vsb rdd_vsb_chk u_rdd_vsb_chk (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_vsb_rst_n),
    .rbk_split_q(rbk_split_q && RDD_CORES == 2),
    .split_q(rdd_vsb_split),
    .rebase(rdd_vsb_rebase),
    .rbk_discard(rbk_discard),
    .err_uncorr(err_uncorr),
    .vsb_rel_valid(vsb_rel_valid),
    .vsb_rel_addr(vsb_rel_addr),
    .vsb_rel_data(vsb_rel_data),
    .vsb_rel_strb(vsb_rel_strb),
    .vsb_rel_device(vsb_rel_device),
    .vsb_rel_core(vsb_rel_core),
    .stg_rel_ready(stg_rel_ready),
    .stg_rel_bvalid(stg_rel_bvalid),
    .stg_rel_bvalid_chk(stg_rel_bvalid_chk),
    .vsb_all_drained(vsb_all_drained),
    .head_q(rdd_vsb_head_q),
    .tail_q(rdd_vsb_tail_q),
    .rel_q(rdd_vsb_rel_q),
    .sent_q(rdd_vsb_sent_q),
    .chk_head_q(rdd_vsb_chk_head_q),
    .chk_tail_q(rdd_vsb_chk_tail_q),
    .chk_rel_q(rdd_vsb_chk_rel_q),
    .chk_sent_q(rdd_vsb_chk_sent_q),
    .valid_q(u_entries.rdd_vsb_valid_q),
    .verified_q(u_entries.rdd_vsb_verified_q),
    .entry_gran(u_entries.rdd_vsb_gran_q),
    .entry_mask(u_entries.rdd_vsb_mask_q),
    .entry_dev(u_entries.rdd_vsb_dev_q),
    .issue(u_rel.rdd_vsb_issue),
    .chk_issue(u_rel.rdd_vsb_chk_issue),
    .want(u_rel.rdd_vsb_want),
    .chk_want(u_rel.rdd_vsb_chk_want),
    .room(u_rel.rdd_vsb_room),
    .open_q(u_tail.rdd_vsb_open_q),
    .open_full_q(u_tail.rdd_vsb_open_full_q),
    .open_idx_q(u_tail.rdd_vsb_open_idx_q),
    .chk_open_full_q(u_chk_tail.rdd_vsb_open_full_q),
    .chk_open_idx_q(u_chk_tail.rdd_vsb_open_idx_q),
    .stage_count_q(rdd_vsb_stage_count),
    .chk_stage_count_q(rdd_vsb_chk_stage_count),
    .wr_en(rdd_vsb_ram_wr_en),
    .chk_wr_en(rdd_vsb_chk_ram_wr_en),
    .read_valid_q(u_rel.rdd_vsb_read_valid_q),
    .out_count_q(u_rel.rdd_vsb_out_count_q),
    .store_r1(rdd_vsb_store_r1),
    .store_r2(rdd_vsb_store_r2),
    .chk_store_r1(rdd_vsb_chk_store_r1),
    .chk_store_r2(rdd_vsb_chk_store_r2)
);
