// Unit testbench of rdd_stg in the triple build
module tb_stg_triple;

  `include "rdd_defs.vh"

  // Clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned now = 0;
  int errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", now, msg);
  endtask

  function automatic logic [127:0] mem_data(input logic [39:0] addr);
    return {addr ^ 40'h3C_3C3C_3C3C, 24'hBADA55, addr, addr[23:0] ^ 24'h654321};
  endfunction

  // ---------------------------------------------------------------------
  // Core-side ports of the three cores
  // ---------------------------------------------------------------------
  logic [1:0] main_ret_valid, chk_ret_valid, third_ret_valid;
  logic [127:0] main_ret_pc, chk_ret_pc, third_ret_pc;
  logic [127:0] main_ret_value, chk_ret_value, third_ret_value;
  logic [127:0] main_ret_st_data, chk_ret_st_data, third_ret_st_data;
  logic [3:0] main_ret_dst_class, chk_ret_dst_class, third_ret_dst_class;
  logic [9:0] main_ret_dst_index, chk_ret_dst_index, third_ret_dst_index;
  logic [1:0] main_ret_store, chk_ret_store, third_ret_store;
  logic [79:0] main_ret_st_addr, chk_ret_st_addr, third_ret_st_addr;
  logic [15:0] main_ret_st_mask, chk_ret_st_mask, third_ret_st_mask;
  logic [13:0] main_ret_flags, chk_ret_flags, third_ret_flags;
  wire main_ret_ready, chk_ret_ready, third_ret_ready;

  logic main_arvalid, chk_arvalid, third_arvalid;
  logic main_arlock, chk_arlock, third_arlock;
  logic [3:0] main_arid, chk_arid, third_arid;
  logic [3:0] main_arcache, chk_arcache, third_arcache;
  logic [39:0] main_araddr, chk_araddr, third_araddr;
  logic [7:0] main_arlen, chk_arlen, third_arlen;
  logic [2:0] main_arsize, chk_arsize, third_arsize;
  logic [2:0] main_arprot, chk_arprot, third_arprot;
  logic [1:0] main_arburst, chk_arburst, third_arburst;
  wire main_arready, chk_arready, third_arready;
  logic main_awvalid, chk_awvalid, third_awvalid;
  logic main_awlock, chk_awlock, third_awlock;
  logic [3:0] main_awid, chk_awid, third_awid;
  logic [3:0] main_awcache, chk_awcache, third_awcache;
  logic [3:0] main_awuser, chk_awuser, third_awuser;
  logic [39:0] main_awaddr, chk_awaddr, third_awaddr;
  logic [7:0] main_awlen, chk_awlen, third_awlen;
  logic [2:0] main_awsize, chk_awsize, third_awsize;
  logic [2:0] main_awprot, chk_awprot, third_awprot;
  logic [1:0] main_awburst, chk_awburst, third_awburst;
  wire main_awready, chk_awready, third_awready;
  logic main_wvalid, chk_wvalid, third_wvalid;
  logic main_wlast, chk_wlast, third_wlast;
  logic [127:0] main_wdata, chk_wdata, third_wdata;
  logic [15:0] main_wstrb, chk_wstrb, third_wstrb;
  wire main_wready, chk_wready, third_wready;
  wire main_bvalid, chk_bvalid, third_bvalid;
  wire [3:0] main_bid, chk_bid, third_bid;
  wire [1:0] main_bresp, chk_bresp, third_bresp;
  logic main_bready, chk_bready, third_bready;
  wire main_rvalid, chk_rvalid, third_rvalid;
  wire main_rlast, chk_rlast, third_rlast;
  wire [3:0] main_rid, chk_rid, third_rid;
  wire [127:0] main_rdata, chk_rdata, third_rdata;
  wire [1:0] main_rresp, chk_rresp, third_rresp;
  logic main_rready, chk_rready, third_rready;
  wire main_inv_valid, chk_inv_valid, third_inv_valid;
  wire [33:0] main_inv_addr, chk_inv_addr, third_inv_addr;
  logic main_inv_ready, chk_inv_ready, third_inv_ready;
  wire [15:0] main_irq, chk_irq, third_irq;
  wire main_st_drained, chk_st_drained, third_st_drained;
  wire main_halt, chk_halt, third_halt;
  wire main_dc_inv, chk_dc_inv, third_dc_inv;
  logic main_halt_ack, chk_halt_ack, third_halt_ack;
  logic main_restore_ack, chk_restore_ack, third_restore_ack;
  wire [1:0] main_rst_we, chk_rst_we, third_rst_we;
  wire [3:0] main_rst_class, chk_rst_class, third_rst_class;
  wire [9:0] main_rst_index, chk_rst_index, third_rst_index;
  wire [127:0] main_rst_value, chk_rst_value, third_rst_value;
  wire main_resume, chk_resume, third_resume;
  wire main_resume_excl, chk_resume_excl, third_resume_excl;
  wire [63:0] main_resume_pc, chk_resume_pc, third_resume_pc;

  // Fabric and neighbour ports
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
  // The triple build ignores the core mask
  logic [1:0] fab_inv_core = 2'b00;
  logic [15:0] irq_lines;

  wire [511:0] stg_main_rec_r1, stg_chk_rec_r1, stg_third_rec_r1;
  wire [288:0] stg_cmp_main_h2, stg_cmp_chk, stg_cmp_third;
  logic [6:0] cmp_mismatch_q;
  logic [6:0] cmp_main_out_q;
  logic [1:0] sig_cmp_vote;
  logic sig_cmp_valid, sig_cmp_mismatch, sig_cmp_test;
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
  logic vsb_lookup_hit, vsb_rel_valid, vsb_rel_device;
  logic [ 35:0] vsb_rel_addr;
  logic [127:0] vsb_rel_data;
  logic [ 15:0] vsb_rel_strb;
  wire stg_rel_ready, stg_rel_bvalid, stg_rel_berr, stg_rel_bvalid_chk, stg_rel_berr_chk;
  logic vsb_fence_hold, vsb_drained, vsb_space_ok, rcm_slot_ok, ivl_tag_room;
  // The triple build has no split mode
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
  logic err_uncorr, err_resync_start, stc_st_active;
  logic stc_ret_hold = 1'b0;

  rdd_stg u_stg (.*);

  // ---------------------------------------------------------------------
  // Main core: reads from a to-do list, retirement noise, acknowledgements
  // ---------------------------------------------------------------------
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [3:0]  cache;
  } ar_t;

  typedef struct {
    ar_t read;
    int  beat;
  } rexp_t;

  typedef struct {
    logic [3:0]   id;
    logic [39:0]  addr;
    logic [127:0] data;
    logic [3:0]   user;
  } wr_t;

  // Cache code that marks the expected R of an atomic
  localparam logic [3:0] AtomicMark = 4'hF;

  ar_t ar_todo[$];
  rexp_t rexp[16][$];
  ar_t abandoned[$];
  int reads_done = 0;
  wr_t wr_todo[$];
  wr_t bexp[$];
  wr_t wr_abandoned[$];
  bit aw_taken = 0;
  bit w_taken = 0;
  int writes_done = 0;
  logic halt_prev;
  logic core_halted = 1'b0;
  logic ret_quiet = 1'b0;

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
      halt_prev <= 1'b1;
      core_halted <= 1'b0;
    end else begin
      // Halt: abandon every read and take no response until resume
      halt_prev <= main_halt;
      if (main_halt && !halt_prev) begin
        core_halted <= 1'b1;
        foreach (ar_todo[i]) abandoned.push_back(ar_todo[i]);
        ar_todo.delete();
        for (int i = 0; i < 16; i++) begin
          // The old value of an atomic comes back with its write
          foreach (rexp[i][j])
          if (rexp[i][j].read.cache != AtomicMark) abandoned.push_back(rexp[i][j].read);
          rexp[i].delete();
        end
        foreach (wr_todo[i]) wr_abandoned.push_back(wr_todo[i]);
        foreach (bexp[i]) wr_abandoned.push_back(bexp[i]);
        wr_todo.delete();
        bexp.delete();
        aw_taken = 0;
        w_taken  = 0;
      end else if (!main_halt) begin
        core_halted <= 1'b0;
      end
      main_halt_ack <= main_halt;
      main_restore_ack <= main_resume;

      // Re-execution after resume issues the abandoned reads again
      if (main_resume) begin
        foreach (abandoned[i]) ar_todo.push_back(abandoned[i]);
        abandoned.delete();
        foreach (wr_abandoned[i]) wr_todo.push_back(wr_abandoned[i]);
        wr_abandoned.delete();
      end

      // AW and W of an exclusive store, each held until its own handshake
      if (main_awvalid && main_awready) aw_taken = 1;
      if (main_wvalid && main_wready) w_taken = 1;
      if (aw_taken && w_taken) begin
        if (wr_todo[0].user != RDD_AMO_NONE)
          rexp[wr_todo[0].id].push_back('{'{wr_todo[0].id, wr_todo[0].addr, 8'd0, AtomicMark}, 0});
        bexp.push_back(wr_todo.pop_front());
        aw_taken = 0;
        w_taken  = 0;
      end
      if (core_halted || (main_halt && !halt_prev) || main_resume || wr_todo.size() == 0) begin
        main_awvalid <= 1'b0;
        main_wvalid  <= 1'b0;
      end else begin
        main_awvalid <= !aw_taken;
        main_wvalid <= !w_taken;
        main_awid <= wr_todo[0].id;
        main_awaddr <= wr_todo[0].addr;
        main_awlen <= 8'd0;
        main_awsize <= 3'd4;
        main_awburst <= 2'b01;
        main_awlock <= wr_todo[0].user == RDD_AMO_NONE;
        main_awcache <= 4'b0011;
        main_awprot <= 3'b000;
        main_awuser <= wr_todo[0].user;
        main_wdata <= wr_todo[0].data;
        main_wstrb <= 16'hFFFF;
        main_wlast <= 1'b1;
      end

      // B
      if (main_bvalid && main_bready && !core_halted) begin
        if (bexp.size() == 0 || bexp[0].id != main_bid) begin
          fail($sformatf("main core got an unexpected B, id %0d", main_bid));
        end else begin
          void'(bexp.pop_front());
          writes_done++;
        end
      end

      // AR
      if (main_arvalid && main_arready) begin
        rexp[main_arid].push_back('{ar_todo[0], 0});
        void'(ar_todo.pop_front());
      end
      if (core_halted || (main_halt && !halt_prev) || main_resume || ar_todo.size() == 0) begin
        main_arvalid <= 1'b0;
      end else begin
        main_arvalid <= 1'b1;
        main_arid <= ar_todo[0].id;
        main_araddr <= ar_todo[0].addr;
        main_arlen <= ar_todo[0].len;
        main_arsize <= 3'd4;
        main_arburst <= 2'b01;
        main_arlock <= 1'b0;
        main_arcache <= ar_todo[0].cache;
        main_arprot <= 3'b000;
      end

      // R
      if (main_rvalid && main_rready && !core_halted) begin
        if (rexp[main_rid].size() == 0) begin
          fail($sformatf("main core got an unexpected R beat, id %0d", main_rid));
        end else begin
          automatic rexp_t e = rexp[main_rid][0];
          automatic logic [127:0] want = mem_data(e.read.addr + 40'(e.beat * 16));
          if (main_rdata !== want) fail($sformatf("R data id %0d addr %h", main_rid, e.read.addr));
          if (main_rlast !== (e.beat == int'(e.read.len))) fail("R last wrong");
          if (e.beat == int'(e.read.len)) begin
            void'(rexp[main_rid].pop_front());
            reads_done++;
          end else begin
            rexp[main_rid][0].beat = e.beat + 1;
          end
        end
      end
      main_rready <= core_halted ? 1'b1 : (($urandom % 100) < 70);
      main_bready <= 1'b1;
      main_inv_ready <= ($urandom % 100) < 60;

      // Retirement noise, valid only where the core saw ready
      main_ret_valid <= ret_quiet ? 2'b00 : 2'($urandom % 4 == 3 ? 3 : $urandom % 2);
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
  // Trailing cores: the main core's outputs two and three cycles later,
  // with a one-cycle corruption of a chosen group in either copy
  // ---------------------------------------------------------------------
  localparam int CoreOutW = 512 + 66 + 70 + 146 + 5;
  typedef logic [CoreOutW-1:0] core_out_t;
  core_out_t main_out, out_d1, out_d2, out_d3;
  int corrupt_chk = -1;
  int corrupt_third = -1;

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
      out_d3 <= '0;
    end else begin
      out_d1 <= main_out;
      out_d2 <= out_d1;
      out_d3 <= out_d2;
    end
  end

  function automatic core_out_t corrupt(input core_out_t out, input int group);
    // Field offsets from the top of the core output word
    localparam int ArAddrBit = 5 + 146 + 70 + 3 + 4 + 1 + 2 + 3 + 8 + 7;
    localparam int RetValidBit = CoreOutW - 1;
    localparam int HaltAckBit = 1;
    core_out_t word = out;
    case (group)
      RDD_GRP_AR: word[ArAddrBit] = ~word[ArAddrBit];
      RDD_GRP_RET: word[RetValidBit] = ~word[RetValidBit];
      RDD_GRP_ACK: word[HaltAckBit] = ~word[HaltAckBit];
      default: ;
    endcase
    return word;
  endfunction

  core_out_t chk_out, third_out;
  assign chk_out = corrupt(out_d2, corrupt_chk);
  assign third_out = corrupt(out_d3, corrupt_third);

  assign {chk_ret_valid, chk_ret_pc, chk_ret_value, chk_ret_st_data, chk_ret_dst_class,
          chk_ret_dst_index, chk_ret_store, chk_ret_st_addr, chk_ret_st_mask, chk_ret_flags,
          chk_arvalid, chk_arid, chk_araddr, chk_arlen, chk_arsize, chk_arburst, chk_arlock,
          chk_arcache, chk_arprot, chk_awvalid, chk_awid, chk_awaddr, chk_awlen, chk_awsize,
          chk_awburst, chk_awlock, chk_awcache, chk_awprot, chk_awuser, chk_wvalid, chk_wdata,
          chk_wstrb, chk_wlast, chk_bready, chk_rready, chk_inv_ready, chk_halt_ack,
          chk_restore_ack} = chk_out;
  assign {third_ret_valid, third_ret_pc, third_ret_value, third_ret_st_data, third_ret_dst_class,
          third_ret_dst_index, third_ret_store, third_ret_st_addr, third_ret_st_mask,
          third_ret_flags, third_arvalid, third_arid, third_araddr, third_arlen, third_arsize,
          third_arburst, third_arlock, third_arcache, third_arprot, third_awvalid, third_awid,
          third_awaddr, third_awlen, third_awsize, third_awburst, third_awlock, third_awcache,
          third_awprot, third_awuser, third_wvalid, third_wdata, third_wstrb, third_wlast,
          third_bready, third_rready, third_inv_ready, third_halt_ack,
          third_restore_ack} = third_out;

  // ---------------------------------------------------------------------
  // Vote model: each group's copies in the third core's cycle T are the
  // main copy of T-3, the checker's of T-1 and the third core's of T. The
  // main core is out when neither trailing copy equals it, and the flags are
  // registered in T+2.
  // ---------------------------------------------------------------------
  function automatic logic [288:0] cmp_vec(input core_out_t out);
    logic [1:0] ret_valid;
    logic arvalid, awvalid, wvalid;
    logic [ 64:0] ar;
    logic [ 68:0] aw;
    logic [144:0] w;
    logic bready, rready, inv_ready, halt_ack, restore_ack;
    ret_valid = out[CoreOutW-1-:2];
    {arvalid, ar, awvalid, aw, wvalid, w, bready, rready, inv_ready, halt_ack, restore_ack} =
        out[66+70+146+5-1:0];
    return {
      inv_ready,
      halt_ack,
      restore_ack,
      ret_valid,
      rready,
      bready,
      wvalid ? {w, 1'b1} : 146'(0),
      awvalid ? {aw, 1'b1} : 70'(0),
      arvalid ? {ar, 1'b1} : 66'(0)
    };
  endfunction

  // Per group: bit 0 of the pair is a difference among the three copies,
  // bit 1 the main core out of the majority
  function automatic logic [13:0] vote_groups(input logic [288:0] m, input logic [288:0] c,
                                              input logic [288:0] t);
    logic [6:0] differ;
    logic [6:0] main_out;
    int lsb[7] = '{
        RDD_CMP_AR_LSB,
        RDD_CMP_AW_LSB,
        RDD_CMP_W_LSB,
        RDD_CMP_RESP_LSB,
        RDD_CMP_RET_LSB,
        RDD_CMP_ACK_LSB,
        RDD_CMP_INV_LSB
    };
    int width[7] = '{
        RDD_CMP_AR_W,
        RDD_CMP_AW_W,
        RDD_CMP_W_W,
        RDD_CMP_RESP_W,
        RDD_CMP_RET_W,
        RDD_CMP_ACK_W,
        RDD_CMP_INV_W
    };
    for (int g = 0; g < 7; g++) begin
      automatic logic chk_agrees = 1'b1;
      automatic logic third_agrees = 1'b1;
      for (int b = 0; b < width[g]; b++) begin
        if (c[lsb[g]+b] !== m[lsb[g]+b]) chk_agrees = 1'b0;
        if (t[lsb[g]+b] !== m[lsb[g]+b]) third_agrees = 1'b0;
      end
      differ[g]   = !(chk_agrees && third_agrees);
      main_out[g] = !(chk_agrees || third_agrees);
    end
    return {main_out, differ};
  endfunction

  logic [288:0] main_vec_h[1:3];
  logic [288:0] chk_vec_h1;
  logic [13:0] vote_t1;
  logic [3:0] history = 4'd0;
  int alignment_checks = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= 4'd0;
      vote_t1 <= '0;
      cmp_mismatch_q <= '0;
      cmp_main_out_q <= '0;
      for (int i = 1; i <= 3; i++) main_vec_h[i] <= '0;
      chk_vec_h1 <= '0;
    end else begin
      if (history != 4'd15) history <= history + 4'd1;
      main_vec_h[1] <= cmp_vec(main_out);
      main_vec_h[2] <= main_vec_h[1];
      main_vec_h[3] <= main_vec_h[2];
      chk_vec_h1 <= cmp_vec(chk_out);
      vote_t1 <= (history >= 4'd3) ? vote_groups(
          main_vec_h[3], chk_vec_h1, cmp_vec(third_out)
      ) : 14'd0;
      {cmp_main_out_q, cmp_mismatch_q} <= vote_t1;

      // Hold alignment of the three copies handed to the vote
      if (history >= 4'd3) begin
        alignment_checks++;
        if (stg_cmp_main_h2 !== main_vec_h[3]) fail("main compare copy is not the one of T-3");
        if (stg_cmp_chk !== chk_vec_h1) fail("checker compare copy is not the one of T-1");
        if (stg_cmp_third !== cmp_vec(third_out)) fail("third compare copy is not live");
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stagger of the three bundles, third records and acknowledgements
  // ---------------------------------------------------------------------
  localparam int BundleW = 4 + 7 + 134 + 35 + 16 + 1 + 1 + 1 + 2 + 4 + 10 + 128 + 1 + 64 + 1;
  typedef logic [BundleW-1:0] bundle_t;
  bundle_t main_bundle, chk_bundle, third_bundle;
  bundle_t main_bundle_h[1:3];
  logic [511:0] third_rec_model;
  logic third_halt_ack_d1, third_restore_ack_d1;
  int stagger_checks = 0;

  assign main_bundle = {
    main_ret_ready,
    main_awready,
    main_wready,
    main_arready,
    main_bvalid,
    main_bid,
    main_bresp,
    main_rvalid,
    main_rid,
    main_rdata,
    main_rresp,
    main_rlast,
    main_inv_valid,
    main_inv_addr,
    main_irq,
    main_st_drained,
    main_halt,
    main_dc_inv,
    main_rst_we,
    main_rst_class,
    main_rst_index,
    main_rst_value,
    main_resume,
    main_resume_pc,
    main_resume_excl
  };
  assign chk_bundle = {
    chk_ret_ready,
    chk_awready,
    chk_wready,
    chk_arready,
    chk_bvalid,
    chk_bid,
    chk_bresp,
    chk_rvalid,
    chk_rid,
    chk_rdata,
    chk_rresp,
    chk_rlast,
    chk_inv_valid,
    chk_inv_addr,
    chk_irq,
    chk_st_drained,
    chk_halt,
    chk_dc_inv,
    chk_rst_we,
    chk_rst_class,
    chk_rst_index,
    chk_rst_value,
    chk_resume,
    chk_resume_pc,
    chk_resume_excl
  };
  assign third_bundle = {
    third_ret_ready,
    third_awready,
    third_wready,
    third_arready,
    third_bvalid,
    third_bid,
    third_bresp,
    third_rvalid,
    third_rid,
    third_rdata,
    third_rresp,
    third_rlast,
    third_inv_valid,
    third_inv_addr,
    third_irq,
    third_st_drained,
    third_halt,
    third_dc_inv,
    third_rst_we,
    third_rst_class,
    third_rst_index,
    third_rst_value,
    third_resume,
    third_resume_pc,
    third_resume_excl
  };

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      third_halt_ack_d1 <= 1'b0;
      third_restore_ack_d1 <= 1'b0;
    end else begin
      main_bundle_h[1] <= main_bundle;
      main_bundle_h[2] <= main_bundle_h[1];
      main_bundle_h[3] <= main_bundle_h[2];
      third_halt_ack_d1 <= third_halt_ack;
      third_restore_ack_d1 <= third_restore_ack;
      third_rec_model <= pack(
          third_ret_valid & {2{third_ret_ready}},
          third_ret_pc,
          third_ret_dst_class,
          third_ret_dst_index,
          third_ret_value,
          third_ret_store,
          third_ret_st_addr,
          third_ret_st_data,
          third_ret_st_mask,
          third_ret_flags
      );
      if (history >= 4'd3) begin
        stagger_checks++;
        if (third_bundle !== main_bundle_h[3])
          fail("third core input is not the main input of T-3");
        if (chk_bundle !== main_bundle_h[2]) fail("checker input is not the main input of T-2");
      end
      if (history >= 4'd1) begin
        if (stg_third_rec_r1 !== third_rec_model) fail("third core retirement record wrong");
        if (stg_third_halt_ack_q !== third_halt_ack_d1)
          fail("third halt acknowledge not registered");
        if (stg_third_restore_ack_q !== third_restore_ack_d1)
          fail("third restore acknowledge not registered");
      end
    end
  end

  // ---------------------------------------------------------------------
  // Fabric: in-order reads with random latency and backpressure
  // ---------------------------------------------------------------------
  typedef struct {
    logic [5:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    int beat;
    int unsigned ready_at;
  } rjob_t;

  typedef struct {
    logic [39:0] addr;
    int unsigned at;
  } fab_read_t;

  typedef struct {
    logic [5:0]  id;
    int unsigned ready_at;
  } bjob_t;

  rjob_t rjobs[$];
  fab_read_t fab_reads[$];
  bjob_t bjobs[$];
  fab_read_t fab_writes[$];
  int w_beats = 0;
  int rpl_issues = 0;
  logic [33:0] inv_todo[$];
  logic [33:0] inv_sent[$];
  int inv_seen = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_arready <= 1'b0;
      fab_rvalid <= 1'b0;
      fab_bvalid <= 1'b0;
      fab_bid <= '0;
      fab_bresp <= '0;
      fab_inv_valid <= 1'b0;
      rjobs.delete();
      bjobs.delete();
    end else begin
      if (fab_arvalid && fab_arready) begin
        rjobs.push_back('{fab_arid, fab_araddr, fab_arlen, 0, now + 2 + $urandom % 10});
        if (!fab_arid[5]) fab_reads.push_back('{fab_araddr, now});
      end
      fab_arready <= ($urandom % 100) < 75;

      if (fab_rvalid && fab_rready) begin
        if (fab_rlast) void'(rjobs.pop_front());
        else rjobs[0].beat++;
      end
      if ((!fab_rvalid || fab_rready) && rjobs.size() > 0 && now >= rjobs[0].ready_at &&
          ($urandom % 100) < 75) begin
        fab_rvalid <= 1'b1;
        fab_rid <= rjobs[0].id;
        fab_rdata <= mem_data(rjobs[0].addr + 40'(rjobs[0].beat * 16));
        fab_rresp <= 2'b00;
        fab_rlast <= (rjobs[0].beat == int'(rjobs[0].len));
      end else if (fab_rvalid && fab_rready) begin
        fab_rvalid <= 1'b0;
      end

      // Writes are answered once their data beat is in
      if (fab_awvalid && fab_awready) begin
        bjobs.push_back('{fab_awid, now + 2 + $urandom % 6});
        if (!fab_awid[5]) fab_writes.push_back('{fab_awaddr, now});
        if (!fab_awid[5] && fab_awuser != RDD_AMO_NONE)
          rjobs.push_back('{fab_awid, fab_awaddr, 8'd0, 0, now + 2 + $urandom % 6});
      end
      if (fab_wvalid && fab_wready) w_beats++;
      if (fab_bvalid && fab_bready) begin
        void'(bjobs.pop_front());
        w_beats--;
        fab_bvalid <= 1'b0;
      end else if (!fab_bvalid && bjobs.size() > 0 && w_beats > 0 && now >= bjobs[0].ready_at) begin
        fab_bvalid <= 1'b1;
        fab_bid <= bjobs[0].id;
        fab_bresp <= 2'b00;
      end
      if (stg_rpl_issue) rpl_issues++;

      // Invalidations reach all three cores in the same order
      if (fab_inv_valid && fab_inv_ready) inv_sent.push_back(inv_todo.pop_front());
      if (main_inv_valid && main_inv_ready) begin
        inv_seen++;
        if (inv_sent.size() == 0) fail("unexpected invalidation");
        else if (inv_sent.pop_front() !== main_inv_addr) fail("invalidation address wrong");
      end
      if (inv_todo.size() > 0 && (($urandom % 100) < 50 || (fab_inv_valid && !fab_inv_ready))) begin
        fab_inv_valid <= 1'b1;
        fab_inv_addr  <= inv_todo[0];
      end else if (!(fab_inv_valid && !fab_inv_ready)) begin
        fab_inv_valid <= 1'b0;
      end
    end
  end

  // Every core read on the fabric is a read the main core made, and it
  // leaves no earlier than the cycle after its vote (T+2 = t+5)
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int unsigned at;
  } acc_t;
  acc_t acc_log[$];
  logic no_issue_window = 1'b0;
  logic ar_prev_valid = 1'b0;
  logic ar_prev_ready = 1'b0;
  logic aw_prev_valid = 1'b0;
  logic aw_prev_ready = 1'b0;
  int unsigned shown_at = 0;
  int min_latency = 1000;

  always @(posedge clk) begin
    if (rst_n) begin
      if (main_arvalid && main_arready) acc_log.push_back('{main_arid, main_araddr, now});
      if (fab_arvalid && !(ar_prev_valid && !ar_prev_ready) && !fab_arid[5] && no_issue_window)
        fail($sformatf("core read %h left while core requests must be held", fab_araddr));
      if (fab_awvalid && !(aw_prev_valid && !aw_prev_ready) && !fab_awid[5] && no_issue_window)
        fail($sformatf("core write %h left while core requests must be held", fab_awaddr));
      if (shown_at == 0 && ((fab_arvalid && !fab_arid[5]) || (fab_awvalid && !fab_awid[5])))
        shown_at = now;
      if (fab_arvalid && fab_arready && !fab_arid[5]) begin
        automatic int found = -1;
        foreach (acc_log[i]) begin
          if (found < 0 && acc_log[i].id == fab_arid[3:0] && acc_log[i].addr == fab_araddr)
            found = i;
        end
        if (found < 0) begin
          fail($sformatf("fabric read %h matches no main read", fab_araddr));
        end else begin
          if (now < acc_log[found].at + 6) fail("a read left before its vote");
          if (int'(now - acc_log[found].at) < min_latency) min_latency = now - acc_log[found].at;
          acc_log.delete(found);
        end
      end
    end
    ar_prev_valid <= fab_arvalid;
    ar_prev_ready <= fab_arready;
    aw_prev_valid <= fab_awvalid;
    aw_prev_ready <= fab_awready;
  end

  // ---------------------------------------------------------------------
  // Sequence helpers
  // ---------------------------------------------------------------------
  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic int outstanding();
    int n = ar_todo.size() + abandoned.size() + wr_todo.size() + bexp.size() + wr_abandoned.size();
    for (int i = 0; i < 16; i++) n += rexp[i].size();
    return n;
  endfunction

  task automatic drain(input string what, input int limit);
    int n = 0;
    while (outstanding() != 0 || inv_todo.size() != 0 || inv_sent.size() != 0) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf("%s did not complete, %0d reads left", what, outstanding()));
        return;
      end
    end
  endtask

  task automatic read(input logic [3:0] id, input logic [39:0] addr, input logic [7:0] len,
                      input logic device);
    ar_todo.push_back('{id, addr, len, device ? 4'b0000 : 4'b0011});
  endtask

  function automatic int fabric_reads_of(input logic [39:0] addr);
    int n = 0;
    foreach (fab_reads[i]) if (fab_reads[i].addr == addr) n++;
    return n;
  endfunction

  // What the rollback sequencer does after a start in cycle S: halt from S,
  // discard, two restore cycles and resume in the cycle halt falls
  task automatic recovery(input int halt_cycles);
    rbk_halt_req = 1'b1;
    rbk_busy = 1'b1;
    cycles(halt_cycles);
    rbk_discard = 1'b1;
    cycles(1);
    rbk_discard = 1'b0;
    rbk_dc_inv  = 1'b1;
    cycles(1);
    rbk_dc_inv = 1'b0;
    for (int p = 0; p < 2; p++) begin
      rbk_rst_we = 2'b11;
      rbk_rst_class = 4'($urandom);
      rbk_rst_index = 10'($urandom);
      rbk_rst_value = {4{$urandom}};
      cycles(1);
    end
    rbk_rst_we = 2'b00;
    rbk_halt_req = 1'b0;
    rbk_resume = 1'b1;
    rbk_resume_pc = {2{$urandom}};
    cycles(1);
    rbk_resume = 1'b0;
    cycles(2);
    rbk_busy = 1'b0;
  endtask

  function automatic int fabric_writes_of(input logic [39:0] addr);
    int n = 0;
    foreach (fab_writes[i]) if (fab_writes[i].addr == addr) n++;
    return n;
  endfunction

  // Kinds of request for the vote at the head
  localparam int NormalRead = 0;
  localparam int DeviceRead = 1;
  localparam int ExclStore = 2;
  localparam int Atomic = 3;

  // Hands a request of the kind to the main core and returns the cycle of its AR or AW
  // handshake
  task automatic send_kind(input int kind, input logic [39:0] addr, output int unsigned at);
    int n = 0;
    if (kind >= ExclStore)
      wr_todo.push_back('{4'd2, addr, {addr, addr, 48'h5A5A_0000_1111},
                        (kind == Atomic) ? RDD_AMO_ADD : RDD_AMO_NONE});
    else read(4'd5, addr, 8'd0, kind == DeviceRead);
    while (!((kind >= ExclStore) ? (main_awvalid && main_awready && main_awaddr == addr) :
             (main_arvalid && main_arready && main_araddr == addr))) begin
      @(negedge clk);
      n++;
      if (n > 200) begin
        fail($sformatf("request %h never accepted", addr));
        break;
      end
    end
    at = now;
  endtask

  // A vote whose T+1 is the cycle in which a request is loaded into the fabric master. The
  // request would first show in T+2, which the vote must prevent. A first pass without a vote
  // measures when the request shows, and the second pass places the vote from that.
  task automatic vote_at_show(input int kind, input logic [39:0] base);
    int unsigned at;
    int unsigned lead;
    int issues_before;
    int writes_before;
    int reads_before;
    logic loaded;

    shown_at = 0;
    send_kind(kind, base, at);
    while (shown_at == 0 && now < at + 100) @(negedge clk);
    if (shown_at == 0) begin
      fail($sformatf("vote at the head, kind %0d: request never showed", kind));
      return;
    end
    lead = shown_at - at;
    drain("vote at the head, first pass", 500);
    cycles(10);

    issues_before = rpl_issues;
    writes_before = writes_done;
    reads_before  = reads_done;
    send_kind(kind, base + 40'h40, at);

    // Checker acknowledge wrong in T-1, so the vote of T flags it in T+2
    while (now < at + lead - 3) @(negedge clk);
    corrupt_chk = RDD_GRP_ACK;
    @(negedge clk);
    corrupt_chk = -1;
    @(negedge clk);
    loaded = (kind >= ExclStore) ? u_stg.u_fabric.core_aw_fire : u_stg.u_fabric.ar_load;
    if (!loaded) fail($sformatf("vote at the head, kind %0d: request not loaded in T+1", kind));
    @(negedge clk);
    no_issue_window = 1'b1;
    if (cmp_mismatch_q != 7'(1 << RDD_GRP_ACK) || cmp_main_out_q != 7'd0)
      fail("vote model did not flag the outvoted checker in T+2");
    @(negedge clk);
    err_resync_start = 1'b1;
    rbk_halt_req = 1'b1;
    rbk_busy = 1'b1;
    @(negedge clk);
    err_resync_start = 1'b0;
    cycles(6);
    recovery(4);
    no_issue_window = 1'b0;
    drain("vote at the head", 500);
    cycles(10);

    // The request goes out once, after the resume
    if (kind >= ExclStore) begin
      if (fabric_writes_of(base + 40'h40) != 1)
        fail($sformatf(
             "kind %0d write went out %0d times, expected once",
             kind,
             fabric_writes_of(
                 base + 40'h40
             )
             ));
    end else if (fabric_reads_of(base + 40'h40) != 1) begin
      fail($sformatf(
           "kind %0d read went out %0d times, expected once", kind, fabric_reads_of(base + 40'h40)
           ));
    end
    if (writes_done != writes_before + (kind >= ExclStore) ||
        reads_done != reads_before + (kind != ExclStore))
      fail($sformatf("vote at the head, kind %0d: the core did not get its response", kind));
    if (rpl_issues != issues_before + ((kind == NormalRead) ? 0 : 1))
      fail($sformatf(
           "vote at the head, kind %0d: %0d log entries, expected %0d",
           kind,
           rpl_issues - issues_before,
           (kind == NormalRead) ? 0 : 1
           ));
    if (!stg_fabric_idle) fail($sformatf("vote at the head, kind %0d: port not idle after", kind));
  endtask

  // Waits until the main core's copy of the newest read was accepted
  task automatic wait_accept(input logic [39:0] addr);
    int n = 0;
    while (!(main_arvalid && main_arready && main_araddr == addr)) begin
      @(negedge clk);
      n++;
      if (n > 200) begin
        fail($sformatf("read %h never accepted", addr));
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------
  initial begin
    sig_cmp_valid = 1'b0;
    sig_cmp_mismatch = 1'b0;
    sig_cmp_test = 1'b0;
    sig_cmp_vote = RDD_VOTE_EQUAL;
    vsb_lookup_hit = 1'b0;
    vsb_rel_valid = 1'b0;
    vsb_rel_device = 1'b0;
    vsb_rel_addr = '0;
    vsb_rel_data = '0;
    vsb_rel_strb = '0;
    vsb_fence_hold = 1'b0;
    vsb_drained = 1'b1;
    vsb_space_ok = 1'b1;
    rcm_slot_ok = 1'b1;
    ivl_tag_room = 1'b1;
    rpl_ans_valid = 1'b0;
    rpl_ans_match = 1'b0;
    rpl_ans_resp = '0;
    rpl_replay_pending = 1'b0;
    rpl_full = 1'b0;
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
    fab_awready = 1'b1;
    fab_wready = 1'b1;
    irq_lines = '0;
    #1 rst_n = 1'b0;
    cycles(4);
    rst_n = 1'b1;
    cycles(5);

    // Stagger through traffic, ready stalls, halts and restores
    $display("[%0d] stagger and traffic with stalls, halts and restores", now);
    for (int i = 0; i < 60; i++) begin
      read(4'($urandom % 8), {20'h00020, 14'($urandom), 6'h00}, (i % 3 == 0) ? 8'd3 : 8'd0, 1'b0);
      if (i % 4 == 0) inv_todo.push_back(34'($urandom));
    end
    for (int c = 0; c < 500; c++) begin
      @(negedge clk);
      if (c % 7 == 0) irq_lines = 16'($urandom);
      if (c % 11 == 0) rbk_rst_value = {4{$urandom}};
      if (c % 13 == 0) rbk_resume_pc = {2{$urandom}};
      if (c % 17 == 0) vsb_space_ok = $urandom % 4 != 0;
      if (c % 19 == 0) rcm_slot_ok = $urandom % 4 != 0;
      if (c % 23 == 0) rpl_replay_pending = $urandom % 3 == 0;
      if (c % 29 == 0) vsb_drained = ($urandom % 2) != 0;
      if (c == 150 || c == 330) recovery(6 + $urandom % 8);
    end
    vsb_space_ok = 1'b1;
    rcm_slot_ok = 1'b1;
    rpl_replay_pending = 1'b0;
    vsb_drained = 1'b1;
    drain("traffic", 4000);
    if (reads_done != 60) fail($sformatf("%0d reads completed, expected 60", reads_done));
    if (inv_seen != 15)
      fail($sformatf("%0d invalidations reached the core, expected 15", inv_seen));

    // Votes in the cycle of a read. Case 0 outvotes the checker and case 1
    // the third core in AR, which starts a resynchronization. Case 2 outvotes
    // the main core in AR and case 3 on retirement, which starts a rollback.
    // The read of the vote cycle passes the hold only with the main core in
    // the majority, nothing new leaves from T+2 until resume, and every read
    // goes out once after resume.
    for (int k = 0; k < 4; k++) begin
      automatic logic [39:0] addr = 40'h00_0555_0000 + 40'(k * 64);
      automatic logic [39:0] later = 40'h00_0555_1000 + 40'(k * 64);
      automatic int group = (k == 3) ? RDD_GRP_RET : RDD_GRP_AR;
      automatic logic main_kept = (k < 2);
      $display("[%0d] vote case %0d in the cycle of a read", now, k);
      ret_quiet = (k == 3);
      cycles(4);
      read(4'd6, addr, 8'd0, 1'b0);
      read(4'd1, later, 8'd0, 1'b0);
      wait_accept(addr);
      // The main copy of cycle t meets the checker's of t+2 and the third's of t+3
      cycles(2);
      if (k != 1) corrupt_chk = group;
      @(negedge clk);
      corrupt_chk = -1;
      if (k != 0) corrupt_third = group;
      @(negedge clk);
      corrupt_third = -1;
      @(negedge clk);
      // T+2: the read of cycle t is at the release stage
      no_issue_window = 1'b1;
      if (u_stg.u_issue.u_read_queue.push !== main_kept)
        fail($sformatf(
             "vote case %0d: read released %b, expected %b",
             k,
             u_stg.u_issue.u_read_queue.push,
             main_kept
             ));
      @(negedge clk);
      // S = T+3: resynchronization or rollback start, halt from S
      err_resync_start = main_kept;
      rbk_halt_req = 1'b1;
      rbk_busy = 1'b1;
      @(negedge clk);
      err_resync_start = 1'b0;
      cycles(20);
      if (fabric_reads_of(addr) != 0) fail($sformatf("vote case %0d: read left before resume", k));
      if (fabric_reads_of(later) != 0) fail($sformatf("vote case %0d: later read left", k));
      recovery(2);
      no_issue_window = 1'b0;
      ret_quiet = 1'b0;
      drain("after the vote", 500);
      if (fabric_reads_of(addr) != 1 || fabric_reads_of(later) != 1)
        fail($sformatf(
             "vote case %0d: reads went out %0d and %0d times, expected once",
             k,
             fabric_reads_of(
                 addr
             ),
             fabric_reads_of(
                 later
             )
             ));
    end

    // Resynchronization: a compared device read waiting at the fabric port
    // for store responses is dropped at the halt and goes out once after
    // resume. In the second pass the halt comes three cycles after the start
    // and the stores drain in between.
    for (int pass = 0; pass < 2; pass++) begin
      automatic logic [39:0] addr = 40'h00_0888_0000 + 40'(pass * 64);
      $display("[%0d] resynchronization with a device read waiting, pass %0d", now, pass);
      vsb_drained = 1'b0;
      read(4'd5, addr, 8'd0, 1'b1);
      wait_accept(addr);
      cycles(15);
      if (fabric_reads_of(addr) != 0) fail("device read left with stores unacknowledged");
      err_resync_start = 1'b1;
      no_issue_window  = 1'b1;
      if (pass == 0) begin
        rbk_halt_req = 1'b1;
        rbk_busy = 1'b1;
        @(negedge clk);
        err_resync_start = 1'b0;
        vsb_drained = 1'b1;
        recovery(8);
      end else begin
        @(negedge clk);
        err_resync_start = 1'b0;
        vsb_drained = 1'b1;
        cycles(2);
        recovery(8);
      end
      no_issue_window = 1'b0;
      drain("after the resynchronization", 500);
      cycles(10);
      if (fabric_reads_of(addr) != 1)
        fail($sformatf(
             "device read went to the fabric %0d times, expected once", fabric_reads_of(addr)));
    end

    // A normal read held on a buffered line at the start is dropped too
    $display("[%0d] resynchronization with a normal read held", now);
    begin
      automatic logic [39:0] addr = 40'h00_0999_0040;
      vsb_lookup_hit = 1'b1;
      read(4'd3, addr, 8'd3, 1'b0);
      wait_accept(addr);
      cycles(12);
      if (fabric_reads_of(addr) != 0) fail("held read left before its store");
      err_resync_start = 1'b1;
      no_issue_window  = 1'b1;
      @(negedge clk);
      err_resync_start = 1'b0;
      vsb_lookup_hit   = 1'b0;
      cycles(3);
      recovery(6);
      no_issue_window = 1'b0;
      drain("after the held read", 500);
      if (fabric_reads_of(addr) != 1) fail("held read did not go out once after resume");
    end

    // An output vote that outvotes a trailing core holds new core requests
    // from its T+2 too, here a read whose line is released in that cycle
    $display("[%0d] output vote with a trailing core outvoted and a read released", now);
    begin
      automatic logic [39:0] addr = 40'h00_0bbb_0040;
      vsb_lookup_hit = 1'b1;
      read(4'd4, addr, 8'd0, 1'b0);
      wait_accept(addr);
      cycles(12);
      corrupt_chk = RDD_GRP_RET;
      @(negedge clk);
      corrupt_chk = -1;
      cycles(2);
      // T+2 of the vote
      vsb_lookup_hit  = 1'b0;
      no_issue_window = 1'b1;
      if (cmp_mismatch_q != 7'(1 << RDD_GRP_RET) || cmp_main_out_q != 7'd0)
        fail("vote model did not flag the outvoted checker in T+2");
      @(negedge clk);
      err_resync_start = 1'b1;
      rbk_halt_req = 1'b1;
      rbk_busy = 1'b1;
      @(negedge clk);
      err_resync_start = 1'b0;
      cycles(4);
      recovery(4);
      no_issue_window = 1'b0;
      drain("after the output vote", 500);
      if (fabric_reads_of(addr) != 1) fail("read held at the output vote did not go out once");
    end

    // A signature vote that outvotes a trailing core matches the interval but
    // still holds new core requests from its T+2
    $display("[%0d] signature vote with a trailing core outvoted", now);
    begin
      automatic logic [39:0] addr = 40'h00_0aaa_0040;
      vsb_lookup_hit = 1'b1;
      read(4'd4, addr, 8'd0, 1'b0);
      wait_accept(addr);
      cycles(12);
      // The read's line is released in the vote cycle itself, one cycle before the start
      sig_cmp_valid = 1'b1;
      sig_cmp_vote = RDD_VOTE_TRAIL;
      vsb_lookup_hit = 1'b0;
      no_issue_window = 1'b1;
      @(negedge clk);
      sig_cmp_valid = 1'b0;
      sig_cmp_vote = RDD_VOTE_EQUAL;
      err_resync_start = 1'b1;
      rbk_halt_req = 1'b1;
      rbk_busy = 1'b1;
      @(negedge clk);
      err_resync_start = 1'b0;
      cycles(4);
      recovery(4);
      no_issue_window = 1'b0;
      drain("after the signature vote", 500);
      if (fabric_reads_of(addr) != 1) fail("read held at the signature vote did not go out once");
    end

    // A vote in the cycle before a request first shows on the fabric port
    $display("[%0d] vote when a read, a device read, an exclusive store or an atomic shows", now);
    vote_at_show(NormalRead, 40'h00_0ccc_0000);
    vote_at_show(DeviceRead, 40'h00_0ccc_1000);
    vote_at_show(ExclStore, 40'h00_0ccc_2000);
    vote_at_show(Atomic, 40'h00_0ccc_3000);

    cycles(20);
    $display("stagger checks %0d, alignment checks %0d, shortest read latency %0d cycles",
             stagger_checks, alignment_checks, min_latency);
    if (stagger_checks < 500 || alignment_checks < 500) fail("too few stagger checks");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
