// Back-to-back APB transfers to rdd_stc, with the next setup phase right after each access
`timescale 1ns / 1ps
module tb_stc_apb;

  `include "rdd_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  logic [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  logic sig_cmp_valid;
  logic rbk_halted;
  logic wr_err_valid = 1'b0;
  logic [RDD_PADDR_W-1:0] wr_err_addr = '0;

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
  wire err_uncorr;
  wire err_rollback_start;
  wire err_freeze;
  wire [1:0] fault_recovered;
  wire [1:0] fault_uncorr;
  wire [1:0] fault_latent;
  wire fault_irq;

  wire [10:0] cfg_ivl_len;
  wire [7:0] cfg_reserve;
  wire [15:0] cfg_idle_close;
  wire [7:0] cfg_esc_count;
  wire [31:0] cfg_esc_window;
  wire [3:0] cfg_irq_en;
  wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  wire stc_sig_test;
  wire stc_st_active;
  wire stc_st_halt;
  wire stc_boot_done;
  wire stc_st_miss;
  wire stc_st_end;
  wire [3:0] stc_fault_clear;

  rdd_stc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_main_out_q({RDD_CMP_GROUPS{1'b0}}),
      .cmp_vote_q(RDD_VOTE_EQUAL),
      .cmp_vote_core_q(RDD_CORE_MAIN),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_valid),
      .sig_cmp_test(sig_cmp_valid),
      .sig_cmp_vote(RDD_VOTE_EQUAL),
      .sig_cmp_vote_core(RDD_CORE_MAIN),
      .ivl_target_recoverable(1'b0),
      .ivl_pending_cnt({RDD_PEND_CNT_W{1'b0}}),
      .rbk_busy(1'b0),
      .rbk_halted(rbk_halted),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .stg_fabric_idle(1'b1),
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
      .err_cnt_resync(32'd0),
      .err_mask_valid(1'b0),
      .err_mask_core(RDD_CORE_MAIN),
      .cfg_ivl_len(cfg_ivl_len),
      .cfg_reserve(cfg_reserve),
      .cfg_idle_close(cfg_idle_close),
      .cfg_esc_count(cfg_esc_count),
      .cfg_esc_window(cfg_esc_window),
      .cfg_irq_en(cfg_irq_en),
      .stc_cmp_inject(stc_cmp_inject),
      .stc_cmp_inject_core(),
      .stc_sig_test(stc_sig_test),
      .stc_sig_test_core(),
      .stc_st_active(stc_st_active),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .stc_st_miss(stc_st_miss),
      .stc_st_end(stc_st_end),
      .stc_fault_clear(stc_fault_clear)
  );

  // The error unit holds FAULT, whose clear comes from rdd_stc
  rdd_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_mismatch_q(cmp_mismatch_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_valid),
      .sig_cmp_test(sig_cmp_valid),
      .sig_cmp_tag({RDD_TAG_W{1'b0}}),
      .ivl_target_recoverable(1'b0),
      .ivl_target_tag({RDD_TAG_W{1'b0}}),
      .ivl_target_id({RDD_TARGET_ID_W{1'b0}}),
      .ivl_head_valid(1'b0),
      .ivl_head_tag({RDD_TAG_W{1'b0}}),
      .ivl_head_recoverable(1'b0),
      .ivl_head_id({RDD_TARGET_ID_W{1'b0}}),
      .ivl_head_advance(1'b0),
      .ivl_discarded(1'b0),
      .ivl_victim_evt(1'b0),
      .ivl_close_evt(1'b0),
      .rbk_discard(1'b0),
      .rbk_busy(1'b0),
      .rbk_window(1'b0),
      .rbk_halted(rbk_halted),
      .rbk_halt_timeout(1'b0),
      .rbk_restore_timeout(1'b0),
      .rbk_done(1'b0),
      .cps_rd_valid(1'b0),
      .cps_rd_pair({RDD_PAIR_W{1'b0}}),
      .cps_rd_sbe(2'b00),
      .cps_rd_dbe(2'b00),
      .rpl_mismatch(1'b0),
      .vsb_wr_err_valid(wr_err_valid),
      .vsb_wr_err_addr(wr_err_addr),
      .vsb_wr_err_core(1'b0),
      .stc_st_active(stc_st_active),
      .stc_st_miss(stc_st_miss),
      .stc_st_halt(stc_st_halt),
      .stc_mode_req(1'b0),
      .cfg_split_en(1'b0),
      .stc_fault_clear(stc_fault_clear),
      .cfg_esc_count(cfg_esc_count),
      .cfg_esc_window(cfg_esc_window),
      .cfg_irq_en(cfg_irq_en),
      .rbk_split_q(1'b0),
      .rbk_switch_busy(1'b0),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .err_freeze(err_freeze),
      .err_switch_start(),
      .err_switch_split(),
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
      .fault_recovered(fault_recovered),
      .fault_uncorr(fault_uncorr),
      .fault_latent(fault_latent),
      .fault_irq(fault_irq)
  );

  int errors = 0;

  task automatic fail(input string reason);
    errors++;
    $display("ERROR %0t: %s", $time, reason);
  endtask

  // Detectors that always work, and a halt acknowledged a few cycles after the request
  logic [RDD_CMP_GROUPS-1:0] inject_d1;
  logic [7:0] sig_history;
  int halt_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_d1 <= '0;
      cmp_mismatch_q <= '0;
      sig_history <= '0;
      halt_count <= 0;
      rbk_halted <= 1'b0;
    end else begin
      inject_d1 <= stc_cmp_inject;
      cmp_mismatch_q <= inject_d1;
      sig_history <= {sig_history[6:0], stc_sig_test};
      halt_count <= stc_st_halt ? halt_count + 1 : 0;
      rbk_halted <= stc_st_halt && (halt_count >= 4);
    end
  end

  assign sig_cmp_valid = sig_history[RDD_SIG_TEST_LAT-1];

  // APB host. A transfer starts with its setup phase in the cycle after the
  // previous access, so psel never drops between transfers of one burst.
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } xfer_t;

  typedef struct {
    logic [31:0] rdata;
    bit err;
  } result_t;

  task automatic burst(input xfer_t xfers[$], output result_t results[$]);
    results.delete();
    foreach (xfers[i]) begin
      result_t res;
      int waits = 0;
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = xfers[i].write;
      paddr = xfers[i].addr;
      pwdata = xfers[i].data;
      pstrb = xfers[i].write ? xfers[i].strb : 4'h0;
      @(negedge clk);
      penable = 1'b1;
      #1;
      while (!pready) begin
        @(negedge clk);
        #1;
        if (++waits > 4) fail("pready never rose");
      end
      if (waits != 0) fail($sformatf("transfer %0d took %0d wait states", i, waits));
      res.rdata = prdata;
      res.err   = pslverr;
      results.push_back(res);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  function automatic xfer_t wr(input logic [11:0] addr, input logic [31:0] data);
    return '{1'b1, addr, data, 4'hF};
  endfunction

  function automatic xfer_t rd(input logic [11:0] addr);
    return '{1'b0, addr, 32'h0, 4'h0};
  endfunction

  task automatic expect_ok(input result_t res, input string what);
    if (res.err) fail($sformatf("%s: PSLVERR", what));
  endtask

  task automatic expect_err(input result_t res, input string what);
    if (!res.err) fail($sformatf("%s: accepted, expected PSLVERR", what));
  endtask

  task automatic expect_read(input result_t res, input logic [31:0] mask, input logic [31:0] value,
                             input string what);
    if (res.err) fail($sformatf("%s: PSLVERR", what));
    else if ((res.rdata & mask) !== value)
      fail($sformatf("%s: read %08h, expected %08h under mask %08h", what, res.rdata, value, mask));
  endtask

  task automatic wait_idle(input int limit);
    int cycles = 0;
    while (stc_st_halt || stc_st_active || !stc_boot_done) begin
      @(negedge clk);
      if (++cycles > limit) begin
        fail("self-test did not finish");
        break;
      end
    end
    repeat (2) @(negedge clk);
  endtask

  xfer_t   xfers  [$];
  result_t results[$];

  // Write-error offsets from the clear's access phase
  localparam int SWEEP_FIRST = -6;
  localparam int SWEEP = 10;
  localparam int SWEEP_LEAD = 4;

  task automatic pulse_write_error(input int delay);
    repeat (delay) @(negedge clk);
    wr_err_valid = 1'b1;
    wr_err_addr  = 40'h00_8000_1240;
    @(negedge clk);
    wr_err_valid = 1'b0;
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_idle(200);

    // A configuration write is seen by the read right behind it
    $display("[%0t] configuration write, then read", $time);
    xfers = '{
        wr(RDD_REG_IVL_LEN, 32'd100),
        rd(RDD_REG_IVL_LEN),
        wr(RDD_REG_RESERVE, 32'd81),
        rd(RDD_REG_RESERVE),
        wr(RDD_REG_IRQ_EN, 32'h5),
        rd(RDD_REG_IRQ_EN),
        wr(RDD_REG_IDLE_CLOSE, 32'h0),
        rd(RDD_REG_IDLE_CLOSE)
    };
    burst(xfers, results);
    expect_ok(results[0], "IVL_LEN write");
    expect_read(results[1], 32'hFFFF_FFFF, 32'd100, "IVL_LEN read after its write");
    expect_err(results[2], "RESERVE write of 81");
    expect_read(results[3], 32'hFFFF_FFFF, RDD_RESERVE_RESET, "RESERVE after a refused write");
    expect_ok(results[4], "IRQ_EN write");
    expect_read(results[5], 32'hFFFF_FFFF, 32'h5, "IRQ_EN read after its write");
    expect_err(results[6], "IDLE_CLOSE write of 0");
    expect_read(results[7], 32'hFFFF_FFFF, RDD_IDLE_CLOSE_RESET,
                "IDLE_CLOSE after a refused write");

    // A self-test request is visible in STATUS bit 2 from the next transfer on, and bit 0 falls
    // with the halt two cycles later
    $display("[%0t] self-test request, then STATUS", $time);
    xfers = '{wr(RDD_REG_CTRL, 32'h1), rd(RDD_REG_STATUS), rd(RDD_REG_STATUS)};
    burst(xfers, results);
    expect_ok(results[0], "self-test request");
    expect_read(results[1], 32'h4, 32'h4, "STATUS right after the self-test request");
    expect_read(results[2], 32'h5, 32'h4, "STATUS two transfers after the self-test request");
    wait_idle(300);

    // Lock, then writes in the very next transfers
    $display("[%0t] lock, then writes", $time);
    xfers = '{
        wr(RDD_REG_CTRL, 32'h2),
        wr(RDD_REG_IVL_LEN, 32'd64),
        rd(RDD_REG_IVL_LEN),
        rd(RDD_REG_STATUS),
        rd(RDD_REG_CTRL),
        wr(RDD_REG_CTRL, 32'hFFFF_FFFC),
        wr(RDD_REG_CTRL, 32'h2),
        wr(RDD_REG_CTRL, 32'h3),
        wr(RDD_REG_FAULT, 32'hF),
        rd(RDD_REG_CTRL)
    };
    burst(xfers, results);
    expect_ok(results[0], "lock write");
    expect_err(results[1], "IVL_LEN write right after the lock");
    expect_read(results[2], 32'hFFFF_FFFF, 32'd100, "IVL_LEN after the refused write");
    expect_read(results[3], 32'h800, 32'h800, "STATUS lock bit right after the lock");
    expect_read(results[4], 32'hFFFF_FFFF, 32'h2, "CTRL right after the lock");
    expect_ok(results[5], "CTRL write of reserved bits only, after the lock");
    expect_err(results[6], "CTRL lock bit written again");
    expect_err(results[7], "CTRL lock bit with a self-test request");
    expect_ok(results[8], "FAULT clear after the lock");
    expect_read(results[9], 32'hFFFF_FFFF, 32'h2, "CTRL after the refused writes");
    repeat (4) @(negedge clk);
    if (stc_st_halt || stc_st_active) fail("a refused or reserved-bit write started a self-test");

    // A self-test request stays allowed under the lock
    $display("[%0t] self-test request under the lock", $time);
    xfers = '{wr(RDD_REG_CTRL, 32'h1), rd(RDD_REG_STATUS)};
    burst(xfers, results);
    expect_ok(results[0], "self-test request under the lock");
    expect_read(results[1], 32'h4, 32'h4, "STATUS right after the request under the lock");
    wait_idle(300);
    if (cfg_ivl_len != 11'd100 || cfg_reserve != RDD_RESERVE_RESET[7:0] || cfg_irq_en != 4'h5)
      fail("configuration outputs changed under the lock");

    // A write error sets FAULT bit 3, and a W1C write clears it for the read right behind it
    $display("[%0t] write error, then FAULT clear and read", $time);
    @(negedge clk);
    wr_err_valid = 1'b1;
    wr_err_addr  = 40'h00_8000_1230;
    @(negedge clk);
    wr_err_valid = 1'b0;
    repeat (4) @(negedge clk);
    xfers = '{rd(RDD_REG_FAULT), wr(RDD_REG_FAULT, 32'h8), rd(RDD_REG_FAULT), rd(RDD_REG_FAULT)};
    burst(xfers, results);
    expect_read(results[0], 32'hF, 32'h8, "FAULT after a write error");
    expect_ok(results[1], "FAULT clear");
    expect_read(results[2], 32'hF, 32'h0, "FAULT right after its clear");
    expect_read(results[3], 32'hF, 32'h0, "FAULT two transfers after its clear");
    if (err_uncorr || err_fault_status[2:0] != 3'b000)
      fail("a self-test or the write error raised another fault");

    // A write error swept across the clear. Early ones are cleared, later ones stay set, and the
    // first one kept must already show in the read right behind the clear (a set on the clear's
    // own edge wins).
    $display("[%0t] write error swept across a FAULT clear", $time);
    begin
      bit right_after[SWEEP];
      bit kept[SWEEP];
      int first_kept = -1;
      for (int k = 0; k < SWEEP; k++) begin
        pulse_write_error(0);
        repeat (6) @(negedge clk);
        xfers = '{wr(RDD_REG_FAULT, 32'h8), rd(RDD_REG_FAULT), rd(RDD_REG_FAULT)};
        // The burst's access phase starts SWEEP_LEAD + 2 negedges after the fork
        fork
          begin
            repeat (SWEEP_LEAD) @(negedge clk);
            burst(xfers, results);
          end
          pulse_write_error(SWEEP_LEAD + 2 + k + SWEEP_FIRST);
        join
        repeat (6) @(negedge clk);
        right_after[k] = results[1].rdata[3];
        xfers = '{rd(RDD_REG_FAULT)};
        burst(xfers, results);
        kept[k] = results[0].rdata[3];
        if (kept[k] && first_kept < 0) first_kept = k;
        $display(
            "  error pulse %0d cycles after the access phase: read behind the clear %0b, later %0b",
            k + SWEEP_FIRST, right_after[k], kept[k]);
      end
      if (first_kept <= 0) fail("no write error in the sweep was cleared");
      for (int k = 0; k < SWEEP; k++) begin
        if (first_kept >= 0 && kept[k] != (k >= first_kept))
          fail($sformatf("write error %0d cycles from the clear kept %0b", k + SWEEP_FIRST, kept[k]
               ));
        if (first_kept >= 0 && k < first_kept && right_after[k])
          fail($sformatf(
               "cleared write error %0d cycles from the clear still read behind it", k + SWEEP_FIRST
               ));
      end
      if (first_kept >= 0 && !right_after[first_kept])
        fail("the write error set on the edge of the clear did not show in the read behind it");
      xfers = '{wr(RDD_REG_FAULT, 32'h8)};
      burst(xfers, results);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
