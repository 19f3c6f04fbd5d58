`timescale 1ns / 1ps
// Top-level testbench of the block with two trace-replay cores
module tb_top;
  import rdd_tb_pkg::*;

  logic clk = 0;
  logic rst_n = 1;
  logic fab_rst_n = 1;
  longint unsigned cycle = 0;

  // An edge on the reset at time zero, so the asynchronous resets take effect before any clock
  initial begin
    #0.1;
    rst_n = 0;
    fab_rst_n = 0;
  end

  always #1.11 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Block ports
  logic [1:0] main_ret_valid;
  logic [2*RDD_XLEN-1:0] main_ret_pc;
  logic [3:0] main_ret_dst_class;
  logic [9:0] main_ret_dst_index;
  logic [2*RDD_XLEN-1:0] main_ret_value;
  logic [1:0] main_ret_store;
  logic [2*RDD_PADDR_W-1:0] main_ret_st_addr;
  logic [2*RDD_XLEN-1:0] main_ret_st_data;
  logic [15:0] main_ret_st_mask;
  logic [2*RDD_FLAGS_W-1:0] main_ret_flags;
  logic main_ret_ready;
  logic main_awvalid;
  logic main_awready;
  logic [RDD_CORE_ID_W-1:0] main_awid;
  logic [RDD_PADDR_W-1:0] main_awaddr;
  logic [RDD_AXI_LEN_W-1:0] main_awlen;
  logic [2:0] main_awsize;
  logic [1:0] main_awburst;
  logic main_awlock;
  logic [3:0] main_awcache;
  logic [2:0] main_awprot;
  logic [RDD_AXI_USER_W-1:0] main_awuser;
  logic main_wvalid;
  logic main_wready;
  logic [RDD_AXI_DATA_W-1:0] main_wdata;
  logic [RDD_AXI_STRB_W-1:0] main_wstrb;
  logic main_wlast;
  logic main_bvalid;
  logic main_bready;
  logic [RDD_CORE_ID_W-1:0] main_bid;
  logic [1:0] main_bresp;
  logic main_arvalid;
  logic main_arready;
  logic [RDD_CORE_ID_W-1:0] main_arid;
  logic [RDD_PADDR_W-1:0] main_araddr;
  logic [RDD_AXI_LEN_W-1:0] main_arlen;
  logic [2:0] main_arsize;
  logic [1:0] main_arburst;
  logic main_arlock;
  logic [3:0] main_arcache;
  logic [2:0] main_arprot;
  logic main_rvalid;
  logic main_rready;
  logic [RDD_CORE_ID_W-1:0] main_rid;
  logic [RDD_AXI_DATA_W-1:0] main_rdata;
  logic [1:0] main_rresp;
  logic main_rlast;
  logic main_inv_valid;
  logic [RDD_LINE_W-1:0] main_inv_addr;
  logic main_inv_ready;
  logic [RDD_IRQ_W-1:0] main_irq;
  logic main_st_drained;
  logic main_halt;
  logic main_halt_ack;
  logic main_dc_inv;
  logic [1:0] main_rst_we;
  logic [3:0] main_rst_class;
  logic [9:0] main_rst_index;
  logic [2*RDD_XLEN-1:0] main_rst_value;
  logic main_resume;
  logic [RDD_XLEN-1:0] main_resume_pc;
  logic main_resume_excl;
  logic main_restore_ack;
  logic [1:0] chk_ret_valid;
  logic [2*RDD_XLEN-1:0] chk_ret_pc;
  logic [3:0] chk_ret_dst_class;
  logic [9:0] chk_ret_dst_index;
  logic [2*RDD_XLEN-1:0] chk_ret_value;
  logic [1:0] chk_ret_store;
  logic [2*RDD_PADDR_W-1:0] chk_ret_st_addr;
  logic [2*RDD_XLEN-1:0] chk_ret_st_data;
  logic [15:0] chk_ret_st_mask;
  logic [2*RDD_FLAGS_W-1:0] chk_ret_flags;
  logic chk_ret_ready;
  logic chk_awvalid;
  logic chk_awready;
  logic [RDD_CORE_ID_W-1:0] chk_awid;
  logic [RDD_PADDR_W-1:0] chk_awaddr;
  logic [RDD_AXI_LEN_W-1:0] chk_awlen;
  logic [2:0] chk_awsize;
  logic [1:0] chk_awburst;
  logic chk_awlock;
  logic [3:0] chk_awcache;
  logic [2:0] chk_awprot;
  logic [RDD_AXI_USER_W-1:0] chk_awuser;
  logic chk_wvalid;
  logic chk_wready;
  logic [RDD_AXI_DATA_W-1:0] chk_wdata;
  logic [RDD_AXI_STRB_W-1:0] chk_wstrb;
  logic chk_wlast;
  logic chk_bvalid;
  logic chk_bready;
  logic [RDD_CORE_ID_W-1:0] chk_bid;
  logic [1:0] chk_bresp;
  logic chk_arvalid;
  logic chk_arready;
  logic [RDD_CORE_ID_W-1:0] chk_arid;
  logic [RDD_PADDR_W-1:0] chk_araddr;
  logic [RDD_AXI_LEN_W-1:0] chk_arlen;
  logic [2:0] chk_arsize;
  logic [1:0] chk_arburst;
  logic chk_arlock;
  logic [3:0] chk_arcache;
  logic [2:0] chk_arprot;
  logic chk_rvalid;
  logic chk_rready;
  logic [RDD_CORE_ID_W-1:0] chk_rid;
  logic [RDD_AXI_DATA_W-1:0] chk_rdata;
  logic [1:0] chk_rresp;
  logic chk_rlast;
  logic chk_inv_valid;
  logic [RDD_LINE_W-1:0] chk_inv_addr;
  logic chk_inv_ready;
  logic [RDD_IRQ_W-1:0] chk_irq;
  logic chk_st_drained;
  logic chk_halt;
  logic chk_halt_ack;
  logic chk_dc_inv;
  logic [1:0] chk_rst_we;
  logic [3:0] chk_rst_class;
  logic [9:0] chk_rst_index;
  logic [2*RDD_XLEN-1:0] chk_rst_value;
  logic chk_resume;
  logic [RDD_XLEN-1:0] chk_resume_pc;
  logic chk_resume_excl;
  logic chk_restore_ack;
  logic fab_awvalid;
  logic fab_awready;
  logic [RDD_FAB_ID_W-1:0] fab_awid;
  logic [RDD_PADDR_W-1:0] fab_awaddr;
  logic [RDD_AXI_LEN_W-1:0] fab_awlen;
  logic [2:0] fab_awsize;
  logic [1:0] fab_awburst;
  logic fab_awlock;
  logic [3:0] fab_awcache;
  logic [2:0] fab_awprot;
  logic [RDD_AXI_USER_W-1:0] fab_awuser;
  logic fab_wvalid;
  logic fab_wready;
  logic [RDD_AXI_DATA_W-1:0] fab_wdata;
  logic [RDD_AXI_STRB_W-1:0] fab_wstrb;
  logic fab_wlast;
  logic fab_bvalid;
  logic fab_bready;
  logic [RDD_FAB_ID_W-1:0] fab_bid;
  logic [1:0] fab_bresp;
  logic fab_arvalid;
  logic fab_arready;
  logic [RDD_FAB_ID_W-1:0] fab_arid;
  logic [RDD_PADDR_W-1:0] fab_araddr;
  logic [RDD_AXI_LEN_W-1:0] fab_arlen;
  logic [2:0] fab_arsize;
  logic [1:0] fab_arburst;
  logic fab_arlock;
  logic [3:0] fab_arcache;
  logic [2:0] fab_arprot;
  logic fab_rvalid;
  logic fab_rready;
  logic [RDD_FAB_ID_W-1:0] fab_rid;
  logic [RDD_AXI_DATA_W-1:0] fab_rdata;
  logic [1:0] fab_rresp;
  logic fab_rlast;
  logic fab_inv_valid;
  logic fab_inv_ready;
  logic [RDD_LINE_W-1:0] fab_inv_addr;
  logic [RDD_IRQ_W-1:0] irq_lines;
  logic psel;
  logic penable;
  logic pwrite;
  logic [RDD_APB_ADDR_W-1:0] paddr;
  logic [RDD_APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [RDD_APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic [1:0] fault_recovered;
  logic [1:0] fault_uncorr;
  logic [1:0] fault_latent;
  logic fault_irq;
  logic fabric_idle;

  // Core model outputs ahead of fault injection
  logic [1:0] main_core_ret_valid;
  logic [1:0] main_flip_ret_valid;
  logic [2*RDD_XLEN-1:0] main_core_ret_pc;
  logic [2*RDD_XLEN-1:0] main_flip_ret_pc;
  logic [3:0] main_core_ret_dst_class;
  logic [3:0] main_flip_ret_dst_class;
  logic [9:0] main_core_ret_dst_index;
  logic [9:0] main_flip_ret_dst_index;
  logic [2*RDD_XLEN-1:0] main_core_ret_value;
  logic [2*RDD_XLEN-1:0] main_flip_ret_value;
  logic [1:0] main_core_ret_store;
  logic [1:0] main_flip_ret_store;
  logic [2*RDD_PADDR_W-1:0] main_core_ret_st_addr;
  logic [2*RDD_PADDR_W-1:0] main_flip_ret_st_addr;
  logic [2*RDD_XLEN-1:0] main_core_ret_st_data;
  logic [2*RDD_XLEN-1:0] main_flip_ret_st_data;
  logic [15:0] main_core_ret_st_mask;
  logic [15:0] main_flip_ret_st_mask;
  logic [2*RDD_FLAGS_W-1:0] main_core_ret_flags;
  logic [2*RDD_FLAGS_W-1:0] main_flip_ret_flags;
  logic main_core_awvalid;
  logic main_flip_awvalid;
  logic [RDD_CORE_ID_W-1:0] main_core_awid;
  logic [RDD_CORE_ID_W-1:0] main_flip_awid;
  logic [RDD_PADDR_W-1:0] main_core_awaddr;
  logic [RDD_PADDR_W-1:0] main_flip_awaddr;
  logic [RDD_AXI_LEN_W-1:0] main_core_awlen;
  logic [RDD_AXI_LEN_W-1:0] main_flip_awlen;
  logic [2:0] main_core_awsize;
  logic [2:0] main_flip_awsize;
  logic [1:0] main_core_awburst;
  logic [1:0] main_flip_awburst;
  logic main_core_awlock;
  logic main_flip_awlock;
  logic [3:0] main_core_awcache;
  logic [3:0] main_flip_awcache;
  logic [2:0] main_core_awprot;
  logic [2:0] main_flip_awprot;
  logic [RDD_AXI_USER_W-1:0] main_core_awuser;
  logic [RDD_AXI_USER_W-1:0] main_flip_awuser;
  logic main_core_wvalid;
  logic main_flip_wvalid;
  logic [RDD_AXI_DATA_W-1:0] main_core_wdata;
  logic [RDD_AXI_DATA_W-1:0] main_flip_wdata;
  logic [RDD_AXI_STRB_W-1:0] main_core_wstrb;
  logic [RDD_AXI_STRB_W-1:0] main_flip_wstrb;
  logic main_core_wlast;
  logic main_flip_wlast;
  logic main_core_bready;
  logic main_flip_bready;
  logic main_core_arvalid;
  logic main_flip_arvalid;
  logic [RDD_CORE_ID_W-1:0] main_core_arid;
  logic [RDD_CORE_ID_W-1:0] main_flip_arid;
  logic [RDD_PADDR_W-1:0] main_core_araddr;
  logic [RDD_PADDR_W-1:0] main_flip_araddr;
  logic [RDD_AXI_LEN_W-1:0] main_core_arlen;
  logic [RDD_AXI_LEN_W-1:0] main_flip_arlen;
  logic [2:0] main_core_arsize;
  logic [2:0] main_flip_arsize;
  logic [1:0] main_core_arburst;
  logic [1:0] main_flip_arburst;
  logic main_core_arlock;
  logic main_flip_arlock;
  logic [3:0] main_core_arcache;
  logic [3:0] main_flip_arcache;
  logic [2:0] main_core_arprot;
  logic [2:0] main_flip_arprot;
  logic main_core_rready;
  logic main_flip_rready;
  logic main_core_inv_ready;
  logic main_flip_inv_ready;
  logic main_core_halt_ack;
  logic main_flip_halt_ack;
  logic main_core_restore_ack;
  logic main_flip_restore_ack;
  logic [1:0] chk_core_ret_valid;
  logic [1:0] chk_flip_ret_valid;
  logic [2*RDD_XLEN-1:0] chk_core_ret_pc;
  logic [2*RDD_XLEN-1:0] chk_flip_ret_pc;
  logic [3:0] chk_core_ret_dst_class;
  logic [3:0] chk_flip_ret_dst_class;
  logic [9:0] chk_core_ret_dst_index;
  logic [9:0] chk_flip_ret_dst_index;
  logic [2*RDD_XLEN-1:0] chk_core_ret_value;
  logic [2*RDD_XLEN-1:0] chk_flip_ret_value;
  logic [1:0] chk_core_ret_store;
  logic [1:0] chk_flip_ret_store;
  logic [2*RDD_PADDR_W-1:0] chk_core_ret_st_addr;
  logic [2*RDD_PADDR_W-1:0] chk_flip_ret_st_addr;
  logic [2*RDD_XLEN-1:0] chk_core_ret_st_data;
  logic [2*RDD_XLEN-1:0] chk_flip_ret_st_data;
  logic [15:0] chk_core_ret_st_mask;
  logic [15:0] chk_flip_ret_st_mask;
  logic [2*RDD_FLAGS_W-1:0] chk_core_ret_flags;
  logic [2*RDD_FLAGS_W-1:0] chk_flip_ret_flags;
  logic chk_core_awvalid;
  logic chk_flip_awvalid;
  logic [RDD_CORE_ID_W-1:0] chk_core_awid;
  logic [RDD_CORE_ID_W-1:0] chk_flip_awid;
  logic [RDD_PADDR_W-1:0] chk_core_awaddr;
  logic [RDD_PADDR_W-1:0] chk_flip_awaddr;
  logic [RDD_AXI_LEN_W-1:0] chk_core_awlen;
  logic [RDD_AXI_LEN_W-1:0] chk_flip_awlen;
  logic [2:0] chk_core_awsize;
  logic [2:0] chk_flip_awsize;
  logic [1:0] chk_core_awburst;
  logic [1:0] chk_flip_awburst;
  logic chk_core_awlock;
  logic chk_flip_awlock;
  logic [3:0] chk_core_awcache;
  logic [3:0] chk_flip_awcache;
  logic [2:0] chk_core_awprot;
  logic [2:0] chk_flip_awprot;
  logic [RDD_AXI_USER_W-1:0] chk_core_awuser;
  logic [RDD_AXI_USER_W-1:0] chk_flip_awuser;
  logic chk_core_wvalid;
  logic chk_flip_wvalid;
  logic [RDD_AXI_DATA_W-1:0] chk_core_wdata;
  logic [RDD_AXI_DATA_W-1:0] chk_flip_wdata;
  logic [RDD_AXI_STRB_W-1:0] chk_core_wstrb;
  logic [RDD_AXI_STRB_W-1:0] chk_flip_wstrb;
  logic chk_core_wlast;
  logic chk_flip_wlast;
  logic chk_core_bready;
  logic chk_flip_bready;
  logic chk_core_arvalid;
  logic chk_flip_arvalid;
  logic [RDD_CORE_ID_W-1:0] chk_core_arid;
  logic [RDD_CORE_ID_W-1:0] chk_flip_arid;
  logic [RDD_PADDR_W-1:0] chk_core_araddr;
  logic [RDD_PADDR_W-1:0] chk_flip_araddr;
  logic [RDD_AXI_LEN_W-1:0] chk_core_arlen;
  logic [RDD_AXI_LEN_W-1:0] chk_flip_arlen;
  logic [2:0] chk_core_arsize;
  logic [2:0] chk_flip_arsize;
  logic [1:0] chk_core_arburst;
  logic [1:0] chk_flip_arburst;
  logic chk_core_arlock;
  logic chk_flip_arlock;
  logic [3:0] chk_core_arcache;
  logic [3:0] chk_flip_arcache;
  logic [2:0] chk_core_arprot;
  logic [2:0] chk_flip_arprot;
  logic chk_core_rready;
  logic chk_flip_rready;
  logic chk_core_inv_ready;
  logic chk_flip_inv_ready;
  logic chk_core_halt_ack;
  logic chk_flip_halt_ack;
  logic chk_core_restore_ack;
  logic chk_flip_restore_ack;

  // Fault injection on the core outputs
  assign main_ret_valid = main_core_ret_valid ^ main_flip_ret_valid;
  assign main_ret_pc = main_core_ret_pc ^ main_flip_ret_pc;
  assign main_ret_dst_class = main_core_ret_dst_class ^ main_flip_ret_dst_class;
  assign main_ret_dst_index = main_core_ret_dst_index ^ main_flip_ret_dst_index;
  assign main_ret_value = main_core_ret_value ^ main_flip_ret_value;
  assign main_ret_store = main_core_ret_store ^ main_flip_ret_store;
  assign main_ret_st_addr = main_core_ret_st_addr ^ main_flip_ret_st_addr;
  assign main_ret_st_data = main_core_ret_st_data ^ main_flip_ret_st_data;
  assign main_ret_st_mask = main_core_ret_st_mask ^ main_flip_ret_st_mask;
  assign main_ret_flags = main_core_ret_flags ^ main_flip_ret_flags;
  assign main_awvalid = main_core_awvalid ^ main_flip_awvalid;
  assign main_awid = main_core_awid ^ main_flip_awid;
  assign main_awaddr = main_core_awaddr ^ main_flip_awaddr;
  assign main_awlen = main_core_awlen ^ main_flip_awlen;
  assign main_awsize = main_core_awsize ^ main_flip_awsize;
  assign main_awburst = main_core_awburst ^ main_flip_awburst;
  assign main_awlock = main_core_awlock ^ main_flip_awlock;
  assign main_awcache = main_core_awcache ^ main_flip_awcache;
  assign main_awprot = main_core_awprot ^ main_flip_awprot;
  assign main_awuser = main_core_awuser ^ main_flip_awuser;
  assign main_wvalid = main_core_wvalid ^ main_flip_wvalid;
  assign main_wdata = main_core_wdata ^ main_flip_wdata;
  assign main_wstrb = main_core_wstrb ^ main_flip_wstrb;
  assign main_wlast = main_core_wlast ^ main_flip_wlast;
  assign main_bready = main_core_bready ^ main_flip_bready;
  assign main_arvalid = main_core_arvalid ^ main_flip_arvalid;
  assign main_arid = main_core_arid ^ main_flip_arid;
  assign main_araddr = main_core_araddr ^ main_flip_araddr;
  assign main_arlen = main_core_arlen ^ main_flip_arlen;
  assign main_arsize = main_core_arsize ^ main_flip_arsize;
  assign main_arburst = main_core_arburst ^ main_flip_arburst;
  assign main_arlock = main_core_arlock ^ main_flip_arlock;
  assign main_arcache = main_core_arcache ^ main_flip_arcache;
  assign main_arprot = main_core_arprot ^ main_flip_arprot;
  assign main_rready = main_core_rready ^ main_flip_rready;
  assign main_inv_ready = main_core_inv_ready ^ main_flip_inv_ready;
  assign main_halt_ack = main_core_halt_ack ^ main_flip_halt_ack;
  assign main_restore_ack = main_core_restore_ack ^ main_flip_restore_ack;
  assign chk_ret_valid = chk_core_ret_valid ^ chk_flip_ret_valid;
  assign chk_ret_pc = chk_core_ret_pc ^ chk_flip_ret_pc;
  assign chk_ret_dst_class = chk_core_ret_dst_class ^ chk_flip_ret_dst_class;
  assign chk_ret_dst_index = chk_core_ret_dst_index ^ chk_flip_ret_dst_index;
  assign chk_ret_value = chk_core_ret_value ^ chk_flip_ret_value;
  assign chk_ret_store = chk_core_ret_store ^ chk_flip_ret_store;
  assign chk_ret_st_addr = chk_core_ret_st_addr ^ chk_flip_ret_st_addr;
  assign chk_ret_st_data = chk_core_ret_st_data ^ chk_flip_ret_st_data;
  assign chk_ret_st_mask = chk_core_ret_st_mask ^ chk_flip_ret_st_mask;
  assign chk_ret_flags = chk_core_ret_flags ^ chk_flip_ret_flags;
  assign chk_awvalid = chk_core_awvalid ^ chk_flip_awvalid;
  assign chk_awid = chk_core_awid ^ chk_flip_awid;
  assign chk_awaddr = chk_core_awaddr ^ chk_flip_awaddr;
  assign chk_awlen = chk_core_awlen ^ chk_flip_awlen;
  assign chk_awsize = chk_core_awsize ^ chk_flip_awsize;
  assign chk_awburst = chk_core_awburst ^ chk_flip_awburst;
  assign chk_awlock = chk_core_awlock ^ chk_flip_awlock;
  assign chk_awcache = chk_core_awcache ^ chk_flip_awcache;
  assign chk_awprot = chk_core_awprot ^ chk_flip_awprot;
  assign chk_awuser = chk_core_awuser ^ chk_flip_awuser;
  assign chk_wvalid = chk_core_wvalid ^ chk_flip_wvalid;
  assign chk_wdata = chk_core_wdata ^ chk_flip_wdata;
  assign chk_wstrb = chk_core_wstrb ^ chk_flip_wstrb;
  assign chk_wlast = chk_core_wlast ^ chk_flip_wlast;
  assign chk_bready = chk_core_bready ^ chk_flip_bready;
  assign chk_arvalid = chk_core_arvalid ^ chk_flip_arvalid;
  assign chk_arid = chk_core_arid ^ chk_flip_arid;
  assign chk_araddr = chk_core_araddr ^ chk_flip_araddr;
  assign chk_arlen = chk_core_arlen ^ chk_flip_arlen;
  assign chk_arsize = chk_core_arsize ^ chk_flip_arsize;
  assign chk_arburst = chk_core_arburst ^ chk_flip_arburst;
  assign chk_arlock = chk_core_arlock ^ chk_flip_arlock;
  assign chk_arcache = chk_core_arcache ^ chk_flip_arcache;
  assign chk_arprot = chk_core_arprot ^ chk_flip_arprot;
  assign chk_rready = chk_core_rready ^ chk_flip_rready;
  assign chk_inv_ready = chk_core_inv_ready ^ chk_flip_inv_ready;
  assign chk_halt_ack = chk_core_halt_ack ^ chk_flip_halt_ack;
  assign chk_restore_ack = chk_core_restore_ack ^ chk_flip_restore_ack;

  logic main_done;
  logic chk_done;
  logic [1:0] design_close;

  rdd_top u_dut (.*);

  rdd_tb_core #(
      .NAME("main")
  ) u_main (
      .clk(clk),
      .rst_n(rst_n),
      .ret_valid(main_core_ret_valid),
      .ret_pc(main_core_ret_pc),
      .ret_dst_class(main_core_ret_dst_class),
      .ret_dst_index(main_core_ret_dst_index),
      .ret_value(main_core_ret_value),
      .ret_store(main_core_ret_store),
      .ret_st_addr(main_core_ret_st_addr),
      .ret_st_data(main_core_ret_st_data),
      .ret_st_mask(main_core_ret_st_mask),
      .ret_flags(main_core_ret_flags),
      .ret_ready(main_ret_ready),
      .awvalid(main_core_awvalid),
      .awready(main_awready),
      .awid(main_core_awid),
      .awaddr(main_core_awaddr),
      .awlen(main_core_awlen),
      .awsize(main_core_awsize),
      .awburst(main_core_awburst),
      .awlock(main_core_awlock),
      .awcache(main_core_awcache),
      .awprot(main_core_awprot),
      .awuser(main_core_awuser),
      .wvalid(main_core_wvalid),
      .wready(main_wready),
      .wdata(main_core_wdata),
      .wstrb(main_core_wstrb),
      .wlast(main_core_wlast),
      .bvalid(main_bvalid),
      .bready(main_core_bready),
      .bid(main_bid),
      .bresp(main_bresp),
      .arvalid(main_core_arvalid),
      .arready(main_arready),
      .arid(main_core_arid),
      .araddr(main_core_araddr),
      .arlen(main_core_arlen),
      .arsize(main_core_arsize),
      .arburst(main_core_arburst),
      .arlock(main_core_arlock),
      .arcache(main_core_arcache),
      .arprot(main_core_arprot),
      .rvalid(main_rvalid),
      .rready(main_core_rready),
      .rid(main_rid),
      .rdata(main_rdata),
      .rresp(main_rresp),
      .rlast(main_rlast),
      .inv_valid(main_inv_valid),
      .inv_addr(main_inv_addr),
      .inv_ready(main_core_inv_ready),
      .irq(main_irq),
      .st_drained(main_st_drained),
      .halt(main_halt),
      .halt_ack(main_core_halt_ack),
      .dc_inv(main_dc_inv),
      .rst_we(main_rst_we),
      .rst_class(main_rst_class),
      .rst_index(main_rst_index),
      .rst_value(main_rst_value),
      .resume(main_resume),
      .resume_pc(main_resume_pc),
      .resume_excl(main_resume_excl),
      .restore_ack(main_core_restore_ack),
      .done(main_done)
  );

  rdd_tb_core #(
      .NAME("chk")
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .ret_valid(chk_core_ret_valid),
      .ret_pc(chk_core_ret_pc),
      .ret_dst_class(chk_core_ret_dst_class),
      .ret_dst_index(chk_core_ret_dst_index),
      .ret_value(chk_core_ret_value),
      .ret_store(chk_core_ret_store),
      .ret_st_addr(chk_core_ret_st_addr),
      .ret_st_data(chk_core_ret_st_data),
      .ret_st_mask(chk_core_ret_st_mask),
      .ret_flags(chk_core_ret_flags),
      .ret_ready(chk_ret_ready),
      .awvalid(chk_core_awvalid),
      .awready(chk_awready),
      .awid(chk_core_awid),
      .awaddr(chk_core_awaddr),
      .awlen(chk_core_awlen),
      .awsize(chk_core_awsize),
      .awburst(chk_core_awburst),
      .awlock(chk_core_awlock),
      .awcache(chk_core_awcache),
      .awprot(chk_core_awprot),
      .awuser(chk_core_awuser),
      .wvalid(chk_core_wvalid),
      .wready(chk_wready),
      .wdata(chk_core_wdata),
      .wstrb(chk_core_wstrb),
      .wlast(chk_core_wlast),
      .bvalid(chk_bvalid),
      .bready(chk_core_bready),
      .bid(chk_bid),
      .bresp(chk_bresp),
      .arvalid(chk_core_arvalid),
      .arready(chk_arready),
      .arid(chk_core_arid),
      .araddr(chk_core_araddr),
      .arlen(chk_core_arlen),
      .arsize(chk_core_arsize),
      .arburst(chk_core_arburst),
      .arlock(chk_core_arlock),
      .arcache(chk_core_arcache),
      .arprot(chk_core_arprot),
      .rvalid(chk_rvalid),
      .rready(chk_core_rready),
      .rid(chk_rid),
      .rdata(chk_rdata),
      .rresp(chk_rresp),
      .rlast(chk_rlast),
      .inv_valid(chk_inv_valid),
      .inv_addr(chk_inv_addr),
      .inv_ready(chk_core_inv_ready),
      .irq(chk_irq),
      .st_drained(chk_st_drained),
      .halt(chk_halt),
      .halt_ack(chk_core_halt_ack),
      .dc_inv(chk_dc_inv),
      .rst_we(chk_rst_we),
      .rst_class(chk_rst_class),
      .rst_index(chk_rst_index),
      .rst_value(chk_rst_value),
      .resume(chk_resume),
      .resume_pc(chk_resume_pc),
      .resume_excl(chk_resume_excl),
      .restore_ack(chk_core_restore_ack),
      .done(chk_done)
  );

  rdd_tb_fabric u_fabric (
      .clk(clk),
      .rst_n(fab_rst_n),
      .cycle(cycle),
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
      .fab_inv_addr(fab_inv_addr)
  );

  rdd_tb_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  rdd_tb_fcu u_fcu (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .fault_recovered(fault_recovered),
      .fault_uncorr(fault_uncorr),
      .fault_latent(fault_latent),
      .fault_irq(fault_irq)
  );

  // The model takes the time of unmarked closes from the interval controller
  assign design_close = u_dut.ivl_close_r2;

  rdd_tb_refmodel u_model (.*);

  // Stagger: every checker-side output equals the main one of two cycles earlier
  localparam int BUNDLE_W = 1 + 1 + 1 + 1 + RDD_CORE_ID_W + 2 + 1 + 1 + RDD_CORE_ID_W +
      RDD_AXI_DATA_W + 2 + 1 + 1 + RDD_LINE_W + RDD_IRQ_W + 1 + 1 + 1 + 2 + 4 + 10 +
      2 * RDD_XLEN + 1 + RDD_XLEN + 1;

  wire [BUNDLE_W-1:0] main_bundle = {
    main_ret_ready,
    main_awready,
    main_wready,
    main_bvalid,
    main_bid,
    main_bresp,
    main_arready,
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
    chk_bvalid,
    chk_bid,
    chk_bresp,
    chk_arready,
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

  logic [BUNDLE_W-1:0] main_bundle_d1;
  logic [BUNDLE_W-1:0] main_bundle_d2;
  int unsigned stagger_slip = 0;
  int unsigned active_cycles = 0;

  always @(posedge clk) begin
    main_bundle_d1 <= main_bundle;
    main_bundle_d2 <= main_bundle_d1;
    if (!rst_n) active_cycles <= 0;
    else active_cycles <= active_cycles + 1;
    if (rst_n && active_cycles >= 2 && chk_bundle !== main_bundle_d2) begin
      stagger_slip <= stagger_slip + 1;
      if (stagger_slip < 5) $display("ERROR stagger slip in cycle %0d", cycle);
    end
  end

  // Value corruption by architectural instruction number
  longint unsigned corrupt_at[2][$];
  longint unsigned retired_count[2];
  longint unsigned resume_insns;
  bit resume_seen[2];
  int unsigned corruptions_done[2];
  logic [1:0] flip_lanes[2];

  function automatic bit corrupt_wanted(int core, longint unsigned index);
    foreach (corrupt_at[core][i]) if (corrupt_at[core][i] == index) return 1;
    return 0;
  endfunction

  function automatic void corrupt_done(int core, longint unsigned index);
    foreach (corrupt_at[core][i]) begin
      if (corrupt_at[core][i] == index) begin
        corrupt_at[core].delete(i);
        corruptions_done[core]++;
        return;
      end
    end
  endfunction

  // Pick the lanes to flip for the current cycle once the core outputs have settled
  always @(negedge clk) begin
    for (int core = 0; core < 2; core++) begin
      logic [1:0] valid;
      logic [2*RDD_FLAGS_W-1:0] flags;
      longint unsigned count;
      logic [1:0] lanes;
      valid = (core == 0) ? main_core_ret_valid : chk_core_ret_valid;
      flags = (core == 0) ? main_core_ret_flags : chk_core_ret_flags;
      lanes = 2'b00;
      count = retired_count[core];
      for (int lane = 0; lane < 2; lane++) begin
        if (valid[lane] && !flags[lane*RDD_FLAGS_W+RDD_FLAG_CONT] &&
            !flags[lane*RDD_FLAGS_W+RDD_FLAG_BOUNDARY]) begin
          count++;
          if (corrupt_wanted(core, count)) lanes[lane] = 1;
        end
      end
      flip_lanes[core] = lanes;
      if (core == 0)
        main_flip_ret_value = {{RDD_XLEN{lanes[1]}} & 64'h1, {RDD_XLEN{lanes[0]}} & 64'h1};
      else chk_flip_ret_value = {{RDD_XLEN{lanes[1]}} & 64'h1, {RDD_XLEN{lanes[0]}} & 64'h1};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_count[0] <= 0;
      retired_count[1] <= 0;
      resume_seen[0]   <= 0;
      resume_seen[1]   <= 0;
    end else begin
      for (int core = 0; core < 2; core++) begin
        logic [1:0] valid;
        logic [2*RDD_FLAGS_W-1:0] flags;
        longint unsigned count;
        valid = (core == 0) ? (main_ret_valid & {2{main_ret_ready}}) :
            (chk_ret_valid & {2{chk_ret_ready}});
        flags = (core == 0) ? main_ret_flags : chk_ret_flags;
        count = retired_count[core];
        if (core == 0 && resume_seen[0]) begin
          resume_insns = u_model.total_insns;
          count = resume_insns;
        end
        if (core == 1 && resume_seen[1]) count = resume_insns;
        for (int lane = 0; lane < 2; lane++) begin
          if (valid[lane] && !flags[lane*RDD_FLAGS_W+RDD_FLAG_CONT] &&
              !flags[lane*RDD_FLAGS_W+RDD_FLAG_BOUNDARY]) begin
            count++;
            if (flip_lanes[core][lane]) corrupt_done(core, count);
          end
        end
        retired_count[core] <= count;
      end
      resume_seen[0] <= main_resume;
      resume_seen[1] <= chk_resume;
    end
  end

  // Commit log of the program, for the state at a target
  logic [RDD_XLEN-1:0] log_pc[$];
  logic [1:0] log_class[$];
  logic [4:0] log_index[$];
  logic [RDD_XLEN-1:0] log_value[$];
  logic [RDD_FLAGS_W-1:0] log_flags[$];
  logic log_store[$];

  function automatic int load_trace(string file);
    int fd;
    string line;
    logic [63:0] pc, cls, index, value, store, st_addr, st_data, st_mask, flags;
    fd = $fopen(file, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(
              line,
              "%h %h %h %h %h %h %h %h %h",
              pc,
              cls,
              index,
              value,
              store,
              st_addr,
              st_data,
              st_mask,
              flags
          ) != 9)
        continue;
      log_pc.push_back(pc);
      log_class.push_back(cls[1:0]);
      log_index.push_back(index[4:0]);
      log_value.push_back(value);
      log_flags.push_back(flags[RDD_FLAGS_W-1:0]);
      log_store.push_back(store[0]);
    end
    $fclose(fd);
    return log_pc.size();
  endfunction

  // Entries after a number of instructions, with the boundary records that follow if asked
  function automatic void log_state(longint unsigned insns, bit with_boundary, output state_t state,
                                    output bit [RDD_ENTRIES-1:0] known);
    longint unsigned count;
    int unsigned entry;
    count = 0;
    known = '0;
    foreach (state[e]) state[e] = '0;
    foreach (log_pc[i]) begin
      if (count == insns) begin
        if (!(with_boundary && log_flags[i][RDD_FLAG_BOUNDARY])) break;
      end
      entry = entry_of(log_class[i], log_index[i]);
      if (entry != ENTRY_NONE) begin
        state[entry] = log_value[i];
        known[entry] = 1;
      end
      state[RDD_PC_ENTRY] = log_pc[i];
      known[RDD_PC_ENTRY] = 1;
      if (!log_flags[i][RDD_FLAG_CONT] && !log_flags[i][RDD_FLAG_BOUNDARY]) count++;
    end
  endfunction

  // Instruction number of the first record that satisfies a condition
  function automatic longint first_instruction(int kind, longint unsigned after);
    longint unsigned count;
    count = 0;
    foreach (log_pc[i]) begin
      if (!log_flags[i][RDD_FLAG_CONT] && !log_flags[i][RDD_FLAG_BOUNDARY]) begin
        count++;
        if (count > after) begin
          case (kind)
            RDD_FLAG_DEVICE: if (log_flags[i][kind] && !log_store[i]) return count;
            RDD_FLAG_EXCL: if (log_flags[i][kind] && log_store[i]) return count;
            RDD_FLAG_ATOMIC, RDD_FLAG_FENCE: if (log_flags[i][kind]) return count;
            default: ;
          endcase
        end
      end
    end
    return -1;
  endfunction

  function automatic longint unsigned log_instructions();
    longint unsigned count = 0;
    foreach (log_flags[i])
    if (!log_flags[i][RDD_FLAG_CONT] && !log_flags[i][RDD_FLAG_BOUNDARY]) count++;
    return count;
  endfunction

  // Test bookkeeping
  string test_name;
  string prog;
  string case_dir = "dv/tests/cases";
  int unsigned seed = 1;
  longint unsigned timeout_cycles = 2_000_000;
  int unsigned failures = 0;
  bit expect_drain = 1;
  bit check_final_state = 1;

  function automatic void fail(string why);
    failures++;
    $display("ERROR %s, cycle %0d: %s", test_name, cycle, why);
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apb_write(logic [RDD_APB_ADDR_W-1:0] addr, logic [31:0] data,
                           bit expect_error = 0);
    bit error;
    u_apb.write(addr, data, error);
    if (error != expect_error)
      fail(
          $sformatf(
          "APB write of 0x%0h to 0x%03h: PSLVERR %0b, expected %0b", data, addr, error, expect_error
          ));
  endtask

  task automatic apb_read(logic [RDD_APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit error;
    u_apb.read(addr, data, error);
    if (error) fail($sformatf("APB read of 0x%03h returned PSLVERR", addr));
  endtask

  task automatic apb_expect(logic [RDD_APB_ADDR_W-1:0] addr, logic [31:0] mask,
                            logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
           what,
           addr,
           data,
           expected,
           mask
           ));
  endtask

  task automatic reset_block(int unsigned length = 5);
    @(negedge clk);
    rst_n = 0;
    repeat (length) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic wait_boot();
    longint unsigned start;
    start = cycle;
    while (main_halt !== 1'b0) begin
      @(negedge clk);
      if (cycle - start > 20000) begin
        fail("boot self-test never released halt");
        return;
      end
    end
  endtask

  task automatic wait_until_recoverable(longint unsigned limit = 400000);
    longint unsigned start;
    start = cycle;
    while (!(u_model.target_valid && u_model.target_recoverable())) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail("no recoverable target appeared");
        return;
      end
    end
  endtask

  // Program runs until both cores are done and every store has drained
  task automatic wait_program_end();
    longint unsigned start;
    int unsigned quiet;
    start = cycle;
    while (!(main_done && chk_done) && !u_model.uncorr_state) begin
      @(negedge clk);
      if (cycle - start > timeout_cycles) begin
        fail($sformatf("program did not finish, %0d instructions retired", retired_count[0]));
        return;
      end
    end
    quiet = 0;
    while (quiet < 200) begin
      @(negedge clk);
      if (u_model.unacked_stores() == 0 && u_fabric.idle() && fabric_idle) quiet++;
      else quiet = 0;
      if (cycle - start > timeout_cycles + 20000) begin
        fail($sformatf("stores never drained, %0d left", u_model.unacked_stores()));
        return;
      end
    end
  endtask

  task automatic configure();
    int unsigned value;
    if ($value$plusargs("ivl_len=%d", value)) apb_write(RDD_REG_IVL_LEN, value);
    if ($value$plusargs("reserve=%d", value)) apb_write(RDD_REG_RESERVE, value);
    if ($value$plusargs("idle_close=%d", value)) apb_write(RDD_REG_IDLE_CLOSE, value);
    if ($value$plusargs("esc_count=%d", value)) apb_write(RDD_REG_ESC_COUNT, value);
  endtask

  task automatic load_program();
    if (prog == "") return;
    if (u_fabric.load_image({case_dir, "/", prog, ".mem"}) <= 0)
      fail($sformatf("cannot read the memory image of %s", prog));
    if (u_fabric.load_device({case_dir, "/", prog, ".dev"}) < 0)
      fail($sformatf("cannot read the device script of %s", prog));
  endtask

  // Start of every test: reset with the fabric, boot self-test, configuration
  task automatic start();
    fab_rst_n = 0;
    reset_block();
    fab_rst_n = 1;
    load_program();
    configure();
    wait_boot();
  endtask

  // Final registers from the retirement stream and memory from the fabric
  task automatic check_final();
    int fd;
    string line;
    int unsigned entry;
    logic [63:0] value;
    int differences;
    if (prog == "" || !check_final_state) return;
    differences = u_fabric.compare_image({case_dir, "/", prog, ".final"});
    if (differences != 0) fail($sformatf("%0d doublewords of final memory differ", differences));
    fd = $fopen({case_dir, "/", prog, ".regs"}, "r");
    if (fd == 0) begin
      fail("cannot read the final registers");
      return;
    end
    differences = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %h", entry, value) != 2) continue;
      if (entry < RDD_ENTRIES && u_model.live_value(entry) !== value) begin
        if (differences < 8)
          $display(
              "entry %0d retired as %h, commit log ends with %h",
              entry,
              u_model.live_value(
                  entry
              ),
              value
          );
        differences++;
      end
    end
    $fclose(fd);
    if (differences != 0) fail($sformatf("%0d final registers differ", differences));
    if (u_fabric.device_reads_left() != 0)
      fail($sformatf(
           "%0d scripted device reads never reached the device", u_fabric.device_reads_left()));
    if (retired_count[0] != log_instructions())
      fail($sformatf(
           "%0d instructions retired, the commit log has %0d", retired_count[0], log_instructions()
           ));
  endtask

  // Restored entries against the commit log at the target's instruction count
  task automatic check_restore_against_log();
    state_t expected;
    bit [RDD_ENTRIES-1:0] known;
    int differences;
    if (log_pc.size() == 0) return;
    log_state(u_model.last_restore_insns, u_model.last_restore_boundary, expected, known);
    differences = 0;
    for (int e = 0; e < RDD_ENTRIES; e++) begin
      if (known[e] && u_model.restored[e] !== expected[e]) begin
        if (differences < 8)
          $display(
              "restored entry %0d is %h, commit log has %h after %0d instructions",
              e,
              u_model.restored[e],
              expected[e],
              u_model.last_restore_insns
          );
        differences++;
      end
    end
    if (differences != 0)
      fail($sformatf("%0d restored entries differ from the commit log", differences));
  endtask

  task automatic wait_rollback_done(int unsigned expected_rollbacks,
                                    longint unsigned limit = 20000);
    longint unsigned start;
    start = cycle;
    while (u_model.rollbacks < expected_rollbacks || u_model.roll_phase != 0) begin
      @(negedge clk);
      if (u_model.uncorr_state) return;
      if (cycle - start > limit) begin
        fail("rollback did not complete");
        return;
      end
    end
  endtask

  // Output corruption of one compare group of the checker, in the first cycle it can show
  task automatic corrupt_output(int group, output longint unsigned when);
    bit done;
    done = 0;
    while (!done) begin
      @(negedge clk);
      case (group)
        RDD_GRP_AR:
        if (chk_core_arvalid) begin
          chk_flip_araddr = 40'h40;
          done = 1;
        end
        RDD_GRP_AW:
        if (chk_core_awvalid) begin
          chk_flip_awaddr = 40'h8;
          done = 1;
        end
        RDD_GRP_W:
        if (chk_core_wvalid) begin
          chk_flip_wdata = 128'h1;
          done = 1;
        end
        RDD_GRP_RESP:
        if (chk_rvalid) begin
          chk_flip_rready = 1;
          done = 1;
        end
        RDD_GRP_RET:
        if (chk_core_ret_valid != 0 && chk_ret_ready) begin
          chk_flip_ret_valid = chk_core_ret_valid;
          done = 1;
        end
        RDD_GRP_ACK:
        if (!chk_halt) begin
          chk_flip_halt_ack = 1;
          done = 1;
        end
        default:
        if (chk_inv_valid) begin
          chk_flip_inv_ready = 1;
          done = 1;
        end
      endcase
      when = cycle;
    end
    @(negedge clk);
    chk_flip_araddr = '0;
    chk_flip_awaddr = '0;
    chk_flip_wdata = '0;
    chk_flip_rready = '0;
    chk_flip_ret_valid = '0;
    chk_flip_halt_ack = '0;
    chk_flip_inv_ready = '0;
  endtask

  // Tests
  task automatic test_program();
    start();
    wait_program_end();
    check_final();
    if (u_model.rollbacks != 0)
      fail($sformatf("%0d rollbacks in a run without faults", u_model.rollbacks));
    if (u_model.closes == 0) fail("no interval ever closed");
    if ($test$plusargs("idle_close=") && u_model.empty_closes == 0)
      fail("no unmarked close happened with a short idle count");
  endtask

  task automatic test_compare_group();
    int group;
    longint unsigned when;
    longint rise;
    if (!$value$plusargs("group=%d", group)) group = RDD_GRP_AR;
    if (group == RDD_GRP_INV) begin
      for (int line = 0; line < 64; line++)
      u_fabric.inv_lines.push_back(40'(64'h8000_0000 + 64 * line) >> RDD_LINE_LSB);
      u_fabric.inv_pct = 10;
    end
    start();
    wait_until_recoverable();
    apb_write(RDD_REG_FAULT, 32'hF);
    corrupt_output(group, when);
    wait_cycles(8);
    rise = u_fcu.last_rise(0);
    if (rise < 0) fail("recovered fault output never asserted");
    else begin
      $display("MEASURE mismatch_to_fault %0d", rise - longint'(when));
      if (rise - longint'(when) != 3)
        fail($sformatf(
             "fault output %0d cycles after the checker drove the difference", rise - longint'(when)
             ));
    end
    if (u_fcu.rise_count(1) != 0) fail("uncorrectable fault output asserted");
    wait_rollback_done(1);
    check_restore_against_log();
    wait_program_end();
    check_final();
    if (u_model.rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", u_model.rollbacks));
    apb_expect(RDD_REG_FIRST_INFO, 32'h1F0F, {19'd0, 5'(group), 4'd0, RDD_CLS_RECOVERED},
               "first error record");
  endtask

  task automatic test_signature();
    longint unsigned at;
    string which;
    int core;
    if (!$value$plusargs("corrupt=%s", which)) which = "chk";
    core = (which == "main") ? 0 : 1;
    if (!$value$plusargs("at=%d", at)) at = 700;
    start();
    corrupt_at[core].push_back(at);
    while (corruptions_done[core] == 0 && !(main_done && chk_done)) @(negedge clk);
    if (corruptions_done[core] == 0) begin
      fail($sformatf("instruction %0d never retired", at));
      return;
    end
    wait_rollback_done(1);
    if (u_model.uncorr_state) fail("signature mismatch was declared uncorrectable");
    $display("MEASURE retire_to_rollback %0d", u_model.last_retire_to_halt);
    if (u_model.last_retire_to_halt != 4)
      fail($sformatf(
           "halt rose %0d cycles after the checker's last retire", u_model.last_retire_to_halt));
    check_restore_against_log();
    wait_program_end();
    check_final();
    if (u_model.rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", u_model.rollbacks));
  endtask

  // Mismatch with no recoverable target, or a second rollback to one target
  task automatic test_uncorrectable(string kind);
    longint unsigned at;
    if (!$value$plusargs("at=%d", at)) at = (kind == "early") ? 20 : 700;
    start();
    check_final_state = 0;
    corrupt_at[1].push_back(at);
    if (kind == "repeat") corrupt_at[1].push_back(at);
    while (!u_model.uncorr_state && !(main_done && chk_done)) @(negedge clk);
    if (!u_model.uncorr_state) begin
      fail("the pair was never declared uncorrectable");
      return;
    end
    wait_cycles(200);
    if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted exactly once");
    if (!main_halt || !chk_halt) fail("cores not halted after an uncorrectable fault");
    if (!fabric_idle || !u_fabric.idle()) fail("fabric port not idle after an uncorrectable fault");
    apb_expect(RDD_REG_STATUS, 32'h8, 32'h8, "status after uncorrectable");
    apb_expect(RDD_REG_LAST_INFO, 32'h1F0F, {
               19'd0, (kind == "early") ? RDD_SRC_NO_TARGET : RDD_SRC_REPEAT, 4'd0, RDD_CLS_UNCORR},
               "last error record");
  endtask

  // A compare mismatch once both cores have acknowledged halt
  task automatic test_fault_during_rollback();
    longint unsigned at;
    if (!$value$plusargs("at=%d", at)) at = 700;
    start();
    check_final_state = 0;
    corrupt_at[1].push_back(at);
    while (u_model.roll_phase != 2) begin
      @(negedge clk);
      if (main_done && chk_done) begin
        fail("no rollback started");
        return;
      end
    end
    wait_cycles(4);
    @(negedge clk);
    chk_flip_halt_ack = 1;
    @(negedge clk);
    chk_flip_halt_ack = 0;
    wait_cycles(20);
    if (!u_model.uncorr_state) fail("mismatch during restore was not declared uncorrectable");
    wait_cycles(200);
    if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted");
    if (u_model.releases != u_fabric.store_count) fail("store count differs at the fabric");
  endtask

  // A checker that keeps diverging until halt reaches it
  task automatic test_after_effect();
    longint unsigned at;
    logic [31:0] count;
    if (!$value$plusargs("at=%d", at)) at = 700;
    start();
    corrupt_at[1].push_back(at);
    while (u_model.roll_phase != 1) begin
      @(negedge clk);
      if (main_done && chk_done) begin
        fail("no rollback started");
        return;
      end
    end
    // Keep the checker's retirement valids wrong until its halt acknowledge
    while (!chk_core_halt_ack) begin
      @(negedge clk);
      chk_flip_ret_valid = chk_core_ret_valid;
    end
    @(negedge clk);
    chk_flip_ret_valid = '0;
    wait_rollback_done(1);
    if (u_model.uncorr_state) fail("after-effects made the fault uncorrectable");
    check_restore_against_log();
    wait_program_end();
    check_final();
    apb_read(RDD_REG_CNT_AFTER, count);
    if (count == 0) fail("no after-effect mismatch was counted");
    if (u_model.after_events == 0) fail("the stimulus produced no after-effect mismatch");
  endtask

  // Mismatch in an interval that merged after its predecessor's checkpoint was dropped
  task automatic test_merged();
    logic [31:0] victims;
    longint unsigned at;
    if (!$value$plusargs("at=%d", at)) at = 1500;
    start();
    corrupt_at[1].push_back(at);
    wait_rollback_done(1, 400000);
    apb_read(RDD_REG_CNT_VICTIM, victims);
    if (victims == 0) fail("no checkpoint was dropped before the mismatch");
    check_restore_against_log();
    wait_program_end();
    check_final();
  endtask

  // Mismatch in the interval after a device read: the log answers, the device sees it once
  task automatic test_device_replay(bit twice);
    longint first;
    longint unsigned after;
    if (!$value$plusargs("after=%d", after)) after = 300;
    first = first_instruction(RDD_FLAG_DEVICE, after);
    if (first < 0) begin
      fail("the program has no device read after the chosen point");
      return;
    end
    start();
    if (twice) check_final_state = 0;
    corrupt_at[1].push_back(first + 1);
    if (twice) corrupt_at[1].push_back(first + 1);
    irq_lines = 16'h0001;

    // Interrupts stay low to both cores from the resume until the core has reissued the read
    begin
      longint unsigned start_cycle;
      start_cycle = cycle;
      while (!main_resume && !u_model.uncorr_state && cycle - start_cycle < 400000) @(negedge clk);
      if (!main_resume) fail("no rollback resumed");
      while (!(main_arvalid && main_arready && !main_arcache[1]) && !u_model.uncorr_state &&
             cycle - start_cycle < 400000) begin
        @(negedge clk);
        if (main_irq !== '0) begin
          fail("interrupt reached the main core before the logged read was reissued");
          break;
        end
      end
      while (u_model.replay_answers == 0 && !u_model.uncorr_state && cycle - start_cycle < 400000)
      @(negedge clk);
    end
    wait_rollback_done(1, 400000);
    irq_lines = '0;
    if (twice) begin
      wait_cycles(2000);
      if (!u_model.uncorr_state)
        fail("a repeated mismatch on the target before the device read was not uncorrectable");
      return;
    end
    if (u_model.replay_answers == 0)
      fail("the re-executed device read was not answered from the log");
    wait_program_end();
    check_final();
  endtask

  // Exclusive store logged, then a rollback to the boundary before it
  task automatic test_excl_replay();
    longint excl;
    longint unsigned after;
    if (!$value$plusargs("after=%d", after)) after = 200;
    excl = first_instruction(RDD_FLAG_EXCL, after);
    if (excl < 0) begin
      fail("the program has no exclusive store");
      return;
    end
    start();
    corrupt_at[1].push_back(excl + 1);
    wait_rollback_done(1, 400000);
    if (u_model.excl_resumes == 0) fail("no resume carried resume_excl");
    wait_program_end();
    check_final();
  endtask

  // Mismatches in intervals closed by a boundary record, each just before a fence, so the
  // next interval often closes in the cycle the mismatch is classified
  task automatic test_close_at_mismatch();
    longint fence;
    longint unsigned after;
    int unsigned count;
    if (!$value$plusargs("after=%d", after)) after = 300;
    if (!$value$plusargs("count=%d", count)) count = 10;
    start();
    for (int i = 0; i < count; i++) begin
      fence = first_instruction(RDD_FLAG_FENCE, after);
      if (fence < 0) break;
      corrupt_at[1].push_back(fence - 1);
      after = fence + 60;
    end
    if (corrupt_at[1].size() == 0) begin
      fail("the program has no fence");
      return;
    end
    wait_program_end();
    check_final();
    $display("MEASURE retire_to_rollback %0d", u_model.last_retire_to_halt);
    if (u_model.rollbacks == 0) fail("no rollback happened");
    if (u_model.close_coincidences == 0) fail("no close fell in the cycle of a signature mismatch");
  endtask

  // Write error response to one released store
  task automatic test_write_error();
    int unsigned index;
    logic [31:0] info, addr_lo;
    if (!$value$plusargs("store=%d", index)) index = 5;
    u_fabric.wrerr_store_index = index;
    start();
    apb_write(RDD_REG_FAULT, 32'hF);
    wait_program_end();
    check_final();
    if (!u_fabric.wrerr_given) begin
      fail("the program released too few stores for the error");
      return;
    end
    apb_expect(RDD_REG_FAULT, 32'hF, 32'h8, "fault status after a write error");
    apb_expect(RDD_REG_CNT_WRERR, 32'hFFFF_FFFF, 32'h1, "write error count");
    apb_read(RDD_REG_LAST_INFO, info);
    if (info[3:0] !== RDD_CLS_WRERR || info[12:8] !== RDD_SRC_WRERR)
      fail($sformatf("last record 0x%08h is not a write error", info));
    apb_read(RDD_REG_LAST_ADDR_LO, addr_lo);
    if (addr_lo !== u_fabric.wrerr_addr[31:0])
      fail($sformatf(
           "write error recorded at 0x%08h, the fabric refused 0x%08h",
           addr_lo,
           u_fabric.wrerr_addr[31:0]
           ));
    if (fault_irq !== 1'b1) fail("fault_irq low with the write error status set");
    if (u_fcu.rise_count(0) != 0 || u_fcu.rise_count(1) != 0)
      fail("a write error drove a fault pair");
    apb_write(RDD_REG_FAULT, 32'h8);
    wait_cycles(2);
    if (fault_irq !== 1'b0) fail("fault_irq stays high after clearing");
  endtask

  // Errors planted in every word of the pool after both halt acknowledges
  task automatic test_secded(int bits);
    longint unsigned at;
    logic [31:0] count;
    if (!$value$plusargs("at=%d", at)) at = 700;
    start();
    if (bits == 2) begin
      check_final_state = 0;
      u_model.expect_uncorrectable();
    end
    corrupt_at[1].push_back(at);
    while (u_model.roll_phase != 2) begin
      @(negedge clk);
      if (main_done && chk_done) begin
        fail("no rollback started");
        return;
      end
    end
    @(negedge clk);
    plant_pool_errors(bits);
    if (bits == 1) begin
      wait_rollback_done(1);
      check_restore_against_log();
      if (u_fcu.rise_count(2) != 1) fail("latent fault output not asserted");
      apb_read(RDD_REG_CNT_LATENT, count);
      if (count == 0) fail("no latent fault counted");
      wait_program_end();
      check_final();
    end else begin
      wait_cycles(300);
      if (!u_model.uncorr_state || u_fcu.rise_count(1) != 1)
        fail("double-bit pool error was not uncorrectable");
      apb_expect(RDD_REG_LAST_INFO, 32'h1F0F, {19'd0, RDD_SRC_SECDED_DB, 4'd0, RDD_CLS_UNCORR},
                 "last error record");
    end
  endtask

  task automatic test_registers();
    logic [31:0] data;
    start();
    apb_expect(RDD_REG_ID, 32'hFFFF_FFFF, RDD_ID_VALUE, "ID");
    apb_expect(RDD_REG_CTRL, 32'hFFFF_FFFF, 32'h0, "CTRL reset");
    apb_expect(RDD_REG_IVL_LEN, 32'hFFFF_FFFF, RDD_IVL_LEN_RESET, "IVL_LEN reset");
    apb_expect(RDD_REG_RESERVE, 32'hFFFF_FFFF, RDD_RESERVE_RESET, "RESERVE reset");
    apb_expect(RDD_REG_IDLE_CLOSE, 32'hFFFF_FFFF, RDD_IDLE_CLOSE_RESET, "IDLE_CLOSE reset");
    apb_expect(RDD_REG_ESC_COUNT, 32'hFFFF_FFFF, RDD_ESC_COUNT_RESET, "ESC_COUNT reset");
    apb_expect(RDD_REG_ESC_WINDOW, 32'hFFFF_FFFF, RDD_ESC_WINDOW_RESET, "ESC_WINDOW reset");
    apb_expect(RDD_REG_IRQ_EN, 32'hFFFF_FFFF, 32'hF, "IRQ_EN reset");
    apb_expect(RDD_REG_FAULT, 32'hFFFF_FFFF, 32'h0, "FAULT reset");
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "boot self-test result");
    apb_expect(RDD_REG_STATUS, 32'hE08, 32'h600, "STATUS after boot");
    begin
      logic [RDD_APB_ADDR_W-1:0] cleared[12];
      cleared = '{
          RDD_REG_FIRST_INFO,
          RDD_REG_FIRST_ADDR_LO,
          RDD_REG_FIRST_ADDR_HI,
          RDD_REG_LAST_INFO,
          RDD_REG_LAST_ADDR_LO,
          RDD_REG_LAST_ADDR_HI,
          RDD_REG_CNT_ROLLBACK,
          RDD_REG_CNT_MISMATCH,
          RDD_REG_CNT_AFTER,
          RDD_REG_CNT_LATENT,
          RDD_REG_CNT_WRERR,
          RDD_REG_CNT_VICTIM
      };
      foreach (cleared[i]) apb_expect(cleared[i], 32'hFFFF_FFFF, 32'h0, "record or counter");
    end

    // Read-only and undefined addresses
    apb_write(RDD_REG_ID, 32'h0, 1);
    apb_write(RDD_REG_STATUS, 32'h0, 1);
    apb_write(RDD_REG_ST_RESULT, 32'h0, 1);
    apb_write(RDD_REG_CNT_CLOSE, 32'h0, 1);
    apb_write(12'h02C, 32'h0, 1);
    apb_write(12'hFFC, 32'h0, 1);
    begin
      bit error;
      u_apb.read(12'h0FC, data, error);
      if (!error) fail("read of an undefined address gave no PSLVERR");
    end

    // Range checks keep the old value
    apb_write(RDD_REG_IVL_LEN, 31, 1);
    apb_write(RDD_REG_IVL_LEN, 1025, 1);
    apb_expect(RDD_REG_IVL_LEN, 32'hFFFF_FFFF, RDD_IVL_LEN_RESET, "IVL_LEN after bad writes");
    apb_write(RDD_REG_RESERVE, RDD_RESERVE_MAX + 1, 1);
    apb_expect(RDD_REG_RESERVE, 32'hFFFF_FFFF, RDD_RESERVE_RESET, "RESERVE after a bad write");
    apb_write(RDD_REG_IDLE_CLOSE, 0, 1);
    apb_write(RDD_REG_ESC_COUNT, 0, 1);
    apb_write(RDD_REG_ESC_WINDOW, 0, 1);
    begin
      bit error;
      u_apb.write_strb(RDD_REG_IVL_LEN, 64, 4'b0001, error);
      if (!error) fail("partial-strobe write to IVL_LEN gave no PSLVERR");
    end
    apb_expect(RDD_REG_IVL_LEN, 32'hFFFF_FFFF, RDD_IVL_LEN_RESET, "IVL_LEN after a strobe write");

    // Writes within range
    apb_write(RDD_REG_IVL_LEN, 1024);
    apb_expect(RDD_REG_IVL_LEN, 32'hFFFF_FFFF, 1024, "IVL_LEN");
    apb_write(RDD_REG_IVL_LEN, 32);
    apb_expect(RDD_REG_IVL_LEN, 32'hFFFF_FFFF, 32, "IVL_LEN");
    apb_write(RDD_REG_RESERVE, RDD_RESERVE_MAX);
    apb_expect(RDD_REG_RESERVE, 32'hFFFF_FFFF, RDD_RESERVE_MAX, "RESERVE");
    apb_write(RDD_REG_RESERVE, RDD_RESERVE_RESET);
    apb_write(RDD_REG_IDLE_CLOSE, 32'hFFFF);
    apb_expect(RDD_REG_IDLE_CLOSE, 32'hFFFF_FFFF, 32'hFFFF, "IDLE_CLOSE");
    apb_write(RDD_REG_IDLE_CLOSE, RDD_IDLE_CLOSE_RESET);
    apb_write(RDD_REG_IRQ_EN, 32'h5);
    apb_expect(RDD_REG_IRQ_EN, 32'hFFFF_FFFF, 32'h5, "IRQ_EN");
    apb_write(RDD_REG_IRQ_EN, 32'hF);
    apb_write(RDD_REG_IVL_LEN, RDD_IVL_LEN_RESET);

    // FAULT is write-one-to-clear and stays clear
    apb_write(RDD_REG_FAULT, 32'hF);
    apb_expect(RDD_REG_FAULT, 32'hFFFF_FFFF, 32'h0, "FAULT after W1C");

    // Lock
    apb_write(RDD_REG_CTRL, 32'h2);
    apb_expect(RDD_REG_CTRL, 32'h2, 32'h2, "CTRL lock");
    apb_expect(RDD_REG_STATUS, 32'h800, 32'h800, "STATUS lock");
    apb_write(RDD_REG_IVL_LEN, 512, 1);
    apb_write(RDD_REG_RESERVE, 20, 1);
    apb_write(RDD_REG_IDLE_CLOSE, 10, 1);
    apb_write(RDD_REG_ESC_COUNT, 2, 1);
    apb_write(RDD_REG_ESC_WINDOW, 100, 1);
    apb_write(RDD_REG_IRQ_EN, 0, 1);
    apb_expect(RDD_REG_IVL_LEN, 32'hFFFF_FFFF, RDD_IVL_LEN_RESET, "IVL_LEN under lock");
    apb_expect(RDD_REG_IRQ_EN, 32'hFFFF_FFFF, 32'hF, "IRQ_EN under lock");
    apb_write(RDD_REG_FAULT, 32'hF);
    begin
      bit error;
      u_apb.write(RDD_REG_CTRL, 32'h0, error);
    end
    apb_expect(RDD_REG_CTRL, 32'h2, 32'h2, "lock stays set");
    wait_program_end();
    check_final();
  endtask

  // Self-test on request in the middle of a run
  task automatic test_selftest(bit on_device_read);
    logic [31:0] data;
    start();
    if (on_device_read) begin
      u_fabric.latency_max = 80;
      while (!(fab_arvalid && fab_arready && !fab_arcache[1])) begin
        @(negedge clk);
        if (main_done) begin
          fail("no device read went to the fabric");
          return;
        end
      end
    end else begin
      wait_cycles(3000);
    end
    apb_write(RDD_REG_CTRL, 32'h1);
    while (!main_halt) @(negedge clk);
    while (main_halt) begin
      @(negedge clk);
      if (main_done) break;
    end
    if (u_model.selftests == 0) fail("the requested self-test never halted the pair");
    u_fabric.latency_max = 12;
    apb_expect(RDD_REG_STATUS, 32'h600, 32'h600, "STATUS after a requested self-test");
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "requested self-test result");
    wait_program_end();
    check_final();
    if (u_fcu.rise_count(0) + u_fcu.rise_count(1) + u_fcu.rise_count(2) != 0)
      fail("self-test reached the fault outputs");
    if (u_main.selftests == 0) fail("the core saw no self-test resume");
    if (on_device_read && u_model.replay_answers == 0)
      fail("the device read abandoned at the self-test was not answered from the log");
  endtask

  // Block reset alone while the cores run, then a transfer on every port at once
  task automatic test_reset();
    logic [31:0] data;
    bit error;
    start();
    wait_cycles(4000);
    while (!(fabric_idle && u_fabric.idle())) @(negedge clk);
    rst_n = 0;
    @(negedge clk);
    if (main_ret_ready || chk_ret_ready || main_arready || main_awready || main_wready ||
        fab_bready || fab_rready || fab_inv_ready || pready || !main_halt || !chk_halt ||
        fab_arvalid || fab_awvalid || fab_wvalid)
      fail("a ready or valid is high, or halt low, in reset");
    // The core models draw their retire rates from one seed, which must restart equal
    u_chk.seed = u_main.seed;
    wait_cycles(4);
    u_fabric.mem.delete();
    u_fabric.dev_values.delete();
    u_fabric.dev_scripted.delete();
    load_program();
    u_fabric.inv_lines.push_back(40'h80000000 >> RDD_LINE_LSB);
    u_fabric.inv_pct = 100;
    irq_lines = 16'h8001;
    rst_n = 1;
    fork
      begin
        u_apb.read(RDD_REG_ID, data, error);
        if (error || data !== RDD_ID_VALUE) fail("APB read right after reset failed");
      end
      begin
        wait (u_fabric.inv_sent > 0);
        u_fabric.inv_pct = 0;
      end
    join
    irq_lines = '0;
    wait_boot();
    wait_program_end();
    check_final();
    if (u_model.inv_queue.size() != 0) fail("an invalidation offered after reset was lost");
  endtask

  // Reads, invalidations and interrupts under heavy backpressure
  task automatic test_traffic();
    u_fabric.ready_pct   = 30;
    u_fabric.latency_max = 40;
    for (int line = 0; line < 64; line++)
      u_fabric.inv_lines.push_back(40'(64'h8000_0000 + 64 * line) >> RDD_LINE_LSB);
    u_fabric.inv_pct = 5;
    start();
    fork
      begin
        while (!(main_done && chk_done)) begin
          @(negedge clk);
          if ($urandom_range(99, 0) < 2) irq_lines = 16'($urandom);
        end
        irq_lines = '0;
      end
    join_none
    wait_program_end();
    u_fabric.inv_pct = 0;
    wait_cycles(100);
    check_final();
    if (u_fabric.inv_sent == 0) fail("no invalidation was sent");
    if (u_model.inv_queue.size() != 0)
      fail($sformatf("%0d invalidations never reached the main core", u_model.inv_queue.size()));
    if (u_main.irq_changes == 0) fail("the core saw no interrupt change");
  endtask

  // Retirement stall with the synthetic stream
  task automatic test_stall();
    real percent;
    start();
    wait_program_end();
    percent = u_main.busy_cycles == 0 ? 100.0 :
        100.0 * real'(u_main.stall_cycles) / real'(u_main.busy_cycles);
    $display("MEASURE stall_percent %0.2f", percent);
    if (percent >= 3.0) fail($sformatf("retirement stalled on %0.2f%% of cycles", percent));
    if (u_model.rollbacks != 0) fail("rollback in the stall run");
  endtask

  // Flip one or two data bits of every word in the four pool banks
  task automatic plant_pool_errors(int bits);
    logic [63:0] flip;
    flip = (bits == 2) ? 64'h3 : 64'h1;
`ifdef RDD_REDUCED
    fail("pool errors are planted in the full build only");
