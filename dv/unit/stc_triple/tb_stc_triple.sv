// Unit test of rdd_stc in the triple build: vote self-test, its misses and the new registers
`timescale 1ns / 1ps
module tb_stc_triple;

  `include "rdd_defs.vh"

  // Detector faults, each planted on one core's copy of one group or on one accumulator
  localparam FAULT_NONE = 0;
  localparam FAULT_DEAD = 1;
  localparam FAULT_LATE = 2;
  localparam FAULT_EARLY = 3;
  localparam FAULT_WRONG_CORE = 4;
  localparam FAULT_SPLIT = 5;
  localparam FAULT_MAIN_OUT = 6;
  localparam FAULT_FLAG = 7;
  localparam SIG_PATH = RDD_CMP_GROUPS;

  // Sequence of the triple build, as specified
  localparam CMP_LAT = 2;
  // The third accumulator answers one cycle after the dual build's four
  localparam SIG_LAT = 5;
  localparam CMP_SLOT = 4;
  localparam SIG_SLOT = SIG_LAT + 2;
  localparam INJECTS = RDD_CORES * RDD_CMP_GROUPS;
  localparam SIG_START = 1 + INJECTS * CMP_SLOT;
  localparam RUN_CYCLES = SIG_START + RDD_CORES * SIG_SLOT;
  // Boot done is high from this cycle, counting the first cycle out of reset as cycle 1. The
  // boot run waits one cycle for the compare registers, which fill in three cycles here.
  localparam BOOT_CYCLES = RUN_CYCLES + 3;

  // Sequencer states of the start and lead cycles, for the cases that must meet them
  localparam [2:0] LEAD_STATE = 3'd2;
  localparam [2:0] START_STATE = 3'd6;

  localparam [31:0] RESULT_ALL = 32'h0000_017F;
  localparam [31:0] VOTE_ALL = 32'h0000_FFFF;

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
  logic rbk_halted = 1'b0;
  logic rbk_busy = 1'b0;
  logic err_rollback_start = 1'b0;
  logic err_uncorr = 1'b0;
  logic err_mask_valid = 1'b0;
  logic [RDD_CORE_W-1:0] err_mask_core = '0;
  logic [31:0] err_cnt_resync = '0;
  logic [31:0] err_first_info = '0;
  logic [31:0] err_last_info = '0;

  // Detector models
  logic [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  logic [RDD_CMP_GROUPS-1:0] cmp_main_out_q;
  logic [1:0] cmp_vote_q;
  logic [RDD_CORE_W-1:0] cmp_vote_core_q;
  logic sig_cmp_valid;
  logic sig_cmp_mismatch;
  logic sig_cmp_test;
  logic [1:0] sig_cmp_vote;
  logic [RDD_CORE_W-1:0] sig_cmp_vote_core;

  wire [10:0] cfg_ivl_len;
  wire [7:0] cfg_reserve;
  wire [15:0] cfg_idle_close;
  wire [7:0] cfg_esc_count;
  wire [31:0] cfg_esc_window;
  wire [3:0] cfg_irq_en;
  wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  wire [RDD_CORE_W-1:0] stc_cmp_inject_core;
  wire stc_sig_test;
  wire [RDD_CORE_W-1:0] stc_sig_test_core;
  wire stc_st_active;
  wire stc_st_halt;
  wire stc_boot_done;
  wire stc_st_miss;
  wire stc_st_end;
  wire [3:0] stc_fault_clear;
  wire stc_ret_hold;
  wire stc_st_rollback;

  // Continued flag of the newest main record, with no record at the port, and the recovery target
  logic mid_instr = 1'b0;
  logic target = 1'b1;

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
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_main_out_q(cmp_main_out_q),
      .cmp_vote_q(cmp_vote_q),
      .cmp_vote_core_q(cmp_vote_core_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_vote(sig_cmp_vote),
      .sig_cmp_vote_core(sig_cmp_vote_core),
      .ivl_target_recoverable(target),
      .ivl_pending_cnt({RDD_PEND_CNT_W{1'b0}}),
      .rbk_busy(rbk_busy),
      .rbk_halted(rbk_halted),
      .rbk_split_q(1'b0),
      .rbk_switch_busy(1'b0),
      .rbk_switch_done(1'b0),
      .err_switch_start(1'b0),
      .cfg_split_en(),
      .cfg_split_pc(),
      .stc_mode_req(),
      .stc_st_busy(),
      .stc_switch_irq(),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .stg_fabric_idle(1'b1),
      .err_fault_status(4'd0),
      .err_first_info(err_first_info),
      .err_first_addr({RDD_PADDR_W{1'b0}}),
      .err_last_info(err_last_info),
      .err_last_addr({RDD_PADDR_W{1'b0}}),
      .err_cnt_rollback(32'd0),
      .err_cnt_mismatch(32'd0),
      .err_cnt_after(32'd0),
      .err_cnt_latent(32'd0),
      .err_cnt_wrerr(32'd0),
      .err_cnt_victim(32'd0),
      .err_cnt_close(32'd0),
      .err_cnt_resync(err_cnt_resync),
      .err_mask_valid(err_mask_valid),
      .err_mask_core(err_mask_core),
      .cfg_ivl_len(cfg_ivl_len),
      .cfg_reserve(cfg_reserve),
      .cfg_idle_close(cfg_idle_close),
      .cfg_esc_count(cfg_esc_count),
      .cfg_esc_window(cfg_esc_window),
      .cfg_irq_en(cfg_irq_en),
      .stc_cmp_inject(stc_cmp_inject),
      .stc_cmp_inject_core(stc_cmp_inject_core),
      .stc_sig_test(stc_sig_test),
      .stc_sig_test_core(stc_sig_test_core),
      .stc_st_active(stc_st_active),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .stc_st_miss(stc_st_miss),
      .stc_st_end(stc_st_end),
      .stc_fault_clear(stc_fault_clear),
      .stg_main_valid_r1(2'b00),
      .stg_main_cont_r1(2'b00),
      .ivl_mid_instr(mid_instr),
      .stc_ret_hold(stc_ret_hold),
      .stc_st_rollback(stc_st_rollback)
  );

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (time %0t)", reason, $time);
    $fatal(1, reason);
  endtask

  // Core that a broken injection path hits instead of the chosen one
  function automatic logic [RDD_CORE_W-1:0] other_core(input logic [RDD_CORE_W-1:0] core);
    return (core == RDD_CORE_CHK) ? RDD_CORE_THIRD : RDD_CORE_CHK;
  endfunction

  // Planted fault, and differences from the cores themselves: the checker outvoted in the ACK
  // group, or a signature compare outside the self-test
  logic core_outvote = 1'b0;
  logic stray_sig = 1'b0;
  int fault_kind = FAULT_NONE;
  logic [RDD_CORE_W-1:0] fault_core = '0;
  int fault_group = 0;

  // Comparator model
  // Every group of every core is one bit, and a forced difference flips the chosen core's bit
  // in the compare register. The vote follows the outcome table of the triple build and is
  // registered CMP_LAT cycles after the injection. A fault moves, drops, redirects or garbles
  // the one injection it is planted on.
  logic [RDD_CMP_GROUPS-1:0] inject_hist[3];
  logic [RDD_CORE_W-1:0] inject_core_hist[3];

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      foreach (inject_hist[i]) begin
        inject_hist[i] <= '0;
        inject_core_hist[i] <= '0;
      end
    end else begin
      inject_hist[0] <= stc_cmp_inject;
      inject_core_hist[0] <= stc_cmp_inject_core;
      for (int i = 1; i < 3; i++) begin
        inject_hist[i] <= inject_hist[i-1];
        inject_core_hist[i] <= inject_core_hist[i-1];
      end
    end
  end

  always @* begin
    logic [RDD_CMP_GROUPS-1:0] copy[RDD_CORES];
    logic [RDD_CMP_GROUPS-1:0] split;
    logic [RDD_CMP_GROUPS-1:0] flip_main_out;
    logic named_main;
    logic named_chk;
    logic named_third;
    logic garble;
    int delay;
    foreach (copy[k]) copy[k] = '0;
    flip_main_out = '0;
    garble = 0;
    for (int d = 0; d < 3; d++) begin
      for (int g = 0; g < RDD_CMP_GROUPS; g++) begin
        logic [RDD_CORE_W-1:0] core;
        bit faulty;
        if (!inject_hist[d][g]) continue;
        core   = inject_core_hist[d];
        faulty = (fault_group == g) && (fault_core == core);
        delay  = CMP_LAT - 1;
        if (faulty && fault_kind == FAULT_LATE) delay = CMP_LAT;
        if (faulty && fault_kind == FAULT_EARLY) delay = CMP_LAT - 2;
        if (d != delay || (faulty && fault_kind == FAULT_DEAD)) continue;
        if (faulty && fault_kind == FAULT_WRONG_CORE) core = other_core(core);
        copy[core][g] = 1'b1;
        if (faulty && fault_kind == FAULT_SPLIT) garble = 1;
        if (faulty && fault_kind == FAULT_MAIN_OUT) flip_main_out[g] = 1'b1;
      end
    end

    // Group outcomes, then the cycle outcome
    split = '0;
    named_main = 0;
    named_chk = 0;
    named_third = 0;
    cmp_mismatch_q = '0;
    cmp_main_out_q = '0;
    for (int g = 0; g < RDD_CMP_GROUPS; g++) begin
      logic m;
      logic c;
      logic t;
      m = copy[RDD_CORE_MAIN][g];
      c = copy[RDD_CORE_CHK][g];
      t = copy[RDD_CORE_THIRD][g];
      cmp_mismatch_q[g] = !(m == c && c == t);
      if (m != c && c == t) begin
        named_main = 1;
        cmp_main_out_q[g] = 1'b1;
      end else if (c != m && m == t) begin
        named_chk = 1;
      end else if (t != m && m == c) begin
        named_third = 1;
      end else if (cmp_mismatch_q[g]) begin
        split[g] = 1'b1;
        cmp_main_out_q[g] = 1'b1;
      end
    end
    cmp_main_out_q  = cmp_main_out_q ^ flip_main_out;
    cmp_vote_core_q = RDD_CORE_MAIN;
    if (split != 0 || garble || (named_main + named_chk + named_third) > 1) begin
      cmp_vote_q = RDD_VOTE_SPLIT;
    end else if (named_main) begin
      cmp_vote_q = RDD_VOTE_MAIN;
    end else if (named_chk || named_third) begin
      cmp_vote_q = RDD_VOTE_TRAIL;
      cmp_vote_core_q = named_chk ? RDD_CORE_CHK : RDD_CORE_THIRD;
    end else begin
      cmp_vote_q = RDD_VOTE_EQUAL;
    end

    // A difference from the cores themselves, the checker outvoted in the ACK group
    if (core_outvote) begin
      cmp_mismatch_q[RDD_GRP_ACK] = 1'b1;
      if (cmp_vote_q == RDD_VOTE_EQUAL) begin
        cmp_vote_q = RDD_VOTE_TRAIL;
        cmp_vote_core_q = RDD_CORE_CHK;
      end
    end
  end

  // Signature model
  // The test record goes into every accumulator and the chosen one gets it flipped, so the vote
  // names that accumulator SIG_LAT cycles after the test pulse. An interval matches when the
  // main accumulator is in the majority.
  logic [SIG_LAT+1:0] sig_hist;
  logic [RDD_CORE_W-1:0] sig_core_hist[SIG_LAT+2];

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      sig_hist <= '0;
      foreach (sig_core_hist[i]) sig_core_hist[i] <= '0;
    end else begin
      sig_hist <= {sig_hist[SIG_LAT:0], stc_sig_test};
      sig_core_hist[0] <= stc_sig_test_core;
      for (int i = 1; i < SIG_LAT + 2; i++) sig_core_hist[i] <= sig_core_hist[i-1];
    end
  end

  always @* begin
    sig_cmp_valid = 0;
    sig_cmp_test = 0;
    sig_cmp_mismatch = 0;
    sig_cmp_vote = RDD_VOTE_EQUAL;
    sig_cmp_vote_core = RDD_CORE_MAIN;
    for (int d = 0; d < SIG_LAT + 2; d++) begin
      logic [RDD_CORE_W-1:0] core;
      bit faulty;
      int delay;
      if (!sig_hist[d]) continue;
      core   = sig_core_hist[d];
      faulty = (fault_group == SIG_PATH) && (fault_core == core);
      delay  = SIG_LAT - 1;
      if (faulty && fault_kind == FAULT_LATE) delay = SIG_LAT;
      if (faulty && fault_kind == FAULT_EARLY) delay = SIG_LAT - 2;
      if (d != delay || (faulty && fault_kind == FAULT_DEAD)) continue;
      if (faulty && fault_kind == FAULT_WRONG_CORE) core = other_core(core);
      sig_cmp_valid = 1;
      sig_cmp_test = 1;
      sig_cmp_mismatch = (core == RDD_CORE_MAIN);
      if (core == RDD_CORE_MAIN) begin
        sig_cmp_vote = RDD_VOTE_MAIN;
      end else begin
        sig_cmp_vote = RDD_VOTE_TRAIL;
        sig_cmp_vote_core = core;
      end
      if (faulty && fault_kind == FAULT_FLAG) sig_cmp_mismatch = !sig_cmp_mismatch;
      if (faulty && fault_kind == FAULT_SPLIT) begin
        sig_cmp_vote = RDD_VOTE_SPLIT;
        sig_cmp_vote_core = RDD_CORE_MAIN;
        sig_cmp_mismatch = 1;
      end
    end
    if (stray_sig) begin
      sig_cmp_valid = 1;
      sig_cmp_test = 0;
      sig_cmp_mismatch = 1;
      sig_cmp_vote = RDD_VOTE_MAIN;
      sig_cmp_vote_core = RDD_CORE_MAIN;
    end
  end

  // Cycle count and the logs of the bounded hold. At a falling edge, cyc + 1 is the cycle whose
  // inputs are being driven, and at a rising edge the cycle ending there.
  int cyc = 0;
  int hold_low[$];
  int rollback_requests[$];
  int halt_rise = -1;
  int halted_rise = -1;
  logic halt_prev = 1'b0;
  logic halted_prev = 1'b0;
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (unit_rst_n && !stc_ret_hold) hold_low.push_back(cyc + 1);
    if (unit_rst_n && stc_st_rollback) rollback_requests.push_back(cyc + 1);
    if (unit_rst_n && stc_st_halt && !halt_prev) halt_rise = cyc + 1;
    if (unit_rst_n && rbk_halted && !halted_prev) halted_rise = cyc + 1;
    halt_prev   = unit_rst_n && stc_st_halt;
    halted_prev = unit_rst_n && rbk_halted;
  end

  // Halt acknowledged a few cycles after the request
  int halt_delay = 4;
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

  // Sequence monitor
  // Every cycle of a run is checked against the fixed schedule: one injection every CMP_SLOT
  // cycles, group by group with the checker's, the third core's and the main core's copy in
  // turn, then one signature test every SIG_SLOT cycles in the same core order, and the end
  // pulse.
  int runs = 0;
  int given_back = 0;
  int misses = 0;
  int cycle = 0;
  int since_reset = 0;
  int boot_cycles = 0;
  bit run_open = 0;
  bit last_miss;
  logic active_prev = 0;
  logic boot_done_prev = 0;
  logic [RDD_CORE_W-1:0] core_order[3] = '{RDD_CORE_CHK, RDD_CORE_THIRD, RDD_CORE_MAIN};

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
      active_prev = 0;
      boot_done_prev = 0;
      since_reset = 0;
    end else begin
      logic [RDD_CMP_GROUPS-1:0] inject_expect;
      logic [RDD_CORE_W-1:0] inject_core_expect;
      logic sig_expect;
      logic [RDD_CORE_W-1:0] sig_core_expect;
      logic end_expect;
      since_reset++;
      if (stc_st_active && !active_prev) begin
        if (run_open) fail("self-test started twice");
        run_open = 1;
        cycle = 0;
      end

      // A requested start given back in its lead cycle drops the mask after that one cycle,
      // without an injection
      if (run_open && cycle == 1 && !stc_st_active) begin
        run_open = 0;
        given_back++;
      end
      inject_expect = '0;
      inject_core_expect = '0;
      sig_expect = 0;
      sig_core_expect = '0;
      end_expect = 0;
      if (run_open) begin
        if (cycle >= 1 && cycle < SIG_START && (cycle - 1) % CMP_SLOT == 0) begin
          inject_expect = RDD_CMP_GROUPS'(1) << ((cycle - 1) / (CMP_SLOT * RDD_CORES));
          inject_core_expect = core_order[((cycle-1)/CMP_SLOT)%RDD_CORES];
        end
        if (cycle >= SIG_START && cycle < RUN_CYCLES && (cycle - SIG_START) % SIG_SLOT == 0) begin
          sig_expect = 1;
          sig_core_expect = core_order[(cycle-SIG_START)/SIG_SLOT];
        end
        end_expect = (cycle == RUN_CYCLES);
        if (stc_st_active != (cycle < RUN_CYCLES))
          fail($sformatf("active %0b in run cycle %0d", stc_st_active, cycle));
      end
      if (stc_cmp_inject != inject_expect)
        fail($sformatf(
             "injection %02h in run cycle %0d, expected %02h", stc_cmp_inject, cycle, inject_expect
             ));
      if (stc_cmp_inject != 0 && stc_cmp_inject_core != inject_core_expect)
        fail($sformatf(
             "injection into core %0d in run cycle %0d, expected %0d",
             stc_cmp_inject_core,
             cycle,
             inject_core_expect
             ));
      if (stc_sig_test != sig_expect)
        fail($sformatf("signature test %0b in run cycle %0d", stc_sig_test, cycle));
      if (stc_sig_test && stc_sig_test_core != sig_core_expect)
        fail($sformatf(
             "signature test of core %0d in run cycle %0d, expected %0d",
             stc_sig_test_core,
             cycle,
             sig_core_expect
             ));
      if (stc_st_end != end_expect)
        fail($sformatf("end pulse %0b in run cycle %0d", stc_st_end, cycle));
      if (stc_st_miss && !stc_st_end) fail("miss outside the end pulse");
      if (stc_boot_done && !boot_done_prev) begin
        if (!stc_st_end) fail("boot done without test end");
        boot_cycles = since_reset;
      end
      if (stc_st_end) begin
        run_open = 0;
        runs++;
        last_miss = stc_st_miss;
        if (stc_st_miss) misses++;
      end
      cycle++;
      active_prev = stc_st_active;
      boot_done_prev = stc_boot_done;
    end
  end

  // APB host, driving on the falling edge
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err, output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    #1;
    waits = 0;
    while (!pready) begin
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
    apb(0, addr, 0, rdata, err, waits);
    if (err || waits != 0) fail($sformatf("read of %03h failed", addr));
    if (rdata !== expected)
      fail($sformatf("read %03h = %08h, expected %08h", addr, rdata, expected));
  endtask

  task automatic write_refused(input logic [11:0] addr);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1, addr, $urandom, rdata, err, waits);
    if (!err || waits != 0) fail($sformatf("write of %03h accepted", addr));
  endtask

  task automatic read_refused(input logic [11:0] addr);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(0, addr, 0, rdata, err, waits);
    if (!err || rdata != 0) fail($sformatf("read of undefined %03h accepted", addr));
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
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

  // Expected results with the planted fault: only its own bit is missing
  task automatic expect_results();
    logic [31:0] result = RESULT_ALL;
    logic [31:0] vote = VOTE_ALL;
    logic [31:0] status;
    bit miss = (fault_kind != FAULT_NONE);
    int bit_index;
    if (miss) begin
      bit_index = (fault_group == SIG_PATH) ? 8 : fault_group;
      if (fault_core == RDD_CORE_CHK) begin
        result[bit_index] = 1'b0;
      end else begin
        bit_index = (fault_group == SIG_PATH) ? 7 : fault_group;
        if (fault_core == RDD_CORE_THIRD) bit_index += 8;
        vote[bit_index] = 1'b0;
      end
    end
    if (last_miss != miss)
      fail($sformatf(
           "miss %0b, expected %0b (fault %0d core %0d group %0d)",
           last_miss,
           miss,
           fault_kind,
           fault_core,
           fault_group
           ));
    read_expect(RDD_REG_ST_RESULT, result);
    read_expect(RDD_REG_ST_VOTE, vote);
    read_expect(RDD_REG_STATUS, {20'd0, 1'b0, !miss, 1'b1, 1'b1, 3'd0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1
                });
  endtask

  task automatic requested_test(input int kind, input logic [RDD_CORE_W-1:0] core, input int group);
    logic [31:0] rdata;
    bit err;
    int waits;
    int runs_before = runs;
    fault_kind  = kind;
    fault_core  = core;
    fault_group = group;
    apb(1, RDD_REG_CTRL, 32'h1, rdata, err, waits);
    if (err) fail("self-test request refused");
    wait_runs(runs_before + 1, RUN_CYCLES + 40);
    expect_results();
    if (stc_st_halt) fail("halt still high after the requested self-test");
    fault_kind = FAULT_NONE;
  endtask

  int cmp_kinds[6] = '{
      FAULT_DEAD,
      FAULT_LATE,
      FAULT_EARLY,
      FAULT_WRONG_CORE,
      FAULT_SPLIT,
      FAULT_MAIN_OUT
  };
  int sig_kinds[6] = '{
      FAULT_DEAD,
      FAULT_LATE,
      FAULT_EARLY,
      FAULT_WRONG_CORE,
      FAULT_SPLIT,
      FAULT_FLAG
  };
  int planted = 0;

  initial begin
    void'($urandom(32'd7411));

    // Boot self-test, with the fixed length
    repeat (3) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    wait_runs(1, BOOT_CYCLES + 10);
    if (!stc_boot_done) fail("boot done low after the boot self-test");
    if (boot_cycles != BOOT_CYCLES)
      fail($sformatf("boot self-test took %0d cycles, expected %0d", boot_cycles, BOOT_CYCLES));
    expect_results();

    // Triple-build registers
    for (int i = 0; i < 16; i++) begin
      err_mask_valid = 1'($urandom);
      err_mask_core  = RDD_CORE_W'($urandom % RDD_CORES);
      err_cnt_resync = $urandom;
      read_expect(
          RDD_REG_CORES, {
          21'd0, err_mask_valid ? err_mask_core : RDD_CORE_MAIN, err_mask_valid, 6'd0, 2'(RDD_CORES)
          });
      read_expect(RDD_REG_CNT_RESYNC, err_cnt_resync);
    end
    err_mask_valid = 0;
    err_cnt_resync = 32'hFFFF_FFFF;
    read_expect(RDD_REG_CNT_RESYNC, 32'hFFFF_FFFF);
    read_expect(RDD_REG_CORES, 32'd3);
    write_refused(RDD_REG_CORES);
    write_refused(RDD_REG_CNT_RESYNC);
    write_refused(RDD_REG_ST_VOTE);
    write_refused(RDD_REG_ST_RESULT);
    read_refused(12'h08C);
    read_refused(12'h090);
    read_refused(12'h06E);

    // The registers of split mode exist, but split mode does not: SPLIT_CFG takes only 0 and a
    // MODE write of 1 fails with a target present
    read_expect(RDD_REG_SPLIT_CFG, 32'd0);
    read_expect(RDD_REG_MODE, 32'd0);
    read_expect(RDD_REG_CNT_SWITCH, 32'd0);
    begin
      logic [31:0] rdata;
      bit err;
      int waits;
      apb(1, RDD_REG_SPLIT_CFG, 32'h1, rdata, err, waits);
      if (!err) fail("SPLIT_CFG write of 1 accepted in the triple build");
      apb(1, RDD_REG_SPLIT_CFG, 32'h0, rdata, err, waits);
      if (err) fail("SPLIT_CFG write of 0 refused");
      apb(1, RDD_REG_MODE, 32'h1, rdata, err, waits);
      if (!err) fail("MODE write of 1 accepted in the triple build");
      apb(1, RDD_REG_MODE, 32'h0, rdata, err, waits);
      if (err) fail("MODE write of 0 refused");
      apb(1, RDD_REG_SPLIT_PC_LO, 32'h1000, rdata, err, waits);
      if (err) fail("SPLIT_PC_LO write refused");
      apb(1, RDD_REG_CNT_SWITCH, 32'h0, rdata, err, waits);
      if (!err) fail("CNT_SWITCH write accepted");
    end
    read_expect(RDD_REG_SPLIT_PC_LO, 32'h1000);
    read_expect(RDD_REG_MODE, 32'd0);
    read_expect(RDD_REG_SPLIT_CFG, 32'd0);
    read_refused(12'h02C);
    read_expect(RDD_REG_ID, RDD_ID_VALUE);

    // The core field of the error records passes through
    err_first_info = 32'h0100_0B03;
    err_last_info  = 32'h0200_0801;
    read_expect(RDD_REG_FIRST_INFO, 32'h0100_0B03);
    read_expect(RDD_REG_LAST_INFO, 32'h0200_0801);

    // A self-test miss per core and group
    requested_test(FAULT_NONE, RDD_CORE_CHK, 0);
    foreach (core_order[k]) begin
      for (int g = 0; g < RDD_CMP_GROUPS; g++) begin
        foreach (cmp_kinds[i]) begin
          requested_test(cmp_kinds[i], core_order[k], g);
          planted++;
        end
      end
      foreach (sig_kinds[i]) begin
        requested_test(sig_kinds[i], core_order[k], SIG_PATH);
        planted++;
      end
    end
    requested_test(FAULT_NONE, RDD_CORE_CHK, 0);

    // A requested self-test waits while a core is masked
    $display("a requested self-test waits while a core is masked");
    err_mask_valid = 1;
    err_mask_core  = RDD_CORE_THIRD;
    begin
      logic [31:0] rdata;
      bit err;
      int waits;
      int runs_before;
      runs_before = runs;
      apb(1, RDD_REG_CTRL, 32'h1, rdata, err, waits);
      repeat (30) begin
        @(negedge clk);
        if (stc_st_active) fail("self-test started while a core is masked");
      end
      if (!stc_st_halt || !rbk_halted) fail("halt not requested");
      err_mask_valid = 0;
      wait_runs(runs_before + 1, RUN_CYCLES + 20);
      expect_results();
    end

    // A resynchronization that rdd_err starts in the start cycle keeps the mask down
    $display("a resynchronization started in the start cycle keeps the test back");
    begin
      logic [31:0] rdata;
      bit err;
      int waits;
      int runs_before;
      runs_before = runs;
      apb(1, RDD_REG_CTRL, 32'h1, rdata, err, waits);
      @(posedge rbk_halted);
      @(posedge clk);
      #1;
      err_mask_valid = 1;
      if (u_dut.u_test.rdd_stc_state_q != START_STATE)
        fail("resynchronization start missed the start cycle");
      repeat (20) begin
        @(negedge clk);
        if (stc_st_active) fail("self-test ran beside a resynchronization start");
      end
      err_mask_valid = 0;
      wait_runs(runs_before + 1, RUN_CYCLES + 20);
      expect_results();
    end

    // A rollback start in the start cycle does the same
    $display("a rollback started in the start cycle does the same");
    begin
      logic [31:0] rdata;
      bit err;
      int waits;
      int runs_before;
      runs_before = runs;
      apb(1, RDD_REG_CTRL, 32'h1, rdata, err, waits);
      @(posedge rbk_halted);
      @(posedge clk);
      #1;
      err_rollback_start = 1;
      if (u_dut.u_test.rdd_stc_state_q != START_STATE)
        fail("rollback start missed the start cycle");
      @(negedge clk);
      if (stc_st_active) fail("self-test ran beside a rollback start");
      err_rollback_start = 0;
      wait_runs(runs_before + 1, RUN_CYCLES + 20);
      expect_results();
    end

    // An outvote reported in the start cycle is classified by rdd_err, which answers in the lead
    // cycle with a resynchronization start (the mask), a rollback start or an uncorrectable pair.
    // The lead cycle then gives the start back: the mask falls after it, with no injection, and
    // the test runs after the recovery. An uncorrectable pair drops the request.
    for (int outcome = 0; outcome < 3; outcome++) begin
      logic [31:0] rdata;
      logic [31:0] status;
      bit err;
      int waits;
      int runs_before;
      int back_before;
      $display("an outvote reported in the start cycle, answered with outcome %0d", outcome);
      runs_before = runs;
      back_before = given_back;
      apb(1, RDD_REG_CTRL, 32'h1, rdata, err, waits);
      @(posedge rbk_halted);
      @(posedge clk);
      #1;
      core_outvote = 1;
      #1;
      if (u_dut.u_test.rdd_stc_state_q != START_STATE) fail("outvote missed the start cycle");
      if (stc_st_active) fail("an outvote in the start cycle was hidden from the classification");
      @(posedge clk);
      #1;
      core_outvote = 0;
      case (outcome)
        0: begin
          err_mask_valid = 1;
          err_mask_core  = RDD_CORE_CHK;
        end
        1: err_rollback_start = 1;
        default: err_uncorr = 1;
      endcase
      #1;
      if (!stc_st_active || u_dut.u_test.rdd_stc_state_q != LEAD_STATE)
        fail("lead cycle missing after the start cycle");
      @(posedge clk);
      #1;
      rbk_busy = err_rollback_start;
      err_rollback_start = 0;
      if (stc_st_active) fail("lead cycle kept its start beside a recovery");
      repeat (20) begin
        @(negedge clk);
        if (stc_st_active || stc_cmp_inject != '0)
          fail("self-test ran beside the recovery of an outvote");
      end
      if (given_back != back_before + 1) fail("given-back lead cycle not seen");
      if (outcome == 2) begin
        if (stc_st_halt) fail("halt kept for a request dropped by an uncorrectable pair");
        apb(0, RDD_REG_STATUS, 0, status, err, waits);
        if (status[2]) fail("dropped request still shown in STATUS");
        err_uncorr = 0;
        requested_test(FAULT_NONE, RDD_CORE_CHK, 0);
      end else begin
        err_mask_valid = 0;
        rbk_busy = 0;
        wait_runs(runs_before + 1, RUN_CYCLES + 20);
        expect_results();
      end
    end

    // A vote event reported in the lead cycle of a test that goes on is not classified, and
    // fails the first step, the checker's AR step
    $display("a vote event in the lead cycle fails the first step");
    begin
      logic [31:0] rdata;
      bit err;
      int waits;
      int runs_before;
      runs_before = runs;
      apb(1, RDD_REG_CTRL, 32'h1, rdata, err, waits);
      @(posedge rbk_halted);
      @(posedge clk);
      @(posedge clk);
      #1;
      if (u_dut.u_test.rdd_stc_state_q != LEAD_STATE) fail("vote event missed the lead cycle");
      core_outvote = 1;
      @(posedge clk);
      #1;
      core_outvote = 0;
      wait_runs(runs_before + 1, RUN_CYCLES + 20);
      if (!last_miss) fail("vote event in the lead cycle did not fail the self-test");
      read_expect(RDD_REG_ST_RESULT, RESULT_ALL & ~32'h1);
      read_expect(RDD_REG_ST_VOTE, VOTE_ALL);
      planted++;
    end

    // A vote event during the checker's signature step fails that step, and a signature compare
    // outside the test during the third core's AR step fails that one
    $display("differences beside a signature step and a compare step fail them");
    for (int which = 0; which < 2; which++) begin
      logic [31:0] rdata;
      bit err;
      int waits;
      int runs_before;
      runs_before = runs;
      apb(1, RDD_REG_CTRL, 32'h1, rdata, err, waits);
      if (which == 0) begin
        while (!(stc_sig_test && stc_sig_test_core == RDD_CORE_CHK)) @(negedge clk);
        @(negedge clk);
        core_outvote = 1;
        @(negedge clk);
        core_outvote = 0;
      end else begin
        while (!(stc_cmp_inject == 7'h1 && stc_cmp_inject_core == RDD_CORE_THIRD)) @(negedge clk);
        @(negedge clk);
        stray_sig = 1;
        @(negedge clk);
        stray_sig = 0;
      end
      wait_runs(runs_before + 1, RUN_CYCLES + 20);
      if (!last_miss) fail("difference beside a step did not fail the self-test");
      read_expect(RDD_REG_ST_RESULT, (which == 0) ? (RESULT_ALL & ~32'h100) : RESULT_ALL);
      read_expect(RDD_REG_ST_VOTE, (which == 0) ? VOTE_ALL : (VOTE_ALL & ~32'h100));
      planted++;
    end

    // Halt inside an instruction
    // The newest main record stays continued through the hold, so the hold drops in W+3, W+6,
    // W+9 and W+12 only (ready at the main port a cycle later) and the halt is raised in W+15
    // with the target there. The start cycle then asks for a rollback (outcome 0, answered in
    // L+1). A resynchronization (1) or a rollback (2) that starts while the request waits takes
    // its place. The rollback or the resynchronization that becomes one discards the part-retired
    // instruction, and the test runs after it.
    for (int outcome = 0; outcome < 3; outcome++) begin
      logic [31:0] rdata;
      bit err;
      int waits;
      int runs_before;
      int access;
      int start_cycle;
      string seen;
      $display("a halt inside an instruction, outcome %0d", outcome);
      runs_before = runs;
      mid_instr   = 1;
      hold_low.delete();
      rollback_requests.delete();
      halt_rise   = -1;
      halted_rise = -1;
      apb(1, RDD_REG_CTRL, 32'h1, rdata, err, waits);
      access = cyc;
      while (halt_rise < 0 && cyc < access + 100) @(negedge clk);
      if (halt_rise < 0) fail("no halt within 100 cycles of the request");
      seen = "";
      foreach (hold_low[k])
      if (hold_low[k] > access && hold_low[k] < halt_rise)
        seen = {seen, $sformatf(" W+%0d", hold_low[k] - access)};
      if (seen != " W+3 W+6 W+9 W+12")
        fail($sformatf("hold dropped in%s, expected W+3 W+6 W+9 W+12", seen));
      if (halt_rise != access + 15)
        fail($sformatf("halt raised in W+%0d, expected W+15", halt_rise - access));
      if (outcome == 0) begin
        while (rollback_requests.size() == 0 && cyc < access + 100) @(negedge clk);
        start_cycle = halted_rise + 1;
        if (rollback_requests.size() != 1 || rollback_requests[0] != start_cycle)
          fail("rollback not requested in the start cycle");
        if (stc_st_active) fail("self-test started beside its rollback request");
        err_rollback_start = 1;
      end else if (outcome == 1) begin
        err_mask_valid = 1;
        err_mask_core  = RDD_CORE_CHK;
      end else begin
        err_rollback_start = 1;
      end
      mid_instr = 0;
      @(negedge clk);
      rbk_busy = err_rollback_start;
      err_rollback_start = 0;
      repeat (20) begin
        if (stc_st_active) fail("self-test ran beside the recovery");
        @(negedge clk);
      end
      rbk_busy = 0;
      err_mask_valid = 0;
      wait_runs(runs_before + 1, RUN_CYCLES + 40);
      expect_results();
      if (rollback_requests.size() != (outcome == 0))
        fail($sformatf("%0d rollback requests with outcome %0d", rollback_requests.size(), outcome
             ));
    end

    // Without a target
    // The hold drops in W+3, W+6, W+9 and W+12, and the request is dropped in W+14 (outcome 0):
    // the hold stays low from W+15 on, no halt follows, and STATUS bit 9 falls with bit 10 kept.
    // A resynchronization that starts in W+14 (1) takes the place of the drop. It becomes a
    // rollback, which discards the part-retired instruction, and the test runs after it.
    for (int outcome = 0; outcome < 2; outcome++) begin
      logic [31:0] earlier;
      logic [31:0] later;
      bit err;
      int waits;
      int runs_before;
      int access;
      string seen;
      string expected;
      $display("no recovery target, outcome %0d", outcome);
      apb(0, RDD_REG_STATUS, 0, earlier, err, waits);
      if (!earlier[9]) fail("no self-test result before the request");
      runs_before = runs;
      target = 0;
      mid_instr = 1;
      hold_low.delete();
      rollback_requests.delete();
      halt_rise = -1;
      apb(1, RDD_REG_CTRL, 32'h1, later, err, waits);
      access = cyc;
      if (outcome == 0) begin
        while (cyc < access + 40) @(negedge clk);
        seen = "";
        foreach (hold_low[k])
        if (hold_low[k] > access) seen = {seen, $sformatf(" W+%0d", hold_low[k] - access)};
        expected = " W+3 W+6 W+9 W+12";
        for (int c = access + 15; c <= cyc; c++)
        expected = {expected, $sformatf(" W+%0d", c - access)};
        if (seen != expected) fail($sformatf("hold low in%s, expected%s", seen, expected));
        if (halt_rise >= 0)
          fail($sformatf("halt raised in W+%0d without a target", halt_rise - access));
        apb(0, RDD_REG_STATUS, 0, later, err, waits);
        if (later[2] || later[9] || later[10] != earlier[10])
          fail($sformatf("status %08h after the drop, %08h before the request", later, earlier));
        if (runs != runs_before || rollback_requests.size() != 0)
          fail("dropped request ran or asked for a rollback");
        mid_instr = 0;
        target = 1;
        requested_test(FAULT_NONE, RDD_CORE_CHK, 0);
      end else begin
        while (cyc + 1 < access + 14) @(negedge clk);
        err_mask_valid = 1;
        err_mask_core  = RDD_CORE_CHK;
        @(negedge clk);
        rbk_busy = 1;
        repeat (6) @(negedge clk);
        mid_instr = 0;
        repeat (14) @(negedge clk);
        if (stc_st_active) fail("self-test ran beside the resynchronization");
        rbk_busy = 0;
        err_mask_valid = 0;
        target = 1;
        wait_runs(runs_before + 1, RUN_CYCLES + 40);
        expect_results();
        if (rollback_requests.size() != 0) fail("rollback requested beside the resynchronization");
      end
    end

    // Boot self-test with a fault, then reset in the middle of a run
    $display("boot self-test with a fault, then reset in the middle of a run");
    fault_kind  = FAULT_WRONG_CORE;
    fault_core  = RDD_CORE_THIRD;
    fault_group = RDD_GRP_W;
    do_reset();
    wait_runs(runs + 1, BOOT_CYCLES + 10);
    expect_results();
    fault_kind = FAULT_NONE;
    do_reset();
    repeat (60) @(posedge clk);
    if (!stc_st_active) fail("boot self-test not running");
    do_reset();
    wait_runs(runs + 1, BOOT_CYCLES + 10);
    if (boot_cycles != BOOT_CYCLES) fail("boot self-test length changed after reset");
    expect_results();

    $display("self-tests %0d, misses %0d, planted faults %0d, boot self-test %0d cycles", runs,
             misses, planted, boot_cycles);
    if (misses != planted + 1) fail("miss count differs from the planted faults");
    $display("TEST PASSED");
    $finish;
  end

endmodule
