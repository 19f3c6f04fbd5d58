// Stagger and compare-before-issue properties of rdd_stg
module rdd_stg_props (
    clk,
    rst_n,
    split,
    main_bundle,
    chk_bundle,
    main_arvalid,
    main_arready,
    main_ar_req,
    chk_arvalid,
    chk_ar_req,
    main_awvalid,
    main_awready,
    main_aw_req,
    chk_awvalid,
    chk_aw_req,
`ifdef RDD_TRIPLE
    third_bundle,
    third_arvalid,
    third_ar_req,
    third_awvalid,
    third_aw_req,
`endif
    fab_arvalid,
    fab_arready,
    fab_arid,
    fab_ar_req,
    fab_awvalid,
    fab_awready,
    fab_awid,
    fab_aw_req,
    rq_mem,
    rq_rd_ptr,
    rq_wr_ptr,
    rq_count,
    slot_valid,
    slot_req,
    fab_ar_valid,
    fab_ar_word,
    wp_aw_valid,
    wp_aw_req,
    awq_mem,
    awq_rd_ptr,
    awq_wr_ptr,
    awq_count,
    sp_state,
    sp_wp,
    sp_cancel
);

  `include "rdd_defs.vh"

  parameter BUNDLE_W = 8;

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam AW_W = AW_REQ_W + 2;
  localparam RQ_DEPTH = 4;
  localparam AWQ_DEPTH = 2;
  localparam [2:0] SP_ASK = 3'd1;
  localparam [2:0] SP_ANS = 3'd2;
  localparam [2:0] SP_SEND = 3'd3;
  localparam [2:0] SP_WAIT = 3'd4;

  input logic clk;
  input logic rst_n;
  input logic split;
  input logic [BUNDLE_W-1:0] main_bundle;
  input logic [BUNDLE_W-1:0] chk_bundle;
  input logic main_arvalid;
  input logic main_arready;
  input logic [AR_REQ_W-1:0] main_ar_req;
  input logic chk_arvalid;
  input logic [AR_REQ_W-1:0] chk_ar_req;
  input logic main_awvalid;
  input logic main_awready;
  input logic [AW_REQ_W-1:0] main_aw_req;
  input logic chk_awvalid;
  input logic [AW_REQ_W-1:0] chk_aw_req;
`ifdef RDD_TRIPLE
  input logic [BUNDLE_W-1:0] third_bundle;
  input logic third_arvalid;
  input logic [AR_REQ_W-1:0] third_ar_req;
  input logic third_awvalid;
  input logic [AW_REQ_W-1:0] third_aw_req;
`endif
  input logic fab_arvalid;
  input logic fab_arready;
  input logic [RDD_FAB_ID_W-1:0] fab_arid;
  input logic [AR_REQ_W-1:0] fab_ar_req;
  input logic fab_awvalid;
  input logic fab_awready;
  input logic [RDD_FAB_ID_W-1:0] fab_awid;
  input logic [AW_REQ_W-1:0] fab_aw_req;
  input logic [AR_REQ_W-1:0] rq_mem[RQ_DEPTH];
  input logic [1:0] rq_rd_ptr;
  input logic [1:0] rq_wr_ptr;
  input logic [2:0] rq_count;
  input logic slot_valid;
  input logic [AR_REQ_W-1:0] slot_req;
  input logic fab_ar_valid;
  input logic [AR_REQ_W-1:0] fab_ar_word;
  input logic wp_aw_valid;
  input logic [AW_REQ_W-1:0] wp_aw_req;
  input logic [AW_W-1:0] awq_mem[AWQ_DEPTH];
  input logic awq_rd_ptr;
  input logic awq_wr_ptr;
  input logic [1:0] awq_count;
  input logic [2:0] sp_state;
  input logic sp_wp;
  input logic sp_cancel;

  int history;
  int ar_clean[logic [AR_REQ_W-1:0]];
  int aw_clean[logic [AW_REQ_W-1:0]];
  logic ar_issue_ok;
  logic aw_issue_ok;

  // A main request accepted in cycle t is clean in t+4 when the checker's
  // copy of t+2 was equal. With a third core it is clean in t+5 when the
  // checker's copy of t+2 or the third core's of t+3 was equal, which is the
  // main core in a majority of three. In split mode nothing is compared and
  // every main request counts as clean.
`ifdef RDD_TRIPLE
  localparam int Release = 5;
