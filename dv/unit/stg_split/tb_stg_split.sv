// Unit testbench of rdd_stg in split mode and across both switches
module tb_stg_split;

  `include "rdd_defs.vh"

  localparam int Main = 0;
  localparam int Chk = 1;

  // Clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned now = 0;
  int errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // ---------------------------------------------------------------------
  // DUT ports
  // ---------------------------------------------------------------------
  logic [1:0] main_ret_valid = 2'b00, chk_ret_valid = 2'b00;
  logic [127:0] main_ret_pc = '0, chk_ret_pc = '0, main_ret_value = '0, chk_ret_value = '0;
  logic [127:0] main_ret_st_data = '0, chk_ret_st_data = '0;
  logic [3:0] main_ret_dst_class = '0, chk_ret_dst_class = '0;
  logic [9:0] main_ret_dst_index = '0, chk_ret_dst_index = '0;
  logic [1:0] main_ret_store = '0, chk_ret_store = '0;
  logic [79:0] main_ret_st_addr = '0, chk_ret_st_addr = '0;
  logic [15:0] main_ret_st_mask = '0, chk_ret_st_mask = '0;
  logic [13:0] main_ret_flags = '0, chk_ret_flags = '0;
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
  wire [15:0] fab_wstrb;
  logic fab_bvalid, fab_rvalid, fab_rlast;
  wire fab_bready, fab_rready;
  logic [5:0] fab_bid, fab_rid;
  logic [1:0] fab_bresp, fab_rresp;
  logic [127:0] fab_rdata;
  logic fab_inv_valid;
  wire fab_inv_ready;
  logic [33:0] fab_inv_addr;
  logic [1:0] fab_inv_core;
  logic [15:0] irq_lines = '0;

  wire [511:0] stg_main_rec_r1, stg_chk_rec_r1, stg_third_rec_r1;
  wire [288:0] stg_cmp_main_h2, stg_cmp_chk, stg_cmp_third;
  // The comparator reports no difference: split mode, and lockstep with an exact checker copy
  logic [6:0] cmp_mismatch_q = '0;
  logic [6:0] cmp_main_out_q = '0;
  logic sig_cmp_valid = 1'b0, sig_cmp_mismatch = 1'b0, sig_cmp_test = 1'b0;
  logic [1:0] sig_cmp_vote = RDD_VOTE_EQUAL;
  wire stg_main_halt_ack_q, stg_chk_halt_ack_q, stg_third_halt_ack_q;
  wire stg_main_restore_ack_q, stg_chk_restore_ack_q, stg_third_restore_ack_q;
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
  logic vsb_lookup_hit, vsb_chk_lookup_hit;
  logic vsb_rel_valid, vsb_rel_device, vsb_rel_core;
  logic [35:0] vsb_rel_addr;
  logic [127:0] vsb_rel_data;
  logic [15:0] vsb_rel_strb;
  wire stg_rel_ready, stg_rel_bvalid, stg_rel_berr, stg_rel_bvalid_chk, stg_rel_berr_chk;
  logic vsb_fence_hold = 1'b0, vsb_chk_fence_hold = 1'b0;
  logic vsb_drained, vsb_chk_drained;
  logic vsb_space_ok = 1'b1, vsb_chk_space_ok = 1'b1, rcm_slot_ok = 1'b1, ivl_tag_room = 1'b1;
  wire stg_rpl_req_valid, stg_rpl_issue, stg_rpl_resp_valid;
  wire [196:0] stg_rpl_req;
  wire [131:0] stg_rpl_resp;
  logic rpl_ans_valid = 1'b0, rpl_ans_match = 1'b0, rpl_replay_pending = 1'b0, rpl_full = 1'b0;
  logic [131:0] rpl_ans_resp = '0;
  logic ivl_special_ok = 1'b1;
  logic rbk_halt_req = 1'b0, rbk_dc_inv = 1'b0, rbk_resume = 1'b0, rbk_resume_excl = 1'b0;
  logic rbk_busy = 1'b0, rbk_discard = 1'b0;
  logic [1:0] rbk_rst_we = '0;
  logic [3:0] rbk_rst_class = '0;
  logic [9:0] rbk_rst_index = '0;
  logic [127:0] rbk_rst_value = '0;
  logic [63:0] rbk_resume_pc = '0, rbk_chk_resume_pc = '0;
  logic rbk_split_q = 1'b0, rbk_switch_busy = 1'b0, err_switch_start = 1'b0;
  logic err_uncorr = 1'b0, err_resync_start = 1'b0, stc_st_active = 1'b0;
  logic stc_ret_hold = 1'b0;

  rdd_stg u_stg (.*);

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", now, msg);
  endtask

  function automatic logic [127:0] mem_data(input logic [39:0] addr);
    return {addr ^ 40'h3C_3C3C_3C3C, 24'hBADA55, addr, addr[23:0] ^ 24'h654321};
  endfunction

  // ---------------------------------------------------------------------
  // Core models, index Main and Chk. The checker model drives its own
  // ports in split mode, and in lockstep the checker ports carry the main
  // core's outputs of two cycles earlier.
  // ---------------------------------------------------------------------
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [3:0]  cache;
  } ar_t;

  typedef struct {
    logic [3:0]   id;
    logic [39:0]  addr;
    logic [3:0]   user;
    logic         lock;
    logic [127:0] wdata;
    logic [15:0]  wstrb;
  } aw_t;

  typedef struct {
    logic [39:0] addr;
    logic [7:0]  len;
    int          beat;
  } rexp_t;

  ar_t ar_todo[2][$];
  aw_t aw_todo[2][$];
  rexp_t rexp[2][16][$];
  logic [1:0] bexp[2][16][$];
  logic [33:0] inv_exp[2][$];
  int r_lasts[2] = '{0, 0};
  int b_seen[2] = '{0, 0};
  int inv_seen[2] = '{0, 0};
  int rready_pct[2] = '{70, 70};
  int inv_ready_pct[2] = '{60, 60};
  logic halted[2] = '{1'b0, 1'b0};
  logic halt_prev[2] = '{1'b1, 1'b1};
  logic aw_done[2] = '{1'b0, 1'b0};
  logic w_done[2] = '{1'b0, 1'b0};
  // Requests a core handed to the block, for the fabric-side checks
  ar_t ar_given[2][$];
  aw_t aw_given[2][$];

  // Own outputs of each core model
  logic m_arvalid[2], m_awvalid[2], m_wvalid[2], m_rready[2], m_bready[2], m_inv_ready[2];
  ar_t m_ar[2];
  aw_t m_aw[2];

  // Port inputs as each core sees them
  wire p_arready[2] = '{main_arready, chk_arready};
  wire p_awready[2] = '{main_awready, chk_awready};
  wire p_wready[2] = '{main_wready, chk_wready};
  wire p_rvalid[2] = '{main_rvalid, chk_rvalid};
  wire [3:0] p_rid[2] = '{main_rid, chk_rid};
  wire [127:0] p_rdata[2] = '{main_rdata, chk_rdata};
  wire [1:0] p_rresp[2] = '{main_rresp, chk_rresp};
  wire p_rlast[2] = '{main_rlast, chk_rlast};
  wire p_bvalid[2] = '{main_bvalid, chk_bvalid};
  wire [3:0] p_bid[2] = '{main_bid, chk_bid};
  wire [1:0] p_bresp[2] = '{main_bresp, chk_bresp};
  wire p_inv_valid[2] = '{main_inv_valid, chk_inv_valid};
  wire [33:0] p_inv_addr[2] = '{main_inv_addr, chk_inv_addr};
  wire p_halt[2] = '{main_halt, chk_halt};

  // A core model is live when it drives its own ports
  function automatic logic live(input int c);
    return (c == Main) || rbk_split_q;
  endfunction

  task automatic core_clear(input int c);
    ar_todo[c].delete();
    aw_todo[c].delete();
    for (int i = 0; i < 16; i++) begin
      rexp[c][i].delete();
      bexp[c][i].delete();
    end
  endtask

  for (genvar c = 0; c < 2; c++) begin : g_core
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        m_arvalid[c] <= 1'b0;
        m_awvalid[c] <= 1'b0;
        m_wvalid[c] <= 1'b0;
        m_rready[c] <= 1'b0;
        m_bready[c] <= 1'b0;
        m_inv_ready[c] <= 1'b0;
        halted[c] <= 1'b0;
        halt_prev[c] <= 1'b1;
        aw_done[c] <= 1'b0;
        w_done[c] <= 1'b0;
      end else if (live(c)) begin
        halt_prev[c] <= p_halt[c];
        if (p_halt[c] && !halt_prev[c]) begin
          halted[c] <= 1'b1;
          core_clear(c);
        end else if (!p_halt[c]) begin
          halted[c] <= 1'b0;
        end

        // AR
        if (m_arvalid[c] && p_arready[c]) begin
          automatic ar_t a = ar_todo[c].pop_front();
          rexp[c][a.id].push_back('{a.addr, a.len, 0});
          ar_given[c].push_back(a);
        end
        if (halted[c] || (p_halt[c] && !halt_prev[c]) || ar_todo[c].size() == 0) begin
          m_arvalid[c] <= 1'b0;
        end else begin
          m_arvalid[c] <= 1'b1;
          m_ar[c] <= ar_todo[c][0];
        end

        // AW and W of one special write
        begin
          automatic logic aw_now = aw_done[c] | (m_awvalid[c] & p_awready[c]);
          automatic logic w_now = w_done[c] | (m_wvalid[c] & p_wready[c]);
          if (aw_todo[c].size() > 0 && aw_now && w_now) begin
            automatic aw_t a = aw_todo[c].pop_front();
            if (a.user != RDD_AMO_NONE) rexp[c][a.id].push_back('{a.addr, 8'd0, 0});
            bexp[c][a.id].push_back((a.user == RDD_AMO_NONE) ? 2'b01 : 2'b00);
            aw_given[c].push_back(a);
            aw_now = 1'b0;
            w_now  = 1'b0;
          end
          aw_done[c] <= aw_now;
          w_done[c]  <= w_now;
          if (halted[c] || (p_halt[c] && !halt_prev[c]) || aw_todo[c].size() == 0) begin
            m_awvalid[c] <= 1'b0;
            m_wvalid[c] <= 1'b0;
            aw_done[c] <= 1'b0;
            w_done[c] <= 1'b0;
          end else begin
            m_awvalid[c] <= !aw_now;
            m_wvalid[c]  <= !w_now;
            m_aw[c]      <= aw_todo[c][0];
          end
        end

        // R, with rready high while halted so that a leaked response is seen
        if (p_rvalid[c] && m_rready[c]) begin
          if (rexp[c][p_rid[c]].size() == 0) begin
            fail($sformatf("core %0d got an unexpected R beat, id %0d", c, p_rid[c]));
          end else begin
            automatic rexp_t e = rexp[c][p_rid[c]][0];
            if (p_rdata[c] !== mem_data(e.addr + 40'(e.beat * 16)))
              fail($sformatf("core %0d R data id %0d addr %h beat %0d wrong", c, p_rid[c], e.addr,
                             e.beat));
            if (p_rresp[c] !== 2'b00) fail("R resp wrong");
            if (p_rlast[c] !== (e.beat == int'(e.len))) fail("R last wrong");
            if (e.beat == int'(e.len)) begin
              void'(rexp[c][p_rid[c]].pop_front());
              r_lasts[c]++;
            end else begin
              rexp[c][p_rid[c]][0].beat = e.beat + 1;
            end
          end
        end
        m_rready[c] <= halted[c] ? 1'b1 : (($urandom % 100) < rready_pct[c]);

        if (p_bvalid[c] && m_bready[c]) begin
          b_seen[c]++;
          if (bexp[c][p_bid[c]].size() == 0)
            fail($sformatf("core %0d got an unexpected B, id %0d", c, p_bid[c]));
          else if (bexp[c][p_bid[c]].pop_front() !== p_bresp[c])
            fail($sformatf("core %0d B resp wrong", c));
        end
        m_bready[c] <= halted[c] ? 1'b1 : (($urandom % 100) < 70);

        // Invalidations
        if (p_inv_valid[c] && m_inv_ready[c]) begin
          inv_seen[c]++;
          if (inv_exp[c].size() == 0)
            fail($sformatf("core %0d got an unexpected invalidation %h", c, p_inv_addr[c]));
          else if (inv_exp[c].pop_front() !== p_inv_addr[c])
            fail($sformatf("core %0d invalidation address wrong", c));
        end
        m_inv_ready[c] <= ($urandom % 100) < inv_ready_pct[c];
      end else begin
        // The checker model rests in lockstep
        m_arvalid[c] <= 1'b0;
        m_awvalid[c] <= 1'b0;
        m_wvalid[c] <= 1'b0;
        aw_done[c] <= 1'b0;
        w_done[c] <= 1'b0;
        halted[c] <= p_halt[c];
        halt_prev[c] <= p_halt[c];
      end
    end
  end

  // Main core ports
  always_comb begin
    main_arvalid = m_arvalid[Main];
    main_arid = m_ar[Main].id;
    main_araddr = m_ar[Main].addr;
    main_arlen = m_ar[Main].len;
    main_arsize = 3'd4;
    main_arburst = 2'b01;
    main_arlock = 1'b0;
    main_arcache = m_ar[Main].cache;
    main_arprot = 3'b000;
    main_awvalid = m_awvalid[Main];
    main_awid = m_aw[Main].id;
    main_awaddr = m_aw[Main].addr;
    main_awlen = 8'd0;
    main_awsize = 3'd3;
    main_awburst = 2'b01;
    main_awlock = m_aw[Main].lock;
    main_awcache = 4'b0011;
    main_awprot = 3'b000;
    main_awuser = m_aw[Main].user;
    main_wvalid = m_wvalid[Main];
    main_wdata = m_aw[Main].wdata;
    main_wstrb = m_aw[Main].wstrb;
    main_wlast = 1'b1;
    main_rready = m_rready[Main];
    main_bready = m_bready[Main];
    main_inv_ready = m_inv_ready[Main];
  end

  // Checker ports: the main core's outputs of two cycles earlier in lockstep
  localparam int CoreOutW = 66 + 70 + 146 + 5;
  wire [CoreOutW-1:0] main_out = {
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
    main_rready,
    main_bready,
    main_inv_ready,
    main_halt_ack,
    main_restore_ack
  };
  logic [CoreOutW-1:0] out_d1, out_d2;
  logic own_halt_ack, own_restore_ack;
  logic main_ack_q, main_restore_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_d1 <= '0;
      out_d2 <= '0;
      main_ack_q <= 1'b0;
      main_restore_q <= 1'b0;
      own_halt_ack <= 1'b0;
      own_restore_ack <= 1'b0;
    end else begin
      out_d1 <= main_out;
      out_d2 <= out_d1;
      main_ack_q <= main_halt;
      main_restore_q <= main_resume;
      own_halt_ack <= chk_halt;
      own_restore_ack <= chk_resume;
    end
  end

  assign main_halt_ack = main_ack_q;
  assign main_restore_ack = main_restore_q;

  always_comb begin
    if (rbk_split_q) begin
      chk_arvalid = m_arvalid[Chk];
      chk_arid = m_ar[Chk].id;
      chk_araddr = m_ar[Chk].addr;
      chk_arlen = m_ar[Chk].len;
      chk_arsize = 3'd4;
      chk_arburst = 2'b01;
      chk_arlock = 1'b0;
      chk_arcache = m_ar[Chk].cache;
      chk_arprot = 3'b000;
      chk_awvalid = m_awvalid[Chk];
      chk_awid = m_aw[Chk].id;
      chk_awaddr = m_aw[Chk].addr;
      chk_awlen = 8'd0;
      chk_awsize = 3'd3;
      chk_awburst = 2'b01;
      chk_awlock = m_aw[Chk].lock;
      chk_awcache = 4'b0011;
      chk_awprot = 3'b000;
      chk_awuser = m_aw[Chk].user;
      chk_wvalid = m_wvalid[Chk];
      chk_wdata = m_aw[Chk].wdata;
      chk_wstrb = m_aw[Chk].wstrb;
      chk_wlast = 1'b1;
      chk_rready = m_rready[Chk];
      chk_bready = m_bready[Chk];
      chk_inv_ready = m_inv_ready[Chk];
      chk_halt_ack = own_halt_ack;
      chk_restore_ack = own_restore_ack;
    end else begin
      {chk_arvalid, chk_arid, chk_araddr, chk_arlen, chk_arsize, chk_arburst, chk_arlock,
       chk_arcache, chk_arprot, chk_awvalid, chk_awid, chk_awaddr, chk_awlen, chk_awsize,
       chk_awburst, chk_awlock, chk_awcache, chk_awprot, chk_awuser, chk_wvalid, chk_wdata,
       chk_wstrb, chk_wlast, chk_rready, chk_bready, chk_inv_ready, chk_halt_ack,
       chk_restore_ack} = out_d2;
    end
  end

  // ---------------------------------------------------------------------
  // Fabric model: per-ID order, random latency and interleaving across IDs
  // ---------------------------------------------------------------------
  typedef struct {
    logic [39:0] addr;
    logic [7:0] len;
    int beat;
    int unsigned ready_at;
  } rjob_t;
  typedef struct {
    logic [1:0]  resp;
    int unsigned ready_at;
    logic        hold;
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

  rjob_t rjobs[64][$];
  bjob_t bjobs[64][$];
  fab_aw_t fab_aw_q[$];
  fab_w_t fab_w_q[$];
  int lat_min = 1;
  int lat_span = 12;
  int ready_pct = 70;
  // Write responses of checker stores wait for an invalidation of the main core
  logic hold_chk_store_b = 1'b0;
  int fab_ar_count[2] = '{0, 0};
  int fab_aw_count[2] = '{0, 0};
  int fab_store_count[2] = '{0, 0};
  int unsigned last_ar_at[2] = '{0, 0};
  int unsigned last_b_at[2] = '{0, 0};
  int unsigned last_store_b_at[2] = '{0, 0};
  int unsigned last_r_at[2] = '{0, 0};
  int unsigned special_ar_at[2] = '{0, 0};
  logic [39:0] err_addr = 40'hEE_EEEE_EEE0;
  typedef struct {
    logic [39:0]  addr;
    logic [127:0] data;
    logic [15:0]  strb;
  } store_t;
  store_t stores_seen[2][$];

  function automatic int outstanding_core();
    int n = 0;
    for (int i = 0; i < 32; i++) n += rjobs[i].size() + bjobs[i].size();
    return n;
  endfunction

  function automatic int unsigned latency();
    return now + lat_min + ($urandom % lat_span);
  endfunction

  task automatic fabric_clear();
    for (int i = 0; i < 64; i++) begin
      rjobs[i].delete();
      bjobs[i].delete();
    end
    fab_aw_q.delete();
    fab_w_q.delete();
  endtask

  task automatic match_ar(input int c, input logic [3:0] id, input logic [39:0] addr,
                          input logic [7:0] len);
    int found = -1;
    foreach (ar_given[c][i])
    if (found < 0 && ar_given[c][i].id == id && ar_given[c][i].addr == addr &&
        ar_given[c][i].len == len)
      found = i;
    if (found < 0) fail($sformatf("fabric read %h with core bit %0d matches no read of it", addr, c));
    else ar_given[c].delete(found);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_arready <= 1'b0;
      fab_awready <= 1'b0;
      fab_wready  <= 1'b0;
      fab_rvalid  <= 1'b0;
      fab_bvalid  <= 1'b0;
      fabric_clear();
    end else begin
      // AR
      if (fab_arvalid && fab_arready) begin
        automatic int c = fab_arid[4];
        if (fab_arid[5]) fail("fabric read with the store bit");
        if (c == Chk && !rbk_split_q) fail("checker read on the fabric in lockstep");
        rjobs[fab_arid].push_back('{fab_araddr, fab_arlen, 0, latency()});
        match_ar(c, fab_arid[3:0], fab_araddr, fab_arlen);
        fab_ar_count[c]++;
        last_ar_at[c] = now;
        if (!fab_arcache[1]) special_ar_at[c] = now;
      end
      fab_arready <= ($urandom % 100) < ready_pct;

      // AW and W, paired in order
      if (fab_awvalid && fab_awready) begin
        fab_aw_q.push_back('{fab_awid, fab_awaddr, fab_awcache, fab_awuser, fab_awlock});
        if (fab_awid[5]) begin
          if (fab_awid[3:0] != 4'd0 || fab_awsize != 3'd4 || fab_awlen != 8'd0 || fab_awlock)
            fail("store AW attributes wrong");
          fab_store_count[fab_awid[4]]++;
        end else begin
          fab_aw_count[fab_awid[4]]++;
        end
        if (fab_awid[4] && !rbk_split_q) fail("checker write on the fabric in lockstep");
      end
      if (fab_wvalid && fab_wready) begin
        fab_w_q.push_back('{fab_wdata, fab_wstrb});
        if (!fab_wlast) fail("W beat without WLAST");
      end
      if (fab_aw_q.size() > 0 && fab_w_q.size() > 0) begin
        automatic fab_aw_t a = fab_aw_q.pop_front();
        automatic fab_w_t w = fab_w_q.pop_front();
        if (a.id[5]) begin
          stores_seen[a.id[4]].push_back('{a.addr, w.data, w.strb});
          bjobs[a.id].push_back('{(a.addr == err_addr) ? 2'b10 : 2'b00, latency(),
                                  hold_chk_store_b && a.id[4]});
        end else begin
          automatic int c = a.id[4];
          automatic int found = -1;
          foreach (aw_given[c][i])
          if (found < 0 && aw_given[c][i].id == a.id[3:0] && aw_given[c][i].addr == a.addr &&
              aw_given[c][i].wdata == w.data)
            found = i;
          if (found < 0) fail($sformatf("fabric write %h matches no special write", a.addr));
          else aw_given[c].delete(found);
          if (a.user != RDD_AMO_NONE) begin
            rjobs[a.id].push_back('{a.addr, 8'd0, 0, latency()});
            bjobs[a.id].push_back('{2'b00, latency(), 1'b0});
          end else begin
            bjobs[a.id].push_back('{2'b01, latency(), 1'b0});
          end
        end
      end
      fab_awready <= ($urandom % 100) < ready_pct;
      fab_wready  <= ($urandom % 100) < ready_pct;

      // R, any ID with a due beat, in order within the ID
      if (fab_rvalid && fab_rready) begin
        if (!fab_rid[5] && fab_rlast) last_r_at[fab_rid[4]] = now;
        if (fab_rlast) void'(rjobs[fab_rid].pop_front());
        else rjobs[fab_rid][0].beat++;
      end
      if (!fab_rvalid || fab_rready) begin
        automatic int pick = -1;
        automatic int start = $urandom % 64;
        for (int k = 0; k < 64; k++) begin
          automatic int id = (start + k) % 64;
          if (pick < 0 && rjobs[id].size() > 0 && now >= rjobs[id][0].ready_at) pick = id;
        end
        // A burst in flight keeps its ID now and then, so both orders occur
        if (fab_rvalid && !fab_rlast && ($urandom % 2) == 0 && rjobs[fab_rid].size() > 0)
          pick = fab_rid;
        if (pick >= 0 && ($urandom % 100) < ready_pct) begin
          automatic rjob_t j = rjobs[pick][0];
          fab_rvalid <= 1'b1;
          fab_rid <= 6'(pick);
          fab_rdata <= mem_data(j.addr + 40'(j.beat * 16));
          fab_rresp <= 2'b00;
          fab_rlast <= (j.beat == int'(j.len));
        end else begin
          fab_rvalid <= 1'b0;
        end
      end

      // B, any ID with a due response
      if (fab_bvalid && fab_bready) begin
        void'(bjobs[fab_bid].pop_front());
        last_b_at[fab_bid[4]] = now;
        if (fab_bid[5]) last_store_b_at[fab_bid[4]] = now;
      end
      if (fab_inv_valid && fab_inv_ready && fab_inv_core[0]) begin
        for (int i = 0; i < 64; i++)
        foreach (bjobs[i][k]) bjobs[i][k].hold = 1'b0;
      end
      if (!fab_bvalid || fab_bready) begin
        automatic int pick = -1;
        automatic int start = $urandom % 64;
        for (int k = 0; k < 64; k++) begin
          automatic int id = (start + k) % 64;
          if (pick < 0 && bjobs[id].size() > 0 && now >= bjobs[id][0].ready_at &&
              !bjobs[id][0].hold)
            pick = id;
        end
        if (pick >= 0 && ($urandom % 100) < ready_pct) begin
          fab_bvalid <= 1'b1;
          fab_bid <= 6'(pick);
          fab_bresp <= bjobs[pick][0].resp;
        end else begin
          fab_bvalid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Store buffer, replay log and invalidation stubs
  // ---------------------------------------------------------------------
  typedef struct {
    logic [35:0]  gran;
    logic [127:0] data;
    logic [15:0]  strb;
    logic         core;
  } rel_t;
  rel_t rel_todo[$];
  rel_t rel_sent[2][$];
  rel_t rel_wait[2][$];
  int rel_b_seen[2] = '{0, 0};
  logic [33:0] hit_lines[2][$];
  typedef struct {
    logic [33:0] addr;
    logic [1:0]  mask;
  } inv_t;
  inv_t inv_todo[$];
  int inv_taken = 0;
  logic busy_q = 1'b0;
  int rpl_reqs = 0;
  int rpl_issues = 0;
  int rpl_resps = 0;

  function automatic logic line_hit(input int c, input logic [33:0] line);
    foreach (hit_lines[c][i]) if (hit_lines[c][i] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int stores_pending(input int c);
    int n = rel_wait[c].size();
    foreach (rel_todo[i]) if (rel_todo[i].core == c) n++;
    return n;
  endfunction

  assign vsb_lookup_hit = line_hit(Main, stg_lookup_line);
  assign vsb_chk_lookup_hit = line_hit(Chk, stg_chk_lookup_line);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vsb_rel_valid <= 1'b0;
      fab_inv_valid <= 1'b0;
      fab_inv_core <= 2'b00;
      vsb_drained <= 1'b1;
      vsb_chk_drained <= 1'b1;
    end else begin
      // Released stores of both cores in one stream
      if (vsb_rel_valid && stg_rel_ready) begin
        automatic rel_t r = rel_todo.pop_front();
        rel_sent[r.core].push_back(r);
        rel_wait[r.core].push_back(r);
      end
      if (rel_todo.size() > 0) begin
        vsb_rel_valid  <= 1'b1;
        vsb_rel_addr   <= rel_todo[0].gran;
        vsb_rel_data   <= rel_todo[0].data;
        vsb_rel_strb   <= rel_todo[0].strb;
        vsb_rel_device <= 1'b0;
        vsb_rel_core   <= rel_todo[0].core;
      end else begin
        vsb_rel_valid <= 1'b0;
      end
      if (stg_rel_bvalid) begin
        rel_b_seen[Main]++;
        if (rel_wait[Main].size() == 0) fail("main store response with no main store out");
        else if (({rel_wait[Main].pop_front().gran, 4'h0} == err_addr) !== stg_rel_berr)
          fail("main store write error flag wrong");
      end else if (stg_rel_berr) fail("stg_rel_berr without a response");
      if (stg_rel_bvalid_chk) begin
        rel_b_seen[Chk]++;
        if (rel_wait[Chk].size() == 0) fail("checker store response with no checker store out");
        else if (({rel_wait[Chk].pop_front().gran, 4'h0} == err_addr) !== stg_rel_berr_chk)
          fail("checker store write error flag wrong");
      end else if (stg_rel_berr_chk) fail("stg_rel_berr_chk without a response");
      vsb_drained <= stores_pending(Main) == 0;
      vsb_chk_drained <= stores_pending(Chk) == 0;

      // Fabric invalidations with their core mask
      if (fab_inv_valid && fab_inv_ready) begin
        automatic inv_t v = inv_todo.pop_front();
        inv_taken++;
        if (err_switch_start || rbk_switch_busy) begin
          // Taken and dropped
        end else if (!rbk_split_q) begin
          inv_exp[Main].push_back(v.addr);
        end else begin
          if (v.mask[0]) inv_exp[Main].push_back(v.addr);
          if (v.mask[1]) inv_exp[Chk].push_back(v.addr);
        end
      end
      // A switch drops what its start finds on the way to the cores. The
      // cores see nothing from S+1, so the list is cleared at the end of S+1.
      busy_q <= rbk_switch_busy;
      if (rbk_switch_busy && !busy_q) begin
        inv_exp[Main].delete();
        inv_exp[Chk].delete();
      end
      if (!fab_inv_valid || fab_inv_ready) begin
        if (inv_todo.size() > 0 && ($urandom % 100) < 60) begin
          fab_inv_valid <= 1'b1;
          fab_inv_addr  <= inv_todo[0].addr;
          fab_inv_core  <= inv_todo[0].mask;
        end else begin
          fab_inv_valid <= 1'b0;
        end
      end

      // Replay log: never answers, counts what the main core's specials show it
      if (stg_rpl_req_valid) rpl_reqs++;
      if (stg_rpl_issue) rpl_issues++;
      if (stg_rpl_resp_valid) rpl_resps++;
    end
  end

  // ---------------------------------------------------------------------
  // Continuous checks
  // ---------------------------------------------------------------------
  // Fabric side: stores of each core in its own order, and stg_core_idle
  logic core_idle_seen = 1'b0;
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < 2; c++) begin
        while (stores_seen[c].size() > 0) begin
          automatic store_t s = stores_seen[c].pop_front();
          if (rel_sent[c].size() == 0) fail($sformatf("store of core %0d on the fabric unasked", c));
          else begin
            automatic rel_t r = rel_sent[c].pop_front();
            if (s.addr != {r.gran, 4'h0} || s.data != r.data || s.strb != r.strb)
              fail($sformatf("store of core %0d out of order or altered", c));
          end
        end
      end
      if (stg_core_idle && (outstanding_core() != 0 || (fab_arvalid && !fab_arid[5]) ||
                            (fab_awvalid && !fab_awid[5])))
        fail("stg_core_idle high with a core request outstanding");
      if (stg_core_idle) core_idle_seen = 1'b1;
    end
  end

  // Bundle fields of the checker in split mode against one register of their terms
  logic chk_ready_model_d1, chk_drained_d1;
  logic [15:0] irq_d1, irq_d2;
  logic [63:0] chk_pc_d1;
  logic split_d1;
  always @(posedge clk) begin
    chk_ready_model_d1 <= vsb_chk_space_ok & !rbk_halt_req & !rbk_busy & !err_uncorr;
    chk_drained_d1 <= vsb_chk_drained;
    irq_d1 <= irq_lines;
    irq_d2 <= irq_d1;
    chk_pc_d1 <= rbk_chk_resume_pc;
    split_d1 <= rbk_split_q;
    if (rst_n && rbk_split_q && split_d1) begin
      if (chk_ret_ready !== chk_ready_model_d1) fail("chk_ret_ready differs from its own terms");
      if (chk_st_drained !== chk_drained_d1) fail("chk_st_drained differs from vsb_chk_drained");
      if (chk_irq !== irq_d2) fail("chk_irq differs from the interrupt lines");
      if (chk_resume && chk_resume_pc !== chk_pc_d1) fail("chk_resume_pc is not the split PC");
    end
  end

  // ---------------------------------------------------------------------
  // Sequence helpers
  // ---------------------------------------------------------------------
  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic int expected_left(input int c);
    int n = ar_todo[c].size() + aw_todo[c].size();
    for (int i = 0; i < 16; i++) n += rexp[c][i].size() + bexp[c][i].size();
    return n;
  endfunction

  task automatic drain(input string what, input int limit);
    int n = 0;
    while (expected_left(Main) != 0 || expected_left(Chk) != 0 || rel_todo.size() != 0 ||
           rel_wait[Main].size() != 0 || rel_wait[Chk].size() != 0 || inv_todo.size() != 0 ||
           inv_exp[Main].size() != 0 || (rbk_split_q && inv_exp[Chk].size() != 0)) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf("%s did not complete: main %0d, checker %0d left, %0d stores, %0d invs",
                       what, expected_left(Main), expected_left(Chk), rel_todo.size(),
                       inv_todo.size()));
        return;
      end
    end
  endtask

  task automatic read(input int c, input logic [3:0] id, input logic [39:0] addr,
                      input logic [7:0] len);
    ar_todo[c].push_back('{id, addr, len, 4'b0011});
  endtask

  task automatic device_read(input int c, input logic [3:0] id, input logic [39:0] addr);
    ar_todo[c].push_back('{id, addr, 8'd0, 4'b0000});
  endtask

  task automatic store(input int c, input logic [39:0] addr);
    rel_todo.push_back('{addr[39:4], {4{$urandom}}, 16'($urandom) | 16'h1, 1'(c)});
  endtask

  // What rdd_rbk does for a switch, shortened: halt from S, a discard, the
  // drain wait, the mode change at the end of D and a resume
  int unsigned switch_s, switch_r;
  task automatic switch_mode(input logic to_split, input int limit);
    int n = 0;
    @(negedge clk);
    switch_s = now;
    err_switch_start = 1'b1;
    rbk_halt_req = 1'b1;
    @(negedge clk);
    err_switch_start = 1'b0;
    rbk_switch_busy = 1'b1;
    rbk_busy = 1'b1;
    while (!(stg_main_halt_ack_q && stg_chk_halt_ack_q && (to_split || stg_core_idle)) &&
           n < limit) begin
      @(negedge clk);
      n++;
    end
    rbk_discard = 1'b1;
    @(negedge clk);
    rbk_discard = 1'b0;
    while ((stores_pending(Main) != 0 || stores_pending(Chk) != 0 || !stg_fabric_idle) &&
           n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) fail($sformatf("switch to %0d stuck before its mode change", to_split));
    @(negedge clk);
    rbk_split_q = to_split;
    // Restore writes, then resume
    rbk_dc_inv = 1'b1;
    @(negedge clk);
    rbk_dc_inv = 1'b0;
    for (int i = 0; i < 4; i++) begin
      rbk_rst_we = 2'b11;
      rbk_rst_class = 4'($urandom);
      rbk_rst_index = 10'($urandom);
      rbk_rst_value = {4{$urandom}};
      @(negedge clk);
    end
    rbk_rst_we = 2'b00;
    rbk_resume = 1'b1;
    rbk_resume_excl = 1'b1;
    rbk_resume_pc = {2{$urandom}};
    rbk_chk_resume_pc = {2{$urandom}};
    rbk_halt_req = 1'b0;
    switch_r = now;
    @(negedge clk);
    rbk_resume = 1'b0;
    rbk_resume_excl = 1'b0;
    rbk_switch_busy = 1'b0;
    rbk_busy = 1'b0;
    cycles(4);
  endtask

  // ---------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------
  initial begin
    #1 rst_n = 1'b0;
    cycles(4);
    rst_n = 1'b1;
    cycles(6);

    // Lockstep: the mask is ignored and every invalidation reaches the main core
    $display("[%0d] lockstep invalidations with every mask", now);
    for (int i = 0; i < 24; i++) inv_todo.push_back('{34'($urandom), 2'(i % 4)});
    for (int i = 0; i < 6; i++) read(Main, 4'(i), {20'h00110, 14'($urandom), 6'h0}, 8'd1);
    drain("lockstep invalidations", 2000);
    if (inv_seen[Main] != 24) fail($sformatf("%0d lockstep invalidations seen", inv_seen[Main]));

    // Into split mode, with invalidations arriving across the switch
    $display("[%0d] switch to split", now);
    for (int i = 0; i < 12; i++) inv_todo.push_back('{34'($urandom), 2'b11});
    inv_ready_pct[Main] = 10;
    cycles(8);
    fork
      switch_mode(1'b1, 2000);
      begin
        // Invalidations are taken and dropped from S+1 to R
        @(posedge rbk_switch_busy);
        while (rbk_switch_busy) begin
          @(negedge clk);
          if (rbk_switch_busy && main_inv_valid) fail("main_inv_valid high during the switch");
          if (fab_inv_valid && !fab_inv_ready && rbk_switch_busy)
            fail("invalidation held off during the switch");
        end
      end
    join
    inv_ready_pct[Main] = 60;
    inv_todo.delete();
    cycles(10);
    if (!rbk_split_q) fail("mode did not change");

    // Both cores' reads interleaved, the same IDs on both, responses by ID bit 4
    $display("[%0d] both cores' reads interleaved", now);
    begin
      automatic int base_main = fab_ar_count[Main];
      automatic int base_chk = fab_ar_count[Chk];
      for (int i = 0; i < 60; i++) begin
        read(Main, 4'($urandom % 4), {20'h00120, 14'($urandom), 6'h0}, 8'(($urandom % 2) * 3));
        read(Chk, 4'($urandom % 4), {20'h00220, 14'($urandom), 6'h0}, 8'(($urandom % 2) * 3));
      end
      drain("interleaved reads", 5000);
      if (fab_ar_count[Main] != base_main + 60 || fab_ar_count[Chk] != base_chk + 60)
        fail("not every read of both cores reached the fabric once");
      if (ar_given[Main].size() != 0 || ar_given[Chk].size() != 0)
        fail("a read did not reach the fabric");
    end

    // Fair turns on the AR port while both cores have reads waiting
    $display("[%0d] fair turns on the read port", now);
    // A core whose read waits in its AR register sees at most one read of the
    // other core go first.
    begin
      automatic int waited[2] = '{0, 0};
      automatic int worst = 0;
      automatic int both = 0;
      ready_pct = 30;
      for (int i = 0; i < 40; i++) begin
        read(Main, 4'(i % 8), {20'h00130, 14'(i), 6'h0}, 8'd0);
        read(Chk, 4'(i % 8), {20'h00230, 14'(i), 6'h0}, 8'd0);
      end
      while (ar_todo[Main].size() != 0 || ar_todo[Chk].size() != 0 ||
             u_stg.u_fabric.ar_valid_q || u_stg.u_fabric.chk_ar_valid_q) begin
        automatic logic waiting[2];
        @(negedge clk);
        waiting[Main] = u_stg.u_fabric.ar_valid_q;
        waiting[Chk]  = u_stg.u_fabric.chk_ar_valid_q;
        if (waiting[Main] && waiting[Chk]) both++;
        for (int c = 0; c < 2; c++) if (!waiting[c]) waited[c] = 0;
        if (fab_arvalid && fab_arready) begin
          automatic int c = fab_arid[4];
          if (waiting[1-c]) waited[1-c]++;
          waited[c] = 0;
        end
        for (int c = 0; c < 2; c++) if (waited[c] > worst) worst = waited[c];
      end
      ready_pct = 70;
      drain("fair turns", 3000);
      if (worst > 1) fail($sformatf("a waiting read saw %0d reads of the other core go", worst));
      if (both < 20) fail("the read port was seldom wanted by both cores");
    end

    // Reads in lines with the own and the other core's buffered stores
    $display("[%0d] reads in lines with buffered stores of either core", now);
    begin
      automatic logic [39:0] main_line = 40'h00_0141_0040;
      automatic logic [39:0] chk_line = 40'h00_0241_0080;
      automatic int base_main = fab_ar_count[Main];
      automatic int base_chk = fab_ar_count[Chk];
      hit_lines[Main].push_back(main_line[39:6]);
      hit_lines[Chk].push_back(chk_line[39:6]);
      // Each core reads both lines: only its own store holds it
      read(Main, 4'd1, main_line, 8'd0);
      read(Chk, 4'd1, chk_line, 8'd0);
      cycles(40);
      if (fab_ar_count[Main] != base_main || fab_ar_count[Chk] != base_chk)
        fail("a read left while its own core's store held its line");
      if (!stg_read_held) fail("stg_read_held low while the main read waits");
      hit_lines[Main].delete();
      hit_lines[Chk].delete();
      drain("held reads", 1000);
      hit_lines[Main].push_back(chk_line[39:6]);
      hit_lines[Chk].push_back(main_line[39:6]);
      base_main = fab_ar_count[Main];
      base_chk  = fab_ar_count[Chk];
      read(Main, 4'd2, main_line, 8'd0);
      read(Chk, 4'd2, chk_line, 8'd0);
      cycles(40);
      if (fab_ar_count[Main] != base_main + 1 || fab_ar_count[Chk] != base_chk + 1)
        fail("a read waited on the other core's buffered store");
      hit_lines[Main].delete();
      hit_lines[Chk].delete();
      drain("reads beside the other core's stores", 1000);

      // Each core's fence holds only its own reads
      base_main = fab_ar_count[Main];
      base_chk = fab_ar_count[Chk];
      vsb_chk_fence_hold = 1'b1;
      read(Main, 4'd3, 40'h00_0142_0000, 8'd0);
      read(Chk, 4'd3, 40'h00_0242_0000, 8'd0);
      cycles(40);
      if (fab_ar_count[Main] != base_main + 1) fail("checker fence held a main read");
      if (fab_ar_count[Chk] != base_chk) fail("checker read left through its fence");
      vsb_chk_fence_hold = 1'b0;
      vsb_fence_hold = 1'b1;
      read(Main, 4'd4, 40'h00_0143_0000, 8'd0);
      read(Chk, 4'd4, 40'h00_0243_0000, 8'd0);
      cycles(40);
      if (fab_ar_count[Main] != base_main + 1) fail("main read left through its fence");
      if (fab_ar_count[Chk] != base_chk + 2) fail("main fence held a checker read");
      vsb_fence_hold = 1'b0;
      drain("fence holds", 1000);
    end

    // Released stores of both cores, write responses back in each core's order
    $display("[%0d] released stores of both cores", now);
    begin
      for (int i = 0; i < 40; i++) store(i % 3 == 0 ? Main : Chk, {20'h00150, 14'(i), 6'h0});
      store(Chk, err_addr);
      store(Main, err_addr);
      drain("released stores", 3000);
      cycles(10);
      if (rel_b_seen[Main] != 15 || rel_b_seen[Chk] != 27)
        fail($sformatf("store responses: %0d main, %0d checker", rel_b_seen[Main],
                       rel_b_seen[Chk]));
    end

    // A checker special waits for its own store responses and requests, and goes alone
    $display("[%0d] checker device read, atomic and exclusive store", now);
    begin
      automatic int unsigned store_b_before;
      automatic int base_chk = fab_ar_count[Chk];
      automatic int reqs_before = rpl_reqs;
      lat_min = 60;
      lat_span = 5;
      hold_chk_store_b = 1'b0;
      store(Chk, 40'h00_0260_0000);
      read(Chk, 4'd6, 40'h00_0261_0000, 8'd3);
      cycles(8);
      store_b_before = last_store_b_at[Chk];
      device_read(Chk, 4'd15, 40'h00_0F20_0010);
      read(Chk, 4'd7, 40'h00_0262_0000, 8'd0);
      // A main device read is not held by the checker's requests or stores
      device_read(Main, 4'd15, 40'h00_0F10_0010);
      while (special_ar_at[Chk] == 0 || fab_ar_count[Chk] < base_chk + 2) @(negedge clk);
      if (last_store_b_at[Chk] == store_b_before || last_store_b_at[Chk] > special_ar_at[Chk])
        fail("checker device read left before its store's write response");
      if (last_r_at[Chk] > special_ar_at[Chk])
        fail("checker device read left with its own read outstanding");
      if (special_ar_at[Main] == 0 || special_ar_at[Main] > last_r_at[Chk])
        fail("main device read waited on the checker's requests");
      while (fab_ar_count[Chk] < base_chk + 3) @(negedge clk);
      if (last_ar_at[Chk] < special_ar_at[Chk] + lat_min)
        fail("checker read left beside its outstanding device read");
      drain("checker device read", 3000);
      lat_min  = 1;
      lat_span = 12;
      if (rpl_reqs != reqs_before + 1) fail("checker special offered to the replay log");

      aw_todo[Chk].push_back('{4'd9, 40'h00_0F20_0100, RDD_AMO_ADD, 1'b0, {4{32'h1234_5678}},
                               16'h00ff});
      aw_todo[Chk].push_back('{4'd9, 40'h00_0F20_0200, RDD_AMO_NONE, 1'b1, {4{32'h9abc_def0}},
                               16'hff00});
      aw_todo[Main].push_back('{4'd9, 40'h00_0F10_0100, RDD_AMO_SWAP, 1'b0, {4{32'h0f0f_0f0f}},
                                16'hffff});
      for (int i = 0; i < 10; i++) store(Main, {20'h00170, 14'(i), 6'h0});
      for (int i = 0; i < 10; i++) store(Chk, {20'h00270, 14'(i), 6'h0});
      drain("atomics and exclusive stores", 4000);
      if (fab_aw_count[Chk] < 2) fail("checker special writes did not reach the fabric");
      if (rpl_reqs != reqs_before + 2) fail("checker special write offered to the replay log");
    end

    // The main core keeps its special waits in split mode
    $display("[%0d] main device read waits for ivl_special_ok", now);
    begin
      automatic int unsigned main_before = special_ar_at[Main];
      ivl_special_ok = 1'b0;
      device_read(Main, 4'd14, 40'h00_0F10_0020);
      device_read(Chk, 4'd14, 40'h00_0F20_0020);
      cycles(40);
      if (special_ar_at[Main] != main_before) fail("main device read left without ivl_special_ok");
      if (special_ar_at[Chk] < now - 40) fail("checker device read waited on ivl_special_ok");
      ivl_special_ok = 1'b1;
      drain("main special wait", 2000);
    end

    // Split mode invalidations, one core's full queue holding only its own
    $display("[%0d] split invalidations with every mask", now);
    begin
      automatic int seen_main = inv_seen[Main];
      automatic int seen_chk = inv_seen[Chk];
      for (int i = 0; i < 40; i++) inv_todo.push_back('{34'($urandom), 2'(i % 4)});
      drain("split invalidations", 3000);
      if (inv_seen[Main] != seen_main + 20 || inv_seen[Chk] != seen_chk + 20)
        fail($sformatf("split invalidations: %0d main, %0d checker", inv_seen[Main] - seen_main,
                       inv_seen[Chk] - seen_chk));
      // A full checker queue holds only invalidations that name the checker
      inv_ready_pct[Chk] = 0;
      for (int i = 0; i < 5; i++) inv_todo.push_back('{34'($urandom), 2'b10});
      cycles(40);
      if (inv_todo.size() != 0) fail("checker queue and register did not take five");
      inv_todo.push_back('{34'($urandom), 2'b01});
      inv_todo.push_back('{34'($urandom), 2'b00});
      cycles(40);
      if (inv_todo.size() != 0) fail("invalidation for the main core held by the checker queue");
      inv_todo.push_back('{34'($urandom), 2'b10});
      inv_todo.push_back('{34'($urandom), 2'b11});
      cycles(40);
      if (inv_todo.size() != 2 || !fab_inv_valid || fab_inv_ready || fab_inv_core != 2'b10)
        fail("invalidation for a full checker queue not held off");
      inv_ready_pct[Chk] = 60;
      drain("invalidations after the checker queue drained", 2000);
      // And a full main queue holds only those that name the main core
      inv_ready_pct[Main] = 0;
      for (int i = 0; i < 5; i++) inv_todo.push_back('{34'($urandom), 2'b01});
      cycles(40);
      if (inv_todo.size() != 0) fail("main queue and register did not take five");
      inv_todo.push_back('{34'($urandom), 2'b10});
      cycles(40);
      if (inv_todo.size() != 0 || inv_exp[Chk].size() != 0)
        fail("checker invalidation held by the main queue");
      inv_todo.push_back('{34'($urandom), 2'b11});
      cycles(40);
      if (inv_todo.size() != 1 || fab_inv_ready) fail("invalidation for a full main queue taken");
      inv_ready_pct[Main] = 60;
      drain("invalidations after the main queue drained", 2000);
    end

    // Checker bundle fields: no replay hold on its interrupts
    $display("[%0d] checker bundle fields", now);
    for (int i = 0; i < 100; i++) begin
      @(negedge clk);
      if (i % 7 == 0) irq_lines = 16'($urandom);
      if (i % 11 == 0) vsb_chk_space_ok = ($urandom % 3) != 0;
      if (i % 13 == 0) rpl_replay_pending = ($urandom % 2) != 0;
    end
    rpl_replay_pending = 1'b1;
    irq_lines = 16'h5AA5;
    cycles(4);
    if (main_irq !== 16'h0 || chk_irq !== 16'h5AA5) fail("replay hold not on the main core alone");
    rpl_replay_pending = 1'b0;
    vsb_chk_space_ok = 1'b1;

    // Switch back with the checker's read outstanding: its response is dropped
    // and the switch waits for it. S5: the fabric holds the checker's write
    // response until the halted main core's invalidation is taken.
    $display("[%0d] switch back with a held write response and a full main queue", now);
    begin
      automatic int unsigned chk_r_before;
      automatic int chk_b_before = rel_b_seen[Chk];
      inv_ready_pct[Main] = 0;
      for (int i = 0; i < 6; i++) inv_todo.push_back('{34'(40'h00_0280_0000 >> 6), 2'b01});
      cycles(40);
      if (inv_todo.size() != 1) fail("main invalidation queue did not fill");
      hold_chk_store_b = 1'b1;
      store(Chk, 40'h00_0280_0000);
      lat_min  = 120;
      lat_span = 4;
      read(Chk, 4'd5, 40'h00_0281_0000, 8'd3);
      while (ar_given[Chk].size() != 0 || rel_wait[Chk].size() == 0) @(negedge clk);
      chk_r_before = last_r_at[Chk];
      lat_min  = 1;
      lat_span = 12;
      switch_mode(1'b0, 3000);
      hold_chk_store_b = 1'b0;
      if (rbk_split_q) fail("mode did not change back");
      if (last_r_at[Chk] == chk_r_before || last_r_at[Chk] > switch_r)
        fail("switch back resumed before the checker's read was answered");
      if (rel_b_seen[Chk] != chk_b_before + 1 || last_store_b_at[Chk] > switch_r)
        fail("held checker write response did not arrive before the resume");
      inv_ready_pct[Main] = 60;
      inv_exp[Main].delete();
      cycles(20);
    end

    // Lockstep again: the mask is ignored
    $display("[%0d] lockstep after the switch back", now);
    begin
      automatic int seen = inv_seen[Main];
      for (int i = 0; i < 12; i++) inv_todo.push_back('{34'($urandom), 2'(i % 4)});
      for (int i = 0; i < 6; i++) read(Main, 4'(i), {20'h00190, 14'($urandom), 6'h0}, 8'd0);
      store(Main, 40'h00_0190_0000);
      drain("lockstep after the switch", 2000);
      if (inv_seen[Main] != seen + 12) fail("lockstep invalidations lost after the switch back");
    end

    // Switch back with one core's read on the port and the other core's read
    // waiting behind it in the fabric master. From the cycle after halt rises
    // until the resume no read may first show on AR, so the waiting one is
    // dropped and only the read on the port reaches the fabric. A main device
    // read dropped that way never went out, so the replay log hears nothing.
    for (int first = Main; first <= Chk; first++) begin
      automatic int second = 1 - first;
      automatic int ar_before;
      automatic int issues_before;
      automatic int resps_before;
      automatic int shown_late = 0;
      automatic int sent_in_halt = 0;
      automatic string waiting = (second == Main) ? "main device" : "checker";
      automatic string shown = (first == Main) ? "main" : "checker";
      $display("[%0d] switch back with a %s read waiting behind the %s read on the port", now,
               waiting, shown);
      switch_mode(1'b1, 2000);
      ready_pct = 0;
      cycles(4);
      read(first, 4'd2, {20'h001B0, 14'(first), 6'h0}, 8'd0);
      while (!(fab_arvalid && fab_arid[4] == first[0])) @(negedge clk);
      issues_before = rpl_issues;
      resps_before = rpl_resps;
      if (second == Main) device_read(Main, 4'd3, 40'h00_0F10_0030);
      else read(Chk, 4'd3, 40'h00_02B0_0000, 8'd0);
      while (!(u_stg.u_fabric.ar_valid_q && u_stg.u_fabric.chk_ar_valid_q)) @(negedge clk);
      cycles(3);
      if (!(fab_arvalid && fab_arid[4] == first[0])) fail("the first read left the port");
      ar_before = fab_ar_count[Main] + fab_ar_count[Chk];
      fork
        switch_mode(1'b0, 3000);
        begin
          automatic logic owed;
          // Cycle H, in which halt rises: the read on the port stays
          @(posedge main_halt);
          ready_pct = 70;
          @(negedge clk);
          if (!fab_arvalid || fab_arid[4] != first[0]) fail("the read on the port left at the halt");
          owed = fab_arvalid && !fab_arready;
          // H+1 up to and including the resume
          do begin
            @(negedge clk);
            if (fab_arvalid && !owed) shown_late++;
            if (fab_arvalid && fab_arready) sent_in_halt++;
            owed = fab_arvalid && !fab_arready;
          end while (!main_resume);
        end
      join
      if (shown_late != 0) fail($sformatf("%0d reads first shown on AR during the halt", shown_late));
      if (sent_in_halt != 1)
        fail($sformatf("%0d reads taken by the fabric during the halt, one expected", sent_in_halt));
      if (fab_ar_count[Main] + fab_ar_count[Chk] != ar_before + 1)
        fail("the waiting read reached the fabric after the halt");
      if (rpl_issues != issues_before || rpl_resps != resps_before)
        fail("a dropped main device read reached the replay log");
      ar_given[second].delete();
      cycles(10);
    end

    // Uncorrectable in split mode with a read of each core in the fabric
    // master: only the read on the port may still go
    $display("[%0d] uncorrectable with both cores' reads waiting", now);
    switch_mode(1'b1, 2000);
    begin
      automatic int ar_before;
      ready_pct = 0;
      for (int i = 0; i < 3; i++) begin
        read(Main, 4'(i), {20'h001A0, 14'(i), 6'h0}, 8'd0);
        read(Chk, 4'(i), {20'h002A0, 14'(i), 6'h0}, 8'd0);
      end
      while (!(u_stg.u_fabric.ar_valid_q && u_stg.u_fabric.chk_ar_valid_q)) @(negedge clk);
      cycles(3);
      ar_before = fab_ar_count[Main] + fab_ar_count[Chk];
      err_uncorr = 1'b1;
      rbk_halt_req = 1'b1;
      ready_pct = 70;
      cycles(300);
      if (fab_ar_count[Main] + fab_ar_count[Chk] > ar_before + 1)
        fail("a read waiting behind the one on the port left after the uncorrectable state");
      if (fab_ar_count[Main] + fab_ar_count[Chk] != ar_before + 1)
        fail("the read on the port did not complete after the uncorrectable state");
      if (!chk_halt || !main_halt) fail("uncorrectable state did not halt both cores");
    end

    cycles(50);
    if (!core_idle_seen || !stg_core_idle) fail("stg_core_idle not high when idle");
    if (!stg_fabric_idle) fail("fabric not idle at the end");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED: global timeout");
    $finish;
  end

endmodule
