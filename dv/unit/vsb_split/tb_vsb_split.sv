// Both halves of rdd_vsb in split mode, and the switches between the modes,
// against a model of the buffer written from the specification

module tb_vsb_split;

  `include "rdd_defs.vh"

  localparam N = RDD_VSB_ENTRIES;
  localparam HALF = RDD_VSB_HALF;
  localparam TAG_W = RDD_TAG_W;
  localparam IDX_W = RDD_VSB_IDX_W;
  // Cycles with the fabric ready that a checker store may wait for its release
  localparam int CHK_WAIT_MAX = 40;
  localparam int SWITCHES = 6;

  // Main core's entries, as in lockstep
  typedef struct {
    logic [RDD_GRAN_W-1:0] gran;
    logic [15:0] mask;
    logic [127:0] data;
    logic [TAG_W-1:0] tag;
    bit dev;
    bit verified;
    bit sent;
    bit fence_older;
  } entry_t;

  // Checker's stores before their release, and its released entries
  typedef struct {
    logic [RDD_GRAN_W-1:0] gran;
    logic [15:0] mask;
    logic [127:0] data;
    bit dev;
    bit after_boundary;
    bit fence_older;
    int waited;
  } cstore_t;

  typedef struct {
    logic [RDD_GRAN_W-1:0] gran;
    bit fence_older;
  } csent_t;

  typedef struct {
    bit valid;
    bit store;
    bit fence;
    bit bound;
    logic [RDD_PADDR_W-1:0] addr;
    logic [63:0] data;
    logic [7:0] mask;
    bit dev;
  } lane_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    int closed_at;
  } interval_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic rbk_split_q;
  logic rbk_switch_busy;
  logic [2*RDD_REC_W-1:0] stg_main_rec_r1;
  logic [2*RDD_REC_W-1:0] stg_chk_rec_r1;
  logic [2*TAG_W-1:0] ivl_lane_tag_r2;
  logic [1:0] ivl_close_r2;
  logic ivl_commit_valid;
  logic [TAG_W-1:0] ivl_commit_tag;
  logic [TAG_W-1:0] ivl_target_tag;
  logic rbk_discard;
  logic err_uncorr;
  logic [RDD_LINE_W-1:0] stg_lookup_line;
  logic [RDD_LINE_W-1:0] stg_chk_lookup_line;
  logic [RDD_LINE_W-1:0] stg_lookup_next_line;
  logic [RDD_LINE_W-1:0] stg_chk_lookup_next_line;
  logic lookup_load;
  logic chk_lookup_load;
  wire vsb_lookup_keep_hit;
  wire vsb_lookup_next_hit;
  wire vsb_chk_lookup_keep_hit;
  wire vsb_chk_lookup_next_hit;
  wire vsb_lookup_hit;
  wire vsb_chk_lookup_hit;
  wire vsb_rel_valid;
  wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  wire [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  wire [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  wire vsb_rel_device;
  wire vsb_rel_core;
  logic stg_rel_ready;
  logic stg_rel_bvalid;
  logic stg_rel_berr;
  logic stg_rel_bvalid_chk;
  logic stg_rel_berr_chk;
  wire vsb_fence_hold;
  wire vsb_drained;
  wire vsb_space_ok;
  wire vsb_chk_fence_hold;
  wire vsb_chk_drained;
  wire vsb_chk_space_ok;
  wire vsb_all_drained;
  wire vsb_wr_err_valid;
  wire [RDD_PADDR_W-1:0] vsb_wr_err_addr;
  wire vsb_wr_err_core;

  rdd_vsb dut (
      .clk(clk),
      .rst_n(rst_n),
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .stg_main_rec_r1(stg_main_rec_r1),
      .stg_chk_rec_r1(stg_chk_rec_r1),
      .ivl_lane_tag_r2(ivl_lane_tag_r2),
      .ivl_close_r2(ivl_close_r2),
      .ivl_commit_valid(ivl_commit_valid),
      .ivl_commit_tag(ivl_commit_tag),
      .ivl_target_tag(ivl_target_tag),
      .rbk_discard(rbk_discard),
      .err_uncorr(err_uncorr),
      .stg_lookup_line(stg_lookup_line),
      .stg_lookup_next_line(stg_lookup_next_line),
      .vsb_lookup_keep_hit(vsb_lookup_keep_hit),
      .vsb_lookup_next_hit(vsb_lookup_next_hit),
      .stg_chk_lookup_line(stg_chk_lookup_line),
      .stg_chk_lookup_next_line(stg_chk_lookup_next_line),
      .vsb_chk_lookup_keep_hit(vsb_chk_lookup_keep_hit),
      .vsb_chk_lookup_next_hit(vsb_chk_lookup_next_hit),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .vsb_rel_core(vsb_rel_core),
      .stg_rel_ready(stg_rel_ready),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(stg_rel_berr),
      .stg_rel_bvalid_chk(stg_rel_bvalid_chk),
      .stg_rel_berr_chk(stg_rel_berr_chk),
      .vsb_fence_hold(vsb_fence_hold),
      .vsb_drained(vsb_drained),
      .vsb_space_ok(vsb_space_ok),
      .vsb_chk_fence_hold(vsb_chk_fence_hold),
      .vsb_chk_drained(vsb_chk_drained),
      .vsb_chk_space_ok(vsb_chk_space_ok),
      .vsb_all_drained(vsb_all_drained),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr),
      .vsb_wr_err_core(vsb_wr_err_core)
  );

  // The staging unit's side of each lookup. The checker's records count from
  // the cycle after the mode turns to split, as the buffer takes them. The
  // checks below are on the pair, against the model.
  logic chk_rec_on_q;

  always @(posedge clk or negedge dut.rdd_vsb_rst_n) begin
    if (!dut.rdd_vsb_rst_n) chk_rec_on_q <= 1'b0;
    else chk_rec_on_q <= rbk_split_q;
  end

  tb_vsb_lookup u_lookup (
      .clk(clk),
      .rst_n(dut.rdd_vsb_rst_n),
      .rec_on(1'b1),
      .rec_r1(stg_main_rec_r1),
      .line_load(lookup_load),
      .line(stg_lookup_line),
      .keep_hit(vsb_lookup_keep_hit),
      .next_hit(vsb_lookup_next_hit),
      .hit(vsb_lookup_hit)
  );

  tb_vsb_lookup u_chk_lookup (
      .clk(clk),
      .rst_n(dut.rdd_vsb_rst_n),
      .rec_on(chk_rec_on_q),
      .rec_r1(stg_chk_rec_r1),
      .line_load(chk_lookup_load),
      .line(stg_chk_lookup_line),
      .keep_hit(vsb_chk_lookup_keep_hit),
      .next_hit(vsb_chk_lookup_next_hit),
      .hit(vsb_chk_lookup_hit)
  );

  always #1 clk = ~clk;

  // The unit leaves reset one clock after rst_n rises
  logic unit_rst_n = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) unit_rst_n <= 1'b0;
    else unit_rst_n <= 1'b1;
  end

  // Model state
  entry_t buffer[$];
  bit tail_open;
  lane_t r2_lanes[2];
  cstore_t cpend[$];
  csent_t csent[$];
  lane_t c_r2_lanes[2];
  bit c_boundary_seen;
  interval_t pending[$];
  logic [TAG_W-1:0] open_tag;
  int open_stores;
  logic [TAG_W-1:0] model_target;
  logic [TAG_W-1:0] target_later;
  bit target_late_update;
  bit target_same_edge;
  int resp_due[$];
  int cresp_due[$];
  int cycle;
  int errors;
  bit trace;
  bit split_model;
  bit exp_drained;
  bit exp_chk_drained;
  bit exp_all_drained;
  bit exp_fence_hold;
  bit exp_chk_fence_hold;
  bit exp_err_valid;
  bit exp_err_core;
  logic [RDD_PADDR_W-1:0] exp_err_addr;
  bit ready_q;
  bit chk_ready_q;
  int discard_wait;
  int idle_cycles;
  int chk_idle_cycles;
  int prev_size;
  int prev_csize;
  int reset_left;
  int uncorr_left;
  bit first_access;
  logic [2*RDD_REC_W-1:0] main_port_d1;
  logic [2*RDD_REC_W-1:0] main_port_d2;
  int last_bvalid_cycle;
  int discard_cycle;
  int main_pause;
  bit reset_req;
  bit closes_off;
  bit force_store;
  int space_low_run;
  int chk_space_low_run;

  // Switch timing, kept in the clocked block: the discard arms the drain
  // wait, the mode changes at the end of the cycle D in which the buffer
  // reports itself drained, and the bases are checked in D+2
  bit switch_pending;
  bit switch_to_split;
  bit drain_armed;
  bit mode_changed;
  int d_cycle;

  // Control of the phases
  bit main_run;
  bit chk_run;
  bit hold_resp;
  bit fab_stall;
  bit random_discards;
  bit chk_directed;
  logic [2*RDD_REC_W-1:0] chk_script[$];

  // Knobs
  int p_lane0;
  int p_lane1;
  int p_store;
  int p_cstore;
  int p_ready;
  int p_close;
  int p_commit;
  int p_shared;
  int max_latency;
  int commit_delay;

  // Checker store runs: consecutive stores to one granule with no boundary
  // between them get disjoint byte masks, so a released mask names its stores
  logic [RDD_GRAN_W-1:0] run_gran;
  logic [15:0] run_mask;
  bit run_valid;

  // Event counts
  int n_main_rel;
  int n_chk_rel;
  int n_chk_merged;
  int n_chk_dropped_reset;
  int n_main_entries;
  int n_main_dropped;
  int n_main_lost;
  int n_both_write;
  int n_both_read;
  int n_berr_main;
  int n_berr_chk;
  int n_hits;
  int n_chk_hits;
  int n_other_line;
  int n_fence_hold;
  int n_chk_fence_hold;
  int n_to_split;
  int n_to_lock;
  int n_wrapped_to_split;
  int n_wrapped_to_lock;
  int n_drain_on_resp;
  int n_drain_on_discard;
  int n_main_full;
  int n_chk_full;
  int n_boundary_split;
  int n_halt_close;
  int n_idle_cases;
  int n_lockstep_copies;

  string phase = "lockstep";

  function automatic void fail(string msg);
    $error("cycle %0d (%s): %s", cycle, phase, msg);
    errors++;
  endfunction

  function automatic bit in_window(logic [TAG_W-1:0] tag, logic [TAG_W-1:0] old_target,
                                   logic [TAG_W-1:0] new_target);
    logic [TAG_W-1:0] off = tag - old_target;
    logic [TAG_W-1:0] win = new_target - old_target;
    return off != 0 && off <= win;
  endfunction

  function automatic lane_t decode_lane(logic [RDD_REC_W-1:0] rec);
    lane_t l;
    l.valid = rec[RDD_REC_VALID_BIT];
    l.store = rec[RDD_REC_VALID_BIT] && rec[RDD_REC_STORE_BIT] &&
        !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] && !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL];
    l.fence = rec[RDD_REC_VALID_BIT] && rec[RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE];
    l.bound = rec[RDD_REC_VALID_BIT] && rec[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY];
    l.addr = rec[RDD_REC_SADDR_LSB+:RDD_PADDR_W];
    l.data = rec[RDD_REC_SDATA_LSB+:64];
    l.mask = rec[RDD_REC_MASK_LSB+:8];
    l.dev = rec[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE];
    return l;
  endfunction

  function automatic logic [15:0] lane_mask(lane_t a);
    return a.addr[3] ? {a.mask, 8'h00} : {8'h00, a.mask};
  endfunction

  function automatic logic [127:0] lane_data(lane_t a);
    return a.addr[3] ? {a.data, 64'h0} : {64'h0, a.data};
  endfunction

  // Both cores draw from a few shared lines and from lines of their own
  function automatic logic [RDD_PADDR_W-1:0] pick_addr(bit chk);
    logic [RDD_PADDR_W-1:0] a;
    int pick = $urandom_range(99);
    if (pick < p_shared) begin
      a = 40'h00_7000_0000;
    end else if (pick < 85) begin
      a = chk ? 40'h00_9000_0000 : 40'h00_8000_0000;
    end else begin
      a = {$urandom(), $urandom()};
      a[2:0] = 3'b000;
      return a;
    end
    return a + {$urandom_range(3), 6'b0} + {$urandom_range(3), 4'b0} + {$urandom_range(1), 3'b0};
  endfunction

  function automatic logic [RDD_REC_W-1:0] plain_record();
    logic [RDD_REC_W-1:0] rec = '0;
    rec[RDD_REC_VALID_BIT] = 1'b1;
    rec[RDD_REC_PC_LSB+:64] = {$urandom(), $urandom()};
    rec[RDD_REC_VALUE_LSB+:64] = {$urandom(), $urandom()};
    return rec;
  endfunction

  function automatic logic [RDD_REC_W-1:0] store_record(logic [RDD_PADDR_W-1:0] addr,
                                                        logic [7:0] mask, bit dev);
    logic [RDD_REC_W-1:0] rec = plain_record();
    rec[RDD_REC_STORE_BIT] = 1'b1;
    rec[RDD_REC_SADDR_LSB+:RDD_PADDR_W] = addr;
    rec[RDD_REC_SDATA_LSB+:64] = {$urandom(), $urandom()};
    rec[RDD_REC_MASK_LSB+:8] = mask;
    rec[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = dev;
    return rec;
  endfunction

  function automatic logic [RDD_REC_W-1:0] flag_record(int flag);
    logic [RDD_REC_W-1:0] rec = plain_record();
    rec[RDD_REC_FLAGS_LSB+flag] = 1'b1;
    return rec;
  endfunction

  function automatic logic [RDD_REC_W-1:0] make_main_record(bit valid);
    logic [RDD_REC_W-1:0] rec;
    int kind = $urandom_range(99);
    if (!valid) return '0;
    if (kind < p_store) begin
      rec = store_record(pick_addr(0), 8'($urandom_range(255, 1)), $urandom_range(9) == 0);
      case ($urandom_range(
          19
      ))
        0: rec[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] = 1'b1;
        1: rec[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL] = 1'b1;
        default: ;
      endcase
      return rec;
    end
    if (kind < p_store + 2) return flag_record(RDD_FLAG_FENCE);
    if (kind < p_store + 5) return flag_record(RDD_FLAG_BOUNDARY);
    return plain_record();
  endfunction

  // A checker store whose mask keeps the current run disjoint
  function automatic logic [RDD_REC_W-1:0] make_chk_store(bit dev);
    logic [RDD_PADDR_W-1:0] a;
    logic [RDD_GRAN_W-1:0] g;
    logic [7:0] free_bits;
    logic [7:0] m;
    for (int tries = 0; tries < 8; tries++) begin
      a = pick_addr(1);
      g = a[RDD_PADDR_W-1:RDD_GRAN_LSB];
      if (dev || !run_valid || g != run_gran) begin
        m = 8'($urandom_range(255, 1));
        run_valid = !dev;
        run_gran = g;
        run_mask = a[3] ? {m, 8'h00} : {8'h00, m};
        return store_record(a, m, dev);
      end
      free_bits = a[3] ? ~run_mask[15:8] : ~run_mask[7:0];
      if (free_bits != 0) begin
        do m = 8'($urandom_range(255, 1)) & free_bits; while (m == 0);
        run_mask |= a[3] ? {m, 8'h00} : {8'h00, m};
        return store_record(a, m, 1'b0);
      end
    end
    // Every byte of the granule used: a store to a line of its own
    a = {$urandom(), $urandom()};
    a[2:0] = 3'b000;
    m = 8'hff;
    run_valid = 1;
    run_gran = a[RDD_PADDR_W-1:RDD_GRAN_LSB];
    run_mask = a[3] ? {m, 8'h00} : {8'h00, m};
    return store_record(a, m, 1'b0);
  endfunction

  function automatic logic [RDD_REC_W-1:0] make_chk_record(bit valid);
    int kind = $urandom_range(99);
    if (!valid) return '0;
    if (kind < p_cstore) return make_chk_store(1'b0);
    if (kind < p_cstore + 3) return make_chk_store(1'b1);
    if (kind < p_cstore + 6) begin
      run_valid = 0;
      return flag_record(RDD_FLAG_BOUNDARY);
    end
    if (kind < p_cstore + 8) return flag_record(RDD_FLAG_FENCE);
    return plain_record();
  endfunction

  // Lookups over each core's model and record pipeline
  function automatic bit main_lookup(logic [RDD_LINE_W-1:0] line, logic [2*RDD_REC_W-1:0] r1);
    foreach (buffer[i]) if (buffer[i].gran[RDD_GRAN_W-1:2] == line) return 1;
    for (int l = 0; l < 2; l++) begin
      lane_t a = decode_lane(r1[l*RDD_REC_W+:RDD_REC_W]);
      if (a.store && a.addr[RDD_PADDR_W-1:RDD_LINE_LSB] == line) return 1;
      if (r2_lanes[l].store && r2_lanes[l].addr[RDD_PADDR_W-1:RDD_LINE_LSB] == line) return 1;
    end
    return 0;
  endfunction

  function automatic bit chk_lookup(logic [RDD_LINE_W-1:0] line, logic [2*RDD_REC_W-1:0] r1);
    if (!split_model) return 0;
    foreach (cpend[i]) if (cpend[i].gran[RDD_GRAN_W-1:2] == line) return 1;
    foreach (csent[i]) if (csent[i].gran[RDD_GRAN_W-1:2] == line) return 1;
    for (int l = 0; l < 2; l++) begin
      lane_t a = decode_lane(r1[l*RDD_REC_W+:RDD_REC_W]);
      if (a.store && a.addr[RDD_PADDR_W-1:RDD_LINE_LSB] == line) return 1;
      if (c_r2_lanes[l].store && c_r2_lanes[l].addr[RDD_PADDR_W-1:RDD_LINE_LSB] == line) return 1;
    end
    return 0;
  endfunction

  // Main stores of one cycle in r2, in program order
  function automatic void model_r2(logic [2*TAG_W-1:0] tags, logic [1:0] close);
    for (int l = 0; l < 2; l++) begin
      lane_t a = r2_lanes[l];
      logic [TAG_W-1:0] tag = tags[l*TAG_W+:TAG_W];
      if (a.fence) foreach (buffer[i]) buffer[i].fence_older = 1;
      if (a.store) begin
        logic [ 15:0] m = lane_mask(a);
        logic [127:0] d = lane_data(a);
        if (tail_open && buffer.size() > 0 && buffer[$].gran == a.addr[RDD_PADDR_W-1:4] &&
            buffer[$].tag == tag && !buffer[$].dev && !a.dev) begin
          for (int b = 0; b < 16; b++) if (m[b]) buffer[$].data[8*b+:8] = d[8*b+:8];
          buffer[$].mask |= m;
        end else begin
          entry_t e;
          e.gran = a.addr[RDD_PADDR_W-1:4];
          e.mask = m;
          e.data = d;
          e.tag = tag;
          e.dev = a.dev;
          e.verified = 0;
          e.sent = 0;
          e.fence_older = 0;
          buffer.push_back(e);
          tail_open = 1;
          n_main_entries++;
        end
      end
      if (l == 0 && close == RDD_CLOSE_L0) tail_open = 0;
    end
    if (close == RDD_CLOSE_L1 || close == RDD_CLOSE_EMPTY) tail_open = 0;
    if (buffer.size() > (split_model ? HALF : N))
      fail($sformatf("main half overflow: %0d entries", buffer.size()));
  endfunction

  // Checker records of one cycle in r2
  function automatic void model_chk_r2();
    for (int l = 0; l < 2; l++) begin
      lane_t a = c_r2_lanes[l];
      if (a.fence) begin
        foreach (cpend[i]) cpend[i].fence_older = 1;
        foreach (csent[i]) csent[i].fence_older = 1;
      end
      if (a.bound) c_boundary_seen = 1;
      if (a.store) begin
        cstore_t s;
        s.gran = a.addr[RDD_PADDR_W-1:4];
        s.mask = lane_mask(a);
        s.data = lane_data(a);
        s.dev = a.dev;
        s.after_boundary = c_boundary_seen;
        s.fence_older = 0;
        s.waited = 0;
        cpend.push_back(s);
        c_boundary_seen = 0;
      end
    end
  endfunction

  // The checker release must be the merge of the oldest pending stores: one
  // granule, no boundary between them, and a device store alone
  function automatic int chk_release_count();
    logic [15:0] m = '0;
    if (cpend.size() == 0) return -1;
    if (vsb_rel_addr !== cpend[0].gran) return -1;
    for (int k = 0; k < cpend.size(); k++) begin
      if (k > 0 && (cpend[k].gran != cpend[0].gran || cpend[k].after_boundary || cpend[k].dev ||
                    cpend[0].dev))
        return -1;
      m |= cpend[k].mask;
      if (m == vsb_rel_strb) return k + 1;
    end
    return -1;
  endfunction

  task automatic model_reset();
    foreach (buffer[i]) if (!buffer[i].sent) n_main_lost++;
    n_chk_dropped_reset += cpend.size();
    buffer.delete();
    cpend.delete();
    csent.delete();
    pending.delete();
    resp_due.delete();
    cresp_due.delete();
    tail_open = 0;
    r2_lanes[0] = '{default: 0};
    r2_lanes[1] = '{default: 0};
    c_r2_lanes[0] = '{default: 0};
    c_r2_lanes[1] = '{default: 0};
    c_boundary_seen = 0;
    run_valid = 0;
    split_model = 0;
    model_target = '0;
    open_tag = 1;
    open_stores = 0;
    target_late_update = 0;
    exp_drained = 1;
    exp_chk_drained = 1;
    exp_all_drained = 1;
    exp_fence_hold = 0;
    exp_chk_fence_hold = 0;
    exp_err_valid = 0;
    ready_q = 0;
    chk_ready_q = 0;
    discard_wait = 0;
    idle_cycles = 0;
    chk_idle_cycles = 0;
    main_port_d1 = '0;
    main_port_d2 = '0;
    rbk_split_q <= 1'b0;
    rbk_switch_busy <= 1'b0;
    stg_main_rec_r1 <= '0;
    stg_chk_rec_r1 <= '0;
    ivl_lane_tag_r2 <= '0;
    ivl_close_r2 <= RDD_CLOSE_NONE;
    ivl_commit_valid <= 1'b0;
    ivl_commit_tag <= '0;
    ivl_target_tag <= '0;
    rbk_discard <= 1'b0;
    err_uncorr <= 1'b0;
    stg_rel_bvalid <= 1'b0;
    stg_rel_berr <= 1'b0;
    stg_rel_bvalid_chk <= 1'b0;
    stg_rel_berr_chk <= 1'b0;
  endtask

  task automatic new_phase();
    p_lane0 = $urandom_range(100, 40);
    p_lane1 = $urandom_range(100, 20);
    p_store = $urandom_range(60, 15);
    p_cstore = $urandom_range(60, 15);
    p_ready = $urandom_range(100, 20);
    p_close = $urandom_range(20, 2);
    p_commit = $urandom_range(70, 10);
    p_shared = $urandom_range(30, 5);
    max_latency = $urandom_range(16, 1);
    target_same_edge = $urandom_range(1);
    commit_delay = $urandom_range(4, 0);
    // Store bursts from both cores with a quick fabric fill both staging FIFOs
    if ($urandom_range(2) == 0) begin
      p_lane0 = 100;
      p_lane1 = 100;
      p_store = 80;
      p_cstore = 80;
      p_ready = 100;
      p_commit = 100;
      commit_delay = 0;
      max_latency = 2;
    end
  endtask

  // Checks and model update on each edge, then the next cycle's inputs
  always @(posedge clk) begin
    logic [2*RDD_REC_W-1:0] r1;
    logic [2*RDD_REC_W-1:0] c_r1;
    bit r1_store;
    bit r2_store;
    bit c_r1_store;
    bit c_r2_store;
    bit discard_now;
    bit exp_hit;
    int size_pre;
    int csize_pre;
    cycle++;
    size_pre = buffer.size();
    csize_pre = cpend.size() + csent.size();
    r1 = stg_main_rec_r1;
    c_r1 = split_model ? stg_chk_rec_r1 : '0;
    discard_now = rbk_discard;

    if (unit_rst_n) begin
      // D: the first cycle from the discard on in which the buffer is drained
      if (drain_armed && vsb_all_drained) begin
        drain_armed = 0;
        d_cycle = cycle;
        if (buffer.size() != 0 || cpend.size() != 0 || csent.size() != 0)
          fail("all drained while the model still holds entries");
        if (last_bvalid_cycle >= discard_cycle) begin
          // The second cycle after the last handshake, which precedes stg_rel_bvalid by one
          n_drain_on_resp++;
          if (d_cycle != last_bvalid_cycle + 1)
            fail($sformatf("drain ended in %0d, last response in %0d", d_cycle, last_bvalid_cycle));
        end else begin
          if (d_cycle > discard_cycle) n_drain_on_discard++;
          if (d_cycle > discard_cycle + 1)
            fail($sformatf("drain ended in %0d after a discard in %0d", d_cycle, discard_cycle));
        end
        rbk_split_q <= switch_to_split;
        mode_changed = 1;
      end
      if (mode_changed && cycle == d_cycle + 1) split_model = switch_to_split;
      if (mode_changed && cycle == d_cycle + 2) begin
        check_bases(switch_to_split ? "after the switch to split" : "after the switch to lockstep");
        mode_changed   = 0;
        switch_pending = 0;
      end

      // Lookups
      exp_hit = main_lookup(stg_lookup_line, r1);
      if (vsb_lookup_hit !== exp_hit)
        fail($sformatf(
             "main lookup hit %0b, model %0b (kept %0b, next %0b, split %0b/%0b, model size %0d count %0d)",
             vsb_lookup_hit,
             exp_hit,
             vsb_lookup_keep_hit,
             vsb_lookup_next_hit,
             dut.rdd_vsb_split_q,
             split_model,
             buffer.size(),
             dut.rdd_vsb_count
             ));
      if (exp_hit) n_hits++;
      exp_hit = chk_lookup(stg_chk_lookup_line, c_r1);
      if (vsb_chk_lookup_hit !== exp_hit)
        fail($sformatf("checker lookup hit %0b, model %0b", vsb_chk_lookup_hit, exp_hit));
      if (exp_hit) n_chk_hits++;
      if (exp_hit && !main_lookup(stg_chk_lookup_line, r1)) n_other_line++;

      // Registered status
      if (vsb_drained !== exp_drained)
        fail($sformatf("main drained %0b, model %0b", vsb_drained, exp_drained));
      if (split_model && vsb_chk_drained !== exp_chk_drained)
        fail($sformatf("checker drained %0b, model %0b", vsb_chk_drained, exp_chk_drained));
      if (vsb_all_drained !== exp_all_drained)
        fail($sformatf("all drained %0b, model %0b", vsb_all_drained, exp_all_drained));
      if (vsb_fence_hold !== exp_fence_hold)
        fail($sformatf("main fence hold %0b, model %0b", vsb_fence_hold, exp_fence_hold));
      if (split_model && vsb_chk_fence_hold !== exp_chk_fence_hold)
        fail($sformatf("checker fence hold %0b, model %0b", vsb_chk_fence_hold, exp_chk_fence_hold
             ));
      if (vsb_fence_hold) n_fence_hold++;
      if (vsb_chk_fence_hold && split_model) n_chk_fence_hold++;
      if (vsb_wr_err_valid !== exp_err_valid) fail("write error report missing or extra");
      else if (exp_err_valid && (vsb_wr_err_addr !== exp_err_addr || vsb_wr_err_core !== exp_err_core))
        fail($sformatf(
             "write error %h core %0b, model %h core %0b",
             vsb_wr_err_addr,
             vsb_wr_err_core,
             exp_err_addr,
             exp_err_core
             ));
      exp_err_valid = 0;
      // Space comes back to an idle, empty half. The reduced build's half
      // of four entries allows two port cycles in three.
      space_low_run = vsb_space_ok ? 0 : space_low_run + 1;
      chk_space_low_run = vsb_chk_space_ok ? 0 : chk_space_low_run + 1;
      if (idle_cycles > 12 && prev_size == 0 && space_low_run >= 3)
        fail("main space low with an idle, empty half");
      if (split_model && chk_idle_cycles > 12 && prev_csize == 0 && chk_space_low_run >= 3)
        fail("checker space low with an idle, empty half");
      if (idle_cycles > 12 && prev_size + 10 <= (split_model ? HALF : N) && space_low_run >= 3)
        fail($sformatf(
             "main space low with an idle, nearly empty half (model %0d count %0d stage %0d open %0b need %0d free %0d arr %0d)",
             prev_size,
             dut.rdd_vsb_count,
             dut.rdd_vsb_stage_count,
             dut.rdd_vsb_open_full,
             dut.u_status.rdd_vsb_stage_need,
             dut.u_status.rdd_vsb_free_entries,
             dut.u_status.rdd_vsb_arrivals
             ));
      if (split_model && size_pre >= HALF - 2) n_main_full++;
      if (split_model && dut.rdd_vsb_chk_count >= HALF - 1) n_chk_full++;
      if (dut.rdd_vsb_wr_req && dut.rdd_vsb_chk_wr_req) n_both_write++;
      if (dut.u_rel.rdd_vsb_want && dut.u_rel.rdd_vsb_chk_want) n_both_read++;

      // Release: the next entry of the core it names
      if (err_uncorr && vsb_rel_valid) fail("release while uncorrectable");
      if (vsb_rel_valid && !vsb_rel_core) begin
        automatic int k = -1;
        foreach (buffer[i]) if (k < 0 && !buffer[i].sent) k = i;
        if (k < 0) fail("main release with no unsent entry");
        else begin
          if (!buffer[k].verified) fail("release of an unverified main entry");
          if (vsb_rel_addr !== buffer[k].gran || vsb_rel_strb !== buffer[k].mask ||
              vsb_rel_device !== buffer[k].dev)
            fail($sformatf(
                 "main release %h/%h, model %h/%h",
                 vsb_rel_addr,
                 vsb_rel_strb,
                 buffer[k].gran,
                 buffer[k].mask
                 ));
          for (int b = 0; b < 16; b++) begin
            if (buffer[k].mask[b] && vsb_rel_data[8*b+:8] !== buffer[k].data[8*b+:8])
              fail($sformatf("main release data byte %0d", b));
          end
          if (stg_rel_ready) begin
            buffer[k].sent = 1;
            n_main_rel++;
            resp_due.push_back(cycle + $urandom_range(max_latency, 1));
          end
        end
      end
      if (vsb_rel_valid && vsb_rel_core) begin
        automatic int k = chk_release_count();
        if (!split_model) fail("checker release in lockstep");
        else if (k < 0)
          fail($sformatf(
               "checker release %h/%h is no merge of the oldest stores (next %h/%h)",
               vsb_rel_addr,
               vsb_rel_strb,
               cpend.size() ? cpend[0].gran : 0,
               cpend.size() ? cpend[0].mask : 0
               ));
        else begin
          automatic logic [127:0] d = '0;
          automatic csent_t c;
          for (int i = 0; i < k; i++) begin
            for (int b = 0; b < 16; b++) if (cpend[i].mask[b]) d[8*b+:8] = cpend[i].data[8*b+:8];
          end
          for (int b = 0; b < 16; b++) begin
            if (vsb_rel_strb[b] && vsb_rel_data[8*b+:8] !== d[8*b+:8])
              fail($sformatf("checker release data byte %0d", b));
          end
          if (vsb_rel_device !== cpend[0].dev) fail("checker release device flag");
          if (trace)
            $display(
                "%0d chk release %h/%h k %0d ready %0b",
                cycle,
                vsb_rel_addr,
                vsb_rel_strb,
                k,
                stg_rel_ready
            );
          if (stg_rel_ready) begin
            c.gran = cpend[0].gran;
            c.fence_older = 0;
            for (int i = 0; i < k; i++) c.fence_older |= cpend[i].fence_older;
            repeat (k) void'(cpend.pop_front());
            csent.push_back(c);
            n_chk_rel++;
            if (k > 1) n_chk_merged++;
            cresp_due.push_back(cycle + $urandom_range(max_latency, 1));
          end
        end
      end

      // The oldest checker store leaves within a bound of fabric-ready cycles
      if (cpend.size() > 0 && stg_rel_ready && !err_uncorr) begin
        cpend[0].waited++;
        if (cpend[0].waited == CHK_WAIT_MAX)
          fail($sformatf(
               "checker store to %h not released (head %0d tail %0d rel %0d sent %0d open %0b full %0b idle %0b stage %0d want %0b out %0d busy %0b)",
               cpend[0].gran,
               dut.rdd_vsb_chk_head_q,
               dut.rdd_vsb_chk_tail_q,
               dut.rdd_vsb_chk_rel_q,
               dut.rdd_vsb_chk_sent_q,
               dut.u_chk_tail.rdd_vsb_open_q,
               dut.rdd_vsb_chk_open_full,
               dut.rdd_vsb_chk_rel_idle,
               dut.rdd_vsb_chk_stage_count,
               dut.u_rel.rdd_vsb_chk_want,
               dut.u_rel.rdd_vsb_out_count_q,
               rbk_switch_busy
               ));
      end

      // Write responses free each core's oldest entry
      if (stg_rel_bvalid && stg_rel_bvalid_chk) fail("testbench drove two responses");
      if (stg_rel_bvalid || stg_rel_bvalid_chk) last_bvalid_cycle = cycle;
      if (stg_rel_bvalid) begin
        if (buffer.size() == 0 || !buffer[0].sent) fail("main response with no released entry");
        else begin
          if (stg_rel_berr) begin
            exp_err_valid = 1;
            exp_err_core  = 0;
            exp_err_addr  = {buffer[0].gran, 4'b0};
            n_berr_main++;
          end
          void'(buffer.pop_front());
        end
      end
      if (stg_rel_bvalid_chk) begin
        if (csent.size() == 0) fail("checker response with no released entry");
        else begin
          if (stg_rel_berr_chk) begin
            exp_err_valid = 1;
            exp_err_core  = 1;
            exp_err_addr  = {csent[0].gran, 4'b0};
            n_berr_chk++;
          end
          void'(csent.pop_front());
        end
      end

      // Commit
      if (ivl_commit_valid) begin
        foreach (buffer[i])
        if (!buffer[i].verified && in_window(buffer[i].tag, model_target, ivl_commit_tag))
          buffer[i].verified = 1;
        model_target = ivl_commit_tag;
      end

      r1_store = decode_lane(r1[0+:RDD_REC_W]).store || decode_lane(r1[RDD_REC_W+:RDD_REC_W]).store;
      r2_store = r2_lanes[0].store || r2_lanes[1].store;
      c_r1_store = decode_lane(c_r1[0+:RDD_REC_W]).store ||
          decode_lane(c_r1[RDD_REC_W+:RDD_REC_W]).store;
      c_r2_store = c_r2_lanes[0].store || c_r2_lanes[1].store;

      // Discard drops the main core's unverified entries, then the records
      if (discard_now) begin
        for (int i = buffer.size() - 1; i >= 0; i--) begin
          if (!buffer[i].verified) begin
            buffer.delete(i);
            n_main_dropped++;
          end
        end
        tail_open   = 0;
        r2_lanes[0] = '{default: 0};
        r2_lanes[1] = '{default: 0};
      end else begin
        model_r2(ivl_lane_tag_r2, ivl_close_r2);
        r2_lanes[0] = decode_lane(r1[0+:RDD_REC_W]);
        r2_lanes[1] = decode_lane(r1[RDD_REC_W+:RDD_REC_W]);
      end
      model_chk_r2();
      c_r2_lanes[0] = decode_lane(c_r1[0+:RDD_REC_W]);
      c_r2_lanes[1] = decode_lane(c_r1[RDD_REC_W+:RDD_REC_W]);

      exp_drained = !r1_store && !r2_store && size_pre == 0;
      exp_chk_drained = !c_r1_store && !c_r2_store && csize_pre == 0;
      exp_all_drained = buffer.size() == 0 && cpend.size() == 0 && csent.size() == 0 &&
          !(decode_lane(r1[0+:RDD_REC_W]).store || decode_lane(r1[RDD_REC_W+:RDD_REC_W]).store) &&
          !(decode_lane(c_r1[0+:RDD_REC_W]).store || decode_lane(c_r1[RDD_REC_W+:RDD_REC_W]).store);
      exp_fence_hold = 0;
      foreach (buffer[i]) if (buffer[i].fence_older) exp_fence_hold = 1;
      exp_chk_fence_hold = 0;
      foreach (cpend[i]) if (cpend[i].fence_older) exp_chk_fence_hold = 1;
      foreach (csent[i]) if (csent[i].fence_older) exp_chk_fence_hold = 1;
      prev_size  = size_pre;
      prev_csize = csize_pre;
      if (r1_store || r2_store) idle_cycles = 0;
      else idle_cycles++;
      if (c_r1_store || c_r2_store || !split_model) chk_idle_cycles = 0;
      else chk_idle_cycles++;
    end

    drive_next(discard_now);
  end

  task automatic drive_next(bit discard_now);
    logic [2*RDD_REC_W-1:0] port;
    logic [2*RDD_REC_W-1:0] cport;
    logic [2*RDD_REC_W-1:0] r1_now;
    logic [1:0] close;
    logic [2*TAG_W-1:0] tags;
    lane_t l0;
    lane_t l1;

    if (reset_req) begin
      reset_req = 0;
      start_reset();
      return;
    end
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
      return;
    end else if (!rst_n) begin
      return;
    end else if (!unit_rst_n) begin
      first_access = 1;
    end

    // Main retirement under its registered ready
    port = '0;
    if (main_pause > 0) main_pause--;
    if (ready_q && main_run && main_pause == 0) begin
      bit v0 = $urandom_range(99) < p_lane0;
      bit v1 = v0 && ($urandom_range(99) < p_lane1);
      port = {make_main_record(v1), make_main_record(v0)};
      if (force_store) begin
        port = {{RDD_REC_W{1'b0}}, store_record(pick_addr(0), 8'hff, 1'b0)};
        force_store = 0;
      end
    end
    if (first_access) begin
      port = {{RDD_REC_W{1'b0}}, store_record(40'h00_8000_0040, 8'hff, 1'b0)};
      first_access = 0;
    end
    ready_q = vsb_space_ok && ($urandom_range(99) < 90);

    // Checker retirement: its own stream in split mode, the main core's two
    // cycles late in lockstep, which the buffer must ignore
    cport   = '0;
    if (split_model) begin
      if (chk_ready_q && chk_run) begin
        if (chk_script.size() > 0) begin
          cport = {{RDD_REC_W{1'b0}}, chk_script.pop_front()};
        end else if (!chk_directed) begin
          bit v0 = $urandom_range(99) < p_lane0;
          bit v1 = v0 && ($urandom_range(99) < p_lane1);
          cport[0+:RDD_REC_W] = make_chk_record(v0);
          cport[RDD_REC_W+:RDD_REC_W] = make_chk_record(v1);
        end
      end
    end else begin
      cport = main_port_d2;
      if (cport != '0) n_lockstep_copies++;
    end
    main_port_d2 = main_port_d1;
    main_port_d1 = port;
    chk_ready_q  = vsb_chk_space_ok && ($urandom_range(99) < 90);

    // Each slot keeps its line or loads the next one, as rdd_stg's slots do
    stg_lookup_line <= lookup_load ? stg_lookup_next_line : stg_lookup_line;
    stg_chk_lookup_line <= chk_lookup_load ? stg_chk_lookup_next_line : stg_chk_lookup_line;
    stg_lookup_next_line <= pick_addr(0) >> RDD_LINE_LSB;
    stg_chk_lookup_next_line <= ($urandom_range(1) ? pick_addr(1) : pick_addr(0)) >> RDD_LINE_LSB;
    lookup_load <= $urandom_range(1);
    chk_lookup_load <= $urandom_range(1);

    // Interval model for the main records now in r1, with the store close of the mode
    r1_now = discard_now ? '0 : stg_main_rec_r1;
    l0 = decode_lane(r1_now[0+:RDD_REC_W]);
    l1 = decode_lane(r1_now[RDD_REC_W+:RDD_REC_W]);
    close = RDD_CLOSE_NONE;
    tags = {open_tag, open_tag};
    if (pending.size() < 4 && !closes_off) begin
      int limit = split_model ? RDD_VSB_SPLIT_CLOSE_STORES : RDD_VSB_CLOSE_STORES;
      if (l0.valid && (l0.bound || open_stores + l0.store >= limit)) close = RDD_CLOSE_L0;
      else if (l1.valid && (l1.bound || open_stores + l0.store + l1.store >= limit))
        close = RDD_CLOSE_L1;
      else if ($urandom_range(99) < p_close) begin
        if (l1.valid) close = ($urandom_range(1) != 0) ? RDD_CLOSE_L1 : RDD_CLOSE_L0;
        else if (l0.valid) close = RDD_CLOSE_L0;
        else if (open_stores > 0 || $urandom_range(3) == 0) close = RDD_CLOSE_EMPTY;
      end
    end
    if (close == RDD_CLOSE_NONE) open_stores += l0.store + l1.store;
    else if (close == RDD_CLOSE_L0) open_stores = l1.store;
    else open_stores = 0;
    if (close != RDD_CLOSE_NONE) begin
      pending.push_back('{tag: open_tag, closed_at: cycle + 1});
      if (close == RDD_CLOSE_L0) tags[TAG_W+:TAG_W] = open_tag + 1'b1;
      open_tag = open_tag + 1'b1;
    end

    // Commit of one or more closed intervals
    ivl_commit_valid <= 1'b0;
    if (target_late_update) begin
      ivl_target_tag <= target_later;
      target_late_update = 0;
    end
    if (!discard_now && discard_wait == 0 && pending.size() > 0 &&
        pending[0].closed_at + commit_delay <= cycle && $urandom_range(
            99
        ) < p_commit) begin
      int eligible = 0;
      int k;
      foreach (pending[i]) if (pending[i].closed_at + commit_delay <= cycle) eligible = i + 1;
      k = $urandom_range(eligible, 1);
      ivl_commit_valid <= 1'b1;
      ivl_commit_tag   <= pending[k-1].tag;
      if (target_same_edge) ivl_target_tag <= pending[k-1].tag;
      else begin
        target_later = pending[k-1].tag;
        target_late_update = 1;
      end
      repeat (k) void'(pending.pop_front());
    end

    // Rollback discard in lockstep, after retirement has stopped
    rbk_discard <= 1'b0;
    if (discard_wait > 0) begin
      discard_wait--;
      if (discard_wait == 0) begin
        rbk_discard <= 1'b1;
        discard_cycle = cycle + 1;
        drain_armed   = switch_pending;
        pending.delete();
        open_tag = model_target + 1'b1;
        open_stores = 0;
        close = RDD_CLOSE_NONE;
      end
    end else if (random_discards && !split_model && main_run && main_pause == 0 &&
                 !ivl_commit_valid && !target_late_update && $urandom_range(
            599
        ) == 0) begin
      main_pause   = 8;
      discard_wait = 4;
    end

    stg_main_rec_r1 <= port;
    stg_chk_rec_r1 <= cport;
    ivl_lane_tag_r2 <= tags;
    ivl_close_r2 <= close;

    // Fabric: backpressure and one write response a cycle, in order per core
    stg_rel_ready <= !fab_stall && $urandom_range(99) < p_ready;
    stg_rel_bvalid <= 1'b0;
    stg_rel_berr <= 1'b0;
    stg_rel_bvalid_chk <= 1'b0;
    stg_rel_berr_chk <= 1'b0;
    if (!hold_resp && $urandom_range(3) != 0) begin
      bit main_due = resp_due.size() > 0 && resp_due[0] <= cycle;
      bit chk_due = cresp_due.size() > 0 && cresp_due[0] <= cycle;
      if (main_due && (!chk_due || $urandom_range(1))) begin
        stg_rel_bvalid <= 1'b1;
        stg_rel_berr   <= $urandom_range(11) == 0;
        void'(resp_due.pop_front());
      end else if (chk_due) begin
        stg_rel_bvalid_chk <= 1'b1;
        stg_rel_berr_chk   <= $urandom_range(11) == 0;
        void'(cresp_due.pop_front());
      end
    end

    if (uncorr_left > 0) begin
      uncorr_left--;
      if (uncorr_left == 0) start_reset();
    end
  endtask

  task automatic start_reset();
    rst_n <= 1'b0;
    reset_left = $urandom_range(4, 2);
    model_reset();
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Pointers of both halves at their bases
  task automatic check_bases(string when);
    if (dut.rdd_vsb_head_q !== 0 || dut.rdd_vsb_tail_q !== 0 || dut.rdd_vsb_rel_q !== 0 ||
        dut.rdd_vsb_chk_head_q !== 0 || dut.rdd_vsb_chk_tail_q !== 0 ||
        dut.rdd_vsb_chk_rel_q !== 0 || dut.u_tail.rdd_vsb_stage_count_q !== 0 ||
        dut.u_chk_tail.rdd_vsb_stage_count_q !== 0)
      fail($sformatf(
           "%s: pointers not at their bases (main %0d %0d %0d, checker %0d %0d %0d)",
           when,
           dut.rdd_vsb_head_q,
           dut.rdd_vsb_tail_q,
           dut.rdd_vsb_rel_q,
           dut.rdd_vsb_chk_head_q,
           dut.rdd_vsb_chk_tail_q,
           dut.rdd_vsb_chk_rel_q
           ));
  endtask

  // One switch as rdd_rbk runs it: halt, pending intervals resolve, the
  // discard, the drain wait, the mode change at the end of D, the resume
  task automatic switch_mode(bit to_split, bit early_responses = 0);
    int waited;
    int head_idx;
    int chk_head_idx;
    bit tail_was_open;
    bit main_sent;
    bit chk_live;

    // S+1: halt. The fabric holds its write responses for a while, so released
    // entries are still live at the discard.
    wait (discard_wait == 0 && main_pause == 0);
    // Into split with the ring's head in the upper half, where the checker's
    // entries go after the switch
    waited = 0;
    while (to_split && !early_responses && int'(dut.rdd_vsb_head_q) % N < HALF && waited < 3000)
    begin
      @(posedge clk);
      waited++;
    end
    if (early_responses) begin
      // A store in the open interval right before the halt, for the discard
      closes_off = 1;
      force_store = 1;
      waited = 0;
      while (force_store && waited < 500) begin
        @(posedge clk);
        waited++;
      end
    end
    tail_was_open = dut.u_chk_tail.rdd_vsb_open_q && split_model;
    rbk_switch_busy <= 1'b1;
    main_run = 0;
    chk_run = 0;
    hold_resp = !early_responses;
    // The open interval is not closed; its stores go with the discard
    closes_off = 1;
    wait_cycles(5);
    if (split_model && dut.u_chk_tail.rdd_vsb_open_q)
      fail("checker tail still open after the halt");
    if (tail_was_open && fab_stall) n_halt_close++;
    fab_stall = 0;

    // A: every pending interval resolves
    waited = 0;
    p_commit = 100;
    while (pending.size() > 0 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (pending.size() > 0) fail("pending intervals did not resolve");
    wait_cycles(2);

    // With early responses every released store is acknowledged before the
    // discard, which then empties the buffer alone
    waited = 0;
    while (early_responses && waited < 2000 &&
           (buffer.size() > 0 && buffer[0].verified || cpend.size() + csent.size() > 0)) begin
      @(posedge clk);
      waited++;
    end

    // A+1: discard after the target, with the ring wrapped and entries live
    head_idx = int'(dut.rdd_vsb_head_q) % (split_model ? HALF : N);
    chk_head_idx = int'(dut.rdd_vsb_chk_head_q) % HALF;
    main_sent = 0;
    foreach (buffer[i]) if (buffer[i].sent) main_sent = 1;
    chk_live = dut.rdd_vsb_chk_count != 0;
    if (to_split && main_sent && (head_idx >= HALF || head_idx + buffer.size() > N))
      n_wrapped_to_split++;
    if (!to_split && buffer.size() > 0 && chk_live &&
        (head_idx + buffer.size() > HALF || chk_head_idx + int'(dut.rdd_vsb_chk_count) > HALF))
      n_wrapped_to_lock++;
    switch_to_split = to_split;
    switch_pending = 1;
    discard_wait = 1;
    wait_cycles(3);
    hold_resp = 0;

    // D and the bases two cycles later, checked in the clocked block
    waited = 0;
    while (switch_pending && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (switch_pending) fail("buffer did not drain for the switch");
    wait_cycles($urandom_range(20, 2));

    // R: resume
    closes_off = 0;
    rbk_switch_busy <= 1'b0;
    main_run = 1;
    chk_run = to_split;
    run_valid = 0;
    c_boundary_seen = 1;
    if (to_split) n_to_split++;
    else n_to_lock++;
  endtask

  // Traffic until both halves or the ring have wrapped
  task automatic run_traffic(int cycles);
    int start = cycle;
    while (cycle < start + cycles) begin
      if ($urandom_range(499) == 0) new_phase();
      @(posedge clk);
    end
  endtask

  // A checker store that nothing follows must still leave
  task automatic chk_case(string name, int tail_kind);
    int waited = 0;
    logic [RDD_PADDR_W-1:0] a = 40'h00_9000_1000 + {$urandom_range(15), 4'b0};
    chk_directed = 1;
    fab_stall = 0;
    // Wait for the checker half to empty
    while ((cpend.size() + csent.size() != 0 || chk_script.size() != 0) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    run_valid = 0;
    chk_script.push_back(store_record(a, 8'h0f, 1'b0));
    case (tail_kind)
      0: begin
        // Fence and a load: boundary, fence, then non-store records
        chk_script.push_back(flag_record(RDD_FLAG_BOUNDARY));
        chk_script.push_back(flag_record(RDD_FLAG_FENCE));
        repeat (60) chk_script.push_back(plain_record());
      end
      1: begin
        // Load loop on another line
        repeat (80) chk_script.push_back(plain_record());
      end
      default: ;  // parked in WFI: nothing retires
    endcase
    waited = 0;
    while (cpend.size() + csent.size() != 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (cpend.size() + csent.size() != 0) fail($sformatf("%s: checker store did not leave", name));
    else n_idle_cases++;
    // The boundary closes the tail while the release side is busy: a store
    // waits at the stalled fabric, then one granule before and after it
    if (tail_kind == 0) begin
      int rel_start;
      waited = 0;
      while ((cpend.size() + csent.size() != 0 || chk_script.size() != 0) && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      rel_start = n_chk_rel;
      fab_stall = 1;
      chk_script.push_back(store_record(a + 40'h100, 8'hff, 1'b0));
      chk_script.push_back(store_record(a, 8'h01, 1'b0));
      chk_script.push_back(flag_record(RDD_FLAG_BOUNDARY));
      chk_script.push_back(store_record(a, 8'h02, 1'b0));
      wait_cycles(20);
      fab_stall = 0;
      waited = 0;
      while ((cpend.size() + csent.size() != 0 || chk_script.size() != 0) && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (n_chk_rel - rel_start == 3) n_boundary_split++;
      else fail($sformatf("boundary run: %0d releases for three entries", n_chk_rel - rel_start));
    end
    chk_directed = 0;
  endtask

  initial begin
    int dummy;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    dummy = $urandom(seed);
    trace = $test$plusargs("trace");
    errors = 0;
    cycle = 0;
    reset_left = 3;
    uncorr_left = 0;
    first_access = 0;
    main_run = 1;
    chk_run = 0;
    hold_resp = 0;
    fab_stall = 0;
    chk_directed = 0;
    random_discards = 1;
    last_bvalid_cycle = 0;
    discard_cycle = 0;
    main_pause = 0;
    reset_req = 0;
    closes_off = 0;
    force_store = 0;
    space_low_run = 0;
    chk_space_low_run = 0;
    switch_pending = 0;
    drain_armed = 0;
    mode_changed = 0;
    d_cycle = 0;
    stg_lookup_line = '0;
    stg_chk_lookup_line = '0;
    stg_lookup_next_line = '0;
    stg_chk_lookup_next_line = '0;
    lookup_load = 1'b0;
    chk_lookup_load = 1'b0;
    stg_rel_ready = 1'b0;
    model_reset();
    new_phase();

    // Lockstep with the checker's copy of every record two cycles late
    run_traffic(3000);

    for (int s = 0; s < SWITCHES; s++) begin
      random_discards = 0;
      switch_mode(1, s % 2);
      phase = $sformatf("split %0d", s);
      new_phase();
      run_traffic(3000);
      chk_case("fence and load", 0);
      chk_case("load loop", 1);
      chk_case("wait for interrupt", 2);
      // Fabric stalls keep the checker's release side busy, so its tail merges
      new_phase();
      p_cstore  = 90;
      p_shared  = 5;
      fab_stall = 1;
      wait_cycles(30);
      fab_stall = 0;
      run_traffic(1500);
      // The release side is stalled when the halt comes, so the tail is open
      fab_stall = 1;
      wait_cycles(20);
      switch_mode(0, s % 3 == 2);
      phase = $sformatf("lockstep %0d", s);
      random_discards = 1;
      new_phase();
      run_traffic(2000);
    end

    // Reset in split mode in mid-traffic, and a store in the first cycle after it
    random_discards = 0;
    switch_mode(1);
    phase = "reset in split";
    run_traffic(500);
    reset_req = 1;
    wait_cycles(10);
    main_run = 1;
    chk_run  = 0;
    run_traffic(500);

    // Uncorrectable in split mode stops both halves until reset
    switch_mode(1);
    phase = "uncorrectable in split";
    run_traffic(400);
    err_uncorr <= 1'b1;
    uncorr_left = 200;
    wait_cycles(210);
    main_run = 1;
    run_traffic(300);

    // Drain: stop retiring, close and commit everything
    main_run = 0;
    chk_run = 0;
    p_ready = 100;
    p_close = 100;
    p_commit = 100;
    max_latency = 4;
    wait_cycles(400);
    if (buffer.size() != 0 || cpend.size() != 0 || csent.size() != 0)
      fail($sformatf(
           "%0d main and %0d checker entries left after the drain",
           buffer.size(),
           cpend.size() + csent.size()
           ));
    if (!vsb_all_drained) fail("not drained at the end");

    $display("main entries %0d released %0d dropped %0d lost at reset %0d", n_main_entries,
             n_main_rel, n_main_dropped, n_main_lost);
    $display("checker releases %0d (merged %0d), dropped at reset %0d", n_chk_rel, n_chk_merged,
             n_chk_dropped_reset);
    $display("both staging FIFOs writing %0d cycles, both halves reading %0d", n_both_write,
             n_both_read);
    $display("write errors main %0d checker %0d; lookup hits main %0d checker %0d (other line %0d)",
             n_berr_main, n_berr_chk, n_hits, n_chk_hits, n_other_line);
    $display("fence hold cycles main %0d checker %0d; nearly full main %0d checker %0d",
             n_fence_hold, n_chk_fence_hold, n_main_full, n_chk_full);
    $display("switches to split %0d (wrapped %0d), to lockstep %0d (wrapped, both live %0d)",
             n_to_split, n_wrapped_to_split, n_to_lock, n_wrapped_to_lock);
    $display("drains ending on a response %0d, on the discard %0d", n_drain_on_resp,
             n_drain_on_discard);
    $display("checker tail closed at halt %0d, idle cases %0d, boundary runs %0d", n_halt_close,
             n_idle_cases, n_boundary_split);
    $display("checker copies ignored in lockstep %0d", n_lockstep_copies);
    if (n_chk_rel == 0 || n_chk_merged == 0 || n_both_write == 0 || n_both_read == 0 ||
        n_berr_main == 0 || n_berr_chk == 0 || n_chk_hits == 0 || n_other_line == 0 ||
        n_chk_fence_hold == 0 || n_main_full == 0 || n_chk_full == 0 || n_to_split < SWITCHES ||
        n_to_lock < SWITCHES || n_wrapped_to_split == 0 || n_wrapped_to_lock == 0 ||
        n_drain_on_resp == 0 || n_drain_on_discard == 0 || n_halt_close == 0 || n_idle_cases < 3 * SWITCHES ||
        n_boundary_split < SWITCHES || n_lockstep_copies == 0)
      fail("a scenario was not reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