`else
  localparam int Release = 4;
`endif
  logic [Release:1] ar_fire_h;
  logic [Release:1] aw_fire_h;
  logic [AR_REQ_W-1:0] ar_req_h[Release:1];
  logic [AW_REQ_W-1:0] aw_req_h[Release:1];
  logic [Release:3] ar_equal_h;
  logic [Release:3] aw_equal_h;
  logic [BUNDLE_W-1:0] main_bundle_h[3:1];

  wire ar_clean_now = ar_equal_h[Release];
  wire aw_clean_now = aw_equal_h[Release];
  wire ar_core_issue = fab_arvalid && fab_arready && !fab_arid[RDD_FAB_ID_STORE_BIT] &&
      !fab_arid[RDD_FAB_ID_CORE_BIT];
  wire aw_core_issue = fab_awvalid && fab_awready && !fab_awid[RDD_FAB_ID_STORE_BIT] &&
      !fab_awid[RDD_FAB_ID_CORE_BIT];

  always_comb begin
    ar_issue_ok = (ar_clean.exists(fab_ar_req) && ar_clean[fab_ar_req] > 0) ||
        (ar_clean_now && ar_req_h[Release] == fab_ar_req);
    aw_issue_ok = (aw_clean.exists(fab_aw_req) && aw_clean[fab_aw_req] > 0) ||
        (aw_clean_now && aw_req_h[Release] == fab_aw_req);
  end

  // Requests on their way to the fabric, and whether the clean compares of
  // each word cover them. The credit tables are associative arrays, which
  // always_comb cannot follow, so the check is taken from the settled state
  // on the falling edge.
  logic ar_waiting_ok;
  logic aw_waiting_ok;
  logic special_live;

  assign special_live = sp_state == SP_ASK || sp_state == SP_SEND ||
      (sp_state == SP_ANS && !sp_cancel);

  always @(negedge clk) begin
    int ar_waiting[logic [AR_REQ_W-1:0]];
    int aw_waiting[logic [AW_REQ_W-1:0]];
    logic [AR_REQ_W-1:0] ar_word;
    logic [AW_W-1:0] aw_word;

    ar_waiting.delete();
    aw_waiting.delete();
    for (int pos = 0; pos < RQ_DEPTH; pos++) begin
      ar_word = rq_mem[(int'(rq_rd_ptr) + pos) % RQ_DEPTH];
      if (pos < int'(rq_count)) ar_waiting[ar_word] = ar_waiting[ar_word] + 1;
    end
    if (slot_valid) ar_waiting[slot_req] = ar_waiting[slot_req] + 1;
    if (fab_ar_valid) ar_waiting[fab_ar_word] = ar_waiting[fab_ar_word] + 1;
    ar_waiting_ok = 1'b1;
    foreach (ar_waiting[word]) begin
      if (!ar_clean.exists(word) || ar_clean[word] < ar_waiting[word]) ar_waiting_ok = 1'b0;
    end

    for (int pos = 0; pos < AWQ_DEPTH; pos++) begin
      aw_word = awq_mem[(int'(awq_rd_ptr) + pos) % AWQ_DEPTH];
      if (pos < int'(awq_count) && aw_word[AW_W-1:AW_W-2] == 2'b00) begin
        aw_waiting[aw_word[AW_REQ_W-1:0]] = aw_waiting[aw_word[AW_REQ_W-1:0]] + 1;
      end
    end
    if (wp_aw_valid) aw_waiting[wp_aw_req] = aw_waiting[wp_aw_req] + 1;
    aw_waiting_ok = 1'b1;
    foreach (aw_waiting[word]) begin
      if (!aw_clean.exists(word) || aw_clean[word] < aw_waiting[word]) aw_waiting_ok = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= 0;
      ar_fire_h <= '0;
      aw_fire_h <= '0;
      ar_equal_h <= '0;
      aw_equal_h <= '0;
      ar_clean.delete();
      aw_clean.delete();
    end else begin
      if (history < 4) history <= history + 1;
      main_bundle_h[1] <= main_bundle;
      main_bundle_h[2] <= main_bundle_h[1];
      main_bundle_h[3] <= main_bundle_h[2];
      ar_fire_h <= {ar_fire_h[Release-1:1], main_arvalid && main_arready};
      aw_fire_h <= {aw_fire_h[Release-1:1], main_awvalid && main_awready};
      ar_req_h[1] <= main_ar_req;
      aw_req_h[1] <= main_aw_req;
      for (int stage = 2; stage <= Release; stage++) begin
        ar_req_h[stage] <= ar_req_h[stage-1];
        aw_req_h[stage] <= aw_req_h[stage-1];
      end
      ar_equal_h[3] <= ar_fire_h[2] && (split || (chk_arvalid && (chk_ar_req == ar_req_h[2])));
      aw_equal_h[3] <= aw_fire_h[2] && (split || (chk_awvalid && (chk_aw_req == aw_req_h[2])));
`ifdef RDD_TRIPLE
      ar_equal_h[4] <= ar_equal_h[3] ||
          (ar_fire_h[3] && third_arvalid && (third_ar_req == ar_req_h[3]));
      aw_equal_h[4] <= aw_equal_h[3] ||
          (aw_fire_h[3] && third_awvalid && (third_aw_req == aw_req_h[3]));
`endif
      ar_equal_h[Release] <= ar_equal_h[Release-1];
      aw_equal_h[Release] <= aw_equal_h[Release-1];
      if (ar_clean_now) ar_clean[ar_req_h[Release]] = ar_clean[ar_req_h[Release]] + 1;
      if (aw_clean_now) aw_clean[aw_req_h[Release]] = aw_clean[aw_req_h[Release]] + 1;
      if (ar_core_issue && ar_clean.exists(fab_ar_req)) ar_clean[fab_ar_req] = ar_clean[fab_ar_req] - 1;
      if (aw_core_issue && aw_clean.exists(fab_aw_req)) aw_clean[fab_aw_req] = aw_clean[fab_aw_req] - 1;
    end
  end

  a_stagger :
  assert property (@(posedge clk) disable iff (!rst_n)
      (history >= 2) && !split |-> (chk_bundle == main_bundle_h[2]))
  else $error("rdd_stg_props: checker bundle differs from the main bundle of two cycles earlier");

`ifdef RDD_TRIPLE
  a_third_stagger :
  assert property (@(posedge clk) disable iff (!rst_n)
      (history >= 3) |-> (third_bundle == main_bundle_h[3]))
  else $error("rdd_stg_props: third core bundle differs from the main bundle of 3 cycles earlier");
`endif

  a_ar_compared :
  assert property (@(posedge clk) disable iff (!rst_n) ar_core_issue |-> ar_issue_ok)
  else $error("rdd_stg_props: fabric AR %h was not compared clean", fab_ar_req);

  a_aw_compared :
  assert property (@(posedge clk) disable iff (!rst_n) aw_core_issue |-> aw_issue_ok)
  else $error("rdd_stg_props: fabric AW %h was not compared clean", fab_aw_req);

  // Issue queues and the special request engine
  a_queues_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_count <= RQ_DEPTH && rq_wr_ptr == rq_rd_ptr + rq_count[1:0] &&
      awq_count <= AWQ_DEPTH && awq_wr_ptr == (awq_rd_ptr ^ awq_count[0]))
  else $error("rdd_stg_props: read or AW queue count and pointers disagree");

  a_special_holds_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_state <= SP_WAIT && (!special_live || (sp_wp ? wp_aw_valid : slot_valid)))
  else $error("rdd_stg_props: special engine in state %0d without its request", sp_state);

  a_ar_waiting_compared :
  assert property (@(posedge clk) disable iff (!rst_n) ar_waiting_ok)
  else $error("rdd_stg_props: a read waiting for the fabric has no clean compare left");

  a_aw_waiting_compared :
  assert property (@(posedge clk) disable iff (!rst_n) aw_waiting_ok)
  else $error("rdd_stg_props: a special write waiting for the fabric has no clean compare left");

endmodule

bind rdd_stg rdd_stg_props #(
    .BUNDLE_W(4 + 1 + RDD_CORE_ID_W + 2 + 1 + RDD_CORE_ID_W + RDD_AXI_DATA_W + 3 + 1 + RDD_LINE_W +
              RDD_IRQ_W + 1 + 1 + 1 + 2 + 4 + 10 + 2 * RDD_XLEN + 1 + RDD_XLEN + 1)
) u_rdd_stg_props (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_stg_rst_n),
    .split(rbk_split_q),
    .main_bundle({
      main_ret_ready, main_awready, main_wready, main_arready, main_bvalid, main_bid, main_bresp,
      main_rvalid, main_rid, main_rdata, main_rresp, main_rlast, main_inv_valid, main_inv_addr,
      main_irq, main_st_drained, main_halt, main_dc_inv, main_rst_we, main_rst_class,
      main_rst_index, main_rst_value, main_resume, main_resume_pc, main_resume_excl
    }),
    .chk_bundle({
      chk_ret_ready, chk_awready, chk_wready, chk_arready, chk_bvalid, chk_bid, chk_bresp,
      chk_rvalid, chk_rid, chk_rdata, chk_rresp, chk_rlast, chk_inv_valid, chk_inv_addr,
      chk_irq, chk_st_drained, chk_halt, chk_dc_inv, chk_rst_we, chk_rst_class,
      chk_rst_index, chk_rst_value, chk_resume, chk_resume_pc, chk_resume_excl
    }),
    .main_arvalid(main_arvalid),
    .main_arready(main_arready),
    .main_ar_req(main_ar_req),
    .chk_arvalid(chk_arvalid),
    .chk_ar_req(chk_ar_req),
    .main_awvalid(main_awvalid),
    .main_awready(main_awready),
    .main_aw_req(main_aw_req),
    .chk_awvalid(chk_awvalid),
    .chk_aw_req(chk_aw_req),
`ifdef RDD_TRIPLE
    .third_bundle({
      third_ret_ready, third_awready, third_wready, third_arready, third_bvalid, third_bid,
      third_bresp, third_rvalid, third_rid, third_rdata, third_rresp, third_rlast,
      third_inv_valid, third_inv_addr, third_irq, third_st_drained, third_halt, third_dc_inv,
      third_rst_we, third_rst_class, third_rst_index, third_rst_value, third_resume,
      third_resume_pc, third_resume_excl
    }),
    .third_arvalid(third_arvalid),
    .third_ar_req({
      third_arid, third_araddr, third_arlen, third_arsize, third_arburst, third_arlock,
      third_arcache, third_arprot
    }),
    .third_awvalid(third_awvalid),
    .third_aw_req({
      third_awid, third_awaddr, third_awlen, third_awsize, third_awburst, third_awlock,
      third_awcache, third_awprot, third_awuser
    }),
`endif
    .fab_arvalid(fab_arvalid),
    .fab_arready(fab_arready),
    .fab_arid(fab_arid),
    .fab_ar_req({
      fab_arid[RDD_CORE_ID_W-1:0], fab_araddr, fab_arlen, fab_arsize, fab_arburst, fab_arlock,
      fab_arcache, fab_arprot
    }),
    .fab_awvalid(fab_awvalid),
    .fab_awready(fab_awready),
    .fab_awid(fab_awid),
    .fab_aw_req({
      fab_awid[RDD_CORE_ID_W-1:0], fab_awaddr, fab_awlen, fab_awsize, fab_awburst, fab_awlock,
      fab_awcache, fab_awprot, fab_awuser
    }),
    .rq_mem(u_issue.u_read_queue.mem_q),
    .rq_rd_ptr(u_issue.u_read_queue.rd_ptr_q),
    .rq_wr_ptr(u_issue.u_read_queue.wr_ptr_q),
    .rq_count(u_issue.u_read_queue.count_q),
    .slot_valid(u_issue.slot_valid_q),
    .slot_req(u_issue.slot_q),
    .fab_ar_valid(u_fabric.ar_valid_q),
    .fab_ar_word(u_fabric.ar_q),
    .wp_aw_valid(u_issue.wp_aw_valid_q),
    .wp_aw_req(u_issue.wp_aw_q),
    .awq_mem(u_fabric.u_aw_queue.mem_q),
    .awq_rd_ptr(u_fabric.u_aw_queue.rd_ptr_q),
    .awq_wr_ptr(u_fabric.u_aw_queue.wr_ptr_q),
    .awq_count(u_fabric.u_aw_queue.count_q),
    .sp_state(u_issue.sp_state_q),
    .sp_wp(u_issue.sp_wp_q),
    .sp_cancel(u_issue.sp_cancel_q)
);
