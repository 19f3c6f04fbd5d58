`timescale 1ns / 1ps
// Top-level testbench of the block with its trace-replay cores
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
  logic [1:0] fab_inv_core;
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
  logic [1:0] mode_split;

  // The implicit connection of the block's instance takes fab_inv_core as soon as the block
  // has that port

  // Core ports of the block. The testbench can flip any core output for a cycle.
  wire core_in_t core_in[RDD_CORES];
  wire core_out_t core_out[RDD_CORES];
  wire core_out_t model_out[RDD_CORES];
  core_out_t flip[RDD_CORES];
  wire [RDD_CORES-1:0] core_done;
  logic [1:0] design_close;

  assign core_out[MAIN] = model_out[MAIN] ^ flip[MAIN];
  assign core_out[CHK]  = model_out[CHK] ^ flip[CHK];
`ifdef RDD_TRIPLE
  assign core_out[THIRD] = model_out[THIRD] ^ flip[THIRD];
`endif

  rdd_top u_dut (
      .main_ret_valid(core_out[MAIN].ret_valid),
      .main_ret_pc(core_out[MAIN].ret_pc),
      .main_ret_dst_class(core_out[MAIN].ret_dst_class),
      .main_ret_dst_index(core_out[MAIN].ret_dst_index),
      .main_ret_value(core_out[MAIN].ret_value),
      .main_ret_store(core_out[MAIN].ret_store),
      .main_ret_st_addr(core_out[MAIN].ret_st_addr),
      .main_ret_st_data(core_out[MAIN].ret_st_data),
      .main_ret_st_mask(core_out[MAIN].ret_st_mask),
      .main_ret_flags(core_out[MAIN].ret_flags),
      .main_awvalid(core_out[MAIN].awvalid),
      .main_awid(core_out[MAIN].awid),
      .main_awaddr(core_out[MAIN].awaddr),
      .main_awlen(core_out[MAIN].awlen),
      .main_awsize(core_out[MAIN].awsize),
      .main_awburst(core_out[MAIN].awburst),
      .main_awlock(core_out[MAIN].awlock),
      .main_awcache(core_out[MAIN].awcache),
      .main_awprot(core_out[MAIN].awprot),
      .main_awuser(core_out[MAIN].awuser),
      .main_wvalid(core_out[MAIN].wvalid),
      .main_wdata(core_out[MAIN].wdata),
      .main_wstrb(core_out[MAIN].wstrb),
      .main_wlast(core_out[MAIN].wlast),
      .main_bready(core_out[MAIN].bready),
      .main_arvalid(core_out[MAIN].arvalid),
      .main_arid(core_out[MAIN].arid),
      .main_araddr(core_out[MAIN].araddr),
      .main_arlen(core_out[MAIN].arlen),
      .main_arsize(core_out[MAIN].arsize),
      .main_arburst(core_out[MAIN].arburst),
      .main_arlock(core_out[MAIN].arlock),
      .main_arcache(core_out[MAIN].arcache),
      .main_arprot(core_out[MAIN].arprot),
      .main_rready(core_out[MAIN].rready),
      .main_inv_ready(core_out[MAIN].inv_ready),
      .main_halt_ack(core_out[MAIN].halt_ack),
      .main_restore_ack(core_out[MAIN].restore_ack),
      .main_ret_ready(core_in[MAIN].ret_ready),
      .main_awready(core_in[MAIN].awready),
      .main_wready(core_in[MAIN].wready),
      .main_bvalid(core_in[MAIN].bvalid),
      .main_bid(core_in[MAIN].bid),
      .main_bresp(core_in[MAIN].bresp),
      .main_arready(core_in[MAIN].arready),
      .main_rvalid(core_in[MAIN].rvalid),
      .main_rid(core_in[MAIN].rid),
      .main_rdata(core_in[MAIN].rdata),
      .main_rresp(core_in[MAIN].rresp),
      .main_rlast(core_in[MAIN].rlast),
      .main_inv_valid(core_in[MAIN].inv_valid),
      .main_inv_addr(core_in[MAIN].inv_addr),
      .main_irq(core_in[MAIN].irq),
      .main_st_drained(core_in[MAIN].st_drained),
      .main_halt(core_in[MAIN].halt),
      .main_dc_inv(core_in[MAIN].dc_inv),
      .main_rst_we(core_in[MAIN].rst_we),
      .main_rst_class(core_in[MAIN].rst_class),
      .main_rst_index(core_in[MAIN].rst_index),
      .main_rst_value(core_in[MAIN].rst_value),
      .main_resume(core_in[MAIN].resume),
      .main_resume_pc(core_in[MAIN].resume_pc),
      .main_resume_excl(core_in[MAIN].resume_excl),
      .chk_ret_valid(core_out[CHK].ret_valid),
      .chk_ret_pc(core_out[CHK].ret_pc),
      .chk_ret_dst_class(core_out[CHK].ret_dst_class),
      .chk_ret_dst_index(core_out[CHK].ret_dst_index),
      .chk_ret_value(core_out[CHK].ret_value),
      .chk_ret_store(core_out[CHK].ret_store),
      .chk_ret_st_addr(core_out[CHK].ret_st_addr),
      .chk_ret_st_data(core_out[CHK].ret_st_data),
      .chk_ret_st_mask(core_out[CHK].ret_st_mask),
      .chk_ret_flags(core_out[CHK].ret_flags),
      .chk_awvalid(core_out[CHK].awvalid),
      .chk_awid(core_out[CHK].awid),
      .chk_awaddr(core_out[CHK].awaddr),
      .chk_awlen(core_out[CHK].awlen),
      .chk_awsize(core_out[CHK].awsize),
      .chk_awburst(core_out[CHK].awburst),
      .chk_awlock(core_out[CHK].awlock),
      .chk_awcache(core_out[CHK].awcache),
      .chk_awprot(core_out[CHK].awprot),
      .chk_awuser(core_out[CHK].awuser),
      .chk_wvalid(core_out[CHK].wvalid),
      .chk_wdata(core_out[CHK].wdata),
      .chk_wstrb(core_out[CHK].wstrb),
      .chk_wlast(core_out[CHK].wlast),
      .chk_bready(core_out[CHK].bready),
      .chk_arvalid(core_out[CHK].arvalid),
      .chk_arid(core_out[CHK].arid),
      .chk_araddr(core_out[CHK].araddr),
      .chk_arlen(core_out[CHK].arlen),
      .chk_arsize(core_out[CHK].arsize),
      .chk_arburst(core_out[CHK].arburst),
      .chk_arlock(core_out[CHK].arlock),
      .chk_arcache(core_out[CHK].arcache),
      .chk_arprot(core_out[CHK].arprot),
      .chk_rready(core_out[CHK].rready),
      .chk_inv_ready(core_out[CHK].inv_ready),
      .chk_halt_ack(core_out[CHK].halt_ack),
      .chk_restore_ack(core_out[CHK].restore_ack),
      .chk_ret_ready(core_in[CHK].ret_ready),
      .chk_awready(core_in[CHK].awready),
      .chk_wready(core_in[CHK].wready),
      .chk_bvalid(core_in[CHK].bvalid),
      .chk_bid(core_in[CHK].bid),
      .chk_bresp(core_in[CHK].bresp),
      .chk_arready(core_in[CHK].arready),
      .chk_rvalid(core_in[CHK].rvalid),
      .chk_rid(core_in[CHK].rid),
      .chk_rdata(core_in[CHK].rdata),
      .chk_rresp(core_in[CHK].rresp),
      .chk_rlast(core_in[CHK].rlast),
      .chk_inv_valid(core_in[CHK].inv_valid),
      .chk_inv_addr(core_in[CHK].inv_addr),
      .chk_irq(core_in[CHK].irq),
      .chk_st_drained(core_in[CHK].st_drained),
      .chk_halt(core_in[CHK].halt),
      .chk_dc_inv(core_in[CHK].dc_inv),
      .chk_rst_we(core_in[CHK].rst_we),
      .chk_rst_class(core_in[CHK].rst_class),
      .chk_rst_index(core_in[CHK].rst_index),
      .chk_rst_value(core_in[CHK].rst_value),
      .chk_resume(core_in[CHK].resume),
      .chk_resume_pc(core_in[CHK].resume_pc),
      .chk_resume_excl(core_in[CHK].resume_excl),
`ifdef RDD_TRIPLE
      .third_ret_valid(core_out[THIRD].ret_valid),
      .third_ret_pc(core_out[THIRD].ret_pc),
      .third_ret_dst_class(core_out[THIRD].ret_dst_class),
      .third_ret_dst_index(core_out[THIRD].ret_dst_index),
      .third_ret_value(core_out[THIRD].ret_value),
      .third_ret_store(core_out[THIRD].ret_store),
      .third_ret_st_addr(core_out[THIRD].ret_st_addr),
      .third_ret_st_data(core_out[THIRD].ret_st_data),
      .third_ret_st_mask(core_out[THIRD].ret_st_mask),
      .third_ret_flags(core_out[THIRD].ret_flags),
      .third_awvalid(core_out[THIRD].awvalid),
      .third_awid(core_out[THIRD].awid),
      .third_awaddr(core_out[THIRD].awaddr),
      .third_awlen(core_out[THIRD].awlen),
      .third_awsize(core_out[THIRD].awsize),
      .third_awburst(core_out[THIRD].awburst),
      .third_awlock(core_out[THIRD].awlock),
      .third_awcache(core_out[THIRD].awcache),
      .third_awprot(core_out[THIRD].awprot),
      .third_awuser(core_out[THIRD].awuser),
      .third_wvalid(core_out[THIRD].wvalid),
      .third_wdata(core_out[THIRD].wdata),
      .third_wstrb(core_out[THIRD].wstrb),
      .third_wlast(core_out[THIRD].wlast),
      .third_bready(core_out[THIRD].bready),
      .third_arvalid(core_out[THIRD].arvalid),
      .third_arid(core_out[THIRD].arid),
      .third_araddr(core_out[THIRD].araddr),
      .third_arlen(core_out[THIRD].arlen),
      .third_arsize(core_out[THIRD].arsize),
      .third_arburst(core_out[THIRD].arburst),
      .third_arlock(core_out[THIRD].arlock),
      .third_arcache(core_out[THIRD].arcache),
      .third_arprot(core_out[THIRD].arprot),
      .third_rready(core_out[THIRD].rready),
      .third_inv_ready(core_out[THIRD].inv_ready),
      .third_halt_ack(core_out[THIRD].halt_ack),
      .third_restore_ack(core_out[THIRD].restore_ack),
      .third_ret_ready(core_in[THIRD].ret_ready),
      .third_awready(core_in[THIRD].awready),
      .third_wready(core_in[THIRD].wready),
      .third_bvalid(core_in[THIRD].bvalid),
      .third_bid(core_in[THIRD].bid),
      .third_bresp(core_in[THIRD].bresp),
      .third_arready(core_in[THIRD].arready),
      .third_rvalid(core_in[THIRD].rvalid),
      .third_rid(core_in[THIRD].rid),
      .third_rdata(core_in[THIRD].rdata),
      .third_rresp(core_in[THIRD].rresp),
      .third_rlast(core_in[THIRD].rlast),
      .third_inv_valid(core_in[THIRD].inv_valid),
      .third_inv_addr(core_in[THIRD].inv_addr),
      .third_irq(core_in[THIRD].irq),
      .third_st_drained(core_in[THIRD].st_drained),
      .third_halt(core_in[THIRD].halt),
      .third_dc_inv(core_in[THIRD].dc_inv),
      .third_rst_we(core_in[THIRD].rst_we),
      .third_rst_class(core_in[THIRD].rst_class),
      .third_rst_index(core_in[THIRD].rst_index),
      .third_rst_value(core_in[THIRD].rst_value),
      .third_resume(core_in[THIRD].resume),
      .third_resume_pc(core_in[THIRD].resume_pc),
      .third_resume_excl(core_in[THIRD].resume_excl),
`endif
      .*
  );

  for (genvar core = 0; core < RDD_CORES; core++) begin : g_core
    rdd_tb_core #(
        .NAME(core == MAIN ? "main" : core == CHK ? "chk" : "third")
    ) u_core (
        .clk(clk),
        .rst_n(rst_n),
        .ret_valid(model_out[core].ret_valid),
        .ret_pc(model_out[core].ret_pc),
        .ret_dst_class(model_out[core].ret_dst_class),
        .ret_dst_index(model_out[core].ret_dst_index),
        .ret_value(model_out[core].ret_value),
        .ret_store(model_out[core].ret_store),
        .ret_st_addr(model_out[core].ret_st_addr),
        .ret_st_data(model_out[core].ret_st_data),
        .ret_st_mask(model_out[core].ret_st_mask),
        .ret_flags(model_out[core].ret_flags),
        .awvalid(model_out[core].awvalid),
        .awid(model_out[core].awid),
        .awaddr(model_out[core].awaddr),
        .awlen(model_out[core].awlen),
        .awsize(model_out[core].awsize),
        .awburst(model_out[core].awburst),
        .awlock(model_out[core].awlock),
        .awcache(model_out[core].awcache),
        .awprot(model_out[core].awprot),
        .awuser(model_out[core].awuser),
        .wvalid(model_out[core].wvalid),
        .wdata(model_out[core].wdata),
        .wstrb(model_out[core].wstrb),
        .wlast(model_out[core].wlast),
        .bready(model_out[core].bready),
        .arvalid(model_out[core].arvalid),
        .arid(model_out[core].arid),
        .araddr(model_out[core].araddr),
        .arlen(model_out[core].arlen),
        .arsize(model_out[core].arsize),
        .arburst(model_out[core].arburst),
        .arlock(model_out[core].arlock),
        .arcache(model_out[core].arcache),
        .arprot(model_out[core].arprot),
        .rready(model_out[core].rready),
        .inv_ready(model_out[core].inv_ready),
        .halt_ack(model_out[core].halt_ack),
        .restore_ack(model_out[core].restore_ack),
        .ret_ready(core_in[core].ret_ready),
        .awready(core_in[core].awready),
        .wready(core_in[core].wready),
        .bvalid(core_in[core].bvalid),
        .bid(core_in[core].bid),
        .bresp(core_in[core].bresp),
        .arready(core_in[core].arready),
        .rvalid(core_in[core].rvalid),
        .rid(core_in[core].rid),
        .rdata(core_in[core].rdata),
        .rresp(core_in[core].rresp),
        .rlast(core_in[core].rlast),
        .inv_valid(core_in[core].inv_valid),
        .inv_addr(core_in[core].inv_addr),
        .irq(core_in[core].irq),
        .st_drained(core_in[core].st_drained),
        .halt(core_in[core].halt),
        .dc_inv(core_in[core].dc_inv),
        .rst_we(core_in[core].rst_we),
        .rst_class(core_in[core].rst_class),
        .rst_index(core_in[core].rst_index),
        .rst_value(core_in[core].rst_value),
        .resume(core_in[core].resume),
        .resume_pc(core_in[core].resume_pc),
        .resume_excl(core_in[core].resume_excl),
        .done(core_done[core])
    );
  end

  rdd_tb_fabric u_fabric (
      .clk(clk),
      .rst_n(fab_rst_n),
      .blk_rst_n(rst_n),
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
      .fab_inv_addr(fab_inv_addr),
      .fab_inv_core(fab_inv_core)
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

  // The model predicts every close from the ports and checks it against the interval
  // controller's close, cycle by cycle. It reads nothing else inside the design.
`ifdef RDD_GATE_LEVEL
  assign design_close = {u_dut.\ivl_close_r2[1] , u_dut.\ivl_close_r2[0] };
`else
  assign design_close = u_dut.ivl_close_r2;
`endif

  rdd_tb_refmodel u_model (.*);

  // Stagger: every checker-side output equals the main one of two cycles earlier
  core_in_t main_in_d1;
  core_in_t main_in_d2;
  int unsigned stagger_slip = 0;
  int unsigned active_cycles = 0;

  // A cycle is checked one cycle late, once the model knows whether the mode was split then
  bit slip_q;
  longint unsigned slip_cycle;

  always @(posedge clk) begin
    main_in_d1 <= core_in[MAIN];
    main_in_d2 <= main_in_d1;
    if (!rst_n) active_cycles <= 0;
    else active_cycles <= active_cycles + 1;
    if (slip_q && !u_model.stagger_exempt(slip_cycle)) begin
      stagger_slip <= stagger_slip + 1;
      if (stagger_slip < 5) $display("ERROR stagger slip in cycle %0d", slip_cycle);
    end
    slip_q <= rst_n && active_cycles >= 2 && core_in[CHK] !== main_in_d2;
    slip_cycle <= cycle;
  end

