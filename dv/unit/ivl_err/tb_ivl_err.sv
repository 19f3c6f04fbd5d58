// rdd_ivl and rdd_err together: the repeated-target rule across many target moves
`timescale 1ns / 1ps

module tb_ivl_err;

  `include "rdd_defs.vh"

  localparam int TW = RDD_TAG_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus
  logic [2*RDD_REC_W-1:0] rec_r1;
  logic sig_cmp_valid;
  logic sig_cmp_mismatch;
  logic [TW-1:0] sig_cmp_tag;
  logic [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  logic halt;
  logic rbk_discard;
  logic rbk_busy;
  logic rbk_window;
  logic rbk_halted;
  logic rbk_done;

  // Interval controller outputs
  wire [1:0] ivl_close_r2;
  wire [TW-1:0] ivl_close_tag_r2;
  wire [RDD_CKPT_W-1:0] ivl_close_ckpt_r2;
  wire [1:0] ivl_alloc_r2;
  wire [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  wire [2*TW-1:0] ivl_lane_tag_r2;
  wire ivl_free_valid;
  wire [RDD_CKPTS-1:0] ivl_free_mask;
  wire ivl_commit_valid;
  wire [TW-1:0] ivl_commit_tag;
  wire ivl_target_valid;
  wire ivl_target_recoverable;
  wire [RDD_CKPT_W-1:0] ivl_target_ckpt;
  wire [TW-1:0] ivl_target_tag;
  wire [RDD_TARGET_ID_W-1:0] ivl_target_id;
  wire ivl_head_valid;
  wire [TW-1:0] ivl_head_tag;
  wire ivl_head_recoverable;
  wire [RDD_TARGET_ID_W-1:0] ivl_head_id;
  wire ivl_head_advance;
  wire ivl_discarded;
  wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  wire ivl_special_ok;
  wire ivl_victim_evt;
  wire ivl_close_evt;

  // Error unit outputs
  wire err_rollback_start;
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

  rdd_ivl u_ivl (
      .clk(clk),
      .rst_n(rst_n),
      .rbk_split_q(1'b0),
      .stg_main_rec_r1(rec_r1),
      .cfg_ivl_len(11'd1024),
      .cfg_idle_close(16'hFFFF),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(1'b0),
      .sig_cmp_tag(sig_cmp_tag),
      .rcm_short(1'b0),
      .cps_ckpt_complete({RDD_CKPTS{1'b1}}),
      .cps_live_complete(1'b1),
      .rcm_slot_ok(1'b1),
      .vsb_space_ok(1'b1),
      .rbk_halt_req(halt),
      .stg_main_halt(halt),
      .stg_read_held(1'b0),
      .err_freeze(err_freeze),
      .rbk_discard(rbk_discard),
      .rbk_done(rbk_done),
      .stc_st_active(1'b0),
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
      .stc_ret_hold(1'b0),
      .ivl_mid_instr()
  );

  rdd_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_mismatch_q(cmp_mismatch_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(1'b0),
      .sig_cmp_tag(sig_cmp_tag),
      .ivl_target_recoverable(ivl_target_recoverable),
      .ivl_target_tag(ivl_target_tag),
      .ivl_target_id(ivl_target_id),
      .ivl_head_valid(ivl_head_valid),
      .ivl_head_tag(ivl_head_tag),
      .ivl_head_recoverable(ivl_head_recoverable),
      .ivl_head_id(ivl_head_id),
      .ivl_head_advance(ivl_head_advance),
      .ivl_discarded(ivl_discarded),
      .ivl_victim_evt(ivl_victim_evt),
      .ivl_close_evt(ivl_close_evt),
      .rbk_discard(rbk_discard),
      .rbk_busy(rbk_busy),
      .rbk_window(rbk_window),
      .rbk_halted(rbk_halted),
      .rbk_halt_timeout(1'b0),
      .rbk_restore_timeout(1'b0),
      .rbk_done(rbk_done),
      .cps_rd_valid(1'b0),
      .cps_rd_pair({RDD_PAIR_W{1'b0}}),
      .cps_rd_sbe(2'b00),
      .cps_rd_dbe(2'b00),
      .rpl_mismatch(1'b0),
      .vsb_wr_err_valid(1'b0),
      .vsb_wr_err_addr({RDD_PADDR_W{1'b0}}),
      .vsb_wr_err_core(1'b0),
      .stc_st_active(1'b0),
      .stc_st_miss(1'b0),
      .stc_st_rollback(1'b0),
      .stc_st_halt(1'b0),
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

  // The error unit takes exactly the matches that move the target
  a_match_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_err.u_class.rdd_err_match == u_ivl.u_track.rdd_ivl_target_move);

  // Records

  function automatic logic [RDD_REC_W-1:0] alu_rec(input int index);
    logic [RDD_REC_W-1:0] word;
    word = '0;
    word[RDD_REC_VALID_BIT] = 1'b1;
    word[RDD_REC_DCLS_LSB+:2] = RDD_DST_INT;
    word[RDD_REC_DIDX_LSB+:5] = 5'(1 + index % 31);
    word[RDD_REC_VALUE_LSB+:64] = {$urandom, $urandom};
    word[RDD_REC_PC_LSB+:64] = 64'h8000_0000 + 64'(4 * index);
    return word;
  endfunction

  function automatic logic [RDD_REC_W-1:0] boundary_rec();
    logic [RDD_REC_W-1:0] word;
    word = '0;
    word[RDD_REC_VALID_BIT] = 1'b1;
    word[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY] = 1'b1;
    return word;
  endfunction

  // Compares and rollbacks, driven at the falling edge

  typedef struct {
    int due;
    logic [TW-1:0] tag;
  } compare_t;

  compare_t compares[$];
  int rollback_start;
  bit rollback_on;
  int starts_seen;
  int commits_seen;
  int fault_cycle;
  int commit_cycle;
  logic [TW-1:0] fault_match_tag;

  // A recoverable rollback as rdd_rbk runs it for a pair that acknowledges at once.
  // Halt rises with the start, the window closes in S+6 and the discard follows.
  localparam int WINDOW_END = 6;
  localparam int DONE_AT = 70;

  always @(negedge clk) begin
    sig_cmp_valid = 1'b0;
    sig_cmp_mismatch = 1'b0;
    sig_cmp_tag = '0;
    rbk_discard = 1'b0;
    rbk_done = 1'b0;
    cmp_mismatch_q = (cycle == fault_cycle) ? 7'b000_0001 : 7'b000_0000;
    if (!rst_n) begin
      compares.delete();
      rollback_on = 1'b0;
      halt = 1'b0;
      rbk_busy = 1'b0;
      rbk_window = 1'b0;
      rbk_halted = 1'b0;
    end else begin
      if (ivl_commit_valid) begin
        commits_seen++;
        commit_cycle = cycle;
      end

      // closes are compared three cycles after their r1 decision
      if (ivl_close_evt) compares.push_back('{due: cycle + 2, tag: ivl_close_tag_r2});
      if (compares.size() > 0 && compares[0].due <= cycle) begin
        compare_t next;
        next = compares.pop_front();
        if (!rbk_busy) begin
          sig_cmp_valid = 1'b1;
          sig_cmp_tag   = next.tag;
          if (cycle == fault_cycle) fault_match_tag = next.tag;
        end
      end

      if (err_rollback_start) begin
        starts_seen++;
        if (!rollback_on) begin
          rollback_on = 1'b1;
          rollback_start = cycle;
          halt = 1'b1;
        end
      end
      if (rollback_on) begin
        rbk_busy   = cycle > rollback_start;
        rbk_window = (cycle > rollback_start) && (cycle <= rollback_start + WINDOW_END);
        rbk_halted = cycle > rollback_start + WINDOW_END;
        if (cycle == rollback_start + WINDOW_END + 1) begin
          rbk_discard = 1'b1;
          compares.delete();
        end
        if (cycle == rollback_start + DONE_AT) rbk_done = 1'b1;
        if (cycle > rollback_start + DONE_AT) begin
          rollback_on = 1'b0;
          halt = 1'b0;
          rbk_busy = 1'b0;
          rbk_halted = 1'b0;
        end
      end
      if (err_uncorr) halt = 1'b1;
    end
  end

  // Helpers

  task automatic fail(input string what);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, what);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    rec_r1 = '0;
    fault_cycle = -1;
    wait_cycles(3);
    rst_n = 1'b1;
    commits_seen = 0;
    starts_seen = 0;
    wait_cycles(2);
  endtask

  // Closes one interval of one instruction and waits for its compare
  task automatic run_intervals(input int count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      rec_r1 = {boundary_rec(), alu_rec(i)};
      @(negedge clk);
      rec_r1 = '0;
    end
    wait_cycles(8);
    if (ivl_pending_cnt != 0) fail("intervals still pending after their compares");
  endtask

  task automatic wait_rollback_end();
    int guard = 0;
    while ((rollback_on || err_freeze) && guard < 200) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 200) fail("rollback did not end");
    wait_cycles(4);
  endtask

  // An output-compare mismatch of one cycle, classified two cycles later
  task automatic output_fault(output bit recovered, output bit uncorrectable);
    int starts_before;
    starts_before = starts_seen;
    fault_cycle   = cycle + 1;
    wait_cycles(5);
    recovered = starts_seen > starts_before;
    uncorrectable = err_uncorr;
  endtask

  // First rollback to the target after one interval, then `moves` further
  // intervals that each retire an instruction and move the target, then a
  // second fault. The second rollback's target is the first one's only when
  // no instruction was retired in between.
  task automatic run_case(input int moves);
    bit recovered;
    bit uncorrectable;
    int commits_before;
    logic [RDD_TARGET_ID_W-1:0] first_id;
    bit want_recovered;
    string outcome;

    do_reset();
    run_intervals(1);
    if (!ivl_target_recoverable) fail("no recoverable target after the first interval");

    first_id = ivl_target_id;
    output_fault(recovered, uncorrectable);
    if (!recovered || uncorrectable) fail("the first fault was not recovered");
    wait_rollback_end();

    commits_before = commits_seen;
    run_intervals(moves);
    if (commits_seen - commits_before != moves)
      fail($sformatf("%0d target moves for %0d intervals", commits_seen - commits_before, moves));

    output_fault(recovered, uncorrectable);
    want_recovered = moves > 0;
    outcome = uncorrectable ? "uncorrectable" : recovered ? "recovered" : "not classified";
    $display("tb_ivl_err: %0d target moves, target id %0d then %0d, second fault %s", moves,
             first_id, ivl_target_id, outcome);
    if (want_recovered && (!recovered || uncorrectable)) begin
      fail($sformatf(
           "second fault after %0d target moves classed uncorrectable, last record %h",
           moves,
           err_last_info
           ));
    end
    if (!want_recovered && (!uncorrectable || recovered))
      fail("second fault on the same target was not uncorrectable");
    if (!want_recovered && err_last_info[12:8] != RDD_SRC_REPEAT)
      fail($sformatf("repeat record source %0d", err_last_info[12:8]));
  endtask

  // An output mismatch classified in the cycle in which a match moves the target.
  // The rollback restores the moved target, so a second fault before any
  // further instruction retires is a rollback to the same target.
  task automatic run_match_at_fault();
    bit recovered;
    bit uncorrectable;
    logic [RDD_TARGET_ID_W-1:0] first_id;
    string outcome;

    do_reset();
    run_intervals(1);
    first_id = ivl_target_id;

    // the compare of this interval is driven three cycles after its records
    @(negedge clk);
    rec_r1 = {boundary_rec(), alu_rec(7)};
    fault_cycle = cycle + 3;
    @(negedge clk);
    rec_r1 = '0;
    wait_cycles(4);
    recovered = starts_seen > 0;
    if (!recovered || err_uncorr) fail("the fault next to the match was not recovered");
    if (ivl_target_id == first_id) fail("the match in the fault cycle did not move the target");
    if (commit_cycle != rollback_start)
      fail($sformatf("target moved in %0d, rollback started in %0d", commit_cycle, rollback_start));
    // the record carries the tag of the interval that matched beside the fault
    if (err_last_info[16+:TW] != fault_match_tag)
      fail($sformatf("record tag %0d, matched interval %0d", err_last_info[16+:TW], fault_match_tag
           ));
    wait_rollback_end();
    $display("tb_ivl_err: match in the fault cycle, target id %0d before it, %0d restored",
             first_id, ivl_target_id);

    output_fault(recovered, uncorrectable);
    outcome = uncorrectable ? "uncorrectable" : recovered ? "recovered" : "not classified";
    $display("tb_ivl_err: second fault on the restored target %s, last record %h", outcome,
             err_last_info);
    if (!uncorrectable || recovered)
      fail("second fault on the target of the previous rollback was not uncorrectable");
  endtask

  // An output mismatch classified in the cycle in which the first match after
  // reset gives the pair its first target. The match counts first, so the
  // fault is recovered to that target instead of uncorrectable for want of one.
  task automatic run_first_match_at_fault();
    do_reset();
    if (ivl_target_recoverable) fail("a recoverable target before any match");
    @(negedge clk);
    rec_r1 = {boundary_rec(), alu_rec(3)};
    fault_cycle = cycle + 3;
    @(negedge clk);
    rec_r1 = '0;
    wait_cycles(4);
    $display("tb_ivl_err: first match in the fault cycle, %s, last record %h",
             err_uncorr ? "uncorrectable" : starts_seen > 0 ? "recovered" : "not classified",
             err_last_info);
    if (starts_seen == 0 || err_uncorr) fail("the fault beside the first match was not recovered");
    if (commit_cycle != rollback_start)
      fail($sformatf("target moved in %0d, rollback started in %0d", commit_cycle, rollback_start));
    wait_rollback_end();
  endtask

  initial begin
    if (RDD_TARGET_ID_W != 8) $display("tb_ivl_err: target id is %0d bits", RDD_TARGET_ID_W);
    run_case(0);
    run_case(1);
    run_case(255);
    // The target id is RDD_TARGET_ID_W bits wide and wraps after this many moves.
    run_case(1 << RDD_TARGET_ID_W);
    run_match_at_fault();
    run_first_match_at_fault();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
