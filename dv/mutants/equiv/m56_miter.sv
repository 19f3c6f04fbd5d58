// Miter of the fabric master with and without mutant m56
module m56_miter (
    clk,
    rst_n,
    core_ar_valid,
    core_ar_req,
    core_aw_valid,
    core_aw_req,
    core_w_req,
    core_aw_want,
    vsb_rel_valid,
    vsb_rel_addr,
    vsb_rel_data,
    vsb_rel_strb,
    vsb_rel_device,
    err_uncorr,
    dropping,
    vote_hold,
    resp_flush,
    ans_r_push,
    ans_r_data,
    ans_b_push,
    ans_b_data,
    r_pop,
    b_pop,
    inv_pop,
    fab_awready,
    fab_wready,
    fab_bvalid,
    fab_bid,
    fab_bresp,
    fab_arready,
    fab_rvalid,
    fab_rid,
    fab_rdata,
    fab_rresp,
    fab_rlast,
    fab_inv_valid,
    fab_inv_addr
);

  `include "rdd_defs.vh"

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam W_REQ_W = RDD_CMP_W_W - 1;
  localparam R_W = RDD_CORE_ID_W + RDD_AXI_DATA_W + 3;
  localparam B_W = RDD_CORE_ID_W + 2;

  // Queue depths
  localparam AW_DEPTH = 2;
  localparam W_DEPTH = 4;
  localparam R_DEPTH = 4;
  localparam B_DEPTH = 2;
  localparam INV_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire core_ar_valid;
  input wire [AR_REQ_W-1:0] core_ar_req;
  input wire core_aw_valid;
  input wire [AW_REQ_W-1:0] core_aw_req;
  input wire [W_REQ_W-1:0] core_w_req;
  input wire core_aw_want;
  input wire vsb_rel_valid;
  input wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  input wire [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  input wire [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  input wire vsb_rel_device;
  input wire err_uncorr;
  input wire dropping;
  input wire vote_hold;
  input wire resp_flush;
  input wire ans_r_push;
  input wire [R_W-1:0] ans_r_data;
  input wire ans_b_push;
  input wire [B_W-1:0] ans_b_data;
  input wire r_pop;
  input wire b_pop;
  input wire inv_pop;
  input wire fab_awready;
  input wire fab_wready;
  input wire fab_bvalid;
  input wire [RDD_FAB_ID_W-1:0] fab_bid;
  input wire [1:0] fab_bresp;
  input wire fab_arready;
  input wire fab_rvalid;
  input wire [RDD_FAB_ID_W-1:0] fab_rid;
  input wire [RDD_AXI_DATA_W-1:0] fab_rdata;
  input wire [1:0] fab_rresp;
  input wire fab_rlast;
  input wire fab_inv_valid;
  input wire [RDD_LINE_W-1:0] fab_inv_addr;

  wire orig_core_ar_ready;
  wire orig_core_aw_ready;
  wire orig_stg_rel_ready;
  wire orig_stg_rel_bvalid;
  wire orig_stg_rel_berr;
  wire orig_core_withdraw;
  wire [R_W-1:0] orig_r_head;
  wire orig_r_empty;
  wire [B_W-1:0] orig_b_head;
  wire orig_b_empty;
  wire [RDD_LINE_W-1:0] orig_inv_head;
  wire orig_inv_empty;
  wire orig_core_idle;
  wire orig_rd_room;
  wire orig_r_space;
  wire orig_b_space;
  wire orig_r_core_fire;
  wire [RDD_CORE_ID_W-1:0] orig_r_core_id;
  wire [RDD_AXI_DATA_W-1:0] orig_r_core_data;
  wire [1:0] orig_r_core_resp;
  wire orig_r_core_last;
  wire orig_b_core_fire;
  wire [RDD_CORE_ID_W-1:0] orig_b_core_id;
  wire [1:0] orig_b_core_resp;
  wire orig_stg_fabric_idle;
  wire orig_fab_awvalid;
  wire [RDD_FAB_ID_W-1:0] orig_fab_awid;
  wire [RDD_PADDR_W-1:0] orig_fab_awaddr;
  wire [RDD_AXI_LEN_W-1:0] orig_fab_awlen;
  wire [2:0] orig_fab_awsize;
  wire [1:0] orig_fab_awburst;
  wire orig_fab_awlock;
  wire [3:0] orig_fab_awcache;
  wire [2:0] orig_fab_awprot;
  wire [RDD_AXI_USER_W-1:0] orig_fab_awuser;
  wire orig_fab_wvalid;
  wire [RDD_AXI_DATA_W-1:0] orig_fab_wdata;
  wire [RDD_AXI_STRB_W-1:0] orig_fab_wstrb;
  wire orig_fab_wlast;
  wire orig_fab_bready;
  wire orig_fab_arvalid;
  wire [RDD_FAB_ID_W-1:0] orig_fab_arid;
  wire [RDD_PADDR_W-1:0] orig_fab_araddr;
  wire [RDD_AXI_LEN_W-1:0] orig_fab_arlen;
  wire [2:0] orig_fab_arsize;
  wire [1:0] orig_fab_arburst;
  wire orig_fab_arlock;
  wire [3:0] orig_fab_arcache;
  wire [2:0] orig_fab_arprot;
  wire orig_fab_rready;
  wire orig_fab_inv_ready;

  wire mut_core_ar_ready;
  wire mut_core_aw_ready;
  wire mut_stg_rel_ready;
  wire mut_stg_rel_bvalid;
  wire mut_stg_rel_berr;
  wire mut_core_withdraw;
  wire [R_W-1:0] mut_r_head;
  wire mut_r_empty;
  wire [B_W-1:0] mut_b_head;
  wire mut_b_empty;
  wire [RDD_LINE_W-1:0] mut_inv_head;
  wire mut_inv_empty;
  wire mut_core_idle;
  wire mut_rd_room;
  wire mut_r_space;
  wire mut_b_space;
  wire mut_r_core_fire;
  wire [RDD_CORE_ID_W-1:0] mut_r_core_id;
  wire [RDD_AXI_DATA_W-1:0] mut_r_core_data;
  wire [1:0] mut_r_core_resp;
  wire mut_r_core_last;
  wire mut_b_core_fire;
  wire [RDD_CORE_ID_W-1:0] mut_b_core_id;
  wire [1:0] mut_b_core_resp;
  wire mut_stg_fabric_idle;
  wire mut_fab_awvalid;
  wire [RDD_FAB_ID_W-1:0] mut_fab_awid;
  wire [RDD_PADDR_W-1:0] mut_fab_awaddr;
  wire [RDD_AXI_LEN_W-1:0] mut_fab_awlen;
  wire [2:0] mut_fab_awsize;
  wire [1:0] mut_fab_awburst;
  wire mut_fab_awlock;
  wire [3:0] mut_fab_awcache;
  wire [2:0] mut_fab_awprot;
  wire [RDD_AXI_USER_W-1:0] mut_fab_awuser;
  wire mut_fab_wvalid;
  wire [RDD_AXI_DATA_W-1:0] mut_fab_wdata;
  wire [RDD_AXI_STRB_W-1:0] mut_fab_wstrb;
  wire mut_fab_wlast;
  wire mut_fab_bready;
  wire mut_fab_arvalid;
  wire [RDD_FAB_ID_W-1:0] mut_fab_arid;
  wire [RDD_PADDR_W-1:0] mut_fab_araddr;
  wire [RDD_AXI_LEN_W-1:0] mut_fab_arlen;
  wire [2:0] mut_fab_arsize;
  wire [1:0] mut_fab_arburst;
  wire mut_fab_arlock;
  wire [3:0] mut_fab_arcache;
  wire [2:0] mut_fab_arprot;
  wire mut_fab_rready;
  wire mut_fab_inv_ready;

  rdd_stg_fabric u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .core_ar_valid(core_ar_valid),
      .core_ar_req(core_ar_req),
      .core_ar_ready(orig_core_ar_ready),
      .core_aw_valid(core_aw_valid),
      .core_aw_req(core_aw_req),
      .core_w_req(core_w_req),
      .core_aw_want(core_aw_want),
      .core_aw_ready(orig_core_aw_ready),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .stg_rel_ready(orig_stg_rel_ready),
      .stg_rel_bvalid(orig_stg_rel_bvalid),
      .stg_rel_berr(orig_stg_rel_berr),
      .err_uncorr(err_uncorr),
      .dropping(dropping),
      .vote_hold(vote_hold),
      .core_withdraw(orig_core_withdraw),
      .resp_flush(resp_flush),
      .ans_r_push(ans_r_push),
      .ans_r_data(ans_r_data),
      .ans_b_push(ans_b_push),
      .ans_b_data(ans_b_data),
      .r_pop(r_pop),
      .r_head(orig_r_head),
      .r_empty(orig_r_empty),
      .b_pop(b_pop),
      .b_head(orig_b_head),
      .b_empty(orig_b_empty),
      .inv_pop(inv_pop),
      .inv_head(orig_inv_head),
      .inv_empty(orig_inv_empty),
      .core_idle(orig_core_idle),
      .rd_room(orig_rd_room),
      .r_space(orig_r_space),
      .b_space(orig_b_space),
      .r_core_fire(orig_r_core_fire),
      .r_core_id(orig_r_core_id),
      .r_core_data(orig_r_core_data),
      .r_core_resp(orig_r_core_resp),
      .r_core_last(orig_r_core_last),
      .b_core_fire(orig_b_core_fire),
      .b_core_id(orig_b_core_id),
      .b_core_resp(orig_b_core_resp),
      .stg_fabric_idle(orig_stg_fabric_idle),
      .fab_awvalid(orig_fab_awvalid),
      .fab_awready(fab_awready),
      .fab_awid(orig_fab_awid),
      .fab_awaddr(orig_fab_awaddr),
      .fab_awlen(orig_fab_awlen),
      .fab_awsize(orig_fab_awsize),
      .fab_awburst(orig_fab_awburst),
      .fab_awlock(orig_fab_awlock),
      .fab_awcache(orig_fab_awcache),
      .fab_awprot(orig_fab_awprot),
      .fab_awuser(orig_fab_awuser),
      .fab_wvalid(orig_fab_wvalid),
      .fab_wready(fab_wready),
      .fab_wdata(orig_fab_wdata),
      .fab_wstrb(orig_fab_wstrb),
      .fab_wlast(orig_fab_wlast),
      .fab_bvalid(fab_bvalid),
      .fab_bready(orig_fab_bready),
      .fab_bid(fab_bid),
      .fab_bresp(fab_bresp),
      .fab_arvalid(orig_fab_arvalid),
      .fab_arready(fab_arready),
      .fab_arid(orig_fab_arid),
      .fab_araddr(orig_fab_araddr),
      .fab_arlen(orig_fab_arlen),
      .fab_arsize(orig_fab_arsize),
      .fab_arburst(orig_fab_arburst),
      .fab_arlock(orig_fab_arlock),
      .fab_arcache(orig_fab_arcache),
      .fab_arprot(orig_fab_arprot),
      .fab_rvalid(fab_rvalid),
      .fab_rready(orig_fab_rready),
      .fab_rid(fab_rid),
      .fab_rdata(fab_rdata),
      .fab_rresp(fab_rresp),
      .fab_rlast(fab_rlast),
      .fab_inv_valid(fab_inv_valid),
      .fab_inv_ready(orig_fab_inv_ready),
      .fab_inv_addr(fab_inv_addr)
  );

  rdd_stg_fabric_m56 u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .core_ar_valid(core_ar_valid),
      .core_ar_req(core_ar_req),
      .core_ar_ready(mut_core_ar_ready),
      .core_aw_valid(core_aw_valid),
      .core_aw_req(core_aw_req),
      .core_w_req(core_w_req),
      .core_aw_want(core_aw_want),
      .core_aw_ready(mut_core_aw_ready),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .stg_rel_ready(mut_stg_rel_ready),
      .stg_rel_bvalid(mut_stg_rel_bvalid),
      .stg_rel_berr(mut_stg_rel_berr),
      .err_uncorr(err_uncorr),
      .dropping(dropping),
      .vote_hold(vote_hold),
      .core_withdraw(mut_core_withdraw),
      .resp_flush(resp_flush),
      .ans_r_push(ans_r_push),
      .ans_r_data(ans_r_data),
      .ans_b_push(ans_b_push),
      .ans_b_data(ans_b_data),
      .r_pop(r_pop),
      .r_head(mut_r_head),
      .r_empty(mut_r_empty),
      .b_pop(b_pop),
      .b_head(mut_b_head),
      .b_empty(mut_b_empty),
      .inv_pop(inv_pop),
      .inv_head(mut_inv_head),
      .inv_empty(mut_inv_empty),
      .core_idle(mut_core_idle),
      .rd_room(mut_rd_room),
      .r_space(mut_r_space),
      .b_space(mut_b_space),
      .r_core_fire(mut_r_core_fire),
      .r_core_id(mut_r_core_id),
      .r_core_data(mut_r_core_data),
      .r_core_resp(mut_r_core_resp),
      .r_core_last(mut_r_core_last),
      .b_core_fire(mut_b_core_fire),
      .b_core_id(mut_b_core_id),
      .b_core_resp(mut_b_core_resp),
      .stg_fabric_idle(mut_stg_fabric_idle),
      .fab_awvalid(mut_fab_awvalid),
      .fab_awready(fab_awready),
      .fab_awid(mut_fab_awid),
      .fab_awaddr(mut_fab_awaddr),
      .fab_awlen(mut_fab_awlen),
      .fab_awsize(mut_fab_awsize),
      .fab_awburst(mut_fab_awburst),
      .fab_awlock(mut_fab_awlock),
      .fab_awcache(mut_fab_awcache),
      .fab_awprot(mut_fab_awprot),
      .fab_awuser(mut_fab_awuser),
      .fab_wvalid(mut_fab_wvalid),
      .fab_wready(fab_wready),
      .fab_wdata(mut_fab_wdata),
      .fab_wstrb(mut_fab_wstrb),
      .fab_wlast(mut_fab_wlast),
      .fab_bvalid(fab_bvalid),
      .fab_bready(mut_fab_bready),
      .fab_bid(fab_bid),
      .fab_bresp(fab_bresp),
      .fab_arvalid(mut_fab_arvalid),
      .fab_arready(fab_arready),
      .fab_arid(mut_fab_arid),
      .fab_araddr(mut_fab_araddr),
      .fab_arlen(mut_fab_arlen),
      .fab_arsize(mut_fab_arsize),
      .fab_arburst(mut_fab_arburst),
      .fab_arlock(mut_fab_arlock),
      .fab_arcache(mut_fab_arcache),
      .fab_arprot(mut_fab_arprot),
      .fab_rvalid(fab_rvalid),
      .fab_rready(mut_fab_rready),
      .fab_rid(fab_rid),
      .fab_rdata(fab_rdata),
      .fab_rresp(fab_rresp),
      .fab_rlast(fab_rlast),
      .fab_inv_valid(fab_inv_valid),
      .fab_inv_ready(mut_fab_inv_ready),
      .fab_inv_addr(fab_inv_addr)
  );
  // Reset in the first cycle, free after it
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Every output in every cycle
  always @(*) begin
    assert (orig_core_ar_ready == mut_core_ar_ready);
    assert (orig_core_aw_ready == mut_core_aw_ready);
    assert (orig_stg_rel_ready == mut_stg_rel_ready);
    assert (orig_stg_rel_bvalid == mut_stg_rel_bvalid);
    assert (orig_stg_rel_berr == mut_stg_rel_berr);
    assert (orig_core_withdraw == mut_core_withdraw);
    assert (orig_r_head == mut_r_head);
    assert (orig_r_empty == mut_r_empty);
    assert (orig_b_head == mut_b_head);
    assert (orig_b_empty == mut_b_empty);
    assert (orig_inv_head == mut_inv_head);
    assert (orig_inv_empty == mut_inv_empty);
    assert (orig_core_idle == mut_core_idle);
    assert (orig_rd_room == mut_rd_room);
    assert (orig_r_space == mut_r_space);
    assert (orig_b_space == mut_b_space);
    assert (orig_r_core_fire == mut_r_core_fire);
    assert (orig_r_core_id == mut_r_core_id);
    assert (orig_r_core_data == mut_r_core_data);
    assert (orig_r_core_resp == mut_r_core_resp);
    assert (orig_r_core_last == mut_r_core_last);
    assert (orig_b_core_fire == mut_b_core_fire);
    assert (orig_b_core_id == mut_b_core_id);
    assert (orig_b_core_resp == mut_b_core_resp);
    assert (orig_stg_fabric_idle == mut_stg_fabric_idle);
    assert (orig_fab_awvalid == mut_fab_awvalid);
    assert (orig_fab_awid == mut_fab_awid);
    assert (orig_fab_awaddr == mut_fab_awaddr);
    assert (orig_fab_awlen == mut_fab_awlen);
    assert (orig_fab_awsize == mut_fab_awsize);
    assert (orig_fab_awburst == mut_fab_awburst);
    assert (orig_fab_awlock == mut_fab_awlock);
    assert (orig_fab_awcache == mut_fab_awcache);
    assert (orig_fab_awprot == mut_fab_awprot);
    assert (orig_fab_awuser == mut_fab_awuser);
    assert (orig_fab_wvalid == mut_fab_wvalid);
    assert (orig_fab_wdata == mut_fab_wdata);
    assert (orig_fab_wstrb == mut_fab_wstrb);
    assert (orig_fab_wlast == mut_fab_wlast);
    assert (orig_fab_bready == mut_fab_bready);
    assert (orig_fab_arvalid == mut_fab_arvalid);
    assert (orig_fab_arid == mut_fab_arid);
    assert (orig_fab_araddr == mut_fab_araddr);
    assert (orig_fab_arlen == mut_fab_arlen);
    assert (orig_fab_arsize == mut_fab_arsize);
    assert (orig_fab_arburst == mut_fab_arburst);
    assert (orig_fab_arlock == mut_fab_arlock);
    assert (orig_fab_arcache == mut_fab_arcache);
    assert (orig_fab_arprot == mut_fab_arprot);
    assert (orig_fab_rready == mut_fab_rready);
    assert (orig_fab_inv_ready == mut_fab_inv_ready);
  end

  // Registers of both copies are asserted equal, so that one step of induction is enough. The
  // mutated flag may differ only while the AR register is empty, because every load clears it in
  // both copies and nothing reads it without a valid AR register.
  always @(*) begin
    assert (u_orig.run_q == u_mut.run_q);
    assert (u_orig.ar_valid_q == u_mut.ar_valid_q);
    assert (u_orig.ar_q == u_mut.ar_q);
    assert (u_orig.st_out_q == u_mut.st_out_q);
    assert (u_orig.prio_core_q == u_mut.prio_core_q);
    assert (u_orig.ar_held_q == u_mut.ar_held_q);
    assert (u_orig.wr_fresh_q == u_mut.wr_fresh_q);
    assert (u_orig.wr_held_q == u_mut.wr_held_q);
    assert (u_orig.rready_q == u_mut.rready_q);
    assert (u_orig.bready_q == u_mut.bready_q);
    assert (u_orig.rd_total_q == u_mut.rd_total_q);
    assert (u_orig.wr_total_q == u_mut.wr_total_q);
    assert (u_orig.rd_out_q == u_mut.rd_out_q);
    assert (u_orig.rd_drop_q == u_mut.rd_drop_q);
    assert (u_orig.wr_out_q == u_mut.wr_out_q);
    assert (u_orig.wr_drop_q == u_mut.wr_drop_q);
    assert (u_orig.rel_bvalid_q == u_mut.rel_bvalid_q);
    assert (u_orig.rel_berr_q == u_mut.rel_berr_q);
    assert (u_orig.inv_ready_q == u_mut.inv_ready_q);
    assert (u_orig.fabric_idle_q == u_mut.fabric_idle_q);
    if (u_orig.ar_valid_q) assert (u_orig.ar_shown_q == u_mut.ar_shown_q);
  end

  // Queue storage is not reset, so it powers up alike in both copies
  genvar entry;

  generate
    for (entry = 0; entry < AW_DEPTH; entry = entry + 1) begin : g_aw_queue
      always @(*) begin
        if (!started) assume (u_orig.u_aw_queue.mem_q[entry] == u_mut.u_aw_queue.mem_q[entry]);
        assert (u_orig.u_aw_queue.mem_q[entry] == u_mut.u_aw_queue.mem_q[entry]);
      end
    end
    for (entry = 0; entry < W_DEPTH; entry = entry + 1) begin : g_w_queue
      always @(*) begin
        if (!started) assume (u_orig.u_w_queue.mem_q[entry] == u_mut.u_w_queue.mem_q[entry]);
        assert (u_orig.u_w_queue.mem_q[entry] == u_mut.u_w_queue.mem_q[entry]);
      end
    end
    for (entry = 0; entry < R_DEPTH; entry = entry + 1) begin : g_r_queue
      always @(*) begin
        if (!started) assume (u_orig.u_r_queue.mem_q[entry] == u_mut.u_r_queue.mem_q[entry]);
        assert (u_orig.u_r_queue.mem_q[entry] == u_mut.u_r_queue.mem_q[entry]);
      end
    end
    for (entry = 0; entry < B_DEPTH; entry = entry + 1) begin : g_b_queue
      always @(*) begin
        if (!started) assume (u_orig.u_b_queue.mem_q[entry] == u_mut.u_b_queue.mem_q[entry]);
        assert (u_orig.u_b_queue.mem_q[entry] == u_mut.u_b_queue.mem_q[entry]);
      end
    end
    for (entry = 0; entry < INV_DEPTH; entry = entry + 1) begin : g_inv_queue
      always @(*) begin
        if (!started) assume (u_orig.u_inv_queue.mem_q[entry] == u_mut.u_inv_queue.mem_q[entry]);
        assert (u_orig.u_inv_queue.mem_q[entry] == u_mut.u_inv_queue.mem_q[entry]);
      end
    end
  endgenerate

  always @(*) begin
    assert (u_orig.u_aw_queue.wr_ptr_q == u_mut.u_aw_queue.wr_ptr_q);
    assert (u_orig.u_aw_queue.rd_ptr_q == u_mut.u_aw_queue.rd_ptr_q);
    assert (u_orig.u_aw_queue.count_q == u_mut.u_aw_queue.count_q);
    assert (u_orig.u_w_queue.wr_ptr_q == u_mut.u_w_queue.wr_ptr_q);
    assert (u_orig.u_w_queue.rd_ptr_q == u_mut.u_w_queue.rd_ptr_q);
    assert (u_orig.u_w_queue.count_q == u_mut.u_w_queue.count_q);
    assert (u_orig.u_r_queue.wr_ptr_q == u_mut.u_r_queue.wr_ptr_q);
    assert (u_orig.u_r_queue.rd_ptr_q == u_mut.u_r_queue.rd_ptr_q);
    assert (u_orig.u_r_queue.count_q == u_mut.u_r_queue.count_q);
    assert (u_orig.u_b_queue.wr_ptr_q == u_mut.u_b_queue.wr_ptr_q);
    assert (u_orig.u_b_queue.rd_ptr_q == u_mut.u_b_queue.rd_ptr_q);
    assert (u_orig.u_b_queue.count_q == u_mut.u_b_queue.count_q);
    assert (u_orig.u_inv_queue.wr_ptr_q == u_mut.u_inv_queue.wr_ptr_q);
    assert (u_orig.u_inv_queue.rd_ptr_q == u_mut.u_inv_queue.rd_ptr_q);
    assert (u_orig.u_inv_queue.count_q == u_mut.u_inv_queue.count_q);
  end

endmodule
