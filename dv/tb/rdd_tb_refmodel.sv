// Behavioral reference model of the block at its ports
module rdd_tb_refmodel
  import rdd_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input longint unsigned cycle,
    input logic [1:0] design_close,
    input core_in_t core_in[RDD_CORES],
    input core_out_t core_out[RDD_CORES],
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
    input logic [1:0] fab_inv_core,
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
    input logic fabric_idle,
    input logic [1:0] mode_split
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
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int DROP_NONE = 0;
  localparam int DROP_FULL = 1;
  localparam int DROP_SHORT = 2;
  localparam int UNMARKED_NONE = 0;
  localparam int UNMARKED_HELD = 1;
  localparam int UNMARKED_IDLE = 2;
  localparam int UNMARKED_STALL = 3;
  // The two prefetch queues of a parity group count full in its free count
`ifdef RDD_REDUCED
  localparam int QUEUE_SLOTS = 8;
`else
  localparam int QUEUE_SLOTS = 16;
`endif
  localparam int TAG_LEAD_MAX = (1 << RDD_TAG_W) - 10;

  // The resynchronization close of main cycle S+1 is compared in S+6, and the rollback
  // schedule follows the later of that and the halt wait
  localparam int RESYNC_COMPARE = 6;
  localparam int RESYNC_MAX = 80;
  localparam int RESYNC_LENGTH = RESYNC_COMPARE + RDD_PAIRS + RDD_CPS_RD_LAT + 5;
  localparam int NO_CORE = -1;

  typedef struct {
    logic [RDD_SIG_W-1:0] main_sig;
    logic [RDD_SIG_W-1:0] chk_sig;
    logic [RDD_SIG_W-1:0] third_sig;
    bit sig_main_chk;
    bit sig_main_third;
    bit sig_chk_third;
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
    longint unsigned count_cycle;
    bit compared;
    int drop_kind;
    longint unsigned drop_cycle;
    int map_write[RDD_MAP_ENTRIES];
    longint unsigned map_in;
    longint unsigned map_out;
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
    longint unsigned ack_cycle;
    int ring_pos;
  } store_t;

  // A compared core read in checker handshake order, until it leaves the head
  typedef struct {
    longint unsigned handshake;
    logic [RDD_CORE_ID_W-1:0] id;
    logic [RDD_PADDR_W-1:0] addr;
    logic [3:0] cache;
    bit sent;
    longint unsigned sent_cycle;
  } queued_read_t;

  // Live map change, seen in the free count from cycle due on
  typedef struct {
    longint unsigned due;
    int entry;
    int write;
  } live_change_t;

  typedef struct {
    longint unsigned when;
    int source;
    logic [RDD_CMP_GROUPS-1:0] main_chk;
    logic [RDD_CMP_GROUPS-1:0] main_third;
    logic [RDD_CMP_GROUPS-1:0] chk_third;
  } output_mismatch_t;

  typedef struct {
    longint unsigned from;
    int unsigned value;
  } setting_t;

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
    longint unsigned issue_cycle;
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
  int unsigned replay_error_answers = 0;
  int unsigned empty_closes = 0;
  int unsigned selftests = 0;
  int unsigned restores = 0;
  int unsigned close_coincidences = 0;
  int unsigned dropped = 0;
  int unsigned short_drops = 0;
  int unsigned full_closes = 0;
  int unsigned idle_predicted = 0;
  int unsigned held_closes = 0;
  int unsigned stall_closes = 0;
  int unsigned full_count_only = 0;
  int unsigned full_at_match = 0;
  int unsigned lead_untargeted = 0;

  // Store-watermark closes and those of them that count in the cycle a
  // compare is classified
  int unsigned store_closes = 0;
  int unsigned store_close_coincidences = 0;
  bit store_close_now;

  // Pauses inside an instruction that met a held-read or idle condition
  int unsigned split_held_pauses = 0;
  int unsigned split_idle_pauses = 0;
  bit short_possible = 0;
  longint unsigned short_possible_cycle = 0;
  int short_dropped_ids[$];
  int unsigned close_run = 0;
  int unsigned close_run_max = 0;
  longint unsigned last_close_cycle = 0;
  longint unsigned mismatch_effective = 0;
  int first_record_class = -1;
  int first_record_source = -1;
  int first_record_core = 0;
  longint unsigned first_record_cycle = 0;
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

  // Released stores still sent from the fabric port's AW queue after uncorrectable
  localparam int unsigned FAB_AW_QUEUE_DEPTH = 2;
  int unsigned late_releases = 0;
  logic [1:0] previous_recovered;
  logic [1:0] previous_uncorr;
  bit expect_uncorr_external = 0;
  bit check_closes = 1;
  bit verbose = 0;
  bit trace = 0;
  bit [IRQ_DELAYS-1:0] irq_delay_ok = '1;

  // Triple build: outvotes, resynchronizations and the masked core
  int unsigned outvotes[RDD_CORES];
  int unsigned resyncs = 0;
  int unsigned resync_rollbacks = 0;
  int unsigned resync_closes = 0;
  int unsigned masked_events = 0;
  bit resync = 0;
  bit resync_rolled = 0;
  bit resync_pair_differed = 0;
  longint unsigned mask_until = 0;
  int masked = NO_CORE;
  longint unsigned resync_start = 0;
  longint unsigned resync_close_cycle = 0;
  bit resync_close_due = 0;
  int resync_length = -1;
  int resync_length_first = -1;
  longint last_reexecuted = -1;
  longint unsigned retired_at_halt = 0;

  // Latest classified vote event, and the first difference of the voting pair of the latest
  // resynchronization, for the tests that aim at one of them
  longint unsigned last_vote_cycle = 0;
  int last_vote_core = NO_CORE;
  bit last_vote_sig = 0;
  longint unsigned pair_diff_cycle = 0;
  bit pair_diff_sig = 0;
  int pair_diff_rule = -1;
  int unsigned cont_rollbacks = 0;

  // A classified difference (a vote event in the triple build) blocks new core requests from
  // its T+2, but the model classifies it one cycle later, so each cycle's fabric requests are
  // kept and checked in the next one
  longint unsigned block_cycle = NEVER;
  int unsigned blocks = 0;
  int unsigned blocks_waiting = 0;
  bit core_ar_new_q;
  bit core_aw_new_q;
  logic [RDD_PADDR_W-1:0] core_ar_addr_q;
  logic [RDD_PADDR_W-1:0] core_aw_addr_q;
  bit core_blocked_q;
  bit aw_new_q;
  bit aw_core_q;
  int unsigned aw_beats_q;
  bit w_new_q;

  // AWs on the fabric port in order, with the W beats each still owes, and W beats that came
  // ahead of their AW, for the rule that a core write beat goes out in a block only when its AW
  // went out before the block
  typedef struct {
    bit core;
    bit blocked;
    longint unsigned cycle;
    int unsigned beats;
  } aw_shown_t;
  aw_shown_t aw_shown[$];
  longint unsigned w_early[$];
  bit w_early_blocked[$];

  // Configuration as written over APB. Interval length, idle count and reserve keep the cycle
  // of each write's access phase, because each applies at its own lag.
  setting_t ivl_len_writes[$];
  setting_t idle_close_writes[$];
  setting_t reserve_writes[$];
  int unsigned cfg_ivl_len;
  int unsigned cfg_idle_close;
  int unsigned cfg_reserve;
  bit cfg_pending;
  longint unsigned cfg_pending_cycle;
  logic [RDD_APB_ADDR_W-1:0] cfg_pending_addr;
  logic [RDD_APB_DATA_W-1:0] cfg_pending_data;
  int unsigned cfg_esc_count;
  longint unsigned cfg_esc_window;

  // Main stream
  interval_t ivl[int];
  int open_id;
  int chk_open_id;
  logic [RDD_SIG_W-1:0] main_crc;
  logic [RDD_SIG_W-1:0] chk_crc;
  logic [RDD_SIG_W-1:0] third_crc;
  int third_open_id;
  int previous_position;
  logic [RDD_CMP_GROUPS-1:0] vote_main_chk;
  logic [RDD_CMP_GROUPS-1:0] vote_main_third;
  logic [RDD_CMP_GROUPS-1:0] vote_chk_third;
  int unsigned open_insns;
  int unsigned open_entries;
  int unsigned open_records;
  int unsigned open_stores;
  bit close_due;
  longint unsigned total_insns;
  state_t live;
  bit [RDD_MAP_ENTRIES-1:0] written;
  bit last_boundary;
  bit last_continued;
  bit split_held_seen;
  bit split_idle_seen;
  int target_id;
  int last_rollback_target;
  bit last_rollback_valid;
  bit discarding;
  bit compares_stopped;
  int oldest_pending;
  longint unsigned open_first_cycle;
  int results_due[$];
  output_mismatch_t output_mismatches[$];

  // Events of the cycle being decided
  bit match_now;
  bit close_now;
  bit rows_full;
  int leaving_target;
  longint unsigned last_free_event;

  // Writes held by the maps, for the free count of each parity group
  int write_seq;
  int live_write[RDD_MAP_ENTRIES];
  int seen_write[RDD_MAP_ENTRIES];
  live_change_t live_changes[$];
  int map_ids[$];
  int unsigned referenced[2];

  // T+3 of the last mismatch that started a rollback or was uncorrectable
  longint unsigned stop_cycle;

  // Compared core reads toward the fabric
  queued_read_t read_queue[$];
  bit main_r_waiting;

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
  logic [RDD_CMP_W-1:0] hist_chk_cmp[HISTORY];
  bit hist_main_ar[HISTORY];
  bit hist_main_aw[HISTORY];
  request_t hist_main_ar_req[HISTORY];
  request_t hist_main_aw_req[HISTORY];
  logic [RDD_IRQ_W-1:0] hist_irq[HISTORY];
  logic hist_halt[HISTORY];
  logic hist_ready[HISTORY];

  // Rollback and halt tracking
  int roll_phase;
  longint unsigned expect_halt_cycle;
  bit expect_halt;
  longint unsigned expect_rise_cycle[3];
  bit expect_rise[3];
  bit expect_rise_loose[3];
  longint unsigned halt_rise_cycle;
  longint unsigned last_halt_high;
  bit main_halt_q;
  bit chk_halt_q;
  longint unsigned main_ack_cycle;
  longint unsigned chk_ack_cycle;
  bit main_ack_seen;
  bit chk_ack_seen;
  bit main_restore_acked;
  bit chk_restore_acked;
  bit third_halt_q;
  longint unsigned third_ack_cycle;
  bit third_ack_seen;
  bit third_restore_acked;
  // A halt acknowledge counts only after the core's halt_ack has been low, or its restore_ack
  // has pulsed, since halt last fell at its port, so one held over the boot halt never counts
  bit [2:0] ack_armed;
  int restore_count;
  longint unsigned restore_last_cycle;
  state_t restored;
  bit [RDD_ENTRIES-1:0] restored_mask;
  int dc_inv_count;
  bit selftest_requested;

  // Ready hold of a requested self-test from W+2, where W is the access phase of the request or
  // R-1 after a resume it waited for. The halt is due three cycles after the first held cycle
  // whose newest main record ends its instruction.
  bit st_hold_armed;
  bit st_hold_waited;
  longint unsigned st_hold_w;
  longint unsigned st_halt_due;
  longint unsigned st_request_cycle;

  // Raises of ready in the hold, in W+4 and every third cycle after, at most ST_RAISES. A record
  // still continued after the last one is decided in W+14 by the target: with one the pair halts
  // inside the instruction in W+17, where the request becomes a rollback first (the fallback),
  // and without one the request is dropped. The hold step sees a target two cycles after the
  // cycle in which its match counts. The interface does not say from which cycle STATUS bit 4
  // shows a new target, so a match that counts from W+11 to W+14 allows either outcome (a loose
  // decision). The fallbacks that holds predict and those that start are counted apart, because
  // a rollback classified first replaces one.
  localparam int ST_RAISES = 4;
  localparam int ST_DECISION = 3 * ST_RAISES;
  int unsigned st_raises;
  longint unsigned st_raise_cycles[$];
  bit st_fallback;
  bit st_drop_due;
  bit st_loose;
  longint unsigned st_target_match;
  int unsigned st_fallbacks = 0;
  int unsigned st_fallbacks_due = 0;
  int unsigned st_loose_decisions = 0;
  int unsigned st_drops = 0;
  int unsigned st_drop_status_checks = 0;
  int unsigned st_drop_ready_lows = 0;

  // STATUS after a drop in D (W+14): bits 2 and 9 read 0 from a setup phase in D+1, bit 2 up to
  // the access phase of the next request and bit 9 up to the start cycle L of the next test
  localparam int STATUS_ST_ACTIVE = 2;
  localparam int STATUS_ST_DONE = 9;
  longint unsigned st_drop_cycle;
  longint unsigned st_drop_next_request;
  longint unsigned st_drop_end;
  longint unsigned st_fallback_start = 0;

  // A second request while one holds. Up to W+12 it joins the waiting one and is dropped with
  // it. From W+13 it waits for the decision, and once the waiting one is dropped it holds as a
  // request of its own from its own access phase.
  longint unsigned st_late_request;
  int unsigned st_joined_requests = 0;
  int unsigned st_own_holds = 0;

  // A pair that shows STATUS bit 3 in the read of W+14 drops the request as an uncorrectable
  // pair does and keeps bit 9. We take bit 3 as set from the cycle in which fault_uncorr rises,
  // so a rise in W+15 shows only if the design reads STATUS in the access phase, and that read
  // decides the outcome.
  localparam int STATUS_UNCORR = 3;
  int unsigned st_uncorr_drops = 0;
  bit st_uncorr_loose;

  // Newest record retired at the main port
  bit port_continued;
  logic [RDD_XLEN-1:0] port_continued_pc;
  longint unsigned port_cont_cycle;
  int unsigned st_inside_cases = 0;
  int unsigned st_waited_halts = 0;
  bit [2:0] restore_owed;
  bit [1:0] port_halt_q;

  // Start cycle L of a requested self-test, found after the halt that the test raised
  bit st_halted;
  longint unsigned st_halt_cycle;
  longint unsigned st_start;
  int unsigned st_start_events = 0;
  int unsigned st_window_events = 0;
  longint unsigned st_last_start;
  longint unsigned st_last_resume;

  bit boot_done;
  longint unsigned esc_window_start;
  int unsigned esc_window_count;
  bit esc_window_open;
  int unsigned idle_run;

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
  logic prev_fab_wvalid;
  logic prev_fab_wready;

  // Split mode. The mode changes at the end of D of a switch, and mode_history keeps the first
  // cycle of every mode after reset.
  localparam int SW_NONE = 0;
  localparam int SW_WAIT = 1;
  localparam int SW_HALT = 2;
  localparam int SW_DRAIN = 3;
  localparam int SW_RESTORE = 4;
  localparam int SWITCH_LENGTH = RDD_PAIRS + RDD_CPS_RD_LAT + 5;

  typedef struct {
    longint unsigned from;
    bit split;
  } mode_change_t;

  // A checker store record of split mode, released in program order with free merging
  typedef struct {
    logic [RDD_GRAN_W-1:0] gran;
    logic [RDD_AXI_DATA_W-1:0] data;
    logic [RDD_AXI_STRB_W-1:0] strb;
    bit device;
    bit joins;
    longint unsigned retire_cycle;
    bit released;
    int group;
    bit acked;
    longint unsigned ack_cycle;
    int ring_pos;
  } chk_store_t;

  // A core request of split mode at its own port, until the fabric takes it
  typedef struct {
    request_t req;
    longint unsigned handshake;
  } own_request_t;

  bit split_mode;
  bit mode_req;
  bit cfg_split_en;
  logic [63:0] cfg_split_pc;
  bit locked;
  mode_change_t mode_history[$];
  longint unsigned recoverable_since;
  longint unsigned mode_write_cycle;
  bit mode_written;
  int sw_phase;
  bit sw_to_split;
  bit sw_waited;
  longint unsigned sw_earliest;
  longint unsigned sw_request_from;
  longint unsigned sw_s;
  longint unsigned sw_a;
  longint unsigned sw_d;
  longint unsigned sw_r;
  bit sw_a_known;
  bit sw_d_known;
  bit sw_first_diff;
  bit ms_expect;
  bit fault_switch;
  longint unsigned fault_switch_from;
  int unsigned switches = 0;
  int unsigned switches_at_reset = 0;
  int unsigned switches_to_split = 0;
  int unsigned switches_to_lockstep = 0;
  int switch_length = -1;
  int unsigned switch_mismatches = 0;
  int unsigned switch_after_events = 0;
  int unsigned switch_uncorr = 0;
  longint unsigned switch_mismatch_cycle = 0;
  bit sw_waited_at_s;
  bit st_after_switch;
  int sw_results_in_halt;
  longint unsigned last_resume_before_switch;
  int sw_pending_at_s;
  int sw_unacked_at_s;
  int sw_chk_unacked_at_s;
  bit sw_chk_busy_at_s;
  bit sw_chk_special_at_s;
  bit sw_both_halves;
  bit sw_half_wrapped;
  longint unsigned last_switch_start = 0;
  longint unsigned last_switch_a = 0;
  longint unsigned last_switch_d = 0;
  longint unsigned last_switch_resume = 0;
  bit last_switch_to_split = 0;
  int unsigned status_checks = 0;
  int unsigned mode_errors_predicted = 0;
  int unsigned selftest_refused = 0;
  int unsigned inv_dropped_switch = 0;
  int unsigned inv_dropped_mask = 0;
  int unsigned inv_split_main = 0;
  int unsigned inv_split_chk = 0;
  int unsigned inv_lock_masked = 0;
  int unsigned chk_releases = 0;
  int unsigned chk_merged = 0;
  int unsigned chk_special = 0;
  int unsigned chk_requests = 0;
  int unsigned chk_responses = 0;
  int unsigned chk_dropped = 0;
  int unsigned own_line_holds = 0;
  int unsigned other_line_reads = 0;
  int unsigned held_split_loose = 0;
  longint unsigned chk_halt_high = 0;
  longint unsigned chk_halt_rise = 0;
  bit chk_halt_seen_q;

  // Checker side of split mode
  chk_store_t chk_stores[$];
  int chk_group_seq;
  bit chk_boundary_since;
  int chk_fence_mark;
  longint unsigned chk_fence_cycle;
  bit chk_fence_seen;
  int chk_store_waiting_b[$];
  int chk_aw_groups[$];
  int chk_core_outstanding;
  bit chk_special_outstanding;
  own_request_t main_own_ar[$];
  own_request_t main_own_aw[$];
  own_request_t chk_own_ar[$];
  own_request_t chk_own_aw[$];
  outstanding_t chk_reads[int][$];
  outstanding_t chk_writes[int][$];
  response_t chk_deliver_r[int][$];
  logic [1:0] chk_deliver_b[int][$];
  logic [RDD_LINE_W-1:0] chk_inv_queue[$];
  int main_core_outstanding;

  // Store buffer ring positions, for the tests that aim at a wrapped ring or half
  int ring_tail;
  int half_tail[2];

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
    third_crc = RDD_CRC_SEED;
    third_open_id = 0;
    previous_position = RDD_CLOSE_NONE;
    open_insns = 0;
    open_entries = 0;
    open_records = 0;
    open_stores = 0;
    close_due = 0;
    total_insns = 0;
    resync = 0;
    masked = NO_CORE;
    resync_close_due = 0;
    first_record_core = 0;
    foreach (live[e]) live[e] = '0;
    written = '0;
    last_boundary = 0;
    last_continued = 0;
    split_held_seen = 0;
    split_idle_seen = 0;
    target_id = -1;
    target_valid = 0;
    target_insns = 0;
    last_rollback_valid = 0;
    last_rollback_target = -1;
    discarding = 0;
    compares_stopped = 0;
    uncorr_state = 0;
    late_releases = 0;
    first_record_class = -1;
    first_record_source = -1;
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
    third_halt_q = 1;
    ack_armed = '0;
    st_last_start = NEVER;
    st_last_resume = NEVER;
    selftest_requested = 0;
    st_halted = 0;
    st_start = NEVER;
    st_hold_armed = 0;
    st_hold_waited = 0;
    st_halt_due = NEVER;
    st_request_cycle = NEVER;
    st_drop_cycle = NEVER;
    st_drop_next_request = NEVER;
    st_drop_end = NEVER;
    st_late_request = NEVER;
    st_uncorr_loose = 0;
    clear_raises();
    port_continued = 0;
    port_continued_pc = '0;
    port_cont_cycle = 0;
    restore_owed = '0;
    port_halt_q = '1;
    boot_done = 0;
    esc_window_open = 0;
    idle_run = 0;
    dropped = 0;
    full_closes = 0;
    short_possible = 0;
    short_dropped_ids.delete();
    oldest_pending   = 0;
    open_first_cycle = NEVER;
    results_due.delete();
    output_mismatches.delete();
    match_now = 0;
    close_now = 0;
    rows_full = 0;
    leaving_target = -1;
    last_free_event = NEVER;
    write_seq = 0;
    foreach (live_write[e]) live_write[e] = 0;
    foreach (seen_write[e]) seen_write[e] = 0;
    live_changes.delete();
    map_ids.delete();
    referenced = '{0, 0};
    stop_cycle = NEVER;
    block_cycle = NEVER;
    core_ar_new_q = 0;
    core_aw_new_q = 0;
    core_blocked_q = 0;
    aw_new_q = 0;
    w_new_q = 0;
    aw_shown.delete();
    w_early.delete();
    w_early_blocked.delete();
    read_queue.delete();
    main_r_waiting = 0;
    ivl_len_writes.delete();
    idle_close_writes.delete();
    reserve_writes.delete();
    restore_count = 0;
    restored_mask = '0;
    dc_inv_count  = 0;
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
    foreach (hist_main_valid[i]) hist_main_valid[i] = '0;
    foreach (hist_main_ar[i]) hist_main_ar[i] = 0;
    foreach (hist_main_aw[i]) hist_main_aw[i] = 0;
    foreach (hist_halt[i]) hist_halt[i] = 1;
    foreach (hist_ready[i]) hist_ready[i] = 0;
    last_halt_high = 0;
    split_mode = 0;
    mode_req = 0;
    cfg_split_en = 0;
    cfg_split_pc = '0;
    locked = 0;
    mode_history.delete();
    mode_history.push_back('{0, 0});
    recoverable_since = NEVER;
    mode_written = 0;
    sw_phase = SW_NONE;
    sw_to_split = 0;
    sw_waited = 0;
    sw_a_known = 0;
    sw_d_known = 0;
    sw_first_diff = 0;
    ms_expect = 0;
    fault_switch = 0;
    chk_stores.delete();
    chk_group_seq = 0;
    chk_boundary_since = 0;
    chk_fence_seen = 0;
    chk_fence_mark = -1;
    chk_store_waiting_b.delete();
    chk_aw_groups.delete();
    chk_core_outstanding = 0;
    chk_special_outstanding = 0;
    main_own_ar.delete();
    main_own_aw.delete();
    chk_own_ar.delete();
    chk_own_aw.delete();
    chk_reads.delete();
    chk_writes.delete();
    chk_deliver_r.delete();
    chk_deliver_b.delete();
    chk_inv_queue.delete();
    main_core_outstanding = 0;
    chk_halt_seen_q = 1;
    last_core_busy = 0;
    st_after_switch = 0;
    last_store_b = 0;
    fault_switch_from = NEVER;
    last_switch_resume = 0;
    switches_at_reset = switches;
    chk_release_aw.delete();
    foreach (status_hist[i]) status_hist[i] = '0;
    foreach (fault_switch_hist[i]) fault_switch_hist[i] = 0;
    foreach (switch_count_hist[i]) switch_count_hist[i] = 0;
    ring_tail = 0;
    half_tail = '{0, 0};
  endfunction

  // Known answer of the CRC on "123456789", the catalogue check value without its final XOR
  initial begin
    logic [RDD_SIG_W-1:0] crc;
    string text;
    verbose = $test$plusargs("model_verbose");
    trace = $test$plusargs("model_trace");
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

  // Closed intervals whose compare has not counted, the mismatched one included
  function automatic int pending_count();
    return open_id - oldest_pending;
  endfunction

  function automatic int kept_pending_count();
    int count = 0;
    for (int id = oldest_pending; id < open_id; id++) if (ivl[id].kept) count++;
    return count;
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

  // Setting in force in the cycle given. Each setting is asked for at one lag, so the cycles
  // only grow and applied writes can go.
  function automatic void apply_setting(ref setting_t writes[$], ref int unsigned value,
                                        input longint unsigned when);
    while (writes.size() > 0 && writes[0].from <= when) value = writes.pop_front().value;
  endfunction

  // Distinct writes of each parity group held by the live map, the target and the kept
  // pending checkpoints, as the maps stand in cycle when
  function automatic void advance_live(longint unsigned when);
    while (live_changes.size() > 0 && live_changes[0].due <= when) begin
      live_change_t change;
      change = live_changes.pop_front();
      seen_write[change.entry] = change.write;
    end
  endfunction

  function automatic void count_referenced(longint unsigned when);
    bit held[int];
    int keep[$];
    advance_live(when);
    referenced = '{0, 0};
    for (int e = 0; e < RDD_MAP_ENTRIES; e++) begin
      if (seen_write[e] != 0 && !held.exists(seen_write[e])) begin
        held[seen_write[e]] = 1;
        referenced[e%2]++;
      end
    end
    foreach (map_ids[i]) begin
      int id;
      id = map_ids[i];
      if (!ivl.exists(id) || ivl[id].map_out <= when) continue;
      keep.push_back(id);
      if (ivl[id].map_in > when) continue;
      for (int e = 0; e < RDD_MAP_ENTRIES; e++) begin
        if (ivl[id].map_write[e] != 0 && !held.exists(ivl[id].map_write[e])) begin
          held[ivl[id].map_write[e]] = 1;
          referenced[e%2]++;
        end
      end
    end
    map_ids = keep;
  endfunction

  // The free count stops at zero, so the reduced build's groups, whose queues count all 8
  // slots, are short at any RESERVE of 1 or more and never at 0
  function automatic int free_count(int group);
    int count;
    count = RDD_GROUP_SLOTS - int'(referenced[group]) - QUEUE_SLOTS;
    return (count < 0) ? 0 : count;
  endfunction

  // A dropped checkpoint leaves the free count in cycle leave
  function automatic void drop_checkpoint(int id, int kind, longint unsigned when,
                                          longint unsigned leave);
    ivl[id].kept = 0;
    ivl[id].drop_kind = kind;
    ivl[id].drop_cycle = when;
    ivl[id].map_out = leave;
    dropped++;
    if (kind == DROP_SHORT) begin
      short_drops++;
      short_dropped_ids.push_back(id);
      if (!short_possible) begin
        short_possible = 1;
        short_possible_cycle = when;
      end
    end else begin
      full_closes++;
    end
    if (verbose)
      $display(
          "model, cycle %0d: checkpoint %0d dropped in cycle %0d (%s)",
          cycle,
          id,
          when,
          kind == DROP_SHORT ? "short pool" : "full list"
      );
  endfunction

  // A close counting in cycle when. Once the cycle's match is applied, a close that finds every
  // pending row held by a kept checkpoint drops the oldest of them, however many intervals are
  // pending, and the new checkpoint takes its place if every row was in use.
  function automatic void close_main(bit empty, longint unsigned when);
    interval_t entry;
    int kept[$];
    for (int id = oldest_pending; id < open_id; id++) if (ivl[id].kept) kept.push_back(id);
    if (kept.size() > RDD_PENDING)
      fail($sformatf("%0d kept pending checkpoints at a close", kept.size()));

    // Closes where the pending intervals and the kept checkpoints disagree on a full list
    if (pending_count() >= RDD_PENDING && kept.size() < RDD_PENDING && !match_now)
      full_count_only++;
    if (kept.size() >= RDD_PENDING && match_now) full_at_match++;

    if (kept.size() >= RDD_PENDING) begin
      drop_checkpoint(kept[0], DROP_FULL, when, rows_full ? when + 3 : when + 2);
      if (!rows_full) last_free_event = when;
    end

    if (closes > 0 && when == last_close_cycle + 1) close_run++;
    else close_run = 1;
    if (close_run > close_run_max) close_run_max = close_run;
    last_close_cycle = when;
    entry.main_sig = main_crc;
    entry.chk_sig = '0;
    entry.third_sig = '0;
    entry.sig_main_chk = 0;
    entry.sig_main_third = 0;
    entry.sig_chk_third = 0;
    entry.chk_closed = 0;
    entry.close_cycle = when + 1;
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
    entry.count_cycle = when;
    entry.compared = 0;
    entry.drop_kind = DROP_NONE;
    entry.drop_cycle = 0;
    entry.map_write = live_write;
    entry.map_in = when + 3;
    entry.map_out = NEVER;
    ivl[open_id] = entry;
    map_ids.push_back(open_id);
    if (verbose)
      $display(
          "model, cycle %0d: close %0d%s counts in cycle %0d after %0d instructions, pc %h",
          cycle,
          open_id,
          empty ? " (unmarked)" : "",
          when,
          total_insns,
          live[RDD_PC_ENTRY]
      );
    open_id++;
    main_crc = RDD_CRC_SEED;
    open_insns = 0;
    open_entries = 0;
    open_records = 0;
    open_stores = 0;
    open_first_cycle = NEVER;
    close_due = 0;
    tail_open = 0;
    close_now = 1;
    closes++;
    if (empty) empty_closes++;
  endfunction

  // Short-pool drop in cycle when, decided once every event of that cycle is known
  function automatic void short_drop(longint unsigned when, logic halted);
    int unsigned reserve;
    int lead;
    if (match_now || close_now || pending_count() == 0) return;
    if (halted || when == stop_cycle) return;
    if (!ivl[oldest_pending].kept) return;
    if (pending_count() == 1 && !(open_first_cycle != NEVER && open_first_cycle + 2 <= when))
      return;
    if (last_free_event != NEVER && last_free_event + 4 >= when) return;
    apply_setting(reserve_writes, cfg_reserve, when - 2);
    reserve = cfg_reserve;
    count_referenced(when - 3);
    if (!(free_count(0) < int'(reserve) || free_count(1) < int'(reserve))) return;
    // Before the first target the lead counts from interval -1, the tag before interval 0
    lead = open_id - target_id;
    if (lead > TAG_LEAD_MAX) begin
      if (target_id < 0 && lead == TAG_LEAD_MAX + 1) lead_untargeted++;
      return;
    end
    drop_checkpoint(oldest_pending, DROP_SHORT, when, when + 2);
    last_free_event = when;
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
      entry.ack_cycle = 0;
      if (split_mode) begin
        entry.ring_pos = half_tail[MAIN];
        half_tail[MAIN]++;
      end else begin
        entry.ring_pos = ring_tail;
        ring_tail++;
      end
      stores.push_back(entry);
      open_entries++;
      tail_open = 1;
    end
    open_stores++;
  endfunction

  // Kind of the logged request whose instruction a record ends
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
      write_seq++;
      live_write[entry] = write_seq;
      live_changes.push_back('{main_cycle + 4, int'(entry), write_seq});
    end
    live[RDD_PC_ENTRY] = rec.pc;
    if (open_first_cycle == NEVER) open_first_cycle = main_cycle;
    open_records++;
    last_boundary   = rec.flags[RDD_FLAG_BOUNDARY];
    last_continued  = rec.flags[RDD_FLAG_CONT];
    split_held_seen = 0;
    split_idle_seen = 0;
    if (is_instruction(rec)) begin
      open_insns++;
      total_insns++;
      if (rec.flags[RDD_FLAG_FENCE]) begin
        fence_seen  = 1;
        fence_mark  = store_seq - 1;
        fence_cycle = main_cycle;
      end
    end

    // Any one record of the instruction may carry its flag. A trap carries it on its first.
    kind = rec.flags[RDD_FLAG_BOUNDARY] ? 0 : special_kind(rec);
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
    if (is_buffered_store(rec)) retire_store(rec, main_cycle);
  endfunction

  // Main records of cycle c-2 decide the closes that count in c-1, which the checker sees in c
  function automatic int process_main(logic [1:0] valid, record_t rec[2],
                                      longint unsigned main_cycle);
    int position;
    int count;
    bit close_here;
    bit by_store;
    int unsigned close_stores;
    close_stores = split_at(main_cycle) ? RDD_VSB_SPLIT_CLOSE_STORES : RDD_VSB_CLOSE_STORES;
    position = RDD_CLOSE_NONE;
    store_close_now = 0;
    apply_setting(ivl_len_writes, cfg_ivl_len, main_cycle);
    count = valid[1] ? 2 : (valid[0] ? 1 : 0);
    for (int lane = 0; lane < count; lane++) begin
      apply_main(rec[lane], main_cycle);
      close_here = 0;
      by_store = 0;
      if (rec[lane].flags[RDD_FLAG_BOUNDARY]) begin
        close_here = 1;
      end else if (!rec[lane].flags[RDD_FLAG_CONT]) begin
        close_here = close_due || open_insns >= cfg_ivl_len || open_entries >= close_stores;
        by_store = !close_due && open_insns < cfg_ivl_len && open_entries >= close_stores;
      end else if (open_insns >= cfg_ivl_len || open_entries >= close_stores) begin
        close_due = 1;
      end
      // A length or store close that meets a boundary record in lane 1 moves after it
      if (close_here && lane == 0 && count == 2 && !rec[0].flags[RDD_FLAG_BOUNDARY] &&
          rec[1].flags[RDD_FLAG_BOUNDARY]) begin
        close_here = 0;
        close_due  = 1;
      end
      if (close_here) begin
        close_main(0, main_cycle + 1);
        position = (lane == 0) ? RDD_CLOSE_L0 : RDD_CLOSE_L1;
        store_close_now = by_store;
        if (by_store) store_closes++;
      end
    end
    return position;
  endfunction

  // The self-test's halt at the main port in the cycle its ready hold gives, and never between
  // the records of an instruction
  function automatic void selftest_halt_check();
    string waited;
    waited = "";
    if (st_hold_waited) waited = " (R+4 of the rollback or switch it waited for)";
    if (st_hold_armed && st_drop_due && st_loose && port_continued &&
        cycle == st_hold_w + 2 + ST_DECISION + 3) begin
      st_drop_due = 0;
      st_fallback = 1;
      st_fallbacks_due++;
      st_halt_due = cycle;
      if (verbose)
        $display("model, cycle %0d: self-test halt for the target of the loose match in %0d",
                 cycle, st_target_match);
    end
    if (!st_hold_armed)
      fail($sformatf("self-test halt in %0d with no ready hold before it", cycle));
    else if (cycle != st_halt_due)
      fail($sformatf("self-test halt in %0d, the ready hold from %0d gives %0d%s", cycle,
                     st_hold_w + 2, st_halt_due, waited));
    if (port_continued && !st_fallback) begin
      st_inside_cases++;
      fail($sformatf(
           "self-test halt in cycle %0d between the records of the instruction at 0x%0h: its continued record retired in %0d and its last one has not",
           cycle, port_continued_pc, port_cont_cycle));
    end
    st_hold_armed = 0;
  endfunction

  // A requested self-test starts in L, the later of A+3 and C+2. A is the cycle in which the
  // last core's halt_ack is first high after the test's halt, C the compare of the last interval
  // pending at that halt.
  function automatic void find_selftest_start();
    longint unsigned last;
    if (!st_halted || st_start != NEVER || !main_ack_seen || !chk_ack_seen) return;
    last = (main_ack_cycle > chk_ack_cycle) ? main_ack_cycle : chk_ack_cycle;
`ifdef RDD_TRIPLE
    if (!third_ack_seen) return;
    if (third_ack_cycle > last) last = third_ack_cycle;
