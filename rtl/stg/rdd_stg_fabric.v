// Fabric AXI master. Core reads leave through one AR register, released
// stores and special writes share the AW queue in round robin, and every W
// beat is queued together with its AW so the data order follows the address
// order. Responses are routed by ID into the queues toward the cores, and
// per-ID counts mark the responses that the cores abandoned at a halt.
module rdd_stg_fabric (
    clk,
    rst_n,
    core_ar_valid,
    core_ar_req,
    core_ar_ready,
    core_aw_valid,
    core_aw_req,
    core_w_req,
    core_aw_want,
    core_aw_ready,
    vsb_rel_valid,
    vsb_rel_addr,
    vsb_rel_data,
    vsb_rel_strb,
    vsb_rel_device,
    stg_rel_ready,
    stg_rel_bvalid,
    stg_rel_berr,
    err_uncorr,
    dropping,
    vote_hold,
    core_withdraw,
    resp_flush,
    ans_r_push,
    ans_r_data,
    ans_b_push,
    ans_b_data,
    r_pop,
    r_head,
    r_empty,
    b_pop,
    b_head,
    b_empty,
    inv_pop,
    inv_head,
    inv_empty,
    core_idle,
    rd_room,
    r_space,
    b_space,
    r_core_fire,
    r_core_id,
    r_core_data,
    r_core_resp,
    r_core_last,
    b_core_fire,
    b_core_id,
    b_core_resp,
    stg_fabric_idle,
    fab_awvalid,
    fab_awready,
    fab_awid,
    fab_awaddr,
    fab_awlen,
    fab_awsize,
    fab_awburst,
    fab_awlock,
    fab_awcache,
    fab_awprot,
    fab_awuser,
    fab_wvalid,
    fab_wready,
    fab_wdata,
    fab_wstrb,
    fab_wlast,
    fab_bvalid,
    fab_bready,
    fab_bid,
    fab_bresp,
    fab_arvalid,
    fab_arready,
    fab_arid,
    fab_araddr,
    fab_arlen,
    fab_arsize,
    fab_arburst,
    fab_arlock,
    fab_arcache,
    fab_arprot,
    fab_rvalid,
    fab_rready,
    fab_rid,
    fab_rdata,
    fab_rresp,
    fab_rlast,
    fab_inv_valid,
    fab_inv_ready,
    fab_inv_addr
);

  `include "rdd_defs.vh"

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam W_REQ_W = RDD_CMP_W_W - 1;
  localparam R_W = RDD_CORE_ID_W + RDD_AXI_DATA_W + 3;
  localparam B_W = RDD_CORE_ID_W + 2;
  localparam AW_W = AW_REQ_W + 1;
  localparam IDS = 1 << RDD_CORE_ID_W;

  // Queue depths and limits on outstanding transactions
  localparam AW_DEPTH = 2;
  localparam W_DEPTH = 4;
  localparam R_DEPTH = 4;
  localparam B_DEPTH = 2;
  localparam INV_DEPTH = 4;
  localparam RD_OUT_MAX = 8;
  localparam RD_CNT_W = 4;
  localparam WR_CNT_W = 2;
  localparam ST_OUT_MAX = 16;
  localparam ST_CNT_W = 5;

  localparam [2:0] STORE_SIZE = 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_NORMAL = 4'b0011;
  localparam [3:0] CACHE_DEVICE = 4'b0000;
  localparam [2:0] STORE_PROT = 3'b000;
  localparam [1:0] RESP_OKAY = 2'b00;

  input wire clk;
  input wire rst_n;
  input wire core_ar_valid;
  input wire [AR_REQ_W-1:0] core_ar_req;
  output wire core_ar_ready;
  input wire core_aw_valid;
  input wire [AW_REQ_W-1:0] core_aw_req;
  input wire [W_REQ_W-1:0] core_w_req;
  input wire core_aw_want;
  output wire core_aw_ready;
  input wire vsb_rel_valid;
  input wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  input wire [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  input wire [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  input wire vsb_rel_device;
  output wire stg_rel_ready;
  output wire stg_rel_bvalid;
  output wire stg_rel_berr;
  input wire err_uncorr;
  input wire dropping;
  input wire vote_hold;
  output wire core_withdraw;
  input wire resp_flush;
  input wire ans_r_push;
  input wire [R_W-1:0] ans_r_data;
  input wire ans_b_push;
  input wire [B_W-1:0] ans_b_data;
  input wire r_pop;
  output wire [R_W-1:0] r_head;
  output wire r_empty;
  input wire b_pop;
  output wire [B_W-1:0] b_head;
  output wire b_empty;
  input wire inv_pop;
  output wire [RDD_LINE_W-1:0] inv_head;
  output wire inv_empty;
  output wire core_idle;
  output wire rd_room;
  output wire r_space;
  output wire b_space;
  output wire r_core_fire;
  output wire [RDD_CORE_ID_W-1:0] r_core_id;
  output wire [RDD_AXI_DATA_W-1:0] r_core_data;
  output wire [1:0] r_core_resp;
  output wire r_core_last;
  output wire b_core_fire;
  output wire [RDD_CORE_ID_W-1:0] b_core_id;
  output wire [1:0] b_core_resp;
  output wire stg_fabric_idle;
  output wire fab_awvalid;
  input wire fab_awready;
  output wire [RDD_FAB_ID_W-1:0] fab_awid;
  output wire [RDD_PADDR_W-1:0] fab_awaddr;
  output wire [RDD_AXI_LEN_W-1:0] fab_awlen;
  output wire [2:0] fab_awsize;
  output wire [1:0] fab_awburst;
  output wire fab_awlock;
  output wire [3:0] fab_awcache;
  output wire [2:0] fab_awprot;
  output wire [RDD_AXI_USER_W-1:0] fab_awuser;
  output wire fab_wvalid;
  input wire fab_wready;
  output wire [RDD_AXI_DATA_W-1:0] fab_wdata;
  output wire [RDD_AXI_STRB_W-1:0] fab_wstrb;
  output wire fab_wlast;
  input wire fab_bvalid;
  output wire fab_bready;
  input wire [RDD_FAB_ID_W-1:0] fab_bid;
  input wire [1:0] fab_bresp;
  output wire fab_arvalid;
  input wire fab_arready;
  output wire [RDD_FAB_ID_W-1:0] fab_arid;
  output wire [RDD_PADDR_W-1:0] fab_araddr;
  output wire [RDD_AXI_LEN_W-1:0] fab_arlen;
  output wire [2:0] fab_arsize;
  output wire [1:0] fab_arburst;
  output wire fab_arlock;
  output wire [3:0] fab_arcache;
  output wire [2:0] fab_arprot;
  input wire fab_rvalid;
  output wire fab_rready;
  input wire [RDD_FAB_ID_W-1:0] fab_rid;
  input wire [RDD_AXI_DATA_W-1:0] fab_rdata;
  input wire [1:0] fab_rresp;
  input wire fab_rlast;
  input wire fab_inv_valid;
  output wire fab_inv_ready;
  input wire [RDD_LINE_W-1:0] fab_inv_addr;

  // Nothing is accepted until the first cycle out of reset
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // AR register
  reg ar_valid_q;
  reg [AR_REQ_W-1:0] ar_q;
  wire ar_done;
  wire ar_withdraw;

  wire ar_free = !ar_valid_q | ar_done;
  wire ar_load = core_ar_valid & core_ar_ready;

  assign core_ar_ready = run_q & ar_free & !err_uncorr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_q <= {AR_REQ_W{1'b0}};
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_q <= core_ar_req;
    end else if (ar_done | ar_withdraw) begin
      ar_valid_q <= 1'b0;
    end
  end

  wire [RDD_CORE_ID_W-1:0] ar_core_id;
  assign {ar_core_id, fab_araddr, fab_arlen, fab_arsize, fab_arburst, fab_arlock, fab_arcache,
          fab_arprot} = ar_q;
  assign fab_arid = {1'b0, ar_core_id};

  // AW and W queues
  wire [AW_W-1:0] aw_head;
  wire aw_empty;
  wire aw_full;
  // Queue status is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(AW_DEPTH+1)-1:0] aw_count;
  wire [$clog2(W_DEPTH+1)-1:0] w_count;
  wire inv_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [W_REQ_W-1:0] w_head;
  wire w_empty;
  wire w_full;
  reg [ST_CNT_W-1:0] st_out_q;
  reg prio_core_q;

  wire aw_room = run_q & !aw_full & !w_full & !err_uncorr;
  wire st_room = (st_out_q < ST_OUT_MAX);
  wire store_cand = vsb_rel_valid & st_room;
  wire core_aw_space;
  wire aw_pop;
  wire w_pop;
  wire wr_withdraw;

  // Round robin between released stores and special writes
  assign stg_rel_ready = aw_room & st_room & !(core_aw_want & prio_core_q);
  assign core_aw_ready = aw_room & core_aw_space & (prio_core_q | !store_cand);

  wire rel_fire = vsb_rel_valid & stg_rel_ready;
  wire core_aw_fire = core_aw_valid & core_aw_ready;
  wire aw_push = rel_fire | core_aw_fire;

  wire [AW_W-1:0] store_aw = {
    RDD_FAB_ID_STORE,
    vsb_rel_addr,
    {RDD_GRAN_LSB{1'b0}},
    {RDD_AXI_LEN_W{1'b0}},
    STORE_SIZE,
    BURST_INCR,
    1'b0,
    vsb_rel_device ? CACHE_DEVICE : CACHE_NORMAL,
    STORE_PROT,
    RDD_AMO_NONE
  };
  wire [AW_W-1:0] aw_word = core_aw_fire ? {1'b0, core_aw_req} : store_aw;
  wire [W_REQ_W-1:0] w_word = core_aw_fire ? core_w_req : {vsb_rel_data, vsb_rel_strb, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_core_q <= 1'b0;
    end else if (core_aw_fire) begin
      prio_core_q <= 1'b0;
    end else if (rel_fire) begin
      prio_core_q <= 1'b1;
    end
  end

  rdd_fifo #(
      .WIDTH(AW_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .push(aw_push),
      .push_data(aw_word),
      .pop(aw_pop),
      .pop_data(aw_head),
      .empty(aw_empty),
      .full(aw_full),
      .count(aw_count)
  );

  rdd_fifo #(
      .WIDTH(W_REQ_W),
      .DEPTH(W_DEPTH)
  ) u_w_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .push(aw_push),
      .push_data(w_word),
      .pop(w_pop),
      .pop_data(w_head),
      .empty(w_empty),
      .full(w_full),
      .count(w_count)
  );

  assign {fab_awid, fab_awaddr, fab_awlen, fab_awsize, fab_awburst, fab_awlock, fab_awcache,
          fab_awprot, fab_awuser} = aw_head;
  assign {fab_wdata, fab_wstrb, fab_wlast} = w_head;

  // Vote hold
  // The issue stage decides a cycle before a mismatch or vote event reaches this unit, so a core
  // request loaded in T+1 would first show in T+2 of a difference in T. In both builds we keep
  // such a request off the port from that cycle on and withdraw it, with its outstanding counts,
  // at the halt that follows every classified difference. A core write only enters empty AW and W
  // queues, so it is the head of both in the cycle after it enters.
  reg  ar_shown_q;
  reg  ar_held_q;
  reg  wr_fresh_q;
  reg  wr_held_q;

  wire ar_hide = ar_held_q | (!ar_shown_q & vote_hold);
  wire wr_hide = wr_held_q | (wr_fresh_q & vote_hold);

  assign fab_arvalid = ar_valid_q & !ar_hide;
  assign fab_awvalid = !aw_empty & !wr_hide;
  assign fab_wvalid = !w_empty & !wr_hide;
  assign ar_done = fab_arvalid & fab_arready;
  assign ar_withdraw = dropping & ar_valid_q & ar_hide;
  assign wr_withdraw = dropping & wr_hide;
  assign aw_pop = (fab_awready & !wr_hide) | wr_withdraw;
  assign w_pop = (fab_wready & !wr_hide) | wr_withdraw;
  assign core_aw_space = aw_empty & w_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_shown_q <= 1'b0;
      ar_held_q  <= 1'b0;
      wr_fresh_q <= 1'b0;
      wr_held_q  <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_shown_q <= 1'b0;
      end else if (fab_arvalid) begin
        ar_shown_q <= 1'b1;
      end
      ar_held_q  <= ar_valid_q & ar_hide & !ar_withdraw;
      wr_fresh_q <= core_aw_fire;
      wr_held_q  <= wr_hide & !wr_withdraw;
    end
  end

  // A withdrawn write is always the head of both queues
  wire [RDD_CORE_ID_W-1:0] head_aw_id = aw_head[AW_REQ_W-1-:RDD_CORE_ID_W];
  wire head_atomic = aw_head[RDD_AXI_USER_W-1:0] != RDD_AMO_NONE;
  wire atomic_withdraw = wr_withdraw & head_atomic;

  assign core_withdraw = ar_withdraw | wr_withdraw;

  // Response handshakes
  reg rready_q;
  reg bready_q;

  wire r_fire = fab_rvalid & rready_q;
  wire b_fire = fab_bvalid & bready_q;
  wire r_core = r_fire & !fab_rid[RDD_FAB_ID_W-1];
  wire b_core = b_fire & !fab_bid[RDD_FAB_ID_W-1];
  wire b_store = b_fire & (fab_bid == RDD_FAB_ID_STORE);
  wire [RDD_CORE_ID_W-1:0] rid_core = fab_rid[RDD_CORE_ID_W-1:0];
  wire [RDD_CORE_ID_W-1:0] bid_core = fab_bid[RDD_CORE_ID_W-1:0];

  // Outstanding counts
  reg [RD_CNT_W-1:0] rd_total_q;
  reg [WR_CNT_W-1:0] wr_total_q;
  reg [IDS*RD_CNT_W-1:0] rd_out_q;
  reg [IDS*RD_CNT_W-1:0] rd_drop_q;
  reg [IDS*WR_CNT_W-1:0] wr_out_q;
  reg [IDS*WR_CNT_W-1:0] wr_drop_q;
  wire [IDS-1:0] rd_drop_nz;
  wire [IDS-1:0] wr_drop_nz;

  wire rd_end = r_core & fab_rlast;
  wire [RDD_CORE_ID_W-1:0] load_id = core_ar_req[AR_REQ_W-1-:RDD_CORE_ID_W];
  wire [RDD_CORE_ID_W-1:0] core_aw_id = core_aw_req[AW_REQ_W-1-:RDD_CORE_ID_W];

  // An atomic returns its old value on R, so it counts as a read as well
  wire atomic_fire = core_aw_fire & (core_aw_req[RDD_AXI_USER_W-1:0] != RDD_AMO_NONE);
  wire rd_start = ar_load | atomic_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_total_q <= {RD_CNT_W{1'b0}};
      wr_total_q <= {WR_CNT_W{1'b0}};
      st_out_q   <= {ST_CNT_W{1'b0}};
    end else begin
      rd_total_q <= rd_total_q + {{(RD_CNT_W - 1) {1'b0}}, rd_start} -
                    {{(RD_CNT_W - 1) {1'b0}}, rd_end} -
                    {{(RD_CNT_W - 1) {1'b0}}, ar_withdraw} -
                    {{(RD_CNT_W - 1) {1'b0}}, atomic_withdraw};
      wr_total_q <= wr_total_q + {{(WR_CNT_W - 1) {1'b0}}, core_aw_fire} -
                    {{(WR_CNT_W - 1) {1'b0}}, b_core} -
                    {{(WR_CNT_W - 1) {1'b0}}, wr_withdraw};
      st_out_q <= st_out_q + {{(ST_CNT_W - 1) {1'b0}}, rel_fire} -
                  {{(ST_CNT_W - 1) {1'b0}}, b_store};
    end
  end

  // While the cores are halted every outstanding response is marked for
  // dropping. Same-ID responses return in order, so the marked ones are
  // exactly the next ones to come back for that ID.
  genvar id;
  generate
    for (id = 0; id < IDS; id = id + 1) begin : g_id
      wire rd_inc = (ar_load & (load_id == id)) | (atomic_fire & (core_aw_id == id));
      wire rd_dec = rd_end & (rid_core == id);
      wire rd_void = (ar_withdraw & (ar_core_id == id)) | (atomic_withdraw & (head_aw_id == id));
      wire wr_inc = core_aw_fire & (core_aw_id == id);
      wire wr_dec = b_core & (bid_core == id);
      wire wr_void = wr_withdraw & (head_aw_id == id);
      wire [RD_CNT_W-1:0] rd_out = rd_out_q[id*RD_CNT_W+:RD_CNT_W];
      wire [RD_CNT_W-1:0] rd_drop = rd_drop_q[id*RD_CNT_W+:RD_CNT_W];
      wire [WR_CNT_W-1:0] wr_out = wr_out_q[id*WR_CNT_W+:WR_CNT_W];
      wire [WR_CNT_W-1:0] wr_drop = wr_drop_q[id*WR_CNT_W+:WR_CNT_W];
      wire [RD_CNT_W-1:0] rd_out_next = rd_out + {{(RD_CNT_W - 1) {1'b0}}, rd_inc} -
                                        {{(RD_CNT_W - 1) {1'b0}}, rd_dec} -
                                        {{(RD_CNT_W - 1) {1'b0}}, rd_void};
      wire [WR_CNT_W-1:0] wr_out_next = wr_out + {{(WR_CNT_W - 1) {1'b0}}, wr_inc} -
                                        {{(WR_CNT_W - 1) {1'b0}}, wr_dec} -
                                        {{(WR_CNT_W - 1) {1'b0}}, wr_void};

      assign rd_drop_nz[id] = (rd_drop != {RD_CNT_W{1'b0}});
      assign wr_drop_nz[id] = (wr_drop != {WR_CNT_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_out_q[id*RD_CNT_W+:RD_CNT_W]  <= {RD_CNT_W{1'b0}};
          rd_drop_q[id*RD_CNT_W+:RD_CNT_W] <= {RD_CNT_W{1'b0}};
          wr_out_q[id*WR_CNT_W+:WR_CNT_W]  <= {WR_CNT_W{1'b0}};
          wr_drop_q[id*WR_CNT_W+:WR_CNT_W] <= {WR_CNT_W{1'b0}};
        end else begin
          rd_out_q[id*RD_CNT_W+:RD_CNT_W] <= rd_out_next;
          wr_out_q[id*WR_CNT_W+:WR_CNT_W] <= wr_out_next;
          if (dropping) begin
            rd_drop_q[id*RD_CNT_W+:RD_CNT_W] <= rd_out_next;
            wr_drop_q[id*WR_CNT_W+:WR_CNT_W] <= wr_out_next;
          end else begin
            rd_drop_q[id*RD_CNT_W+:RD_CNT_W] <= rd_drop -
                {{(RD_CNT_W - 1) {1'b0}}, rd_dec & rd_drop_nz[id]};
            wr_drop_q[id*WR_CNT_W+:WR_CNT_W] <= wr_drop -
                {{(WR_CNT_W - 1) {1'b0}}, wr_dec & wr_drop_nz[id]};
          end
        end
      end
    end
  endgenerate

  // Response routing
  wire r_deliver = r_core & !dropping & !rd_drop_nz[rid_core];
  wire b_deliver = b_core & !dropping & !wr_drop_nz[bid_core];
  wire r_push = r_deliver | ans_r_push;
  wire b_push = b_deliver | ans_b_push;
  wire [R_W-1:0] r_word = ans_r_push ? ans_r_data : {rid_core, fab_rdata, fab_rresp, fab_rlast};
  wire [B_W-1:0] b_word = ans_b_push ? ans_b_data : {bid_core, fab_bresp};
  wire r_full;
  wire b_full;
  wire [$clog2(R_DEPTH+1)-1:0] r_count;
  wire [$clog2(B_DEPTH+1)-1:0] b_count;

  rdd_fifo #(
      .WIDTH(R_W),
      .DEPTH(R_DEPTH)
  ) u_r_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(resp_flush),
      .push(r_push),
      .push_data(r_word),
      .pop(r_pop),
      .pop_data(r_head),
      .empty(r_empty),
      .full(r_full),
      .count(r_count)
  );

  rdd_fifo #(
      .WIDTH(B_W),
      .DEPTH(B_DEPTH)
  ) u_b_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(resp_flush),
      .push(b_push),
      .push_data(b_word),
      .pop(b_pop),
      .pop_data(b_head),
      .empty(b_empty),
      .full(b_full),
      .count(b_count)
  );

  // Fabric readies come from queue space only. A pop in the same cycle is
  // not counted, which keeps the core's ready out of this path.
  wire [$clog2(R_DEPTH+1):0] r_fill = {1'b0, r_count} + {{$clog2(R_DEPTH + 1) {1'b0}}, r_push};
  wire [$clog2(B_DEPTH+1):0] b_fill = {1'b0, b_count} + {{$clog2(B_DEPTH + 1) {1'b0}}, b_push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
      bready_q <= 1'b0;
    end else begin
      rready_q <= dropping | (r_fill < R_DEPTH);
      bready_q <= dropping | (b_fill < B_DEPTH);
    end
  end

  assign fab_rready = rready_q;
  assign fab_bready = bready_q;
  assign r_space = !r_full;
  assign b_space = !b_full;

  // Store write responses in release order
  reg rel_bvalid_q;
  reg rel_berr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_bvalid_q <= 1'b0;
      rel_berr_q   <= 1'b0;
    end else begin
      rel_bvalid_q <= b_store;
      rel_berr_q   <= b_store & (fab_bresp != RESP_OKAY);
    end
  end

  assign stg_rel_bvalid = rel_bvalid_q;
  assign stg_rel_berr = rel_berr_q;

  // Response snoop for the special engine
  assign r_core_fire = r_core;
  assign r_core_id = rid_core;
  assign r_core_data = fab_rdata;
  assign r_core_resp = fab_rresp;
  assign r_core_last = fab_rlast;
  assign b_core_fire = b_core;
  assign b_core_id = bid_core;
  assign b_core_resp = fab_bresp;

  // Invalidations
  reg inv_ready_q;
  wire [$clog2(INV_DEPTH+1)-1:0] inv_count;
  wire inv_push = fab_inv_valid & inv_ready_q;
  wire [$clog2(
INV_DEPTH+1
):0] inv_fill = {1'b0, inv_count} + {{$clog2(
      INV_DEPTH + 1
  ) {1'b0}}, inv_push};

  rdd_fifo #(
      .WIDTH(RDD_LINE_W),
      .DEPTH(INV_DEPTH)
  ) u_inv_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .push(inv_push),
      .push_data(fab_inv_addr),
      .pop(inv_pop),
      .pop_data(inv_head),
      .empty(inv_empty),
      .full(inv_full),
      .count(inv_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_ready_q <= 1'b0;
    end else begin
      inv_ready_q <= (inv_fill < INV_DEPTH);
    end
  end

  assign fab_inv_ready = inv_ready_q;

  // Port status
  reg fabric_idle_q;

  assign core_idle = (rd_total_q == {RD_CNT_W{1'b0}}) & (wr_total_q == {WR_CNT_W{1'b0}});
  assign rd_room   = (rd_total_q < RD_OUT_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_idle_q <= 1'b1;
    end else begin
      fabric_idle_q <= core_idle & (st_out_q == {ST_CNT_W{1'b0}}) & aw_empty & w_empty;
    end
  end

  // The flag above lags a new request by a cycle, so the registered fabric
  // valids close that gap without putting the counters on the output path.
  assign stg_fabric_idle = fabric_idle_q & !ar_valid_q & aw_empty & w_empty;

endmodule
