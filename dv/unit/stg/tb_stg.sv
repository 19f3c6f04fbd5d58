// Unit testbench of rdd_stg with rdd_cmp
module tb_stg;

  `include "rdd_defs.vh"

  // Clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned now = 0;
  int errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // The unit leaves reset one clock after rst_n rises
  logic unit_rst_n = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) unit_rst_n <= 1'b0;
    else unit_rst_n <= 1'b1;
  end

  // DUT ports
  logic [1:0] main_ret_valid, chk_ret_valid;
  logic [127:0] main_ret_pc, chk_ret_pc, main_ret_value, chk_ret_value;
  logic [127:0] main_ret_st_data, chk_ret_st_data;
  logic [3:0] main_ret_dst_class, chk_ret_dst_class;
  logic [9:0] main_ret_dst_index, chk_ret_dst_index;
  logic [1:0] main_ret_store, chk_ret_store;
  logic [79:0] main_ret_st_addr, chk_ret_st_addr;
  logic [15:0] main_ret_st_mask, chk_ret_st_mask;
  logic [13:0] main_ret_flags, chk_ret_flags;
  wire main_ret_ready, chk_ret_ready;

  logic main_arvalid, chk_arvalid, main_arlock, chk_arlock;
  logic [3:0] main_arid, chk_arid, main_arcache, chk_arcache;
  logic [39:0] main_araddr, chk_araddr;
  logic [7:0] main_arlen, chk_arlen;
  logic [2:0] main_arsize, chk_arsize, main_arprot, chk_arprot;
  logic [1:0] main_arburst, chk_arburst;
  wire main_arready, chk_arready;
  logic main_awvalid, chk_awvalid, main_awlock, chk_awlock;
  logic [3:0] main_awid, chk_awid, main_awcache, chk_awcache, main_awuser, chk_awuser;
  logic [39:0] main_awaddr, chk_awaddr;
  logic [7:0] main_awlen, chk_awlen;
  logic [2:0] main_awsize, chk_awsize, main_awprot, chk_awprot;
  logic [1:0] main_awburst, chk_awburst;
  wire main_awready, chk_awready;
  logic main_wvalid, chk_wvalid, main_wlast, chk_wlast;
  logic [127:0] main_wdata, chk_wdata;
  logic [15:0] main_wstrb, chk_wstrb;
  wire main_wready, chk_wready;
  wire main_bvalid, chk_bvalid;
  wire [3:0] main_bid, chk_bid;
  wire [1:0] main_bresp, chk_bresp;
  logic main_bready, chk_bready;
  wire main_rvalid, chk_rvalid, main_rlast, chk_rlast;
  wire [3:0] main_rid, chk_rid;
  wire [127:0] main_rdata, chk_rdata;
  wire [1:0] main_rresp, chk_rresp;
  logic main_rready, chk_rready;
  wire main_inv_valid, chk_inv_valid;
  wire [33:0] main_inv_addr, chk_inv_addr;
  logic main_inv_ready, chk_inv_ready;
  wire [15:0] main_irq, chk_irq;
  wire main_st_drained, chk_st_drained;
  wire main_halt, chk_halt, main_dc_inv, chk_dc_inv;
  logic main_halt_ack, chk_halt_ack, main_restore_ack, chk_restore_ack;
  wire [1:0] main_rst_we, chk_rst_we;
  wire [3:0] main_rst_class, chk_rst_class;
  wire [9:0] main_rst_index, chk_rst_index;
  wire [127:0] main_rst_value, chk_rst_value;
  wire main_resume, chk_resume, main_resume_excl, chk_resume_excl;
  wire [63:0] main_resume_pc, chk_resume_pc;

  wire fab_awvalid, fab_wvalid, fab_arvalid, fab_awlock, fab_arlock, fab_wlast;
  logic fab_awready, fab_wready, fab_arready;
  wire [5:0] fab_awid, fab_arid;
  wire [39:0] fab_awaddr, fab_araddr;
  wire [7:0] fab_awlen, fab_arlen;
  wire [2:0] fab_awsize, fab_arsize, fab_awprot, fab_arprot;
  wire [1:0] fab_awburst, fab_arburst;
  wire [3:0] fab_awcache, fab_arcache, fab_awuser;
  wire [127:0] fab_wdata;
  wire [ 15:0] fab_wstrb;
  logic fab_bvalid, fab_rvalid, fab_rlast;
  wire fab_bready, fab_rready;
  logic [5:0] fab_bid, fab_rid;
  logic [1:0] fab_bresp, fab_rresp;
  logic [127:0] fab_rdata;
  logic fab_inv_valid;
  wire fab_inv_ready;
  logic [33:0] fab_inv_addr;
  logic [1:0] fab_inv_core;
  logic [15:0] irq_lines;

  wire [511:0] stg_main_rec_r1, stg_chk_rec_r1;
  wire [288:0] stg_cmp_main_h2, stg_cmp_chk;
  wire [  6:0] cmp_mismatch_q;
  wire [  6:0] cmp_main_out_q;
  wire [511:0] stg_third_rec_r1;
  wire [288:0] stg_cmp_third;
  wire stg_third_halt_ack_q, stg_third_restore_ack_q;
  logic err_resync_start;
  logic [6:0] stc_cmp_inject;
  logic sig_cmp_valid, sig_cmp_mismatch, sig_cmp_test;
  logic [1:0] sig_cmp_vote = RDD_VOTE_EQUAL;
  wire stg_main_halt_ack_q, stg_chk_halt_ack_q, stg_main_restore_ack_q, stg_chk_restore_ack_q;
  wire stg_read_held, stg_fabric_idle, stg_core_idle;
  wire [33:0] stg_lookup_line, stg_chk_lookup_line;
  wire [33:0] stg_lookup_next_line, stg_chk_lookup_next_line;
  // The buffer answers for the line each slot holds and for the line it loads
  // next. The tb's hit is for the line the slot holds in this cycle, so it
  // drives both, and the unit adds the stores of its record register.
  wire vsb_lookup_keep_hit = vsb_lookup_hit;
  wire vsb_lookup_next_hit = vsb_lookup_hit;
  wire vsb_chk_lookup_keep_hit = vsb_chk_lookup_hit;
  wire vsb_chk_lookup_next_hit = vsb_chk_lookup_hit;
  logic vsb_lookup_hit, vsb_rel_valid, vsb_rel_device;
  logic [ 35:0] vsb_rel_addr;
  logic [127:0] vsb_rel_data;
  logic [ 15:0] vsb_rel_strb;
  wire stg_rel_ready, stg_rel_bvalid, stg_rel_berr, stg_rel_bvalid_chk, stg_rel_berr_chk;
  logic vsb_fence_hold, vsb_drained, vsb_space_ok, rcm_slot_ok, ivl_tag_room;
  // Split mode inputs at their lockstep values
  logic vsb_chk_lookup_hit = 1'b0;
  logic vsb_rel_core = 1'b0;
  logic vsb_chk_fence_hold = 1'b0;
  logic vsb_chk_drained = 1'b1;
  logic vsb_chk_space_ok = 1'b1;
  logic rbk_split_q = 1'b0;
  logic rbk_switch_busy = 1'b0;
  logic [63:0] rbk_chk_resume_pc = '0;
  logic err_switch_start = 1'b0;
  wire stg_rpl_req_valid, stg_rpl_issue, stg_rpl_resp_valid;
  wire [196:0] stg_rpl_req;
  wire [131:0] stg_rpl_resp;
  logic rpl_ans_valid, rpl_ans_match, rpl_replay_pending, rpl_full;
  logic [131:0] rpl_ans_resp;
  logic ivl_special_ok;
  logic rbk_halt_req, rbk_dc_inv, rbk_resume, rbk_resume_excl, rbk_busy, rbk_discard;
  logic [  1:0] rbk_rst_we;
  logic [  3:0] rbk_rst_class;
  logic [  9:0] rbk_rst_index;
  logic [127:0] rbk_rst_value;
  logic [ 63:0] rbk_resume_pc;
  logic err_uncorr, stc_st_active;
  logic stc_ret_hold = 1'b0;

  rdd_stg u_stg (.*);

  rdd_cmp u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .stg_cmp_main_h2(stg_cmp_main_h2),
      .stg_cmp_chk(stg_cmp_chk),
      .stg_cmp_third(stg_cmp_third),
      .stc_cmp_inject(stc_cmp_inject),
      .stc_cmp_inject_core(RDD_CORE_CHK),
      .err_vote_mask_valid(1'b0),
      .err_mask_core(RDD_CORE_CHK),
      .rbk_split_q(1'b0),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_main_out_q(cmp_main_out_q),
      .cmp_vote_q(),
      .cmp_vote_core_q()
  );

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", now, msg);
  endtask

  function automatic logic [127:0] mem_data(input logic [39:0] addr);
    return {addr ^ 40'h5A_5A5A_5A5A, 24'hC0FFEE, addr, addr[23:0] ^ 24'h123456};
  endfunction

  // ---------------------------------------------------------------------
  // Main core model
  // ---------------------------------------------------------------------
  typedef struct {
    logic [3:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    logic [3:0] cache;
    logic lock;
  } ar_t;

  typedef struct {
    logic [3:0] id;
    logic [39:0] addr;
    logic [3:0] user;
    logic lock;
    logic [127:0] wdata;
    logic [15:0] wstrb;
  } aw_t;

  typedef struct {
    logic [39:0] addr;
    logic [7:0] len;
    int beat;
    logic fixed;
    logic [127:0] data;
    logic [1:0] resp;
  } rexp_t;

  ar_t ar_todo[$];
  aw_t aw_todo[$];
  rexp_t rexp[16][$];
  logic [1:0] bexp[16][$];
  logic [33:0] inv_sent[$];
  int reads_issued = 0;
  int r_beats = 0;
  int r_lasts = 0;
  int b_seen = 0;
  int inv_seen = 0;
  int rready_pct = 70;
  logic core_halted = 1'b0;
  logic halt_prev;
  logic aw_done, w_done;
  // Special responses the test arranges: for the next AR/AW of that ID
  logic sp_fixed[16];
  logic [127:0] sp_data[16];
  logic [1:0] sp_rresp[16];
  logic [1:0] sp_bresp[16];
  logic sp_expect_none[16];

  // Main acceptance log for the issue checks
  typedef struct {
    logic [3:0] id;
    logic [39:0] addr;
    int unsigned cycle;
    logic bad;
  } acc_t;
  acc_t acc_log[$];
  logic corrupt_ar_next = 1'b0;

  task automatic core_reset();
    ar_todo.delete();
    aw_todo.delete();
    for (int i = 0; i < 16; i++) begin
      rexp[i].delete();
      bexp[i].delete();
      sp_fixed[i] = 1'b0;
      sp_expect_none[i] = 1'b0;
    end
    acc_log.delete();
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_arvalid <= 1'b0;
      main_awvalid <= 1'b0;
      main_wvalid <= 1'b0;
      main_rready <= 1'b0;
      main_bready <= 1'b0;
      main_inv_ready <= 1'b0;
      main_ret_valid <= 2'b00;
      main_halt_ack <= 1'b0;
      main_restore_ack <= 1'b0;
      core_halted <= 1'b0;
      halt_prev <= 1'b1;
      aw_done <= 1'b0;
      w_done <= 1'b0;
    end else begin
      // Halt: abandon everything and take no response until resume
      halt_prev <= main_halt;
      if (main_halt && !halt_prev) begin
        core_halted <= 1'b1;
        ar_todo.delete();
        aw_todo.delete();
        for (int i = 0; i < 16; i++) begin
          rexp[i].delete();
          bexp[i].delete();
        end
      end else if (!main_halt) begin
        core_halted <= 1'b0;
      end
      main_halt_ack <= main_halt;
      main_restore_ack <= main_resume;

      // AR
      if (main_arvalid && main_arready) begin
        automatic ar_t   a = ar_todo.pop_front();
        automatic rexp_t e;
        e.addr = a.addr;
        e.len = a.len;
        e.beat = 0;
        e.fixed = sp_fixed[a.id];
        e.data = sp_data[a.id];
        e.resp = sp_rresp[a.id];
        sp_fixed[a.id] = 1'b0;
        if (!sp_expect_none[a.id]) rexp[a.id].push_back(e);
        sp_expect_none[a.id] = 1'b0;
        acc_log.push_back('{a.id, a.addr, now, corrupt_ar_next});
        reads_issued++;
      end
      if (core_halted || (main_halt && !halt_prev)) begin
        main_arvalid <= 1'b0;
      end else if (ar_todo.size() > 0) begin
        automatic ar_t a = ar_todo[0];
        main_arvalid <= 1'b1;
        main_arid <= a.id;
        main_araddr <= a.addr;
        main_arlen <= a.len;
        main_arsize <= 3'd4;
        main_arburst <= 2'b01;
        main_arlock <= a.lock;
        main_arcache <= a.cache;
        main_arprot <= 3'b000;
      end else begin
        main_arvalid <= 1'b0;
      end

      // AW and W of one special write, each channel on its own
      begin
        automatic logic aw_now = aw_done | (main_awvalid & main_awready);
        automatic logic w_now = w_done | (main_wvalid & main_wready);
        if (aw_todo.size() > 0 && aw_now && w_now) begin
          automatic aw_t   a = aw_todo.pop_front();
          automatic rexp_t e;
          if (!sp_expect_none[a.id]) begin
            if (a.user != RDD_AMO_NONE) begin
              e.addr  = a.addr;
              e.len   = 0;
              e.beat  = 0;
              e.fixed = sp_fixed[a.id];
              e.data  = sp_data[a.id];
              e.resp  = sp_rresp[a.id];
              rexp[a.id].push_back(e);
            end
            bexp[a.id].push_back(sp_bresp[a.id]);
          end
          sp_fixed[a.id] = 1'b0;
          sp_expect_none[a.id] = 1'b0;
          aw_now = 1'b0;
          w_now = 1'b0;
        end
        aw_done <= aw_now;
        w_done  <= w_now;
        if (core_halted || (main_halt && !halt_prev) || aw_todo.size() == 0) begin
          main_awvalid <= 1'b0;
          main_wvalid <= 1'b0;
          aw_done <= 1'b0;
          w_done <= 1'b0;
        end else begin
          automatic aw_t a = aw_todo[0];
          main_awvalid <= !aw_now;
          main_awid <= a.id;
          main_awaddr <= a.addr;
          main_awlen <= 8'd0;
          main_awsize <= 3'd3;
          main_awburst <= 2'b01;
          main_awlock <= a.lock;
          main_awcache <= 4'b0011;
          main_awprot <= 3'b000;
          main_awuser <= a.user;
          main_wvalid <= !w_now;
          main_wdata <= a.wdata;
          main_wstrb <= a.wstrb;
          main_wlast <= 1'b1;
        end
      end

      // R: a halted core keeps rready high so that a leaked response is seen
      if (main_rvalid && main_rready) begin
        r_beats++;
        if (rexp[main_rid].size() == 0) begin
          fail($sformatf("core got an unexpected R beat, id %0d", main_rid));
        end else begin
          automatic rexp_t e = rexp[main_rid][0];
          automatic logic [127:0] want = e.fixed ? e.data : mem_data(e.addr + 40'(e.beat * 16));
          if (main_rdata !== want)
            fail($sformatf(
                 "R data id %0d addr %h beat %0d: %h, expected %h",
                 main_rid,
                 e.addr,
                 e.beat,
                 main_rdata,
                 want
                 ));
          if (main_rresp !== (e.fixed ? e.resp : 2'b00)) fail("R resp wrong");
          if (main_rlast !== (e.beat == int'(e.len))) fail("R last wrong");
          if (e.beat == int'(e.len)) begin
            void'(rexp[main_rid].pop_front());
            r_lasts++;
          end else begin
            rexp[main_rid][0].beat = e.beat + 1;
          end
        end
      end
      main_rready <= core_halted ? 1'b1 : (($urandom % 100) < rready_pct);

      if (main_bvalid && main_bready) begin
        b_seen++;
        if (bexp[main_bid].size() == 0)
          fail($sformatf("core got an unexpected B, id %0d", main_bid));
        else if (bexp[main_bid].pop_front() !== main_bresp) fail("B resp wrong");
      end
      main_bready <= core_halted ? 1'b1 : (($urandom % 100) < 70);

      // Invalidations are taken in any state
      main_inv_ready <= ($urandom % 100) < 60;

      // Retirement traffic
      main_ret_valid <= (($urandom % 2) == 0) ? 2'b00 : ((($urandom % 2) != 0) ? 2'b11 : 2'b01);
      main_ret_pc <= {$urandom, $urandom, $urandom, $urandom};
      main_ret_value <= {$urandom, $urandom, $urandom, $urandom};
      main_ret_st_data <= {$urandom, $urandom, $urandom, $urandom};
      main_ret_st_addr <= 80'({$urandom, $urandom, $urandom});
      main_ret_dst_class <= 4'($urandom);
      main_ret_dst_index <= 10'($urandom);
      main_ret_store <= 2'($urandom);
      main_ret_st_mask <= 16'($urandom);
      main_ret_flags <= 14'($urandom);
    end
  end

  // ---------------------------------------------------------------------
  // Checker core: the main core's outputs two cycles later, with faults
  // ---------------------------------------------------------------------
  // Retirement 512, AR 66, AW 70, W 146 and five readies and acknowledgements
  localparam int CoreOutW = 512 + 66 + 70 + 146 + 5;
  typedef logic [CoreOutW-1:0] core_out_t;
  core_out_t main_out, chk_out, out_d1, out_d2;
  // One-cycle corruption of the checker copy of a group
  int corrupt_group = -1;

  assign main_out = {
    main_ret_valid,
    main_ret_pc,
    main_ret_value,
    main_ret_st_data,
    main_ret_dst_class,
    main_ret_dst_index,
    main_ret_store,
    main_ret_st_addr,
    main_ret_st_mask,
    main_ret_flags,
    main_arvalid,
    main_arid,
    main_araddr,
    main_arlen,
    main_arsize,
    main_arburst,
    main_arlock,
    main_arcache,
    main_arprot,
    main_awvalid,
    main_awid,
    main_awaddr,
    main_awlen,
    main_awsize,
    main_awburst,
    main_awlock,
    main_awcache,
    main_awprot,
    main_awuser,
    main_wvalid,
    main_wdata,
    main_wstrb,
    main_wlast,
    main_bready,
    main_rready,
    main_inv_ready,
    main_halt_ack,
    main_restore_ack
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_d1 <= '0;
      out_d2 <= '0;
    end else begin
      out_d1 <= main_out;
      out_d2 <= out_d1;
    end
  end

  always_comb begin
    chk_out = out_d2;
    {chk_ret_valid, chk_ret_pc, chk_ret_value, chk_ret_st_data, chk_ret_dst_class,
     chk_ret_dst_index, chk_ret_store, chk_ret_st_addr, chk_ret_st_mask, chk_ret_flags,
     chk_arvalid, chk_arid, chk_araddr, chk_arlen, chk_arsize, chk_arburst, chk_arlock,
     chk_arcache, chk_arprot, chk_awvalid, chk_awid, chk_awaddr, chk_awlen, chk_awsize,
     chk_awburst, chk_awlock, chk_awcache, chk_awprot, chk_awuser, chk_wvalid, chk_wdata,
     chk_wstrb, chk_wlast, chk_bready, chk_rready, chk_inv_ready, chk_halt_ack,
     chk_restore_ack} = chk_out;
    case (corrupt_group)
      RDD_GRP_AR: chk_araddr[7] = ~chk_araddr[7];
      RDD_GRP_AW: chk_awvalid = ~chk_awvalid;
      RDD_GRP_W: chk_wvalid = ~chk_wvalid;
      RDD_GRP_RESP: chk_rready = ~chk_rready;
      RDD_GRP_RET: chk_ret_valid[1] = ~chk_ret_valid[1];
      RDD_GRP_ACK: chk_halt_ack = ~chk_halt_ack;
      RDD_GRP_INV: chk_inv_ready = ~chk_inv_ready;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------
  // Fabric model: in-order memory with random latency and backpressure
  // ---------------------------------------------------------------------
  typedef struct {
    logic [5:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    int beat;
    int unsigned ready_at;
  } rjob_t;
  typedef struct {
    logic [5:0]  id;
    logic [1:0]  resp;
    int unsigned ready_at;
  } bjob_t;
  typedef struct {
    logic [5:0] id;
    logic [39:0] addr;
    logic [3:0] cache;
    logic [3:0] user;
    logic lock;
  } fab_aw_t;
  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
  } fab_w_t;

  rjob_t rjobs[$];
  bjob_t bjobs[$];
  fab_aw_t fab_aw_q[$];
  fab_w_t fab_w_q[$];
  int lat_min = 1;
  int lat_span = 12;
  int ready_pct = 70;
  logic w_stall = 1'b0;
  int fab_core_rlasts = 0;
  logic [39:0] err_addr = 40'hFF_FFFF_FFF0;
  int fab_core_ar = 0;
  int fab_core_aw = 0;
  int fab_store_aw = 0;
  int unsigned last_core_rlast_at = 0;
  int unsigned last_core_ar_at = 0;
  logic [39:0] fab_ar_addrs[$];
  typedef struct {
    logic [39:0]  addr;
    logic [127:0] data;
    logic [15:0]  strb;
    logic [3:0]   cache;
  } store_t;
  store_t stores_seen[$];

  task automatic fabric_reset();
    rjobs.delete();
    bjobs.delete();
    fab_aw_q.delete();
    fab_w_q.delete();
  endtask

  function automatic int unsigned latency();
    return now + lat_min + ($urandom % lat_span);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_arready <= 1'b0;
      fab_awready <= 1'b0;
      fab_wready  <= 1'b0;
      fab_rvalid  <= 1'b0;
      fab_bvalid  <= 1'b0;
      fabric_reset();
    end else begin
      // AR
      if (fab_arvalid && fab_arready) begin
        rjobs.push_back('{fab_arid, fab_araddr, fab_arlen, 0, latency()});
        if (!fab_arid[5]) begin
          fab_core_ar++;
          last_core_ar_at = now;
          fab_ar_addrs.push_back(fab_araddr);
        end
      end
      fab_arready <= ($urandom % 100) < ready_pct;

      // AW and W, paired in order
      if (fab_awvalid && fab_awready) begin
        fab_aw_q.push_back('{fab_awid, fab_awaddr, fab_awcache, fab_awuser, fab_awlock});
        if (fab_awid[5]) fab_store_aw++;
        else fab_core_aw++;
        if (fab_awid[5] && (fab_awsize != 3'd4 || fab_awlen != 8'd0 || fab_awlock))
          fail("store AW attributes wrong");
      end
      if (fab_wvalid && fab_wready) begin
        fab_w_q.push_back('{fab_wdata, fab_wstrb});
        if (!fab_wlast) fail("W beat without WLAST");
      end
      if (fab_aw_q.size() > 0 && fab_w_q.size() > 0) begin
        automatic fab_aw_t a = fab_aw_q.pop_front();
        automatic fab_w_t  w = fab_w_q.pop_front();
        if (a.id[5]) begin
          stores_seen.push_back('{a.addr, w.data, w.strb, a.cache});
          bjobs.push_back('{a.id, (a.addr == err_addr) ? 2'b10 : 2'b00, latency()});
        end else if (a.user != RDD_AMO_NONE) begin
          rjobs.push_back('{a.id, a.addr, 8'd0, 0, latency()});
          bjobs.push_back('{a.id, 2'b00, latency()});
        end else begin
          bjobs.push_back('{a.id, 2'b01, latency()});
        end
      end
      fab_awready <= ($urandom % 100) < ready_pct;
      fab_wready  <= !w_stall && (($urandom % 100) < ready_pct);

      // R in order of acceptance
      if (fab_rvalid && fab_rready) begin
        if (!fab_rid[5] && fab_rlast) begin
          last_core_rlast_at = now;
          fab_core_rlasts++;
        end
        if (fab_rlast) void'(rjobs.pop_front());
        else rjobs[0].beat++;
      end
      if ((!fab_rvalid || fab_rready) && rjobs.size() > 0 && now >= rjobs[0].ready_at &&
          ($urandom % 100) < ready_pct) begin
        automatic rjob_t j = rjobs[0];
        fab_rvalid <= 1'b1;
        fab_rid <= j.id;
        fab_rdata <= mem_data(j.addr + 40'(j.beat * 16));
        fab_rresp <= 2'b00;
        fab_rlast <= (j.beat == int'(j.len));
      end else if (fab_rvalid && fab_rready) begin
        fab_rvalid <= 1'b0;
      end

      // B in order of pairing
      if (fab_bvalid && fab_bready) void'(bjobs.pop_front());
      if ((!fab_bvalid || fab_bready) && bjobs.size() > 0 && now >= bjobs[0].ready_at &&
          ($urandom % 100) < ready_pct) begin
        fab_bvalid <= 1'b1;
        fab_bid <= bjobs[0].id;
        fab_bresp <= bjobs[0].resp;
      end else if (fab_bvalid && fab_bready) begin
        fab_bvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Unit stubs: store buffer, replay log and the fabric invalidations
  // ---------------------------------------------------------------------
  typedef struct {
    logic [35:0] gran;
    logic [127:0] data;
    logic [15:0] strb;
    logic device;
  } rel_t;
  rel_t rel_todo[$];
  rel_t rel_sent[$];
  logic rel_berr_exp[$];
  int rel_bvalid_seen = 0;
  logic [33:0] inv_todo[$];
  logic hit_en = 1'b0;
  logic [33:0] hit_line;
  int rpl_mode = 0;  // 0 not answered, 1 answered and matching, 2 answered and differing
  logic [131:0] rpl_answer;
  logic [196:0] rpl_reqs[$];
  int rpl_issues = 0;
  logic [131:0] rpl_resps[$];
  int unsigned rpl_resp_at = 0;

  localparam int RplNone = 0;
  localparam int RplMatch = 1;
  localparam int RplDiffer = 2;

  assign vsb_lookup_hit = hit_en && (stg_lookup_line == hit_line);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vsb_rel_valid <= 1'b0;
      fab_inv_valid <= 1'b0;
      fab_inv_core  <= 2'b00;
      rpl_ans_valid <= 1'b0;
      rpl_ans_match <= 1'b0;
    end else begin
      // Released stores
      if (vsb_rel_valid && stg_rel_ready) begin
        automatic rel_t r = rel_todo.pop_front();
        rel_sent.push_back(r);
        rel_berr_exp.push_back({r.gran, 4'h0} == err_addr);
      end
      if (rel_todo.size() > 0) begin
        vsb_rel_valid  <= 1'b1;
        vsb_rel_addr   <= rel_todo[0].gran;
        vsb_rel_data   <= rel_todo[0].data;
        vsb_rel_strb   <= rel_todo[0].strb;
        vsb_rel_device <= rel_todo[0].device;
      end else begin
        vsb_rel_valid <= 1'b0;
      end
      if (stg_rel_bvalid) begin
        rel_bvalid_seen++;
        if (rel_berr_exp.size() == 0) fail("store write response with no store out");
        else if (rel_berr_exp.pop_front() !== stg_rel_berr) fail("store write error flag wrong");
      end

      // Fabric invalidations
      if (fab_inv_valid && fab_inv_ready) inv_sent.push_back(inv_todo.pop_front());
      if (main_inv_valid && main_inv_ready) begin
        inv_seen++;
        if (inv_sent.size() == 0) fail("unexpected invalidation");
        else if (inv_sent.pop_front() !== main_inv_addr) fail("invalidation address wrong");
      end
      if (inv_todo.size() > 0 && (($urandom % 100) < 60 || (fab_inv_valid && !fab_inv_ready))) begin
        fab_inv_valid <= 1'b1;
        fab_inv_addr  <= inv_todo[0];
        // Lockstep ignores the core mask, 00 included
        if (!(fab_inv_valid && !fab_inv_ready)) fab_inv_core <= 2'($urandom);
      end else if (!(fab_inv_valid && !fab_inv_ready)) begin
        fab_inv_valid <= 1'b0;
      end

      // Replay log answers one cycle after the request
      rpl_ans_valid <= stg_rpl_req_valid && (rpl_mode != RplNone);
      rpl_ans_match <= stg_rpl_req_valid && (rpl_mode == RplMatch);
      rpl_ans_resp  <= rpl_answer;
      if (stg_rpl_req_valid) rpl_reqs.push_back(stg_rpl_req);
      if (stg_rpl_issue) rpl_issues++;
      if (stg_rpl_resp_valid) begin
        rpl_resps.push_back(stg_rpl_resp);
        rpl_resp_at = now;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Continuous checks
  // ---------------------------------------------------------------------
  // Fabric reads come from compared main reads, at least four cycles old
  logic mismatch_window = 1'b0;
  logic ar_prev_valid = 1'b0, ar_prev_ready = 1'b0, aw_prev_valid = 1'b0, aw_prev_ready = 1'b0;
  always @(posedge clk) begin
    if (rst_n) begin
      automatic logic ar_new = fab_arvalid && !(ar_prev_valid && !ar_prev_ready);
      automatic logic aw_new = fab_awvalid && !(aw_prev_valid && !aw_prev_ready);
      if (ar_new && !fab_arid[5] && mismatch_window) fail("core read left after a mismatch");
      if (aw_new && !fab_awid[5] && mismatch_window) fail("core write left after a mismatch");
      if (fab_arvalid && fab_arready && !fab_arid[5]) begin
        automatic int found = -1;
        foreach (acc_log[i])
        if (found < 0 && acc_log[i].id == fab_arid[3:0] && acc_log[i].addr == fab_araddr) found = i;
        if (found < 0) fail($sformatf("fabric read %h matches no main read", fab_araddr));
        else begin
          if (acc_log[found].bad) fail("a read with a corrupted checker copy left");
          if (now < acc_log[found].cycle + 4) fail("a read left before its compare");
          acc_log.delete(found);
        end
      end
    end
    ar_prev_valid <= fab_arvalid;
    ar_prev_ready <= fab_arready;
    aw_prev_valid <= fab_awvalid;
    aw_prev_ready <= fab_awready;
  end

  // Bundle fields against a model of one register plus the stagger
  logic [15:0] irq_d1, irq_d2;
  logic pending_d1;
  logic ready_model_d1;
  logic halt_d1;
  logic [127:0] rst_value_d1;
  logic [63:0] resume_pc_d1;
  logic drained_d1;
  logic [1:0] main_valid_d1, chk_valid_d1;
  logic [511:0] main_rec_model, chk_rec_model;
  logic [1:0] since_reset = 2'd0;

  function automatic logic [511:0] pack(input logic [1:0] valid, input logic [127:0] pc,
                                        input logic [3:0] dcls, input logic [9:0] didx,
                                        input logic [127:0] value, input logic [1:0] store,
                                        input logic [79:0] saddr, input logic [127:0] sdata,
                                        input logic [15:0] mask, input logic [13:0] flags);
    logic [511:0] rec = '0;
    for (int l = 0; l < 2; l++) begin
      rec[l*256+RDD_REC_VALID_BIT] = valid[l];
      rec[l*256+RDD_REC_PC_LSB+:64] = pc[l*64+:64];
      rec[l*256+RDD_REC_DCLS_LSB+:2] = dcls[l*2+:2];
      rec[l*256+RDD_REC_DIDX_LSB+:5] = didx[l*5+:5];
      rec[l*256+RDD_REC_VALUE_LSB+:64] = value[l*64+:64];
      rec[l*256+RDD_REC_STORE_BIT] = store[l];
      rec[l*256+RDD_REC_SADDR_LSB+:40] = saddr[l*40+:40];
      rec[l*256+RDD_REC_SDATA_LSB+:64] = sdata[l*64+:64];
      rec[l*256+RDD_REC_MASK_LSB+:8] = mask[l*8+:8];
      rec[l*256+RDD_REC_FLAGS_LSB+:7] = flags[l*7+:7];
    end
    return rec;
  endfunction

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      since_reset <= 2'd0;
    end else begin
      if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
      irq_d1 <= irq_lines;
      irq_d2 <= irq_d1;
      pending_d1 <= rpl_replay_pending;
      ready_model_d1 <= vsb_space_ok & rcm_slot_ok & ivl_tag_room & !rbk_halt_req & !rbk_busy &
                        !err_uncorr & !stc_st_active & !stc_ret_hold;
      halt_d1 <= rbk_halt_req;
      rst_value_d1 <= rbk_rst_value;
      resume_pc_d1 <= rbk_resume_pc;
      drained_d1 <= vsb_drained;
      main_rec_model <= pack(
          main_ret_valid & {2{main_ret_ready}},
          main_ret_pc,
          main_ret_dst_class,
          main_ret_dst_index,
          main_ret_value,
          main_ret_store,
          main_ret_st_addr,
          main_ret_st_data,
          main_ret_st_mask,
          main_ret_flags
      );
      chk_rec_model <= pack(
          chk_ret_valid & {2{chk_ret_ready}},
          chk_ret_pc,
          chk_ret_dst_class,
          chk_ret_dst_index,
          chk_ret_value,
          chk_ret_store,
          chk_ret_st_addr,
          chk_ret_st_data,
          chk_ret_st_mask,
          chk_ret_flags
      );
      if (since_reset >= 2'd2) begin
        if (main_irq !== (pending_d1 ? 16'h0 : irq_d2)) fail("main_irq differs from the model");
        if (main_ret_ready !== ready_model_d1) fail("main_ret_ready differs from the model");
        if (main_halt !== halt_d1) fail("main_halt differs from the model");
        if (main_rst_value !== rst_value_d1) fail("main_rst_value differs from the model");
        if (main_resume_pc !== resume_pc_d1) fail("main_resume_pc differs from the model");
        if (main_st_drained !== drained_d1) fail("main_st_drained differs from the model");
      end
      if (since_reset >= 2'd1) begin
        if (stg_main_rec_r1 !== main_rec_model) fail("main retirement record wrong");
        if (stg_chk_rec_r1 !== chk_rec_model) fail("checker retirement record wrong");
      end
    end
  end

  // Fabric response readies rise in the first cycle out of reset, and not in the cycle before
  always @(negedge clk) begin
    if (rst_n && since_reset == 2'd0 && (fab_rready || fab_bready))
      fail("fabric response ready high before the unit left reset");
    if (since_reset == 2'd1 && !(fab_rready && fab_bready))
      fail("fabric response ready low in the first cycle out of reset");
  end

  // ---------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------
  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic int expected_left();
    int n = 0;
    for (int i = 0; i < 16; i++) n += rexp[i].size() + bexp[i].size();
    return n;
  endfunction

  task automatic drain(input string what, input int limit);
    int n = 0;
    while (expected_left() != 0 || ar_todo.size() != 0 || aw_todo.size() != 0 ||
           inv_todo.size() != 0 || inv_sent.size() != 0 || rel_todo.size() != 0 ||
           rel_berr_exp.size() != 0) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf(
             "%s did not complete: %0d responses, %0d reads, %0d writes left",
             what,
             expected_left(),
             ar_todo.size(),
             aw_todo.size()
             ));
        return;
      end
    end
  endtask

  task automatic read(input logic [3:0] id, input logic [39:0] addr, input logic [7:0] len);
    ar_todo.push_back('{id, addr, len, 4'b0011, 1'b0});
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    core_reset();
    rel_todo.delete();
    rel_sent.delete();
    rel_berr_exp.delete();
    inv_todo.delete();
    inv_sent.delete();
    rpl_reqs.delete();
    rpl_resps.delete();
    cycles(3);
    rst_n = 1'b1;
  endtask

  task automatic halt_pulse(input int length);
    // What the rollback sequencer does after a mismatch
    rbk_halt_req = 1'b1;
    rbk_busy = 1'b1;
    mismatch_window = 1'b0;
    cycles(length);
    rbk_discard = 1'b1;
    cycles(1);
    rbk_discard = 1'b0;
    cycles(4);
    rbk_halt_req = 1'b0;
    rbk_resume   = 1'b1;
    cycles(1);
    rbk_resume = 1'b0;
    cycles(2);
    rbk_busy = 1'b0;
  endtask

  // A checker mismatch whose T+1 is the cycle in which a read is loaded into the fabric master,
  // so the read would first show in T+2. A first read measures when a read shows, and the
  // second places the mismatch from that.
  task automatic mismatch_at_head();
    int unsigned at;
    int unsigned lead = 0;
    for (int pass = 0; pass < 2; pass++) begin
      read(4'd3, 40'h00_0666_0000 + 40'(pass * 64), 8'd0);
      while (!(main_arvalid && main_arready)) @(negedge clk);
      at = now;
      if (pass == 0) begin
        while (!(fab_arvalid && !fab_arid[5]) && now < at + 100) @(negedge clk);
        lead = now - at;
        drain("read before the mismatch", 500);
        cycles(10);
      end else begin
        while (now < at + lead - 2) @(negedge clk);
        corrupt_group = RDD_GRP_ACK;
        @(negedge clk);
        corrupt_group = -1;
        if (!u_stg.u_fabric.ar_load) fail("mismatch at the head: read not loaded in T+1");
        @(negedge clk);
        if (cmp_mismatch_q != 7'(1 << RDD_GRP_ACK)) fail("mismatch at the head: no flag in T+2");
        mismatch_window = 1'b1;
        @(negedge clk);
        halt_pulse(10);
        drain("after the mismatch at the head", 500);
      end
    end
  endtask

  int phase_errors;

  initial begin
    stc_cmp_inject = '0;
    sig_cmp_valid = 1'b0;
    sig_cmp_mismatch = 1'b0;
    sig_cmp_test = 1'b0;
    vsb_fence_hold = 1'b0;
    vsb_drained = 1'b1;
    vsb_space_ok = 1'b1;
    rcm_slot_ok = 1'b1;
    ivl_tag_room = 1'b1;
    rpl_replay_pending = 1'b0;
    rpl_full = 1'b0;
    rpl_answer = '0;
    ivl_special_ok = 1'b1;
    rbk_halt_req = 1'b0;
    rbk_dc_inv = 1'b0;
    rbk_resume = 1'b0;
    rbk_resume_excl = 1'b0;
    rbk_busy = 1'b0;
    rbk_discard = 1'b0;
    rbk_rst_we = '0;
    rbk_rst_class = '0;
    rbk_rst_index = '0;
    rbk_rst_value = '0;
    rbk_resume_pc = '0;
    err_uncorr = 1'b0;
    err_resync_start = 1'b0;
    stc_st_active = 1'b0;
    irq_lines = '0;
    for (int i = 0; i < 16; i++) begin
      sp_fixed[i] = 1'b0;
      sp_expect_none[i] = 1'b0;
      sp_data[i] = '0;
      sp_rresp[i] = '0;
      sp_bresp[i] = '0;
    end
    #1 rst_n = 1'b0;
    cycles(4);
    if (stg_fabric_idle !== 1'b1) fail("fabric idle low in reset");
    rst_n = 1'b1;
    cycles(5);

`ifdef RDD_STG_HEAD
    $display("[%0d] mismatch when a read first shows", now);
    mismatch_at_head();
    cycles(20);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