`endif
    st_start = last + 3;
    foreach (ivl[id])
    if (ivl[id].count_cycle < st_halt_cycle && ivl[id].result_cycle >= st_halt_cycle &&
        ivl[id].result_cycle + 2 > st_start)
      st_start = ivl[id].result_cycle + 2;
    if (st_drop_cycle != NEVER && st_drop_end == NEVER) st_drop_end = st_start;
    if (verbose) $display("model, cycle %0d: requested self-test starts in %0d", cycle, st_start);
  endfunction

  // Raises and fallback of the self-test hold, cleared for a new hold
  function automatic void clear_raises();
    st_raises = 0;
    st_raise_cycles.delete();
    st_fallback = 0;
    st_drop_due = 0;
    st_loose = 0;
    st_target_match = NEVER;
  endfunction

  function automatic void arm_selftest_hold(longint unsigned access, bit waited);
    st_hold_armed = 1;
    st_hold_waited = waited;
    st_hold_w = access;
    st_halt_due = NEVER;
    st_late_request = NEVER;
    clear_raises();
    if (waited) st_waited_halts++;
    if (verbose)
      $display("model, cycle %0d: self-test ready hold from %0d", cycle, access + 2);
  endfunction

  // Main port in this cycle, before its records count as retired
  function automatic void selftest_hold_step(logic ready);
    longint unsigned offset;
    bit raise;
    if (!st_hold_armed || cycle < st_hold_w + 2) return;
    offset = cycle - st_hold_w - 2;

    // A loose decision taken by the design the other way: ready high in W+16, or no halt in
    // W+17, is the drop
    if (st_loose && (st_drop_due || st_fallback) && offset >= ST_DECISION + 2 &&
        (ready || offset > ST_DECISION + 3)) begin
      if (st_fallback) st_fallbacks_due--;
      st_fallback = 0;
      st_halt_due = NEVER;
      selftest_drop();
      if (!st_hold_armed || cycle < st_hold_w + 2) return;
      offset = cycle - st_hold_w - 2;
    end

    // Decision in W+14 for a record still continued after the last raise
    if (offset == ST_DECISION && !ready && st_halt_due == NEVER && port_continued) begin
      st_loose = st_target_match != NEVER && st_target_match + 3 >= cycle;
      if (st_loose) st_loose_decisions++;
      if (target_recoverable()) begin
        st_fallback = 1;
        st_fallbacks_due++;
        st_halt_due = cycle + 3;
      end else begin
        st_drop_due = 1;
      end
      if (verbose)
        $display("model, cycle %0d: newest record still continued after %0d raises, %s%s", cycle,
                 st_raises, st_fallback ? "halt and roll back first" : "no recovery target",
                 st_loose ? " (loose)" : "");
    end

    raise = offset % 3 == 2 && offset < ST_DECISION && port_continued;
    if (st_halt_due == NEVER) begin
      if (ready && !raise)
        fail($sformatf("retirement ready high in cycle %0d, %0d cycles into the self-test's hold",
                       cycle, offset));
      if (ready) begin
        st_raises++;
        st_raise_cycles.push_back(cycle);
      end
      if (!ready && !port_continued && !st_drop_due) begin
        st_halt_due = cycle + 3;
        if (verbose)
          $display("model, cycle %0d: self-test halt due at the main port in %0d", cycle,
                   st_halt_due);
      end
    end else if (ready) begin
      fail($sformatf("retirement ready high in cycle %0d, before the self-test's halt in %0d",
                     cycle, st_halt_due));
    end else if (cycle > st_halt_due) begin
      fail($sformatf(
           "no self-test halt at the main port in %0d, the ready hold from %0d gives it",
           st_halt_due,
           st_hold_w + 2
           ));
      st_hold_armed = 0;
      st_fallback   = 0;
    end
  endfunction

  // The hold after the compares that count in the cycle before. A drop decided in W+14 stands
  // from W+15 on, unless a rollback started in W+14 or a loose match leaves the outcome to the
  // halt in W+17.
  function automatic void selftest_hold_target();
    longint unsigned decision;
    if ((!st_hold_armed && !st_drop_due) || cycle < st_hold_w + 2) return;
    decision = st_hold_w + 2 + ST_DECISION;
    if (target_recoverable() && recoverable_since == NEVER && st_target_match == NEVER) begin
      st_target_match = cycle - 1;
      if (verbose)
        $display("model, cycle %0d: recovery target from the match of %0d", cycle, cycle - 1);
    end
    if (!st_drop_due) return;
    if (uncorr_state && uncorr_cycle <= decision) begin
      st_drop_due = 0;
      st_uncorr_drops++;
      if (verbose)
        $display("model, cycle %0d: uncorrectable from %0d, the request is dropped with bit 9 kept",
                 cycle, uncorr_cycle);
      return;
    end
    if (cycle == decision && !st_hold_armed) begin
      st_drop_due = 0;
      if (verbose)
        $display("model, cycle %0d: a rollback from W+14 takes the place of the drop", cycle);
      return;
    end
    if (!st_loose && st_target_match != NEVER && st_target_match + 3 >= decision) begin
      st_loose = 1;
      st_loose_decisions++;
      if (verbose)
        $display("model, cycle %0d: match of %0d next to the drop in %0d", cycle,
                 st_target_match, decision);
    end
    if ((cycle == decision + 1 && !st_loose) || !st_hold_armed) selftest_drop();
  endfunction

  // A request still inside an instruction after the last raise, with no recovery target
  function automatic void selftest_drop();
    longint unsigned own;
    st_drop_due = 0;
    st_loose = 0;
    st_drops++;
    st_drop_cycle = st_hold_w + 2 + ST_DECISION;
    st_drop_next_request = NEVER;
    st_drop_end = NEVER;
    st_uncorr_loose = uncorr_state && uncorr_cycle == st_drop_cycle + 1;
    st_hold_armed = 0;
    selftest_requested = 0;
    if (verbose)
      $display("model, cycle %0d: self-test request dropped in %0d with no recovery target", cycle,
               st_drop_cycle);

    // A request from W+13 on holds from its own W'+2
    own = st_late_request;
    if (own == NEVER || uncorr_state) return;
    st_own_holds++;
    st_drop_next_request = own;
    st_request_cycle = own;
    selftest_requested = 1;
    arm_selftest_hold(own, 0);
  endfunction

  // A CTRL request while another is taken. A hold that ends in a halt keeps both as one.
  function automatic void selftest_second_request();
    if (!st_hold_armed && !st_drop_due) return;
    if (st_hold_armed && cycle < st_hold_w + 1 + ST_DECISION) begin
      st_joined_requests++;
      if (verbose)
        $display("model, cycle %0d: request joins the one of %0d", cycle, st_hold_w);
    end else if (st_late_request == NEVER) begin
      st_late_request = cycle;
      if (verbose)
        $display("model, cycle %0d: request waits for the decision of the one of %0d", cycle,
                 st_hold_w);
    end
  endfunction

  // Ready from W+16 after a drop, over one raise period. Only the self-test's hold is modelled
  // here, so the cycles with ready low are counted for the tests to judge.
  function automatic void selftest_drop_ready(logic ready, logic halt);
    if (st_drop_cycle == NEVER || cycle < st_drop_cycle + 2 || cycle > st_drop_cycle + 4) return;
    if (st_drop_next_request != NEVER && cycle >= st_drop_next_request + 2) return;
    if (!ready && !halt && roll_phase == ROLL_NONE && !uncorr_state) begin
      st_drop_ready_lows++;
      if (verbose) $display("model, cycle %0d: retirement ready low after the drop", cycle);
    end
  endfunction

  // STATUS read whose access phase is this cycle
  function automatic void selftest_status_read(logic [RDD_APB_DATA_W-1:0] data);
    longint unsigned setup;
    setup = cycle - 1;
    if (st_drop_cycle == NEVER || setup < st_drop_cycle) return;
    st_drop_status_checks++;
    if (setup == st_drop_cycle) begin
      // The read of W+14 shows the pair uncorrectable, so no drop for want of a target
      if (st_uncorr_loose && data[STATUS_UNCORR] === 1'b1) begin
        st_uncorr_loose = 0;
        st_drops--;
        st_uncorr_drops++;
        st_drop_cycle = NEVER;
        if (verbose)
          $display("model, cycle %0d: STATUS of %0d shows uncorrectable, bit 9 is kept", cycle,
                   setup);
        return;
      end
      st_uncorr_loose = 0;
      if (data[STATUS_ST_ACTIVE] !== 1'b1)
        fail($sformatf("STATUS bit 2 reads 0 with its setup phase in %0d, the drop's W+14",
                       setup));
      return;
    end

    // Without the read of W+14 a rise of fault_uncorr in W+15 leaves bit 9 open
    if (st_uncorr_loose) return;
    if (setup <= st_drop_end && data[STATUS_ST_DONE] !== 1'b0)
      fail($sformatf(
           "STATUS bit 9 reads 1 with its setup phase in %0d, after the drop in %0d and before the next self-test",
           setup,
           st_drop_cycle
           ));
    if (setup <= st_drop_next_request && data[STATUS_ST_ACTIVE] !== 1'b0)
      fail($sformatf(
           "STATUS bit 2 reads 1 with its setup phase in %0d, after the drop in %0d and before a new request",
           setup,
           st_drop_cycle
           ));
    else if (setup > st_drop_next_request && setup <= st_drop_end && selftest_requested &&
             data[STATUS_ST_ACTIVE] !== 1'b1)
      fail($sformatf(
           "STATUS bit 2 reads 0 with its setup phase in %0d, after the request in %0d", setup,
           st_drop_next_request));
  endfunction

  // A request halted inside an instruction rolls back to the target first, as for a recovered
  // mismatch classified in L, with no record, fault bit, escalation step or repeat memory
  function automatic void selftest_fallback(longint unsigned when);
    st_fallback = 0;
    st_fallbacks++;
    st_fallback_start = when;
    rollbacks++;
    compares_stopped = 1;
    roll_phase = ROLL_AFTER;
    last_rollback_start = when + 1;
    expect_halt = 0;
    stop_cycle = when + 1;
    st_halted = 0;
    st_start = NEVER;
    st_hold_armed = 0;
    restore_count = 0;
    restored_mask = '0;
    dc_inv_count = 0;
    if (verbose)
      $display(
          "model, cycle %0d: self-test halted inside an instruction, rollback from %0d",
          cycle,
          when + 1
      );
  endfunction

  // From L+1 until the test ends no difference is classified, recorded or counted
  function automatic bit in_selftest(longint unsigned when);
    if (!st_halted || st_start == NEVER || when <= st_start) return 0;
    st_window_events++;
    return 1;
  endfunction

  // Last cycle of the after-effect window: the checker's acknowledge seen, and the main
  // core's seen two cycles before that
  function automatic longint unsigned halt_wait_end();
    longint unsigned last;
    if (!main_ack_seen || !chk_ack_seen) return 64'hFFFF_FFFF_FFFF_FFFF;
`ifdef RDD_TRIPLE
    if (!third_ack_seen) return 64'hFFFF_FFFF_FFFF_FFFF;
    last = last_rollback_start + 1;
    if (main_ack_cycle + 4 > last) last = main_ack_cycle + 4;
    if (chk_ack_cycle + 2 > last) last = chk_ack_cycle + 2;
    if (third_ack_cycle + 1 > last) last = third_ack_cycle + 1;
