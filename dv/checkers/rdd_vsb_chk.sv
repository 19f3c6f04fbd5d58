// Assertions on the verified-store buffer
module rdd_vsb_chk (
    clk,
    rst_n,
    rbk_discard,
    err_uncorr,
    vsb_rel_valid,
    vsb_rel_addr,
    vsb_rel_data,
    vsb_rel_strb,
    vsb_rel_device,
    stg_rel_ready,
    stg_rel_bvalid,
    head_q,
    tail_q,
    rel_q,
    sent_q,
    valid_q,
    verified_q,
    issue,
    open_q,
    open_full_q,
    open_idx_q,
    stage_count_q
);

  `include "rdd_defs.vh"

  localparam N = RDD_VSB_ENTRIES;
  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;
  localparam STAGE_DEPTH = 8;

  input logic clk;
  input logic rst_n;
  input logic rbk_discard;
  input logic err_uncorr;
  input logic vsb_rel_valid;
  input logic [RDD_GRAN_W-1:0] vsb_rel_addr;
  input logic [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  input logic [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  input logic vsb_rel_device;
  input logic stg_rel_ready;
  input logic stg_rel_bvalid;
  input logic [PTR_W-1:0] head_q;
  input logic [PTR_W-1:0] tail_q;
  input logic [PTR_W-1:0] rel_q;
  input logic [PTR_W-1:0] sent_q;
  input logic [N-1:0] valid_q;
  input logic [N-1:0] verified_q;
  input logic issue;
  input logic open_q;
  input logic open_full_q;
  input logic [IDX_W-1:0] open_idx_q;
  input logic [$clog2(STAGE_DEPTH):0] stage_count_q;

  logic [PTR_W-1:0] count;
  logic [PTR_W-1:0] released;
  logic [IDX_W-1:0] send_idx;
  logic handshake;
  logic prefix_ok;
  logic valid_ok;

  assign count = tail_q - head_q;
  assign released = rel_q - head_q;
  assign handshake = vsb_rel_valid & stg_rel_ready;
  assign send_idx = head_q[IDX_W-1:0] + sent_q[IDX_W-1:0];

  // Occupancy and pointer order: head <= sent <= released <= tail
  always_comb begin
    prefix_ok = 1'b1;
    valid_ok  = 1'b1;
    for (int j = 0; j < N; j++) begin
      automatic logic [IDX_W-1:0] idx = IDX_W'(head_q[IDX_W-1:0] + IDX_W'(j));
      automatic logic [IDX_W-1:0] prev = IDX_W'(idx - 1'b1);
      if ((PTR_W'(j) < count) != valid_q[idx]) valid_ok = 1'b0;
      if (verified_q[idx] && !valid_q[idx]) prefix_ok = 1'b0;
      if (j > 0 && verified_q[idx] && !verified_q[prev]) prefix_ok = 1'b0;
    end
  end

  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= PTR_W'(N))
  else $error("vsb: more than %0d entries", N);

  a_valid_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_ok)
  else $error("vsb: entry valid flags disagree with head and tail");

  a_verified_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) prefix_ok)
  else
    $error(
        "vsb: verified entries are not a prefix of the buffer (head %0d tail %0d valid %h verified %h)",
        head_q,
        tail_q,
        valid_q,
        verified_q
    );

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n) released <= count && sent_q <= released)
  else $error("vsb: release pointer outside the buffer");

  a_stage_max :
  assert property (@(posedge clk) disable iff (!rst_n) stage_count_q <= STAGE_DEPTH)
  else $error("vsb: staging FIFO overflow");

  // Only verified entries are read for release, each once in order
  a_issue_verified :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> verified_q[rel_q[IDX_W-1:0]] && rel_q != tail_q)
  else $error("vsb: unverified entry read for release");

  a_send_verified :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake |-> verified_q[send_idx] && sent_q < released)
  else $error("vsb: release of an entry that is not verified or not read");

  a_tail_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && open_full_q |-> open_idx_q != rel_q[IDX_W-1:0])
  else $error("vsb: release read of a granule still in the tail register");

  a_open_unverified :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> !verified_q[open_idx_q])
  else $error("vsb: open tail entry is verified");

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
  )))
  else $error("vsb: release payload changed while waiting");

  a_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) err_uncorr |-> !vsb_rel_valid && !issue)
  else $error("vsb: release after uncorrectable");

  a_resp_sent :
  assert property (@(posedge clk) disable iff (!rst_n) stg_rel_bvalid |-> sent_q != '0)
  else $error("vsb: write response with no store outstanding");

  a_discard_keeps_sent :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_discard |=> rel_q - head_q <= count)
  else $error("vsb: discard dropped a released entry");

endmodule

bind rdd_vsb rdd_vsb_chk u_rdd_vsb_chk (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_vsb_rst_n),
    .rbk_discard(rbk_discard),
    .err_uncorr(err_uncorr),
    .vsb_rel_valid(vsb_rel_valid),
    .vsb_rel_addr(vsb_rel_addr),
    .vsb_rel_data(vsb_rel_data),
    .vsb_rel_strb(vsb_rel_strb),
    .vsb_rel_device(vsb_rel_device),
    .stg_rel_ready(stg_rel_ready),
    .stg_rel_bvalid(stg_rel_bvalid),
    .head_q(rdd_vsb_head_q),
    .tail_q(rdd_vsb_tail_q),
    .rel_q(rdd_vsb_rel_q),
    .sent_q(rdd_vsb_sent_q),
    .valid_q(u_entries.rdd_vsb_valid_q),
    .verified_q(u_entries.rdd_vsb_verified_q),
    .issue(rdd_vsb_ram_rd_en),
    .open_q(u_tail.rdd_vsb_open_q),
    .open_full_q(u_tail.rdd_vsb_open_full_q),
    .open_idx_q(u_tail.rdd_vsb_open_idx_q),
    .stage_count_q(rdd_vsb_stage_count)
);
