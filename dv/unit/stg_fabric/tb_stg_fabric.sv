// Unit test of rdd_stg_fabric against a transaction model of the fabric port
`timescale 1ns / 1ps
module tb_stg_fabric;

  `include "rdd_defs.vh"

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam W_REQ_W = RDD_CMP_W_W - 1;
  localparam R_W = RDD_CORE_ID_W + RDD_AXI_DATA_W + 3;
  localparam B_W = RDD_CORE_ID_W + 2;
  localparam IDS = 1 << RDD_CORE_ID_W;
  localparam STORE_QUEUE = IDS;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] EXOKAY = 2'b01;
  localparam [1:0] SLVERR = 2'b10;

  typedef struct packed {
    logic [3:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    logic lock;
    logic [3:0] cache;
  } ar_t;

  typedef struct {
    logic [5:0] id;
    logic [39:0] addr;
    logic [3:0] cache;
    logic lock;
    logic [3:0] user;
    logic [127:0] data;
    logic [15:0] strb;
  } aw_t;

  // One outstanding core transaction as the block sees it
  typedef struct {
    bit abandoned;
    bit atomic;
  } out_t;

  // One response the fabric model owes
  typedef struct {
    logic [39:0] addr;
    int beats;
    int beat;
    int ready_at;
    bit then_b;
    logic [1:0] bresp;
  } rsp_t;

  typedef struct {
    logic [3:0] id;
    logic [127:0] data;
    logic [1:0] resp;
    logic last;
  } beat_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
  } b_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  int cycle = 0;
  int errors = 0;

  // Test controls, changed at the falling edge
  bit stim_on = 0;
  bit halt = 0;
  bit uncorr = 0;
  bit specials_on = 1;
  bit reads_on = 1;
  bit releases_on = 1;
  bit b_pop_on = 1;
  bit slow = 0;
  int ready_pct = 70;
  int latency_max = 12;
  int force_special_id = -1;
  int force_atomic = -1;
  int force_read_id = -1;
  int rel_pct = 25;
  int aw_block_pct = 0;
  bit store_slow = 0;
  bit first_offer = 0;
  bit first_pending = 0;
  ar_t first_req;

  // Core side stimulus registers
  bit ar_offer = 0;
  ar_t ar_cur;
  bit aw_offer = 0;
  bit aw_block = 0;
  aw_t aw_cur;
  logic rel_valid = 1'b0;
  logic [RDD_GRAN_W-1:0] rel_gran = '0;
  logic [127:0] rel_data = '0;
  logic [15:0] rel_strb = '0;
  logic rel_device = 1'b0;
  logic r_pop = 1'b0;
  logic b_pop = 1'b0;
  logic inv_pop = 1'b0;

  // Fabric side stimulus registers
  logic fab_awready = 1'b0;
  logic fab_wready = 1'b0;
  logic fab_arready = 1'b0;
  logic fab_rvalid = 1'b0;
  logic [5:0] fab_rid = '0;
  logic [127:0] fab_rdata = '0;
  logic [1:0] fab_rresp = '0;
  logic fab_rlast = 1'b0;
  logic fab_bvalid = 1'b0;
  logic [5:0] fab_bid = '0;
  logic [1:0] fab_bresp = '0;
  logic fab_inv_valid = 1'b0;
  logic [RDD_LINE_W-1:0] fab_inv_addr = '0;
  logic [1:0] fab_inv_core = 2'b00;

  // Requests are gated by the halt, the uncorrectable state and the read room, as the issue stage
  // does. A special write keeps core_aw_want while its valid is held back, as in the issue stage's
  // send state when a mismatch blocks it.
  wire rd_room;
  wire dropping = halt | uncorr;
  wire core_ar_valid = (ar_offer | first_offer) & !dropping & rd_room;
  ar_t core_ar_src;
  assign core_ar_src = first_offer && !ar_offer ? first_req : ar_cur;
  wire [AR_REQ_W-1:0] core_ar_req = {
    core_ar_src.id,
    core_ar_src.addr,
    core_ar_src.len,
    3'd4,
    2'b01,
    core_ar_src.lock,
    core_ar_src.cache,
    3'b000
  };
  wire core_aw_valid = aw_offer & !dropping & !aw_block;
  wire core_aw_want = aw_offer;
  wire [AW_REQ_W-1:0] core_aw_req = {
    aw_cur.id[3:0], aw_cur.addr, 8'd0, 3'd3, 2'b01, aw_cur.lock, aw_cur.cache, 3'b000, aw_cur.user
  };
  wire [W_REQ_W-1:0] core_w_req = {aw_cur.data, aw_cur.strb, 1'b1};
  wire vsb_rel_valid = rel_valid & !uncorr;

  wire core_ar_ready;
  wire core_aw_ready;
  wire stg_rel_ready;
  wire stg_rel_bvalid;
  wire stg_rel_berr;
  wire [R_W-1:0] r_head;
  wire r_empty;
  wire [B_W-1:0] b_head;
  wire b_empty;
  wire [RDD_LINE_W-1:0] inv_head;
  wire inv_empty;
  wire core_idle;
  wire r_space;
  wire b_space;
  wire r_core_fire;
  wire [3:0] r_core_id;
  wire [127:0] r_core_data;
  wire [1:0] r_core_resp;
  wire r_core_last;
  wire b_core_fire;
  wire [3:0] b_core_id;
  wire [1:0] b_core_resp;
  wire stg_fabric_idle;
  wire fab_awvalid;
  wire [5:0] fab_awid;
  wire [39:0] fab_awaddr;
  wire [7:0] fab_awlen;
  wire [2:0] fab_awsize;
  wire [1:0] fab_awburst;
  wire fab_awlock;
  wire [3:0] fab_awcache;
  wire [2:0] fab_awprot;
  wire [3:0] fab_awuser;
  wire fab_wvalid;
  wire [127:0] fab_wdata;
  wire [15:0] fab_wstrb;
  wire fab_wlast;
  wire fab_bready;
  wire fab_arvalid;
  wire [5:0] fab_arid;
  wire [39:0] fab_araddr;
  wire [7:0] fab_arlen;
  wire [2:0] fab_arsize;
  wire [1:0] fab_arburst;
  wire fab_arlock;
  wire [3:0] fab_arcache;
  wire [2:0] fab_arprot;
  wire fab_rready;
  wire fab_inv_ready;
  // Checker side of split mode, idle in lockstep
  wire chk_ar_ready;
  wire chk_aw_ready;
  wire stg_rel_bvalid_chk;
  wire stg_rel_berr_chk;
  wire [R_W-1:0] chk_r_head;
  wire chk_r_empty;
  wire [B_W-1:0] chk_b_head;
  wire chk_b_empty;
  wire [RDD_LINE_W-1:0] chk_inv_head;
  wire chk_inv_empty;
  wire chk_idle;
  wire stg_core_idle;
  wire chk_rd_room;

  rdd_stg_fabric u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .core_ar_valid(core_ar_valid),
      .core_ar_req(core_ar_req),
      .core_ar_ready(core_ar_ready),
      .core_aw_valid(core_aw_valid),
      .core_aw_req(core_aw_req),
      .core_w_req(core_w_req),
      .core_aw_want(core_aw_want),
      .core_aw_ready(core_aw_ready),
      .chk_ar_valid(1'b0),
      .chk_ar_req({AR_REQ_W{1'b0}}),
      .chk_ar_ready(chk_ar_ready),
      .chk_aw_valid(1'b0),
      .chk_aw_req({AW_REQ_W{1'b0}}),
      .chk_w_req({W_REQ_W{1'b0}}),
      .chk_aw_want(1'b0),
      .chk_aw_ready(chk_aw_ready),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(rel_gran),
      .vsb_rel_data(rel_data),
      .vsb_rel_strb(rel_strb),
      .vsb_rel_device(rel_device),
      .vsb_rel_core(1'b0),
      .stg_rel_ready(stg_rel_ready),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(stg_rel_berr),
      .stg_rel_bvalid_chk(stg_rel_bvalid_chk),
      .stg_rel_berr_chk(stg_rel_berr_chk),
      .split(1'b0),
      .inv_drop(1'b0),
      .err_uncorr(uncorr),
      .dropping(dropping),
      .resp_flush(halt),
      .ans_r_push(1'b0),
      .ans_r_data({R_W{1'b0}}),
      .ans_b_push(1'b0),
      .ans_b_data({B_W{1'b0}}),
      .r_pop(r_pop),
      .r_head(r_head),
      .r_empty(r_empty),
      .b_pop(b_pop),
      .b_head(b_head),
      .b_empty(b_empty),
      .inv_pop(inv_pop),
      .inv_head(inv_head),
      .inv_empty(inv_empty),
      .chk_r_pop(1'b1),
      .chk_r_head(chk_r_head),
      .chk_r_empty(chk_r_empty),
      .chk_b_pop(1'b1),
      .chk_b_head(chk_b_head),
      .chk_b_empty(chk_b_empty),
      .chk_inv_pop(1'b1),
      .chk_inv_head(chk_inv_head),
      .chk_inv_empty(chk_inv_empty),
      .core_idle(core_idle),
      .chk_idle(chk_idle),
      .stg_core_idle(stg_core_idle),
      .rd_room(rd_room),
      .chk_rd_room(chk_rd_room),
      .r_space(r_space),
      .b_space(b_space),
      .r_core_fire(r_core_fire),
      .r_core_id(r_core_id),
      .r_core_data(r_core_data),
      .r_core_resp(r_core_resp),
      .r_core_last(r_core_last),
      .b_core_fire(b_core_fire),
      .b_core_id(b_core_id),
      .b_core_resp(b_core_resp),
      .stg_fabric_idle(stg_fabric_idle),
      .fab_awvalid(fab_awvalid),
      .fab_awready(fab_awready),
      .fab_awid(fab_awid),
      .fab_awaddr(fab_awaddr),
      .fab_awlen(fab_awlen),
      .fab_awsize(fab_awsize),
      .fab_awburst(fab_awburst),
      .fab_awlock(fab_awlock),
      .fab_awcache(fab_awcache),
      .fab_awprot(fab_awprot),
      .fab_awuser(fab_awuser),
      .fab_wvalid(fab_wvalid),
      .fab_wready(fab_wready),
      .fab_wdata(fab_wdata),
      .fab_wstrb(fab_wstrb),
      .fab_wlast(fab_wlast),
      .fab_bvalid(fab_bvalid),
      .fab_bready(fab_bready),
      .fab_bid(fab_bid),
      .fab_bresp(fab_bresp),
      .fab_arvalid(fab_arvalid),
      .fab_arready(fab_arready),
      .fab_arid(fab_arid),
      .fab_araddr(fab_araddr),
      .fab_arlen(fab_arlen),
      .fab_arsize(fab_arsize),
      .fab_arburst(fab_arburst),
      .fab_arlock(fab_arlock),
      .fab_arcache(fab_arcache),
      .fab_arprot(fab_arprot),
      .fab_rvalid(fab_rvalid),
      .fab_rready(fab_rready),
      .fab_rid(fab_rid),
      .fab_rdata(fab_rdata),
      .fab_rresp(fab_rresp),
      .fab_rlast(fab_rlast),
      .fab_inv_valid(fab_inv_valid),
      .fab_inv_ready(fab_inv_ready),
      .fab_inv_addr(fab_inv_addr),
      .fab_inv_core(fab_inv_core)
  );

  // Model state
  ar_t fab_ar_expect[$];
  aw_t fab_aw_expect[$];
  aw_t fab_w_expect[$];
  out_t reads[IDS][$];
  out_t writes[IDS][$];
  aw_t aw_got[$];
  int w_got;
  rsp_t rsp_r[IDS][$];
  rsp_t rsp_b[IDS+1][$];
  beat_t r_expect[$];
  b_t b_expect[$];
  logic [RDD_LINE_W-1:0] inv_expect[$];
  int reads_out;
  int writes_out;
  int stores_out;
  int aw_queued;
  int w_queued;
  bit idle_d1;
  bit idle_d2;
  bit rel_b_due;
  bit rel_b_err;
  int core_aw_wait;
  int rel_wait;
  int serial = 0;

  // Scenario counts
  int n_read_done[IDS];
  int n_read_dropped[IDS];
  int n_late_read_drop[IDS];
  int n_write_dropped[IDS];
  int n_late_write_drop[IDS];
  int n_atomic[IDS];
  int n_special[IDS];
  int n_reads = 0;
  int n_stores = 0;
  int n_store_err = 0;
  int n_invs = 0;
  int n_b_full = 0;
  int n_halts = 0;
  int n_resets = 0;
  int n_uncorr_drops = 0;
  int n_first_cycle = 0;
  int n_full_id_halt = 0;
  int n_store_limit = 0;
  int n_want_blocked = 0;
  int max_reads_one_id = 0;
  int max_stores_out = 0;

  task automatic fail(input string reason);
    errors++;
    $error("cycle %0d: %s", cycle, reason);
  endtask

  function automatic int latency();
    return slow ? 40 + $urandom % 20 : 1 + $urandom % latency_max;
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void model_clear();
    fab_ar_expect.delete();
    fab_aw_expect.delete();
    fab_w_expect.delete();
    aw_got.delete();
    for (int i = 0; i < IDS; i++) begin
      reads[i].delete();
      writes[i].delete();
      rsp_r[i].delete();
    end
    for (int i = 0; i <= IDS; i++) rsp_b[i].delete();
    r_expect.delete();
    b_expect.delete();
    inv_expect.delete();
    w_got = 0;
    reads_out = 0;
    writes_out = 0;
    stores_out = 0;
    aw_queued = 0;
    w_queued = 0;
    idle_d1 = 1;
    idle_d2 = 1;
    rel_b_due = 0;
    rel_b_err = 0;
    core_aw_wait = 0;
    rel_wait = 0;
  endfunction

  function automatic ar_t random_read();
    ar_t a;
    a.id = 4'($urandom);
    if (force_read_id >= 0) a.id = 4'(force_read_id);
    a.len   = chance(40) ? 8'd3 : 8'd0;
    a.addr  = {8'h00, 26'($urandom), 6'h00};
    a.lock  = (a.len == 0) && chance(10);
    a.cache = chance(15) ? 4'b0000 : 4'b0011;
    return a;
  endfunction

  function automatic aw_t random_special();
    aw_t a;
    a.id = {2'b00, 4'($urandom)};
    if (force_special_id >= 0) a.id = 6'(force_special_id);
    a.addr  = {8'h00, 28'($urandom), 4'h0};
    a.cache = 4'b0011;
    if (force_atomic == 1 || (force_atomic < 0 && chance(50))) begin
      a.lock = 1'b0;
      a.user = 4'(1 + $urandom % 9);
    end else begin
      a.lock = 1'b1;
      a.user = RDD_AMO_NONE;
    end
    a.data = {$urandom, $urandom, $urandom, $urandom};
    a.strb = chance(50) ? 16'h00ff : 16'hff00;
    return a;
  endfunction

  function automatic logic [127:0] read_data(input logic [39:0] addr, input int beat);
    return {32'(serial), 32'(beat), 24'h0, addr};
  endfunction

  // Readies must stay low in reset
  always @(posedge clk) begin
    if (!rst_n && (core_ar_ready || core_aw_ready || stg_rel_ready || fab_rready || fab_bready ||
                   fab_inv_ready))
      fail("a ready is high in reset");
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_clear();
      ar_offer <= 0;
      aw_offer <= 0;
      rel_valid <= 1'b0;
      r_pop <= 1'b0;
      b_pop <= 1'b0;
      inv_pop <= 1'b0;
      fab_awready <= 1'b0;
      fab_wready <= 1'b0;
      fab_arready <= 1'b0;
      fab_rvalid <= 1'b0;
      fab_bvalid <= 1'b0;
      fab_inv_valid <= 1'b0;
    end else begin
      automatic bit ar_fire = core_ar_valid && core_ar_ready;
      automatic bit aw_fire = core_aw_valid && core_aw_ready;
      automatic bit rel_fire = vsb_rel_valid && stg_rel_ready;
      automatic bit fab_ar_fire = fab_arvalid && fab_arready;
      automatic bit fab_aw_fire = fab_awvalid && fab_awready;
      automatic bit fab_w_fire = fab_wvalid && fab_wready;
      automatic bit fab_r_fire = fab_rvalid && fab_rready;
      automatic bit fab_b_fire = fab_bvalid && fab_bready;
      automatic bit inv_fire = fab_inv_valid && fab_inv_ready;
      cycle++;

      // Outputs against the model state of the last cycle
      if (r_empty != (r_expect.size() == 0))
        fail($sformatf("r_empty %0b with %0d responses due", r_empty, r_expect.size()));
      if (b_empty != (b_expect.size() == 0))
        fail($sformatf("b_empty %0b with %0d responses due", b_empty, b_expect.size()));
      if (inv_empty != (inv_expect.size() == 0)) fail("inv_empty differs from the model");
      if (core_idle != (reads_out == 0 && writes_out == 0))
        fail($sformatf(
             "core_idle %0b with %0d reads and %0d writes outstanding",
             core_idle,
             reads_out,
             writes_out
             ));
      if (reads_out == 0 && !rd_room) fail("rd_room low with no read outstanding");
      if (stg_fabric_idle != (idle_d2 && fab_ar_expect.size() == 0 && aw_queued == 0 &&
                              w_queued == 0))
        fail($sformatf("stg_fabric_idle %0b", stg_fabric_idle));
      if (stg_rel_bvalid != rel_b_due || (rel_b_due && stg_rel_berr != rel_b_err))
        fail("store write response not reported in the next cycle");
      if (!rel_b_due && stg_rel_berr) fail("stg_rel_berr without a response");
      if (stg_rel_bvalid_chk || stg_rel_berr_chk || !chk_r_empty || !chk_b_empty ||
          !chk_inv_empty || !chk_idle || stg_core_idle != core_idle || !chk_rd_room)
        fail("checker side of split mode active in lockstep");
      if (r_core_fire != (fab_r_fire && !fab_rid[5]) ||
          (r_core_fire && (r_core_id != fab_rid[3:0] || r_core_data != fab_rdata ||
                           r_core_resp != fab_rresp || r_core_last != fab_rlast)))
        fail("R snoop differs from the fabric handshake");
      if (b_core_fire != (fab_b_fire && !fab_bid[5]) ||
          (b_core_fire && (b_core_id != fab_bid[3:0] || b_core_resp != fab_bresp)))
        fail("B snoop differs from the fabric handshake");
      if (uncorr && (core_ar_ready || core_aw_ready || stg_rel_ready))
        fail("a request was taken after the pair became uncorrectable");
      if (aw_fire && rel_fire) fail("a special write and a release in one cycle");
      rel_b_due = 0;

      // Core pops
      if (r_pop && !r_empty && r_expect.size() > 0) begin
        automatic beat_t e = r_expect.pop_front();
        if (r_head != {e.id, e.data, e.resp, e.last})
          fail($sformatf("R to core: id %0d, expected id %0d", r_head[R_W-1-:4], e.id));
      end
      if (b_pop && !b_empty && b_expect.size() > 0) begin
        automatic b_t e = b_expect.pop_front();
        if (b_head != {e.id, e.resp})
          fail($sformatf("B to core: id %0d, expected id %0d", b_head[B_W-1-:4], e.id));
      end
      if (inv_pop && !inv_empty && inv_expect.size() > 0) begin
        if (inv_head != inv_expect.pop_front()) fail("invalidation address differs");
      end

      // Core requests and releases
      if (ar_fire) begin
        automatic ar_t a = core_ar_src;
        if (first_pending) n_first_cycle++;
        first_pending = 0;
        fab_ar_expect.push_back(a);
        reads[a.id].push_back('{0, 0});
        reads_out++;
        n_reads++;
      end
      if (aw_fire) begin
        automatic aw_t a = aw_cur;
        fab_aw_expect.push_back(a);
        fab_w_expect.push_back(a);
        writes[a.id].push_back('{0, a.user != RDD_AMO_NONE});
        writes_out++;
        if (a.user != RDD_AMO_NONE) begin
          reads[a.id].push_back('{0, 1});
          reads_out++;
          n_atomic[a.id]++;
        end
        n_special[a.id]++;
        aw_queued++;
        w_queued++;
      end
      if (rel_fire) begin
        automatic aw_t a;
        a.id = RDD_FAB_ID_STORE;
        a.addr = {rel_gran, 4'h0};
        a.cache = rel_device ? 4'b0000 : 4'b0011;
        a.lock = 1'b0;
        a.user = RDD_AMO_NONE;
        a.data = rel_data;
        a.strb = rel_strb;
        fab_aw_expect.push_back(a);
        fab_w_expect.push_back(a);
        stores_out++;
        aw_queued++;
        w_queued++;
        n_stores++;
      end

      // Everything outstanding at a halt or after an uncorrectable error is abandoned
      if (dropping) begin
        for (int i = 0; i < IDS; i++) begin
          for (int j = 0; j < reads[i].size(); j++) reads[i][j].abandoned = 1;
          for (int j = 0; j < writes[i].size(); j++) writes[i][j].abandoned = 1;
        end
      end

      // Fabric request channels
      if (fab_ar_fire) begin
        if (fab_ar_expect.size() == 0) begin
          fail("AR on the fabric without a core request");
        end else begin
          automatic ar_t a = fab_ar_expect.pop_front();
          if (fab_arid != {2'b00, a.id} || fab_araddr != a.addr || fab_arlen != a.len ||
              fab_arsize != 3'd4 || fab_arburst != 2'b01 || fab_arlock != a.lock ||
              fab_arcache != a.cache)
            fail($sformatf("AR on the fabric differs: id %0d addr %h", fab_arid, fab_araddr));
          rsp_r[a.id].push_back('{a.addr, a.len + 1, 0, cycle + latency(), 0, OKAY});
        end
      end
      if (fab_aw_fire) begin
        if (fab_aw_expect.size() == 0) begin
          fail("AW on the fabric without a request");
        end else begin
          automatic aw_t a = fab_aw_expect.pop_front();
          if (fab_awid != a.id || fab_awaddr != a.addr || fab_awlen != 8'd0 ||
              fab_awburst != 2'b01 || fab_awlock != a.lock || fab_awcache != a.cache ||
              fab_awuser != a.user || (a.id[5] && fab_awsize != 3'd4))
            fail($sformatf("AW on the fabric differs: id %0d addr %h", fab_awid, fab_awaddr));
          aw_got.push_back(a);
          aw_queued--;
        end
      end
      if (fab_w_fire) begin
        if (fab_w_expect.size() == 0) begin
          fail("W on the fabric without a request");
        end else begin
          automatic aw_t a = fab_w_expect.pop_front();
          if (fab_wdata != a.data || fab_wstrb != a.strb || !fab_wlast)
            fail("W beat on the fabric differs or is out of order");
          w_got++;
          w_queued--;
        end
      end
      while (aw_got.size() > 0 && w_got > 0) begin
        automatic aw_t a = aw_got.pop_front();
        automatic logic [1:0] bresp;
        w_got--;
        if (a.id[5]) begin
          bresp = chance(10) ? SLVERR : OKAY;
          rsp_b[STORE_QUEUE].push_back(
              '{a.addr, 1, 0, cycle + (store_slow ? 60 + $urandom % 20 : latency()), 0, bresp});
        end else begin
          bresp = a.lock ? (chance(70) ? EXOKAY : OKAY) : OKAY;
          if (a.user != RDD_AMO_NONE)
            rsp_r[a.id[3:0]].push_back('{a.addr, 1, 0, cycle + latency(), 1, bresp});
          else rsp_b[a.id[3:0]].push_back('{a.addr, 1, 0, cycle + latency(), 0, bresp});
        end
      end

      // Fabric responses
      if (fab_r_fire) begin
        automatic int id = fab_rid[3:0];
        if (fab_rid[5] || reads[id].size() == 0 || rsp_r[id].size() == 0) begin
          fail($sformatf("model lost track of R for id %0d", fab_rid));
        end else begin
          if (!reads[id][0].abandoned && !dropping) begin
            r_expect.push_back('{id, fab_rdata, fab_rresp, fab_rlast});
          end else begin
            n_read_dropped[id]++;
            if (!dropping) n_late_read_drop[id]++;
            if (uncorr) n_uncorr_drops++;
          end
          rsp_r[id][0].beat++;
          if (fab_rlast) begin
            automatic rsp_t done = rsp_r[id].pop_front();
            void'(reads[id].pop_front());
            reads_out--;
            n_read_done[id]++;
            if (done.then_b) begin
              done.ready_at = cycle + latency();
              rsp_b[id].push_back(done);
            end
          end
        end
      end
      if (fab_b_fire) begin
        if (fab_bid == RDD_FAB_ID_STORE) begin
          if (rsp_b[STORE_QUEUE].size() == 0) begin
            fail("model lost track of a store B");
          end else begin
            void'(rsp_b[STORE_QUEUE].pop_front());
            stores_out--;
            rel_b_due = 1;
            rel_b_err = fab_bresp != OKAY;
            if (rel_b_err) n_store_err++;
          end
        end else begin
          automatic int id = fab_bid[3:0];
          if (fab_bid[5] || writes[id].size() == 0 || rsp_b[id].size() == 0) begin
            fail($sformatf("model lost track of B for id %0d", fab_bid));
          end else begin
            automatic out_t w = writes[id].pop_front();
            void'(rsp_b[id].pop_front());
            writes_out--;
            if (!w.abandoned && !dropping) begin
              b_expect.push_back('{id, fab_bresp});
            end else begin
              n_write_dropped[id]++;
              if (!dropping) n_late_write_drop[id]++;
              if (uncorr) n_uncorr_drops++;
            end
          end
        end
      end
      if (inv_fire) begin
        inv_expect.push_back(fab_inv_addr);
        n_invs++;
      end
      if (halt) begin
        r_expect.delete();
        b_expect.delete();
      end
      if (b_expect.size() >= 2 && !b_pop_on) n_b_full++;
      // The idle flag is registered from the counts of the cycle before and
      // cleared at once by a request valid on the fabric port
      idle_d2 = idle_d1;
      idle_d1 = reads_out == 0 && writes_out == 0 && stores_out == 0 && aw_queued == 0 &&
          w_queued == 0;

      // Limits reached
      for (int i = 0; i < IDS; i++) begin
        if (reads[i].size() > max_reads_one_id) max_reads_one_id = reads[i].size();
      end
      if (stores_out > max_stores_out) max_stores_out = stores_out;
      if (vsb_rel_valid && !stg_rel_ready && !aw_offer && aw_queued == 0 && w_queued == 0 &&
          !uncorr)
        n_store_limit++;
      if (core_aw_want && !core_aw_valid && vsb_rel_valid && !dropping) n_want_blocked++;

      // Fairness between special writes and releases
      core_aw_wait = (core_aw_valid && !aw_fire) ? core_aw_wait + 1 : 0;
      rel_wait = (vsb_rel_valid && !rel_fire && aw_offer) ? rel_wait + 1 : 0;
      if (core_aw_wait > 200 || rel_wait > 200) fail("arbitration starves one source");

      // Next core requests. A halt abandons the request not yet taken, and a special write
      // goes out alone.
      begin
        automatic bit ar_new = 0;
        automatic bit roll_read = chance(30);
        automatic bit roll_special = chance(20);
        if (ar_fire || dropping) ar_offer <= 0;
        if (first_offer && !ar_fire && !dropping) begin
          ar_offer <= 1;
          ar_cur   <= first_req;
          ar_new = 1;
        end else if ((!ar_offer || ar_fire) && stim_on && reads_on && !dropping && rd_room &&
                     !aw_offer && writes_out == 0 && roll_read) begin
          ar_offer <= 1;
          ar_cur   <= random_read();
          ar_new = 1;
        end
        if (aw_fire || dropping) aw_offer <= 0;
        aw_block <= chance(aw_block_pct);
        if (!aw_offer && stim_on && specials_on && !dropping && !ar_offer && !ar_new &&
            !first_offer && reads_out == 0 && writes_out == 0 && roll_special) begin
          aw_offer <= 1;
          aw_cur   <= random_special();
        end
      end

      // Releases, which a halt does not stop
      if (rel_fire || !rel_valid) begin
        rel_valid  <= stim_on && releases_on && chance(rel_pct);
        rel_gran   <= RDD_GRAN_W'({$urandom, $urandom});
        rel_data   <= {$urandom, $urandom, $urandom, $urandom};
        rel_strb   <= 16'($urandom);
        rel_device <= chance(20);
      end

      // Core readies; a halted core takes no response
      r_pop <= !halt && chance(60);
      b_pop <= !halt && b_pop_on && chance(60);
      inv_pop <= chance(60);

      // Fabric readies and invalidations
      fab_arready <= chance(ready_pct);
      fab_awready <= chance(ready_pct);
      fab_wready <= chance(ready_pct);
      if (inv_fire || !fab_inv_valid) begin
        fab_inv_valid <= stim_on && chance(10);
        fab_inv_addr  <= RDD_LINE_W'({$urandom, $urandom});
        // Lockstep ignores the core mask
        fab_inv_core  <= 2'($urandom);
      end

      // R beats, any ready ID, in order within an ID
      if (fab_r_fire || !fab_rvalid) begin
        automatic int pick = -1;
        automatic int start = $urandom % IDS;
        for (int k = 0; k < IDS && pick < 0; k++) begin
          automatic int id = (start + k) % IDS;
          if (rsp_r[id].size() > 0 && rsp_r[id][0].ready_at <= cycle) pick = id;
        end
        fab_rvalid <= pick >= 0;
        if (pick >= 0) begin
          automatic rsp_t r = rsp_r[pick][0];
          serial++;
          fab_rid   <= {2'b00, 4'(pick)};
          fab_rdata <= read_data(r.addr, r.beat);
          fab_rresp <= chance(5) ? SLVERR : OKAY;
          fab_rlast <= r.beat == r.beats - 1;
        end
      end

      // B responses, stores in order
      if (fab_b_fire || !fab_bvalid) begin
        automatic int pick = -1;
        automatic int start = $urandom % (IDS + 1);
        for (int k = 0; k <= IDS && pick < 0; k++) begin
          automatic int id = (start + k) % (IDS + 1);
          if (rsp_b[id].size() > 0 && rsp_b[id][0].ready_at <= cycle) pick = id;
        end
        fab_bvalid <= pick >= 0;
        if (pick >= 0) begin
          fab_bid   <= pick == STORE_QUEUE ? RDD_FAB_ID_STORE : {2'b00, 4'(pick)};
          fab_bresp <= rsp_b[pick][0].bresp;
        end
      end
    end
  end

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Waits for the port to go quiet, with the stimulus stopped
  task automatic drain(input string what, input int limit);
    int waited = 0;
    stim_on = 0;
    while ((reads_out != 0 || writes_out != 0 || stores_out != 0 || aw_queued != 0 ||
            w_queued != 0 || ar_offer || aw_offer || rel_valid || r_expect.size() != 0 ||
            b_expect.size() != 0 || !stg_fabric_idle) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%s: the port did not drain", what));
  endtask

  task automatic halt_window(input int length);
    halt = 1;
    n_halts++;
    cycles(length);
    halt = 0;
  endtask

  task automatic reset_window(input int length, input bit access_after);
    rst_n = 0;
    n_resets++;
    halt   = 0;
    uncorr = 0;
    cycles(length);
    if (access_after) begin
      first_req = random_read();
      first_offer = 1;
      first_pending = 1;
    end
    rst_n = 1;
    if (access_after) begin
      @(negedge clk);
      first_offer = 0;
    end
  endtask

  int late_read_ids;
  int late_write_ids;
  int read_ids;
  int atomic_ids;

  initial begin
    #1 rst_n = 0;
    cycles(4);
    rst_n = 1;
    cycles(2);

    // Mixed traffic
    $display("[%0d] reads, special writes, releases and invalidations", cycle);
    stim_on = 1;
    cycles(3000);
    drain("mixed traffic", 2000);

    // Halts with responses in flight, on every ID
    $display("[%0d] halts with responses in flight", cycle);
    for (int round = 0; round < 2 * IDS; round++) begin
      slow = 1;
      stim_on = 1;
      reads_on = 1;
      specials_on = 0;
      cycles(60);
      halt_window(3 + $urandom % 8);
      cycles(20);
      reads_on = 0;
      specials_on = 1;
      force_special_id = round % IDS;
      force_atomic = round < IDS;
      for (int waited = 0; writes_out == 0 && waited < 2000; waited++) @(negedge clk);
      if (writes_out == 0) fail("no special write was taken");
      specials_on = 0;
      cycles(2);
      halt_window(3 + $urandom % 8);
      slow = 0;
      drain("halt on a special", 2000);
    end
    force_special_id = -1;
    force_atomic = -1;
    reads_on = 1;
    specials_on = 1;

    $display("[%0d] random halts", cycle);
    stim_on = 1;
    for (int i = 0; i < 40; i++) begin
      cycles(20 + $urandom % 80);
      halt_window(2 + $urandom % 20);
    end
    drain("random halts", 3000);

    // The core leaves write responses in its queue
    $display("[%0d] full write response queue", cycle);
    b_pop_on = 0;
    reads_on = 0;
    stim_on  = 1;
    for (int waited = 0; b_expect.size() < 2 && waited < 2000; waited++) @(negedge clk);
    if (b_expect.size() < 2) fail("write responses did not queue up");
    cycles(50);
    b_pop_on = 1;
    reads_on = 1;
    drain("full write response queue", 2000);

    // Fabric backpressure
    $display("[%0d] slow fabric", cycle);
    ready_pct = 15;
    latency_max = 30;
    stim_on = 1;
    cycles(2000);
    drain("slow fabric", 4000);
    ready_pct   = 70;
    latency_max = 12;

    // Every read a single ID can have outstanding, abandoned by one halt, then new reads on
    // that ID, which must not be taken for the abandoned ones
    $display("[%0d] full read count on one ID through a halt", cycle);
    for (int round = 0; round < 2; round++) begin
      force_read_id = round == 0 ? 0 : IDS - 1;
      slow = 1;
      specials_on = 0;
      releases_on = 0;
      stim_on = 1;
      for (int waited = 0; rd_room && waited < 2000; waited++) @(negedge clk);
      if (rd_room) fail("rd_room never fell with reads on one ID");
      stim_on = 0;
      cycles(3);
      if (reads[force_read_id].size() == reads_out && reads_out == max_reads_one_id)
        n_full_id_halt++;
      halt_window(4);
      slow = 0;
      stim_on = 1;
      cycles(300);
      drain("reads on one ID", 3000);
    end
    force_read_id = -1;
    specials_on   = 1;
    releases_on   = 1;

    // Releases until the store write responses outstanding stop them
    $display("[%0d] store write responses held back", cycle);
    reads_on = 0;
    specials_on = 0;
    rel_pct = 100;
    store_slow = 1;
    stim_on = 1;
    cycles(400);
    drain("slow store responses", 3000);
    store_slow = 0;
    rel_pct = 25;
    reads_on = 1;
    specials_on = 1;

    // Special writes held back while they keep their want, with releases waiting behind them
    $display("[%0d] special writes held back", cycle);
    aw_block_pct = 60;
    rel_pct = 80;
    stim_on = 1;
    for (int i = 0; i < 20; i++) begin
      cycles(40 + $urandom % 60);
      halt_window(2 + $urandom % 6);
    end
    drain("held special writes", 3000);
    aw_block_pct = 0;
    rel_pct = 25;

    // Uncorrectable: nothing new starts, owed beats go out, every response is dropped
    $display("[%0d] uncorrectable in mid-traffic", cycle);
    stim_on = 1;
    cycles(300);
    uncorr  = 1;
    stim_on = 0;
    begin
      int waited = 0;
      while (!(stg_fabric_idle && reads_out == 0 && writes_out == 0 && stores_out == 0) &&
             waited < 3000) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 3000) fail("the port did not go idle after the uncorrectable error");
      if (r_expect.size() != 0 || b_expect.size() != 0)
        fail("a response was delivered after the uncorrectable error");
    end
    reset_window(3, 1);

    // Reset in mid-traffic, and a read in the first cycle after it
    $display("[%0d] reset in mid-traffic", cycle);
    for (int i = 0; i < 4; i++) begin
      stim_on = 1;
      cycles(100 + $urandom % 200);
      reset_window(2 + $urandom % 4, 1);
    end
    stim_on = 1;
    cycles(1000);
    drain("after the resets", 3000);

    // Summary
    late_read_ids = 0;
    late_write_ids = 0;
    read_ids = 0;
    atomic_ids = 0;
    for (int id = 0; id < IDS; id++) begin
      late_read_ids += n_late_read_drop[id] > 0;
      late_write_ids += n_late_write_drop[id] > 0;
      read_ids += n_read_done[id] > n_read_dropped[id];
      atomic_ids += n_atomic[id] > 0;
    end
    $display("reads %0d, stores %0d (write errors %0d), invalidations %0d", n_reads, n_stores,
             n_store_err, n_invs);
    $display("IDs with delivered reads %0d, atomics %0d, late read drops %0d, late write drops %0d",
             read_ids, atomic_ids, late_read_ids, late_write_ids);
    $display("halts %0d, resets %0d, drops after uncorrectable %0d, full B queue cycles %0d",
             n_halts, n_resets, n_uncorr_drops, n_b_full);
    $display("reads taken in the first cycles after reset %0d", n_first_cycle);
    $display("most reads on one ID %0d, halts with all of them on one ID %0d", max_reads_one_id,
             n_full_id_halt);
    $display("most stores outstanding %0d, release cycles stopped by them %0d", max_stores_out,
             n_store_limit);
    $display("cycles with a special write wanted but held and a release waiting %0d",
             n_want_blocked);
    if (read_ids != IDS || atomic_ids != IDS || late_read_ids != IDS || late_write_ids != IDS ||
        n_store_err == 0 || n_invs == 0 || n_b_full == 0 || n_uncorr_drops == 0 ||
        n_first_cycle == 0 || n_full_id_halt != 2 || n_store_limit == 0 || n_want_blocked == 0)
      fail("a scenario was not reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