`else
    last = last_rollback_start + 1;
    if (main_ack_cycle + 3 > last) last = main_ack_cycle + 3;
    if (chk_ack_cycle + 1 > last) last = chk_ack_cycle + 1;
`endif
    return last;
  endfunction

  // First error record, kept from the first classified event on
  function automatic void note_record(int record_class, int source, longint unsigned when,
                                     int core = 0);
    if (first_record_class >= 0) return;
    first_record_class  = record_class;
    first_record_source = source;
    first_record_cycle  = when;
    first_record_core   = core;
  endfunction

  // Classification of any mismatch, effective in the cycle given
  function automatic void classify(longint unsigned when, bit output_path, int source,
                                  int core = 0);
    bit uncorr;
    int rule;
    mismatches++;
    if (uncorr_state) return;
    if (switch_classify(when, source)) return;
    if (roll_phase == ROLL_AFTER && when <= halt_wait_end()) begin
      after_events++;
      note_record(RDD_CLS_AFTER, source, when, core);
      return;
    end

    // An uncorrectable mismatch is recorded with the rule that decided it. A mismatch after
    // both halt acknowledges has no rule of its own, so it keeps its path.
    uncorr = 0;
    rule = source;
    if (roll_phase != ROLL_NONE) uncorr = 1;
    else if (!target_recoverable()) begin
      uncorr = 1;
      rule = RDD_SRC_NO_TARGET;
    end else if (last_rollback_valid && ivl[target_id].insns == ivl[last_rollback_target].insns)
    begin
      uncorr = 1;
      rule = RDD_SRC_REPEAT;
    end else begin
      if (!esc_window_open || when >= esc_window_start + cfg_esc_window) begin
        esc_window_open  = 1;
        esc_window_start = when;
        esc_window_count = 1;
      end else begin
        esc_window_count++;
      end
      if (esc_window_count >= cfg_esc_count) begin
        uncorr = 1;
        rule = RDD_SRC_ESCALATE;
      end
    end
    note_record(uncorr ? RDD_CLS_UNCORR : RDD_CLS_RECOVERED, rule, when, core);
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

    // Cores already halted for a requested self-test see no new halt edge and keep their
    // acknowledges, and the self-test starts again after the resume
    expect_halt = !core_in[MAIN].halt;
    expect_halt_cycle = when + 2;
    stop_cycle = when + 1;
    st_halted = 0;
    st_start = NEVER;
    st_hold_armed = 0;
    st_fallback = 0;
    if (previous_recovered !== RDD_RAIL_ON) begin
      expect_rise[0] = 1;
      expect_rise_loose[0] = 0;
      expect_rise_cycle[0] = when + 1;
    end
    if (expect_halt) begin
      main_ack_seen = 0;
      chk_ack_seen  = 0;
`ifdef RDD_TRIPLE
      third_ack_seen = 0;
`endif
    end
    restore_count = 0;
    restored_mask = '0;
    dc_inv_count  = 0;
`ifdef RDD_TRIPLE
    if (core == MAIN) outvotes[MAIN]++;
`endif
  endfunction

  // New core requests are blocked from T+2 of every classified difference, and of every
  // classified vote event in the triple build. Events of one cycle make one block. A head read
  // that no store holds in T+2 shows that the block was needed.
  function automatic void note_block(longint unsigned when);
    if (block_cycle == when) return;
    block_cycle = when;
    blocks++;
    if (head_read(when) >= 0 && !read_held(when)) blocks_waiting++;
  endfunction

