// Fabric AXI master. Core reads leave through one AR register per core, which
// take turns on the port. Released stores and the special writes of both cores
// share the AW queue in round robin, and every W beat is queued together with
// its AW so the data order follows the address order. Responses are routed by
// ID into each core's queues, and per-ID counts of each core mark the
// responses that the cores abandoned at a halt.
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
    chk_ar_valid,
    chk_ar_req,
    chk_ar_ready,
    chk_aw_valid,
    chk_aw_req,
    chk_w_req,
    chk_aw_want,
    chk_aw_ready,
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
    split,
    inv_drop,
    err_uncorr,
    dropping,
    vote_hold,
    core_withdraw,
    chk_ar_shown,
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
    chk_r_pop,
    chk_r_head,
    chk_r_empty,
    chk_b_pop,
    chk_b_head,
    chk_b_empty,
    chk_inv_pop,
    chk_inv_head,
    chk_inv_empty,
    core_idle,
    chk_idle,
    stg_core_idle,
    rd_room,
    chk_rd_room,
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
    fab_inv_addr,
    fab_inv_core
);

  `include "rdd_defs.vh"

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam W_REQ_W = RDD_CMP_W_W - 1;
  localparam R_W = RDD_CORE_ID_W + RDD_AXI_DATA_W + 3;
  localparam B_W = RDD_CORE_ID_W + 2;
  localparam AW_W = AW_REQ_W + 2;
  localparam KEY_W = RDD_CORE_ID_W + 1;
  localparam SPLIT_BUILD = (RDD_CORES == 2);

  // Queue depths and limits on outstanding transactions
  localparam AW_DEPTH = 2;
  localparam W_DEPTH = 4;
  localparam R_DEPTH = 4;
  localparam B_DEPTH = 2;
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
  input wire chk_ar_valid;
  input wire [AR_REQ_W-1:0] chk_ar_req;
  output wire chk_ar_ready;
  input wire chk_aw_valid;
  input wire [AW_REQ_W-1:0] chk_aw_req;
  input wire [W_REQ_W-1:0] chk_w_req;
  input wire chk_aw_want;
  output wire chk_aw_ready;
  input wire vsb_rel_valid;
  input wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  input wire [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  input wire [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  input wire vsb_rel_device;
  input wire vsb_rel_core;
  output wire stg_rel_ready;
  output wire stg_rel_bvalid;
  output wire stg_rel_berr;
  output wire stg_rel_bvalid_chk;
  output wire stg_rel_berr_chk;
  input wire split;
  input wire inv_drop;
  input wire err_uncorr;
  input wire dropping;
  input wire vote_hold;
  output wire core_withdraw;
  output wire chk_ar_shown;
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
  input wire chk_r_pop;
  output wire [R_W-1:0] chk_r_head;
  output wire chk_r_empty;
  input wire chk_b_pop;
  output wire [B_W-1:0] chk_b_head;
  output wire chk_b_empty;
  input wire chk_inv_pop;
  output wire [RDD_LINE_W-1:0] chk_inv_head;
  output wire chk_inv_empty;
  output wire core_idle;
  output wire chk_idle;
  output wire stg_core_idle;
  output wire rd_room;
  output wire chk_rd_room;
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
  input wire [1:0] fab_inv_core;

  // Nothing is accepted until the first cycle out of reset
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // AR registers
  reg ar_valid_q;
  reg [AR_REQ_W-1:0] ar_q;
  reg chk_ar_valid_q;
  reg [AR_REQ_W-1:0] chk_ar_q;
  reg ar_shown_q;
  reg ar_held_q;
  wire ar_done;
  wire ar_withdraw;
  wire main_ar_show;
  wire ar_sel_chk;

  wire ar_free = !ar_valid_q | ar_done;
  wire ar_load = core_ar_valid & core_ar_ready;
  wire chk_ar_done = fab_arready & ar_sel_chk;
  wire chk_ar_free = !chk_ar_valid_q | chk_ar_done;
  wire chk_ar_load = chk_ar_valid & chk_ar_ready;

  // From the cycle before halt rises until resume, and after the uncorrectable
  // state, only the read on the port may still go, so a read waiting behind the
  // other core's is withdrawn
  wire chk_ar_withdraw = dropping & chk_ar_valid_q & !ar_sel_chk;

  assign core_ar_ready = run_q & ar_free & !err_uncorr;
  assign chk_ar_ready  = run_q & chk_ar_free & !err_uncorr;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ar_valid_q <= 1'b0;
      chk_ar_q <= {AR_REQ_W{1'b0}};
    end else if (chk_ar_load) begin
      chk_ar_valid_q <= 1'b1;
      chk_ar_q <= chk_ar_req;
    end else if (chk_ar_done | chk_ar_withdraw) begin
      chk_ar_valid_q <= 1'b0;
    end
  end

  // AR port turns
  // The select is formed from registers only, and a read on the port keeps
  // it until its handshake. The vote hold can still hide a main read that
  // holds the port, which then shows no read for that cycle, because letting
  // the mismatch flags steer the select would put them in front of every
  // fab_ar* bit.
  reg  ar_stall_q;
  reg  ar_sel_chk_q;
  reg  ar_prio_chk_q;

  wire main_ar_cand = ar_valid_q & !ar_held_q;

  assign ar_sel_chk = SPLIT_BUILD &
      (ar_stall_q ? ar_sel_chk_q : chk_ar_valid_q & (!main_ar_cand | ar_prio_chk_q));
  assign chk_ar_shown = ar_sel_chk & chk_ar_valid_q;

  wire main_ar_grant = fab_arready & !ar_sel_chk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_stall_q <= 1'b0;
      ar_sel_chk_q <= 1'b0;
      ar_prio_chk_q <= 1'b0;
    end else begin
      ar_stall_q   <= fab_arvalid & !fab_arready;
      ar_sel_chk_q <= ar_sel_chk;
      if (fab_arvalid & fab_arready) begin
        ar_prio_chk_q <= !ar_sel_chk;
      end
    end
  end

  wire [RDD_CORE_ID_W-1:0] ar_core_id = ar_q[AR_REQ_W-1-:RDD_CORE_ID_W];
  wire [RDD_CORE_ID_W-1:0] chk_ar_core_id = chk_ar_q[AR_REQ_W-1-:RDD_CORE_ID_W];
  wire [RDD_CORE_ID_W-1:0] port_ar_id;

  assign {port_ar_id, fab_araddr, fab_arlen, fab_arsize, fab_arburst, fab_arlock, fab_arcache,
          fab_arprot} = ar_sel_chk ? chk_ar_q : ar_q;
  assign fab_arid = {1'b0, ar_sel_chk, port_ar_id};
  assign fab_arvalid = ar_sel_chk ? chk_ar_valid_q : main_ar_show;

  // AW and W queues
  wire [AW_W-1:0] aw_head;
  wire aw_empty;
  wire aw_full;
  // Queue status is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(AW_DEPTH+1)-1:0] aw_count;
  wire [$clog2(W_DEPTH+1)-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [W_REQ_W-1:0] w_head;
  wire w_empty;
  wire w_full;
  reg [ST_CNT_W-1:0] st_out_q;
  reg prio_core_q;
  reg prio_chk_q;

  wire aw_room = run_q & !aw_full & !w_full & !err_uncorr;
  wire st_room = (st_out_q < ST_OUT_MAX);
  wire store_cand = vsb_rel_valid & st_room;
  wire core_aw_space;
  wire aw_pop;
  wire w_pop;
  wire wr_withdraw;

  // Round robin between released stores and special writes, and between the
  // special writes of the two cores
  wire any_aw_want = core_aw_want | chk_aw_want;
  wire chk_aw_turn = chk_aw_want & (!core_aw_want | prio_chk_q);
  wire core_aw_slot = aw_room & core_aw_space & (prio_core_q | !store_cand);

  assign stg_rel_ready = aw_room & st_room & !(any_aw_want & prio_core_q);
  assign core_aw_ready = core_aw_slot & !chk_aw_turn;
  assign chk_aw_ready  = core_aw_slot & chk_aw_turn;

  wire rel_fire = vsb_rel_valid & stg_rel_ready;
  wire core_aw_fire = core_aw_valid & core_aw_ready;
  wire chk_aw_fire = chk_aw_valid & chk_aw_ready;
  wire aw_push = rel_fire | core_aw_fire | chk_aw_fire;

  wire [AW_W-1:0] store_aw = {
    (SPLIT_BUILD & vsb_rel_core) ? RDD_FAB_ID_STORE_CHK : RDD_FAB_ID_STORE,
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
  wire [AW_W-1:0] aw_word = core_aw_fire ? {2'b00, core_aw_req} :
                            chk_aw_fire ? {2'b01, chk_aw_req} : store_aw;
  wire [W_REQ_W-1:0] w_word = core_aw_fire ? core_w_req :
                              chk_aw_fire ? chk_w_req : {vsb_rel_data, vsb_rel_strb, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_core_q <= 1'b0;
    end else if (core_aw_fire | chk_aw_fire) begin
      prio_core_q <= 1'b0;
    end else if (rel_fire) begin
      prio_core_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_chk_q <= 1'b0;
    end else if (core_aw_fire) begin
      prio_chk_q <= 1'b1;
    end else if (chk_aw_fire) begin
      prio_chk_q <= 1'b0;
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
  reg  wr_fresh_q;
  reg  wr_held_q;

  wire ar_hide = ar_held_q | (!ar_shown_q & vote_hold);
  wire wr_hide = wr_held_q | (wr_fresh_q & vote_hold);

  assign main_ar_show = ar_valid_q & !ar_hide;
  assign fab_awvalid = !aw_empty & !wr_hide;
  assign fab_wvalid = !w_empty & !wr_hide;
  assign ar_done = main_ar_show & main_ar_grant;
  assign ar_withdraw = dropping & ar_valid_q & (ar_hide | ar_sel_chk);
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
      end else if (main_ar_show & !ar_sel_chk) begin
        ar_shown_q <= 1'b1;
      end
      ar_held_q  <= ar_valid_q & ar_hide & !ar_withdraw;
      wr_fresh_q <= core_aw_fire;
      wr_held_q  <= wr_hide & !wr_withdraw;
    end
  end

  // A withdrawn write is always the head of both queues
  wire [RDD_CORE_ID_W-1:0] head_aw_id = aw_head[AW_REQ_W-1-:RDD_CORE_ID_W];
  wire [KEY_W-1:0] head_aw_key = {aw_head[AW_REQ_W], head_aw_id};
  wire head_atomic = aw_head[RDD_AXI_USER_W-1:0] != RDD_AMO_NONE;
  wire atomic_withdraw = wr_withdraw & head_atomic;

  assign core_withdraw = ar_withdraw | wr_withdraw;

  // Response handshakes
  // Responses go to the core named by ID bit 4, which only the checker's own
  // requests in split mode set
  reg rready_q;
  reg bready_q;

  wire r_fire = fab_rvalid & rready_q;
  wire b_fire = fab_bvalid & bready_q;
  wire r_core = r_fire & !fab_rid[RDD_FAB_ID_W-1];
  wire b_core = b_fire & !fab_bid[RDD_FAB_ID_W-1];
  wire rid_chk = SPLIT_BUILD & fab_rid[RDD_FAB_ID_CORE_BIT];
  wire bid_chk = SPLIT_BUILD & fab_bid[RDD_FAB_ID_CORE_BIT];
  wire b_store = b_fire & (fab_bid == RDD_FAB_ID_STORE);
  wire b_store_chk = SPLIT_BUILD & b_fire & (fab_bid == RDD_FAB_ID_STORE_CHK);
  wire [RDD_CORE_ID_W-1:0] rid_core = fab_rid[RDD_CORE_ID_W-1:0];
  wire [RDD_CORE_ID_W-1:0] bid_core = fab_bid[RDD_CORE_ID_W-1:0];
  wire [KEY_W-1:0] rid_key = {rid_chk, rid_core};
  wire [KEY_W-1:0] bid_key = {bid_chk, bid_core};

  // Outstanding counts
  wire [RDD_CORE_ID_W-1:0] load_id = core_ar_req[AR_REQ_W-1-:RDD_CORE_ID_W];
  wire [RDD_CORE_ID_W-1:0] core_aw_id = core_aw_req[AW_REQ_W-1-:RDD_CORE_ID_W];
  wire [RDD_CORE_ID_W-1:0] chk_load_id = chk_ar_req[AR_REQ_W-1-:RDD_CORE_ID_W];
  wire [RDD_CORE_ID_W-1:0] chk_aw_id = chk_aw_req[AW_REQ_W-1-:RDD_CORE_ID_W];
  wire core_atomic = core_aw_req[RDD_AXI_USER_W-1:0] != RDD_AMO_NONE;
  wire chk_atomic = chk_aw_req[RDD_AXI_USER_W-1:0] != RDD_AMO_NONE;
  // Read by the bound checker and the proof harness
  /* verilator lint_off UNUSEDSIGNAL */
  wire atomic_fire = core_aw_fire & core_atomic;
  /* verilator lint_on UNUSEDSIGNAL */
  wire r_dropped;
  wire b_dropped;
  wire [1:0] idle_flags;
  wire [1:0] room_flags;

  rdd_stg_count u_count (
      .clk(clk),
      .rst_n(rst_n),
      .dropping(dropping),
      .ar_load({chk_ar_load, ar_load}),
      .ar_id({chk_load_id, load_id}),
      .aw_fire({chk_aw_fire, core_aw_fire}),
      .aw_atomic({chk_atomic, core_atomic}),
      .aw_id({chk_aw_id, core_aw_id}),
      .ar_void({chk_ar_withdraw, ar_withdraw}),
      .ar_void_id({chk_ar_core_id, ar_core_id}),
      .head_rd_void(atomic_withdraw),
      .head_wr_void(wr_withdraw),
      .head_key(head_aw_key),
      .r_fire(r_core),
      .r_last(fab_rlast),
      .r_key(rid_key),
      .b_fire(b_core),
      .b_key(bid_key),
      .r_dropped(r_dropped),
      .b_dropped(b_dropped),
      .core_idle(idle_flags),
      .rd_room(room_flags)
  );

  assign core_idle = idle_flags[0];
  assign chk_idle = idle_flags[1];
  assign stg_core_idle = core_idle & chk_idle;
  assign rd_room = room_flags[0];
  assign chk_rd_room = room_flags[1];

  // Released stores waiting for their write responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_out_q <= {ST_CNT_W{1'b0}};
    end else begin
      st_out_q <= st_out_q + {{(ST_CNT_W - 1) {1'b0}}, rel_fire} -
                  {{(ST_CNT_W - 1) {1'b0}}, b_store | b_store_chk};
    end
  end

  // Response routing
  wire r_live = r_core & !dropping & !r_dropped;
  wire b_live = b_core & !dropping & !b_dropped;
  wire r_deliver = r_live & !rid_chk;
  wire b_deliver = b_live & !bid_chk;
  wire chk_r_push = r_live & rid_chk;
  wire chk_b_push = b_live & bid_chk;
  wire r_push = r_deliver | ans_r_push;
  wire b_push = b_deliver | ans_b_push;
  wire [R_W-1:0] fab_r_word = {rid_core, fab_rdata, fab_rresp, fab_rlast};
  wire [B_W-1:0] fab_b_word = {bid_core, fab_bresp};
  wire [R_W-1:0] r_word = ans_r_push ? ans_r_data : fab_r_word;
  wire [B_W-1:0] b_word = ans_b_push ? ans_b_data : fab_b_word;
  wire r_full;
  wire b_full;
  wire [$clog2(R_DEPTH+1)-1:0] r_count;
  wire [$clog2(B_DEPTH+1)-1:0] b_count;
  // The checker's full flags are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire chk_r_full;
  wire chk_b_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [$clog2(R_DEPTH+1)-1:0] chk_r_count;
  wire [$clog2(B_DEPTH+1)-1:0] chk_b_count;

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

  rdd_fifo #(
      .WIDTH(R_W),
      .DEPTH(R_DEPTH)
  ) u_chk_r_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(resp_flush),
      .push(chk_r_push),
      .push_data(fab_r_word),
      .pop(chk_r_pop),
      .pop_data(chk_r_head),
      .empty(chk_r_empty),
      .full(chk_r_full),
      .count(chk_r_count)
  );

  rdd_fifo #(
      .WIDTH(B_W),
      .DEPTH(B_DEPTH)
  ) u_chk_b_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(resp_flush),
      .push(chk_b_push),
      .push_data(fab_b_word),
      .pop(chk_b_pop),
      .pop_data(chk_b_head),
      .empty(chk_b_empty),
      .full(chk_b_full),
      .count(chk_b_count)
  );

  // Fabric readies come from queue space only. A pop in the same cycle is
  // not counted, which keeps the core's ready out of this path. The ready
  // is shared, so it needs room in both cores' queues.
  wire [$clog2(R_DEPTH+1):0] r_fill = {1'b0, r_count} + {{$clog2(R_DEPTH + 1) {1'b0}}, r_push};
  wire [$clog2(B_DEPTH+1):0] b_fill = {1'b0, b_count} + {{$clog2(B_DEPTH + 1) {1'b0}}, b_push};
  wire [$clog2(
R_DEPTH+1
):0] chk_r_fill = {1'b0, chk_r_count} + {{$clog2(
      R_DEPTH + 1
  ) {1'b0}}, chk_r_push};
  wire [$clog2(
B_DEPTH+1
):0] chk_b_fill = {1'b0, chk_b_count} + {{$clog2(
      B_DEPTH + 1
  ) {1'b0}}, chk_b_push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
      bready_q <= 1'b0;
    end else begin
      rready_q <= dropping | ((r_fill < R_DEPTH) & (chk_r_fill < R_DEPTH));
      bready_q <= dropping | ((b_fill < B_DEPTH) & (chk_b_fill < B_DEPTH));
    end
  end

  assign fab_rready = rready_q;
  assign fab_bready = bready_q;
  assign r_space = !r_full;
  assign b_space = !b_full;

  // Store write responses in release order, one stream per core
  reg rel_bvalid_q;
  reg rel_berr_q;
  reg rel_bvalid_chk_q;
  reg rel_berr_chk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_bvalid_q <= 1'b0;
      rel_berr_q <= 1'b0;
      rel_bvalid_chk_q <= 1'b0;
      rel_berr_chk_q <= 1'b0;
    end else begin
      rel_bvalid_q <= b_store;
      rel_berr_q <= b_store & (fab_bresp != RESP_OKAY);
      rel_bvalid_chk_q <= b_store_chk;
      rel_berr_chk_q <= b_store_chk & (fab_bresp != RESP_OKAY);
    end
  end

  assign stg_rel_bvalid = rel_bvalid_q;
  assign stg_rel_berr = rel_berr_q;
  assign stg_rel_bvalid_chk = rel_bvalid_chk_q;
  assign stg_rel_berr_chk = rel_berr_chk_q;

  // Response snoop for the main core's special engine
  assign r_core_fire = r_core & !rid_chk;
  assign r_core_id = rid_core;
  assign r_core_data = fab_rdata;
  assign r_core_resp = fab_rresp;
  assign r_core_last = fab_rlast;
  assign b_core_fire = b_core & !bid_chk;
  assign b_core_id = bid_core;
  assign b_core_resp = fab_bresp;

  // Invalidations
  rdd_stg_inv u_inv (
      .clk(clk),
      .rst_n(rst_n),
      .run(run_q),
      .split(split),
      .inv_drop(inv_drop),
      .fab_inv_valid(fab_inv_valid),
      .fab_inv_ready(fab_inv_ready),
      .fab_inv_addr(fab_inv_addr),
      .fab_inv_core(fab_inv_core),
      .inv_pop(inv_pop),
      .inv_head(inv_head),
      .inv_empty(inv_empty),
      .chk_inv_pop(chk_inv_pop),
      .chk_inv_head(chk_inv_head),
      .chk_inv_empty(chk_inv_empty)
  );

  // Port status
  reg fabric_idle_q;


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_idle_q <= 1'b1;
    end else begin
      fabric_idle_q <= core_idle & chk_idle & (st_out_q == {ST_CNT_W{1'b0}}) & aw_empty & w_empty;
    end
  end

  // The flag above lags a new request by a cycle, so the registered fabric
  // valids close that gap without putting the counters on the output path.
  assign stg_fabric_idle = fabric_idle_q & !ar_valid_q & !chk_ar_valid_q & aw_empty & w_empty;

endmodule
