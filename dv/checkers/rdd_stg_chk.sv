// Bound checker of rdd_stg: stagger, compare-before-issue, AXI stability, queues, split mode
module rdd_stg_chk (
    input logic clk,
    input logic rst_n,
    input logic main_ret_ready,
    input logic main_awready,
    input logic main_wready,
    input logic main_arready,
    input logic main_bvalid,
    input logic [3:0] main_bid,
    input logic [1:0] main_bresp,
    input logic main_rvalid,
    input logic [3:0] main_rid,
    input logic [127:0] main_rdata,
    input logic [1:0] main_rresp,
    input logic main_rlast,
    input logic main_inv_valid,
    input logic [33:0] main_inv_addr,
    input logic [15:0] main_irq,
    input logic main_st_drained,
    input logic main_halt,
    input logic main_dc_inv,
    input logic [1:0] main_rst_we,
    input logic [3:0] main_rst_class,
    input logic [9:0] main_rst_index,
    input logic [127:0] main_rst_value,
    input logic main_resume,
    input logic [63:0] main_resume_pc,
    input logic main_resume_excl,
    input logic chk_ret_ready,
    input logic chk_awready,
    input logic chk_wready,
    input logic chk_arready,
    input logic chk_bvalid,
    input logic [3:0] chk_bid,
    input logic [1:0] chk_bresp,
    input logic chk_rvalid,
    input logic [3:0] chk_rid,
    input logic [127:0] chk_rdata,
    input logic [1:0] chk_rresp,
    input logic chk_rlast,
    input logic chk_inv_valid,
    input logic [33:0] chk_inv_addr,
    input logic [15:0] chk_irq,
    input logic chk_st_drained,
    input logic chk_halt,
    input logic chk_dc_inv,
    input logic [1:0] chk_rst_we,
    input logic [3:0] chk_rst_class,
    input logic [9:0] chk_rst_index,
    input logic [127:0] chk_rst_value,
    input logic chk_resume,
    input logic [63:0] chk_resume_pc,
    input logic chk_resume_excl,
`ifdef RDD_TRIPLE
    input logic third_ret_ready,
    input logic third_awready,
    input logic third_wready,
    input logic third_arready,
    input logic third_bvalid,
    input logic [3:0] third_bid,
    input logic [1:0] third_bresp,
    input logic third_rvalid,
    input logic [3:0] third_rid,
    input logic [127:0] third_rdata,
    input logic [1:0] third_rresp,
    input logic third_rlast,
    input logic third_inv_valid,
    input logic [33:0] third_inv_addr,
    input logic [15:0] third_irq,
    input logic third_st_drained,
    input logic third_halt,
    input logic third_dc_inv,
    input logic [1:0] third_rst_we,
    input logic [3:0] third_rst_class,
    input logic [9:0] third_rst_index,
    input logic [127:0] third_rst_value,
    input logic third_resume,
    input logic [63:0] third_resume_pc,
    input logic third_resume_excl,
`endif
    input logic main_arvalid,
    input logic [39:0] main_araddr,
    input logic [3:0] main_arid,
    input logic [7:0] main_arlen,
    input logic [2:0] main_arsize,
    input logic [1:0] main_arburst,
    input logic main_arlock,
    input logic [3:0] main_arcache,
    input logic [2:0] main_arprot,
    input logic main_awvalid,
    input logic [39:0] main_awaddr,
    input logic [3:0] main_awid,
    input logic [7:0] main_awlen,
    input logic [2:0] main_awsize,
    input logic [1:0] main_awburst,
    input logic main_awlock,
    input logic [3:0] main_awcache,
    input logic [2:0] main_awprot,
    input logic [3:0] main_awuser,
    input logic main_rready,
    input logic main_bready,
    input logic main_inv_ready,
    input logic main_wvalid,
    input logic [127:0] main_wdata,
    input logic [15:0] main_wstrb,
    input logic main_wlast,
    input logic chk_arvalid,
    input logic [39:0] chk_araddr,
    input logic [3:0] chk_arid,
    input logic [7:0] chk_arlen,
    input logic [2:0] chk_arsize,
    input logic [1:0] chk_arburst,
    input logic chk_arlock,
    input logic [3:0] chk_arcache,
    input logic [2:0] chk_arprot,
    input logic chk_awvalid,
    input logic [39:0] chk_awaddr,
    input logic [3:0] chk_awid,
    input logic [7:0] chk_awlen,
    input logic [2:0] chk_awsize,
    input logic [1:0] chk_awburst,
    input logic chk_awlock,
    input logic [3:0] chk_awcache,
    input logic [2:0] chk_awprot,
    input logic [3:0] chk_awuser,
    input logic chk_wvalid,
    input logic [127:0] chk_wdata,
    input logic [15:0] chk_wstrb,
    input logic chk_wlast,
`ifdef RDD_TRIPLE
    input logic third_arvalid,
    input logic [39:0] third_araddr,
    input logic [3:0] third_arid,
    input logic [7:0] third_arlen,
    input logic [2:0] third_arsize,
    input logic [1:0] third_arburst,
    input logic third_arlock,
    input logic [3:0] third_arcache,
    input logic [2:0] third_arprot,
    input logic third_awvalid,
    input logic [39:0] third_awaddr,
    input logic [3:0] third_awid,
    input logic [7:0] third_awlen,
    input logic [2:0] third_awsize,
    input logic [1:0] third_awburst,
    input logic third_awlock,
    input logic [3:0] third_awcache,
    input logic [2:0] third_awprot,
    input logic [3:0] third_awuser,
    input logic third_wvalid,
    input logic [127:0] third_wdata,
    input logic [15:0] third_wstrb,
    input logic third_wlast,
`endif
    input logic err_resync_start,
    input logic rbk_resume,
    input logic [6:0] cmp_mismatch_q,
    input logic sig_cmp_valid,
    input logic sig_cmp_mismatch,
    input logic sig_cmp_test,
    input logic [1:0] sig_cmp_vote,
    input logic stc_st_active,
    input logic fab_arvalid,
    input logic fab_arready,
    input logic [5:0] fab_arid,
    input logic [39:0] fab_araddr,
    input logic [7:0] fab_arlen,
    input logic [2:0] fab_arsize,
    input logic [1:0] fab_arburst,
    input logic fab_arlock,
    input logic [3:0] fab_arcache,
    input logic [2:0] fab_arprot,
    input logic fab_awvalid,
    input logic fab_awready,
    input logic [5:0] fab_awid,
    input logic [39:0] fab_awaddr,
    input logic [7:0] fab_awlen,
    input logic [2:0] fab_awsize,
    input logic [1:0] fab_awburst,
    input logic fab_awlock,
    input logic [3:0] fab_awcache,
    input logic [2:0] fab_awprot,
    input logic [3:0] fab_awuser,
    input logic fab_wvalid,
    input logic fab_wready,
    input logic [127:0] fab_wdata,
    input logic [15:0] fab_wstrb,
    input logic fab_wlast,
    input logic fab_rready,
    input logic fab_bready,
    input logic fab_rvalid,
    input logic [5:0] fab_rid,
    input logic fab_bvalid,
    input logic [5:0] fab_bid,
    input logic fab_inv_valid,
    input logic fab_inv_ready,
    input logic [1:0] fab_inv_core,
    input logic chk_rready,
    input logic chk_bready,
    input logic chk_inv_ready,
    input logic rbk_split_q,
    input logic rbk_switch_busy,
    input logic rbk_halt_req,
    input logic err_switch_start,
    input logic vsb_chk_drained,
    input logic stg_rel_ready,
    input logic [6:0] cmp_main_out_q,
    input logic err_uncorr,
    input logic rq_push,
    input logic rq_pop,
    input logic rq_full,
    input logic rq_empty,
    input logic aw_push,
    input logic aw_pop,
    input logic aw_full,
    input logic aw_empty,
    input logic w_push,
    input logic w_pop,
    input logic w_full,
    input logic w_empty,
    input logic r_push,
    input logic r_pop,
    input logic r_full,
    input logic r_empty,
    input logic b_push,
    input logic b_pop,
    input logic b_full,
    input logic b_empty,
    input logic inv_push,
    input logic inv_pop,
    input logic inv_full,
    input logic inv_empty,
    input logic fab_core_aw_valid,
    input logic fab_core_aw_want,
    input logic fab_core_ar_valid,
    input logic fab_rd_room,
    input logic fab_ar_load,
    input logic fab_atomic_fire,
    input logic fab_r_deliver,
    input logic fab_ans_r_push,
    input logic fab_b_deliver,
    input logic fab_ans_b_push,
    input logic fab_core_aw_fire,
    input logic [144:0] fab_core_w_req,
    input logic chk_rq_push,
    input logic chk_rq_pop,
    input logic chk_rq_full,
    input logic chk_rq_empty,
    input logic chk_r_push,
    input logic chk_r_pop,
    input logic chk_r_full,
    input logic chk_r_empty,
    input logic chk_b_push,
    input logic chk_b_pop,
    input logic chk_b_full,
    input logic chk_b_empty,
    input logic chk_inv_push,
    input logic chk_inv_pop,
    input logic chk_inv_full,
    input logic chk_inv_empty,
    input logic fab_r_deliver_main,
    input logic fab_b_deliver_main,
    input logic fab_chk_ar_valid,
    input logic fab_chk_ar_load,
    input logic [64:0] fab_chk_ar_req,
    input logic fab_chk_aw_valid,
    input logic fab_chk_aw_want,
    input logic fab_chk_aw_fire,
    input logic fab_chk_idle,
    input logic fab_chk_rd_room
);

  // Stagger: every checker input is the main input of two cycles earlier
  logic [1:0] since_reset;
  wire [410:0] main_bundle = {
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
  wire [410:0] chk_bundle = {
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 2'd0;
    else if (since_reset != 2'd2) since_reset <= since_reset + 2'd1;
  end

  a_stagger :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset == 2'd2 && !rbk_split_q |->
                   chk_bundle == $past(
      main_bundle, 2
  ))
  else $error("rdd_stg: stagger slip, checker input differs from main input of two cycles earlier");

`ifdef RDD_TRIPLE
  // Third core: the main input of exactly three cycles earlier
  logic [1:0] third_history;
  wire [410:0] third_bundle = {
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) third_history <= 2'd0;
    else if (third_history != 2'd3) third_history <= third_history + 2'd1;
  end

  a_third_stagger :
  assert property (@(posedge clk) disable iff (!rst_n) third_history == 2'd3 |->
                   third_bundle == $past(
      main_bundle, 3
  ))
  else
    $error("rdd_stg: stagger slip, third core input differs from main input of 3 cycles earlier");
`endif

  // Compare before issue: main requests whose cycle left the main core in
  // the majority, four cycles after acceptance, or five with a third core
`ifdef RDD_TRIPLE
  localparam int Release = 5;
`else
  localparam int Release = 4;
`endif
  typedef logic [64:0] ar_word_t;
  typedef logic [68:0] aw_word_t;
  ar_word_t ar_stage[1:Release];
  aw_word_t aw_stage[1:Release];
  logic [Release:1] ar_live;
  logic [Release:1] aw_live;
  ar_word_t clean_ar[$];
  aw_word_t clean_aw[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_live <= '0;
      aw_live <= '0;
      clean_ar.delete();
      clean_aw.delete();
    end else begin
      ar_live <= {ar_live[Release-1:1], main_arvalid & main_arready};
      aw_live <= {aw_live[Release-1:1], main_awvalid & main_awready};
      ar_stage[1] <= {
        main_arid,
        main_araddr,
        main_arlen,
        main_arsize,
        main_arburst,
        main_arlock,
        main_arcache,
        main_arprot
      };
      aw_stage[1] <= {
        main_awid,
        main_awaddr,
        main_awlen,
        main_awsize,
        main_awburst,
        main_awlock,
        main_awcache,
        main_awprot,
        main_awuser
      };
      for (int s = 2; s <= Release; s++) begin
        ar_stage[s] <= ar_stage[s-1];
        aw_stage[s] <= aw_stage[s-1];
      end
      if (ar_live[Release] && cmp_main_out_q == '0) begin
        clean_ar.push_back(ar_stage[Release]);
        if (clean_ar.size() > 64) clean_ar.pop_front();
      end
      if (aw_live[Release] && cmp_main_out_q == '0) begin
        clean_aw.push_back(aw_stage[Release]);
        if (clean_aw.size() > 64) clean_aw.pop_front();
      end
      if (fab_arvalid && fab_arready && fab_arid[5:4] == 2'b00) begin
        automatic int found = -1;
        automatic
        ar_word_t
        word = {
          fab_arid[3:0],
          fab_araddr,
          fab_arlen,
          fab_arsize,
          fab_arburst,
          fab_arlock,
          fab_arcache,
          fab_arprot
        };
        foreach (clean_ar[i]) if (found < 0 && clean_ar[i] == word) found = i;
        if (found < 0) $error("rdd_stg: core read %h left without a clean compare", fab_araddr);
        else clean_ar.delete(found);
      end
      if (fab_awvalid && fab_awready && fab_awid[5:4] == 2'b00) begin
        automatic int found = -1;
        automatic
        aw_word_t
        word = {
          fab_awid[3:0],
          fab_awaddr,
          fab_awlen,
          fab_awsize,
          fab_awburst,
          fab_awlock,
          fab_awcache,
          fab_awprot,
          fab_awuser
        };
        foreach (clean_aw[i]) if (found < 0 && clean_aw[i] == word) found = i;
        if (found < 0) $error("rdd_stg: core write %h left without a clean compare", fab_awaddr);
        else clean_aw.delete(found);
      end
    end
  end

`ifdef RDD_TRIPLE
  // Majority before issue: a core request reaches the fabric only from a cycle
  // in which the main core's copy equals the checker's of two cycles later or
  // the third core's of three cycles later. The write data goes with its
  // special write into the fabric master's queues, because W carries no ID.
  // A masked core votes only during a resynchronization, when nothing goes
  // out at all (below).
  typedef logic [144:0] w_word_t;
  ar_word_t main_ar_h[1:3];
  aw_word_t main_aw_h[1:3];
  w_word_t main_w_h[1:3];
  logic [3:1] main_ar_live;
  logic [3:1] main_aw_live;
  logic [3:1] main_w_live;
  logic chk_ar_live;
  logic chk_aw_live;
  logic chk_w_live;
  ar_word_t chk_ar_h;
  aw_word_t chk_aw_h;
  w_word_t chk_w_h;
  ar_word_t major_ar[$];
  aw_word_t major_aw[$];
  w_word_t major_w[$];

  wire ar_word_t main_ar_word = {
    main_arid,
    main_araddr,
    main_arlen,
    main_arsize,
    main_arburst,
    main_arlock,
    main_arcache,
    main_arprot
  };
  wire ar_word_t chk_ar_word = {
    chk_arid, chk_araddr, chk_arlen, chk_arsize, chk_arburst, chk_arlock, chk_arcache, chk_arprot
  };
  wire ar_word_t third_ar_word = {
    third_arid,
    third_araddr,
    third_arlen,
    third_arsize,
    third_arburst,
    third_arlock,
    third_arcache,
    third_arprot
  };
  wire aw_word_t main_aw_word = {
    main_awid,
    main_awaddr,
    main_awlen,
    main_awsize,
    main_awburst,
    main_awlock,
    main_awcache,
    main_awprot,
    main_awuser
  };
  wire aw_word_t chk_aw_word = {
    chk_awid,
    chk_awaddr,
    chk_awlen,
    chk_awsize,
    chk_awburst,
    chk_awlock,
    chk_awcache,
    chk_awprot,
    chk_awuser
  };
  wire aw_word_t third_aw_word = {
    third_awid,
    third_awaddr,
    third_awlen,
    third_awsize,
    third_awburst,
    third_awlock,
    third_awcache,
    third_awprot,
    third_awuser
  };
  wire w_word_t main_w_word = {main_wdata, main_wstrb, main_wlast};
  wire w_word_t chk_w_word = {chk_wdata, chk_wstrb, chk_wlast};
  wire w_word_t third_w_word = {third_wdata, third_wstrb, third_wlast};
  wire ar_word_t fab_ar_word = {
    fab_arid[3:0],
    fab_araddr,
    fab_arlen,
    fab_arsize,
    fab_arburst,
    fab_arlock,
    fab_arcache,
    fab_arprot
  };
  wire aw_word_t fab_aw_word = {
    fab_awid[3:0],
    fab_awaddr,
    fab_awlen,
    fab_awsize,
    fab_awburst,
    fab_awlock,
    fab_awcache,
    fab_awprot,
    fab_awuser
  };

  wire ar_major = main_ar_live[3] && ((chk_ar_live && chk_ar_h == main_ar_h[3]) ||
                                      (third_arvalid && third_ar_word == main_ar_h[3]));
  wire aw_major = main_aw_live[3] && ((chk_aw_live && chk_aw_h == main_aw_h[3]) ||
                                      (third_awvalid && third_aw_word == main_aw_h[3]));
  wire w_major = main_w_live[3] && ((chk_w_live && chk_w_h == main_w_h[3]) ||
                                    (third_wvalid && third_w_word == main_w_h[3]));
  wire fab_core_ar_fire = fab_arvalid && fab_arready && !fab_arid[5];
  wire fab_core_aw_sent = fab_awvalid && fab_awready && !fab_awid[5];
  int ar_found;
  int aw_found;
  int w_found;

  always_comb begin
    ar_found = -1;
    aw_found = -1;
    w_found  = -1;
    foreach (major_ar[i]) if (ar_found < 0 && major_ar[i] == fab_ar_word) ar_found = i;
    foreach (major_aw[i]) if (aw_found < 0 && major_aw[i] == fab_aw_word) aw_found = i;
    foreach (major_w[i]) if (w_found < 0 && major_w[i] == fab_core_w_req) w_found = i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_ar_live <= '0;
      main_aw_live <= '0;
      main_w_live  <= '0;
      chk_ar_live  <= 1'b0;
      chk_aw_live  <= 1'b0;
      chk_w_live   <= 1'b0;
      major_ar.delete();
      major_aw.delete();
      major_w.delete();
    end else begin
      main_ar_live <= {main_ar_live[2:1], main_arvalid & main_arready};
      main_aw_live <= {main_aw_live[2:1], main_awvalid & main_awready};
      main_w_live  <= {main_w_live[2:1], main_wvalid & main_wready};
      main_ar_h[1] <= main_ar_word;
      main_aw_h[1] <= main_aw_word;
      main_w_h[1]  <= main_w_word;
      for (int s = 2; s <= 3; s++) begin
        main_ar_h[s] <= main_ar_h[s-1];
        main_aw_h[s] <= main_aw_h[s-1];
        main_w_h[s]  <= main_w_h[s-1];
      end
      chk_ar_live <= chk_arvalid;
      chk_aw_live <= chk_awvalid;
      chk_w_live <= chk_wvalid;
      chk_ar_h <= chk_ar_word;
      chk_aw_h <= chk_aw_word;
      chk_w_h <= chk_w_word;
      if (fab_core_ar_fire && ar_found >= 0) major_ar.delete(ar_found);
      if (fab_core_aw_sent && aw_found >= 0) major_aw.delete(aw_found);
      if (fab_core_aw_fire && w_found >= 0) major_w.delete(w_found);
      if (ar_major) major_ar.push_back(main_ar_h[3]);
      if (aw_major) major_aw.push_back(main_aw_h[3]);
      if (w_major) major_w.push_back(main_w_h[3]);
      if (major_ar.size() > 64) major_ar.pop_front();
      if (major_aw.size() > 64) major_aw.pop_front();
      if (major_w.size() > 64) major_w.pop_front();
    end
  end

  a_vote_ar :
  assert property (@(posedge clk) disable iff (!rst_n) fab_core_ar_fire |-> ar_found >= 0)
  else $error("rdd_stg: core read %h left without the main core in the majority", fab_araddr);
  a_vote_aw :
  assert property (@(posedge clk) disable iff (!rst_n) fab_core_aw_sent |-> aw_found >= 0)
  else $error("rdd_stg: core write %h left without the main core in the majority", fab_awaddr);
  a_vote_w :
  assert property (@(posedge clk) disable iff (!rst_n) fab_core_aw_fire |-> w_found >= 0)
  else $error("rdd_stg: core write data queued without the main core in the majority");

  // Nothing new reaches the fabric from a resynchronization start to the main
  // core's resume at its port
  logic resync_run_q;
  logic resync_resume_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_run_q <= 1'b0;
      resync_resume_q <= 1'b0;
    end else begin
      resync_resume_q <= resync_run_q && rbk_resume;
      if (err_resync_start) resync_run_q <= 1'b1;
      else if (rbk_resume) resync_run_q <= 1'b0;
    end
  end

  a_resync_no_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_resync_start || resync_run_q || resync_resume_q |-> !fab_ar_load && !fab_core_aw_fire)
  else $error("rdd_stg: core request sent during a resynchronization");

`endif

  // Vote block: a classified difference outside self-test (a group mismatch, a signature mismatch
  // or a signature vote other than equal) blocks every new core request at the fabric port from
  // the cycle in which it reaches this unit (T+2) through the main core's resume. A request is new
  // when its valid was not up and waiting for ready in the previous cycle. A core write enters
  // only empty AW and W queues, so its W beat is the head of the W queue until it leaves.
  logic fab_ar_owed_q;
  logic fab_aw_owed_q;
  logic fab_w_owed_q;
  logic w_core_q;
  logic vote_block_q;

  wire vote_event = !stc_st_active && (cmp_mismatch_q != '0 ||
      (sig_cmp_valid && !sig_cmp_test && (sig_cmp_mismatch || sig_cmp_vote != 2'b00)));
  wire vote_block = vote_event || vote_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_ar_owed_q <= 1'b0;
      fab_aw_owed_q <= 1'b0;
      fab_w_owed_q <= 1'b0;
      w_core_q <= 1'b0;
      vote_block_q <= 1'b0;
    end else begin
      fab_ar_owed_q <= fab_arvalid && !fab_arready;
      fab_aw_owed_q <= fab_awvalid && !fab_awready;
      fab_w_owed_q <= fab_wvalid && !fab_wready;
      if (fab_core_aw_fire) w_core_q <= 1'b1;
      else if (w_pop) w_core_q <= 1'b0;
      vote_block_q <= vote_block && !main_resume;
    end
  end

  a_core_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) fab_core_aw_fire |-> aw_empty && w_empty)
  else $error("rdd_stg: core write queued behind another write");
  a_vote_no_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      vote_block |-> !(fab_arvalid && !fab_arid[5] && !fab_ar_owed_q))
  else $error("rdd_stg: core read %h first shown between T+2 of a mismatch and the resume",
              fab_araddr);
  a_vote_no_new_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      vote_block |-> !(fab_awvalid && !fab_awid[5] && !fab_aw_owed_q))
  else $error("rdd_stg: core write %h first shown between T+2 of a mismatch and the resume",
              fab_awaddr);
  a_vote_no_new_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      vote_block |-> !(fab_wvalid && w_core_q && !fab_w_owed_q))
  else $error("rdd_stg: core write data first shown between T+2 of a mismatch and the resume");

  // Halt: a core request that the fabric master took in before halt rises at the main core's
  // port may still first show in that cycle. From the next cycle until resume none first shows,
  // and a request that was not on the port is dropped.
  logic halt_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) halt_seen_q <= 1'b0;
    else halt_seen_q <= main_halt;
  end

  wire halt_hold = main_halt && halt_seen_q && !main_resume;

  a_halt_no_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt_hold |-> !(fab_arvalid && !fab_arid[5] && !fab_ar_owed_q))
  else $error("rdd_stg: core read %h id %h first shown after halt rose", fab_araddr, fab_arid);
  a_halt_no_new_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt_hold |-> !(fab_awvalid && !fab_awid[5] && !fab_aw_owed_q))
  else $error("rdd_stg: core write %h id %h first shown after halt rose", fab_awaddr, fab_awid);

  // Fabric channels: valid held until ready, payload stable
  a_fab_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fab_arvalid && !fab_arready |=>
                   fab_arvalid && $stable(
      {fab_arid, fab_araddr, fab_arlen, fab_arsize,
                                           fab_arburst, fab_arlock, fab_arcache, fab_arprot}
  ));
  a_fab_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fab_awvalid && !fab_awready |=>
                   fab_awvalid && $stable(
      {fab_awid, fab_awaddr, fab_awlen, fab_awsize,
                                           fab_awburst, fab_awlock, fab_awcache, fab_awprot,
                                           fab_awuser}
  ));
  a_fab_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fab_wvalid && !fab_wready |=>
                   fab_wvalid && $stable(
      {fab_wdata, fab_wstrb, fab_wlast}
  ));

  // Core channels: held until ready, except that a halt abandons them
  a_core_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) main_rvalid && !main_rready |=>
                   main_halt || (main_rvalid && $stable(
      {main_rid, main_rdata, main_rresp, main_rlast}
  )));
  a_core_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) main_bvalid && !main_bready |=>
                   main_halt || (main_bvalid && $stable(
      {main_bid, main_bresp}
  )));
  // A switch withdraws the invalidation from the cycle after its start
  wire inv_block = err_switch_start || rbk_switch_busy;

  a_core_inv_hold :
  assert property (@(posedge clk) disable iff (!rst_n) main_inv_valid && !main_inv_ready &&
                   !inv_block |=> main_inv_valid && $stable(
      main_inv_addr
  ));

  // Nothing new after the uncorrectable state
  a_uncorr_no_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
                   err_uncorr && (!fab_arvalid || fab_arready) |=> !fab_arvalid);
  a_uncorr_no_release :
  assert property (@(posedge clk) disable iff (!rst_n) err_uncorr |-> !stg_rel_ready);

  // Queues
  a_rq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_push && rq_full && !rq_pop));
  a_rq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_pop && rq_empty));
  a_aw_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(aw_push && aw_full && !aw_pop));
  a_w_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(w_push && w_full && !w_pop));
  a_r_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_push && r_full && !r_pop));
  a_r_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_pop && r_empty));
  a_b_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(b_push && b_full && !b_pop));
  a_b_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(b_pop && b_empty));
  a_inv_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(inv_push && inv_full && !inv_pop));
  a_inv_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(inv_pop && inv_empty));

  // Input rules of rdd_stg_fabric
  a_aw_valid_wants :
  assert property (@(posedge clk) disable iff (!rst_n) fab_core_aw_valid |-> fab_core_aw_want)
  else $error("rdd_stg: special write offered without core_aw_want, a release could be lost");
  a_one_read_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(fab_ar_load && fab_atomic_fire))
  else $error("rdd_stg: AR and atomic accepted in one cycle, the read total undercounts");
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) fab_core_ar_valid |-> fab_rd_room)
  else $error("rdd_stg: read offered without rd_room, the read counts could wrap");
  a_r_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(fab_r_deliver && fab_ans_r_push))
  else $error("rdd_stg: fabric R and log answer pushed in one cycle");
  a_b_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(fab_b_deliver && fab_ans_b_push))
  else $error("rdd_stg: fabric B and log answer pushed in one cycle");

  // Split mode
  // In lockstep no request or released store of the checker reaches the port,
  // and the checker's own path, queues and counts stay empty
  a_lockstep_no_chk_ar :
  assert property (@(posedge clk) disable iff (!rst_n) !rbk_split_q |->
                   !(fab_arvalid && fab_arid[4]))
  else $error("rdd_stg: read with ID bit 4 set on the fabric port in lockstep");
  a_lockstep_no_chk_aw :
  assert property (@(posedge clk) disable iff (!rst_n) !rbk_split_q |->
                   !(fab_awvalid && fab_awid[4]))
  else $error("rdd_stg: write with ID bit 4 set on the fabric port in lockstep");
  a_lockstep_chk_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !rbk_split_q |->
                   !fab_chk_ar_valid && !fab_chk_aw_valid && !chk_rq_push)
  else $error("rdd_stg: checker request path active in lockstep");

  // The checker's own core channels hold like the main core's
  a_chk_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rbk_split_q && chk_rvalid && !chk_rready |=>
                   chk_halt || (chk_rvalid && $stable(
      {chk_rid, chk_rdata, chk_rresp, chk_rlast}
  )));
  a_chk_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rbk_split_q && chk_bvalid && !chk_bready |=>
                   chk_halt || (chk_bvalid && $stable(
      {chk_bid, chk_bresp}
  )));
  a_chk_inv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rbk_split_q && chk_inv_valid && !chk_inv_ready && !inv_block |=>
                   chk_inv_valid && $stable(
      chk_inv_addr
  ));

  // Input rules of rdd_stg_fabric for the checker's requests
  a_chk_aw_wants :
  assert property (@(posedge clk) disable iff (!rst_n) fab_chk_aw_valid |-> fab_chk_aw_want)
  else $error("rdd_stg: checker special write offered without its want, a release could be lost");
  a_chk_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) fab_chk_ar_valid |-> fab_chk_rd_room)
  else $error("rdd_stg: checker read offered without room, its counts could wrap");

  // A checker special request leaves only with nothing else of the checker
  // outstanding, and nothing else of the checker leaves until it is answered
  logic chk_special_out_q;
  wire chk_special_load = (fab_chk_ar_load && !fab_chk_ar_req[4]) || fab_chk_aw_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_special_out_q <= 1'b0;
    else if (chk_special_load) chk_special_out_q <= 1'b1;
    else if (fab_chk_idle || rbk_halt_req) chk_special_out_q <= 1'b0;
  end

  a_chk_special_alone :
  assert property (@(posedge clk) disable iff (!rst_n) chk_special_load |-> fab_chk_idle)
  else $error("rdd_stg: checker special request sent with another checker request outstanding");
  a_chk_special_first :
  assert property (@(posedge clk) disable iff (!rst_n) chk_special_load |-> vsb_chk_drained)
  else $error("rdd_stg: checker special request sent before its older stores were acknowledged");
  a_chk_nothing_beside_special :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_special_out_q |-> !fab_chk_ar_load && !fab_chk_aw_fire)
  else $error("rdd_stg: checker request sent beside its outstanding special request");

  // Responses go by ID bit 4 to that core's queues
  a_route_main_r :
  assert property (@(posedge clk) disable iff (!rst_n) fab_r_deliver_main |-> !fab_rid[4])
  else $error("rdd_stg: response with ID bit 4 set delivered to the main core");
  a_route_chk_r :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_r_push |-> fab_rvalid && fab_rready && fab_rid[5:4] == 2'b01)
  else $error("rdd_stg: response delivered to the checker without its ID");
  a_route_main_b :
  assert property (@(posedge clk) disable iff (!rst_n) fab_b_deliver_main |-> !fab_bid[4])
  else $error("rdd_stg: write response with ID bit 4 set delivered to the main core");
  a_route_chk_b :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_b_push |-> fab_bvalid && fab_bready && fab_bid[5:4] == 2'b01)
  else $error("rdd_stg: write response delivered to the checker without its ID");

  // Invalidations: a switch drops them and keeps both queues empty, and in
  // split mode a mask of 00 is taken and dropped
  a_switch_drops_inv :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_switch_busy |->
                   !inv_push && !chk_inv_push && fab_inv_ready)
  else $error("rdd_stg: invalidation queued or held off during a switch");
  a_switch_inv_low :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      inv_block
  ) |-> !main_inv_valid && (!rbk_split_q || !chk_inv_valid))
  else $error("rdd_stg: invalidation offered to a core during a switch");
  a_split_mask_none :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rbk_split_q && fab_inv_valid && fab_inv_ready && fab_inv_core == 2'b00 |->
                   !inv_push && !chk_inv_push)
  else $error("rdd_stg: invalidation with an empty core mask queued");
  a_split_mask_route :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rbk_split_q && !rbk_switch_busy && fab_inv_valid && fab_inv_ready |->
                   inv_push == fab_inv_core[0] && chk_inv_push == fab_inv_core[1])
  else $error("rdd_stg: invalidation not queued for exactly the cores of its mask");
  a_lockstep_mask_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !rbk_split_q && !rbk_switch_busy && fab_inv_valid && fab_inv_ready |->
                   inv_push && !chk_inv_push)
  else $error("rdd_stg: lockstep invalidation not queued for the main core alone");

  // In split mode halt and the restore fields reach both cores in the same
  // cycle, and the checker resumes without the exclusive flag
  a_split_restore_fields :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_split_q |->
                   {chk_halt, chk_dc_inv, chk_rst_we, chk_rst_class, chk_rst_index,
                    chk_rst_value, chk_resume} ==
                   {main_halt, main_dc_inv, main_rst_we, main_rst_class, main_rst_index,
                    main_rst_value, main_resume} && !chk_resume_excl)
  else $error("rdd_stg: checker restore port differs from the main core's in split mode");

  // The checker's queues
  a_chk_rq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_rq_push && chk_rq_full && !chk_rq_pop));
  a_chk_rq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_rq_pop && chk_rq_empty));
  a_chk_r_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_r_push && chk_r_full && !chk_r_pop));
  a_chk_r_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_r_pop && chk_r_empty));
  a_chk_b_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_b_push && chk_b_full && !chk_b_pop));
  a_chk_b_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_b_pop && chk_b_empty));
  a_chk_inv_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(chk_inv_push && chk_inv_full && !chk_inv_pop));
  a_chk_inv_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_inv_pop && chk_inv_empty));

  // No transfer accepted in reset
  // The unit's reset stage can power up low in a two-state simulator, and then no reset edge
  // reaches the flops before the first clock, so the check starts at the second edge.
  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

  a_reset_readies :
  assert property (@(posedge clk) clocked && !rst_n |-> !(main_ret_ready || main_arready || main_awready ||
                                               main_wready || chk_ret_ready || chk_arready ||
                                               chk_awready || chk_wready || fab_rready ||
                                               fab_bready || fab_inv_ready || stg_rel_ready));
`ifdef RDD_TRIPLE
  a_reset_third_readies :
  assert property (@(posedge clk) clocked && !rst_n |-> !(third_ret_ready || third_arready ||
                                               third_awready || third_wready));
`endif

endmodule

bind rdd_stg rdd_stg_chk u_rdd_stg_chk (
    .*,
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_stg_rst_n),
    .rq_push(u_issue.u_read_queue.push),
    .rq_pop(u_issue.u_read_queue.pop),
    .rq_full(u_issue.u_read_queue.full),
    .rq_empty(u_issue.u_read_queue.empty),
    .aw_push(u_fabric.u_aw_queue.push),
    .aw_pop(u_fabric.u_aw_queue.pop),
    .aw_full(u_fabric.u_aw_queue.full),
    .aw_empty(u_fabric.u_aw_queue.empty),
    .w_push(u_fabric.u_w_queue.push),
    .w_pop(u_fabric.u_w_queue.pop),
    .w_full(u_fabric.u_w_queue.full),
    .w_empty(u_fabric.u_w_queue.empty),
    .r_push(u_fabric.u_r_queue.push),
    .r_pop(u_fabric.u_r_queue.pop),
    .r_full(u_fabric.u_r_queue.full),
    .r_empty(u_fabric.u_r_queue.empty),
    .b_push(u_fabric.u_b_queue.push),
    .b_pop(u_fabric.u_b_queue.pop),
    .b_full(u_fabric.u_b_queue.full),
    .b_empty(u_fabric.u_b_queue.empty),
    .inv_push(u_fabric.u_inv.u_main_queue.push),
    .inv_pop(u_fabric.u_inv.u_main_queue.pop),
    .inv_full(u_fabric.u_inv.u_main_queue.full),
    .inv_empty(u_fabric.u_inv.u_main_queue.empty),
    .fab_core_aw_valid(u_fabric.core_aw_valid),
    .fab_core_aw_want(u_fabric.core_aw_want),
    .fab_core_ar_valid(u_fabric.core_ar_valid),
    .fab_rd_room(u_fabric.rd_room),
    .fab_ar_load(u_fabric.ar_load),
    .fab_atomic_fire(u_fabric.atomic_fire),
    .fab_r_deliver(u_fabric.r_deliver),
    .fab_ans_r_push(u_fabric.ans_r_push),
    .fab_b_deliver(u_fabric.b_deliver),
    .fab_ans_b_push(u_fabric.ans_b_push),
    .fab_core_aw_fire(u_fabric.core_aw_fire),
    .fab_core_w_req(u_fabric.core_w_req),
    .chk_rq_push(u_chk_issue.u_read_queue.push),
    .chk_rq_pop(u_chk_issue.u_read_queue.pop),
    .chk_rq_full(u_chk_issue.u_read_queue.full),
    .chk_rq_empty(u_chk_issue.u_read_queue.empty),
    .chk_r_push(u_fabric.u_chk_r_queue.push),
    .chk_r_pop(u_fabric.u_chk_r_queue.pop),
    .chk_r_full(u_fabric.u_chk_r_queue.full),
    .chk_r_empty(u_fabric.u_chk_r_queue.empty),
    .chk_b_push(u_fabric.u_chk_b_queue.push),
    .chk_b_pop(u_fabric.u_chk_b_queue.pop),
    .chk_b_full(u_fabric.u_chk_b_queue.full),
    .chk_b_empty(u_fabric.u_chk_b_queue.empty),
    .chk_inv_push(u_fabric.u_inv.u_chk_queue.push),
    .chk_inv_pop(u_fabric.u_inv.u_chk_queue.pop),
    .chk_inv_full(u_fabric.u_inv.u_chk_queue.full),
    .chk_inv_empty(u_fabric.u_inv.u_chk_queue.empty),
    .fab_r_deliver_main(u_fabric.r_deliver),
    .fab_b_deliver_main(u_fabric.b_deliver),
    .fab_chk_ar_valid(u_fabric.chk_ar_valid),
    .fab_chk_ar_load(u_fabric.chk_ar_load),
    .fab_chk_ar_req(u_fabric.chk_ar_req),
    .fab_chk_aw_valid(u_fabric.chk_aw_valid),
    .fab_chk_aw_want(u_fabric.chk_aw_want),
    .fab_chk_aw_fire(u_fabric.chk_aw_fire),
    .fab_chk_idle(u_fabric.chk_idle),
    .fab_chk_rd_room(u_fabric.chk_rd_room)
);
