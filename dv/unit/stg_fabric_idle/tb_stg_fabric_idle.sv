// rdd_stg_fabric's fabric_idle against the transactions seen on the fabric port
`timescale 1ns / 1ps
module tb_stg_fabric_idle;

  `include "rdd_defs.vh"

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam W_REQ_W = RDD_CMP_W_W - 1;
  localparam R_W = RDD_CORE_ID_W + RDD_AXI_DATA_W + 3;
  localparam B_W = RDD_CORE_ID_W + 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  int errors = 0;

  logic core_ar_valid = 1'b0;
  logic [AR_REQ_W-1:0] core_ar_req = '0;
  logic core_aw_valid = 1'b0;
  logic [AW_REQ_W-1:0] core_aw_req = '0;
  logic [W_REQ_W-1:0] core_w_req = '0;
  logic rel_valid = 1'b0;
  logic [RDD_GRAN_W-1:0] rel_gran = '0;
  logic fab_awready = 1'b1;
  logic fab_wready = 1'b1;
  logic fab_arready = 1'b1;
  logic fab_rvalid = 1'b0;
  logic [5:0] fab_rid = '0;
  logic fab_bvalid = 1'b0;
  logic [5:0] fab_bid = '0;

  wire core_ar_ready;
  wire core_aw_ready;
  wire stg_rel_ready;
  wire stg_rel_bvalid;
  wire stg_rel_berr;
  wire [R_W-1:0] r_head;
  wire r_empty;
  wire [B_W-1:0] b_head;
  wire b_empty;
  wire [RDD_LINE_W-1:0] inv_head;
  wire inv_empty;
  wire core_idle;
  wire rd_room;
  wire r_space;
  wire b_space;
  wire r_core_fire;
  wire [3:0] r_core_id;
  wire [127:0] r_core_data;
  wire [1:0] r_core_resp;
  wire r_core_last;
  wire b_core_fire;
  wire [3:0] b_core_id;
  wire [1:0] b_core_resp;
  wire stg_fabric_idle;
  wire fab_awvalid;
  wire [5:0] fab_awid;
  wire [39:0] fab_awaddr;
  wire [7:0] fab_awlen;
  wire [2:0] fab_awsize;
  wire [1:0] fab_awburst;
  wire fab_awlock;
  wire [3:0] fab_awcache;
  wire [2:0] fab_awprot;
  wire [3:0] fab_awuser;
  wire fab_wvalid;
  wire [127:0] fab_wdata;
  wire [15:0] fab_wstrb;
  wire fab_wlast;
  wire fab_bready;
  wire fab_arvalid;
  wire [5:0] fab_arid;
  wire [39:0] fab_araddr;
  wire [7:0] fab_arlen;
  wire [2:0] fab_arsize;
  wire [1:0] fab_arburst;
  wire fab_arlock;
  wire [3:0] fab_arcache;
  wire [2:0] fab_arprot;
  wire fab_rready;
  wire fab_inv_ready;
  // Checker side of split mode, idle in lockstep
  wire chk_ar_ready;
  wire chk_aw_ready;
  wire stg_rel_bvalid_chk;
  wire stg_rel_berr_chk;
  wire [R_W-1:0] chk_r_head;
  wire chk_r_empty;
  wire [B_W-1:0] chk_b_head;
  wire chk_b_empty;
  wire [RDD_LINE_W-1:0] chk_inv_head;
  wire chk_inv_empty;
  wire chk_idle;
  wire stg_core_idle;
  wire chk_rd_room;

  rdd_stg_fabric u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .core_ar_valid(core_ar_valid),
      .core_ar_req(core_ar_req),
      .core_ar_ready(core_ar_ready),
      .core_aw_valid(core_aw_valid),
      .core_aw_req(core_aw_req),
      .core_w_req(core_w_req),
      .core_aw_want(core_aw_valid),
      .core_aw_ready(core_aw_ready),
      .chk_ar_valid(1'b0),
      .chk_ar_req({AR_REQ_W{1'b0}}),
      .chk_ar_ready(chk_ar_ready),
      .chk_aw_valid(1'b0),
      .chk_aw_req({AW_REQ_W{1'b0}}),
      .chk_w_req({W_REQ_W{1'b0}}),
      .chk_aw_want(1'b0),
      .chk_aw_ready(chk_aw_ready),
      .vsb_rel_valid(rel_valid),
      .vsb_rel_addr(rel_gran),
      .vsb_rel_data(128'h0),
      .vsb_rel_strb(16'hFFFF),
      .vsb_rel_device(1'b0),
      .vsb_rel_core(1'b0),
      .stg_rel_ready(stg_rel_ready),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(stg_rel_berr),
      .stg_rel_bvalid_chk(stg_rel_bvalid_chk),
      .stg_rel_berr_chk(stg_rel_berr_chk),
      .split(1'b0),
      .inv_drop(1'b0),
      .err_uncorr(1'b0),
      .dropping(1'b0),
      .resp_flush(1'b0),
      .ans_r_push(1'b0),
      .ans_r_data({R_W{1'b0}}),
      .ans_b_push(1'b0),
      .ans_b_data({B_W{1'b0}}),
      .r_pop(1'b1),
      .r_head(r_head),
      .r_empty(r_empty),
      .b_pop(1'b1),
      .b_head(b_head),
      .b_empty(b_empty),
      .inv_pop(1'b1),
      .inv_head(inv_head),
      .inv_empty(inv_empty),
      .chk_r_pop(1'b1),
      .chk_r_head(chk_r_head),
      .chk_r_empty(chk_r_empty),
      .chk_b_pop(1'b1),
      .chk_b_head(chk_b_head),
      .chk_b_empty(chk_b_empty),
      .chk_inv_pop(1'b1),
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
      .fab_bresp(2'b00),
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
      .fab_rdata(128'h0),
      .fab_rresp(2'b00),
      .fab_rlast(1'b1),
      .fab_inv_valid(1'b0),
      .fab_inv_ready(fab_inv_ready),
      .fab_inv_addr({RDD_LINE_W{1'b0}}),
      .fab_inv_core(2'b11)
  );

  // Fabric model: one response per request, a fixed delay after its handshake
  localparam RESP_DELAY = 6;
  int reads_open = 0;
  int writes_open = 0;
  int beats_owed = 0;
  int r_due[$];
  logic [5:0] r_id[$];
  int b_due[$];
  logic [5:0] b_id[$];
  int busy_idle = 0;
  int busy_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // An offered request, an owed beat or a missing response is a transaction in progress
      if (fab_arvalid || fab_awvalid || fab_wvalid || reads_open != 0 || writes_open != 0 ||
          beats_owed != 0) begin
        busy_cycles++;
        if (stg_fabric_idle) begin
          busy_idle++;
          errors++;
          $display(
              "ERROR cycle %0d: fabric_idle high with ar %0b aw %0b w %0b, %0d reads and %0d writes open, %0d beats owed",
              cycle, fab_arvalid, fab_awvalid, fab_wvalid, reads_open, writes_open, beats_owed);
        end
      end

      if (fab_arvalid && fab_arready) begin
        reads_open++;
        r_due.push_back(cycle + RESP_DELAY);
        r_id.push_back(fab_arid);
      end
      if (fab_awvalid && fab_awready) begin
        writes_open++;
        beats_owed++;
        b_due.push_back(cycle + RESP_DELAY);
        b_id.push_back(fab_awid);
      end
      if (fab_wvalid && fab_wready) beats_owed--;
      if (fab_rvalid && fab_rready) reads_open--;
      if (fab_bvalid && fab_bready) writes_open--;

      fab_rvalid <= 1'b0;
      if (!(fab_rvalid && !fab_rready) && r_due.size() > 0 && r_due[0] <= cycle) begin
        void'(r_due.pop_front());
        fab_rvalid <= 1'b1;
        fab_rid <= r_id.pop_front();
      end else if (fab_rvalid && !fab_rready) begin
        fab_rvalid <= 1'b1;
      end
      fab_bvalid <= 1'b0;
      if (!(fab_bvalid && !fab_bready) && b_due.size() > 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        fab_bvalid <= 1'b1;
        fab_bid <= b_id.pop_front();
      end else if (fab_bvalid && !fab_bready) begin
        fab_bvalid <= 1'b1;
      end
    end
  end

  // The port goes quiet once every response is back, so wait for them before polling the flag
  task automatic wait_quiet(input string what);
    int waited = 0;
    repeat (RESP_DELAY + 4) @(negedge clk);
    while (!(stg_fabric_idle && reads_open == 0 && writes_open == 0 && beats_owed == 0 &&
             !fab_arvalid && !fab_awvalid && !fab_wvalid && r_due.size() == 0 &&
             b_due.size() == 0) &&
           waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 100) begin
      errors++;
      $display("ERROR cycle %0d: %s: fabric_idle did not return", cycle, what);
    end
    repeat (3) @(negedge clk);
  endtask

  task automatic core_read(input logic [3:0] id, input logic [39:0] addr);
    @(negedge clk);
    core_ar_valid = 1'b1;
    core_ar_req   = {id, addr, 8'd0, 3'd4, 2'b01, 1'b0, 4'b0011, 3'b000};
    while (1) begin
      @(posedge clk);
      if (core_ar_ready) break;
    end
    @(negedge clk);
    core_ar_valid = 1'b0;
  endtask

  task automatic special_write(input logic [3:0] id, input logic [39:0] addr);
    @(negedge clk);
    core_aw_valid = 1'b1;
    core_aw_req = {id, addr, 8'd0, 3'd3, 2'b01, 1'b1, 4'b0011, 3'b000, RDD_AMO_NONE};
    core_w_req = {128'h1234, 16'h00FF, 1'b1};
    while (1) begin
      @(posedge clk);
      if (core_aw_ready) break;
    end
    @(negedge clk);
    core_aw_valid = 1'b0;
  endtask

  task automatic release_store(input logic [RDD_GRAN_W-1:0] gran);
    @(negedge clk);
    rel_valid = 1'b1;
    rel_gran  = gran;
    while (1) begin
      @(posedge clk);
      if (stg_rel_ready) break;
    end
    @(negedge clk);
    rel_valid = 1'b0;
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // One of each request on an idle port, taken at once by the fabric
    $display("[%0d] one read", cycle);
    core_read(4'd3, 40'h00_1000_0040);
    wait_quiet("read");
    $display("[%0d] one released store", cycle);
    release_store(36'h00_0200_004);
    wait_quiet("store");
    $display("[%0d] one exclusive store", cycle);
    special_write(4'd5, 40'h00_2000_0010);
    wait_quiet("exclusive store");

    // The same with the fabric holding its readies low for a while
    $display("[%0d] the same with the fabric stalling", cycle);
    fab_arready = 1'b0;
    fab_awready = 1'b0;
    fab_wready  = 1'b0;
    core_read(4'd7, 40'h00_1000_0080);
    release_store(36'h00_0200_008);
    repeat (5) @(negedge clk);
    fab_arready = 1'b1;
    fab_awready = 1'b1;
    fab_wready  = 1'b1;
    wait_quiet("stalled fabric");

    $display("cycles with a transaction in progress %0d, fabric_idle high in %0d of them",
             busy_cycles, busy_idle);
    if (busy_cycles == 0) begin
      errors++;
      $display("ERROR: no transaction reached the fabric port");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
