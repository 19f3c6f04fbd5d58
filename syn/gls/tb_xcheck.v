`timescale 1ns / 1ps
// Gate-level check that every control output is known from the first cycle after reset, starting from X
module tb_xcheck;
  `include "rdd_defs.vh"

  localparam RESET_CYCLES = 4;
  localparam CONTROL_COUNT = 40;
  localparam SIGNAL_COUNT = 80;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  integer cycles;
  integer cycle = 0;
  reg released = 1'b0;

  // Block inputs
  reg [1:0] main_ret_valid;
  reg [2*RDD_XLEN-1:0] main_ret_pc;
  reg [3:0] main_ret_dst_class;
  reg [9:0] main_ret_dst_index;
  reg [2*RDD_XLEN-1:0] main_ret_value;
  reg [1:0] main_ret_store;
  reg [2*RDD_PADDR_W-1:0] main_ret_st_addr;
  reg [2*RDD_XLEN-1:0] main_ret_st_data;
  reg [15:0] main_ret_st_mask;
  reg [2*RDD_FLAGS_W-1:0] main_ret_flags;
  reg main_awvalid;
  reg [RDD_CORE_ID_W-1:0] main_awid;
  reg [RDD_PADDR_W-1:0] main_awaddr;
  reg [RDD_AXI_LEN_W-1:0] main_awlen;
  reg [2:0] main_awsize;
  reg [1:0] main_awburst;
  reg main_awlock;
  reg [3:0] main_awcache;
  reg [2:0] main_awprot;
  reg [RDD_AXI_USER_W-1:0] main_awuser;
  reg main_wvalid;
  reg [RDD_AXI_DATA_W-1:0] main_wdata;
  reg [RDD_AXI_STRB_W-1:0] main_wstrb;
  reg main_wlast;
  reg main_bready;
  reg main_arvalid;
  reg [RDD_CORE_ID_W-1:0] main_arid;
  reg [RDD_PADDR_W-1:0] main_araddr;
  reg [RDD_AXI_LEN_W-1:0] main_arlen;
  reg [2:0] main_arsize;
  reg [1:0] main_arburst;
  reg main_arlock;
  reg [3:0] main_arcache;
  reg [2:0] main_arprot;
  reg main_rready;
  reg main_inv_ready;
  reg main_halt_ack;
  reg main_restore_ack;
  reg [1:0] chk_ret_valid;
  reg [2*RDD_XLEN-1:0] chk_ret_pc;
  reg [3:0] chk_ret_dst_class;
  reg [9:0] chk_ret_dst_index;
  reg [2*RDD_XLEN-1:0] chk_ret_value;
  reg [1:0] chk_ret_store;
  reg [2*RDD_PADDR_W-1:0] chk_ret_st_addr;
  reg [2*RDD_XLEN-1:0] chk_ret_st_data;
  reg [15:0] chk_ret_st_mask;
  reg [2*RDD_FLAGS_W-1:0] chk_ret_flags;
  reg chk_awvalid;
  reg [RDD_CORE_ID_W-1:0] chk_awid;
  reg [RDD_PADDR_W-1:0] chk_awaddr;
  reg [RDD_AXI_LEN_W-1:0] chk_awlen;
  reg [2:0] chk_awsize;
  reg [1:0] chk_awburst;
  reg chk_awlock;
  reg [3:0] chk_awcache;
  reg [2:0] chk_awprot;
  reg [RDD_AXI_USER_W-1:0] chk_awuser;
  reg chk_wvalid;
  reg [RDD_AXI_DATA_W-1:0] chk_wdata;
  reg [RDD_AXI_STRB_W-1:0] chk_wstrb;
  reg chk_wlast;
  reg chk_bready;
  reg chk_arvalid;
  reg [RDD_CORE_ID_W-1:0] chk_arid;
  reg [RDD_PADDR_W-1:0] chk_araddr;
  reg [RDD_AXI_LEN_W-1:0] chk_arlen;
  reg [2:0] chk_arsize;
  reg [1:0] chk_arburst;
  reg chk_arlock;
  reg [3:0] chk_arcache;
  reg [2:0] chk_arprot;
  reg chk_rready;
  reg chk_inv_ready;
  reg chk_halt_ack;
  reg chk_restore_ack;
  reg fab_awready;
  reg fab_wready;
  reg fab_bvalid;
  reg [RDD_FAB_ID_W-1:0] fab_bid;
  reg [1:0] fab_bresp;
  reg fab_arready;
  reg fab_rvalid;
  reg [RDD_FAB_ID_W-1:0] fab_rid;
  reg [RDD_AXI_DATA_W-1:0] fab_rdata;
  reg [1:0] fab_rresp;
  reg fab_rlast;
  reg fab_inv_valid;
  reg [RDD_LINE_W-1:0] fab_inv_addr;
  reg [1:0] fab_inv_core;
  reg [RDD_IRQ_W-1:0] irq_lines;
  reg psel;
  reg penable;
  reg pwrite;
  reg [RDD_APB_ADDR_W-1:0] paddr;
  reg [RDD_APB_DATA_W-1:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;

  // Block outputs
  wire main_ret_ready;
  wire main_awready;
  wire main_wready;
  wire main_bvalid;
  wire [RDD_CORE_ID_W-1:0] main_bid;
  wire [1:0] main_bresp;
  wire main_arready;
  wire main_rvalid;
  wire [RDD_CORE_ID_W-1:0] main_rid;
  wire [RDD_AXI_DATA_W-1:0] main_rdata;
  wire [1:0] main_rresp;
  wire main_rlast;
  wire main_inv_valid;
  wire [RDD_LINE_W-1:0] main_inv_addr;
  wire [RDD_IRQ_W-1:0] main_irq;
  wire main_st_drained;
  wire main_halt;
  wire main_dc_inv;
  wire [1:0] main_rst_we;
  wire [3:0] main_rst_class;
  wire [9:0] main_rst_index;
  wire [2*RDD_XLEN-1:0] main_rst_value;
  wire main_resume;
  wire [RDD_XLEN-1:0] main_resume_pc;
  wire main_resume_excl;
  wire chk_ret_ready;
  wire chk_awready;
  wire chk_wready;
  wire chk_bvalid;
  wire [RDD_CORE_ID_W-1:0] chk_bid;
  wire [1:0] chk_bresp;
  wire chk_arready;
  wire chk_rvalid;
  wire [RDD_CORE_ID_W-1:0] chk_rid;
  wire [RDD_AXI_DATA_W-1:0] chk_rdata;
  wire [1:0] chk_rresp;
  wire chk_rlast;
  wire chk_inv_valid;
  wire [RDD_LINE_W-1:0] chk_inv_addr;
  wire [RDD_IRQ_W-1:0] chk_irq;
  wire chk_st_drained;
  wire chk_halt;
  wire chk_dc_inv;
  wire [1:0] chk_rst_we;
  wire [3:0] chk_rst_class;
  wire [9:0] chk_rst_index;
  wire [2*RDD_XLEN-1:0] chk_rst_value;
  wire chk_resume;
  wire [RDD_XLEN-1:0] chk_resume_pc;
  wire chk_resume_excl;
  wire fab_awvalid;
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
  wire [RDD_AXI_DATA_W-1:0] fab_wdata;
  wire [RDD_AXI_STRB_W-1:0] fab_wstrb;
  wire fab_wlast;
  wire fab_bready;
  wire fab_arvalid;
  wire [RDD_FAB_ID_W-1:0] fab_arid;
  wire [RDD_PADDR_W-1:0] fab_araddr;
  wire [RDD_AXI_LEN_W-1:0] fab_arlen;
  wire [2:0] fab_arsize;
  wire [1:0] fab_arburst;
  wire fab_arlock;
  wire [3:0] fab_arcache;
  wire [2:0] fab_arprot;
  wire fab_rready;
  wire fab_inv_ready;
  wire [RDD_APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire [1:0] fault_recovered;
  wire [1:0] fault_uncorr;
  wire [1:0] fault_latent;
  wire fault_irq;
  wire fabric_idle;
  wire [1:0] mode_split;

  always #1.11 clk = ~clk;

  rdd_top u_dut (.*);

  // Idle inputs: nothing valid, every ready toward the block high
  initial begin
    {main_ret_valid, main_ret_pc, main_ret_dst_class, main_ret_dst_index, main_ret_value,
     main_ret_store, main_ret_st_addr, main_ret_st_data, main_ret_st_mask, main_ret_flags,
     main_awvalid, main_awid, main_awaddr, main_awlen, main_awsize, main_awburst, main_awlock,
     main_awcache, main_awprot, main_awuser, main_wvalid, main_wdata, main_wstrb, main_wlast,
     main_arvalid, main_arid, main_araddr, main_arlen, main_arsize, main_arburst, main_arlock,
     main_arcache, main_arprot} = 0;
    {chk_ret_valid, chk_ret_pc, chk_ret_dst_class, chk_ret_dst_index, chk_ret_value,
     chk_ret_store, chk_ret_st_addr, chk_ret_st_data, chk_ret_st_mask, chk_ret_flags, chk_awvalid,
     chk_awid, chk_awaddr, chk_awlen, chk_awsize, chk_awburst, chk_awlock, chk_awcache,
     chk_awprot, chk_awuser, chk_wvalid, chk_wdata, chk_wstrb, chk_wlast, chk_arvalid, chk_arid,
     chk_araddr, chk_arlen, chk_arsize, chk_arburst, chk_arlock, chk_arcache, chk_arprot} = 0;
    {fab_bvalid, fab_bid, fab_bresp, fab_rvalid, fab_rid, fab_rdata, fab_rresp, fab_rlast,
     fab_inv_valid, fab_inv_addr, irq_lines} = 0;
    {psel, penable, pwrite, paddr, pwdata, pstrb, pprot} = 0;
    {main_bready, main_rready, main_inv_ready, chk_bready, chk_rready, chk_inv_ready, fab_awready, fab_wready, fab_arready} = {9{1'b1}};
    // fab_inv_ready follows the core mask in the same cycle, so the mask names
    // both cores and the ready then depends on both invalidation FIFOs.
    fab_inv_core = 2'b11;
  end

  // Each core raises halt_ack three cycles after halt and drops it three
  // cycles after halt falls. It pulses restore_ack four cycles after resume.
  reg [2:0] main_halt_seen;
  reg [2:0] chk_halt_seen;
  reg [3:0] main_resume_seen;
  reg [3:0] chk_resume_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_halt_seen <= 3'b000;
      chk_halt_seen <= 3'b000;
      main_resume_seen <= 4'b0000;
      chk_resume_seen <= 4'b0000;
    end else begin
      main_halt_seen <= {main_halt_seen[1:0], main_halt === 1'b1};
      chk_halt_seen <= {chk_halt_seen[1:0], chk_halt === 1'b1};
      main_resume_seen <= {main_resume_seen[2:0], main_resume === 1'b1};
      chk_resume_seen <= {chk_resume_seen[2:0], chk_resume === 1'b1};
    end
  end

  always @(*) begin
    main_halt_ack = main_halt_seen[2];
    chk_halt_ack = chk_halt_seen[2];
    main_restore_ack = main_resume_seen[3];
    chk_restore_ack = chk_resume_seen[3];
  end

  // Every control output, for the check before reset
  wire control_start_x = ^{
      main_ret_ready,
      main_awready,
      main_wready,
      main_bvalid,
      main_arready,
      main_rvalid,
      main_inv_valid,
      main_irq,
      main_st_drained,
      main_halt,
      main_dc_inv,
      main_rst_we,
      main_resume,
      chk_ret_ready,
      chk_awready,
      chk_wready,
      chk_bvalid,
      chk_arready,
      chk_rvalid,
      chk_inv_valid,
      chk_irq,
      chk_st_drained,
      chk_halt,
      chk_dc_inv,
      chk_rst_we,
      chk_resume,
      fab_awvalid,
      fab_wvalid,
      fab_bready,
      fab_arvalid,
      fab_rready,
      fab_inv_ready,
      pready,
      pslverr,
      fault_recovered,
      fault_uncorr,
      fault_latent,
      fault_irq,
      fabric_idle,
      mode_split
  } === 1'bx;

  // Per-signal record of X cycles
  integer x_count[0:SIGNAL_COUNT-1];
  integer x_first[0:SIGNAL_COUNT-1];
  reg x_last[0:SIGNAL_COUNT-1];
  reg [8*24-1:0] x_name[0:SIGNAL_COUNT-1];

  task automatic note(input integer id, input is_x, input [8*24-1:0] name);
    begin
      x_name[id] = name;
      x_last[id] = is_x;
      if (is_x) begin
        if (x_count[id] == 0) begin
          x_first[id] = cycle;
          $display("X on %0s in cycle %0d after reset release", name, cycle);
        end
        x_count[id] = x_count[id] + 1;
      end
    end
  endtask

`define GLS_CONTROL(id, sig) note(id, ^(sig) === 1'bx, `"sig`");
`define GLS_PAYLOAD(id, valid, sig) note(id, ((valid) !== 1'b0) && (^(sig) === 1'bx), `"sig`");

  // Sampled mid-cycle, after the netlist has settled
  always @(negedge clk) begin
    if (released && cycle < cycles) begin
      cycle = cycle + 1;
      `GLS_CONTROL(0, main_ret_ready)
      `GLS_CONTROL(1, main_awready)
      `GLS_CONTROL(2, main_wready)
      `GLS_CONTROL(3, main_bvalid)
      `GLS_CONTROL(4, main_arready)
      `GLS_CONTROL(5, main_rvalid)
      `GLS_CONTROL(6, main_inv_valid)
      `GLS_CONTROL(7, main_irq)
      `GLS_CONTROL(8, main_st_drained)
      `GLS_CONTROL(9, main_halt)
      `GLS_CONTROL(10, main_dc_inv)
      `GLS_CONTROL(11, main_rst_we)
      `GLS_CONTROL(12, main_resume)
      `GLS_CONTROL(13, chk_ret_ready)
      `GLS_CONTROL(14, chk_awready)
      `GLS_CONTROL(15, chk_wready)
      `GLS_CONTROL(16, chk_bvalid)
      `GLS_CONTROL(17, chk_arready)
      `GLS_CONTROL(18, chk_rvalid)
      `GLS_CONTROL(19, chk_inv_valid)
      `GLS_CONTROL(20, chk_irq)
      `GLS_CONTROL(21, chk_st_drained)
      `GLS_CONTROL(22, chk_halt)
      `GLS_CONTROL(23, chk_dc_inv)
      `GLS_CONTROL(24, chk_rst_we)
      `GLS_CONTROL(25, chk_resume)
      `GLS_CONTROL(26, fab_awvalid)
      `GLS_CONTROL(27, fab_wvalid)
      `GLS_CONTROL(28, fab_bready)
      `GLS_CONTROL(29, fab_arvalid)
      `GLS_CONTROL(30, fab_rready)
      `GLS_CONTROL(31, fab_inv_ready)
      `GLS_CONTROL(32, pready)
      `GLS_CONTROL(33, pslverr)
      `GLS_CONTROL(34, fault_recovered)
      `GLS_CONTROL(35, fault_uncorr)
      `GLS_CONTROL(36, fault_latent)
      `GLS_CONTROL(37, fault_irq)
      `GLS_CONTROL(38, fabric_idle)
      `GLS_CONTROL(39, mode_split)
      `GLS_PAYLOAD(40, main_bvalid, main_bid)
      `GLS_PAYLOAD(41, main_bvalid, main_bresp)
      `GLS_PAYLOAD(42, main_rvalid, main_rid)
      `GLS_PAYLOAD(43, main_rvalid, main_rresp)
      `GLS_PAYLOAD(44, main_rvalid, main_rlast)
      `GLS_PAYLOAD(45, main_inv_valid, main_inv_addr)
      `GLS_PAYLOAD(46, |main_rst_we, main_rst_class)
      `GLS_PAYLOAD(47, |main_rst_we, main_rst_index)
      `GLS_PAYLOAD(48, main_resume, main_resume_pc)
      `GLS_PAYLOAD(49, main_resume, main_resume_excl)
      `GLS_PAYLOAD(50, chk_bvalid, chk_bid)
      `GLS_PAYLOAD(51, chk_bvalid, chk_bresp)
      `GLS_PAYLOAD(52, chk_rvalid, chk_rid)
      `GLS_PAYLOAD(53, chk_rvalid, chk_rresp)
      `GLS_PAYLOAD(54, chk_rvalid, chk_rlast)
      `GLS_PAYLOAD(55, chk_inv_valid, chk_inv_addr)
      `GLS_PAYLOAD(56, |chk_rst_we, chk_rst_class)
      `GLS_PAYLOAD(57, |chk_rst_we, chk_rst_index)
      `GLS_PAYLOAD(58, chk_resume, chk_resume_pc)
      `GLS_PAYLOAD(59, chk_resume, chk_resume_excl)
      `GLS_PAYLOAD(60, fab_awvalid, fab_awid)
      `GLS_PAYLOAD(61, fab_awvalid, fab_awaddr)
      `GLS_PAYLOAD(62, fab_awvalid, fab_awlen)
      `GLS_PAYLOAD(63, fab_awvalid, fab_awsize)
      `GLS_PAYLOAD(64, fab_awvalid, fab_awburst)
      `GLS_PAYLOAD(65, fab_awvalid, fab_awlock)
      `GLS_PAYLOAD(66, fab_awvalid, fab_awcache)
      `GLS_PAYLOAD(67, fab_awvalid, fab_awprot)
      `GLS_PAYLOAD(68, fab_awvalid, fab_awuser)
      `GLS_PAYLOAD(69, fab_wvalid, fab_wstrb)
      `GLS_PAYLOAD(70, fab_wvalid, fab_wlast)
      `GLS_PAYLOAD(71, fab_arvalid, fab_arid)
      `GLS_PAYLOAD(72, fab_arvalid, fab_araddr)
      `GLS_PAYLOAD(73, fab_arvalid, fab_arlen)
      `GLS_PAYLOAD(74, fab_arvalid, fab_arsize)
      `GLS_PAYLOAD(75, fab_arvalid, fab_arburst)
      `GLS_PAYLOAD(76, fab_arvalid, fab_arlock)
      `GLS_PAYLOAD(77, fab_arvalid, fab_arcache)
      `GLS_PAYLOAD(78, fab_arvalid, fab_arprot)
      `GLS_PAYLOAD(79, psel & penable & pready, prdata)
`ifdef GLS_PROBE
      `include "probe.vh"
`endif
    end
  end

  integer i;
  integer control_bad;
  reg start_x;
  integer payload_bad;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 500;
    for (i = 0; i < SIGNAL_COUNT; i = i + 1) begin
      x_count[i] = 0;
      x_first[i] = 0;
      x_last[i] = 1'b0;
    end

    // Before reset and before any clock edge the outputs must still be X,
    // otherwise the netlist did not start from X and the check proves nothing.
    #0.4;
    start_x = control_start_x;
    #0.1;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    @(posedge clk);
    released = 1'b1;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    #0.1;

    control_bad = 0;
    payload_bad = 0;
    for (i = 0; i < SIGNAL_COUNT; i = i + 1) begin
      if (x_count[i] != 0) begin
        $display("XREPORT %0s %0s first cycle %0d, X in %0d of %0d cycles%0s", i < CONTROL_COUNT ? "control" : "payload",
                 x_name[i], x_first[i], x_count[i], cycles, x_last[i] ? ", still X at the end" : "");
        if (i < CONTROL_COUNT) control_bad = control_bad + 1;
        else payload_bad = payload_bad + 1;
      end
    end
    $display("%0d control outputs checked for %0d cycles: %0d with X; %0d payload fields checked while valid: %0d with X",
             CONTROL_COUNT, cycles, control_bad, SIGNAL_COUNT - CONTROL_COUNT, payload_bad);
    $display("halt main %b chk %b, fault_uncorr %b, mode_split %b, fabric_idle %b at the end", main_halt, chk_halt, fault_uncorr,
             mode_split, fabric_idle);
    if (!start_x) $display("TEST FAILED: no control output was X before reset, so the netlist did not start from X");
    else if (control_bad == 0 && payload_bad == 0) $display("TEST PASSED");
    else $display("TEST FAILED: outputs with X after reset release");
    $finish;
  end

endmodule
