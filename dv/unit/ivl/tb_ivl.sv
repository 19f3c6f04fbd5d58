// Unit testbench of rdd_ivl: random retirement streams and directed cases,
// checked every cycle against a reference model of the interval rules
module tb_ivl;

  `include "rdd_defs.vh"

  localparam TW = RDD_TAG_W;
  localparam CW = RDD_CKPT_W;
  localparam RANDOM_CYCLES = 150000;
  localparam SPECIAL_TIMEOUT = 3000;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // The unit leaves reset one clock after rst_n rises
  reg unit_rst_n = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) unit_rst_n <= 1'b0;
    else unit_rst_n <= 1'b1;
  end

  // DUT inputs
  reg [2*RDD_REC_W-1:0] rec_r1;
  reg [10:0] cfg_ivl_len;
  reg [15:0] cfg_idle_close;
  reg sig_cmp_valid;
  reg sig_cmp_mismatch;
  reg sig_cmp_test;
  reg [TW-1:0] sig_cmp_tag;
  reg slot_ok;
  reg halt_req;
  reg space_ok;
  reg main_halt;
  reg rcm_short;
  reg [RDD_CKPTS-1:0] cps_ckpt_complete;
  reg stg_read_held;
  reg err_freeze;
  reg rbk_discard;
  reg stc_st_active;
  reg split_mode;

  // DUT outputs
  wire [1:0] ivl_close_r2;
  wire [TW-1:0] ivl_close_tag_r2;
  wire [CW-1:0] ivl_close_ckpt_r2;
  wire [1:0] ivl_alloc_r2;
  wire [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  wire [2*TW-1:0] ivl_lane_tag_r2;
  wire ivl_free_valid;
  wire [RDD_CKPTS-1:0] ivl_free_mask;
  wire ivl_commit_valid;
  wire [TW-1:0] ivl_commit_tag;
  wire ivl_target_valid;
  wire ivl_target_recoverable;
  wire [CW-1:0] ivl_target_ckpt;
  wire [TW-1:0] ivl_target_tag;
  wire [RDD_TARGET_ID_W-1:0] ivl_target_id;
  wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  wire ivl_special_ok;
  wire ivl_victim_evt;
  wire ivl_close_evt;

  rdd_ivl dut (
      .clk(clk),
      .rst_n(rst_n),
      .rbk_split_q(split_mode),
      .stg_main_rec_r1(rec_r1),
      .cfg_ivl_len(cfg_ivl_len),
      .cfg_idle_close(cfg_idle_close),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_tag(sig_cmp_tag),
      .rcm_short(rcm_short),
      .cps_ckpt_complete(cps_ckpt_complete),
      .cps_live_complete(1'b1),
      .rcm_slot_ok(slot_ok),
      .vsb_space_ok(space_ok),
      .rbk_halt_req(halt_req),
      .stg_main_halt(main_halt),
      .stg_read_held(stg_read_held),
      .err_freeze(err_freeze),
      .rbk_discard(rbk_discard),
      .rbk_done(1'b0),
      .stc_st_active(stc_st_active),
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
      .ivl_pending_cnt(ivl_pending_cnt),
      .ivl_special_ok(ivl_special_ok),
      .ivl_victim_evt(ivl_victim_evt),
      .ivl_close_evt(ivl_close_evt),
      .stc_ret_hold(1'b0),
      .ivl_mid_instr()
  );

  // Run state
  int errors = 0;
  int cycle = 0;
  bit check_on = 0;

  // Records

  typedef struct {
    bit valid;
    bit cont;
    bit bnd;
    bit store;
    bit atomic;
    bit excl;
    bit device;
    bit fence;
    bit special;
    logic [RDD_PADDR_W-1:0] addr;
    logic [1:0] cls;
    logic [4:0] idx;
  } rec_t;

  function automatic logic [RDD_REC_W-1:0] pack(rec_t r);
    logic [RDD_REC_W-1:0] w;
    w = '0;
    if (!r.valid) return w;
    w[RDD_REC_VALID_BIT] = 1'b1;
    w[RDD_REC_FLAGS_LSB+RDD_FLAG_CONT] = r.cont;
    w[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY] = r.bnd;
    w[RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE] = r.fence;
    w[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = r.device;
    w[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] = r.atomic;
    w[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL] = r.excl;
    w[RDD_REC_STORE_BIT] = r.store;
    w[RDD_REC_SADDR_LSB+:RDD_PADDR_W] = r.addr;
    w[RDD_REC_DCLS_LSB+:2] = r.cls;
    w[RDD_REC_DIDX_LSB+:5] = r.idx;
    w[RDD_REC_PC_LSB+:64] = 64'h8000_0000 + {$urandom_range(0, 4095), 2'b00};
    w[RDD_REC_VALUE_LSB+:64] = {$urandom, $urandom};
    return w;
  endfunction

  // Reference model of the interval rules

  typedef struct {
    bit has_ckpt;
    int ckpt;
    int tag;
    bit instr;
    bit stores;
    bit inherited;
    bit bnd;
  } pend_t;

  typedef struct {
    int close;
    int close_tag;
    int close_ckpt;
    bit alloc[2];
    int entry[2];
    bit lane_valid[2];
    int lane_tag[2];
    bit free_valid;
    bit [RDD_CKPTS-1:0] free_mask;
    bit commit_valid;
    int commit_tag;
    bit target_valid;
    int target_ckpt;
    int target_tag;
    int target_id;
    bit recoverable;
    int pending;
    bit special_ok;
    bit victim;
  } exp_t;

  pend_t pq[$];
  int m_cnt;
  int m_st;
  bit m_last_valid;
  bit m_last_dev;
  logic [RDD_GRAN_W-1:0] m_last_gran;
  bit m_open_rec;
  bit m_last_cont;
  int m_open_tag;
  int m_idle;
  bit m_mrec;
  bit m_mst;
  bit m_minstr;
  bit t_valid;
  int t_ckpt;
  int t_tag;
  bit t_bnd;
  int t_id;
  bit m_freeze;
  bit m_discarded;
  int m_settle;
  exp_t e;

  // event counts for the directed cases
  int n_close;
  int n_empty_held;
  int n_empty_idle;
  int n_empty_stall;
  int n_forced;
  int n_victim;
  int n_match_over_victim;
  int n_close_on_mismatch;
  int n_l0_same_entry;
  int n_span_kept;
  int victim_span = ((1 << TW) - 10) < 2 ? 2 : (1 << TW) - 10;
  int n_commit;
  int n_mismatch;
  int n_discard;
  int n_special;
  int n_bnd_kept;
  int n_stall_kept;
  int n_quiet_kept;
  int n_tail_commit;
  int n_halt_blocked;
  int n_bare_drop;
  int n_inherited_close;
  int last_victim_cycle;
  int min_victim_gap;
  int n_split_store_close;
  int n_store_close;
  int n_switch_match;

  function automatic int tag_inc(int t, int d);
    return (t + d) % (1 << TW);
  endfunction

  function automatic int entry_of(logic [1:0] cls, logic [4:0] idx);
    case (cls)
      RDD_DST_INT: return int'(idx) - 1;
      RDD_DST_FP: return RDD_FP_BASE + int'(idx);
      default: return RDD_CSR_BASE + int'(idx);
    endcase
  endfunction

  function automatic bit needs_slot(rec_t r);
    if (!r.valid || r.cls == RDD_DST_NONE) return 0;
    if (r.cls == RDD_DST_INT && r.idx == 0) return 0;
    return entry_of(r.cls, r.idx) < RDD_PC_ENTRY;
  endfunction

  task automatic model_reset();
    pq.delete();
    m_cnt = 0;
    m_st = 0;
    m_last_valid = 0;
    m_last_dev = 0;
    m_last_gran = '0;
    m_open_rec = 0;
    m_last_cont = 0;
    m_open_tag = 0;
    m_idle = 0;
    m_mrec = 0;
    m_mst = 0;
    m_minstr = 0;
    t_valid = 0;
    t_ckpt = 0;
    t_tag = (1 << TW) - 1;
    t_bnd = 0;
    t_id = 0;
    m_freeze = 0;
    m_discarded = 0;
    m_settle = 0;
    e = '{default: 0};
    e.target_tag = t_tag;
  endtask

  // One clock of the model; inputs are those the DUT samples at the next edge
  task automatic model_step(rec_t l0, rec_t l1, output int close_kind);
    bit inst0, inst1, buf0, buf1, new0, new1, want0, want1, cl0, cl1, cle;
    int cnt0, cnt1, st0, st1, close, reason, store_limit;
    bit mo_rec, mo_st, no_rec, quiet;
    bit cmp_act, pop, tmove, pop_dropped, push, forced, victim, eligible;
    bit [RDD_CKPTS-1:0] used, freem;
    int snap, rel, n, first_free;
    bit rel_valid, any_free;
    bit c_instr, c_stores, c_bnd;
    pend_t head, ne;
    bit a0, a1;
    int en0, en1;

    close_kind = 0;

    // lanes
    inst0 = l0.valid && !l0.cont && !l0.bnd;
    inst1 = l1.valid && !l1.cont && !l1.bnd;
    buf0 = l0.valid && l0.store && !l0.atomic && !l0.excl;
    buf1 = l1.valid && l1.store && !l1.atomic && !l1.excl;
    new0 = buf0 && !(m_last_valid && m_last_gran == l0.addr[RDD_PADDR_W-1:RDD_GRAN_LSB]
                     && !m_last_dev && !l0.device);
    if (buf0)
      new1 = buf1 && !(l0.addr[RDD_PADDR_W-1:RDD_GRAN_LSB] == l1.addr[RDD_PADDR_W-1:RDD_GRAN_LSB]
                       && !l0.device && !l1.device);
    else
      new1 = buf1 && !(m_last_valid && m_last_gran == l1.addr[RDD_PADDR_W-1:RDD_GRAN_LSB]
                       && !m_last_dev && !l1.device);
    cnt0 = m_cnt + inst0;
    st0 = m_st + new0;
    cnt1 = cnt0 + inst1;
    st1 = st0 + new1;

    // close position, the store close at half the entries in split mode
    store_limit = split_mode ? RDD_VSB_ENTRIES / 4 : RDD_VSB_ENTRIES / 2;
    want0 = l0.valid && !l0.cont && (l0.bnd || cnt0 >= cfg_ivl_len || st0 >= store_limit);
    want1 = l1.valid && !l1.cont && (l1.bnd || cnt1 >= cfg_ivl_len || st1 >= store_limit);
    cl0 = !rbk_discard && want0 && !(l1.valid && l1.bnd && !l0.bnd);
    cl1 = !rbk_discard && !cl0 && want1;

    // unmarked closes
    no_rec = !l0.valid;
    // the error freeze stops counting once the rollback has discarded
    quiet = m_freeze || (err_freeze && !m_discarded) || stc_st_active;
    mo_rec = m_open_rec || m_mrec || (pq.size() > 0 && !pq[0].has_ckpt);
    mo_st = m_st > 0 || m_mst || (pq.size() > 0 && !pq[0].has_ckpt && pq[0].stores);
    cle = 0;
    reason = 0;
    // never while the open merged interval ends inside an instruction
    if (!rbk_discard && no_rec && !quiet && mo_rec && !m_last_cont) begin
      if (stg_read_held && mo_st) reason = 1;
      else if (m_idle + 1 >= cfg_idle_close && mo_st) reason = 2;
      else if (!(slot_ok && space_ok) && !halt_req && pq.size() == 0) reason = 3;
      if (main_halt && reason != 0) begin
        n_halt_blocked++;
        reason = 0;
      end
      cle = reason != 0;
      if (cle && reason != 3 && m_st == 0 && !m_mst && pq.size() > 0 && pq[0].inherited)
        n_inherited_close++;
    end
    close = cl0 ? RDD_CLOSE_L0 : cl1 ? RDD_CLOSE_L1 : cle ? RDD_CLOSE_EMPTY : RDD_CLOSE_NONE;
    close_kind = close;
    c_instr = m_cnt > 0 || inst0 || (cl1 && inst1);
    c_stores = m_st > 0 || buf0 || (cl1 && buf1);
    c_bnd = cl0 ? l0.bnd : (cl1 && l1.bnd);

    // slot needs
    a1 = needs_slot(l1);
    a0 = needs_slot(l0);
    en0 = l0.valid ? entry_of(l0.cls, l0.idx) : 0;
    en1 = l1.valid ? entry_of(l1.cls, l1.idx) : 0;
    if (a0 && a1 && en0 == en1 && !cl0) a0 = 0;
    if (a0 && a1 && en0 == en1 && cl0) n_l0_same_entry++;

    // compare
    cmp_act = sig_cmp_valid && !sig_cmp_test && !(err_freeze && !m_discarded) && !stc_st_active
              && !m_freeze && !rbk_discard;
    pop = cmp_act && !sig_cmp_mismatch && pq.size() > 0 && pq[0].tag == sig_cmp_tag;
    tmove = pop && pq[0].has_ckpt;
    pop_dropped = pop && !pq[0].has_ckpt;
    if (cmp_act && pq.size() > 0 && sig_cmp_tag != pq[0].tag) begin
      if (((pq[0].tag - int'(sig_cmp_tag) + (1 << TW)) % (1 << TW)) > 2 * RDD_PENDING + 4)
        $error("model: compare tag %0d outside the oldest interval %0d", sig_cmp_tag, pq[0].tag);
    end

    // drops
    n = pq.size();
    push = close != RDD_CLOSE_NONE;
    forced = push && !pop && n == RDD_PENDING;
    eligible = n > 0 && pq[0].has_ckpt && !(n == 1 && !m_open_rec)
               && ((m_open_tag - t_tag + (1 << TW)) % (1 << TW)) <= victim_span;
    if (n > 0 && pq[0].has_ckpt && !(n == 1 && !m_open_rec) && rcm_short && m_settle == 0
        && !push && !pop && !eligible)
      n_span_kept++;
    victim = rcm_short && m_settle == 0 && eligible && !push && !pop && !rbk_discard && !quiet
        && !main_halt;
    if (rcm_short && m_settle == 0 && eligible && !push && !pop && !rbk_discard
        && (quiet || main_halt))
      n_quiet_kept++;
    if (rcm_short && m_settle == 0 && eligible && !push && pop && !rbk_discard)
      n_match_over_victim++;
    if (victim && n == 1 && !pq[0].instr && m_cnt == 0 && !inst0) n_bare_drop++;
    if (rcm_short && m_settle == 0 && n == 1 && pq[0].has_ckpt && !m_open_rec && !push && !pop) begin
      if (pq[0].bnd) n_bnd_kept++;
      else n_stall_kept++;
    end

    // rows
    used = '0;
    if (t_valid) used[t_ckpt] = 1;
    foreach (pq[i]) if (pq[i].has_ckpt) used[pq[i].ckpt] = 1;
    any_free   = 0;
    first_free = 0;
    for (int k = RDD_CKPTS - 1; k >= 0; k--) begin
      if (!used[k]) begin
        any_free   = 1;
        first_free = k;
      end
    end
    rel_valid = 0;
    rel = 0;
    if (tmove && t_valid) begin
      rel_valid = 1;
      rel = t_ckpt;
    end else if (forced || victim) begin
      rel_valid = 1;
      rel = pq[0].ckpt;
    end
    snap = any_free ? first_free : rel;
    if (push && !any_free && !rel_valid) $error("model: no row for a snapshot");
    freem = '0;
    if (rbk_discard) begin
      foreach (pq[i]) if (pq[i].has_ckpt) freem[pq[i].ckpt] = 1;
    end else if (rel_valid && !(push && !any_free)) begin
      freem[rel] = 1;
    end

    // expected outputs
    e.close = close;
    e.close_tag = m_open_tag;
    e.close_ckpt = snap;
    e.lane_valid[0] = l0.valid;
    e.lane_valid[1] = l1.valid;
    e.alloc[0] = a0 && !rbk_discard;
    e.alloc[1] = a1 && !rbk_discard;
    e.entry[0] = en0;
    e.entry[1] = en1;
    e.lane_tag[0] = m_open_tag;
    e.lane_tag[1] = cl0 ? tag_inc(m_open_tag, 1) : m_open_tag;
    e.free_valid = freem != 0;
    e.free_mask = freem;
    e.commit_valid = tmove;
    e.victim = victim || forced;

    // statistics
    if (push) n_close++;
    if ((cl0 && st0 >= store_limit && !l0.bnd && cnt0 < cfg_ivl_len) ||
        (cl1 && st1 >= store_limit && !l1.bnd && cnt1 < cfg_ivl_len)) begin
      if (split_mode) n_split_store_close++;
      else n_store_close++;
    end
    if (pop && main_halt && switch_halt) n_switch_match++;
    if (cle && reason == 1) n_empty_held++;
    if (cle && reason == 2) n_empty_idle++;
    if (cle && reason == 3) n_empty_stall++;
    if (forced) n_forced++;
    if (victim) begin
      n_victim++;
      if (last_victim_cycle >= 0 && cycle - last_victim_cycle < min_victim_gap)
        min_victim_gap = cycle - last_victim_cycle;
      last_victim_cycle = cycle;
    end
    if (push && cmp_act && sig_cmp_mismatch) n_close_on_mismatch++;
    if (tmove) n_commit++;
    if (tmove && err_freeze && m_discarded) n_tail_commit++;

    // compare results
    if (cmp_act && sig_cmp_mismatch) m_freeze = 1;
    if (pop) begin
      head = pq.pop_front();
      if (head.has_ckpt) begin
        e.commit_tag = head.tag;
        t_valid = 1;
        t_ckpt = head.ckpt;
        t_tag = head.tag;
        t_bnd = head.bnd;
        if (head.instr) t_id = (t_id + 1) % (1 << RDD_TARGET_ID_W);
      end else begin
        m_mrec = 1;
        m_mst |= head.stores;
        m_minstr |= head.instr;
      end
    end
    if (forced || (victim && n > 1)) begin
      head = pq.pop_front();
      pq[0].instr |= head.instr;
      pq[0].stores |= head.stores;
    end else if (victim) begin
      pq[0].has_ckpt = 0;
    end
    if (push) begin
      ne.has_ckpt = 1;
      ne.ckpt = snap;
      ne.tag = m_open_tag;
      ne.instr = c_instr || m_minstr;
      ne.stores = c_stores || m_mst;
      ne.inherited = 0;
      ne.bnd = c_bnd;
      if (pq.size() > 0 && !pq[0].has_ckpt) begin
        // only one side of the merge has stores
        ne.inherited = ne.stores != pq[0].stores;
        ne.instr |= pq[0].instr;
        ne.stores |= pq[0].stores;
        void'(pq.pop_front());
      end
      pq.push_back(ne);
      if (pq.size() > RDD_PENDING) $error("model: pending list overflow");
      m_mrec = 0;
      m_mst = 0;
      m_minstr = 0;
    end

    // open interval
    if (rbk_discard) begin
      m_cnt = 0;
      m_st = 0;
      m_last_valid = 0;
      m_open_rec = 0;
      m_open_tag = tag_inc(t_tag, 1);
    end else if (cl0) begin
      m_cnt = inst1;
      m_st = buf1;
      m_last_valid = buf1;
      m_last_dev = l1.device;
      m_last_gran = l1.addr[RDD_PADDR_W-1:RDD_GRAN_LSB];
      m_open_rec = l1.valid;
      m_open_tag = tag_inc(m_open_tag, 1);
    end else if (cl1 || cle) begin
      m_cnt = 0;
      m_st = 0;
      m_last_valid = 0;
      m_open_rec = 0;
      m_open_tag = tag_inc(m_open_tag, 1);
    end else begin
      m_cnt = cnt1;
      m_st  = st1 > 127 ? 127 : st1;
      if (buf1) begin
        m_last_valid = 1;
        m_last_dev   = l1.device;
        m_last_gran  = l1.addr[RDD_PADDR_W-1:RDD_GRAN_LSB];
      end else if (buf0) begin
        m_last_valid = 1;
        m_last_dev   = l0.device;
        m_last_gran  = l0.addr[RDD_PADDR_W-1:RDD_GRAN_LSB];
      end
      m_open_rec = m_open_rec || l0.valid;
    end
    if (l0.valid || rbk_discard) m_idle = 0;
    else m_idle = m_idle + 1;
    if (rbk_discard) m_last_cont = 0;
    else if (l1.valid) m_last_cont = l1.cont;
    else if (l0.valid) m_last_cont = l0.cont;
    if (rbk_discard) begin
      pq.delete();
      m_mrec = 0;
      m_mst = 0;
      m_minstr = 0;
      m_freeze = 0;
    end
    if (rbk_discard) m_discarded = 1;
    else if (!err_freeze) m_discarded = 0;
    if (freem != 0) m_settle = RDD_RCM_SETTLE;
    else if (m_settle > 0) m_settle--;

    e.target_valid = t_valid;
    e.target_ckpt = t_ckpt;
    e.target_tag = t_tag;
    e.target_id = t_id;
    e.recoverable = t_valid && cps_ckpt_complete[t_ckpt];
    e.pending = pq.size();
    e.special_ok = t_valid && t_bnd && pq.size() == 0 && !m_open_rec && !m_mrec;
  endtask

  // Output check, one cycle after the model step

  task automatic fail_now(string msg);
    errors++;
    $display("TEST FAILED: %s", msg);
    $error("%s", msg);
  endtask

  task automatic fail(string what, int got, int want);
    fail_now($sformatf("cycle %0d: %s is %0d, model says %0d", cycle, what, got, want));
  endtask

  task automatic check_outputs();
    if (ivl_close_r2 != e.close) fail("ivl_close_r2", ivl_close_r2, e.close);
    if (ivl_close_evt != (e.close != 0)) fail("ivl_close_evt", ivl_close_evt, e.close != 0);
    if (e.close != 0) begin
      if (ivl_close_tag_r2 != e.close_tag) fail("ivl_close_tag_r2", ivl_close_tag_r2, e.close_tag);
      if (ivl_close_ckpt_r2 != e.close_ckpt)
        fail("ivl_close_ckpt_r2", ivl_close_ckpt_r2, e.close_ckpt);
    end
    for (int l = 0; l < 2; l++) begin
      if (ivl_alloc_r2[l] != e.alloc[l])
        fail($sformatf("ivl_alloc_r2[%0d]", l), ivl_alloc_r2[l], e.alloc[l]);
      if (e.alloc[l] && ivl_entry_r2[l*RDD_ENTRY_W+:RDD_ENTRY_W] != e.entry[l])
        fail($sformatf("ivl_entry_r2[%0d]", l), ivl_entry_r2[l*RDD_ENTRY_W+:RDD_ENTRY_W],
             e.entry[l]);
      if (e.lane_valid[l] && ivl_lane_tag_r2[l*TW+:TW] != e.lane_tag[l])
        fail($sformatf("ivl_lane_tag_r2[%0d]", l), ivl_lane_tag_r2[l*TW+:TW], e.lane_tag[l]);
    end
    if (ivl_free_valid != e.free_valid) fail("ivl_free_valid", ivl_free_valid, e.free_valid);
    if (ivl_free_mask != e.free_mask) fail("ivl_free_mask", ivl_free_mask, e.free_mask);
    if (ivl_commit_valid != e.commit_valid)
      fail("ivl_commit_valid", ivl_commit_valid, e.commit_valid);
    if (e.commit_valid && ivl_commit_tag != e.commit_tag)
      fail("ivl_commit_tag", ivl_commit_tag, e.commit_tag);
    if (ivl_target_valid != e.target_valid)
      fail("ivl_target_valid", ivl_target_valid, e.target_valid);
    if (e.target_valid && ivl_target_ckpt != e.target_ckpt)
      fail("ivl_target_ckpt", ivl_target_ckpt, e.target_ckpt);
    if (ivl_target_tag != e.target_tag) fail("ivl_target_tag", ivl_target_tag, e.target_tag);
    if (ivl_target_id != e.target_id) fail("ivl_target_id", ivl_target_id, e.target_id);
    if (ivl_target_recoverable != e.recoverable)
      fail("ivl_target_recoverable", ivl_target_recoverable, e.recoverable);
    if (ivl_pending_cnt != e.pending) fail("ivl_pending_cnt", ivl_pending_cnt, e.pending);
    if (ivl_special_ok != e.special_ok) fail("ivl_special_ok", ivl_special_ok, e.special_ok);
    if (ivl_victim_evt != e.victim) fail("ivl_victim_evt", ivl_victim_evt, e.victim);
    if (errors > 20) begin
      $display("TEST FAILED: too many mismatches against the model");
      $fatal(1, "stopping");
    end
  endtask

  // Stimulus: core stream, compares, rollback and the pool and read levels

  rec_t stream[$];
  bit random_on;
  int lanes_max;
  int lanes_exact;
  int discard_delay;
  int p_mismatch;
  int hold_cycles;
  int pause_cycles;
  int stall_cycles;
  int halt_cycles;
  int cmp_delay;
  bit force_halt;
  bit wait_special;
  int wait_start;
  int halt_from;
  int discard_at;
  int unfreeze_at;
  int resume_at;
  bit rollback_busy;
  bit force_short;
  bit short_forced;
  bit force_read_held;
  bit force_slot_low;
  int force_mismatch;
  bit store_heavy;
  bit switch_halt;
  bit switch_discard;

  typedef struct {
    int due;
    int tag;
    bit bad;
  } cmp_t;
  cmp_t cq[$];

  function automatic rec_t blank();
    rec_t r;
    r = '{default: 0};
    return r;
  endfunction

  function automatic rec_t alu(int cls, int idx);
    rec_t r;
    r = blank();
    r.valid = 1;
    r.cls = cls[1:0];
    r.idx = idx[4:0];
    return r;
  endfunction

  function automatic rec_t store(int gran, bit dev);
    rec_t r;
    r = blank();
    r.valid = 1;
    r.store = 1;
    r.device = dev;
    r.addr = (RDD_PADDR_W'(gran) << RDD_GRAN_LSB) | RDD_PADDR_W'($urandom_range(0, 1) << 3);
    return r;
  endfunction

  function automatic rec_t boundary(bit special);
    rec_t r;
    r = blank();
    r.valid = 1;
    r.bnd = 1;
    r.special = special;
    return r;
  endfunction

  function automatic int rand_gran();
    return $urandom_range(0, 5) + 16 * $urandom_range(0, 1);
  endfunction

  // Next instruction of the random stream, as one or more records
  task automatic gen_instruction();
    int   k;
    rec_t r;
    if (store_heavy && $urandom_range(0, 99) < 85) begin
      stream.push_back(store(rand_gran(), $urandom_range(0, 19) == 0));
      return;
    end
    k = $urandom_range(0, 99);
    if (k < 45) begin
      stream.push_back(alu($urandom_range(0, 3), $urandom_range(0, 31)));
    end else if (k < 75) begin
      stream.push_back(store(rand_gran(), $urandom_range(0, 9) == 0));
    end else if (k < 85) begin
      // CSR write or trap: several records
      repeat ($urandom_range(
          1, 2
      )) begin
        r = alu(RDD_DST_CSR, $urandom_range(0, 31));
        r.cont = 1;
        if ($urandom_range(0, 5) == 0) begin
          r.store = 1;
          r.addr  = RDD_PADDR_W'(rand_gran()) << RDD_GRAN_LSB;
        end
        stream.push_back(r);
      end
      stream.push_back(alu($urandom_range(0, 3), $urandom_range(0, 31)));
    end else if (k < 90) begin
      // fence
      stream.push_back(boundary(0));
      r = blank();
      r.valid = 1;
      r.fence = 1;
      stream.push_back(r);
    end else if (k < 96) begin
      // device access, atomic or exclusive store, each waiting for its boundary
      stream.push_back(boundary(1));
      case ($urandom_range(
          0, 2
      ))
        0: begin
          r = alu(RDD_DST_INT, $urandom_range(1, 31));
          r.device = 1;
        end
        1: begin
          r = store(rand_gran(), 0);
          r.atomic = 1;
          r.cls = RDD_DST_INT;
          r.idx = $urandom_range(0, 31);
        end
        default: begin
          r = store(rand_gran(), 0);
          r.excl = 1;
          r.cls = RDD_DST_INT;
          r.idx = $urandom_range(0, 31);
        end
      endcase
      stream.push_back(r);
    end else begin
      stream.push_back(alu(RDD_DST_INT, 5));
      stream.push_back(alu(RDD_DST_INT, 5));
    end
  endtask

  // Records offered this cycle
  task automatic pick_lanes(output rec_t l0, output rec_t l1);
    int n;
    l0 = blank();
    l1 = blank();
    if (!unit_rst_n || cycle < resume_at || wait_special) return;
    if (hold_cycles > 0 || pause_cycles > 0 || !slot_ok || !space_ok || main_halt) return;
    n = $urandom_range(0, lanes_max);
    if (random_on && $urandom_range(0, 9) < 3) n = 0;
    if (lanes_exact > 0) n = lanes_exact;
    for (int l = 0; l < n; l++) begin
      if (stream.size() == 0) begin
        if (!random_on) break;
        gen_instruction();
      end
      if (l == 0) l0 = stream.pop_front();
      else l1 = stream.pop_front();
      // the core waits for the fabric after a special boundary
      if ((l == 0 ? l0.special : l1.special)) break;
    end
    if (l0.special || l1.special) begin
      wait_special = 1;
      wait_start   = cycle;
    end
  endtask

  task automatic drive_levels();
    // pool, read and idle levels
    if (force_short) rcm_short = short_forced;
    else if (random_on && $urandom_range(0, 39) == 0) rcm_short = ~rcm_short;
    if (force_slot_low) slot_ok = 0;
    else if (stall_cycles > 0) begin
      stall_cycles--;
      slot_ok = stall_cycles == 0;
    end else if (random_on && $urandom_range(0, 399) == 0) begin
      stall_cycles = $urandom_range(2, 40);
      slot_ok  = 0;
    end else slot_ok = 1;

    // halt of the main core: a rollback, or a stretch like a requested self-test
    if (force_halt || switch_halt) main_halt = 1;
    else if ((rollback_busy && cycle + 1 >= halt_from) || cycle < resume_at) main_halt = 1;
    else if (halt_cycles > 0) begin
      halt_cycles--;
      main_halt = halt_cycles != 0;
    end else if (random_on && $urandom_range(0, 599) == 0) begin
      halt_cycles = $urandom_range(2, 80);
      main_halt = 1;
    end else main_halt = 0;
    // the halt request is ahead of the port by a cycle and holds the ready low
    halt_req = main_halt || (random_on && $urandom_range(0, 49) == 0);
    // a store-buffer stall stands in for a slot stall now and then
    space_ok = 1;
    if (!slot_ok && $urandom_range(0, 1) == 0) begin
      space_ok = 0;
      slot_ok = 1;
    end
    if (hold_cycles > 0) hold_cycles--;
    else if (random_on && $urandom_range(0, 299) == 0) hold_cycles = $urandom_range(1, 40);
    stg_read_held = force_read_held || hold_cycles > 0;
    if (pause_cycles > 0) pause_cycles--;
    else if (random_on && $urandom_range(0, 149) == 0) pause_cycles = $urandom_range(1, 90);
    if (random_on && $urandom_range(0, 499) == 0) cps_ckpt_complete = RDD_CKPTS'($urandom);
  endtask

  task automatic drive_compare();
    sig_cmp_valid = 0;
    sig_cmp_mismatch = 0;
    sig_cmp_test = 0;
    sig_cmp_tag = '0;
    if (cq.size() > 0 && cq[0].due == cycle) begin
      cmp_t c;
      c = cq.pop_front();
      sig_cmp_valid = 1;
      sig_cmp_tag = c.tag[TW-1:0];
      sig_cmp_mismatch = c.bad;
    end else if (random_on && $urandom_range(0, 199) == 0) begin
      // self-test compares are not for the controller
      sig_cmp_valid = 1;
      sig_cmp_test = 1;
      sig_cmp_mismatch = $urandom_range(0, 1);
      sig_cmp_tag = TW'($urandom);
    end
  endtask

  // A recoverable mismatch: freeze, halt, discard, resume. A switch discards the same way under
  // its own halt, without the freeze.
  task automatic drive_rollback();
    rbk_discard = 0;
    if (switch_discard) begin
      switch_discard = 0;
      rbk_discard = 1;
      n_discard++;
      cq.delete();
      wait_special = 0;
      stream.delete();
    end
    if (sig_cmp_valid && !sig_cmp_test && sig_cmp_mismatch && !rollback_busy && !m_freeze
        && !err_freeze && !stc_st_active) begin
      rollback_busy = 1;
      n_mismatch++;
      // halt reaches the main core two cycles after the compare
      halt_from  = cycle + 3;
      discard_at = cycle + discard_delay + $urandom_range(0, 12);
    end
    if (rollback_busy && cycle == halt_from - 1) err_freeze = 1;
    if (rollback_busy && cycle == discard_at) begin
      rbk_discard = 1;
      n_discard++;
      cq.delete();
      // the cores resume and retire before the freeze ends, as they do before
      // their restore acknowledges
      unfreeze_at = cycle + 2 + $urandom_range(0, 40);
      resume_at = cycle + 4;
      halt_from = 1 << 30;
      wait_special = 0;
      stream.delete();
    end
    if (rollback_busy && cycle == unfreeze_at) begin
      err_freeze = 0;
      rollback_busy = 0;
    end
  endtask

  always @(negedge clk) begin
    rec_t l0, l1;
    int kind;
    cycle++;
    if (check_on) check_outputs();

    // special request goes once the controller allows it
    if (wait_special && ivl_special_ok) begin
      wait_special = 0;
      n_special++;
    end
    if (wait_special && cycle - wait_start > SPECIAL_TIMEOUT) begin
      fail_now($sformatf("cycle %0d: special request never allowed", cycle));
      wait_special = 0;
    end

    drive_levels();
    drive_compare();
    drive_rollback();
    if (rollback_busy && cycle >= halt_from) begin
      l0 = blank();
      l1 = blank();
    end else pick_lanes(l0, l1);
    rec_r1 = {pack(l1), pack(l0)};

    if (unit_rst_n) begin
      model_step(l0, l1, kind);
      if (kind != RDD_CLOSE_NONE) begin
        cmp_t c;
        c.due = cycle + cmp_delay;
        c.tag = e.close_tag;
        c.bad = 0;
        if (force_mismatch > 0) begin
          c.bad = 1;
          force_mismatch--;
        end else if (p_mismatch > 0 && t_valid && !rollback_busy && $urandom_range(0, 999) < p_mismatch)
          c.bad = 1;
        cq.push_back(c);
      end
      check_on = 1;
    end
  end

  // Scenarios

  task automatic reset_all();
    rst_n = 0;
    check_on = 0;
    rec_r1 = '0;
    sig_cmp_valid = 0;
    sig_cmp_mismatch = 0;
    sig_cmp_test = 0;
    sig_cmp_tag = '0;
    slot_ok = 1;
    space_ok = 1;
    halt_req = 0;
    main_halt = 0;
    rcm_short = 0;
    stg_read_held = 0;
    err_freeze = 0;
    rbk_discard = 0;
    stc_st_active = 0;
    cps_ckpt_complete = '1;
    stream.delete();
    cq.delete();
    hold_cycles = 0;
    pause_cycles = 0;
    stall_cycles = 0;
    halt_cycles = 0;
    cmp_delay = 3;
    force_halt = 0;
    wait_special = 0;
    rollback_busy = 0;
    resume_at = 0;
    halt_from = 0;
    force_short = 0;
    force_read_held = 0;
    force_slot_low = 0;
    force_mismatch = 0;
    lanes_exact = 0;
    discard_delay = 6;
    store_heavy = 0;
    switch_halt = 0;
    switch_discard = 0;
    split_mode = 0;
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
  endtask

  // Knobs change just after an edge so the DUT and the model see them in the same cycle
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic wait_stream_empty();
    int guard = 0;
    while ((stream.size() > 0 || wait_special) && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    #1;
    if (guard >= 5000) begin
      fail_now($sformatf("stream did not drain"));
    end
  endtask

  task automatic expect_more(string what, int count_a, int now);
    if (now <= count_a) begin
      fail_now($sformatf("directed case '%s' did not happen", what));
    end else $display("  %s: ok", what);
  endtask

  task automatic settle_quiet();
    // let every pending interval resolve
    wait_cycles(12);
  endtask

  int count_a;
  int count_b;

  // A switch as rdd_ivl sees it: the halt with the pool short, every pending interval resolving
  // with the freeze low, the discard and the mode change while both cores stay halted
  task automatic switch_mode(input bit to_split);
    int commits_before;
    int pending_before;
    int target_before;
    commits_before = n_switch_match;
    // halt right after a close, so that its compare comes under the halt
    for (int guard = 0; guard < 2000 && e.close == 0; guard++) wait_cycles(1);
    switch_halt = 1;
    force_short = 1;
    short_forced = 1;
    wait_cycles(1);
    pending_before = pq.size();
    wait_cycles(2 + cmp_delay + 8);
    if (pq.size() != 0 || ivl_pending_cnt != 0)
      fail_now($sformatf("cycle %0d: %0d intervals still pending in the halt of a switch", cycle,
                         ivl_pending_cnt));
    if (pending_before > 0 && n_switch_match == commits_before)
      fail_now($sformatf("cycle %0d: no pending interval matched in the halt of a switch", cycle));
    target_before = ivl_target_tag;
    switch_discard = 1;
    wait_cycles(2 + $urandom_range(0, 3));
    split_mode = to_split;
    wait_cycles(3);
    if (ivl_target_tag != target_before) fail_now("the discard of a switch moved the target");
    force_short = 0;
    switch_halt = 0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    last_victim_cycle = -1;
    min_victim_gap = 1 << 30;
    cfg_ivl_len = RDD_IVL_LEN_MIN;
    cfg_idle_close = 24;
    lanes_max = 2;
    p_mismatch = 0;
    random_on = 0;
    reset_all();

    // random streams
    $display("random streams");
    cfg_ivl_len = RDD_IVL_LEN_MIN + $urandom_range(0, 8);
    cfg_idle_close = 12 + $urandom_range(0, 20);
    p_mismatch = 15;
    random_on = 1;
    wait_cycles(RANDOM_CYCLES);
    random_on  = 0;
    p_mismatch = 0;
    wait_stream_empty();
    wait_cycles(200);
    $display("  %0d closes, %0d commits, %0d mismatches, %0d victims, %0d forced merges", n_close,
             n_commit, n_mismatch, n_victim, n_forced);
    $display("  unmarked closes: held %0d, idle %0d, stall %0d; special requests %0d",
             n_empty_held, n_empty_idle, n_empty_stall, n_special);
    $display("  matches after a discard while the error freeze lasts: %0d", n_tail_commit);
    if (n_commit == 0 || n_mismatch == 0 || n_victim == 0 || n_special == 0 || n_tail_commit == 0)
    begin
      fail_now($sformatf("random run left out a main event"));
    end

    // held read with a store in the open interval
    $display("directed cases");
    reset_all();
    cfg_idle_close = 1000;
    count_a = n_empty_held;
    stream.push_back(store(3, 0));
    wait_stream_empty();
    wait_cycles(3);
    force_read_held = 1;
    wait_cycles(6);
    force_read_held = 0;
    expect_more("held read close", count_a, n_empty_held);
    if (n_empty_held != count_a + 1) begin
      fail_now($sformatf("held read closed %0d times", n_empty_held - count_a));
    end
    settle_quiet();

    // idle with a doorbell store
    count_a = n_empty_idle;
    cfg_idle_close = 10;
    stream.push_back(alu(RDD_DST_INT, 1));
    stream.push_back(store(9, 1));
    wait_stream_empty();
    wait_cycles(40);
    expect_more("idle close", count_a, n_empty_idle);
    if (n_empty_idle != count_a + 1) begin
      fail_now($sformatf("idle stretch closed %0d times", n_empty_idle - count_a));
    end
    settle_quiet();

    // an idle stretch past the width of the idle count, then a doorbell store
    count_a = n_close;
    wait_cycles(135000);
    if (n_close != count_a) fail_now("idle stretch without a buffered store closed an interval");
    count_a = n_empty_idle;
    stream.push_back(store(10, 1));
    wait_stream_empty();
    wait_cycles(40);
    if (n_empty_idle != count_a + 1) begin
      fail_now($sformatf("idle close after a long stretch happened %0d times",
                         n_empty_idle - count_a));
    end
    settle_quiet();

    // slot stall with no pending interval
    count_a = n_empty_stall;
    stream.push_back(alu(RDD_DST_INT, 2));
    wait_stream_empty();
    wait_cycles(8);
    force_slot_low = 1;
    wait_cycles(10);
    force_slot_low = 0;
    expect_more("slot stall close", count_a, n_empty_stall);
    settle_quiet();

    // the stall close is not victimized even while the pool is short
    count_a = n_stall_kept;
    stream.push_back(alu(RDD_DST_INT, 3));
    wait_stream_empty();
    wait_cycles(4);
    force_short = 1;
    short_forced = 1;
    force_slot_low = 1;
    wait_cycles(2);
    count_b = n_commit;
    wait_cycles(10);
    force_slot_low = 0;
    short_forced   = 0;
    wait_cycles(2);
    force_short = 0;
    expect_more("stall checkpoint kept while short", count_a, n_stall_kept);
    expect_more("stall close reaches the target", count_b, n_commit);
    settle_quiet();

    // boundary checkpoint kept for its waiting request while short
    force_short = 1;
    short_forced = 1;
    count_a = n_special;
    count_b = n_bnd_kept;
    stream.push_back(alu(RDD_DST_INT, 4));
    stream.push_back(boundary(1));
    stream.push_back(alu(RDD_DST_INT, 6));
    wait_stream_empty();
    force_short = 0;
    rcm_short   = 0;
    expect_more("boundary checkpoint kept while short", count_b, n_bnd_kept);
    expect_more("special request after its boundary", count_a, n_special);
    settle_quiet();

    // both lanes write one entry with a length close between them
    count_a = n_l0_same_entry;
    stream.push_back(boundary(0));
    for (int i = 1; i < RDD_IVL_LEN_MIN; i++) stream.push_back(alu(RDD_DST_FP, i % 32));
    stream.push_back(alu(RDD_DST_INT, 5));
    stream.push_back(alu(RDD_DST_INT, 5));
    cfg_ivl_len = RDD_IVL_LEN_MIN;
    lanes_exact = 2;
    wait_stream_empty();
    lanes_exact = 0;
    expect_more("same entry on both sides of a lane-0 close", count_a, n_l0_same_entry);
    settle_quiet();

    // a pool that stays short must not let the target fall behind the tag space
    count_a = n_span_kept;
    count_b = n_commit;
    force_short = 1;
    short_forced = 1;
    for (int i = 0; i < 24; i++) begin
      for (int k = 0; k < 3; k++) stream.push_back(alu(RDD_DST_INT, 1 + k));
      stream.push_back(boundary(0));
      stream.push_back(alu(RDD_DST_INT, 9));
      stream.push_back(alu(RDD_DST_INT, 10));
      stream.push_back(alu(RDD_DST_INT, 11));
      stream.push_back(alu(RDD_DST_INT, 12));
    end
    lanes_exact = 1;
    wait_stream_empty();
    lanes_exact  = 0;
    short_forced = 0;
    wait_cycles(2);
    force_short = 0;
    expect_more("victims stop before the tags wrap", count_a, n_span_kept);
    expect_more("target moves while the pool is short", count_b, n_commit);
    settle_quiet();

    // a close in the cycle a mismatch arrives, then merges once the list is full
    count_a = n_close_on_mismatch;
    count_b = n_forced;
    force_mismatch = 1;
    for (int i = 0; i < 8; i++) begin
      stream.push_back(boundary(0));
      stream.push_back(alu(RDD_DST_INT, 7));
    end
    lanes_exact = 2;
    wait_cycles(40);
    lanes_exact = 0;
    expect_more("close in the mismatch cycle", count_a, n_close_on_mismatch);
    expect_more("merge of a full list", count_b, n_forced);
    stream.delete();
    wait_cycles(20);

    // no victimization while a mismatch waits for its rollback
    count_a = n_victim;
    count_b = n_quiet_kept;
    force_mismatch = 1;
    discard_delay = 40;
    for (int i = 0; i < 3; i++) begin
      stream.push_back(boundary(0));
      stream.push_back(alu(RDD_DST_INT, 8));
    end
    lanes_exact = 2;
    wait_cycles(6);
    lanes_exact  = 0;
    force_short  = 1;
    short_forced = 1;
    wait_cycles(60);
    short_forced = 0;
    wait_cycles(2);
    force_short   = 0;
    discard_delay = 6;
    if (n_victim != count_a)
      fail_now($sformatf("%0d checkpoints dropped behind a mismatch", n_victim - count_a));
    expect_more("pool short behind a mismatch", count_b, n_quiet_kept);
    stream.delete();
    wait_cycles(20);

    // victimization one at a time, with compares held back so that three intervals wait
    count_a = n_victim;
    cmp_delay = 60;
    for (int i = 0; i < 3; i++) begin
      stream.push_back(boundary(0));
      stream.push_back(alu(RDD_DST_INT, 8));
    end
    lanes_exact = 2;
    wait_stream_empty();
    lanes_exact  = 0;
    force_short  = 1;
    short_forced = 1;
    wait_cycles(40);
    short_forced = 0;
    wait_cycles(2);
    force_short = 0;
    wait_cycles(40);
    cmp_delay = 3;
    if (n_victim - count_a < 2)
      fail_now($sformatf("victimization dropped %0d checkpoints", n_victim - count_a));
    else $display("  victimization one at a time: ok");
    settle_quiet();

    // an idle close waits while the main core is halted
    count_a = n_empty_idle;
    count_b = n_halt_blocked;
    cfg_idle_close = 10;
    stream.push_back(store(11, 1));
    wait_stream_empty();
    force_halt = 1;
    wait_cycles(30);
    if (n_empty_idle != count_a) fail_now("idle close while the main core is halted");
    force_halt = 0;
    wait_cycles(3);
    expect_more("idle close held back by a halt", count_b, n_halt_blocked);
    expect_more("idle close once the halt falls", count_a, n_empty_idle);
    settle_quiet();

    // a match and a victimization of the same checkpoint in one cycle
    count_a = n_match_over_victim;
    for (int attempt = 0; attempt < 40 && n_match_over_victim == count_a; attempt++) begin
      settle_quiet();
      stream.push_back(boundary(0));
      stream.push_back(alu(RDD_DST_INT, 9));
      stream.push_back(alu(RDD_DST_INT, 10));
      stream.push_back(alu(RDD_DST_INT, 11));
      lanes_max = 1;
      // the compare comes three cycles after the boundary decision
      wait_cycles(2 + attempt % 3);
      force_short  = 1;
      short_forced = 1;
      wait_cycles(1);
      force_short = 0;
      rcm_short   = 0;
      wait_stream_empty();
      lanes_max = 2;
    end
    expect_more("match wins over a victim of the same checkpoint", count_a, n_match_over_victim);
    settle_quiet();

    // a boundary whose instruction traps, with the pool short between the trap's
    // records, drops an interval that holds no instruction
    reset_all();
    count_a   = n_bare_drop;
    count_b   = n_victim;
    cmp_delay = 60;
    stream.push_back(boundary(0));
    begin
      rec_t trap_rec;
      trap_rec = alu(RDD_DST_CSR, 8);
      trap_rec.cont = 1;
      stream.push_back(trap_rec);
      lanes_exact = 1;
      wait_stream_empty();
      force_short  = 1;
      short_forced = 1;
      wait_cycles(6);
      short_forced = 0;
      wait_cycles(2);
      force_short = 0;
      trap_rec = alu(RDD_DST_CSR, 9);
      trap_rec.cont = 1;
      stream.push_back(trap_rec);
      stream.push_back(alu(RDD_DST_CSR, 1));
      wait_stream_empty();
      lanes_exact = 0;
    end
    wait_cycles(70);
    cmp_delay = 3;
    if (n_victim != count_b + 1)
      fail_now($sformatf("trap records: %0d checkpoints dropped", n_victim - count_b));
    expect_more("drop of an interval without instructions", count_a, n_bare_drop);
    settle_quiet();

    // Two drops in a row: the first dropped head merges into the next close and only
    // one side has stores, then that interval is dropped too and an idle close must
    // still see the stores.
    for (int side = 0; side < 2; side++) begin
      reset_all();
      count_a = n_inherited_close;
      count_b = n_victim;
      cfg_idle_close = 1000;
      cmp_delay = 400;
      if (side == 0) stream.push_back(store(12, 0));
      else stream.push_back(alu(RDD_DST_INT, 3));
      stream.push_back(boundary(0));
      stream.push_back(alu(RDD_DST_INT, 1));
      wait_stream_empty();
      wait_cycles(4);
      force_short  = 1;
      short_forced = 1;
      wait_cycles(2);
      short_forced = 0;
      wait_cycles(2);
      force_short = 0;

      if (side == 1) stream.push_back(store(13, 0));
      stream.push_back(boundary(0));
      stream.push_back(alu(RDD_DST_INT, 2));
      wait_stream_empty();
      wait_cycles(RDD_RCM_SETTLE + 4);
      force_short  = 1;
      short_forced = 1;
      wait_cycles(2);
      short_forced = 0;
      wait_cycles(2);
      force_short = 0;

      cfg_idle_close = 10;
      wait_cycles(30);
      if (n_victim != count_b + 2)
        fail_now($sformatf(
                 "merged stores, side %0d: %0d checkpoints dropped", side, n_victim - count_b));
      expect_more($sformatf("idle close on stores merged from a dropped head, side %0d", side),
                  count_a, n_inherited_close);
      wait_cycles(cmp_delay);
      cmp_delay = 3;
      settle_quiet();
    end

    // Split mode: the store close comes at half the entries, and a switch keeps its pending
    // intervals until they resolve
    $display("split mode");
    reset_all();
    p_mismatch = 0;
    cmp_delay = 8;
    cfg_ivl_len = RDD_IVL_LEN_MAX;
    cfg_idle_close = 200;
    store_heavy = 1;
    random_on = 1;
    count_a = n_split_store_close;
    count_b = n_store_close;
    wait_cycles(3000);
    for (int k = 0; k < 12; k++) begin
      switch_mode(1);
      wait_cycles(2000 + $urandom_range(0, 1000));
      switch_mode(0);
      wait_cycles(500 + $urandom_range(0, 500));
    end
    random_on = 0;
    wait_stream_empty();
    wait_cycles(200);
    $display("  store closes at %0d entries in split mode %0d, at %0d in lockstep %0d",
             RDD_VSB_SPLIT_CLOSE_STORES, n_split_store_close - count_a, RDD_VSB_CLOSE_STORES,
             n_store_close - count_b);
    $display("  matches in the halt of a switch %0d", n_switch_match);
    if (n_split_store_close - count_a < 200 || n_store_close - count_b < 50 || n_switch_match < 20)
      fail_now("split-mode phase left out a case");

    // Directed: distinct granules close after the sixteenth in split mode, after the
    // thirty-second in lockstep
    store_heavy = 0;
    for (int mode = 1; mode >= 0; mode--) begin
      int closes;
      switch_mode(mode[0]);
      count_a = mode ? n_split_store_close : n_store_close;
      closes = n_close;
      lanes_exact = 1;
      for (int g = 0; g < 40; g++) stream.push_back(store(100 + g, 0));
      wait_stream_empty();
      wait_cycles(4);
      lanes_exact = 0;
      if ((mode ? n_split_store_close : n_store_close) != count_a + (mode ? 2 : 1))
        fail_now($sformatf("40 distinct stores made %0d store closes, mode %0d",
                           (mode ? n_split_store_close : n_store_close) - count_a, mode));
      settle_quiet();
    end

    if (min_victim_gap <= RDD_RCM_SETTLE)
      fail_now($sformatf("victims %0d cycles apart", min_victim_gap));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
