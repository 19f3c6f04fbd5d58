// Proof harness for rdd_stg on the reduced build
`ifdef RDD_FORMAL_CLEAN
`define RDD_FORMAL_CREDIT
`endif
`ifdef RDD_FORMAL_VOTE
`define RDD_FORMAL_HOLD
`endif
`ifdef RDD_FORMAL_HOLD
`define RDD_FORMAL_CREDIT
`endif
module rdd_stg_formal (
    clk,
    main_ret_valid,
    main_ret_pc,
    main_ret_dst_class,
    main_ret_dst_index,
    main_ret_value,
    main_ret_store,
    main_ret_st_addr,
    main_ret_st_data,
    main_ret_st_mask,
    main_ret_flags,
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
    main_arvalid,
    main_arid,
    main_araddr,
    main_arlen,
    main_arsize,
    main_arburst,
    main_arlock,
    main_arcache,
    main_arprot,
    main_rready,
    main_inv_ready,
    main_halt_ack,
    main_restore_ack,
    chk_ret_valid,
    chk_ret_pc,
    chk_ret_dst_class,
    chk_ret_dst_index,
    chk_ret_value,
    chk_ret_store,
    chk_ret_st_addr,
    chk_ret_st_data,
    chk_ret_st_mask,
    chk_ret_flags,
    chk_awvalid,
    chk_awid,
    chk_awaddr,
    chk_awlen,
    chk_awsize,
    chk_awburst,
    chk_awlock,
    chk_awcache,
    chk_awprot,
    chk_awuser,
    chk_wvalid,
    chk_wdata,
    chk_wstrb,
    chk_wlast,
    chk_bready,
    chk_arvalid,
    chk_arid,
    chk_araddr,
    chk_arlen,
    chk_arsize,
    chk_arburst,
    chk_arlock,
    chk_arcache,
    chk_arprot,
    chk_rready,
    chk_inv_ready,
    chk_halt_ack,
    chk_restore_ack,
`ifdef RDD_TRIPLE
    third_ret_valid,
    third_ret_pc,
    third_ret_dst_class,
    third_ret_dst_index,
    third_ret_value,
    third_ret_store,
    third_ret_st_addr,
    third_ret_st_data,
    third_ret_st_mask,
    third_ret_flags,
    third_awvalid,
    third_awid,
    third_awaddr,
    third_awlen,
    third_awsize,
    third_awburst,
    third_awlock,
    third_awcache,
    third_awprot,
    third_awuser,
    third_wvalid,
    third_wdata,
    third_wstrb,
    third_wlast,
    third_bready,
    third_arvalid,
    third_arid,
    third_araddr,
    third_arlen,
    third_arsize,
    third_arburst,
    third_arlock,
    third_arcache,
    third_arprot,
    third_rready,
    third_inv_ready,
    third_halt_ack,
    third_restore_ack,
`endif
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
    fab_inv_addr,
    fab_inv_core,
    irq_lines,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    vsb_lookup_keep_hit,
    vsb_lookup_next_hit,
    vsb_rel_valid,
    vsb_rel_addr,
    vsb_rel_data,
    vsb_rel_strb,
    vsb_rel_device,
    vsb_fence_hold,
    vsb_drained,
    vsb_space_ok,
    vsb_chk_lookup_keep_hit,
    vsb_chk_lookup_next_hit,
    vsb_chk_fence_hold,
    vsb_chk_drained,
    vsb_chk_space_ok,
    rcm_slot_ok,
    ivl_tag_room,
    rpl_ans_valid,
    rpl_ans_match,
    rpl_ans_resp,
    rpl_replay_pending,
    rpl_full,
    ivl_special_ok,
    rbk_halt_req,
    rbk_dc_inv,
    rbk_rst_we,
    rbk_rst_class,
    rbk_rst_index,
    rbk_rst_value,
    rbk_resume,
    rbk_resume_pc,
    rbk_resume_excl,
    rbk_busy,
    rbk_discard,
    rbk_switch_busy,
    rbk_chk_resume_pc,
    err_uncorr,
    err_resync_start,
    err_switch_start,
    stc_st_active,
    watch_ar_pick,
`ifdef RDD_FORMAL_VOTE
    watch_w_pick,
    err_mask_valid,
    err_mask_core,
    sig_cmp_vote,