`ifdef RDD_TRIPLE
  // Vote of one group or signature. A masked core takes no part, so the other two are a pair
  // and any difference between them has no majority.
  function automatic int vote_of(bit main_chk, bit main_third, bit chk_third, int mask,
                                 output int core);
    core = NO_CORE;
    if (mask == CHK) return main_third ? RDD_VOTE_SPLIT : RDD_VOTE_EQUAL;
    if (mask == THIRD) return main_chk ? RDD_VOTE_SPLIT : RDD_VOTE_EQUAL;
    if (!main_chk && !main_third) return RDD_VOTE_EQUAL;
    if (main_chk && main_third && !chk_third) begin
      core = MAIN;
      return RDD_VOTE_MAIN;
    end
    if (!main_chk && main_third) begin
      core = THIRD;
      return RDD_VOTE_TRAIL;
    end
    if (main_chk && !main_third) begin
      core = CHK;
      return RDD_VOTE_TRAIL;
    end
    return RDD_VOTE_SPLIT;
  endfunction

  // Vote of this cycle in one group, for the fabric port
  function automatic bit main_in_majority(int group);
    int who;
    int vote;
    vote = vote_of(vote_main_chk[group], vote_main_third[group], vote_chk_third[group],
                   mask_at(cycle), who);
    return vote == RDD_VOTE_EQUAL || vote == RDD_VOTE_TRAIL;
  endfunction

  // The mask holds for events classified from S to the main core's resume
  function automatic int mask_at(longint unsigned when);
    if (masked == NO_CORE || when < resync_start || when > mask_until) return NO_CORE;
    return masked;
  endfunction

  // Escalation over rollbacks and resynchronizations together
  function automatic bit escalates(longint unsigned when);
    if (!esc_window_open || when >= esc_window_start + cfg_esc_window) begin
      esc_window_open  = 1;
      esc_window_start = when;
      esc_window_count = 1;
    end else begin
      esc_window_count++;
    end
    return esc_window_count >= cfg_esc_count;
  endfunction

  // Halt, acknowledges and fault output of a recovery that starts in S, the cycle after when
  function automatic void start_recovery(longint unsigned when);
    roll_phase = ROLL_AFTER;
    last_rollback_start = when + 1;

    // Cores already halted for a requested self-test see no new halt edge
    expect_halt = !core_in[MAIN].halt;
    expect_halt_cycle = when + 2;
    stop_cycle = when + 1;
    st_halted = 0;
    st_start = NEVER;
    st_hold_armed = 0;
    st_fallback = 0;
    if (previous_recovered !== RDD_RAIL_ON) begin
      expect_rise[0] = 1;
      expect_rise_loose[0] = 0;
      expect_rise_cycle[0] = when + 1;
    end
    if (expect_halt) begin
      main_ack_seen  = 0;
      chk_ack_seen   = 0;
      third_ack_seen = 0;
    end
    restore_count = 0;
    restored_mask = '0;
    dc_inv_count = 0;
  endfunction

  // The first difference between the two voting cores of a resynchronization: a recoverable
  // mismatch that turns the sequence into a rollback, under the rollback rules
  function automatic void pair_difference(longint unsigned when, int source);
    int rule;
    rule = -1;
    resync_pair_differed = 1;
    mismatches++;
    if (!target_recoverable()) rule = RDD_SRC_NO_TARGET;
    else if (last_rollback_valid && ivl[target_id].insns == ivl[last_rollback_target].insns)
      rule = RDD_SRC_REPEAT;
    else if (escalates(when)) rule = RDD_SRC_ESCALATE;
    pair_diff_cycle = when;
    pair_diff_sig   = (source == RDD_SRC_SIG);
    pair_diff_rule  = rule;
    note_record(rule >= 0 ? RDD_CLS_UNCORR : RDD_CLS_RECOVERED, rule >= 0 ? rule : source, when, 3);
    if (rule >= 0) begin
      declare_uncorr(when);
      return;
    end
    compares_stopped = 1;
    resync_rolled = 1;
    resync_rollbacks++;
    rollbacks++;
    last_rollback_target = target_id;
    last_rollback_valid = 1;
    if (previous_recovered !== RDD_RAIL_ON) begin
      expect_rise[0] = 1;
      expect_rise_loose[0] = 0;
      expect_rise_cycle[0] = when + 1;
    end
    if (verbose)
      $display("model, cycle %0d: the voting pair differs, the resynchronization rolls back", cycle);
  endfunction

  // Output groups and the signature of one cycle, voted as one outcome with the signature as one
  // more group, and classified in when
  function automatic void classify_cycle(longint unsigned when, bit sig, bit sig_main_chk,
                                         bit sig_main_third, bit sig_chk_third,
                                         logic [RDD_CMP_GROUPS-1:0] main_chk,
                                         logic [RDD_CMP_GROUPS-1:0] main_third,
                                         logic [RDD_CMP_GROUPS-1:0] chk_third);
    int mask;
    int outcome;
    int named;
    int source;
    int core;
    int vote;
    int who;
    bit a, b, c;
    mask = mask_at(when);
    outcome = RDD_VOTE_EQUAL;
    named = NO_CORE;
    source = -1;
    for (int g = 0; g <= RDD_CMP_GROUPS; g++) begin
      if (g < RDD_CMP_GROUPS) {a, b, c} = {main_chk[g], main_third[g], chk_third[g]};
      else if (sig) {a, b, c} = {sig_main_chk, sig_main_third, sig_chk_third};
      else continue;
      vote = vote_of(a, b, c, mask, who);
      if (vote == RDD_VOTE_EQUAL) continue;
      if (source < 0) source = (g < RDD_CMP_GROUPS) ? g : RDD_SRC_SIG;
      if (vote == RDD_VOTE_SPLIT || outcome == RDD_VOTE_SPLIT) outcome = RDD_VOTE_SPLIT;
      else if (named == NO_CORE) begin
        named   = who;
        outcome = vote;
      end else if (named != who) outcome = RDD_VOTE_SPLIT;
    end
    if (outcome == RDD_VOTE_EQUAL) begin
      if (mask != NO_CORE) masked_events++;
      return;
    end
    core = (outcome == RDD_VOTE_SPLIT) ? 3 : named;
    last_vote_cycle = when;
    last_vote_core = core;
    last_vote_sig = sig;
    note_block(when);
    if (uncorr_state) begin
      mismatches++;
      return;
    end

    // While a resynchronization runs only the voting pair can differ
    if (resync && roll_phase != ROLL_NONE) begin
      if (!resync_pair_differed && ((sig && when <= resync_start + RESYNC_COMPARE) ||
                                    (roll_phase == ROLL_AFTER && when <= halt_wait_end()))) begin
        pair_difference(when, source);
        return;
      end
      if (roll_phase == ROLL_AFTER && when <= halt_wait_end()) begin
        mismatches++;
        after_events++;
        note_record(RDD_CLS_AFTER, source, when, core);
        return;
      end
      classify(when, source != RDD_SRC_SIG, source, core);
      return;
    end
    if (outcome != RDD_VOTE_TRAIL || roll_phase != ROLL_NONE) begin
      classify(when, source != RDD_SRC_SIG, source, core);
      return;
    end

    // One trailing core outvoted: the majority goes on and the core is resynchronized
    mismatches++;
    outvotes[core]++;
    if (!target_recoverable()) begin
      note_record(RDD_CLS_UNCORR, RDD_SRC_NO_TARGET, when, core);
      declare_uncorr(when);
      return;
    end
    if (escalates(when)) begin
      note_record(RDD_CLS_UNCORR, RDD_SRC_ESCALATE, when, core);
      declare_uncorr(when);
      return;
    end
    note_record(RDD_CLS_RECOVERED, source, when, core);
    if (verbose)
      $display("model, cycle %0d: core %0d outvoted, source %0d, resynchronization", cycle, core,
               source);
    start_recovery(when);
    resync = 1;
    resync_rolled = 0;
    resync_pair_differed = 0;
    masked = core;
    mask_until = NEVER;
    resync_start = when + 1;
    resync_close_due = 1;
    resync_close_cycle = when + 2;
    resyncs++;
  endfunction

  // A resynchronization whose main core stopped inside an instruction rolls back instead. It
  // keeps the resynchronization's schedule and writes no record of its own.
  function automatic void resync_to_rollback();
    resync_rolled = 1;
    resync_rollbacks++;
    cont_rollbacks++;
    rollbacks++;
    if (verbose)
      $display("model, cycle %0d: main core stopped inside an instruction, rollback", cycle);
  endfunction
`endif

  function automatic void declare_uncorr(longint unsigned when);
    if (selftest_requested && !st_halted && !st_drop_due) st_uncorr_drops++;
    uncorr_state = 1;
    sw_phase = SW_NONE;
    selftest_requested = 0;
    st_late_request = NEVER;
    st_halted = 0;
    st_start = NEVER;
    st_hold_armed = 0;
    st_fallback = 0;
    uncorr_cycle = when + 1;
    uncorr_events++;
    discarding = 1;
    compares_stopped = 1;
    roll_phase = ROLL_NONE;
    expect_halt = 0;
    stop_cycle = when + 1;
    if (previous_uncorr !== RDD_RAIL_ON) begin
      expect_rise[1] = 1;
      expect_rise_loose[1] = 0;
      expect_rise_cycle[1] = when + 1;
    end
  endfunction

`ifdef RDD_TRIPLE
  // The checker's signature closes in T-1 and waits for the third core's
  function automatic void close_chk(longint unsigned chk_cycle);
    if (!ivl.exists(chk_open_id)) begin
      fail($sformatf("checker closed interval %0d that the main stream never closed", chk_open_id));
      chk_crc = RDD_CRC_SEED;
      chk_open_id++;
      return;
    end
    ivl[chk_open_id].chk_sig = chk_crc;
    chk_crc = RDD_CRC_SEED;
    if (ivl[chk_open_id].count_cycle + 1 != chk_cycle)
      fail($sformatf(
           "checker closed interval %0d in cycle %0d, its close counted in cycle %0d",
           chk_open_id,
           chk_cycle,
           ivl[chk_open_id].count_cycle
           ));
    chk_open_id++;
  endfunction

  // The third core's close is T of the interval. The three signatures are voted in T+2, with the
  // mask in force then.
  function automatic void close_third(longint unsigned third_cycle);
    int id;
    id = third_open_id++;
    if (!ivl.exists(id)) begin
      fail($sformatf("third core closed interval %0d that the main stream never closed", id));
      third_crc = RDD_CRC_SEED;
      return;
    end
    ivl[id].third_sig = third_crc;
    ivl[id].chk_closed = 1;
    third_crc = RDD_CRC_SEED;
    if (ivl[id].count_cycle + 2 != third_cycle)
      fail($sformatf(
           "third core closed interval %0d in cycle %0d, its close counted in cycle %0d",
           id,
           third_cycle,
           ivl[id].count_cycle
           ));
    ivl[id].sig_main_chk = ivl[id].chk_sig != ivl[id].main_sig;
    ivl[id].sig_main_third = ivl[id].third_sig != ivl[id].main_sig;
    ivl[id].sig_chk_third = ivl[id].chk_sig != ivl[id].third_sig;
    if (verbose)
      $display("model, cycle %0d: interval %0d signatures %h %h %h", third_cycle, id,
               ivl[id].main_sig, ivl[id].chk_sig, ivl[id].third_sig);
    if (!compares_stopped) begin
      ivl[id].result_cycle = third_cycle + 2;
      results_due.push_back(id);
    end
  endfunction

  // Compares and output votes counting in cycle when, as one outcome. A match is applied
  // before the outcome is classified.
  function automatic void apply_compares(longint unsigned when);
    bit sig;
    bit sig_main_chk, sig_main_third, sig_chk_third;
    logic [RDD_CMP_GROUPS-1:0] main_chk, main_third, chk_third;
    bit any_output;
    int vote;
    int who;
    sig = 0;
    {sig_main_chk, sig_main_third, sig_chk_third} = '0;
    while (results_due.size() > 0 && ivl[results_due[0]].result_cycle <= when) begin
      int id;
      id = results_due.pop_front();
      if (compares_stopped) begin
        ivl[id].result = RESULT_NONE;
        continue;
      end
      if (id != oldest_pending)
        fail($sformatf("compare of interval %0d with %0d the oldest pending", id, oldest_pending));
      vote = vote_of(ivl[id].sig_main_chk, ivl[id].sig_main_third, ivl[id].sig_chk_third,
                     mask_at(when), who);
      if (vote == RDD_VOTE_EQUAL || vote == RDD_VOTE_TRAIL) begin
        ivl[id].result = RESULT_MATCH;
        match_now = 1;
        match_count++;
        ivl[id].compared = 1;
        oldest_pending   = id + 1;
        if (ivl[id].kept) move_target(id, when);
      end else begin
        ivl[id].result = RESULT_MISMATCH;
      end
      if (vote != RDD_VOTE_EQUAL) begin
        mismatch_effective = when;
        last_retire_to_halt = -1;
        sig = 1;
        sig_main_chk = ivl[id].sig_main_chk;
        sig_main_third = ivl[id].sig_main_third;
        sig_chk_third = ivl[id].sig_chk_third;
      end
    end
    any_output = 0;
    {main_chk, main_third, chk_third} = '0;
    while (output_mismatches.size() > 0 && output_mismatches[0].when <= when) begin
      output_mismatch_t item;
      item = output_mismatches.pop_front();
      if (in_selftest(item.when)) continue;
      if (item.when == st_start) st_start_events++;
      last_mismatch_to_fault = -1;
      any_output = 1;
      main_chk |= item.main_chk;
      main_third |= item.main_third;
      chk_third |= item.chk_third;
    end
    if (sig || any_output)
      classify_cycle(when, sig, sig_main_chk, sig_main_third, sig_chk_third, main_chk, main_third,
                     chk_third);
  endfunction
`else
  // The checker's signature is known in T, but the compare counts in T+2 with the other events
  // of that cycle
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
    if (ivl[chk_open_id].count_cycle + 1 != chk_cycle)
      fail($sformatf(
           "checker closed interval %0d in cycle %0d, its close counted in cycle %0d",
           chk_open_id,
           chk_cycle,
           ivl[chk_open_id].count_cycle
           ));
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
      end else begin
        ivl[chk_open_id].result = RESULT_MISMATCH;
        mismatch_effective = chk_cycle + 2;
      end
      results_due.push_back(chk_open_id);
    end
    chk_open_id++;
  endfunction

  // Compares and output mismatches counting in cycle when, compares first
  function automatic void apply_compares(longint unsigned when);
    while (results_due.size() > 0 && ivl[results_due[0]].result_cycle <= when) begin
      int id;
      id = results_due.pop_front();
      if (compares_stopped) begin
        ivl[id].result = RESULT_NONE;
        continue;
      end
      if (id != oldest_pending)
        fail($sformatf("compare of interval %0d with %0d the oldest pending", id, oldest_pending));
      if (ivl[id].result == RESULT_MATCH) begin
        match_now = 1;
        match_count++;
        ivl[id].compared = 1;
        oldest_pending   = id + 1;
        if (ivl[id].kept) move_target(id, when);
      end else begin
        last_retire_to_halt = -1;
        note_block(when);
        classify(when, 0, RDD_SRC_SIG);
      end
    end
    while (output_mismatches.size() > 0 && output_mismatches[0].when <= when) begin
      output_mismatch_t item;
      item = output_mismatches.pop_front();
      if (!output_reported(item.when - 2)) continue;
      if (in_selftest(item.when)) continue;
      if (item.when == st_start) st_start_events++;
      last_mismatch_to_fault = -1;
      note_block(item.when);
      classify(item.when, 1, item.source);
    end
  endfunction
`endif

  // A match with a kept checkpoint moves the target past every older interval, merged ones
  // too. The old target's checkpoint leaves once the cycle's close is known.
  function automatic void move_target(int id, longint unsigned when);
    leaving_target = target_id;
    target_id = id;
    target_valid = 1;
    target_insns = ivl[id].insns;
    for (int k = id; k >= 0 && ivl.exists(k) && ivl[k].passed_cycle == 0; k--)
    ivl[k].passed_cycle = when;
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
    live_write = ivl[id].map_write;
    seen_write = ivl[id].map_write;
    live_changes.delete();
    results_due.delete();
    oldest_pending   = id + 1;
    open_first_cycle = NEVER;
    read_queue.delete();
    total_insns = ivl[id].insns;
    open_id = id + 1;
    chk_open_id = id + 1;
    main_crc = RDD_CRC_SEED;
    chk_crc = RDD_CRC_SEED;
    third_crc = RDD_CRC_SEED;
    third_open_id = id + 1;
    previous_position = RDD_CLOSE_NONE;
    open_insns = 0;
    open_entries = 0;
    open_records = 0;
    open_stores = 0;
    close_due = 0;
    tail_open = 0;
    last_boundary = ivl[id].boundary;
    last_continued = 0;
    target_id = id;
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
      fail($sformatf("rollback returned to interval %0d, expected the target %0d", actual, target_id
           ));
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
      restores++;
      if (core_in[MAIN].resume_excl) excl_resumes++;
      if (core_in[MAIN].resume_excl !== (replay_log.size() > 0 && replay_log[0].kind == RDD_RPL_EXCL))
        fail($sformatf(
             "resume_excl %0b with %0d logged entries", core_in[MAIN].resume_excl, replay_log.size()
             ));
      retired_at_halt = total_insns;
      last_reexecuted = longint'(total_insns) - longint'(ivl[actual].insns);
      rewind_to(actual);
    end
`ifdef RDD_TRIPLE
    mask_until = cycle;
    if (resync) begin
      finish_resync();
      return;
    end
`endif
    rollback_length = int'(cycle - halt_wait_end());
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
    third_restore_acked = 0;
  endfunction

`ifdef RDD_TRIPLE
  // The length counts from S to the resume, less the wait for the last halt acknowledge
  // beyond the close's compare
  function automatic void finish_resync();
    longint unsigned schedule;
    schedule = resync_start + RESYNC_COMPARE;
    if (halt_wait_end() > schedule) schedule = halt_wait_end();
    resync_length = int'(cycle - schedule) + RESYNC_COMPARE;
    if (resync_length_first < 0) resync_length_first = resync_length;
    else if (resync_length != resync_length_first)
      fail($sformatf(
           "resynchronization length %0d, earlier ones took %0d", resync_length, resync_length_first
           ));
    if (resync_length > RESYNC_MAX)
      fail($sformatf("resynchronization length %0d is over %0d", resync_length, RESYNC_MAX));
    if (resync_length != RESYNC_LENGTH)
      fail($sformatf("resynchronization length %0d, the schedule gives %0d", resync_length,
                     RESYNC_LENGTH));
    $display("MEASURE resync_length %0d", resync_length);

    // A sequence that became a rollback restores the target as it stands
    if (!resync_rolled) begin
      if (last_reexecuted != 0)
        fail($sformatf(
             "resynchronization restored %0d instructions before the main core's last retire",
             last_reexecuted
             ));
      $display("MEASURE resync_reexecuted %0d", last_reexecuted);
    end
    chk_ar_queue.delete();
    chk_aw_queue.delete();
    roll_phase = ROLL_ACKS;
    main_restore_acked = 0;
    chk_restore_acked = 0;
    third_restore_acked = 0;
  endfunction
