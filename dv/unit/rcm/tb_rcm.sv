// Unit testbench for rdd_rcm and rdd_cps together

module tb_rcm;

  `include "rdd_defs.vh"

  localparam int GROUP_SLOTS = RDD_SLOTS / 2;
  // The short test takes each group's two prefetch queues as full
  localparam int SHORT_QUEUE_SLOTS = 2 * ((RDD_BANK_SLOTS < 8) ? RDD_BANK_SLOTS : 8);
  localparam int QCNT_W = 4;
  localparam int RB_IDLE = 0;
  localparam int RB_DRAIN = 1;
  localparam int RB_DISCARD = 2;
  localparam int RB_READ = 3;
  localparam int RB_WAIT = 4;
  localparam int RB_RESTORE = 5;
  localparam int MODE_OFF = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_SKEW = 2;
  localparam int MODE_PAIRS0 = 3;
  localparam int MODE_FILL = 4;
  localparam int BANK_TEST_ROWS = 8;
  localparam int BANK_TEST_CYCLES = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT inputs, all driven from the engine below
  logic [2*RDD_REC_W-1:0] rec_r1;
  logic [1:0] alloc_r2;
  logic [2*RDD_ENTRY_W-1:0] entry_r2;
  logic [1:0] close_r2;
  logic [RDD_CKPT_W-1:0] close_ckpt_r2;
  logic free_valid;
  logic [RDD_CKPTS-1:0] free_mask;
  logic [RDD_CKPT_W-1:0] target_ckpt;
  logic restore_live;
  logic rd_valid;
  logic [RDD_PAIR_W-1:0] rd_pair;
  logic [7:0] cfg_reserve;

  // DUT outputs
  wire [2*RDD_SLOT_W-1:0] rcm_slot_r2;
  wire rcm_slot_ok;
  wire rcm_short;
  wire [1:0] cps_old_valid_r3;
  wire [2*RDD_SLOT_W-1:0] cps_old_slot_r3;
  wire [RDD_CKPTS-1:0] cps_ckpt_complete;
  wire cps_live_complete;
  wire [RDD_XLEN-1:0] cps_live_pc;
  wire cps_wr_idle;
  wire cps_rd_valid;
  wire [RDD_PAIR_W-1:0] cps_rd_pair;
  wire [2*RDD_XLEN-1:0] cps_rd_value;
  wire [1:0] cps_rd_sbe;
  wire [1:0] cps_rd_dbe;

  rdd_rcm u_rcm (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(rec_r1),
      .ivl_alloc_r2(alloc_r2),
      .ivl_entry_r2(entry_r2),
      .ivl_close_r2(close_r2),
      .ivl_close_ckpt_r2(close_ckpt_r2),
      .cps_old_valid_r3(cps_old_valid_r3),
      .cps_old_slot_r3(cps_old_slot_r3),
      .ivl_free_valid(free_valid),
      .ivl_free_mask(free_mask),
      .ivl_target_ckpt(target_ckpt),
      .rbk_restore_live(restore_live),
      .cfg_reserve(cfg_reserve),
      .rcm_slot_r2(rcm_slot_r2),
      .rcm_slot_ok(rcm_slot_ok),
      .rcm_short(rcm_short)
  );

  rdd_cps u_cps (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(rec_r1),
      .ivl_alloc_r2(alloc_r2),
      .ivl_entry_r2(entry_r2),
      .ivl_close_r2(close_r2),
      .ivl_close_ckpt_r2(close_ckpt_r2),
      .rcm_slot_r2(rcm_slot_r2),
      .ivl_target_ckpt(target_ckpt),
      .rbk_rd_valid(rd_valid),
      .rbk_rd_pair(rd_pair),
      .rbk_restore_live(restore_live),
      .cps_old_valid_r3(cps_old_valid_r3),
      .cps_old_slot_r3(cps_old_slot_r3),
      .cps_ckpt_complete(cps_ckpt_complete),
      .cps_live_complete(cps_live_complete),
      .cps_live_pc(cps_live_pc),
      .cps_wr_idle(cps_wr_idle),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value(cps_rd_value),
      .cps_rd_sbe(cps_rd_sbe),
      .cps_rd_dbe(cps_rd_dbe)
  );

  // One pool bank on its own. rdd_cps drains the holding registers before a
  // restore read (a_read_when_idle), so a read beside a held write is only
  // reachable on a bank driven directly.
  logic [1:0] bank_new_valid = 2'b00;
  logic [2*RDD_ROW_W-1:0] bank_new_row = '0;
  logic [2*RDD_XLEN-1:0] bank_new_data = '0;
  logic [15:0] bank_new_check = '0;
  logic bank_rd_valid = 1'b0;
  logic [RDD_ROW_W-1:0] bank_rd_row = '0;
  wire [RDD_XLEN-1:0] bank_rd_data;
  wire [7:0] bank_rd_check;
  wire bank_hold_valid;

  rdd_cps_bank u_bank_alone (
      .clk(clk),
      .rst_n(rst_n),
      .new_valid(bank_new_valid),
      .new_row(bank_new_row),
      .new_data(bank_new_data),
      .new_check(bank_new_check),
      .rd_valid(bank_rd_valid),
      .rd_row(bank_rd_row),
      .rd_data_s2(bank_rd_data),
      .rd_check_s2(bank_rd_check),
      .hold_valid(bank_hold_valid),
      .hold_valid_next()
  );

  // Reference model from the entry numbering and map rules

  int m_live_slot[RDD_MAP_ENTRIES];
  bit m_live_wr[RDD_MAP_ENTRIES];
  logic [63:0] m_live_val[RDD_MAP_ENTRIES];
  logic [63:0] m_live_pc;
  int m_ck_slot[RDD_CKPTS][RDD_MAP_ENTRIES];
  bit m_ck_wr[RDD_CKPTS][RDD_MAP_ENTRIES];
  logic [63:0] m_ck_val[RDD_CKPTS][RDD_MAP_ENTRIES];
  logic [63:0] m_ck_pc[RDD_CKPTS];
  int m_ent_epoch[RDD_MAP_ENTRIES];

  // Rows as the maps define them (r2 time) and as the matrix holds them
  bit [RDD_SLOTS-1:0] mref_live;
  bit [RDD_SLOTS-1:0] mref_ck[RDD_CKPTS];
  bit [RDD_SLOTS-1:0] drow_live;
  bit [RDD_SLOTS-1:0] drow_ck[RDD_CKPTS];

  // Interval bookkeeping
  bit ck_used[RDD_CKPTS];
  int tgt;
  bit tgt_valid;
  int pend[$];

  // Delayed r2 event, applied to the matrix view one cycle later
  bit ev_valid;
  bit [RDD_SLOTS-1:0] ev_new[2];
  bit [RDD_SLOTS-1:0] ev_old[2];
  int ev_close;
  int ev_ck;

  // Expected replaced slots and read results
  bit [1:0] exp_old_valid;
  int exp_old_slot[2];
  bit exp_rd_valid[RDD_CPS_RD_LAT];
  int exp_rd_pair[RDD_CPS_RD_LAT];
  logic [127:0] exp_rd_value[RDD_CPS_RD_LAT];
  bit [1:0] exp_rd_check[RDD_CPS_RD_LAT];
  bit [1:0] exp_rd_sbe[RDD_CPS_RD_LAT];
  bit [1:0] exp_rd_dbe[RDD_CPS_RD_LAT];

  // Engine control, set by the sequencer at the falling edge
  int mode;
  bit stop;
  bit req_rollback;
  int rb_state;
  int rb_pair;
  int rb_count;
  bit req_read;
  int req_read_pair;
  bit [1:0] req_sbe;
  bit [1:0] req_dbe;
  bit req_empty_close;
  bit req_match;
  bit req_free_pending;
  int req_free_ck;
  int epoch;

  // Engine state
  logic ready_q;
  logic [2*RDD_REC_W-1:0] rec_q2;
  int fill_next;
  int inflight[RDD_MAP_ENTRIES];
  int stall_run;
  int last_victim;
  int cyc;
  int since_close;
  int skew_lane;

  // Statistics
  int n_alloc;
  int n_double;
  int n_snap[4];
  int n_victim;
  int n_match;
  int n_reads;
  int n_rollback;
  int n_retire_cycles;
  int n_stall_cycles;
  int n_skew_served;
  int n_skew_hi;
  int errors;

  function automatic int slot_bit(input int slot);
    return (slot >> RDD_ROW_W) * RDD_BANK_SLOTS + (slot & ((1 << RDD_ROW_W) - 1));
  endfunction

  function automatic int slot_bank(input int slot);
    return slot >> RDD_ROW_W;
  endfunction

  // Entry of a destination, or -1 for none and x0
  function automatic int entry_of(input int cls, input int idx);
    case (cls)
      RDD_DST_INT: return (idx == 0) ? -1 : idx - 1;
      RDD_DST_FP: return RDD_FP_BASE + idx;
      RDD_DST_CSR: return RDD_CSR_BASE + idx;
      default: return -1;
    endcase
  endfunction

  function automatic void dest_of(input int entry, output int cls, output int idx);
    if (entry < RDD_INT_ENTRIES) begin
      cls = RDD_DST_INT;
      idx = entry + 1;
    end else if (entry < RDD_CSR_BASE) begin
      cls = RDD_DST_FP;
      idx = entry - RDD_FP_BASE;
    end else begin
      cls = RDD_DST_CSR;
      idx = entry - RDD_CSR_BASE;
    end
  endfunction

  function automatic logic [RDD_REC_W-1:0] make_rec(
      input int cls, input int idx, input logic [63:0] value, input logic [63:0] pc);
    logic [RDD_REC_W-1:0] rec;
    rec = '0;
    rec[RDD_REC_VALID_BIT] = 1'b1;
    rec[RDD_REC_DCLS_LSB+:2] = cls[1:0];
    rec[RDD_REC_DIDX_LSB+:5] = idx[4:0];
    rec[RDD_REC_VALUE_LSB+:64] = value;
    rec[RDD_REC_PC_LSB+:64] = pc;
    return rec;
  endfunction

  function automatic int rec_entry(input logic [RDD_REC_W-1:0] rec);
    if (!rec[RDD_REC_VALID_BIT]) return -1;
    return entry_of(int'(rec[RDD_REC_DCLS_LSB+:2]), int'(rec[RDD_REC_DIDX_LSB+:5]));
  endfunction

  function automatic bit [RDD_SLOTS-1:0] onehot(input int slot);
    bit [RDD_SLOTS-1:0] v;
    v = '0;
    if (slot >= 0) v[slot_bit(slot)] = 1'b1;
    return v;
  endfunction

  function automatic bit [RDD_SLOTS-1:0] model_refs();
    bit [RDD_SLOTS-1:0] v;
    v = mref_live;
    for (int k = 0; k < RDD_CKPTS; k++) v |= mref_ck[k];
    return v;
  endfunction

  function automatic bit [RDD_SLOTS-1:0] drow_refs();
    bit [RDD_SLOTS-1:0] v;
    v = drow_live;
    for (int k = 0; k < RDD_CKPTS; k++) v |= drow_ck[k];
    return v;
  endfunction

  function automatic int free_ck();
    for (int k = 0; k < RDD_CKPTS; k++) begin
      if (!ck_used[k]) return k;
    end
    return -1;
  endfunction

  function automatic int count_group(input bit [RDD_SLOTS-1:0] v, input int group);
    int n;
    n = 0;
    for (int i = group * GROUP_SLOTS; i < (group + 1) * GROUP_SLOTS; i++) n += int'(v[i]);
    return n;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("tb_rcm: %s (cycle %0d)", msg, cyc);
    if (errors > 10) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endtask

  function automatic int group_queued(input int group);
    return int'(u_rcm.rdd_rcm_queue_cnt[(2*group)*QCNT_W+:QCNT_W]) +
        int'(u_rcm.rdd_rcm_queue_cnt[(2*group+1)*QCNT_W+:QCNT_W]);
  endfunction

  task automatic model_reset();
    for (int e = 0; e < RDD_MAP_ENTRIES; e++) begin
      m_live_wr[e] = 1'b0;
      m_live_slot[e] = -1;
      m_ent_epoch[e] = -1;
      inflight[e] = 0;
      for (int k = 0; k < RDD_CKPTS; k++) m_ck_wr[k][e] = 1'b0;
    end
    m_live_pc = '0;
    for (int k = 0; k < RDD_CKPTS; k++) begin
      m_ck_pc[k] = '0;
      mref_ck[k] = '0;
      drow_ck[k] = '0;
      ck_used[k] = 1'b0;
    end
    mref_live = '0;
    drow_live = '0;
    tgt = 0;
    tgt_valid = 1'b0;
    pend.delete();
    ev_valid = 1'b0;
    exp_old_valid = 2'b00;
    for (int s = 0; s < RDD_CPS_RD_LAT; s++) exp_rd_valid[s] = 1'b0;
  endtask

  // Per-cycle checks against the model

  task automatic check_cycle();
    bit [RDD_SLOTS-1:0] refs;
    int slot[2];

    // Slots handed out in r2
    refs = model_refs();
    for (int lane = 0; lane < 2; lane++) begin
      slot[lane] = int'(rcm_slot_r2[lane*RDD_SLOT_W+:RDD_SLOT_W]);
      if (alloc_r2[lane]) begin
        if ((slot[lane] & ((1 << RDD_ROW_W) - 1)) >= RDD_BANK_SLOTS)
          fail($sformatf("lane %0d slot %0h has no row", lane, slot[lane]));
        else if (refs[slot_bit(slot[lane])])
          fail($sformatf(
               "lane %0d got referenced slot %0h (live %0b ckpt %0b%0b%0b%0b%0b)",
               lane,
               slot[lane],
               mref_live[slot_bit(
                   slot[lane]
               )],
               mref_ck[4][slot_bit(
                   slot[lane]
               )],
               mref_ck[3][slot_bit(
                   slot[lane]
               )],
               mref_ck[2][slot_bit(
                   slot[lane]
               )],
               mref_ck[1][slot_bit(
                   slot[lane]
               )],
               mref_ck[0][slot_bit(
                   slot[lane]
               )]
               ));
        if ((slot_bank(slot[lane]) >> 1) != (entry_r2[lane*RDD_ENTRY_W] ? 1 : 0))
          fail($sformatf("lane %0d slot %0h in the wrong group", lane, slot[lane]));
      end
    end
    if (alloc_r2 == 2'b11 && slot[0] == slot[1]) fail("both lanes got one slot");

    // Replaced slots
    for (int lane = 0; lane < 2; lane++) begin
      if (cps_old_valid_r3[lane] != exp_old_valid[lane])
        fail($sformatf(
             "lane %0d old valid %0b, expected %0b",
             lane,
             cps_old_valid_r3[lane],
             exp_old_valid[lane]
             ));
      else if (exp_old_valid[lane] &&
               int'(cps_old_slot_r3[lane*RDD_SLOT_W+:RDD_SLOT_W]) != exp_old_slot[lane])
        fail($sformatf(
             "lane %0d old slot %0h, expected %0h",
             lane,
             cps_old_slot_r3[lane*RDD_SLOT_W+:RDD_SLOT_W],
             exp_old_slot[lane]
             ));
    end

    // Matrix rows against the maps
    if (u_rcm.rdd_rcm_live_row != drow_live) fail("live row differs from the live map");
    for (int k = 0; k < RDD_CKPTS; k++) begin
      if (u_rcm.rdd_rcm_ckpt_rows[k*RDD_SLOTS+:RDD_SLOTS] != drow_ck[k])
        fail($sformatf("checkpoint row %0d differs from its map", k));
    end
    if ((u_rcm.rdd_rcm_alloc_row & drow_refs()) != '0)
      fail("allocation row holds a referenced slot");

    // Completeness and PC
    for (int k = 0; k < RDD_CKPTS; k++) begin
      bit all;
      all = 1'b1;
      for (int e = 0; e < RDD_MAP_ENTRIES; e++) all &= m_ck_wr[k][e];
      if (ck_used[k] && cps_ckpt_complete[k] != all)
        fail($sformatf("checkpoint %0d complete %0b, expected %0b", k, cps_ckpt_complete[k], all));
    end
    begin
      bit all;
      all = 1'b1;
      for (int e = 0; e < RDD_MAP_ENTRIES; e++) all &= m_live_wr[e];
      if (cps_live_complete != all) fail("live complete differs");
    end
    if (cps_live_pc != m_live_pc)
      fail($sformatf("live PC %0h, expected %0h", cps_live_pc, m_live_pc));

    // Restore reads at their exact latency
    if (cps_rd_valid != exp_rd_valid[RDD_CPS_RD_LAT-1]) begin
      fail($sformatf("read valid %0b, expected %0b", cps_rd_valid, exp_rd_valid[RDD_CPS_RD_LAT-1]));
    end else if (cps_rd_valid) begin
      int s;
      s = RDD_CPS_RD_LAT - 1;
      n_reads++;
      if (int'(cps_rd_pair) != exp_rd_pair[s])
        fail($sformatf("read pair %0d, expected %0d", cps_rd_pair, exp_rd_pair[s]));
      for (int lane = 0; lane < 2; lane++) begin
        if (exp_rd_check[s][lane] && !exp_rd_dbe[s][lane] &&
            cps_rd_value[lane*64+:64] !== exp_rd_value[s][lane*64+:64])
          fail($sformatf(
               "pair %0d lane %0d read %0h, expected %0h",
               exp_rd_pair[s],
               lane,
               cps_rd_value[lane*64+:64],
               exp_rd_value[s][lane*64+:64]
               ));
        if (cps_rd_sbe[lane] != exp_rd_sbe[s][lane] || cps_rd_dbe[lane] != exp_rd_dbe[s][lane])
          fail($sformatf(
               "pair %0d lane %0d flags sbe %0b dbe %0b, expected %0b %0b",
               exp_rd_pair[s],
               lane,
               cps_rd_sbe[lane],
               cps_rd_dbe[lane],
               exp_rd_sbe[s][lane],
               exp_rd_dbe[s][lane]
               ));
      end
    end
  endtask

  // Model update for this cycle's r2 event, frees and restore

  task automatic model_update();
    int e[2];
    int slot[2];
    int old[2];
    bit [1:0] oldv;
    logic [63:0] val[2];
    logic [63:0] pc[2];
    bit [1:0] valid;
    bit [RDD_SLOTS-1:0] after0;
    bit [RDD_SLOTS-1:0] live_before;

    // Matrix view: last cycle's r3 event first, then this cycle's frees
    if (ev_valid) begin
      live_before = drow_live;
      after0 = (drow_live | ev_new[0]) & ~ev_old[0];
      drow_live = (after0 | ev_new[1]) & ~ev_old[1];
      case (ev_close)
        RDD_CLOSE_L0: drow_ck[ev_ck] = after0;
        RDD_CLOSE_L1: drow_ck[ev_ck] = drow_live;
        RDD_CLOSE_EMPTY: drow_ck[ev_ck] = live_before;
        default: ;
      endcase
    end
    if (free_valid) begin
      for (int k = 0; k < RDD_CKPTS; k++) begin
        if (free_mask[k]) begin
          drow_ck[k] = '0;
          mref_ck[k] = '0;
        end
      end
    end

    // Map view of r2
    for (int lane = 0; lane < 2; lane++) begin
      valid[lane] = rec_q2[lane*RDD_REC_W+RDD_REC_VALID_BIT];
      val[lane] = rec_q2[lane*RDD_REC_W+RDD_REC_VALUE_LSB+:64];
      pc[lane] = rec_q2[lane*RDD_REC_W+RDD_REC_PC_LSB+:64];
      e[lane] = int'(entry_r2[lane*RDD_ENTRY_W+:RDD_ENTRY_W]);
      slot[lane] = int'(rcm_slot_r2[lane*RDD_SLOT_W+:RDD_SLOT_W]);
      if (valid[lane] && rec_entry(rec_q2[lane*RDD_REC_W+:RDD_REC_W]) >= 0)
        inflight[rec_entry(rec_q2[lane*RDD_REC_W+:RDD_REC_W])]--;
    end
    ev_valid = 1'b1;
    ev_close = int'(close_r2);
    ev_ck = int'(close_ckpt_r2);
    oldv = 2'b00;
    for (int lane = 0; lane < 2; lane++) begin
      ev_new[lane] = '0;
      ev_old[lane] = '0;
      old[lane] = -1;
      if (alloc_r2[lane]) begin
        n_alloc++;
        if (m_live_wr[e[lane]]) begin
          oldv[lane] = 1'b1;
          old[lane] = m_live_slot[e[lane]];
          ev_old[lane] = onehot(old[lane]);
        end
        ev_new[lane] = onehot(slot[lane]);
        m_live_wr[e[lane]] = 1'b1;
        m_live_slot[e[lane]] = slot[lane];
        m_live_val[e[lane]] = val[lane];
        m_ent_epoch[e[lane]] = epoch;
      end
      if (valid[lane]) m_live_pc = pc[lane];
      if (lane == 0 && close_r2 == RDD_CLOSE_L0) take_snapshot(int'(close_ckpt_r2), pc[0]);
    end
    if (alloc_r2 == 2'b11) n_double++;
    if (close_r2 == RDD_CLOSE_L1) take_snapshot(int'(close_ckpt_r2), pc[1]);
    if (close_r2 == RDD_CLOSE_EMPTY) take_snapshot(int'(close_ckpt_r2), m_live_pc);
    n_snap[close_r2]++;
    mref_live = '0;
    for (int i = 0; i < RDD_MAP_ENTRIES; i++) begin
      if (m_live_wr[i]) mref_live |= onehot(m_live_slot[i]);
    end
    exp_old_valid   = oldv;
    exp_old_slot[0] = old[0];
    exp_old_slot[1] = old[1];

    // Restore of the live map from the target
    if (restore_live) begin
      for (int i = 0; i < RDD_MAP_ENTRIES; i++) begin
        m_live_wr[i]   = m_ck_wr[tgt][i];
        m_live_slot[i] = m_ck_slot[tgt][i];
        m_live_val[i]  = m_ck_val[tgt][i];
      end
      m_live_pc = m_ck_pc[tgt];
      mref_live = mref_ck[tgt];
      drow_live = drow_ck[tgt];
    end
  endtask

  task automatic take_snapshot(input int k, input logic [63:0] pc);
    mref_ck[k] = '0;
    for (int i = 0; i < RDD_MAP_ENTRIES; i++) begin
      m_ck_wr[k][i]   = m_live_wr[i];
      m_ck_slot[k][i] = m_live_slot[i];
      m_ck_val[k][i]  = m_live_val[i];
      if (m_live_wr[i]) mref_ck[k] |= onehot(m_live_slot[i]);
    end
    m_ck_pc[k] = pc;
  endtask

  // Stimulus engine, one step per rising edge

  function automatic logic [RDD_REC_W-1:0] random_rec(output int entry);
    int cls;
    int idx;
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 15) begin
      cls = RDD_DST_NONE;
      idx = 0;
    end else if (pick < 60) begin
      cls = RDD_DST_INT;
      idx = $urandom_range(0, 31);
    end else if (pick < 85) begin
      cls = RDD_DST_FP;
      idx = $urandom_range(0, 31);
    end else begin
      cls = RDD_DST_CSR;
      idx = $urandom_range(0, 31);
    end
    entry = entry_of(cls, idx);
    return make_rec(cls, idx, {$urandom, $urandom}, {$urandom, $urandom});
  endfunction

  function automatic logic [RDD_REC_W-1:0] entry_rec(input int entry);
    int cls;
    int idx;
    dest_of(entry, cls, idx);
    return make_rec(cls, idx, {$urandom, $urandom}, {$urandom, $urandom});
  endfunction

  // Even entry that still needs a bank-0 slot of this epoch
  function automatic bit skew_needs(input int e);
    return !(m_live_wr[e] && slot_bank(m_live_slot[e]) == 0 && m_ent_epoch[e] == epoch);
  endfunction

  function automatic int skew_pick(input bit needed, input int avoid);
    // Only entries that need a slot are paired, so every pair gains one
    int start;
    int e;
    start = $urandom_range(0, RDD_MAP_ENTRIES / 2);
    for (int i = 0; i <= RDD_MAP_ENTRIES / 2; i++) begin
      e = 2 * ((start + i) % (RDD_MAP_ENTRIES / 2 + 1));
      if (e < RDD_MAP_ENTRIES && e != avoid && inflight[e] == 0 && skew_needs(e) == needed)
        return e;
    end
    return -1;
  endfunction

  task automatic engine_step();
    logic [RDD_REC_W-1:0] rec[2];
    int e[2];
    bit retire;
    int r1_e[2];
    bit [1:0] r1_v;
    int close;
    int ck;
    bit [RDD_CKPTS-1:0] fmask;
    bit victim_done;
    bit [1:0] alloc;
    bit busy;

    fmask = '0;
    victim_done = 1'b0;
    busy = (mode != MODE_RANDOM) || stop || (rb_state != RB_IDLE);

    // Retirement in this cycle, seen in r1 next cycle
    rec[0] = '0;
    rec[1] = '0;
    e[0] = -1;
    e[1] = -1;
    retire = ready_q && !stop && (mode != MODE_OFF);
    if (retire) begin
      case (mode)
        MODE_RANDOM: begin
          if ($urandom_range(0, 99) < 90) begin
            rec[0] = random_rec(e[0]);
            if ($urandom_range(0, 99) < 85) rec[1] = random_rec(e[1]);
          end
        end
        MODE_SKEW: begin
          int first;
          int second;
          first = skew_pick(1'b1, -1);
          if (first >= 0) begin
            second = skew_pick(1'b1, first);
            if (second >= 0) begin
              skew_lane = !skew_lane;
              e[skew_lane] = first;
              e[!skew_lane] = second;
              rec[0] = entry_rec(e[0]);
              rec[1] = entry_rec(e[1]);
            end
          end
        end
        MODE_PAIRS0: begin
          e[0] = 2 * $urandom_range(0, RDD_MAP_ENTRIES / 2);
          do e[1] = 2 * $urandom_range(0, RDD_MAP_ENTRIES / 2); while (e[1] == e[0]);
          rec[0] = entry_rec(e[0]);
          rec[1] = entry_rec(e[1]);
        end
        MODE_FILL: begin
          if (fill_next < RDD_MAP_ENTRIES) begin
            e[0]   = fill_next;
            rec[0] = entry_rec(fill_next);
            if (fill_next + 1 < RDD_MAP_ENTRIES) begin
              e[1]   = fill_next + 1;
              rec[1] = entry_rec(fill_next + 1);
            end
            fill_next += 2;
          end
        end
        default: ;
      endcase
      n_retire_cycles++;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (rec[lane][RDD_REC_VALID_BIT] && e[lane] >= 0) inflight[e[lane]]++;
    end
    if (!ready_q && !stop && mode != MODE_OFF) n_stall_cycles++;
    rec_r1 <= {rec[1], rec[0]};
    rec_q2 <= rec_r1;

    // Interval decisions for the r1 records
    for (int lane = 0; lane < 2; lane++) begin
      r1_v[lane] = rec_r1[lane*RDD_REC_W+RDD_REC_VALID_BIT];
      r1_e[lane] = rec_entry(rec_r1[lane*RDD_REC_W+:RDD_REC_W]);
    end
    close = RDD_CLOSE_NONE;
    if (r1_v[0]) since_close++;
    if (r1_v[1]) since_close++;
    if (req_empty_close && r1_v == 2'b00) begin
      close = RDD_CLOSE_EMPTY;
      req_empty_close = 1'b0;
    end else if (!busy && r1_v != 2'b00 && $urandom_range(0, 99) < 4) begin
      close = (r1_v[1] && $urandom_range(0, 1)) ? RDD_CLOSE_L1 : RDD_CLOSE_L0;
    end else if (!busy && r1_v == 2'b00 && $urandom_range(0, 99) < 2) begin
      close = RDD_CLOSE_EMPTY;
    end else if (!busy && stall_run > 40 && pend.size() == 0 && r1_v == 2'b00) begin
      close = RDD_CLOSE_EMPTY;
    end
    alloc[1] = (r1_e[1] >= 0);
    alloc[0] = (r1_e[0] >= 0) && !(r1_e[0] == r1_e[1] && close != RDD_CLOSE_L0);
    ck = 0;
    if (close != RDD_CLOSE_NONE) begin
      ck = free_ck();
      if (ck < 0) begin
        ck = pend.pop_front();
        fmask[ck] = 1'b1;
        victim_done = 1'b1;
        n_victim++;
      end
      ck_used[ck] = 1'b1;
      pend.push_back(ck);
      since_close = 0;
    end
    alloc_r2 <= alloc;
    entry_r2 <= {RDD_ENTRY_W'(r1_e[1] < 0 ? 0 : r1_e[1]), RDD_ENTRY_W'(r1_e[0] < 0 ? 0 : r1_e[0])};
    close_r2 <= close[1:0];
    close_ckpt_r2 <= RDD_CKPT_W'(ck);

    // Target moves and victims
    if (!victim_done && pend.size() > 0 && close == RDD_CLOSE_NONE) begin
      bit do_match;
      bit do_victim;
      do_match  = req_match || (!busy && $urandom_range(0, 99) < 3) || (!busy && stall_run > 40);
      do_victim = req_free_pending || (!busy && rcm_short && (cyc - last_victim) > RDD_RCM_SETTLE);
      if (do_match) begin
        if (tgt_valid) begin
          fmask[tgt]   = 1'b1;
          ck_used[tgt] = 1'b0;
        end
        tgt = pend.pop_front();
        tgt_valid = 1'b1;
        n_match++;
        req_match = 1'b0;
      end else if (do_victim) begin
        int v;
        v = pend.pop_front();
        fmask[v] = 1'b1;
        ck_used[v] = 1'b0;
        last_victim = cyc;
        n_victim++;
        req_free_pending = 1'b0;
      end
    end
    if (victim_done) begin
      // The dropped checkpoint's index is reused by this close
      ck_used[ck] = 1'b1;
    end

    // Rollback sequence
    rd_valid <= 1'b0;
    restore_live <= 1'b0;
    case (rb_state)
      RB_IDLE: begin
        if (req_rollback) begin
          stop = 1'b1;
          rb_state = RB_DRAIN;
          rb_count = 0;
        end
      end
      RB_DRAIN: begin
        if (rec_r1 == '0 && alloc_r2 == 2'b00 && close_r2 == RDD_CLOSE_NONE && cps_wr_idle &&
            !ready_q)
          rb_count++;
        else rb_count = 0;
        if (rb_count >= 4) rb_state = RB_DISCARD;
      end
      RB_DISCARD: begin
        while (pend.size() > 0) begin
          int v;
          v = pend.pop_front();
          fmask[v] = 1'b1;
          ck_used[v] = 1'b0;
        end
        rb_state = RB_READ;
        rb_pair  = 0;
      end
      RB_READ: begin
        rd_valid <= 1'b1;
        rd_pair  <= RDD_PAIR_W'(rb_pair);
        rb_pair++;
        if (rb_pair == RDD_PAIRS) begin
          rb_state = RB_WAIT;
          rb_count = 0;
        end
      end
      RB_WAIT: begin
        rb_count++;
        if (rb_count > RDD_CPS_RD_LAT + 1) rb_state = RB_RESTORE;
      end
      RB_RESTORE: begin
        restore_live <= 1'b1;
        rb_state = RB_IDLE;
        req_rollback = 1'b0;
        n_rollback++;
        stop = 1'b0;
      end
      default: ;
    endcase
    if (rb_state == RB_IDLE && req_read) begin
      rd_valid <= 1'b1;
      rd_pair  <= RDD_PAIR_W'(req_read_pair);
      req_read = 1'b0;
    end

    free_valid <= (fmask != '0);
    free_mask <= fmask;
    target_ckpt <= RDD_CKPT_W'(tgt);
    ready_q <= rcm_slot_ok && !stop;
    stall_run = rcm_slot_ok ? 0 : stall_run + 1;
  endtask

  // Expected read result for the request driven this cycle
  task automatic shift_reads();
    for (int s = RDD_CPS_RD_LAT - 1; s > 0; s--) begin
      exp_rd_valid[s] = exp_rd_valid[s-1];
      exp_rd_pair[s]  = exp_rd_pair[s-1];
      exp_rd_value[s] = exp_rd_value[s-1];
      exp_rd_check[s] = exp_rd_check[s-1];
      exp_rd_sbe[s]   = exp_rd_sbe[s-1];
      exp_rd_dbe[s]   = exp_rd_dbe[s-1];
    end
    exp_rd_valid[0] = rd_valid;
    if (rd_valid) begin
      int p;
      p = int'(rd_pair);
      exp_rd_pair[0] = p;
      exp_rd_check[0] = 2'b00;
      exp_rd_value[0] = '0;
      exp_rd_sbe[0] = req_sbe;
      exp_rd_dbe[0] = req_dbe;
      if (m_ck_wr[tgt][2*p]) begin
        exp_rd_check[0][0] = 1'b1;
        exp_rd_value[0][63:0] = m_ck_val[tgt][2*p];
      end
      if (2 * p + 1 == RDD_PC_ENTRY) begin
        exp_rd_check[0][1] = 1'b1;
        exp_rd_value[0][127:64] = m_ck_pc[tgt];
      end else if (m_ck_wr[tgt][2*p+1]) begin
        exp_rd_check[0][1] = 1'b1;
        exp_rd_value[0][127:64] = m_ck_val[tgt][2*p+1];
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_r1 <= '0;
      rec_q2 <= '0;
      alloc_r2 <= 2'b00;
      entry_r2 <= '0;
      close_r2 <= RDD_CLOSE_NONE;
      close_ckpt_r2 <= '0;
      free_valid <= 1'b0;
      free_mask <= '0;
      target_ckpt <= '0;
      restore_live <= 1'b0;
      rd_valid <= 1'b0;
      rd_pair <= '0;
      ready_q <= 1'b0;
      model_reset();
      stall_run = 0;
      last_victim = 0;
      since_close = 0;
      rb_state = RB_IDLE;
    end else begin
      cyc++;
      check_cycle();
      shift_reads();
      model_update();
      engine_step();
    end
  end

  // Sequencer

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic quiesce();
    stop = 1'b1;
    do wait_cycles(1); while (!(rec_r1 == '0 && alloc_r2 == 2'b00 && cps_wr_idle && !ready_q));
    wait_cycles(12);
  endtask

  task automatic do_rollback();
    if (!tgt_valid) begin
      req_match = 1'b1;
      wait_cycles(2);
    end
    req_rollback = 1'b1;
    do wait_cycles(1); while (req_rollback);
    wait_cycles(2);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // Hierarchical access to the pool for planting errors
  task automatic flip_data(input int slot, input logic [63:0] mask);
    int row;
    row = slot & ((1 << RDD_ROW_W) - 1);
    case (slot_bank(
        slot
    ))
      0: u_cps.u_pool.g_bank[0].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= mask;
      1: u_cps.u_pool.g_bank[1].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= mask;
      2: u_cps.u_pool.g_bank[2].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= mask;
      default:
      u_cps.u_pool.g_bank[3].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row] ^= mask;
    endcase
  endtask

  task automatic flip_check(input int slot, input logic [7:0] mask);
    int row;
    row = slot & ((1 << RDD_ROW_W) - 1);
    case (slot_bank(
        slot
    ))
      0: u_cps.u_pool.g_bank[0].u_bank.rdd_cps_check_q[row] ^= mask;
      1: u_cps.u_pool.g_bank[1].u_bank.rdd_cps_check_q[row] ^= mask;
      2: u_cps.u_pool.g_bank[2].u_bank.rdd_cps_check_q[row] ^= mask;
      default: u_cps.u_pool.g_bank[3].u_bank.rdd_cps_check_q[row] ^= mask;
    endcase
  endtask

  task automatic read_pair(input int p, input bit [1:0] sbe, input bit [1:0] dbe);
    int count_before;
    req_sbe = sbe;
    req_dbe = dbe;
    req_read_pair = p;
    req_read = 1'b1;
    count_before = n_reads;
    wait_cycles(RDD_CPS_RD_LAT + 2);
    if (n_reads != count_before + 1) fail($sformatf("read of pair %0d did not complete", p));
    req_sbe = 2'b00;
    req_dbe = 2'b00;
  endtask

  // Free count of the short test, from the referenced slots alone
  function automatic int short_free(input bit [RDD_SLOTS-1:0] refs, input int group);
    int count;
    count = GROUP_SLOTS - count_group(refs, group) - SHORT_QUEUE_SLOTS;
    return (count < 0) ? 0 : count;
  endfunction

  // Leak check: every slot is referenced, queued or free, and the free
  // count seen through rcm_short matches
  task automatic check_no_leak(input string where);
    bit [RDD_SLOTS-1:0] refs;
    int exp_free[2];
    int seen_free[2];
    int min_free;
    refs = drow_refs();
    for (int g = 0; g < 2; g++) begin
      exp_free[g]  = GROUP_SLOTS - count_group(refs, g) - group_queued(g);
      seen_free[g] = 0;
      for (int i = g * GROUP_SLOTS; i < (g + 1) * GROUP_SLOTS; i++) begin
        bit used;
        used = u_rcm.rdd_rcm_live_row[i] | u_rcm.rdd_rcm_alloc_row[i];
        for (int k = 0; k < RDD_CKPTS; k++) used |= u_rcm.rdd_rcm_ckpt_rows[k*RDD_SLOTS+i];
        seen_free[g] += int'(!used);
      end
      if (seen_free[g] != exp_free[g])
        fail($sformatf(
             "%s: group %0d has %0d free columns, expected %0d", where, g, seen_free[g], exp_free[g]
             ));
      if (count_group(u_rcm.rdd_rcm_alloc_row, g) != group_queued(g))
        fail($sformatf(
             "%s: group %0d allocation row holds %0d slots, queues hold %0d",
             where,
             g,
             count_group(
                 u_rcm.rdd_rcm_alloc_row, g
             ),
             group_queued(
                 g
             )
             ));
    end
    min_free = short_free(refs, 0);
    if (short_free(refs, 1) < min_free) min_free = short_free(refs, 1);
    if (min_free < 255) begin
      cfg_reserve = 8'(min_free + 1);
      wait_cycles(2);
      if (!rcm_short) fail($sformatf("%s: rcm_short low with reserve %0d", where, min_free + 1));
      cfg_reserve = 8'(min_free);
      wait_cycles(2);
      if (rcm_short) fail($sformatf("%s: rcm_short high with reserve %0d", where, min_free));
    end
    $display("tb_rcm: %s free %0d/%0d, referenced %0d/%0d, queued %0d/%0d", where, exp_free[0],
             exp_free[1], count_group(refs, 0), count_group(refs, 1), group_queued(0),
             group_queued(1));
  endtask

  task automatic run_random(input int n);
    mode = MODE_RANDOM;
    stop = 1'b0;
    wait_cycles(n);
  endtask

  // rcm_short must follow a free exactly RDD_RCM_SETTLE cycles later
  task automatic test_short_timing();
    int victim;
    bit [RDD_SLOTS-1:0] refs;
    int count_before[2];
    int count_after[2];
    int reserve;

    // Pending checkpoint with slots of its own in both groups
    quiesce();
    mode = MODE_FILL;
    fill_next = 0;
    stop = 1'b0;
    do wait_cycles(1); while (fill_next < RDD_MAP_ENTRIES);
    quiesce();
    req_empty_close = 1'b1;
    wait_cycles(4);
    victim = pend[pend.size()-1];
    mode = MODE_FILL;
    fill_next = 0;
    stop = 1'b0;
    do wait_cycles(1); while (fill_next < RDD_MAP_ENTRIES);
    quiesce();
    mode = MODE_OFF;

    refs = drow_refs();
    for (int g = 0; g < 2; g++) count_before[g] = short_free(refs, g);
    refs = drow_live;
    for (int k = 0; k < RDD_CKPTS; k++) if (k != victim) refs |= drow_ck[k];
    for (int g = 0; g < 2; g++) count_after[g] = short_free(refs, g);
    reserve = (count_before[0] < count_before[1]) ? count_before[0] + 1 : count_before[1] + 1;
    if (count_after[0] < reserve || count_after[1] < reserve)
      fail($sformatf(
           "short timing setup: free %0d/%0d before, %0d/%0d after",
           count_before[0],
           count_before[1],
           count_after[0],
           count_after[1]
           ));
    cfg_reserve = 8'(reserve);
    wait_cycles(3);
    if (!rcm_short) fail("rcm_short low count_before the free");

    // Drop the checkpoint at cycle n and watch n+1 .. n+RDD_RCM_SETTLE
    while (pend[0] != victim) begin
      req_free_pending = 1'b1;
      do wait_cycles(1); while (req_free_pending);
    end
    req_free_pending = 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (!free_valid || !free_mask[victim]) fail("short timing: free not driven");
    for (int d = 1; d <= RDD_RCM_SETTLE; d++) begin
      @(negedge clk);
      if (rcm_short != (d < RDD_RCM_SETTLE))
        fail($sformatf("rcm_short %0b at %0d cycles count_after the free", rcm_short, d));
    end
    $display("tb_rcm: rcm_short fell %0d cycles after the free", RDD_RCM_SETTLE);
    cfg_reserve = 8'(RDD_RESERVE_RESET);
  endtask

  // Plant single and double errors in the target's slots
  task automatic test_secded();
    int p;
    int slot_even;
    int slot_odd;
    quiesce();
    mode = MODE_OFF;
    if (!tgt_valid) begin
      fail("secded: no target");
      return;
    end
    p = -1;
    for (int q = 0; q < RDD_PAIRS - 1; q++) begin
      if (m_ck_wr[tgt][2*q] && m_ck_wr[tgt][2*q+1]) begin
        p = q;
        break;
      end
    end
    if (p < 0) begin
      fail("secded: target has no written pair");
      return;
    end
    slot_even = m_ck_slot[tgt][2*p];
    slot_odd  = m_ck_slot[tgt][2*p+1];

    read_pair(p, 2'b00, 2'b00);
    for (int b = 0; b < 64; b += 9) begin
      flip_data(slot_even, 64'd1 << b);
      read_pair(p, 2'b01, 2'b00);
      flip_data(slot_even, 64'd1 << b);
      flip_data(slot_odd, 64'd1 << (63 - b));
      read_pair(p, 2'b10, 2'b00);
      flip_data(slot_odd, 64'd1 << (63 - b));
    end
    for (int b = 0; b < 8; b++) begin
      flip_check(slot_even, 8'd1 << b);
      read_pair(p, 2'b01, 2'b00);
      flip_check(slot_even, 8'd1 << b);
    end
    flip_data(slot_even, 64'h0000_0100_0000_0001);
    flip_data(slot_odd, 64'h8000_0000_0000_0002);
    read_pair(p, 2'b00, 2'b11);
    flip_data(slot_even, 64'h0000_0100_0000_0001);
    flip_data(slot_odd, 64'h8000_0000_0000_0002);
    flip_data(slot_even, 64'h0000_0000_0000_0010);
    flip_check(slot_even, 8'h40);
    read_pair(p, 2'b00, 2'b01);
    flip_data(slot_even, 64'h0000_0000_0000_0010);
    flip_check(slot_even, 8'h40);
    read_pair(p, 2'b00, 2'b00);
    $display("tb_rcm: SECDED correction and detection checked on pair %0d", p);
  endtask

  function automatic int bank0_refs();
    bit [RDD_SLOTS-1:0] refs;
    int n;
    refs = model_refs();
    n = 0;
    for (int i = 0; i < RDD_BANK_SLOTS; i++) n += int'(refs[i]);
    return n;
  endfunction

  // Bank skew: one bank of a group full, same-parity pairs still served
  task automatic test_bank_skew();
    int pinned;
    int start;
    bit [RDD_SLOTS-1:0] refs;

    reset_dut();
    cfg_reserve = 8'd0;
    epoch = 1;
    skew_lane = 0;
    // Each round fills the live map with fresh bank-0 slots as far as pairs
    // allow (a pair always splits across the banks, so one entry may be
    // left over), then pins them with a snapshot.
    pinned = 0;
    for (int round = 0; round < 4 && pinned < RDD_BANK_SLOTS; round++) begin
      mode  = MODE_SKEW;
      stop  = 1'b0;
      start = cyc;
      do begin
        int needs;
        wait_cycles(1);
        needs = 0;
        for (int e = 0; e < RDD_MAP_ENTRIES; e += 2) needs += int'(skew_needs(e));
        pinned = bank0_refs();
        if (needs <= 1 || pinned >= RDD_BANK_SLOTS) break;
      end while (cyc - start < 4000);
      if (cyc - start >= 4000) fail($sformatf("bank skew: round %0d did not converge", round));
      quiesce();
      req_empty_close = 1'b1;
      wait_cycles(4);
      if (round == 0) begin
        req_match = 1'b1;
        wait_cycles(3);
      end
      epoch++;
      pinned = bank0_refs();
    end

    refs = drow_refs();
    $display("tb_rcm: bank skew pinned %0d slots in bank 0, bank 1 holds %0d", pinned, count_group(
             refs, 0) - pinned);
    if (pinned != RDD_BANK_SLOTS) fail($sformatf("bank skew: %0d slots pinned in bank 0", pinned));

    // Same-parity pairs now come from bank 1 alone
    n_skew_served = 0;
    n_skew_hi = 0;
    mode = MODE_PAIRS0;
    stop = 1'b0;
    start = cyc;
    while (n_skew_served < 80 && cyc - start < 400) wait_cycles(1);
    stop = 1'b1;
    $display("tb_rcm: bank skew served %0d slots in %0d cycles, %0d from bank 1", n_skew_served,
             cyc - start, n_skew_hi);
    if (n_skew_served < 80) fail("bank skew: same-parity pairs were not served");
    if (n_skew_hi != n_skew_served) fail("bank skew: a slot came from the full bank");
    quiesce();
    check_no_leak("bank skew");
    do_rollback();
    mode = MODE_OFF;
  endtask

  // Count what the skew phase hands out
  always @(posedge clk) begin
    if (rst_n && mode == MODE_PAIRS0) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_r2[lane]) begin
          n_skew_served++;
          if (slot_bank(int'(rcm_slot_r2[lane*RDD_SLOT_W+:RDD_SLOT_W])) == 1) n_skew_hi++;
        end
      end
    end
  end

  // Bank alone: random reads and writes against the last value written to each
  // row. New writes are limited so that the holding register never overflows:
  // one beside a held write or a read, none beside both.
  task automatic test_bank_hold();
    logic [63:0] data_model[BANK_TEST_ROWS];
    logic [7:0] check_model[BANK_TEST_ROWS];
    bit hold_model;
    int hold_row_model;
    bit read_due;
    logic [63:0] exp_data;
    logic [7:0] exp_check;
    int n_other_row;
    int n_held_row;

    hold_model = 1'b0;
    hold_row_model = 0;
    read_due = 1'b0;
    n_other_row = 0;
    n_held_row = 0;
    for (int step = 0; step < BANK_TEST_ROWS + BANK_TEST_CYCLES; step++) begin
      bit read;
      int writes;
      int lane_first;
      int rows[2];
      bit [1:0] valid;

      @(negedge clk);

      // Result of the read one cycle ago
      if (read_due && (bank_rd_data !== exp_data || bank_rd_check !== exp_check))
        fail($sformatf(
             "bank alone: read returned %h/%h, expected %h/%h",
             bank_rd_data,
             bank_rd_check,
             exp_data,
             exp_check
             ));
      if (bank_hold_valid !== hold_model)
        fail($sformatf("bank alone: hold_valid %0b, expected %0b", bank_hold_valid, hold_model));

      // Every row is written once before the first read
      if (step < BANK_TEST_ROWS) begin
        read = 1'b0;
        writes = 1;
        lane_first = 0;
        rows[0] = step;
        rows[1] = 0;
      end else begin
        read = $urandom_range(0, 1);
        writes = $urandom_range(0, (read ? 0 : 1) + (hold_model ? 0 : 1));
        lane_first = $urandom_range(0, 1);
        rows[0] = $urandom_range(0, BANK_TEST_ROWS - 1);
        rows[1] = (rows[0] + $urandom_range(1, BANK_TEST_ROWS - 1)) % BANK_TEST_ROWS;
      end
      valid = (writes == 2) ? 2'b11 : (writes == 1) ? 2'b01 << lane_first : 2'b00;

      bank_rd_valid = read;
      bank_rd_row = RDD_ROW_W'($urandom_range(0, BANK_TEST_ROWS - 1));
      bank_new_valid = valid;
      for (int lane = 0; lane < 2; lane++) begin
        bank_new_row[lane*RDD_ROW_W+:RDD_ROW_W] = RDD_ROW_W'(rows[lane]);
        bank_new_data[lane*RDD_XLEN+:RDD_XLEN] = {$urandom, $urandom};
        bank_new_check[lane*8+:8] = 8'($urandom);
      end

      // A read sees the rows as they were before this cycle's writes
      read_due = read;
      if (read) begin
        exp_data  = data_model[bank_rd_row];
        exp_check = check_model[bank_rd_row];
        if (hold_model && hold_row_model == int'(bank_rd_row)) n_held_row++;
        else if (hold_model) n_other_row++;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (valid[lane]) begin
          data_model[rows[lane]]  = bank_new_data[lane*RDD_XLEN+:RDD_XLEN];
          check_model[rows[lane]] = bank_new_check[lane*8+:8];
        end
      end

      // Port order: read, then the held write, then the older new write
      if (read || hold_model) begin
        if (valid != 2'b00) hold_row_model = valid[0] ? rows[0] : rows[1];
        hold_model = (valid != 2'b00) || (read && hold_model);
      end else begin
        if (valid == 2'b11) hold_row_model = rows[1];
        hold_model = valid == 2'b11;
      end
    end

    @(negedge clk);
    if (read_due && (bank_rd_data !== exp_data || bank_rd_check !== exp_check))
      fail("bank alone: last read returned a wrong word");
    bank_rd_valid  = 1'b0;
    bank_new_valid = 2'b00;
    $display("tb_rcm: bank alone, %0d reads beside a held write of another row, %0d of its row",
             n_other_row, n_held_row);
    if (n_other_row == 0 || n_held_row == 0) fail("bank alone: a read case was not reached");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mode = MODE_OFF;
    stop = 1'b1;
    req_rollback = 1'b0;
    req_read = 1'b0;
    req_empty_close = 1'b0;
    req_match = 1'b0;
    req_free_pending = 1'b0;
    req_sbe = 2'b00;
    req_dbe = 2'b00;
    epoch = 0;
    cyc = 0;
    errors = 0;
    cfg_reserve = 8'(RDD_RESERVE_RESET);
    fill_next = RDD_MAP_ENTRIES;
    reset_dut();

    // Random traffic with snapshots, matches, victims and rollbacks
    for (int round = 0; round < 6; round++) begin
      run_random(1500);
      quiesce();
      check_no_leak($sformatf("random round %0d", round));
      do_rollback();
    end
    $display("tb_rcm: %0d allocations, %0d two-slot cycles, snapshots L0 %0d L1 %0d EMPTY %0d",
             n_alloc, n_double, n_snap[RDD_CLOSE_L0], n_snap[RDD_CLOSE_L1],
             n_snap[RDD_CLOSE_EMPTY]);
    $display("tb_rcm: %0d matches, %0d victims, %0d rollbacks, %0d reads, %0d stalls in %0d",
             n_match, n_victim, n_rollback, n_reads, n_stall_cycles,
             n_retire_cycles + n_stall_cycles);
    if (n_double == 0 || n_snap[RDD_CLOSE_L0] == 0 || n_snap[RDD_CLOSE_L1] == 0 ||
        n_snap[RDD_CLOSE_EMPTY] == 0 || n_victim == 0 || n_rollback == 0)
      fail("random traffic missed a case");

    // Free every pending row, then only live and target remain
    quiesce();
    while (pend.size() > 0) begin
      req_free_pending = 1'b1;
      do wait_cycles(1); while (req_free_pending);
    end
    wait_cycles(8);
    check_no_leak("live and target only");

    test_short_timing();
    test_secded();
    test_bank_skew();
    test_bank_hold();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: timeout");
    $fatal(1);
  end

endmodule