`ifdef RDD_TRIPLE
  // Third core: the main core's bundle of exactly three cycles earlier
  core_in_t main_in_d3;
  int unsigned third_slip = 0;

  always @(posedge clk) begin
    main_in_d3 <= main_in_d2;
    if (rst_n && active_cycles >= 3 && core_in[THIRD] !== main_in_d3) begin
      third_slip <= third_slip + 1;
      if (third_slip < 5) $display("ERROR third core stagger slip in cycle %0d", cycle);
    end
  end
`endif

  // Value corruption by architectural instruction number
  longint unsigned corrupt_at[RDD_CORES][$];
  longint unsigned retired_count[RDD_CORES];
  longint unsigned resume_insns;
  bit resume_seen[RDD_CORES];
  int unsigned corruptions_done[RDD_CORES];
  logic [1:0] flip_lanes[RDD_CORES];

  // A test flips lane 0's value of whatever record a core offers in one cycle. It sets this
  // between the clock edge and the falling edge before that cycle's offer is picked.
  bit lane0_flip[RDD_CORES] = '{default: 0};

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
    for (int core = 0; core < RDD_CORES; core++) begin
      logic [1:0] valid;
      logic [2*RDD_FLAGS_W-1:0] flags;
      longint unsigned count;
      logic [1:0] lanes;
      valid = model_out[core].ret_valid;
      flags = model_out[core].ret_flags;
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
      flip[core].ret_value = {{RDD_XLEN{lanes[1]}} & 64'h1, {RDD_XLEN{lanes[0]}} & 64'h1} ^
          {64'd0, 63'd0, lane0_flip[core]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_count <= '{default: 0};
      resume_seen   <= '{default: 0};
    end else begin
      for (int core = 0; core < RDD_CORES; core++) begin
        logic [1:0] valid;
        logic [2*RDD_FLAGS_W-1:0] flags;
        longint unsigned count;
        valid = core_out[core].ret_valid & {2{core_in[core].ret_ready}};
        flags = core_out[core].ret_flags;
        count = retired_count[core];
        if (core == 0 && resume_seen[0]) begin
          resume_insns = u_model.total_insns;
          count = resume_insns;
        end
        if (core != 0 && resume_seen[core]) count = resume_insns;
        for (int lane = 0; lane < 2; lane++) begin
          if (valid[lane] && !flags[lane*RDD_FLAGS_W+RDD_FLAG_CONT] &&
              !flags[lane*RDD_FLAGS_W+RDD_FLAG_BOUNDARY]) begin
            count++;
            if (flip_lanes[core][lane]) corrupt_done(core, count);
          end
        end
        retired_count[core] <= count;
      end
      foreach (resume_seen[core]) resume_seen[core] <= core_in[core].resume;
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

  // Instruction number of the first trap that ends a device read, atomic or exclusive store.
  // Its first record carries the flag.
  function automatic longint first_special_trap();
    longint unsigned count;
    count = 0;
    foreach (log_pc[i]) begin
      if (log_flags[i][RDD_FLAG_TRAP] && (log_flags[i][RDD_FLAG_DEVICE] ||
                                          log_flags[i][RDD_FLAG_ATOMIC] ||
                                          log_flags[i][RDD_FLAG_EXCL]))
        return count + 1;
      if (!log_flags[i][RDD_FLAG_CONT] && !log_flags[i][RDD_FLAG_BOUNDARY]) count++;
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
  int unsigned misses = 0;
  bit expect_drain = 1;
  bit check_final_state = 1;

  function automatic void fail(string why);
    failures++;
    $display("ERROR %s, cycle %0d: %s", test_name, cycle, why);
  endfunction

  // A tuned stream that did not produce its case. The run still ends in $fatal, but
  // dv/run_tests.sh reports it apart from a failed check.
  function automatic void missed(string why);
    misses++;
    $display("MISSED %s, cycle %0d: %s", test_name, cycle, why);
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
    while (core_in[MAIN].halt !== 1'b0) begin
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

  // Waits to S+1 of an outvote, and a run whose model started no resynchronization in S is a
  // miss that runs to its end
  task automatic expect_resync_start(longint unsigned resync_start, output bit started);
    while (cycle < resync_start + 1) @(negedge clk);
    started = u_model.resync && u_model.resync_start == resync_start;
    if (!started) begin
      missed($sformatf("no resynchronization started in %0d", resync_start));
      wait_program_end();
    end
  endtask

  // Program runs until both cores are done and every store has drained
  task automatic wait_program_end();
    longint unsigned start;
    int unsigned quiet;
    start = cycle;
    while (!(&core_done) && !u_model.uncorr_state) begin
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
    if (check_device_left && u_fabric.device_reads_left() != 0)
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
        if (model_out[CHK].arvalid) begin
          flip[CHK].araddr = 40'h40;
          done = 1;
        end
        RDD_GRP_AW:
        if (model_out[CHK].awvalid) begin
          flip[CHK].awaddr = 40'h8;
          done = 1;
        end
        RDD_GRP_W:
        if (model_out[CHK].wvalid) begin
          flip[CHK].wdata = 128'h1;
          done = 1;
        end
        RDD_GRP_RESP:
        if (core_in[CHK].rvalid) begin
          flip[CHK].rready = 1;
          done = 1;
        end
        RDD_GRP_RET:
        if (model_out[CHK].ret_valid != 0 && core_in[CHK].ret_ready) begin
          flip[CHK].ret_valid = model_out[CHK].ret_valid;
          done = 1;
        end
        RDD_GRP_ACK:
        if (!core_in[CHK].halt) begin
          flip[CHK].halt_ack = 1;
          done = 1;
        end
        default:
        if (core_in[CHK].inv_valid) begin
          flip[CHK].inv_ready = 1;
          done = 1;
        end
      endcase
      when = cycle;
    end
    @(negedge clk);
    flip[CHK].araddr = '0;
    flip[CHK].awaddr = '0;
    flip[CHK].wdata = '0;
    flip[CHK].rready = '0;
    flip[CHK].ret_valid = '0;
    flip[CHK].halt_ack = '0;
    flip[CHK].inv_ready = '0;
  endtask

  // Tests
  task automatic test_program();
    start();
    wait_program_end();
    check_final();
    if (u_model.rollbacks != 0)
      fail($sformatf("%0d rollbacks in a run without faults", u_model.rollbacks));
    if (u_model.closes == 0) fail("no interval ever closed");
`ifdef RDD_TRIPLE
    if (u_model.resyncs != 0)
      fail($sformatf("%0d resynchronizations in a run without faults", u_model.resyncs));
    apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, 32'h0, "resynchronization count");
`endif
    if ($test$plusargs("idle_close=") && u_model.empty_closes == 0)
      missed("no unmarked close happened with a short idle count");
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
    while (corruptions_done[core] == 0 && !(core_done[MAIN] && core_done[CHK])) @(negedge clk);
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
  function automatic int corrupted_core();
    string which;
    if (!$value$plusargs("core=%s", which)) which = "chk";
    return core_number(which);
  endfunction

  task automatic test_uncorrectable(string kind);
    longint unsigned at;
    int core;
    core = corrupted_core();
    if (!$value$plusargs("at=%d", at)) at = (kind == "early") ? 20 : 700;
    start();
    check_final_state = 0;
    corrupt_at[core].push_back(at);
    if (kind == "repeat") corrupt_at[core].push_back(at);
    while (!u_model.uncorr_state && !(core_done[MAIN] && core_done[CHK])) @(negedge clk);
    if (!u_model.uncorr_state) begin
      fail("the pair was never declared uncorrectable");
      return;
    end
    wait_cycles(200);
    if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted exactly once");
    if (!core_in[MAIN].halt || !core_in[CHK].halt)
      fail("cores not halted after an uncorrectable fault");
    if (!fabric_idle || !u_fabric.idle()) fail("fabric port not idle after an uncorrectable fault");
    apb_expect(RDD_REG_STATUS, 32'h8, 32'h8, "status after uncorrectable");
    apb_expect(RDD_REG_LAST_INFO, 32'h1F0F, {
               19'd0, (kind == "early") ? RDD_SRC_NO_TARGET : RDD_SRC_REPEAT, 4'd0, RDD_CLS_UNCORR},
               "last error record");
`ifdef RDD_TRIPLE
    if (!core_in[THIRD].halt) fail("third core not halted after an uncorrectable fault");
    apb_expect(RDD_REG_LAST_INFO, 32'h0300_0000, {6'd0, 2'(core), 24'd0},
               "core of the last error record");
`endif
  endtask

  // A compare mismatch once both cores have acknowledged halt
  task automatic test_fault_during_rollback();
    longint unsigned at;
    int core;
    core = corrupted_core();
    if (!$value$plusargs("at=%d", at)) at = 700;
    start();
    check_final_state = 0;
    corrupt_at[core].push_back(at);
    while (u_model.roll_phase != 2) begin
      @(negedge clk);
      if (core_done[MAIN] && core_done[CHK]) begin
        fail("no rollback started");
        return;
      end
    end
    wait_cycles(4);
    @(negedge clk);
    flip[CHK].halt_ack = 1;
    @(negedge clk);
    flip[CHK].halt_ack = 0;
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
    while (u_model.mismatch_effective == 0) begin
      @(negedge clk);
      if (core_done[MAIN] && core_done[CHK]) begin
        fail("no rollback started");
        return;
      end
    end
    // Keep the checker's retirement valids wrong until its halt acknowledge
    while (!model_out[CHK].halt_ack) begin
      @(negedge clk);
      flip[CHK].ret_valid = model_out[CHK].ret_valid;
    end
    @(negedge clk);
    flip[CHK].ret_valid = '0;
    wait_rollback_done(1);
    if (u_model.uncorr_state) fail("after-effects made the fault uncorrectable");
    check_restore_against_log();
    wait_program_end();
    check_final();
    apb_read(RDD_REG_CNT_AFTER, count);
    if (u_model.after_events == 0) begin
      missed("the stimulus produced no after-effect mismatch");
      if (count != 0) fail($sformatf("CNT_AFTER reads %0d, the model saw no after-effect", count));
    end else if (count == 0) fail("no after-effect mismatch was counted");
  endtask

  // Mismatch in an interval that merged after its predecessor's checkpoint was dropped. With
  // +after_victim the corruption waits until the block reports a dropped checkpoint and then
  // lands in the open interval, so rollback returns past the merged one.
  task automatic test_merged();
    logic [31:0] victims;
    longint unsigned at;
    longint unsigned start_cycle;
    if (!$value$plusargs("at=%d", at)) at = 1500;
    start();
    if ($test$plusargs("after_victim")) begin
      victims = 0;
      start_cycle = cycle;
      while (victims == 0 && !(core_done[MAIN] && core_done[CHK])) begin
        apb_read(RDD_REG_CNT_VICTIM, victims);
        if (cycle - start_cycle > timeout_cycles) break;
      end
      if (victims == 0) begin
        fail("no checkpoint was dropped in the whole run");
        return;
      end
      at = retired_count[CHK] + 8;
      $display("merged: checkpoint dropped by cycle %0d, corrupting instruction %0d", cycle, at);
    end
    corrupt_at[CHK].push_back(at);
    wait_rollback_done(1, 400000);

    // An early fault point can fall before the first complete checkpoint. The model has then
    // checked the uncorrectable outcome, and nothing is released after it.
    if (u_model.uncorr_state) begin
      missed("the mismatch had no recovery target");
      check_final_state = 0;
      return;
    end

    apb_read(RDD_REG_CNT_VICTIM, victims);
    if (u_model.dropped == 0) missed("the model dropped no checkpoint before the mismatch");
    else if (victims == 0) fail("no checkpoint was dropped before the mismatch");
    if (($test$plusargs(
            "after_victim"
        ) || $test$plusargs(
            "older_target"
        )) && u_model.older_targets == 0)
      missed("the rollback returned to the newest matched interval, not past a merged one");
    $display("merged: %0d checkpoints dropped, %0d rollbacks to an older target", victims,
             u_model.older_targets);
    check_restore_against_log();
    wait_program_end();
    if ($test$plusargs("expect_stall_close") && u_model.stall_closes == 0)
      missed("no slot-stall close was made in the whole run");
    check_final();
  endtask

  // Bursts of fences close an interval every cycle. One fence of a burst is corrupted, so
  // compares stop while the closes behind it go on until the halt, and each close that finds
  // four pending (the mismatched one among them) drops the oldest checkpoint. Rollback must
  // still return to the target. The pool never runs short here, so CNT_VICTIM is exact.
  task automatic test_merge_burst();
    string which;
    int core;
    int body;
    int pairs;
    int burst;
    int fence;
    int count;
    longint at;
    logic [31:0] victims;
    rdd_tb_pkg::record_t rec;
    if (!$value$plusargs("corrupt=%s", which)) which = "chk";
    core = (which == "main") ? 0 : 1;
    if (!$value$plusargs("burst_body=%d", body)) body = 60;
    if (!$value$plusargs("burst_pairs=%d", pairs)) pairs = 0;
    if (!$value$plusargs("burst=%d", burst)) burst = 4;
    if (!$value$plusargs("fence=%d", fence)) fence = 1;
    if (pairs < fence + 6) begin
      fail($sformatf(
           "a burst of %0d fences leaves fewer than five closes after fence %0d", pairs, fence));
      return;
    end

    // Instruction number of the chosen fence, counted as the corruption counts it
    at = 0;
    count = 0;
    for (int number = 0; at == 0; number++) begin
      rec = burst_record(seed, number, body, pairs, $test$plusargs("burst_even"));
      if (is_instruction(rec)) count++;
      if (rec.flags[RDD_FLAG_FENCE] && number == RDD_PC_ENTRY + burst * (body + 2 * pairs) +
          body + 2 * fence + 1)
        at = count;
    end

    start();
    while (retired_count[0] + longint'(2 * pairs) < at) @(negedge clk);
    apb_read(RDD_REG_CNT_VICTIM, victims);
    if (victims != u_model.dropped)
      fail($sformatf(
           "%0d checkpoints dropped before the mismatch, the model expects %0d",
           victims,
           u_model.dropped
           ));
    corrupt_at[core].push_back(at);
    while (corruptions_done[core] == 0 && !(core_done[MAIN] && core_done[CHK])) @(negedge clk);
    if (corruptions_done[core] == 0) begin
      fail($sformatf("fence %0d never retired", at));
      return;
    end
    wait_rollback_done(1, 400000);
    if (u_model.uncorr_state) fail("the mismatch in a burst was declared uncorrectable");
    $display("MEASURE retire_to_rollback %0d", u_model.last_retire_to_halt);
    if (u_model.last_retire_to_halt != 4)
      fail($sformatf(
           "halt rose %0d cycles after the checker's last retire", u_model.last_retire_to_halt));
    wait_program_end();
    apb_read(RDD_REG_CNT_VICTIM, victims);
    $display("merge_burst: %0d back-to-back closes at most, %0d closes found %0d pending",
             u_model.close_run_max, u_model.full_closes, RDD_PENDING);
    $display("merge_burst: %0d checkpoints dropped, the model expects %0d", victims,
             u_model.dropped);
    if (u_model.full_closes == 0)
      missed($sformatf("no close found %0d pending intervals", RDD_PENDING));
    if (u_model.short_possible)
      missed($sformatf(
             "the pool could run short from cycle %0d, so drops cannot be predicted",
             u_model.short_possible_cycle
             ));
    else if (victims != u_model.dropped)
      fail($sformatf("%0d checkpoints dropped, the model expects %0d", victims, u_model.dropped));
    if (u_model.rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", u_model.rollbacks));
    if (u_model.inexact_targets != 0) fail("rollback returned to an older checkpoint");
    $display("merge_burst: %0d rollbacks to an older target than the newest match",
             u_model.older_targets);
    if ($test$plusargs("older_target") && u_model.older_targets == 0)
      missed("no rollback went to a target older than the newest matched interval");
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
      while (!core_in[MAIN].resume && !u_model.uncorr_state && cycle - start_cycle < 400000)
      @(negedge clk);
      if (!core_in[MAIN].resume) fail("no rollback resumed");
      while (!(core_out[MAIN].arvalid && core_in[MAIN].arready && !core_out[MAIN].arcache[1]) && !u_model.uncorr_state &&
             cycle - start_cycle < 400000) begin
        @(negedge clk);
        if (core_in[MAIN].irq !== '0) begin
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

  // A device read that the fabric answers with a bus error, so the cores trap. A mismatch right
  // after the trap rolls back to the boundary before the read, and the log answers the
  // reissued read with the error. A second mismatch, after the next device read, rolls back to
  // that read, which the log must answer from its own entry and not from the trapped one.
  task automatic test_trap_replay();
    longint trapped;
    longint next;
    int core;
    core = corrupted_core();
    trapped = first_special_trap();
    next = (trapped < 0) ? -1 : first_instruction(RDD_FLAG_DEVICE, trapped);
    if (trapped < 0 || next < 0) begin
      fail("the program has no trapped device read with a device read after it");
      return;
    end
    start();
    corrupt_at[core].push_back(trapped + 1);
    corrupt_at[core].push_back(next + 1);
    for (int unsigned count = 1; count <= 2 && !u_model.uncorr_state; count++) begin
      wait_recoveries(count);
      check_restore_against_log();
    end
    if (u_model.uncorr_state) begin
      fail("a replay after the trapped device read was declared uncorrectable");
      return;
    end
    wait_program_end();
    check_final();
    if (u_model.rollbacks != 2) fail($sformatf("%0d rollbacks, expected 2", u_model.rollbacks));
    expect_model_counts();
    if (u_fabric.error_reads != 2)
      fail($sformatf(
           "the fabric answered %0d reads with an error, the program has 2", u_fabric.error_reads));
    if (g_core[MAIN].u_core.bus_errors != 3 || g_core[CHK].u_core.bus_errors != 3)
      fail($sformatf(
           "the cores took %0d and %0d bus errors, expected 2 from the fabric and 1 replayed",
           g_core[MAIN].u_core.bus_errors,
           g_core[CHK].u_core.bus_errors
           ));
`ifdef RDD_TRIPLE
    if (g_core[THIRD].u_core.bus_errors != 3)
      fail($sformatf(
           "the third core took %0d bus errors, expected 3", g_core[THIRD].u_core.bus_errors));
`endif
    if (u_fabric.error_reads == 0) missed("no device read got a bus error");
    else if (u_model.replay_error_answers == 0)
      missed("no rollback went back across the trapped device read");
    if (u_model.replay_answers == u_model.replay_error_answers)
      missed("no rollback went back across the device read after the trap");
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
    if (u_model.close_coincidences == 0)
      missed("no close fell in the cycle of a signature mismatch");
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
    corrupt_at[corrupted_core()].push_back(at);
    while (u_model.roll_phase != 2) begin
      @(negedge clk);
      if (core_done[MAIN] && core_done[CHK]) begin
        fail("no rollback started");
        return;
      end
    end
    @(negedge clk);
    plant_pool_errors(bits);
    if (bits == 1) begin
`ifdef RDD_TRIPLE
      wait_recoveries(1);
`else
      wait_rollback_done(1);
`endif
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

  localparam logic [RDD_APB_ADDR_W-1:0] TRIPLE_ONLY[3] = '{12'h06C, 12'h070, 12'h074};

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

    // Triple registers, read-only there and undefined in the dual build
`ifdef RDD_TRIPLE
    apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, 32'h0, "CNT_RESYNC reset");
    apb_expect(RDD_REG_CORES, 32'hFFFF_FFFF, 32'h3, "CORES");
    apb_expect(REG_ST_VOTE, 32'hFFFF_FFFF, 32'hFFFF, "boot self-test vote result");
    apb_write(RDD_REG_CNT_RESYNC, 32'h5, 1);
    apb_write(RDD_REG_CORES, 32'h0, 1);
    apb_write(REG_ST_VOTE, 32'h0, 1);
    apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, 32'h0, "CNT_RESYNC after a write");
    apb_expect(RDD_REG_CORES, 32'hFFFF_FFFF, 32'h3, "CORES after a write");
    apb_expect(REG_ST_VOTE, 32'hFFFF_FFFF, 32'hFFFF, "ST_VOTE after a write");
`else
    foreach (TRIPLE_ONLY[i]) begin
      bit error;
      u_apb.read(TRIPLE_ONLY[i], data, error);
      if (!error)
        fail($sformatf("read of 0x%03h gave no PSLVERR in the dual build", TRIPLE_ONLY[i]));
      apb_write(TRIPLE_ONLY[i], 32'h0, 1);
    end
`endif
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
        if (core_done[MAIN]) begin
          fail("no device read went to the fabric");
          return;
        end
      end
    end else begin
      wait_cycles(3000);
    end
    apb_write(RDD_REG_CTRL, 32'h1);
    while (!core_in[MAIN].halt) @(negedge clk);
    while (core_in[MAIN].halt) begin
      @(negedge clk);
      if (core_done[MAIN]) break;
    end
    if (u_model.selftests == 0) fail("the requested self-test never halted the pair");
    u_fabric.latency_max = 12;
    apb_expect(RDD_REG_STATUS, 32'h600, 32'h600, "STATUS after a requested self-test");
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "requested self-test result");
`ifdef RDD_TRIPLE
    apb_expect(REG_ST_VOTE, 32'hFFFF, 32'hFFFF, "requested self-test vote result");
    apb_expect(RDD_REG_CORES, 32'h3FF, 32'h3, "core count with no core masked");
    if (u_model.resyncs != 0 || u_model.rollbacks != 0) fail("the self-test started a recovery");
`endif
    wait_program_end();
    check_final();
    if (u_fcu.rise_count(0) + u_fcu.rise_count(1) + u_fcu.rise_count(2) != 0)
      fail("self-test reached the fault outputs");
    if (g_core[MAIN].u_core.selftests == 0) fail("the core saw no self-test resume");
    if (on_device_read && u_model.replay_answers == 0)
      fail("the device read abandoned at the self-test was not answered from the log");
  endtask

  // Halt edges of each core at its port, and whether its halt_ack was already high when halt rose
  longint unsigned reset_rise_cycle;
  longint unsigned halt_fell[RDD_CORES];
  longint unsigned halt_rose[RDD_CORES];
  bit ack_at_halt[RDD_CORES];
  bit halt_seen_q[RDD_CORES];

  always @(posedge rst_n) reset_rise_cycle = cycle;

  always @(negedge clk)
    for (int c = 0; c < RDD_CORES; c++) begin
      if (halt_seen_q[c] && !core_in[c].halt) halt_fell[c] = cycle;
      if (!halt_seen_q[c] && core_in[c].halt) begin
        halt_rose[c]   = cycle;
        ack_at_halt[c] = core_out[c].halt_ack;
      end
      halt_seen_q[c] = core_in[c].halt;
    end

  // A self-test requested +after cycles after the boot self-test ends, with the access phase of
  // the CTRL write in cycle B + after, where B is the cycle in which main_halt falls at boot.
  // The core models hold their boot acknowledge until they see the new halt (+boot_ack_hold=0),
  // so the halt must wait for fresh ones. We time the write from a first boot, reset the block
  // and the cores while the fabric is idle, and boot again.
  function automatic void expect_core_resumes(int core, int selftests, int rollbacks);
    if (selftests != 1 || rollbacks != 0)
      fail($sformatf(
           "core %0d saw %0d self-test and %0d rollback resumes, expected 1 and 0",
           core,
           selftests,
           rollbacks
           ));
  endfunction

  task automatic test_selftest_after_boot();
    int unsigned after;
    longint unsigned boot_length;
    longint unsigned boot_end;
    longint unsigned early_length;
    longint unsigned early_start;
    int unsigned latent_rises;
    int unsigned recovered_rises;
    int unsigned uncorr_rises;
    if (!$value$plusargs("after=%d", after) || after < 1) after = 1;
    start();
    boot_length = cycle - reset_rise_cycle;
    apb_expect(RDD_REG_STATUS, 32'h60E, 32'h600, "STATUS after a boot with acknowledges held");
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "boot self-test result");

    // Second boot, with the request timed from the first
    while (!(fabric_idle && u_fabric.idle())) @(negedge clk);
    rst_n = 0;
    g_core[CHK].u_core.seed = g_core[MAIN].u_core.seed;
`ifdef RDD_TRIPLE
    g_core[THIRD].u_core.seed = g_core[MAIN].u_core.seed;
`endif
    wait_cycles(4);
    u_fabric.mem.delete();
    u_fabric.dev_values.delete();
    u_fabric.dev_scripted.delete();
    load_program();
    latent_rises = u_fcu.rise_count(2);
    recovered_rises = u_fcu.rise_count(0);
    uncorr_rises = u_fcu.rise_count(1);
    rst_n = 1;
    boot_end = cycle + boot_length;
    while (cycle + 2 < boot_end + after) @(negedge clk);
    apb_write(RDD_REG_CTRL, 32'h1);
    if (halt_fell[MAIN] != boot_end) begin
      fail($sformatf("boot ended in cycle %0d, the first boot gave %0d", halt_fell[MAIN], boot_end
           ));
      return;
    end

    // The requested self-test resumes the pair
    while (g_core[MAIN].u_core.selftests == 0 && !u_model.uncorr_state && !(&core_done))
      @(negedge clk);
    if (g_core[MAIN].u_core.selftests == 0) begin
      fail("the requested self-test never resumed the cores");
      return;
    end
    $display("%s: boot ends in %0d, request in %0d, halt in %0d, L %0d, resume %0d", test_name,
             boot_end, boot_end + after, halt_rose[MAIN], u_model.st_last_start,
             u_model.st_last_resume);
    for (int c = 0; c < RDD_CORES; c++)
      if (!ack_at_halt[c])
        missed($sformatf("core %0d had dropped its boot acknowledge before the new halt", c));
    early_start  = u_model.st_last_start;
    early_length = u_model.st_last_resume - u_model.st_last_start;
    apb_expect(RDD_REG_STATUS, 32'h60E, 32'h600, "STATUS after the early self-test");
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "early self-test result");
`ifdef RDD_TRIPLE
    apb_expect(REG_ST_VOTE, 32'hFFFF, 32'hFFFF, "early self-test vote result");
    apb_expect(RDD_REG_CORES, 32'h7FF, 32'h3, "core count with no core masked");
    apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, 32'h0, "resynchronization count");
`endif
    apb_expect(RDD_REG_FAULT, 32'hF, 32'h0, "fault status after the early self-test");
    apb_expect(RDD_REG_FIRST_INFO, 32'hFFFF_FFFF, 32'h0, "first record");
    apb_expect(RDD_REG_LAST_INFO, 32'hFFFF_FFFF, 32'h0, "latest record");
    apb_expect(RDD_REG_CNT_LATENT, 32'hFFFF_FFFF, 32'h0, "latent count");
    apb_expect(RDD_REG_CNT_MISMATCH, 32'hFFFF_FFFF, 32'h0, "mismatch count");
    apb_expect(RDD_REG_CNT_ROLLBACK, 32'hFFFF_FFFF, 32'h0, "rollback count");
    expect_core_resumes(MAIN, g_core[MAIN].u_core.selftests, g_core[MAIN].u_core.rollbacks);
    expect_core_resumes(CHK, g_core[CHK].u_core.selftests, g_core[CHK].u_core.rollbacks);
`ifdef RDD_TRIPLE
    expect_core_resumes(THIRD, g_core[THIRD].u_core.selftests, g_core[THIRD].u_core.rollbacks);
`endif

    // A self-test mid-program gives the length from L to resume that the early one must have,
    // because a requested self-test runs the same sequence every time
    wait_cycles(2000);
    if (&core_done) begin
      fail("the program ended before the second self-test");
      return;
    end
    apb_write(RDD_REG_CTRL, 32'h1);
    while (u_model.st_last_start == early_start && !u_model.uncorr_state && !(&core_done))
      @(negedge clk);
    if (u_model.st_last_start == early_start) begin
      fail("the second self-test never resumed the cores");
      return;
    end
    $display("%s: L to resume %0d cycles right after boot, %0d mid-program", test_name,
             early_length, u_model.st_last_resume - u_model.st_last_start);
    if (early_length != u_model.st_last_resume - u_model.st_last_start)
      fail($sformatf(
           "the self-test after boot resumed %0d cycles after L, the later one %0d",
           early_length,
           u_model.st_last_resume - u_model.st_last_start
           ));
    apb_expect(RDD_REG_STATUS, 32'h60E, 32'h600, "STATUS after the second self-test");

    wait_program_end();
    check_final();
    if (u_fcu.rise_count(
            0
        ) != recovered_rises || u_fcu.rise_count(
            1
        ) != uncorr_rises || u_fcu.rise_count(
            2
        ) != latent_rises)
      fail("a fault output rose after the second boot");
    if (u_model.rollbacks != 0) fail("a rollback ran in a run without faults");
  endtask

  // Requested self-tests placed around the records of multi-record instructions (CSR
  // instructions and traps). Each try waits until the next continued record of the main core's
  // trace is +lead records ahead, the lead stepping through eight values, and requests a
  // self-test. A synthetic stream has no log to look ahead in, so there each try requests as
  // soon as a continued record retires at the main port. A try reaches its case when the main
  // core's newest record is a continued one at the end of a cycle from W+1 (W the request's
  // access phase) up to the halt, so the instruction is part-retired while the halt is due. A try
  // whose instruction is still part-retired after the fourth raise of ready halts inside it and
  // rolls back to the target before its self-test, or without a target is dropped, which the
  // model predicts. Up to +tries requests, then the program runs to its end on the commit log's
  // state.
  function automatic int next_continued(int from);
    for (int i = from; i < log_flags.size(); i++) if (log_flags[i][RDD_FLAG_CONT]) return i;
    return -1;
  endfunction

  task automatic test_selftest_inside();
    int unsigned tries;
    int unsigned first_lead;
    int unsigned lead;
    int unsigned reached;
    int unsigned done_tests;
    int unsigned drops;
    int position;
    int target;
    longint unsigned request;
    longint unsigned started;
    bit part_retired;
    if (!$value$plusargs("tries=%d", tries)) tries = 40;
    if (!$value$plusargs("lead=%d", first_lead)) first_lead = 3;
    start();
    reached = 0;
    done_tests = 0;
    drops = 0;
    for (int unsigned t = 0; t < tries; t++) begin
      lead   = first_lead + t % 8;

      // Wait for the lead before the next continued record
      target = -1;
      while (!core_done[MAIN] && !u_model.uncorr_state) begin
        position = g_core[MAIN].u_core.position;
        if (log_flags.size() == 0) target = u_model.port_continued ? position : -2;
        else target = next_continued(position);
        if (target == -1 || (target >= 0 && target - position <= int'(lead))) break;
        @(negedge clk);
      end
      if (target < 0 || core_done[MAIN] || u_model.uncorr_state) break;
      if (log_flags.size() != 0 && g_core[MAIN].u_core.trace[position].pc !== log_pc[position])
      begin
        fail($sformatf(
             "the main core model is at record %0d, PC %h, the commit log has PC %h",
             position,
             g_core[MAIN].u_core.trace[position].pc,
             log_pc[position]
             ));
        return;
      end

      drops = u_model.st_drops;
      apb_write(RDD_REG_CTRL, 32'h1);
      @(negedge clk);
      request = u_model.st_request_cycle;

      // Reached when a continued record is the newest at the main port at the end of any cycle
      // from W+1 up to the one before the halt
      part_retired = 0;
      started = cycle;
      while (!part_retired && cycle - started < 2000 && !u_model.uncorr_state) begin
        @(negedge clk);
        if (cycle >= request + 2 && u_model.port_continued) part_retired = 1;
        if (core_in[MAIN].halt) break;
      end
      if (part_retired) begin
        reached++;
        $display("%s: request in %0d, continued record of 0x%0h retired in %0d (lead %0d)",
                 test_name, request, u_model.port_continued_pc, u_model.port_cont_cycle, lead);
      end

      // The self-test resumes the pair before the next try, or the request is dropped
      started = cycle;
      while (g_core[MAIN].u_core.selftests == done_tests && u_model.st_drops == drops &&
             cycle - started < 20000 && !u_model.uncorr_state)
      @(negedge clk);
      if (u_model.st_drops != drops) continue;
      if (g_core[MAIN].u_core.selftests == done_tests) begin
        fail("the requested self-test never resumed the cores");
        return;
      end
      done_tests++;
    end
    $display(
        "%s: %0d self-tests, %0d requests dropped, %0d with an instruction part-retired before the halt or drop",
        test_name, done_tests, u_model.st_drops, reached);

    // A drop clears the done bit until the next self-test ends
    apb_expect(RDD_REG_STATUS, 32'h600, u_model.st_drops != drops ? 32'h400 : 32'h600,
               "STATUS after the last request");
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "requested self-test result");
    wait_program_end();
    check_final();

    // A request that halted inside an instruction rolled back first and halted again after
    $display("%s: %0d self-tests rolled back first", test_name, u_model.st_fallbacks);
    if (u_model.selftests != done_tests + u_model.st_fallbacks)
      fail($sformatf(
           "the model saw %0d self-test halts for %0d requests and %0d fallbacks",
           u_model.selftests,
           done_tests,
           u_model.st_fallbacks
           ));
    if (u_model.rollbacks != u_model.st_fallbacks)
      fail($sformatf(
           "%0d rollbacks in a run with self-tests only, %0d of them fallbacks",
           u_model.rollbacks,
           u_model.st_fallbacks
           ));
    apb_expect(RDD_REG_CNT_ROLLBACK, 32'hFFFF_FFFF, u_model.st_fallbacks, "rollback count");
    if (u_fcu.rise_count(0) + u_fcu.rise_count(1) + u_fcu.rise_count(2) != 0)
      fail("a self-test reached the fault outputs");
    if (u_model.st_drop_ready_lows != 0)
      fail($sformatf(
           "retirement ready low in %0d cycles from W+16 to W+18 of a dropped request",
           u_model.st_drop_ready_lows
           ));
    if (reached == 0)
      missed("no self-test found an instruction part-retired between its request and its halt");
  endtask

  // A self-test requested while a rollback runs. Its halt must reach the main port in R+4 of
  // the rollback's resume, whatever the restore acknowledges, which +restore_ack_min makes late.
  task automatic test_selftest_after_rollback();
    longint unsigned started;
    start();
    wait_until_recoverable();
    wait_cycles(300);
    corrupt_at[CHK].push_back(retired_count[CHK] + 40);
    started = cycle;
    while (u_model.roll_phase == 0 && cycle - started < 20000) @(negedge clk);
    if (u_model.roll_phase == 0) begin
      missed("no rollback started");
      return;
    end
    wait_cycles(10);
    apb_write(RDD_REG_CTRL, 32'h1);
    started = cycle;
    while (u_model.selftests == 0 && cycle - started < 20000 && !u_model.uncorr_state)
      @(negedge clk);
    if (u_model.selftests == 0) begin
      fail("the self-test requested during the rollback never halted the pair");
      return;
    end
    $display("%s: rollback resumed in %0d, self-test halt at the main port in %0d", test_name,
             u_model.last_resume_cycle, halt_rose[MAIN]);
    if (u_model.st_waited_halts == 0)
      missed("the self-test request did not wait for the rollback's resume");
    while (u_model.selftest_requested && !u_model.uncorr_state) @(negedge clk);
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "self-test result after a rollback");
    wait_program_end();
    check_final();
    if (u_model.rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", u_model.rollbacks));
    if (g_core[MAIN].u_core.selftests != 1) fail("the core saw no self-test resume");
  endtask

  // Requested self-tests inside a run of two-record CSR instructions (+case_stream=csr_run) that the
  // cores retire two records a cycle, one record out of step, so every open cycle ends one
  // instruction and starts the next. +request_at=W puts the access phase of the CTRL write in cycle
  // W, +request_record=N makes it once the main core has retired N records, and +end_at_raise=K
  // places it so that the run's last instruction ends at the K-th raise of ready. +expect names the
  // case the stream is tuned for: fallback (halt inside the instruction in W+17 and a rollback
  // first), bounded (halt after the K-th raise), dropped (no recovery target in W+14, so no halt,
  // ready high from W+16 to the end of the run and a second self-test after it) or late_target (no
  // target at the request, one whose match counts during the raises, then the fallback). For
  // late_target +request_record=N must be met exactly. A dropped run reads STATUS with its setup
  // phase in W+status_at (15 unless given), and +target_after=1 needs a target whose match counts
  // after W+14 while the run still retires. A dropped run with +second_at=D makes a second request
  // with its access phase in W+D, and one with +uncorr_at=U makes the pair uncorrectable with its
  // fault output rising in W+U (both below). A fallback run reads CNT_ROLLBACK with its setup
  // phase in L+count_at, and after the self-test flips the main core's first instruction. That
  // rollback returns to the fallback's target and must be recovered, with +esc_count=2, because
  // the fallback counts neither for escalation nor as a previous rollback.
  localparam longint unsigned RUN_NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // Retirement ready expected at the main port in cycle W+offset of a request dropped in W+14,
  // with a second request in W' = W+second_at from W+13 on. The first hold raises ready in W+4,
  // W+7, W+10 and W+13 and releases it from W+16, and the second holds from W'+2 with up to
  // own_raises raises from W'+4.
  function automatic bit own_hold_ready(int offset, int second_at, int own_raises);
    int own;
    if (offset < 16) return offset >= 4 && offset <= 13 && (offset - 4) % 3 == 0;
    if (offset < second_at + 2) return 1;
    own = offset - second_at;
    return own >= 4 && (own - 4) % 3 == 0 && (own - 4) / 3 < own_raises;
  endfunction

  // The first request is dropped in W+14 and the second, from W+13 on, holds as a request of its
  // own. The run ends at raise end_at_raise counted over both holds, and every cycle with ready
  // high between them (W+16 to W'+1) retires one more instruction, so the second hold sees J
  // raises of its own. With J up to four it halts in W'+3J+5 after the run's last instruction,
  // and otherwise it is dropped in W'+14 in turn, which the caller checks as for the first.
  // Raises of ready in a self-test's hold, in W+4 and every third cycle after
  function automatic void check_raise_cycles(longint unsigned request, longint unsigned raises[$]);
    foreach (raises[i])
    if (raises[i] != request + 4 + 3 * i)
      fail($sformatf(
           "raise %0d of ready in %0d, expected in %0d", i + 1, raises[i], request + 4 + 3 * i));
  endfunction

  task automatic selftest_own_hold(longint unsigned request, int second_at, int end_at_raise,
                                   output bit halted);
    longint unsigned own;
    longint unsigned hold_end;
    longint unsigned status_setup;
    int own_raises;
    int wrong;
    bit ready_seen[$];
    logic [31:0] status_mid;
    own = request + longint'(second_at);
    own_raises = end_at_raise - 4 - (second_at > 14 ? second_at - 14 : 0);
    halted = own_raises <= 4;
    if (own_raises < 1) begin
      fail($sformatf(
           "+end_at_raise=%0d ends the run before the hold of W+%0d", end_at_raise, second_at));
      return;
    end
    hold_end = halted ? own + 3 * own_raises + 5 : own + 13;

    // Ready from W+2, beside the second request and a STATUS read after the first drop
    status_setup = 0;
    fork
      begin
        while (cycle < request + 2) @(negedge clk);
        while (cycle <= hold_end) begin
          ready_seen.push_back(core_in[MAIN].ret_ready);
          @(negedge clk);
        end
      end
      begin
        while (cycle + 2 < own) @(negedge clk);
        apb_write(RDD_REG_CTRL, 32'h1);
        @(negedge clk);
        while (cycle + 1 < request + 15) @(negedge clk);
        status_setup = cycle + 1;
        apb_read(RDD_REG_STATUS, status_mid);
      end
    join
    $display(
        "%s: second request in W+%0d = %0d, %0d own raises due, STATUS %h with its setup phase in %0d, %0d drops",
        test_name, second_at, own, own_raises, status_mid, status_setup, u_model.st_drops);
    if (u_model.st_drops != 1 || u_model.st_own_holds != 1 || u_model.st_loose_decisions != 0) begin
      missed($sformatf(
             "the model made %0d drops and %0d holds of a later request, %0d decisions loose",
             u_model.st_drops,
             u_model.st_own_holds,
             u_model.st_loose_decisions
             ));
      return;
    end

    wrong = 0;
    foreach (ready_seen[i])
      if (ready_seen[i] !== own_hold_ready(i + 2, second_at, halted ? own_raises : 4)) begin
        if (wrong < 4)
          fail($sformatf(
               "retirement ready %b in W+%0d = %0d, the second request in W+%0d",
               ready_seen[i],
               i + 2,
               request + 2 + i,
               second_at
               ));
        wrong++;
      end
    if (wrong > 4) fail($sformatf("%0d cycles of the two holds with ready wrong", wrong));

    // Bit 9 stays low after the first drop, and bit 2 shows the second request
    if (status_mid[10:9] !== 2'b10 || status_mid[3:2] !== 2'b01)
      fail($sformatf(
           "STATUS reads %h with its setup phase in %0d, expected bits 10 and 2 set and 9 and 3 clear",
           status_mid,
           status_setup
           ));
    if (halted) begin
      @(negedge clk);
      $display("%s: the second request halted the main port in %0d", test_name, halt_rose[MAIN]);
      if (halt_rose[MAIN] != own + 3 * own_raises + 5)
        fail($sformatf(
             "the second request halted the main port in %0d, expected W'+%0d = %0d",
             halt_rose[MAIN],
             3 * own_raises + 5,
             own + 3 * own_raises + 5
             ));
    end else if (halt_rose[MAIN] > request || core_in[MAIN].halt) begin
      fail($sformatf("halt rose at the main port in %0d before W'+14", halt_rose[MAIN]));
    end
  endtask

  // A difference in the checker's acknowledge group with no recovery target makes the pair
  // uncorrectable, with fault_uncorr rising in W+uncorr_at (three cycles after T, which the
  // triple build takes in the third core's cycle, one after the checker's), while the newest
  // record is still continued after the last raise. The read of STATUS with its setup phase in
  // W+14 decides: bit 3 shown there drops the request as an uncorrectable pair does and keeps
  // bit 9, and otherwise the request was dropped in W+14 for want of a target and bit 9 falls.
  // We take bit 3 as set with fault_uncorr, so a rise up to W+14 must show, and one from W+16
  // must not.
  task automatic selftest_uncorr_hold(longint unsigned request, int uncorr_at);
    longint unsigned flip_cycle;
    longint unsigned rise;
    logic [31:0] status_w14;
    logic [31:0] status_after;
    bit shown;
    bit target;
    check_final_state = 0;
    flip_cycle = request + longint'(uncorr_at) - 3;
`ifdef RDD_TRIPLE
    flip_cycle -= longint'(core_lag(THIRD) - core_lag(CHK));
`endif
    target = 0;
    fork
      begin
        while (cycle < flip_cycle) @(negedge clk);
        target = u_model.target_recoverable();
        flip[CHK].halt_ack = 1;
        @(negedge clk);
        flip[CHK].halt_ack = 0;
      end
      begin
        while (cycle + 1 < request + 14) @(negedge clk);
        apb_read(RDD_REG_STATUS, status_w14);
      end
    join
    wait_cycles(40);
    apb_read(RDD_REG_STATUS, status_after);
    shown = status_w14[3];
    rise  = u_fcu.last_rise(1);
    $display(
        "%s: difference in %0d, fault_uncorr from %0d, STATUS %h in W+14 and %h after, %0d drops, %0d dropped as uncorrectable",
        test_name, flip_cycle, rise, status_w14, status_after, u_model.st_drops,
        u_model.st_uncorr_drops);
    if (target || u_model.st_raise_cycles.size() != 4 || u_model.st_loose_decisions != 0) begin
      missed($sformatf(
             "a recovery target at the difference (%0b), or %0d raises before it",
             target,
             u_model.st_raise_cycles.size()
             ));
      return;
    end
    if (!u_model.uncorr_state || u_model.uncorr_cycle != request + uncorr_at ||
        rise != longint'(request + uncorr_at))
      fail($sformatf(
           "fault_uncorr rose in %0d and the model's uncorrectable state from %0d, expected W+%0d = %0d",
           rise,
           u_model.uncorr_cycle,
           uncorr_at,
           request + uncorr_at
           ));
    check_raise_cycles(request, u_model.st_raise_cycles);

    if (uncorr_at <= 14 && !shown)
      fail($sformatf(
           "STATUS reads %h with its setup phase in W+14 = %0d, fault_uncorr high from %0d",
           status_w14,
           request + 14,
           rise
           ));
    if (uncorr_at >= 16 && shown)
      fail($sformatf(
           "STATUS reads %h with its setup phase in W+14 = %0d, fault_uncorr only from %0d",
           status_w14,
           request + 14,
           rise
           ));
    if (!shown && status_w14[2] !== 1'b1)
      fail($sformatf(
           "STATUS reads %h with its setup phase in W+14 = %0d, the request still waits there",
           status_w14,
           request + 14
           ));

    // Bit 9 is kept by the uncorrectable drop and falls with the drop for want of a target
    if (status_after[3] !== 1'b1 || status_after[2] !== 1'b0 || status_after[10] !== 1'b1 ||
        status_after[9] !== shown)
      fail($sformatf(
           "STATUS reads %h after the drop, expected bits 10 and 3 set, 2 clear and 9 %0b",
           status_after,
           shown
           ));
    if (shown ? (u_model.st_uncorr_drops != 1 || u_model.st_drops != 0) :
                (u_model.st_uncorr_drops != 0 || u_model.st_drops != 1))
      fail($sformatf(
           "the model made %0d drops for want of a target and %0d as uncorrectable, the read of W+14 shows bit 3 %0b",
           u_model.st_drops,
           u_model.st_uncorr_drops,
           shown
           ));
    if (g_core[MAIN].u_core.selftests != 0)
      fail("a self-test ran after the pair turned uncorrectable");
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "boot self-test result");
    apb_expect(RDD_REG_LAST_INFO, 32'h1F0F, {19'd0, RDD_SRC_NO_TARGET, 4'd0, RDD_CLS_UNCORR},
               "last error record");
    if (!core_in[MAIN].halt || !core_in[CHK].halt)
      fail("cores not halted after an uncorrectable fault");
  endtask

  function automatic int run_state_differences(string name, logic [63:0] arch[RDD_ENTRIES],
                                               logic [63:0] last_pc, bit final_ok);
    int differences = 0;
    for (int e = 0; e < RDD_ENTRIES; e++) begin
      logic [63:0] have;
      have = (e == RDD_PC_ENTRY) ? last_pc : arch[e];
      if (e != RDD_PC_ENTRY && !u_model.written[e]) continue;
      if (have !== u_model.live_value(e)) begin
        if (differences < 8)
          $display(
              "%s core entry %0d is %h, the model has %h", name, e, have, u_model.live_value(e)
          );
        differences++;
      end
    end
    if (!final_ok) fail($sformatf("the %s core model's final state differs from its stream", name));
    return differences;
  endfunction

  task automatic test_selftest_run();
    string expect_case;
    longint unsigned request_at;
    int unsigned request_record;
    int unsigned end_at_raise;
    int unsigned count_at;
    int unsigned status_at;
    int second_at;
    int uncorr_at;
    int unsigned drops_expected;
    int last_dest;
    int retired_goal;
    int raises;
    int differences;
    longint unsigned request;
    longint unsigned started;
    longint unsigned halt_at;
    longint unsigned start_l;
    longint unsigned resume_r;
    longint unsigned fallback_insns;
    longint unsigned raise_cycles[$];
    longint unsigned match_m;
    longint unsigned first_low;
    longint unsigned run_end;
    longint unsigned target_seen;
    int unsigned ready_low;
    logic [31:0] data;
    logic [31:0] status_early;
    logic [31:0] status_w14;
    logic [31:0] status_drop;
    bit late_target;
    bit dropped;
    bit target_after;
    bit target_at_read;
    bit own_halted;
    if (!$value$plusargs("expect=%s", expect_case)) expect_case = "fallback";
    if (!$value$plusargs("request_at=%d", request_at)) request_at = 0;
    if (!$value$plusargs("request_record=%d", request_record)) request_record = 0;
    if (!$value$plusargs("end_at_raise=%d", end_at_raise)) end_at_raise = 0;
    if (!$value$plusargs("count_at=%d", count_at) || count_at < 1) count_at = 1;
    if (!$value$plusargs("status_at=%d", status_at) || status_at < 14) status_at = 15;
    if (!$value$plusargs("second_at=%d", second_at) || second_at < 3) second_at = 0;
    if (!$value$plusargs("uncorr_at=%d", uncorr_at) || uncorr_at < 14) uncorr_at = 0;
    target_after = $test$plusargs("target_after=1");
    late_target = expect_case == "late_target";
    dropped = expect_case == "dropped";
    if (expect_case != "fallback" && expect_case != "bounded" && !dropped && !late_target) begin
      fail($sformatf("unknown +expect=%s", expect_case));
      return;
    end
    if (g_core[MAIN].u_core.case_stream != "csr_run") begin
      fail("this test needs +case_stream=csr_run");
      return;
    end
    last_dest = g_core[MAIN].u_core.case_fill + 2 * g_core[MAIN].u_core.case_len - 1;
    start();

    // The request. Raise K retires records from last_dest - 2(K-1) on, and the four open
    // cycles from W-2 to W+1 retire the eight records before them.
    if (end_at_raise > 0) begin
      retired_goal = last_dest - 2 * (int'(end_at_raise) - 1) - 8;
      while (g_core[MAIN].u_core.synthetic_done < retired_goal && !core_done[MAIN]) @(negedge clk);
      if (g_core[MAIN].u_core.synthetic_done != retired_goal) begin
        missed($sformatf(
               "the main core passed record %0d at %0d",
               retired_goal,
               g_core[MAIN].u_core.synthetic_done
               ));
        wait_program_end();
        return;
      end
    end else if (request_record > 0) begin
      while (g_core[MAIN].u_core.synthetic_done < request_record && !core_done[MAIN])
      @(negedge clk);
      if (late_target && g_core[MAIN].u_core.synthetic_done != request_record) begin
        missed($sformatf(
               "the main core passed record %0d at %0d",
               request_record,
               g_core[MAIN].u_core.synthetic_done
               ));
        wait_program_end();
        return;
      end
    end else begin
      if (cycle + 2 > request_at) begin
        fail($sformatf("cycle %0d for the request has passed", request_at));
        return;
      end
      while (cycle + 2 < request_at) @(negedge clk);
    end
    request = cycle + 2;
    $display("%s: request with its access phase in %0d, %0d records retired when the write starts",
             test_name, request, g_core[MAIN].u_core.synthetic_done);
    if (late_target && (!(&u_model.written) || u_model.target_recoverable())) begin
      missed(
          !(&u_model.written) ? "the fill had not written every entry at the request" :
                                   "a recovery target existed at the request");
      wait_program_end();
      return;
    end
    apb_write(RDD_REG_CTRL, 32'h1);
    @(negedge clk);
    if (u_model.st_request_cycle != request)
      fail($sformatf(
           "the model took the request in %0d, written in %0d", u_model.st_request_cycle, request));

    // A late target: STATUS with its setup phase in W+2, before the match, and in W+14, after it
    status_early = '0;
    status_w14   = '1;
    if (late_target) begin
      apb_read(RDD_REG_STATUS, status_early);
      while (cycle + 1 < request + 14) @(negedge clk);
      apb_read(RDD_REG_STATUS, status_w14);
    end

    // A second request up to W+12 joins the first, and one from W+13 on holds on its own
    drops_expected = 1;
    own_halted = 0;
    if (dropped && uncorr_at > 0) begin
      selftest_uncorr_hold(request, uncorr_at);
      return;
    end
    if (dropped && second_at >= 13) begin
      selftest_own_hold(request, second_at, int'(end_at_raise), own_halted);
      if (misses != 0) begin
        wait_program_end();
        return;
      end
      request += longint'(second_at);
      if (!own_halted) drops_expected = 2;
    end else if (dropped && second_at > 0) begin
      while (cycle + 2 < request + second_at) @(negedge clk);
      apb_write(RDD_REG_CTRL, 32'h1);
      @(negedge clk);
      if (u_model.st_joined_requests != 1 || u_model.st_request_cycle != request)
        fail($sformatf(
             "the model joined %0d requests and holds for the one of %0d, the second in W+%0d",
             u_model.st_joined_requests,
             u_model.st_request_cycle,
             second_at
             ));
    end

    // The drop: ready from W+16 through the rest of the run, beside the STATUS read
    if (dropped && own_halted) begin
      // The second request's halt and test follow below
    end else if (dropped) begin
      ready_low = 0;
      first_low = RUN_NEVER;
      target_at_read = 0;
      fork
        begin
          while (cycle < request + 16) @(negedge clk);
          while (g_core[MAIN].u_core.synthetic_done <= last_dest && !core_done[MAIN] &&
                 cycle < request + 4000) begin
            if (!core_in[MAIN].ret_ready) begin
              ready_low++;
              if (first_low == RUN_NEVER) first_low = cycle;
            end
            if (cycle == request + status_at + 3) target_at_read = u_model.target_recoverable();
            @(negedge clk);
          end
          run_end = cycle;
        end
        begin
          while (cycle + 1 < request + status_at) @(negedge clk);
          apb_read(RDD_REG_STATUS, status_drop);
        end
      join
      raise_cycles = u_model.st_raise_cycles;
      raises = raise_cycles.size();
      target_seen = u_model.recoverable_since;
      $display(
          "%s: request in %0d, %0d raises of ready (%0d to %0d), %0d drops, STATUS %h in W+%0d, run retired by %0d",
          test_name, request, raises, raises > 0 ? raise_cycles[0] : 0,
          raises > 0 ? raise_cycles[$] : 0, u_model.st_drops, status_drop, status_at, run_end);
      if (u_model.st_drops != drops_expected || u_model.st_fallbacks_due != 0 ||
          u_model.st_loose_decisions != 0) begin
        missed($sformatf(
               "the model made %0d drops and %0d fallbacks, %0d decisions loose",
               u_model.st_drops,
               u_model.st_fallbacks_due,
               u_model.st_loose_decisions
               ));
        wait_program_end();
        return;
      end
      if (raises != 4) fail($sformatf("%0d raises of ready before the drop, expected 4", raises));
      check_raise_cycles(request, raise_cycles);
      if (halt_rose[MAIN] > request || core_in[MAIN].halt)
        fail($sformatf("halt rose at the main port in %0d after the drop", halt_rose[MAIN]));
      if (ready_low != 0)
        fail($sformatf(
             "retirement ready low in %0d cycles from W+16 = %0d to the end of the run in %0d, first in %0d",
             ready_low,
             request + 16,
             run_end,
             first_low
             ));
      if (g_core[MAIN].u_core.synthetic_done <= last_dest)
        fail($sformatf(
             "the run retired only %0d records of %0d by %0d",
             g_core[MAIN].u_core.synthetic_done,
             last_dest + 1,
             run_end
             ));

      // Bits 2 and 9 fall in W+15, and bit 10 keeps the boot test's result
      if (status_at == 14) begin
        if (status_drop[10:9] !== 2'b11 || status_drop[2] !== 1'b1 || status_drop[4] !== 1'b0)
          fail($sformatf(
               "STATUS reads %h with its setup phase in W+14 = %0d, expected bits 10, 9 and 2 set and 4 clear",
               status_drop,
               request + 14
               ));
      end else if (status_drop[10:9] !== 2'b10 || status_drop[3:2] !== 2'b00 ||
                   (status_drop[4] !== 1'b0 && !target_at_read)) begin
        fail($sformatf(
             "STATUS reads %h with its setup phase in W+%0d = %0d, expected bits 10 set and 9, 4, 3 and 2 clear",
             status_drop,
             status_at,
             request + status_at
             ));
      end

      // A target whose match counts after W+14 does not bring the request back
      if (target_after && (target_seen == RUN_NEVER || target_seen <= request + 15 ||
                           target_seen >= run_end)) begin
        missed($sformatf(
               "no recovery target turned recoverable between W+15 = %0d and the end of the run in %0d",
               request + 15,
               run_end
               ));
        wait_program_end();
        return;
      end
      apb_expect(RDD_REG_STATUS, 32'h614, target_after ? 32'h410 : 32'h400,
                 "STATUS after the dropped request");
      apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "boot self-test result after the drop");
      if (u_model.st_drop_status_checks < 2)
        fail($sformatf(
             "the model checked %0d STATUS reads after the drop", u_model.st_drop_status_checks));

      // A second request finds no part-retired instruction and halts in W+5
      apb_write(RDD_REG_CTRL, 32'h1);
      @(negedge clk);
      request = u_model.st_request_cycle;
      started = cycle;
      while (!core_in[MAIN].halt && cycle - started < 100) @(negedge clk);
      @(negedge clk);
      if (halt_rose[MAIN] != request + 5)
        fail($sformatf(
             "the request after the drop halted the main port in %0d, expected W+5 = %0d",
             halt_rose[MAIN],
             request + 5
             ));
    end else begin
      // The halt and the raises before it
      started = cycle;
      while (!core_in[MAIN].halt && cycle - started < 5000 && !u_model.uncorr_state) @(negedge clk);
      if (!core_in[MAIN].halt) begin
        fail($sformatf(
             "no self-test halt within %0d cycles of the request in %0d", cycle - started, request
             ));
        return;
      end
      @(negedge clk);
      halt_at = halt_rose[MAIN];
      raise_cycles = u_model.st_raise_cycles;
      raises = raise_cycles.size();
      $display("%s: request in %0d, %0d raises of ready (%0d to %0d), halt at the main port in %0d",
               test_name, request, raises, raises > 0 ? raise_cycles[0] : 0,
               raises > 0 ? raise_cycles[$] : 0, halt_at);
      check_raise_cycles(request, raise_cycles);
      if (u_model.st_loose_decisions != 0)
        missed("the recovery target's match counted next to the decision in W+14");
    end

    // The match of a late target counts during the raises, clear of the loose cycles
    if (late_target) begin
      match_m = u_model.st_target_match;
      $display("%s: match in %0d, STATUS %h in W+2 and %h in W+14", test_name, match_m,
               status_early, status_w14);
      if (match_m == RUN_NEVER || match_m < request + 3 || match_m > request + 10) begin
        missed($sformatf(
               "no recovery target's match counted from W+3 to W+10 (W %0d, match %0d)",
               request,
               match_m == RUN_NEVER ? 0 : match_m
               ));
        wait_program_end();
        return;
      end
      if (status_early[4] !== 1'b0 || status_early[2] !== 1'b1)
        fail($sformatf(
             "STATUS reads %h with its setup phase in W+2 = %0d, before the match in %0d",
             status_early,
             request + 2,
             match_m
             ));
      if (status_w14[4] !== 1'b1 || status_w14[2] !== 1'b1)
        fail($sformatf(
             "STATUS reads %h with its setup phase in W+14 = %0d, after the match in %0d",
             status_w14,
             request + 14,
             match_m
             ));
    end

    case (expect_case)
      "fallback", "late_target": begin
        if (u_model.st_fallbacks_due == 0) begin
          missed("the newest record was not continued after the fourth raise with a target");
          wait_program_end();
          return;
        end
        if (raises != 4)
          fail($sformatf("%0d raises of ready before the fallback, expected 4", raises));
        if (halt_at != request + 17)
          fail($sformatf("halt at the main port in %0d, expected W+17 = %0d", halt_at, request + 17
               ));

        // CNT_ROLLBACK holds the fallback from L+2, so a read with its setup phase there sees it
        started = cycle;
        while (u_model.st_start == RUN_NEVER && !u_model.uncorr_state && cycle - started < 2000)
        @(negedge clk);
        start_l = u_model.st_start;
        if (start_l == RUN_NEVER || cycle + 1 > start_l + count_at) begin
          fail("the model found no start cycle L in time for the counter read");
          return;
        end
        while (cycle + 1 < start_l + count_at) @(negedge clk);
        apb_read(RDD_REG_CNT_ROLLBACK, data);
        if (data != (count_at >= 2 ? 1 : 0))
          fail($sformatf(
               "CNT_ROLLBACK reads %0d with its setup phase in L+%0d (L = %0d), expected %0d",
               data,
               count_at,
               start_l,
               count_at >= 2 ? 1 : 0
               ));
        apb_expect(RDD_REG_STATUS, late_target ? 32'h17 : 32'h7, 32'h16,
                   "STATUS in the fallback's rollback");
        if (u_model.st_fallbacks != 1 || u_model.st_fallback_start != start_l)
          fail($sformatf(
               "the model started %0d fallbacks, the last in %0d, for L = %0d",
               u_model.st_fallbacks,
               u_model.st_fallback_start,
               start_l
               ));

        // The rollback resumes E+56 after E = L+2, and the self-test halts again in R+4
        started = cycle;
        while (u_model.roll_phase != 0 && !u_model.uncorr_state && cycle - started < 2000)
        @(negedge clk);
        resume_r = u_model.last_resume_cycle;
        fallback_insns = u_model.last_restore_insns;
        if (resume_r != start_l + 2 + RDD_PAIRS + RDD_CPS_RD_LAT + 5)
          fail($sformatf(
               "the fallback's rollback resumed in %0d, expected %0d",
               resume_r,
               start_l + 2 + RDD_PAIRS + RDD_CPS_RD_LAT + 5
               ));
        while (!(core_in[MAIN].halt && cycle > resume_r) && cycle - started < 4000) @(negedge clk);
        @(negedge clk);
        if (halt_rose[MAIN] != resume_r + 4)
          fail(
              $sformatf(
              "the self-test halted again in %0d, expected R+4 = %0d", halt_rose[MAIN], resume_r + 4
              ));
        $display("%s: L %0d, rollback resumed in %0d at instruction %0d, halt again in %0d",
                 test_name, start_l, resume_r, fallback_insns, halt_rose[MAIN]);
      end
      "bounded": begin
        if (raises != int'(end_at_raise) || halt_at != request + 3 * end_at_raise + 5)
          fail($sformatf(
               "%0d raises and the halt in %0d, expected %0d and W+%0d = %0d",
               raises,
               halt_at,
               end_at_raise,
               3 * end_at_raise + 5,
               request + 3 * end_at_raise + 5
               ));
      end
      default: ;
    endcase

    // The self-test runs and passes
    started = cycle;
    while (u_model.selftest_requested && !u_model.uncorr_state && cycle - started < 20000)
      @(negedge clk);
    if (u_model.selftest_requested) begin
      fail("the requested self-test never resumed the pair");
      return;
    end

    // The cores retire nothing before their restore_ack, so the flip is armed in time
    if (expect_case == "fallback" || late_target)
      corrupt_at[MAIN].push_back(u_model.total_insns + 1);
    apb_expect(RDD_REG_STATUS, 32'h60E, 32'h600, "STATUS after the self-test");
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "self-test result");
`ifdef RDD_TRIPLE
    apb_expect(REG_ST_VOTE, 32'hFFFF, 32'hFFFF, "self-test vote result");
    apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, 32'h0, "resynchronization count");
`endif
    apb_expect(RDD_REG_FAULT, 32'hF, 32'h0, "fault status after the self-test");
    apb_expect(RDD_REG_FIRST_INFO, 32'hFFFF_FFFF, 32'h0, "first record");
    apb_expect(RDD_REG_LAST_INFO, 32'hFFFF_FFFF, 32'h0, "latest record");
    apb_expect(RDD_REG_CNT_MISMATCH, 32'hFFFF_FFFF, 32'h0, "mismatch count");
    apb_expect(RDD_REG_CNT_AFTER, 32'hFFFF_FFFF, 32'h0, "after-effect count");
    apb_expect(RDD_REG_CNT_ROLLBACK, 32'hFFFF_FFFF, u_model.st_fallbacks, "rollback count");
    if (u_fcu.rise_count(0) + u_fcu.rise_count(1) + u_fcu.rise_count(2) != 0)
      fail("a fault output rose for the self-test");

    // A mismatch that rolls back to the fallback's target is recovered
    if (expect_case == "fallback" || late_target) begin
      wait_rollback_done(2);
      if (u_model.rollbacks != 2 || u_model.uncorr_state)
        fail($sformatf(
             "%0d rollbacks%s after a flipped record behind the fallback, expected 2",
             u_model.rollbacks,
             u_model.uncorr_state ? " and uncorrectable" : ""
             ));
      else if (u_model.last_restore_insns != fallback_insns)
        missed($sformatf(
               "the rollback went to instruction %0d, the fallback to %0d",
               u_model.last_restore_insns,
               fallback_insns
               ));
      apb_expect(RDD_REG_FAULT, 32'h3, 32'h1, "fault status after the flipped record");
      apb_expect(RDD_REG_FIRST_INFO, 32'h1F0F, {19'd0, 5'(RDD_SRC_SIG), 4'd0, 4'(RDD_CLS_RECOVERED)
                 }, "first record");
      apb_expect(RDD_REG_CNT_ROLLBACK, 32'hFFFF_FFFF, 32'd2, "rollback count");
      apb_expect(RDD_REG_CNT_MISMATCH, 32'hFFFF_FFFF, 32'd1, "mismatch count");
    end else if (u_model.rollbacks != 0) begin
      fail($sformatf("%0d rollbacks with no fallback", u_model.rollbacks));
    end

    // Both cores end with the program's state, which the model holds too
    wait_program_end();
    differences = run_state_differences("main", g_core[MAIN].u_core.arch,
                                        g_core[MAIN].u_core.last_pc, g_core[MAIN].u_core.final_ok);
    differences += run_state_differences(
        "checker", g_core[CHK].u_core.arch, g_core[CHK].u_core.last_pc, g_core[CHK].u_core.final_ok
    );
`ifdef RDD_TRIPLE
    differences += run_state_differences(
        "third",
        g_core[THIRD].u_core.arch,
        g_core[THIRD].u_core.last_pc,
        g_core[THIRD].u_core.final_ok
    );
`endif
    if (differences != 0)
      fail($sformatf("%0d final entries of the cores differ from the model", differences));
  endtask

  // A core request held at the fabric port until the cycle in which halt rises at the main port,
  // then accepted there. +halt=selftest requests a self-test, and +halt=compare flips +core's
  // halt_ack for one cycle, which starts a rollback, a resynchronization of a trailing core,
  // or with +esc_count=1 the uncorrectable halt. +device holds a device read instead and lets
  // cacheable reads through, and +atomic holds the AW of an atomic or exclusive store and lets
  // released stores through. +gate_latency=N gives the held request's response that latency,
  // and +arrive=high or low names the side of the halt fall on which that response must reach
  // the fabric port.
  task automatic test_halt_accept();
    string halt_kind;
    string arrive;
    string which;
    string held;
    int core;
    int latency;
    bit device;
    bit atomic;
    bit uncorr;
    int unsigned escalation;
    int unsigned open_after;
    bit switched;
    longint unsigned started;
    if (!$value$plusargs("halt=%s", halt_kind)) halt_kind = "selftest";
    if (!$value$plusargs("arrive=%s", arrive)) arrive = "high";
    if (!$value$plusargs("core=%s", which)) which = "chk";
    if (!$value$plusargs("gate_latency=%d", latency)) latency = -1;
    core   = core_number(which);
    device = $test$plusargs("device");
    atomic = $test$plusargs("atomic");
    uncorr = $value$plusargs("esc_count=%d", escalation) && escalation == 1;
    if (!$value$plusargs("open_after=%d", open_after)) open_after = 0;
    start();
    if (uncorr) check_final_state = 0;
    wait_until_recoverable();
`ifndef RDD_TRIPLE
    // The switch back needs the pair in split mode first
    if (halt_kind == "switch" || halt_kind == "switch_back") split_setup();
    if (halt_kind == "switch_back") begin
      switch_to(1, switched);
      if (!switched) return;
    end
`endif
    wait_cycles(200);

    // Hold requests off until one of the kind wanted waits on the port
    u_fabric.gate_latency = latency;
    u_fabric.ar_open = 0;
    u_fabric.aw_open = 0;
    started = cycle;
    if (atomic) begin
      while (!(fab_awvalid && fab_awid != RDD_FAB_ID_STORE) && cycle - started < 40000) begin
        u_fabric.aw_gate = !fab_awvalid;
        @(negedge clk);
      end
      u_fabric.aw_gate = 1;
    end else begin
      while (!(fab_arvalid && (!device || !fab_arcache[1])) && cycle - started < 40000) begin
        u_fabric.ar_gate = !(fab_arvalid && fab_arcache[1]);
        @(negedge clk);
      end
      u_fabric.ar_gate = 1;
    end
    if (!(atomic ? fab_awvalid : fab_arvalid)) begin
      u_fabric.ar_gate = 0;
      u_fabric.aw_gate = 0;
      missed("no core request reached the fabric port");
      return;
    end

    // Open the gate in the cycle halt rises, or +open_after cycles later
    fork
      begin
        while (!core_in[MAIN].halt) @(negedge clk);
        repeat (open_after) @(negedge clk);
        u_fabric.ar_open = 1;
        u_fabric.aw_open = 1;
        @(negedge clk);
        u_fabric.ar_gate = 0;
        u_fabric.aw_gate = 0;
        u_fabric.ar_open = 0;
        u_fabric.aw_open = 0;
      end
    join_none
    if (halt_kind == "selftest") begin
      apb_write(RDD_REG_CTRL, 32'h1);
    end else if (halt_kind == "switch" || halt_kind == "switch_back") begin
      apb_write(RDD_REG_MODE, {31'd0, halt_kind == "switch"});
    end else begin
      @(negedge clk);
      flip[core].halt_ack = 1;
      @(negedge clk);
      flip[core].halt_ack = 0;
    end
    started = cycle;
    while ((u_fabric.ar_gate || u_fabric.aw_gate) && cycle - started < 1000) @(negedge clk);
    if (u_fabric.ar_gate || u_fabric.aw_gate) begin
      u_fabric.ar_gate = 0;
      u_fabric.aw_gate = 0;
      fail("halt never rose");
      return;
    end
    if (u_fabric.gate_accepts != 1 ||
        u_fabric.gate_accept_cycle != halt_rose[MAIN] + longint'(open_after) ||
        u_fabric.gate_accept_write != atomic)
      missed($sformatf("the held request was not accepted in the halt cycle %0d", halt_rose[MAIN]));
    held = atomic ? "atomic or exclusive store" : device ? "device read" : "cacheable read";
    $display("%s: %s id %0d accepted in %0d, halt rose in %0d", test_name, held,
             u_fabric.gate_accept_id, u_fabric.gate_accept_cycle, halt_rose[MAIN]);

    // Its response, while halt is high or after it falls
    started = cycle;
    while (u_fabric.gate_responses == 0 && cycle - started < 5000) @(negedge clk);
    if (u_fabric.gate_responses == 0) begin
      fail("the fabric never gave the held request's response");
      return;
    end
    if (uncorr) begin
      wait_cycles(200);
      if (!u_model.uncorr_state) fail("the pair was never declared uncorrectable");
      if (!core_in[MAIN].halt || !core_in[CHK].halt) fail("cores not halted after uncorrectable");
      if (!fabric_idle || !u_fabric.idle()) fail("fabric port not idle after uncorrectable");
      if (arrive != "high") fail("the halt of an uncorrectable pair never falls");
      return;
    end
    $display("%s: response in %0d, halt fell in %0d", test_name, u_fabric.gate_response_cycle,
             halt_fell[MAIN]);
    if (arrive == "high" && (halt_fell[MAIN] > halt_rose[MAIN] &&
                             u_fabric.gate_response_cycle >= halt_fell[MAIN]))
      missed("the held request's response came after halt fell");
    if (arrive != "high" && !(halt_fell[MAIN] > halt_rose[MAIN] &&
                              u_fabric.gate_response_cycle >= halt_fell[MAIN]))
      missed("the held request's response came while halt was high");

`ifndef RDD_TRIPLE
    if (halt_kind == "switch" || halt_kind == "switch_back") begin
      // The switch resumes, the main core reissues the request, and the pair ends in lockstep
      started = cycle;
      while (u_model.switches < (halt_kind == "switch" ? 1 : 2) && cycle - started < 40000)
      @(negedge clk);
      u_fabric.split_now = halt_kind == "switch";
      check_restore_against_log();
      if ((device || atomic) && !(halt_kind == "switch" && open_after == 0) &&
          u_model.replay_answers == 0) begin
        started = cycle;
        while (u_model.replay_answers == 0 && cycle - started < 40000) @(negedge clk);
      end
      if (halt_kind == "switch") begin
        wait_parked();
        switch_to(0, switched);
        if (!switched) return;
      end
      if ((device || atomic) && u_model.replay_answers == 0)
        fail("the request abandoned at the switch's halt was not answered from the log");

      // The switch back abandons the checker's split program wherever it stands, so its final
      // memory and registers are never reached
      if (halt_kind == "switch_back") split_prog = "";
      split_end(2);
      return;
    end
`endif
    wait_program_end();
    check_final();
    if ((device || atomic) && u_model.replay_answers == 0)
      fail("the request abandoned at the halt was not answered from the log");
    if (halt_kind == "selftest") begin
      if (g_core[MAIN].u_core.selftests != 1) fail("the core saw no self-test resume");
      if (u_model.rollbacks != 0) fail("a rollback ran in a run with a self-test only");
    end else begin
`ifdef RDD_TRIPLE
      if (u_model.rollbacks + u_model.resyncs != 1)
        fail($sformatf(
             "%0d rollbacks and %0d resynchronizations, expected one recovery",
             u_model.rollbacks,
             u_model.resyncs
             ));
      if (core != MAIN && u_model.resyncs != 1) fail("the trailing core was not resynchronized");
`else
      if (u_model.rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", u_model.rollbacks));
`endif
    end
  endtask

  // Core requests loaded into the fabric master in T+1 of a mismatch
  // The interface gives a read's head cycle (A+4 for a checker handshake in A) but not the
  // cycles that the fabric master then takes, so the test measures them first. The fewest
  // cycles from the main core's handshake h to the request's first show at the fabric port, over
  // the first HOLD_SAMPLES requests of the kind, is the lead d. Each try has the checker drive a
  // difference in another group in T = h+d-2, so the request is loaded in T+1 and would show in
  // T+2, the first cycle of the block.
  localparam int HOLD_SAMPLES = 4;
  localparam int HOLD_BEFORE_RESUME = 0;
  localparam int HOLD_RESUMED = 1;
  localparam int HOLD_REISSUED = 2;
  localparam int HOLD_ANSWERED = 3;

  string hold_request = "read";
  bit hold_measure = 0;
  longint unsigned hold_sample_cycle[$];
  logic [RDD_PADDR_W-1:0] hold_sample_addr[$];
  int hold_leads[$];
  longint unsigned hold_shown_cycle = 0;
  bit hold_watch = 0;
  int hold_state = 0;
  logic [RDD_PADDR_W-1:0] hold_addr;
  logic [RDD_CORE_ID_W-1:0] hold_id;
  longint unsigned hold_from;
  longint unsigned hold_reissue;
  int unsigned hold_early = 0;
  int unsigned hold_sent = 0;
  bit hold_ar_busy;
  bit hold_aw_busy;

  function automatic bit hold_write();
    return hold_request == "atomic" || hold_request == "excl";
  endfunction

  // A request of the wanted kind on a core request channel
  function automatic bit hold_kind_matches(bit write, logic [3:0] cache, logic lock,
                                           logic [RDD_AXI_USER_W-1:0] user);
    case (hold_request)
      "read":   return !write && cache[1];
      "device": return !write && !cache[1];
      "atomic": return write && user != RDD_AMO_NONE;
      default:  return write && user == RDD_AMO_NONE && lock;
    endcase
  endfunction

  function automatic bit hold_main_handshake();
    if (core_in[MAIN].halt) return 0;
    if (hold_write())
      return model_out[MAIN].awvalid && core_in[MAIN].awready && hold_kind_matches(
          1, model_out[MAIN].awcache, model_out[MAIN].awlock, model_out[MAIN].awuser
      );
    return model_out[MAIN].arvalid && core_in[MAIN].arready && hold_kind_matches(
        0, model_out[MAIN].arcache, model_out[MAIN].arlock, '0
    );
  endfunction

  function automatic logic [RDD_PADDR_W-1:0] hold_main_addr();
    return hold_write() ? model_out[MAIN].awaddr : model_out[MAIN].araddr;
  endfunction

  // Leads of the first requests of the kind, then the held request's shows at the fabric port:
  // before the resume, and from its reissue at the main port to the main core's response
  always @(posedge clk) begin
    bit shown;
    logic [RDD_PADDR_W-1:0] shown_addr;
    logic [RDD_FAB_ID_W-1:0] shown_id;
    if (hold_write()) begin
      shown = fab_awvalid && !hold_aw_busy && !fab_awid[RDD_FAB_ID_W-1] &&
          hold_kind_matches(1, fab_awcache, fab_awlock, fab_awuser);
      shown_addr = fab_awaddr;
      shown_id = fab_awid;
    end else begin
      shown = fab_arvalid && !hold_ar_busy && hold_kind_matches(0, fab_arcache, fab_arlock, '0);
      shown_addr = fab_araddr;
      shown_id = fab_arid;
    end
    if (rst_n && shown) hold_shown_cycle = cycle;
    if (rst_n && hold_measure) begin
      if (core_in[MAIN].halt) begin
        hold_sample_cycle.delete();
        hold_sample_addr.delete();
      end
      if (shown && hold_sample_cycle.size() > 0 && shown_addr == hold_sample_addr[0]) begin
        hold_leads.push_back(int'(cycle - hold_sample_cycle.pop_front()));
        void'(hold_sample_addr.pop_front());
      end
      if (hold_main_handshake()) begin
        hold_sample_cycle.push_back(cycle);
        hold_sample_addr.push_back(hold_main_addr());
      end
    end
    if (rst_n && hold_watch && cycle >= hold_from) begin
      shown = shown && shown_addr == hold_addr && shown_id == {1'b0, hold_id};
      if (shown && hold_state == HOLD_BEFORE_RESUME) begin
        hold_early++;
        $display("%s: the held request to 0x%0h shows at the fabric port in cycle %0d", test_name,
                 hold_addr, cycle);
      end
      if (shown && hold_state == HOLD_REISSUED) hold_sent++;
      if (hold_state == HOLD_BEFORE_RESUME && core_in[MAIN].resume) begin
        hold_state = HOLD_RESUMED;
      end else if (hold_state == HOLD_RESUMED && hold_main_handshake() &&
                   hold_main_addr() == hold_addr) begin
        hold_state   = HOLD_REISSUED;
        hold_reissue = cycle;
      end else if (hold_state == HOLD_REISSUED) begin
        if (hold_write() ? core_in[MAIN].bvalid && core_out[MAIN].bready &&
                core_in[MAIN].bid == hold_id :
                core_in[MAIN].rvalid && core_out[MAIN].rready && core_in[MAIN].rlast &&
                core_in[MAIN].rid == hold_id)
          hold_state = HOLD_ANSWERED;
      end
    end
    hold_ar_busy <= rst_n && fab_arvalid && !fab_arready;
    hold_aw_busy <= rst_n && fab_awvalid && !fab_awready;
  end

  // The compared read of checker handshake a may be loaded in s by the head rule: every older
  // compared read already shown, and no buffered store of its line or fence holding it in its
  // head cycle or in s. Called in s+1, when the model has taken the port up to s.
  function automatic bit hold_read_due(longint unsigned a, longint unsigned s);
    int index;
    logic [RDD_LINE_W-1:0] line;
    index = -1;
    foreach (u_model.read_queue[i])
    if (index < 0 && u_model.read_queue[i].handshake == a && u_model.read_queue[i].addr == hold_addr)
      index = i;
    if (index < 0 || u_model.read_queue[index].sent) return 0;
    for (int i = 0; i < index; i++) if (!u_model.read_queue[i].sent) return 0;
    if (!u_model.read_queue[index].cache[1]) return 1;
    line = hold_addr[RDD_PADDR_W-1:RDD_LINE_LSB];
    foreach (u_model.stores[j]) begin
      if (u_model.stores[j].acked && u_model.stores[j].ack_cycle + 1 < a + 4) continue;
      if (u_model.stores[j].gran[RDD_GRAN_W-1:RDD_LINE_LSB-RDD_GRAN_LSB] == line &&
          u_model.stores[j].retire_cycle + 1 <= s)
        return 0;
      if (u_model.fence_seen && u_model.fence_cycle < a - LAG &&
          u_model.stores[j].seq <= u_model.fence_mark)
        return 0;
    end
    return 1;
  endfunction

  // The compared atomic or exclusive store of checker handshake a is the oldest one waiting
  function automatic bit hold_write_due(longint unsigned a);
    return u_model.chk_aw_queue.size() > 0 && u_model.chk_aw_queue[0].cycle == a &&
        u_model.chk_aw_queue[0].addr == hold_addr;
  endfunction

  // A device read, atomic or exclusive store may go out: target at the boundary before it,
  // every store acknowledged, no core request outstanding and no logged answer waiting
  function automatic bit hold_special_free();
    if (u_model.fab_core_outstanding != 0 || u_model.special_outstanding) return 0;
    if (u_model.unacked_stores() != 0) return 0;
    foreach (u_model.replay_log[i]) if (!u_model.replay_log[i].retired) return 0;
    return u_model.at_boundary_target();
  endfunction

  function automatic bit hold_target_fresh();
    if (!u_model.last_rollback_valid) return 1;
    return u_model.ivl[u_model.target_id].insns != u_model.ivl[u_model.last_rollback_target].insns;
  endfunction

  function automatic bit hold_group_live(int group);
    case (group)
      RDD_GRP_RESP: return core_in[CHK].rvalid;
      RDD_GRP_RET: return model_out[CHK].ret_valid != 0 && core_in[CHK].ret_ready;
      RDD_GRP_INV: return core_in[CHK].inv_valid;
      default: return group == RDD_GRP_ACK;
    endcase
  endfunction

  function automatic void hold_flip(int group, bit on);
    case (group)
      RDD_GRP_RESP: flip[CHK].rready = on;
      RDD_GRP_RET: flip[CHK].ret_valid = on ? model_out[CHK].ret_valid : '0;
      RDD_GRP_INV: flip[CHK].inv_ready = on;
      default: flip[CHK].halt_ack = on;
    endcase
  endfunction

  task automatic test_request_hold();
    int group;
    int lead;
    int unsigned tries;
    int unsigned planted;
    bit reached;
    longint unsigned started;
    void'($value$plusargs("request=%s", hold_request));
    if (!$value$plusargs("group=%d", group)) group = RDD_GRP_ACK;
    if (!$value$plusargs("tries=%d", tries)) tries = 40;
    if (group == RDD_GRP_INV) begin
      for (int line = 0; line < 64; line++)
      u_fabric.inv_lines.push_back(40'(64'h8000_0000 + 64 * line) >> RDD_LINE_LSB);
      u_fabric.inv_pct = 30;
    end
    start();
    wait_until_recoverable();

    // Lead of an unhindered request
    hold_measure = 1;
    started = cycle;
    while (hold_leads.size() < HOLD_SAMPLES && !(&core_done) && cycle - started < 100000)
      @(negedge clk);
    hold_measure = 0;
    if (hold_leads.size() < HOLD_SAMPLES) begin
      fail($sformatf(
           "only %0d %s requests reached the fabric port to measure their lead",
           hold_leads.size(),
           hold_request
           ));
      return;
    end
    lead = hold_leads.min() [0];
    begin
      string leads;
      leads = "";
      foreach (hold_leads[i]) leads = {leads, $sformatf(" %0d", hold_leads[i])};
      $display("%s: leads of the first %s requests:%s, %0d cycles taken", test_name, hold_request,
               leads, lead);
    end
    if (lead < LAG + 2) begin
      fail($sformatf(
           "a %s request showed %0d cycles after its main handshake, too early to place a mismatch before it",
           hold_request,
           lead
           ));
      return;
    end

    reached = 0;
    planted = 0;
    while (!reached && planted < tries && !(&core_done) && !u_model.uncorr_state) begin
      longint unsigned handshake;
      longint unsigned t;
      longint unsigned head;
      bit live;
      bit port_free;
      bit due;
      bit free;
      bit classified;
      string note;

      @(negedge clk);
      if (u_model.roll_phase != 0 || !u_model.target_recoverable() || !hold_target_fresh() ||
          !hold_main_handshake())
        continue;
      handshake = cycle;
      hold_addr = hold_main_addr();
      hold_id = hold_write() ? model_out[MAIN].awid : model_out[MAIN].arid;
      t = handshake + lead - 2;
      head = handshake + LAG + 4;
      live = 0;
      free = 0;
      port_free = 0;
      due = 0;

      // A special request must be free by its head cycle, which the model has taken in head+1
      while (cycle < t + 2) begin
        @(negedge clk);
        if (cycle == ((head + 1 < t + 1) ? head + 1 : t + 1))
          free = hold_request == "read" || hold_special_free();
        if (cycle == t) begin
          live = u_model.roll_phase == 0 && hold_group_live(group);
          if (live) hold_flip(group, 1);
        end
        if (cycle == t + 1) begin
          hold_flip(group, 0);
          port_free = hold_write() ? !(fab_awvalid && !fab_awready) :
              !(fab_arvalid && !fab_arready);
        end
      end
      if (!live) continue;
      planted++;
      due = hold_shown_cycle < handshake &&
          (hold_write() ? hold_write_due(handshake + LAG) : hold_read_due(handshake + LAG, t + 1));
      if (due && free && port_free) begin
        hold_from  = t + 2;
        hold_state = HOLD_BEFORE_RESUME;
        hold_early = 0;
        hold_sent  = 0;
        hold_watch = 1;
      end
      @(negedge clk);
      @(negedge clk);
      classified = u_model.block_cycle == t + 2;
      reached = due && free && port_free && classified;
      note = due ? "due in T+1" : "not due in T+1";
      if (!free) note = {note, ", held by the special rules"};
      if (!port_free) note = {note, ", port busy in T+1"};
      note = {note, classified ? ", classified in T+2" : ", not classified in T+2"};
      $display("%s: try %0d, %s to 0x%0h id %0d at the main port in %0d, T %0d: %s", test_name,
               planted, hold_request, hold_addr, hold_id, handshake, t, note);
      if (!reached) hold_watch = 0;
      wait_rollback_done(planted, 400000);
      if (u_model.uncorr_state) begin
        fail("a mismatch was declared uncorrectable");
        return;
      end
    end
    if (planted == 0) begin
      fail($sformatf(
           "no %s request met a live %0d group after the first target", hold_request, group));
      return;
    end
    if (!reached) begin
      missed($sformatf(
             "no %s request was due for the fabric port in T+1 in %0d tries", hold_request, planted
             ));
      wait_program_end();
      return;
    end

    // The held request never shows before the resume, and its reissue reaches the fabric once
    started = cycle;
    while (hold_state != HOLD_ANSWERED && cycle - started < 20000 && !(&core_done)) @(negedge clk);
    hold_watch = 0;
    if (hold_early != 0)
      fail($sformatf(
           "the held request showed at the fabric port %0d times before the resume", hold_early));
    if (hold_state != HOLD_ANSWERED)
      fail($sformatf(
           "the main core never reissued the held request or got no answer (step %0d)", hold_state
           ));
    else if (hold_sent != 1)
      fail($sformatf(
           "the reissue of cycle %0d reached the fabric port %0d times", hold_reissue, hold_sent));
    wait_program_end();
    check_final();
    if (u_model.rollbacks != planted)
      fail($sformatf("%0d rollbacks, expected %0d", u_model.rollbacks, planted));
    apb_expect(RDD_REG_FIRST_INFO, 32'h1F0F, {19'd0, 5'(group), 4'd0, RDD_CLS_RECOVERED},
               "first error record");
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
    if (core_in[MAIN].ret_ready || core_in[CHK].ret_ready || core_in[MAIN].arready || core_in[MAIN].awready || core_in[MAIN].wready ||
        fab_bready || fab_rready || fab_inv_ready || pready || !core_in[MAIN].halt || !core_in[CHK].halt ||
        fab_arvalid || fab_awvalid || fab_wvalid)
      fail("a ready or valid is high, or halt low, in reset");
`ifdef RDD_TRIPLE
    if (core_in[THIRD].ret_ready || core_in[THIRD].arready || core_in[THIRD].awready ||
        core_in[THIRD].wready || !core_in[THIRD].halt)
      fail("a third core ready is high, or its halt low, in reset");
    g_core[THIRD].u_core.seed = g_core[MAIN].u_core.seed;
`endif
    // The core models draw their retire rates from one seed, which must restart equal
    g_core[CHK].u_core.seed = g_core[MAIN].u_core.seed;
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
        while (!(core_done[MAIN] && core_done[CHK])) begin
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
    if (g_core[MAIN].u_core.irq_changes == 0) fail("the core saw no interrupt change");
  endtask

  // Held read behind the store of a merged interval (reduced build). The synthetic stream puts a
  // store to a line of its own, then records without stores, then a load of that line. When the
  // store's interval lost its checkpoint to a short pool, its match moves no target, and the load
  // waits with no store in the open interval. A close of the open interval must still come, and
  // its match must release the store and then the read.
  function automatic bit short_dropped(int interval);
    return u_model.ivl.exists(interval) && u_model.ivl[interval].drop_kind == u_model.DROP_SHORT;
  endfunction

  task automatic test_held_merged();
    int period;
    int base;
    int key;
    int a;
    int reached;
    int skipped;
    longint unsigned hold;
    longint unsigned close_cycle;
    longint unsigned release_cycle;
    longint unsigned fabric_cycle;
    longint unsigned done_cycle;
    longint unsigned limit;
    int unsigned held_before;
    int unsigned idle_before;
    int unsigned loads;
    int handshakes;
    logic [RDD_PADDR_W-1:0] line;
    bit found;
    bit empty;
    string how;
    if (!$value$plusargs("probe_period=%d", period) || period <= 0) begin
      fail("give +probe_period");
      return;
    end
    if (!$value$plusargs("probe_base=%d", base)) base = 400;
    reached = 0;
    skipped = 0;
    start();
    handshakes = g_core[MAIN].u_core.probe_handshakes;
    while (!(core_done[MAIN] && core_done[CHK]) && !u_model.uncorr_state &&
           cycle < timeout_cycles) begin
      @(negedge clk);
      if (g_core[MAIN].u_core.probe_handshakes == handshakes) continue;
      handshakes = g_core[MAIN].u_core.probe_handshakes;
      hold = cycle;
      key = (g_core[MAIN].u_core.synthetic_done - base) / period;
      line = 40'h00_9000_0000 + RDD_PADDR_W'(key) * 64;
      held_before = u_model.held_closes;
      idle_before = u_model.idle_predicted;
      loads = g_core[MAIN].u_core.probe_loads;
      repeat (2) @(negedge clk);

      // The case: the store's interval matched without a checkpoint and the open one has no store
      found = 0;
      a = -1;
      foreach (u_model.stores[i])
      if (u_model.stores[i].gran == line[RDD_PADDR_W-1:RDD_GRAN_LSB] && !u_model.stores[i].acked) begin
        found = 1;
        a = u_model.stores[i].interval;
      end
      if (!found || u_model.open_id != a + 1 || u_model.open_stores != 0 ||
          u_model.ivl[a].result != 1 || !short_dropped(
              a
          )) begin
        if (skipped < 12)
          $display(
              "held_merged: probe %0d outside the case (store %0s, interval %0d, open %0d with %0d stores, dropped %0b)",
              key,
              found ? "buffered" : "gone",
              a,
              u_model.open_id,
              u_model.open_stores,
              short_dropped(
                  a
              )
          );
        skipped++;
        continue;
      end

      // Close of the open interval, its match, the store's release and the read
      close_cycle = 0;
      release_cycle = 0;
      fabric_cycle = 0;
      done_cycle = 0;
      empty = 0;
      limit = cycle + 4 * 64 + 2000;
      while (done_cycle == 0 && cycle < limit && !u_model.uncorr_state) begin
        if (close_cycle == 0 && u_model.open_id > a + 1) begin
          close_cycle = cycle;
          empty = u_model.ivl[a+1].empty_close;
        end
        if (fab_awvalid && fab_awready && fab_awid == RDD_FAB_ID_STORE &&
            fab_awaddr[RDD_PADDR_W-1:RDD_GRAN_LSB] == line[RDD_PADDR_W-1:RDD_GRAN_LSB])
          release_cycle = cycle;
        if (fab_arvalid && fab_arready && !fab_arid[RDD_FAB_ID_W-1] &&
            fab_araddr[RDD_PADDR_W-1:RDD_LINE_LSB] == line[RDD_PADDR_W-1:RDD_LINE_LSB])
          fabric_cycle = cycle;
        if (g_core[MAIN].u_core.probe_loads != loads) done_cycle = cycle;
        @(negedge clk);
      end
      if (done_cycle == 0) begin
        fail($sformatf("probe %0d: read held from cycle %0d never completed", key, hold));
        break;
      end
      how = (u_model.held_closes != held_before) ? "held-read" :
          (u_model.idle_predicted != idle_before) ? "idle" : "other";
      $display(
          "held_merged: probe %0d store in interval %0d (dropped), read held at %0d, %s close of %0d at %0d (%s), match at %0d, store out at %0d, read out at %0d, %0d cycles held",
          key, a, hold, empty ? "unmarked" : "marked", a + 1, close_cycle, how, u_model.ivl.exists(
          a + 1) ? u_model.ivl[a+1].result_cycle : 0, release_cycle, fabric_cycle,
          fabric_cycle - hold);
      if (close_cycle == 0 || fabric_cycle < close_cycle || release_cycle == 0 ||
          fabric_cycle < release_cycle)
        fail($sformatf(
             "probe %0d: the read left before the close and release that should free it", key));
      else if (!empty) skipped++;
      else if (!u_model.ivl.exists(
              a + 1
          ) || u_model.ivl[a+1].result != 1 || u_model.ivl[a+1].result_cycle > release_cycle)
        fail($sformatf("probe %0d: store released without the match of interval %0d", key, a + 1));
      else reached++;
    end
    wait_program_end();
    wait_cycles(40);
    $display(
        "held_merged: %0d cases reached, %0d probes outside the case, %0d short-pool drops, %0d probe loads",
        reached, skipped, u_model.short_drops, g_core[MAIN].u_core.probe_loads);
    if (reached == 0) missed("no held read behind a dropped checkpoint's store was reached");
  endtask

  // Held read or doorbell store behind the store of an interval whose checkpoint was dropped,
  // with an open interval that holds no store. Only a close that looks past the dropped
  // checkpoint frees the store: a held-read close for the load, an idle close for the
  // doorbell. The streams write no register, so retirement never has to wait for slots, and
  // the test fails if retirement ready falls at all. With RESERVE 1 the reduced build drops a
  // checkpoint that closes while records still retire, even though the pool holds no slot,
  // and that is what puts the store behind a dropped checkpoint here.
  int unsigned ready_low_cycles;
  bit ready_watch = 0;

  always @(posedge clk)
    if (ready_watch && u_model.boot_done && !core_in[MAIN].halt && !core_in[MAIN].ret_ready)
      ready_low_cycles++;

  // Interval of the oldest unacknowledged buffered store to a granule, -1 if none
  function automatic int store_interval(logic [RDD_PADDR_W-1:0] addr);
    foreach (u_model.stores[i])
    if (u_model.stores[i].gran == addr[RDD_PADDR_W-1:RDD_GRAN_LSB] && !u_model.stores[i].acked)
      return u_model.stores[i].interval;
    return -1;
  endfunction

  function automatic bit fabric_store_to(logic [RDD_PADDR_W-1:0] addr);
    return fab_awvalid && fab_awready && fab_awid == RDD_FAB_ID_STORE &&
        fab_awaddr[RDD_PADDR_W-1:RDD_GRAN_LSB] == addr[RDD_PADDR_W-1:RDD_GRAN_LSB];
  endfunction

  // The store's interval matched after its checkpoint was dropped, and the open interval
  // right after it holds no store
  function automatic bit behind_dropped(int interval);
    return interval >= 0 && u_model.ivl.exists(interval) && !u_model.ivl[interval].kept &&
        u_model.ivl[interval].result == 1 && u_model.open_id == interval + 1 &&
        u_model.open_stores == 0;
  endfunction

  task automatic case_stream_start();
    if (g_core[MAIN].u_core.case_stream == "") begin
      fail("give +case_stream");
      return;
    end
    start();
    ready_low_cycles = 0;
    ready_watch = 1;
  endtask

  task automatic case_stream_end(int reached, int outside, string what);
    logic [31:0] victims;
    if (failures == 0) wait_program_end();
    ready_watch = 0;
    wait_cycles(40);
    apb_read(RDD_REG_CNT_VICTIM, victims);
    $display(
        "%s: %0d cases reached, %0d outside the case, %0d drops (%0d predicted), %0d cycles with retirement ready low",
        test_name, reached, outside, victims, u_model.short_drops, ready_low_cycles);
    if (reached == 0)
      missed($sformatf("no %s behind a dropped checkpoint's store was reached", what));
    if (ready_low_cycles != 0)
      fail($sformatf("retirement ready was low in %0d cycles outside a halt", ready_low_cycles));
    if (u_model.stall_closes != 0)
      fail($sformatf(
           "%0d slot-stall closes in a stream that must never stall for slots", u_model.stall_closes
           ));
  endtask

  task automatic test_held_dropped();
    int handshakes;
    int number;
    int a;
    int reached;
    int outside;
    int unsigned held_before;
    int unsigned loads;
    longint unsigned hold;
    longint unsigned close_cycle;
    longint unsigned release_cycle;
    longint unsigned fabric_cycle;
    longint unsigned done_cycle;
    longint unsigned limit;
    logic [RDD_PADDR_W-1:0] line;
    reached = 0;
    outside = 0;
    case_stream_start();
    handshakes = g_core[MAIN].u_core.probe_handshakes;
    while (!(core_done[MAIN] && core_done[CHK]) && !u_model.uncorr_state &&
           cycle < timeout_cycles) begin
      @(negedge clk);
      if (g_core[MAIN].u_core.probe_handshakes == handshakes) continue;
      handshakes = g_core[MAIN].u_core.probe_handshakes;
      hold = cycle;
      number = g_core[MAIN].u_core.synthetic_done;
      line = g_core[MAIN].u_core.probe_line;
      held_before = u_model.held_closes;
      loads = g_core[MAIN].u_core.probe_loads;

      // The checker's copy is compared and the drop counted before we look
      repeat (3) @(negedge clk);
      a = store_interval(line);
      if (!behind_dropped(a)) begin
        outside++;
        continue;
      end

      // Held-read close of the open interval, its match, the store's release, then the read
      close_cycle = 0;
      release_cycle = 0;
      fabric_cycle = 0;
      done_cycle = 0;
      limit = cycle + 400;
      while (done_cycle == 0 && cycle < limit && !u_model.uncorr_state) begin
        if (close_cycle == 0 && u_model.open_id > a + 1) close_cycle = cycle;
        if (fabric_store_to(line)) release_cycle = cycle;
        if (fab_arvalid && fab_arready && !fab_arid[RDD_FAB_ID_W-1] &&
            fab_araddr[RDD_PADDR_W-1:RDD_LINE_LSB] == line[RDD_PADDR_W-1:RDD_LINE_LSB])
          fabric_cycle = cycle;
        if (g_core[MAIN].u_core.probe_loads != loads) done_cycle = cycle;
        @(negedge clk);
      end
      $display(
          "%s: load %0d held at %0d behind interval %0d (dropped), close of %0d at %0d, store out at %0d, read out at %0d, load retired at %0d",
          test_name, number, hold, a, a + 1, close_cycle, release_cycle, fabric_cycle, done_cycle);
      if (done_cycle == 0) begin
        fail($sformatf("read of 0x%0h held from cycle %0d never completed", line, hold));
        break;
      end
      if (close_cycle == 0 || !u_model.ivl.exists(
              a + 1
          ) || !u_model.ivl[a+1].empty_close || u_model.held_closes == held_before)
        fail($sformatf("read held from cycle %0d was not freed by a held-read close", hold));
      else if (u_model.ivl[a+1].result != 1 || release_cycle == 0 ||
               u_model.ivl[a+1].result_cycle > release_cycle || fabric_cycle < release_cycle)
        fail($sformatf(
             "read of 0x%0h left without the match of interval %0d and the release", line, a + 1));
      else reached++;
    end
    case_stream_end(reached, outside, "held read");
  endtask

  task automatic test_doorbell_dropped();
    int pauses;
    int a;
    int reached;
    int outside;
    int unsigned idle_before;
    longint unsigned rung;
    longint unsigned close_cycle;
    longint unsigned release_cycle;
    logic [RDD_PADDR_W-1:0] addr;
    reached = 0;
    outside = 0;
    case_stream_start();
    pauses = g_core[MAIN].u_core.case_pauses;
    while (!(core_done[MAIN] && core_done[CHK]) && !u_model.uncorr_state &&
           cycle < timeout_cycles) begin
      @(negedge clk);
      if (g_core[MAIN].u_core.case_pauses == pauses) continue;
      pauses = g_core[MAIN].u_core.case_pauses;
      rung = cycle;
      addr = g_core[MAIN].u_core.last_store;
      idle_before = u_model.idle_predicted;

      // The doorbell's interval is compared and the drop counted before we look
      repeat (12) @(negedge clk);
      a = store_interval(addr);
      if (!behind_dropped(a)) begin
        outside++;
        continue;
      end

      // Idle close of the open interval and the release, while the core still waits
      close_cycle   = 0;
      release_cycle = 0;
      while (release_cycle == 0 && g_core[MAIN].u_core.case_wait > 0 && !u_model.uncorr_state) begin
        if (close_cycle == 0 && u_model.open_id > a + 1) close_cycle = cycle;
        if (fabric_store_to(addr)) release_cycle = cycle;
        @(negedge clk);
      end
      $display(
          "%s: doorbell to 0x%0h, core waits from %0d behind interval %0d (dropped), close of %0d at %0d, store out at %0d",
          test_name, addr, rung, a, a + 1, close_cycle, release_cycle);
      if (release_cycle == 0) begin
        fail($sformatf(
             "doorbell store to 0x%0h of cycle %0d did not leave while the core waited", addr, rung
             ));
        break;
      end
      if (close_cycle == 0 || !u_model.ivl.exists(
              a + 1
          ) || !u_model.ivl[a+1].empty_close || u_model.idle_predicted == idle_before)
        fail($sformatf("doorbell store of cycle %0d was not freed by an idle close", rung));
      else if (u_model.ivl[a+1].result != 1 || u_model.ivl[a+1].result_cycle > release_cycle)
        fail($sformatf("doorbell store left without the match of interval %0d", a + 1));
      else reached++;
    end
    case_stream_end(reached, outside, "doorbell store");
  endtask

  // Drop cases chosen by +open_case: count (a close behind a mismatch finds two pending
  // intervals, one of them dropped by the short pool), rows (a close in the cycle of a dropped
  // checkpoint's match still finds both rows in use), both on the fence stream, and lead
  // (short-pool drops from reset, before any target). +at corrupts one checker instruction.
  task automatic test_open_case();
    string which;
    longint unsigned at;
    int unsigned reached;
    if (!$value$plusargs("open_case=%s", which)) which = "";
    if (which != "count" && which != "rows" && which != "lead") begin
      fail("give +open_case=count, rows or lead");
      return;
    end
    if (which != "lead" && g_core[MAIN].u_core.case_stream != "fence") begin
      fail("give +case_stream=fence");
      return;
    end
    start();
    if ($value$plusargs("at=%d", at)) begin
      corrupt_at[CHK].push_back(at);
      wait_rollback_done(1, 400000);
      if (u_model.uncorr_state) fail("the mismatch was declared uncorrectable");
    end
    wait_program_end();
    wait_cycles(40);

    case (which)
      "count": reached = u_model.full_count_only;
      "rows":  reached = u_model.full_at_match;
      default: reached = u_model.lead_untargeted;
    endcase
    $display(
        "%s: %0d closes full by pending count only, %0d full at a match, %0d drops stopped by the lead before any target, %0d back-to-back closes at most",
        test_name, u_model.full_count_only, u_model.full_at_match, u_model.lead_untargeted,
        u_model.close_run_max);
    if (reached == 0) missed($sformatf("the %s case was never reached", which));
  endtask

  // Store-watermark close in the cycle the previous interval's mismatch is classified. Each
  // segment of the watermark stream is +case_len records and then four stores. A compare
  // counts in T+2 and a close in T-1, so the two meet when the fourth store retires on the main
  // port three cycles after the last record of the interval before. We corrupt one checker
  // record of the length-closed interval of segment +at_period. The stores hold retirement
  // ready low until they are released, and the records that retire before it falls are cut off
  // by a stall close, so +case_len covers those records as well as IVL_LEN. With every entry
  // written (+case_sweep=7f) ready also falls one cycle in three, the four stores fill the three
  // cycles with one bubble and the mismatch is recovered. With two entries (+case_sweep=3)
  // there is no recovery target, two records a cycle retire, two plain records fill the gap and
  // the mismatch is uncorrectable.
  longint unsigned watermark_pc;
  longint unsigned watermark_retire;
  logic [1:0] watermark_close;
  logic [RDD_XLEN-1:0] watermark_close_pc;

  always @(posedge clk) begin
    if (watermark_pc != 0 && watermark_retire == 0 && core_in[MAIN].ret_ready)
      for (int lane = 0; lane < 2; lane++)
      if (core_out[MAIN].ret_valid[lane] &&
          core_out[MAIN].ret_pc[lane*RDD_XLEN+:RDD_XLEN] == watermark_pc)
        watermark_retire = cycle;

    // The design's close that counts in the classification cycle, seen with the checker's
    // record one cycle later
    if (u_model.mismatch_effective != 0 && cycle == u_model.mismatch_effective + 1) begin
      watermark_close = design_close;
      watermark_close_pc = core_out[CHK].ret_pc[RDD_XLEN+:RDD_XLEN];
    end
  end

  task automatic test_watermark_at_mismatch();
    int length;
    int stores;
    int at_period;
    int first;
    int x;
    int pair;
    int ivl_len;
    longint unsigned effective;
    longint unsigned y_close;
    longint unsigned y_insns;
    longint unsigned y_pc;
    longint rise;
    int unsigned y_stores;
    bit y_seen;
    bit y_marked;
    bit recovered;
    logic [31:0] count;
    if (g_core[MAIN].u_core.case_stream != "watermark") begin
      fail("give +case_stream=watermark");
      return;
    end
    if (!$value$plusargs("at_period=%d", at_period)) at_period = 4;
    length = g_core[MAIN].u_core.case_len;
    stores = g_core[MAIN].u_core.case_stores;
    first = at_period * (length + stores);
    watermark_pc = stream_pc(first + length + stores);
    watermark_retire = 0;
    watermark_close = RDD_CLOSE_NONE;
    watermark_close_pc = '0;
    start();
    ivl_len = int'(u_model.cfg_ivl_len);
    if (stores != RDD_VSB_CLOSE_STORES || length < ivl_len || length + stores >= 2 * ivl_len)
      fail("the stream does not fit IVL_LEN and the store watermark");

    // Segment record IVL_LEN - 1, counted from 1 as instructions are, which the length-closed
    // interval holds however many records the stall close cut off before it
    corrupt_at[CHK].push_back(first + ivl_len);

    // The model's classification cycle of the mismatch and its close of the next interval
    x = -1;
    y_seen = 0;
    while (!y_seen && !(core_done[MAIN] && core_done[CHK]) && cycle < timeout_cycles) begin
      @(negedge clk);
      if (x < 0 && u_model.mismatches != 0) begin
        foreach (u_model.ivl[id]) if (x < 0 && u_model.ivl[id].result == 2) x = id;
        if (x < 0) begin
          fail("the model classified a mismatch but holds no mismatched interval");
          return;
        end
        effective = u_model.mismatch_effective;
      end
      if (x >= 0 && u_model.ivl.exists(x + 1)) begin
        y_seen = 1;
        y_close = u_model.ivl[x+1].count_cycle;
        y_insns = u_model.ivl[x+1].insns - u_model.ivl[x].insns;
        y_stores = u_model.ivl[x+1].stores;
        y_pc = u_model.ivl[x+1].state[RDD_PC_ENTRY];
        y_marked = !u_model.ivl[x+1].empty_close && !u_model.ivl[x+1].boundary;
      end
      if (x >= 0 && cycle > effective + 8) break;
    end
    if (x < 0) begin
      fail("no signature mismatch happened");
      return;
    end
    recovered = !u_model.uncorr_state;
    pair = recovered ? 0 : 1;
    wait_cycles(200);
    rise = u_fcu.last_rise(pair);
    $display("watermark: interval %0d mismatch classified in cycle %0d as %s", x, effective,
             recovered ? "recovered" : "uncorrectable");
    if (y_seen)
      $display(
          "watermark: interval %0d close counted in cycle %0d after %0d instructions and %0d stores, pc %h",
          x + 1,
          y_close,
          y_insns,
          y_stores,
          y_pc
      );
    $display("watermark: fourth store retired on the main port in cycle %0d, fault output in %0d",
             watermark_retire, rise);

    // The coincidence: the design's close after the checker's fourth store counts in the cycle
    // the model classifies, and the fault output rises in T+3 of the interval before, which is
    // the cycle the checker's fourth store is on its port
    $display("watermark: design close %0d after pc %h counted in the classification cycle",
             watermark_close, watermark_close_pc);

    // Whether the stream met the mismatch is decided from the stimulus and the model alone: the
    // fourth store must retire on the main port in the cycle before the classification. When it
    // does not (another seed changes the retire rates), the close checks below cannot apply and
    // the run is reported as a missed case, while the model and outcome checks still run.
    if (watermark_retire == 0 || longint'(watermark_retire) + 1 != longint'(effective))
      missed($sformatf(
             "fourth store retired in cycle %0d, the mismatch was classified in %0d",
             watermark_retire,
             effective
             ));
    else begin
      if (watermark_close != RDD_CLOSE_L1 || watermark_close_pc != watermark_pc)
        fail($sformatf("no close after the segment's fourth store counted in cycle %0d", effective
             ));
      if (rise != longint'(watermark_retire) + 2)
        fail($sformatf(
             "fault output in cycle %0d, the watermark store retired in %0d", rise, watermark_retire
             ));

      // The model stops following the main stream at an uncorrectable classification, so only a
      // recoverable one leaves its prediction of the close
      if (recovered && !y_seen)
        fail($sformatf("the model closed no interval after %0d by cycle %0d", x, effective));
      if (recovered && y_seen) begin
        if (y_close != effective)
          fail($sformatf(
               "interval %0d closed in cycle %0d, the mismatch was classified in %0d",
               x + 1,
               y_close,
               effective
               ));
        if (!y_marked || y_stores != stores || y_insns != stores || y_pc != watermark_pc)
          fail($sformatf("interval %0d was not closed by the segment's store watermark", x + 1));
      end
    end

    // Outcome
    if (u_fcu.rise_count(pair) != 1 || u_fcu.rise_count(1 - pair) != 0)
      fail("the fault outputs do not show exactly the predicted class");
    if (recovered) begin
      if (u_model.last_retire_to_halt != 4)
        fail($sformatf(
             "halt rose %0d cycles after the checker's last retire", u_model.last_retire_to_halt));
      wait_program_end();
      if (u_model.rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", u_model.rollbacks));
      if (!g_core[MAIN].u_core.final_ok || !g_core[CHK].u_core.final_ok)
        fail("final registers differ from the stream");
      apb_read(RDD_REG_CNT_ROLLBACK, count);
      if (count != 1) fail($sformatf("CNT_ROLLBACK reads %0d, expected 1", count));
    end else begin
      check_final_state = 0;
      if (!core_in[MAIN].halt || !core_in[CHK].halt)
        fail("cores not halted after an uncorrectable fault");
      if (!fabric_idle || !u_fabric.idle())
        fail("fabric port not idle after an uncorrectable fault");
      foreach (u_model.stores[i])
      if (u_model.stores[i].interval > x && u_model.stores[i].released)
        fail($sformatf(
             "store to 0x%0h of interval %0d left after the mismatch",
             {
               u_model.stores[i].gran, 4'h0
             },
             u_model.stores[i].interval
             ));
      apb_expect(RDD_REG_STATUS, 32'h8, 32'h8, "status after uncorrectable");
    end
    check_first_record();
  endtask

  // First error record against the model's own classification
  task automatic check_first_record();
    logic [31:0] info;
    apb_read(RDD_REG_FIRST_INFO, info);
    if (u_model.first_record_class < 0) begin
      fail("the model predicted no error event, so the first error record cannot be checked");
      return;
    end
    $display("first error record: class %0d source %0d, the model predicts class %0d source %0d",
             info[3:0], info[12:8], u_model.first_record_class, u_model.first_record_source);
    if (u_model.first_record_source < 0)
      fail(
          $sformatf(
          "the model's first event of cycle %0d has no predicted source", u_model.first_record_cycle
          ));
    else if (info[3:0] != 4'(u_model.first_record_class) ||
             info[12:8] != 5'(u_model.first_record_source))
      fail($sformatf(
           "first error record 0x%08h, the model predicts class %0d source %0d",
           info,
           u_model.first_record_class,
           u_model.first_record_source
           ));
  endtask

  // Doorbell pauses that fall inside a two-record CSR instruction, with a line fill of the last
  // store's line. The model must see the held-read and the idle condition met inside at least
  // +split_min of them, and predict at least as many held-read closes once the instructions
  // have ended. It checks every close against the design.
  task automatic test_split_close();
    int minimum;
    if (!$value$plusargs("split_min=%d", minimum)) minimum = 8;
    if (!g_core[MAIN].u_core.case_split || !g_core[MAIN].u_core.split_fill) begin
      fail("give +case_stream=doorbell with +case_split=1 and +split_fill=1");
      return;
    end
    start();
    wait_program_end();
    $display(
        "%s: %0d pauses, %0d line fills, %0d inside an instruction met the held-read condition and %0d the idle condition",
        test_name, g_core[MAIN].u_core.case_pauses, g_core[MAIN].u_core.split_fills,
        u_model.split_held_pauses, u_model.split_idle_pauses);
    if (u_model.split_held_pauses < minimum)
      missed($sformatf(
             "only %0d pauses inside an instruction met the held-read condition, %0d needed",
             u_model.split_held_pauses,
             minimum
             ));
    if (u_model.split_idle_pauses < minimum)
      missed($sformatf(
             "only %0d pauses inside an instruction met the idle condition, %0d needed",
             u_model.split_idle_pauses,
             minimum
             ));
    if (u_model.held_closes < minimum)
      missed(
          $sformatf(
          "only %0d held-read closes in the pauses after an instruction ended", u_model.held_closes
          ));
    if (u_model.rollbacks != 0)
      fail($sformatf("%0d rollbacks in a run without faults", u_model.rollbacks));
  endtask

  // Retirement stall with the synthetic stream
  task automatic test_stall();
    real percent;
    start();
    wait_program_end();
    percent = g_core[MAIN].u_core.busy_cycles == 0 ? 100.0 :
        100.0 * real'(g_core[MAIN].u_core.stall_cycles) / real'(g_core[MAIN].u_core.busy_cycles);
    $display("MEASURE stall_percent %0.2f", percent);
    if (percent >= 3.0) fail($sformatf("retirement stalled on %0.2f%% of cycles", percent));
    if (u_model.rollbacks != 0) fail("rollback in the stall run");
  endtask

  // Instruction cache sets that differ between the two cores
  function automatic int icache_differences();
    int count = 0;
    for (int set = 0; set < $size(g_core[MAIN].u_core.itag_valid); set++)
    if (g_core[MAIN].u_core.itag_valid[set] != g_core[CHK].u_core.itag_valid[set] ||
        (g_core[MAIN].u_core.itag_valid[set] &&
         g_core[MAIN].u_core.itag_line[set] != g_core[CHK].u_core.itag_line[set]))
      count++;
    return count;
  endfunction

  // Checker signature corruption with the cores' instruction caches on. The checker's wrong
  // path leaves lines in its cache before the halt. When both cores clear the cache on dc_inv
  // the rollback recovers. With +icache_keep=chk the checker keeps its lines and runs ahead of
  // the main core after the resume. The output compare must then find a mismatch whose
  // rollback would return to the same target, which is uncorrectable.
  task automatic test_hidden_state(bit broken);
    longint unsigned start_cycle;
    longint unsigned resume_cycle;
    longint unsigned ack_cycle;
    longint unsigned ready_cycle;
    longint diverged;
    int group;
    int differ_halt;
    int differ_resume;
    logic [RDD_CMP_W-1:0] main_history[2];
    logic [RDD_CMP_GROUPS-1:0] diff;
    logic [31:0] info;
    logic [31:0] count;

    if (!g_core[MAIN].u_core.icache_on || !g_core[CHK].u_core.icache_on) begin
      fail("the instruction cache model is off, give +icache=1");
      return;
    end
    if (g_core[MAIN].u_core.icache_keep || g_core[CHK].u_core.icache_keep != broken) begin
      fail("+icache_keep does not fit the test kind");
      return;
    end
    if (!g_core[CHK].u_core.corrupt_me || g_core[CHK].u_core.corrupt_at.size() == 0) begin
      fail("give +corrupt=chk and +corrupt_at=N");
      return;
    end
    if (broken) check_final_state = 0;
    start();

    // Both cores are halted when the main core's dc_inv arrives
    start_cycle = cycle;
    while (!core_in[MAIN].dc_inv) begin
      @(negedge clk);
      if (u_model.uncorr_state || core_done[MAIN] || cycle - start_cycle > timeout_cycles) begin
        fail("no recoverable rollback reached dc_inv");
        return;
      end
    end
    differ_halt = icache_differences();

    // Checker outputs against the main core's of two cycles earlier, from the first resume
    main_history[0] = u_model.compare_vector(core_out[MAIN]);
    main_history[1] = main_history[0];
    diverged = -1;
    group = -1;
    resume_cycle = 0;
    ack_cycle = 0;
    ready_cycle = 0;
    differ_resume = -1;
    start_cycle = cycle;
    while (!u_model.uncorr_state && cycle - start_cycle < 20000 && u_model.rollbacks < 2 &&
           !(resume_cycle != 0 && !broken && cycle - resume_cycle > 2000)) begin
      @(negedge clk);
      if (core_in[MAIN].resume && resume_cycle == 0) begin
        resume_cycle  = cycle;
        differ_resume = icache_differences();
      end
      if (core_out[CHK].restore_ack && resume_cycle != 0 && ack_cycle == 0) ack_cycle = cycle;
      if (core_in[MAIN].ret_ready && resume_cycle != 0 && ready_cycle == 0) ready_cycle = cycle;
      diff = u_model.group_diff(u_model.compare_vector(core_out[CHK]), main_history[1]);
      main_history[1] = main_history[0];
      main_history[0] = u_model.compare_vector(core_out[MAIN]);
      if (resume_cycle != 0 && diff != 0 && diverged < 0) begin
        diverged = longint'(cycle);
        for (int g = RDD_CMP_GROUPS - 1; g >= 0; g--) if (diff[g]) group = g;
        $display("hidden state: checker left step %0d cycles after the resume, %0d after %s",
                 cycle - resume_cycle, cycle - ack_cycle, "its restore_ack");
        $display("hidden state: first differing compare group %0d", group);
      end
    end
    $display(
        "hidden state: %0d of %0d instruction cache sets differ at the halt, %0d at the resume",
        differ_halt, $size(g_core[MAIN].u_core.itag_valid), differ_resume);
    $display("hidden state: %0d and %0d wrong-path fills, %0d and %0d misses",
             g_core[MAIN].u_core.wrong_path_fills, g_core[CHK].u_core.wrong_path_fills,
             g_core[MAIN].u_core.icache_misses, g_core[CHK].u_core.icache_misses);
    if (g_core[MAIN].u_core.wrong_path_fills != 0)
      fail("only the corrupted checker should follow a wrong path");
    if (g_core[CHK].u_core.wrong_path_fills == 0)
      missed("the corrupted checker followed no wrong path");
    else if (differ_halt == 0) missed("the wrong path left both instruction caches equal");
    $display("hidden state: main ret_ready rose %0d cycles after the resume",
             ready_cycle - resume_cycle);
    if (resume_cycle == 0) begin
      fail("the rollback never resumed");
      return;
    end

    if (!broken) begin
      if (differ_resume != 0) fail("the instruction caches differ after both dc_inv pulses");
      if (diverged >= 0) fail("the cores left step after the resume");
      if (u_model.uncorr_state) fail("the signature mismatch was declared uncorrectable");
      $display("MEASURE retire_to_rollback %0d", u_model.last_retire_to_halt);
      if (u_model.last_retire_to_halt != 4)
        fail($sformatf(
             "halt rose %0d cycles after the checker's last retire", u_model.last_retire_to_halt));
      check_restore_against_log();
      wait_program_end();
      check_final();
      if (u_model.rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", u_model.rollbacks));
      if (g_core[MAIN].u_core.icache_misses != g_core[CHK].u_core.icache_misses)
        fail("the cores missed in their instruction caches a different number of times");
      return;
    end

    // The checker kept its lines. The mismatch falls after the rollback ended (the checker's
    // restore_ack), with the target not moved and the escalation count not reached, so the
    // specification leaves only the repeated-target rule.
    if (differ_resume == 0) fail("the checker's instruction cache was cleared by dc_inv");
    if (diverged < 0) begin
      fail("the checker never left step after the resume");
      return;
    end
    if (ack_cycle == 0 || longint'(ack_cycle) >= diverged)
      fail("the checker left step before the rollback ended");
    if (u_model.target_insns != u_model.last_restore_insns)
      fail("the target moved before the checker left step");
    if (!u_model.uncorr_state) begin
      fail($sformatf("the pair was not declared uncorrectable, %0d rollbacks", u_model.rollbacks));
      return;
    end
    wait_cycles(200);
    if (u_model.rollbacks != 1)
      fail($sformatf("%0d rollbacks recovered, expected 1", u_model.rollbacks));
    if (u_fcu.rise_count(0) != 1) fail("recovered fault output not asserted exactly once");
    if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted exactly once");
    else begin
      $display("MEASURE mismatch_to_fault %0d", u_fcu.last_rise(1) - diverged);
      if (u_fcu.last_rise(1) - diverged != 3)
        fail($sformatf(
             "uncorrectable fault output %0d cycles after the checker left step",
             u_fcu.last_rise(
                 1
             ) - diverged
             ));
    end
    if (!core_in[MAIN].halt || !core_in[CHK].halt)
      fail("cores not halted after an uncorrectable fault");
    if (!fabric_idle || !u_fabric.idle()) fail("fabric port not idle after an uncorrectable fault");
    apb_expect(RDD_REG_STATUS, 32'h8, 32'h8, "status after uncorrectable");
    apb_expect(RDD_REG_CNT_ROLLBACK, 32'hFFFF_FFFF, 32'd1, "rollback count");
    check_first_record();

    // Mismatches after the uncorrectable one are recorded too, so the last record may name a
    // later compare group instead of the one that decided
    apb_read(RDD_REG_LAST_INFO, info);
    apb_read(RDD_REG_CNT_MISMATCH, count);
    $display("hidden state: last record class %0d source %0d, %0d mismatches counted", info[3:0],
             info[12:8], count);
    if (info[3:0] !== RDD_CLS_UNCORR ||
        !(info[12:8] == RDD_SRC_REPEAT || info[12:8] <= RDD_SRC_CMP_INV))
      fail($sformatf("last record 0x%08h is not an uncorrectable output or repeat mismatch", info));
  endtask

  // Flip one or two data bits of every word in the four pool banks
  task automatic plant_pool_errors(int bits);
    logic [63:0] flip;
    flip = (bits == 2) ? 64'h3 : 64'h1;
`ifdef RDD_REDUCED
    fail("pool errors are planted in the full build only");
`elsif RDD_GATE_LEVEL
    // The flat netlist names each macro by its whole RTL path as one escaped identifier
    for (int row = 0; row < 128; row++) begin
      u_dut.\u_cps.u_pool.g_bank[0].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro .mem[row] ^= flip;
      u_dut.\u_cps.u_pool.g_bank[1].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro .mem[row] ^= flip;
      u_dut.\u_cps.u_pool.g_bank[2].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro .mem[row] ^= flip;
      u_dut.\u_cps.u_pool.g_bank[3].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro .mem[row] ^= flip;
    end
`else
    for (int row = 0; row < 128; row++) begin
      u_dut.u_cps.u_pool.g_bank[0].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= flip;
      u_dut.u_cps.u_pool.g_bank[1].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= flip;
      u_dut.u_cps.u_pool.g_bank[2].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= flip;
      u_dut.u_cps.u_pool.g_bank[3].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= flip;
    end
`endif
  endtask

  // Requested self-test and its start cycle L
  function automatic int core_lag(int core);
    return (core == MAIN) ? 0 : (core == CHK) ? 2 : 3;
  endfunction

  function automatic int core_number(string which);
    return (which == "main") ? MAIN : (which == "third") ? THIRD : CHK;
  endfunction

  // Restored state against the commit log at every resume that carried restore writes
  bit check_each_restore = 0;
  int unsigned restores_checked = 0;

  always @(negedge clk)
    if (check_each_restore && u_model.restores != restores_checked) begin
      restores_checked = u_model.restores;
      check_restore_against_log();
    end

  // Instructions that the main core has retired by the end of this cycle
  function automatic longint unsigned main_retired_now();
    longint unsigned count;
    count = retired_count[MAIN];
    if (core_in[MAIN].ret_ready)
      for (int lane = 0; lane < 2; lane++)
      if (model_out[MAIN].ret_valid[lane] &&
          !model_out[MAIN].ret_flags[lane*RDD_FLAGS_W+RDD_FLAG_CONT] &&
          !model_out[MAIN].ret_flags[lane*RDD_FLAGS_W+RDD_FLAG_BOUNDARY])
        count++;
    return count;
  endfunction

  localparam int SELFTEST_TRIES = 24;

  // Changes one core's signature of the interval that the stall close of a requested
  // self-test's ready hold closes, so its compare is classified with the cores halted, before
  // the test starts.
  //
  // Each try requests a self-test while no interval is pending, the open interval holds records
  // and its length close is at least 14 instructions away, so no close counts before the hold
  // and the stall close is made in main cycle M, three cycles before the halt (W+2 with W the
  // request's access phase, later behind a part-retired instruction). The trailing copies of
  // the first main record retired from the request on are flipped at their ports in its cycle
  // plus their lag. Reached is set when the model made that stall close. Otherwise the
  // self-test runs and we try again. The main core itself is corrupted only in the triple
  // build, as the two trailing cores changed alike, which outvotes it the same way. In the dual
  // build the compare cannot tell the two cores apart, so the checker's copy is changed.
  task automatic corrupt_stall_close(input int core, output bit reached,
                                     output longint unsigned stall, output longint unsigned halt,
                                     output longint unsigned first_access);
    longint unsigned newest;
    longint unsigned access;
    longint retired_at;
    logic [RDD_XLEN-1:0] retired_pc;
    int retired_lane;
    int unsigned tries;
    int unsigned flipped;
    int targets[$];
    if (core != MAIN) targets.push_back(core);
    else if (RDD_CORES == 2) targets.push_back(CHK);
    else targets = '{CHK, THIRD};
    reached = 0;
    first_access = 0;
    halt = 0;
    stall = 0;
    for (tries = 0; tries < SELFTEST_TRIES && !reached && !(&core_done); tries++) begin
      forever begin
        @(negedge clk);
        if (&core_done) break;
        if (!u_model.ivl.exists(u_model.open_id - 1) || u_model.pending_count() != 0) continue;
        newest = u_model.ivl[u_model.open_id-1].insns;
        if (main_retired_now() > newest && main_retired_now() + 14 <= newest + u_model.cfg_ivl_len)
          break;
      end
      access = cycle + 2;
      if (first_access == 0) first_access = access;
      retired_at = -1;
      retired_lane = 0;
      retired_pc = '0;
      flipped = 0;
      fork
        apb_write(RDD_REG_CTRL, 32'h1);
        begin
          while (!core_in[MAIN].halt && !(&core_done)) begin
            @(negedge clk);
            if (retired_at < 0 && core_in[MAIN].ret_ready)
              for (int lane = 1; lane >= 0; lane--)
              if (model_out[MAIN].ret_valid[lane]) begin
                retired_at   = cycle;
                retired_lane = lane;
                retired_pc   = model_out[MAIN].ret_pc[lane*RDD_XLEN+:RDD_XLEN];
              end
          end
          halt = cycle;
        end
        begin
          while (retired_at < 0 && !core_in[MAIN].halt && !(&core_done)) @(negedge clk);
          if (retired_at >= 0)
            foreach (targets[i]) begin
              while (cycle < retired_at + core_lag(targets[i])) @(negedge clk);

              // After the stimulus process of this edge, which rewrites the value flips
              #0.2;
              if (model_out[targets[i]].ret_pc[retired_lane*RDD_XLEN+:RDD_XLEN] === retired_pc &&
                  model_out[targets[i]].ret_valid[retired_lane]) begin
                flip[targets[i]].ret_value[retired_lane*RDD_XLEN] = 1'b1;
                flipped++;
              end
            end
        end
      join

      // The model takes main cycle M in M+2, one cycle before the halt
      stall = halt - 3;
      reached = flipped == targets.size() && u_model.ivl.exists(u_model.open_id - 1) && u_model.ivl[
          u_model.open_id-1].empty_close && u_model.ivl[u_model.open_id-1].close_cycle == stall + 2;
      $display("self-test try %0d: access %0d, halt %0d, record of cycle %0d, %0d flipped, %s",
               tries, access, halt, retired_at, flipped,
               reached ? "stall close in H-3" : "no stall close in H-3");
      if (flipped != 0 && !reached) begin
        missed("a trailing copy was changed, and no stall close was made in H-3");
        return;
      end
      if (!reached)
        while (g_core[MAIN].u_core.selftests <= tries && !u_model.uncorr_state && !(&core_done))
        @(negedge clk);
    end
    if (!reached)
      missed($sformatf("no stall close in H-3 with a changed record in %0d tries", tries));
  endtask

  task automatic wait_recoveries(int unsigned count, longint unsigned limit = 400000);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (u_model.rollbacks + u_model.resyncs < count || u_model.roll_phase != 0) begin
      @(negedge clk);
      if (u_model.uncorr_state || &core_done) return;
      if (cycle - start_cycle > limit) begin
        fail("recovery did not complete");
        return;
      end
    end
  endtask

  // The self-test that a recovery deferred runs after the resume and passes
  task automatic expect_selftest_after(int unsigned earlier);
    while (g_core[MAIN].u_core.selftests == earlier && !u_model.uncorr_state && !(&core_done))
      @(negedge clk);
    if (g_core[MAIN].u_core.selftests == earlier) begin
      fail("the requested self-test never ran");
      return;
    end
    apb_expect(RDD_REG_STATUS, 32'h600, 32'h600, "STATUS after the self-test");
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "self-test result");
`ifdef RDD_TRIPLE
    apb_expect(12'h074, 32'hFFFF, 32'hFFFF, "self-test vote result");
`endif
  endtask

  // Counters and records against the model
  task automatic expect_model_counts();
    apb_expect(RDD_REG_CNT_ROLLBACK, 32'hFFFF_FFFF, u_model.rollbacks, "rollback count");
    apb_expect(RDD_REG_CNT_MISMATCH, 32'hFFFF_FFFF, u_model.mismatches, "mismatch count");
    apb_expect(RDD_REG_CNT_AFTER, 32'hFFFF_FFFF, u_model.after_events, "after-effect count");
`ifdef RDD_TRIPLE
    apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, u_model.resyncs, "resynchronization count");
`endif
  endtask

  // Output of a halted core in one group, changed for the current cycle. Payload groups are
  // compared only with their valid, so the valid is flipped.
  function automatic void flip_halted(int core, int group);
    case (group)
      RDD_GRP_AR: flip[core].arvalid = 1;
      RDD_GRP_AW: flip[core].awvalid = 1;
      RDD_GRP_W: flip[core].wvalid = 1;
      RDD_GRP_RESP: flip[core].rready = 1;
      RDD_GRP_RET: flip[core].ret_valid = 2'b01;
      RDD_GRP_ACK: flip[core].halt_ack = 1;
      default: flip[core].inv_ready = 1;
    endcase
  endfunction

  function automatic void flip_halted_clear(int core);
    flip[core].arvalid = 0;
    flip[core].awvalid = 0;
    flip[core].wvalid = 0;
    flip[core].rready = 0;
    flip[core].ret_valid = '0;
    flip[core].halt_ack = 0;
    flip[core].inv_ready = 0;
  endfunction

  // A difference in each compare group (+group=-1, the default) of one core (+core), each
  // reported in the start cycle L of its own requested self-test. Every one is classified
  // under the ordinary rules, its recovery runs, and the self-test runs after it. With +late
  // each is reported in L+1 instead, where the test has started, so it is not classified and
  // fails the test's first step.
  task automatic test_selftest_start();
    string which;
    int core;
    int group;
    bit late;
    int unsigned done_groups;
    int unsigned earlier;
    longint unsigned acked;
    longint unsigned start_cycle;
    longint unsigned flip_cycle;
    longint unsigned target_insns;
    logic [31:0] info;
    logic [31:0] latent_before;
    int unsigned latent_rises;
    if (!$value$plusargs("core=%s", which)) which = "chk";
    core = core_number(which);
    if (!$value$plusargs("group=%d", group)) group = -1;
    late = $test$plusargs("late");
    if (core >= RDD_CORES) begin
      fail("no third core in this build");
      return;
    end
    start();
    wait_until_recoverable();
    wait_cycles(2000);
    apb_write(RDD_REG_FAULT, 32'hF);
    apb_read(RDD_REG_CNT_LATENT, latent_before);
    latent_rises = u_fcu.rise_count(2);
    check_each_restore = 1;
    done_groups = 0;
    target_insns = 0;
    for (int g = 0; g < RDD_CMP_GROUPS && !(&core_done); g++) begin
      if (group >= 0 && g != group) continue;

      // A target past the previous rollback's, so no rollback repeats it
      while (!(&core_done) && !(u_model.target_valid &&
                                u_model.ivl[u_model.target_id].insns > target_insns + 64))
      @(negedge clk);
      target_insns = u_model.ivl[u_model.target_id].insns;
      earlier = g_core[MAIN].u_core.selftests;
      apb_write(RDD_REG_CTRL, 32'h1);
      while (!core_in[MAIN].halt) @(negedge clk);
      while (!core_out[MAIN].halt_ack) @(negedge clk);

      // The core models acknowledge at their own lag, so the last one in LAG cycles, and no
      // interval is pending that late, so L is three cycles after that
      acked = cycle;
      start_cycle = acked + LAG + 3;
      flip_cycle = start_cycle - 2 - LAG + core_lag(core) + (late ? 1 : 0);
      while (cycle < flip_cycle) @(negedge clk);
      flip_halted(core, g);
      @(negedge clk);
      flip_halted_clear(core);

      // The model takes the cycle's outcome one cycle after it is classified
      while (cycle < start_cycle + 3) @(negedge clk);
      if (late) begin
        if (u_model.st_window_events != done_groups + 1) begin
          missed($sformatf(
                 "group %0d: L is %0d in the model, the testbench aimed at %0d",
                 g,
                 u_model.st_start,
                 start_cycle
                 ));
          wait_program_end();
          return;
        end
        done_groups++;
        while (g_core[MAIN].u_core.selftests == earlier && !(&core_done)) @(negedge clk);
        if (u_model.rollbacks + u_model.resyncs != 0)
          fail($sformatf("a difference reported in L+1 started a recovery (group %0d)", g));
        apb_expect(RDD_REG_STATUS, 32'h600, 32'h200, "STATUS after a self-test that missed");
        apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17E, "self-test result with L+1 disturbed");
`ifdef RDD_TRIPLE
        apb_expect(12'h074, 32'hFFFF, 32'hFFFF, "self-test vote result with L+1 disturbed");
`endif
        apb_expect(RDD_REG_FAULT, 32'hF, 32'h4, "fault status after a self-test miss");
        apb_expect(RDD_REG_LAST_INFO, 32'h1F0F, {19'd0, 5'(RDD_SRC_SELFTEST), 4'd0, RDD_CLS_LATENT},
                   "latest record after a self-test miss");
        apb_write(RDD_REG_FAULT, 32'h4);
        continue;
      end
      if (u_model.st_start_events != done_groups + 1) begin
        missed($sformatf(
               "group %0d: L is %0d in the model, the testbench aimed at %0d",
               g,
               u_model.st_start,
               start_cycle
               ));
        wait_program_end();
        return;
      end
      wait_recoveries(done_groups + 1);
      if (u_model.uncorr_state) begin
        fail($sformatf("the difference in group %0d was declared uncorrectable", g));
        return;
      end
      done_groups++;

      // Pending intervals can match during the self-test's wait and move the target past the
      // one seen at the request, so the next group measures from the target restored here
      target_insns = u_model.ivl[u_model.target_id].insns;
      apb_read(RDD_REG_LAST_INFO, info);
      $display("self-test start: group %0d, L %0d, record 0x%08h", g, start_cycle, info);
      expect_selftest_after(earlier);
      apb_write(RDD_REG_FAULT, 32'h1);
    end
    if (done_groups == 0) begin
      fail("no self-test request was made");
      return;
    end
    wait_program_end();
    check_final();
    expect_model_counts();
    if (late) begin
      if (u_fcu.rise_count(
              2
          ) != latent_rises + done_groups || u_fcu.rise_count(
              0
          ) != 0 || u_fcu.rise_count(
              1
          ) != 0)
        fail($sformatf(
             "latent output rose %0d times for %0d self-test misses, recovered %0d times",
             u_fcu.rise_count(
                 2
             ) - latent_rises,
             done_groups,
             u_fcu.rise_count(
                 0
             )
             ));
      apb_expect(RDD_REG_CNT_LATENT, 32'hFFFF_FFFF, latent_before + done_groups, "latent count");
      return;
    end
    if (u_model.st_window_events != 0)
      fail($sformatf("%0d differences left unclassified after L", u_model.st_window_events));
    if (u_fcu.rise_count(0) != done_groups || u_fcu.rise_count(1) != 0)
      fail($sformatf(
           "recovered output rose %0d times, uncorrectable %0d times, for %0d groups",
           u_fcu.rise_count(
               0
           ),
           u_fcu.rise_count(
               1
           ),
           done_groups
           ));
    if (restores_checked != done_groups)
      fail(
          $sformatf(
          "%0d restores checked against the commit log, expected %0d", restores_checked, done_groups
          ));
    if (u_model.first_record_class != RDD_CLS_RECOVERED ||
        u_model.first_record_source != ((group >= 0) ? group : 0))
      fail("the model's first record is not the first group's recovery");
    apb_expect(RDD_REG_FIRST_INFO, 32'h0300_1F0F, {
               6'd0,
               2'(u_model.first_record_core),
               11'd0,
               5'(u_model.first_record_source),
               4'd0,
               4'(u_model.first_record_class)
               }, "first error record");
  endtask

  // One core's signature compare of the stall close made in a requested self-test's ready hold,
  // classified after the test's halt while the test waits for its start
  task automatic test_selftest_start_sig();
    string which;
    int core;
    int unsigned earlier;
    longint unsigned first_access;
    longint unsigned stall;
    longint unsigned halt;
    bit armed;
    if (!$value$plusargs("core=%s", which)) which = "chk";
    core = core_number(which);
    if (core >= RDD_CORES) begin
      fail("no third core in this build");
      return;
    end
    start();
    wait_until_recoverable();
    wait_cycles(3000);
    apb_write(RDD_REG_FAULT, 32'hF);
    check_each_restore = 1;
    corrupt_stall_close(core, armed, stall, halt, first_access);
    if (!armed) begin
      wait_program_end();
      return;
    end
    earlier = g_core[MAIN].u_core.selftests;
    wait_recoveries(1);
    if (u_model.uncorr_state) begin
      fail("the signature difference was declared uncorrectable");
      return;
    end

    // The stall close of main cycle M is compared in T+2, with T the voting core's M+LAG, which
    // is after the halt in M+3
    if (u_model.last_rollback_start != stall + LAG + 3)
      missed($sformatf(
             "recovery start %0d, stall close in %0d, the self-test's halt %0d",
             u_model.last_rollback_start,
             stall,
             halt
             ));
    $display("self-test start: stall close %0d, halt %0d, recovery start %0d", stall, halt,
             u_model.last_rollback_start);
    expect_selftest_after(earlier);
    wait_program_end();
    check_final();
    if (u_fcu.rise_count(
            0
        ) != 1 || u_fcu.rise_count(
            1
        ) != 0 || u_fcu.last_rise(
            2
        ) > longint'(first_access))
      fail("fault outputs other than one recovered fault after the first request");
    if (restores_checked != 1)
      fail($sformatf("%0d restores checked against the commit log, expected 1", restores_checked));
    expect_model_counts();
    if (u_model.first_record_class != RDD_CLS_RECOVERED ||
        u_model.first_record_source != RDD_SRC_SIG)
      fail("the model's first record is not the signature recovery");
    apb_expect(
        RDD_REG_FIRST_INFO, 32'h0300_1F0F, {
        6'd0, 2'(u_model.first_record_core), 11'd0, 5'(RDD_SRC_SIG), 4'd0, 4'(RDD_CLS_RECOVERED)},
        "first error record");
  endtask

`ifdef RDD_TRIPLE
  // Triple build: outvotes, resynchronization and the vote's figures
  localparam logic [RDD_APB_ADDR_W-1:0] REG_ST_VOTE = 12'h074;

  // A core can show a difference in the group in this cycle
  function automatic bit group_live(int core, int group);
    case (group)
      RDD_GRP_AR: return model_out[core].arvalid;
      RDD_GRP_AW: return model_out[core].awvalid;
      RDD_GRP_W: return model_out[core].wvalid;
      RDD_GRP_RESP: return core_in[core].rvalid;
      RDD_GRP_RET: return model_out[core].ret_valid != 0 && core_in[core].ret_ready;
      RDD_GRP_ACK: return 1'b1;
      default: return core_in[core].inv_valid;
    endcase
  endfunction

  function automatic int responses_tolerated(int core);
    case (core)
      MAIN: return g_core[MAIN].u_core.tolerated_responses;
      CHK: return g_core[CHK].u_core.tolerated_responses;
      default: return g_core[THIRD].u_core.tolerated_responses;
    endcase
  endfunction

  // The main core's response readies pop the FIFOs of all three cores, so a flipped one
  // changes every core's stream from its lag on. A trailing core's readies are only voted.
  function automatic void mark_responses_changed(int core);
    if (core != MAIN) return;
    g_core[MAIN].u_core.responses_change(core_lag(MAIN));
    g_core[CHK].u_core.responses_change(core_lag(CHK));
    g_core[THIRD].u_core.responses_change(core_lag(THIRD));
  endfunction

  // Flip one group of a core for the current cycle, by a value where the group has a payload
  function automatic void flip_group(int core, int group, int unsigned value);
    case (group)
      RDD_GRP_AR: flip[core].araddr = RDD_PADDR_W'(value) << 6;
      RDD_GRP_AW: flip[core].awaddr = RDD_PADDR_W'(value) << 3;
      RDD_GRP_W: flip[core].wdata = RDD_AXI_DATA_W'(value);
      RDD_GRP_RESP: begin
        flip[core].rready = 1;
        mark_responses_changed(core);
      end
      RDD_GRP_RET: flip[core].ret_valid = model_out[core].ret_valid;
      RDD_GRP_ACK: flip[core].halt_ack = 1;
      default: flip[core].inv_ready = 1;
    endcase
  endfunction

  function automatic void clear_flips(int core);
    flip[core].araddr = '0;
    flip[core].awaddr = '0;
    flip[core].wdata = '0;
    flip[core].rready = '0;
    flip[core].ret_valid = '0;
    flip[core].halt_ack = '0;
    flip[core].inv_ready = '0;
  endfunction

  // Output corruption of one group of one core, in the first cycle it can show
  task automatic corrupt_group(int core, int group, output longint unsigned when);
    do @(negedge clk); while (!group_live(core, group));
    flip_group(core, group, 1);
    when = cycle;
    @(negedge clk);
    clear_flips(core);
  endtask

  task automatic wait_recovered(int unsigned count, longint unsigned limit = 400000);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (u_model.rollbacks + u_model.resyncs < count || u_model.roll_phase != 0) begin
      @(negedge clk);
      if (u_model.uncorr_state || &core_done) return;
      if (cycle - start_cycle > limit) begin
        fail("recovery did not complete");
        return;
      end
    end
  endtask

  // First record: class, source and the core it names
  task automatic expect_first(int record_class, int source, int core);
    apb_expect(RDD_REG_FIRST_INFO, 32'h0300_1F0F, {
               6'd0, 2'(core), 11'd0, 5'(source), 4'd0, 4'(record_class)}, "first error record");
  endtask

  task automatic expect_counts(int unsigned rollbacks, int unsigned resyncs);
    if (u_model.rollbacks != rollbacks)
      fail($sformatf("%0d rollbacks, expected %0d", u_model.rollbacks, rollbacks));
    if (u_model.resyncs - u_model.resync_rollbacks != resyncs)
      fail($sformatf(
           "%0d resynchronizations, expected %0d",
           u_model.resyncs - u_model.resync_rollbacks,
           resyncs
           ));
    apb_expect(RDD_REG_CNT_ROLLBACK, 32'hFFFF_FFFF, rollbacks, "rollback count");
    apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, u_model.resyncs, "resynchronization count");
  endtask

  // Each buffered store reached the fabric once
  task automatic expect_releases();
    if (u_model.releases != u_fabric.store_count)
      fail(
          $sformatf(
          "%0d stores at the fabric, the model released %0d", u_fabric.store_count, u_model.releases
          ));
  endtask

  // One core outvoted in one compare group (+group) or on its signature (+at)
  int unsigned cores_masked;

  task automatic test_outvote();
    string which;
    int core;
    int group;
    longint unsigned at;
    longint unsigned when;
    longint vote_cycle;
    longint rise;
    bit signature;
    if (!$value$plusargs("core=%s", which)) which = "chk";
    core = core_number(which);
    signature = $value$plusargs("at=%d", at);
    if (!$value$plusargs("group=%d", group)) group = RDD_GRP_AR;
    if (group == RDD_GRP_INV) begin
      for (int line = 0; line < 64; line++)
      u_fabric.inv_lines.push_back(40'(64'h8000_0000 + 64 * line) >> RDD_LINE_LSB);
      u_fabric.inv_pct = 10;
    end
    start();
    if (signature) begin
      corrupt_at[core].push_back(at);
      while (corruptions_done[core] == 0 && !(&core_done)) @(negedge clk);
      if (corruptions_done[core] == 0) begin
        fail($sformatf("instruction %0d never retired", at));
        return;
      end
    end else begin
      wait_until_recoverable();
      apb_write(RDD_REG_FAULT, 32'hF);
      corrupt_group(core, group, when);

      // The vote sees the difference in the third core's copy of that cycle
      vote_cycle = longint'(when) + LAG - core_lag(core);
      wait_cycles(10);
      rise = u_fcu.last_rise(0);
      if (rise < 0) fail("recovered fault output never asserted");
      else begin
        $display("MEASURE vote_to_fault %0d", rise - vote_cycle);
        if (rise - vote_cycle != 3)
          fail($sformatf(
               "fault output %0d cycles after the third core's cycle of the difference",
               rise - vote_cycle
               ));
      end
    end
    // CORES shows the mask while the resynchronization runs
    cores_masked = 0;
    if (core != MAIN) begin
      while (!u_model.resync && !u_model.uncorr_state && !(&core_done)) @(negedge clk);
      wait_cycles(4);
      if (u_model.resync) begin
        logic [31:0] data;
        apb_read(RDD_REG_CORES, data);
        if (data[10:0] !== {2'(core), 1'b1, 6'd0, 2'd3})
          fail($sformatf(
               "CORES reads 0x%03h during a resynchronization of core %0d", data[10:0], core));
        else cores_masked++;
      end
    end
    wait_recovered(1);
    if (u_model.uncorr_state) begin
      fail("an outvote with a target was declared uncorrectable");
      return;
    end
    if (u_fcu.rise_count(1) != 0) fail("uncorrectable fault output asserted");
    if (signature) begin
      $display("MEASURE retire_to_recovery %0d", u_model.last_retire_to_halt);
      if (u_model.last_retire_to_halt != 4)
        fail($sformatf(
             "halt rose %0d cycles after the third core's last retire", u_model.last_retire_to_halt
             ));
    end
    check_restore_against_log();
    if (group == RDD_GRP_RESP && !signature)
      $display(
          "outvote: %0d, %0d and %0d wrong responses taken before the restore",
          responses_tolerated(
              MAIN
          ),
          responses_tolerated(
              CHK
          ),
          responses_tolerated(
              THIRD
          )
      );
    if (core != MAIN && cores_masked == 0) fail("CORES never showed the outvoted core masked");
    if (core != MAIN && u_model.last_reexecuted != 0)
      fail($sformatf("the majority re-executes %0d instructions", u_model.last_reexecuted));
    wait_program_end();
    check_final();
    expect_counts(core == MAIN ? 1 : 0, core == MAIN ? 0 : 1);
    expect_first(RDD_CLS_RECOVERED, signature ? RDD_SRC_SIG : group, core);
    expect_releases();
  endtask

  // Two cores corrupted in the same program cycle: alike, or apart so no two agree
  task automatic test_two_cores();
    string which;
    int first;
    int second;
    int group;
    int unsigned second_value;
    longint unsigned at;
    longint unsigned main_cycle;
    bit alike;
    if (!$value$plusargs("pair=%s", which)) which = "chk_third";
    first  = (which == "chk_third") ? CHK : MAIN;
    second = (which == "main_chk") ? CHK : THIRD;
    alike  = $test$plusargs("alike");
    if (!$value$plusargs("group=%d", group)) group = RDD_GRP_AR;
    if (alike && first == MAIN) begin
      fail("a disturbance can make only the two trailing cores wrong alike");
      return;
    end
    start();
    if ($value$plusargs("at=%d", at)) begin
      if (!alike) begin
        fail("signature corruption flips one value bit, so two cores go wrong alike");
        return;
      end
      corrupt_at[first].push_back(at);
      corrupt_at[second].push_back(at);
    end else begin
      wait_until_recoverable();
      apb_write(RDD_REG_FAULT, 32'hF);
      do @(negedge clk); while (!group_live(MAIN, group));
      main_cycle   = cycle;
      second_value = alike ? 1 : 2;
      fork
        begin
          wait_cycles(core_lag(first));
          flip_group(first, group, 1);
          @(negedge clk);
          clear_flips(first);
        end
        begin
          wait_cycles(core_lag(second));
          flip_group(second, group, second_value);
          @(negedge clk);
          clear_flips(second);
        end
      join
      wait_cycles(10);
      if (u_fcu.last_rise(0) - longint'(main_cycle + LAG) != 3)
        fail($sformatf(
             "fault output in cycle %0d, the third core's cycle of the difference is %0d",
             u_fcu.last_rise(
                 0
             ),
             main_cycle + LAG
             ));
    end
    wait_recovered(1);
    if (u_model.uncorr_state) begin
      fail("the corruption was declared uncorrectable");
      return;
    end
    check_restore_against_log();
    wait_program_end();
    check_final();
    expect_counts(1, 0);
    if ($test$plusargs("at=")) expect_first(RDD_CLS_RECOVERED, RDD_SRC_SIG, MAIN);
    else expect_first(RDD_CLS_RECOVERED, group, alike ? MAIN : 3);
    expect_releases();
  endtask

  // Outvote the checker, then corrupt the third core while the checker drains (+phase=drain)
  // or once every halt acknowledge is in (+phase=restore)
  task automatic test_resync_second();
    string phase;
    longint unsigned at;
    if (!$value$plusargs("phase=%s", phase)) phase = "drain";
    if (!$value$plusargs("at=%d", at)) at = 700;
    start();
    corrupt_at[CHK].push_back(at);
    while (!(u_model.resync && u_model.roll_phase == 1) && !(&core_done)) @(negedge clk);
    if (!u_model.resync) begin
      fail("no resynchronization started");
      return;
    end
    if (phase == "drain") begin
      do
      @(negedge clk);
      while (!(model_out[THIRD].ret_valid != 0 && core_in[THIRD].ret_ready) &&
             !core_in[THIRD].halt);
      flip_group(THIRD, core_in[THIRD].halt ? RDD_GRP_ACK : RDD_GRP_RET, 1);
      @(negedge clk);
      clear_flips(THIRD);
      wait_recovered(1);
      if (u_model.uncorr_state) fail("a difference during the drain was declared uncorrectable");
      if (u_model.resync_rollbacks != 1) fail("the resynchronization did not become a rollback");
      check_restore_against_log();
      wait_program_end();
      check_final();
      expect_counts(1, 0);
      expect_releases();
    end else begin
      check_final_state = 0;
      while (u_model.roll_phase != 2 && !u_model.uncorr_state) @(negedge clk);
      wait_cycles(4);
      flip[THIRD].halt_ack = 1;
      @(negedge clk);
      flip[THIRD].halt_ack = 0;
      wait_cycles(20);
      if (!u_model.uncorr_state) fail("a difference during the restore was not uncorrectable");
      wait_cycles(200);
      if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted exactly once");
      expect_releases();
    end
  endtask

  // Outvote with no target, or repeated outvotes of one core up to escalation
  // With +mixed the escalation alternates checker and main core outvotes, so resynchronizations
  // and rollbacks count together
  task automatic test_outvote_uncorrectable(string kind);
    longint unsigned at;
    int unsigned count;
    bit mixed;
    int last_core;
    mixed = $test$plusargs("mixed");
    last_core = CHK;
    check_final_state = 0;
    if (!$value$plusargs("at=%d", at)) at = (kind == "early") ? 20 : 700;
    start();
    count = (kind == "early") ? 1 : u_model.cfg_esc_count;

    // A signature outvote of a trailing core is a match, which moves the target before the
    // outvote is classified, so the early case flips an output before any target
    if (kind == "early") begin
      longint unsigned when;
      if (u_model.target_recoverable()) begin
        fail("a recoverable target exists right after boot");
        return;
      end
      corrupt_group(CHK, RDD_GRP_ACK, when);
    end else begin
      for (int i = 0; i < count; i++) begin
        last_core = (mixed && i % 2 == 1) ? MAIN : CHK;
        corrupt_at[last_core].push_back(at + i * 800);
      end
    end
    while (!u_model.uncorr_state && !(&core_done)) @(negedge clk);
    if (!u_model.uncorr_state) begin
      fail("the pair was never declared uncorrectable");
      return;
    end
    wait_cycles(200);
    if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted exactly once");
    if (!core_in[MAIN].halt || !core_in[CHK].halt || !core_in[THIRD].halt)
      fail("cores not halted after an uncorrectable fault");
    if (!fabric_idle || !u_fabric.idle()) fail("fabric port not idle after an uncorrectable fault");
    if (kind != "early" && !mixed && u_model.resyncs != count - 1)
      fail($sformatf(
           "%0d resynchronizations before escalation, expected %0d", u_model.resyncs, count - 1));
    if (kind != "early" && mixed &&
        (u_model.resyncs != count / 2 || u_model.rollbacks != (count - 1) / 2))
      fail($sformatf(
           "%0d resynchronizations and %0d rollbacks before escalation, expected %0d and %0d",
           u_model.resyncs,
           u_model.rollbacks,
           count / 2,
           (count - 1) / 2
           ));
    apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {
               6'd0,
               2'(last_core),
               11'd0,
               (kind == "early") ? RDD_SRC_NO_TARGET : RDD_SRC_ESCALATE,
               4'd0,
               RDD_CLS_UNCORR
               }, "last error record");
    expect_releases();
  endtask

  // Start a doorbell stream that pauses inside CSR instructions and, once the pair is
  // recoverable, flip the checker's acknowledge for one cycle right after the main core retires
  // a continued record. If that never happens, placed stays low and the test has failed.
  task automatic outvote_inside_instruction(output bit placed, output longint unsigned chk_flip);
    placed   = 0;
    chk_flip = 0;
    if (g_core[MAIN].u_core.case_stream != "doorbell" || !g_core[MAIN].u_core.case_split) begin
      fail("give +case_stream=doorbell +case_split=1");
      return;
    end
    start();
    wait_until_recoverable();
    while (!placed && !(&core_done)) begin
      int newest;
      @(negedge clk);
      newest = model_out[MAIN].ret_valid[1] ? 1 : 0;
      if (core_in[MAIN].ret_ready && model_out[MAIN].ret_valid[0] &&
          model_out[MAIN].ret_flags[newest*RDD_FLAGS_W+RDD_FLAG_CONT]) begin
        @(negedge clk);
        flip_group(CHK, RDD_GRP_ACK, 1);
        chk_flip = cycle;
        @(negedge clk);
        clear_flips(CHK);
        placed = 1;
      end
    end
    if (!placed) fail("the main core never paused inside an instruction");
  endtask

  // Checker outvoted while the main core pauses after the first record of a CSR instruction.
  // With +pair the third core's acknowledge is also flipped in S, so the voting pair differs in
  // a sequence that the continued flag has already made a rollback, which then counts twice.
  task automatic test_resync_split();
    bit placed;
    bit pair;
    longint unsigned chk_flip;
    pair = $test$plusargs("pair");
    outvote_inside_instruction(placed, chk_flip);
    if (!placed) return;
    if (pair) begin
      bit done;
      flip_at(THIRD, RDD_GRP_ACK, chk_flip + LAG - core_lag(CHK) + 3, done);
    end
    wait_recovered(1);
    if (u_model.uncorr_state) fail("the outvote was declared uncorrectable");
    if (u_model.cont_rollbacks == 0)
      missed("the main core's last record before the halt ended its instruction");
    if (pair && !u_model.resync_pair_differed) missed("the voting pair never differed");
    wait_program_end();
    if (!g_core[MAIN].u_core.final_ok || !g_core[CHK].u_core.final_ok ||
        !g_core[THIRD].u_core.final_ok)
      fail("final registers differ from the stream");
    if (pair) begin
      if (u_model.rollbacks != 2 || u_model.resyncs != 1)
        fail($sformatf(
             "%0d rollbacks and %0d resynchronizations, expected 2 and 1",
             u_model.rollbacks,
             u_model.resyncs
             ));
      apb_expect(RDD_REG_CNT_ROLLBACK, 32'hFFFF_FFFF, 32'd2, "rollback count");
      apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, 32'd1, "resynchronization count");
      apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {
                 6'd0, 2'd3, 11'd0, 5'(RDD_GRP_ACK), 4'd0, RDD_CLS_RECOVERED},
                 "latest error record");
      expect_model_counts();
    end else begin
      expect_counts(u_model.resync_rollbacks, 1 - u_model.resync_rollbacks);
    end
    expect_releases();
  endtask

  // Checker outvoted while a compared device read waits at the fabric port behind stores
  function automatic bit device_read_waits();
    foreach (u_model.read_queue[i])
    if (!u_model.read_queue[i].sent && !u_model.read_queue[i].cache[1] &&
        u_model.read_queue[i].handshake + 4 < cycle)
      return u_model.unacked_stores() > 0;
    return 0;
  endfunction

  task automatic test_resync_device();
    bit reached;
    u_fabric.latency_max = 80;
    start();
    wait_until_recoverable();
    while (!device_read_waits() && !(&core_done)) @(negedge clk);
    if (&core_done) begin
      fail("no device read waited behind a buffered store");
      return;
    end
    flip_group(CHK, RDD_GRP_ACK, 1);
    @(negedge clk);
    clear_flips(CHK);
    while (!u_model.resync && !u_model.uncorr_state && !(&core_done)) @(negedge clk);
    while (cycle < u_model.resync_start) @(negedge clk);
    reached = 0;
    foreach (u_model.read_queue[i])
      if (!u_model.read_queue[i].sent && !u_model.read_queue[i].cache[1]) reached = 1;
    if (!reached) missed("the device read left before the resynchronization started");
    wait_recovered(1);
    u_fabric.latency_max = 12;
    if (u_model.uncorr_state) fail("the outvote was declared uncorrectable");
    check_restore_against_log();
    wait_program_end();
    check_final();
    expect_counts(0, 1);
    expect_releases();
  endtask

  // A compared device read still unsent AGE cycles after its handshake, with no buffered store
  // left unacknowledged
  function automatic bit device_read_free(int unsigned age);
    foreach (u_model.read_queue[i])
    if (!u_model.read_queue[i].sent && !u_model.read_queue[i].cache[1] &&
        u_model.read_queue[i].handshake + age < cycle)
      return u_model.unacked_stores() == 0;
    return 0;
  endfunction

  function automatic bit device_read_unsent();
    foreach (u_model.read_queue[i])
    if (!u_model.read_queue[i].sent && !u_model.read_queue[i].cache[1]) return 1;
    return 0;
  endfunction

  // The checker outvoted while a device read that no store holds is still unsent, up to +tries (4)
  // outvotes until one meets a read that is still unsent at S
  task automatic test_resync_device_free();
    bit reached;
    int unsigned age;
    int unsigned tries;
    int unsigned outvotes;
    if (!$value$plusargs("special_age=%d", age)) age = 2;
    if (!$value$plusargs("tries=%d", tries)) tries = 4;
    start();
    wait_until_recoverable();
    check_each_restore = 1;
    reached = 0;
    outvotes = 0;
    while (!reached && outvotes < tries) begin
      while (!device_read_free(age) && !(&core_done)) @(negedge clk);
      if (&core_done) break;
      flip_group(CHK, RDD_GRP_ACK, 1);
      @(negedge clk);
      clear_flips(CHK);
      outvotes++;
      while (!u_model.resync && !u_model.uncorr_state && !(&core_done)) @(negedge clk);
      while (cycle < u_model.resync_start) @(negedge clk);
      reached = device_read_unsent();
      $display("%s: outvote %0d, the device read %s at S %0d", test_name, outvotes,
               reached ? "still waits" : "left", u_model.resync_start);
      wait_recovered(outvotes);
      if (u_model.uncorr_state) begin
        fail("the outvote was declared uncorrectable");
        return;
      end
    end
    if (outvotes == 0) begin
      fail("no device read free of stores waited at the fabric port");
      return;
    end
    if (!reached) missed("every device read left before its resynchronization");
    wait_program_end();
    check_final();
    expect_counts(0, outvotes);
    expect_releases();
    if (restores_checked != outvotes)
      fail($sformatf(
           "%0d restores checked against the commit log, expected %0d", restores_checked, outvotes
           ));
  endtask

  // Atomic (awuser set) or exclusive store (awlock) compared at least AGE cycles ago and still
  // waiting at the fabric port
  function automatic bit special_write_waits(bit atomic, int unsigned age);
    foreach (u_model.chk_aw_queue[i])
    if ((atomic ? u_model.chk_aw_queue[i].user != 0 :
         u_model.chk_aw_queue[i].user == 0 && u_model.chk_aw_queue[i].lock) &&
        u_model.chk_aw_queue[i].cycle + age < cycle)
      return 1;
    return 0;
  endfunction

  int unsigned special_writes_sent = 0;

  always @(posedge clk)
    if (rst_n && fab_awvalid && fab_awready && !fab_awid[RDD_FAB_ID_W-1] &&
        (fab_awuser != 0 || fab_awlock))
      special_writes_sent++;

  // Review row T2 for an atomic (+special=atomic) or an exclusive store (+special=excl): the
  // checker outvoted while the request waits at the fabric port. It must reach the fabric once,
  // after the resume. A request that leaves before S makes the test try the next one, up to
  // +tries (4) outvotes.
  task automatic test_resync_special();
    string special;
    bit atomic;
    bit reached;
    int unsigned age;
    int unsigned tries;
    int unsigned outvotes;
    int unsigned sent_before;
    if (!$value$plusargs("special=%s", special)) special = "atomic";
    if (!$value$plusargs("special_age=%d", age)) age = 6;
    if (!$value$plusargs("tries=%d", tries)) tries = 4;
    atomic = (special == "atomic");
    u_fabric.latency_max = 80;
    start();
    wait_until_recoverable();
    check_each_restore = 1;
    reached = 0;
    outvotes = 0;
    while (!reached && outvotes < tries) begin
      while (!special_write_waits(atomic, age) && !(&core_done)) @(negedge clk);
      if (&core_done) break;
      sent_before = special_writes_sent;
      flip_group(CHK, RDD_GRP_ACK, 1);
      @(negedge clk);
      clear_flips(CHK);
      outvotes++;
      while (!u_model.resync && !u_model.uncorr_state && !(&core_done)) @(negedge clk);
      while (cycle < u_model.resync_start) @(negedge clk);
      reached = (special_writes_sent == sent_before);
      $display("%s: outvote %0d, the %s request %s at S %0d", test_name, outvotes, special,
               reached ? "still waits" : "left", u_model.resync_start);
      wait_recovered(outvotes);
      if (u_model.uncorr_state) begin
        fail("the outvote was declared uncorrectable");
        return;
      end
    end
    u_fabric.latency_max = 12;
    if (outvotes == 0) begin
      fail($sformatf("no %s request waited at the fabric port", special));
      return;
    end
    if (!reached) missed($sformatf("every %s request left before its resynchronization", special));
    wait_program_end();
    check_final();
    expect_counts(0, outvotes);
    expect_releases();
    if (restores_checked != outvotes)
      fail($sformatf(
           "%0d restores checked against the commit log, expected %0d", restores_checked, outvotes
           ));
  endtask

  // Review row T4: the checker outvoted on the signature of an interval that closes in one of
  // the last two main cycles before a requested self-test's halt. The vote is classified with
  // all three cores halted, before the self-test's first injection, and every halt acknowledge
  // is in before the resynchronization close is compared.
  task automatic test_resync_selftest();
    longint unsigned first_access;
    longint unsigned stall;
    longint unsigned halt;
    longint unsigned resync_start;
    longint unsigned resume;
    longint unsigned wait_end;
    longint unsigned schedule;
    int unsigned earlier_selftests;
    bit armed;
    start();
    wait_until_recoverable();
    wait_cycles(3000);

    // Boot latent status cleared
    apb_write(RDD_REG_FAULT, 32'hF);
    check_each_restore = 1;

    corrupt_stall_close(CHK, armed, stall, halt, first_access);
    if (!armed) begin
      wait_program_end();
      return;
    end
    earlier_selftests = g_core[MAIN].u_core.selftests;

    // The stall close of main cycle M is compared in M+5, so S is M+6, H+3, when the third
    // core's halt reaches it
    while (u_model.resyncs == 0 && !u_model.uncorr_state && !(&core_done)) @(negedge clk);
    if (u_model.resyncs == 0) begin
      fail("the checker's signature was never outvoted");
      return;
    end
    resync_start = u_model.resync_start;
    if (resync_start != stall + 6) begin
      missed($sformatf(
             "resynchronization start %0d, stall close in %0d, halt %0d", resync_start, stall, halt
             ));
      wait_program_end();
      return;
    end
    while (u_model.halt_wait_end() == 64'hFFFF_FFFF_FFFF_FFFF && !(&core_done)) @(negedge clk);
    wait_end = u_model.halt_wait_end();
    $display("resync_selftest: halt %0d, S %0d, E S+%0d", halt, resync_start,
             wait_end - resync_start);
    if (wait_end > resync_start + u_model.RESYNC_COMPARE - 1)
      fail($sformatf(
           "the halt wait ended in S+%0d, after the close's compare", wait_end - resync_start));

    // The schedule runs from the later of the close's compare in S+6 and E
    schedule = resync_start + u_model.RESYNC_COMPARE;
    if (wait_end > schedule) schedule = wait_end;
    while (!core_in[MAIN].resume && !u_model.uncorr_state && !(&core_done)) @(negedge clk);
    resume = cycle;
    if (u_model.uncorr_state) begin
      fail("an outvote during the self-test's wait was declared uncorrectable");
      return;
    end
    if (resume != schedule + u_model.RESYNC_LENGTH - u_model.RESYNC_COMPARE)
      fail($sformatf(
           "main_resume in S+%0d, the schedule gives S+%0d",
           resume - resync_start,
           schedule + u_model.RESYNC_LENGTH - u_model.RESYNC_COMPARE - resync_start
           ));
    if (g_core[MAIN].u_core.selftests != earlier_selftests)
      fail("the self-test ran before the resynchronization");

    // The self-test runs after the resume
    while (g_core[MAIN].u_core.selftests == earlier_selftests && !u_model.uncorr_state &&
           !(&core_done))
      @(negedge clk);
    if (g_core[MAIN].u_core.selftests == earlier_selftests)
      fail("the requested self-test never ran");
    apb_expect(RDD_REG_STATUS, 32'h600, 32'h600, "STATUS after the self-test");
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "self-test result");
    apb_expect(REG_ST_VOTE, 32'hFFFF, 32'hFFFF, "self-test vote result");
    apb_expect(RDD_REG_CORES, 32'h7FF, 32'h3, "core count with no core masked");
    wait_program_end();
    check_final();
    if (u_fcu.rise_count(
            0
        ) != 1 || u_fcu.rise_count(
            1
        ) != 0 || u_fcu.last_rise(
            2
        ) > longint'(first_access))
      fail("fault outputs other than one recovered fault after the first request");
    if (restores_checked != 1)
      fail($sformatf("%0d restores checked against the commit log, expected 1", restores_checked));
    expect_counts(0, 1);
    expect_first(RDD_CLS_RECOVERED, RDD_SRC_SIG, CHK);
    expect_releases();
  endtask

  // Checker outvoted in its acknowledge group +after cycles after a requested self-test's
  // main_resume, so the resynchronization halts the cores before their restore_ack of that resume
  task automatic test_resync_after_selftest();
    longint unsigned after;
    longint unsigned resume;
    longint unsigned when;
    if (!$value$plusargs("after=%d", after)) after = 2;
    start();
    wait_until_recoverable();
    wait_cycles(3000);
    apb_write(RDD_REG_FAULT, 32'hF);
    check_each_restore = 1;
    apb_write(RDD_REG_CTRL, 32'h1);
    while (!core_in[MAIN].resume && !(&core_done)) @(negedge clk);
    if (!core_in[MAIN].resume) begin
      fail("the requested self-test never resumed the cores");
      return;
    end
    resume = cycle;
    wait_cycles(int'(after));
    corrupt_group(CHK, RDD_GRP_ACK, when);
    wait_recovered(1);
    if (u_model.uncorr_state) begin
      fail("an outvote right after a self-test was declared uncorrectable");
      return;
    end
    $display("resync_after_selftest: self-test resume %0d, checker flipped in %0d, S %0d", resume,
             when, u_model.resync_start);
    if (u_model.resync_start != when + LAG - core_lag(CHK) + 3)
      fail($sformatf(
           "resynchronization start %0d, the vote of cycle %0d gives %0d",
           u_model.resync_start,
           when + LAG - core_lag(
               CHK
           ),
           when + LAG - core_lag(
               CHK
           ) + 3
           ));
    if (g_core[MAIN].u_core.rollbacks != 1)
      fail("the main core model saw no resume with restore writes");
    wait_program_end();
    check_final();
    if (restores_checked != 1)
      fail($sformatf("%0d restores checked against the commit log, expected 1", restores_checked));
    expect_counts(0, 1);
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, CHK);
    expect_releases();
  endtask

  // Outvote in the interval after a device read, main or checker
  task automatic test_outvote_after_device();
    string which;
    int core;
    longint first;
    longint unsigned after;
    if (!$value$plusargs("core=%s", which)) which = "chk";
    core = core_number(which);
    if (!$value$plusargs("after=%d", after)) after = 300;
    first = first_instruction(RDD_FLAG_DEVICE, after);
    if (first < 0) begin
      fail("the program has no device read after the chosen point");
      return;
    end
    start();
    corrupt_at[core].push_back(first + 1);
    wait_recovered(1);
    if (u_model.uncorr_state) fail("the outvote was declared uncorrectable");
    check_restore_against_log();
    wait_program_end();
    check_final();
    if (core == MAIN && u_model.replay_answers == 0)
      fail("the re-executed device read was not answered from the log");
    expect_counts(core == MAIN ? 1 : 0, core == MAIN ? 0 : 1);
    expect_releases();
  endtask

  // Outvotes just before fences, so the next interval often closes as the outvote counts
  task automatic test_outvote_at_close();
    string which;
    int core;
    longint fence;
    longint unsigned after;
    int unsigned count;
    if (!$value$plusargs("core=%s", which)) which = "chk";
    core = core_number(which);
    if (!$value$plusargs("after=%d", after)) after = 300;
    if (!$value$plusargs("count=%d", count)) count = 10;
    start();
    for (int i = 0; i < count; i++) begin
      fence = first_instruction(RDD_FLAG_FENCE, after);
      if (fence < 0) break;
      corrupt_at[core].push_back(fence - 1);
      after = fence + 60;
    end
    if (corrupt_at[core].size() == 0) begin
      fail("the program has no fence");
      return;
    end
    wait_program_end();
    check_final();
    if (u_model.rollbacks + u_model.resyncs == 0) fail("no outvote was recovered");
    if (u_model.close_coincidences == 0) missed("no close fell in the cycle of an outvote");
    expect_releases();
  endtask

  // Checker outvoted and a write error on a released store in one run
  task automatic test_outvote_write_error();
    longint unsigned at;
    int unsigned index;
    if (!$value$plusargs("store=%d", index)) index = 5;
    if (!$value$plusargs("at=%d", at)) at = 700;
    u_fabric.wrerr_store_index = index;
    start();
    apb_write(RDD_REG_FAULT, 32'hF);
    corrupt_at[CHK].push_back(at);
    wait_recovered(1);
    check_restore_against_log();
    wait_program_end();
    check_final();
    if (!u_fabric.wrerr_given) fail("the program released too few stores for the error");
    apb_expect(RDD_REG_FAULT, 32'hF, 32'h9, "fault status after an outvote and a write error");
    apb_expect(RDD_REG_CNT_WRERR, 32'hFFFF_FFFF, 32'h1, "write error count");
    expect_counts(0, 1);
    expect_releases();
  endtask

  // Checker outvoted so that T+2 of each vote falls in the head cycle of a compared read of the
  // main core (A+4, with A its third core handshake) or one or two cycles later, before the
  // read has left. Only the vote then keeps the read from the fabric port.
  task automatic test_outvote_at_head();
    longint unsigned handshake;
    int unsigned count;
    int unsigned done;
    if (!$value$plusargs("count=%d", count)) count = 6;
    start();
    wait_until_recoverable();
    done = 0;
    while (done < count && !(&core_done) && !u_model.uncorr_state) begin
      handshake = 0;
      while (handshake == 0 && !(&core_done)) begin
        @(negedge clk);
        if (model_out[MAIN].arvalid && core_in[MAIN].arready && model_out[MAIN].arcache[1] &&
            !core_in[MAIN].halt)
          handshake = cycle;
      end
      if (handshake == 0) break;

      // The checker's acknowledge of main cycle handshake + 4 + k is voted in T, where
      // T+2 = A+4+k
      while (cycle < handshake + 4 + done % 3) @(negedge clk);
      flip_group(CHK, RDD_GRP_ACK, 1);
      @(negedge clk);
      clear_flips(CHK);
      done++;
      wait_recovered(done);
      wait_cycles(100);
    end
    if (done == 0) begin
      fail("the main core issued no read after the first target");
      return;
    end
    wait_program_end();
    check_final();
    $display("%s: %0d outvotes, %0d with a free head read in T+2", test_name, done,
             u_model.blocks_waiting);
    if (u_model.blocks_waiting == 0)
      missed("no outvote met a head read that only the vote could hold");
    expect_counts(0, done);
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, CHK);
    expect_releases();
  endtask

  // Outvotes swept around compared requests
  // Offsets count from the head cycle H = A+4 of a request (A its third core handshake) to T+2
  // of the vote, the first cycle in which the vote holds new core requests back.
  localparam int SWEEP_GROUPS = RDD_CMP_GROUPS + 1;
  localparam int SWEEP_SIG = RDD_CMP_GROUPS;
  localparam int SWEEP_SPAN = 3;
  localparam int SWEEP_OFFSETS = 2 * SWEEP_SPAN + 1;

  // Checker boundary records to change, by PC
  logic [RDD_XLEN-1:0] boundary_flips[$];
  int unsigned boundary_flips_done = 0;

  string sweep_request = "read";
  longint unsigned sweep_heads[$];
  longint unsigned sweep_shows[$];
  int unsigned sweep_cells[SWEEP_GROUPS][SWEEP_OFFSETS];
  int unsigned sweep_show_cells[SWEEP_GROUPS][SWEEP_OFFSETS];

  // Fabric port hold: from block_from until the main core's resume no core request may rise
  localparam longint unsigned NO_CYCLE = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned block_from = NO_CYCLE;
  string block_case;
  bit fab_ar_busy;
  bit fab_aw_busy;

  function automatic bit request_kind_matches(bit write, logic [3:0] cache,
                                              logic [RDD_AXI_USER_W-1:0] user);
    case (sweep_request)
      "read":   return !write && cache[1];
      "device": return !write && !cache[1];
      "atomic": return write && user != RDD_AMO_NONE;
      default:  return write && user == RDD_AMO_NONE;
    endcase
  endfunction

  // Main core handshake of a request of the swept kind in this cycle
  function automatic bit sweep_handshake();
    if (core_in[MAIN].halt) return 0;
    if (model_out[MAIN].arvalid && core_in[MAIN].arready && request_kind_matches(
            0, model_out[MAIN].arcache, '0
        ))
      return 1;
    return model_out[MAIN].awvalid && core_in[MAIN].awready && request_kind_matches(
        1, model_out[MAIN].awcache, model_out[MAIN].awuser
    );
  endfunction

  always @(posedge clk) begin
    bit ar_new;
    bit aw_new;
    string channel;
    ar_new = fab_arvalid && !fab_arid[RDD_FAB_ID_W-1] && !fab_ar_busy;
    aw_new = fab_awvalid && !fab_awid[RDD_FAB_ID_W-1] && !fab_aw_busy;
    if (rst_n && block_from != NO_CYCLE && cycle >= block_from && (ar_new || aw_new)) begin
      if (ar_new) channel = "read";
      else channel = "write";
      fail($sformatf(
           "new core %s to 0x%0h at the fabric port in cycle %0d, %0d cycles after T+2 (%s)",
           channel,
           ar_new ? fab_araddr : fab_awaddr,
           cycle,
           cycle - block_from,
           block_case
           ));
    end
    if (core_in[MAIN].resume) block_from = NO_CYCLE;
    if (rst_n && ((ar_new && request_kind_matches(
            0, fab_arcache, '0
        )) || (aw_new && request_kind_matches(
            1, fab_awcache, fab_awuser
        ))))
      sweep_shows.push_back(cycle);
    fab_ar_busy <= rst_n && fab_arvalid && !fab_arready;
    fab_aw_busy <= rst_n && fab_awvalid && !fab_awready;
  end

  // Vote events as the model classifies them, and heads of the swept kind, three cycles of hold
  // pipeline and four of issue queue after the main core's handshake
  bit sweep_on = 0;
  longint unsigned vote_cycles[$];
  int unsigned votes_seen = 0;

  always @(negedge clk)
    if (sweep_on) begin
      if (u_model.blocks != votes_seen) begin
        votes_seen = u_model.blocks;
        vote_cycles.push_back(u_model.block_cycle);
      end
      while (vote_cycles.size() > 0 && vote_cycles[0] + 64 < cycle) void'(vote_cycles.pop_front());
      if (sweep_handshake()) sweep_heads.push_back(cycle + LAG + 4);
      while (sweep_heads.size() > 0 && sweep_heads[0] + 64 < cycle) void'(sweep_heads.pop_front());
      while (sweep_shows.size() > 0 && sweep_shows[0] + 64 < cycle) void'(sweep_shows.pop_front());
    end

  // Offsets of a vote whose T+2 is in vote from every head and first show within the span
  function automatic void sweep_score(int group, longint unsigned vote);
    foreach (sweep_heads[i])
    if (sweep_heads[i] + SWEEP_SPAN >= vote && vote + SWEEP_SPAN >= sweep_heads[i])
      sweep_cells[group][int'(vote-sweep_heads[i])+SWEEP_SPAN]++;
    foreach (sweep_shows[i])
    if (sweep_shows[i] + SWEEP_SPAN >= vote && vote + SWEEP_SPAN >= sweep_shows[i])
      sweep_show_cells[group][int'(vote-sweep_shows[i])+SWEEP_SPAN]++;
  endfunction

  // The next rollback must not return to the target of the last one
  function automatic bit rollback_target_fresh();
    if (!u_model.last_rollback_valid) return 1;
    return u_model.ivl[u_model.target_id].insns != u_model.ivl[u_model.last_rollback_target].insns;
  endfunction

  // Flip one group of one core in the given cycle, if the group is live there
  task automatic flip_at(int core, int group, longint unsigned when, output bit done);
    while (cycle < when) @(negedge clk);
    done = group_live(core, group);
    if (!done) return;
    flip_group(core, group, 1);
    @(negedge clk);
    clear_flips(core);
  endtask

  // A main core outvote with both trailing cores changed alike, where the main core's own copy
  // would have to change before we know of the request
  task automatic flip_trailing_alike(int group, longint unsigned vote_cycle, output bit done);
    bit chk_done;
    bit third_done;
    fork
      flip_at(CHK, group, vote_cycle - 1, chk_done);
      flip_at(THIRD, group, vote_cycle, third_done);
    join
    done = chk_done && third_done;
  endtask

  // A PC bit of the main core's boundary record of this cycle is flipped when a trailing core
  // retires it, which changes only that core's signature of the interval the record closes. The
  // checker's copy goes through the boundary flips below, which own its PC flips.
  task automatic flip_signature(int core, int lane);
    longint unsigned main_cycle;
    main_cycle = cycle;
    if (core == CHK) begin
      boundary_flips.push_back(model_out[MAIN].ret_pc[lane*RDD_XLEN+:RDD_XLEN]);
      return;
    end
    while (cycle < main_cycle + core_lag(core)) @(negedge clk);
    flip[core].ret_pc = (RDD_XLEN * 2)'(64'h4) << (RDD_XLEN * lane);
    @(negedge clk);
    flip[core].ret_pc = '0;
  endtask

  // Lane of a boundary record that the main core retires in this cycle, -1 if none. The interval
  // closes after it.
  function automatic int boundary_lane();
    if (core_in[MAIN].halt || !core_in[MAIN].ret_ready) return -1;
    for (int lane = 0; lane < 2; lane++)
    if (model_out[MAIN].ret_valid[lane] &&
        model_out[MAIN].ret_flags[lane*RDD_FLAGS_W+RDD_FLAG_BOUNDARY])
      return lane;
    return -1;
  endfunction

  task automatic test_outvote_sweep();
    string which;
    int core;
    int unsigned groups;
    int unsigned require;
    int unsigned tries;
    int unsigned cell_tries;
    int unsigned planted;
    int unsigned attempts;
    int unsigned cell_attempts[SWEEP_GROUPS][SWEEP_OFFSETS];
    int unsigned sig_attempts;
    which = "chk";
    void'($value$plusargs("core=%s", which));
    void'($value$plusargs("request=%s", sweep_request));
    core = core_number(which);
    if (!$value$plusargs("groups=%h", groups)) groups = (1 << SWEEP_GROUPS) - 1;
    if (!$value$plusargs("require=%h", require)) require = groups;
    if (!$value$plusargs("tries=%d", tries)) tries = 400;
    if (!$value$plusargs("cell_tries=%d", cell_tries)) cell_tries = 6;
    cell_attempts = '{default: '{default: 0}};
    if (groups[RDD_GRP_INV]) begin
      for (int line = 0; line < 64; line++)
      u_fabric.inv_lines.push_back(40'(64'h8000_0000 + 64 * line) >> RDD_LINE_LSB);
      u_fabric.inv_pct = 10;
    end
    start();
    wait_until_recoverable();
    sweep_on = 1;
    planted = 0;
    attempts = 0;
    sig_attempts = 0;
    while (attempts < tries && !(&core_done) && !u_model.uncorr_state) begin
      longint unsigned head;
      longint unsigned vote;
      int group;
      int offset;
      int lane;
      int unsigned best;
      bit done;
      bit found;

      // Ready for the next outvote once the last recovery has ended
      @(negedge clk);
      if (u_model.roll_phase != 0 || u_model.rollbacks + u_model.resyncs < planted ||
          (core == MAIN && !rollback_target_fresh()) || !u_model.target_recoverable())
        continue;

      // Signature: a boundary record retired now closes its interval, which is voted with
      // T+2 five cycles later. Whether a request follows is scored afterwards.
      lane  = boundary_lane();
      group = -1;
      if (lane >= 0 && groups[SWEEP_SIG] && sig_attempts < cell_tries * SWEEP_OFFSETS) begin
        for (offset = -SWEEP_SPAN; offset <= SWEEP_SPAN; offset++)
        if (sweep_cells[SWEEP_SIG][offset+SWEEP_SPAN] == 0) group = SWEEP_SIG;
      end
      if (group == SWEEP_SIG) begin
        vote = cycle + 5;
        sig_attempts++;
        block_from = vote;
        block_case = $sformatf("%s outvoted on the signature, T+2 in %0d", which, vote);
        attempts++;
        if (core == MAIN) begin
          flip_signature(CHK, lane);
          flip_signature(THIRD, lane);
        end else begin
          flip_signature(core, lane);
        end
        done = 1;
      end else if (sweep_handshake()) begin
        // Output groups: the open cell with the fewest tries, while it has tries left
        head = cycle + LAG + 4;
        best = cell_tries;
        for (int g = 0; g < RDD_CMP_GROUPS; g++)
        for (int k = 0; k < SWEEP_OFFSETS; k++)
        if (groups[g] && sweep_cells[g][k] == 0 && cell_attempts[g][k] < best) begin
          best   = cell_attempts[g][k];
          group  = g;
          offset = k - SWEEP_SPAN;
        end
        if (group < 0) continue;
        attempts++;
        cell_attempts[group][offset+SWEEP_SPAN]++;
        vote = longint'(head) + longint'(offset);
        block_from = vote;
        block_case =
            $sformatf("%s outvoted in group %0d, T+2 in %0d, head %0d", which, group, vote, head);
        if (core == MAIN && vote - 2 - LAG < cycle) flip_trailing_alike(group, vote - 2, done);
        else flip_at(core, group, vote - 2 - (LAG - core_lag(core)), done);
      end else begin
        continue;
      end

      if (!done) begin
        block_from = NO_CYCLE;
        continue;
      end
      planted++;
      while (cycle < vote + 3) @(negedge clk);
      found = 0;
      foreach (vote_cycles[i]) if (vote_cycles[i] == vote) found = 1;
      if (!found)
        fail($sformatf("%s: the model classified no vote event in %0d", block_case, vote));
      else sweep_score(group, vote);
      wait_recovered(planted);
      if (u_model.uncorr_state) fail($sformatf("%s was declared uncorrectable", block_case));
    end
    wait_program_end();
    check_final();
    expect_releases();
    expect_counts(core == MAIN ? planted : 0, core == MAIN ? 0 : planted);

    // Cells reached, by group and offset from the head and from the first show at the fabric
    for (int g = 0; g < SWEEP_GROUPS; g++) begin
      string heads;
      string shows;
      heads = "";
      shows = "";
      for (int k = 0; k < SWEEP_OFFSETS; k++) begin
        heads = {heads, $sformatf(" %2d", sweep_cells[g][k])};
        shows = {shows, $sformatf(" %2d", sweep_show_cells[g][k])};
        if (require[g] && sweep_cells[g][k] == 0)
          missed(
              $sformatf(
              "%s %s: group %0d never voted at offset %0d", which, sweep_request, g, k - SWEEP_SPAN
              ));
      end
      $display("sweep group %0d, offsets -3..3 from the head:%s, from the first show:%s", g, heads,
               shows);
    end
    $display("%s: %0d outvotes of %s around %s requests in %0d tries, %0d held valid cycles",
             test_name, planted, which, sweep_request, attempts, u_fabric.held_cycles);
    if (planted == 0) fail("no outvote was placed");
  endtask

  // Every restore is compared with the commit log as it resumes, whatever the test, so a run
  // with several recoveries checks each one. A test that sets check_each_restore already has
  // that compare made and counted above. A resynchronization must also restore exactly the
  // main core's retired count, which retired_count still holds in the resume cycle.
  int unsigned restores_compared = 0;

  always @(negedge clk)
    if (u_model.restores != restores_compared) begin
      restores_compared = u_model.restores;
      if (!check_each_restore) check_restore_against_log();
      if (u_model.resync && !u_model.resync_rolled &&
          u_model.last_restore_insns != retired_count[MAIN])
        fail($sformatf(
             "resynchronization restored instruction %0d, the main core retired %0d",
             u_model.last_restore_insns,
             retired_count[MAIN]
             ));
    end

  // Reduced triple build
  function automatic bit special_record(int i);
    return log_flags[i][RDD_FLAG_DEVICE] || log_flags[i][RDD_FLAG_ATOMIC] ||
        log_flags[i][RDD_FLAG_EXCL];
  endfunction

  // PCs of the boundary records of fences that a run of store-watermark stores follows
  function automatic void group_boundaries(ref logic [RDD_XLEN-1:0] pcs[$]);
    int stores;
    for (int i = 0; i + 1 < log_pc.size(); i++) begin
      if (!log_flags[i][RDD_FLAG_BOUNDARY] || !log_flags[i+1][RDD_FLAG_FENCE]) continue;
      stores = 0;
      for (int k = i + 2; k < log_pc.size() && k < i + 2 + RDD_VSB_CLOSE_STORES; k++)
      if (log_store[k] && !special_record(k) && !log_flags[k][RDD_FLAG_BOUNDARY]) stores++;
      if (stores == RDD_VSB_CLOSE_STORES) pcs.push_back(log_pc[i]);
    end
  endfunction

  // Checker boundary records chosen by PC get a flipped PC bit, which reaches only the
  // checker's accumulator, so the interval that the record closes is outvoted
  always @(negedge clk) begin
    logic [1:0] lanes;
    int found;
    lanes = '0;
    for (int lane = 0; lane < 2; lane++) begin
      found = -1;
      if (model_out[CHK].ret_valid[lane] && core_in[CHK].ret_ready &&
          model_out[CHK].ret_flags[lane*RDD_FLAGS_W+RDD_FLAG_BOUNDARY])
        foreach (boundary_flips[i])
        if (found < 0 && boundary_flips[i] == model_out[CHK].ret_pc[lane*RDD_XLEN+:RDD_XLEN])
          found = i;
      if (found >= 0) begin
        lanes[lane] = 1;
        boundary_flips.delete(found);
        boundary_flips_done++;
      end
    end
    flip[CHK].ret_pc = {{RDD_XLEN{lanes[1]}} & 64'h4, {RDD_XLEN{lanes[0]}} & 64'h4};
  end

  // A clean run that went through short-pool drops and store-watermark closes
  task automatic test_reduced_program();
    test_program();
    $display("%s: %0d store-watermark closes, %0d short-pool drops", test_name,
             u_model.store_closes, u_model.short_drops);
    if (u_model.store_closes == 0) missed("no store-watermark close");
    if (u_model.short_drops == 0) missed("no checkpoint dropped by a short pool");
  endtask

  // The block reset while the program runs. The core counters are sampled every cycle and
  // latched when the reset falls, because the reset clears them.
  bit running_main_done;
  longint unsigned running_main_retired;
  bit reset_main_done;
  longint unsigned reset_main_retired;

  always @(posedge clk)
    if (rst_n) begin
      running_main_done <= core_done[MAIN];
      running_main_retired <= retired_count[MAIN];
    end

  always @(negedge rst_n) begin
    reset_main_done = running_main_done;
    reset_main_retired = running_main_retired;
  end

  task automatic test_reset_traffic();
    test_reset();
    $display("%s: reset after %0d of %0d instructions", test_name, reset_main_retired,
             log_instructions());
    if (reset_main_done || reset_main_retired == 0)
      missed("the block was not reset while the program ran");
  endtask

  // Outvotes of the checker from chosen points. The interval compared in the classification
  // cycle of each one is kept, and the run must end on Spike's state with one
  // resynchronization for each point.
  int unsigned outvotes_dropped;

  task automatic run_outvotes(int unsigned planned);
    int unsigned seen;
    seen = 0;
    outvotes_dropped = 0;
    while (!(&core_done) && !u_model.uncorr_state && cycle < timeout_cycles) begin
      @(negedge clk);
      if (u_model.resyncs == seen) continue;
      seen = u_model.resyncs;
      foreach (u_model.ivl[id])
      if (u_model.ivl[id].result_cycle == u_model.resync_start - 1 &&
          u_model.ivl[id].result == 1 && u_model.ivl[id].drop_kind == u_model.DROP_SHORT) begin
        $display("%s: interval %0d, dropped in cycle %0d, outvoted in cycle %0d", test_name, id,
                 u_model.ivl[id].drop_cycle, u_model.resync_start - 1);
        outvotes_dropped++;
      end
    end
    wait_program_end();
    check_final();
    $display("%s: %0d outvotes planned, %0d resynchronizations, %0d restores compared", test_name,
             planned, u_model.resyncs, restores_checked);
    $display(
        "%s: %0d short-pool drops, %0d store-watermark closes, %0d in the cycle of an outvote",
        test_name, u_model.short_drops, u_model.store_closes, u_model.store_close_coincidences);
    expect_counts(0, planned);
    expect_first(RDD_CLS_RECOVERED, RDD_SRC_SIG, CHK);
    expect_releases();
  endtask

  // Checker outvoted on the interval that the boundary record of a fence closes, with a group
  // of four stores after the fence (+count groups, every +spacing-th from the third). The
  // store-watermark close after the group counts in the cycle of the outvote when the fourth
  // store retires on the main port four cycles after the boundary record.
  task automatic test_outvote_at_watermark();
    logic [RDD_XLEN-1:0] pcs[$];
    int unsigned count;
    int unsigned spacing;
    int unsigned planned;
    if (!$value$plusargs("count=%d", count)) count = 12;
    if (!$value$plusargs("spacing=%d", spacing) || spacing == 0) spacing = 3;
    group_boundaries(pcs);
    planned = 0;
    for (int g = 2; g < pcs.size() && planned < count; g += spacing) begin
      boundary_flips.push_back(pcs[g]);
      planned++;
    end
    if (planned == 0) begin
      fail("the program has no fence before a group of store-watermark stores");
      return;
    end
    start();
    run_outvotes(planned);
    if (boundary_flips_done != planned)
      fail($sformatf(
           "%0d of %0d chosen boundary records retired on the checker port",
           boundary_flips_done,
           planned
           ));
    if (u_model.store_close_coincidences == 0)
      missed("no store-watermark close counted in the cycle of an outvote");
  endtask

  // Checker outvoted on the values of instructions +at, +at plus +spacing and so on (+count).
  // A short pool drops many checkpoints here, so some outvoted interval has lost its own, its
  // match moves no target, and the resynchronization close alone must give the restore.
  task automatic test_dropped_resync();
    longint unsigned at;
    int unsigned count;
    int unsigned spacing;
    int unsigned planned;
    if (!$value$plusargs("at=%d", at)) at = 300;
    if (!$value$plusargs("count=%d", count)) count = 24;
    if (!$value$plusargs("spacing=%d", spacing) || spacing == 0) spacing = 150;
    planned = 0;
    for (int i = 0; i < count && at + i * spacing < log_instructions(); i++) begin
      corrupt_at[CHK].push_back(at + i * spacing);
      planned++;
    end
    start();
    run_outvotes(planned);
    if (outvotes_dropped == 0) missed("no outvoted interval had lost its checkpoint");
  endtask

  // Probes of outcomes that meet a resynchronization

  // Recoveries so far, each resynchronization that became a rollback counted twice
  function automatic int unsigned recoveries();
    return u_model.rollbacks + u_model.resyncs;
  endfunction

  // Until the sequence that follows an outvote placed with BEFORE recoveries has ended
  task automatic wait_sequence_end(int unsigned earlier_count, longint unsigned limit = 20000);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while ((recoveries() == earlier_count || u_model.roll_phase != 0) && !u_model.uncorr_state &&
           !(&core_done)) begin
      @(negedge clk);
      if (cycle - start_cycle > limit) begin
        fail("the sequence did not end");
        return;
      end
    end
  endtask

  // Ready for the next outvote: the last sequence has ended, a rollback to the target would not
  // repeat the previous one, and the target is recoverable
  task automatic wait_outvote_ready();
    do
      @(negedge clk);
    while (!(&core_done) && !u_model.uncorr_state &&
           (u_model.roll_phase != 0 || !rollback_target_fresh() || !u_model.target_recoverable()));
  endtask

  // Instruction count at which the open interval closes on length, or 0 when the model has not
  // taken the newest close yet
  function automatic longint unsigned length_closing();
    if (!u_model.ivl.exists(u_model.open_id - 1)) return 0;
    if (u_model.ivl[u_model.open_id-1].count_cycle + 3 > cycle) return 0;
    return u_model.ivl[u_model.open_id-1].insns + u_model.cfg_ivl_len;
  endfunction

  // The main core retires the last record of an interval in this cycle
  function automatic bit main_closes_now();
    longint unsigned closing;
    longint unsigned count;
    if (core_in[MAIN].halt || !core_in[MAIN].ret_ready) return 0;
    if (boundary_lane() >= 0) return 1;
    closing = length_closing();
    if (closing == 0) return 0;
    count = retired_count[MAIN];
    for (int lane = 0; lane < 2; lane++)
    if (model_out[MAIN].ret_valid[lane] &&
        !model_out[MAIN].ret_flags[lane*RDD_FLAGS_W+RDD_FLAG_CONT] &&
        !model_out[MAIN].ret_flags[lane*RDD_FLAGS_W+RDD_FLAG_BOUNDARY] &&
        ++count
        == closing)
      return 1;
    return 0;
  endfunction

  function automatic bit main_lane0_retires();
    return !core_in[MAIN].halt && core_in[MAIN].ret_ready && model_out[MAIN].ret_valid[0];
  endfunction

  // A PC bit of the third core's lane 0 record in main cycle WHEN plus its lag, if that record
  // is the main core's record of cycle WHEN. Only the third core's signature changes.
  task automatic flip_third_record(longint unsigned when, logic [RDD_XLEN-1:0] pc, output bit done);
    while (cycle < when + LAG) @(negedge clk);
    done = model_out[THIRD].ret_valid[0] && core_in[THIRD].ret_ready &&
        model_out[THIRD].ret_pc[RDD_XLEN-1:0] === pc;
    if (!done) return;
    flip[THIRD].ret_pc = (RDD_XLEN * 2)'(64'h4);
    @(negedge clk);
    flip[THIRD].ret_pc = '0;
  endtask

  // The checker outvoted on its acknowledge in cycle c, so S is c+4, and the third core's
  // signature of the interval that holds the main record of cycle y changed. +offset=d aims
  // the interval's compare at S+d: -1 is the outvote's own cycle (no majority), 0 to 5 a pending
  // interval compared while the checker is masked, and 6 the resynchronization close. Each try
  // that misses d is still a recovery that the model predicts, up to +tries.
  task automatic test_resync_pair_sig();
    int wanted;
    int unsigned tries;
    int lead;
    int unsigned attempts;
    int unsigned earlier_count;
    int unsigned resyncs_before;
    int reached;
    bit hit;
    bit chk_done;
    bit third_done;
    longint unsigned y;
    longint unsigned c;
    longint unsigned closing;
    logic [RDD_XLEN-1:0] pc;
    if (!$value$plusargs("offset=%d", wanted)) wanted = 6;
    if (!$value$plusargs("tries=%d", tries)) tries = 40;
    if (wanted < -1 || wanted > 6) begin
      fail("+offset must be -1 to 6");
      return;
    end
    lead = (wanted >= 6) ? 14 : wanted - 1;
    start();
    wait_until_recoverable();
    hit = 0;
    attempts = 0;
    while (!hit && attempts < tries && !(&core_done) && !u_model.uncorr_state) begin
      wait_outvote_ready();
      if (&core_done || u_model.uncorr_state) break;

      // A close seen now fixes c for the offsets up to 1. From 2 on the checker is flipped now,
      // lead instructions before the open interval's length close.
      if (wanted <= 1) begin
        if (!main_closes_now() || !main_lane0_retires()) continue;
        y = cycle;
        c = longint'(y) + 1 - longint'(wanted);
      end else begin
        closing = length_closing();
        if (closing == 0 || !main_lane0_retires() || boundary_lane() >= 0 ||
            main_retired_now() >= closing || main_retired_now() + lead < closing)
          continue;
        y = cycle;
        c = y;
      end
      pc = model_out[MAIN].ret_pc[RDD_XLEN-1:0];
      attempts++;
      earlier_count  = recoveries();
      resyncs_before = u_model.resyncs;
      fork
        flip_at(CHK, RDD_GRP_ACK, c, chk_done);
        flip_third_record(y, pc, third_done);
      join
      wait_sequence_end(earlier_count);
      if (u_model.uncorr_state) begin
        fail($sformatf("try %0d was declared uncorrectable", attempts));
        break;
      end
      reached = -2;
      if (u_model.resyncs == resyncs_before && u_model.last_vote_cycle == c + 3 &&
          u_model.last_vote_core == 3 && u_model.last_vote_sig)
        reached = -1;
      else if (u_model.resyncs == resyncs_before + 1 && u_model.resync_pair_differed &&
               u_model.pair_diff_sig)
        reached = int'(u_model.pair_diff_cycle) - int'(u_model.resync_start);
      $display("%s: try %0d, checker flipped in %0d, third core record of main cycle %0d %s, %s",
               test_name, attempts, c, y, third_done ? "flipped" : "not flipped",
               reached == -2 ? "no signature difference of the pair" : $sformatf
               ("compare in S%s%0d", reached < 0 ? "-" : "+", reached < 0 ? -reached : reached));
      if (reached == wanted) begin
        hit = 1;
        apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {
                   6'd0,
                   2'd3,
                   11'd0,
                   (wanted < 0) ? 5'(RDD_GRP_ACK) : 5'(RDD_SRC_SIG),
                   4'd0,
                   RDD_CLS_RECOVERED
                   }, "latest error record");
      end else if (wanted >= 2 && reached >= 0) begin
        if (reached < wanted) lead++;
        else if (lead > 1) lead--;
      end
    end
    if (!hit)
      missed(
          $sformatf(
          "no try gave the compare in S%s%0d in %0d tries", wanted < 0 ? "" : "+", wanted, attempts
          ));
    wait_program_end();
    check_final();
    expect_model_counts();
    expect_releases();
  endtask

  // The voting pair differs in the drain of a resynchronization under a rollback rule:
  // +rule=escalate with ESC_COUNT 2 (the outvote and the rollback reach it), +rule=repeat right
  // after a main core outvote (the rollback would return to that rollback's target), or
  // +rule=after, a second difference of the pair before E (an after-effect)
  task automatic test_resync_pair_rule();
    string rule;
    longint unsigned at;
    longint unsigned c;
    bit done;
    bit repeated;
    int expected_rule;
    if (!$value$plusargs("rule=%s", rule)) rule = "after";
    if (!$value$plusargs("at=%d", at)) at = 700;
    expected_rule = (rule == "escalate") ? RDD_SRC_ESCALATE : (rule == "repeat") ? RDD_SRC_REPEAT : -1;
    if (expected_rule >= 0) check_final_state = 0;
    start();
    if (rule == "repeat") begin
      corrupt_at[MAIN].push_back(at);
      while ((u_model.rollbacks == 0 || u_model.roll_phase != 0) && !u_model.uncorr_state &&
             !(&core_done))
      @(negedge clk);
      if (u_model.rollbacks != 1 || u_model.uncorr_state) begin
        fail("the main core outvote did not roll back");
        return;
      end
    end else begin
      wait_until_recoverable();
    end
    repeated = u_model.last_rollback_valid &&
        u_model.ivl[u_model.target_id].insns == u_model.ivl[u_model.last_rollback_target].insns;
    if (rule == "repeat" && !repeated) missed("the target moved before the checker was outvoted");
    c = cycle + 1;
    flip_at(CHK, RDD_GRP_ACK, c, done);
    flip_at(THIRD, RDD_GRP_ACK, c + 4, done);
    if (rule == "after") flip_at(THIRD, RDD_GRP_ACK, c + 7, done);
    while (!u_model.uncorr_state && u_model.roll_phase != 0 && !(&core_done)) @(negedge clk);
    if (!u_model.resync_pair_differed || u_model.pair_diff_cycle != c + 6)
      missed($sformatf("the pair difference of S+2 (%0d) was not classified", c + 6));
    if (expected_rule >= 0) begin
      if (u_model.pair_diff_rule != expected_rule)
        missed($sformatf("the model took rule %0d for the pair difference", u_model.pair_diff_rule
               ));
      wait_cycles(200);
      if (!u_model.uncorr_state) fail("the pair difference was not uncorrectable");
      if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted exactly once");
      if (!core_in[MAIN].halt || !core_in[CHK].halt || !core_in[THIRD].halt)
        fail("cores not halted after an uncorrectable fault");
      if (!fabric_idle || !u_fabric.idle())
        fail("fabric port not idle after an uncorrectable fault");
      apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {
                 6'd0, 2'd3, 11'd0, 5'(expected_rule), 4'd0, RDD_CLS_UNCORR},
                 "latest error record");
      expect_first(RDD_CLS_RECOVERED, (rule == "repeat") ? RDD_SRC_SIG : RDD_GRP_ACK,
                   (rule == "repeat") ? MAIN : CHK);
      expect_model_counts();
      expect_releases();
      return;
    end
    if (u_model.uncorr_state) begin
      fail("a second difference of the voting pair before E was declared uncorrectable");
      return;
    end
    if (u_model.after_events != 1) missed("the second difference was not an after-effect");
    apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {
               6'd0, 2'd3, 11'd0, 5'(RDD_GRP_ACK), 4'd0, RDD_CLS_AFTER}, "latest error record");
    wait_program_end();
    check_final();
    expect_counts(1, 0);
    expect_model_counts();
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, CHK);
    expect_releases();
  endtask

  // A self-test requested with its access phase in S+offset of a resynchronization of the
  // checker (+offset from -4 on). It must not run before the resynchronization's resume, and
  // it runs and passes after it.
  task automatic test_resync_st_request();
    int offset;
    int unsigned earlier;
    longint unsigned c;
    longint unsigned access;
    bit done;
    bit started;
    logic [31:0] status;
    if (!$value$plusargs("offset=%d", offset)) offset = 10;
    if (offset < -8) begin
      fail("+offset must be -8 or more");
      return;
    end
    start();
    wait_until_recoverable();
    wait_cycles(2000);
    apb_write(RDD_REG_FAULT, 32'hF);
    earlier = g_core[MAIN].u_core.selftests;
    c = cycle + 12;
    access = longint'(c) + 4 + offset;
    fork
      flip_at(CHK, RDD_GRP_ACK, c, done);
      begin
        while (cycle + 2 < access) @(negedge clk);
        apb_write(RDD_REG_CTRL, 32'h1);
        if (offset >= 0 && offset <= 40) begin
          apb_read(RDD_REG_STATUS, status);
          if (status[2:1] !== 2'b11)
            fail($sformatf(
                 "STATUS reads 0x%03h in S+%0d, expected the self-test request and the resynchronization",
                 status,
                 offset + 3
                 ));
        end
      end
    join
    expect_resync_start(c + 4, started);
    if (!started) return;
    while (!core_in[MAIN].resume && !u_model.uncorr_state && !(&core_done)) @(negedge clk);
    if (u_model.uncorr_state) begin
      fail("a self-test request beside a resynchronization made the pair uncorrectable");
      return;
    end
    if (!u_model.resync) fail("the first resume after the outvote was not the resynchronization's");
    if (g_core[MAIN].u_core.selftests != earlier)
      fail("the self-test ran during the resynchronization");
    expect_selftest_after(earlier);
    apb_expect(RDD_REG_CORES, 32'h7FF, 32'h3, "core count with no core masked");
    wait_program_end();
    check_final();
    if (u_fcu.rise_count(0) != 1 || u_fcu.rise_count(1) != 0)
      fail($sformatf(
           "recovered output rose %0d times, uncorrectable %0d times",
           u_fcu.rise_count(
               0
           ),
           u_fcu.rise_count(
               1
           )
           ));
    expect_counts(0, 1);
    expect_model_counts();
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, CHK);
    expect_releases();
  endtask

  // Write error responses to released stores, by cycle
  longint unsigned wrerr_cycles[$];

  always @(posedge clk)
    if (rst_n && fab_bvalid && fab_bready && fab_bid == RDD_FAB_ID_STORE && fab_bresp != 2'b00)
      wrerr_cycles.push_back(cycle);

  // The checker outvoted and the next released store given a write error from S on, so its
  // response arrives while the resynchronization runs, up to +tries outvotes
  task automatic test_resync_write_error();
    int unsigned tries;
    int unsigned outvotes;
    longint unsigned c;
    longint unsigned resync_start;
    longint unsigned resume;
    bit hit;
    bit done;
    if (!$value$plusargs("tries=%d", tries)) tries = 6;
    u_fabric.latency_max = 4;
    start();
    wait_until_recoverable();
    apb_write(RDD_REG_FAULT, 32'hF);
    hit = 0;
    outvotes = 0;
    while (!hit && outvotes < tries && !(&core_done) && !u_model.uncorr_state) begin
      wait_outvote_ready();
      while (u_model.unacked_stores() < 2 && !(&core_done)) @(negedge clk);
      if (&core_done) break;
      c = cycle + 1;
      flip_at(CHK, RDD_GRP_ACK, c, done);
      outvotes++;
      resync_start = c + 4;
      while (cycle < resync_start) @(negedge clk);
      u_fabric.wrerr_store_index = u_fabric.store_count;
      while (!core_in[MAIN].resume && !u_model.uncorr_state && !(&core_done)) @(negedge clk);
      resume = cycle;
      u_fabric.wrerr_store_index = -1;
      foreach (wrerr_cycles[i])
      if (wrerr_cycles[i] >= resync_start && wrerr_cycles[i] <= resume) hit = 1;
      $display("%s: outvote %0d, S %0d, resume %0d, %0d write errors so far", test_name, outvotes,
               resync_start, resume, wrerr_cycles.size());
      wait_sequence_end(outvotes - 1);
    end
    if (!hit) missed("no write error response arrived during a resynchronization");
    wait_program_end();
    check_final();
    apb_expect(RDD_REG_FAULT, 32'hF, 32'h9, "fault status after an outvote and a write error");
    apb_expect(RDD_REG_CNT_WRERR, 32'hFFFF_FFFF, wrerr_cycles.size(), "write error count");
    if (hit) begin
      apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {19'd0, 5'(RDD_SRC_WRERR), 4'd0, RDD_CLS_WRERR},
                 "latest error record");
      apb_expect(RDD_REG_LAST_ADDR_LO, 32'hFFFF_FFFF, u_fabric.wrerr_addr[31:0],
                 "latest record address");
    end
    expect_counts(0, outvotes);
    expect_model_counts();
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, CHK);
    expect_releases();
  endtask

  // A core whose halt acknowledge the testbench hides
  bit hide_halt_ack[RDD_CORES];

  always @(negedge clk)
    for (int core = 0; core < RDD_CORES; core++)
      if (hide_halt_ack[core]) flip[core].halt_ack = model_out[core].halt_ack;

  // The outvoted core (+core) never acknowledges the resynchronization's halt, which makes the
  // pair uncorrectable at its deadline, RDD_HALT_ACK_MAX cycles after halt reaches its port
  task automatic test_resync_ack_timeout();
    string which;
    int core;
    longint unsigned c;
    longint unsigned resync_start;
    longint unsigned halt_at_port;
    longint rise;
    bit done;
    bit started;
    if (!$value$plusargs("core=%s", which)) which = "chk";
    core = core_number(which);
    if (core == MAIN) begin
      fail("only a trailing core is resynchronized");
      return;
    end
    check_final_state = 0;
    start();
    wait_until_recoverable();
    apb_write(RDD_REG_FAULT, 32'hF);
    u_model.expect_uncorrectable();
    c = cycle + 1;
    flip_at(core, RDD_GRP_ACK, c, done);
    resync_start = c + LAG - core_lag(core) + 3;
    expect_resync_start(resync_start, started);
    if (!started) return;
    hide_halt_ack[core] = 1;
    halt_at_port = resync_start + 1 + core_lag(core);
    while (!u_model.uncorr_state && cycle < halt_at_port + RDD_HALT_ACK_MAX + 200) @(negedge clk);
    wait_cycles(200);
    rise = u_fcu.last_rise(1);
    $display("%s: halt at the %s port in %0d, uncorrectable output in %0d", test_name, which,
             halt_at_port, rise);
    if (rise < 0) fail("a missing halt acknowledge of the masked core was not uncorrectable");
    else if (rise <= longint'(halt_at_port) + RDD_HALT_ACK_MAX)
      fail($sformatf(
           "uncorrectable %0d cycles after halt reached the core, inside its deadline",
           rise - longint'(halt_at_port)
           ));
    if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted exactly once");
    if (!fabric_idle || !u_fabric.idle()) fail("fabric port not idle after an uncorrectable fault");
    apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {19'd0, 5'(RDD_SRC_HALT_TO), 4'd0, RDD_CLS_UNCORR},
               "latest error record");
    apb_expect(RDD_REG_FAULT, 32'h3, 32'h3, "fault status");
    apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, 32'd1, "resynchronization count");
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, core);
    expect_releases();
  endtask

  // A core whose restore acknowledge the testbench hides
  bit hide_restore_ack[RDD_CORES];
  int unsigned hidden_restore_acks[RDD_CORES];

  always @(negedge clk)
    for (int core = 0; core < RDD_CORES; core++)
      if (hide_restore_ack[core]) begin
        flip[core].restore_ack = model_out[core].restore_ack;
        if (model_out[core].restore_ack) hidden_restore_acks[core]++;
      end

  // The outvoted core (+core) never acknowledges the resynchronization's restore. Its missing
  // pulse is also an acknowledge group difference reported after the resume, inside the wait for
  // the restore acknowledges, so the model takes the pair as uncorrectable from that vote, ahead
  // of the deadline RDD_RESTORE_ACK_MAX cycles after resume reaches the core's port.
  task automatic test_resync_restore_timeout();
    string which;
    int core;
    longint unsigned c;
    longint unsigned resync_start;
    longint unsigned resume;
    longint unsigned deadline;
    longint rise;
    logic [31:0] info;
    bit done;
    bit started;
    if (!$value$plusargs("core=%s", which)) which = "chk";
    core = core_number(which);
    if (core == MAIN) begin
      fail("only a trailing core is resynchronized");
      return;
    end
    check_final_state = 0;
    start();
    wait_until_recoverable();
    apb_write(RDD_REG_FAULT, 32'hF);
    c = cycle + 1;
    flip_at(core, RDD_GRP_ACK, c, done);
    resync_start = c + LAG - core_lag(core) + 3;
    expect_resync_start(resync_start, started);
    if (!started) return;
    while (!core_in[MAIN].resume && !u_model.uncorr_state && !(&core_done)) @(negedge clk);
    if (!core_in[MAIN].resume) begin
      fail("the resynchronization never resumed");
      return;
    end
    resume = cycle;
    hide_restore_ack[core] = 1;
    deadline = resume + core_lag(core) + RDD_RESTORE_ACK_MAX;
    while (!u_model.uncorr_state && cycle < deadline + 200) @(negedge clk);
    if (hidden_restore_acks[core] == 0) missed("the masked core never pulsed restore_ack");
    if (!u_model.uncorr_state) begin
      fail("a missing restore acknowledge of the masked core was not uncorrectable");
      return;
    end
    wait_cycles(4);
    apb_read(RDD_REG_LAST_INFO, info);
    rise = u_fcu.last_rise(1);
    $display("%s: resume %0d, %s deadline %0d, uncorrectable output in %0d, record 0x%08h",
             test_name, resume, which, deadline, rise, info);
    if (rise < 0 || rise > longint'(deadline))
      fail("the missing restore acknowledge was not uncorrectable by its deadline");
    if ((info & 32'h0300_1F0F) !== {6'd0, 2'(core), 11'd0, 5'(RDD_GRP_ACK), 4'd0, RDD_CLS_UNCORR})
      fail($sformatf(
           "latest error record 0x%08h after the vote, expected class %0d source %0d core %0d",
           info,
           RDD_CLS_UNCORR,
           RDD_GRP_ACK,
           core
           ));
    while (cycle < deadline + 100) @(negedge clk);
    hide_restore_ack[core] = 0;
    apb_read(RDD_REG_LAST_INFO, info);
    $display("%s: latest error record 0x%08h after the deadline", test_name, info);
    if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted exactly once");
    if (!core_in[MAIN].halt || !core_in[CHK].halt || !core_in[THIRD].halt)
      fail("cores not halted after an uncorrectable fault");
    if (!fabric_idle || !u_fabric.idle()) fail("fabric port not idle after an uncorrectable fault");
    apb_expect(RDD_REG_FAULT, 32'h3, 32'h3, "fault status");
    apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, 32'd1, "resynchronization count");
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, core);
    expect_model_counts();
    expect_releases();
  endtask

  // The checker outvoted on its acknowledge beside a write error response to a released store.
  // A write error sets FAULT bit 3 in the third cycle after its handshake, as an outvote
  // classified in T+2 sets bit 0 in T+3, so the write error counts two cycles after its
  // handshake, and the handshake is placed so that this falls in T+2 plus +offset (-1 to 1).
  // At offset 0 both events meet in one cycle and the records take the recovered outvote. At -1
  // the write error comes first and at 1 it comes last. CNT_WRERR counts it in every case. The
  // first outvote must reach the case, and later tries, up to +tries, only show whether another
  // one would have.
  task automatic test_outvote_wrerr_cycle();
    int offset;
    int unsigned tries;
    int unsigned outvotes;
    int unsigned earlier_recoveries;
    int unsigned earlier_irqs;
    longint unsigned c;
    longint unsigned vote;
    longint unsigned wanted;
    longint unsigned response;
    bit hit;
    bit done;
    logic [RDD_PADDR_W-1:0] address;
    if (!$value$plusargs("offset=%d", offset)) offset = 0;
    if (!$value$plusargs("tries=%d", tries)) tries = 6;
    if (offset < -1 || offset > 1) begin
      fail("+offset must be -1, 0 or 1");
      return;
    end
    start();
    wait_until_recoverable();
    apb_write(RDD_REG_FAULT, 32'hF);
    hit = 0;
    outvotes = 0;
    u_fabric.b_error_gate = 1;
    while (!hit && outvotes < tries && !(&core_done) && !u_model.uncorr_state) begin
      int unsigned earlier;
      wait_outvote_ready();

      // Error on the next released store, held until it is the next write response
      u_fabric.wrerr_given = 0;
      u_fabric.wrerr_store_index = u_fabric.store_count;
      while (!u_fabric.wrerr_given && !(&core_done)) @(negedge clk);
      u_fabric.wrerr_store_index = -1;
      while (!(&core_done) && !(u_fabric.b_queue.size() > 0 && u_fabric.b_queue[0].resp[1] &&
                                u_fabric.b_queue[0].due <= cycle && !fab_bvalid))
      @(negedge clk);
      if (&core_done) break;

      // Outvote, and the response let go so that its handshake falls in T plus offset
      earlier = wrerr_cycles.size();
      earlier_irqs = u_fcu.irq_rises.size();
      earlier_recoveries = recoveries();
      c = cycle + 2;
      vote = c + LAG - core_lag(CHK) + 2;

      // The offset is cast on its own, because a signed int beside unsigned cycle counts would
      // be zero-extended and -1 would wait for 2^32 cycles
      wanted = vote + longint'(offset) - 2;
      fork
        flip_at(CHK, RDD_GRP_ACK, c, done);
        begin
          while (cycle + 1 < wanted) @(negedge clk);
          u_fabric.b_error_open = 1;
          while (wrerr_cycles.size() == earlier && cycle < vote + 400) @(negedge clk);
          u_fabric.b_error_open = 0;
        end
      join
      outvotes++;
      if (wrerr_cycles.size() == earlier) begin
        fail($sformatf(
             "the write error response was not taken by %0d (B queue %0d, bready %b)",
             vote + 400,
             u_fabric.b_queue.size(),
             fab_bready
             ));
        break;
      end
      response = wrerr_cycles[earlier];

      // The model has classified T+2 and started the resynchronization by S+1
      while (cycle < vote + 2) @(negedge clk);
      $display(
          "%s: outvote %0d, T+2 %0d, model vote %0d, S %0d, write error response in %0d, fault_irq rose in %0d",
          test_name, outvotes, vote, u_model.last_vote_cycle,
          u_model.resync ? longint'(u_model.resync_start) : -1, response,
          u_fcu.irq_rises.size() > earlier_irqs ? longint'(u_fcu.irq_rises[earlier_irqs]) : -1);
      if (done && u_model.last_vote_cycle == vote && u_model.resync &&
          u_model.resync_start == vote + 1 && response == wanted) begin
        hit = 1;
        address = u_fabric.wrerr_addr;

        // FAULT was cleared, so fault_irq rises with the earlier of bit 3 and bit 0
        if (u_fcu.irq_rises.size() == earlier_irqs ||
            u_fcu.irq_rises[earlier_irqs] != (offset < 0 ? response + 3 : vote + 1))
          fail($sformatf(
               "fault_irq rose in %0d, expected %0d",
               u_fcu.irq_rises.size() == earlier_irqs ? -1 : longint'(u_fcu.irq_rises[earlier_irqs]),
               offset < 0 ? response + 3 : vote + 1
               ));
      end
      wait_sequence_end(earlier_recoveries);
    end

    // The held response goes in every case, so the buffer can drain
    u_fabric.b_error_gate = 0;
    u_fabric.b_error_open = 0;
    if (u_model.uncorr_state) fail("the pair became uncorrectable");
    if (outvotes != 1) fail($sformatf("%0d outvotes, the case needs the first", outvotes));
    if (!hit) begin
      missed($sformatf("no write error counted in T+2 plus %0d of an outvote", offset));
      wait_program_end();
      return;
    end
    wait_program_end();
    check_final();
    apb_expect(RDD_REG_FAULT, 32'hF, 32'h9, "fault status after an outvote and a write error");
    apb_expect(RDD_REG_CNT_WRERR, 32'hFFFF_FFFF, 32'd1, "write error count");
    if (offset >= 0) expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, CHK);
    else begin
      apb_expect(RDD_REG_FIRST_INFO, 32'h0300_1F0F, {19'd0, 5'(RDD_SRC_WRERR), 4'd0, RDD_CLS_WRERR},
                 "first error record");
      apb_expect(RDD_REG_FIRST_ADDR_LO, 32'hFFFF_FFFF, address[31:0], "first record address");
    end
    if (offset <= 0)
      apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {
                 6'd0, 2'(CHK), 11'd0, 5'(RDD_GRP_ACK), 4'd0, RDD_CLS_RECOVERED},
                 "latest error record");
    else begin
      apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {19'd0, 5'(RDD_SRC_WRERR), 4'd0, RDD_CLS_WRERR},
                 "latest error record");
      apb_expect(RDD_REG_LAST_ADDR_LO, 32'hFFFF_FFFF, address[31:0], "latest record address");
    end
    expect_counts(0, 1);
    expect_model_counts();
    expect_releases();
  endtask

  // A continued-flag rollback, then a main core outvote right after its last restore
  // acknowledge, before any interval matches, so the second rollback returns to the same
  // target. The interface exempts the first rollback from the repeated-target rule and does
  // not say whether it sets the remembered target. The outcome is printed with the registers.
  task automatic test_resync_split_repeat();
    int first_target;
    logic [31:0] info;
    logic [31:0] rollbacks;
    bit placed;
    bit done;
    longint unsigned chk_flip;
    outvote_inside_instruction(placed, chk_flip);
    if (!placed) return;
    wait_recovered(1);
    if (u_model.uncorr_state) begin
      fail("the outvote was declared uncorrectable");
      return;
    end
    if (u_model.cont_rollbacks == 0) begin
      missed("the main core's last record before the halt ended its instruction");
      wait_program_end();
      return;
    end
    first_target = u_model.target_id;
    flip_at(MAIN, RDD_GRP_ACK, cycle + 1, done);
    wait_cycles(8);
    if (u_model.ivl[u_model.target_id].insns != u_model.ivl[first_target].insns)
      missed("the target moved before the main core was outvoted");
    wait_cycles(200);
    apb_read(RDD_REG_LAST_INFO, info);
    apb_read(RDD_REG_CNT_ROLLBACK, rollbacks);
    $display(
        "%s: after the continued-flag rollback to interval %0d, main outvote: %s, latest record 0x%08h, CNT_ROLLBACK %0d",
        test_name, first_target, (fault_uncorr === RDD_RAIL_ON) ? "uncorrectable" : "recovered",
        info, rollbacks);
    if (u_model.uncorr_state) check_final_state = 0;
    else wait_program_end();
    check_final();
    expect_model_counts();
    expect_releases();
  endtask

  // The checker outvoted on its acknowledge, then changed again so that the new difference is
  // reported in main_resume plus +offset: up to 0 it is masked and ignored, from 1 it meets the
  // wait for the restore acknowledges and is uncorrectable. +span=n changes the acknowledge in
  // n cycles from c instead, all masked from the second on (mask start).
  task automatic test_resync_mask_edge();
    int offset;
    int unsigned span;
    longint unsigned c;
    longint unsigned resync_start;
    longint unsigned schedule;
    longint unsigned resume;
    longint unsigned flip_cycle;
    bit done;
    bit started;
    bit late;
    if (!$value$plusargs("offset=%d", offset)) offset = 0;
    if (!$value$plusargs("span=%d", span)) span = 1;
    late = !$test$plusargs("span=") && offset >= 1;
    if (late) check_final_state = 0;
    start();
    wait_until_recoverable();
    apb_write(RDD_REG_FAULT, 32'hF);
    c = cycle + 1;
    for (int k = 0; k < span; k++) flip_at(CHK, RDD_GRP_ACK, c + k, done);
    resync_start = c + 4;
    expect_resync_start(resync_start, started);
    if (!started) return;
    if ($test$plusargs("span=")) begin
      wait_recovered(1);
      if (u_model.masked_events < span - 1)
        missed($sformatf("%0d masked differences, expected %0d", u_model.masked_events, span - 1));
    end else begin
      while (u_model.halt_wait_end() == NO_CYCLE && !u_model.uncorr_state) @(negedge clk);
      schedule = resync_start + u_model.RESYNC_COMPARE;
      if (u_model.halt_wait_end() > schedule) schedule = u_model.halt_wait_end();
      resume = schedule + u_model.RESYNC_LENGTH - u_model.RESYNC_COMPARE;
      flip_cycle = longint'(resume) + offset - 3;
      if (flip_cycle <= cycle) begin
        missed($sformatf(
               "E in %0d leaves no time to flip in %0d", u_model.halt_wait_end(), flip_cycle));
        wait_program_end();
        return;
      end
      flip_at(CHK, RDD_GRP_ACK, flip_cycle, done);
      while (!core_in[MAIN].resume && !u_model.uncorr_state) @(negedge clk);
      $display("%s: S %0d, E %0d, resume predicted %0d, checker flipped in %0d", test_name,
               resync_start, u_model.halt_wait_end(), resume, flip_cycle);
      if (late) begin
        wait_cycles(200);
        if (!u_model.uncorr_state)
          fail(
              "a difference reported after the resume, before the restore acknowledges, was not uncorrectable");
        if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted exactly once");
        apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {
                   6'd0, 2'd1, 11'd0, 5'(RDD_GRP_ACK), 4'd0, RDD_CLS_UNCORR},
                   "latest error record");
        apb_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF, 32'd1, "resynchronization count");
        expect_releases();
        return;
      end
      wait_recovered(1);
      if (u_model.masked_events == 0) missed("the second difference was not masked");
    end
    if (u_model.uncorr_state) begin
      fail("a masked difference made the pair uncorrectable");
      return;
    end
    wait_program_end();
    check_final();
    expect_counts(0, 1);
    expect_model_counts();
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, CHK);
    expect_releases();
  endtask

  // The checker outvoted on its acknowledge while its records from then to its halt carry wrong
  // values, so every interval compared while it is masked differs in its signature alone. Those
  // intervals match, and nothing is executed again.
  task automatic test_resync_masked_sig();
    longint unsigned c;
    longint unsigned resync_start;
    int unsigned masked_matches;
    bit done;
    start();
    wait_until_recoverable();
    apb_write(RDD_REG_FAULT, 32'hF);
    c = cycle + 1;
    // Two records of this cycle may still count, so the wrong values start in c or later
    for (int k = 3; k <= 40; k++) corrupt_at[CHK].push_back(retired_count[CHK] + k);
    flip_at(CHK, RDD_GRP_ACK, c, done);
    resync_start = c + 4;
    while (!core_in[CHK].halt && !(&core_done)) @(negedge clk);
    corrupt_at[CHK].delete();
    wait_recovered(1);
    if (u_model.uncorr_state) begin
      fail("the outvote was declared uncorrectable");
      return;
    end
    masked_matches = 0;
    foreach (u_model.ivl[id])
      if (u_model.ivl[id].sig_main_chk && !u_model.ivl[id].sig_main_third &&
        u_model.ivl[id].result == 1 && u_model.ivl[id].result_cycle >= resync_start &&
        u_model.ivl[id].result_cycle <= resync_start + u_model.RESYNC_COMPARE)
        masked_matches++;
    $display("%s: %0d intervals matched with the masked checker's signature different", test_name,
             masked_matches);
    if (masked_matches == 0)
      missed(
          "no interval with the checker's signature alone different was compared during the mask");
    wait_program_end();
    check_final();
    expect_counts(0, 1);
    expect_model_counts();
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, CHK);
    expect_releases();
  endtask

  // The checker outvoted, and right after its sequence ends (+core2) outvoted again: each is a
  // resynchronization of its own and the mask of the first one is gone
  task automatic test_resync_again();
    string which;
    int second;
    longint unsigned c;
    longint unsigned ended;
    bit done;
    if (!$value$plusargs("core2=%s", which)) which = "chk";
    second = core_number(which);
    start();
    wait_until_recoverable();
    apb_write(RDD_REG_FAULT, 32'hF);
    c = cycle + 1;
    flip_at(CHK, RDD_GRP_ACK, c, done);
    wait_recovered(1);
    ended = cycle;
    flip_at(second, RDD_GRP_ACK, cycle + 1, done);
    wait_recovered(2);
    if (u_model.uncorr_state) begin
      fail("an outvote right after a resynchronization was declared uncorrectable");
      return;
    end
    $display("%s: first sequence ended in %0d, second S %0d", test_name, ended,
             u_model.resync_start);
    if (u_model.resyncs != 2 || u_model.resync_start > ended + 8)
      missed("the second outvote did not start a resynchronization right after the first");
    apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {
               6'd0, 2'(second), 11'd0, 5'(RDD_GRP_ACK), 4'd0, RDD_CLS_RECOVERED},
               "latest error record");
    wait_program_end();
    check_final();
    expect_counts(0, 2);
    expect_model_counts();
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, CHK);
    expect_releases();
  endtask

  // The outvoted checker presents read requests of its own while it is masked, reported from
  // S+2 on. They take no part in the vote and none reaches the fabric.
  task automatic test_resync_masked_request();
    longint unsigned c;
    bit done;
    start();
    wait_until_recoverable();
    apb_write(RDD_REG_FAULT, 32'hF);
    c = cycle + 1;
    flip_at(CHK, RDD_GRP_ACK, c, done);
    while (cycle < c + 3) @(negedge clk);
    for (int k = 0; k < 3; k++) begin
      flip[CHK].arvalid = !model_out[CHK].arvalid;
      flip[CHK].araddr  = 40'h40;
      @(negedge clk);
    end
    flip[CHK].arvalid = 0;
    flip[CHK].araddr  = '0;
    wait_recovered(1);
    if (u_model.uncorr_state) begin
      fail("requests of the masked core made the pair uncorrectable");
      return;
    end
    if (u_model.masked_events == 0) missed("no masked difference of the checker's reads");
    wait_program_end();
    check_final();
    expect_counts(0, 1);
    expect_model_counts();
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_ACK, CHK);
    expect_releases();
  endtask

  // A requested self-test halts the cores while the third core's copy of a main record left
  // open at the halt carries a wrong PC, and the checker's acknowledge differs in L. The
  // resynchronization that starts in L+1 finds every acknowledge in (E is S+1), and its close
  // compares the open interval in S+6, where the third core differs from the main core. That is
  // the first difference of the voting pair, recoverable although E has passed.
  //
  // The ready hold makes a stall close of everything retired before the halt unless an
  // interval is still pending in its cycle W+2. So each try requests the self-test lead
  // instructions before a length close (+ivl_len=32), and the third core's copy of a lane 0
  // record retired after the closing one is changed only when that close is still pending in
  // W+2, that is when the closing record came in W-LAG+1 or later. Otherwise the self-test runs,
  // the lead moves toward the window and we try again.
  task automatic test_resync_pair_selftest();
    int unsigned earlier;
    int unsigned tries;
    int lead;
    longint unsigned access;
    longint unsigned closing;
    longint unsigned count;
    longint closed_at;
    longint unsigned retire_cycle;
    longint unsigned halt;
    longint unsigned flip_cycle;
    logic [RDD_XLEN-1:0] retire_pc;
    bit done;
    start();
    wait_until_recoverable();
    wait_cycles(2000);
    apb_write(RDD_REG_FAULT, 32'hF);
    done = 0;
    lead = 4;
    for (tries = 0; tries < SELFTEST_TRIES && !done && !(&core_done); tries++) begin
      closing = 0;
      while (closing == 0 && !(&core_done)) begin
        @(negedge clk);
        closing = length_closing();
        if (closing < main_retired_now() + 8 || closing > main_retired_now() + 20) closing = 0;
      end
      while (main_retired_now() + lead < closing && !(&core_done)) @(negedge clk);
      earlier = g_core[MAIN].u_core.selftests;
      access = cycle + 2;
      closed_at = -1;
      retire_cycle = 0;
      fork
        apb_write(RDD_REG_CTRL, 32'h1);
        begin
          while (!core_in[MAIN].halt && !(&core_done)) begin
            @(negedge clk);
            if (closed_at >= 0 && cycle > closed_at && retire_cycle == 0 &&
                main_lane0_retires()) begin
              retire_cycle = cycle;
              retire_pc = model_out[MAIN].ret_pc[RDD_XLEN-1:0];
            end
            if (closed_at < 0 && !core_in[MAIN].halt && core_in[MAIN].ret_ready) begin
              count = retired_count[MAIN];
              for (int lane = 0; lane < 2; lane++)
              if (model_out[MAIN].ret_valid[lane] &&
                  !model_out[MAIN].ret_flags[lane*RDD_FLAGS_W+RDD_FLAG_CONT] &&
                  !model_out[MAIN].ret_flags[lane*RDD_FLAGS_W+RDD_FLAG_BOUNDARY] &&
                  ++count
                  == closing)
                closed_at = cycle;
            end
          end
          halt = cycle;
        end
        begin
          while (retire_cycle == 0 && !core_in[MAIN].halt && !(&core_done)) @(negedge clk);
          if (retire_cycle != 0 && closed_at + LAG >= longint'(access) + 1)
            flip_third_record(retire_cycle, retire_pc, done);
        end
      join
      $display("%s: try %0d, access %0d, closing record %0d, lane 0 after it %0d, halt %0d%s",
               test_name, tries, access, closed_at, retire_cycle, halt,
               done ? ", third copy changed" : "");
      if (!done) begin
        if (closed_at >= 0 && closed_at + LAG < longint'(access) + 1) lead++;
        else if (lead > 1) lead--;
        while (g_core[MAIN].u_core.selftests == earlier && !u_model.uncorr_state && !(&core_done))
        @(negedge clk);
      end
    end
    if (!done) begin
      missed($sformatf(
             "no main record left open behind a pending close at the halt in %0d tries", tries));
      wait_program_end();
      return;
    end

    // The core models acknowledge at their own lag, so L is LAG + 3 cycles after the main
    // core's acknowledge when no interval is still pending then
    while (!core_out[MAIN].halt_ack) @(negedge clk);
    flip_cycle = cycle + 3 - 2 + core_lag(CHK);
    while (cycle < flip_cycle) @(negedge clk);
    flip_halted(CHK, RDD_GRP_ACK);
    @(negedge clk);
    flip_halted_clear(CHK);
    while (!core_in[MAIN].resume && !u_model.uncorr_state && !(&core_done)) @(negedge clk);
    wait_cycles(2);
    $display("%s: halt %0d, resynchronization start %0d, E %0d, pair difference %0d", test_name,
             halt, u_model.resync_start, u_model.halt_wait_end(), u_model.pair_diff_cycle);
    if (u_model.uncorr_state) begin
      fail("the pair's signature difference after E was declared uncorrectable");
      return;
    end
    if (u_model.resyncs != 1 || !u_model.resync_pair_differed || !u_model.pair_diff_sig ||
        u_model.pair_diff_cycle != u_model.resync_start + u_model.RESYNC_COMPARE ||
        u_model.halt_wait_end() >= u_model.pair_diff_cycle)
      missed("the resynchronization close's compare did not differ after E");
    wait_recovered(2);
    expect_selftest_after(earlier);
    wait_program_end();
    check_final();
    expect_counts(1, 0);
    expect_model_counts();
    apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {
               6'd0, 2'd3, 11'd0, 5'(RDD_SRC_SIG), 4'd0, RDD_CLS_RECOVERED}, "latest error record");
    expect_releases();
  endtask
`endif

  // Split mode

  // The checker's split program (+split_trace, or +split_synthetic for a synthetic stream) and
  // the lines its program writes at fixed addresses
  localparam logic [RDD_PADDR_W-1:0] SPLIT_MARK = 40'h00_8004_F000;
  localparam logic [RDD_PADDR_W-1:0] SPLIT_OTHER = 40'h00_8004_F040;
  localparam logic [RDD_PADDR_W-1:0] SPLIT_PARKED = 40'h00_8004_F080;
  string split_prog = "";
  logic [63:0] split_pc = 64'h8004_0000;
  bit check_device_left = 1;
  longint unsigned split_entered = 0;
  longint unsigned split_left = 0;

  function automatic bit split_synthetic();
    return g_core[CHK].u_core.split_synthetic > 0;
  endfunction

  // Split image and device script into the fabric, split start address and enable
  task automatic split_setup(bit lock_after = 0);
    if (split_prog != "") begin
      if (u_fabric.load_image({case_dir, "/", split_prog, ".mem"}) <= 0)
        fail($sformatf("cannot read the memory image of %s", split_prog));
      if (u_fabric.load_device({case_dir, "/", split_prog, ".dev"}) < 0)
        fail($sformatf("cannot read the device script of %s", split_prog));
      split_pc = g_core[CHK].u_core.split_pc;
    end
    apb_write(RDD_REG_SPLIT_PC_LO, split_pc[31:0]);
    apb_write(RDD_REG_SPLIT_PC_HI, split_pc[63:32]);
    apb_write(RDD_REG_SPLIT_CFG, 32'h1);
    if (lock_after) apb_write(RDD_REG_CTRL, 32'h2);
  endtask

  // The parked flag and the watched line start clear in every run of the program
  function automatic void split_clear_flags();
    u_fabric.write_dword(SPLIT_MARK, '0);
    u_fabric.write_dword(SPLIT_PARKED, '0);
  endfunction

  // One switch, from the MODE write to the resume. A switch to split waits for a recovery
  // target first.
  task automatic switch_to(bit split, output bit ok, input longint unsigned limit = 40000,
                           input bit settle = 1);
    longint unsigned start_cycle;
    int unsigned switches_before;
    ok = 0;
    if (split) begin
      // STATUS bit 4 may show the target a few cycles after the model has it
      wait_until_recoverable();
      if (settle) wait_cycles(8);
      if (split_prog != "" && g_core[CHK].u_core.split_runs > 0) begin
        void'(u_fabric.load_device({case_dir, "/", split_prog, ".dev"}));
      end
      if (split_prog != "") split_clear_flags();
    end
    switches_before = u_model.switches;
    apb_write(RDD_REG_MODE, {31'd0, split});
    start_cycle = cycle;
    while (u_model.switches == switches_before && !u_model.uncorr_state) begin
      @(negedge clk);
      if (cycle - start_cycle > limit) begin
        fail($sformatf("the switch to %s never resumed", split ? "split" : "lockstep"));
        return;
      end
    end
    if (u_model.uncorr_state) return;
    ok = 1;
    if (split) split_entered = cycle;
    else begin
      split_left = cycle;
      adopt_main_probes();
    end
    u_fabric.split_now = split;
    check_restore_against_log();
  endtask

  // The checker comes back to the main stream at the main core's restored count, past records
  // that only the main core retired in split mode, so the probe stores it expects there are the
  // main core's. Its own split-mode probes keep their separate keys.
  function automatic void adopt_main_probes();
    foreach (g_core[MAIN].u_core.probe_data[key])
    if (key < (1 << 24)) g_core[CHK].u_core.probe_data[key] = g_core[MAIN].u_core.probe_data[key];
  endfunction

  // The checker parks at the end of its split program, after storing its flag
  task automatic wait_parked(longint unsigned limit = 200000);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (!g_core[CHK].u_core.split_parked || (!split_synthetic() && u_fabric.read_dword(
        SPLIT_PARKED
    ) !== 64'd1)) begin
      @(negedge clk);
      if (cycle - start_cycle > limit) begin
        fail($sformatf(
             "the checker never parked (core at %0d, flag %h)",
             g_core[CHK].u_core.position,
             u_fabric.read_dword(
                 SPLIT_PARKED
             )
             ));
        return;
      end
    end
  endtask

  // The split program's final memory and registers, once it parked
  task automatic check_split_final();
    int differences;
    if (split_prog == "") return;
    differences = u_fabric.compare_image({case_dir, "/", split_prog, ".final"});
    if (differences != 0)
      fail($sformatf("%0d doublewords of the split program's final memory differ", differences));
    if (!g_core[CHK].u_core.split_final_ok)
      fail("the checker's registers at its park differ from the split program's final ones");
  endtask

  task automatic split_traffic();
    u_fabric.reorder = 1;
    for (int line = 0; line < 64; line++) begin
      u_fabric.inv_lines.push_back(40'(64'h8000_0000 + 64 * line) >> RDD_LINE_LSB);
      u_fabric.inv_lines.push_back(40'(64'h8004_0000 + 64 * line) >> RDD_LINE_LSB);
    end
    u_fabric.inv_pct = 3;
  endtask

  // Checks of every split test that ends in lockstep with both programs done
  task automatic split_end(int unsigned switches);
    wait_program_end();
    u_fabric.inv_pct = 0;
    wait_cycles(100);
    check_final();
    check_split_final();
    if (u_model.switches_since_reset() != switches)
      fail($sformatf("%0d switches, expected %0d", u_model.switches_since_reset(), switches));
    apb_expect(RDD_REG_CNT_SWITCH, 32'hFFFF_FFFF, switches, "switch count");
    apb_expect(RDD_REG_STATUS, 32'h3000, 32'h0, "STATUS split bits in lockstep");
    apb_expect(RDD_REG_MODE, 32'h1, 32'h0, "MODE in lockstep");
    if (u_model.inv_queue.size() != 0 || u_model.chk_inv_queue.size() != 0)
      fail("an invalidation never reached its core");
  endtask

  // Switches in both directions under traffic with the checker running its own program
  task automatic test_split_program();
    int unsigned rounds;
    int chk_resumes;
    bit ok;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    split_traffic();
    start();
    split_setup();
    for (int unsigned r = 0; r < rounds; r++) begin
      wait_cycles(200 + $urandom_range(400, 0));
      switch_to(1, ok);
      if (!ok) return;
      apb_expect(RDD_REG_MODE, 32'h1, 32'h1, "MODE in split mode");
      apb_expect(RDD_REG_STATUS, 32'h3000, 32'h1000, "STATUS split bits in split mode");
      apb_expect(RDD_REG_FAULT, 32'h10, 32'h10, "switch done");
      apb_write(RDD_REG_FAULT, 32'h10);
      wait_parked();
      chk_resumes = g_core[CHK].u_core.rollbacks;
      switch_to(0, ok);
      if (!ok) return;
      check_split_final();

      // The checker's resume of a switch back comes two cycles after the main core's
      wait_cycles(2);
      if (g_core[CHK].u_core.rollbacks == chk_resumes) begin
        fail(
            "the checker had not resumed two cycles after the main core's resume of a switch back");
        return;
      end
      if (!g_core[MAIN].u_core.synthetic &&
          g_core[CHK].u_core.instret != g_core[MAIN].u_core.instret)
        fail($sformatf(
             "the checker restarted at instruction %0d, the main core at %0d",
             g_core[CHK].u_core.instret,
             g_core[MAIN].u_core.instret
             ));
    end
    split_end(2 * rounds);
    if (u_model.rollbacks != 0)
      fail($sformatf("%0d rollbacks in a run without faults", u_model.rollbacks));
    if (u_model.chk_releases == 0) fail("no checker store was released");
  endtask

  // A switch in each direction with interval results still to come in its halt and stores
  // waiting for their response. A round trip that misses either is made again.
  task automatic test_split_pending();
    bit ok;
    bit met[2];
    int unsigned tries;
    split_traffic();
    u_fabric.latency_max = 60;
    start();
    split_setup();
    wait_until_recoverable();
    met = '{0, 0};
    for (tries = 0; tries < 8 && !(met[0] && met[1]); tries++) begin
      for (int direction = 1; direction >= 0; direction--) begin
        longint unsigned started;
        if (direction == 0) wait_parked();
        started = cycle;
        while (u_model.unacked_stores() + u_model.chk_unacked_stores() < 3 && cycle - started < 20000)
        @(negedge clk);
        switch_to(direction[0], ok, 40000, 0);
        if (!ok) return;
        if (u_model.sw_results_in_halt > 0 &&
            u_model.sw_unacked_at_s + u_model.sw_chk_unacked_at_s > 0)
          met[direction] = 1;
        $display("%s: switch to %s met %0d interval results and %0d main and %0d checker stores",
                 test_name, direction ? "split" : "lockstep", u_model.sw_results_in_halt,
                 u_model.sw_unacked_at_s, u_model.sw_chk_unacked_at_s);
      end
    end
    split_end(2 * tries);
    if (!met[1]) missed("no switch to split met an interval result beside a store in flight");
    if (!met[0]) missed("no switch back met an interval result beside a store in flight");
  endtask

  // A difference in the halt of a switch to split. +when=before flips the checker's record in
  // S+2 of a fence-burst stream, so a pending interval mismatches before the checker's halt
  // acknowledge; +when=at does it with both acknowledges as early as they come, so the last
  // pending result and the second acknowledge fall in one cycle; +when=after holds released
  // stores' responses and drops the checker's halt_ack for a cycle after A.
  task automatic test_split_mismatch();
    string when;
    bit ok;
    bit hit;
    int unsigned tries;
    if (!$value$plusargs("when=%s", when)) when = "before";
    start();
    split_setup();
    hit = 0;
    for (tries = 0; tries < 12 && !hit && !u_model.uncorr_state; tries++) begin
      bit flipped;
      int unsigned switches_before;
      int unsigned mismatches_before;
      longint unsigned s_cycle;
      flipped = 0;
      wait_until_recoverable();
      wait_cycles(50 + $urandom_range(60, 0));
      switches_before   = u_model.switches;
      mismatches_before = u_model.switch_mismatches;
      if (when == "after") begin
        longint unsigned waited;
        u_fabric.latency_min = 100;
        u_fabric.latency_max = 120;

        // A released store still out at S is still out at A, so the drain holds D back
        waited = 0;
        while (u_model.released_unacked() == 0 && waited < 20000) begin
          @(negedge clk);
          waited++;
        end
      end

      // Write MODE two cycles into a run of one close a cycle, so that the main core's record
      // of S still closes an interval. The runs last 19 cycles in these streams.
      if (when != "after") begin
        int unsigned run;
        int unsigned closes_seen;
        longint unsigned waited;
        run = 0;
        closes_seen = u_model.closes;
        waited = 0;
        while (run < 2 && waited < 5000) begin
          @(negedge clk);
          waited++;
          run = (u_model.closes != closes_seen) ? run + 1 : 0;
          closes_seen = u_model.closes;
        end
      end
      fork
        apb_write(RDD_REG_MODE, 32'h1);
        begin
          // S+2 is the checker's cycle of the main core's last records before the halt
          while (u_model.sw_phase < u_model.SW_HALT) @(negedge clk);
          s_cycle = u_model.sw_s;
          if (when != "after") begin
            while (cycle < s_cycle + 1) @(negedge clk);
            @(posedge clk);
            #0.1;
            lane0_flip[CHK] = 1;
            @(posedge clk);
            #0.1;
            lane0_flip[CHK] = 0;
          end else begin
            // Only a drain that still waits for write responses keeps the mode lockstep past
            // the dropped acknowledge. Stores that the discard of A+1 removes do not hold D.
            while (!u_model.sw_a_known && !u_model.uncorr_state) @(negedge clk);
            if (u_model.sw_phase == u_model.SW_DRAIN && !u_model.sw_d_known) begin
              flipped = 1;
              flip[CHK].halt_ack = 1;
              @(negedge clk);
              flip[CHK].halt_ack = 0;
            end
          end
        end
      join
      while (u_model.switches == switches_before && !u_model.uncorr_state) @(negedge clk);
      u_fabric.latency_min = 0;
      u_fabric.latency_max = 12;
      if (when == "after" && flipped) begin
        hit = u_model.switch_uncorr > 0;
        break;
      end
      if (u_model.switch_mismatches > mismatches_before) begin
        longint unsigned second_ack;
        second_ack = (u_model.main_ack_cycle > u_model.chk_ack_cycle) ? u_model.main_ack_cycle :
            u_model.chk_ack_cycle;
        hit = (when == "before") ? u_model.switch_mismatch_cycle < second_ack :
            u_model.switch_mismatch_cycle == second_ack;
        $display(
            "%s: try %0d, difference classified in %0d, second halt acknowledge in %0d, A in %0d",
            test_name, tries, u_model.switch_mismatch_cycle, second_ack, u_model.sw_a);
        if (hit) break;
      end
      wait_parked();
      switch_to(0, ok);
      if (!ok) return;
    end
    if (when == "after") begin
      if (!hit) begin
        missed("no difference was reported after A while the mode was still lockstep");
        return;
      end
      check_final_state = 0;
      wait_cycles(300);
      if (!u_model.uncorr_state || u_fcu.rise_count(1) != 1)
        fail("a difference after A of a switch was not uncorrectable");
      if (!core_in[MAIN].halt || !core_in[CHK].halt) fail("cores not halted after uncorrectable");
      apb_expect(RDD_REG_STATUS, 32'h3000, {18'd0, 1'b0, u_model.split_mode, 12'd0},
                 "STATUS split bits after uncorrectable");
      return;
    end
    if (!hit) begin
      missed($sformatf("no pending interval mismatched %s the second halt acknowledge", when));
      return;
    end
    if (u_model.uncorr_state) begin
      fail("a mismatch in the halt of a switch was declared uncorrectable");
      return;
    end
    if (u_fcu.rise_count(0) != 1) fail("recovered fault output not asserted once");
    apb_expect(RDD_REG_FAULT, 32'h1, 32'h1, "recovered status after a mismatch in a switch");
    apb_expect(RDD_REG_CNT_ROLLBACK, 32'hFFFF_FFFF, u_model.rollbacks, "rollback count");
    apb_expect(RDD_REG_CNT_MISMATCH, 32'hFFFF_FFFF, u_model.mismatches, "mismatch count");
    check_first_record();
    wait_parked();
    switch_to(0, ok);
    if (!ok) return;
    split_end(u_model.switches);
  endtask

  // The checker's device read still out when the switch back starts
  task automatic test_split_chk_device();
    bit ok;
    longint unsigned started;
    start();
    split_setup();
    switch_to(1, ok);
    if (!ok) return;
    u_fabric.device_latency[CHK] = 300;
    started = cycle;
    while (u_fabric.slow_accepts == 0 && cycle - started < 100000) @(negedge clk);
    if (u_fabric.slow_accepts == 0) begin
      missed("the checker's device read never reached the fabric");
      return;
    end
    switch_to(0, ok);
    if (!ok) return;
    u_fabric.device_latency[CHK] = -1;
    if (!u_model.sw_chk_busy_at_s) missed("the checker's device read was answered before S");
    else if (u_model.last_switch_a <= u_fabric.slow_response_cycle)
      fail($sformatf(
           "the switch's halt waits ended in %0d, the checker's response came in %0d",
           u_model.last_switch_a,
           u_fabric.slow_response_cycle
           ));
    if (u_model.chk_dropped == 0) fail("the abandoned response reached the checker");
    check_device_left = 0;
    split_prog = "";
    split_end(2);
    if (u_fabric.device_reads_left() == 0)
      fail("the checker's program finished, so its device read was not abandoned");
  endtask

  // Reads of each core in lines that hold the own or the other core's buffered stores
  task automatic test_split_lines();
    bit ok;
    u_fabric.reorder = 1;
    u_fabric.latency_max = 30;
    start();
    split_setup();
    switch_to(1, ok);
    if (!ok) return;
    wait_parked();
    switch_to(0, ok);
    if (!ok) return;
    split_end(2);
    if (u_model.own_line_holds == 0) missed("no read waited in a line of its own core's store");
    if (u_model.other_line_reads == 0)
      missed("no read went out beside the other core's store to its line");
  endtask

  // Invalidations with every mask, in lockstep, in split mode and back
  task automatic test_split_inv();
    bit ok;
    split_traffic();
    u_fabric.inv_pct = 20;
    start();
    split_setup();
    wait_cycles(2000);
    switch_to(1, ok);
    if (!ok) return;
    wait_parked();
    wait_cycles(2000);
    switch_to(0, ok);
    if (!ok) return;
    split_end(2);
    for (int split = 0; split < 2; split++)
      for (int mask = 0; mask < 4; mask++) begin
        $display("%s: %0d invalidations with mask %b in %s", test_name,
                 u_fabric.inv_mask_sent[split][mask], 2'(mask), split ? "split mode" : "lockstep");
        if (u_fabric.inv_mask_sent[split][mask] == 0)
          missed($sformatf(
                 "no invalidation with mask %b in %s", 2'(mask), split ? "split mode" : "lockstep"
                 ));
      end
    if (u_model.inv_split_chk == 0 || u_model.inv_split_main == 0)
      missed("no invalidation reached a core in split mode");
  endtask

  // A write error on a released store of one core in split mode
  task automatic test_split_write_error();
    bit ok;
    int core;
    logic [31:0] info, addr_lo;
    core = corrupted_core();
    start();
    split_setup();
    switch_to(1, ok);
    if (!ok) return;
    apb_write(RDD_REG_FAULT, 32'h1F);
    u_fabric.wrerr_core = core;
    u_fabric.wrerr_store_index = u_fabric.core_store_count[core] + 3;
    wait_parked();
    wait_cycles(200);
    switch_to(0, ok);
    if (!ok) return;
    if (!u_fabric.wrerr_given) begin
      missed("no store of the chosen core got the error");
      return;
    end
    apb_expect(RDD_REG_FAULT, 32'h8, 32'h8, "write error status");
    apb_expect(RDD_REG_CNT_WRERR, 32'hFFFF_FFFF, 32'h1, "write error count");
    apb_read(RDD_REG_LAST_INFO, info);
    if (info[3:0] !== RDD_CLS_WRERR || info[12:8] !== RDD_SRC_WRERR || info[25:24] !== 2'(core))
      fail($sformatf("last record 0x%08h is not a write error of core %0d", info, core));
    apb_read(RDD_REG_LAST_ADDR_LO, addr_lo);
    if (addr_lo !== u_fabric.wrerr_addr[31:0])
      fail($sformatf(
           "write error recorded at 0x%08h, the fabric refused 0x%08h",
           addr_lo,
           u_fabric.wrerr_addr[31:0]
           ));
    if (fab_core(u_fabric.wrerr_id) != core) fail("the error went to the other core's store");
    split_end(2);
  endtask

  // A switch request while a rollback or a requested self-test runs starts after its resume
  task automatic test_split_wait();
    string during;
    bit ok;
    int unsigned switches_before;
    longint unsigned started;
    if (!$value$plusargs("during=%s", during)) during = "rollback";
    start();
    split_setup();
    wait_until_recoverable();
    wait_cycles(300);
    if (during == "rollback") begin
      corrupt_at[CHK].push_back(retired_count[CHK] + 40);
      started = cycle;
      while (u_model.roll_phase == 0 && cycle - started < 20000) @(negedge clk);
      if (u_model.roll_phase == 0) begin
        missed("no rollback started");
        return;
      end
    end else begin
      apb_write(RDD_REG_CTRL, 32'h1);
    end
    switches_before = u_model.switches;
    apb_write(RDD_REG_MODE, 32'h1);
    started = cycle;
    while (u_model.switches == switches_before && cycle - started < 40000) @(negedge clk);
    if (u_model.switches == switches_before) begin
      fail("the switch never resumed");
      return;
    end
    if (!u_model.sw_waited_at_s) missed($sformatf("the switch did not wait for the %s", during));
    else if (u_model.last_switch_start != u_model.last_resume_before_switch + 2)
      fail($sformatf(
           "the switch started in %0d, the %s resumed in %0d",
           u_model.last_switch_start,
           during,
           u_model.last_resume_before_switch
           ));
    u_fabric.split_now = 1;
    wait_parked();
    switch_to(0, ok);
    if (!ok) return;
    split_end(2);
  endtask

  // Split mode with one core's read (+port=main or chk) held on the fabric port and a read of
  // the other core waiting behind it in the fabric master. MODE 0 is written there, and the
  // held read is accepted in the cycle halt rises. The waiting read is unsent at the halt, so
  // it must never be presented (the model checks every fabric request against the halts).
  longint unsigned split_read_cycle[2][$];
  bit split_reads_on = 0;
  bit fab_ar_held_q = 0;

  always @(posedge clk) begin
    if (split_reads_on) begin
      for (int c = 0; c < 2; c++)
      if (core_out[c].arvalid && core_in[c].arready) split_read_cycle[c].push_back(cycle);
      if (fab_arvalid && !fab_ar_held_q && split_read_cycle[fab_core(fab_arid)].size() > 0)
        void'(split_read_cycle[fab_core(fab_arid)].pop_front());
    end
    fab_ar_held_q = fab_arvalid && !fab_arready;
  end

  task automatic test_split_halt_waiting();
    string which;
    int port_core;
    int other;
    bit ok;
    bit waiting_at_halt;
    longint unsigned started;
    longint unsigned halt_cycle;
    if (!$value$plusargs("port=%s", which)) which = "main";
    port_core = core_number(which);
    other = (port_core == MAIN) ? CHK : MAIN;
    start();
    split_setup();
    switch_to(1, ok);
    if (!ok) return;
    wait_cycles(200);

    // Hold AR until the port core's read waits there and the other core's read waits behind it
    split_read_cycle[MAIN].delete();
    split_read_cycle[CHK].delete();
    split_reads_on = 1;
    u_fabric.ar_open = 0;
    u_fabric.ar_gate = 1;
    started = cycle;
    forever begin
      @(negedge clk);
      u_fabric.ar_open = fab_arvalid && fab_core(fab_arid) != port_core;
      if (fab_arvalid && fab_core(
              fab_arid
          ) == port_core && split_read_cycle[other].size() > 0 &&
              cycle >= split_read_cycle[other][0] + 4)
        break;
      if (cycle - started > 40000 || g_core[CHK].u_core.split_parked) begin
        u_fabric.ar_gate = 0;
        split_reads_on   = 0;
        missed($sformatf("no %s read waited behind a held %s read", core_name_of(other), which));
        return;
      end
    end
    u_fabric.ar_open = 0;
    $display("%s: %s read id 0x%0h to 0x%0h held, %s read taken at its port in %0d waits",
             test_name, which, fab_arid, fab_araddr, core_name_of(other),
             split_read_cycle[other][0]);

    // MODE 0, and the held read accepted in the halt cycle
    fork
      begin
        while (!core_in[MAIN].halt) @(negedge clk);
        u_fabric.ar_open = 1;
        @(negedge clk);
        u_fabric.ar_gate = 0;
        u_fabric.ar_open = 0;
      end
    join_none
    apb_write(RDD_REG_MODE, 32'h0);
    while (!core_in[MAIN].halt) @(negedge clk);
    halt_cycle = cycle;
    waiting_at_halt = split_read_cycle[other].size() > 0;
    if (!core_in[CHK].halt) fail("checker halt not high with the main core's after MODE 0");

    // Nothing of the other core reaches the port until the switch back resumes
    started = cycle;
    do begin
      @(negedge clk);
      if (fab_arvalid && fab_core(fab_arid) == other && !fab_ar_held_q)
        fail($sformatf(
             "%s read id 0x%0h to 0x%0h presented after the halt of cycle %0d",
             core_name_of(
                 other
             ),
             fab_arid,
             fab_araddr,
             halt_cycle
             ));
    end while (u_model.switches < 2 && !u_model.uncorr_state && cycle - started < 40000);
    if (u_fabric.gate_accepts == 0 || u_fabric.gate_accept_cycle != halt_cycle || fab_core(
            u_fabric.gate_accept_id
        ) != port_core)
      missed($sformatf("the held %s read was not accepted in the halt cycle %0d", which, halt_cycle
             ));
    if (!waiting_at_halt) missed($sformatf("no %s read waited at the halt", core_name_of(other)));
    split_reads_on = 0;
    if (u_model.switches < 2) begin
      fail("the switch back never resumed");
      return;
    end
    u_fabric.split_now = 0;
    split_left = cycle;
    check_restore_against_log();

    // The checker's split program is abandoned at the switch back
    check_device_left = 0;
    split_prog = "";
    split_end(2);
  endtask

  function automatic string core_name_of(int core);
    return (core == MAIN) ? "main" : "checker";
  endfunction

  // Self-test requests while MODE bit 0 is 1 fail, and one made during the switch back runs
  // after its resume
  task automatic test_split_selftest();
    bit ok;
    int unsigned tests;
    start();
    split_setup();
    wait_until_recoverable();
    fork
      apb_write(RDD_REG_MODE, 32'h1);
    join
    apb_write(RDD_REG_CTRL, 32'h1, 1);
    while (u_model.switches == 0 && !u_model.uncorr_state) @(negedge clk);
    u_fabric.split_now = 1;
    apb_write(RDD_REG_CTRL, 32'h1, 1);
    wait_parked();
    apb_write(RDD_REG_CTRL, 32'h1, 1);
    tests = u_model.selftests;
    apb_write(RDD_REG_MODE, 32'h0);
    apb_write(RDD_REG_CTRL, 32'h1);
    while (u_model.switches < 2 && !u_model.uncorr_state) @(negedge clk);
    u_fabric.split_now = 0;
    while (u_model.selftests == tests && !u_model.uncorr_state) @(negedge clk);
    if (u_model.st_halt_cycle <= u_model.last_switch_resume)
      fail("the self-test requested during the switch back halted the pair before its resume");
    while (u_model.selftest_requested) @(negedge clk);
    apb_expect(RDD_REG_ST_RESULT, 32'h17F, 32'h17F, "self-test result after a switch");
    if (u_model.selftest_refused != 3)
      fail($sformatf("%0d self-test requests refused, expected 3", u_model.selftest_refused));
    split_end(2);
  endtask

  // Requests with no target, without the enable, after the lock, and the registers of split mode
  task automatic test_split_registers();
    bit ok;
    logic [31:0] data;
    start();
    apb_expect(RDD_REG_SPLIT_CFG, 32'hFFFF_FFFF, 32'h0, "SPLIT_CFG reset");
    apb_expect(RDD_REG_SPLIT_PC_LO, 32'hFFFF_FFFF, 32'h0, "SPLIT_PC_LO reset");
    apb_expect(RDD_REG_SPLIT_PC_HI, 32'hFFFF_FFFF, 32'h0, "SPLIT_PC_HI reset");
    apb_expect(RDD_REG_MODE, 32'hFFFF_FFFF, 32'h0, "MODE reset");
    apb_expect(RDD_REG_CNT_SWITCH, 32'hFFFF_FFFF, 32'h0, "CNT_SWITCH reset");
    apb_expect(RDD_REG_IRQ_EN, 32'h1F, 32'hF, "IRQ_EN reset, switch done off");

    // Without the enable, out of range, and with no target yet
    apb_write(RDD_REG_MODE, 32'h1, 1);
    apb_write(RDD_REG_SPLIT_CFG, 32'h2, 1);
    apb_write(RDD_REG_SPLIT_PC_LO, 32'h8004_0001, 1);
    apb_write(RDD_REG_CNT_SWITCH, 32'h0, 1);
    begin
      bit error;
      u_apb.write_strb(RDD_REG_MODE, 32'h1, 4'b0001, error);
      if (!error) fail("partial-strobe write to MODE gave no PSLVERR");
    end
    split_setup(1);
    if (u_model.target_recoverable()) missed("a recovery target existed before the first request");
    else apb_write(RDD_REG_MODE, 32'h1, 1);
    apb_expect(RDD_REG_MODE, 32'h1, 32'h0, "MODE after refused requests");

    // Locked configuration, MODE still writable
    apb_write(RDD_REG_SPLIT_CFG, 32'h0, 1);
    apb_write(RDD_REG_SPLIT_PC_LO, 32'h0, 1);
    apb_write(RDD_REG_SPLIT_PC_HI, 32'h0, 1);
    apb_expect(RDD_REG_SPLIT_CFG, 32'hFFFF_FFFF, 32'h1, "SPLIT_CFG under lock");
    apb_write(RDD_REG_IRQ_EN, 32'h1F, 1);
    apb_write(RDD_REG_MODE, 32'h0);
    switch_to(1, ok);
    if (!ok) return;
    apb_read(RDD_REG_FAULT, data);
    if (!data[RDD_FAULT_SWITCH]) fail("FAULT bit 4 not set after a switch");
    if (fault_irq !== 1'b0) fail("fault_irq high for switch done with IRQ_EN bit 4 clear");
    apb_write(RDD_REG_MODE, 32'h3);
    apb_expect(RDD_REG_MODE, 32'hFFFF_FFFF, 32'h1, "MODE reserved bits");
    wait_parked();
    switch_to(0, ok);
    if (!ok) return;
    split_end(2);
  endtask

  // Block and fabric reset in split mode with traffic in flight, then accesses in the first
  // cycle after it
  task automatic test_split_reset();
    bit ok;
    logic [31:0] data;
    bit error;
    split_traffic();
    start();
    split_setup();
    switch_to(1, ok);
    if (!ok) return;
    wait_cycles(300 + $urandom_range(300, 0));
    if (u_fabric.idle()) missed("the fabric was idle when the reset came");
    g_core[CHK].u_core.seed = g_core[MAIN].u_core.seed;
    fab_rst_n = 0;
    rst_n = 0;
    @(negedge clk);
    if (core_in[MAIN].ret_ready || core_in[CHK].ret_ready || fab_bready || fab_rready ||
        fab_inv_ready || pready || !core_in[MAIN].halt || !core_in[CHK].halt || fab_arvalid ||
        fab_awvalid || fab_wvalid)
      fail("a ready or valid is high, or halt low, in reset");
    wait_cycles(4);
    u_fabric.split_now = 0;
    u_fabric.mem.delete();
    u_fabric.dev_values.delete();
    u_fabric.dev_scripted.delete();
    load_program();
    split_setup_image();
    u_fabric.inv_lines.delete();
    u_fabric.inv_lines.push_back(40'h80000000 >> RDD_LINE_LSB);
    u_fabric.inv_pct = 100;
    u_fabric.inv_mask = 2;
    fab_rst_n = 1;
    rst_n = 1;
    fork
      begin
        u_apb.read(RDD_REG_MODE, data, error);
        if (error || data !== 32'h0) fail("MODE read right after reset failed");
        u_apb.read(RDD_REG_SPLIT_CFG, data, error);
        if (error || data !== 32'h0) fail("SPLIT_CFG read right after reset failed");
      end
      begin
        wait (u_fabric.inv_sent > 0);
        u_fabric.inv_pct  = 0;
        u_fabric.inv_mask = -1;
      end
    join
    if (mode_split !== RDD_RAIL_OFF) fail("mode_split asserted after reset");
    wait_boot();
    split_setup();
    switch_to(1, ok);
    if (!ok) return;
    wait_parked();
    switch_to(0, ok);
    if (!ok) return;
    split_end(2);
  endtask

  task automatic split_setup_image();
    if (split_prog == "") return;
    void'(u_fabric.load_image({case_dir, "/", split_prog, ".mem"}));
    void'(u_fabric.load_device({case_dir, "/", split_prog, ".dev"}));
  endtask

  // Design review case S1: the ring wrapped with released entries live in both halves at the
  // switch to split, and the main half wrapped with checker entries live at the switch back.
  // Slow write responses keep released stores in the buffer, and the fabric holds the parked
  // flag's response until the switch back drops an invalidation.
  task automatic test_split_wrap();
    bit ok;
    longint unsigned started;
    u_fabric.inv_lines.push_back(SPLIT_PARKED >> RDD_LINE_LSB);
    start();
    split_setup();
    wait_until_recoverable();
    u_fabric.latency_max = 150;
    started = cycle;
    while (!(u_model.ring_tail > RDD_VSB_ENTRIES && live_halves() == 2'b11) &&
           cycle - started < 60000)
      @(negedge clk);
    switch_to(1, ok);
    if (!ok) return;
    if (!u_model.sw_both_halves)
      missed("the ring had not wrapped with entries live in both halves");
    u_fabric.latency_max = 12;
    hold_parked_response();
    wait_parked();
    u_fabric.latency_max = 150;
    started = cycle;
    while (!(u_model.half_tail[MAIN] > RDD_VSB_HALF && main_half_wrapped()) &&
           cycle - started < 60000)
      @(negedge clk);
    fork
      switch_to(0, ok);
      begin
        while (!core_in[MAIN].halt) @(negedge clk);
        u_fabric.inv_pct = 100;
      end
    join
    u_fabric.inv_pct = 0;
    if (!ok) return;
    u_fabric.latency_max = 12;
    if (!u_model.sw_half_wrapped) missed("the main half had not wrapped at the switch back");
    if (u_model.sw_chk_unacked_at_s == 0) missed("no checker entry was live at the switch back");
    split_end(2);
  endtask

  // The fabric holds the write response of the parked flag, the checker's last store, until an
  // invalidation is taken. An earlier hold would stop the checker at its fences.
  task automatic hold_parked_response();
    int last_store;
    last_store = -1;
    foreach (g_core[CHK].u_core.split_trace[i])
      if (g_core[CHK].u_core.split_trace[i].store) last_store = i;
    while (g_core[CHK].u_core.position < last_store && g_core[CHK].u_core.in_split) @(negedge clk);
    u_fabric.b_hold_core = CHK;
  endtask

  function automatic logic [1:0] live_halves();
    logic [1:0] halves;
    halves = '0;
    foreach (u_model.stores[i])
    if (!u_model.stores[i].acked)
      halves[(u_model.stores[i].ring_pos%RDD_VSB_ENTRIES)/RDD_VSB_HALF] = 1;
    return halves;
  endfunction

  function automatic bit main_half_wrapped();
    foreach (u_model.stores[i])
    if (!u_model.stores[i].acked)
      return u_model.stores[i].ring_pos / RDD_VSB_HALF != (u_model.half_tail[MAIN] - 1) / RDD_VSB_HALF;
    return 0;
  endfunction

  // Design review case S2: the checker's store then a fence and a load, a store then a load
  // loop on another line, and the parked flag before wfi. The store before the loop must reach
  // the fabric while the checker still spins.
  task automatic test_split_tail();
    bit ok;
    int loop_end;
    logic [63:0] mark_value;
    longint unsigned started;
    loop_end   = -1;
    mark_value = '0;
    foreach (g_core[CHK].u_core.split_trace[i]) begin
      if (g_core[CHK].u_core.split_trace[i].acc_addr[RDD_PADDR_W-1:RDD_LINE_LSB] ==
          SPLIT_OTHER[RDD_PADDR_W-1:RDD_LINE_LSB])
        loop_end = i;
      if (g_core[CHK].u_core.split_trace[i].store &&
          g_core[CHK].u_core.split_trace[i].st_addr == SPLIT_MARK)
        mark_value = g_core[CHK].u_core.split_trace[i].st_data;
    end
    if (loop_end < 0) begin
      fail("the split program has no load loop on its watched line");
      return;
    end
    start();
    split_setup();
    switch_to(1, ok);
    if (!ok) return;
    started = cycle;
    while (u_fabric.read_dword(
        SPLIT_MARK
    ) !== mark_value && cycle - started < 100000)
      @(negedge clk);
    $display(
        "%s: the store before the load loop reached the fabric with the checker at record %0d, the loop ends at %0d",
        test_name, g_core[CHK].u_core.position, loop_end);
    if (u_fabric.read_dword(SPLIT_MARK) !== mark_value)
      fail("the checker's store before its load loop never reached the fabric");
    else if (!g_core[CHK].u_core.in_split || g_core[CHK].u_core.position >= loop_end)
      fail("the checker's store before its load loop waited for the end of the loop");
    wait_parked();
    switch_to(0, ok);
    if (!ok) return;
    split_end(2);
  endtask

  // Design review case S3: the stall workload on the main core in split mode, with the checker
  // parked or running the same workload
  task automatic test_split_stall();
    bit ok;
    bit both;
    longint unsigned stall0, busy0, chk_stall0, chk_busy0;
    real percent, chk_percent;
    both = split_synthetic();
    start();
    split_setup();
    switch_to(1, ok);
    if (!ok) return;
    if (!both) wait_parked();
    stall0 = g_core[MAIN].u_core.stall_cycles;
    busy0 = g_core[MAIN].u_core.busy_cycles;
    chk_stall0 = g_core[CHK].u_core.stall_cycles;
    chk_busy0 = g_core[CHK].u_core.busy_cycles;
    while (g_core[MAIN].u_core.synthetic_done < g_core[MAIN].u_core.synthetic_count - 2000 &&
           !(both && g_core[CHK].u_core.split_parked))
      @(negedge clk);
    percent = 100.0 * real'(g_core[MAIN].u_core.stall_cycles - stall0) /
        real'(g_core[MAIN].u_core.busy_cycles - busy0);
    chk_percent = 100.0 * real'(g_core[CHK].u_core.stall_cycles - chk_stall0) /
        real'(g_core[CHK].u_core.busy_cycles - chk_busy0 + 1);
    if (both) begin
      $display("MEASURE split_stall_main_both %0.2f", percent);
      $display("MEASURE split_stall_chk_both %0.2f", chk_percent);
    end else begin
      $display("MEASURE split_stall_percent %0.2f", percent);
      if (percent >= 3.0)
        fail($sformatf("main core's retirement stalled on %0.2f%% of cycles in split mode", percent
             ));
    end
    if (g_core[MAIN].u_core.busy_cycles - busy0 < 10000)
      missed("the main core ran under 10,000 cycles in split mode");
    wait_parked();
    switch_to(0, ok);
    if (!ok) return;
    split_end(2);
  endtask

  // Design review case S5: the fabric holds the parked flag's write response until an
  // invalidation is taken, and the main core's invalidation FIFO is full at the switch back
  task automatic test_split_inv_hold();
    bit ok;
    longint unsigned started;
    u_fabric.inv_lines.push_back(SPLIT_PARKED >> RDD_LINE_LSB);
    start();
    split_setup();
    switch_to(1, ok);
    if (!ok) return;
    g_core[MAIN].u_core.inv_hold = 1;
    u_fabric.inv_mask = 1;
    u_fabric.inv_pct = 100;
    started = cycle;
    while (!(fab_inv_valid && !fab_inv_ready) && cycle - started < 2000) @(negedge clk);
    hold_parked_response();
    wait_parked();
    started = cycle;
    while (!u_fabric.b_hold_active && cycle - started < 2000) @(negedge clk);
    fork
      switch_to(0, ok);
      begin
        while (!core_in[MAIN].halt) @(negedge clk);
        g_core[MAIN].u_core.inv_hold = 0;
        u_fabric.inv_pct = 0;
      end
    join
    u_fabric.inv_mask = -1;
    if (!ok) return;
    $display("%s: write response held from %0d, released in %0d, switch started in %0d", test_name,
             u_fabric.b_hold_cycle, u_fabric.b_hold_release_cycle, u_model.last_switch_start);
    if (u_fabric.b_holds == 0 || u_fabric.b_hold_release_cycle <= u_model.last_switch_start)
      missed("the checker's write response was not held into the switch back");
    split_end(2);
  endtask

  // Halt acknowledges at their deadline: with ack_at_deadline set, a core keeps halt_ack low
  // from the first cycle of a halt at its port until exactly RDD_HALT_ACK_MAX cycles later, and
  // high from then until the resume at its port
  bit ack_at_deadline[RDD_CORES];
  bit deadline_active[RDD_CORES];
  bit deadline_resumed[RDD_CORES];
  longint unsigned deadline_halt[RDD_CORES];
  longint unsigned deadline_ack[RDD_CORES];

  always @(negedge clk)
    for (int core = 0; core < RDD_CORES; core++) begin
      if (deadline_resumed[core]) begin
        flip[core].halt_ack = 0;
        deadline_resumed[core] = 0;
        deadline_active[core] = 0;
        ack_at_deadline[core] = 0;
      end
      if (ack_at_deadline[core] && !deadline_active[core] && core_in[core].halt) begin
        deadline_active[core] = 1;
        deadline_halt[core] = cycle;
        deadline_ack[core] = 0;
      end
      if (deadline_active[core]) begin
        bit ack;
        ack = cycle >= deadline_halt[core] + RDD_HALT_ACK_MAX;
        flip[core].halt_ack = model_out[core].halt_ack ^ ack;
        if (ack && deadline_ack[core] == 0) deadline_ack[core] = cycle;
        if (core_in[core].resume) deadline_resumed[core] = 1;
      end
    end

`ifdef RDD_TRIPLE
  // A rollback (+core=main) or a resynchronization (+core=chk or third) after an outvote on AR,
  // with every core acknowledging the halt exactly at its deadline. The third core sees halt in
  // S+4 and acknowledges in S+68, so the halt wait ends in E = S+69.
  task automatic test_ack_deadline();
    string which;
    int core;
    longint unsigned when;
    longint unsigned start_cycle;
    longint unsigned wait_end;
    if (!$value$plusargs("core=%s", which)) which = "main";
    core = core_number(which);
    start();
    wait_until_recoverable();
    apb_write(RDD_REG_FAULT, 32'hF);
    ack_at_deadline = '{default: 1};
    corrupt_group(core, RDD_GRP_AR, when);
    wait_recovered(1);
    if (u_model.uncorr_state) begin
      fail("acknowledges at their deadline were declared uncorrectable");
      return;
    end
    if (u_fcu.rise_count(1) != 0) fail("uncorrectable fault output asserted");
    start_cycle = (core == MAIN) ? u_model.last_rollback_start : u_model.resync_start;
    wait_end = u_model.halt_wait_end();
    $display("%s: difference in %0d, S %0d, halt wait ends in %0d", test_name, when, start_cycle,
             wait_end);
    for (int c = 0; c < RDD_CORES; c++) begin
      $display("%s: core %0d halt at its port in %0d, halt_ack from %0d", test_name, c,
               deadline_halt[c], deadline_ack[c]);
      if (deadline_halt[c] != start_cycle + 1 + core_lag(c))
        fail($sformatf(
             "core %0d saw halt in %0d, S+%0d is %0d",
             c,
             deadline_halt[c],
             1 + core_lag(
                 c
             ),
             start_cycle + 1 + core_lag(
                 c
             )
             ));
      if (deadline_ack[c] != deadline_halt[c] + RDD_HALT_ACK_MAX)
        missed($sformatf("core %0d acknowledged in %0d, not at its deadline", c, deadline_ack[c]));
    end
    if (wait_end != start_cycle + RDD_HALT_ACK_MAX + 5)
      fail($sformatf(
           "the halt wait ended in %0d, S+%0d is %0d",
           wait_end,
           RDD_HALT_ACK_MAX + 5,
           start_cycle + RDD_HALT_ACK_MAX + 5
           ));
    check_restore_against_log();
    if (core != MAIN && u_model.last_reexecuted != 0)
      fail($sformatf("the majority re-executes %0d instructions", u_model.last_reexecuted));
    wait_program_end();
    check_final();
    expect_counts(core == MAIN ? 1 : 0, core == MAIN ? 0 : 1);
    expect_first(RDD_CLS_RECOVERED, RDD_GRP_AR, core);
    expect_releases();
  endtask
`endif

`ifndef RDD_TRIPLE
  // A switch back while a core request waits for its response, with the fabric answering in
  // 100 to 200 cycles. +request=atomic writes MODE once an atomic of the main core is accepted
  // at the fabric, after the checker parked, and +request=device once a device read of the
  // checker is accepted. The halt waits end only after the response.
  task automatic test_split_back_wait();
    string request_kind;
    bit atomic;
    bit ok;
    bit watching;
    longint unsigned started;
    longint unsigned accepted;
    longint unsigned answered;
    logic [RDD_FAB_ID_W-1:0] id;
    if (!$value$plusargs("request=%s", request_kind)) request_kind = "atomic";
    atomic = request_kind == "atomic";
    start();
    split_setup();
    switch_to(1, ok);
    if (!ok) return;
    if (atomic) wait_parked();

    // Slow fabric, then the first request of the kind accepted
    u_fabric.latency_min = 100;
    u_fabric.latency_max = 200;
    started = cycle;
    accepted = 0;
    while (accepted == 0 && cycle - started < 100000) begin
      @(negedge clk);
      if (atomic && fab_awvalid && fab_awready && !fab_store_id(
              fab_awid
          ) && fab_core(
              fab_awid
          ) == MAIN && fab_awuser != RDD_AMO_NONE) begin
        accepted = cycle;
        id = fab_awid;
      end
      if (!atomic && fab_arvalid && fab_arready && !fab_store_id(
              fab_arid
          ) && fab_core(
              fab_arid
          ) == CHK && !fab_arcache[1]) begin
        accepted = cycle;
        id = fab_arid;
      end
    end
    if (accepted == 0) begin
      missed($sformatf("no %s reached the fabric in split mode", atomic ? "atomic" : "device read"
             ));
      return;
    end

    // Last response handshake of that request at the fabric port
    answered = 0;
    watching = 1;
    fork
      while (watching) begin
        @(negedge clk);
        if ((fab_rvalid && fab_rready && fab_rid == id) || (fab_bvalid && fab_bready && fab_bid == id))
          answered = cycle;
      end
    join_none
    switch_to(0, ok);
    watching = 0;
    u_fabric.latency_min = 0;
    u_fabric.latency_max = 12;
    if (!ok) return;
    $display("%s: request id %0h accepted in %0d, answered in %0d, switch S %0d, A %0d", test_name,
             id, accepted, answered, u_model.last_switch_start, u_model.last_switch_a);
    if (answered == 0 || answered < u_model.last_switch_start)
      missed("the request was answered before the switch started");
    else if (u_model.last_switch_a <= answered)
      fail($sformatf(
           "the switch's halt waits ended in %0d, the response came in %0d",
           u_model.last_switch_a,
           answered
           ));
    if (atomic) begin
      started = cycle;
      while (u_model.replay_answers == 0 && !u_model.uncorr_state && cycle - started < 40000)
      @(negedge clk);
      if (u_model.replay_answers == 0)
        fail("the atomic abandoned at the switch's halt was not answered from the log");
    end else begin
      if (u_model.chk_dropped == 0) fail("the abandoned response reached the checker");
      check_device_left = 0;
      split_prog = "";
    end
    split_end(2);
  endtask

  // A difference of the checker's inv_ready (or with +group=ack its halt_ack) in D+offset of a
  // switch to split (+offset=-1 or 0). It comes after A while the mode is still lockstep, so it
  // is uncorrectable, and it is counted two cycles after its report in D+offset+2. Stores in
  // flight at the switch make the drain decide D, which is then known before D-1. A switch whose
  // D came too soon is made again.
  task automatic test_split_late_diff();
    int offset;
    string group;
    bit ok;
    bit hit;
    longint unsigned flipped;
    longint rise;
    longint when;
    if (!$value$plusargs("offset=%d", offset)) offset = -1;
    if (!$value$plusargs("group=%s", group)) group = "inv";
    u_fabric.latency_max = 60;
    start();
    split_setup();
    hit = 0;
    for (int unsigned tries = 0; tries < 8 && !hit && !u_model.uncorr_state; tries++) begin
      int unsigned switches_before;
      longint unsigned started;
      wait_until_recoverable();
      started = cycle;
      while (u_model.unacked_stores() < 3 && cycle - started < 20000) @(negedge clk);
      switches_before = u_model.switches;
      fork
        apb_write(RDD_REG_MODE, 32'h1);
        begin
          while (u_model.sw_phase < u_model.SW_HALT) @(negedge clk);
          while (!u_model.sw_d_known && u_model.switches == switches_before) @(negedge clk);
          when = longint'(u_model.sw_d) + offset;
          while (u_model.sw_d_known && longint'(cycle) < when) @(negedge clk);
          if (u_model.sw_d_known && longint'(cycle) == when) begin
            if (group == "ack") flip[CHK].halt_ack = 1;
            else flip[CHK].inv_ready = 1;
            flipped = cycle;
            hit = 1;
            @(negedge clk);
            flip[CHK].halt_ack  = 0;
            flip[CHK].inv_ready = 0;
          end
        end
      join
      $display("%s: try %0d, S %0d, A %0d, D %0d, %s", test_name, tries, u_model.sw_s, u_model.sw_a,
               u_model.sw_d, hit ? $sformatf("difference in %0d", flipped) : "D came too soon");
      if (hit) break;
      while (u_model.switches == switches_before && !u_model.uncorr_state) @(negedge clk);
      wait_parked();
      switch_to(0, ok);
      if (!ok) return;
    end
    if (!hit) begin
      missed($sformatf("no switch to split had its D known before D%0d", offset));
      return;
    end
    check_final_state = 0;
    wait_cycles(300);
    if (!u_model.uncorr_state) fail("a difference after A of a switch was not uncorrectable");
    rise = u_fcu.last_rise(1);
    if (u_fcu.rise_count(1) != 1) fail("uncorrectable fault output not asserted exactly once");
    else if (rise != longint'(flipped) + 3)
      fail($sformatf(
           "uncorrectable fault output in %0d, 3 cycles after the difference is %0d",
           rise,
           flipped + 3
           ));
    if (!core_in[MAIN].halt || !core_in[CHK].halt) fail("cores not halted after uncorrectable");
    if (!fabric_idle || !u_fabric.idle()) fail("fabric port not idle after an uncorrectable fault");
    apb_expect(RDD_REG_LAST_INFO, 32'h0300_1F0F, {
               19'd0, 5'(group == "ack" ? RDD_GRP_ACK : RDD_GRP_INV), 4'd0, RDD_CLS_UNCORR},
               "latest error record");
    apb_expect(RDD_REG_CNT_MISMATCH, 32'hFFFF_FFFF, u_model.mismatches, "mismatch count");
    apb_expect(RDD_REG_STATUS, 32'h1000, {19'd0, u_model.split_mode, 12'd0}, "STATUS mode bit");
  endtask
`endif

  // Test dispatch state
  localparam int DISPATCH_GROUPS = 6;
  string test_kind;
  bit dispatch_start = 0;
  int dispatch_done = 0;
  int dispatch_missed = 0;

  initial begin
    string trace;
    string split_trace;
    int unsigned value;
    flip[MAIN] = '0;
    flip[CHK]  = '0;
`ifdef RDD_TRIPLE
    flip[THIRD] = '0;
`endif
    irq_lines = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "program";
    if (!$value$plusargs("kind=%s", test_kind)) test_kind = test_name;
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

    if ($value$plusargs("split_trace=%s", split_trace)) begin
      int slash;
      slash = -1;
      for (int i = 0; i < split_trace.len(); i++) if (split_trace[i] == "/") slash = i;
      split_prog = split_trace.substr(slash + 1, split_trace.len() - 7);
    end

    dispatch_start = 1;
    wait (dispatch_done == DISPATCH_GROUPS);
    if (dispatch_missed == DISPATCH_GROUPS) fail($sformatf("unknown test kind %s", test_kind));
    else if (dispatch_missed < DISPATCH_GROUPS - 1)
      fail($sformatf("test kind %s is dispatched by more than one process", test_kind));
    finish_test();
  end

  // Test dispatch
  // The tests are split over several processes, because Verilator inlines every task a
  // process calls into one function, and one function of all tests took the C++ compiler
  // most of a build.
  initial begin
    wait (dispatch_start);
    case (test_kind)
      "halt_accept": test_halt_accept();
      "held_dropped": test_held_dropped();
      "device_replay": test_device_replay(0);
      "secded_double": test_secded(2);
      "write_error": test_write_error();
      "repeat_target": test_uncorrectable("repeat");
`ifndef RDD_TRIPLE
"split_mismatch": test_split_mismatch();
      "split_selftest": test_split_selftest();
`endif
`ifdef RDD_TRIPLE
"outvote_sweep": test_outvote_sweep();
      "resync_split": test_resync_split();
      "resync_ack_timeout": test_resync_ack_timeout();
      "resync_after_selftest": test_resync_after_selftest();
      "outvote_at_watermark": test_outvote_at_watermark();
`endif
      default: dispatch_missed++;
    endcase
    dispatch_done++;
  end

  initial begin
    wait (dispatch_start);
    case (test_kind)
      "hidden_state": test_hidden_state(0);
      "selftest_inside": test_selftest_inside();
      "selftest_start_sig": test_selftest_start_sig();
      "secded_single": test_secded(1);
      "open_case": test_open_case();
      "fault_in_rollback": test_fault_during_rollback();
      "stall": test_stall();
`ifndef RDD_TRIPLE
"split_halt_waiting": test_split_halt_waiting();
      "split_write_error": test_split_write_error();
      "split_inv": test_split_inv();
`endif
`ifdef RDD_TRIPLE
"outvote_wrerr_cycle": test_outvote_wrerr_cycle();
      "two_cores": test_two_cores();
      "outvote_escalate": test_outvote_uncorrectable("escalate");
      "resync_masked_sig": test_resync_masked_sig();
      "outvote_after_device": test_outvote_after_device();
`endif
      default: dispatch_missed++;
    endcase
    dispatch_done++;
  end

  initial begin
    wait (dispatch_start);
    case (test_kind)
      "hidden_state_broken": test_hidden_state(1);
      "selftest_run": test_selftest_run();
      "merge_burst": test_merge_burst();
      "doorbell_dropped": test_doorbell_dropped();
      "reset": test_reset();
      "split_close": test_split_close();
      "signature": test_signature();
`ifndef RDD_TRIPLE
"split_back_wait": test_split_back_wait();
      "split_stall": test_split_stall();
      "split_chk_device": test_split_chk_device();
`endif
`ifdef RDD_TRIPLE
"resync_pair_selftest": test_resync_pair_selftest();
      "resync_st_request": test_resync_st_request();
      "outvote_no_target": test_outvote_uncorrectable("early");
      "resync_second": test_resync_second();
      "outvote_at_close": test_outvote_at_close();
      "reset_traffic": test_reset_traffic();
`endif
      default: dispatch_missed++;
    endcase
    dispatch_done++;
  end

  initial begin
    wait (dispatch_start);
    case (test_kind)
      "request_hold": test_request_hold();
      "selftest_after_boot": test_selftest_after_boot();
      "device_replay_repeat": test_device_replay(1);
      "selftest": test_selftest(0);
      "after_effect": test_after_effect();
      "traffic": test_traffic();
`ifndef RDD_TRIPLE
"split_late_diff": test_split_late_diff();
      "split_tail": test_split_tail();
      "split_program": test_split_program();
`endif
`ifdef RDD_TRIPLE
"resync_pair_sig": test_resync_pair_sig();
      "resync_pair_rule": test_resync_pair_rule();
      "resync_write_error": test_resync_write_error();
      "outvote_at_head": test_outvote_at_head();
      "resync_masked_request": test_resync_masked_request();
      "dropped_resync": test_dropped_resync();
`endif
      default: dispatch_missed++;
    endcase
    dispatch_done++;
  end

  initial begin
    wait (dispatch_start);
    case (test_kind)
      "watermark_at_mismatch": test_watermark_at_mismatch();
      "held_merged": test_held_merged();
      "trap_replay": test_trap_replay();
      "compare_group": test_compare_group();
      "selftest_after_rollback": test_selftest_after_rollback();
      "close_at_mismatch": test_close_at_mismatch();
`ifndef RDD_TRIPLE
"split_reset": test_split_reset();
      "split_wrap": test_split_wrap();
      "split_pending": test_split_pending();
`endif
`ifdef RDD_TRIPLE
"resync_selftest": test_resync_selftest();
      "resync_restore_timeout": test_resync_restore_timeout();
      "resync_split_repeat": test_resync_split_repeat();
      "resync_device_free": test_resync_device_free();
      "resync_device": test_resync_device();
      "outvote_write_error": test_outvote_write_error();
`endif
      default: dispatch_missed++;
    endcase
    dispatch_done++;
  end

  initial begin
    wait (dispatch_start);
    case (test_kind)
      "selftest_start": test_selftest_start();
      "registers": test_registers();
      "merged": test_merged();
      "selftest_device": test_selftest(1);
      "no_target": test_uncorrectable("early");
      "excl_replay": test_excl_replay();
      "program": test_program();
`ifndef RDD_TRIPLE
"split_registers": test_split_registers();
      "split_wait": test_split_wait();
      "split_inv_hold": test_split_inv_hold();
      "split_lines": test_split_lines();
`endif
`ifdef RDD_TRIPLE
"outvote": test_outvote();
      "resync_mask_edge": test_resync_mask_edge();
      "resync_special": test_resync_special();
      "ack_deadline": test_ack_deadline();
      "resync_again": test_resync_again();
      "reduced_program": test_reduced_program();
`endif
      default: dispatch_missed++;
    endcase
    dispatch_done++;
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

  // CNT_VICTIM against the model's drops. The model stops following the main stream at an
  // uncorrectable fault, so such a run is not compared.
  task automatic check_victims();
    logic [31:0] victims;
    if (!u_model.boot_done || u_model.uncorr_state) return;
    apb_read(RDD_REG_CNT_VICTIM, victims);
    $display("victims: %0d dropped, the model expects %0d (%0d by full lists, %0d by a short pool)",
             victims, u_model.dropped, u_model.full_closes, u_model.short_drops);
    if (victims != u_model.dropped)
      fail($sformatf("CNT_VICTIM reads %0d, the model expects %0d", victims, u_model.dropped));
  endtask

  task automatic finish_test();
    check_victims();
    $display("unmarked closes: %0d idle, %0d held read, %0d slot stall", u_model.idle_predicted,
             u_model.held_closes, u_model.stall_closes);
    u_model.final_check(expect_drain && !u_model.uncorr_state);
    $display("MEASURE stagger_slip %0d", stagger_slip);
    if (stagger_slip != 0) fail($sformatf("%0d cycles of stagger slip", stagger_slip));
`ifdef RDD_TRIPLE
    $display("MEASURE third_stagger_slip %0d", third_slip);
    if (third_slip != 0) fail($sformatf("%0d cycles of third core stagger slip", third_slip));
    if (g_core[THIRD].u_core.errors != 0)
      fail($sformatf("third core model reports %0d errors", g_core[THIRD].u_core.errors));
`endif
    if (u_model.errors != 0) fail($sformatf("%0d reference model errors", u_model.errors));
    if (u_fcu.errors != 0) fail($sformatf("%0d dual-rail errors", u_fcu.errors));
    if (u_fabric.errors != 0) fail($sformatf("%0d fabric errors", u_fabric.errors));
    if (g_core[MAIN].u_core.errors != 0 || g_core[CHK].u_core.errors != 0)
      fail($sformatf(
           "core models report %0d and %0d errors",
           g_core[MAIN].u_core.errors,
           g_core[CHK].u_core.errors
           ));
    $display("%s: %0d cycles, %0d closes, %0d matches, %0d rollbacks, %0d releases", test_name,
             cycle, u_model.closes, u_model.match_count, u_model.rollbacks, u_model.releases);
    if (u_apb.errors != 0) fail($sformatf("%0d APB errors", u_apb.errors));
    if (failures == 0 && misses == 0) begin
      $display("TEST PASSED");
      $finish;
    end else if (failures == 0) begin
      $display("TEST MISSED: %0d cases not reached", misses);
      $fatal(1, "%s missed its case", test_name);
    end else begin
      $display("TEST FAILED: %0d checks failed", failures);
      $fatal(1, "%s failed", test_name);
    end
  endtask
endmodule
