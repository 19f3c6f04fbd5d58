// Random store streams through rdd_vsb against a model of the buffer

module tb_vsb;

  `include "rdd_defs.vh"

  localparam N = RDD_VSB_ENTRIES;
  localparam TAG_W = RDD_TAG_W;
  localparam int CYCLES = 60000;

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

  typedef struct {
    bit valid;
    bit store;
    bit fence;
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

  logic [2*RDD_REC_W-1:0] stg_main_rec_r1;
  logic [2*TAG_W-1:0] ivl_lane_tag_r2;
  logic [1:0] ivl_close_r2;
  logic ivl_commit_valid;
  logic [TAG_W-1:0] ivl_commit_tag;
  logic [TAG_W-1:0] ivl_target_tag;
  logic rbk_discard;
  logic err_uncorr;
  logic [RDD_LINE_W-1:0] stg_lookup_line;
  logic [RDD_LINE_W-1:0] stg_lookup_next_line;
  logic lookup_load;
  wire vsb_lookup_keep_hit;
  wire vsb_lookup_next_hit;
  wire vsb_lookup_hit;
  wire vsb_rel_valid;
  wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  wire [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  wire [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  wire vsb_rel_device;
  logic stg_rel_ready;
  logic stg_rel_bvalid;
  logic stg_rel_berr;
  wire vsb_fence_hold;
  wire vsb_drained;
  wire vsb_space_ok;
  wire vsb_wr_err_valid;
  wire [RDD_PADDR_W-1:0] vsb_wr_err_addr;

  rdd_vsb dut (
      .clk(clk),
      .rst_n(rst_n),
      .rbk_split_q(1'b0),
      .rbk_switch_busy(1'b0),
      .stg_main_rec_r1(stg_main_rec_r1),
      .stg_chk_rec_r1('0),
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
      .stg_chk_lookup_line('0),
      .stg_chk_lookup_next_line('0),
      .vsb_chk_lookup_keep_hit(),
      .vsb_chk_lookup_next_hit(),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .vsb_rel_core(),
      .stg_rel_ready(stg_rel_ready),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(stg_rel_berr),
      .stg_rel_bvalid_chk(1'b0),
      .stg_rel_berr_chk(1'b0),
      .vsb_fence_hold(vsb_fence_hold),
      .vsb_drained(vsb_drained),
      .vsb_space_ok(vsb_space_ok),
      .vsb_chk_fence_hold(),
      .vsb_chk_drained(),
      .vsb_chk_space_ok(),
      .vsb_all_drained(),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr),
      .vsb_wr_err_core()
  );

  // The staging unit's side of the lookup. The check below is on the pair,
  // against the model's buffer in the same cycle.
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
  interval_t pending[$];
  logic [TAG_W-1:0] open_tag;
  logic [TAG_W-1:0] model_target;
  logic [TAG_W-1:0] target_later;
  bit target_late_update;
  bit target_same_edge;
  int resp_due[$];
  logic [RDD_GRAN_W-1:0] resp_gran[$];
  int cycle;
  int errors;
  bit draining;
  int prev_size;
  bit trace;
  bit exp_drained;
  bit exp_fence_hold;
  bit exp_err_valid;
  bit exp_err_seen;
  logic [RDD_PADDR_W-1:0] exp_err_addr;
  bit ready_q;
  int quiet;
  int discard_wait;
  int idle_cycles;
  int uncorr_left;
  int reset_left;
  bit first_access;
  bit directed;

  // Phase knobs
  int p_lane0;
  int p_lane1;
  int p_store;
  int p_ready;
  int p_close;
  int p_commit;
  int max_latency;
  int p_far;
  int commit_delay;

  // Event counts
  int n_stores;
  int n_entries;
  int n_released;
  int n_dropped;
  int n_reset_lost;
  int n_merge_tail;
  int n_merge_lane;
  int n_device;
  int n_triple;
  int n_discard;
  int n_discard_kept;
  int n_fence_hold;
  int n_berr;
  int n_hits;
  int n_space_low;
  int n_resets;
  int n_uncorr_blocked;
  int n_bypass;
  int n_full_discard;
  int n_wrap_discard;
  int most_entries;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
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
    l.addr = rec[RDD_REC_SADDR_LSB+:RDD_PADDR_W];
    l.data = rec[RDD_REC_SDATA_LSB+:64];
    l.mask = rec[RDD_REC_MASK_LSB+:8];
    l.dev = rec[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE];
    return l;
  endfunction

  function automatic logic [RDD_PADDR_W-1:0] pick_addr();
    logic [RDD_PADDR_W-1:0] a;
    if ($urandom_range(99) >= p_far) begin
      a = 40'h00_8000_0000 + {$urandom_range(3), 6'b0} + {$urandom_range(3), 4'b0} +
          {$urandom_range(1), 3'b0};
    end else begin
      a = {$urandom(), $urandom()};
      a[2:0] = 3'b000;
    end
    return a;
  endfunction

  function automatic logic [RDD_REC_W-1:0] make_record(bit valid);
    logic [RDD_REC_W-1:0] rec = '0;
    int kind = $urandom_range(99);
    if (!valid) return rec;
    rec[RDD_REC_VALID_BIT] = 1'b1;
    rec[RDD_REC_PC_LSB+:64] = {$urandom(), $urandom()};
    rec[RDD_REC_VALUE_LSB+:64] = {$urandom(), $urandom()};
    if (kind < p_store) begin
      rec[RDD_REC_STORE_BIT] = 1'b1;
      rec[RDD_REC_SADDR_LSB+:RDD_PADDR_W] = pick_addr();
      rec[RDD_REC_SDATA_LSB+:64] = {$urandom(), $urandom()};
      rec[RDD_REC_MASK_LSB+:8] = 8'($urandom_range(255, 1));
      case ($urandom_range(
          19
      ))
        0: rec[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] = 1'b1;
        1: rec[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL] = 1'b1;
        2, 3: rec[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = 1'b1;
        default: ;
      endcase
    end else if (kind < p_store + 2) begin
      rec[RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE] = 1'b1;
    end else if (kind < p_store + 5) begin
      rec[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY] = 1'b1;
    end else if (kind < p_store + 7) begin
      // device read: not a store
      rec[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = 1'b1;
    end
    return rec;
  endfunction

  function automatic bit model_lookup(logic [RDD_LINE_W-1:0] line, logic [2*RDD_REC_W-1:0] r1);
    foreach (buffer[i]) if (buffer[i].gran[RDD_GRAN_W-1:2] == line) return 1;
    for (int l = 0; l < 2; l++) begin
      lane_t a = decode_lane(r1[l*RDD_REC_W+:RDD_REC_W]);
      if (a.store && a.addr[RDD_PADDR_W-1:RDD_LINE_LSB] == line) return 1;
      if (r2_lanes[l].store && r2_lanes[l].addr[RDD_PADDR_W-1:RDD_LINE_LSB] == line) return 1;
    end
    return 0;
  endfunction

  // Store records of one cycle in r2, in program order
  function automatic void model_r2(logic [2*TAG_W-1:0] tags, logic [1:0] close);
    int allocs = 0;
    for (int l = 0; l < 2; l++) begin
      lane_t a = r2_lanes[l];
      logic [TAG_W-1:0] tag = tags[l*TAG_W+:TAG_W];
      if (a.fence) begin
        foreach (buffer[i]) buffer[i].fence_older = 1;
      end
      if (a.store) begin
        logic [ 15:0] m = a.addr[3] ? {a.mask, 8'h00} : {8'h00, a.mask};
        logic [127:0] d = a.addr[3] ? {a.data, 64'h0} : {64'h0, a.data};
        n_stores++;
        if (a.dev) n_device++;
        if (tail_open && buffer.size() > 0 && buffer[$].gran == a.addr[RDD_PADDR_W-1:4] &&
            buffer[$].tag == tag && !buffer[$].dev && !a.dev) begin
          for (int b = 0; b < 16; b++) begin
            if (m[b]) buffer[$].data[8*b+:8] = d[8*b+:8];
          end
          buffer[$].mask |= m;
          if (l == 1 && allocs == 1) n_merge_lane++;
          else n_merge_tail++;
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
          allocs++;
          n_entries++;
        end
      end
      if (l == 0 && close == RDD_CLOSE_L0) tail_open = 0;
      if (trace && a.valid)
        $display(
            "%0d r2 lane %0d store %0b addr %h tag %0d close %0d size %0d",
            cycle,
            l,
            a.store,
            a.addr,
            tag,
            close,
            buffer.size()
        );
    end
    if (close == RDD_CLOSE_L1 || close == RDD_CLOSE_EMPTY) tail_open = 0;
    if (allocs == 2 && close == RDD_CLOSE_L1) n_triple++;
    if (buffer.size() > N) fail($sformatf("buffer overflow: %0d entries", buffer.size()));
  endfunction

  task automatic model_reset();
    foreach (buffer[i]) if (!buffer[i].sent) n_reset_lost++;
    buffer.delete();
    pending.delete();
    resp_due.delete();
    resp_gran.delete();
    tail_open = 0;
    r2_lanes[0] = '{default: 0};
    r2_lanes[1] = '{default: 0};
    model_target = '0;
    open_tag = 1;
    target_late_update = 0;
    exp_drained = 1;
    exp_fence_hold = 0;
    exp_err_valid = 0;
    exp_err_seen = 0;
    ready_q = 0;
    quiet = 0;
    discard_wait = 0;
    idle_cycles = 0;
    stg_main_rec_r1 <= '0;
    ivl_lane_tag_r2 <= '0;
    ivl_close_r2 <= RDD_CLOSE_NONE;
    ivl_commit_valid <= 1'b0;
    ivl_commit_tag <= '0;
    ivl_target_tag <= '0;
    rbk_discard <= 1'b0;
    err_uncorr <= 1'b0;
    stg_rel_bvalid <= 1'b0;
    stg_rel_berr <= 1'b0;
  endtask

  task automatic new_phase();
    p_lane0 = $urandom_range(100, 30);
    p_lane1 = $urandom_range(100, 20);
    p_store = $urandom_range(70, 15);
    p_ready = $urandom_range(100, 10);
    p_close = $urandom_range(30, 2);
    p_commit = $urandom_range(60, 5);
    max_latency = $urandom_range(20, 1);
    target_same_edge = $urandom_range(1);
    p_far = 15;
    commit_delay = $urandom_range(3, 0);
    // Store bursts to distinct granules with quick commits fill the staging FIFO
    if ($urandom_range(3) == 0) begin
      p_lane0 = 100;
      p_lane1 = 100;
      p_store = 90;
      p_far = 100;
      p_ready = 100;
      p_commit = 100;
      commit_delay = 0;
    end
  endtask

  // Checks and model update on each edge, then the next cycle's inputs
  always @(posedge clk) begin
    logic [2*RDD_REC_W-1:0] r1;
    bit r1_store;
    bit r2_store;
    bit discard_now;
    bit exp_hit;
    int size_pre;
    cycle++;
    size_pre = buffer.size();
    r1 = stg_main_rec_r1;
    discard_now = rbk_discard;

    if (unit_rst_n) begin
      // Lookup over the buffer and pipeline
      exp_hit = model_lookup(stg_lookup_line, r1);
      if (vsb_lookup_hit !== exp_hit)
        fail($sformatf(
             "lookup hit %0b, model %0b (keep %0b next %0b load %0b rec %b line %h)",
             vsb_lookup_hit,
             exp_hit,
             vsb_lookup_keep_hit,
             vsb_lookup_next_hit,
             u_lookup.u_lookup.line_load_q,
             u_lookup.rec_buffered,
             stg_lookup_line
             ));
      if (exp_hit) n_hits++;

      // Registered status
      if (vsb_drained !== exp_drained)
        fail($sformatf("drained %0b, model %0b", vsb_drained, exp_drained));
      if (vsb_fence_hold !== exp_fence_hold)
        fail($sformatf("fence hold %0b, model %0b", vsb_fence_hold, exp_fence_hold));
      if (vsb_fence_hold) n_fence_hold++;
      if (vsb_wr_err_valid !== exp_err_valid) fail("write error report missing or extra");
      else if (exp_err_valid && vsb_wr_err_addr !== exp_err_addr)
        fail($sformatf("write error address %h, model %h", vsb_wr_err_addr, exp_err_addr));
      else if (exp_err_seen && vsb_wr_err_addr !== exp_err_addr)
        fail("write error address changed without an error response");
      exp_err_valid = 0;
      if (!vsb_space_ok) n_space_low++;
      if (dut.u_rel.rdd_vsb_read_valid_q && dut.u_rel.rdd_vsb_read_bypass_q) n_bypass++;
      if (idle_cycles > 12 && prev_size + 10 <= N && !vsb_space_ok)
        fail($sformatf(
             "space_ok low with an idle, nearly empty buffer (model %0d, count %0d stage %0d open %0b d %0b free %0d need %0d)",
             buffer.size(),
             dut.rdd_vsb_count,
             dut.rdd_vsb_stage_count,
             dut.rdd_vsb_open_full,
             dut.u_status.rdd_vsb_space_d,
             dut.u_status.rdd_vsb_free_entries,
             dut.u_status.rdd_vsb_stage_need
             ));

      // Release: the oldest unsent entry, verified, exactly as merged
      if (err_uncorr && vsb_rel_valid) fail("release while uncorrectable");
      if (err_uncorr && !vsb_rel_valid) begin
        foreach (buffer[i]) if (buffer[i].verified && !buffer[i].sent) n_uncorr_blocked++;
      end
      if (vsb_rel_valid) begin
        automatic int k = -1;
        foreach (buffer[i]) if (k < 0 && !buffer[i].sent) k = i;
        if (k < 0) fail("release with no unsent entry");
        else begin
          if (!buffer[k].verified) fail("release of an unverified entry");
          if (vsb_rel_addr !== buffer[k].gran)
            fail($sformatf("release address %h, model %h", vsb_rel_addr, buffer[k].gran));
          if (vsb_rel_strb !== buffer[k].mask)
            fail($sformatf("release strobes %h, model %h", vsb_rel_strb, buffer[k].mask));
          if (vsb_rel_device !== buffer[k].dev) fail("release device flag");
          for (int b = 0; b < 16; b++) begin
            if (buffer[k].mask[b] && vsb_rel_data[8*b+:8] !== buffer[k].data[8*b+:8])
              fail($sformatf(
                   "release data byte %0d %h, model %h",
                   b,
                   vsb_rel_data[8*b+:8],
                   buffer[k].data[8*b+:8]
                   ));
          end
          if (stg_rel_ready) begin
            buffer[k].sent = 1;
            n_released++;
            resp_due.push_back(cycle + $urandom_range(max_latency, 1));
            resp_gran.push_back(buffer[k].gran);
          end
        end
      end

      // Write response frees the oldest entry
      if (stg_rel_bvalid) begin
        if (buffer.size() == 0 || !buffer[0].sent) fail("response with no released entry");
        else begin
          if (stg_rel_berr) begin
            exp_err_valid = 1;
            exp_err_seen  = 1;
            exp_err_addr  = {buffer[0].gran, 4'b0};
            n_berr++;
          end
          void'(buffer.pop_front());
        end
      end

      // Commit
      if (trace && vsb_rel_valid)
        $display("%0d rel %h ready %0b", cycle, vsb_rel_addr, stg_rel_ready);
      if (trace && ivl_commit_valid) $display("%0d commit %0d", cycle, ivl_commit_tag);
      if (ivl_commit_valid) begin
        foreach (buffer[i]) begin
          if (!buffer[i].verified && in_window(buffer[i].tag, model_target, ivl_commit_tag)) begin
            buffer[i].verified = 1;
          end
        end
        model_target = ivl_commit_tag;
      end

      // Drained is registered from the state of this cycle
      r1_store = decode_lane(r1[0+:RDD_REC_W]).store || decode_lane(r1[RDD_REC_W+:RDD_REC_W]).store;
      r2_store = r2_lanes[0].store || r2_lanes[1].store;

      // Discard, then records
      if (discard_now) begin
        automatic int kept = 0;
        for (int i = buffer.size() - 1; i >= 0; i--) begin
          if (!buffer[i].verified) begin
            buffer.delete(i);
            n_dropped++;
          end else kept++;
        end
        if (kept > 0) n_discard_kept++;
        if (buffer.size() == 0 && size_pre >= N - 12) begin
          n_full_discard++;
          if (int'(dut.rdd_vsb_head_q[RDD_VSB_IDX_W-1:0]) + size_pre > N) n_wrap_discard++;
        end
        n_discard++;
        tail_open   = 0;
        r2_lanes[0] = '{default: 0};
        r2_lanes[1] = '{default: 0};
      end else begin
        model_r2(ivl_lane_tag_r2, ivl_close_r2);
        r2_lanes[0] = decode_lane(r1[0+:RDD_REC_W]);
        r2_lanes[1] = decode_lane(r1[RDD_REC_W+:RDD_REC_W]);
      end
      exp_drained = !r1_store && !r2_store && size_pre == 0;
      exp_fence_hold = 0;
      foreach (buffer[i]) if (buffer[i].fence_older) exp_fence_hold = 1;
      prev_size = size_pre;
      if (buffer.size() > most_entries) most_entries = buffer.size();
      if (r1_store || r2_store) idle_cycles = 0;
      else idle_cycles++;
    end

    drive_next(discard_now);
  end

  task automatic drive_next(bit discard_now);
    logic [2*RDD_REC_W-1:0] port;
    logic [2*RDD_REC_W-1:0] r1_now;
    logic [1:0] close;
    logic [2*TAG_W-1:0] tags;
    lane_t l0;
    lane_t l1;

    // Reset sequencing
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
      return;
    end else if (!rst_n) begin
      return;
    end else if (!unit_rst_n) begin
      first_access = 1;
    end

    if (!draining && !directed && $urandom_range(999) == 0) new_phase();

    // Ready register as rdd_stg drives it
    port = '0;
    if (ready_q) begin
      bit v0 = $urandom_range(99) < p_lane0;
      bit v1 = v0 && ($urandom_range(99) < p_lane1);
      port = {make_record(v1), make_record(v0)};
    end
    if (first_access) begin
      // Store in the first cycle after reset
      logic [RDD_REC_W-1:0] rec = '0;
      rec[RDD_REC_VALID_BIT] = 1'b1;
      rec[RDD_REC_STORE_BIT] = 1'b1;
      rec[RDD_REC_SADDR_LSB+:RDD_PADDR_W] = 40'h00_8000_0040;
      rec[RDD_REC_SDATA_LSB+:64] = 64'h0123_4567_89ab_cdef;
      rec[RDD_REC_MASK_LSB+:8] = 8'hff;
      port = {{RDD_REC_W{1'b0}}, rec};
      // The buffer is still in reset, so the line is set directly
      stg_lookup_line <= 34'h00_8000_0040 >> 6;
      stg_lookup_next_line <= pick_addr() >> RDD_LINE_LSB;
      lookup_load <= 1'b0;
      first_access = 0;
    end else begin
      // The slot keeps its line or loads the next one, as rdd_stg's slot does
      stg_lookup_line <= lookup_load ? stg_lookup_next_line : stg_lookup_line;
      stg_lookup_next_line <= pick_addr() >> RDD_LINE_LSB;
      lookup_load <= $urandom_range(1);
    end
    ready_q = vsb_space_ok && quiet == 0 && ($urandom_range(99) < 90);

    // Interval model for the records now in r1
    r1_now = discard_now ? '0 : stg_main_rec_r1;
    l0 = decode_lane(r1_now[0+:RDD_REC_W]);
    l1 = decode_lane(r1_now[RDD_REC_W+:RDD_REC_W]);
    close = RDD_CLOSE_NONE;
    tags = {open_tag, open_tag};
    if (pending.size() < 4 && $urandom_range(99) < p_close) begin
      if (l1.valid) close = ($urandom_range(1) != 0) ? RDD_CLOSE_L1 : RDD_CLOSE_L0;
      else if (l0.valid) close = RDD_CLOSE_L0;
      else if ($urandom_range(3) == 0) close = RDD_CLOSE_EMPTY;
    end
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

    // Rollback discard, usually after retirement has stopped
    rbk_discard <= 1'b0;
    if (discard_wait > 0) begin
      discard_wait--;
      if (discard_wait == 0) begin
        rbk_discard <= 1'b1;
        pending.delete();
        open_tag = model_target + 1'b1;
        quiet = draining ? 1 : 0;
        close = RDD_CLOSE_NONE;
      end
    end else if (!draining && !directed && !ivl_commit_valid && !target_late_update &&
                 uncorr_left == 0 &&
               $urandom_range(
            599
        ) == 0) begin
      discard_wait = $urandom_range(6, 1);
      quiet = ($urandom_range(3) == 0) ? 0 : 1;
    end
    if (quiet > 0) ready_q = 0;

    stg_main_rec_r1 <= port;
    ivl_lane_tag_r2 <= tags;
    ivl_close_r2 <= close;

    // Release backpressure and write responses
    stg_rel_ready <= $urandom_range(99) < p_ready;
    stg_rel_bvalid <= 1'b0;
    stg_rel_berr <= 1'b0;
    if (resp_due.size() > 0 && resp_due[0] <= cycle && $urandom_range(3) != 0) begin
      stg_rel_bvalid <= 1'b1;
      stg_rel_berr   <= $urandom_range(15) == 0;
      void'(resp_due.pop_front());
      void'(resp_gran.pop_front());
    end

    // Uncorrectable, then a reset to leave it
    if (uncorr_left > 0) begin
      uncorr_left--;
      if (uncorr_left == 0) start_reset();
    end
  endtask

  task automatic start_reset();
    rst_n <= 1'b0;
    reset_left = $urandom_range(4, 2);
    n_resets++;
    model_reset();
  endtask

  initial begin
    int dummy;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    dummy = $urandom(seed);
    trace = $test$plusargs("trace");
    errors = 0;
    cycle = 0;
    reset_left = 3;
    uncorr_left = 0;
    first_access = 0;
    draining = 0;
    stg_lookup_line = '0;
    stg_lookup_next_line = '0;
    lookup_load = 1'b0;
    stg_rel_ready = 1'b0;
    model_reset();
    new_phase();

    // Random traffic with two resets in mid-traffic and one uncorrectable stretch
    wait (cycle == CYCLES / 3);
    start_reset();
    wait (cycle == CYCLES / 2);
    err_uncorr <= 1'b1;
    uncorr_left = 300;
    wait (cycle == 2 * CYCLES / 3);
    start_reset();
    wait (cycle == CYCLES);

    // No commit until the buffer is nearly full of unverified stores to distinct granules, then
    // a discard that drops every entry at once wherever the head index stands
    for (int round = 0; round < 3; round++) begin
      int waited = 0;
      directed = 1;
      quiet = 1;
      p_close = 100;
      p_commit = 100;
      p_ready = 100;
      max_latency = 2;
      while (buffer.size() != 0 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (buffer.size() != 0) fail("buffer did not empty before the fill");
      quiet = 0;
      p_lane0 = 100;
      p_lane1 = 100;
      p_store = 90;
      p_far = 100;
      p_close = 10;
      p_commit = 0;
      waited = 0;
      while (buffer.size() < N - 12 && waited < 3000) begin
        @(posedge clk);
        waited++;
      end
      if (buffer.size() < N - 12) fail($sformatf("buffer reached only %0d entries", buffer.size()));
      discard_wait = 1;
      quiet = 1;
      repeat (8) @(posedge clk);
      quiet = 0;
      directed = 0;
      new_phase();
      repeat (200) @(posedge clk);
    end

    // Drain: stop retiring, close and commit everything
    draining = 1;
    quiet = 1;
    p_ready = 100;
    p_close = 100;
    p_commit = 100;
    max_latency = 4;
    repeat (300) @(posedge clk);
    if (buffer.size() != 0) fail($sformatf("%0d entries left after drain", buffer.size()));
    if (!vsb_drained) fail("not drained at the end");

    $display("stores %0d entries %0d released %0d dropped %0d", n_stores, n_entries, n_released,
             n_dropped);
    $display("merges into tail %0d, lane 1 into lane 0 %0d, device %0d, two opens and close %0d",
             n_merge_tail, n_merge_lane, n_device, n_triple);
    $display("discards %0d (with verified entries kept %0d), fence hold cycles %0d", n_discard,
             n_discard_kept, n_fence_hold);
    $display("write errors %0d, lookup hits %0d, space low cycles %0d, resets %0d, blocked %0d",
             n_berr, n_hits, n_space_low, n_resets, n_uncorr_blocked);
    $display("releases read from staging %0d", n_bypass);
    $display("most entries %0d, discards of a nearly full buffer %0d (across the wrap %0d)",
             most_entries, n_full_discard, n_wrap_discard);
    if (n_merge_tail == 0 || n_merge_lane == 0 || n_device == 0 || n_triple == 0 ||
        n_discard == 0 || n_discard_kept == 0 || n_fence_hold == 0 || n_berr == 0 ||
        n_hits == 0 || n_space_low == 0 || n_resets < 2 || n_uncorr_blocked == 0 || n_bypass == 0 ||
        n_full_discard < 3 || n_wrap_discard == 0)
      fail("a scenario was not reached");
    if (n_released + n_dropped + n_reset_lost != n_entries)
      fail($sformatf(
           "released %0d + dropped %0d + lost at reset %0d != entries %0d",
           n_released,
           n_dropped,
           n_reset_lost,
           n_entries
           ));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