`endif
    watch_aw_pick
);

  `include "rdd_defs.vh"

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam W_REQ_W = RDD_CMP_W_W - 1;
  localparam CNT_W = 4;
  localparam R_W = RDD_CORE_ID_W + RDD_AXI_DATA_W + 3;
  localparam B_W = RDD_CORE_ID_W + 2;
  localparam BUNDLE_W = 4 + (1 + B_W) + (1 + R_W) + (1 + RDD_LINE_W) + RDD_IRQ_W + 1 + 1 + 1 + 2 + 4
      + 10 + 2 * RDD_XLEN + 1 + RDD_XLEN + 1;

  input wire clk;

  // Reset in the first cycle only
  reg reset_done = 1'b0;
  wire rst_n = reset_done;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  // Ports and neighbours, all unconstrained except the comparator
  input wire [1:0] main_ret_valid;
  input wire [2*RDD_XLEN-1:0] main_ret_pc;
  input wire [3:0] main_ret_dst_class;
  input wire [9:0] main_ret_dst_index;
  input wire [2*RDD_XLEN-1:0] main_ret_value;
  input wire [1:0] main_ret_store;
  input wire [2*RDD_PADDR_W-1:0] main_ret_st_addr;
  input wire [2*RDD_XLEN-1:0] main_ret_st_data;
  input wire [15:0] main_ret_st_mask;
  input wire [2*RDD_FLAGS_W-1:0] main_ret_flags;
  wire main_ret_ready;
  input wire main_awvalid;
  wire main_awready;
  input wire [RDD_CORE_ID_W-1:0] main_awid;
  input wire [RDD_PADDR_W-1:0] main_awaddr;
  input wire [RDD_AXI_LEN_W-1:0] main_awlen;
  input wire [2:0] main_awsize;
  input wire [1:0] main_awburst;
  input wire main_awlock;
  input wire [3:0] main_awcache;
  input wire [2:0] main_awprot;
  input wire [RDD_AXI_USER_W-1:0] main_awuser;
  input wire main_wvalid;
  wire main_wready;
  input wire [RDD_AXI_DATA_W-1:0] main_wdata;
  input wire [RDD_AXI_STRB_W-1:0] main_wstrb;
  input wire main_wlast;
  wire main_bvalid;
  input wire main_bready;
  wire [RDD_CORE_ID_W-1:0] main_bid;
  wire [1:0] main_bresp;
  input wire main_arvalid;
  wire main_arready;
  input wire [RDD_CORE_ID_W-1:0] main_arid;
  input wire [RDD_PADDR_W-1:0] main_araddr;
  input wire [RDD_AXI_LEN_W-1:0] main_arlen;
  input wire [2:0] main_arsize;
  input wire [1:0] main_arburst;
  input wire main_arlock;
  input wire [3:0] main_arcache;
  input wire [2:0] main_arprot;
  wire main_rvalid;
  input wire main_rready;
  wire [RDD_CORE_ID_W-1:0] main_rid;
  wire [RDD_AXI_DATA_W-1:0] main_rdata;
  wire [1:0] main_rresp;
  wire main_rlast;
  wire main_inv_valid;
  wire [RDD_LINE_W-1:0] main_inv_addr;
  input wire main_inv_ready;
  wire [RDD_IRQ_W-1:0] main_irq;
  wire main_st_drained;
  wire main_halt;
  input wire main_halt_ack;
  wire main_dc_inv;
  wire [1:0] main_rst_we;
  wire [3:0] main_rst_class;
  wire [9:0] main_rst_index;
  wire [2*RDD_XLEN-1:0] main_rst_value;
  wire main_resume;
  wire [RDD_XLEN-1:0] main_resume_pc;
  wire main_resume_excl;
  input wire main_restore_ack;
  input wire [1:0] chk_ret_valid;
  input wire [2*RDD_XLEN-1:0] chk_ret_pc;
  input wire [3:0] chk_ret_dst_class;
  input wire [9:0] chk_ret_dst_index;
  input wire [2*RDD_XLEN-1:0] chk_ret_value;
  input wire [1:0] chk_ret_store;
  input wire [2*RDD_PADDR_W-1:0] chk_ret_st_addr;
  input wire [2*RDD_XLEN-1:0] chk_ret_st_data;
  input wire [15:0] chk_ret_st_mask;
  input wire [2*RDD_FLAGS_W-1:0] chk_ret_flags;
  wire chk_ret_ready;
  input wire chk_awvalid;
  wire chk_awready;
  input wire [RDD_CORE_ID_W-1:0] chk_awid;
  input wire [RDD_PADDR_W-1:0] chk_awaddr;
  input wire [RDD_AXI_LEN_W-1:0] chk_awlen;
  input wire [2:0] chk_awsize;
  input wire [1:0] chk_awburst;
  input wire chk_awlock;
  input wire [3:0] chk_awcache;
  input wire [2:0] chk_awprot;
  input wire [RDD_AXI_USER_W-1:0] chk_awuser;
  input wire chk_wvalid;
  wire chk_wready;
  input wire [RDD_AXI_DATA_W-1:0] chk_wdata;
  input wire [RDD_AXI_STRB_W-1:0] chk_wstrb;
  input wire chk_wlast;
  wire chk_bvalid;
  input wire chk_bready;
  wire [RDD_CORE_ID_W-1:0] chk_bid;
  wire [1:0] chk_bresp;
  input wire chk_arvalid;
  wire chk_arready;
  input wire [RDD_CORE_ID_W-1:0] chk_arid;
  input wire [RDD_PADDR_W-1:0] chk_araddr;
  input wire [RDD_AXI_LEN_W-1:0] chk_arlen;
  input wire [2:0] chk_arsize;
  input wire [1:0] chk_arburst;
  input wire chk_arlock;
  input wire [3:0] chk_arcache;
  input wire [2:0] chk_arprot;
  wire chk_rvalid;
  input wire chk_rready;
  wire [RDD_CORE_ID_W-1:0] chk_rid;
  wire [RDD_AXI_DATA_W-1:0] chk_rdata;
  wire [1:0] chk_rresp;
  wire chk_rlast;
  wire chk_inv_valid;
  wire [RDD_LINE_W-1:0] chk_inv_addr;
  input wire chk_inv_ready;
  wire [RDD_IRQ_W-1:0] chk_irq;
  wire chk_st_drained;
  wire chk_halt;
  input wire chk_halt_ack;
  wire chk_dc_inv;
  wire [1:0] chk_rst_we;
  wire [3:0] chk_rst_class;
  wire [9:0] chk_rst_index;
  wire [2*RDD_XLEN-1:0] chk_rst_value;
  wire chk_resume;
  wire [RDD_XLEN-1:0] chk_resume_pc;
  wire chk_resume_excl;
  input wire chk_restore_ack;