`endif

    // Random reads, invalidations, interrupts, releases and restore fields
    $display("[%0d] reads end to end with backpressure", now);
    for (int i = 0; i < 80; i++) begin
      read(4'($urandom % 8), {20'h00010, 14'($urandom), 6'h00},
           (($urandom % 2) != 0) ? 8'd3 : 8'd0);
      if (i % 3 == 0) inv_todo.push_back(34'($urandom));
      if (i % 4 == 0)
        rel_todo.push_back('{{16'h0002, 20'($urandom)}, {4{$urandom}}, 16'($urandom), 1'($urandom)
                           });
    end
    for (int c = 0; c < 400; c++) begin
      @(negedge clk);
      if (c % 7 == 0) irq_lines = 16'($urandom);
      if (c % 11 == 0) rbk_rst_value = {4{$urandom}};
      if (c % 13 == 0) rbk_resume_pc = {2{$urandom}};
      if (c % 17 == 0) vsb_space_ok = $urandom % 4 != 0;
      if (c % 19 == 0) rcm_slot_ok = $urandom % 4 != 0;
      if (c % 31 == 0) ivl_tag_room = (c / 31) % 3 != 1;
      if (c % 23 == 0) rpl_replay_pending = $urandom % 3 == 0;
      if (c % 29 == 0) vsb_drained = ($urandom % 2) != 0;
    end
    vsb_space_ok = 1'b1;
    rcm_slot_ok = 1'b1;
    ivl_tag_room = 1'b1;
    rpl_replay_pending = 1'b0;
    vsb_drained = 1'b1;
    drain("random reads", 3000);
    cycles(20);
    if (fab_store_aw != 20 || rel_bvalid_seen != 20) fail("released stores did not all complete");
    foreach (rel_sent[i]) begin
      if (i >= stores_seen.size()) break;
      if (stores_seen[i].addr != {rel_sent[i].gran, 4'h0} ||
          stores_seen[i].data != rel_sent[i].data || stores_seen[i].strb != rel_sent[i].strb ||
          stores_seen[i].cache != (rel_sent[i].device ? 4'b0000 : 4'b0011))
        fail($sformatf("released store %0d differs on the fabric", i));
    end
    if (r_lasts != 80) fail($sformatf("%0d reads completed, expected 80", r_lasts));
    if (inv_seen != 27)
      fail($sformatf("%0d invalidations reached the core, expected 27", inv_seen));

    // Each compare group flags exactly in T+2
    $display("[%0d] compare groups", now);
    for (int g = 0; g < 7; g++) begin
      if (g == RDD_GRP_AR) begin
        // A real read with a corrupted checker copy must never leave
        read(4'd9, 40'h00_0777_0000, 8'd0);
        sp_expect_none[9] = 1'b1;
        corrupt_ar_next   = 1'b1;
        while (!(main_arvalid && main_arready)) @(negedge clk);
        cycles(1);
        corrupt_ar_next = 1'b0;
        cycles(1);
      end else begin
        cycles(3);
      end
      begin
        automatic int unsigned t = now;
        corrupt_group = g;
        @(negedge clk);
        corrupt_group = -1;
        if (cmp_mismatch_q != 0) fail($sformatf("group %0d flagged in T+1", g));
        @(negedge clk);
        if (cmp_mismatch_q != 7'(1 << g))
          fail($sformatf("group %0d: flags %b in T+2", g, cmp_mismatch_q));
        mismatch_window = 1'b1;
        @(negedge clk);
        if (cmp_mismatch_q != 0) fail($sformatf("group %0d flagged in T+3", g));
        cycles(20);
        halt_pulse(10);
      end
      cycles(10);
    end
    // Self-test injection shows in c+2
    rbk_halt_req  = 1'b1;
    stc_st_active = 1'b1;
    cycles(5);
    for (int g = 0; g < 7; g++) begin
      stc_cmp_inject = 7'(1 << g);
      @(negedge clk);
      stc_cmp_inject = '0;
      @(negedge clk);
      if (cmp_mismatch_q != 7'(1 << g)) fail($sformatf("injection %0d not seen in c+2", g));
      @(negedge clk);
      if (cmp_mismatch_q != 0) fail("injection flag lasted more than one cycle");
    end
    stc_st_active = 1'b0;
    rbk_halt_req  = 1'b0;
    cycles(10);

    // The hold before a self-test's halt drops retirement ready one cycle later, without halt
    for (int k = 1; k <= 4; k++) begin
      stc_ret_hold = 1'b1;
      cycles(k);
      stc_ret_hold = 1'b0;
      cycles(3);
    end
    drain("after compare groups", 2000);
    if (fab_ar_addrs.size() > 0 && fab_ar_addrs[$] == 40'h00_0777_0000)
      fail("corrupted read reached the fabric");

    // Signature mismatch blocks issue until the halt
    $display("[%0d] signature mismatch blocks issue", now);
    begin
      automatic int base = fab_core_ar;
      sig_cmp_valid = 1'b1;
      sig_cmp_mismatch = 1'b1;
      @(negedge clk);
      sig_cmp_valid = 1'b0;
      sig_cmp_mismatch = 1'b0;
      mismatch_window = 1'b1;
      read(4'd2, 40'h00_0123_4000, 8'd0);
      cycles(30);
      if (fab_core_ar != base) fail("read left after a signature mismatch");
      halt_pulse(8);
      cycles(10);
      drain("after signature mismatch", 2000);
    end

    // Hold 1: a read whose line hits the store buffer waits
    $display("[%0d] read held on a buffered line", now);
    begin
      automatic int base = fab_core_ar;
      hit_line = 34'h00_0345_0000 >> 0;
      hit_line = 34'(40'h00_0345_0040 >> 6);
      hit_en   = 1'b1;
      read(4'd3, 40'h00_0345_0040, 8'd3);
      cycles(40);
      if (fab_core_ar != base) fail("read left while its line hit the store buffer");
      if (!stg_read_held) fail("stg_read_held low while a read waits on the store buffer");
      hit_en = 1'b0;
      cycles(3);
      if (stg_read_held) fail("stg_read_held still high");
      drain("held read", 500);
      if (fab_core_ar != base + 1) fail("held read did not go out once");
    end

    // Hold 2: reads wait while a fence holds
    $display("[%0d] fence hold", now);
    begin
      automatic int base = fab_core_ar;
      vsb_fence_hold = 1'b1;
      read(4'd4, 40'h00_0999_0000, 8'd0);
      read(4'd5, 40'h00_0999_1000, 8'd0);
      cycles(40);
      if (fab_core_ar != base) fail("read left while the fence held");
      vsb_fence_hold = 1'b0;
      drain("fence hold", 500);
      if (fab_core_ar != base + 2) fail("reads after the fence did not go out");
    end

    // Hold 3: special requests
    $display("[%0d] device read waits for its conditions", now);
    begin
      automatic int base = fab_core_ar;
      ivl_special_ok = 1'b0;
      ar_todo.push_back('{4'd15, 40'h00_f000_0010, 8'd0, 4'b0000, 1'b0});
      sp_rresp[15] = 2'b00;
      cycles(30);
      if (rpl_reqs.size() != 0) fail("device read offered to the log before ivl_special_ok");
      vsb_drained = 1'b0;
      ivl_special_ok = 1'b1;
      cycles(20);
      if (rpl_reqs.size() != 0) fail("device read offered to the log before vsb_drained");
      rpl_full = 1'b1;
      vsb_drained = 1'b1;
      cycles(20);
      if (rpl_reqs.size() != 1) fail("device read not offered to the log while it was full");
      if (fab_core_ar != base || rpl_issues != 0)
        fail("device read went out while the log was full");
      rpl_full = 1'b0;
      rpl_mode = RplNone;
      drain("device read", 1000);
      cycles(3);
      if (rpl_reqs.size() != 1 ||
          rpl_reqs[0] != {RDD_RPL_DEV_READ, 4'd15, 40'h00_f000_0010, 3'd4, 4'd0, 128'd0, 16'd0})
        fail("device read request word wrong");
      if (rpl_issues != 1) fail("stg_rpl_issue not pulsed once");
      if (rpl_resps.size() != 1 || rpl_resps[0] != {mem_data(40'h00_f000_0010), 2'b00, 2'b00})
        fail("device read response to the log wrong");
      rpl_reqs.delete();
      rpl_resps.delete();
    end

    $display("[%0d] device read goes out alone", now);
    begin
      automatic int base = fab_core_ar;
      automatic int rlasts_base = fab_core_rlasts;
      lat_min  = 150;
      lat_span = 5;
      read(4'd1, 40'h00_0aaa_0000, 8'd3);
      ar_todo.push_back('{4'd15, 40'h00_f000_0020, 8'd0, 4'b0000, 1'b0});
      read(4'd2, 40'h00_0aaa_1000, 8'd0);
      cycles(40);
      if (fab_core_ar != base + 1) fail("device read or a later read went out too early");
      while (rpl_reqs.size() == 0) @(negedge clk);
      if (fab_core_rlasts != rlasts_base + 1)
        fail("device read offered before the older read finished");
      drain("device read behind a read", 2000);
      lat_min  = 1;
      lat_span = 12;
      if (fab_core_ar != base + 3) fail("not every read went out");
      if (fab_ar_addrs[$] != 40'h00_0aaa_1000) fail("younger read went out before the device read");
      if (last_core_ar_at <= rpl_resp_at) fail("younger read went out before the device response");
      rpl_reqs.delete();
      rpl_resps.delete();
    end

    $display("[%0d] atomic and exclusive store", now);
    begin
      automatic int base = fab_core_aw;
      sp_rresp[14] = 2'b00;
      sp_bresp[14] = 2'b00;
      aw_todo.push_back('{4'd14, 40'h00_f000_0100, RDD_AMO_ADD, 1'b0, {4{32'h1111_2222}}, 16'h00ff
                        });
      drain("atomic", 1000);
      if (fab_core_aw != base + 1) fail("atomic did not reach the fabric once");
      if (rpl_reqs.size() != 1 ||
          rpl_reqs[0] != {RDD_RPL_ATOMIC, 4'd14, 40'h00_f000_0100, 3'd3, RDD_AMO_ADD,
                          {4{32'h1111_2222}}, 16'h00ff})
        fail("atomic request word wrong");
      cycles(5);
      if (rpl_resps.size() != 1 || rpl_resps[0] != {mem_data(40'h00_f000_0100), 2'b00, 2'b00})
        fail("atomic response to the log wrong");
      rpl_reqs.delete();
      rpl_resps.delete();
      sp_bresp[13] = 2'b01;
      aw_todo.push_back('{4'd13, 40'h00_f000_0200, RDD_AMO_NONE, 1'b1, {4{32'h3333_4444}}, 16'hff00
                        });
      drain("exclusive store", 1000);
      cycles(5);
      if (fab_core_aw != base + 2) fail("exclusive store did not reach the fabric once");
      if (rpl_reqs.size() != 1 || rpl_reqs[0][196:195] != RDD_RPL_EXCL)
        fail("exclusive store request kind wrong");
      if (rpl_resps.size() != 1 || rpl_resps[0] != {128'd0, 2'b00, 2'b01})
        fail("exclusive store response to the log wrong");
      rpl_reqs.delete();
      rpl_resps.delete();
    end

    $display("[%0d] replay log answers", now);
    begin
      automatic int base_ar = fab_core_ar;
      automatic int base_aw = fab_core_aw;
      automatic int issues_base = rpl_issues;
      rpl_mode = RplMatch;
      rpl_answer = {128'hDEAD_BEEF_0000_1111_2222_3333_4444_5555, 2'b00, 2'b00};
      sp_fixed[15] = 1'b1;
      sp_data[15] = rpl_answer[131:4];
      sp_rresp[15] = 2'b00;
      ar_todo.push_back('{4'd15, 40'h00_f000_0010, 8'd0, 4'b0000, 1'b0});
      drain("answered device read", 500);
      sp_fixed[14] = 1'b1;
      sp_data[14]  = rpl_answer[131:4];
      sp_bresp[14] = 2'b00;
      aw_todo.push_back('{4'd14, 40'h00_f000_0100, RDD_AMO_SWAP, 1'b0, {4{32'h5}}, 16'hffff});
      drain("answered atomic", 500);
      if (fab_core_ar != base_ar || fab_core_aw != base_aw)
        fail("an answered request reached the fabric");
      rpl_mode = RplDiffer;
      sp_expect_none[15] = 1'b1;
      ar_todo.push_back('{4'd15, 40'h00_f000_0010, 8'd0, 4'b0000, 1'b0});
      cycles(60);
      if (fab_core_ar != base_ar) fail("a differing replayed request reached the fabric");
      rpl_mode = RplNone;
      rpl_reqs.delete();
      if (rpl_issues != issues_base) fail("stg_rpl_issue pulsed for an answered request");
    end

    // A full log answers a replayed request. A request that it does not
    // answer waits for room, and released stores keep leaving meanwhile.
    $display("[%0d] special requests while the log is full", now);
    begin
      automatic int base_ar = fab_core_ar;
      automatic int base_aw = fab_core_aw;
      automatic int base_store = fab_store_aw;
      automatic int issues_base = rpl_issues;
      rpl_full = 1'b1;
      rpl_mode = RplMatch;
      rpl_answer = {128'h0123_4567_89AB_CDEF_FEDC_BA98_7654_3210, 2'b00, 2'b00};
      sp_fixed[15] = 1'b1;
      sp_data[15] = rpl_answer[131:4];
      sp_rresp[15] = 2'b00;
      ar_todo.push_back('{4'd15, 40'h00_f000_0010, 8'd0, 4'b0000, 1'b0});
      drain("device read replayed from a full log", 500);
      if (fab_core_ar != base_ar || rpl_issues != issues_base)
        fail("a request replayed from a full log reached the fabric");
      rpl_mode = RplNone;
      rpl_reqs.delete();
      sp_rresp[11] = 2'b00;
      sp_bresp[11] = 2'b00;
      aw_todo.push_back('{4'd11, 40'h00_f000_0500, RDD_AMO_XOR, 1'b0, {4{32'h9}}, 16'hffff});
      for (int i = 0; i < 4; i++)
      rel_todo.push_back('{{16'h0004, 20'(i)}, {4{$urandom}}, 16'hffff, 1'b0});
      cycles(80);
      if (rpl_reqs.size() != 1) fail("atomic not offered to the full log");
      if (fab_core_aw != base_aw || rpl_issues != issues_base)
        fail("atomic went out while the log was full");
      if (fab_store_aw != base_store + 4)
        fail("released stores held behind an atomic waiting for room");
      rpl_full = 1'b0;
      drain("atomic after the log had room", 1000);
      cycles(5);
      if (fab_core_aw != base_aw + 1 || rpl_issues != issues_base + 1)
        fail("atomic did not go out once after the log had room");
      if (rpl_resps.size() != 1 || rpl_resps[0] != {mem_data(40'h00_f000_0500), 2'b00, 2'b00})
        fail("atomic response to the log wrong");
      rpl_reqs.delete();
      rpl_resps.delete();
    end

    // Released stores and a special write share the AW channel fairly
    $display("[%0d] store release, write errors and arbitration", now);
    begin
      automatic int base = fab_store_aw;
      for (int i = 0; i < 30; i++)
      rel_todo.push_back('{{16'h0003, 20'(i)}, {4{$urandom}}, 16'hffff, 1'b0});
      rel_todo.push_back('{err_addr[39:4], 128'h0, 16'h0001, 1'b1});
      sp_bresp[12] = 2'b00;
      cycles(6);
      aw_todo.push_back('{4'd12, 40'h00_f000_0300, RDD_AMO_OR, 1'b0, {4{32'h7}}, 16'hffff});
      drain("stores with an atomic", 2000);
      cycles(20);
      if (fab_store_aw != base + 31) fail("not every released store went out");
      rpl_reqs.delete();
      rpl_resps.delete();
    end

    // Halt drops unsent requests and abandoned responses
    $display("[%0d] halt drops unsent requests and abandoned responses", now);
    begin
      automatic int base;
      lat_min  = 150;
      lat_span = 4;
      for (int i = 0; i < 4; i++) read(4'(i), 40'h00_0bbb_0000 + 40'(i * 64), 8'd3);
      cycles(30);
      vsb_fence_hold = 1'b1;
      read(4'd6, 40'h00_0bbb_1000, 8'd0);
      read(4'd7, 40'h00_0bbb_2000, 8'd0);
      cycles(20);
      base = fab_core_ar;
      rbk_halt_req = 1'b1;
      cycles(5);
      rbk_busy = 1'b1;
      cycles(25);
      vsb_fence_hold = 1'b0;
      cycles(20);
      if (fab_core_ar != base) fail("an unsent read left after the halt");
      rbk_halt_req = 1'b0;
      rbk_resume   = 1'b1;
      cycles(1);
      rbk_resume = 1'b0;
      rbk_busy = 1'b0;
      // Same IDs again while the abandoned responses are still due
      lat_min = 1;
      lat_span = 6;
      for (int i = 0; i < 4; i++) read(4'(i), 40'h00_0ccc_0000 + 40'(i * 64), 8'd0);
      drain("reads after the halt", 2000);
      cycles(200);
      if (!stg_fabric_idle) fail("fabric not idle after the halt test");
    end

    // Special response still reaches the log at a halt
    $display("[%0d] special response logged across a halt", now);
    begin
      automatic int issues_before = rpl_issues;
      lat_min = 40;
      lat_span = 2;
      sp_expect_none[15] = 1'b1;
      ar_todo.push_back('{4'd15, 40'h00_f000_0400, 8'd0, 4'b0000, 1'b0});
      while (rpl_issues == issues_before) @(negedge clk);
      cycles(3);
      rbk_halt_req = 1'b1;
      rbk_busy = 1'b1;
      cycles(60);
      rbk_halt_req = 1'b0;
      rbk_busy = 1'b0;
      if (rpl_resps.size() != 1 || rpl_resps[0][131:4] != mem_data(40'h00_f000_0400))
        fail("special response not logged across the halt");
      rpl_resps.delete();
      rpl_reqs.delete();
      lat_min  = 1;
      lat_span = 12;
      drain("after special halt", 500);
    end

    // A halt cancels a special request in its log lookup, and one held back before it is sent
    $display("[%0d] halt cancels unsent special requests", now);
    begin
      automatic int base = fab_core_ar;
      automatic int issues_before = rpl_issues;
      rpl_mode = RplNone;
      sp_expect_none[15] = 1'b1;
      ar_todo.push_back('{4'd15, 40'h00_f000_0500, 8'd0, 4'b0000, 1'b0});
      while (!stg_rpl_req_valid) @(negedge clk);
      halt_pulse(8);
      cycles(20);
      sp_expect_none[14] = 1'b1;
      ar_todo.push_back('{4'd14, 40'h00_f000_0600, 8'd0, 4'b0000, 1'b0});
      while (!stg_rpl_req_valid) @(negedge clk);
      sig_cmp_valid = 1'b1;
      sig_cmp_mismatch = 1'b1;
      @(negedge clk);
      sig_cmp_valid = 1'b0;
      sig_cmp_mismatch = 1'b0;
      mismatch_window = 1'b1;
      cycles(6);
      halt_pulse(8);
      cycles(20);
      if (fab_core_ar != base) fail("special request left after a halt before it was sent");
      if (rpl_issues != issues_before) fail("cancelled special request logged as sent");
      rpl_reqs.delete();
      drain("after cancelled special requests", 500);
    end

    // Uncorrectable: nothing new starts, owed beats go, responses drain
    $display("[%0d] uncorrectable drain", now);
    begin
      automatic int base_ar, base_aw;
      lat_min  = 50;
      lat_span = 4;
      for (int i = 0; i < 3; i++) read(4'(i), 40'h00_0ddd_0000 + 40'(i * 64), 8'd3);
      cycles(30);
      ready_pct = 0;
      rel_todo.push_back('{36'h0_0004_0000, 128'h1, 16'h1, 1'b0});
      vsb_fence_hold = 1'b1;
      read(4'd5, 40'h00_0ddd_1000, 8'd0);
      cycles(15);
      w_stall   = 1'b1;
      ready_pct = 100;
      cycles(3);
      base_ar = fab_core_ar;
      base_aw = fab_store_aw;
      for (int i = 0; i < 16; i++) rexp[i].delete();
      err_uncorr = 1'b1;
      rel_todo.push_back('{36'h0_0004_0001, 128'h2, 16'h1, 1'b0});
      vsb_fence_hold = 1'b0;
      cycles(5);
      w_stall = 1'b0;
      cycles(200);
      if (fab_core_ar != base_ar) fail("a read started after the uncorrectable state");
      if (fab_store_aw != base_aw) fail("a store started after the uncorrectable state");
      if (stores_seen.size() == 0 || stores_seen[$].data != 128'h1) fail("owed W beat lost");
      if (fab_w_q.size() != 0 || fab_aw_q.size() != 0) fail("owed W beat not sent");
      if (!stg_fabric_idle) fail("fabric not idle after the drain");
      if (rjobs.size() != 0 || bjobs.size() != 0) fail("responses were not drained");
      rel_todo.delete();
      rel_berr_exp.delete();
      lat_min   = 1;
      lat_span  = 12;
      ready_pct = 70;
    end

    // Reset in mid-traffic, then an access on every port in the first cycle
    $display("[%0d] reset in mid-traffic", now);
    err_uncorr = 1'b0;
    do_reset();
    for (int i = 0; i < 20; i++) read(4'($urandom % 8), {20'h00020, 14'($urandom), 6'h0}, 8'd3);
    for (int i = 0; i < 8; i++) inv_todo.push_back(34'($urandom));
    cycles(25);
    @(negedge clk);
    rst_n = 1'b0;
    fabric_reset();
    core_reset();
    rel_todo.delete();
    rel_sent.delete();
    rel_berr_exp.delete();
    inv_todo.delete();
    inv_sent.delete();
    rpl_resps.delete();
    cycles(2);
    if (main_arready || main_awready || main_wready || main_ret_ready || fab_rready ||
        fab_bready || fab_inv_ready || stg_rel_ready || !main_halt || !chk_halt)
      fail("a ready is high or halt is low in reset");
    if (stg_fabric_idle !== 1'b1) fail("fabric idle low in reset");
    // Every port carries a request in the first cycle out of reset
    read(4'd1, 40'h00_0eee_0000, 8'd3);
    aw_todo.push_back('{4'd11, 40'h00_f000_0500, RDD_AMO_XOR, 1'b0, {4{32'h9}}, 16'hffff});
    sp_rresp[11] = 2'b00;
    sp_bresp[11] = 2'b00;
    inv_todo.push_back(34'h1_2345_6789);
    rel_todo.push_back('{36'h0_0005_0000, 128'h3, 16'hffff, 1'b0});
    irq_lines = 16'hA5A5;
    @(negedge clk);
    rst_n = 1'b1;
    drain("first accesses after reset", 2000);
    cycles(20);
    if (main_irq !== 16'hA5A5 || chk_irq !== 16'hA5A5) fail("interrupt lines not delivered");
    if (rpl_resps.size() != 1) fail("atomic after reset did not complete");

    cycles(20);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #100000000;
    $display("TEST FAILED: global timeout");
    $finish;
  end

endmodule
