// rdd_rbk, rdd_err and the self-test sequencer together: a rollback start that
// meets the start of a requested self-test, and differences reported in its start cycle.
// unit/rbk_stc_triple runs the same bench in the triple build.
`timescale 1ns / 1ps

module tb_rbk_stc;

  `include "rdd_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus
  // A fault is a difference in fault_core's copy of the flagged groups, or a signature compare
  // outside the self-test in which fault_core's accumulator differs
  logic st_request;
  logic [RDD_CMP_GROUPS-1:0] fault_flags;
  logic [RDD_CORE_W-1:0] fault_core;
  logic sig_fault;
  logic target_ok;

  // Acknowledges as rdd_stg registers them at the ports
  logic main_halt_ack_q;
  logic chk_halt_ack_q;
  logic third_halt_ack_q;
  logic main_restore_ack_q;
  logic chk_restore_ack_q;
  logic third_restore_ack_q;

  // Sequencer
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

  // Error unit
  wire err_rollback_start;
  wire err_resync_start;
  wire [RDD_CORE_W-1:0] err_resync_core;
  wire err_mask_valid;
  wire [RDD_CORE_W-1:0] err_mask_core;
  wire [31:0] err_cnt_resync;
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
  wire [1:0] fault_recovered;
  wire [1:0] fault_uncorr;
  wire [1:0] fault_latent;
  wire fault_irq;

  // Self-test sequencer
  wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  wire [RDD_CORE_W-1:0] stc_cmp_inject_core;
  wire stc_sig_test;
  wire [RDD_CORE_W-1:0] stc_sig_test_core;
  wire stc_st_active;
  wire stc_st_halt;
  wire stc_boot_done;
  wire stc_st_miss;
  wire stc_st_rollback;
  wire stc_st_end;
  wire st_busy;
  wire st_done;
  wire st_pass;
  wire [RDD_CMP_GROUPS-1:0] st_cmp_detect;
  wire st_sig_detect;
  wire stc_ret_hold;

  // Main core retirement
  bit core_run = 1'b0;
  bit core_skew = 1'b0;
  logic port_ready;
  logic [1:0] port_valid;
  logic [1:0] port_cont;
  logic [1:0] main_valid_r1;
  logic [1:0] main_cont_r1;
  logic main_mid_q;
  logic out_of_step;

  // Compare flags and votes: the fault pulses and the injections, each two cycles late as
  // rdd_cmp gives them. One core's copy differs, so the vote names it, and the dual build
  // reports every difference as no majority.
  logic [RDD_CMP_GROUPS-1:0] inject_d1;
  logic [RDD_CMP_GROUPS-1:0] inject_d2;
  logic [RDD_CORE_W-1:0] inject_core_d1;
  logic [RDD_CORE_W-1:0] inject_core_d2;
  logic [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  logic [RDD_CMP_GROUPS-1:0] cmp_main_out_q;
  logic [1:0] cmp_vote_q;
  logic [RDD_CORE_W-1:0] cmp_vote_core_q;

  // Signature self-test answer, RDD_SIG_TEST_LAT cycles after the request, and the fault compare
  logic [RDD_SIG_TEST_LAT-1:0] sig_test_pipe;
  logic [RDD_CORE_W-1:0] sig_core_pipe[RDD_SIG_TEST_LAT];
  wire sig_test_valid = sig_test_pipe[RDD_SIG_TEST_LAT-1];
  wire sig_cmp_valid = sig_test_valid | sig_fault;
  wire sig_cmp_test = sig_test_valid;
  wire [RDD_CORE_W-1:0] sig_core = sig_test_valid ? sig_core_pipe[RDD_SIG_TEST_LAT-1] : fault_core;
  logic sig_cmp_mismatch;
  logic [1:0] sig_cmp_vote;
  logic [RDD_CORE_W-1:0] sig_cmp_vote_core;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_d1 <= '0;
      inject_d2 <= '0;
      inject_core_d1 <= '0;
      inject_core_d2 <= '0;
      sig_test_pipe <= '0;
      foreach (sig_core_pipe[i]) sig_core_pipe[i] <= '0;
    end else begin
      inject_d1 <= stc_cmp_inject;
      inject_d2 <= inject_d1;
      inject_core_d1 <= stc_cmp_inject_core;
      inject_core_d2 <= inject_core_d1;
      sig_test_pipe <= {sig_test_pipe[RDD_SIG_TEST_LAT-2:0], stc_sig_test};
      sig_core_pipe[0] <= stc_sig_test_core;
      for (int i = 1; i < RDD_SIG_TEST_LAT; i++) sig_core_pipe[i] <= sig_core_pipe[i-1];
    end
  end

  always @* begin
    logic [RDD_CORE_W-1:0] core;
    cmp_mismatch_q = inject_d2 | fault_flags;
    core = (inject_d2 != '0) ? inject_core_d2 : fault_core;
    cmp_main_out_q = '0;
    cmp_vote_q = RDD_VOTE_EQUAL;
    cmp_vote_core_q = RDD_CORE_MAIN;
    if (cmp_mismatch_q != '0) begin
      if (RDD_CORES != 3) begin
        cmp_vote_q = RDD_VOTE_SPLIT;
        cmp_main_out_q = cmp_mismatch_q;
      end else if (core == RDD_CORE_MAIN) begin
        cmp_vote_q = RDD_VOTE_MAIN;
        cmp_main_out_q = cmp_mismatch_q;
      end else begin
        cmp_vote_q = RDD_VOTE_TRAIL;
        cmp_vote_core_q = core;
      end
    end

    // An outvoted trailing accumulator still leaves a matching interval
    sig_cmp_mismatch = sig_cmp_valid && (RDD_CORES != 3 || sig_core == RDD_CORE_MAIN);
    sig_cmp_vote = RDD_VOTE_EQUAL;
    sig_cmp_vote_core = RDD_CORE_MAIN;
    if (sig_cmp_valid) begin
      if (RDD_CORES != 3) begin
        sig_cmp_vote = RDD_VOTE_SPLIT;
      end else if (sig_core == RDD_CORE_MAIN) begin
        sig_cmp_vote = RDD_VOTE_MAIN;
      end else begin
        sig_cmp_vote = RDD_VOTE_TRAIL;
        sig_cmp_vote_core = sig_core;
      end
    end
  end

  rdd_rbk u_rbk (
      .clk(clk),
      .rst_n(rst_n),
      .err_rollback_start(err_rollback_start),
      .err_resync_start(err_resync_start),
      .err_switch_start(1'b0),
      .err_switch_split(1'b0),
      .err_uncorr(err_uncorr),
      .err_freeze(err_freeze),
      .stg_main_halt_ack_q(main_halt_ack_q),
      .stg_chk_halt_ack_q(chk_halt_ack_q),
      .stg_third_halt_ack_q(third_halt_ack_q),
      .stg_main_restore_ack_q(main_restore_ack_q),
      .stg_chk_restore_ack_q(chk_restore_ack_q),
      .stg_third_restore_ack_q(third_restore_ack_q),
      .stg_core_idle(1'b1),
      .ivl_target_valid(1'b1),
      .ivl_pending_cnt('0),
      .vsb_all_drained(1'b1),
      .cps_wr_idle(1'b1),
      .cps_live_pc(64'h8000_1000),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value('0),
      .rpl_head_excl(1'b0),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .cfg_split_pc('0),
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
      .rbk_split_q(),
      .rbk_switch_busy(),
      .rbk_switch_done(),
      .rbk_chk_resume_pc(),
      .mode_split()
  );

  rdd_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_vote_q(cmp_vote_q),
      .cmp_vote_core_q(cmp_vote_core_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_tag('0),
      .sig_cmp_vote(sig_cmp_vote),
      .sig_cmp_vote_core(sig_cmp_vote_core),
      .ivl_target_recoverable(target_ok),
      .ivl_target_tag(4'd3),
      .ivl_target_id(8'd9),
      .ivl_head_valid(1'b0),
      .ivl_head_tag(4'd0),
      .ivl_head_recoverable(1'b0),
      .ivl_head_id(8'd9),
      .ivl_head_advance(1'b0),
      .ivl_discarded(1'b0),
      .ivl_resync_rollback(1'b0),
      .ivl_victim_evt(1'b0),
      .ivl_close_evt(1'b0),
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
      .cps_rd_sbe(2'b00),
      .cps_rd_dbe(2'b00),
      .rpl_mismatch(1'b0),
      .vsb_wr_err_valid(1'b0),
      .vsb_wr_err_addr('0),
      .vsb_wr_err_core(1'b0),
      .stc_st_active(stc_st_active),
      .stc_st_miss(stc_st_miss),
      .stc_st_rollback(stc_st_rollback),
      .stc_st_halt(stc_st_halt),
      .stc_st_busy(1'b0),
      .stc_switch_irq(1'b0),
      .stc_mode_req(1'b0),
      .cfg_split_en(1'b0),
      .stc_fault_clear(4'd0),
      .cfg_esc_count(8'd4),
      .cfg_esc_window(32'h0010_0000),
      .cfg_irq_en(4'hF),
      .rbk_split_q(1'b0),
      .rbk_switch_busy(1'b0),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .err_freeze(err_freeze),
      .err_switch_start(),
      .err_switch_split(),
      .err_resync_start(err_resync_start),
      .err_resync_core(err_resync_core),
      .err_mask_valid(err_mask_valid),
      .err_mask_core(err_mask_core),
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

  rdd_stc_test u_stc (
      .clk(clk),
      .rst_n(rst_n),
      .st_request(st_request),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_main_out_q(cmp_main_out_q),
      .cmp_vote_q(cmp_vote_q),
      .cmp_vote_core_q(cmp_vote_core_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_vote(sig_cmp_vote),
      .sig_cmp_vote_core(sig_cmp_vote_core),
      .ivl_pending_cnt({RDD_PEND_CNT_W{1'b0}}),
      .rbk_busy(rbk_busy),
      .rbk_halted(rbk_halted),
      .rbk_split_q(1'b0),
      .rbk_switch_busy(1'b0),
      .err_switch_start(1'b0),
      .stc_st_busy(),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .err_mask_valid(err_mask_valid),
      .stc_cmp_inject(stc_cmp_inject),
      .stc_cmp_inject_core(stc_cmp_inject_core),
      .stc_sig_test(stc_sig_test),
      .stc_sig_test_core(stc_sig_test_core),
      .stc_st_active(stc_st_active),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .stc_st_miss(stc_st_miss),
      .stc_st_end(stc_st_end),
      .st_busy(st_busy),
      .st_done(st_done),
      .st_pass(st_pass),
      .st_cmp_detect(st_cmp_detect),
      .st_sig_detect(st_sig_detect),
      .st_third_cmp_detect(),
      .st_third_sig_detect(),
      .st_main_cmp_detect(),
      .st_main_sig_detect(),
      .stg_main_valid_r1(main_valid_r1),
      .stg_main_cont_r1(main_cont_r1),
      .ivl_mid_instr(main_mid_q),
      .ivl_target_recoverable(target_ok),
      .stc_ret_hold(stc_ret_hold),
      .stc_st_rollback(stc_st_rollback)
  );

  // Target map reads come back RDD_CPS_RD_LAT cycles later
  logic [RDD_CPS_RD_LAT-1:0] read_valid_pipe;
  logic [RDD_PAIR_W-1:0] read_pair_pipe[RDD_CPS_RD_LAT];
  wire cps_rd_valid = read_valid_pipe[RDD_CPS_RD_LAT-1];
  wire [RDD_PAIR_W-1:0] cps_rd_pair = read_pair_pipe[RDD_CPS_RD_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_pipe <= '0;
      for (int i = 0; i < RDD_CPS_RD_LAT; i++) read_pair_pipe[i] <= '0;
    end else begin
      read_valid_pipe   <= {read_valid_pipe[RDD_CPS_RD_LAT-2:0], rbk_rd_valid};
      read_pair_pipe[0] <= rbk_rd_pair;
      for (int i = 1; i < RDD_CPS_RD_LAT; i++) read_pair_pipe[i] <= read_pair_pipe[i-1];
    end
  end

  // Core models: halt reaches the main core through the bundle, the checker
  // two cycles later and the third core three. Each holds its acknowledge from
  // the cycle after it sees halt until halt falls, and pulses its restore
  // acknowledge two cycles after its resume. The third core exists only in the
  // triple build.
  logic [3:0] halt_line;
  logic [3:0] resume_line;
  logic main_ack;
  logic chk_ack;
  logic third_ack;
  logic [2:0] main_restore_pipe;
  logic [2:0] chk_restore_pipe;
  logic [2:0] third_restore_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_line <= 4'hF;
      resume_line <= '0;
      main_ack <= 1'b0;
      chk_ack <= 1'b0;
      third_ack <= 1'b0;
      main_restore_pipe <= '0;
      chk_restore_pipe <= '0;
      third_restore_pipe <= '0;
      main_halt_ack_q <= 1'b0;
      chk_halt_ack_q <= 1'b0;
      third_halt_ack_q <= 1'b0;
      main_restore_ack_q <= 1'b0;
      chk_restore_ack_q <= 1'b0;
      third_restore_ack_q <= 1'b0;
    end else begin
      halt_line <= {halt_line[2:0], rbk_halt_req};
      resume_line <= {resume_line[2:0], rbk_resume};
      main_ack <= halt_line[0];
      chk_ack <= halt_line[2];
      third_ack <= (RDD_CORES == 3) && halt_line[3];
      main_restore_pipe <= {main_restore_pipe[1:0], resume_line[0]};
      chk_restore_pipe <= {chk_restore_pipe[1:0], resume_line[2]};
      third_restore_pipe <= {third_restore_pipe[1:0], (RDD_CORES == 3) && resume_line[3]};
      main_halt_ack_q <= main_ack;
      chk_halt_ack_q <= chk_ack;
      third_halt_ack_q <= third_ack;
      main_restore_ack_q <= main_restore_pipe[1];
      chk_restore_ack_q <= chk_restore_pipe[1];
      third_restore_ack_q <= third_restore_pipe[1];
    end
  end

  // Start cycle of a requested self-test: three cycles after the last core's halt
  // acknowledge is first high at its port, as the interface gives it (no interval is
  // pending here). acks_cycle is that cycle while halt is requested, or -1.
  wire acks_in = main_ack && chk_ack && (RDD_CORES != 3 || third_ack);
  int  acks_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n || !rbk_halt_req) acks_cycle <= -1;
    else if (acks_in && acks_cycle < 0) acks_cycle <= cycle;
  end

  // Main core retirement, used only by the bounded-hold cases
  // Two records in every open cycle, from instructions of two records each. Out of step, the
  // newest record of every cycle is continued, until a discard puts the core back in step.
  // Ready at the port follows stc_ret_hold one cycle later and is low through every sequence.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ready <= 1'b0;
      port_valid <= 2'b00;
      port_cont <= 2'b00;
      main_valid_r1 <= 2'b00;
      main_cont_r1 <= 2'b00;
      main_mid_q <= 1'b0;
      out_of_step <= 1'b0;
    end else begin
      port_ready <= !stc_ret_hold && !rbk_busy && !rbk_halt_req && !stc_st_active && !err_uncorr;
      if (core_run && port_ready && !halt_line[0]) begin
        port_valid <= 2'b11;
        port_cont  <= out_of_step ? 2'b10 : 2'b01;
      end else begin
        port_valid <= 2'b00;
        port_cont  <= 2'b00;
      end
      main_valid_r1 <= port_valid;
      main_cont_r1  <= port_cont;
      if (rbk_discard) main_mid_q <= 1'b0;
      else if (main_valid_r1[1]) main_mid_q <= main_cont_r1[1];
      else if (main_valid_r1[0]) main_mid_q <= main_cont_r1[0];
      if (rbk_discard) out_of_step <= 1'b0;
      else if (core_skew) out_of_step <= 1'b1;
    end
  end

  // Helpers

  task automatic fail(input string what);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_eq(input string what, input longint got, input longint want);
    if (got != want) fail($sformatf("%s is %0h, expected %0h", what, got, want));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    st_request = 1'b0;
    fault_flags = '0;
    fault_core = RDD_CORE_CHK;
    sig_fault = 1'b0;
    target_ok = 1'b1;
    wait_cycles(3);
    rst_n = 1'b1;
    while (!stc_boot_done) @(negedge clk);
    wait_cycles(10);
  endtask

  task automatic pulse_fault();
    fault_flags = 7'b000_0001;
    @(negedge clk);
    fault_flags = '0;
  endtask

  // The test and a rollback never run together. The one exception is a requested test's lead
  // cycle, the first with stc_st_active, which can meet a rollback start classified in the start
  // cycle before it. The test must then give way in the next cycle, which the count catches.
  int   overlaps;
  int   last_resume;
  logic active_prev = 1'b0;
  always @(negedge clk) begin
    if (rst_n && stc_st_active && active_prev && (rbk_busy || err_rollback_start || err_mask_valid))
      overlaps++;
    if (rst_n && rbk_resume) last_resume = cycle;
    active_prev = rst_n && stc_st_active;
  end

  // A requested test that waits for a rollback raises its halt in R+2, R being the cycle after
  // rbk_resume, as a request whose access phase is R-1 would. Halt then leaves rdd_rbk in R+3,
  // before the restore acknowledges of the checker and the third core.
  int   waited_halts = 0;
  logic halt_at_r2 = 1'b0;
  always @(negedge clk) begin
    if (rst_n && last_resume >= 0 && !err_uncorr) begin
      if (cycle == last_resume + 3) halt_at_r2 = stc_st_halt;
      if (cycle == last_resume + 4 && halt_at_r2) begin
        waited_halts++;
        if (!rbk_halt_req)
          fail($sformatf("self-test halt not raised in R+2 of the resume in %0d", last_resume));
      end
    end
  end

  // A self-test request, and `offset` cycles later an output mismatch. A mismatch
  // reported up to the test's start cycle must be recovered, and one reported later
  // is masked. When it is recovered, either a second mismatch follows after the
  // discard, while both cores are still halted for the restore, and must be
  // uncorrectable, or the rollback runs to its end and the waiting test must
  // run after its resume.
  task automatic run_offset(input int offset, input bit second_fault, output bit raced);
    int guard;
    bit recovered;
    bit waiting;
    bit expect_recovered;
    int test_start;
    int busy_start;
    int resume_cycle;
    string outcome;
    bit done_seen;
    bit test_done_seen;

    do_reset();
    overlaps   = 0;
    st_request = 1'b1;
    @(negedge clk);
    st_request = 1'b0;
    wait_cycles(offset);
    expect_recovered = (acks_cycle < 0) || (cycle <= acks_cycle + 3);
    fault_core = RDD_CORE_MAIN;
    pulse_fault();

    // watch the start of each sequence
    test_start = -1;
    busy_start = -1;
    recovered = 1'b0;
    waiting = 1'b0;
    guard = 0;
    while (!rbk_discard && !err_uncorr && guard < 200) begin
      if (stc_cmp_inject != '0 && test_start < 0) test_start = cycle;
      if (rbk_busy && busy_start < 0) busy_start = cycle;
      if (err_rollback_start && !recovered) begin
        recovered = 1'b1;
        // pair already halted for the test, which would start at once
        waiting   = st_busy && main_halt_ack_q && chk_halt_ack_q;
      end
      @(negedge clk);
      guard++;
    end
    raced = recovered && waiting;
    if (recovered && !expect_recovered)
      fail($sformatf("offset %0d: mismatch in the running test was classified", offset));
    if (!recovered && expect_recovered)
      fail($sformatf("offset %0d: mismatch up to the start cycle was not recovered", offset));
    if (!recovered) begin
      wait_cycles(150);
      if (overlaps != 0) fail($sformatf("offset %0d: self-test active during a rollback", offset));
      return;
    end
    if (guard >= 200) fail($sformatf("offset %0d: no discard after a recovered mismatch", offset));

    if (second_fault) begin
      wait_cycles(4);
      if (!rbk_busy || !rbk_halted)
        fail($sformatf("offset %0d: pair not halted after discard", offset));
      pulse_fault();
      wait_cycles(4);
      outcome = err_uncorr ? "uncorrectable" : "missed";
      $display("tb_rbk_stc: offset %0d, first injection in %0d, rollback busy from %0d, %s",
               offset, test_start, busy_start, outcome);
      if (!err_uncorr) begin
        fail($sformatf(
             "offset %0d: mismatch during the restore was not uncorrectable (self-test active %0d)",
             offset,
             stc_st_active
             ));
      end
    end

    // both sequences must still finish
    done_seen = 0;
    test_done_seen = 0;
    resume_cycle = -1;
    for (int i = 0; i < 150 * RDD_CORES; i++) begin
      done_seen |= rbk_done;
      test_done_seen |= stc_st_end;
      if (rbk_done && resume_cycle < 0) resume_cycle = last_resume;
      if (stc_cmp_inject != '0 && test_start < 0) test_start = cycle;
      @(negedge clk);
    end
    if (!err_uncorr && !done_seen) fail($sformatf("offset %0d: rollback never ended", offset));
    if (test_start >= 0 && !test_done_seen)
      fail($sformatf("offset %0d: self-test never ended", offset));
    if (!second_fault) begin
      $display("tb_rbk_stc: offset %0d, rollback resume in %0d, first injection in %0d%s", offset,
               resume_cycle, test_start, waiting ? ", test was waiting" : "");
      if (test_start < 0)
        fail($sformatf("offset %0d: self-test never ran after the rollback", offset));
      else if (test_start <= resume_cycle)
        fail($sformatf(
             "offset %0d: self-test started in %0d, before the resume in %0d",
             offset,
             test_start,
             resume_cycle
             ));
      if (!test_done_seen || !st_pass)
        fail($sformatf("offset %0d: self-test did not pass", offset));
    end
    if (overlaps != 0)
      fail($sformatf("offset %0d: self-test active in %0d cycles of a rollback", offset, overlaps));
  endtask

  // Record word of a classified difference
  function automatic logic [31:0] record(input logic [3:0] cls, input int source,
                                         input logic [RDD_CORE_W-1:0] core);
    logic [1:0] field;
    logic [3:0] tag;
    field = 2'd0;
    if (RDD_CORES == 3) field = (core == RDD_CORE_MAIN) ? 2'd0 : 2'(core);
    tag = (source == RDD_SRC_SIG) ? 4'd0 : 4'd3;
    return {6'd0, field, 4'd0, tag, 3'd0, 5'(source), 4'd0, cls};
  endfunction

  // A difference in `source` (a compare group, or RDD_SRC_SIG for a signature compare outside
  // the test) in `core`'s copy, reported in the start cycle L of a requested self-test. It is
  // classified, recorded and counted. A checker or third core outvoted alone starts a
  // resynchronization, anything else a rollback, or with no target the pair is uncorrectable
  // and the request is dropped. With `lead_too` a second difference follows in L+1, which the
  // given-back lead cycle must classify as an after-effect of the rollback.
  task automatic run_lead(input int source, input logic [RDD_CORE_W-1:0] core, input bit lead_too);
    int lead;
    int first_lead;
    int second;
    int injection;
    int active_rise;
    int guard;
    bit resync;
    bit recovered;
    logic [31:0] first;
    string name;

    do_reset();
    target_ok = !(source == RDD_GRP_W && lead_too);
    resync = (RDD_CORES == 3) && (core != RDD_CORE_MAIN) && target_ok;
    second = (source == RDD_SRC_SIG) ? RDD_GRP_AR : (source + 1) % RDD_CMP_GROUPS;
    name = $sformatf("source %0d, core %0d", source, core);
    if (lead_too) name = {name, ", lead too"};
    if (!target_ok) name = {name, ", no target"};
    overlaps   = 0;
    st_request = 1'b1;
    @(negedge clk);
    st_request = 1'b0;
    while (acks_cycle < 0) @(negedge clk);
    lead = acks_cycle + 3;
    first_lead = lead;
    while (cycle < lead) @(negedge clk);
    if (stc_st_active || stc_cmp_inject != '0)
      fail({name, ": self-test under way in its start cycle"});

    // the difference, reported in L
    fault_core = core;
    if (source == RDD_SRC_SIG) sig_fault = 1'b1;
    else fault_flags = RDD_CMP_GROUPS'(1) << source;
    @(negedge clk);
    sig_fault   = 1'b0;
    fault_flags = '0;
    if (lead_too) begin
      fault_flags = RDD_CMP_GROUPS'(1) << second;
      @(negedge clk);
      fault_flags = '0;
    end else begin
      @(negedge clk);
    end

    // classified in L, recorded and counted two cycles later
    recovered = target_ok;
    first = record(recovered ? RDD_CLS_RECOVERED : RDD_CLS_UNCORR,
                   target_ok ? source : RDD_SRC_NO_TARGET, core);
    wait_cycles(2);
    expect_eq({name, ": first record"}, err_first_info, first);
    expect_eq({name, ": mismatches counted"}, err_cnt_mismatch, 1 + 32'(lead_too));
    expect_eq({name, ": rollbacks counted"}, err_cnt_rollback, 32'(recovered && !resync));
    expect_eq({name, ": resynchronizations counted"}, err_cnt_resync, 32'(resync));
    expect_eq({name, ": after-effects counted"}, err_cnt_after, 32'(lead_too && recovered));
    expect_eq({name, ": recovered rail"}, fault_recovered, recovered ? RDD_RAIL_ON : RDD_RAIL_OFF);
    expect_eq({name, ": uncorrectable rail"}, fault_uncorr, recovered ? RDD_RAIL_OFF : RDD_RAIL_ON);
    if (lead_too)
      expect_eq({name, ": lead-cycle record"}, err_last_info, record(
                recovered ? RDD_CLS_AFTER : RDD_CLS_UNCORR,
                second,
                (RDD_CORES == 3) ? core : RDD_CORE_MAIN
                ));

    if (!recovered) begin
      // the request is dropped and the pair stays halted
      wait_cycles(40);
      if (st_busy || stc_cmp_inject != '0) fail({name, ": request kept after the pair failed"});
      $display("tb_rbk_stc: %s: uncorrectable in L %0d, request dropped", name, first_lead);
      return;
    end

    // the recovery resumes, halt rises again, and the test starts by the same rule
    guard = 0;
    while (!rbk_resume && guard < 300) begin
      if (stc_cmp_inject != '0) fail({name, ": injection before the recovery resumed"});
      @(negedge clk);
      guard++;
    end
    @(negedge clk);
    while (acks_cycle < 0 && guard < 400) begin
      if (stc_cmp_inject != '0) fail({name, ": injection before the halt after the recovery"});
      @(negedge clk);
      guard++;
    end
    if (guard >= 300) begin
      fail({name, ": no recovery resumed"});
      return;
    end
    lead = acks_cycle + 3;
    active_rise = -1;
    injection = -1;
    while (!stc_st_end && cycle < lead + 300) begin
      if (stc_st_active && active_rise < 0) active_rise = cycle;
      if (stc_cmp_inject != '0 && injection < 0) injection = cycle;
      @(negedge clk);
    end
    expect_eq({name, ": mask up in L+1 of the restarted test"}, active_rise, lead + 1);
    expect_eq({name, ": first injection of the restarted test"}, injection, lead + 2);
    wait_cycles(2);
    if (!st_done || !st_pass) fail({name, ": self-test after the recovery did not pass"});
    expect_eq({name, ": nothing counted by the self-test"}, err_cnt_mismatch, 1 + 32'(lead_too));
    if (overlaps != 0) fail({name, ": self-test active beside its recovery"});
    $display("tb_rbk_stc: %s: %0s in L %0d, test restarted with L %0d", name,
             resync ? "resynchronization" : "rollback", first_lead, lead);
  endtask

  // A requested self-test while the main core stays one record out of step, with a recovery
  // target, and a difference in the main core's copy classified in W+classified (none when
  // negative). The hold reaches its bound and halts inside the instruction. Exactly one rollback
  // runs, the self-test's own or the one the difference starts, and the test passes after it.
  task automatic run_bound(input int classified);
    int w;
    int starts[$];
    int requests[$];
    bit ended;
    string name;

    do_reset();
    name = (classified < 0) ? "bound without a difference" :
        $sformatf("bound with a difference classified in W+%0d", classified);
    core_run = 1'b1;
    core_skew = 1'b1;
    wait_cycles(2);
    core_skew = 1'b0;
    wait_cycles(10);
    if (!main_mid_q) fail({name, ": main core not out of step"});
    w = cycle - 1;
    st_request = 1'b1;
    fault_core = RDD_CORE_MAIN;
    @(negedge clk);
    st_request = 1'b0;
    ended = 0;
    while (cycle < w + 400 && !ended) begin
      if (err_rollback_start) starts.push_back(cycle - w);
      if (stc_st_rollback) requests.push_back(cycle - w);
      ended = stc_st_end;
      fault_flags = (cycle == w + classified) ? 7'b000_0001 : '0;
      @(negedge clk);
    end
    fault_flags = '0;
    core_run = 1'b0;
    wait_cycles(4);

    if (starts.size() != 1)
      fail($sformatf(
           "%s: %0d rollback starts, the first in W+%0d",
           name,
           starts.size(),
           (starts.size() != 0) ? starts[0] : -1
           ));
    if (classified < 0) begin
      if (requests.size() != 1) fail($sformatf("%s: %0d rollback requests", name, requests.size()));
    end else begin
      if (starts.size() != 0 && starts[0] != classified + 1)
        fail($sformatf("%s: rollback started in W+%0d", name, starts[0]));
      if (requests.size() != 0)
        fail($sformatf("%s: rollback requested in W+%0d", name, requests[0]));
    end
    expect_eq({name, ": rollbacks counted"}, err_cnt_rollback, 1);
    expect_eq({name, ": mismatches counted"}, err_cnt_mismatch, 32'(classified >= 0));
    if (!ended || !st_done || !st_pass) fail({name, ": self-test did not pass"});
    $display("tb_rbk_stc: %s: rollback in W+%0d, %0d requested by the self-test", name,
             (starts.size() != 0) ? starts[0] : -1, requests.size());
  endtask

  // The same core with no recovery target. The hold ends after its last release, and the
  // request is dropped in W+14: ready is high at the main port in W+4, W+7, W+10 and W+13 and
  // from W+16 on, st_busy and st_done fall in W+15, and nothing halts or rolls back.
  task automatic run_drop();
    int w;
    int busy_fall;
    int done_fall;
    bit started;
    string ready;
    string name;

    do_reset();
    target_ok = 1'b0;
    name = "drop without a target";
    core_run = 1'b1;
    core_skew = 1'b1;
    wait_cycles(2);
    core_skew = 1'b0;
    wait_cycles(10);
    if (!main_mid_q) fail({name, ": main core not out of step"});
    if (!st_done) fail({name, ": no self-test result before the request"});
    w = cycle - 1;
    st_request = 1'b1;
    @(negedge clk);
    st_request = 1'b0;
    busy_fall = -1;
    done_fall = -1;
    started = 0;
    ready = "";
    while (cycle < w + 60) begin
      if (!st_busy && busy_fall < 0) busy_fall = cycle - w;
      if (!st_done && done_fall < 0) done_fall = cycle - w;
      if (port_ready && cycle < w + 16) ready = {ready, $sformatf(" W+%0d", cycle - w)};
      if (!port_ready && cycle >= w + 16) ready = {ready, $sformatf(" low in W+%0d", cycle - w)};
      started |= stc_st_halt || rbk_halt_req || err_rollback_start || stc_st_rollback ||
          stc_st_active;
      @(negedge clk);
    end
    core_run = 1'b0;
    wait_cycles(4);

    if (ready != " W+4 W+7 W+10 W+13")
      fail($sformatf("%s: ready at the main port high in%s", name, ready));
    if (busy_fall != 15 || done_fall != 15)
      fail($sformatf("%s: st_busy fell in W+%0d and st_done in W+%0d", name, busy_fall, done_fall));
    if (started) fail({name, ": a halt, rollback or test followed the drop"});
    expect_eq({name, ": rollbacks counted"}, err_cnt_rollback, 0);
    expect_eq({name, ": mismatches counted"}, err_cnt_mismatch, 0);
    if (err_uncorr || fault_recovered != RDD_RAIL_OFF || fault_uncorr != RDD_RAIL_OFF)
      fail({name, ": fault outputs changed"});
    $display("tb_rbk_stc: %s: st_done fell in W+%0d", name, done_fall);
  endtask

  initial begin
    bit raced;
    int races;
    races = 0;
    for (int offset = 0; offset < 16; offset++) begin
      run_offset(offset, 1'b1, raced);
      races += raced;
      run_offset(offset, 1'b0, raced);
    end
    if (races == 0) fail("no offset started a rollback while the halted pair waited for the test");
    if (waited_halts == 0) fail("no self-test waited for a rollback's resume");

    // every group and the signature path, in every core's copy
    for (int core = 0; core < RDD_CORES; core++) begin
      for (int source = 0; source < RDD_CMP_GROUPS; source++)
      run_lead(source, RDD_CORE_W'((core + 1) % RDD_CORES), 1'b0);
      run_lead(RDD_SRC_SIG, RDD_CORE_W'((core + 1) % RDD_CORES), 1'b0);
    end
    run_lead(RDD_GRP_AR, RDD_CORE_MAIN, 1'b1);
    run_lead(RDD_SRC_SIG, RDD_CORE_MAIN, 1'b1);
    run_lead(RDD_GRP_W, RDD_CORE_CHK, 1'b1);


    // bounded hold with a target: the self-test's own rollback alone, then a difference whose
    // rollback starts in W+12 to W+15, around the bound's halt in W+14
    run_bound(-1);
    for (int at = 11; at <= 14; at++) run_bound(at);
    run_drop();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #400000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