`ifdef RDD_TRIPLE
  input wire [1:0] third_ret_valid;
  input wire [2*RDD_XLEN-1:0] third_ret_pc;
  input wire [3:0] third_ret_dst_class;
  input wire [9:0] third_ret_dst_index;
  input wire [2*RDD_XLEN-1:0] third_ret_value;
  input wire [1:0] third_ret_store;
  input wire [2*RDD_PADDR_W-1:0] third_ret_st_addr;
  input wire [2*RDD_XLEN-1:0] third_ret_st_data;
  input wire [15:0] third_ret_st_mask;
  input wire [2*RDD_FLAGS_W-1:0] third_ret_flags;
  wire third_ret_ready;
  input wire third_awvalid;
  wire third_awready;
  input wire [RDD_CORE_ID_W-1:0] third_awid;
  input wire [RDD_PADDR_W-1:0] third_awaddr;
  input wire [RDD_AXI_LEN_W-1:0] third_awlen;
  input wire [2:0] third_awsize;
  input wire [1:0] third_awburst;
  input wire third_awlock;
  input wire [3:0] third_awcache;
  input wire [2:0] third_awprot;
  input wire [RDD_AXI_USER_W-1:0] third_awuser;
  input wire third_wvalid;
  wire third_wready;
  input wire [RDD_AXI_DATA_W-1:0] third_wdata;
  input wire [RDD_AXI_STRB_W-1:0] third_wstrb;
  input wire third_wlast;
  wire third_bvalid;
  input wire third_bready;
  wire [RDD_CORE_ID_W-1:0] third_bid;
  wire [1:0] third_bresp;
  input wire third_arvalid;
  wire third_arready;
  input wire [RDD_CORE_ID_W-1:0] third_arid;
  input wire [RDD_PADDR_W-1:0] third_araddr;
  input wire [RDD_AXI_LEN_W-1:0] third_arlen;
  input wire [2:0] third_arsize;
  input wire [1:0] third_arburst;
  input wire third_arlock;
  input wire [3:0] third_arcache;
  input wire [2:0] third_arprot;
  wire third_rvalid;
  input wire third_rready;
  wire [RDD_CORE_ID_W-1:0] third_rid;
  wire [RDD_AXI_DATA_W-1:0] third_rdata;
  wire [1:0] third_rresp;
  wire third_rlast;
  wire third_inv_valid;
  wire [RDD_LINE_W-1:0] third_inv_addr;
  input wire third_inv_ready;
  wire [RDD_IRQ_W-1:0] third_irq;
  wire third_st_drained;
  wire third_halt;
  input wire third_halt_ack;
  wire third_dc_inv;
  wire [1:0] third_rst_we;
  wire [3:0] third_rst_class;
  wire [9:0] third_rst_index;
  wire [2*RDD_XLEN-1:0] third_rst_value;
  wire third_resume;
  wire [RDD_XLEN-1:0] third_resume_pc;
  wire third_resume_excl;
  input wire third_restore_ack;
`endif
  wire fab_awvalid;
  input wire fab_awready;
  wire [RDD_FAB_ID_W-1:0] fab_awid;
  wire [RDD_PADDR_W-1:0] fab_awaddr;
  wire [RDD_AXI_LEN_W-1:0] fab_awlen;
  wire [2:0] fab_awsize;
  wire [1:0] fab_awburst;
  wire fab_awlock;
  wire [3:0] fab_awcache;
  wire [2:0] fab_awprot;
  wire [RDD_AXI_USER_W-1:0] fab_awuser;
  wire fab_wvalid;
  input wire fab_wready;
  wire [RDD_AXI_DATA_W-1:0] fab_wdata;
  wire [RDD_AXI_STRB_W-1:0] fab_wstrb;
  wire fab_wlast;
  input wire fab_bvalid;
  wire fab_bready;
  input wire [RDD_FAB_ID_W-1:0] fab_bid;
  input wire [1:0] fab_bresp;
  wire fab_arvalid;
  input wire fab_arready;
  wire [RDD_FAB_ID_W-1:0] fab_arid;
  wire [RDD_PADDR_W-1:0] fab_araddr;
  wire [RDD_AXI_LEN_W-1:0] fab_arlen;
  wire [2:0] fab_arsize;
  wire [1:0] fab_arburst;
  wire fab_arlock;
  wire [3:0] fab_arcache;
  wire [2:0] fab_arprot;
  input wire fab_rvalid;
  wire fab_rready;
  input wire [RDD_FAB_ID_W-1:0] fab_rid;
  input wire [RDD_AXI_DATA_W-1:0] fab_rdata;
  input wire [1:0] fab_rresp;
  input wire fab_rlast;
  input wire fab_inv_valid;
  wire fab_inv_ready;
  input wire [RDD_LINE_W-1:0] fab_inv_addr;
  input wire [1:0] fab_inv_core;
  input wire [RDD_IRQ_W-1:0] irq_lines;
  wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  wire [2*RDD_REC_W-1:0] stg_chk_rec_r1;
  wire [2*RDD_REC_W-1:0] stg_third_rec_r1;
  wire [RDD_CMP_W-1:0] stg_cmp_main_h2;
  wire [RDD_CMP_W-1:0] stg_cmp_chk;
  wire [RDD_CMP_W-1:0] stg_cmp_third;
  wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  wire [RDD_CMP_GROUPS-1:0] cmp_main_out_q;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  wire stg_main_halt_ack_q;
  wire stg_chk_halt_ack_q;
  wire stg_third_halt_ack_q;
  wire stg_main_restore_ack_q;
  wire stg_chk_restore_ack_q;
  wire stg_third_restore_ack_q;
  wire stg_read_held;
  wire stg_fabric_idle;
  wire stg_core_idle;
  wire [RDD_LINE_W-1:0] stg_lookup_line;
  wire [RDD_LINE_W-1:0] stg_lookup_next_line;
  input wire vsb_lookup_keep_hit;
  input wire vsb_lookup_next_hit;
  wire [RDD_LINE_W-1:0] stg_chk_lookup_line;
  wire [RDD_LINE_W-1:0] stg_chk_lookup_next_line;
  input wire vsb_chk_lookup_keep_hit;
  input wire vsb_chk_lookup_next_hit;
  input wire vsb_rel_valid;
  input wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  input wire [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  input wire [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  input wire vsb_rel_device;
  wire stg_rel_ready;
  wire stg_rel_bvalid;
  wire stg_rel_berr;
  wire stg_rel_bvalid_chk;
  wire stg_rel_berr_chk;
  input wire vsb_fence_hold;
  input wire vsb_drained;
  input wire vsb_space_ok;
  input wire vsb_chk_fence_hold;
  input wire vsb_chk_drained;
  input wire vsb_chk_space_ok;
  input wire rcm_slot_ok;
  input wire ivl_tag_room;
  wire stg_rpl_req_valid;
  wire [RDD_RPL_REQ_W-1:0] stg_rpl_req;
  wire stg_rpl_issue;
  wire stg_rpl_resp_valid;
  wire [RDD_RPL_RESP_W-1:0] stg_rpl_resp;
  input wire rpl_ans_valid;
  input wire rpl_ans_match;
  input wire [RDD_RPL_RESP_W-1:0] rpl_ans_resp;
  input wire rpl_replay_pending;
  input wire rpl_full;
  input wire ivl_special_ok;
  input wire rbk_halt_req;
  input wire rbk_dc_inv;
  input wire [1:0] rbk_rst_we;
  input wire [3:0] rbk_rst_class;
  input wire [9:0] rbk_rst_index;
  input wire [2*RDD_XLEN-1:0] rbk_rst_value;
  input wire rbk_resume;
  input wire [RDD_XLEN-1:0] rbk_resume_pc;
  input wire rbk_resume_excl;
  input wire rbk_busy;
  input wire rbk_discard;
  input wire rbk_switch_busy;
  input wire [RDD_XLEN-1:0] rbk_chk_resume_pc;
  input wire err_uncorr;
  input wire err_resync_start;
  input wire err_switch_start;
  input wire stc_st_active;
`ifdef RDD_FORMAL_VOTE
  input wire err_mask_valid;
  input wire [RDD_CORE_W-1:0] err_mask_core;
  input wire [1:0] sig_cmp_vote;
`else
  wire [1:0] sig_cmp_vote = RDD_VOTE_EQUAL;
`endif

  rdd_stg u_stg (
      .clk(clk),
      .rst_n(rst_n),
      .main_ret_valid(main_ret_valid),
      .main_ret_pc(main_ret_pc),
      .main_ret_dst_class(main_ret_dst_class),
      .main_ret_dst_index(main_ret_dst_index),
      .main_ret_value(main_ret_value),
      .main_ret_store(main_ret_store),
      .main_ret_st_addr(main_ret_st_addr),
      .main_ret_st_data(main_ret_st_data),
      .main_ret_st_mask(main_ret_st_mask),
      .main_ret_flags(main_ret_flags),
      .main_ret_ready(main_ret_ready),
      .main_awvalid(main_awvalid),
      .main_awready(main_awready),
      .main_awid(main_awid),
      .main_awaddr(main_awaddr),
      .main_awlen(main_awlen),
      .main_awsize(main_awsize),
      .main_awburst(main_awburst),
      .main_awlock(main_awlock),
      .main_awcache(main_awcache),
      .main_awprot(main_awprot),
      .main_awuser(main_awuser),
      .main_wvalid(main_wvalid),
      .main_wready(main_wready),
      .main_wdata(main_wdata),
      .main_wstrb(main_wstrb),
      .main_wlast(main_wlast),
      .main_bvalid(main_bvalid),
      .main_bready(main_bready),
      .main_bid(main_bid),
      .main_bresp(main_bresp),
      .main_arvalid(main_arvalid),
      .main_arready(main_arready),
      .main_arid(main_arid),
      .main_araddr(main_araddr),
      .main_arlen(main_arlen),
      .main_arsize(main_arsize),
      .main_arburst(main_arburst),
      .main_arlock(main_arlock),
      .main_arcache(main_arcache),
      .main_arprot(main_arprot),
      .main_rvalid(main_rvalid),
      .main_rready(main_rready),
      .main_rid(main_rid),
      .main_rdata(main_rdata),
      .main_rresp(main_rresp),
      .main_rlast(main_rlast),
      .main_inv_valid(main_inv_valid),
      .main_inv_addr(main_inv_addr),
      .main_inv_ready(main_inv_ready),
      .main_irq(main_irq),
      .main_st_drained(main_st_drained),
      .main_halt(main_halt),
      .main_halt_ack(main_halt_ack),
      .main_dc_inv(main_dc_inv),
      .main_rst_we(main_rst_we),
      .main_rst_class(main_rst_class),
      .main_rst_index(main_rst_index),
      .main_rst_value(main_rst_value),
      .main_resume(main_resume),
      .main_resume_pc(main_resume_pc),
      .main_resume_excl(main_resume_excl),
      .main_restore_ack(main_restore_ack),
      .chk_ret_valid(chk_ret_valid),
      .chk_ret_pc(chk_ret_pc),
      .chk_ret_dst_class(chk_ret_dst_class),
      .chk_ret_dst_index(chk_ret_dst_index),
      .chk_ret_value(chk_ret_value),
      .chk_ret_store(chk_ret_store),
      .chk_ret_st_addr(chk_ret_st_addr),
      .chk_ret_st_data(chk_ret_st_data),
      .chk_ret_st_mask(chk_ret_st_mask),
      .chk_ret_flags(chk_ret_flags),
      .chk_ret_ready(chk_ret_ready),
      .chk_awvalid(chk_awvalid),
      .chk_awready(chk_awready),
      .chk_awid(chk_awid),
      .chk_awaddr(chk_awaddr),
      .chk_awlen(chk_awlen),
      .chk_awsize(chk_awsize),
      .chk_awburst(chk_awburst),
      .chk_awlock(chk_awlock),
      .chk_awcache(chk_awcache),
      .chk_awprot(chk_awprot),
      .chk_awuser(chk_awuser),
      .chk_wvalid(chk_wvalid),
      .chk_wready(chk_wready),
      .chk_wdata(chk_wdata),
      .chk_wstrb(chk_wstrb),
      .chk_wlast(chk_wlast),
      .chk_bvalid(chk_bvalid),
      .chk_bready(chk_bready),
      .chk_bid(chk_bid),
      .chk_bresp(chk_bresp),
      .chk_arvalid(chk_arvalid),
      .chk_arready(chk_arready),
      .chk_arid(chk_arid),
      .chk_araddr(chk_araddr),
      .chk_arlen(chk_arlen),
      .chk_arsize(chk_arsize),
      .chk_arburst(chk_arburst),
      .chk_arlock(chk_arlock),
      .chk_arcache(chk_arcache),
      .chk_arprot(chk_arprot),
      .chk_rvalid(chk_rvalid),
      .chk_rready(chk_rready),
      .chk_rid(chk_rid),
      .chk_rdata(chk_rdata),
      .chk_rresp(chk_rresp),
      .chk_rlast(chk_rlast),
      .chk_inv_valid(chk_inv_valid),
      .chk_inv_addr(chk_inv_addr),
      .chk_inv_ready(chk_inv_ready),
      .chk_irq(chk_irq),
      .chk_st_drained(chk_st_drained),
      .chk_halt(chk_halt),
      .chk_halt_ack(chk_halt_ack),
      .chk_dc_inv(chk_dc_inv),
      .chk_rst_we(chk_rst_we),
      .chk_rst_class(chk_rst_class),
      .chk_rst_index(chk_rst_index),
      .chk_rst_value(chk_rst_value),
      .chk_resume(chk_resume),
      .chk_resume_pc(chk_resume_pc),
      .chk_resume_excl(chk_resume_excl),
      .chk_restore_ack(chk_restore_ack),
`ifdef RDD_TRIPLE
      .third_ret_valid(third_ret_valid),
      .third_ret_pc(third_ret_pc),
      .third_ret_dst_class(third_ret_dst_class),
      .third_ret_dst_index(third_ret_dst_index),
      .third_ret_value(third_ret_value),
      .third_ret_store(third_ret_store),
      .third_ret_st_addr(third_ret_st_addr),
      .third_ret_st_data(third_ret_st_data),
      .third_ret_st_mask(third_ret_st_mask),
      .third_ret_flags(third_ret_flags),
      .third_ret_ready(third_ret_ready),
      .third_awvalid(third_awvalid),
      .third_awready(third_awready),
      .third_awid(third_awid),
      .third_awaddr(third_awaddr),
      .third_awlen(third_awlen),
      .third_awsize(third_awsize),
      .third_awburst(third_awburst),
      .third_awlock(third_awlock),
      .third_awcache(third_awcache),
      .third_awprot(third_awprot),
      .third_awuser(third_awuser),
      .third_wvalid(third_wvalid),
      .third_wready(third_wready),
      .third_wdata(third_wdata),
      .third_wstrb(third_wstrb),
      .third_wlast(third_wlast),
      .third_bvalid(third_bvalid),
      .third_bready(third_bready),
      .third_bid(third_bid),
      .third_bresp(third_bresp),
      .third_arvalid(third_arvalid),
      .third_arready(third_arready),
      .third_arid(third_arid),
      .third_araddr(third_araddr),
      .third_arlen(third_arlen),
      .third_arsize(third_arsize),
      .third_arburst(third_arburst),
      .third_arlock(third_arlock),
      .third_arcache(third_arcache),
      .third_arprot(third_arprot),
      .third_rvalid(third_rvalid),
      .third_rready(third_rready),
      .third_rid(third_rid),
      .third_rdata(third_rdata),
      .third_rresp(third_rresp),
      .third_rlast(third_rlast),
      .third_inv_valid(third_inv_valid),
      .third_inv_addr(third_inv_addr),
      .third_inv_ready(third_inv_ready),
      .third_irq(third_irq),
      .third_st_drained(third_st_drained),
      .third_halt(third_halt),
      .third_halt_ack(third_halt_ack),
      .third_dc_inv(third_dc_inv),
      .third_rst_we(third_rst_we),
      .third_rst_class(third_rst_class),
      .third_rst_index(third_rst_index),
      .third_rst_value(third_rst_value),
      .third_resume(third_resume),
      .third_resume_pc(third_resume_pc),
      .third_resume_excl(third_resume_excl),
      .third_restore_ack(third_restore_ack),
`endif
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
      .fab_inv_core(fab_inv_core),
      .irq_lines(irq_lines),
      .stg_main_rec_r1(stg_main_rec_r1),
      .stg_chk_rec_r1(stg_chk_rec_r1),
      .stg_third_rec_r1(stg_third_rec_r1),
      .stg_cmp_main_h2(stg_cmp_main_h2),
      .stg_cmp_chk(stg_cmp_chk),
      .stg_cmp_third(stg_cmp_third),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_main_out_q(cmp_main_out_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_vote(sig_cmp_vote),
      .stg_main_halt_ack_q(stg_main_halt_ack_q),
      .stg_chk_halt_ack_q(stg_chk_halt_ack_q),
      .stg_third_halt_ack_q(stg_third_halt_ack_q),
      .stg_main_restore_ack_q(stg_main_restore_ack_q),
      .stg_chk_restore_ack_q(stg_chk_restore_ack_q),
      .stg_third_restore_ack_q(stg_third_restore_ack_q),
      .stg_read_held(stg_read_held),
      .stg_fabric_idle(stg_fabric_idle),
      .stg_core_idle(stg_core_idle),
      .stg_lookup_line(stg_lookup_line),
      .stg_lookup_next_line(stg_lookup_next_line),
      .vsb_lookup_keep_hit(vsb_lookup_keep_hit),
      .vsb_lookup_next_hit(vsb_lookup_next_hit),
      .stg_chk_lookup_line(stg_chk_lookup_line),
      .stg_chk_lookup_next_line(stg_chk_lookup_next_line),
      .vsb_chk_lookup_keep_hit(vsb_chk_lookup_keep_hit),
      .vsb_chk_lookup_next_hit(vsb_chk_lookup_next_hit),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .vsb_rel_core(1'b0),
      .stg_rel_ready(stg_rel_ready),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(stg_rel_berr),
      .stg_rel_bvalid_chk(stg_rel_bvalid_chk),
      .stg_rel_berr_chk(stg_rel_berr_chk),
      .vsb_fence_hold(vsb_fence_hold),
      .vsb_drained(vsb_drained),
      .vsb_space_ok(vsb_space_ok),
      .vsb_chk_fence_hold(vsb_chk_fence_hold),
      .vsb_chk_drained(vsb_chk_drained),
      .vsb_chk_space_ok(vsb_chk_space_ok),
      .rcm_slot_ok(rcm_slot_ok),
      .ivl_tag_room(ivl_tag_room),
      .stg_rpl_req_valid(stg_rpl_req_valid),
      .stg_rpl_req(stg_rpl_req),
      .stg_rpl_issue(stg_rpl_issue),
      .stg_rpl_resp_valid(stg_rpl_resp_valid),
      .stg_rpl_resp(stg_rpl_resp),
      .rpl_ans_valid(rpl_ans_valid),
      .rpl_ans_match(rpl_ans_match),
      .rpl_ans_resp(rpl_ans_resp),
      .rpl_replay_pending(rpl_replay_pending),
      .rpl_full(rpl_full),
      .ivl_special_ok(ivl_special_ok),
      .rbk_halt_req(rbk_halt_req),
      .rbk_dc_inv(rbk_dc_inv),
      .rbk_rst_we(rbk_rst_we),
      .rbk_rst_class(rbk_rst_class),
      .rbk_rst_index(rbk_rst_index),
      .rbk_rst_value(rbk_rst_value),
      .rbk_resume(rbk_resume),
      .rbk_resume_pc(rbk_resume_pc),
      .rbk_resume_excl(rbk_resume_excl),
      .rbk_busy(rbk_busy),
      .rbk_discard(rbk_discard),
      .rbk_split_q(1'b0),
      .rbk_switch_busy(rbk_switch_busy),
      .rbk_chk_resume_pc(rbk_chk_resume_pc),
      .err_uncorr(err_uncorr),
      .err_resync_start(err_resync_start),
      .err_switch_start(err_switch_start),
      .stc_st_active(stc_st_active),
      .stc_ret_hold(1'b0)
  );

`ifdef RDD_FORMAL_VOTE
  // The vote itself, without self-test injection
  wire [1:0] cmp_vote_q;
  wire [RDD_CORE_W-1:0] cmp_vote_core_q;

  rdd_cmp u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .stg_cmp_main_h2(stg_cmp_main_h2),
      .stg_cmp_chk(stg_cmp_chk),
      .stg_cmp_third(stg_cmp_third),
      .stc_cmp_inject({RDD_CMP_GROUPS{1'b0}}),
      .stc_cmp_inject_core(RDD_CORE_MAIN),
      .err_vote_mask_valid(err_mask_valid),
      .err_mask_core(err_mask_core),
      .rbk_split_q(1'b0),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_main_out_q(cmp_main_out_q),
      .cmp_vote_q(cmp_vote_q),
      .cmp_vote_core_q(cmp_vote_core_q)
  );
`else
  // Comparator model: group flags two cycles after the checker drives them

  reg [RDD_CMP_GROUPS-1:0] differ_q;
  reg [RDD_CMP_GROUPS-1:0] mismatch_q;
  wire [RDD_CMP_GROUPS-1:0] differ;

  assign differ[RDD_GRP_AR] = stg_cmp_main_h2[RDD_CMP_AR_LSB+:RDD_CMP_AR_W] !=
      stg_cmp_chk[RDD_CMP_AR_LSB+:RDD_CMP_AR_W];
  assign differ[RDD_GRP_AW] = stg_cmp_main_h2[RDD_CMP_AW_LSB+:RDD_CMP_AW_W] !=
      stg_cmp_chk[RDD_CMP_AW_LSB+:RDD_CMP_AW_W];
  assign differ[RDD_GRP_W] = stg_cmp_main_h2[RDD_CMP_W_LSB+:RDD_CMP_W_W] !=
      stg_cmp_chk[RDD_CMP_W_LSB+:RDD_CMP_W_W];
  assign differ[RDD_GRP_RESP] = stg_cmp_main_h2[RDD_CMP_RESP_LSB+:RDD_CMP_RESP_W] !=
      stg_cmp_chk[RDD_CMP_RESP_LSB+:RDD_CMP_RESP_W];
  assign differ[RDD_GRP_RET] = stg_cmp_main_h2[RDD_CMP_RET_LSB+:RDD_CMP_RET_W] !=
      stg_cmp_chk[RDD_CMP_RET_LSB+:RDD_CMP_RET_W];
  assign differ[RDD_GRP_ACK] = stg_cmp_main_h2[RDD_CMP_ACK_LSB+:RDD_CMP_ACK_W] !=
      stg_cmp_chk[RDD_CMP_ACK_LSB+:RDD_CMP_ACK_W];
  assign differ[RDD_GRP_INV] = stg_cmp_main_h2[RDD_CMP_INV_LSB+:RDD_CMP_INV_W] !=
      stg_cmp_chk[RDD_CMP_INV_LSB+:RDD_CMP_INV_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q   <= {RDD_CMP_GROUPS{1'b0}};
      mismatch_q <= {RDD_CMP_GROUPS{1'b0}};
    end else begin
      differ_q   <= differ;
      mismatch_q <= differ_q;
    end
  end

  assign cmp_mismatch_q = mismatch_q;

  assign cmp_main_out_q = cmp_mismatch_q;
`endif

  // Stagger: the checker's bundle is the main one of two cycles earlier

  wire [BUNDLE_W-1:0] main_bundle = {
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
  wire [BUNDLE_W-1:0] chk_bundle = {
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

  reg [BUNDLE_W-1:0] main_bundle_h1;
  reg [BUNDLE_W-1:0] main_bundle_h2;
  reg [1:0] history_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= 2'd0;
    end else if (history_q != 2'd2) begin
      history_q <= history_q + 2'd1;
    end
  end

  always @(posedge clk) begin
    main_bundle_h1 <= main_bundle;
    main_bundle_h2 <= main_bundle_h1;
  end

`ifdef RDD_TRIPLE
  // The third core's bundle is the main one of three cycles earlier
  wire [BUNDLE_W-1:0] third_bundle = {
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

  reg [BUNDLE_W-1:0] main_bundle_h3;
  reg third_history_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      third_history_q <= 1'b0;
    end else if (history_q == 2'd2) begin
      third_history_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    main_bundle_h3 <= main_bundle_h2;
  end
`endif

  // Compared requests: one watched AR and one watched AW request word.
  // A main request accepted in cycle t counts as clean in t+4, when the
  // flags for the checker's copy of t+2 are known.

  input wire [AR_REQ_W-1:0] watch_ar_pick;
  input wire [AW_REQ_W-1:0] watch_aw_pick;
  reg [AR_REQ_W-1:0] watch_ar;
  reg [AW_REQ_W-1:0] watch_aw;

  always @(posedge clk) begin
    if (!reset_done) begin
      watch_ar <= watch_ar_pick;
      watch_aw <= watch_aw_pick;
    end
  end

  wire [AR_REQ_W-1:0] main_ar_req = {
    main_arid, main_araddr, main_arlen, main_arsize, main_arburst, main_arlock, main_arcache,
    main_arprot
  };
  wire [AR_REQ_W-1:0] chk_ar_req = {
    chk_arid, chk_araddr, chk_arlen, chk_arsize, chk_arburst, chk_arlock, chk_arcache, chk_arprot
  };
  wire [AW_REQ_W-1:0] main_aw_req = {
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
  wire [AW_REQ_W-1:0] chk_aw_req = {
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
  wire [AR_REQ_W-1:0] fab_ar_req = {
    fab_arid[RDD_CORE_ID_W-1:0],
    fab_araddr,
    fab_arlen,
    fab_arsize,
    fab_arburst,
    fab_arlock,
    fab_arcache,
    fab_arprot
  };
  wire [AW_REQ_W-1:0] fab_aw_req = {
    fab_awid[RDD_CORE_ID_W-1:0],
    fab_awaddr,
    fab_awlen,
    fab_awsize,
    fab_awburst,
    fab_awlock,
    fab_awcache,
    fab_awprot,
    fab_awuser
  };

  reg [2:1] ar_watch_h;
  reg [2:1] aw_watch_h;
  reg [4:3] ar_clean_h;
  reg [4:3] aw_clean_h;
  reg [CNT_W-1:0] ar_credit_q;
  reg [CNT_W-1:0] aw_credit_q;

  wire ar_checked = ar_watch_h[2] && chk_arvalid && (chk_ar_req == watch_ar);
  wire aw_checked = aw_watch_h[2] && chk_awvalid && (chk_aw_req == watch_aw);
  wire ar_fab_evt = fab_arvalid && fab_arready && !fab_arid[RDD_FAB_ID_STORE_BIT] &&
      !fab_arid[RDD_FAB_ID_CORE_BIT] && (fab_ar_req == watch_ar);
  wire aw_fab_evt = fab_awvalid && fab_awready && !fab_awid[RDD_FAB_ID_STORE_BIT] &&
      !fab_awid[RDD_FAB_ID_CORE_BIT] && (fab_aw_req == watch_aw);

  // Clean compares not yet used by a fabric request. The credit saturates,
  // which can only take credit away, so the check stays sound for any
  // number of requests.
  wire ar_clean_evt;
  wire aw_clean_evt;
  wire [CNT_W:0] ar_credit_total = {1'b0, ar_credit_q} + {{CNT_W{1'b0}}, ar_clean_evt};
  wire [CNT_W:0] aw_credit_total = {1'b0, aw_credit_q} + {{CNT_W{1'b0}}, aw_clean_evt};
  wire [CNT_W:0] ar_credit_left = ar_credit_total - {{CNT_W{1'b0}}, ar_fab_evt};
  wire [CNT_W:0] aw_credit_left = aw_credit_total - {{CNT_W{1'b0}}, aw_fab_evt};

  function [CNT_W-1:0] saturate;
    input [CNT_W:0] credit;
    begin
      saturate = credit[CNT_W] ? {CNT_W{1'b1}} : credit[CNT_W-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_watch_h <= 2'b00;
      aw_watch_h <= 2'b00;
      ar_clean_h <= 2'b00;
      aw_clean_h <= 2'b00;
      ar_credit_q <= {CNT_W{1'b0}};
      aw_credit_q <= {CNT_W{1'b0}};
    end else begin
      ar_watch_h <= {ar_watch_h[1], main_arvalid && main_arready && (main_ar_req == watch_ar)};
      aw_watch_h <= {aw_watch_h[1], main_awvalid && main_awready && (main_aw_req == watch_aw)};
      ar_clean_h <= {ar_clean_h[3], ar_checked};
      aw_clean_h <= {aw_clean_h[3], aw_checked};
      ar_credit_q <= saturate(ar_credit_left);
      aw_credit_q <= saturate(aw_credit_left);
    end
  end

`ifdef RDD_FORMAL_VOTE
  // Majority compares of the triple build. The watched word accepted by the
  // main core in t is in the majority of its group when the checker drove it
  // in t+2 or the third core in t+3, and that core is not masked in t+4, where
  // rdd_cmp votes. Such a compare adds a credit in t+5, the release stage of
  // the hold pipeline. The write data word is watched the same way and is
  // taken at the fabric master's AW and W queues, because the W channel
  // carries no ID.

  input wire [W_REQ_W-1:0] watch_w_pick;
  reg [W_REQ_W-1:0] watch_w;

  always @(posedge clk) begin
    if (!reset_done) begin
      watch_w <= watch_w_pick;
    end
  end

  wire [AR_REQ_W-1:0] third_ar_req = {
    third_arid,
    third_araddr,
    third_arlen,
    third_arsize,
    third_arburst,
    third_arlock,
    third_arcache,
    third_arprot
  };
  wire [AW_REQ_W-1:0] third_aw_req = {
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
  wire [W_REQ_W-1:0] main_w_req = {main_wdata, main_wstrb, main_wlast};
  wire [W_REQ_W-1:0] chk_w_req = {chk_wdata, chk_wstrb, chk_wlast};
  wire [W_REQ_W-1:0] third_w_req = {third_wdata, third_wstrb, third_wlast};

  wire chk_voting = !(err_mask_valid && err_mask_core == RDD_CORE_CHK);
  wire third_voting = !(err_mask_valid && err_mask_core == RDD_CORE_THIRD);

  reg [3:1] ar_main_h;
  reg [3:1] aw_main_h;
  reg [3:1] w_main_h;
  reg ar_chk_same_q;
  reg aw_chk_same_q;
  reg w_chk_same_q;
  reg [AR_REQ_W:0] ar_chk_copy_q;
  reg [2:0] ar_vote_q;
  reg [2:0] aw_vote_q;
  reg [2:0] w_vote_q;
  reg ar_trail_same_q;
  reg ar_major_q;
  reg aw_major_q;
  reg w_major_q;
  reg [CNT_W-1:0] w_credit_q;

  wire ar_third_same = third_arvalid && (third_ar_req == watch_ar);
  wire aw_third_same = third_awvalid && (third_aw_req == watch_aw);
  wire w_third_same = third_wvalid && (third_w_req == watch_w);
  wire ar_major = ar_vote_q[2] && ((ar_vote_q[1] && chk_voting) ||
                                   (ar_vote_q[0] && third_voting));
  wire aw_major = aw_vote_q[2] && ((aw_vote_q[1] && chk_voting) ||
                                   (aw_vote_q[0] && third_voting));
  wire w_major = w_vote_q[2] && ((w_vote_q[1] && chk_voting) || (w_vote_q[0] && third_voting));

  assign ar_clean_evt = ar_major_q;
  assign aw_clean_evt = aw_major_q;

  wire w_fab_evt = u_stg.u_fabric.core_aw_valid && u_stg.u_fabric.core_aw_ready &&
      (u_stg.u_fabric.core_w_req == watch_w);
  wire [CNT_W:0] w_credit_total = {1'b0, w_credit_q} + {{CNT_W{1'b0}}, w_major_q};
  wire [CNT_W:0] w_credit_left = w_credit_total - {{CNT_W{1'b0}}, w_fab_evt};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_main_h <= 3'b000;
      aw_main_h <= 3'b000;
      w_main_h <= 3'b000;
      ar_chk_same_q <= 1'b0;
      aw_chk_same_q <= 1'b0;
      w_chk_same_q <= 1'b0;
      ar_chk_copy_q <= {(AR_REQ_W + 1) {1'b0}};
      ar_vote_q <= 3'b000;
      aw_vote_q <= 3'b000;
      w_vote_q <= 3'b000;
      ar_trail_same_q <= 1'b0;
      ar_major_q <= 1'b0;
      aw_major_q <= 1'b0;
      w_major_q <= 1'b0;
      w_credit_q <= {CNT_W{1'b0}};
    end else begin
      ar_main_h <= {ar_main_h[2:1], main_arvalid && main_arready && (main_ar_req == watch_ar)};
      aw_main_h <= {aw_main_h[2:1], main_awvalid && main_awready && (main_aw_req == watch_aw)};
      w_main_h <= {w_main_h[2:1], main_wvalid && main_wready && (main_w_req == watch_w)};
      ar_chk_same_q <= chk_arvalid && (chk_ar_req == watch_ar);
      aw_chk_same_q <= chk_awvalid && (chk_aw_req == watch_aw);
      w_chk_same_q <= chk_wvalid && (chk_w_req == watch_w);
      ar_chk_copy_q <= {chk_arvalid, chk_ar_req};
      ar_vote_q <= {ar_main_h[3], ar_chk_same_q, ar_third_same};
      aw_vote_q <= {aw_main_h[3], aw_chk_same_q, aw_third_same};
      w_vote_q <= {w_main_h[3], w_chk_same_q, w_third_same};
      ar_trail_same_q <= ar_chk_copy_q[AR_REQ_W] && third_arvalid &&
          (ar_chk_copy_q[AR_REQ_W-1:0] == third_ar_req);
      ar_major_q <= ar_major;
      aw_major_q <= aw_major;
      w_major_q <= w_major;
      w_credit_q <= saturate(w_credit_left);
    end
  end
`else
  assign ar_clean_evt = ar_clean_h[4];
  assign aw_clean_evt = aw_clean_h[4];
`endif

`ifdef RDD_FORMAL_CLEAN
  // Cover: a read held behind a buffered store and later sent to the fabric

  reg held_valid_q;
  reg [AR_REQ_W-1:0] held_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      held_req_q <= {AR_REQ_W{1'b0}};
    end else if (stg_read_held) begin
      held_valid_q <= 1'b1;
      held_req_q <= u_stg.u_issue.slot_q;
    end
  end

  always @(*) begin
    if (reset_done) begin
      cover (held_valid_q && fab_arvalid && fab_arready && !fab_arid[RDD_FAB_ID_W-1] &&
             fab_ar_req == held_req_q);
    end
  end
`endif

`ifdef RDD_FORMAL_CREDIT
  // Induction invariants: watched requests waiting in the read queue, the read
  // slot, the special write pair and the fabric registers never outnumber the
  // unused clean compares

  localparam AW_W = AW_REQ_W + 2;

  reg [3:0] ar_waiting;
  wire special_live = (u_stg.u_issue.sp_state_q == 3'd1) || (u_stg.u_issue.sp_state_q == 3'd3) ||
      ((u_stg.u_issue.sp_state_q == 3'd2) && !u_stg.u_issue.sp_cancel_q);
  reg [3:0] aw_waiting;

  always @(*) begin : waiting_requests
    integer pos;
    reg [1:0] slot;

    ar_waiting = 4'd0;
    for (pos = 0; pos < 4; pos = pos + 1) begin
      slot = u_stg.u_issue.u_read_queue.rd_ptr_q + pos[1:0];
      if (pos < u_stg.u_issue.u_read_queue.count_q &&
          u_stg.u_issue.u_read_queue.mem_q[slot] == watch_ar) begin
        ar_waiting = ar_waiting + 4'd1;
      end
    end
    if (u_stg.u_issue.slot_valid_q && u_stg.u_issue.slot_q == watch_ar) begin
      ar_waiting = ar_waiting + 4'd1;
    end
    if (u_stg.u_fabric.ar_valid_q && u_stg.u_fabric.ar_q == watch_ar) begin
      ar_waiting = ar_waiting + 4'd1;
    end

    aw_waiting = 4'd0;
    for (pos = 0; pos < 2; pos = pos + 1) begin
      slot = {1'b0, u_stg.u_fabric.u_aw_queue.rd_ptr_q ^ pos[0]};
      if (pos < u_stg.u_fabric.u_aw_queue.count_q &&
          u_stg.u_fabric.u_aw_queue.mem_q[slot[0]] == {2'b00, watch_aw}) begin
        aw_waiting = aw_waiting + 4'd1;
      end
    end
    if (u_stg.u_issue.wp_aw_valid_q && u_stg.u_issue.wp_aw_q == watch_aw) begin
      aw_waiting = aw_waiting + 4'd1;
    end
  end

  always @(*) begin
    if (reset_done) begin
      assert (u_stg.u_issue.u_read_queue.count_q <= 3'd4);
      assert (u_stg.u_issue.u_read_queue.wr_ptr_q ==
              u_stg.u_issue.u_read_queue.rd_ptr_q + u_stg.u_issue.u_read_queue.count_q[1:0]);
      assert (u_stg.u_fabric.u_aw_queue.count_q <= 2'd2);
      assert (u_stg.u_fabric.u_aw_queue.wr_ptr_q ==
              (u_stg.u_fabric.u_aw_queue.rd_ptr_q ^ u_stg.u_fabric.u_aw_queue.count_q[0]));
      assert (u_stg.u_issue.sp_state_q <= 3'd4);
      if (special_live && u_stg.u_issue.sp_wp_q) begin
        assert (u_stg.u_issue.wp_aw_valid_q);
      end
      if (special_live && !u_stg.u_issue.sp_wp_q) begin
        assert (u_stg.u_issue.slot_valid_q);
      end
      assert (ar_waiting <= ar_credit_q);
      assert (aw_waiting <= aw_credit_q);
`ifdef RDD_FORMAL_VOTE
      if (special_live && u_stg.u_issue.sp_wp_q) begin
        assert (u_stg.u_issue.wp_w_valid_q);
      end
      if (u_stg.u_issue.wp_w_valid_q && u_stg.u_issue.wp_w_q == watch_w) begin
        assert (w_credit_q != {CNT_W{1'b0}});
      end
`endif
    end
  end
`endif

`ifdef RDD_FORMAL_HOLD
  // Neighbours of both hold proofs. rdd_rbk holds halt from reset through
  // the boot self-test, and the dual build's rdd_err never starts a
  // resynchronization.

  localparam [2:0] BOOT_HALT = 3'd6;

  reg [2:0] boot_cycles_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_cycles_q <= 3'd0;
    end else if (boot_cycles_q != BOOT_HALT) begin
      boot_cycles_q <= boot_cycles_q + 3'd1;
    end
  end

  always @(*) begin
    if (reset_done) begin
      if (boot_cycles_q != BOOT_HALT) assume (rbk_halt_req);
`ifndef RDD_TRIPLE
      assume (!err_resync_start);
`endif
    end
  end
`endif

`ifdef RDD_FORMAL_VOTE
  // Neighbours of the vote proof. The main core is never the masked one, and
  // from a resynchronization start to the main core's resume rdd_rbk keeps
  // halt or busy up (the rdd_rbk_triple proof shows this).

  localparam [1:0] RESYNC_IDLE = 2'd0;
  localparam [1:0] RESYNC_RUN = 2'd1;
  localparam [1:0] RESYNC_RESUME = 2'd2;

  reg [1:0] resync_q;
  reg resync_done_q;

  wire in_resync = err_resync_start || resync_q != RESYNC_IDLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_q <= RESYNC_IDLE;
      resync_done_q <= 1'b0;
    end else begin
      if (resync_q == RESYNC_RUN && rbk_resume) begin
        resync_q <= RESYNC_RESUME;
      end else if (err_resync_start || resync_q == RESYNC_RUN) begin
        resync_q <= RESYNC_RUN;
      end else begin
        resync_q <= RESYNC_IDLE;
      end
      if (resync_q == RESYNC_RESUME) begin
        resync_done_q <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (reset_done) begin
      if (err_mask_valid) assume (err_mask_core != RDD_CORE_MAIN);
      if (resync_q != RESYNC_IDLE) assume (rbk_halt_req || rbk_busy);
    end
  end

  // Covers: a watched read goes out after a resynchronization has ended, and
  // a watched read from a cycle in which both trailing cores agree against
  // the main core is dropped at the release stage

  reg ar_main_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_main_out_q <= 1'b0;
    end else begin
      ar_main_out_q <= ar_vote_q[2] && !ar_vote_q[1] && !ar_vote_q[0] && ar_trail_same_q;
    end
  end

  always @(*) begin
    if (reset_done) begin
      cover (resync_done_q && ar_fab_evt);
      cover (ar_main_out_q && u_stg.u_hold.ar_acc_h[5] && !u_stg.u_hold.ar_out_valid);
    end
  end
`endif

`ifdef RDD_FORMAL_HOLD
  // Hold block. A classified difference outside self-test blocks new core
  // requests at the fabric port from its T+2, the cycle in which rdd_err
  // classifies it, through the main core's resume. In the triple build that
  // is any vote outcome but equal, in the dual build any group mismatch or
  // signature mismatch. A request is new on the port when its valid was not
  // already up and waiting for ready in the previous cycle. A W beat counts
  // as a core request while the W queue's head is the beat of a core write.

`ifdef RDD_FORMAL_VOTE
  wire sig_vote_event = sig_cmp_valid && !sig_cmp_test && (sig_cmp_vote != RDD_VOTE_EQUAL);
  wire vote_event = !stc_st_active && ((cmp_vote_q != RDD_VOTE_EQUAL) || sig_vote_event);
`else
  wire sig_vote_event = sig_cmp_valid && !sig_cmp_test && sig_cmp_mismatch;
  wire vote_event = !stc_st_active && ((cmp_mismatch_q != {RDD_CMP_GROUPS{1'b0}}) ||
                                       sig_vote_event);
`endif
  reg vote_block_q;
  wire vote_block = vote_event || vote_block_q;

  reg fab_ar_stalled_q;
  reg fab_aw_stalled_q;
  reg fab_w_stalled_q;
  reg w_core_q;
  wire fab_ar_new = fab_arvalid && !fab_arid[RDD_FAB_ID_W-1] && !fab_ar_stalled_q;
  wire fab_aw_new = fab_awvalid && !fab_awid[RDD_FAB_ID_W-1] && !fab_aw_stalled_q;
  wire fab_w_new = fab_wvalid && w_core_q && !fab_w_stalled_q;

  reg head_read_q;
  wire head_read = u_stg.u_issue.slot_valid_q && !u_stg.u_issue.slot_special &&
      u_stg.u_fabric.ar_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_block_q <= 1'b0;
      fab_ar_stalled_q <= 1'b0;
      fab_aw_stalled_q <= 1'b0;
      fab_w_stalled_q <= 1'b0;
      w_core_q <= 1'b0;
      head_read_q <= 1'b0;
    end else begin
      vote_block_q <= vote_block && !main_resume;
      fab_ar_stalled_q <= fab_arvalid && !fab_arready;
      fab_aw_stalled_q <= fab_awvalid && !fab_awready;
      fab_w_stalled_q <= fab_wvalid && !fab_wready;
      if (u_stg.u_fabric.core_aw_fire) begin
        w_core_q <= 1'b1;
      end else if (u_stg.u_fabric.w_pop) begin
        w_core_q <= 1'b0;
      end
      head_read_q <= head_read;
    end
  end

  // Induction invariants. The W queue keeps its count within depth and its
  // pointers consistent with it. A core write enters only empty AW and W
  // queues, so the second entry of the AW queue is always a released store,
  // and its W beat stays at the head of the W queue until it leaves. The
  // beat is fresh, held, or was shown in the previous cycle without being
  // taken.
  always @(*) begin
    if (reset_done) begin
      assert (u_stg.u_fabric.u_w_queue.count_q <= 3'd4);
      assert (u_stg.u_fabric.u_w_queue.wr_ptr_q ==
              u_stg.u_fabric.u_w_queue.rd_ptr_q + u_stg.u_fabric.u_w_queue.count_q[1:0]);
      if (u_stg.u_fabric.u_aw_queue.count_q == 2'd2) begin
        assert (u_stg.u_fabric.u_aw_queue.mem_q[!u_stg.u_fabric.u_aw_queue.rd_ptr_q][AW_REQ_W+1]);
      end
      if (u_stg.u_fabric.wr_fresh_q || u_stg.u_fabric.wr_held_q) begin
        assert (w_core_q);
      end
      if (w_core_q) begin
        assert (u_stg.u_fabric.u_w_queue.count_q != 3'd0);
      end
      if (w_core_q && !u_stg.u_fabric.wr_fresh_q && !u_stg.u_fabric.wr_held_q) begin
        assert (fab_w_stalled_q);
      end
    end
  end

  // Every classified event starts a recovery or the uncorrectable state in
  // T+3, or falls inside a recovery, so rdd_rbk holds halt or busy from T+3
  // to the main core's resume (err_uncorr raises rbk_halt_req for good)
  always @(*) begin
    if (reset_done && vote_block_q) assume (rbk_halt_req || rbk_busy);
  end

  // Covers: an event in the cycle after the compared read at the head of the
  // issue was loaded into the fabric AR register, and one in the cycle after
  // a special write entered the AW and W queues
  always @(*) begin
    if (reset_done) begin
      cover (vote_event && head_read_q);
      cover (vote_event && u_stg.u_fabric.wr_fresh_q);
    end
  end
`endif

  // Split mode is held off, so the checker's own AR register stays empty and
  // no AW queue entry carries the checker's core bit. The request proofs need
  // both, because a free start state could show a checker request.
`ifndef RDD_FORMAL_STAGGER
  always @(*) begin
    if (reset_done) begin
      assert (!u_stg.u_fabric.chk_ar_valid_q);
      if (u_stg.u_fabric.u_aw_queue.count_q != 2'd0) begin
        assert (!u_stg.u_fabric.u_aw_queue.mem_q[u_stg.u_fabric.u_aw_queue.rd_ptr_q][AW_REQ_W]);
      end
      if (u_stg.u_fabric.u_aw_queue.count_q == 2'd2) begin
        assert (!u_stg.u_fabric.u_aw_queue.mem_q[!u_stg.u_fabric.u_aw_queue.rd_ptr_q][AW_REQ_W]);
      end
    end
  end
`endif

  // Properties

  always @(*) begin
    if (reset_done) begin
`ifdef RDD_FORMAL_STAGGER
      if (history_q == 2'd2) begin
        assert (chk_bundle == main_bundle_h2);
      end
`ifdef RDD_TRIPLE
      if (third_history_q) begin
        assert (third_bundle == main_bundle_h3);
      end
`endif
`endif
`ifdef RDD_FORMAL_VOTE
      // No core request without a majority compare, and none from a
      // resynchronization start to the main core's resume
      assert (ar_credit_total >= {{CNT_W{1'b0}}, ar_fab_evt});
      assert (aw_credit_total >= {{CNT_W{1'b0}}, aw_fab_evt});
      assert (w_credit_total >= {{CNT_W{1'b0}}, w_fab_evt});
      if (in_resync) begin
        assert (!u_stg.u_fabric.ar_load);
        assert (!(u_stg.u_fabric.core_aw_valid && u_stg.u_fabric.core_aw_ready));
      end
`endif
`ifdef RDD_FORMAL_HOLD
      // No new core request at the fabric port from the T+2 of a classified
      // difference to the main core's resume
      if (vote_block) begin
        assert (!fab_ar_new);
        assert (!fab_aw_new);
        assert (!fab_w_new);
      end
`endif
`ifdef RDD_FORMAL_CLEAN
      assert (ar_credit_total >= {{CNT_W{1'b0}}, ar_fab_evt});
      assert (aw_credit_total >= {{CNT_W{1'b0}}, aw_fab_evt});

      // Input rules of the fabric master
      assert (!u_stg.u_fabric.core_aw_valid || u_stg.u_fabric.core_aw_want);
      assert (!(u_stg.u_fabric.ar_load && u_stg.u_fabric.atomic_fire));
`endif
    end
  end

endmodule