`endif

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
    if (main_cycle < 0)
      main_cycle = int'(write ? take_own(main_own_aw, req, channel) :
                        take_own(main_own_ar, req, channel));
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
        main_cycle = int'(queue[i].cycle) - LAG;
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

  // Every closed interval matched, the newest kept at a boundary and nothing retired since
  function automatic bit at_boundary_target();
    if (open_id == 0 || open_records != 0 || !last_boundary || !ivl[open_id-1].kept) return 0;
    for (int id = oldest_pending; id < open_id; id++) if (ivl[id].result != RESULT_MATCH) return 0;
    return 1;
  endfunction

  function automatic void check_special(string what);
    if (fab_core_outstanding != 0)
      fail($sformatf("%s went out with %0d core requests outstanding", what, fab_core_outstanding));
    foreach (stores[i])
    if (!stores[i].acked && stores[i].interval < open_id)
      fail($sformatf(
           "%s went out before the store to 0x%0h was acknowledged", what, {stores[i].gran, 4'h0}));
    if (!at_boundary_target())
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
    if (!special && split_mode) begin
      foreach (chk_stores[i])
      if (!chk_stores[i].acked &&
          chk_stores[i].gran[RDD_GRAN_W-1:RDD_LINE_LSB-RDD_GRAN_LSB] ==
          req.addr[RDD_PADDR_W-1:RDD_LINE_LSB]) begin
        other_line_reads++;
        break;
      end
      foreach (stores[i])
      if (stores[i].acked && stores[i].retire_cycle < main_cycle &&
          stores[i].ack_cycle + 8 >= cycle &&
          stores[i].gran[RDD_GRAN_W-1:RDD_LINE_LSB-RDD_GRAN_LSB] ==
          req.addr[RDD_PADDR_W-1:RDD_LINE_LSB]) begin
        own_line_holds++;
        break;
      end
    end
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
    out.issue_cycle = longint'(main_cycle);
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
    int           main_cycle;
    main_cycle = take_compared(1, req);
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
    out.issue_cycle = longint'(main_cycle);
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
    if (stopped()) begin
      late_releases++;
      if (late_releases > FAB_AW_QUEUE_DEPTH)
        fail($sformatf("store to 0x%0h is release %0d after the pair was declared uncorrectable",
                       fab_awaddr, late_releases));
      else if (ivl.exists(stores[index].interval) &&
               ivl[stores[index].interval].passed_cycle >= uncorr_cycle)
        fail($sformatf("store to 0x%0h released after uncorrectable from an interval passed since",
                       fab_awaddr));
    end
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
      if (seq == -3) begin
        chk_release_paired(beat, strb);
        continue;
      end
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
    last_store_b = cycle;
    if (index >= 0) begin
      stores[index].acked = 1;
      stores[index].ack_cycle = cycle;
      if (resp != 2'b00) release_errors++;
    end
  endfunction

  // The cores abandon at a halt every request that the main core issued before it, so no
  // response reaches them if halt was high at the main port in any cycle from the request's
  // handshake there until now. The fabric may accept such a request as late as the cycle in
  // which halt rises, or later while its AR or AW waits on the port.
  function automatic bit abandoned(outstanding_t out);
    return core_in[MAIN].halt || last_halt_high >= out.issue_cycle;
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
    if (!boot_done || !abandoned(out)) deliver_r[id].push_back(beat);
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
    if (!abandoned(out)) deliver_b[id].push_back(fab_bresp);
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
      if (!replay_log[i].retired && replay_log[i].has_r &&
          replay_log[i].r_beat.data === core_in[MAIN].rdata &&
          replay_log[i].r_beat.resp === core_in[MAIN].rresp &&
          replay_log[i].r_beat.last === core_in[MAIN].rlast) begin
        replay_answers++;
        if (core_in[MAIN].rresp[1]) replay_error_answers++;
        return;
      end
    end
    fail($sformatf(
     "R to main core ID %0d data %h RRESP %0d matches no fabric response or log entry",
         id,
     core_in[MAIN].rdata,
     core_in[MAIN].rresp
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

  // AW and W beats first presented in the previous cycle, which was inside a block when
  // blocked is set. A W beat pairs with the AWs in their order. The beat of a core write may go
  // out in a block only when its AW went out before the block.
  function automatic void write_beats_blocked(bit blocked);
    if (aw_new_q) begin
      aw_shown.push_back('{aw_core_q, blocked, cycle - 1, aw_beats_q});
      while (w_early.size() > 0 && aw_shown[$].beats > 0) begin
        longint unsigned early;
        bit early_blocked;
        early = w_early.pop_front();
        early_blocked = w_early_blocked.pop_front();
        aw_shown[$].beats--;
        if (aw_core_q && early_blocked)
          fail($sformatf(
               "core write beat presented in cycle %0d inside a block, ahead of its AW to 0x%0h",
               early,
               core_aw_addr_q
               ));
      end
    end
    if (w_new_q) begin
      while (aw_shown.size() > 0 && aw_shown[0].beats == 0) void'(aw_shown.pop_front());
      if (aw_shown.size() == 0) begin
        w_early.push_back(cycle - 1);
        w_early_blocked.push_back(blocked);
      end else begin
        if (aw_shown[0].core && blocked && aw_shown[0].blocked)
          fail($sformatf(
               "core write beat presented in cycle %0d inside a block, its AW in cycle %0d too",
               cycle - 1,
               aw_shown[0].cycle
               ));
        aw_shown[0].beats--;
      end
    end
    while (aw_shown.size() > 0 && aw_shown[0].beats == 0) void'(aw_shown.pop_front());
  endfunction

  // Halt high at the port of the core that owns a fabric request, in this cycle and the one before
  function automatic bit halted_since(int core);
    int port;
    port = (RDD_CORES == 2 && core == CHK) ? CHK : MAIN;
    return port_halt_q[port] && core_in[port].halt;
  endfunction

  function automatic longint unsigned halt_rose_at(int core);
    return (RDD_CORES == 2 && core == CHK) ? chk_halt_rise : halt_rise_cycle;
  endfunction

  function automatic string core_name(int core);
    return (RDD_CORES == 2 && core == CHK) ? "checker" : "main";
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

  function automatic int released_unacked();
    int count = 0;
    foreach (stores[i]) if (stores[i].released && !stores[i].acked) count++;
    return count;
  endfunction

  function automatic int chk_unacked_stores();
    int count = 0;
    foreach (chk_stores[i]) if (!chk_stores[i].acked) count++;
    return count;
  endfunction

  function automatic int unacked_stores();
    int count = 0;
    foreach (stores[i]) if (!stores[i].acked) count++;
    return count;
  endfunction

  function automatic logic [RDD_XLEN-1:0] live_value(int entry);
    return live[entry];
  endfunction

  // Head of the compared reads in cycle s, -1 when there is none
  function automatic int head_read(longint unsigned s);
    for (int i = 0; i < read_queue.size(); i++) begin
      if (read_queue[i].sent && read_queue[i].sent_cycle <= s) continue;
      return (read_queue[i].handshake + 4 <= s) ? i : -1;
    end
    return -1;
  endfunction

  // The head read is held in s by a buffered store of its line retired by s-1 whose write
  // response was not taken before s-1
  function automatic bit read_held(longint unsigned s);
    int head;
    logic [RDD_LINE_W-1:0] line;
    head = head_read(s);
    if (head < 0 || !read_queue[head].cache[1]) return 0;
    line = read_queue[head].addr[RDD_PADDR_W-1:RDD_LINE_LSB];
    foreach (stores[j])
    if (stores[j].gran[RDD_GRAN_W-1:RDD_LINE_LSB-RDD_GRAN_LSB] == line &&
          stores[j].retire_cycle + 1 <= s && (!stores[j].acked || stores[j].ack_cycle + 1 >= s))
      return 1;
    return 0;
  endfunction

  // A read leaves the head when it is first valid at the fabric port
  function automatic void read_presented();
    for (int i = 0; i < read_queue.size(); i++) begin
      if (read_queue[i].sent) continue;
      if (read_queue[i].addr !== fab_araddr || {1'b0, read_queue[i].id} !== fab_arid)
        fail($sformatf(
             "fabric read id %0d to 0x%0h presented ahead of the compared read id %0d to 0x%0h",
             fab_arid,
             fab_araddr,
             read_queue[i].id,
             read_queue[i].addr
             ));
      read_queue[i].sent = 1;
      read_queue[i].sent_cycle = cycle;
      return;
    end
    fail($sformatf("fabric read to 0x%0h presented with no compared read waiting", fab_araddr));
  endfunction

  // A device read answered from the replay log leaves the head the cycle before its answer
  function automatic void read_answered();
    for (int i = 0; i < read_queue.size(); i++) begin
      if (read_queue[i].sent) continue;
      if (!read_queue[i].cache[1]) begin
        read_queue[i].sent = 1;
        read_queue[i].sent_cycle = cycle - 1;
      end
      return;
    end
  endfunction

  // Unmarked close made in main cycle M, from the state after every event counting up to M.
  // The port signals of M+1 and M+2 come from the delay line.
  function automatic int unmarked_kind(longint unsigned main_cycle, int next_slot, int stall_slot);
    bit held, idle;
    if (hist_halt[next_slot] || main_cycle + 1 == stop_cycle) return UNMARKED_NONE;
    if (merged_records() == 0) return UNMARKED_NONE;
    apply_setting(idle_close_writes, cfg_idle_close, main_cycle);
    held = merged_stores() > 0 && read_held(main_cycle);
    idle = merged_stores() > 0 && idle_run >= cfg_idle_close;

    // Every record of the merged interval but the newest ended its instruction, so a continued
    // newest record means the close would split one instruction.
    if (last_continued) begin
      if (held && !split_held_seen) split_held_pauses++;
      if (idle && !split_idle_seen) split_idle_pauses++;
      split_held_seen |= held;
      split_idle_seen |= idle;
      return UNMARKED_NONE;
    end

    if (held) return UNMARKED_HELD;
    if (idle) return UNMARKED_IDLE;
    if (!hist_ready[stall_slot] && !hist_halt[stall_slot] && pending_count() == 0)
      return UNMARKED_STALL;
    return UNMARKED_NONE;
  endfunction

  // Split mode

  // Mode in force in a cycle, from the first cycle of every mode since reset
  function automatic bit split_at(longint unsigned when);
    bit mode;
    mode = 0;
    foreach (mode_history[i]) if (mode_history[i].from <= when) mode = mode_history[i].split;
    return mode;
  endfunction

  // The checker's outputs follow its own state from D of a switch to split to D of the switch
  // back, so the stagger does not hold there
  function automatic bit stagger_exempt(longint unsigned when);
    return split_at(when) || split_at(when + 1);
  endfunction

  // An output difference that the checker drives in T is reported only when the mode is
  // lockstep in T and, after a switch back, T is D+2 or later
  function automatic bit output_reported(longint unsigned t);
    longint unsigned lock_from;
    if (split_at(t)) return 0;
    lock_from = 0;
    foreach (mode_history[i])
    if (i > 0 && !mode_history[i].split && mode_history[i].from <= t + 2)
      lock_from = mode_history[i].from;
    return lock_from == 0 || t >= lock_from + 1;
  endfunction

  // CNT_SWITCH counts from its reset value of 0, and the totals above run over the whole test
  function automatic int unsigned switches_since_reset();
    return switches - switches_at_reset;
  endfunction

  // Mode the pair is in or switching to
  function automatic bit heading_mode();
    return (sw_phase >= SW_HALT) ? sw_to_split : split_mode;
  endfunction

  // STATUS bits 13 and 12, and whether a switch runs (bit 1 high), as predicted for the cycle
  // being decided
  function automatic logic [2:0] status_split_bits();
    bit running;
    bit requested;
    running = sw_phase >= SW_HALT && cycle >= sw_s + 1;
    requested = !uncorr_state && (mode_req != split_at(cycle) || running);
    return {running, requested, split_at(cycle)};
  endfunction

  logic [2:0] status_hist[HISTORY];
  bit fault_switch_hist[HISTORY];
  int unsigned switch_count_hist[HISTORY];

  function automatic bit recoverable_near();
    if (target_recoverable() && recoverable_since != NEVER && recoverable_since + 3 < cycle)
      return 1;
    return 0;
  endfunction

  function automatic bit recoverable_edge();
    return target_recoverable() && recoverable_since != NEVER && recoverable_since + 3 >= cycle;
  endfunction

  function automatic void mode_write(bit value);
    mode_written = 1;
    mode_req = value;
    if (sw_phase == SW_WAIT && value == split_mode) begin
      sw_phase = SW_NONE;
      if (verbose) $display("model, cycle %0d: switch request withdrawn", cycle);
      return;
    end
    if (sw_phase == SW_NONE && value != split_mode) begin
      sw_phase = SW_WAIT;
      sw_earliest = cycle + 2;
      sw_waited = 0;
      mode_write_cycle = cycle;
      if (verbose) $display("model, cycle %0d: switch to %s requested", cycle,
                            value ? "split" : "lockstep");
    end
  endfunction

  // Register accesses of split mode. Every PSLVERR the interface gives for them is predicted.
  function automatic void apb_split(bit write, logic [RDD_APB_ADDR_W-1:0] addr,
                                    logic [RDD_APB_DATA_W-1:0] data, logic [3:0] strb,
                                    logic error);
    bit expected;
    bit known;
    expected = 0;
    known = 1;
    if (!write) return;
    case (addr)
      RDD_REG_MODE: begin
        expected = strb != 4'hF || (data[0] && (RDD_CORES == 3 || !cfg_split_en ||
                                               !target_recoverable()));
        if (strb == 4'hF && data[0] && RDD_CORES == 2 && cfg_split_en && recoverable_edge())
          known = 0;
        if (expected) mode_errors_predicted++;
        if (!error && !uncorr_state) mode_write(data[0]);
      end
      RDD_REG_SPLIT_CFG: begin
        expected = strb != 4'hF || locked || data > 1 || (RDD_CORES == 3 && data[0]);
        if (!error) cfg_split_en = data[0];
      end
      RDD_REG_SPLIT_PC_LO: begin
        expected = strb != 4'hF || locked || data[0];
        if (!error) cfg_split_pc[31:0] = data;
      end
      RDD_REG_SPLIT_PC_HI: begin
        expected = strb != 4'hF || locked;
        if (!error) cfg_split_pc[63:32] = data;
      end
      RDD_REG_CNT_SWITCH: expected = 1;
      RDD_REG_CTRL: begin
        // Only the self-test rule of split mode is predicted here
        known = 0;
        if (data[0] && mode_req) begin
          selftest_refused++;
          if (!error) fail("self-test request accepted while MODE bit 0 is 1");
        end
        if (data[0] && !error && sw_phase >= SW_HALT) st_after_switch = 1;
        if (!error && data[1]) locked = 1;
      end
      RDD_REG_FAULT: begin
        known = 0;
        if (!error && strb == 4'hF && data[RDD_FAULT_SWITCH]) fault_switch = 0;
      end
      default: known = 0;
    endcase
    if (known && error !== expected)
      fail($sformatf("APB write of 0x%0h to 0x%03h: PSLVERR %0b, the interface gives %0b", data,
                     addr, error, expected));
  endfunction

  // Reads of the split-mode registers and status bits, compared where the prediction stands
  // still over the read's setup and access cycles
  function automatic void apb_split_read(logic [RDD_APB_ADDR_W-1:0] addr,
                                         logic [RDD_APB_DATA_W-1:0] data);
    int s0, s1, s2;
    s0 = int'(cycle % HISTORY);
    s1 = int'((cycle + HISTORY - 1) % HISTORY);
    s2 = int'((cycle + HISTORY - 2) % HISTORY);
    case (addr)
      RDD_REG_MODE:
      if (data[0] !== mode_req)
        fail($sformatf("MODE reads %0b, the requested mode is %0b", data[0], mode_req));
      RDD_REG_STATUS:
      if (status_hist[s0] == status_hist[s1] && status_hist[s1] == status_hist[s2]) begin
        status_checks++;
        if (data[RDD_STATUS_SWITCH:RDD_STATUS_SPLIT] !== status_hist[s0][1:0])
          fail($sformatf("STATUS bits 13:12 read %b, predicted %b", data[13:12],
                         status_hist[s0][1:0]));
        if (status_hist[s0][2] && (data[1] !== 1'b1 || data[0] !== 1'b0))
          fail($sformatf("STATUS bits 1:0 read %b while a switch runs", data[1:0]));
      end
      RDD_REG_FAULT:
      if (fault_switch_hist[s0] == fault_switch_hist[s1] &&
          fault_switch_hist[s1] == fault_switch_hist[s2] &&
          data[RDD_FAULT_SWITCH] !== fault_switch_hist[s0])
        fail($sformatf("FAULT bit 4 reads %0b, predicted %0b", data[RDD_FAULT_SWITCH],
                       fault_switch_hist[s0]));
      RDD_REG_CNT_SWITCH:
      if (switch_count_hist[s0] == switch_count_hist[s1] &&
          switch_count_hist[s1] == switch_count_hist[s2] && data !== switch_count_hist[s0])
        fail($sformatf("CNT_SWITCH reads %0d, predicted %0d", data, switch_count_hist[s0]));
      RDD_REG_SPLIT_CFG:
      if (data !== {31'd0, cfg_split_en})
        fail($sformatf("SPLIT_CFG reads 0x%0h, written %0b", data, cfg_split_en));
      RDD_REG_SPLIT_PC_LO:
      if (data !== cfg_split_pc[31:0])
        fail($sformatf("SPLIT_PC_LO reads 0x%0h, written 0x%0h", data, cfg_split_pc[31:0]));
      RDD_REG_SPLIT_PC_HI:
      if (data !== cfg_split_pc[63:32])
        fail($sformatf("SPLIT_PC_HI reads 0x%0h, written 0x%0h", data, cfg_split_pc[63:32]));
      default: ;
    endcase
  endfunction

  // A rollback or self-test running, starting or waiting in this cycle holds a switch back
  function automatic bit sequence_active();
    return roll_phase == ROLL_AFTER || roll_phase == ROLL_RESTORE || selftest_requested;
  endfunction

  function automatic void start_switch();
    sw_phase = SW_HALT;
    sw_s = cycle;
    sw_to_split = mode_req;
    sw_a_known = 0;
    sw_d_known = 0;
    sw_first_diff = 0;
    last_switch_start = cycle;
    last_switch_to_split = sw_to_split;
    restore_count = 0;
    restored_mask = '0;
    dc_inv_count = 0;

    // What the switch meets, for the tests that aim at a case
    sw_waited_at_s = sw_waited;
    last_resume_before_switch = last_resume_cycle;
    sw_pending_at_s = pending_count();
    sw_unacked_at_s = unacked_stores();
    sw_chk_unacked_at_s = chk_unacked_stores();
    sw_chk_busy_at_s = chk_core_outstanding != 0;
    sw_chk_special_at_s = chk_special_outstanding;
    begin
      bit low, high;
      int oldest;
      low = 0;
      high = 0;
      oldest = -1;
      foreach (stores[i])
      if (!stores[i].acked) begin
        if (oldest < 0) oldest = stores[i].ring_pos;
        if (stores[i].ring_pos % RDD_VSB_ENTRIES < RDD_VSB_HALF) low = 1;
        else high = 1;
      end
      sw_both_halves = !split_mode && low && high && ring_tail > RDD_VSB_ENTRIES;
      sw_half_wrapped = split_mode && oldest >= 0 &&
          oldest / RDD_VSB_HALF != (half_tail[MAIN] - 1) / RDD_VSB_HALF;
    end
    $display("model, cycle %0d: switch to %s starts (S), requested in %0d", cycle,
             sw_to_split ? "split" : "lockstep", mode_write_cycle);
  endfunction

  // Core requests outstanding at the fabric port, or waiting on it, in this cycle
  function automatic bit core_busy();
    return fab_core_outstanding != 0 || chk_core_outstanding != 0 ||
        (fab_arvalid && !fab_store_id(fab_arid)) || (fab_awvalid && !fab_store_id(fab_awid));
  endfunction

  longint unsigned last_core_busy;
  longint unsigned last_store_b;

  // One step of a switch at the end of each cycle: the start S, the end of the halt waits A,
  // the end of the drain D and the mode change there
  function automatic void switch_step();
    if (sw_phase == SW_WAIT) begin
      if (uncorr_state) sw_phase = SW_NONE;
      else if (cycle >= sw_earliest) begin
        if (sequence_active()) sw_waited = 1;
        else if (!sw_waited || cycle >= last_resume_cycle + 2) start_switch();
      end
    end

    // A: the acknowledges (as the after-effect window of a rollback going to split, both
    // counted going back), the first cycle with no interval pending, which a classified
    // difference cuts short, and going back the first cycle with no core request out
    if (sw_phase == SW_HALT && main_ack_seen && chk_ack_seen && cycle >= sw_s + 3) begin
      longint unsigned a;
      longint unsigned pending;
      a = sw_to_split ? main_ack_cycle + 3 : main_ack_cycle + 1;
      if (chk_ack_cycle + 1 > a) a = chk_ack_cycle + 1;
      pending = sw_s + 1;
      sw_results_in_halt = 0;
      foreach (ivl[id])
      if (ivl[id].count_cycle <= sw_s + 1 && ivl[id].count_cycle + 3 >= sw_s) begin
        sw_results_in_halt++;
        if (ivl[id].count_cycle + 4 > pending) pending = ivl[id].count_cycle + 4;
      end
      if (sw_first_diff && switch_mismatch_cycle + 1 < pending) pending = switch_mismatch_cycle + 1;
      if (pending > a) a = pending;
      if (!sw_to_split && last_core_busy + 1 > a) a = last_core_busy + 1;
      if (a <= cycle) begin
        bit left;
        bit kept;
        sw_a = a;
        sw_a_known = 1;
        sw_phase = SW_DRAIN;
        if (verbose) $display("model, cycle %0d: switch halt waits end in A = %0d", cycle, a);

        // D is A+1 when the buffer is empty at the end of A, and A+2 when the discard of A+1
        // empties it. A write response counts from the second cycle after its handshake, as
        // in the drain rule below, so a last handshake in A itself makes D A+2.
        left = chk_unacked_stores() != 0;
        kept = left;
        foreach (stores[i])
        if (!stores[i].acked) begin
          left = 1;
          if (stores[i].interval <= target_id || stores[i].released) kept = 1;
        end
        if (!left || !kept) begin
          sw_d = left ? sw_a + 2 : sw_a + 1;
          if (last_store_b + 2 > sw_d) sw_d = last_store_b + 2;
          sw_d_known = 1;
        end
      end
    end

    // The discard in A+1 leaves released and verified stores, which must drain
    if (sw_phase == SW_DRAIN && cycle >= sw_a + 1 && !sw_d_known) begin
      bit drained;
      drained = 1;
      foreach (stores[i])
      if (!stores[i].acked && (stores[i].interval <= target_id || stores[i].released))
        drained = 0;
      foreach (chk_stores[i]) if (!chk_stores[i].acked) drained = 0;
      if (drained) begin
        sw_d = last_store_b + 2;
        sw_d_known = 1;
        if (verbose) $display("model, cycle %0d: switch drain ends in D = %0d", cycle, sw_d);
      end
    end
    if (sw_phase == SW_DRAIN && sw_d_known && cycle == sw_d) begin
      split_mode = sw_to_split;
      mode_history.push_back('{cycle + 1, sw_to_split});
      ring_tail = 0;
      half_tail = '{0, 0};
      sw_phase = SW_RESTORE;
      if (verbose)
        $display("model, cycle %0d: mode changes to %s", cycle, split_mode ? "split" : "lockstep");
    end
  endfunction

  // Classification during a switch. In the halt of a switch to split the first difference up to
  // A is a recovery that the switch carries out, later ones up to A are after-effects, and
  // one after A while the mode is still lockstep is uncorrectable. From D+2 of a switch back
  // to R every reported difference is uncorrectable.
  function automatic bit switch_classify(longint unsigned when, int source);
    if (sw_phase < SW_HALT || when < sw_s) return 0;
    if (sw_to_split && (!sw_a_known || when <= sw_a)) begin
      if (!sw_first_diff) begin
        sw_first_diff = 1;
        switch_mismatches++;
        switch_mismatch_cycle = when;
        rollbacks++;
        note_record(RDD_CLS_RECOVERED, source, when);
        compares_stopped = 1;
        if (previous_recovered !== RDD_RAIL_ON) begin
          expect_rise[0] = 1;
          expect_rise_loose[0] = 0;
          expect_rise_cycle[0] = when + 1;
        end
        $display("model, cycle %0d: difference from source %0d in the halt of a switch, recovered",
                 cycle, source);
      end else begin
        after_events++;
        switch_after_events++;
        note_record(RDD_CLS_AFTER, source, when);
      end
      return 1;
    end
    switch_uncorr++;
    note_record(RDD_CLS_UNCORR, source, when);
    $display("model, cycle %0d: difference from source %0d after A of a switch, uncorrectable",
             cycle, source);
    declare_uncorr(when);
    return 1;
  endfunction

  // Every close of split mode matches in the cycle its compare would count in lockstep
  function automatic void force_match(longint unsigned chk_cycle);
    if (!ivl.exists(chk_open_id)) begin
      fail($sformatf("split-mode close of interval %0d that the main stream never closed",
                     chk_open_id));
      chk_open_id++;
      return;
    end
    ivl[chk_open_id].chk_closed = 1;
    if (!compares_stopped) begin
      ivl[chk_open_id].result = RESULT_MATCH;
      ivl[chk_open_id].result_cycle = chk_cycle + 2;
      results_due.push_back(chk_open_id);
    end
    chk_open_id++;
  endfunction

  // Resume of a switch: the restore equals the target, both cores resume, the length is fixed
  function automatic void finish_switch();
    int actual;
    longint length;
    if (restore_count != RDD_PAIRS || !(&restored_mask))
      fail($sformatf("switch resumed after %0d restore cycles", restore_count));
    if (dc_inv_count != 1) fail($sformatf("dc_inv pulsed %0d times in a switch", dc_inv_count));
    actual = find_target();
    if (actual < 0) begin
      fail("the switch restored a state that equals no verified checkpoint");
      actual = target_id;
    end else if (actual != target_id) begin
      fail($sformatf("switch restored interval %0d, expected the target %0d", actual, target_id));
    end
    if (actual >= 0) begin
      if (core_in[MAIN].resume_pc !== ivl[actual].state[RDD_PC_ENTRY])
        fail($sformatf("switch resume_pc 0x%0h, target PC 0x%0h", core_in[MAIN].resume_pc,
                       ivl[actual].state[RDD_PC_ENTRY]));
      if (core_in[MAIN].resume_excl !==
          (replay_log.size() > 0 && replay_log[0].kind == RDD_RPL_EXCL))
        fail($sformatf("switch resume_excl %0b with %0d logged entries", core_in[MAIN].resume_excl,
                       replay_log.size()));
      last_restore_insns = ivl[actual].insns;
      last_restore_boundary = ivl[actual].boundary;
      last_reexecuted = longint'(total_insns) - longint'(ivl[actual].insns);
      rewind_to(actual);
    end
    if (sw_to_split) begin
      if (!core_in[CHK].resume) fail("the checker did not resume with the main core at R");
      else if (core_in[CHK].resume_pc !== cfg_split_pc || core_in[CHK].resume_excl !== 1'b0)
        fail($sformatf("checker resumed at 0x%0h (resume_excl %0b), SPLIT_PC is 0x%0h",
                       core_in[CHK].resume_pc, core_in[CHK].resume_excl, cfg_split_pc));
    end else begin
      foreach (chk_stores[i])
      if (!chk_stores[i].acked) begin
        fail("checker store left in the buffer at the switch back");
        break;
      end
      chk_stores.delete();
    end
    length = longint'(cycle - sw_s) - longint'(sw_a - sw_s) - longint'(sw_d - sw_a - 1);
    switch_length = int'(length);
    $display("MEASURE %s %0d", sw_to_split ? "switch_to_split" : "switch_to_lockstep", length);
    $display("model, cycle %0d: switch resumed, S %0d, A %0d, D %0d, length %0d", cycle, sw_s, sw_a,
             sw_d, length);
    if (length != SWITCH_LENGTH)
      fail($sformatf("switch length %0d, the rollback's length is %0d", length, SWITCH_LENGTH));
    if (sw_to_split) switches_to_split++;
    else begin
      switches_to_lockstep++;
      ms_expect = 0;
    end
    switches++;
    last_switch_a = sw_a;
    last_switch_d = sw_d;
    last_switch_resume = cycle;
    fault_switch_from = cycle + 1;
    chk_ar_queue.delete();
    chk_aw_queue.delete();
    read_queue.delete();
    main_own_ar.delete();
    main_own_aw.delete();
    chk_own_ar.delete();
    chk_own_aw.delete();
    chk_boundary_since = 1;
    chk_fence_seen = 0;
    sw_phase = SW_NONE;
    roll_phase = ROLL_ACKS;
    main_restore_acked = 0;
    chk_restore_acked = 0;
    last_resume_cycle = cycle;
    if (mode_req != split_mode) begin
      sw_phase = SW_WAIT;
      sw_waited = 1;
      sw_earliest = cycle;
    end
  endfunction

  // Core requests of split mode at their own ports
  function automatic request_t port_ar(int core);
    return request(core_out[core].arid, core_out[core].araddr, core_out[core].arlen,
                   core_out[core].arsize, core_out[core].arburst, core_out[core].arlock,
                   core_out[core].arcache, core_out[core].arprot, '0);
  endfunction

  function automatic request_t port_aw(int core);
    return request(core_out[core].awid, core_out[core].awaddr, core_out[core].awlen,
                   core_out[core].awsize, core_out[core].awburst, core_out[core].awlock,
                   core_out[core].awcache, core_out[core].awprot, core_out[core].awuser);
  endfunction

  function automatic longint take_own(ref own_request_t queue[$], input request_t req,
                                      string what);
    foreach (queue[i]) begin
      if (same_request(queue[i].req, req)) begin
        longint unsigned handshake;
        handshake = queue[i].handshake;
        if (handshake >= cycle)
          fail($sformatf("%s to 0x%0h reached the fabric in the cycle of its port handshake", what,
                         req.addr));
        queue.delete(i);
        return longint'(handshake);
      end
    end
    return -1;
  endfunction

  // The checker's stores, reads and special requests against its own stores, and its reads in
  // lines that the main core's buffered stores hold
  function automatic bit chk_line_unacked(longint unsigned handshake,
                                          logic [RDD_LINE_W-1:0] line);
    foreach (chk_stores[i])
    if (!chk_stores[i].acked && chk_stores[i].retire_cycle < handshake &&
        chk_stores[i].gran[RDD_GRAN_W-1:RDD_LINE_LSB-RDD_GRAN_LSB] == line)
      return 1;
    return 0;
  endfunction

  function automatic bit chk_line_recent(longint unsigned handshake,
                                         logic [RDD_LINE_W-1:0] line);
    foreach (chk_stores[i])
    if (chk_stores[i].acked && chk_stores[i].retire_cycle < handshake &&
        chk_stores[i].ack_cycle + 8 >= cycle &&
        chk_stores[i].gran[RDD_GRAN_W-1:RDD_LINE_LSB-RDD_GRAN_LSB] == line)
      return 1;
    return 0;
  endfunction

  function automatic bit main_line_unacked(logic [RDD_LINE_W-1:0] line);
    foreach (stores[i])
    if (!stores[i].acked && stores[i].gran[RDD_GRAN_W-1:RDD_LINE_LSB-RDD_GRAN_LSB] == line)
      return 1;
    return 0;
  endfunction

  function automatic void chk_check_special(string what, longint unsigned handshake);
    if (chk_core_outstanding != 0)
      fail($sformatf("checker %s went out with %0d of its requests outstanding", what,
                     chk_core_outstanding));
    foreach (chk_stores[i])
    if (!chk_stores[i].acked && chk_stores[i].retire_cycle < handshake)
      fail($sformatf("checker %s went out before its store to 0x%0h was acknowledged", what,
                     {chk_stores[i].gran, 4'h0}));
    chk_special++;
  endfunction

  function automatic void chk_fabric_read(request_t req);
    longint handshake;
    outstanding_t out;
    logic [RDD_LINE_W-1:0] line;
    handshake = take_own(chk_own_ar, req, "checker read");
    if (handshake < 0) begin
      fail($sformatf("checker read id %0d to 0x%0h reached the fabric with no request at its port",
                     req.id, req.addr));
      handshake = longint'(cycle);
    end
    chk_requests++;
    line = req.addr[RDD_PADDR_W-1:RDD_LINE_LSB];
    if (chk_special_outstanding) fail("checker read went out while its special request was out");
    if (req.cache[1]) begin
      if (chk_line_unacked(longint'(handshake), line))
        fail($sformatf("checker read of 0x%0h passed its older buffered store to the line",
                       req.addr));
      if (chk_line_recent(longint'(handshake), line)) own_line_holds++;
      if (main_line_unacked(line)) other_line_reads++;
      if (chk_fence_seen && chk_fence_cycle < handshake)
        foreach (chk_stores[i])
        if (chk_stores[i].retire_cycle <= chk_fence_cycle && !chk_stores[i].acked)
          fail($sformatf("checker read of 0x%0h passed its fence before store 0x%0h was acknowledged",
                         req.addr, {chk_stores[i].gran, 4'h0}));
    end else begin
      chk_check_special("device read", longint'(handshake));
      chk_special_outstanding = 1;
    end
    out.issue_cycle = longint'(handshake);
    out.special = !req.cache[1];
    out.is_write = 0;
    out.atomic = 0;
    out.log_index = -1;
    chk_reads[int'(req.id)].push_back(out);
    chk_core_outstanding++;
  endfunction

  function automatic void chk_fabric_write(request_t req);
    longint handshake;
    outstanding_t out;
    handshake = take_own(chk_own_aw, req, "checker write");
    if (handshake < 0) begin
      fail($sformatf("checker write id %0d to 0x%0h reached the fabric with no request at its port",
                     req.id, req.addr));
      handshake = longint'(cycle);
    end
    chk_requests++;
    if (req.user == RDD_AMO_NONE && !req.lock)
      fail($sformatf("checker AW to 0x%0h is neither atomic nor exclusive", req.addr));
    chk_check_special(req.lock ? "exclusive store" : "atomic", longint'(handshake));
    chk_special_outstanding = 1;
    out.issue_cycle = longint'(handshake);
    out.special = 1;
    out.is_write = 1;
    out.atomic = (req.user != RDD_AMO_NONE);
    out.log_index = -1;
    if (out.atomic) chk_reads[int'(req.id)].push_back(out);
    chk_writes[int'(req.id)].push_back(out);
    chk_core_outstanding++;
    aw_order.push_back(-1);
  endfunction

  function automatic bit chk_abandoned(outstanding_t out);
    return core_in[CHK].halt || chk_halt_high >= out.issue_cycle;
  endfunction

  function automatic void chk_fabric_r(int id);
    outstanding_t out;
    if (!chk_reads.exists(id) || chk_reads[id].size() == 0) begin
      fail($sformatf("read data for checker ID %0d with no read outstanding", id));
      return;
    end
    out = chk_reads[id][0];
    if (!chk_abandoned(out)) chk_deliver_r[id].push_back('{fab_rdata, fab_rresp, fab_rlast});
    else chk_dropped++;
    if (fab_rlast) begin
      void'(chk_reads[id].pop_front());
      if (!out.atomic) begin
        chk_core_outstanding--;
        if (out.special) chk_special_outstanding = 0;
      end
    end
  endfunction

  function automatic void chk_fabric_b(int id);
    outstanding_t out;
    if (!chk_writes.exists(id) || chk_writes[id].size() == 0) begin
      fail($sformatf("write response for checker ID %0d with no write outstanding", id));
      return;
    end
    out = chk_writes[id].pop_front();
    if (!chk_abandoned(out)) chk_deliver_b[id].push_back(fab_bresp);
    else chk_dropped++;
    chk_core_outstanding--;
    chk_special_outstanding = 0;
  endfunction

  // Responses at the checker's port in split mode come from the fabric unchanged and in order
  function automatic void chk_core_r(int id);
    response_t beat;
    if (!chk_deliver_r.exists(id) || chk_deliver_r[id].size() == 0) begin
      fail($sformatf("R to the checker ID %0d with no fabric response for it", id));
      return;
    end
    beat = chk_deliver_r[id].pop_front();
    chk_responses++;
    if (beat.data !== core_in[CHK].rdata || beat.resp !== core_in[CHK].rresp ||
        beat.last !== core_in[CHK].rlast)
      fail($sformatf("R to the checker ID %0d carries %h, fabric gave %h", id, core_in[CHK].rdata,
                     beat.data));
  endfunction

  function automatic void chk_core_b(int id);
    logic [1:0] resp;
    if (!chk_deliver_b.exists(id) || chk_deliver_b[id].size() == 0) begin
      fail($sformatf("B to the checker ID %0d with no fabric response for it", id));
      return;
    end
    resp = chk_deliver_b[id].pop_front();
    chk_responses++;
    if (resp !== core_in[CHK].bresp)
      fail($sformatf("B to the checker ID %0d resp %0d, fabric gave %0d", id, core_in[CHK].bresp,
                     resp));
  endfunction

  // A checker record of split mode. A store may join the one before it only while nothing
  // closes the tail between them: the same granule, no device store, no boundary record.
  function automatic void chk_retire(record_t rec);
    chk_store_t entry;
    logic [RDD_GRAN_W-1:0] gran;
    if (rec.flags[RDD_FLAG_BOUNDARY]) chk_boundary_since = 1;
    if (is_instruction(rec) && rec.flags[RDD_FLAG_FENCE]) begin
      chk_fence_seen  = 1;
      chk_fence_cycle = cycle;
    end
    if (!is_buffered_store(rec)) return;
    gran = rec.st_addr[RDD_PADDR_W-1:RDD_GRAN_LSB];
    entry.gran = gran;
    entry.data = merge_bytes('0, place_data(rec.st_addr, rec.st_data),
                             place_mask(rec.st_addr, rec.st_mask));
    entry.strb = place_mask(rec.st_addr, rec.st_mask);
    entry.device = rec.flags[RDD_FLAG_DEVICE];
    entry.joins = chk_stores.size() > 0 && !chk_boundary_since && chk_stores[$].gran == gran &&
        !chk_stores[$].device && !entry.device && !chk_stores[$].released;
    entry.retire_cycle = cycle;
    entry.released = 0;
    entry.group = -1;
    entry.acked = 0;
    entry.ack_cycle = 0;
    entry.ring_pos = half_tail[CHK];
    if (!entry.joins) half_tail[CHK]++;
    chk_stores.push_back(entry);
    chk_boundary_since = 0;
  endfunction

  // A released checker store carries a run of its oldest unreleased records, merged
  typedef struct {
    logic [RDD_PADDR_W-1:0] addr;
    logic [3:0] cache;
    bit shape_ok;
    longint unsigned cycle;
  } chk_release_t;
  chk_release_t chk_release_aw[$];

  function automatic void chk_release_paired(response_t beat, logic [RDD_AXI_STRB_W-1:0] strb);
    chk_release_t aw;
    int first;
    int best;
    logic [RDD_AXI_DATA_W-1:0] data;
    logic [RDD_AXI_STRB_W-1:0] mask;
    aw = chk_release_aw.pop_front();
    first = -1;
    foreach (chk_stores[i]) if (first < 0 && !chk_stores[i].released) first = i;
    if (first < 0) begin
      fail($sformatf("checker store released to 0x%0h with nothing of the checker buffered",
                     aw.addr));
      return;
    end
    if (aw.addr !== {chk_stores[first].gran, 4'h0} || !aw.shape_ok ||
        aw.cache !== (chk_stores[first].device ? 4'b0000 : 4'b0011)) begin
      fail($sformatf("checker release AW to 0x%0h cache %b, its oldest buffered store is to 0x%0h%s",
                     aw.addr, aw.cache, {chk_stores[first].gran, 4'h0},
                     chk_stores[first].device ? " (device)" : ""));
    end
    best = -1;
    data = '0;
    mask = '0;
    for (int k = first; k < chk_stores.size(); k++) begin
      if (k > first && (!chk_stores[k].joins || chk_stores[k].retire_cycle >= aw.cycle)) break;
      data = merge_bytes(data, chk_stores[k].data, chk_stores[k].strb);
      mask |= chk_stores[k].strb;
      if (mask === strb && merge_bytes('0, beat.data, strb) === merge_bytes('0, data, strb))
        best = k;
    end
    if (best < 0) begin
      fail($sformatf("checker store to 0x%0h carries strb %h data %h, no run of its stores from 0x%0h",
                     aw.addr, strb, beat.data, {chk_stores[first].gran, 4'h0}));
      best = first;
    end
    for (int k = first; k <= best; k++) begin
      chk_stores[k].released = 1;
      chk_stores[k].group = chk_group_seq;
    end
    if (best > first) chk_merged++;
    chk_releases++;
    chk_store_waiting_b.push_back(chk_group_seq);
    chk_group_seq++;
  endfunction

  function automatic void chk_store_response(logic [1:0] resp);
    int group;
    if (chk_store_waiting_b.size() == 0) begin
      fail("write response for a checker store with none released");
      return;
    end
    group = chk_store_waiting_b.pop_front();
    last_store_b = cycle;
    foreach (chk_stores[i])
    if (chk_stores[i].group == group) begin
      chk_stores[i].acked = 1;
      chk_stores[i].ack_cycle = cycle;
    end
    if (resp != 2'b00) release_errors++;
  endfunction

  function automatic bit switch_window(longint unsigned when);
    return sw_phase >= SW_HALT && when >= sw_s + 1;
  endfunction

  // Invalidations from the fabric: both cores in lockstep whatever the mask, the named cores
  // in split mode, and none from S+1 to R of a switch. The resume step of R runs before the
  // invalidations of that cycle, so R itself is taken from the last resume.
  function automatic bit inv_window(longint unsigned when);
    return switch_window(when) || (last_switch_resume != 0 && when == last_switch_resume);
  endfunction

  function automatic void inv_accept();
    if (inv_window(cycle)) begin
      inv_dropped_switch++;
      return;
    end
    if (!split_mode) begin
      if (fab_inv_core != 2'b11) inv_lock_masked++;
      inv_queue.push_back(fab_inv_addr);
      return;
    end
    if (fab_inv_core == 2'b00) inv_dropped_mask++;
    if (fab_inv_core[0]) begin
      inv_queue.push_back(fab_inv_addr);
      inv_split_main++;
    end
    if (fab_inv_core[1]) begin
      chk_inv_queue.push_back(fab_inv_addr);
      inv_split_chk++;
    end
  endfunction

  // A held-read close of split mode could fall in main cycle M
  function automatic bit held_uncertain(longint unsigned main_cycle, int next_slot);
    bit near;
    if (hist_halt[next_slot] || main_cycle + 1 == stop_cycle) return 0;
    if (merged_records() == 0 || merged_stores() == 0 || last_continued) return 0;
    near = 0;
    for (longint unsigned s = main_cycle - 2; s <= main_cycle + 2; s++) if (read_held(s)) near = 1;
    return near;
  endfunction

  // Per-cycle model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      int slot;
      int slot1;
      int slot2;
      int slot_lag;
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
      slot1 = int'((cycle + HISTORY - 1) % HISTORY);
      slot2 = int'((cycle + HISTORY - 2) % HISTORY);
      slot_lag = int'((cycle + HISTORY - LAG) % HISTORY);

      // Escalation settings apply from two cycles after the write. Interval length, idle count
      // and reserve are kept with the cycle of the access phase.
      if (cfg_pending && cycle >= cfg_pending_cycle) begin
        case (cfg_pending_addr)
          RDD_REG_ESC_COUNT: cfg_esc_count = int'(cfg_pending_data[7:0]);
          RDD_REG_ESC_WINDOW: cfg_esc_window = longint'(cfg_pending_data);
          default: ;
        endcase
        cfg_pending = 0;
      end
      if (psel && penable && pready) apb_split(pwrite, paddr, pwdata, pstrb, pslverr);
      if (psel && penable && pready && pwrite && !pslverr) begin
        if (paddr == RDD_REG_CTRL && pwdata[0]) begin
          // One waiting for a rollback, resynchronization or switch holds from that resume on
          if (!selftest_requested && !uncorr_state && roll_phase != ROLL_AFTER &&
              roll_phase != ROLL_RESTORE && sw_phase < SW_HALT)
            arm_selftest_hold(cycle, 0);
          if (!selftest_requested) st_request_cycle = cycle;
          if (!selftest_requested && !uncorr_state && st_drop_cycle != NEVER &&
              st_drop_next_request == NEVER)
            st_drop_next_request = cycle;
          if (selftest_requested && !uncorr_state) selftest_second_request();
          selftest_requested = 1;
        end
        case (paddr)
          RDD_REG_IVL_LEN: ivl_len_writes.push_back('{cycle, int'(pwdata[10:0])});
          RDD_REG_IDLE_CLOSE: idle_close_writes.push_back('{cycle, int'(pwdata[15:0])});
          RDD_REG_RESERVE: reserve_writes.push_back('{cycle, int'(pwdata[7:0])});
          default: begin
            cfg_pending = 1;
            cfg_pending_cycle = cycle + 2;
            cfg_pending_addr = paddr;
            cfg_pending_data = pwdata;
          end
        endcase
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
      hist_chk_cmp[slot] = chk_vec;
      hist_main_ar[slot] = core_out[MAIN].arvalid && core_in[MAIN].arready;
      hist_main_aw[slot] = core_out[MAIN].awvalid && core_in[MAIN].awready;
      hist_main_ar_req[slot] = request(
        core_out[MAIN].arid,
        core_out[MAIN].araddr,
        core_out[MAIN].arlen,
        core_out[MAIN].arsize,
        core_out[MAIN].arburst,
        core_out[MAIN].arlock,
        core_out[MAIN].arcache,
        core_out[MAIN].arprot,
        '0
      );
      hist_main_aw_req[slot] = request(
        core_out[MAIN].awid,
        core_out[MAIN].awaddr,
        core_out[MAIN].awlen,
        core_out[MAIN].awsize,
        core_out[MAIN].awburst,
        core_out[MAIN].awlock,
        core_out[MAIN].awcache,
        core_out[MAIN].awprot,
        core_out[MAIN].awuser
      );
      hist_irq[slot] = irq_lines;
      hist_halt[slot] = core_in[MAIN].halt;
      hist_ready[slot] = core_in[MAIN].ret_ready;
      selftest_hold_step(core_in[MAIN].ret_ready);
      selftest_drop_ready(core_in[MAIN].ret_ready, core_in[MAIN].halt);

      // Events counting in cycle c-1, in order: compares, a close from the main records of
      // c-2 or an unmarked close of main cycle c-2, then a short-pool drop. The design's close
      // of the same records is the check.
      position = RDD_CLOSE_NONE;
      match_now = 0;
      close_now = 0;
      leaving_target = -1;
      if (!discarding) begin
        logic [1:0] old_valid;
        record_t old_rec[2];
        int unmarked;
        old_valid = hist_main_valid[slot2];
        old_rec   = hist_main_rec[slot2];
        if (old_valid != 2'b00) idle_run = 0;
        else idle_run++;
        unmarked = (old_valid == 2'b00) ? unmarked_kind(cycle - 2, slot1, slot) : UNMARKED_NONE;

        // The interface gives no cycle for the main core's reads to reach the head in split
        // mode, so near a held read there the design's own close is followed
        if (old_valid == 2'b00 && split_at(cycle - 2) && held_uncertain(cycle - 2, slot1)) begin
          if (design_close == RDD_CLOSE_EMPTY && unmarked == UNMARKED_NONE) begin
            unmarked = UNMARKED_HELD;
            held_split_loose++;
          end else if (design_close != RDD_CLOSE_EMPTY && unmarked == UNMARKED_HELD) begin
            unmarked = UNMARKED_NONE;
            held_split_loose++;
          end
        end
        if (trace)
          $display(
              "model trace, main cycle %0d: valid %b, ready %b %b and halt %b %b in the next two cycles, %0d pending, merged %0d records %0d stores, idle %0d, held %b",
              cycle - 2,
              old_valid,
              hist_ready[slot1],
              hist_ready[slot],
              hist_halt[slot1],
              hist_halt[slot],
              pending_count(),
              merged_records(),
              merged_stores(),
              idle_run,
              read_held(
                  cycle - 2
              )
          );
        rows_full = target_id >= 0 && kept_pending_count() == RDD_PENDING;
        apply_compares(cycle - 1);
        if (!discarding) begin
          position = process_main(old_valid, old_rec, cycle - 2);
`ifdef RDD_TRIPLE
          // Resynchronization close after the main core's last retired record, or a rollback
          // when that record is inside an instruction
          if (resync_close_due && cycle - 2 == resync_close_cycle) begin
            resync_close_due = 0;
            unmarked = UNMARKED_NONE;
            if (last_continued) begin
              resync_to_rollback();
            end else if (open_records != 0) begin
              close_main(1, cycle - 1);
              position = RDD_CLOSE_EMPTY;
              resync_closes++;
            end
          end
