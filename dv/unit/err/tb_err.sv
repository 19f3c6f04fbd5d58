// Unit test of error classification, fault outputs, records and counters
`timescale 1ns / 1ps

module tb_err;

  `include "rdd_defs.vh"

  logic clk;
  logic rst_n;
  int cyc;
  int errors;

  // DUT inputs
  logic [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  logic sig_cmp_valid;
  logic sig_cmp_mismatch;
  logic sig_cmp_test;
  logic [RDD_TAG_W-1:0] sig_cmp_tag;
  logic ivl_target_recoverable;
  logic [RDD_TAG_W-1:0] ivl_target_tag;
  logic [RDD_TARGET_ID_W-1:0] ivl_target_id;
  logic ivl_head_valid;
  logic [RDD_TAG_W-1:0] ivl_head_tag;
  logic ivl_head_recoverable;
  logic [RDD_TARGET_ID_W-1:0] ivl_head_id;
  logic ivl_head_advance;
  logic ivl_discarded;
  logic ivl_victim_evt;
  logic ivl_close_evt;
  logic rbk_discard;
  logic rbk_busy;
  logic rbk_window;
  logic rbk_halted;
  logic rbk_halt_timeout;
  logic rbk_restore_timeout;
  logic rbk_done;
  logic cps_rd_valid;
  logic [RDD_PAIR_W-1:0] cps_rd_pair;
  logic [1:0] cps_rd_sbe;
  logic [1:0] cps_rd_dbe;
  logic rpl_mismatch;
  logic vsb_wr_err_valid;
  logic [RDD_PADDR_W-1:0] vsb_wr_err_addr;
  logic stc_st_active;
  logic stc_st_miss;
  logic stc_st_rollback;
  logic [3:0] stc_fault_clear;
  logic [7:0] cfg_esc_count;
  logic [31:0] cfg_esc_window;
  logic [3:0] cfg_irq_en;

  // DUT outputs
  wire err_rollback_start;
  wire err_uncorr;
  wire err_freeze;
  wire [3:0] err_fault_status;
  wire [31:0] err_first_info;
  wire [RDD_PADDR_W-1:0] err_first_addr;
  wire [31:0] err_last_info;
  wire [RDD_PADDR_W-1:0] err_last_addr;
  wire [31:0] err_cnt[7];
  wire [1:0] fault_recovered;
  wire [1:0] fault_uncorr;
  wire [1:0] fault_latent;
  wire fault_irq;

  localparam int C_ROLLBACK = 0;
  localparam int C_MISMATCH = 1;
  localparam int C_AFTER = 2;
  localparam int C_LATENT = 3;
  localparam int C_WRERR = 4;
  localparam int C_VICTIM = 5;
  localparam int C_CLOSE = 6;

  rdd_err dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_mismatch_q(cmp_mismatch_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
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
      .rbk_halt_timeout(rbk_halt_timeout),
      .rbk_restore_timeout(rbk_restore_timeout),
      .rbk_done(rbk_done),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_sbe(cps_rd_sbe),
      .cps_rd_dbe(cps_rd_dbe),
      .rpl_mismatch(rpl_mismatch),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr),
      .vsb_wr_err_core(1'b0),
      .stc_st_active(stc_st_active),
      .stc_st_miss(stc_st_miss),
      .stc_st_rollback(stc_st_rollback),
      .stc_st_halt(1'b0),
      .stc_st_busy(1'b0),
      .stc_switch_irq(1'b0),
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
      .err_cnt_rollback(err_cnt[C_ROLLBACK]),
      .err_cnt_mismatch(err_cnt[C_MISMATCH]),
      .err_cnt_after(err_cnt[C_AFTER]),
      .err_cnt_latent(err_cnt[C_LATENT]),
      .err_cnt_wrerr(err_cnt[C_WRERR]),
      .err_cnt_victim(err_cnt[C_VICTIM]),
      .err_cnt_close(err_cnt[C_CLOSE]),
      .fault_recovered(fault_recovered),
      .fault_uncorr(fault_uncorr),
      .fault_latent(fault_latent),
      .fault_irq(fault_irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The unit leaves reset one clock after rst_n rises, through its own reset stage
  logic unit_rst_n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) unit_rst_n <= 1'b0;
    else unit_rst_n <= 1'b1;
  end

  // Sequencer stand-in: busy from the cycle after the start for busy_len
  // cycles, the window for window_len of them, the discard in the cycle after
  // the window and done in the last one
  int busy_len;
  int window_len;
  int rollback_age;
  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      rollback_age <= 0;
      rbk_busy <= 1'b0;
      rbk_window <= 1'b0;
      rbk_discard <= 1'b0;
      rbk_done <= 1'b0;
    end else begin
      int age;
      age = err_uncorr ? 0 : err_rollback_start ? 1 :
          (rollback_age > 0 && rollback_age < busy_len) ? rollback_age + 1 : 0;
      rollback_age <= age;
      rbk_busy <= age > 0;
      rbk_window <= age > 0 && age <= window_len;
      rbk_discard <= age == window_len + 1;
      rbk_done <= age > 0 && age == busy_len;
    end
  end

  // Interval controller stand-in: compares count again from the discard on
  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) ivl_discarded <= 1'b0;
    else if (rbk_discard) ivl_discarded <= 1'b1;
    else if (!err_freeze) ivl_discarded <= 1'b0;
  end

  // Reference model
  typedef struct packed {
    bit valid;
    bit first;
    bit [31:0] info;
    bit [RDD_PADDR_W-1:0] addr;
  } event_t;

  bit m_start;
  bit m_uncorr;
  bit m_st_prev;
  bit m_freeze;
  bit [3:0] m_status;
  bit m_irq;
  bit m_last_id_valid;
  bit [RDD_TARGET_ID_W-1:0] m_last_id;
  bit m_esc_valid;
  longint m_esc_from;
  int m_esc_count;
  event_t m_pending;
  bit [31:0] m_inc_pending[7];
  bit m_first_valid;
  bit [31:0] m_first_info;
  bit [RDD_PADDR_W-1:0] m_first_addr;
  bit [31:0] m_last_info;
  bit [RDD_PADDR_W-1:0] m_last_addr;
  bit [31:0] m_cnt[7];

  function automatic [31:0] info(input bit [3:0] cls, input bit [4:0] src, input int tag);
    return {12'd0, 4'(tag), 3'd0, src, 4'd0, cls};
  endfunction

  function automatic [1:0] rail(input bit on);
    return on ? RDD_RAIL_ON : RDD_RAIL_OFF;
  endfunction

  task automatic model_reset();
    m_start = 0;
    m_uncorr = 0;
    m_st_prev = 0;
    m_freeze = 0;
    m_status = 0;
    m_irq = 0;
    m_last_id_valid = 0;
    m_last_id = 0;
    m_esc_valid = 0;
    m_esc_from = 0;
    m_esc_count = 0;
    m_pending = '0;
    m_first_valid = 0;
    m_first_info = 0;
    m_first_addr = 0;
    m_last_info = 0;
    m_last_addr = 0;
    for (int i = 0; i < 7; i++) begin
      m_cnt[i] = 0;
      m_inc_pending[i] = 0;
    end
  endtask

  int seen_match_first;

  task automatic model_step();
    bit mm, st_masked, in_window, in_rollback, repeat_hit, esc_open, escalate;
    bit other_unc, rec, unc, after, dbe, sbe, latent, st_rollback;
    bit match, moved, target_recoverable;
    int new_count, det_src, det_tag, lane, target_tag;
    bit [RDD_TARGET_ID_W-1:0] target_id;
    bit [3:0] cls;
    bit [4:0] unc_src;
    event_t ev;
    bit [3:0] status_next;

    // records and counters take the event of the cycle before
    if (m_pending.valid) begin
      m_last_info = m_pending.info;
      m_last_addr = m_pending.addr;
    end
    if (m_pending.first && !m_first_valid) begin
      m_first_valid = 1;
      m_first_info  = m_pending.info;
      m_first_addr  = m_pending.addr;
    end
    for (int i = 0; i < 7; i++) begin
      longint sum;
      sum = longint'(m_cnt[i]) + longint'(m_inc_pending[i]);
      m_cnt[i] = (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
    end

    // A match of the oldest pending interval in this cycle counts before the
    // classification. Compares count while nothing is frozen, and again once the
    // rollback has discarded.
    match = sig_cmp_valid && !sig_cmp_test && !sig_cmp_mismatch && ivl_head_valid &&
        sig_cmp_tag == ivl_head_tag && !(m_freeze && !ivl_discarded) && !stc_st_active &&
        !rbk_discard;
    target_recoverable = match ? ivl_head_recoverable : ivl_target_recoverable;
    target_tag = match ? ivl_head_tag : ivl_target_tag;
    target_id = match ? ivl_head_id : ivl_target_id;

    // classification of this cycle
    // The first self-test cycle is given back, and so classified, when a recovery has just
    // started or the pair is uncorrectable
    st_masked = stc_st_active && !(!m_st_prev && (m_start || m_uncorr));
    mm = ((|cmp_mismatch_q) || (sig_cmp_valid && sig_cmp_mismatch && !sig_cmp_test)) && !st_masked;
    if (mm && match) seen_match_first++;
    det_src = RDD_SRC_SIG;
    det_tag = sig_cmp_tag;
    for (int g = RDD_CMP_GROUPS - 1; g >= 0; g--)
      if (cmp_mismatch_q[g]) begin
        det_src = g;
        det_tag = target_tag;
      end
    in_window = rbk_window || m_start;
    in_rollback = rbk_busy || m_start;
    // a target that has moved on is never the same again, even if its id wraps back
    moved = ivl_target_id != m_last_id || (match && ivl_head_advance);
    if (moved) m_last_id_valid = 0;
    repeat_hit = m_last_id_valid;
    esc_open = m_esc_valid && (longint'(cyc) - m_esc_from) < longint'(cfg_esc_window);
    new_count = esc_open ? m_esc_count + 1 : 1;
    escalate = cfg_esc_count != 0 && new_count >= cfg_esc_count;
    cls = RDD_CLS_NONE;
    unc_src = 5'(det_src);
    if (mm) begin
      if (m_uncorr) cls = RDD_CLS_UNCORR;
      else if (in_window) cls = RDD_CLS_AFTER;
      else if (in_rollback) cls = RDD_CLS_UNCORR;
      else if (!target_recoverable) begin
        cls = RDD_CLS_UNCORR;
        unc_src = RDD_SRC_NO_TARGET;
      end else if (repeat_hit) begin
        cls = RDD_CLS_UNCORR;
        unc_src = RDD_SRC_REPEAT;
      end else if (escalate) begin
        cls = RDD_CLS_UNCORR;
        unc_src = RDD_SRC_ESCALATE;
      end else cls = RDD_CLS_RECOVERED;
    end
    dbe = cps_rd_valid && |cps_rd_dbe;
    sbe = cps_rd_valid && |cps_rd_sbe;
    other_unc = rbk_halt_timeout || rbk_restore_timeout || dbe || rpl_mismatch;
    rec = cls == RDD_CLS_RECOVERED && !other_unc;
    unc = cls == RDD_CLS_UNCORR || other_unc;
    after = cls == RDD_CLS_AFTER;
    latent = sbe || stc_st_miss;
    lane = dbe ? (cps_rd_dbe[0] ? 0 : 1) : (cps_rd_sbe[0] ? 0 : 1);

    // A requested self-test halted inside an instruction asks for a rollback to the target in
    // its start cycle. Every other event of the cycle wins. The rollback is only counted: no
    // record, no status bit, no escalation step and no repeat memory.
    st_rollback = stc_st_rollback && !m_uncorr && !unc && !rec && !in_rollback &&
        target_recoverable;

    ev = '0;
    ev.valid = 1;
    ev.first = 1;
    if (cls == RDD_CLS_UNCORR) ev.info = info(RDD_CLS_UNCORR, unc_src, det_tag);
    else if (rbk_halt_timeout) ev.info = info(RDD_CLS_UNCORR, RDD_SRC_HALT_TO, target_tag);
    else if (rbk_restore_timeout) ev.info = info(RDD_CLS_UNCORR, RDD_SRC_RESTORE_TO, target_tag);
    else if (dbe) begin
      ev.info = info(RDD_CLS_UNCORR, RDD_SRC_SECDED_DB, target_tag);
      ev.addr = 2 * cps_rd_pair + lane;
    end else if (rpl_mismatch) ev.info = info(RDD_CLS_UNCORR, RDD_SRC_REPLAY, target_tag);
    else if (rec) ev.info = info(RDD_CLS_RECOVERED, 5'(det_src), det_tag);
    else if (after) ev.info = info(RDD_CLS_AFTER, 5'(det_src), det_tag);
    else if (sbe) begin
      ev.info = info(RDD_CLS_LATENT, RDD_SRC_SECDED_SB, target_tag);
      ev.addr = 2 * cps_rd_pair + lane;
    end else if (vsb_wr_err_valid) begin
      ev.info = info(RDD_CLS_WRERR, RDD_SRC_WRERR, 0);
      ev.addr = vsb_wr_err_addr;
    end else if (stc_st_miss) begin
      ev.info  = info(RDD_CLS_LATENT, RDD_SRC_SELFTEST, target_tag);
      ev.first = 0;
    end else ev = '0;
    m_pending = ev;

    m_inc_pending[C_ROLLBACK] = rec || st_rollback;
    m_inc_pending[C_MISMATCH] = mm;
    m_inc_pending[C_AFTER] = after;
    m_inc_pending[C_LATENT] = 32'(sbe) + 32'(stc_st_miss);
    m_inc_pending[C_WRERR] = vsb_wr_err_valid;
    m_inc_pending[C_VICTIM] = ivl_victim_evt;
    m_inc_pending[C_CLOSE] = ivl_close_evt;

    if (rec) begin
      m_last_id_valid = 1;
      m_last_id = target_id;
      if (esc_open) m_esc_count = (m_esc_count < 255) ? m_esc_count + 1 : 255;
      else begin
        m_esc_count = 1;
        m_esc_valid = 1;
        m_esc_from  = cyc;
      end
    end

    status_next = (m_status & ~stc_fault_clear) | {vsb_wr_err_valid, latent, unc, rec};
    m_freeze = rec || st_rollback || unc || m_uncorr || (m_freeze && !rbk_done);
    m_uncorr = m_uncorr || unc;
    m_start = rec || st_rollback;
    m_st_prev = stc_st_active;
    m_status = status_next;
    m_irq = |(status_next & cfg_irq_en);
  endtask

  // Compare every cycle, then step the model
  always @(posedge clk) begin
    if (!unit_rst_n) model_reset();
    else begin
      if (err_rollback_start !== m_start)
        mismatch("err_rollback_start", err_rollback_start, m_start);
      if (err_uncorr !== m_uncorr) mismatch("err_uncorr", err_uncorr, m_uncorr);
      if (err_freeze !== m_freeze) mismatch("err_freeze", err_freeze, m_freeze);
      if (err_fault_status !== m_status) mismatch("err_fault_status", err_fault_status, m_status);
      if (fault_recovered !== rail(m_status[RDD_FAULT_RECOVERED]))
        mismatch("fault_recovered", fault_recovered, rail(m_status[RDD_FAULT_RECOVERED]));
      if (fault_uncorr !== rail(m_status[RDD_FAULT_UNCORR]))
        mismatch("fault_uncorr", fault_uncorr, rail(m_status[RDD_FAULT_UNCORR]));
      if (fault_latent !== rail(m_status[RDD_FAULT_LATENT]))
        mismatch("fault_latent", fault_latent, rail(m_status[RDD_FAULT_LATENT]));
      if (fault_irq !== m_irq) mismatch("fault_irq", fault_irq, m_irq);
      if (err_first_info !== m_first_info) mismatch("err_first_info", err_first_info, m_first_info);
      if (err_first_addr !== m_first_addr) mismatch("err_first_addr", err_first_addr, m_first_addr);
      if (err_last_info !== m_last_info) mismatch("err_last_info", err_last_info, m_last_info);
      if (err_last_addr !== m_last_addr) mismatch("err_last_addr", err_last_addr, m_last_addr);
      for (int i = 0; i < 7; i++)
      if (err_cnt[i] !== m_cnt[i]) mismatch($sformatf("counter %0d", i), err_cnt[i], m_cnt[i]);
      model_step();
    end
    cyc <= cyc + 1;
  end

  task automatic mismatch(input string name, input logic [63:0] got, input logic [63:0] want);
    errors++;
    $error("cycle %0d: %s is %h, model says %h", cyc, name, got, want);
  endtask

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endtask

  // Stimulus
  task automatic tick(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic quiet();
    cmp_mismatch_q = '0;
    sig_cmp_valid = 0;
    sig_cmp_mismatch = 0;
    sig_cmp_test = 0;
    ivl_victim_evt = 0;
    ivl_close_evt = 0;
    rbk_halt_timeout = 0;
    rbk_restore_timeout = 0;
    cps_rd_valid = 0;
    cps_rd_sbe = 0;
    cps_rd_dbe = 0;
    rpl_mismatch = 0;
    vsb_wr_err_valid = 0;
    stc_st_miss = 0;
    stc_st_rollback = 0;
    stc_fault_clear = 0;
  endtask

  task automatic do_reset();
    rst_n = 0;
    quiet();
    stc_st_active = 0;
    rbk_halted = 0;
    ivl_target_tag = 5;
    ivl_head_valid = 0;
    tick(2);
    rst_n = 1;
    tick(2);
  endtask

  // One cycle of compare mismatch flags, as rdd_cmp registers them in T+2
  task automatic cmp_pulse(input int group);
    cmp_mismatch_q = 1 << group;
    tick(1);
    cmp_mismatch_q = '0;
  endtask

  task automatic sig_pulse(input int tag, input bit test);
    sig_cmp_valid = 1;
    sig_cmp_mismatch = 1;
    sig_cmp_test = test;
    sig_cmp_tag = tag;
    tick(1);
    sig_cmp_valid = 0;
    sig_cmp_mismatch = 0;
    sig_cmp_test = 0;
  endtask

  task automatic expect_eq(input string name, input logic [63:0] got, input logic [63:0] want);
    if (got !== want) begin
      errors++;
      $error("cycle %0d: %s is %h, expected %h", cyc, name, got, want);
    end
  endtask

  // A match of the oldest pending interval in the cycle of a compare mismatch
  task automatic cmp_with_match(input int group, input int tag);
    cmp_mismatch_q = 1 << group;
    sig_cmp_valid = 1;
    sig_cmp_mismatch = 0;
    sig_cmp_tag = tag;
    tick(1);
    cmp_mismatch_q = '0;
    sig_cmp_valid  = 0;
  endtask

  task automatic set_head(input bit valid, input int tag, input bit recoverable, input bit advance);
    ivl_head_valid = valid;
    ivl_head_tag = tag;
    ivl_head_recoverable = recoverable;
    ivl_head_advance = advance;
    ivl_head_id = ivl_target_id + 8'(advance);
  endtask

  // The target moves to the head, as rdd_ivl does after a match
  task automatic follow_head();
    ivl_target_recoverable = ivl_head_recoverable;
    ivl_target_tag = ivl_head_tag;
    ivl_target_id = ivl_head_id;
    ivl_head_valid = 0;
  endtask

  task automatic wait_rollback_end();
    while (rbk_busy || err_rollback_start) tick(1);
    tick(2);
  endtask

  // Scenarios
  task automatic test_reset_values();
    expect_eq("recovered rail", fault_recovered, RDD_RAIL_OFF);
    expect_eq("uncorr rail", fault_uncorr, RDD_RAIL_OFF);
    expect_eq("latent rail", fault_latent, RDD_RAIL_OFF);
    expect_eq("status", err_fault_status, 0);
    expect_eq("first record", err_first_info, 0);
  endtask

  // Output mismatch: flags in T+2, fault outputs and rollback start in T+3
  task automatic test_recovered_timing();
    int t2;
    ivl_target_recoverable = 1;
    ivl_target_tag = 5;
    ivl_target_id = 8'h11;
    t2 = cyc;
    cmp_mismatch_q = 1 << RDD_GRP_W;
    #1;
    expect_eq("start in T+2", err_rollback_start, 0);
    expect_eq("recovered rail in T+2", fault_recovered, RDD_RAIL_OFF);
    tick(1);
    cmp_mismatch_q = '0;
    expect_eq("start in T+3", err_rollback_start, 1);
    expect_eq("recovered rail in T+3", fault_recovered, RDD_RAIL_ON);
    expect_eq("freeze in T+3", err_freeze, 1);
    expect_eq("uncorr in T+3", err_uncorr, 0);
    tick(1);
    expect_eq("start pulse", err_rollback_start, 0);
    expect_eq("last record", err_last_info, info(RDD_CLS_RECOVERED, RDD_SRC_CMP_W, 5));
    expect_eq("first record", err_first_info, info(RDD_CLS_RECOVERED, RDD_SRC_CMP_W, 5));
    expect_eq("rollbacks", err_cnt[C_ROLLBACK], 1);
    expect_eq("mismatches", err_cnt[C_MISMATCH], 1);
    wait_rollback_end();
    expect_eq("freeze after done", err_freeze, 0);
    if (cyc - t2 < busy_len) fail("rollback stand-in ended early");
  endtask

  task automatic test_signature_recovered();
    ivl_target_id = 8'h12;
    sig_pulse(3, 0);
    expect_eq("start from signature", err_rollback_start, 1);
    tick(1);
    expect_eq("signature record", err_last_info, info(RDD_CLS_RECOVERED, RDD_SRC_SIG, 3));
    wait_rollback_end();
  endtask

  // Mismatches in the start cycle and the window are after-effects
  task automatic test_after_effects();
    ivl_target_id = 8'h13;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("start", err_rollback_start, 1);
    cmp_pulse(RDD_GRP_RET);
    expect_eq("no second start", err_rollback_start, 0);
    tick(2);
    sig_pulse(2, 0);
    cmp_pulse(RDD_GRP_ACK);
    tick(1);
    expect_eq("after-effect record", err_last_info, info(RDD_CLS_AFTER, RDD_SRC_CMP_ACK, 5));
    expect_eq("after-effects", err_cnt[C_AFTER], 3);
    expect_eq("no uncorr in window", err_uncorr, 0);
    wait_rollback_end();
  endtask

  task automatic test_recovery_sequence();
    test_recovered_timing();
    test_signature_recovered();
    test_after_effects();
  endtask

  // Mismatch once both cores have acknowledged halt
  task automatic test_after_acks();
    ivl_target_id = 8'h21;
    cmp_pulse(RDD_GRP_AW);
    while (rbk_window || err_rollback_start) tick(1);
    tick(1);
    expect_eq("busy without window", rbk_busy && !rbk_window, 1);
    cmp_pulse(RDD_GRP_RESP);
    expect_eq("uncorr after both acks", err_uncorr, 1);
    expect_eq("uncorr rail", fault_uncorr, RDD_RAIL_ON);
    tick(1);
    expect_eq("uncorr record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_CMP_RESP, 5));
    tick(20);
    expect_eq("uncorr sticky", err_uncorr, 1);
    expect_eq("freeze held", err_freeze, 1);
  endtask

  task automatic test_no_target();
    ivl_target_recoverable = 0;
    sig_pulse(6, 0);
    expect_eq("no target start", err_rollback_start, 0);
    expect_eq("no target uncorr", err_uncorr, 1);
    tick(1);
    expect_eq("no target record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_NO_TARGET, 6));
    ivl_target_recoverable = 1;
  endtask

  task automatic test_repeat();
    ivl_target_id = 8'h31;
    cmp_pulse(RDD_GRP_W);
    wait_rollback_end();
    ivl_target_id = 8'h32;
    cmp_pulse(RDD_GRP_W);
    expect_eq("new target recovers", err_rollback_start, 1);
    wait_rollback_end();
    cmp_pulse(RDD_GRP_INV);
    expect_eq("repeat start", err_rollback_start, 0);
    expect_eq("repeat uncorr", err_uncorr, 1);
    tick(1);
    expect_eq("repeat record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_REPEAT, 5));
  endtask

  // Escalation: with count 3, the third rollback in the window is uncorrectable
  task automatic test_escalation_count();
    cfg_esc_count  = 3;
    cfg_esc_window = 1000;
    tick(2);
    for (int i = 0; i < 3; i++) begin
      ivl_target_id = 8'h40 + i;
      cmp_pulse(RDD_GRP_AR);
      if (i < 2) begin
        expect_eq("rollback in window", err_rollback_start, 1);
        wait_rollback_end();
      end else begin
        expect_eq("escalation start", err_rollback_start, 0);
        expect_eq("escalation uncorr", err_uncorr, 1);
        tick(1);
        expect_eq("escalation record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_ESCALATE, 5));
        expect_eq("rollback count", err_cnt[C_ROLLBACK], 2);
      end
    end
  endtask

  // A count of one escalates the first rollback
  task automatic test_escalation_one();
    cfg_esc_count  = 1;
    cfg_esc_window = 1000;
    tick(2);
    ivl_target_id = 8'h48;
    sig_pulse(4, 0);
    expect_eq("count one start", err_rollback_start, 0);
    expect_eq("count one uncorr", err_uncorr, 1);
    tick(1);
    expect_eq("count one record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_ESCALATE, 4));
  endtask

  // Window expiry: a rollback exactly cfg_esc_window cycles after the first starts afresh
  task automatic test_escalation_window();
    int c0;
    cfg_esc_count  = 2;
    cfg_esc_window = 120;
    tick(2);
    ivl_target_id = 8'h50;
    c0 = cyc;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("first rollback", err_rollback_start, 1);
    wait_rollback_end();
    tick(c0 + 120 - cyc);
    ivl_target_id = 8'h51;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("rollback after expiry", err_rollback_start, 1);
    wait_rollback_end();
    // the last cycle inside the new window still counts
    tick(c0 + 120 + 119 - cyc);
    ivl_target_id = 8'h52;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("second in window", err_rollback_start, 0);
    expect_eq("second in window uncorr", err_uncorr, 1);
  endtask

  // The window runs from the rollback that opened it. A later rollback inside it
  // does not move its end, so with count 3 the third rollback, past the first
  // window but within one window of the second, opens a new window.
  task automatic test_escalation_fixed_window();
    int c0;
    cfg_esc_count  = 3;
    cfg_esc_window = 200;
    tick(2);
    ivl_target_id = 8'h58;
    c0 = cyc;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("window opens", err_rollback_start, 1);
    wait_rollback_end();
    tick(c0 + 100 - cyc);
    ivl_target_id = 8'h59;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("second in window", err_rollback_start, 1);
    wait_rollback_end();
    tick(c0 + 200 - cyc);
    ivl_target_id = 8'h5A;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("third opens a new window", err_rollback_start, 1);
    expect_eq("third opens a new window, uncorr", err_uncorr, 0);
    wait_rollback_end();
  endtask

  // Escalation off: the window count goes on past 255 rollbacks, and a count of 255 set
  // afterwards escalates the next one
  task automatic test_escalation_saturate();
    cfg_esc_count  = 0;
    cfg_esc_window = 32'hFFFF_FFFF;
    tick(2);
    for (int i = 0; i < 260; i++) begin
      ivl_target_id = 8'(i);
      cmp_pulse(RDD_GRP_AR);
      expect_eq("rollback with escalation off", err_rollback_start, 1);
      wait_rollback_end();
    end
    cfg_esc_count = 255;
    tick(2);
    ivl_target_id = 8'hA5;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("escalation past 255", err_rollback_start, 0);
    expect_eq("escalation past 255 uncorr", err_uncorr, 1);
  endtask

  // Event counters stop at all ones. The close counter is preset close to the top in both the
  // design and the model, because 2^32 events take too long to simulate.
  task automatic test_counter_saturate();
    tick(3);
    force dut.u_log.err_cnt_close = 32'hFFFF_FFFE;
    m_cnt[C_CLOSE] = 32'hFFFF_FFFE;
    tick(1);
    release dut.u_log.err_cnt_close;
    ivl_close_evt = 1;
    tick(4);
    ivl_close_evt = 0;
    tick(3);
    expect_eq("saturated close counter", err_cnt[C_CLOSE], 32'hFFFF_FFFF);
  endtask

  task automatic test_secded();
    ivl_target_tag = 2;
    cps_rd_valid = 1;
    cps_rd_pair = 3;
    cps_rd_sbe = 2'b10;
    tick(1);
    cps_rd_valid = 0;
    cps_rd_sbe   = 0;
    expect_eq("latent rail", fault_latent, RDD_RAIL_ON);
    expect_eq("sbe no uncorr", err_uncorr, 0);
    tick(1);
    expect_eq("sbe record", err_last_info, info(RDD_CLS_LATENT, RDD_SRC_SECDED_SB, 2));
    expect_eq("sbe address", err_last_addr, 7);
    expect_eq("latent count", err_cnt[C_LATENT], 1);
    cps_rd_valid = 1;
    cps_rd_pair  = 2;
    cps_rd_dbe   = 2'b01;
    cps_rd_sbe   = 2'b10;
    tick(1);
    cps_rd_valid = 0;
    cps_rd_dbe   = 0;
    cps_rd_sbe   = 0;
    expect_eq("dbe uncorr", err_uncorr, 1);
    tick(1);
    expect_eq("dbe record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_SECDED_DB, 2));
    expect_eq("dbe address", err_last_addr, 4);
    expect_eq("latent count with dbe", err_cnt[C_LATENT], 2);
  endtask

  task automatic test_replay_and_timeouts(input int which);
    // a recoverable mismatch in the same cycle starts no rollback
    cmp_mismatch_q = 1 << RDD_GRP_AR;
    case (which)
      0: rpl_mismatch = 1;
      1: rbk_halt_timeout = 1;
      default: rbk_restore_timeout = 1;
    endcase
    tick(1);
    quiet();
    expect_eq("uncorr", err_uncorr, 1);
    expect_eq("no start with uncorr", err_rollback_start, 0);
    tick(1);
    expect_eq("source", err_last_info[12:8],
              which == 0 ? RDD_SRC_REPLAY : which == 1 ? RDD_SRC_HALT_TO : RDD_SRC_RESTORE_TO);
  endtask

  task automatic test_write_error();
    cfg_irq_en = 4'b1000;
    vsb_wr_err_valid = 1;
    vsb_wr_err_addr = 40'h12_3456_7890;
    tick(1);
    vsb_wr_err_valid = 0;
    expect_eq("write error status", err_fault_status, 4'b1000);
    expect_eq("write error irq", fault_irq, 1);
    expect_eq("write error class", err_uncorr || err_rollback_start, 0);
    tick(1);
    expect_eq("write error record", err_last_info, info(RDD_CLS_WRERR, RDD_SRC_WRERR, 0));
    expect_eq("write error address", err_last_addr, 40'h12_3456_7890);
    expect_eq("write errors", err_cnt[C_WRERR], 1);
    // W1C, and a set in the clearing cycle wins
    stc_fault_clear = 4'b1000;
    tick(1);
    stc_fault_clear = 0;
    expect_eq("cleared", err_fault_status, 0);
    expect_eq("irq cleared", fault_irq, 0);
    stc_fault_clear  = 4'b1000;
    vsb_wr_err_valid = 1;
    tick(1);
    stc_fault_clear  = 0;
    vsb_wr_err_valid = 0;
    expect_eq("set wins", err_fault_status, 4'b1000);
  endtask

  task automatic test_self_test_masking();
    int count_before;
    count_before  = err_cnt[C_MISMATCH];
    stc_st_active = 1;
    cmp_pulse(RDD_GRP_AR);
    cmp_pulse(RDD_GRP_INV);
    sig_pulse(1, 1);
    tick(3);
    stc_st_active = 0;
    sig_pulse(1, 1);
    tick(3);
    expect_eq("masked start", err_rollback_start, 0);
    expect_eq("masked status", err_fault_status, 0);
    expect_eq("masked count", err_cnt[C_MISMATCH], count_before);
    expect_eq("no record", err_last_info, 0);
    stc_st_miss = 1;
    tick(1);
    stc_st_miss = 0;
    expect_eq("miss latent", fault_latent, RDD_RAIL_ON);
    tick(1);
    expect_eq("miss record", err_last_info, info(RDD_CLS_LATENT, RDD_SRC_SELFTEST, 5));
    expect_eq("miss not first", err_first_info, 0);
  endtask

  // Start and lead cycles of a requested self-test. A difference in the start cycle, while
  // stc_st_active is still low, is classified like any other. When it starts a rollback or finds
  // no target, rdd_stc gives the start back in the lead cycle, and a difference reported there is
  // classified too. Without either, the lead cycle is masked.
  task automatic lead_difference(input int source);
    if (source == RDD_SRC_SIG) begin
      sig_cmp_valid = 1;
      sig_cmp_mismatch = 1;
      sig_cmp_test = 0;
      sig_cmp_tag = 2;
    end else begin
      cmp_mismatch_q = 1 << source;
    end
  endtask

  task automatic test_lead_hand_back();
    int sources[RDD_CMP_GROUPS+1];
    int next_group;
    int tag;
    for (int i = 0; i < RDD_CMP_GROUPS; i++) sources[i] = i;
    sources[RDD_CMP_GROUPS] = RDD_SRC_SIG;

    foreach (sources[i]) begin
      // recovered in the start cycle, after-effect in the given-back lead cycle
      do_reset();
      ivl_target_recoverable = 1;
      ivl_target_id = 8'h30 + 8'(i);
      next_group = (i + 1) % RDD_CMP_GROUPS;
      tag = (sources[i] == RDD_SRC_SIG) ? 2 : 5;
      lead_difference(sources[i]);
      tick(1);
      quiet();
      expect_eq("start-cycle difference recovered", err_rollback_start, 1);
      stc_st_active  = 1;
      cmp_mismatch_q = 1 << next_group;
      tick(1);
      quiet();
      stc_st_active = 0;
      expect_eq("start-cycle recovered rail", fault_recovered, RDD_RAIL_ON);
      tick(2);
      expect_eq("start-cycle record", err_first_info, info(RDD_CLS_RECOVERED, 5'(sources[i]), tag));
      expect_eq("lead-cycle record", err_last_info, info(RDD_CLS_AFTER, 5'(next_group), 5));
      expect_eq("start and lead mismatches counted", err_cnt[C_MISMATCH], 2);
      expect_eq("start-cycle rollback counted", err_cnt[C_ROLLBACK], 1);
      expect_eq("lead-cycle after-effect counted", err_cnt[C_AFTER], 1);
      wait_rollback_end();

      // uncorrectable in the start cycle, and the lead cycle still counted
      do_reset();
      ivl_target_recoverable = 0;
      lead_difference(sources[i]);
      tick(1);
      quiet();
      expect_eq("start-cycle difference uncorrectable", err_uncorr, 1);
      stc_st_active  = 1;
      cmp_mismatch_q = 1 << next_group;
      tick(1);
      quiet();
      stc_st_active = 0;
      tick(2);
      expect_eq("start-cycle uncorrectable record", err_first_info, info(
                RDD_CLS_UNCORR, RDD_SRC_NO_TARGET, tag));
      expect_eq("lead-cycle uncorrectable record", err_last_info, info(
                RDD_CLS_UNCORR, 5'(next_group), 5));
      expect_eq("uncorrectable start and lead counted", err_cnt[C_MISMATCH], 2);
      ivl_target_recoverable = 1;
    end

    // a lead cycle with nothing to give back stays masked
    do_reset();
    tick(2);
    stc_st_active  = 1;
    cmp_mismatch_q = 1 << RDD_GRP_W;
    tick(1);
    quiet();
    tick(3);
    stc_st_active = 0;
    expect_eq("masked lead cycle", err_cnt[C_MISMATCH], 0);
    expect_eq("masked lead cycle, no start", fault_recovered, RDD_RAIL_OFF);
  endtask

  task automatic test_reset_mid_rollback();
    ivl_target_id = 8'h61;
    cmp_pulse(RDD_GRP_AR);
    tick(3);
    rst_n = 0;
    #1;
    expect_eq("reset clears freeze", err_freeze, 0);
    expect_eq("reset clears rails", fault_recovered, RDD_RAIL_OFF);
    tick(2);
    rst_n = 1;
    tick(1);
    // a mismatch in the first cycle after reset
    ivl_target_id = 8'h61;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("rollback after reset", err_rollback_start, 1);
    wait_rollback_end();
  endtask

  // Match first: a match beside a mismatch moves the target before the mismatch is classified
  task automatic test_match_first();
    ivl_target_recoverable = 0;
    ivl_target_tag = 5;
    ivl_target_id = 8'h70;
    set_head(1, 6, 1, 1);
    cmp_with_match(RDD_GRP_AR, 6);
    follow_head();
    expect_eq("match brings a target", err_rollback_start, 1);
    expect_eq("match brings a target, uncorr", err_uncorr, 0);
    tick(1);
    expect_eq("record takes the new target's tag", err_last_info, info(
              RDD_CLS_RECOVERED, RDD_SRC_CMP_AR, 6));
    wait_rollback_end();

    // a match that retires no instruction leaves the same target
    set_head(1, 7, 1, 0);
    cmp_with_match(RDD_GRP_W, 7);
    follow_head();
    expect_eq("same target after a bare match", err_rollback_start, 0);
    expect_eq("same target after a bare match, uncorr", err_uncorr, 1);
    tick(1);
    expect_eq("repeat record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_REPEAT, 7));

    // a match that retires an instruction is a new target
    do_reset();
    ivl_target_recoverable = 1;
    ivl_target_id = 8'h70;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("first rollback", err_rollback_start, 1);
    wait_rollback_end();
    set_head(1, 8, 1, 1);
    cmp_with_match(RDD_GRP_RET, 8);
    follow_head();
    expect_eq("advancing match is a new target", err_rollback_start, 1);
    tick(1);
    expect_eq("new target record", err_last_info, info(RDD_CLS_RECOVERED, RDD_SRC_CMP_RET, 8));
    wait_rollback_end();

    // a compare of another interval, or of a head without its checkpoint, is no match
    do_reset();
    ivl_target_recoverable = 0;
    ivl_target_tag = 5;
    set_head(1, 6, 1, 1);
    cmp_with_match(RDD_GRP_AR, 4);
    expect_eq("other tag is no match", err_uncorr, 1);
    tick(1);
    expect_eq("no target record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_NO_TARGET, 5));
    do_reset();
    ivl_target_recoverable = 0;
    set_head(0, 6, 1, 1);
    cmp_with_match(RDD_GRP_AR, 6);
    expect_eq("no head is no match", err_uncorr, 1);

    // a head whose checkpoint is not complete gives no target either
    do_reset();
    ivl_target_recoverable = 0;
    set_head(1, 6, 0, 1);
    cmp_with_match(RDD_GRP_AR, 6);
    expect_eq("incomplete head", err_uncorr, 1);
    tick(1);
    expect_eq("incomplete head record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_NO_TARGET, 6));

    // compares are frozen from the start until the discard, then count again
    do_reset();
    ivl_target_recoverable = 1;
    ivl_target_tag = 5;
    ivl_target_id = 8'h74;
    cmp_pulse(RDD_GRP_AR);
    expect_eq("rollback", err_rollback_start, 1);
    set_head(1, 9, 1, 1);
    tick(1);
    cmp_with_match(RDD_GRP_ACK, 9);
    tick(1);
    expect_eq("frozen match ignored", err_last_info, info(RDD_CLS_AFTER, RDD_SRC_CMP_ACK, 5));
    while (!ivl_discarded) tick(1);
    cmp_with_match(RDD_GRP_INV, 9);
    follow_head();
    expect_eq("mismatch after the discard", err_uncorr, 1);
    tick(1);
    expect_eq("match after the discard counts", err_last_info, info(
              RDD_CLS_UNCORR, RDD_SRC_CMP_INV, 9));

    // self-test masks the match as well as the mismatch
    do_reset();
    ivl_target_tag = 5;
    set_head(1, 3, 1, 1);
    stc_st_active = 1;
    sig_cmp_valid = 1;
    sig_cmp_tag   = 3;
    rpl_mismatch  = 1;
    tick(1);
    quiet();
    stc_st_active = 0;
    tick(1);
    expect_eq("self-test match ignored", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_REPLAY, 5));
    ivl_head_valid = 0;
  endtask

  // Rollback asked for by a requested self-test halted inside an instruction, in its start cycle
  // L: the start in L+1 as for a recovered mismatch classified in L, counted in CNT_ROLLBACK in
  // L+2, and nothing else
  task automatic st_rollback_pulse();
    stc_st_rollback = 1;
    tick(1);
    stc_st_rollback = 0;
  endtask

  task automatic test_self_test_rollback();
    // Start, freeze and count only
    ivl_target_recoverable = 1;
    ivl_target_id = 8'h81;
    cfg_esc_count = 2;
    cfg_esc_window = 100000;
    tick(2);
    st_rollback_pulse();
    expect_eq("self-test rollback start in L+1", err_rollback_start, 1);
    expect_eq("self-test rollback freeze", err_freeze, 1);
    expect_eq("self-test rollback status", err_fault_status, 0);
    expect_eq("self-test rollback rail", fault_recovered, RDD_RAIL_OFF);
    expect_eq("self-test rollback irq", fault_irq, 0);
    expect_eq("self-test rollback not counted in L+1", err_cnt[C_ROLLBACK], 0);
    tick(1);
    expect_eq("self-test rollback counted in L+2", err_cnt[C_ROLLBACK], 1);
    expect_eq("self-test rollback record", err_last_info, 0);
    expect_eq("self-test rollback first record", err_first_info, 0);
    expect_eq("self-test rollback mismatches", err_cnt[C_MISMATCH], 0);
    wait_rollback_end();

    // No repeat memory: a mismatch with the same target recovers, and that rollback is the
    // previous one for the next
    cmp_pulse(RDD_GRP_AR);
    expect_eq("same target after a self-test rollback recovers", err_rollback_start, 1);
    wait_rollback_end();

    // No escalation step: with ESC_COUNT 2 the second counted rollback is the one just before,
    // so one more in the window escalates
    ivl_target_id = 8'h82;
    cmp_pulse(RDD_GRP_W);
    expect_eq("escalation counts the recovered rollbacks only", err_rollback_start, 0);
    expect_eq("escalation after two recovered rollbacks", err_uncorr, 1);
    tick(1);
    expect_eq("escalation record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_ESCALATE, 5));
    expect_eq("rollbacks counted", err_cnt[C_ROLLBACK], 2);

    // A repeat after a self-test rollback only: the earlier recovered rollback stays the previous
    do_reset();
    ivl_target_id = 8'h83;
    cfg_esc_count = 0;
    tick(2);
    cmp_pulse(RDD_GRP_AR);
    wait_rollback_end();
    st_rollback_pulse();
    expect_eq("self-test rollback to the same target starts", err_rollback_start, 1);
    wait_rollback_end();
    cmp_pulse(RDD_GRP_INV);
    expect_eq("repeat across a self-test rollback", err_uncorr, 1);
    tick(1);
    expect_eq("repeat record", err_last_info, info(RDD_CLS_UNCORR, RDD_SRC_REPEAT, 5));
    expect_eq("rollbacks counted with the self-test one", err_cnt[C_ROLLBACK], 2);

    // A recovered mismatch classified in L is the one rollback
    do_reset();
    ivl_target_id   = 8'h84;
    stc_st_rollback = 1;
    cmp_pulse(RDD_GRP_ACK);
    stc_st_rollback = 0;
    expect_eq("recovered mismatch in L starts", err_rollback_start, 1);
    expect_eq("recovered mismatch in L status", err_fault_status, 4'b0001);
    tick(2);
    expect_eq("one rollback for a mismatch in L", err_cnt[C_ROLLBACK], 1);
    expect_eq("recovered record in L", err_last_info, info(RDD_CLS_RECOVERED, RDD_SRC_CMP_ACK, 5));
    wait_rollback_end();

    // An uncorrectable event in L wins
    do_reset();
    ivl_target_id = 8'h85;
    stc_st_rollback = 1;
    rpl_mismatch = 1;
    tick(1);
    quiet();
    expect_eq("uncorrectable in L, no start", err_rollback_start, 0);
    expect_eq("uncorrectable in L", err_uncorr, 1);
    tick(2);
    expect_eq("no rollback counted beside an uncorrectable event", err_cnt[C_ROLLBACK], 0);

    // No start while uncorrectable, while a rollback runs or in its start cycle
    st_rollback_pulse();
    expect_eq("no self-test rollback while uncorrectable", err_rollback_start, 0);
    do_reset();
    ivl_target_id = 8'h86;
    cmp_pulse(RDD_GRP_AR);
    st_rollback_pulse();
    expect_eq("no self-test rollback in a rollback's start cycle", err_rollback_start, 0);
    tick(5);
    st_rollback_pulse();
    expect_eq("no self-test rollback while one runs", err_rollback_start, 0);
    wait_rollback_end();
    expect_eq("rollbacks counted while one ran", err_cnt[C_ROLLBACK], 1);
  endtask

  // Random traffic against the model, with an occasional reset
  int seen_starts;
  int seen_uncorr;
  int seen_after;
  always @(posedge clk) begin
    if (unit_rst_n && err_rollback_start) seen_starts++;
    if (unit_rst_n && dut.u_class.rdd_err_unc_evt && !err_uncorr) seen_uncorr++;
    if (unit_rst_n && dut.u_class.rdd_err_mm_after) seen_after++;
  end

  task automatic test_random(input int cycles);
    seen_starts = 0;
    seen_uncorr = 0;
    seen_after = 0;
    seen_match_first = 0;
    for (int i = 0; i < cycles; i++) begin
      quiet();
      if ($urandom_range(99) < 3) cmp_mismatch_q = 1 << $urandom_range(RDD_CMP_GROUPS - 1);
      if ($urandom_range(99) < 4) begin
        sig_cmp_valid = 1;
        sig_cmp_mismatch = $urandom_range(1);
        sig_cmp_test = $urandom_range(3) == 0;
        sig_cmp_tag = $urandom_range(3);
      end
      if ($urandom_range(9) == 0) begin
        ivl_head_valid = $urandom_range(3) != 0;
        ivl_head_tag = $urandom_range(3);
        ivl_head_recoverable = $urandom_range(7) != 0;
        ivl_head_advance = $urandom_range(1);
      end
      // now and then a match of the head beside an output mismatch
      if ($urandom_range(99) < 3) begin
        cmp_mismatch_q = 1 << $urandom_range(RDD_CMP_GROUPS - 1);
        sig_cmp_valid = 1;
        sig_cmp_mismatch = 0;
        sig_cmp_test = 0;
        sig_cmp_tag = ivl_head_tag;
      end
      ivl_victim_evt = $urandom_range(9) == 0;
      ivl_close_evt  = $urandom_range(5) == 0;
      if ($urandom_range(999) == 0) rbk_halt_timeout = 1;
      if ($urandom_range(999) == 0) rpl_mismatch = 1;
      if (rbk_busy && $urandom_range(99) < 10) cmp_mismatch_q = 1 << $urandom_range(6);
      if ($urandom_range(19) == 0) begin
        cps_rd_valid = 1;
        cps_rd_pair  = $urandom();
        cps_rd_sbe   = $urandom_range(9) == 0 ? 2'($urandom()) : 2'b00;
        cps_rd_dbe   = $urandom_range(199) == 0 ? 2'($urandom()) : 2'b00;
      end
      vsb_wr_err_valid = $urandom_range(49) == 0;
      vsb_wr_err_addr = {$urandom(), $urandom()};
      stc_st_miss = $urandom_range(99) == 0;
      stc_fault_clear = $urandom_range(9) == 0 ? 4'($urandom()) : 4'b0000;
      if ($urandom_range(49) == 0) stc_st_active = !stc_st_active;
      // The self-test asks for its rollback only with no interval pending, so never beside a
      // compare
      stc_st_rollback = !sig_cmp_valid && $urandom_range(99) == 0;
      if ($urandom_range(29) == 0) ivl_target_recoverable = $urandom_range(19) != 0;
      if ($urandom_range(19) == 0) ivl_target_id = $urandom_range(3);
      if ($urandom_range(49) == 0) ivl_target_tag = $urandom();
      ivl_head_id = ivl_target_id + 8'(ivl_head_advance);
      cfg_irq_en  = (i % 64 == 0) ? 4'($urandom()) : cfg_irq_en;
      if ($urandom_range(299) == 0) begin
        rst_n = 0;
        tick(1);
        rst_n = 1;
      end else tick(1);
    end
    quiet();
    $display(
        "random: %0d rollback starts, %0d uncorrectable, %0d after-effects, %0d matches beside a mismatch",
        seen_starts, seen_uncorr, seen_after, seen_match_first);
    if (seen_starts < 10 || seen_uncorr < 10 || seen_after < 10 || seen_match_first < 20)
      fail("random traffic missed a class");
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    void'($urandom(23));
    busy_len = 60;
    window_len = 8;
    ivl_target_recoverable = 1;
    ivl_target_tag = 5;
    ivl_target_id = 0;
    ivl_head_valid = 0;
    ivl_head_tag = 0;
    ivl_head_recoverable = 0;
    ivl_head_id = 0;
    ivl_head_advance = 0;
    sig_cmp_tag = 0;
    cps_rd_pair = 0;
    vsb_wr_err_addr = 0;
    cfg_esc_count = 8'd0;
    cfg_esc_window = 32'd0;
    cfg_irq_en = 4'b0111;
    do_reset();

    test_reset_values();
    test_recovery_sequence();
    test_after_acks();
    do_reset();
    test_no_target();
    do_reset();
    test_repeat();
    do_reset();
    test_escalation_count();
    do_reset();
    test_escalation_one();
    do_reset();
    test_escalation_window();
    do_reset();
    test_escalation_fixed_window();
    do_reset();
    test_escalation_saturate();
    do_reset();
    test_counter_saturate();
    do_reset();
    cfg_esc_count = 0;
    test_secded();
    for (int i = 0; i < 3; i++) begin
      do_reset();
      test_replay_and_timeouts(i);
    end
    do_reset();
    test_write_error();
    do_reset();
    test_self_test_masking();
    test_lead_hand_back();
    do_reset();
    test_self_test_rollback();
    do_reset();
    test_reset_mid_rollback();
    do_reset();
    cfg_esc_count = 0;
    test_match_first();
    do_reset();
    cfg_esc_count = 3;
    cfg_esc_window = 400;
    busy_len = 30;
    window_len = 12;
    test_random(20000);

    tick(3);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d check errors", errors);
    $finish;
  end

  initial begin
    #5000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