`else
    for (int row = 0; row < 128; row++) begin
      u_dut.u_cps.u_pool.g_bank[0].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= flip;
      u_dut.u_cps.u_pool.g_bank[1].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= flip;
      u_dut.u_cps.u_pool.g_bank[2].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= flip;
      u_dut.u_cps.u_pool.g_bank[3].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= flip;
    end
`endif
  endtask

  initial begin
    string trace;
    string kind;
    int unsigned value;
    main_flip_ret_valid = '0;
    main_flip_ret_pc = '0;
    main_flip_ret_dst_class = '0;
    main_flip_ret_dst_index = '0;
    main_flip_ret_value = '0;
    main_flip_ret_store = '0;
    main_flip_ret_st_addr = '0;
    main_flip_ret_st_data = '0;
    main_flip_ret_st_mask = '0;
    main_flip_ret_flags = '0;
    main_flip_awvalid = '0;
    main_flip_awid = '0;
    main_flip_awaddr = '0;
    main_flip_awlen = '0;
    main_flip_awsize = '0;
    main_flip_awburst = '0;
    main_flip_awlock = '0;
    main_flip_awcache = '0;
    main_flip_awprot = '0;
    main_flip_awuser = '0;
    main_flip_wvalid = '0;
    main_flip_wdata = '0;
    main_flip_wstrb = '0;
    main_flip_wlast = '0;
    main_flip_bready = '0;
    main_flip_arvalid = '0;
    main_flip_arid = '0;
    main_flip_araddr = '0;
    main_flip_arlen = '0;
    main_flip_arsize = '0;
    main_flip_arburst = '0;
    main_flip_arlock = '0;
    main_flip_arcache = '0;
    main_flip_arprot = '0;
    main_flip_rready = '0;
    main_flip_inv_ready = '0;
    main_flip_halt_ack = '0;
    main_flip_restore_ack = '0;
    chk_flip_ret_valid = '0;
    chk_flip_ret_pc = '0;
    chk_flip_ret_dst_class = '0;
    chk_flip_ret_dst_index = '0;
    chk_flip_ret_value = '0;
    chk_flip_ret_store = '0;
    chk_flip_ret_st_addr = '0;
    chk_flip_ret_st_data = '0;
    chk_flip_ret_st_mask = '0;
    chk_flip_ret_flags = '0;
    chk_flip_awvalid = '0;
    chk_flip_awid = '0;
    chk_flip_awaddr = '0;
    chk_flip_awlen = '0;
    chk_flip_awsize = '0;
    chk_flip_awburst = '0;
    chk_flip_awlock = '0;
    chk_flip_awcache = '0;
    chk_flip_awprot = '0;
    chk_flip_awuser = '0;
    chk_flip_wvalid = '0;
    chk_flip_wdata = '0;
    chk_flip_wstrb = '0;
    chk_flip_wlast = '0;
    chk_flip_bready = '0;
    chk_flip_arvalid = '0;
    chk_flip_arid = '0;
    chk_flip_araddr = '0;
    chk_flip_arlen = '0;
    chk_flip_arsize = '0;
    chk_flip_arburst = '0;
    chk_flip_arlock = '0;
    chk_flip_arcache = '0;
    chk_flip_arprot = '0;
    chk_flip_rready = '0;
    chk_flip_inv_ready = '0;
    chk_flip_halt_ack = '0;
    chk_flip_restore_ack = '0;
    irq_lines = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "program";
    if (!$value$plusargs("kind=%s", kind)) kind = test_name;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if ($value$plusargs("timeout=%d", value)) timeout_cycles = value;
    if ($value$plusargs("ready_pct=%d", value)) u_fabric.ready_pct = value;
    if ($value$plusargs("latency=%d", value)) u_fabric.latency_max = value;
    if ($value$plusargs("watch=%h", u_fabric.watch_addr)) u_fabric.watch = 1;
    prog = "";
    if ($value$plusargs("trace=%s", trace)) begin
      int slash;
      slash = -1;
      for (int i = 0; i < trace.len(); i++) if (trace[i] == "/") slash = i;
      case_dir = (slash < 0) ? "." : trace.substr(0, slash - 1);
      prog = trace.substr(slash + 1, trace.len() - 7);
      if (load_trace(trace) <= 0) fail($sformatf("cannot read the commit log %s", trace));
    end

    case (kind)
      "program": test_program();
      "compare_group": test_compare_group();
      "signature": test_signature();
      "no_target": test_uncorrectable("early");
      "repeat_target": test_uncorrectable("repeat");
      "fault_in_rollback": test_fault_during_rollback();
      "after_effect": test_after_effect();
      "merged": test_merged();
      "device_replay": test_device_replay(0);
      "device_replay_repeat": test_device_replay(1);
      "excl_replay": test_excl_replay();
      "close_at_mismatch": test_close_at_mismatch();
      "write_error": test_write_error();
      "secded_single": test_secded(1);
      "secded_double": test_secded(2);
      "registers": test_registers();
      "selftest": test_selftest(0);
      "selftest_device": test_selftest(1);
      "reset": test_reset();
      "traffic": test_traffic();
      "stall": test_stall();
      default: fail($sformatf("unknown test kind %s", kind));
    endcase
    finish_test();
  end

  // Watchdog
  initial begin
    longint unsigned limit;
    #1;
    limit = timeout_cycles + 100000;
    wait (cycle > limit);
    fail($sformatf("watchdog expired after %0d cycles", cycle));
    finish_test();
  end

  task automatic finish_test();
    u_model.final_check(expect_drain && !u_model.uncorr_state);
    $display("MEASURE stagger_slip %0d", stagger_slip);
    if (stagger_slip != 0) fail($sformatf("%0d cycles of stagger slip", stagger_slip));
    if (u_model.errors != 0) fail($sformatf("%0d reference model errors", u_model.errors));
    if (u_fcu.errors != 0) fail($sformatf("%0d dual-rail errors", u_fcu.errors));
    if (u_fabric.errors != 0) fail($sformatf("%0d fabric errors", u_fabric.errors));
    if (u_main.errors != 0 || u_chk.errors != 0)
      fail($sformatf("core models report %0d and %0d errors", u_main.errors, u_chk.errors));
    $display("%s: %0d cycles, %0d closes, %0d matches, %0d rollbacks, %0d releases", test_name,
             cycle, u_model.closes, u_model.match_count, u_model.rollbacks, u_model.releases);
    if (u_apb.errors != 0) fail($sformatf("%0d APB errors", u_apb.errors));
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d checks failed", failures);
      $fatal(1, "%s failed", test_name);
    end
  endtask
endmodule
