// Behavioral reference model of the block at its ports
module rdd_tb_refmodel
  import rdd_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input longint unsigned cycle,
    input logic [1:0] design_close,
    input core_in_t core_in[2],
    input core_out_t core_out[2],
    input logic fab_awvalid,
    input logic fab_awready,
    input logic [RDD_FAB_ID_W-1:0] fab_awid,
    input logic [RDD_PADDR_W-1:0] fab_awaddr,
    input logic [RDD_AXI_LEN_W-1:0] fab_awlen,
    input logic [2:0] fab_awsize,
    input logic [1:0] fab_awburst,
    input logic fab_awlock,
    input logic [3:0] fab_awcache,
    input logic [2:0] fab_awprot,
    input logic [RDD_AXI_USER_W-1:0] fab_awuser,
    input logic fab_wvalid,
    input logic fab_wready,
    input logic [RDD_AXI_DATA_W-1:0] fab_wdata,
    input logic [RDD_AXI_STRB_W-1:0] fab_wstrb,
    input logic fab_wlast,
    input logic fab_bvalid,
    input logic fab_bready,
    input logic [RDD_FAB_ID_W-1:0] fab_bid,
    input logic [1:0] fab_bresp,
    input logic fab_arvalid,
    input logic fab_arready,
    input logic [RDD_FAB_ID_W-1:0] fab_arid,
    input logic [RDD_PADDR_W-1:0] fab_araddr,
    input logic [RDD_AXI_LEN_W-1:0] fab_arlen,
    input logic [2:0] fab_arsize,
    input logic [1:0] fab_arburst,
    input logic fab_arlock,
    input logic [3:0] fab_arcache,
    input logic [2:0] fab_arprot,
    input logic fab_rvalid,
    input logic fab_rready,
    input logic [RDD_FAB_ID_W-1:0] fab_rid,
    input logic [RDD_AXI_DATA_W-1:0] fab_rdata,
    input logic [1:0] fab_rresp,
    input logic fab_rlast,
    input logic fab_inv_valid,
    input logic fab_inv_ready,
    input logic [RDD_LINE_W-1:0] fab_inv_addr,
    input logic [RDD_IRQ_W-1:0] irq_lines,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [RDD_APB_ADDR_W-1:0] paddr,
    input logic [RDD_APB_DATA_W-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic [RDD_APB_DATA_W-1:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic [1:0] fault_recovered,
    input logic [1:0] fault_uncorr,
    input logic [1:0] fault_latent,
    input logic fault_irq,
    input logic fabric_idle
);

  localparam int ROLL_NONE = 0;
  localparam int ROLL_AFTER = 1;
  localparam int ROLL_RESTORE = 2;
  localparam int ROLL_ACKS = 3;
  localparam int RESULT_NONE = 0;
  localparam int RESULT_MATCH = 1;
  localparam int RESULT_MISMATCH = 2;
  localparam int HISTORY = 8;
  localparam int IRQ_DELAYS = 6;
  localparam int REPORT_LIMIT = 20;
  // The interface does not bound the slots held by the free queues and the write pipeline, so
  // the slot bound allows a generous figure per group, and old targets for SETTLE_CYCLES.
  localparam int QUEUE_SLOTS = 32;
  localparam int SETTLE_CYCLES = 16;
  // Unmarked closes on a held read or a slot stall may trail or lead what the ports show by
  // up to these many cycles
  localparam int HELD_WINDOW = 6;
  localparam int STALL_WINDOW = 6;
  localparam int HELD_CLOSE_LIMIT = 24;

  typedef struct {
    logic [RDD_SIG_W-1:0] main_sig;
    logic [RDD_SIG_W-1:0] chk_sig;
    bit chk_closed;
    longint unsigned close_cycle;
    int result;
    longint unsigned result_cycle;
    state_t state;
    bit complete;
    longint unsigned insns;
    bit boundary;
    bit empty_close;
    bit kept;
    longint unsigned passed_cycle;
    int unsigned stores;
    int unsigned records;
    int unsigned written[2];
  } interval_t;

  typedef struct {
    int seq;
    logic [RDD_GRAN_W-1:0] gran;
    logic [RDD_AXI_DATA_W-1:0] data;
    logic [RDD_AXI_STRB_W-1:0] strb;
    bit device;
    int interval;
    longint unsigned retire_cycle;
    bit released;
    bit acked;
  } store_t;

  typedef struct {
    logic [RDD_CORE_ID_W-1:0] id;
    logic [RDD_PADDR_W-1:0] addr;
    logic [RDD_AXI_LEN_W-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [RDD_AXI_USER_W-1:0] user;
    longint unsigned cycle;
  } request_t;

  typedef struct {
    logic [RDD_AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } response_t;

  typedef struct {
    int kind;
    logic [RDD_PADDR_W-1:0] addr;
    response_t r_beat;
    bit has_r;
    logic [1:0] bresp;
    bit has_b;
    bit retired;
    int retire_interval;
  } log_entry_t;

  typedef struct {
    longint unsigned accept_cycle;
    bit special;
    bit is_write;
    bit atomic;
    int log_index;
  } outstanding_t;

  // Results read by the tests
  int unsigned errors = 0;
  int unsigned closes = 0;
  int unsigned match_count = 0;
  int unsigned mismatches = 0;
  int unsigned rollbacks = 0;
  int unsigned uncorr_events = 0;
  int unsigned after_events = 0;
  int unsigned inexact_targets = 0;
  int unsigned older_targets = 0;
  int unsigned releases = 0;
  int unsigned release_errors = 0;
  int unsigned core_requests = 0;
  int unsigned replay_answers = 0;
  int unsigned empty_closes = 0;
  int unsigned selftests = 0;
  int unsigned close_coincidences = 0;
  int unsigned dropped = 0;
  int unsigned short_drops = 0;
  int unsigned full_closes = 0;
  int unsigned idle_predicted = 0;
  int unsigned held_closes = 0;
  int held_delay_min = -1;
  int held_delay_max = -1;
  int unsigned stall_closes = 0;
  int stall_delay_min = 99;
  int stall_delay_max = -99;
  longint unsigned ready_fall_cycle = 0;
  bit ready_q = 0;
  int unsigned loose_closes = 0;
  bit short_possible = 0;
  longint unsigned short_possible_cycle = 0;
  int unsigned slot_bound_max[2] = '{0, 0};
  int unsigned close_run = 0;
  int unsigned close_run_max = 0;
  longint unsigned last_close_cycle = 0;
  bit exact_target = 0;
  longint unsigned mismatch_effective = 0;
  int rollback_length = -1;
  int rollback_length_first = -1;
  longint last_retire_to_halt = -1;
  longint last_mismatch_to_fault = -1;
  longint unsigned last_rollback_start = 0;
  longint unsigned last_resume_cycle = 0;
  longint unsigned target_insns = 0;
  longint unsigned last_restore_insns = 0;
  bit last_restore_boundary = 0;
  int unsigned excl_resumes = 0;
  bit target_valid = 0;
  bit uncorr_state = 0;
  longint unsigned uncorr_cycle = 0;
  logic [1:0] previous_recovered;
  bit expect_uncorr_external = 0;
  bit check_closes = 1;
  bit verbose = 0;
  bit [IRQ_DELAYS-1:0] irq_delay_ok = '1;

  // Configuration as written over APB
  int unsigned cfg_ivl_len;
  bit cfg_pending;
  longint unsigned cfg_pending_cycle;
  logic [RDD_APB_ADDR_W-1:0] cfg_pending_addr;
  logic [RDD_APB_DATA_W-1:0] cfg_pending_data;
  int unsigned cfg_idle_close;
  int unsigned cfg_reserve;
  int unsigned cfg_esc_count;
  longint unsigned cfg_esc_window;

  // Main stream
  interval_t ivl[int];
  int open_id;
  int chk_open_id;
  logic [RDD_SIG_W-1:0] main_crc;
  logic [RDD_SIG_W-1:0] chk_crc;
  int unsigned open_insns;
  int unsigned open_entries;
  int unsigned open_records;
  int unsigned open_stores;
  bit [RDD_MAP_ENTRIES-1:0] open_written;
  bit close_due;
  longint unsigned total_insns;
  state_t live;
  bit [RDD_MAP_ENTRIES-1:0] written;
  bit last_boundary;
  int target_id;
  int last_rollback_target;
  bit last_rollback_valid;
  bit discarding;
  bit compares_stopped;

  // Store buffer contents in program order
  store_t stores[$];
  int store_seq;
  bit tail_open;
  int fence_mark;
  longint unsigned fence_cycle;
  bit fence_seen;

  // Delay lines, indexed by cycle modulo HISTORY
  logic [1:0] hist_main_valid[HISTORY];
  record_t hist_main_rec[HISTORY][2];
  logic [RDD_CMP_W-1:0] hist_main_cmp[HISTORY];
  logic [RDD_IRQ_W-1:0] hist_irq[HISTORY];
  logic hist_halt[HISTORY];
  int hist_close[HISTORY];

  // Rollback and halt tracking
  int roll_phase;
  longint unsigned expect_halt_cycle;
  bit expect_halt;
  longint unsigned expect_rise_cycle[3];
  bit expect_rise[3];
  bit expect_rise_loose[3];
  longint unsigned halt_rise_cycle;
  longint unsigned last_halt_rise;
  bit main_halt_q;
  bit chk_halt_q;
  longint unsigned main_ack_cycle;
  longint unsigned chk_ack_cycle;
  bit main_ack_seen;
  bit chk_ack_seen;
  bit main_restore_acked;
  bit chk_restore_acked;
  int restore_count;
  longint unsigned restore_last_cycle;
  state_t restored;
  bit [RDD_ENTRIES-1:0] restored_mask;
  int dc_inv_count;
  bit selftest_requested;
  bit boot_done;
  longint unsigned esc_window_start;
  int unsigned esc_window_count;
  bit esc_window_open;
  longint unsigned idle_cycles;
  bit idle_reported;
  int unsigned idle_run;
  bit idle_exact;
  longint unsigned held_seen_cycle;
  int unsigned held_waiting;
  bit held_reported;
  longint unsigned stall_seen_cycle;
  longint unsigned stall_check_cycle;
  bit stall_check;
  int target_history_id[$];
  longint unsigned target_history_cycle[$];

  // Fabric side
  request_t chk_ar_queue[$];
  request_t chk_aw_queue[$];
  int aw_order[$];
  response_t w_beats[$];
  logic [RDD_AXI_STRB_W-1:0] w_strbs[$];
  int store_waiting_b[$];
  outstanding_t fab_reads[int][$];
  outstanding_t fab_writes[int][$];
  response_t deliver_r[int][$];
  logic [1:0] deliver_b[int][$];
  log_entry_t replay_log[$];
  int fab_core_outstanding;
  bit special_outstanding;
  logic [RDD_LINE_W-1:0] inv_queue[$];
  logic prev_fab_arvalid;
  logic prev_fab_arready;
  logic prev_fab_awvalid;
  logic prev_fab_awready;

  function automatic void fail(string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR model, cycle %0d: %s", cycle, what);
    if (errors == REPORT_LIMIT) $display("model: further errors are counted only");
  endfunction

  function automatic record_t lane_record(core_out_t port, int lane);
    record_t rec;
    rec.pc = port.ret_pc[lane*RDD_XLEN+:RDD_XLEN];
    rec.dst_class = port.ret_dst_class[lane*2+:2];
    rec.dst_index = port.ret_dst_index[lane*5+:5];
    rec.value = port.ret_value[lane*RDD_XLEN+:RDD_XLEN];
    rec.store = port.ret_store[lane];
    rec.st_addr = port.ret_st_addr[lane*RDD_PADDR_W+:RDD_PADDR_W];
    rec.st_data = port.ret_st_data[lane*RDD_XLEN+:RDD_XLEN];
    rec.st_mask = port.ret_st_mask[lane*8+:8];
    rec.flags = port.ret_flags[lane*RDD_FLAGS_W+:RDD_FLAGS_W];
    return rec;
  endfunction

  // Compare vectors, payload zero while the group's valid is low
  function automatic logic [RDD_CMP_W-1:0] compare_vector(core_out_t port);
    logic [RDD_CMP_W-1:0] v;
    v = '0;
    v[RDD_CMP_AR_LSB+:RDD_CMP_AR_W] = port.arvalid ? {
      1'b1,
      port.arid,
      port.araddr,
      port.arlen,
      port.arsize,
      port.arburst,
      port.arlock,
      port.arcache,
      port.arprot
    } : '0;
    v[RDD_CMP_AW_LSB+:RDD_CMP_AW_W] = port.awvalid ? {
      1'b1,
      port.awid,
      port.awaddr,
      port.awlen,
      port.awsize,
      port.awburst,
      port.awlock,
      port.awcache,
      port.awprot,
      port.awuser
    } : '0;
    v[RDD_CMP_W_LSB+:RDD_CMP_W_W] = port.wvalid ? {1'b1, port.wdata, port.wstrb, port.wlast} : '0;
    v[RDD_CMP_RESP_LSB+:RDD_CMP_RESP_W] = {port.rready, port.bready};
    v[RDD_CMP_RET_LSB+:RDD_CMP_RET_W] = port.ret_valid;
    v[RDD_CMP_ACK_LSB+:RDD_CMP_ACK_W] = {port.halt_ack, port.restore_ack};
    v[RDD_CMP_INV_LSB+:RDD_CMP_INV_W] = port.inv_ready;
    return v;
  endfunction

  function automatic logic [RDD_CMP_GROUPS-1:0] group_diff(logic [RDD_CMP_W-1:0] a,
                                                           logic [RDD_CMP_W-1:0] b);
    logic [RDD_CMP_GROUPS-1:0] d;
    d[RDD_GRP_AR] = a[RDD_CMP_AR_LSB+:RDD_CMP_AR_W] !== b[RDD_CMP_AR_LSB+:RDD_CMP_AR_W];
    d[RDD_GRP_AW] = a[RDD_CMP_AW_LSB+:RDD_CMP_AW_W] !== b[RDD_CMP_AW_LSB+:RDD_CMP_AW_W];
    d[RDD_GRP_W] = a[RDD_CMP_W_LSB+:RDD_CMP_W_W] !== b[RDD_CMP_W_LSB+:RDD_CMP_W_W];
    d[RDD_GRP_RESP] = a[RDD_CMP_RESP_LSB+:RDD_CMP_RESP_W] !== b[RDD_CMP_RESP_LSB+:RDD_CMP_RESP_W];
    d[RDD_GRP_RET] = a[RDD_CMP_RET_LSB+:RDD_CMP_RET_W] !== b[RDD_CMP_RET_LSB+:RDD_CMP_RET_W];
    d[RDD_GRP_ACK] = a[RDD_CMP_ACK_LSB+:RDD_CMP_ACK_W] !== b[RDD_CMP_ACK_LSB+:RDD_CMP_ACK_W];
    d[RDD_GRP_INV] = a[RDD_CMP_INV_LSB+:RDD_CMP_INV_W] !== b[RDD_CMP_INV_LSB+:RDD_CMP_INV_W];
    return d;
  endfunction

  // Reset
  function automatic void reset_model();
    ivl.delete();
    open_id = 0;
    chk_open_id = 0;
    main_crc = RDD_CRC_SEED;
    chk_crc = RDD_CRC_SEED;
    open_insns = 0;
    open_entries = 0;
    open_records = 0;
    open_stores = 0;
    open_written = '0;
    close_due = 0;
    total_insns = 0;
    foreach (live[e]) live[e] = '0;
    written = '0;
    last_boundary = 0;
    target_id = -1;
    target_valid = 0;
    target_insns = 0;
    last_rollback_valid = 0;
    last_rollback_target = -1;
    discarding = 0;
    compares_stopped = 0;
    uncorr_state = 0;
    stores.delete();
    store_seq   = 0;
    tail_open   = 0;
    fence_seen  = 0;
    fence_mark  = -1;
    roll_phase  = ROLL_NONE;
    expect_halt = 0;
    foreach (expect_rise[p]) begin
      expect_rise[p] = 0;
      expect_rise_loose[p] = 0;
    end
    main_halt_q = 1;
    chk_halt_q = 1;
    selftest_requested = 0;
    boot_done = 0;
    esc_window_open = 0;
    idle_cycles = 0;
    idle_reported = 0;
    idle_run = 0;
    idle_exact = 0;
    held_seen_cycle = 0;
    held_waiting = 0;
    held_reported = 0;
    stall_seen_cycle = 0;
    stall_check = 0;
    target_history_id.delete();
    target_history_cycle.delete();
    target_history_id.push_back(-1);
    target_history_cycle.push_back(0);
    dropped = 0;
    full_closes = 0;
    short_possible = 0;
    restore_count = 0;
    restored_mask = '0;
    dc_inv_count = 0;
    chk_ar_queue.delete();
    chk_aw_queue.delete();
    aw_order.delete();
    w_beats.delete();
    w_strbs.delete();
    store_waiting_b.delete();
    fab_reads.delete();
    fab_writes.delete();
    deliver_r.delete();
    deliver_b.delete();
    replay_log.delete();
    fab_core_outstanding = 0;
    special_outstanding  = 0;
    inv_queue.delete();
    cfg_ivl_len = RDD_IVL_LEN_RESET;
    cfg_pending = 0;
    cfg_idle_close = RDD_IDLE_CLOSE_RESET;
    cfg_reserve = RDD_RESERVE_RESET;
    cfg_esc_count = RDD_ESC_COUNT_RESET;
    cfg_esc_window = RDD_ESC_WINDOW_RESET;
    foreach (hist_close[i]) hist_close[i] = RDD_CLOSE_NONE;
    foreach (hist_main_valid[i]) hist_main_valid[i] = '0;
    last_halt_rise = 0;
  endfunction

  // Known answer of the CRC on "123456789", the catalogue check value without its final XOR
  initial begin
    logic [RDD_SIG_W-1:0] crc;
    string text;
    verbose = $test$plusargs("model_verbose");
    exact_target = $test$plusargs("exact_target");
    text = "123456789";
    crc = RDD_CRC_SEED;
    for (int i = 0; i < text.len(); i++) crc = crc_fold_byte(crc, text[i]);
    if (crc !== ~64'h62EC_59E3_F1A4_F00A) fail($sformatf("CRC-64 check value %h", crc));
    reset_model();
  end

  // Interval bookkeeping
  function automatic bit target_recoverable();
    return target_id >= 0 && ivl[target_id].complete;
  endfunction

  function automatic int pending_count();
    int count = 0;
    foreach (ivl[id]) if (ivl[id].result == RESULT_NONE) count++;
    return count;
  endfunction

  // A close counts in the checker-side cycle of its last record, where compares arrive too, and
  // a compare of that same cycle goes first. A mismatched interval stays pending until the
  // rollback discards it.
  function automatic bit is_pending(int id, int unsigned margin = 0);
    return ivl[id].result != RESULT_MATCH || ivl[id].result_cycle > cycle + margin;
  endfunction

  // Pending intervals, counting a compare up to margin cycles ahead as arrived
  function automatic int pending_now(int unsigned margin = 0);
    int count = 0;
    for (int id = (target_id < 0) ? 0 : target_id; id < open_id; id++)
    if (ivl.exists(id) && is_pending(id, margin)) count++;
    return count;
  endfunction

  // A close that finds four pending checkpoints drops the oldest, which merges with the next
  function automatic void merge_on_close();
    int pending[$];
    for (int id = (target_id < 0) ? 0 : target_id; id < open_id; id++)
    if (ivl.exists(id) && ivl[id].kept && is_pending(id)) pending.push_back(id);
    if (pending.size() < RDD_PENDING) return;
    full_closes++;
    dropped++;
    ivl[pending[0]].kept = 0;
    if (verbose)
      $display(
          "model, cycle %0d: close finds %0d pending, checkpoint %0d dropped",
          cycle,
          pending.size(),
          pending[0]
      );
  endfunction

  // Stores and records since the newest kept checkpoint
  function automatic int unsigned merged_stores();
    int unsigned count = open_stores;
    for (int id = open_id - 1; id >= 0 && ivl.exists(id) && !ivl[id].kept; id--)
    count += ivl[id].stores;
    return count;
  endfunction

  function automatic int unsigned merged_records();
    int unsigned count = open_records;
    for (int id = open_id - 1; id >= 0 && ivl.exists(id) && !ivl[id].kept; id--)
    count += ivl[id].records;
    return count;
  endfunction

  // A checkpoint that the test saw dropped for a short pool. Its match, if it has come, moved
  // no target, so we step the target back to the newest kept match before it.
  function automatic void note_short_drop(int id);
    int previous = -1;
    if (!ivl.exists(id) || !ivl[id].kept) return;
    ivl[id].kept = 0;
    short_drops++;
    if (target_id != id) return;
    for (int k = id - 1; k >= 0 && previous < 0; k--)
    if (ivl.exists(k) && ivl[k].kept && ivl[k].result == RESULT_MATCH) previous = k;
    if (previous < 0) return;
    target_id = previous;
    target_insns = ivl[previous].insns;
    note_target(previous);
    foreach (ivl[k]) if (k > previous && k <= id) ivl[k].passed_cycle = 0;
  endfunction

  function automatic int unsigned written_in_group(bit [RDD_MAP_ENTRIES-1:0] mask, int group);
    int unsigned count = 0;
    for (int e = group; e < RDD_MAP_ENTRIES; e += 2) count += mask[e];
    return count;
  endfunction

  // Slots a parity group can hold at most: the oldest target of the last SETTLE_CYCLES cycles,
  // one new slot per entry written in each later interval, and the allocation pipeline. While
  // this stays at or below the group size less RESERVE, no checkpoint can be dropped for a
  // short pool.
  function automatic void update_slot_bound();
    int oldest;
    int unsigned bound[2];
    while (target_history_id.size() > 1 && target_history_cycle[1] + SETTLE_CYCLES <= cycle) begin
      void'(target_history_id.pop_front());
      void'(target_history_cycle.pop_front());
    end
    oldest = target_history_id[0];
    foreach (target_history_id[i]) if (target_history_id[i] < oldest) oldest = target_history_id[i];
    for (int group = 0; group < 2; group++) begin
      bound[group] = (RDD_MAP_ENTRIES + 1 - group) / 2 + QUEUE_SLOTS +
          written_in_group(open_written, group);
      for (int id = oldest + 1; id < open_id; id++)
      if (ivl.exists(id)) bound[group] += ivl[id].written[group];
      if (bound[group] > slot_bound_max[group]) slot_bound_max[group] = bound[group];
      if (cfg_reserve > 0 && bound[group] + cfg_reserve > RDD_GROUP_SLOTS && !short_possible) begin
        short_possible = 1;
        short_possible_cycle = cycle;
        if (verbose)
          $display(
              "model, cycle %0d: group %0d may hold %0d slots, the pool can run short",
              cycle,
              group,
              bound[group]
          );
      end
    end
  endfunction

  function automatic void note_target(int id);
    target_history_id.push_back(id);
    target_history_cycle.push_back(cycle);
  endfunction

  function automatic void close_main(bit empty);
    interval_t entry;
    merge_on_close();
    if (closes > 0 && cycle - 2 == last_close_cycle + 1) close_run++;
    else close_run = 1;
    if (close_run > close_run_max) close_run_max = close_run;
    last_close_cycle = cycle - 2;
    entry.main_sig = main_crc;
    entry.chk_sig = '0;
    entry.chk_closed = 0;
    entry.close_cycle = cycle;
    entry.result = RESULT_NONE;
    entry.result_cycle = 0;
    entry.state = live;
    entry.complete = &written;
    entry.insns = total_insns;
    entry.boundary = last_boundary;
    entry.empty_close = empty;
    entry.kept = 1;
    entry.passed_cycle = 0;
    entry.stores = open_stores;
    entry.records = open_records;
    entry.written[0] = written_in_group(open_written, 0);
    entry.written[1] = written_in_group(open_written, 1);
    ivl[open_id] = entry;
    if (verbose)
      $display(
          "model, cycle %0d: close %0d%s after %0d instructions, pc %h",
          cycle,
          open_id,
          empty ? " (unmarked)" : "",
          total_insns,
          live[RDD_PC_ENTRY]
      );
    open_id++;
    main_crc = RDD_CRC_SEED;
    open_insns = 0;
    open_entries = 0;
    open_records = 0;
    open_stores = 0;
    open_written = '0;
    close_due = 0;
    tail_open = 0;
    closes++;
    if (empty) empty_closes++;
  endfunction

  function automatic void retire_store(record_t rec, longint unsigned main_cycle);
    store_t entry;
    logic [RDD_GRAN_W-1:0] gran;
    bit device;
    gran   = rec.st_addr[RDD_PADDR_W-1:RDD_GRAN_LSB];
    device = rec.flags[RDD_FLAG_DEVICE];
    if (tail_open && stores.size() > 0 && !stores[$].released && stores[$].gran == gran &&
        stores[$].interval == open_id && !stores[$].device && !device) begin
      stores[$].data = merge_bytes(stores[$].data, place_data(rec.st_addr, rec.st_data),
                                   place_mask(rec.st_addr, rec.st_mask));
      stores[$].strb |= place_mask(rec.st_addr, rec.st_mask);
    end else begin
      entry.seq = store_seq++;
      entry.gran = gran;
      entry.data = merge_bytes('0, place_data(rec.st_addr, rec.st_data),
                               place_mask(rec.st_addr, rec.st_mask));
      entry.strb = place_mask(rec.st_addr, rec.st_mask);
      entry.device = device;
      entry.interval = open_id;
      entry.retire_cycle = main_cycle;
      entry.released = 0;
      entry.acked = 0;
      stores.push_back(entry);
      open_entries++;
      tail_open = 1;
    end
    open_stores++;
  endfunction

  // Special requests retire with their flag on the instruction record
  function automatic int special_kind(record_t rec);
    if (rec.flags[RDD_FLAG_ATOMIC]) return RDD_RPL_ATOMIC;
    if (rec.flags[RDD_FLAG_EXCL] && rec.store) return RDD_RPL_EXCL;
    if (rec.flags[RDD_FLAG_DEVICE] && !rec.store) return RDD_RPL_DEV_READ;
    return 0;
  endfunction

  function automatic void apply_main(record_t rec, longint unsigned main_cycle);
    int unsigned entry;
    int kind;
    main_crc = crc_fold(main_crc, record_word(rec));
    entry = entry_of(rec.dst_class, rec.dst_index);
    if (entry != ENTRY_NONE) begin
      live[entry] = rec.value;
      written[entry] = 1;
      open_written[entry] = 1;
    end
    live[RDD_PC_ENTRY] = rec.pc;
    open_records++;
    last_boundary = rec.flags[RDD_FLAG_BOUNDARY];
    if (is_instruction(rec)) begin
      open_insns++;
      total_insns++;
      if (rec.flags[RDD_FLAG_FENCE]) begin
        fence_seen  = 1;
        fence_mark  = store_seq - 1;
        fence_cycle = main_cycle;
      end
      kind = special_kind(rec);
      if (kind != 0) begin
        bit found;
        found = 0;
        foreach (replay_log[i]) begin
          if (!found && !replay_log[i].retired) begin
            found = 1;
            replay_log[i].retired = 1;
            replay_log[i].retire_interval = open_id;
            if (replay_log[i].kind != kind)
              fail($sformatf(
                   "special record of kind %0d retired against log entry of kind %0d",
                   kind,
                   replay_log[i].kind
                   ));
          end
        end
        if (!found) fail("device, atomic or exclusive instruction retired with no logged request");
      end
    end
    if (is_buffered_store(rec)) retire_store(rec, main_cycle);
  endfunction

  // Main records of cycle c-2 decide the closes the checker sees in cycle c
  function automatic int process_main(logic [1:0] valid, record_t rec[2],
                                      longint unsigned main_cycle);
    int position;
    int count;
    bit close_here;
    position = RDD_CLOSE_NONE;
    count = valid[1] ? 2 : (valid[0] ? 1 : 0);
    for (int lane = 0; lane < count; lane++) begin
      apply_main(rec[lane], main_cycle);
      close_here = 0;
      if (rec[lane].flags[RDD_FLAG_BOUNDARY]) begin
        close_here = 1;
      end else if (!rec[lane].flags[RDD_FLAG_CONT]) begin
        close_here = close_due || open_insns >= cfg_ivl_len || open_entries >= RDD_VSB_CLOSE_STORES;
      end else if (open_insns >= cfg_ivl_len || open_entries >= RDD_VSB_CLOSE_STORES) begin
        close_due = 1;
      end
      // A length or store close that meets a boundary record in lane 1 moves after it
      if (close_here && lane == 0 && count == 2 && !rec[0].flags[RDD_FLAG_BOUNDARY] &&
          rec[1].flags[RDD_FLAG_BOUNDARY]) begin
        close_here = 0;
        close_due  = 1;
      end
      if (close_here) begin
        close_main(0);
        position = (lane == 0) ? RDD_CLOSE_L0 : RDD_CLOSE_L1;
      end
    end
    return position;
  endfunction

  // Last cycle of the after-effect window: the checker's acknowledge seen, and the main
  // core's seen two cycles before that
  function automatic longint unsigned halt_wait_end();
    longint unsigned last;
    if (!main_ack_seen || !chk_ack_seen) return 64'hFFFF_FFFF_FFFF_FFFF;
    last = last_rollback_start + 1;
    if (main_ack_cycle + 3 > last) last = main_ack_cycle + 3;
    if (chk_ack_cycle + 1 > last) last = chk_ack_cycle + 1;
    return last;
  endfunction

  // Classification of any mismatch, effective in the cycle given
  function automatic void classify(longint unsigned when, bit output_path, int source);
    bit uncorr;
    mismatches++;
    if (uncorr_state) return;
    if (roll_phase == ROLL_AFTER && when <= halt_wait_end()) begin
      after_events++;
      return;
    end
    uncorr = 0;
    if (roll_phase != ROLL_NONE) uncorr = 1;
    else if (!target_recoverable()) uncorr = 1;
    else if (last_rollback_valid && ivl[target_id].insns == ivl[last_rollback_target].insns)
      uncorr = 1;
    else begin
      if (!esc_window_open || when >= esc_window_start + cfg_esc_window) begin
        esc_window_open  = 1;
        esc_window_start = when;
        esc_window_count = 1;
      end else begin
        esc_window_count++;
      end
      if (esc_window_count >= cfg_esc_count) uncorr = 1;
    end
    // Records retired before the halt still close intervals, so the main stream is followed
    // on until the rollback discards it
    compares_stopped = 1;
    if (verbose)
      $display(
          "model, cycle %0d: mismatch from %s, source %0d, %s",
          cycle,
          output_path ? "output compare" : "signatures",
          source,
          uncorr ? "uncorrectable" : "recovered"
      );
    if (uncorr) begin
      declare_uncorr(when);
      return;
    end
    roll_phase = ROLL_AFTER;
    last_rollback_start = when + 1;
    last_rollback_target = target_id;
    last_rollback_valid = 1;
    rollbacks++;
    expect_halt = 1;
    expect_halt_cycle = when + 2;
    if (fault_recovered !== RDD_RAIL_ON) begin
      expect_rise[0] = 1;
      expect_rise_loose[0] = 0;
      expect_rise_cycle[0] = when + 1;
    end
    main_ack_seen = 0;
    chk_ack_seen  = 0;
    restore_count = 0;
    restored_mask = '0;
    dc_inv_count  = 0;
  endfunction

  function automatic void declare_uncorr(longint unsigned when);
    uncorr_state = 1;
    uncorr_cycle = when + 1;
    uncorr_events++;
    discarding = 1;
    compares_stopped = 1;
    roll_phase = ROLL_NONE;
    expect_halt = 0;
    if (fault_uncorr !== RDD_RAIL_ON) begin
      expect_rise[1] = 1;
      expect_rise_loose[1] = 0;
      expect_rise_cycle[1] = when + 1;
    end
  endfunction

  function automatic void close_chk(longint unsigned chk_cycle);
    if (!ivl.exists(chk_open_id)) begin
      fail($sformatf("checker closed interval %0d that the main stream never closed", chk_open_id));
      chk_crc = RDD_CRC_SEED;
      chk_open_id++;
      return;
    end
    ivl[chk_open_id].chk_sig = chk_crc;
    ivl[chk_open_id].chk_closed = 1;
    chk_crc = RDD_CRC_SEED;
    if (!compares_stopped) begin
      ivl[chk_open_id].result_cycle = chk_cycle + 2;
      if (verbose)
        $display(
            "model, cycle %0d: interval %0d signatures %h %h",
            chk_cycle,
            chk_open_id,
            ivl[chk_open_id].main_sig,
            ivl[chk_open_id].chk_sig
        );
      if (ivl[chk_open_id].chk_sig == ivl[chk_open_id].main_sig) begin
        ivl[chk_open_id].result = RESULT_MATCH;
        match_count++;
        if (ivl[chk_open_id].kept) move_target(chk_open_id, chk_cycle + 2);
      end else begin
        ivl[chk_open_id].result = RESULT_MISMATCH;
        last_retire_to_halt = -1;
        mismatch_effective = chk_cycle + 2;
        classify(chk_cycle + 2, 0, RDD_SRC_SIG);
      end
    end
    chk_open_id++;
  endfunction

  // A match with a kept checkpoint moves the target past every older interval, merged ones too
  function automatic void move_target(int id, longint unsigned when);
    target_id = id;
    note_target(id);
    target_valid = 1;
    target_insns = ivl[id].insns;
    foreach (ivl[k]) if (k <= id && ivl[k].passed_cycle == 0) ivl[k].passed_cycle = when;
    free_log_entries();
  endfunction

  function automatic void free_log_entries();
    while (replay_log.size() > 0 && replay_log[0].retired &&
           replay_log[0].retire_interval <= target_id)
    void'(replay_log.pop_front());
  endfunction

  // Rollback discard at resume, once the real target is known
  function automatic void rewind_to(int id);
    int keep[$];
    store_t kept[$];
    keep.delete();
    kept.delete();
    foreach (stores[i]) begin
      if (stores[i].interval <= id) kept.push_back(stores[i]);
      else if (stores[i].released)
        fail($sformatf(
             "store to 0x%0h of interval %0d was released but the rollback returned to interval %0d",
             {
               stores[i].gran, 4'h0
             },
             stores[i].interval,
             id
             ));
    end
    stores = kept;
    foreach (ivl[k]) if (k > id) keep.push_back(k);
    foreach (keep[i]) ivl.delete(keep[i]);
    foreach (replay_log[i])
    if (replay_log[i].retired && replay_log[i].retire_interval > id) replay_log[i].retired = 0;
    live = ivl[id].state;
    total_insns = ivl[id].insns;
    open_id = id + 1;
    chk_open_id = id + 1;
    main_crc = RDD_CRC_SEED;
    chk_crc = RDD_CRC_SEED;
    open_insns = 0;
    open_entries = 0;
    open_records = 0;
    open_stores = 0;
    open_written = '0;
    close_due = 0;
    tail_open = 0;
    last_boundary = ivl[id].boundary;
    target_id = id;
    note_target(id);
    target_insns = ivl[id].insns;
    discarding = 0;
    compares_stopped = 0;
  endfunction

  // Which verified checkpoint the restore writes came from
  function automatic int find_target();
    bit equal;
    if (target_id >= 0) begin
      equal = 1;
      for (int e = 0; e < RDD_ENTRIES; e++) if (restored[e] !== ivl[target_id].state[e]) equal = 0;
      if (equal) return target_id;
    end
    for (int id = open_id - 1; id >= 0; id--) begin
      if (!ivl.exists(id) || ivl[id].result != RESULT_MATCH) continue;
      equal = 1;
      for (int e = 0; e < RDD_ENTRIES; e++) if (restored[e] !== ivl[id].state[e]) equal = 0;
      if (equal) return id;
    end
    return -1;
  endfunction

  function automatic void restore_write(int lane, logic [1:0] cls, logic [4:0] index,
                                        logic [RDD_XLEN-1:0] value);
    int unsigned entry;
    entry = 2 * restore_count + lane;
    if ({cls, index} !== entry_target(entry))
      fail($sformatf(
           "restore cycle %0d lane %0d writes class %0d index %0d, expected entry %0d",
           restore_count,
           lane,
           cls,
           index,
           entry
           ));
    restored[entry] = value;
    restored_mask[entry] = 1;
  endfunction

  function automatic void finish_rollback();
    int actual;
    if (restore_count != RDD_PAIRS || !(&restored_mask))
      fail($sformatf("rollback resumed after %0d restore cycles", restore_count));
    if (dc_inv_count != 1) fail($sformatf("dc_inv pulsed %0d times in a rollback", dc_inv_count));
    actual = find_target();
    if (actual < 0) begin
      fail("restored state equals no verified checkpoint");
      actual = target_id;
    end else if (actual != target_id) begin
      inexact_targets++;
      if (exact_target)
        fail($sformatf(
             "rollback returned to interval %0d, expected the target %0d", actual, target_id));
      $display("model: rollback returned to interval %0d, newest verified is %0d", actual,
               target_id);
    end
    // A dropped checkpoint whose interval matched leaves the target behind the newest match
    if (actual >= 0) begin
      bit behind;
      behind = 0;
      foreach (ivl[id]) if (id > actual && ivl[id].result == RESULT_MATCH) behind = 1;
      if (behind) older_targets++;
    end
    if (actual >= 0) begin
      if (core_in[MAIN].resume_pc !== ivl[actual].state[RDD_PC_ENTRY])
        fail($sformatf(
             "resume_pc 0x%0h, target PC 0x%0h",
             core_in[MAIN].resume_pc,
             ivl[actual].state[RDD_PC_ENTRY]
             ));
      last_restore_insns = ivl[actual].insns;
      last_restore_boundary = ivl[actual].boundary;
      if (core_in[MAIN].resume_excl) excl_resumes++;
      if (core_in[MAIN].resume_excl !== (replay_log.size() > 0 && replay_log[0].kind == RDD_RPL_EXCL))
        fail($sformatf(
             "resume_excl %0b with %0d logged entries", core_in[MAIN].resume_excl, replay_log.size()
             ));
      rewind_to(actual);
    end
    rollback_length = int'(cycle - (main_ack_cycle > chk_ack_cycle ? main_ack_cycle :
                                     chk_ack_cycle) - 1);
    if (rollback_length_first < 0) rollback_length_first = rollback_length;
    else if (rollback_length != rollback_length_first)
      fail($sformatf(
           "rollback length %0d, earlier rollbacks took %0d", rollback_length, rollback_length_first
           ));
    if (rollback_length > 72) fail($sformatf("rollback length %0d is over 72", rollback_length));
    if (rollback_length != RDD_PAIRS + RDD_CPS_RD_LAT + 5)
      fail($sformatf(
           "rollback length %0d, the rollback schedule gives %0d",
           rollback_length,
           RDD_PAIRS + RDD_CPS_RD_LAT + 5
           ));
    $display("MEASURE rollback_length %0d", rollback_length);
    chk_ar_queue.delete();
    chk_aw_queue.delete();
    roll_phase = ROLL_ACKS;
    main_restore_acked = 0;
    chk_restore_acked = 0;
  endfunction

  // Fabric port checks
  function automatic bit same_request(request_t a, request_t b);
    return a.id == b.id && a.addr == b.addr && a.len == b.len && a.size == b.size &&
        a.burst == b.burst && a.lock == b.lock && a.cache == b.cache && a.prot == b.prot &&
        a.user == b.user;
  endfunction

  function automatic request_t request(logic [RDD_CORE_ID_W-1:0] id, logic [RDD_PADDR_W-1:0] addr,
                                       logic [RDD_AXI_LEN_W-1:0] len, logic [2:0] size,
                                       logic [1:0] burst, logic lock, logic [3:0] cache,
                                       logic [2:0] prot, logic [RDD_AXI_USER_W-1:0] user);
    return '{id, addr, len, size, burst, lock, cache, prot, user, cycle};
  endfunction

  // Main-side cycle of the checker request that a fabric request matches
  function automatic int take_compared(bit write, request_t req);
    int main_cycle;
    string channel;
    channel = write ? "write" : "read";
    main_cycle = write ? take_from(chk_aw_queue, req, channel) :
        take_from(chk_ar_queue, req, channel);
    if (main_cycle < 0) begin
      fail($sformatf(
           "%s request id %0d to 0x%0h reached the fabric with no checker copy",
           channel,
           req.id,
           req.addr
           ));
      return int'(cycle);
    end
    return main_cycle;
  endfunction

  function automatic int take_from(ref request_t queue[$], input request_t req, string channel);
    int main_cycle;
    foreach (queue[i]) begin
      if (same_request(queue[i], req)) begin
        main_cycle = int'(queue[i].cycle) - 2;
        if (queue[i].cycle >= cycle)
          fail($sformatf(
               "%s to 0x%0h reached the fabric before its checker copy was compared",
               channel,
               req.addr
               ));
        queue.delete(i);
        return main_cycle;
      end
    end
    return -1;
  endfunction

  function automatic bit stores_older_unacked(int main_cycle, logic [RDD_LINE_W-1:0] line,
                                              bit any_line);
    foreach (stores[i])
    if (!stores[i].acked && stores[i].retire_cycle < main_cycle &&
          (any_line || stores[i].gran[RDD_GRAN_W-1:RDD_LINE_LSB-RDD_GRAN_LSB] == line))
      return 1;
    return 0;
  endfunction

  function automatic void check_special(string what);
    if (fab_core_outstanding != 0)
      fail($sformatf("%s went out with %0d core requests outstanding", what, fab_core_outstanding));
    foreach (stores[i])
    if (!stores[i].acked && stores[i].interval < open_id)
      fail($sformatf(
           "%s went out before the store to 0x%0h was acknowledged", what, {stores[i].gran, 4'h0}));
    if (pending_count() != 0 || open_records != 0 || !last_boundary || target_id != open_id - 1)
      fail($sformatf("%s went out with the target not at the boundary before it", what));
  endfunction

  function automatic void fabric_read(request_t req);
    int main_cycle;
    bit special;
    outstanding_t out;
    log_entry_t entry;
    main_cycle = take_compared(0, req);
    if (verbose)
      $display(
          "model, cycle %0d: fabric read id %0d addr 0x%0h cache %b",
          cycle,
          req.id,
          req.addr,
          req.cache
      );
    special = (req.cache[1] == 1'b0);
    core_requests++;
    if (special_outstanding) fail("core read went out while a special request was outstanding");
    if (!special) begin
      if (stores_older_unacked(main_cycle, req.addr[RDD_PADDR_W-1:RDD_LINE_LSB], 0))
        fail($sformatf("read of 0x%0h passed an older buffered store to its line", req.addr));
      if (fence_seen && fence_cycle < main_cycle) begin
        foreach (stores[i])
        if (stores[i].seq <= fence_mark && !stores[i].acked)
          fail($sformatf(
               "read of 0x%0h passed the fence before store 0x%0h was acknowledged",
               req.addr,
               {
                 stores[i].gran, 4'h0
               }
               ));
      end
    end else begin
      check_special("device read");
      special_outstanding = 1;
      entry.kind = RDD_RPL_DEV_READ;
      entry.addr = req.addr;
      entry.has_r = 0;
      entry.has_b = 0;
      entry.retired = 0;
      entry.retire_interval = -1;
      replay_log.push_back(entry);
    end
    out.accept_cycle = cycle;
    out.special = special;
    out.is_write = 0;
    out.atomic = 0;
    out.log_index = special ? replay_log.size() - 1 : -1;
    fab_reads[int'(req.id)].push_back(out);
    fab_core_outstanding++;
  endfunction

  function automatic void fabric_write(request_t req);
    outstanding_t out;
    log_entry_t   entry;
    void'(take_compared(1, req));
    core_requests++;
    if (req.user == RDD_AMO_NONE && !req.lock)
      fail($sformatf("core AW to 0x%0h is neither atomic nor exclusive", req.addr));
    check_special(req.lock ? "exclusive store" : "atomic");
    special_outstanding = 1;
    entry.kind = (req.user != RDD_AMO_NONE) ? RDD_RPL_ATOMIC : RDD_RPL_EXCL;
    entry.addr = req.addr;
    entry.has_r = 0;
    entry.has_b = 0;
    entry.retired = 0;
    entry.retire_interval = -1;
    replay_log.push_back(entry);
    out.accept_cycle = cycle;
    out.special = 1;
    out.is_write = 1;
    out.atomic = (req.user != RDD_AMO_NONE);
    out.log_index = replay_log.size() - 1;
    if (out.atomic) fab_reads[int'(req.id)].push_back(out);
    fab_writes[int'(req.id)].push_back(out);
    fab_core_outstanding++;
    aw_order.push_back(-1);
  endfunction

  function automatic void fabric_release();
    int index;
    index = -1;
    foreach (stores[i]) if (index < 0 && !stores[i].released) index = i;
    if (index < 0) begin
      fail($sformatf("store released to 0x%0h with nothing buffered", fab_awaddr));
      aw_order.push_back(-2);
      return;
    end
    releases++;
    if (verbose) $display("model, cycle %0d: release 0x%0h", cycle, fab_awaddr);
    if (stopped()) fail("store released after the pair was declared uncorrectable");
    if (!ivl.exists(
            stores[index].interval
        ) || ivl[stores[index].interval].result != RESULT_MATCH ||
            ivl[stores[index].interval].passed_cycle == 0 ||
            ivl[stores[index].interval].passed_cycle >= cycle || stores[index].interval > target_id)
      fail($sformatf(
           "store to 0x%0h of interval %0d released before the target passed it",
           {
             stores[index].gran, 4'h0
           },
           stores[index].interval
           ));
    if (fab_awaddr !== {stores[index].gran, 4'h0} || fab_awlen !== 0 || fab_awsize !== 3'd4 ||
        fab_awburst !== 2'b01 || fab_awlock !== 0 || fab_awuser !== RDD_AMO_NONE ||
        fab_awcache !== (stores[index].device ? 4'b0000 : 4'b0011))
      fail($sformatf(
           "release AW addr 0x%0h len %0d size %0d cache %b, expected store to 0x%0h%s",
           fab_awaddr,
           fab_awlen,
           fab_awsize,
           fab_awcache,
           {
             stores[index].gran, 4'h0
           },
           stores[index].device ? " (device)" : ""
           ));
    stores[index].released = 1;
    aw_order.push_back(stores[index].seq);
    store_waiting_b.push_back(stores[index].seq);
  endfunction

  function automatic int store_index(int seq);
    foreach (stores[i]) if (stores[i].seq == seq) return i;
    return -1;
  endfunction

  function automatic void pair_write_beats();
    while (aw_order.size() > 0 && w_beats.size() > 0) begin
      int seq;
      int index;
      response_t beat;
      logic [RDD_AXI_STRB_W-1:0] strb;
      seq  = aw_order.pop_front();
      beat = w_beats.pop_front();
      strb = w_strbs.pop_front();
      if (!beat.last) fail("single-beat write without WLAST");
      if (seq < 0) continue;
      index = store_index(seq);
      if (index < 0) continue;
      if (strb !== stores[index].strb || merge_bytes(
              '0, beat.data, strb
          ) !== merge_bytes(
              '0, stores[index].data, strb
          ))
        fail($sformatf(
             "released store to 0x%0h carries strb %h data %h, expected strb %h data %h",
             {
               stores[index].gran, 4'h0
             },
             strb,
             beat.data,
             stores[index].strb,
             stores[index].data
             ));
    end
  endfunction

  function automatic void fabric_store_response(logic [1:0] resp);
    int seq;
    int index;
    if (store_waiting_b.size() == 0) begin
      fail("write response for ID 16 with no released store");
      return;
    end
    seq   = store_waiting_b.pop_front();
    index = store_index(seq);
    if (index >= 0) begin
      stores[index].acked = 1;
      if (resp != 2'b00) release_errors++;
      // Acknowledged stores leave the list once they are the oldest
      while (stores.size() > 0 && stores[0].acked) void'(stores.pop_front());
    end
  endfunction

  function automatic void fabric_core_r(int id);
    outstanding_t out;
    response_t beat;
    if (!fab_reads.exists(id) || fab_reads[id].size() == 0) begin
      fail($sformatf("read data for ID %0d with no read outstanding", id));
      return;
    end
    out = fab_reads[id][0];
    beat.data = fab_rdata;
    beat.resp = fab_rresp;
    beat.last = fab_rlast;
    if (out.special && out.log_index >= 0 && out.log_index < replay_log.size()) begin
      replay_log[out.log_index].r_beat = beat;
      replay_log[out.log_index].has_r  = 1;
    end
    if (out.accept_cycle >= last_halt_rise || !boot_done) deliver_r[id].push_back(beat);
    if (fab_rlast) begin
      void'(fab_reads[id].pop_front());
      if (!out.atomic) begin
        fab_core_outstanding--;
        if (out.special) special_outstanding = 0;
      end
    end
  endfunction

  function automatic void fabric_core_b(int id);
    outstanding_t out;
    if (!fab_writes.exists(id) || fab_writes[id].size() == 0) begin
      fail($sformatf("write response for ID %0d with no write outstanding", id));
      return;
    end
    out = fab_writes[id].pop_front();
    if (out.log_index >= 0 && out.log_index < replay_log.size()) begin
      replay_log[out.log_index].bresp = fab_bresp;
      replay_log[out.log_index].has_b = 1;
    end
    if (out.accept_cycle >= last_halt_rise) deliver_b[id].push_back(fab_bresp);
    fab_core_outstanding--;
    special_outstanding = 0;
  endfunction

  // A response to the main core comes from the fabric or from the replay log
  function automatic void core_r(int id);
    response_t beat;
    if (deliver_r.exists(id) && deliver_r[id].size() > 0) begin
      beat = deliver_r[id].pop_front();
      if (beat.data !== core_in[MAIN].rdata || beat.resp !== core_in[MAIN].rresp || beat.last !== core_in[MAIN].rlast)
        fail($sformatf(
             "R to main core ID %0d carries %h, fabric gave %h", id, core_in[MAIN].rdata, beat.data
             ));
      return;
    end
    foreach (replay_log[i]) begin
      if (!replay_log[i].retired && replay_log[i].has_r && replay_log[i].r_beat.data === core_in[MAIN].rdata) begin
        replay_answers++;
        return;
      end
    end
    fail($sformatf(
         "R to main core ID %0d data %h matches no fabric response or log entry",
         id,
         core_in[MAIN].rdata
         ));
  endfunction

  function automatic void core_b(int id);
    if (deliver_b.exists(id) && deliver_b[id].size() > 0) begin
      logic [1:0] resp;
      resp = deliver_b[id].pop_front();
      if (resp !== core_in[MAIN].bresp)
        fail($sformatf(
             "B to main core ID %0d resp %0d, fabric gave %0d", id, core_in[MAIN].bresp, resp));
      return;
    end
    foreach (replay_log[i]) begin
      if (!replay_log[i].retired && replay_log[i].has_b && replay_log[i].bresp === core_in[MAIN].bresp) begin
        replay_answers++;
        return;
      end
    end
    fail($sformatf("B to main core ID %0d matches no fabric response or log entry", id));
  endfunction

  // Core requests are barred from the rollback start to the resume
  function automatic bit rollback_blocks();
    return (roll_phase == ROLL_AFTER || roll_phase == ROLL_RESTORE) && cycle >= last_rollback_start;
  endfunction

  function automatic bit stopped();
    return uncorr_state && cycle >= uncorr_cycle;
  endfunction

  // Test-side hooks
  function automatic void expect_uncorrectable();
    expect_uncorr_external = 1;
  endfunction

  function automatic int pending_stores();
    int count = 0;
    foreach (stores[i]) if (!stores[i].released) count++;
    return count;
  endfunction

  function automatic int unacked_stores();
    return stores.size();
  endfunction

  function automatic logic [RDD_XLEN-1:0] live_value(int entry);
    return live[entry];
  endfunction

  // Unmarked closes are held back by a rollback, a mismatch, a self-test and the boot
  function automatic bit unmarked_allowed();
    return boot_done && roll_phase == ROLL_NONE && !compares_stopped && !selftest_requested &&
        !uncorr_state;
  endfunction

  // A compared cacheable read still short of the fabric whose line holds an unacknowledged store
  function automatic bit read_held_possible();
    foreach (chk_ar_queue[i]) begin
      if (!chk_ar_queue[i].cache[1]) continue;
      foreach (stores[j])
      if (!stores[j].acked && stores[j].gran[RDD_GRAN_W-1:RDD_LINE_LSB-RDD_GRAN_LSB] ==
            chk_ar_queue[i].addr[RDD_PADDR_W-1:RDD_LINE_LSB])
        return 1;
    end
    return 0;
  endfunction

  // An unmarked close that is not a predicted idle close: an idle close in a run the model
  // cannot time, a held read, or a slot stall with no pending interval. The stall may show at
  // the port a few cycles after the close, so that check is settled later.
  function automatic void check_unmarked_close();
    int pending;
    if (merged_records() == 0) begin
      fail("unmarked close of an interval with no record");
      return;
    end
    if (!unmarked_allowed()) begin
      fail("unmarked close during a rollback, a mismatch or a self-test");
      return;
    end
    if (merged_stores() > 0 && held_seen_cycle + HELD_WINDOW >= cycle) begin
      held_closes++;
      if (held_waiting > 0) begin
        if (held_delay_min < 0 || int'(held_waiting) < held_delay_min)
          held_delay_min = held_waiting;
        if (int'(held_waiting) > held_delay_max) held_delay_max = held_waiting;
      end
      return;
    end
    if (merged_stores() > 0 && !idle_exact && idle_run >= cfg_idle_close) begin
      loose_closes++;
      return;
    end
    pending = pending_now(2);
    if (pending != 0) begin
      fail($sformatf(
           "unmarked close with %0d pending intervals, no held read and no idle run of %0d cycles",
           pending,
           cfg_idle_close
           ));
      return;
    end
    stall_closes++;
    if (int'(cycle - ready_fall_cycle) < stall_delay_min)
      stall_delay_min = int'(cycle - ready_fall_cycle);
    if (int'(cycle - ready_fall_cycle) > stall_delay_max)
      stall_delay_max = int'(cycle - ready_fall_cycle);
    if (stall_seen_cycle + STALL_WINDOW < cycle) begin
      stall_check = 1;
      stall_check_cycle = cycle;
    end
  endfunction

  // Per-cycle model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      int slot;
      int slot2;
      logic [1:0] main_valid;
      logic [1:0] chk_valid;
      record_t main_rec[2];
      record_t chk_rec[2];
      int position;
      logic [RDD_CMP_W-1:0] main_vec;
      logic [RDD_CMP_W-1:0] chk_vec;
      logic [RDD_CMP_GROUPS-1:0] diff;
      request_t req;

      slot  = int'(cycle % HISTORY);
      slot2 = int'((cycle + HISTORY - 2) % HISTORY);

      // Configuration writes apply to the main records retired from the write cycle on, which
      // this model handles two cycles later
      if (cfg_pending && cycle >= cfg_pending_cycle) begin
        case (cfg_pending_addr)
          RDD_REG_IVL_LEN: cfg_ivl_len = int'(cfg_pending_data[10:0]);
          RDD_REG_IDLE_CLOSE: cfg_idle_close = int'(cfg_pending_data[15:0]);
          RDD_REG_RESERVE: cfg_reserve = int'(cfg_pending_data[7:0]);
          RDD_REG_ESC_COUNT: cfg_esc_count = int'(cfg_pending_data[7:0]);
          RDD_REG_ESC_WINDOW: cfg_esc_window = longint'(cfg_pending_data);
          default: ;
        endcase
        cfg_pending = 0;
      end
      if (psel && penable && pready && pwrite && !pslverr) begin
        if (paddr == RDD_REG_CTRL && pwdata[0]) selftest_requested = 1;
        cfg_pending = 1;
        cfg_pending_cycle = cycle + 2;
        cfg_pending_addr = paddr;
        cfg_pending_data = pwdata;
      end

      // Port samples into the delay lines
      main_valid = core_out[MAIN].ret_valid & {2{core_in[MAIN].ret_ready}};
      for (int lane = 0; lane < 2; lane++) begin
        main_rec[lane] = lane_record(core_out[MAIN], lane);
        chk_rec[lane]  = lane_record(core_out[CHK], lane);
      end
      hist_main_valid[slot] = main_valid;
      hist_main_rec[slot] = main_rec;
      main_vec = compare_vector(core_out[MAIN]);
      chk_vec = compare_vector(core_out[CHK]);
      hist_main_cmp[slot] = main_vec;
      hist_irq[slot] = irq_lines;
      hist_halt[slot] = core_in[MAIN].halt;

      // Main records of two cycles ago, with the design's close of the same records
      position = RDD_CLOSE_NONE;
      if (!discarding) begin
        logic [1:0] old_valid;
        record_t old_rec[2];
        bit idle_due;
        old_valid = hist_main_valid[slot2];
        old_rec   = hist_main_rec[slot2];
        position  = process_main(old_valid, old_rec, cycle - 2);

        // Idle run, exact while nothing in it can hold back an unmarked close
        if (old_valid != 2'b00) begin
          idle_run   = 0;
          idle_exact = 1;
        end else begin
          idle_run++;
          if (hist_halt[slot2] || !unmarked_allowed() ||
              (cfg_pending && cfg_pending_addr == RDD_REG_IDLE_CLOSE))
            idle_exact = 0;
        end
        idle_due = old_valid == 2'b00 && idle_exact && idle_run == cfg_idle_close &&
            merged_stores() > 0;
        if (idle_due) idle_predicted++;
        if (old_valid == 2'b00 && design_close == RDD_CLOSE_EMPTY) begin
          if (!idle_due) check_unmarked_close();
          close_main(1);
          position = RDD_CLOSE_EMPTY;
        end else if (idle_due && check_closes && boot_done) begin
          fail($sformatf(
               "no idle close after %0d empty retirement cycles with %0d buffered stores",
               idle_run,
               merged_stores()
               ));
        end
        if (check_closes && boot_done && position != int'(design_close))
          fail($sformatf(
               "close position %0d for the records of cycle %0d, design closed at %0d",
               position,
               cycle - 2,
               design_close
               ));
      end

      // Coverage of a close decided in the cycle a signature mismatch is classified
      if (mismatch_effective != 0 && cycle == mismatch_effective && design_close != RDD_CLOSE_NONE)
        close_coincidences++;

      // Checker records of this cycle
      chk_valid = core_out[CHK].ret_valid & {2{core_in[CHK].ret_ready}};
      if (!discarding) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (chk_valid[lane]) chk_crc = crc_fold(chk_crc, record_word(chk_rec[lane]));
          if ((lane == 0 && position == RDD_CLOSE_L0) || (lane == 1 && position == RDD_CLOSE_L1))
            close_chk(cycle);
        end
        if (position == RDD_CLOSE_EMPTY) close_chk(cycle);
      end

      // Output compare against the main outputs of two cycles ago
      diff = group_diff(hist_main_cmp[slot2], chk_vec);
      if (boot_done && diff != 0 && !main_halt_q) begin
        int group;
        group = 0;
        for (int g = RDD_CMP_GROUPS - 1; g >= 0; g--) if (diff[g]) group = g;
        last_mismatch_to_fault = -1;
        classify(cycle + 2, 1, group);
      end else if (boot_done && diff != 0) begin
        // Halted cores still compare, a difference then is an after-effect or a fault in rollback
        classify(cycle + 2, 1, 0);
      end

      // Idle close must come
      if (main_valid == 0 && !core_in[MAIN].halt && !discarding && !compares_stopped) idle_cycles++;
      else begin
        idle_cycles   = 0;
        idle_reported = 0;
      end
      if (idle_cycles > cfg_idle_close + 16 && open_stores > 0 && !idle_reported) begin
        fail($sformatf(
             "retirement idle for %0d cycles with %0d buffered stores in the open interval and no close",
             idle_cycles,
             open_stores
             ));
        idle_reported = 1;
      end

      // A held read with buffered stores in the open merged interval must close it soon
      if (!discarding && boot_done) begin
        bit held;
        held = read_held_possible();
        if (held) held_seen_cycle = cycle;
        if (held && merged_stores() > 0 && main_valid == 0 && !core_in[MAIN].halt &&
            unmarked_allowed())
          held_waiting++;
        else begin
          held_waiting  = 0;
          held_reported = 0;
        end
        if (held_waiting > HELD_CLOSE_LIMIT && !held_reported) begin
          fail($sformatf(
               "a read waits behind a buffered store with %0d stores in the open interval and no close",
               merged_stores()
               ));
          held_reported = 1;
        end
        if (!core_in[MAIN].halt && !core_in[MAIN].ret_ready) stall_seen_cycle = cycle;
        if (!core_in[MAIN].halt && !core_in[MAIN].ret_ready && ready_q) ready_fall_cycle = cycle;
        ready_q = core_in[MAIN].ret_ready;
        if (stall_check && stall_seen_cycle >= stall_check_cycle - STALL_WINDOW) stall_check = 0;
        if (stall_check && cycle > stall_check_cycle + STALL_WINDOW) begin
          fail($sformatf(
               "unmarked close in cycle %0d with no idle run, held read or retirement stall",
               stall_check_cycle
               ));
          stall_check = 0;
        end
        update_slot_bound();
      end

      // Expected fault output rises
      for (int pair = 0; pair < 2; pair++) begin
        logic [1:0] value;
        value = (pair == 0) ? fault_recovered : fault_uncorr;
        if (expect_rise[pair] && cycle == expect_rise_cycle[pair] && value !== RDD_RAIL_ON &&
            !expect_rise_loose[pair])
          fail($sformatf(
               "%s fault output not asserted in cycle %0d",
               pair == 0 ? "recovered" : "uncorrectable",
               cycle
               ));
        if (expect_rise[pair] && value === RDD_RAIL_ON) begin
          if (cycle < expect_rise_cycle[pair])
            fail($sformatf(
                 "%s fault output asserted in cycle %0d, expected %0d",
                 pair == 0 ? "recovered" : "uncorrectable",
                 cycle,
                 expect_rise_cycle[pair]
                 ));
          else if (cycle > expect_rise_cycle[pair] + (expect_rise_loose[pair] ? 1 : 0))
            fail($sformatf(
                 "%s fault output asserted in cycle %0d, expected %0d",
                 pair == 0 ? "recovered" : "uncorrectable",
                 cycle,
                 expect_rise_cycle[pair]
                 ));
          last_mismatch_to_fault = longint'(cycle) - longint'(expect_rise_cycle[pair]) + 3;
          expect_rise[pair] = 0;
        end
        if (expect_rise[pair] && cycle > expect_rise_cycle[pair] + 1) begin
          fail($sformatf(
               "%s fault output never asserted, expected in cycle %0d",
               pair == 0 ? "recovered" : "uncorrectable",
               expect_rise_cycle[pair]
               ));
          expect_rise[pair] = 0;
        end
      end
      if (fault_recovered === RDD_RAIL_ON && previous_recovered === RDD_RAIL_OFF &&
          !expect_rise[0] && cycle != expect_rise_cycle[0] && cycle != expect_rise_cycle[0] + 1)
        fail("recovered fault output asserted with no predicted recovered fault");
      previous_recovered = fault_recovered;
      if (fault_uncorr === RDD_RAIL_ON && !uncorr_state) begin
        if (!expect_uncorr_external) fail("uncorrectable fault output with no uncorrectable event");
        declare_uncorr(cycle - 1);
        expect_rise[1] = 0;
      end

      // Halt, acknowledges, restore writes and resume
      if (core_in[MAIN].halt && !main_halt_q) begin
        halt_rise_cycle = cycle;
        last_halt_rise  = cycle;
        if (expect_halt) begin
          if (cycle != expect_halt_cycle)
            fail($sformatf("main halt rose in cycle %0d, expected %0d", cycle, expect_halt_cycle));
          last_retire_to_halt = longint'(cycle) - longint'(expect_halt_cycle) + 4;
          expect_halt = 0;
          if (core_in[MAIN].ret_ready) fail("retirement ready high with halt");
        end else if (selftest_requested) begin
          selftests++;
        end else if (!uncorr_state) begin
          fail("main halt rose with no rollback, self-test or uncorrectable fault");
        end
        main_ack_seen = 0;
        chk_ack_seen  = 0;
      end
      if (expect_halt && cycle > expect_halt_cycle) begin
        fail($sformatf("main halt did not rise in cycle %0d", expect_halt_cycle));
        expect_halt = 0;
      end
      if (core_in[MAIN].halt && core_out[MAIN].halt_ack && !main_ack_seen) begin
        main_ack_seen  = 1;
        main_ack_cycle = cycle;
      end
      if (core_in[CHK].halt && core_out[CHK].halt_ack && !chk_ack_seen) begin
        chk_ack_seen  = 1;
        chk_ack_cycle = cycle;
      end
      if (roll_phase == ROLL_AFTER && cycle > halt_wait_end()) roll_phase = ROLL_RESTORE;
      if (core_in[MAIN].dc_inv) dc_inv_count++;
      if (core_in[MAIN].rst_we != 2'b00 && !uncorr_state) begin
        if (roll_phase != ROLL_RESTORE || restore_count >= RDD_PAIRS) begin
          fail("restore write outside a rollback restore");
        end else begin
          if (core_in[MAIN].rst_we != 2'b11)
            fail($sformatf(
                 "restore cycle %0d writes only lanes %b", restore_count, core_in[MAIN].rst_we));
          if (restore_count > 0 && cycle != restore_last_cycle + 1)
            fail("restore writes are not in consecutive cycles");
          restore_write(0, core_in[MAIN].rst_class[1:0], core_in[MAIN].rst_index[4:0],
                        core_in[MAIN].rst_value[63:0]);
          restore_write(1, core_in[MAIN].rst_class[3:2], core_in[MAIN].rst_index[9:5],
                        core_in[MAIN].rst_value[127:64]);
          restore_count++;
          restore_last_cycle = cycle;
        end
      end
      if (core_in[MAIN].resume) begin
        if (core_in[MAIN].halt) fail("resume while halt is still high");
        if (roll_phase == ROLL_RESTORE) begin
          finish_rollback();
          last_resume_cycle = cycle;
        end else if (selftest_requested) begin
          if (core_in[MAIN].resume_pc !== live[RDD_PC_ENTRY])
            fail($sformatf(
                 "self-test resume_pc 0x%0h, live PC 0x%0h",
                 core_in[MAIN].resume_pc,
                 live[RDD_PC_ENTRY]
                 ));
          selftest_requested = 0;
          chk_ar_queue.delete();
          chk_aw_queue.delete();
          last_resume_cycle = cycle;
        end else begin
          fail("resume pulse with no rollback or self-test");
        end
      end
      if (!core_in[MAIN].halt && main_halt_q && !core_in[MAIN].resume) begin
        if (boot_done) fail("halt fell without a resume pulse after boot");
        boot_done = 1;
        if (verbose) $display("model, cycle %0d: boot self-test done", cycle);
      end
      if (roll_phase == ROLL_ACKS) begin
        if (core_out[MAIN].restore_ack) main_restore_acked = 1;
        if (core_out[CHK].restore_ack) chk_restore_acked = 1;
        if (main_restore_acked && chk_restore_acked) roll_phase = ROLL_NONE;
      end
      if (uncorr_state && core_in[MAIN].resume) fail("resume after an uncorrectable fault");
      main_halt_q = core_in[MAIN].halt;
      chk_halt_q  = core_in[CHK].halt;

      // Checker requests, compared once they handshake on the checker port
      if (core_out[CHK].arvalid && core_in[CHK].arready) begin
        req = request(
          core_out[CHK].arid,
          core_out[CHK].araddr,
          core_out[CHK].arlen,
          core_out[CHK].arsize,
          core_out[CHK].arburst,
          core_out[CHK].arlock,
          core_out[CHK].arcache,
          core_out[CHK].arprot,
          '0
        );
        chk_ar_queue.push_back(req);
        if (verbose)
          $display(
              "model, cycle %0d: checker read id %0d addr 0x%0h cache %b",
              cycle,
              core_out[CHK].arid,
              core_out[CHK].araddr,
              core_out[CHK].arcache
          );
      end
      if (core_out[CHK].awvalid && core_in[CHK].awready) begin
        req = request(
          core_out[CHK].awid,
          core_out[CHK].awaddr,
          core_out[CHK].awlen,
          core_out[CHK].awsize,
          core_out[CHK].awburst,
          core_out[CHK].awlock,
          core_out[CHK].awcache,
          core_out[CHK].awprot,
          core_out[CHK].awuser
        );
        chk_aw_queue.push_back(req);
      end

      // New fabric requests from the cores are barred from a mismatch to its resume
      if (fab_arvalid && !(prev_fab_arvalid && !prev_fab_arready) && (rollback_blocks() || stopped()))
        fail($sformatf("new core read to 0x%0h presented during a rollback", fab_araddr));
      if (fab_awvalid && !(prev_fab_awvalid && !prev_fab_awready) &&
          ((!fab_awid[RDD_FAB_ID_W-1] && rollback_blocks()) || stopped()))
        fail($sformatf("new write to 0x%0h presented after the pair stopped", fab_awaddr));
      prev_fab_arvalid = fab_arvalid;
      prev_fab_arready = fab_arready;
      prev_fab_awvalid = fab_awvalid;
      prev_fab_awready = fab_awready;

      // Fabric handshakes
      if (fab_arvalid && fab_arready) begin
        if (fab_arid[RDD_FAB_ID_W-1]) fail("fabric read with the store ID");
        req = request(
          fab_arid[RDD_CORE_ID_W-1:0],
          fab_araddr,
          fab_arlen,
          fab_arsize,
          fab_arburst,
          fab_arlock,
          fab_arcache,
          fab_arprot,
          '0
        );
        fabric_read(req);
      end
      if (fab_awvalid && fab_awready) begin
        if (fab_awid == RDD_FAB_ID_STORE) begin
          fabric_release();
        end else begin
          req = request(
            fab_awid[RDD_CORE_ID_W-1:0],
            fab_awaddr,
            fab_awlen,
            fab_awsize,
            fab_awburst,
            fab_awlock,
            fab_awcache,
            fab_awprot,
            fab_awuser
          );
          fabric_write(req);
        end
      end
      if (fab_wvalid && fab_wready) begin
        w_beats.push_back('{data: fab_wdata, resp: 2'b00, last: fab_wlast});
        w_strbs.push_back(fab_wstrb);
      end
      pair_write_beats();
      if (fab_bvalid && fab_bready) begin
        if (fab_bid == RDD_FAB_ID_STORE) fabric_store_response(fab_bresp);
        else fabric_core_b(int'(fab_bid));
      end
      if (fab_rvalid && fab_rready) fabric_core_r(int'(fab_rid));

      // Responses, invalidations and interrupts toward the main core
      if (core_in[MAIN].rvalid && core_out[MAIN].rready) core_r(int'(core_in[MAIN].rid));
      if (core_in[MAIN].bvalid && core_out[MAIN].bready) core_b(int'(core_in[MAIN].bid));
      if (fab_inv_valid && fab_inv_ready) inv_queue.push_back(fab_inv_addr);
      if (core_in[MAIN].inv_valid && core_out[MAIN].inv_ready) begin
        if (inv_queue.size() == 0) fail("invalidation to the main core that the fabric never sent");
        else if (inv_queue.pop_front() !== core_in[MAIN].inv_addr)
          fail($sformatf("invalidation of line 0x%0h out of order", core_in[MAIN].inv_addr));
      end
      for (int delay = 1; delay < IRQ_DELAYS; delay++) begin
        if (cycle >= HISTORY && core_in[MAIN].irq !== hist_irq[int'((cycle + HISTORY - delay) % HISTORY)] &&
            core_in[MAIN].irq !== '0)
          irq_delay_ok[delay] = 0;
      end
      irq_delay_ok[0] = 0;

      // Drained status may lag, but never claims drained with an old store buffered
      if (core_in[MAIN].st_drained && boot_done) begin
        foreach (stores[i])
        if (!stores[i].acked && stores[i].retire_cycle + 8 < cycle && !uncorr_state &&
              !discarding && !compares_stopped) begin
          fail($sformatf(
               "st_drained high with the store to 0x%0h of cycle %0d not acknowledged",
               {
                 stores[i].gran, 4'h0
               },
               stores[i].retire_cycle
               ));
          break;
        end
      end
    end
  end

  // End-of-test checks
  function automatic void final_check(bit expect_drained);
    if (expect_drained && !uncorr_state) begin
      if (stores.size() != 0)
        fail($sformatf("%0d buffered stores never released or acknowledged", stores.size()));
    end
    if (irq_delay_ok == 0) fail("interrupt lines reach the main core with no fixed delay");
  endfunction
endmodule
