// Unit test of rdd_stc: APB register file, lock, and the self-test sequencer
`timescale 1ns / 1ps
module tb_stc;

  `include "rdd_defs.vh"

  // Behavioral detector faults
  localparam CMP_GOOD = 0;
  localparam CMP_DEAD = 1;
  localparam CMP_LATE = 2;
  localparam CMP_STICKY = 3;
  localparam CMP_CROSS = 4;
  localparam SIG_GOOD = 0;
  localparam SIG_LATE = 1;
  localparam SIG_EQUAL = 2;

  localparam [31:0] RESULT_ALL = 32'h0000_017F;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  // The unit leaves reset one clock after rst_n rises, through its own reset stage
  logic unit_rst_n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) unit_rst_n <= 1'b0;
    else unit_rst_n <= 1'b1;
  end

  // APB host
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // Status sources
  logic ivl_target_recoverable = 1'b0;
  logic [RDD_PEND_CNT_W-1:0] ivl_pending_cnt = '0;
  logic rbk_busy = 1'b0;
  logic rbk_halted = 1'b0;
  logic err_rollback_start = 1'b0;
  logic err_uncorr = 1'b0;
  logic stg_fabric_idle = 1'b1;
  logic rbk_split_q = 1'b0;
  logic rbk_switch_busy = 1'b0;
  logic err_switch_start = 1'b0;
  logic [3:0] err_fault_status = '0;
  logic [31:0] err_first_info = '0;
  logic [RDD_PADDR_W-1:0] err_first_addr = '0;
  logic [31:0] err_last_info = '0;
  logic [RDD_PADDR_W-1:0] err_last_addr = '0;
  logic [31:0] err_cnt[7];

  // Detector models, and differences from the cores themselves
  logic [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  logic sig_cmp_valid;
  logic sig_cmp_mismatch;
  logic sig_cmp_test;
  logic [RDD_CMP_GROUPS-1:0] core_flags = '0;
  logic stray_sig = 1'b0;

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
  wire stc_mode_req;
  wire stc_st_busy;
  wire stc_ret_hold;
  wire stc_st_rollback;

  // Main core retirement, as rdd_stg and rdd_ivl show it
  logic [1:0] main_valid_r1;
  logic [1:0] main_cont_r1;
  logic main_mid_q;

  rdd_stc u_dut (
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
      .pslverr(pslverr),
      .cmp_mismatch_q(cmp_mismatch_q | core_flags),
      .cmp_main_out_q({RDD_CMP_GROUPS{1'b0}}),
      .cmp_vote_q(RDD_VOTE_EQUAL),
      .cmp_vote_core_q(RDD_CORE_MAIN),
      .sig_cmp_valid(sig_cmp_valid | stray_sig),
      .sig_cmp_mismatch(sig_cmp_mismatch | stray_sig),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_vote(RDD_VOTE_EQUAL),
      .sig_cmp_vote_core(RDD_CORE_MAIN),
      .ivl_target_recoverable(ivl_target_recoverable),
      .ivl_pending_cnt(ivl_pending_cnt),
      .rbk_busy(rbk_busy),
      .rbk_halted(rbk_halted),
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .rbk_switch_done(1'b0),
      .err_switch_start(err_switch_start),
      .cfg_split_en(),
      .cfg_split_pc(),
      .stc_mode_req(stc_mode_req),
      .stc_st_busy(stc_st_busy),
      .stc_ret_hold(stc_ret_hold),
      .stc_st_rollback(stc_st_rollback),
      .stg_main_valid_r1(main_valid_r1),
      .stg_main_cont_r1(main_cont_r1),
      .ivl_mid_instr(main_mid_q),
      .stc_switch_irq(),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .stg_fabric_idle(stg_fabric_idle),
      .err_fault_status(err_fault_status),
      .err_first_info(err_first_info),
      .err_first_addr(err_first_addr),
      .err_last_info(err_last_info),
      .err_last_addr(err_last_addr),
      .err_cnt_rollback(err_cnt[0]),
      .err_cnt_mismatch(err_cnt[1]),
      .err_cnt_after(err_cnt[2]),
      .err_cnt_latent(err_cnt[3]),
      .err_cnt_wrerr(err_cnt[4]),
      .err_cnt_victim(err_cnt[5]),
      .err_cnt_close(err_cnt[6]),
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

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (time %0t)", reason, $time);
    $fatal(1, reason);
  endtask

  // Comparator and signature models
  // A bit injected in cycle c shows in cmp_mismatch_q in c+2, and a signature test in cycle c
  // compares in c+RDD_SIG_TEST_LAT. The fault modes break one of them.
  int cmp_mode = CMP_GOOD;
  int cmp_group = 0;
  int sig_mode = SIG_GOOD;
  logic [RDD_CMP_GROUPS-1:0] inject_d1;
  logic [RDD_CMP_GROUPS-1:0] inject_d2;
  logic [7:0] sig_history;

  always @(posedge clk or negedge unit_rst_n) begin
    logic [RDD_CMP_GROUPS-1:0] group_bit;
    if (!unit_rst_n) begin
      inject_d1 <= '0;
      inject_d2 <= '0;
      cmp_mismatch_q <= '0;
      sig_history <= '0;
    end else begin
      group_bit = RDD_CMP_GROUPS'(1) << cmp_group;
      inject_d1 <= stc_cmp_inject;
      inject_d2 <= inject_d1;
      case (cmp_mode)
        CMP_DEAD: cmp_mismatch_q <= inject_d1 & ~group_bit;
        CMP_LATE: cmp_mismatch_q <= (inject_d1 & ~group_bit) | (inject_d2 & group_bit);
        CMP_STICKY: cmp_mismatch_q <= inject_d1 | (inject_d2 & group_bit);
        CMP_CROSS:
        cmp_mismatch_q <= inject_d1 | (((inject_d1 & group_bit) != 0) ? (group_bit << 1) : '0);
        default: cmp_mismatch_q <= inject_d1;
      endcase
      sig_history <= {sig_history[6:0], stc_sig_test};
    end
  end

  always @* begin
    sig_cmp_valid = (sig_mode == SIG_LATE) ? sig_history[RDD_SIG_TEST_LAT] :
        sig_history[RDD_SIG_TEST_LAT-1];
    sig_cmp_test = sig_cmp_valid;
    sig_cmp_mismatch = sig_cmp_valid && (sig_mode != SIG_EQUAL);
  end

  // Cycle count. At a falling edge, cyc + 1 is the cycle whose inputs are being driven and
  // whose registered outputs are showing.
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // Rollback sequencer model: halt acknowledged a few cycles after the request
  int halt_delay = 5;
  int halt_count = 0;
  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      halt_count <= 0;
      rbk_halted <= 1'b0;
    end else begin
      halt_count <= stc_st_halt ? halt_count + 1 : 0;
      rbk_halted <= stc_st_halt && (halt_count >= halt_delay);
    end
  end

  // Main core retirement model
  // Instructions of one to core_multi records, all but the last continued, retire up to two
  // records a cycle while ready is high and halt is low at the main port. The port's ready
  // follows stc_ret_hold one cycle later and its halt follows stc_st_halt two cycles later, as
  // through rdd_rbk and the port bundle, and a rollback holds ready low while rdd_rbk is busy.
  // The r1 records of a cycle are those retired at the port in the cycle before, and the
  // continued flag of the newest one before them is kept as rdd_ivl keeps it. core_fixed makes
  // every instruction core_multi records long, and core_count sets the records of every open
  // cycle (random from 0 to 2 when negative).
  bit core_run = 0;
  bit core_discard = 0;
  int core_multi = 1;
  bit core_fixed = 0;
  int core_count = -1;
  int core_left = 0;
  logic port_ready;
  logic port_halt;
  logic halt_d1;
  logic [1:0] port_valid;
  logic [1:0] port_cont;
  logic newest_port;
  int port_halt_rise = -1;

  always @(posedge clk or negedge unit_rst_n) begin
    logic ready_next;
    logic halt_next;
    logic [1:0] valid_next;
    logic [1:0] cont_next;
    int count;
    if (!unit_rst_n) begin
      port_ready <= 1'b0;
      port_halt <= 1'b1;
      halt_d1 <= 1'b1;
      port_valid <= 2'b00;
      port_cont <= 2'b00;
      newest_port <= 1'b0;
      main_valid_r1 <= 2'b00;
      main_cont_r1 <= 2'b00;
      main_mid_q <= 1'b0;
      core_left = 0;
    end else begin
      ready_next = !stc_ret_hold && !rbk_busy;
      halt_next  = halt_d1;
      valid_next = 2'b00;
      cont_next  = 2'b00;
      if (core_run && ready_next && !halt_next) begin
        count = (core_count < 0) ? $urandom_range(0, 2) : core_count;
        for (int lane = 0; lane < count; lane++) begin
          if (core_left == 0) core_left = core_fixed ? core_multi : $urandom_range(1, core_multi);
          core_left--;
          valid_next[lane] = 1'b1;
          cont_next[lane]  = (core_left != 0);
        end
      end
      port_ready <= ready_next;
      port_halt <= halt_next;
      halt_d1 <= stc_st_halt;
      port_valid <= valid_next;
      port_cont <= cont_next;
      if (port_valid[1]) newest_port <= port_cont[1];
      else if (port_valid[0]) newest_port <= port_cont[0];
      main_valid_r1 <= port_valid;
      main_cont_r1  <= port_cont;
      if (main_valid_r1[1]) main_mid_q <= main_cont_r1[1];
      else if (main_valid_r1[0]) main_mid_q <= main_cont_r1[0];

      // Discard of a rollback: the part-retired instruction is dropped
      if (core_discard) begin
        newest_port <= 1'b0;
        main_mid_q  <= 1'b0;
        core_left = 0;
      end
    end
  end

  // The halt of a requested test reaches the main port after the last record of an instruction,
  // except where a test allows a halt inside one. Cycles with ready high at the main port and
  // rollback requests are logged for the tests of the bounded hold.
  logic port_halt_prev = 1'b1;
  bit inside_allowed = 0;
  bit port_halt_inside;
  int port_ready_cycles[$];
  int rollback_requests[$];
  int halted_rise = -1;
  logic halted_prev = 1'b0;
  int halt_rises[$];
  int busy_falls[$];
  logic st_halt_prev = 1'b0;
  logic st_busy_prev = 1'b0;
  always @(posedge clk) begin
    if (unit_rst_n && stc_st_halt && !st_halt_prev) halt_rises.push_back(cyc + 1);
    if (unit_rst_n && !stc_st_busy && st_busy_prev) busy_falls.push_back(cyc + 1);
    st_halt_prev = unit_rst_n && stc_st_halt;
    st_busy_prev = unit_rst_n && stc_st_busy;
    if (unit_rst_n && stc_boot_done && core_run && port_halt && !port_halt_prev) begin
      // cyc is one short of the cycle ending at this edge
      port_halt_rise   = cyc + 1;
      port_halt_inside = newest_port;
      if (newest_port && !inside_allowed)
        fail($sformatf("halt at the main port in cycle %0d inside an instruction", cyc + 1));
    end
    port_halt_prev = !unit_rst_n || port_halt;
    if (unit_rst_n && core_run && port_ready) port_ready_cycles.push_back(cyc + 1);
    if (unit_rst_n && stc_st_rollback) rollback_requests.push_back(cyc + 1);
    if (unit_rst_n && rbk_halted && !halted_prev) halted_rise = cyc + 1;
    halted_prev = unit_rst_n && rbk_halted;
  end

  // Self-test monitor
  int runs = 0;
  int given_back = 0;
  int run_cycles = 0;
  int misses = 0;
  int fault_clears = 0;
  logic [3:0] last_clear;
  bit run_open = 0;
  bit run_boot;
  bit last_miss;
  int sig_tests;
  logic [RDD_CMP_GROUPS-1:0] injects[$];
  logic [RDD_CMP_GROUPS-1:0] inject_prev;
  logic halt_prev;
  logic active_prev;
  logic boot_done_prev;
  logic [3:0] fault_clear_prev;

  // Outputs are checked from the second edge in reset, because at power-up the reset tree
  // only takes effect at the first clock edge.
  bit reset_edge_seen = 0;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      if (reset_edge_seen && (pready || stc_st_active || stc_cmp_inject != 0 || stc_sig_test ||
          stc_st_halt || stc_boot_done || stc_st_miss || stc_st_end))
        fail("output active in reset");
      reset_edge_seen = 1;
      run_open = 0;
      inject_prev = '0;
      halt_prev = 0;
      active_prev = 0;
      boot_done_prev = 0;
      fault_clear_prev = '0;
    end else begin
      // A requested start given back in its lead cycle drops the mask after that one cycle,
      // without an injection
      if (!stc_st_active && active_prev && !stc_st_end) begin
        if (!run_open || run_boot || run_cycles != 1 || injects.size() != 0 || sig_tests != 0)
          fail("self-test stopped after its lead cycle");
        run_open = 0;
        given_back++;
      end
      run_cycles = stc_st_active ? run_cycles + 1 : 0;
      if (stc_st_active && !active_prev) begin
        if (run_open) fail("self-test started twice");
        run_open = 1;
        run_boot = !stc_boot_done;
        injects.delete();
        sig_tests = 0;
      end
      if (stc_cmp_inject != 0) begin
        if (!stc_st_active) fail("injection outside self-test");
        if (inject_prev != 0) fail("injection longer than one cycle");
        if (sig_tests != 0) fail("injection after the signature test");
        injects.push_back(stc_cmp_inject);
      end
      if (stc_sig_test) begin
        if (!stc_st_active) fail("signature test outside self-test");
        sig_tests++;
      end
      if (stc_st_active && !run_boot && !stc_st_halt) fail("requested self-test without halt");
      if (stc_st_active && run_boot && stc_st_halt) fail("boot self-test raised halt");
      if (stc_boot_done && !boot_done_prev && !stc_st_end) fail("boot done without test end");
      if (stc_st_halt && !halt_prev && run_open) fail("halt raised during self-test");
      if (stc_st_miss && !stc_st_end) fail("miss outside test end");
      if (stc_st_end) begin
        if (!run_open || !active_prev || stc_st_active) fail("test end not at the fall of active");
        if (injects.size() != RDD_CMP_GROUPS) fail("wrong number of injections");
        for (int g = 0; g < injects.size(); g++)
        if (injects[g] != RDD_CMP_GROUPS'(1) << g) fail("injections out of group order");
        if (sig_tests != 1) fail("signature test not pulsed once");
        if (run_boot && !stc_boot_done) fail("boot done not raised at test end");
        if (!run_boot && (stc_st_halt || !halt_prev)) fail("halt not dropped at test end");
        run_open = 0;
        runs++;
        last_miss = stc_st_miss;
        if (stc_st_miss) misses++;
      end
      if (stc_fault_clear != 0) begin
        if (fault_clear_prev == stc_fault_clear) fail("fault clear longer than one cycle");
        fault_clears++;
        last_clear = stc_fault_clear;
      end
      inject_prev = stc_cmp_inject;
      halt_prev = stc_st_halt;
      active_prev = stc_st_active;
      boot_done_prev = stc_boot_done;
      fault_clear_prev = stc_fault_clear;
    end
  end

  // APB host, driving on the falling edge
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    #1;
    waits = 0;
    while (!pready) begin
      if (prdata != 0 || pslverr) fail("response without pready");
      @(negedge clk);
      #1;
      waits++;
      if (waits > 4) fail("pready never rose");
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'($urandom);
    pwdata = $urandom;
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(0, addr, 0, 4'h0, rdata, err, waits);
    if (err) fail($sformatf("read of %03h failed", addr));
    if (waits != 0) fail($sformatf("read of %03h took wait states", addr));
    if (rdata !== expected)
      fail($sformatf("read %03h = %08h, expected %08h", addr, rdata, expected));
  endtask

  task automatic read_value(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    int waits;
    apb(0, addr, 0, 4'h0, rdata, err, waits);
    if (err || waits != 0) fail($sformatf("read of %03h failed", addr));
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data, input bit error,
                              input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1, addr, data, strb, rdata, err, waits);
    if (waits != 0) fail($sformatf("write of %03h took wait states", addr));
    if (err != error)
      fail($sformatf("write %03h = %08h: pslverr %0b, expected %0b", addr, data, err, error));
    if (rdata != 0) fail("read data on a write");
  endtask

  task automatic read_error(input logic [11:0] addr);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(0, addr, 0, 4'h0, rdata, err, waits);
    if (!err) fail($sformatf("read of undefined %03h accepted", addr));
  endtask

  // Register model
  logic [31:0] exp_ivl_len;
  logic [31:0] exp_reserve;
  logic [31:0] exp_idle_close;
  logic [31:0] exp_esc_count;
  logic [31:0] exp_esc_window;
  logic [31:0] exp_irq_en;
  bit exp_lock;

  task automatic model_reset();
    exp_ivl_len = RDD_IVL_LEN_RESET;
    exp_reserve = RDD_RESERVE_RESET;
    exp_idle_close = RDD_IDLE_CLOSE_RESET;
    exp_esc_count = RDD_ESC_COUNT_RESET;
    exp_esc_window = RDD_ESC_WINDOW_RESET;
    exp_irq_en = 32'hF;
    exp_lock = 0;
  endtask

  task automatic check_config();
    read_expect(RDD_REG_IVL_LEN, exp_ivl_len);
    read_expect(RDD_REG_RESERVE, exp_reserve);
    read_expect(RDD_REG_IDLE_CLOSE, exp_idle_close);
    read_expect(RDD_REG_ESC_COUNT, exp_esc_count);
    read_expect(RDD_REG_ESC_WINDOW, exp_esc_window);
    read_expect(RDD_REG_IRQ_EN, exp_irq_en);
    read_expect(RDD_REG_CTRL, {30'd0, exp_lock, 1'b0});
    if (cfg_ivl_len != exp_ivl_len[10:0] || cfg_reserve != exp_reserve[7:0] ||
        cfg_idle_close != exp_idle_close[15:0] || cfg_esc_count != exp_esc_count[7:0] ||
        cfg_esc_window != exp_esc_window || cfg_irq_en != exp_irq_en[3:0])
      fail("configuration outputs differ from the registers");
  endtask

  // Write a configuration register, predicting acceptance from its range and the lock
  task automatic config_write(input logic [11:0] addr, input logic [31:0] data);
    bit ok;
    case (addr)
      RDD_REG_IVL_LEN: ok = data >= RDD_IVL_LEN_MIN && data <= RDD_IVL_LEN_MAX;
      RDD_REG_RESERVE: ok = data <= RDD_RESERVE_MAX;
      RDD_REG_IDLE_CLOSE: ok = data >= 1 && data <= 16'hFFFF;
      RDD_REG_ESC_COUNT: ok = data >= 1 && data <= 8'hFF;
      RDD_REG_ESC_WINDOW: ok = data >= 1;
      RDD_REG_IRQ_EN: ok = data <= 5'h1F;
      default: ok = 0;
    endcase
    ok = ok && !exp_lock;
    write_expect(addr, data, !ok);
    if (ok) begin
      case (addr)
        RDD_REG_IVL_LEN: exp_ivl_len = data;
        RDD_REG_RESERVE: exp_reserve = data;
        RDD_REG_IDLE_CLOSE: exp_idle_close = data;
        RDD_REG_ESC_COUNT: exp_esc_count = data;
        RDD_REG_ESC_WINDOW: exp_esc_window = data;
        default: exp_irq_en = data;
      endcase
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_runs(input int count, input int limit);
    int cycles = 0;
    while (runs < count) begin
      @(posedge clk);
      cycles++;
      if (cycles > limit) fail("self-test did not finish");
    end
    @(negedge clk);
  endtask

  task automatic expect_result(input logic [31:0] result, input bit miss);
    logic [31:0] status;
    if (last_miss != miss) fail($sformatf("miss %0b, expected %0b", last_miss, miss));
    read_expect(RDD_REG_ST_RESULT, result);
    read_value(RDD_REG_STATUS, status);
    if (status[2] || !status[9] || status[10] != !miss)
      fail($sformatf("status %08h after self-test", status));
  endtask

  // Requested self-test with the detector models in the given modes
  task automatic requested_test(input int mode, input int group, input int smode,
                                input logic [31:0] result, input bit miss);
    int runs_before = runs;
    cmp_mode  = mode;
    cmp_group = group;
    sig_mode  = smode;
    write_expect(RDD_REG_CTRL, 32'h1, 0);
    wait_runs(runs_before + 1, 200);
    expect_result(result, miss);
    if (stc_st_halt) fail("halt still high after the requested self-test");
    cmp_mode = CMP_GOOD;
    sig_mode = SIG_GOOD;
  endtask

  // Main core retiring two records in every open cycle, from instructions of two records each
  // and one record out of step, so the newest record at the end of every cycle is continued
  task automatic out_of_step();
    core_run   = 1;
    core_multi = 2;
    core_fixed = 1;
    core_count = 1;
    repeat (2) @(negedge clk);
    while (core_left == 0) @(negedge clk);
    core_count = 2;
    repeat (3) @(negedge clk);
    if (!newest_port) fail("main core model not out of step");
  endtask

  // A self-test request to the out-of-step core, with the access phase and the runs before it
  task automatic request_out_of_step(output int access, output int runs_before);
    out_of_step();
    runs_before = runs;
    clear_logs();
    write_expect(RDD_REG_CTRL, 32'h1, 0);
    access = cyc;
  endtask

  // Cycles from first on with ready high at the main port, before the halt there when one came
  function automatic string ready_text(input int first, input int base);
    string text = "";
    foreach (port_ready_cycles[k])
    if (port_ready_cycles[k] >= first && (port_halt_rise < 0 || port_ready_cycles[k] < port_halt_rise))
      text = {text, $sformatf(" W+%0d", port_ready_cycles[k] - base)};
    return text;
  endfunction

  // rdd_err's answer to a rollback request in L and the rollback that follows, as rdd_rbk runs
  // it: the start pulse in L+1 and busy from L+2 for busy_cycles cycles
  task automatic answer_rollback(input int start_cycle, input int busy_cycles);
    while (cyc + 1 < start_cycle + 1) @(negedge clk);
    if (stc_st_active) fail("self-test started beside its rollback request");
    err_rollback_start = 1;
    @(negedge clk);
    err_rollback_start = 0;
    rbk_busy = 1;
    repeat (busy_cycles) begin
      if (stc_st_active || stc_cmp_inject != 0) fail("self-test ran during its rollback");
      @(negedge clk);
    end
    rbk_busy = 0;
  endtask

  task automatic clear_logs();
    port_ready_cycles.delete();
    rollback_requests.delete();
    halt_rises.delete();
    busy_falls.delete();
    port_halt_rise = -1;
    halted_rise = -1;
  endtask

  // STATUS as a read whose setup phase is the given cycle sees it
  task automatic status_at(input int setup, output logic [31:0] status);
    if (cyc + 2 > setup)
      fail($sformatf("STATUS read for cycle %0d started in %0d", setup, cyc + 2));
    while (cyc + 2 < setup) @(negedge clk);
    read_value(RDD_REG_STATUS, status);
  endtask

  // Cycles with ready high at the main port, as W+n of base: the four raises of each hold that
  // ran to its last release (first, and second when not negative), then every cycle from open
  // to last
  function automatic string held_ready(input int base, input int first, input int second,
                                       input int open, input int last);
    string text = "";
    for (int k = 4; k <= 13; k += 3) text = {text, $sformatf(" W+%0d", first + k - base)};
    if (second >= 0)
      for (int k = 4; k <= 13; k += 3) text = {text, $sformatf(" W+%0d", second + k - base)};
    for (int c = open; c <= last; c++) text = {text, $sformatf(" W+%0d", c - base)};
    return text;
  endfunction

  // A request dropped without a target: no halt, no rollback request and no test, and STATUS
  // bits 2 and 9 low with ST_RESULT and bit 10 kept from the last test
  task automatic expect_dropped(input string name, input int runs_before, input logic [31:0] result,
                                input bit pass);
    logic [31:0] status;
    if (halt_rises.size() != 0 || port_halt_rise >= 0)
      fail($sformatf("%s: halt raised after the drop", name));
    if (rollback_requests.size() != 0)
      fail($sformatf("%s: rollback requested after the drop", name));
    if (runs != runs_before || run_open) fail($sformatf("%s: self-test ran after the drop", name));
    read_expect(RDD_REG_ST_RESULT, result);
    read_value(RDD_REG_STATUS, status);
    if (status[2] || status[9] || status[10] != pass)
      fail($sformatf("%s: status %08h after the drop", name, status));
  endtask

  // Stop the main core between two instructions, which one record a cycle reaches
  task automatic stop_between();
    core_count = 1;
    while (core_left != 0) @(negedge clk);
    core_run   = 0;
    core_multi = 1;
    core_fixed = 0;
    core_count = -1;
    repeat (4) @(negedge clk);
  endtask

  logic [11:0] read_only[16] = '{
      RDD_REG_ID,
      RDD_REG_STATUS,
      RDD_REG_ST_RESULT,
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
      RDD_REG_CNT_VICTIM,
      RDD_REG_CNT_CLOSE
  };
  logic [11:0] undefined[10] = '{
      12'h02C,
      12'h03C,
      12'h04C,
      12'h06C,
      12'h070,
      12'h074,
      12'h100,
      12'hFFC,
      12'h001,
      12'h006
  };
  logic [31:0] status;
  logic [31:0] expected;
  bit err;
  int waits;
  int misses_before;
  int clears_before;

  initial begin
    void'($urandom(32'd5731));
    for (int i = 0; i < 7; i++) err_cnt[i] = $urandom;
    model_reset();

    // First access while reset ends: setup in reset, access in the first cycle, one wait state.
    // rst_n rises a clock ahead, so that the unit leaves reset where the setup phase ends.
    repeat (2) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    psel   = 1'b1;
    paddr  = RDD_REG_ID;
    pwrite = 1'b0;
    @(posedge clk);
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready) fail("pready high ahead of the first clock edge after reset");
    @(negedge clk);
    #1;
    if (!pready || pslverr || prdata !== RDD_ID_VALUE) fail("straddling read failed");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // Boot self-test
    wait_runs(1, 100);
    if (!stc_boot_done) fail("boot done low after the boot self-test");
    expect_result(RESULT_ALL, 0);

    // Access in the first cycle after reset, with the boot self-test still to run
    do_reset();
    @(negedge clk);
    psel  = 1'b1;
    paddr = RDD_REG_ID;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (!pready || prdata !== RDD_ID_VALUE) fail("first-cycle read failed");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // Reset values
    read_expect(RDD_REG_ID, RDD_ID_VALUE);
    check_config();
    read_expect(RDD_REG_ST_RESULT, 32'd0);
    read_value(RDD_REG_STATUS, status);
    if (status[0] || !status[2] || status[9] || status[10] || status[11])
      fail($sformatf("status %08h during the boot self-test", status));
    wait_runs(runs + 1, 100);
    expect_result(RESULT_ALL, 0);

    // Status sources
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      rbk_busy = 1'($urandom);
      err_uncorr = 1'($urandom);
      ivl_target_recoverable = 1'($urandom);
      ivl_pending_cnt = RDD_PEND_CNT_W'($urandom % (RDD_PENDING + 1));
      stg_fabric_idle = 1'($urandom);
      read_value(RDD_REG_STATUS, status);
      expected = {
        20'd0,
        1'b0,
        1'b1,
        1'b1,
        stg_fabric_idle,
        3'(ivl_pending_cnt),
        ivl_target_recoverable,
        err_uncorr,
        1'b0,
        rbk_busy,
        !rbk_busy && !err_uncorr
      };
      if (status !== expected) fail($sformatf("status %08h, expected %08h", status, expected));
    end
    rbk_busy = 0;
    err_uncorr = 0;
    ivl_pending_cnt = '0;

    // Error records and counters
    for (int i = 0; i < 4; i++) begin
      err_fault_status = 4'($urandom);
      err_first_info = $urandom;
      err_first_addr = {8'($urandom), 32'($urandom)};
      err_last_info = $urandom;
      err_last_addr = {8'($urandom), 32'($urandom)};
      for (int k = 0; k < 7; k++) err_cnt[k] = $urandom;
      read_expect(RDD_REG_FAULT, {28'd0, err_fault_status});
      read_expect(RDD_REG_FIRST_INFO, err_first_info);
      read_expect(RDD_REG_FIRST_ADDR_LO, err_first_addr[31:0]);
      read_expect(RDD_REG_FIRST_ADDR_HI, {24'd0, err_first_addr[39:32]});
      read_expect(RDD_REG_LAST_INFO, err_last_info);
      read_expect(RDD_REG_LAST_ADDR_LO, err_last_addr[31:0]);
      read_expect(RDD_REG_LAST_ADDR_HI, {24'd0, err_last_addr[39:32]});
      read_expect(RDD_REG_CNT_ROLLBACK, err_cnt[0]);
      read_expect(RDD_REG_CNT_MISMATCH, err_cnt[1]);
      read_expect(RDD_REG_CNT_AFTER, err_cnt[2]);
      read_expect(RDD_REG_CNT_LATENT, err_cnt[3]);
      read_expect(RDD_REG_CNT_WRERR, err_cnt[4]);
      read_expect(RDD_REG_CNT_VICTIM, err_cnt[5]);
      read_expect(RDD_REG_CNT_CLOSE, err_cnt[6]);
    end

    // Read-only registers refuse writes, undefined addresses refuse everything
    foreach (read_only[i]) write_expect(read_only[i], $urandom, 1);
    foreach (undefined[i]) begin
      read_error(undefined[i]);
      write_expect(undefined[i], $urandom, 1);
    end
    check_config();

    // Configuration: edges of every range, then random values
    config_write(RDD_REG_IVL_LEN, RDD_IVL_LEN_MIN);
    config_write(RDD_REG_IVL_LEN, RDD_IVL_LEN_MIN - 1);
    config_write(RDD_REG_IVL_LEN, RDD_IVL_LEN_MAX);
    config_write(RDD_REG_IVL_LEN, RDD_IVL_LEN_MAX + 1);
    config_write(RDD_REG_IVL_LEN, 32'h0001_0040);
    config_write(RDD_REG_IVL_LEN, 0);
    config_write(RDD_REG_RESERVE, RDD_RESERVE_MAX);
    config_write(RDD_REG_RESERVE, RDD_RESERVE_MAX + 1);
    config_write(RDD_REG_RESERVE, 0);
    config_write(RDD_REG_RESERVE, 32'h0000_0100);
    config_write(RDD_REG_IDLE_CLOSE, 1);
    config_write(RDD_REG_IDLE_CLOSE, 0);
    config_write(RDD_REG_IDLE_CLOSE, 16'hFFFF);
    config_write(RDD_REG_IDLE_CLOSE, 32'h0001_0000);
    config_write(RDD_REG_ESC_COUNT, 1);
    config_write(RDD_REG_ESC_COUNT, 0);
    config_write(RDD_REG_ESC_COUNT, 255);
    config_write(RDD_REG_ESC_COUNT, 256);
    config_write(RDD_REG_ESC_WINDOW, 32'hFFFF_FFFF);
    config_write(RDD_REG_ESC_WINDOW, 0);
    config_write(RDD_REG_ESC_WINDOW, 1);
    config_write(RDD_REG_IRQ_EN, 0);
    config_write(RDD_REG_IRQ_EN, 16);
    config_write(RDD_REG_IRQ_EN, 32);
    config_write(RDD_REG_IRQ_EN, 4'hA);
    check_config();
    for (int i = 0; i < 60; i++) begin
      logic [11:0] addr;
      logic [31:0] data;
      case ($urandom % 6)
        0: addr = RDD_REG_IVL_LEN;
        1: addr = RDD_REG_RESERVE;
        2: addr = RDD_REG_IDLE_CLOSE;
        3: addr = RDD_REG_ESC_COUNT;
        4: addr = RDD_REG_ESC_WINDOW;
        default: addr = RDD_REG_IRQ_EN;
      endcase
      case ($urandom % 3)
        0: data = $urandom;
        1: data = $urandom % 2048;
        default: data = $urandom % 128;
      endcase
      config_write(addr, data);
    end
    check_config();

    // Partial strobes fail on every writable register
    write_expect(RDD_REG_IVL_LEN, 64, 1, 4'h1);
    write_expect(RDD_REG_RESERVE, 4, 1, 4'h1);
    write_expect(RDD_REG_IDLE_CLOSE, 8, 1, 4'h3);
    write_expect(RDD_REG_ESC_COUNT, 3, 1, 4'hE);
    write_expect(RDD_REG_ESC_WINDOW, 5, 1, 4'h7);
    write_expect(RDD_REG_IRQ_EN, 3, 1, 4'h0);
    write_expect(RDD_REG_FAULT, 1, 1, 4'h1);
    write_expect(RDD_REG_CTRL, 2, 1, 4'h1);
    check_config();

    // Fault clear pulses
    clears_before = fault_clears;
    write_expect(RDD_REG_FAULT, 32'h5, 0);
    repeat (2) @(negedge clk);
    if (last_clear != 4'h5) fail("fault clear bits differ from the write");
    write_expect(RDD_REG_FAULT, 32'hA, 0);
    repeat (2) @(negedge clk);
    if (last_clear != 4'hA) fail("fault clear bits differ from the write");
    write_expect(RDD_REG_FAULT, 32'h0, 0);
    write_expect(RDD_REG_FAULT, 32'hFFFF_FFF0, 0);
    repeat (2) @(negedge clk);
    if (fault_clears != clears_before + 2) fail("fault clear pulses miscounted");

    // Requested self-tests with good and broken detectors
    requested_test(CMP_GOOD, 0, SIG_GOOD, RESULT_ALL, 0);
    requested_test(CMP_DEAD, 3, SIG_GOOD, RESULT_ALL & ~32'h8, 1);
    requested_test(CMP_LATE, 5, SIG_GOOD, RESULT_ALL & ~32'h20, 1);
    requested_test(CMP_STICKY, 0, SIG_GOOD, RESULT_ALL & ~32'h1, 1);
    requested_test(CMP_CROSS, 1, SIG_GOOD, RESULT_ALL & ~32'h2, 1);
    requested_test(CMP_DEAD, 4, SIG_GOOD, RESULT_ALL & ~32'h10, 1);
    requested_test(CMP_DEAD, 6, SIG_GOOD, RESULT_ALL & ~32'h40, 1);
    requested_test(CMP_GOOD, 0, SIG_LATE, RESULT_ALL & ~32'h100, 1);
    requested_test(CMP_GOOD, 0, SIG_EQUAL, RESULT_ALL & ~32'h100, 1);
    requested_test(CMP_GOOD, 0, SIG_GOOD, RESULT_ALL, 0);

    // Requested self-test waits for halt, no rollback and no pending interval
    ivl_pending_cnt = 2;
    halt_delay = 3;
    write_expect(RDD_REG_CTRL, 32'h1, 0);
    read_value(RDD_REG_STATUS, status);
    if (!status[2]) fail("status does not show the requested self-test");
    repeat (20) begin
      @(negedge clk);
      if (stc_st_active) fail("self-test started with intervals pending");
    end
    if (!stc_st_halt || !rbk_halted) fail("halt not requested");
    ivl_pending_cnt = 0;
    rbk_busy = 1;
    repeat (10) begin
      @(negedge clk);
      if (stc_st_active) fail("self-test started during rollback");
    end
    rbk_busy = 0;
    repeat (3) @(negedge clk);
    if (!stc_st_active) fail("self-test did not start once ready");
    wait_runs(runs + 1, 100);
    expect_result(RESULT_ALL, 0);

    // With the halt acknowledged, the start cycle is the second after the last compare C, which
    // is the last cycle that counts a pending interval
    ivl_pending_cnt = 1;
    write_expect(RDD_REG_CTRL, 32'h1, 0);
    @(posedge rbk_halted);
    repeat (4) @(negedge clk);
    @(negedge clk);
    ivl_pending_cnt = 0;
    @(negedge clk);
    if (u_dut.u_test.rdd_stc_state_q != 3'd6 || stc_st_active)
      fail("start cycle not two cycles after the last compare");
    @(negedge clk);
    if (!stc_st_active) fail("lead cycle not after the start cycle");
    wait_runs(runs + 1, 100);
    expect_result(RESULT_ALL, 0);

    // Start and lead cycles of a requested self-test. rdd_err answers a difference of the start
    // cycle in the lead cycle, and a rollback start or an uncorrectable pair there gives the start
    // back. A rollback started in the start cycle itself keeps the mask down.
    for (int outcome = 0; outcome < 3; outcome++) begin
      int runs_before;
      int back_before;
      runs_before = runs;
      back_before = given_back;
      write_expect(RDD_REG_CTRL, 32'h1, 0);
      @(posedge rbk_halted);
      @(posedge clk);
      #1;
      if (u_dut.u_test.rdd_stc_state_q != 3'd6) fail("start cycle missed");
      if (stc_st_active) fail("mask up in the start cycle");
      core_flags = RDD_CMP_GROUPS'(1) << (2 * outcome);
      if (outcome == 0) err_rollback_start = 1;
      @(posedge clk);
      #1;
      core_flags = '0;
      if (outcome == 0) begin
        err_rollback_start = 0;
        rbk_busy = 1;
        if (stc_st_active) fail("mask up beside a rollback started in the start cycle");
      end else begin
        if (!stc_st_active) fail("lead cycle missing");
        if (outcome == 1) err_rollback_start = 1;
        else err_uncorr = 1;
        @(posedge clk);
        #1;
        if (stc_st_active) fail("lead cycle kept its start");
        if (outcome == 1) begin
          err_rollback_start = 0;
          rbk_busy = 1;
        end
      end
      repeat (15) begin
        @(negedge clk);
        if (stc_st_active || stc_cmp_inject != 0) fail("self-test ran beside a recovery");
      end
      if (given_back != back_before + (outcome != 0)) fail("given-back lead cycle miscounted");
      if (outcome == 2) begin
        read_value(RDD_REG_STATUS, status);
        if (status[2] || stc_st_halt) fail("request kept after the pair turned uncorrectable");
        err_uncorr = 0;
        requested_test(CMP_GOOD, 0, SIG_GOOD, RESULT_ALL, 0);
      end else begin
        rbk_busy = 0;
        wait_runs(runs_before + 1, 100);
        expect_result(RESULT_ALL, 0);
      end
    end

    // A difference in the lead cycle of a test that goes on fails the first step. One beside the
    // signature step, or a signature compare outside the test beside a group step, fails that step.
    for (int which = 0; which < 3; which++) begin
      int runs_before;
      logic [31:0] result;
      runs_before = runs;
      write_expect(RDD_REG_CTRL, 32'h1, 0);
      case (which)
        0: begin
          @(posedge rbk_halted);
          repeat (2) @(posedge clk);
          #1;
          if (u_dut.u_test.rdd_stc_state_q != 3'd2) fail("lead cycle missed");
          core_flags = 7'h40;
          @(posedge clk);
          #1;
          core_flags = '0;
          result = RESULT_ALL & ~32'h1;
        end
        1: begin
          while (!stc_sig_test) @(negedge clk);
          @(negedge clk);
          core_flags = 7'h01;
          @(negedge clk);
          core_flags = '0;
          result = RESULT_ALL & ~32'h100;
        end
        default: begin
          while (stc_cmp_inject != 7'h08) @(negedge clk);
          @(negedge clk);
          stray_sig = 1;
          @(negedge clk);
          stray_sig = 0;
          result = RESULT_ALL & ~32'h8;
        end
      endcase
      wait_runs(runs_before + 1, 100);
      expect_result(result, 1);
    end


    // Self-test beside a switch
    // The switch control is modeled by hand: err_switch_start in S, rbk_switch_busy from S+1 to R
    // and the mode changing at the end of D. A request waits while the pair is in split mode or a
    // switch has started, and then raises its halt in R+2, as one whose access phase is R-1.
    $display("self-test beside a switch");
    begin
      int access;
      int switch_start;
      int release_cycle;
      int halt_rise;
      int runs_before;
      int busy_rise;

      // A request in split mode waits for the switch back
      runs_before = runs;
      @(negedge clk);
      rbk_split_q = 1'b1;
      read_value(RDD_REG_STATUS, status);
      // MODE reads 0, so the switch back shows as requested
      if (!status[0] || !status[12] || !status[13])
        fail($sformatf("status %08h in split mode", status));
      write_expect(RDD_REG_CTRL, 32'h1, 0);
      repeat (12) begin
        @(negedge clk);
        if (stc_st_halt || stc_st_busy) fail("self-test request not waiting in split mode");
      end
      read_value(RDD_REG_STATUS, status);
      if (!status[2]) fail("waiting request not shown in STATUS bit 2");
      err_switch_start = 1'b1;
      switch_start = cyc + 1;
      @(negedge clk);
      err_switch_start = 1'b0;
      rbk_switch_busy = 1'b1;
      rbk_busy = 1'b1;
      busy_rise = -1;
      halt_rise = -1;
      for (int k = 0; k < 40; k++) begin
        // D is S+12 and R is S+20
        if (cyc + 1 == switch_start + 13) rbk_split_q = 1'b0;
        if (cyc + 1 == switch_start + 21) rbk_switch_busy = 1'b0;
        // rdd_rbk stays busy until the restore acknowledges, here in R+4
        if (cyc + 1 == switch_start + 25) rbk_busy = 1'b0;
        #1;
        if (stc_st_busy && busy_rise < 0) busy_rise = cyc + 1;
        if (stc_st_halt && halt_rise < 0) halt_rise = cyc + 1;
        if (stc_st_active && rbk_switch_busy) fail("self-test active during the switch");
        @(negedge clk);
      end
      release_cycle = switch_start + 20;
      if (busy_rise != switch_start + 13)
        fail($sformatf("stc_st_busy rose in S+%0d, expected S+13", busy_rise - switch_start));
      if (halt_rise != release_cycle + 2)
        fail($sformatf(
             "halt of the waiting request in R+%0d, expected R+2", halt_rise - release_cycle));
      wait_runs(runs_before + 1, 200);
      expect_result(RESULT_ALL, 0);

      // A request accepted in lockstep shows in stc_st_busy from the second cycle after its access
      // phase, and a switch started from the cycle before that holds it back
      runs_before = runs;
      write_expect(RDD_REG_CTRL, 32'h1, 0);
      access = cyc;
      if (stc_st_busy) fail("stc_st_busy high in the cycle after the access phase");
      @(negedge clk);
      err_switch_start = 1'b1;
      #1;
      if (!stc_st_busy || cyc + 1 != access + 2)
        fail("stc_st_busy low two cycles after the access");
      @(negedge clk);
      err_switch_start = 1'b0;
      rbk_switch_busy = 1'b1;
      rbk_busy = 1'b1;
      repeat (8) begin
        @(negedge clk);
        if (stc_st_halt || stc_st_active) fail("self-test started beside a switch start");
      end
      rbk_switch_busy = 1'b0;
      release_cycle   = cyc;
      #1;
      if (stc_st_halt) fail("halt raised in R+1");
      @(negedge clk);
      if (!stc_st_halt || cyc + 1 != release_cycle + 2) fail("halt not raised in R+2");
      repeat (2) @(negedge clk);
      rbk_busy = 1'b0;
      wait_runs(runs_before + 1, 200);
      expect_result(RESULT_ALL, 0);

      // A request that waits in split mode is dropped when the pair turns uncorrectable
      @(negedge clk);
      rbk_split_q = 1'b1;
      write_expect(RDD_REG_CTRL, 32'h1, 0);
      repeat (4) @(negedge clk);
      err_uncorr = 1'b1;
      repeat (4) @(negedge clk);
      rbk_split_q = 1'b0;
      repeat (20) begin
        @(negedge clk);
        if (stc_st_halt || stc_st_active) fail("dropped request started a self-test");
      end
      read_value(RDD_REG_STATUS, status);
      if (status[2] || status[13]) fail($sformatf("status %08h after the drop", status));
      err_uncorr = 1'b0;

      // A self-test request fails while MODE bit 0 is 1
      ivl_target_recoverable = 1'b1;
      write_expect(RDD_REG_SPLIT_CFG, 32'h1, 0);
      write_expect(RDD_REG_MODE, 32'h1, 0);
      if (!stc_mode_req) fail("split request not taken");
      write_expect(RDD_REG_CTRL, 32'h1, 1);
      write_expect(RDD_REG_CTRL, 32'h0, 0);
      repeat (6) begin
        @(negedge clk);
        if (stc_st_halt) fail("refused request raised halt");
      end
      write_expect(RDD_REG_MODE, 32'h0, 0);
      write_expect(RDD_REG_SPLIT_CFG, 32'h0, 0);
      ivl_target_recoverable = 1'b0;
      requested_test(CMP_GOOD, 0, SIG_GOOD, RESULT_ALL, 0);
    end

    // Halt at an instruction boundary
    // With single-record instructions the halt of a request whose access phase is W reaches the
    // main port in W+5. With instructions of up to three records it comes three cycles after
    // the first of W+2, W+5, W+8, W+11 and W+14 whose newest main record before it ends its
    // instruction, never inside one. When there is none, the request is dropped in W+14,
    // because no recovery target is present.
    $display("self-test halt at an instruction boundary");
    begin
      int access;
      int late;
      int longest;
      int dropped;
      int runs_before;
      core_run   = 1;
      core_multi = 1;
      for (int k = 0; k < 8; k++) begin
        runs_before = runs;
        repeat ($urandom_range(3, 12)) @(negedge clk);
        port_halt_rise = -1;
        write_expect(RDD_REG_CTRL, 32'h1, 0);
        access = cyc;
        wait_runs(runs_before + 1, 200);
        if (port_halt_rise != access + 5)
          fail($sformatf(
               "halt at the main port in W+%0d with single-record instructions",
               port_halt_rise - access
               ));
      end
      core_multi = 3;
      late = 0;
      longest = 0;
      dropped = 0;
      for (int k = 0; k < 60; k++) begin
        int predicted;
        runs_before = runs;
        repeat ($urandom_range(1, 9)) @(negedge clk);
        clear_logs();
        write_expect(RDD_REG_CTRL, 32'h1, 0);
        access = cyc;
        predicted = -1;
        for (int x = 2; x <= 14 && predicted < 0; x += 3) begin
          while (cyc + 1 < access + x) @(negedge clk);
          if (!newest_port) predicted = access + x + 3;
        end
        if (predicted < 0) begin
          repeat (20) @(negedge clk);
          expect_dropped("request inside an instruction", runs_before, RESULT_ALL, 1);
          dropped++;
        end else begin
          wait_runs(runs_before + 1, 300);
          if (port_halt_rise != predicted)
            fail($sformatf(
                 "halt at the main port in W+%0d, expected W+%0d",
                 port_halt_rise - access,
                 predicted - access
                 ));
          if (port_halt_rise > access + 5) late++;
          if (port_halt_rise - access > longest) longest = port_halt_rise - access;
        end
      end
      if (late == 0) fail("no request met an instruction in retirement");
      $display("  %0d of 60 requests waited for the end of an instruction, the latest to W+%0d,",
               late, longest);
      $display("  and %0d were dropped inside one", dropped);
      core_run   = 0;
      core_multi = 1;
    end

    // Bounded hold before the halt
    // A main core that retires the last record of one instruction and the first of the next in
    // every open cycle keeps its newest record continued. Ready is then raised at the main port
    // in W+4, W+7, W+10 and W+13 only, and STATUS bit 4 as seen in W+14 decides the rest. With a
    // recovery target the halt reaches the port in W+17 inside the instruction, and the start
    // cycle L, the cycle after rbk_halted rises, asks rdd_err for a rollback instead of starting
    // the test, which runs after that rollback. Without a target the request is dropped in W+14.
    $display("bounded hold before the halt of a requested self-test");
    begin
      int access;
      int runs_before;
      int start_cycle;
      int saved_delay;
      string seen;
      string expected;
      logic [31:0] status;
      int late_starts[2] = '{13, 14};
      int drop_starts[3] = '{13, 14, 15};
      int target_on[5] = '{0, 13, 14, 15, 16};
      int target_off[5] = '{14, 100, 15, 100, 100};
      saved_delay = halt_delay;
      halt_delay = 5;
      ivl_target_recoverable = 1;
      inside_allowed = 1;

      // With a target
      request_out_of_step(access, runs_before);
      while (rollback_requests.size() == 0 && cyc < access + 100) @(negedge clk);
      seen = ready_text(access + 2, access);
      if (seen != " W+4 W+7 W+10 W+13")
        fail($sformatf("ready high at the main port in%s, expected W+4 W+7 W+10 W+13", seen));
      if (port_halt_rise != access + 17)
        fail(
            $sformatf(
            "halt at the main port in W+%0d after the bound, expected W+17", port_halt_rise - access
            ));
      if (!port_halt_inside) fail("halt after the bound not inside an instruction");
      if (rollback_requests.size() == 0) fail("no rollback request after the bound");
      start_cycle = halted_rise + 1;
      if (rollback_requests[0] != start_cycle)
        fail($sformatf(
             "rollback requested in cycle %0d, the start cycle is %0d",
             rollback_requests[0],
             start_cycle
             ));
      answer_rollback(start_cycle, 20);
      wait_runs(runs_before + 1, 200);
      expect_result(RESULT_ALL, 0);
      if (rollback_requests.size() != 1)
        fail($sformatf("%0d rollback requests for one self-test", rollback_requests.size()));

      // A rollback that starts while the request waits takes the place of the requested one
      halt_delay = 12;
      request_out_of_step(access, runs_before);
      while (port_halt_rise < 0 && cyc < access + 100) @(negedge clk);
      if (port_halt_rise != access + 17 || !port_halt_inside)
        fail($sformatf(
             "halt at the main port in W+%0d, inside %0b, expected W+17 inside",
             port_halt_rise - access,
             port_halt_inside
             ));
      @(negedge clk);
      if (rbk_halted) fail("pair halted before the rollback of this case");
      err_rollback_start = 1;
      @(negedge clk);
      err_rollback_start = 0;
      rbk_busy = 1;
      repeat (20) begin
        @(negedge clk);
        if (stc_st_active) fail("self-test ran during the rollback");
      end
      rbk_busy = 0;
      wait_runs(runs_before + 1, 200);
      expect_result(RESULT_ALL, 0);
      if (rollback_requests.size() != 0) fail("rollback requested beside the rollback that ran");

      // A rollback start in L itself, from a difference classified in L-1, does the same
      halt_delay = 5;
      request_out_of_step(access, runs_before);
      while (halted_rise < 0 && cyc < access + 100) @(negedge clk);
      start_cycle = halted_rise + 1;
      while (cyc + 1 < start_cycle) @(negedge clk);
      err_rollback_start = 1;
      @(negedge clk);
      err_rollback_start = 0;
      rbk_busy = 1;
      repeat (20) begin
        if (stc_st_active) fail("self-test ran beside a rollback started in its start cycle");
        @(negedge clk);
      end
      rbk_busy = 0;
      wait_runs(runs_before + 1, 200);
      expect_result(RESULT_ALL, 0);
      if (rollback_requests.size() != 0)
        fail("rollback requested beside a rollback started in the start cycle");

      // An uncorrectable pair drops the request
      request_out_of_step(access, runs_before);
      while (port_halt_rise < 0 && cyc < access + 100) @(negedge clk);
      err_uncorr = 1;
      repeat (20) begin
        @(negedge clk);
        if (stc_st_active) fail("self-test ran after the pair turned uncorrectable");
      end
      if (stc_st_halt || rollback_requests.size() != 0 || runs != runs_before)
        fail("request kept after the pair turned uncorrectable");
      read_value(RDD_REG_STATUS, status);
      if (status[2]) fail("dropped request still shown in STATUS");
      err_uncorr = 0;

      // Without a target the request is dropped in W+14. Ready is high at the main port from W+16
      // on, stc_st_busy and STATUS bits 2 and 9 fall in W+15, and ST_RESULT and bit 10 keep the
      // last test's results, first a miss and then a pass. The two runs read STATUS in W+14 and
      // W+17, then in W+12 and W+15.
      ivl_target_recoverable = 0;
      inside_allowed = 0;
      for (int k = 0; k < 2; k++) begin
        logic [31:0] result;
        logic [31:0] early;
        logic [31:0] later;
        stop_between();
        result = (k == 0) ? (RESULT_ALL & ~32'h8) : RESULT_ALL;
        requested_test((k == 0) ? CMP_DEAD : CMP_GOOD, 3, SIG_GOOD, result, k == 0);
        request_out_of_step(access, runs_before);
        status_at(access + 14 - 2 * k, early);
        status_at(access + 17 - 2 * k, later);
        if (!early[2] || !early[9] || early[4])
          fail($sformatf("status %08h in W+%0d before the drop", early, 14 - 2 * k));
        if (later[2] || later[9] || later[10] != (k != 0))
          fail($sformatf("status %08h in W+%0d after the drop", later, 17 - 2 * k));
        while (cyc < access + 40) @(negedge clk);
        seen = ready_text(access + 2, access);
        expected = held_ready(access, access, -1, access + 16, cyc);
        if (seen != expected)
          fail($sformatf("dropped: ready high at the main port in%s, expected%s", seen, expected));
        if (busy_falls.size() != 1 || busy_falls[0] != access + 15)
          fail($sformatf(
               "dropped: stc_st_busy fell %0d times, first in W+%0d, expected once in W+15",
               busy_falls.size(),
               (busy_falls.size() != 0) ? busy_falls[0] - access : -1
               ));
        expect_dropped("no target", runs_before, result, k != 0);
      end

      // STATUS bit 4 as seen in W+14 decides. A target there halts the pair in W+17 inside the
      // instruction. One that is gone by W+14 or comes only after it leaves the request dropped.
      inside_allowed = 1;
      foreach (target_on[i]) begin
        bit halts;
        string name;
        name = $sformatf("target from W+%0d to W+%0d", target_on[i], target_off[i] - 1);
        halts = (target_on[i] <= 14) && (target_off[i] > 14);
        ivl_target_recoverable = (target_on[i] == 0);
        request_out_of_step(access, runs_before);
        while (cyc + 1 < access + 20) begin
          ivl_target_recoverable = (cyc + 1 >= access + target_on[i]) &&
              (cyc + 1 < access + target_off[i]);
          @(negedge clk);
        end
        ivl_target_recoverable = (target_off[i] > 20);
        if (halts) begin
          while (rollback_requests.size() == 0 && cyc < access + 100) @(negedge clk);
          seen = ready_text(access + 2, access);
          if (seen != " W+4 W+7 W+10 W+13")
            fail($sformatf("%s: ready high at the main port in%s", name, seen));
          if (port_halt_rise != access + 17 || !port_halt_inside)
            fail($sformatf(
                 "%s: halt at the main port in W+%0d, inside %0b, expected W+17 inside",
                 name,
                 port_halt_rise - access,
                 port_halt_inside
                 ));
          start_cycle = halted_rise + 1;
          if (rollback_requests.size() == 0 || rollback_requests[0] != start_cycle)
            fail($sformatf("%s: no rollback request in the start cycle", name));
          answer_rollback(start_cycle, 20);
          wait_runs(runs_before + 1, 200);
          expect_result(RESULT_ALL, 0);
          if (rollback_requests.size() != 1)
            fail($sformatf("%s: %0d rollback requests", name, rollback_requests.size()));
        end else begin
          while (cyc < access + 40) @(negedge clk);
          seen = ready_text(access + 2, access);
          expected = held_ready(access, access, -1, access + 16, cyc);
          if (seen != expected)
            fail($sformatf("%s: ready high at the main port in%s, expected%s", name, seen, expected
                 ));
          expect_dropped(name, runs_before, RESULT_ALL, 1);
        end
      end

      // Without a target a rollback that starts in W+13 or W+14 takes the place of the drop, and
      // the test runs after it, with STATUS bit 9 kept high from the test before. One that starts
      // in W+15 finds the request dropped already, and no test follows it.
      ivl_target_recoverable = 0;
      inside_allowed = 0;
      foreach (drop_starts[i]) begin
        string name;
        name = $sformatf("rollback from W+%0d without a target", drop_starts[i]);
        stop_between();
        requested_test(CMP_GOOD, 0, SIG_GOOD, RESULT_ALL, 0);
        request_out_of_step(access, runs_before);
        while (cyc + 1 < access + drop_starts[i]) @(negedge clk);
        err_rollback_start = 1;
        @(negedge clk);
        err_rollback_start = 0;
        rbk_busy = 1;
        status_at(access + 17, status);
        if (status[2] != (drop_starts[i] <= 14) || status[9] != (drop_starts[i] <= 14))
          fail($sformatf("%s: status %08h in W+17", name, status));
        while (cyc + 1 < access + drop_starts[i] + 7) @(negedge clk);
        core_discard = 1;
        @(negedge clk);
        core_discard = 0;
        while (cyc + 1 < access + drop_starts[i] + 21) @(negedge clk);
        rbk_busy = 0;
        if (drop_starts[i] <= 14) begin
          wait_runs(runs_before + 1, 200);
          expect_result(RESULT_ALL, 0);
          if (rollback_requests.size() != 0)
            fail($sformatf("%s: rollback requested by the self-test", name));
        end else begin
          repeat (60) @(negedge clk);
          expect_dropped(name, runs_before, RESULT_ALL, 1);
        end
      end

      // A request whose access phase is W+13 or W+14 meets the drop of the one before it and
      // gets a hold of its own, with ready raised in its own W+4 first. Without a target it is
      // dropped in turn, and a target that it sees in its own W+14 halts the pair in its W+17.
      inside_allowed = 1;
      for (int k = 0; k < 2; k++) begin
        int second;
        logic [31:0] early;
        logic [31:0] later;
        string name;
        name = $sformatf("second request in W+%0d", 13 + k);
        ivl_target_recoverable = 0;
        request_out_of_step(access, runs_before);
        while (cyc + 1 < access + 11 + k) @(negedge clk);
        write_expect(RDD_REG_CTRL, 32'h1, 0);
        second = cyc;
        if (second != access + 13 + k) fail($sformatf("%s: access phase missed", name));
        ivl_target_recoverable = (k == 1);
        status_at(second + 2, early);
        status_at(second + 5, later);
        if (!early[2] || early[9] || !later[2] || later[9])
          fail($sformatf("%s: status %08h, then %08h", name, early, later));
        if (k == 0) begin
          while (cyc < second + 40) @(negedge clk);
          seen = ready_text(access + 2, access);
          expected = held_ready(access, access, second, second + 16, cyc);
          if (seen != expected)
            fail($sformatf("%s: ready high at the main port in%s, expected%s", name, seen, expected
                 ));
          if (busy_falls.size() != 1 || busy_falls[0] != second + 15)
            fail($sformatf("%s: stc_st_busy did not fall in the second W+15 alone", name));
          expect_dropped(name, runs_before, RESULT_ALL, 1);
        end else begin
          while (rollback_requests.size() == 0 && cyc < second + 100) @(negedge clk);
          seen = ready_text(access + 2, access);
          expected = held_ready(access, access, second, 1, 0);
          if (seen != expected)
            fail($sformatf("%s: ready high at the main port in%s, expected%s", name, seen, expected
                 ));
          if (port_halt_rise != second + 17 || !port_halt_inside)
            fail($sformatf(
                 "%s: halt at the main port in W+%0d, inside %0b, expected W+%0d inside",
                 name,
                 port_halt_rise - access,
                 port_halt_inside,
                 second + 17 - access
                 ));
          start_cycle = halted_rise + 1;
          if (rollback_requests.size() == 0 || rollback_requests[0] != start_cycle)
            fail($sformatf("%s: no rollback request in the start cycle", name));
          answer_rollback(start_cycle, 20);
          wait_runs(runs_before + 1, 200);
          expect_result(RESULT_ALL, 0);
        end
      end

      // With a target, a rollback that starts in W+13 or W+14, from a difference classified in
      // the cycle before, takes the place of the one after the bound. Nothing is asked of
      // rdd_err, and the test runs once the rollback has ended.
      ivl_target_recoverable = 1;
      inside_allowed = 1;
      foreach (late_starts[i]) begin
        request_out_of_step(access, runs_before);
        while (cyc + 1 < access + late_starts[i]) @(negedge clk);
        err_rollback_start = 1;
        @(negedge clk);
        err_rollback_start = 0;
        rbk_busy = 1;
        repeat (6) @(negedge clk);
        core_discard = 1;
        @(negedge clk);
        core_discard = 0;
        repeat (13) @(negedge clk);
        rbk_busy = 0;
        while (runs == runs_before && rollback_requests.size() == 0 && cyc < access + 300)
        @(negedge clk);
        if (port_halt_rise != access + 17)
          fail($sformatf(
               "rollback from W+%0d: halt at the main port in W+%0d, expected W+17",
               late_starts[i],
               port_halt_rise - access
               ));
        if (rollback_requests.size() != 0)
          fail($sformatf(
               "rollback requested in W+%0d after the rollback that started in W+%0d",
               rollback_requests[0] - access,
               late_starts[i]
               ));
        wait_runs(runs_before + 1, 200);
        expect_result(RESULT_ALL, 0);
      end

      ivl_target_recoverable = 0;
      inside_allowed = 0;
      stop_between();
      halt_delay = saved_delay;
    end

    // Lock
    write_expect(RDD_REG_CTRL, 32'h2, 0);
    exp_lock = 1;
    check_config();
    config_write(RDD_REG_IVL_LEN, 100);
    config_write(RDD_REG_RESERVE, 3);
    config_write(RDD_REG_IDLE_CLOSE, 9);
    config_write(RDD_REG_ESC_COUNT, 2);
    config_write(RDD_REG_ESC_WINDOW, 77);
    config_write(RDD_REG_IRQ_EN, 1);
    write_expect(RDD_REG_CTRL, 32'h2, 1);
    write_expect(RDD_REG_CTRL, 32'h3, 1);
    write_expect(RDD_REG_CTRL, 32'h0, 0);
    check_config();
    read_value(RDD_REG_STATUS, status);
    if (!status[11]) fail("status lock bit low");
    clears_before = fault_clears;
    write_expect(RDD_REG_FAULT, 32'hF, 0);
    repeat (2) @(negedge clk);
    if (fault_clears != clears_before + 1) fail("fault clear refused after lock");
    requested_test(CMP_GOOD, 0, SIG_GOOD, RESULT_ALL, 0);
    check_config();

    // A request while uncorrectable is dropped
    err_uncorr = 1;
    write_expect(RDD_REG_CTRL, 32'h1, 0);
    repeat (10) begin
      @(negedge clk);
      if (stc_st_halt || stc_st_active) fail("self-test started while uncorrectable");
    end
    read_value(RDD_REG_STATUS, status);
    if (status[2]) fail("dropped request still shown");
    err_uncorr = 0;

    // The pair turns uncorrectable while a request waits for its intervals
    ivl_pending_cnt = 1;
    write_expect(RDD_REG_CTRL, 32'h1, 0);
    repeat (10) @(negedge clk);
    read_value(RDD_REG_STATUS, status);
    if (!status[2] || stc_st_active) fail("request not waiting for the pending interval");
    err_uncorr = 1;
    ivl_pending_cnt = 0;
    repeat (20) begin
      @(negedge clk);
      if (stc_st_active) fail("self-test started after the pair turned uncorrectable");
    end
    read_value(RDD_REG_STATUS, status);
    if (status[2]) fail("request still shown after the pair turned uncorrectable");
    err_uncorr = 0;

    // Reset clears the lock and reruns the boot self-test, here with a dead group
    misses_before = misses;
    cmp_mode = CMP_DEAD;
    cmp_group = 2;
    do_reset();
    wait_runs(runs + 1, 100);
    expect_result(RESULT_ALL & ~32'h4, 1);
    if (misses != misses_before + 1) fail("miss not pulsed exactly once");
    check_config();
    cmp_mode = CMP_GOOD;

    // Reset in the middle of a self-test
    do_reset();
    repeat (12) @(posedge clk);
    if (!stc_st_active) fail("boot self-test not running");
    do_reset();
    wait_runs(runs + 1, 100);
    expect_result(RESULT_ALL, 0);
    requested_test(CMP_GOOD, 0, SIG_GOOD, RESULT_ALL, 0);
    do_reset();
    write_expect(RDD_REG_CTRL, 32'h1, 0);
    wait_runs(runs + 1, 100);
    repeat (halt_delay + 8) @(posedge clk);
    if (!stc_st_active) fail("requested self-test not running");
    do_reset();
    if (stc_st_halt) fail("halt held through reset");
    wait_runs(runs + 1, 100);
    expect_result(RESULT_ALL, 0);
    repeat (20) @(negedge clk);
    if (run_open || stc_st_halt) fail("requested self-test survived reset");

    $display("self-tests %0d, misses %0d, fault clears %0d", runs, misses, fault_clears);
    $display("TEST PASSED");
    $finish;
  end

endmodule
