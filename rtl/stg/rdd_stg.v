// Stagger unit: the registered input bundle of the cores, the checker delay
// line and the third core's tap after it, the output hold pipeline and the
// fabric AXI master. In split mode the checker's requests take a path of
// their own to the fabric master, and its bundle is formed from its own state.
module rdd_stg (
    clk,
    rst_n,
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
    main_ret_ready,
    main_awvalid,
    main_awready,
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
    main_wready,
    main_wdata,
    main_wstrb,
    main_wlast,
    main_bvalid,
    main_bready,
    main_bid,
    main_bresp,
    main_arvalid,
    main_arready,
    main_arid,
    main_araddr,
    main_arlen,
    main_arsize,
    main_arburst,
    main_arlock,
    main_arcache,
    main_arprot,
    main_rvalid,
    main_rready,
    main_rid,
    main_rdata,
    main_rresp,
    main_rlast,
    main_inv_valid,
    main_inv_addr,
    main_inv_ready,
    main_irq,
    main_st_drained,
    main_halt,
    main_halt_ack,
    main_dc_inv,
    main_rst_we,
    main_rst_class,
    main_rst_index,
    main_rst_value,
    main_resume,
    main_resume_pc,
    main_resume_excl,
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
    chk_ret_ready,
    chk_awvalid,
    chk_awready,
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
    chk_wready,
    chk_wdata,
    chk_wstrb,
    chk_wlast,
    chk_bvalid,
    chk_bready,
    chk_bid,
    chk_bresp,
    chk_arvalid,
    chk_arready,
    chk_arid,
    chk_araddr,
    chk_arlen,
    chk_arsize,
    chk_arburst,
    chk_arlock,
    chk_arcache,
    chk_arprot,
    chk_rvalid,
    chk_rready,
    chk_rid,
    chk_rdata,
    chk_rresp,
    chk_rlast,
    chk_inv_valid,
    chk_inv_addr,
    chk_inv_ready,
    chk_irq,
    chk_st_drained,
    chk_halt,
    chk_halt_ack,
    chk_dc_inv,
    chk_rst_we,
    chk_rst_class,
    chk_rst_index,
    chk_rst_value,
    chk_resume,
    chk_resume_pc,
    chk_resume_excl,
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
    third_ret_ready,
    third_awvalid,
    third_awready,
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
    third_wready,
    third_wdata,
    third_wstrb,
    third_wlast,
    third_bvalid,
    third_bready,
    third_bid,
    third_bresp,
    third_arvalid,
    third_arready,
    third_arid,
    third_araddr,
    third_arlen,
    third_arsize,
    third_arburst,
    third_arlock,
    third_arcache,
    third_arprot,
    third_rvalid,
    third_rready,
    third_rid,
    third_rdata,
    third_rresp,
    third_rlast,
    third_inv_valid,
    third_inv_addr,
    third_inv_ready,
    third_irq,
    third_st_drained,
    third_halt,
    third_halt_ack,
    third_dc_inv,
    third_rst_we,
    third_rst_class,
    third_rst_index,
    third_rst_value,
    third_resume,
    third_resume_pc,
    third_resume_excl,
    third_restore_ack,
`endif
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
    fab_inv_core,
    irq_lines,
    stg_main_rec_r1,
    stg_chk_rec_r1,
    stg_third_rec_r1,
    stg_cmp_main_h2,
    stg_cmp_chk,
    stg_cmp_third,
    cmp_mismatch_q,
    cmp_main_out_q,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_vote,
    stg_main_halt_ack_q,
    stg_chk_halt_ack_q,
    stg_third_halt_ack_q,
    stg_main_restore_ack_q,
    stg_chk_restore_ack_q,
    stg_third_restore_ack_q,
    stg_read_held,
    stg_fabric_idle,
    stg_core_idle,
    stg_lookup_line,
    stg_lookup_next_line,
    vsb_lookup_keep_hit,
    vsb_lookup_next_hit,
    stg_chk_lookup_line,
    stg_chk_lookup_next_line,
    vsb_chk_lookup_keep_hit,
    vsb_chk_lookup_next_hit,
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
    vsb_fence_hold,
    vsb_drained,
    vsb_space_ok,
    vsb_chk_fence_hold,
    vsb_chk_drained,
    vsb_chk_space_ok,
    rcm_slot_ok,
    ivl_tag_room,
    stg_rpl_req_valid,
    stg_rpl_req,
    stg_rpl_issue,
    stg_rpl_resp_valid,
    stg_rpl_resp,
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
    rbk_split_q,
    rbk_switch_busy,
    rbk_chk_resume_pc,
    err_uncorr,
    err_resync_start,
    err_switch_start,
    stc_st_active,
    stc_ret_hold
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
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
  output wire main_ret_ready;
  input wire main_awvalid;
  output wire main_awready;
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
  output wire main_wready;
  input wire [RDD_AXI_DATA_W-1:0] main_wdata;
  input wire [RDD_AXI_STRB_W-1:0] main_wstrb;
  input wire main_wlast;
  output wire main_bvalid;
  input wire main_bready;
  output wire [RDD_CORE_ID_W-1:0] main_bid;
  output wire [1:0] main_bresp;
  input wire main_arvalid;
  output wire main_arready;
  input wire [RDD_CORE_ID_W-1:0] main_arid;
  input wire [RDD_PADDR_W-1:0] main_araddr;
  input wire [RDD_AXI_LEN_W-1:0] main_arlen;
  input wire [2:0] main_arsize;
  input wire [1:0] main_arburst;
  input wire main_arlock;
  input wire [3:0] main_arcache;
  input wire [2:0] main_arprot;
  output wire main_rvalid;
  input wire main_rready;
  output wire [RDD_CORE_ID_W-1:0] main_rid;
  output wire [RDD_AXI_DATA_W-1:0] main_rdata;
  output wire [1:0] main_rresp;
  output wire main_rlast;
  output wire main_inv_valid;
  output wire [RDD_LINE_W-1:0] main_inv_addr;
  input wire main_inv_ready;
  output wire [RDD_IRQ_W-1:0] main_irq;
  output wire main_st_drained;
  output wire main_halt;
  input wire main_halt_ack;
  output wire main_dc_inv;
  output wire [1:0] main_rst_we;
  output wire [3:0] main_rst_class;
  output wire [9:0] main_rst_index;
  output wire [2*RDD_XLEN-1:0] main_rst_value;
  output wire main_resume;
  output wire [RDD_XLEN-1:0] main_resume_pc;
  output wire main_resume_excl;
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
  output wire chk_ret_ready;
  input wire chk_awvalid;
  output wire chk_awready;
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
  output wire chk_wready;
  input wire [RDD_AXI_DATA_W-1:0] chk_wdata;
  input wire [RDD_AXI_STRB_W-1:0] chk_wstrb;
  input wire chk_wlast;
  output wire chk_bvalid;
  input wire chk_bready;
  output wire [RDD_CORE_ID_W-1:0] chk_bid;
  output wire [1:0] chk_bresp;
  input wire chk_arvalid;
  output wire chk_arready;
  input wire [RDD_CORE_ID_W-1:0] chk_arid;
  input wire [RDD_PADDR_W-1:0] chk_araddr;
  input wire [RDD_AXI_LEN_W-1:0] chk_arlen;
  input wire [2:0] chk_arsize;
  input wire [1:0] chk_arburst;
  input wire chk_arlock;
  input wire [3:0] chk_arcache;
  input wire [2:0] chk_arprot;
  output wire chk_rvalid;
  input wire chk_rready;
  output wire [RDD_CORE_ID_W-1:0] chk_rid;
  output wire [RDD_AXI_DATA_W-1:0] chk_rdata;
  output wire [1:0] chk_rresp;
  output wire chk_rlast;
  output wire chk_inv_valid;
  output wire [RDD_LINE_W-1:0] chk_inv_addr;
  input wire chk_inv_ready;
  output wire [RDD_IRQ_W-1:0] chk_irq;
  output wire chk_st_drained;
  output wire chk_halt;
  input wire chk_halt_ack;
  output wire chk_dc_inv;
  output wire [1:0] chk_rst_we;
  output wire [3:0] chk_rst_class;
  output wire [9:0] chk_rst_index;
  output wire [2*RDD_XLEN-1:0] chk_rst_value;
  output wire chk_resume;
  output wire [RDD_XLEN-1:0] chk_resume_pc;
  output wire chk_resume_excl;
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
  output wire third_ret_ready;
  input wire third_awvalid;
  output wire third_awready;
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
  output wire third_wready;
  input wire [RDD_AXI_DATA_W-1:0] third_wdata;
  input wire [RDD_AXI_STRB_W-1:0] third_wstrb;
  input wire third_wlast;
  output wire third_bvalid;
  input wire third_bready;
  output wire [RDD_CORE_ID_W-1:0] third_bid;
  output wire [1:0] third_bresp;
  input wire third_arvalid;
  output wire third_arready;
  input wire [RDD_CORE_ID_W-1:0] third_arid;
  input wire [RDD_PADDR_W-1:0] third_araddr;
  input wire [RDD_AXI_LEN_W-1:0] third_arlen;
  input wire [2:0] third_arsize;
  input wire [1:0] third_arburst;
  input wire third_arlock;
  input wire [3:0] third_arcache;
  input wire [2:0] third_arprot;
  output wire third_rvalid;
  input wire third_rready;
  output wire [RDD_CORE_ID_W-1:0] third_rid;
  output wire [RDD_AXI_DATA_W-1:0] third_rdata;
  output wire [1:0] third_rresp;
  output wire third_rlast;
  output wire third_inv_valid;
  output wire [RDD_LINE_W-1:0] third_inv_addr;
  input wire third_inv_ready;
  output wire [RDD_IRQ_W-1:0] third_irq;
  output wire third_st_drained;
  output wire third_halt;
  input wire third_halt_ack;
  output wire third_dc_inv;
  output wire [1:0] third_rst_we;
  output wire [3:0] third_rst_class;
  output wire [9:0] third_rst_index;
  output wire [2*RDD_XLEN-1:0] third_rst_value;
  output wire third_resume;
  output wire [RDD_XLEN-1:0] third_resume_pc;
  output wire third_resume_excl;
  input wire third_restore_ack;
`endif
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
  input wire [RDD_IRQ_W-1:0] irq_lines;
  output wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  output wire [2*RDD_REC_W-1:0] stg_chk_rec_r1;
  output wire [2*RDD_REC_W-1:0] stg_third_rec_r1;
  output wire [RDD_CMP_W-1:0] stg_cmp_main_h2;
  output wire [RDD_CMP_W-1:0] stg_cmp_chk;
  output wire [RDD_CMP_W-1:0] stg_cmp_third;
  input wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  input wire [RDD_CMP_GROUPS-1:0] cmp_main_out_q;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  // The signature vote outcome is read only in the triple build
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] sig_cmp_vote;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire stg_main_halt_ack_q;
  output wire stg_chk_halt_ack_q;
  output wire stg_third_halt_ack_q;
  output wire stg_main_restore_ack_q;
  output wire stg_chk_restore_ack_q;
  output wire stg_third_restore_ack_q;
  output wire stg_read_held;
  output wire stg_fabric_idle;
  output wire stg_core_idle;
  output wire [RDD_LINE_W-1:0] stg_lookup_line;
  output wire [RDD_LINE_W-1:0] stg_lookup_next_line;
  input wire vsb_lookup_keep_hit;
  input wire vsb_lookup_next_hit;
  output wire [RDD_LINE_W-1:0] stg_chk_lookup_line;
  output wire [RDD_LINE_W-1:0] stg_chk_lookup_next_line;
  input wire vsb_chk_lookup_keep_hit;
  input wire vsb_chk_lookup_next_hit;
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
  input wire vsb_fence_hold;
  input wire vsb_drained;
  input wire vsb_space_ok;
  input wire vsb_chk_fence_hold;
  input wire vsb_chk_drained;
  input wire vsb_chk_space_ok;
  input wire rcm_slot_ok;
  input wire ivl_tag_room;
  output wire stg_rpl_req_valid;
  output wire [RDD_RPL_REQ_W-1:0] stg_rpl_req;
  output wire stg_rpl_issue;
  output wire stg_rpl_resp_valid;
  output wire [RDD_RPL_RESP_W-1:0] stg_rpl_resp;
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
  input wire rbk_split_q;
  input wire rbk_switch_busy;
  input wire [RDD_XLEN-1:0] rbk_chk_resume_pc;
  input wire err_uncorr;
  input wire err_resync_start;
  input wire err_switch_start;
  input wire stc_st_active;
  input wire stc_ret_hold;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_stg_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_stg_rst_n)
  );

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam W_REQ_W = RDD_CMP_W_W - 1;
  localparam R_W = RDD_CORE_ID_W + RDD_AXI_DATA_W + 3;
  localparam B_W = RDD_CORE_ID_W + 2;

  // Retirement records
  rdd_stg_ret u_main_ret (
      .clk(clk),
      .rst_n(rdd_stg_rst_n),
      .ret_valid(main_ret_valid),
      .ret_pc(main_ret_pc),
      .ret_dst_class(main_ret_dst_class),
      .ret_dst_index(main_ret_dst_index),
      .ret_value(main_ret_value),
      .ret_store(main_ret_store),
      .ret_st_addr(main_ret_st_addr),
      .ret_st_data(main_ret_st_data),
      .ret_st_mask(main_ret_st_mask),
      .ret_flags(main_ret_flags),
      .ret_ready(main_ret_ready),
      .rec_r1(stg_main_rec_r1)
  );

  rdd_stg_ret u_chk_ret (
      .clk(clk),
      .rst_n(rdd_stg_rst_n),
      .ret_valid(chk_ret_valid),
      .ret_pc(chk_ret_pc),
      .ret_dst_class(chk_ret_dst_class),
      .ret_dst_index(chk_ret_dst_index),
      .ret_value(chk_ret_value),
      .ret_store(chk_ret_store),
      .ret_st_addr(chk_ret_st_addr),
      .ret_st_data(chk_ret_st_data),
      .ret_st_mask(chk_ret_st_mask),
      .ret_flags(chk_ret_flags),
      .ret_ready(chk_ret_ready),
      .rec_r1(stg_chk_rec_r1)
  );

  // Acknowledgements and interrupt lines
  reg main_halt_ack_q;
  reg chk_halt_ack_q;
  reg main_restore_ack_q;
  reg chk_restore_ack_q;
  reg [RDD_IRQ_W-1:0] irq_q;

  always @(posedge clk or negedge rdd_stg_rst_n) begin
    if (!rdd_stg_rst_n) begin
      main_halt_ack_q <= 1'b0;
      chk_halt_ack_q <= 1'b0;
      main_restore_ack_q <= 1'b0;
      chk_restore_ack_q <= 1'b0;
      irq_q <= {RDD_IRQ_W{1'b0}};
    end else begin
      main_halt_ack_q <= main_halt_ack;
      chk_halt_ack_q <= chk_halt_ack;
      main_restore_ack_q <= main_restore_ack;
      chk_restore_ack_q <= chk_restore_ack;
      irq_q <= irq_lines;
    end
  end

  assign stg_main_halt_ack_q = main_halt_ack_q;
  assign stg_chk_halt_ack_q = chk_halt_ack_q;
  assign stg_main_restore_ack_q = main_restore_ack_q;
  assign stg_chk_restore_ack_q = chk_restore_ack_q;

  // Third core: records, acknowledgements and compare vector
  generate
    if (RDD_CORES == 3) begin : g_third
      reg third_halt_ack_q;
      reg third_restore_ack_q;

`ifdef RDD_TRIPLE
      rdd_stg_ret u_third_ret (
          .clk(clk),
          .rst_n(rdd_stg_rst_n),
          .ret_valid(third_ret_valid),
          .ret_pc(third_ret_pc),
          .ret_dst_class(third_ret_dst_class),
          .ret_dst_index(third_ret_dst_index),
          .ret_value(third_ret_value),
          .ret_store(third_ret_store),
          .ret_st_addr(third_ret_st_addr),
          .ret_st_data(third_ret_st_data),
          .ret_st_mask(third_ret_st_mask),
          .ret_flags(third_ret_flags),
          .ret_ready(third_ret_ready),
          .rec_r1(stg_third_rec_r1)
      );

      always @(posedge clk or negedge rdd_stg_rst_n) begin
        if (!rdd_stg_rst_n) begin
          third_halt_ack_q <= 1'b0;
          third_restore_ack_q <= 1'b0;
        end else begin
          third_halt_ack_q <= third_halt_ack;
          third_restore_ack_q <= third_restore_ack;
        end
      end

      assign stg_cmp_third = {
        third_inv_ready,
        third_halt_ack,
        third_restore_ack,
        third_ret_valid,
        third_rready,
        third_bready,
        third_wvalid ? {third_wdata, third_wstrb, third_wlast, 1'b1} : {RDD_CMP_W_W{1'b0}},
        third_awvalid ? {
          third_awid,
          third_awaddr,
          third_awlen,
          third_awsize,
          third_awburst,
          third_awlock,
          third_awcache,
          third_awprot,
          third_awuser,
          1'b1
        } : {RDD_CMP_AW_W{1'b0}},
        third_arvalid ? {
          third_arid,
          third_araddr,
          third_arlen,
          third_arsize,
          third_arburst,
          third_arlock,
          third_arcache,
          third_arprot,
          1'b1
        } : {RDD_CMP_AR_W{1'b0}}
      };
`endif

      assign stg_third_halt_ack_q = third_halt_ack_q;
      assign stg_third_restore_ack_q = third_restore_ack_q;
    end else begin : g_pair
      assign stg_third_rec_r1 = {2 * RDD_REC_W{1'b0}};
      assign stg_cmp_third = {RDD_CMP_W{1'b0}};
      assign stg_third_halt_ack_q = 1'b0;
      assign stg_third_restore_ack_q = 1'b0;
    end
  endgenerate

  // Request words
  wire [AR_REQ_W-1:0] main_ar_req = {
    main_arid,
    main_araddr,
    main_arlen,
    main_arsize,
    main_arburst,
    main_arlock,
    main_arcache,
    main_arprot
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
  wire [W_REQ_W-1:0] main_w_req = {main_wdata, main_wstrb, main_wlast};
  wire [AR_REQ_W-1:0] chk_ar_req = {
    chk_arid, chk_araddr, chk_arlen, chk_arsize, chk_arburst, chk_arlock, chk_arcache, chk_arprot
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
  wire [W_REQ_W-1:0] chk_w_req = {chk_wdata, chk_wstrb, chk_wlast};

  wire main_ar_fire = main_arvalid & main_arready;
  wire main_aw_fire = main_awvalid & main_awready;
  wire main_w_fire = main_wvalid & main_wready;
  wire flush = rbk_halt_req | rbk_discard;
  wire dropping = rbk_halt_req | err_uncorr;

  // Split mode exists only in the dual build. Invalidations are held off
  // both cores from a switch start to its resume.
  wire split_on = rbk_split_q & (RDD_CORES == 2);
  wire inv_block = (err_switch_start | rbk_switch_busy) & (RDD_CORES == 2);

  // Compare vectors and hold pipeline
  wire ar_held_valid;
  wire [AR_REQ_W-1:0] ar_held_req;
  wire aw_held_valid;
  wire [AW_REQ_W-1:0] aw_held_req;
  wire w_held_valid;
  wire [W_REQ_W-1:0] w_held_req;
  wire [2:0] ar_hold_cnt;
  wire [2:0] aw_hold_cnt;
  wire [2:0] w_hold_cnt;

  rdd_stg_hold u_hold (
      .clk(clk),
      .rst_n(rdd_stg_rst_n),
      .flush(flush),
      .main_arvalid(main_arvalid),
      .main_arready(main_arready),
      .main_ar_req(main_ar_req),
      .main_awvalid(main_awvalid),
      .main_awready(main_awready),
      .main_aw_req(main_aw_req),
      .main_wvalid(main_wvalid),
      .main_wready(main_wready),
      .main_w_req(main_w_req),
      .main_rready(main_rready),
      .main_bready(main_bready),
      .main_ret_valid(main_ret_valid),
      .main_halt_ack(main_halt_ack),
      .main_restore_ack(main_restore_ack),
      .main_inv_ready(main_inv_ready),
      .chk_arvalid(chk_arvalid),
      .chk_ar_req(chk_ar_req),
      .chk_awvalid(chk_awvalid),
      .chk_aw_req(chk_aw_req),
      .chk_wvalid(chk_wvalid),
      .chk_w_req(chk_w_req),
      .chk_rready(chk_rready),
      .chk_bready(chk_bready),
      .chk_ret_valid(chk_ret_valid),
      .chk_halt_ack(chk_halt_ack),
      .chk_restore_ack(chk_restore_ack),
      .chk_inv_ready(chk_inv_ready),
      .cmp_main_out_q(cmp_main_out_q),
      .stg_cmp_main_h2(stg_cmp_main_h2),
      .stg_cmp_chk(stg_cmp_chk),
      .ar_out_valid(ar_held_valid),
      .ar_out_req(ar_held_req),
      .aw_out_valid(aw_held_valid),
      .aw_out_req(aw_held_req),
      .w_out_valid(w_held_valid),
      .w_out_req(w_held_req),
      .ar_hold_cnt(ar_hold_cnt),
      .aw_hold_cnt(aw_hold_cnt),
      .w_hold_cnt(w_hold_cnt)
  );

  // Issue of compared requests. Every vote event blocks new core requests from
  // its T+2, so a signature vote that outvotes a trailing core counts as a
  // mismatch here although the interval matches.
  wire sig_event;

  generate
    if (RDD_CORES == 3) begin : g_sig_vote
      assign sig_event = sig_cmp_mismatch | (sig_cmp_vote != RDD_VOTE_EQUAL);
    end else begin : g_sig_pair
      assign sig_event = sig_cmp_mismatch;
    end
  endgenerate

  wire arready_d;
  wire awready_d;
  wire wready_d;
  wire core_ar_valid;
  wire [AR_REQ_W-1:0] core_ar_req;
  wire core_ar_ready;
  wire core_aw_valid;
  wire [AW_REQ_W-1:0] core_aw_req;
  wire [W_REQ_W-1:0] core_w_req;
  wire core_aw_want;
  wire core_aw_ready;
  wire core_idle;
  wire core_withdraw;
  wire chk_ar_shown;
  wire vote_hold;
  wire rd_room;
  wire r_space;
  wire b_space;
  wire r_core_fire;
  wire [RDD_CORE_ID_W-1:0] r_core_id;
  wire [RDD_AXI_DATA_W-1:0] r_core_data;
  wire [1:0] r_core_resp;
  wire r_core_last;
  wire b_core_fire;
  wire [RDD_CORE_ID_W-1:0] b_core_id;
  wire [1:0] b_core_resp;
  wire ans_r_push;
  wire [R_W-1:0] ans_r_data;
  wire ans_b_push;
  wire [B_W-1:0] ans_b_data;

  // Line lookups of the head reads in the store buffer. The buffer takes the
  // checker's records in split mode, one cycle after the mode changes, as its
  // ring follows the mode one cycle late.
  function buffered_store;
    input valid;
    input store;
    input [RDD_FLAGS_W-1:0] flags;
    begin
      buffered_store = valid & store & ~flags[RDD_FLAG_ATOMIC] & ~flags[RDD_FLAG_EXCL];
    end
  endfunction

  wire [1:0] main_rec_buffered;
  wire [1:0] chk_rec_buffered;
  wire [2*RDD_LINE_W-1:0] main_rec_line;
  wire [2*RDD_LINE_W-1:0] chk_rec_line;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_rec_lane
      assign main_rec_buffered[lane] = buffered_store(
          stg_main_rec_r1[lane*RDD_REC_W+RDD_REC_VALID_BIT],
          stg_main_rec_r1[lane*RDD_REC_W+RDD_REC_STORE_BIT],
          stg_main_rec_r1[lane*RDD_REC_W+RDD_REC_FLAGS_LSB+:RDD_FLAGS_W]
      );
      assign chk_rec_buffered[lane] = buffered_store(
          stg_chk_rec_r1[lane*RDD_REC_W+RDD_REC_VALID_BIT],
          stg_chk_rec_r1[lane*RDD_REC_W+RDD_REC_STORE_BIT],
          stg_chk_rec_r1[lane*RDD_REC_W+RDD_REC_FLAGS_LSB+:RDD_FLAGS_W]
      );
      assign main_rec_line[lane*RDD_LINE_W+:RDD_LINE_W] =
          stg_main_rec_r1[lane*RDD_REC_W+RDD_REC_SADDR_LSB+RDD_LINE_LSB+:RDD_LINE_W];
      assign chk_rec_line[lane*RDD_LINE_W+:RDD_LINE_W] =
          stg_chk_rec_r1[lane*RDD_REC_W+RDD_REC_SADDR_LSB+RDD_LINE_LSB+:RDD_LINE_W];
    end
  endgenerate

  reg  chk_rec_on_q;
  wire main_lookup_load;
  wire main_lookup_hit;
  wire chk_lookup_load;
  wire chk_lookup_hit;

  always @(posedge clk or negedge rdd_stg_rst_n) begin
    if (!rdd_stg_rst_n) begin
      chk_rec_on_q <= 1'b0;
    end else begin
      chk_rec_on_q <= split_on;
    end
  end

  rdd_stg_lookup u_main_lookup (
      .clk(clk),
      .rst_n(rdd_stg_rst_n),
      .rec_buffered(main_rec_buffered),
      .rec_line(main_rec_line),
      .line_load(main_lookup_load),
      .line(stg_lookup_line),
      .vsb_keep_hit(vsb_lookup_keep_hit),
      .vsb_next_hit(vsb_lookup_next_hit),
      .hit(main_lookup_hit)
  );

  rdd_stg_lookup u_chk_lookup (
      .clk(clk),
      .rst_n(rdd_stg_rst_n),
      .rec_buffered(chk_rec_buffered & {2{chk_rec_on_q}}),
      .rec_line(chk_rec_line),
      .line_load(chk_lookup_load),
      .line(stg_chk_lookup_line),
      .vsb_keep_hit(vsb_chk_lookup_keep_hit),
      .vsb_next_hit(vsb_chk_lookup_next_hit),
      .hit(chk_lookup_hit)
  );

  rdd_stg_issue u_issue (
      .clk(clk),
      .rst_n(rdd_stg_rst_n),
      .ar_in_valid(ar_held_valid),
      .ar_in_req(ar_held_req),
      .aw_in_valid(aw_held_valid),
      .aw_in_req(aw_held_req),
      .w_in_valid(w_held_valid),
      .w_in_req(w_held_req),
      .ar_hold_cnt(ar_hold_cnt),
      .aw_hold_cnt(aw_hold_cnt),
      .w_hold_cnt(w_hold_cnt),
      .main_ar_fire(main_ar_fire),
      .main_aw_fire(main_aw_fire),
      .main_w_fire(main_w_fire),
      .arready_d(arready_d),
      .awready_d(awready_d),
      .wready_d(wready_d),
      .cmp_mismatch_q(cmp_mismatch_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_event),
      .sig_cmp_test(sig_cmp_test),
      .rbk_halt_req(rbk_halt_req),
      .rbk_busy(rbk_busy),
      .rbk_discard(rbk_discard),
      .err_uncorr(err_uncorr),
      .err_resync_start(err_resync_start),
      .stc_st_active(stc_st_active),
      .lookup_hit(main_lookup_hit),
      .vsb_fence_hold(vsb_fence_hold),
      .vsb_drained(vsb_drained),
      .ivl_special_ok(ivl_special_ok),
      .rpl_full(rpl_full),
      .rpl_ans_valid(rpl_ans_valid),
      .rpl_ans_match(rpl_ans_match),
      .rpl_ans_resp(rpl_ans_resp),
      .stg_lookup_line(stg_lookup_line),
      .stg_lookup_next_line(stg_lookup_next_line),
      .stg_lookup_load(main_lookup_load),
      .stg_read_held(stg_read_held),
      .stg_rpl_req_valid(stg_rpl_req_valid),
      .stg_rpl_req(stg_rpl_req),
      .stg_rpl_issue(stg_rpl_issue),
      .stg_rpl_resp_valid(stg_rpl_resp_valid),
      .stg_rpl_resp(stg_rpl_resp),
      .core_ar_valid(core_ar_valid),
      .core_ar_req(core_ar_req),
      .core_ar_ready(core_ar_ready),
      .core_aw_valid(core_aw_valid),
      .core_aw_req(core_aw_req),
      .core_w_req(core_w_req),
      .core_aw_want(core_aw_want),
      .core_aw_ready(core_aw_ready),
      .core_idle(core_idle),
      .core_withdraw(core_withdraw),
      .chk_ar_shown(chk_ar_shown),
      .vote_hold(vote_hold),
      .rd_room(rd_room),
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
      .ans_r_push(ans_r_push),
      .ans_r_data(ans_r_data),
      .ans_b_push(ans_b_push),
      .ans_b_data(ans_b_data)
  );

  // Checker's own requests in split mode
  wire chk_arready_d;
  wire chk_awready_d;
  wire chk_wready_d;
  wire chk_ar_valid;
  wire [AR_REQ_W-1:0] chk_send_ar_req;
  wire chk_ar_ready;
  wire chk_aw_valid;
  wire [AW_REQ_W-1:0] chk_send_aw_req;
  wire [W_REQ_W-1:0] chk_send_w_req;
  wire chk_aw_want;
  wire chk_aw_ready;
  wire chk_idle;
  wire chk_rd_room;

  rdd_stg_chk_issue u_chk_issue (
      .clk(clk),
      .rst_n(rdd_stg_rst_n),
      .split(split_on),
      .ar_fire(split_on & chk_arvalid & chk_arready),
      .ar_req(chk_ar_req),
      .aw_fire(split_on & chk_awvalid & chk_awready),
      .aw_req(chk_aw_req),
      .w_fire(split_on & chk_wvalid & chk_wready),
      .w_req(chk_w_req),
      .arready_d(chk_arready_d),
      .awready_d(chk_awready_d),
      .wready_d(chk_wready_d),
      .rbk_halt_req(rbk_halt_req),
      .rbk_busy(rbk_busy),
      .rbk_discard(rbk_discard),
      .err_uncorr(err_uncorr),
      .lookup_hit(chk_lookup_hit),
      .vsb_chk_fence_hold(vsb_chk_fence_hold),
      .vsb_chk_drained(vsb_chk_drained),
      .stg_chk_lookup_line(stg_chk_lookup_line),
      .stg_chk_lookup_next_line(stg_chk_lookup_next_line),
      .stg_chk_lookup_load(chk_lookup_load),
      .chk_ar_valid(chk_ar_valid),
      .chk_ar_req(chk_send_ar_req),
      .chk_ar_ready(chk_ar_ready),
      .chk_aw_valid(chk_aw_valid),
      .chk_aw_req(chk_send_aw_req),
      .chk_w_req(chk_send_w_req),
      .chk_aw_want(chk_aw_want),
      .chk_aw_ready(chk_aw_ready),
      .chk_idle(chk_idle),
      .chk_rd_room(chk_rd_room)
  );

  // Fabric master
  wire r_pop;
  wire [R_W-1:0] r_head;
  wire r_empty;
  wire b_pop;
  wire [B_W-1:0] b_head;
  wire b_empty;
  wire inv_pop;
  wire [RDD_LINE_W-1:0] inv_head;
  wire inv_empty;
  wire chk_r_pop;
  wire [R_W-1:0] chk_r_head;
  wire chk_r_empty;
  wire chk_b_pop;
  wire [B_W-1:0] chk_b_head;
  wire chk_b_empty;
  wire chk_inv_pop;
  wire [RDD_LINE_W-1:0] chk_inv_head;
  wire chk_inv_empty;

  rdd_stg_fabric u_fabric (
      .clk(clk),
      .rst_n(rdd_stg_rst_n),
      .core_ar_valid(core_ar_valid),
      .core_ar_req(core_ar_req),
      .core_ar_ready(core_ar_ready),
      .core_aw_valid(core_aw_valid),
      .core_aw_req(core_aw_req),
      .core_w_req(core_w_req),
      .core_aw_want(core_aw_want),
      .core_aw_ready(core_aw_ready),
      .chk_ar_valid(chk_ar_valid),
      .chk_ar_req(chk_send_ar_req),
      .chk_ar_ready(chk_ar_ready),
      .chk_aw_valid(chk_aw_valid),
      .chk_aw_req(chk_send_aw_req),
      .chk_w_req(chk_send_w_req),
      .chk_aw_want(chk_aw_want),
      .chk_aw_ready(chk_aw_ready),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .vsb_rel_core(vsb_rel_core),
      .stg_rel_ready(stg_rel_ready),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(stg_rel_berr),
      .stg_rel_bvalid_chk(stg_rel_bvalid_chk),
      .stg_rel_berr_chk(stg_rel_berr_chk),
      .split(split_on),
      .inv_drop(rbk_switch_busy),
      .err_uncorr(err_uncorr),
      .dropping(dropping),
      .vote_hold(vote_hold),
      .core_withdraw(core_withdraw),
      .chk_ar_shown(chk_ar_shown),
      .resp_flush(rbk_halt_req),
      .ans_r_push(ans_r_push),
      .ans_r_data(ans_r_data),
      .ans_b_push(ans_b_push),
      .ans_b_data(ans_b_data),
      .r_pop(r_pop),
      .r_head(r_head),
      .r_empty(r_empty),
      .b_pop(b_pop),
      .b_head(b_head),
      .b_empty(b_empty),
      .inv_pop(inv_pop),
      .inv_head(inv_head),
      .inv_empty(inv_empty),
      .chk_r_pop(chk_r_pop),
      .chk_r_head(chk_r_head),
      .chk_r_empty(chk_r_empty),
      .chk_b_pop(chk_b_pop),
      .chk_b_head(chk_b_head),
      .chk_b_empty(chk_b_empty),
      .chk_inv_pop(chk_inv_pop),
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

  // Input bundle and checker delay line
  wire ret_ready_d = vsb_space_ok & rcm_slot_ok & ivl_tag_room & !rbk_halt_req & !rbk_busy &
                     !err_uncorr & !stc_st_active & !stc_ret_hold;
  wire [RDD_IRQ_W-1:0] irq_d = rpl_replay_pending ? {RDD_IRQ_W{1'b0}} : irq_q;
  wire chk_ret_ready_d = vsb_chk_space_ok & !rbk_halt_req & !rbk_busy & !err_uncorr;

  rdd_stg_bundle u_bundle (
      .clk(clk),
      .rst_n(rdd_stg_rst_n),
      .ret_ready_d(ret_ready_d),
      .arready_d(arready_d),
      .awready_d(awready_d),
      .wready_d(wready_d),
      .resp_flush(rbk_halt_req),
      .r_head(r_head),
      .r_empty(r_empty),
      .r_pop(r_pop),
      .b_head(b_head),
      .b_empty(b_empty),
      .b_pop(b_pop),
      .inv_head(inv_head),
      .inv_empty(inv_empty),
      .inv_pop(inv_pop),
      .irq_d(irq_d),
      .st_drained_d(vsb_drained),
      .halt_d(rbk_halt_req),
      .dc_inv_d(rbk_dc_inv),
      .rst_we_d(rbk_rst_we),
      .rst_class_d(rbk_rst_class),
      .rst_index_d(rbk_rst_index),
      .rst_value_d(rbk_rst_value),
      .resume_d(rbk_resume),
      .resume_pc_d(rbk_resume_pc),
      .resume_excl_d(rbk_resume_excl),
      .split(split_on),
      .inv_block(inv_block),
      .chk_ret_ready_d(chk_ret_ready_d),
      .chk_arready_d(chk_arready_d),
      .chk_awready_d(chk_awready_d),
      .chk_wready_d(chk_wready_d),
      .chk_r_head(chk_r_head),
      .chk_r_empty(chk_r_empty),
      .chk_r_pop(chk_r_pop),
      .chk_b_head(chk_b_head),
      .chk_b_empty(chk_b_empty),
      .chk_b_pop(chk_b_pop),
      .chk_inv_head(chk_inv_head),
      .chk_inv_empty(chk_inv_empty),
      .chk_inv_pop(chk_inv_pop),
      .chk_irq_d(irq_q),
      .chk_st_drained_d(vsb_chk_drained),
      .chk_resume_pc_d(rbk_chk_resume_pc),
      .chk_rready(chk_rready),
      .chk_bready(chk_bready),
      .chk_inv_ready(chk_inv_ready),
      .main_rready(main_rready),
      .main_bready(main_bready),
      .main_inv_ready(main_inv_ready),
      .main_ret_ready(main_ret_ready),
      .main_awready(main_awready),
      .main_wready(main_wready),
      .main_arready(main_arready),
      .main_bvalid(main_bvalid),
      .main_bid(main_bid),
      .main_bresp(main_bresp),
      .main_rvalid(main_rvalid),
      .main_rid(main_rid),
      .main_rdata(main_rdata),
      .main_rresp(main_rresp),
      .main_rlast(main_rlast),
      .main_inv_valid(main_inv_valid),
      .main_inv_addr(main_inv_addr),
      .main_irq(main_irq),
      .main_st_drained(main_st_drained),
      .main_halt(main_halt),
      .main_dc_inv(main_dc_inv),
      .main_rst_we(main_rst_we),
      .main_rst_class(main_rst_class),
      .main_rst_index(main_rst_index),
      .main_rst_value(main_rst_value),
      .main_resume(main_resume),
      .main_resume_pc(main_resume_pc),
      .main_resume_excl(main_resume_excl),
`ifdef RDD_TRIPLE
      .third_ret_ready(third_ret_ready),
      .third_awready(third_awready),
      .third_wready(third_wready),
      .third_arready(third_arready),
      .third_bvalid(third_bvalid),
      .third_bid(third_bid),
      .third_bresp(third_bresp),
      .third_rvalid(third_rvalid),
      .third_rid(third_rid),
      .third_rdata(third_rdata),
      .third_rresp(third_rresp),
      .third_rlast(third_rlast),
      .third_inv_valid(third_inv_valid),
      .third_inv_addr(third_inv_addr),
      .third_irq(third_irq),
      .third_st_drained(third_st_drained),
      .third_halt(third_halt),
      .third_dc_inv(third_dc_inv),
      .third_rst_we(third_rst_we),
      .third_rst_class(third_rst_class),
      .third_rst_index(third_rst_index),
      .third_rst_value(third_rst_value),
      .third_resume(third_resume),
      .third_resume_pc(third_resume_pc),
      .third_resume_excl(third_resume_excl),
`endif
      .chk_ret_ready(chk_ret_ready),
      .chk_awready(chk_awready),
      .chk_wready(chk_wready),
      .chk_arready(chk_arready),
      .chk_bvalid(chk_bvalid),
      .chk_bid(chk_bid),
      .chk_bresp(chk_bresp),
      .chk_rvalid(chk_rvalid),
      .chk_rid(chk_rid),
      .chk_rdata(chk_rdata),
      .chk_rresp(chk_rresp),
      .chk_rlast(chk_rlast),
      .chk_inv_valid(chk_inv_valid),
      .chk_inv_addr(chk_inv_addr),
      .chk_irq(chk_irq),
      .chk_st_drained(chk_st_drained),
      .chk_halt(chk_halt),
      .chk_dc_inv(chk_dc_inv),
      .chk_rst_we(chk_rst_we),
      .chk_rst_class(chk_rst_class),
      .chk_rst_index(chk_rst_index),
      .chk_rst_value(chk_rst_value),
      .chk_resume(chk_resume),
      .chk_resume_pc(chk_resume_pc),
      .chk_resume_excl(chk_resume_excl)
  );

endmodule
