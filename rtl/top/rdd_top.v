// Redondo-DCLS top level: one lockstep core pair, its checkpoint store and its fabric port
module rdd_top (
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
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    fault_recovered,
    fault_uncorr,
    fault_latent,
    fault_irq,
    fabric_idle,
    mode_split
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  // main core retirement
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
  // main core AXI4, block is the slave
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
  // main core invalidations, interrupts and store drain
  output wire main_inv_valid;
  output wire [RDD_LINE_W-1:0] main_inv_addr;
  input wire main_inv_ready;
  output wire [RDD_IRQ_W-1:0] main_irq;
  output wire main_st_drained;
  // main core restore port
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
  // chk core retirement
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
  // chk core AXI4, block is the slave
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
  // chk core invalidations, interrupts and store drain
  output wire chk_inv_valid;
  output wire [RDD_LINE_W-1:0] chk_inv_addr;
  input wire chk_inv_ready;
  output wire [RDD_IRQ_W-1:0] chk_irq;
  output wire chk_st_drained;
  // chk core restore port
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
  // third core retirement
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
  // third core AXI4, block is the slave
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
  // third core invalidations, interrupts and store drain
  output wire third_inv_valid;
  output wire [RDD_LINE_W-1:0] third_inv_addr;
  input wire third_inv_ready;
  output wire [RDD_IRQ_W-1:0] third_irq;
  output wire third_st_drained;
  // third core restore port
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
  // Fabric AXI4, block is the master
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
  // Fabric invalidations and interrupt lines
  input wire fab_inv_valid;
  output wire fab_inv_ready;
  input wire [RDD_LINE_W-1:0] fab_inv_addr;
  input wire [1:0] fab_inv_core;
  input wire [RDD_IRQ_W-1:0] irq_lines;
  // APB4 register port
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [RDD_APB_ADDR_W-1:0] paddr;
  input wire [RDD_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [RDD_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  // Fault collection
  output wire [1:0] fault_recovered;
  output wire [1:0] fault_uncorr;
  output wire [1:0] fault_latent;
  output wire fault_irq;
  output wire fabric_idle;
  output wire [1:0] mode_split;

  // Synchronized reset
  wire rst_sync_n;

  // Retirement records
  wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  wire [2*RDD_REC_W-1:0] stg_chk_rec_r1;
  wire [2*RDD_REC_W-1:0] stg_third_rec_r1;

  // Output compare
  wire [RDD_CMP_W-1:0] stg_cmp_main_h2;
  wire [RDD_CMP_W-1:0] stg_cmp_chk;
  wire [RDD_CMP_W-1:0] stg_cmp_third;
  wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  wire [RDD_CMP_GROUPS-1:0] cmp_main_out_q;
  wire [1:0] cmp_vote_q;
  wire [RDD_CORE_W-1:0] cmp_vote_core_q;

  // Core acknowledgements
  wire stg_main_halt_ack_q;
  wire stg_chk_halt_ack_q;
  wire stg_third_halt_ack_q;
  wire stg_main_restore_ack_q;
  wire stg_chk_restore_ack_q;
  wire stg_third_restore_ack_q;

  // Fabric port status
  wire stg_read_held;
  wire stg_fabric_idle;
  wire [RDD_LINE_W-1:0] stg_lookup_line;
  wire [RDD_LINE_W-1:0] stg_lookup_next_line;

  // Store release
  wire vsb_rel_valid;
  wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  wire [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  wire [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  wire vsb_rel_device;
  wire stg_rel_ready;
  wire stg_rel_bvalid;
  wire stg_rel_berr;
  wire vsb_lookup_keep_hit;
  wire vsb_lookup_next_hit;
  wire vsb_fence_hold;
  wire vsb_drained;
  wire vsb_space_ok;
  wire vsb_wr_err_valid;
  wire [RDD_PADDR_W-1:0] vsb_wr_err_addr;

  // Replay log
  wire stg_rpl_req_valid;
  wire [RDD_RPL_REQ_W-1:0] stg_rpl_req;
  wire stg_rpl_issue;
  wire stg_rpl_resp_valid;
  wire [RDD_RPL_RESP_W-1:0] stg_rpl_resp;
  wire rpl_ans_valid;
  wire rpl_ans_match;
  wire [RDD_RPL_RESP_W-1:0] rpl_ans_resp;
  wire rpl_replay_pending;
  wire rpl_full;
  wire rpl_head_excl;
  wire rpl_mismatch;

  // Signatures
  wire sig_cmp_valid;
  wire sig_cmp_mismatch;
  wire sig_cmp_test;
  wire [RDD_TAG_W-1:0] sig_cmp_tag;
  wire [1:0] sig_cmp_vote;
  wire [RDD_CORE_W-1:0] sig_cmp_vote_core;

  // Interval control
  wire [1:0] ivl_close_r2;
  wire [RDD_TAG_W-1:0] ivl_close_tag_r2;
  wire [RDD_CKPT_W-1:0] ivl_close_ckpt_r2;
  wire [1:0] ivl_alloc_r2;
  wire [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  wire [2*RDD_TAG_W-1:0] ivl_lane_tag_r2;
  wire ivl_free_valid;
  wire [RDD_CKPTS-1:0] ivl_free_mask;
  wire ivl_commit_valid;
  wire [RDD_TAG_W-1:0] ivl_commit_tag;
  wire ivl_target_valid;
  wire ivl_target_recoverable;
  wire [RDD_CKPT_W-1:0] ivl_target_ckpt;
  wire [RDD_TAG_W-1:0] ivl_target_tag;
  wire [RDD_TARGET_ID_W-1:0] ivl_target_id;
  wire ivl_head_valid;
  wire [RDD_TAG_W-1:0] ivl_head_tag;
  wire ivl_head_recoverable;
  wire [RDD_TARGET_ID_W-1:0] ivl_head_id;
  wire ivl_head_advance;
  wire ivl_discarded;
  wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  wire ivl_special_ok;
  wire ivl_victim_evt;
  wire ivl_close_evt;
  wire ivl_tag_room;

  // Slot supply
  wire [2*RDD_SLOT_W-1:0] rcm_slot_r2;
  wire rcm_slot_ok;
  wire rcm_short;

  // Checkpoint store
  wire [1:0] cps_old_valid_r3;
  wire [2*RDD_SLOT_W-1:0] cps_old_slot_r3;
  wire [RDD_CKPTS-1:0] cps_ckpt_complete;
  wire cps_live_complete;
  wire [RDD_XLEN-1:0] cps_live_pc;
  wire cps_wr_idle;
  wire cps_rd_valid;
  wire [RDD_PAIR_W-1:0] cps_rd_pair;
  wire [2*RDD_XLEN-1:0] cps_rd_value;
  wire [1:0] cps_rd_sbe;
  wire [1:0] cps_rd_dbe;

  // Rollback sequencer
  wire rbk_halt_req;
  wire rbk_dc_inv;
  wire [1:0] rbk_rst_we;
  wire [3:0] rbk_rst_class;
  wire [9:0] rbk_rst_index;
  wire [2*RDD_XLEN-1:0] rbk_rst_value;
  wire rbk_resume;
  wire [RDD_XLEN-1:0] rbk_resume_pc;
  wire rbk_resume_excl;
  wire rbk_discard;
  wire rbk_rd_valid;
  wire [RDD_PAIR_W-1:0] rbk_rd_pair;
  wire rbk_restore_live;
  wire rbk_rewind;
  wire rbk_busy;
  wire rbk_window;
  wire rbk_halted;
  wire rbk_halt_timeout;
  wire rbk_restore_timeout;
  wire rbk_done;

  // Error classification
  wire err_rollback_start;
  wire err_resync_start;
  wire err_uncorr;
  wire err_freeze;
  wire [3:0] err_fault_status;
  wire [31:0] err_first_info;
  wire [RDD_PADDR_W-1:0] err_first_addr;
  wire [31:0] err_last_info;
  wire [RDD_PADDR_W-1:0] err_last_addr;
  wire [31:0] err_cnt_rollback;
  wire [31:0] err_cnt_mismatch;
  wire [31:0] err_cnt_after;
  wire [31:0] err_cnt_latent;
  wire [31:0] err_cnt_wrerr;
  wire [31:0] err_cnt_victim;
  wire [31:0] err_cnt_close;
  wire ivl_resync_rollback;
  wire err_mask_valid;
  wire err_vote_mask_valid;
  wire [RDD_CORE_W-1:0] err_mask_core;
  wire [31:0] err_cnt_resync;
  // The outvoted core reaches the other units through the mask
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDD_CORE_W-1:0] err_resync_core;
  /* verilator lint_on UNUSEDSIGNAL */

  // Self-test and configuration
  wire [10:0] cfg_ivl_len;
  wire [7:0] cfg_reserve;
  wire [15:0] cfg_idle_close;
  wire [7:0] cfg_esc_count;
  wire [31:0] cfg_esc_window;
  wire [3:0] cfg_irq_en;
  wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  wire stc_sig_test;
  wire [RDD_CORE_W-1:0] stc_cmp_inject_core;
  wire [RDD_CORE_W-1:0] stc_sig_test_core;
  wire stc_st_active;
  wire stc_st_halt;
  wire stc_boot_done;
  wire stc_st_miss;
  wire stc_st_end;
  wire [3:0] stc_fault_clear;

  // Split mode configuration and self-test state toward the switch control
  wire stc_mode_req;
  wire cfg_split_en;
  wire [RDD_XLEN-1:0] cfg_split_pc;
  wire stc_st_busy;
  wire stc_switch_irq;

  // Retirement hold before a requested self-test's halt, the newest main record it watches, and
  // its rollback request after a halt inside an instruction
  wire stc_ret_hold;
  wire stc_st_rollback;
  wire ivl_mid_instr;
  wire [1:0] stg_main_valid_r1 = {
    stg_main_rec_r1[RDD_REC_W+RDD_REC_VALID_BIT], stg_main_rec_r1[RDD_REC_VALID_BIT]
  };
  wire [1:0] stg_main_cont_r1 = {
    stg_main_rec_r1[RDD_REC_W+RDD_REC_FLAGS_LSB+RDD_FLAG_CONT],
    stg_main_rec_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_CONT]
  };

  // Split mode switch, from rdd_err and rdd_rbk
  wire err_switch_start;
  wire err_switch_split;
  wire rbk_split_q;
  wire rbk_switch_busy;
  // rdd_stc counts the switches and rdd_stg resumes the checker in split mode
  wire rbk_switch_done;
  wire [RDD_XLEN-1:0] rbk_chk_resume_pc;

  // Split-mode outputs of the store buffer
  wire vsb_all_drained;
  wire vsb_wr_err_core;
  wire vsb_chk_lookup_keep_hit;
  wire vsb_chk_lookup_next_hit;
  wire vsb_rel_core;
  wire vsb_chk_fence_hold;
  wire vsb_chk_drained;
  wire vsb_chk_space_ok;

  // Split-mode outputs of the stagger unit
  wire stg_core_idle;
  wire [RDD_LINE_W-1:0] stg_chk_lookup_line;
  wire [RDD_LINE_W-1:0] stg_chk_lookup_next_line;
  wire stg_rel_bvalid_chk;
  wire stg_rel_berr_chk;

  // Reset synchronizer, feeds only the unit reset stages
  rdd_rst_sync u_rst_sync (
      .clk(clk),
      .rst_async_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  rdd_stg u_stg (
      .clk(clk),
      .rst_n(rst_sync_n),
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
      .vsb_rel_core(vsb_rel_core),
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
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .rbk_chk_resume_pc(rbk_chk_resume_pc),
      .err_uncorr(err_uncorr),
      .err_resync_start(err_resync_start),
      .err_switch_start(err_switch_start),
      .stc_st_active(stc_st_active),
      .stc_ret_hold(stc_ret_hold)
  );

  rdd_cmp u_cmp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .stg_cmp_main_h2(stg_cmp_main_h2),
      .stg_cmp_chk(stg_cmp_chk),
      .stg_cmp_third(stg_cmp_third),
      .stc_cmp_inject(stc_cmp_inject),
      .stc_cmp_inject_core(stc_cmp_inject_core),
      .err_vote_mask_valid(err_vote_mask_valid),
      .err_mask_core(err_mask_core),
      .rbk_split_q(rbk_split_q),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_main_out_q(cmp_main_out_q),
      .cmp_vote_q(cmp_vote_q),
      .cmp_vote_core_q(cmp_vote_core_q)
  );

  rdd_sig u_sig (
      .clk(clk),
      .rst_n(rst_sync_n),
      .stg_main_rec_r1(stg_main_rec_r1),
      .stg_chk_rec_r1(stg_chk_rec_r1),
      .stg_third_rec_r1(stg_third_rec_r1),
      .ivl_close_r2(ivl_close_r2),
      .ivl_close_tag_r2(ivl_close_tag_r2),
      .rbk_discard(rbk_discard),
      .stc_sig_test(stc_sig_test),
      .stc_sig_test_core(stc_sig_test_core),
      .err_mask_valid(err_mask_valid),
      .err_mask_core(err_mask_core),
      .rbk_split_q(rbk_split_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_tag(sig_cmp_tag),
      .sig_cmp_vote(sig_cmp_vote),
      .sig_cmp_vote_core(sig_cmp_vote_core)
  );

  rdd_ivl u_ivl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .stg_main_rec_r1(stg_main_rec_r1),
      .cfg_ivl_len(cfg_ivl_len),
      .cfg_idle_close(cfg_idle_close),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_tag(sig_cmp_tag),
      .rcm_short(rcm_short),
      .cps_ckpt_complete(cps_ckpt_complete),
      .cps_live_complete(cps_live_complete),
      .rcm_slot_ok(rcm_slot_ok),
      .vsb_space_ok(vsb_space_ok),
      .rbk_halt_req(rbk_halt_req),
      .stc_ret_hold(stc_ret_hold),
      .stg_main_halt(main_halt),
      .stg_read_held(stg_read_held),
      .err_freeze(err_freeze),
      .rbk_discard(rbk_discard),
      .rbk_done(rbk_done),
      .stc_st_active(stc_st_active),
      .err_resync_start(err_resync_start),
      .rbk_split_q(rbk_split_q),
      .ivl_close_r2(ivl_close_r2),
      .ivl_close_tag_r2(ivl_close_tag_r2),
      .ivl_close_ckpt_r2(ivl_close_ckpt_r2),
      .ivl_alloc_r2(ivl_alloc_r2),
      .ivl_entry_r2(ivl_entry_r2),
      .ivl_lane_tag_r2(ivl_lane_tag_r2),
      .ivl_free_valid(ivl_free_valid),
      .ivl_free_mask(ivl_free_mask),
      .ivl_commit_valid(ivl_commit_valid),
      .ivl_commit_tag(ivl_commit_tag),
      .ivl_target_valid(ivl_target_valid),
      .ivl_target_recoverable(ivl_target_recoverable),
      .ivl_target_ckpt(ivl_target_ckpt),
      .ivl_target_tag(ivl_target_tag),
      .ivl_target_id(ivl_target_id),
      .ivl_head_valid(ivl_head_valid),
      .ivl_head_tag(ivl_head_tag),
      .ivl_head_recoverable(ivl_head_recoverable),
      .ivl_head_id(ivl_head_id),
      .ivl_head_advance(ivl_head_advance),
      .ivl_discarded(ivl_discarded),
      .ivl_pending_cnt(ivl_pending_cnt),
      .ivl_special_ok(ivl_special_ok),
      .ivl_victim_evt(ivl_victim_evt),
      .ivl_close_evt(ivl_close_evt),
      .ivl_resync_rollback(ivl_resync_rollback),
      .ivl_mid_instr(ivl_mid_instr),
      .ivl_tag_room(ivl_tag_room)
  );

  rdd_rcm u_rcm (
      .clk(clk),
      .rst_n(rst_sync_n),
      .stg_main_rec_r1(stg_main_rec_r1),
      .ivl_alloc_r2(ivl_alloc_r2),
      .ivl_entry_r2(ivl_entry_r2),
      .ivl_close_r2(ivl_close_r2),
      .ivl_close_ckpt_r2(ivl_close_ckpt_r2),
      .cps_old_valid_r3(cps_old_valid_r3),
      .cps_old_slot_r3(cps_old_slot_r3),
      .ivl_free_valid(ivl_free_valid),
      .ivl_free_mask(ivl_free_mask),
      .ivl_target_ckpt(ivl_target_ckpt),
      .rbk_restore_live(rbk_restore_live),
      .cfg_reserve(cfg_reserve),
      .rcm_slot_r2(rcm_slot_r2),
      .rcm_slot_ok(rcm_slot_ok),
      .rcm_short(rcm_short)
  );

  rdd_cps u_cps (
      .clk(clk),
      .rst_n(rst_sync_n),
      .stg_main_rec_r1(stg_main_rec_r1),
      .ivl_alloc_r2(ivl_alloc_r2),
      .ivl_entry_r2(ivl_entry_r2),
      .ivl_close_r2(ivl_close_r2),
      .ivl_close_ckpt_r2(ivl_close_ckpt_r2),
      .rcm_slot_r2(rcm_slot_r2),
      .ivl_target_ckpt(ivl_target_ckpt),
      .rbk_rd_valid(rbk_rd_valid),
      .rbk_rd_pair(rbk_rd_pair),
      .rbk_restore_live(rbk_restore_live),
      .cps_old_valid_r3(cps_old_valid_r3),
      .cps_old_slot_r3(cps_old_slot_r3),
      .cps_ckpt_complete(cps_ckpt_complete),
      .cps_live_complete(cps_live_complete),
      .cps_live_pc(cps_live_pc),
      .cps_wr_idle(cps_wr_idle),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value(cps_rd_value),
      .cps_rd_sbe(cps_rd_sbe),
      .cps_rd_dbe(cps_rd_dbe)
  );


  rdd_vsb u_vsb (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .stg_main_rec_r1(stg_main_rec_r1),
      .stg_chk_rec_r1(stg_chk_rec_r1),
      .ivl_lane_tag_r2(ivl_lane_tag_r2),
      .ivl_close_r2(ivl_close_r2),
      .ivl_commit_valid(ivl_commit_valid),
      .ivl_commit_tag(ivl_commit_tag),
      .ivl_target_tag(ivl_target_tag),
      .rbk_discard(rbk_discard),
      .err_uncorr(err_uncorr),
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
      .vsb_rel_core(vsb_rel_core),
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
      .vsb_all_drained(vsb_all_drained),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr),
      .vsb_wr_err_core(vsb_wr_err_core)
  );

  rdd_rpl u_rpl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .stg_main_rec_r1(stg_main_rec_r1),
      .ivl_lane_tag_r2(ivl_lane_tag_r2),
      .ivl_commit_valid(ivl_commit_valid),
      .ivl_commit_tag(ivl_commit_tag),
      .ivl_target_tag(ivl_target_tag),
      .stg_rpl_req_valid(stg_rpl_req_valid),
      .stg_rpl_req(stg_rpl_req),
      .stg_rpl_issue(stg_rpl_issue),
      .stg_rpl_resp_valid(stg_rpl_resp_valid),
      .stg_rpl_resp(stg_rpl_resp),
      .rbk_rewind(rbk_rewind),
      .stc_st_end(stc_st_end),
      .rpl_ans_valid(rpl_ans_valid),
      .rpl_ans_match(rpl_ans_match),
      .rpl_ans_resp(rpl_ans_resp),
      .rpl_replay_pending(rpl_replay_pending),
      .rpl_full(rpl_full),
      .rpl_head_excl(rpl_head_excl),
      .rpl_mismatch(rpl_mismatch)
  );


  rdd_rbk u_rbk (
      .clk(clk),
      .rst_n(rst_sync_n),
      .err_rollback_start(err_rollback_start),
      .err_resync_start(err_resync_start),
      .err_switch_start(err_switch_start),
      .err_switch_split(err_switch_split),
      .err_uncorr(err_uncorr),
      .err_freeze(err_freeze),
      .stg_main_halt_ack_q(stg_main_halt_ack_q),
      .stg_chk_halt_ack_q(stg_chk_halt_ack_q),
      .stg_third_halt_ack_q(stg_third_halt_ack_q),
      .stg_main_restore_ack_q(stg_main_restore_ack_q),
      .stg_chk_restore_ack_q(stg_chk_restore_ack_q),
      .stg_third_restore_ack_q(stg_third_restore_ack_q),
      .stg_core_idle(stg_core_idle),
      .ivl_target_valid(ivl_target_valid),
      .ivl_pending_cnt(ivl_pending_cnt),
      .vsb_all_drained(vsb_all_drained),
      .cps_wr_idle(cps_wr_idle),
      .cps_live_pc(cps_live_pc),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value(cps_rd_value),
      .rpl_head_excl(rpl_head_excl),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .cfg_split_pc(cfg_split_pc),
      .rbk_halt_req(rbk_halt_req),
      .rbk_dc_inv(rbk_dc_inv),
      .rbk_rst_we(rbk_rst_we),
      .rbk_rst_class(rbk_rst_class),
      .rbk_rst_index(rbk_rst_index),
      .rbk_rst_value(rbk_rst_value),
      .rbk_resume(rbk_resume),
      .rbk_resume_pc(rbk_resume_pc),
      .rbk_resume_excl(rbk_resume_excl),
      .rbk_discard(rbk_discard),
      .rbk_rd_valid(rbk_rd_valid),
      .rbk_rd_pair(rbk_rd_pair),
      .rbk_restore_live(rbk_restore_live),
      .rbk_rewind(rbk_rewind),
      .rbk_busy(rbk_busy),
      .rbk_window(rbk_window),
      .rbk_halted(rbk_halted),
      .rbk_halt_timeout(rbk_halt_timeout),
      .rbk_restore_timeout(rbk_restore_timeout),
      .rbk_done(rbk_done),
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .rbk_switch_done(rbk_switch_done),
      .rbk_chk_resume_pc(rbk_chk_resume_pc),
      .mode_split(mode_split)
  );

  rdd_err u_err (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_vote_q(cmp_vote_q),
      .cmp_vote_core_q(cmp_vote_core_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_tag(sig_cmp_tag),
      .sig_cmp_vote(sig_cmp_vote),
      .sig_cmp_vote_core(sig_cmp_vote_core),
      .ivl_target_recoverable(ivl_target_recoverable),
      .ivl_target_tag(ivl_target_tag),
      .ivl_target_id(ivl_target_id),
      .ivl_head_valid(ivl_head_valid),
      .ivl_head_tag(ivl_head_tag),
      .ivl_head_recoverable(ivl_head_recoverable),
      .ivl_head_id(ivl_head_id),
      .ivl_head_advance(ivl_head_advance),
      .ivl_discarded(ivl_discarded),
      .ivl_resync_rollback(ivl_resync_rollback),
      .ivl_victim_evt(ivl_victim_evt),
      .ivl_close_evt(ivl_close_evt),
      .rbk_discard(rbk_discard),
      .rbk_busy(rbk_busy),
      .rbk_window(rbk_window),
      .rbk_halted(rbk_halted),
      .rbk_halt_timeout(rbk_halt_timeout),
      .rbk_restore_timeout(rbk_restore_timeout),
      .rbk_done(rbk_done),
      .rbk_resume(rbk_resume),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_sbe(cps_rd_sbe),
      .cps_rd_dbe(cps_rd_dbe),
      .rpl_mismatch(rpl_mismatch),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr),
      .vsb_wr_err_core(vsb_wr_err_core),
      .stc_st_active(stc_st_active),
      .stc_st_halt(stc_st_halt),
      .stc_st_busy(stc_st_busy),
      .stc_switch_irq(stc_switch_irq),
      .stc_st_miss(stc_st_miss),
      .stc_st_rollback(stc_st_rollback),
      .stc_fault_clear(stc_fault_clear),
      .stc_mode_req(stc_mode_req),
      .cfg_split_en(cfg_split_en),
      .cfg_esc_count(cfg_esc_count),
      .cfg_esc_window(cfg_esc_window),
      .cfg_irq_en(cfg_irq_en),
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .err_freeze(err_freeze),
      .err_resync_start(err_resync_start),
      .err_resync_core(err_resync_core),
      .err_mask_valid(err_mask_valid),
      .err_vote_mask_valid(err_vote_mask_valid),
      .err_mask_core(err_mask_core),
      .err_switch_start(err_switch_start),
      .err_switch_split(err_switch_split),
      .err_fault_status(err_fault_status),
      .err_first_info(err_first_info),
      .err_first_addr(err_first_addr),
      .err_last_info(err_last_info),
      .err_last_addr(err_last_addr),
      .err_cnt_rollback(err_cnt_rollback),
      .err_cnt_mismatch(err_cnt_mismatch),
      .err_cnt_after(err_cnt_after),
      .err_cnt_latent(err_cnt_latent),
      .err_cnt_wrerr(err_cnt_wrerr),
      .err_cnt_victim(err_cnt_victim),
      .err_cnt_close(err_cnt_close),
      .err_cnt_resync(err_cnt_resync),
      .fault_recovered(fault_recovered),
      .fault_uncorr(fault_uncorr),
      .fault_latent(fault_latent),
      .fault_irq(fault_irq)
  );

  rdd_stc u_stc (
      .clk(clk),
      .rst_n(rst_sync_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_main_out_q(cmp_main_out_q),
      .cmp_vote_q(cmp_vote_q),
      .cmp_vote_core_q(cmp_vote_core_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_vote(sig_cmp_vote),
      .sig_cmp_vote_core(sig_cmp_vote_core),
      .ivl_target_recoverable(ivl_target_recoverable),
      .ivl_pending_cnt(ivl_pending_cnt),
      .rbk_busy(rbk_busy),
      .rbk_halted(rbk_halted),
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .rbk_switch_done(rbk_switch_done),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .err_switch_start(err_switch_start),
      .stg_fabric_idle(stg_fabric_idle),
      .err_fault_status(err_fault_status),
      .err_first_info(err_first_info),
      .err_first_addr(err_first_addr),
      .err_last_info(err_last_info),
      .err_last_addr(err_last_addr),
      .err_cnt_rollback(err_cnt_rollback),
      .err_cnt_mismatch(err_cnt_mismatch),
      .err_cnt_after(err_cnt_after),
      .err_cnt_latent(err_cnt_latent),
      .err_cnt_wrerr(err_cnt_wrerr),
      .err_cnt_victim(err_cnt_victim),
      .err_cnt_close(err_cnt_close),
      .err_cnt_resync(err_cnt_resync),
      .err_mask_valid(err_mask_valid),
      .err_mask_core(err_mask_core),
      .stg_main_valid_r1(stg_main_valid_r1),
      .stg_main_cont_r1(stg_main_cont_r1),
      .ivl_mid_instr(ivl_mid_instr),
      .cfg_ivl_len(cfg_ivl_len),
      .cfg_reserve(cfg_reserve),
      .cfg_idle_close(cfg_idle_close),
      .cfg_esc_count(cfg_esc_count),
      .cfg_esc_window(cfg_esc_window),
      .cfg_irq_en(cfg_irq_en),
      .cfg_split_en(cfg_split_en),
      .cfg_split_pc(cfg_split_pc),
      .stc_mode_req(stc_mode_req),
      .stc_cmp_inject(stc_cmp_inject),
      .stc_cmp_inject_core(stc_cmp_inject_core),
      .stc_sig_test(stc_sig_test),
      .stc_sig_test_core(stc_sig_test_core),
      .stc_st_active(stc_st_active),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .stc_st_miss(stc_st_miss),
      .stc_st_end(stc_st_end),
      .stc_st_busy(stc_st_busy),
      .stc_ret_hold(stc_ret_hold),
      .stc_st_rollback(stc_st_rollback),
      .stc_fault_clear(stc_fault_clear),
      .stc_switch_irq(stc_switch_irq)
  );

  assign fabric_idle = stg_fabric_idle;

endmodule