`endif
          if (unmarked != UNMARKED_NONE) begin
            if (verbose)
              $display(
                  "model, cycle %0d: %s close of main cycle %0d",
                  cycle,
                  unmarked == UNMARKED_HELD ? "held-read" : unmarked == UNMARKED_IDLE ? "idle" : "stall",
                  cycle - 2
              );
            close_main(1, cycle - 1);
            position = RDD_CLOSE_EMPTY;
            case (unmarked)
              UNMARKED_HELD: held_closes++;
              UNMARKED_IDLE: idle_predicted++;
              default: stall_closes++;
            endcase
          end
          if (leaving_target >= 0) begin
            ivl[leaving_target].map_out = (close_now && rows_full) ? cycle + 2 : cycle + 1;
            if (!(close_now && rows_full)) last_free_event = cycle - 1;
          end
          short_drop(cycle - 1, hist_halt[slot1]);
          advance_live(cycle - 4);
          if (boot_done && position != int'(design_close))
            fail($sformatf(
                 "close position %0d for main cycle %0d, design closed at %0d",
                 position,
                 cycle - 2,
                 design_close
                 ));
        end
      end

      // A fallback starts its rollback in L+1 unless a difference classified up to L started
      // one or made the pair uncorrectable
      if (st_fallback && st_halted && st_start != NEVER && cycle == st_start + 1 && !uncorr_state)
        selftest_fallback(st_start);
      selftest_hold_target();

      // Coverage of a close that counts in the cycle a signature mismatch is classified
      if (mismatch_effective != 0 && cycle == mismatch_effective + 1 && position != RDD_CLOSE_NONE)
      begin
        close_coincidences++;
        if (store_close_now && (position == RDD_CLOSE_L0 || position == RDD_CLOSE_L1))
          store_close_coincidences++;
      end

`ifdef RDD_TRIPLE
      // Checker records of this cycle close at the position of main cycle c-2, the third
      // core's at the one of c-3
      chk_valid = core_out[CHK].ret_valid & {2{core_in[CHK].ret_ready}};
      if (!discarding) begin
        logic [1:0] third_valid;
        third_valid = core_out[THIRD].ret_valid & {2{core_in[THIRD].ret_ready}};
        for (int lane = 0; lane < 2; lane++) begin
          if (chk_valid[lane]) chk_crc = crc_fold(chk_crc, record_word(chk_rec[lane]));
          if ((lane == 0 && position == RDD_CLOSE_L0) || (lane == 1 && position == RDD_CLOSE_L1))
            close_chk(cycle);
          if (third_valid[lane])
            third_crc = crc_fold(third_crc, record_word(lane_record(core_out[THIRD], lane)));
          if ((lane == 0 && previous_position == RDD_CLOSE_L0) ||
              (lane == 1 && previous_position == RDD_CLOSE_L1))
            close_third(cycle);
        end
        if (position == RDD_CLOSE_EMPTY) close_chk(cycle);
        if (previous_position == RDD_CLOSE_EMPTY) close_third(cycle);
      end
      previous_position = discarding ? RDD_CLOSE_NONE : position;

      // Output vote in the third core's cycle: the main copy held three cycles, the checker's
      // held one
      vote_main_chk = group_diff(hist_main_cmp[slot_lag], hist_chk_cmp[slot1]);
      vote_main_third = group_diff(hist_main_cmp[slot_lag], compare_vector(core_out[THIRD]));
      vote_chk_third = group_diff(hist_chk_cmp[slot1], compare_vector(core_out[THIRD]));
      if (boot_done && (vote_main_chk | vote_main_third) != 0)
        output_mismatches.push_back('{cycle + 2, 0, vote_main_chk, vote_main_third, vote_chk_third});
`else
      // Checker records of this cycle. In split mode they are the checker's own program and the
      // main stream's closes match without them.
      chk_valid = core_out[CHK].ret_valid & {2{core_in[CHK].ret_ready}};
      if (split_mode) begin
        for (int lane = 0; lane < 2; lane++) if (chk_valid[lane]) chk_retire(chk_rec[lane]);
        if (!discarding && position != RDD_CLOSE_NONE) force_match(cycle);
      end else if (!discarding) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (chk_valid[lane]) chk_crc = crc_fold(chk_crc, record_word(chk_rec[lane]));
          if ((lane == 0 && position == RDD_CLOSE_L0) || (lane == 1 && position == RDD_CLOSE_L1))
            close_chk(cycle);
        end
        if (position == RDD_CLOSE_EMPTY) close_chk(cycle);
      end

      // Output compare against the main outputs of two cycles ago, classified in T+2 with the
      // compares. Halted cores still compare, a difference then is an after-effect or a fault
      // in rollback.
      diff = group_diff(hist_main_cmp[slot2], chk_vec);
      if (boot_done && diff != 0) begin
        int group;
        group = 0;
        for (int g = RDD_CMP_GROUPS - 1; g >= 0; g--) if (diff[g]) group = g;
        output_mismatches.push_back('{cycle + 2, group, diff, '0, '0});
      end
`endif

      // Acknowledged stores stay for the held-read check a few cycles longer
      while (stores.size() > 0 && stores[0].acked && stores[0].ack_cycle + 4 < cycle)
      void'(stores.pop_front());
      while (read_queue.size() > 0 && read_queue[0].sent && read_queue[0].sent_cycle + 4 < cycle)
      void'(read_queue.pop_front());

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
      previous_uncorr = fault_uncorr;
      if (fault_uncorr === RDD_RAIL_ON && !uncorr_state) begin
        if (!expect_uncorr_external) fail("uncorrectable fault output with no uncorrectable event");
        note_record(RDD_CLS_UNCORR, -1, cycle - 1);
        declare_uncorr(cycle - 1);
        expect_rise[1] = 0;
      end

      // Halt, acknowledges, restore writes and resume
      if (core_in[MAIN].halt) last_halt_high = cycle;
      if (core_in[MAIN].halt && !main_halt_q) begin
        halt_rise_cycle = cycle;

        // Beats still waiting for the main core answer requests accepted before the halt, and
        // the block flushes them while halt is high
        deliver_r.delete();
        deliver_b.delete();
        if (sw_phase == SW_HALT && cycle == sw_s + 1) begin
          // The halt of a switch, at the checker too in the same cycle when it leaves split mode
          inv_queue.delete();
          if (core_in[MAIN].ret_ready) fail("retirement ready high with the halt of a switch");
          if (!sw_to_split) begin
            if (!core_in[CHK].halt) fail("checker halt not raised with the main core's at S+1");
            chk_inv_queue.delete();
          end
          if (selftest_requested) st_halted = 0;
        end else if (sw_phase >= SW_HALT) begin
          fail($sformatf("main halt rose in cycle %0d, the switch started in %0d", cycle, sw_s));
        end else if (expect_halt) begin
          if (cycle != expect_halt_cycle)
            fail($sformatf("main halt rose in cycle %0d, expected %0d", cycle, expect_halt_cycle));
          last_retire_to_halt = longint'(cycle) - longint'(expect_halt_cycle) + 4;
          expect_halt = 0;
          if (core_in[MAIN].ret_ready) fail("retirement ready high with halt");
        end else if (selftest_requested) begin
          selftest_halt_check();
          st_after_switch = 0;
          selftests++;
          st_halted = 1;
          st_halt_cycle = cycle;
          st_start = NEVER;
        end else if (!uncorr_state) begin
          fail("main halt rose with no rollback, self-test or uncorrectable fault");
        end
        main_ack_seen = 0;
        chk_ack_seen  = 0;
`ifdef RDD_TRIPLE
        third_ack_seen = 0;
`endif
      end
      if (expect_halt && cycle > expect_halt_cycle) begin
        fail($sformatf("main halt did not rise in cycle %0d", expect_halt_cycle));
        expect_halt = 0;
      end
      if (sw_phase == SW_HALT && cycle == sw_s + 1 && !core_in[MAIN].halt)
        fail($sformatf("main halt did not rise in cycle %0d, S+1 of a switch", cycle));
      if (core_in[CHK].halt) chk_halt_high = cycle;
      if (core_in[CHK].halt && !chk_halt_seen_q) begin
        chk_halt_rise = cycle;
        chk_deliver_r.delete();
        chk_deliver_b.delete();
      end
      chk_halt_seen_q = core_in[CHK].halt;
      if (main_halt_q && !core_in[MAIN].halt) ack_armed[MAIN] = 0;
      if (chk_halt_q && !core_in[CHK].halt) ack_armed[CHK] = 0;
      if (verbose && core_out[MAIN].restore_ack)
        $display("model, cycle %0d: main restore_ack", cycle);
      if (!core_out[MAIN].halt_ack || core_out[MAIN].restore_ack) ack_armed[MAIN] = 1;
      if (!core_out[CHK].halt_ack || core_out[CHK].restore_ack) ack_armed[CHK] = 1;
      // A halt acknowledge counts only once the core has pulsed restore_ack for its last resume
      if (core_out[MAIN].restore_ack) restore_owed[MAIN] = 0;
      if (core_out[CHK].restore_ack) restore_owed[CHK] = 0;
      if (restore_owed[MAIN]) ack_armed[MAIN] = 0;
      if (restore_owed[CHK]) ack_armed[CHK] = 0;
`ifdef RDD_TRIPLE
      if (third_halt_q && !core_in[THIRD].halt) ack_armed[THIRD] = 0;
      if (!core_out[THIRD].halt_ack || core_out[THIRD].restore_ack) ack_armed[THIRD] = 1;
`endif
      if (core_in[MAIN].halt && core_out[MAIN].halt_ack && ack_armed[MAIN] && !main_ack_seen) begin
        main_ack_seen  = 1;
        main_ack_cycle = cycle;
      end
      if (core_in[CHK].halt && core_out[CHK].halt_ack && ack_armed[CHK] && !chk_ack_seen) begin
        chk_ack_seen  = 1;
        chk_ack_cycle = cycle;
      end
`ifdef RDD_TRIPLE
      if (core_in[THIRD].halt && core_out[THIRD].halt_ack && ack_armed[THIRD] &&
          !third_ack_seen) begin
        third_ack_seen  = 1;
        third_ack_cycle = cycle;
      end
`endif
      find_selftest_start();
      if (roll_phase == ROLL_AFTER && cycle > halt_wait_end()) roll_phase = ROLL_RESTORE;
      if (core_in[MAIN].dc_inv) dc_inv_count++;
      if (sw_phase == SW_RESTORE && sw_to_split &&
          (core_in[CHK].rst_we !== core_in[MAIN].rst_we ||
           core_in[CHK].dc_inv !== core_in[MAIN].dc_inv ||
           (core_in[MAIN].rst_we != 2'b00 && (core_in[CHK].rst_class !== core_in[MAIN].rst_class ||
                                              core_in[CHK].rst_index !== core_in[MAIN].rst_index ||
                                              core_in[CHK].rst_value !== core_in[MAIN].rst_value))))
        fail("the checker's restore port differs from the main core's in a switch to split");
      if (core_in[MAIN].rst_we != 2'b00 && !uncorr_state) begin
        if ((roll_phase != ROLL_RESTORE && sw_phase != SW_RESTORE) || restore_count >= RDD_PAIRS) begin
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
        if (sw_phase == SW_RESTORE) begin
          finish_switch();
        end else if (sw_phase != SW_NONE && sw_phase != SW_WAIT) begin
          fail("resume pulse before the drain of a switch ended");
        end else if (roll_phase == ROLL_RESTORE) begin
          finish_rollback();
          last_resume_cycle = cycle;
        end else if (selftest_requested) begin
          // The test runs from L+1, after every fresh halt acknowledge
          if (st_start == NEVER || cycle <= st_start + 1)
            fail($sformatf("self-test resume in cycle %0d before its start cycle L (%0s)", cycle,
                           (st_start == NEVER) ? "not reached" : $sformatf("%0d", st_start)));
          st_last_start  = st_start;
          st_last_resume = cycle;
          if (core_in[MAIN].resume_pc !== live[RDD_PC_ENTRY])
            fail($sformatf(
                 "self-test resume_pc 0x%0h, live PC 0x%0h",
                 core_in[MAIN].resume_pc,
                 live[RDD_PC_ENTRY]
                 ));
          selftest_requested = 0;
          st_halted = 0;
          st_start = NEVER;
          chk_ar_queue.delete();
          chk_aw_queue.delete();
          read_queue.delete();
          last_resume_cycle = cycle;
        end else begin
          fail("resume pulse with no rollback or self-test");
        end

        // The core restarts at a whole instruction. A request that waited for this resume holds
        // as one whose access phase is R-1.
        port_continued = 0;
        if (selftest_requested && !uncorr_state && !split_mode) arm_selftest_hold(cycle - 1, 1);
      end
      if (!core_in[MAIN].halt && main_halt_q && !core_in[MAIN].resume) begin
        if (boot_done) fail("halt fell without a resume pulse after boot");
        boot_done = 1;
        if (verbose) $display("model, cycle %0d: boot self-test done", cycle);
      end
      if (roll_phase == ROLL_ACKS) begin
        if (core_out[MAIN].restore_ack) main_restore_acked = 1;
        if (core_out[CHK].restore_ack) chk_restore_acked = 1;
`ifdef RDD_TRIPLE
        if (core_out[THIRD].restore_ack) third_restore_acked = 1;
        if (main_restore_acked && chk_restore_acked && third_restore_acked) begin
          roll_phase = ROLL_NONE;
          resync = 0;
          masked = NO_CORE;
        end
`else
        if (main_restore_acked && chk_restore_acked) roll_phase = ROLL_NONE;
`endif
      end
      if (uncorr_state && core_in[MAIN].resume) fail("resume after an uncorrectable fault");
      if (core_in[MAIN].resume) restore_owed[MAIN] = 1;
      if (core_in[CHK].resume) restore_owed[CHK] = 1;

      // Newest record retired at the main port, for the self-test halt rule
      for (int lane = 0; lane < 2; lane++)
      if (core_out[MAIN].ret_valid[lane] && core_in[MAIN].ret_ready) begin
        port_continued = core_out[MAIN].ret_flags[lane*RDD_FLAGS_W+RDD_FLAG_CONT];
        if (port_continued) begin
          port_continued_pc = core_out[MAIN].ret_pc[lane*RDD_XLEN+:RDD_XLEN];
          port_cont_cycle = cycle;
        end
      end
      main_halt_q = core_in[MAIN].halt;
      chk_halt_q  = core_in[CHK].halt;
`ifdef RDD_TRIPLE
      third_halt_q = core_in[THIRD].halt;
`endif

`ifdef RDD_TRIPLE
      // Main requests of three cycles ago, voted in the third core's cycle. The fabric takes
      // the main core's copy, so a corrupted trailing copy does not change the request, and only
      // from a cycle in which the main core is in the majority of its group.
      if (hist_main_ar[slot_lag] && main_in_majority(RDD_GRP_AR)) begin
        req = hist_main_ar_req[slot_lag];
        req.cycle = cycle;
        chk_ar_queue.push_back(req);
        read_queue.push_back('{cycle, req.id, req.addr, req.cache, 1'b0, 0});
      end
      if (hist_main_aw[slot_lag] && main_in_majority(RDD_GRP_AW)) begin
        req = hist_main_aw_req[slot_lag];
        req.cycle = cycle;
        chk_aw_queue.push_back(req);
      end
