// Triple-build test of classification, resynchronization and its schedule
`timescale 1ns / 1ps

module tb_resync;

  `include "rdd_defs.vh"

  localparam int TW = RDD_TAG_W;
  // Resynchronization length in the full build: S to the main core's resume at
  // its port, less the halt wait beyond S+6
  localparam int RESYNC_LEN = 62;
  localparam int RESYNC_CLOSE_D = 6;
  // Rollback length: the start to the main core's resume at its port, less
  // the cycles from the start to the end of the halt wait
  localparam int ROLLBACK_LEN = 56;

  logic clk;
  logic rst_n;
  int   cyc;
  int   errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // Stimulus of the vote and the configuration. A test either drives the output
  // vote itself or lets rdd_cmp vote on three copies under the unit's mask.
  bit from_cmp;
  logic [RDD_CMP_W-1:0] copy_main;
  logic [RDD_CMP_W-1:0] copy_chk;
  logic [RDD_CMP_W-1:0] copy_third;
  logic [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  logic [1:0] cmp_vote_q;
  logic [RDD_CORE_W-1:0] cmp_vote_core_q;
  logic sig_cmp_valid;
  logic sig_cmp_mismatch;
  logic [TW-1:0] sig_cmp_tag;
  logic [1:0] sig_cmp_vote;
  logic [RDD_CORE_W-1:0] sig_cmp_vote_core;
  logic stc_st_halt;
  logic [7:0] cfg_esc_count;
  logic [2*RDD_REC_W-1:0] rec_r1;

  // Interval controller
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
  wire ivl_resync_rollback;
  wire ivl_tag_room;

  // Error unit
  wire err_rollback_start;
  wire err_uncorr;
  wire err_freeze;
  wire err_resync_start;
  wire [RDD_CORE_W-1:0] err_resync_core;
  wire err_mask_valid;
  wire err_vote_mask_valid;
  wire [RDD_CORE_W-1:0] err_mask_core;
  wire [3:0] err_fault_status;
  wire [31:0] err_first_info;
  wire [RDD_PADDR_W-1:0] err_first_addr;
  wire [31:0] err_last_info;
  wire [RDD_PADDR_W-1:0] err_last_addr;
  wire [31:0] cnt_rollback;
  wire [31:0] cnt_mismatch;
  wire [31:0] cnt_after;
  wire [31:0] cnt_latent;
  wire [31:0] cnt_wrerr;
  wire [31:0] cnt_victim;
  wire [31:0] cnt_close;
  wire [31:0] cnt_resync;
  wire [1:0] fault_recovered;
  wire [1:0] fault_uncorr;
  wire [1:0] fault_latent;
  wire fault_irq;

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

  // Restore ports of the three cores, each tapped from the bundle with its stagger
  logic [2:0] halt_ack;
  logic [2:0] restore_ack;
  logic [2:0] halt_ack_q;
  logic [2:0] restore_ack_q;
  int halt_delay[3];
  int restore_delay[3];
  int core_wait[3];
  int core_restore_wait[3];
  logic cps_rd_valid;
  logic [RDD_PAIR_W-1:0] cps_rd_pair;
  logic [2*RDD_XLEN-1:0] cps_rd_value;

  rdd_ivl u_ivl (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(rec_r1),
      .cfg_ivl_len(11'd32),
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
      .rbk_halt_req(rbk_halt_req),
      .stg_main_halt(halt_pipe[0]),
      .stg_read_held(1'b0),
      .err_freeze(err_freeze),
      .rbk_discard(rbk_discard),
      .rbk_done(rbk_done),
      .stc_st_active(1'b0),
      .err_resync_start(err_resync_start),
      .rbk_split_q(1'b0),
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
      .ivl_resync_rollback(ivl_resync_rollback),
      .ivl_tag_room(ivl_tag_room),
      .stc_ret_hold(1'b0),
      .ivl_mid_instr()
  );

  // Comparator
  wire [RDD_CMP_GROUPS-1:0] unit_mismatch_q;
  wire [RDD_CMP_GROUPS-1:0] unit_main_out_q;
  wire [1:0] unit_vote_q;
  wire [RDD_CORE_W-1:0] unit_vote_core_q;

  rdd_cmp u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .stg_cmp_main_h2(copy_main),
      .stg_cmp_chk(copy_chk),
      .stg_cmp_third(copy_third),
      .stc_cmp_inject({RDD_CMP_GROUPS{1'b0}}),
      .stc_cmp_inject_core(RDD_CORE_MAIN),
      .err_vote_mask_valid(err_vote_mask_valid),
      .err_mask_core(err_mask_core),
      .rbk_split_q(1'b0),
      .cmp_mismatch_q(unit_mismatch_q),
      .cmp_main_out_q(unit_main_out_q),
      .cmp_vote_q(unit_vote_q),
      .cmp_vote_core_q(unit_vote_core_q)
  );

  wire [RDD_CMP_GROUPS-1:0] err_cmp_mismatch = from_cmp ? unit_mismatch_q : cmp_mismatch_q;
  wire [1:0] err_cmp_vote = from_cmp ? unit_vote_q : cmp_vote_q;
  wire [RDD_CORE_W-1:0] err_cmp_vote_core = from_cmp ? unit_vote_core_q : cmp_vote_core_q;

  rdd_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_mismatch_q(err_cmp_mismatch),
      .cmp_vote_q(err_cmp_vote),
      .cmp_vote_core_q(err_cmp_vote_core),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(1'b0),
      .sig_cmp_tag(sig_cmp_tag),
      .sig_cmp_vote(sig_cmp_vote),
      .sig_cmp_vote_core(sig_cmp_vote_core),
      .ivl_target_recoverable(ivl_target_recoverable),
      .ivl_target_tag(ivl_target_tag),
      .ivl_target_id(ivl_target_id),
      .ivl_head_valid(ivl_head_valid),
      .ivl_head_tag(ivl_head_tag),
      .ivl_head_recoverable(ivl_head_recoverable),
      .ivl_head_id(ivl_head_id),
      .ivl_head_advance(ivl_head_advance),
      .ivl_discarded(ivl_discarded),
      .ivl_resync_rollback(ivl_resync_rollback),
      .ivl_victim_evt(ivl_victim_evt),
      .ivl_close_evt(ivl_close_evt),
      .rbk_discard(rbk_discard),
      .rbk_busy(rbk_busy),
      .rbk_window(rbk_window),
      .rbk_halted(rbk_halted),
      .rbk_halt_timeout(rbk_halt_timeout),
      .rbk_restore_timeout(rbk_restore_timeout),
      .rbk_done(rbk_done),
      .rbk_resume(rbk_resume),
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
      .stc_st_halt(stc_st_halt),
      .stc_st_busy(1'b0),
      .stc_switch_irq(1'b0),
      .stc_mode_req(1'b0),
      .cfg_split_en(1'b0),
      .stc_fault_clear(4'd0),
      .cfg_esc_count(cfg_esc_count),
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
      .err_vote_mask_valid(err_vote_mask_valid),
      .err_mask_core(err_mask_core),
      .err_fault_status(err_fault_status),
      .err_first_info(err_first_info),
      .err_first_addr(err_first_addr),
      .err_last_info(err_last_info),
      .err_last_addr(err_last_addr),
      .err_cnt_rollback(cnt_rollback),
      .err_cnt_mismatch(cnt_mismatch),
      .err_cnt_after(cnt_after),
      .err_cnt_latent(cnt_latent),
      .err_cnt_wrerr(cnt_wrerr),
      .err_cnt_victim(cnt_victim),
      .err_cnt_close(cnt_close),
      .err_cnt_resync(cnt_resync),
      .fault_recovered(fault_recovered),
      .fault_uncorr(fault_uncorr),
      .fault_latent(fault_latent),
      .fault_irq(fault_irq)
  );

  rdd_rbk u_rbk (
      .clk(clk),
      .rst_n(rst_n),
      .err_rollback_start(err_rollback_start),
      .err_resync_start(err_resync_start),
      .err_switch_start(1'b0),
      .err_switch_split(1'b0),
      .err_uncorr(err_uncorr),
      .err_freeze(err_freeze),
      .stg_main_halt_ack_q(halt_ack_q[0]),
      .stg_chk_halt_ack_q(halt_ack_q[1]),
      .stg_third_halt_ack_q(halt_ack_q[2]),
      .stg_main_restore_ack_q(restore_ack_q[0]),
      .stg_chk_restore_ack_q(restore_ack_q[1]),
      .stg_third_restore_ack_q(restore_ack_q[2]),
      .stg_core_idle(1'b1),
      .ivl_target_valid(ivl_target_valid),
      .ivl_pending_cnt('0),
      .vsb_all_drained(1'b1),
      .cps_wr_idle(1'b1),
      .cps_live_pc(64'h8000_0000),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value(cps_rd_value),
      .rpl_head_excl(1'b0),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(1'b1),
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

  // Bundle register and stagger taps: bit 0 is the main core's port, bit 2 the
  // checker's and bit 3 the third core's
  logic [3:0] halt_pipe;
  logic [3:0] resume_pipe;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_pipe   <= '1;
      resume_pipe <= '0;
    end else begin
      halt_pipe   <= {halt_pipe[2:0], rbk_halt_req};
      resume_pipe <= {resume_pipe[2:0], rbk_resume};
    end
  end
  wire [2:0] port_halt = {halt_pipe[3], halt_pipe[2], halt_pipe[0]};
  wire [2:0] port_resume = {resume_pipe[3], resume_pipe[2], resume_pipe[0]};

  // Cores: halt acknowledge a set number of cycles after halt reaches the port,
  // restore acknowledge a set number after resume, each held as the contract says
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_ack <= '0;
      restore_ack <= '0;
      halt_ack_q <= '0;
      restore_ack_q <= '0;
      for (int c = 0; c < 3; c++) begin
        core_wait[c] <= 0;
        core_restore_wait[c] <= 0;
      end
    end else begin
      halt_ack_q <= halt_ack;
      restore_ack_q <= restore_ack;
      for (int c = 0; c < 3; c++) begin
        restore_ack[c] <= 1'b0;
        if (core_restore_wait[c] > 0) begin
          if (core_restore_wait[c] == 1) begin
            restore_ack[c] <= 1'b1;
            halt_ack[c] <= 1'b0;
          end
          core_restore_wait[c] <= core_restore_wait[c] - 1;
        end else if (port_resume[c]) begin
          core_restore_wait[c] <= restore_delay[c];
          core_wait[c] <= 0;
        end else if (port_halt[c] && !halt_ack[c]) begin
          if (core_wait[c] >= halt_delay[c]) halt_ack[c] <= 1'b1;
          core_wait[c] <= core_wait[c] + 1;
        end else if (!port_halt[c]) begin
          halt_ack[c]  <= 1'b0;
          core_wait[c] <= 0;
        end
      end
    end
  end

  // Target map stand-in with the pool's read latency. The PC comes last.
  logic [RDD_CPS_RD_LAT-1:0] read_valid_line;
  logic [RDD_PAIR_W-1:0] read_pair_line[RDD_CPS_RD_LAT];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_line <= '0;
      for (int k = 0; k < RDD_CPS_RD_LAT; k++) read_pair_line[k] <= '0;
    end else begin
      read_valid_line   <= {read_valid_line[RDD_CPS_RD_LAT-2:0], rbk_rd_valid};
      read_pair_line[0] <= rbk_rd_pair;
      for (int k = 1; k < RDD_CPS_RD_LAT; k++) read_pair_line[k] <= read_pair_line[k-1];
    end
  end
  assign cps_rd_valid = read_valid_line[RDD_CPS_RD_LAT-1];
  assign cps_rd_pair  = read_pair_line[RDD_CPS_RD_LAT-1];
  assign cps_rd_value = {64'h8000_1000 + 64'(cps_rd_pair), 64'(cps_rd_pair)};

  // Main core stream: one ALU record a cycle while its retirement ready is high.
  // The ready falls the cycle after the bundle takes the halt request.
  bit stream_on;
  bit cont_next;
  int records;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_r1  <= '0;
      records <= 0;
    end else begin
      rec_r1 <= '0;
      if (stream_on && !halt_pipe[0]) begin
        logic [RDD_REC_W-1:0] word;
        word = '0;
        word[RDD_REC_VALID_BIT] = 1'b1;
        word[RDD_REC_DCLS_LSB+:2] = RDD_DST_INT;
        word[RDD_REC_DIDX_LSB+:5] = 5'(1 + records % 7);
        word[RDD_REC_VALUE_LSB+:64] = 64'(records);
        word[RDD_REC_PC_LSB+:64] = 64'h8000_0000 + 64'(4 * records);
        word[RDD_REC_FLAGS_LSB+RDD_FLAG_CONT] = cont_next;
        rec_r1[RDD_REC_W-1:0] <= word;
        records <= records + 1;
      end
    end
  end

  // Signature compares three cycles after each close reaches r2 (T+2 of the
  // third core). A scenario can set the outcome of one compare.
  int cmp_due[$];
  logic [TW-1:0] cmp_tag[$];
  int bad_compare_at;
  logic [1:0] bad_vote;
  logic [RDD_CORE_W-1:0] bad_core;
  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_due.delete();
      cmp_tag.delete();
    end else if (ivl_close_r2 != RDD_CLOSE_NONE) begin
      cmp_due.push_back(cyc + 3);
      cmp_tag.push_back(ivl_close_tag_r2);
    end
  end
  always @(negedge clk) begin
    sig_cmp_valid = 1'b0;
    sig_cmp_mismatch = 1'b0;
    sig_cmp_vote = RDD_VOTE_EQUAL;
    sig_cmp_vote_core = RDD_CORE_MAIN;
    while (cmp_due.size() > 0 && cmp_due[0] < cyc) begin
      void'(cmp_due.pop_front());
      void'(cmp_tag.pop_front());
    end
    if (cmp_due.size() > 0 && cmp_due[0] == cyc) begin
      sig_cmp_valid = 1'b1;
      sig_cmp_tag   = cmp_tag[0];
      if (cyc == bad_compare_at) begin
        sig_cmp_vote = bad_vote;
        sig_cmp_vote_core = bad_core;
        sig_cmp_mismatch = bad_vote == RDD_VOTE_MAIN || bad_vote == RDD_VOTE_SPLIT;
      end
    end
  end

  // Event log for the checks
  int start_cycle;
  int resync_cycle;
  int resume_port_cycle;
  int close_empty_cycle;
  logic [TW-1:0] close_empty_tag;
  int fallback_cycle;
  int rst_writes;
  int mask_first;
  int mask_last;
  int vote_mask_first;
  int vote_mask_last;
  int uncorr_cycle;
  logic [RDD_CORE_W-1:0] mask_core_seen;
  int ack_seen_cycle[3];
  logic [2:0] ack_prev;
  always @(posedge clk) ack_prev <= halt_ack_q;
  always @(posedge clk) begin
    if (rst_n) begin
      if (err_rollback_start) start_cycle <= cyc;
      if (err_resync_start) resync_cycle <= cyc;
      if (port_resume[0]) resume_port_cycle <= cyc;
      if (ivl_close_r2 == RDD_CLOSE_EMPTY) begin
        close_empty_cycle <= cyc;
        close_empty_tag   <= ivl_close_tag_r2;
      end
      if (ivl_resync_rollback) fallback_cycle <= cyc;
      if (rbk_rst_we[0]) rst_writes <= rst_writes + 1;
      if (err_mask_valid) begin
        if (mask_first < 0) mask_first <= cyc;
        mask_last <= cyc;
        mask_core_seen <= err_mask_core;
      end
      if (err_vote_mask_valid) begin
        if (vote_mask_first < 0) vote_mask_first <= cyc;
        vote_mask_last <= cyc;
      end
      if (err_uncorr && uncorr_cycle < 0) uncorr_cycle <= cyc;
      for (int c = 0; c < 3; c++) if (halt_ack_q[c] && !ack_prev[c]) ack_seen_cycle[c] <= cyc;
    end
  end

  task automatic clear_log();
    start_cycle = -1;
    resync_cycle = -1;
    resume_port_cycle = -1;
    close_empty_cycle = -1;
    fallback_cycle = -1;
    rst_writes = 0;
    mask_first = -1;
    mask_last = -1;
    vote_mask_first = -1;
    vote_mask_last = -1;
    uncorr_cycle = -1;
  endtask

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endtask

  task automatic expect_eq(input string name, input longint got, input longint want);
    if (got != want) fail($sformatf("%s is %0d, expected %0d", name, got, want));
  endtask

  task automatic tick(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic do_reset();
    rst_n = 0;
    cmp_mismatch_q = '0;
    cmp_vote_q = RDD_VOTE_EQUAL;
    cmp_vote_core_q = RDD_CORE_MAIN;
    stc_st_halt = 0;
    stream_on = 0;
    cont_next = 0;
    bad_compare_at = -1;
    bad_vote = RDD_VOTE_EQUAL;
    bad_core = RDD_CORE_MAIN;
    cfg_esc_count = 8'd0;
    from_cmp = 0;
    copy_main = '0;
    copy_chk = '0;
    copy_third = '0;
    for (int c = 0; c < 3; c++) begin
      halt_delay[c] = 2 + c;
      restore_delay[c] = 3;
    end
    tick(3);
    rst_n = 1;
    tick(8);
    stream_on = 1;
  endtask

  // One cycle of an output vote, as rdd_cmp registers it in T+2
  task automatic vote_pulse(input int group, input logic [1:0] vote,
                            input logic [RDD_CORE_W-1:0] core);
    cmp_mismatch_q = 1 << group;
    cmp_vote_q = vote;
    cmp_vote_core_q = core;
    tick(1);
    cmp_mismatch_q = '0;
    cmp_vote_q = RDD_VOTE_EQUAL;
    cmp_vote_core_q = RDD_CORE_MAIN;
  endtask

  // Wait until the target has moved at least twice, so a recoverable target exists
  task automatic run_until_target();
    int guard = 0;
    while ((!ivl_target_recoverable || ivl_target_id < 2) && guard < 400) begin
      tick(1);
      guard++;
    end
    if (guard >= 400) fail("no recoverable target");
  endtask

  task automatic wait_target_move();
    logic [RDD_TARGET_ID_W-1:0] id0;
    int guard = 0;
    id0 = ivl_target_id;
    while (ivl_target_id == id0 && guard < 400) begin
      tick(1);
      guard++;
    end
    if (guard >= 400) fail("target did not move");
  endtask

  task automatic wait_done();
    int guard = 0;
    while ((rbk_busy || err_resync_start || err_rollback_start) && guard < 400) begin
      tick(1);
      guard++;
    end
    if (guard >= 400) fail("recovery did not end");
    tick(2);
  endtask

  // The halt wait ends in the first cycle from S+1 in which the third core's
  // acknowledge is seen, the checker's one cycle earlier and the main core's
  // three cycles earlier
  function automatic int halt_wait_end(input int s);
    int e = s + 1;
    if (ack_seen_cycle[2] > e) e = ack_seen_cycle[2];
    if (ack_seen_cycle[1] + 1 > e) e = ack_seen_cycle[1] + 1;
    if (ack_seen_cycle[0] + 3 > e) e = ack_seen_cycle[0] + 3;
    return e;
  endfunction

  task automatic check_length(input string what, input int s);
    int e;
    int beyond;
    e = halt_wait_end(s);
    beyond = (e > s + RESYNC_CLOSE_D) ? e - (s + RESYNC_CLOSE_D) : 0;
    $display("%s: S %0d, halt wait ends %0d, main resume at the port %0d, length %0d", what, s, e,
             resume_port_cycle, resume_port_cycle - s - beyond);
    expect_eq({what, " length"}, resume_port_cycle - s - beyond, RESYNC_LEN);
    expect_eq({what, " restore writes"}, rst_writes, RDD_PAIRS);
  endtask

  // Checker outvoted on an output: resynchronization, close in S+2, mask, length
  task automatic test_outvote(input int core, input bit halted_before, input int late_ack);
    int s;
    int resyncs;
    int rollbacks;
    int mismatches;
    logic [TW-1:0] close_tag;
    do_reset();
    if (late_ack > 0) halt_delay[2] = late_ack;
    run_until_target();
    if (halted_before) begin
      stc_st_halt = 1;
      stream_on   = 0;
      tick(20);
    end
    clear_log();
    resyncs = cnt_resync;
    rollbacks = cnt_rollback;
    mismatches = cnt_mismatch;
    vote_pulse(RDD_GRP_AW, RDD_VOTE_TRAIL, core[1:0]);
    s = cyc;
    #1;
    expect_eq("resync start in T+3", err_resync_start, 1);
    expect_eq("no rollback start", err_rollback_start, 0);
    expect_eq("resync core", err_resync_core, core);
    expect_eq("recovered rail in T+3", fault_recovered, RDD_RAIL_ON);
    expect_eq("mask from S", err_mask_valid, 1);
    stc_st_halt = 0;
    tick(1);
    expect_eq("resync counter in S+1", cnt_resync, resyncs + 1);
    expect_eq("mismatch counter in S+1", cnt_mismatch, mismatches + 1);
    expect_eq("record class", err_last_info[3:0], RDD_CLS_RECOVERED);
    expect_eq("record source", err_last_info[12:8], RDD_SRC_CMP_AW);
    expect_eq("record core", err_last_info[25:24], core);
    wait_done();
    if (!halted_before) begin
      expect_eq("resync close counts in S+2, in r2 in S+3", close_empty_cycle, s + 3);
      expect_eq("target moves to the resync close", ivl_target_tag, close_empty_tag);
      expect_eq("nothing pending after the resync", ivl_pending_cnt, 0);
    end
    expect_eq("mask first cycle", mask_first, s);
    expect_eq("mask to the main resume", mask_last, resume_port_cycle);
    expect_eq("output vote mask first cycle", vote_mask_first, s);
    expect_eq("output vote mask up to the cycle before the main resume", vote_mask_last,
              resume_port_cycle - 1);
    expect_eq("mask core", mask_core_seen, core);
    expect_eq("no rollback counted", cnt_rollback, rollbacks);
    expect_eq("no uncorrectable", err_uncorr, 0);
    if (halted_before) expect_eq("T4: resume in S+62", resume_port_cycle, s + RESYNC_LEN);
    begin
      string what;
      what = $sformatf("outvote of core %0d", core);
      if (halted_before) what = {what, ", cores halted"};
      if (late_ack > 0) what = {what, ", late acknowledge"};
      check_length(what, s);
    end
  endtask

  // The main core stops between the records of an instruction: no close, the
  // sequence is a rollback to the target as it stands, counted in S+4
  task automatic test_continued();
    int s;
    int rollbacks;
    int resyncs;
    logic [31:0] info;
    do_reset();
    run_until_target();
    clear_log();
    rollbacks = cnt_rollback;
    resyncs   = cnt_resync;
    // the record on the main port in S carries the continued flag
    cont_next = 1;
    vote_pulse(RDD_GRP_W, RDD_VOTE_TRAIL, RDD_CORE_THIRD);
    s = cyc;
    tick(1);
    cont_next = 0;
    info = err_last_info;
    tick(2);
    expect_eq("rollback counter before S+4", cnt_rollback, rollbacks);
    tick(1);
    expect_eq("rollback counter in S+4", cnt_rollback, rollbacks + 1);
    expect_eq("resync still counted", cnt_resync, resyncs + 1);
    expect_eq("fallback reported in S+2", fallback_cycle, s + 2);
    expect_eq("no other record", err_last_info, info);
    wait_done();
    expect_eq("no resync close", close_empty_cycle, -1);
    expect_eq("no uncorrectable", err_uncorr, 0);
    check_length("continued record", s);
  endtask

  // A difference between the two voting cores while the sequence runs
  task automatic test_first_difference();
    int s;
    int rollbacks;
    int afters;
    logic [TW-1:0] target_before;
    do_reset();
    run_until_target();
    // outvote the checker right after a close, so that close compares in S+1
    while (ivl_close_r2 == RDD_CLOSE_NONE) tick(1);
    clear_log();
    bad_compare_at = cyc + 3;
    bad_vote = RDD_VOTE_SPLIT;
    rollbacks = cnt_rollback;
    afters = cnt_after;
    vote_pulse(RDD_GRP_AR, RDD_VOTE_TRAIL, RDD_CORE_CHK);
    s = cyc;
    target_before = ivl_target_tag;
    tick(3);
    expect_eq("conversion freezes in S+3", err_freeze, 1);
    tick(1);
    expect_eq("conversion record class", err_last_info[3:0], RDD_CLS_RECOVERED);
    expect_eq("conversion record source", err_last_info[12:8], RDD_SRC_SIG);
    expect_eq("conversion record core", err_last_info[25:24], 3);
    expect_eq("conversion counted as a rollback", cnt_rollback, rollbacks + 1);
    // a later difference inside the halt wait is an after-effect
    vote_pulse(RDD_GRP_W, RDD_VOTE_SPLIT, RDD_CORE_MAIN);
    tick(1);
    expect_eq("after-effect", cnt_after, afters + 1);
    expect_eq("no uncorrectable in the wait", err_uncorr, 0);
    expect_eq("target stays", ivl_target_tag, target_before);
    wait_done();
    expect_eq("resync close still made", close_empty_cycle, s + 3);
    check_length("first difference", s);
  endtask

  // A difference reported after the halt wait ends is uncorrectable
  task automatic test_after_wait();
    int s;
    do_reset();
    run_until_target();
    vote_pulse(RDD_GRP_AR, RDD_VOTE_TRAIL, RDD_CORE_CHK);
    s = cyc;
    while (rbk_window || err_resync_start) tick(1);
    tick(RESYNC_CLOSE_D + 2);
    vote_pulse(RDD_GRP_RESP, RDD_VOTE_SPLIT, RDD_CORE_MAIN);
    expect_eq("difference after the wait", err_uncorr, 1);
    tick(1);
    expect_eq("uncorrectable record core", err_last_info[25:24], 3);
    expect_eq("uncorrectable record source", err_last_info[12:8], RDD_SRC_CMP_RESP);
  endtask

  // Main core outvoted, no majority, and no target
  task automatic test_classes();
    int s;
    do_reset();
    run_until_target();
    clear_log();
    vote_pulse(RDD_GRP_AR, RDD_VOTE_MAIN, RDD_CORE_MAIN);
    s = cyc;
    expect_eq("main outvoted rolls back", err_rollback_start, 1);
    expect_eq("main outvoted, no resync", err_resync_start, 0);
    tick(1);
    expect_eq("main outvoted record core", err_last_info[25:24], 0);
    wait_done();
    expect_eq("no mask in a rollback", mask_first, -1);
    $display("rollback: S %0d, halt wait ends %0d, main resume at the port %0d, length %0d", s,
             halt_wait_end(s), resume_port_cycle, resume_port_cycle - halt_wait_end(s));
    expect_eq("rollback length", resume_port_cycle - halt_wait_end(s), ROLLBACK_LEN);
    expect_eq("rollback restore writes", rst_writes, RDD_PAIRS);
    wait_target_move();
    vote_pulse(RDD_GRP_INV, RDD_VOTE_SPLIT, RDD_CORE_MAIN);
    expect_eq("no majority rolls back", err_rollback_start, 1);
    tick(1);
    expect_eq("no majority record core", err_last_info[25:24], 3);
    wait_done();

    do_reset();
    tick(2);
    vote_pulse(RDD_GRP_AR, RDD_VOTE_TRAIL, RDD_CORE_CHK);
    expect_eq("outvote without target", err_uncorr, 1);
    expect_eq("outvote without target, no resync", err_resync_start, 0);
    tick(1);
    expect_eq("no target source", err_last_info[12:8], RDD_SRC_NO_TARGET);
    expect_eq("no target record core", err_last_info[25:24], 1);

    // the signature vote joins the output vote: checker outvoted on an output
    // and the third core on the signature of the same cycle is no majority
    do_reset();
    run_until_target();
    while (ivl_close_r2 == RDD_CLOSE_NONE) tick(1);
    bad_compare_at = cyc + 3;
    bad_vote = RDD_VOTE_TRAIL;
    bad_core = RDD_CORE_THIRD;
    tick(3);
    vote_pulse(RDD_GRP_AR, RDD_VOTE_TRAIL, RDD_CORE_CHK);
    expect_eq("two trailing cores roll back", err_rollback_start, 1);
    expect_eq("two trailing cores, no resync", err_resync_start, 0);
    wait_done();
  endtask

  // Copies for rdd_cmp: the checker's copy of the AW group differs for n cycles
  // from now, so the votes are reported from two cycles later
  task automatic checker_differs(input int n);
    for (int k = 0; k < n; k++) begin
      copy_chk = '0;
      copy_chk[RDD_CMP_AW_LSB] = 1'b1;
      tick(1);
    end
    copy_chk = '0;
  endtask

  // The checker differs in the votes reported in S-1, S and S+1. Only the
  // first is classified, the later two are masked.
  task automatic test_mask_start(input int esc_count, input int cycles);
    int s;
    int resyncs;
    int rollbacks;
    int mismatches;
    do_reset();
    cfg_esc_count = 8'(esc_count);
    from_cmp = 1;
    run_until_target();
    clear_log();
    resyncs = cnt_resync;
    rollbacks = cnt_rollback;
    mismatches = cnt_mismatch;
    checker_differs(cycles);
    tick(3 - cycles);
    s = cyc;
    expect_eq("mask start: resync start", err_resync_start, 1);
    tick(4);
    expect_eq("mask start: one vote event counted", cnt_mismatch, mismatches + 1);
    expect_eq("mask start: one resync", cnt_resync, resyncs + 1);
    wait_done();
    expect_eq("mask start: no rollback counted", cnt_rollback, rollbacks);
    expect_eq("mask start: no after-effect", cnt_after, 0);
    expect_eq("mask start: no uncorrectable", err_uncorr, 0);
    expect_eq("mask start: no freeze", err_freeze, 0);
    expect_eq("mask start: resync S", resync_cycle, s);
    check_length("mask start", s);
  endtask

  // The checker differs in the votes reported in S-1 and S, and the third core's
  // signature differs from the main core's in S. The checker's vote in S is
  // masked, so the first difference of the voting pair is the signature alone.
  task automatic test_mask_start_signature();
    int s;
    int rollbacks;
    do_reset();
    from_cmp = 1;
    run_until_target();
    while (ivl_close_r2 == RDD_CLOSE_NONE) tick(1);
    clear_log();
    rollbacks = cnt_rollback;
    bad_compare_at = cyc + 3;
    bad_vote = RDD_VOTE_SPLIT;
    checker_differs(2);
    tick(1);
    s = cyc;
    expect_eq("signature in S: resync start", err_resync_start, 1);
    tick(2);
    expect_eq("signature in S: record class", err_last_info[3:0], RDD_CLS_RECOVERED);
    expect_eq("signature in S: record source", err_last_info[12:8], RDD_SRC_SIG);
    expect_eq("signature in S: record core", err_last_info[25:24], 3);
    expect_eq("signature in S: counted as a rollback", cnt_rollback, rollbacks + 1);
    wait_done();
    expect_eq("signature in S: no uncorrectable", err_uncorr, 0);
  endtask

  // The checker differs from S+10 on through the resume. The votes reported up
  // to the main core's resume are masked, and the one reported in the cycle
  // after it is a difference during the restore, so uncorrectable.
  task automatic test_mask_end();
    int s;
    int mismatches;
    do_reset();
    from_cmp = 1;
    run_until_target();
    clear_log();
    checker_differs(1);
    tick(2);
    s = cyc;
    expect_eq("mask end: resync start", err_resync_start, 1);
    tick(10);
    mismatches = cnt_mismatch;
    copy_chk[RDD_CMP_AW_LSB] = 1'b1;
    while (resume_port_cycle < 0 && cyc < s + 400) tick(1);
    tick(4);
    copy_chk = '0;
    expect_eq("mask end: classified in the cycle after the main resume", uncorr_cycle,
              resume_port_cycle + 2);
    tick(1);
    expect_eq("mask end: record class", err_last_info[3:0], RDD_CLS_UNCORR);
    expect_eq("mask end: record core", err_last_info[25:24], RDD_CORE_CHK);
    expect_eq("mask end: record source", err_last_info[12:8], RDD_SRC_CMP_AW);
    expect_eq("mask end: counted from the cycle after the main resume", cnt_mismatch,
              mismatches + 4);
  endtask

  // Rollbacks and resynchronizations count together toward escalation
  task automatic test_escalation();
    do_reset();
    cfg_esc_count = 8'd2;
    run_until_target();
    vote_pulse(RDD_GRP_AR, RDD_VOTE_TRAIL, RDD_CORE_CHK);
    expect_eq("first outvote resyncs", err_resync_start, 1);
    wait_done();
    wait_target_move();
    vote_pulse(RDD_GRP_AR, RDD_VOTE_TRAIL, RDD_CORE_THIRD);
    expect_eq("second outvote escalates", err_uncorr, 1);
    tick(1);
    expect_eq("escalation source", err_last_info[12:8], RDD_SRC_ESCALATE);
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    clear_log();
    do_reset();
    test_outvote(1, 0, 0);
    test_outvote(2, 0, 0);
    test_outvote(1, 1, 0);
    test_outvote(2, 0, 30);
    test_continued();
    test_first_difference();
    test_after_wait();
    test_classes();
    test_escalation();
    test_mask_start(0, 3);
    test_mask_start(2, 2);
    test_mask_start_signature();
    test_mask_end();
    tick(3);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d check errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