`else
      // In split mode each core's requests are its own, at its own port. The main core's reads
      // still make the head read, as if its checker copy came two cycles later.
      if (split_mode) begin
        if (core_out[MAIN].arvalid && core_in[MAIN].arready) begin
          req = port_ar(MAIN);
          main_own_ar.push_back('{req, cycle});
          read_queue.push_back('{cycle + LAG, req.id, req.addr, req.cache, 1'b0, 0});
        end
        if (core_out[MAIN].awvalid && core_in[MAIN].awready)
          main_own_aw.push_back('{port_aw(MAIN), cycle});
        if (core_out[CHK].arvalid && core_in[CHK].arready)
          chk_own_ar.push_back('{port_ar(CHK), cycle});
        if (core_out[CHK].awvalid && core_in[CHK].awready)
          chk_own_aw.push_back('{port_aw(CHK), cycle});
      end else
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
        read_queue.push_back('{cycle, core_out[CHK].arid, core_out[CHK].araddr,
                             core_out[CHK].arcache, 1'b0, 0});
        if (verbose)
          $display(
              "model, cycle %0d: checker read id %0d addr 0x%0h cache %b",
              cycle,
              core_out[CHK].arid,
              core_out[CHK].araddr,
              core_out[CHK].arcache
          );
      end
      if (!split_mode && core_out[CHK].awvalid && core_in[CHK].awready) begin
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
`endif

      // New fabric requests from the cores are barred from a mismatch to its resume, and from
      // the cycle after a switch's halt to its resume
      if (fab_arvalid && !(prev_fab_arvalid && !prev_fab_arready)) begin
        if (rollback_blocks() || stopped() || switch_window(cycle - 1))
          fail($sformatf("new core read to 0x%0h presented during a rollback or switch",
                         fab_araddr));
        else if (fab_core(fab_arid) == MAIN) read_presented();
      end
      // A released store already in the AW queue at uncorrectable is still sent
      if (fab_awvalid && !(prev_fab_awvalid && !prev_fab_awready) &&
          ((!fab_store_id(fab_awid) && (rollback_blocks() || switch_window(cycle - 1))) ||
           (stopped() && (!fab_store_id(fab_awid) || late_releases >= FAB_AW_QUEUE_DEPTH))))
        fail($sformatf("new write to 0x%0h presented after the pair stopped", fab_awaddr));
      // Core requests not yet sent are dropped at every halt, so none is first presented from
      // the cycle after halt rises at its core's port until the resume. In lockstep every core
      // request is the main core's.
      if (fab_arvalid && !(prev_fab_arvalid && !prev_fab_arready) &&
          halted_since(fab_core(fab_arid)))
        fail($sformatf("core read id 0x%0h to 0x%0h first presented in cycle %0d, %s halt high since %0d",
                       fab_arid, fab_araddr, cycle, core_name(fab_core(fab_arid)),
                       halt_rose_at(fab_core(fab_arid))));
      if (fab_awvalid && !(prev_fab_awvalid && !prev_fab_awready) && !fab_store_id(fab_awid) &&
          halted_since(fab_core(fab_awid)))
        fail($sformatf("core write id 0x%0h to 0x%0h first presented in cycle %0d, %s halt high since %0d",
                       fab_awid, fab_awaddr, cycle, core_name(fab_core(fab_awid)),
                       halt_rose_at(fab_core(fab_awid))));
      port_halt_q = {core_in[CHK].halt, core_in[MAIN].halt};
      // Core requests first presented in T+2 of a classified difference, in either build
      if (block_cycle == cycle - 1) begin
        if (core_ar_new_q)
          fail($sformatf(
               "new core read to 0x%0h presented in cycle %0d, T+2 of a classified difference",
               core_ar_addr_q,
               cycle - 1
               ));
        if (core_aw_new_q)
          fail($sformatf(
               "new core write to 0x%0h presented in cycle %0d, T+2 of a classified difference",
               core_aw_addr_q,
               cycle - 1
               ));
      end
      write_beats_blocked(core_blocked_q || block_cycle == cycle - 1);
      core_ar_new_q = fab_arvalid && !(prev_fab_arvalid && !prev_fab_arready);
      core_ar_addr_q = fab_araddr;
      aw_new_q = fab_awvalid && !(prev_fab_awvalid && !prev_fab_awready);
      aw_core_q = !fab_awid[RDD_FAB_ID_W-1];
      aw_beats_q = int'(fab_awlen) + 1;
      core_aw_new_q = aw_new_q && aw_core_q;
      core_aw_addr_q = fab_awaddr;
      w_new_q = fab_wvalid && !(prev_fab_wvalid && !prev_fab_wready);
      core_blocked_q = rollback_blocks() || stopped();
      prev_fab_wvalid = fab_wvalid;
      prev_fab_wready = fab_wready;
      prev_fab_arvalid = fab_arvalid;
      prev_fab_arready = fab_arready;
      prev_fab_awvalid = fab_awvalid;
      prev_fab_awready = fab_awready;

      // First cycle of a main R beat that no fabric response is waiting for: a log answer
      if (core_in[MAIN].rvalid && !main_r_waiting && !(deliver_r.exists(
              int'(core_in[MAIN].rid)
          ) && deliver_r[int'(core_in[MAIN].rid)].size() > 0))
        read_answered();
      main_r_waiting = core_in[MAIN].rvalid && !core_out[MAIN].rready;

      // Fabric handshakes, after noting whether a core request is out or waits in this cycle
      if (core_busy()) last_core_busy = cycle;
      if (fab_arvalid && fab_arready) begin
        if (fab_store_id(fab_arid)) fail("fabric read with the store ID");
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
        if (RDD_CORES == 2 && fab_core(fab_arid) == CHK) chk_fabric_read(req);
        else fabric_read(req);
      end
      if (fab_awvalid && fab_awready) begin
        if (fab_store_id(fab_awid) && RDD_CORES == 2 && fab_core(fab_awid) == CHK) begin
          chk_release_aw.push_back('{fab_awaddr, fab_awcache, fab_awlen == 0 && fab_awsize == 3'd4 &&
                                     fab_awburst == 2'b01 && !fab_awlock &&
                                     fab_awuser == RDD_AMO_NONE &&
                                     fab_awid == fab_id(1, CHK, '0), cycle});
          aw_order.push_back(-3);
        end else if (fab_store_id(fab_awid)) begin
          if (fab_awid !== fab_id(1, MAIN, '0))
            fail($sformatf("released store with ID 0x%0h", fab_awid));
          fabric_release();
        end else if (RDD_CORES == 2 && fab_core(fab_awid) == CHK) begin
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
          chk_fabric_write(req);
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
        if (fab_store_id(fab_bid) && RDD_CORES == 2 && fab_core(fab_bid) == CHK)
          chk_store_response(fab_bresp);
        else if (fab_store_id(fab_bid)) fabric_store_response(fab_bresp);
        else if (RDD_CORES == 2 && fab_core(fab_bid) == CHK)
          chk_fabric_b(int'(fab_bid[RDD_CORE_ID_W-1:0]));
        else fabric_core_b(int'(fab_bid));
      end
      if (fab_rvalid && fab_rready) begin
        if (RDD_CORES == 2 && fab_core(fab_rid) == CHK) chk_fabric_r(int'(fab_rid[RDD_CORE_ID_W-1:0]));
        else fabric_core_r(int'(fab_rid));
      end

      // Responses, invalidations and interrupts toward the main core
      if (core_in[MAIN].rvalid && core_out[MAIN].rready) core_r(int'(core_in[MAIN].rid));
      if (core_in[MAIN].bvalid && core_out[MAIN].bready) core_b(int'(core_in[MAIN].bid));
      if (fab_inv_valid && fab_inv_ready) inv_accept();
      if (split_mode) begin
        if (core_in[CHK].rvalid && core_out[CHK].rready) chk_core_r(int'(core_in[CHK].rid));
        if (core_in[CHK].bvalid && core_out[CHK].bready) chk_core_b(int'(core_in[CHK].bid));
        if (core_in[CHK].inv_valid && core_out[CHK].inv_ready) begin
          if (inv_window(cycle) && cycle >= chk_halt_rise && core_in[CHK].halt)
            fail("invalidation reached the halted checker in a switch");
          else if (chk_inv_queue.size() == 0)
            fail("invalidation to the checker that the fabric never sent to it");
          else if (chk_inv_queue.pop_front() !== core_in[CHK].inv_addr)
            fail($sformatf("invalidation of line 0x%0h to the checker out of order",
                           core_in[CHK].inv_addr));
        end
        if (core_in[CHK].st_drained && sw_phase == SW_NONE)
          foreach (chk_stores[i])
          if (!chk_stores[i].acked && chk_stores[i].retire_cycle + 8 < cycle) begin
            fail($sformatf("chk_st_drained high with its store to 0x%0h of cycle %0d not acknowledged",
                           {chk_stores[i].gran, 4'h0}, chk_stores[i].retire_cycle));
            break;
          end
        while (chk_stores.size() > 0 && chk_stores[0].acked && chk_stores[0].ack_cycle + 16 < cycle)
        void'(chk_stores.pop_front());
      end
      if (core_in[MAIN].inv_valid && core_out[MAIN].inv_ready && inv_window(cycle))
        fail("invalidation reached the main core from S+1 to R of a switch");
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

      // Switch steps, the dual-rail mode output and the register predictions of this cycle
      switch_step();
      if (sw_phase >= SW_HALT && sw_to_split && cycle >= sw_s + 1) ms_expect = 1;
      if (mode_split !== RDD_RAIL_ON && mode_split !== RDD_RAIL_OFF) begin
        fail($sformatf("mode_split is %b", mode_split));
      end else if ((mode_split === RDD_RAIL_ON) != ms_expect) begin
        fail($sformatf("mode_split is %b, expected %s", mode_split, ms_expect ? "10" : "01"));
      end
      if (cycle == fault_switch_from) fault_switch = 1;
      if (!target_recoverable()) recoverable_since = NEVER;
      else if (recoverable_since == NEVER) recoverable_since = cycle;
      status_hist[slot] = status_split_bits();
      fault_switch_hist[slot] = fault_switch;
      switch_count_hist[slot] = (cycle > last_switch_resume) ? switches_since_reset() :
          (switches_since_reset() > 0 ? switches_since_reset() - 1 : 0);
      if (psel && penable && pready && !pwrite && !pslverr) apb_split_read(paddr, prdata);
      if (psel && penable && pready && !pwrite && !pslverr && paddr == RDD_REG_STATUS)
        selftest_status_read(prdata);

      // Drained status may lag, but never claims drained with an old store buffered
      if (core_in[MAIN].st_drained && boot_done) begin
        foreach (stores[i])
        if (!stores[i].acked && stores[i].retire_cycle + 8 < cycle && !uncorr_state &&
              !discarding && !compares_stopped && !resync_rolled &&
              !(sw_phase >= SW_DRAIN && !stores[i].released && stores[i].interval > target_id))
        begin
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
      if (unacked_stores() != 0)
        fail($sformatf("%0d buffered stores never released or acknowledged", unacked_stores()));
      foreach (chk_stores[i])
      if (!chk_stores[i].acked) begin
        fail("a checker store of split mode was never released or acknowledged");
        break;
      end
    end
    if (switches > 0 || mode_written)
      $display("model: %0d switches (%0d to split), %0d differences in a switch's halt, %0d after-effects, %0d uncorrectable; checker %0d releases (%0d merged), %0d requests, %0d special, %0d responses, %0d dropped; invalidations %0d dropped in switches, %0d with mask 00, %0d to main and %0d to the checker in split mode, %0d masked in lockstep; %0d own-line holds, %0d reads beside the other core's stores, %0d followed held closes, %0d status reads checked",
               switches, switches_to_split, switch_mismatches, switch_after_events, switch_uncorr,
               chk_releases, chk_merged, chk_requests, chk_special, chk_responses, chk_dropped,
               inv_dropped_switch, inv_dropped_mask, inv_split_main, inv_split_chk,
               inv_lock_masked, own_line_holds, other_line_reads, held_split_loose, status_checks);
    if (sw_phase >= SW_HALT && !uncorr_state) fail("a switch never resumed");
    if (irq_delay_ok == 0) fail("interrupt lines reach the main core with no fixed delay");
    $display("model: %0d classified events blocked core requests from T+2, %0d with a free head read",
             blocks, blocks_waiting);
  endfunction
endmodule
