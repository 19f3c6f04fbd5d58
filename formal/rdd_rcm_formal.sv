// Proof harness for rdd_rcm with rdd_cps on the reduced build
module rdd_rcm_formal (
    clk,
    port_valid,
    port_is_int,
    port_index,
    port_value,
    port_pc,
    stg_other_ok,
    close_choice,
    ckpt_choice,
    match_choice,
    victim_choice,
    halt_choice,
    discard_choice,
    restore_choice,
    reserve_pick
);

  `include "rdd_defs.vh"

  localparam QUEUE_DEPTH = (RDD_BANK_SLOTS < 8) ? RDD_BANK_SLOTS : 8;
  localparam QCNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam LIMBO_MAX = 6;
  localparam LIMBO_W = 4;

  localparam [1:0] PHASE_RUN = 2'd0;
  localparam [1:0] PHASE_HALT = 2'd1;
  localparam [1:0] PHASE_DISCARDED = 2'd2;

  input wire clk;

  // Reset in the first cycle only
  reg reset_done = 1'b0;
  wire rst_n = reset_done;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  // Free choices of the neighbours
  input wire [1:0] port_valid;
  input wire [1:0] port_is_int;
  input wire [5:0] port_index;
  input wire [2*RDD_XLEN-1:0] port_value;
  input wire [2*RDD_XLEN-1:0] port_pc;
  input wire stg_other_ok;
  input wire [1:0] close_choice;
  input wire [RDD_CKPT_W-1:0] ckpt_choice;
  input wire match_choice;
  input wire victim_choice;
  input wire halt_choice;
  input wire discard_choice;
  input wire restore_choice;
  input wire [7:0] reserve_pick;

  // Pool reserve, fixed from reset on
  reg [7:0] reserve;

  always @(posedge clk) begin
    if (!reset_done) begin
      reserve <= reserve_pick;
    end
  end

  // Unit inputs driven by the stg and ivl models
  reg [2*RDD_REC_W-1:0] rec_r1;
  reg [1:0] alloc_r2;
  reg [2*RDD_ENTRY_W-1:0] entry_r2;
  reg [1:0] close_r2;
  reg [RDD_CKPT_W-1:0] close_ckpt_r2;
  reg free_valid;
  reg [RDD_CKPTS-1:0] free_mask;
  reg [RDD_CKPT_W-1:0] target_ckpt;
  reg restore_live;

  wire [2*RDD_SLOT_W-1:0] rcm_slot_r2;
  wire rcm_slot_ok;
  wire rcm_short;
  wire [1:0] cps_old_valid_r3;
  wire [2*RDD_SLOT_W-1:0] cps_old_slot_r3;

  // Unused unit outputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDD_CKPTS-1:0] cps_ckpt_complete;
  wire cps_live_complete;
  wire [RDD_XLEN-1:0] cps_live_pc;
  wire cps_wr_idle;
  wire cps_rd_valid;
  wire [RDD_PAIR_W-1:0] cps_rd_pair;
  wire [2*RDD_XLEN-1:0] cps_rd_value;
  wire [1:0] cps_rd_sbe;
  wire [1:0] cps_rd_dbe;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .cfg_reserve(reserve),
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
      .rbk_rd_valid(1'b0),
      .rbk_rd_pair({RDD_PAIR_W{1'b0}}),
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

  // stg model: registered ready, records only while it is high

  reg ready_q;
  reg [1:0] phase_q;
  reg [2:0] halt_cycles_q;
  wire [1:0] lane_valid;
  reg [RDD_REC_W-1:0] port_rec[0:1];

  assign lane_valid = {port_valid[1] & port_valid[0], port_valid[0]} & {2{ready_q}};

  always @(*) begin : build_records
    integer lane;

    for (lane = 0; lane < 2; lane = lane + 1) begin
      port_rec[lane] = {RDD_REC_W{1'b0}};
      port_rec[lane][RDD_REC_VALID_BIT] = lane_valid[lane];
      port_rec[lane][RDD_REC_DCLS_LSB+:2] = port_is_int[lane] ? RDD_DST_INT : RDD_DST_NONE;
      port_rec[lane][RDD_REC_DIDX_LSB+:5] = {2'b00, port_index[lane*3+:3]};
      port_rec[lane][RDD_REC_VALUE_LSB+:RDD_XLEN] = port_value[lane*RDD_XLEN+:RDD_XLEN];
      port_rec[lane][RDD_REC_PC_LSB+:RDD_XLEN] = port_pc[lane*RDD_XLEN+:RDD_XLEN];
    end
  end

  // ivl model: r1 decode, closes, target and pending checkpoints

  reg tgt_valid_q;
  reg [RDD_CKPT_W-1:0] tgt_q;
  reg [1:0] pend_cnt_q;
  reg [RDD_CKPT_W-1:0] pend0_q;
  reg [RDD_CKPT_W-1:0] pend1_q;

  wire [RDD_REC_W-1:0] rec0_r1 = rec_r1[0+:RDD_REC_W];
  wire [RDD_REC_W-1:0] rec1_r1 = rec_r1[RDD_REC_W+:RDD_REC_W];
  wire [1:0] valid_r1 = {rec1_r1[RDD_REC_VALID_BIT], rec0_r1[RDD_REC_VALID_BIT]};
  wire [1:0] need_r1;
  wire [2*RDD_ENTRY_W-1:0] entry_r1;
  wire [RDD_ENTRY_W-1:0] entry0_r1;
  wire [RDD_ENTRY_W-1:0] entry1_r1;
  reg [1:0] close_r1;
  reg [1:0] alloc_r1;

  assign need_r1[0] = valid_r1[0] && (rec0_r1[RDD_REC_DCLS_LSB+:2] == RDD_DST_INT) &&
      (rec0_r1[RDD_REC_DIDX_LSB+:5] != 5'd0);
  assign need_r1[1] = valid_r1[1] && (rec1_r1[RDD_REC_DCLS_LSB+:2] == RDD_DST_INT) &&
      (rec1_r1[RDD_REC_DIDX_LSB+:5] != 5'd0);
  assign entry0_r1 = rec0_r1[RDD_REC_DIDX_LSB+:RDD_ENTRY_W] - 1'b1;
  assign entry1_r1 = rec1_r1[RDD_REC_DIDX_LSB+:RDD_ENTRY_W] - 1'b1;
  assign entry_r1 = {entry1_r1, entry0_r1};

  // Close position, legal for the records of this cycle
  always @(*) begin
    close_r1 = RDD_CLOSE_NONE;
    if (phase_q != PHASE_DISCARDED) begin
      case (close_choice)
        RDD_CLOSE_L0: close_r1 = valid_r1[0] ? RDD_CLOSE_L0 : RDD_CLOSE_NONE;
        RDD_CLOSE_L1: close_r1 = valid_r1[1] ? RDD_CLOSE_L1 : RDD_CLOSE_NONE;
        RDD_CLOSE_EMPTY:
        close_r1 = ((valid_r1 == 2'b00) && (phase_q == PHASE_RUN)) ? RDD_CLOSE_EMPTY :
            RDD_CLOSE_NONE;
        default: close_r1 = RDD_CLOSE_NONE;
      endcase
    end
    alloc_r1[1] = need_r1[1];
    alloc_r1[0] = need_r1[0] && !(need_r1[1] && (entry0_r1 == entry1_r1) &&
        (close_r1 != RDD_CLOSE_L0));
  end

  // Checkpoint events of this cycle
  wire do_pop = (match_choice || victim_choice) && (pend_cnt_q != 2'd0) && (phase_q == PHASE_RUN);
  wire do_match = do_pop && match_choice;
  wire do_victim = do_pop && !match_choice;
  wire do_close = (close_r1 != RDD_CLOSE_NONE);
  wire [1:0] cnt_after_pop = pend_cnt_q - {1'b0, do_pop};
  wire [RDD_CKPT_W-1:0] first_after_pop = do_pop ? pend1_q : pend0_q;
  wire forced_victim = do_close && (cnt_after_pop == 2'd2);
  wire [1:0] cnt_kept = cnt_after_pop - {1'b0, forced_victim};
  wire [RDD_CKPT_W-1:0] kept0 = forced_victim ? pend1_q : first_after_pop;
  wire tgt_valid_next = tgt_valid_q || do_match;
  wire [RDD_CKPT_W-1:0] tgt_next = do_match ? pend0_q : tgt_q;
  wire drained = (halt_cycles_q >= 3'd5);
  wire do_halt = (phase_q == PHASE_RUN) && halt_choice && tgt_valid_q;
  wire do_discard = (phase_q == PHASE_HALT) && drained && discard_choice;
  wire do_restore = (phase_q == PHASE_DISCARDED) && restore_choice;

  // The snapshot index must be unused once this cycle's frees are done
  always @(*) begin
    if (reset_done && do_close) begin
      assume (ckpt_choice < RDD_CKPTS);
      assume (!(cnt_kept != 2'd0 && ckpt_choice == kept0));
      assume (!(tgt_valid_next && ckpt_choice == tgt_next));
    end
  end

  // Frees of this cycle
  reg [RDD_CKPTS-1:0] free_next;

  always @(*) begin
    free_next = {RDD_CKPTS{1'b0}};
    if (do_match && tgt_valid_q) begin
      free_next[tgt_q] = 1'b1;
    end
    if (do_victim) begin
      free_next[pend0_q] = 1'b1;
    end
    if (forced_victim) begin
      free_next[first_after_pop] = 1'b1;
    end
    if (do_discard) begin
      if (pend_cnt_q != 2'd0) begin
        free_next[pend0_q] = 1'b1;
      end
      if (pend_cnt_q == 2'd2) begin
        free_next[pend1_q] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      phase_q <= PHASE_RUN;
      halt_cycles_q <= 3'd0;
      rec_r1 <= {(2 * RDD_REC_W) {1'b0}};
      alloc_r2 <= 2'b00;
      entry_r2 <= {(2 * RDD_ENTRY_W) {1'b0}};
      close_r2 <= RDD_CLOSE_NONE;
      close_ckpt_r2 <= {RDD_CKPT_W{1'b0}};
      free_valid <= 1'b0;
      free_mask <= {RDD_CKPTS{1'b0}};
      target_ckpt <= {RDD_CKPT_W{1'b0}};
      restore_live <= 1'b0;
      tgt_valid_q <= 1'b0;
      tgt_q <= {RDD_CKPT_W{1'b0}};
      pend_cnt_q <= 2'd0;
      pend0_q <= {RDD_CKPT_W{1'b0}};
      pend1_q <= {RDD_CKPT_W{1'b0}};
    end else begin
      ready_q <= rcm_slot_ok && stg_other_ok && (phase_q == PHASE_RUN) && !do_halt;
      rec_r1 <= {port_rec[1], port_rec[0]};

      alloc_r2 <= alloc_r1;
      entry_r2 <= entry_r1;
      close_r2 <= close_r1;
      close_ckpt_r2 <= ckpt_choice;
      free_valid <= (free_next != {RDD_CKPTS{1'b0}});
      free_mask <= free_next;
      target_ckpt <= tgt_next;
      restore_live <= do_restore;
      tgt_valid_q <= tgt_valid_next;
      tgt_q <= tgt_next;

      // Pending list, oldest first
      if (do_discard) begin
        pend_cnt_q <= 2'd0;
      end else if (do_close) begin
        pend_cnt_q <= cnt_kept + 2'd1;
        if (cnt_kept == 2'd0) begin
          pend0_q <= ckpt_choice;
        end else begin
          pend0_q <= kept0;
          pend1_q <= ckpt_choice;
        end
      end else begin
        pend_cnt_q <= cnt_after_pop;
        pend0_q <= first_after_pop;
      end

      // Rollback phases
      case (phase_q)
        PHASE_RUN: begin
          if (do_halt) begin
            phase_q <= PHASE_HALT;
            halt_cycles_q <= 3'd0;
          end
        end
        PHASE_HALT: begin
          if (!drained) begin
            halt_cycles_q <= halt_cycles_q + 3'd1;
          end
          if (do_discard) begin
            phase_q <= PHASE_DISCARDED;
          end
        end
        default: begin
          if (do_restore) begin
            phase_q <= PHASE_RUN;
          end
        end
      endcase
    end
  end

  // Shadow maps, built from the unit inputs and the slots handed out

  reg [RDD_SLOT_W-1:0] live_slot_q[0:RDD_MAP_ENTRIES-1];
  reg [RDD_MAP_ENTRIES-1:0] live_written_q;
  reg [RDD_SLOT_W-1:0] ckpt_slot_q[0:RDD_CKPTS*RDD_MAP_ENTRIES-1];
  reg [RDD_MAP_ENTRIES-1:0] ckpt_written_q[0:RDD_CKPTS-1];
  reg [RDD_CKPTS-1:0] ckpt_alive_q;

  wire [RDD_SLOT_W-1:0] slot0_r2 = rcm_slot_r2[0+:RDD_SLOT_W];
  wire [RDD_SLOT_W-1:0] slot1_r2 = rcm_slot_r2[RDD_SLOT_W+:RDD_SLOT_W];
  wire [RDD_ENTRY_W-1:0] entry0_r2 = entry_r2[0+:RDD_ENTRY_W];
  wire [RDD_ENTRY_W-1:0] entry1_r2 = entry_r2[RDD_ENTRY_W+:RDD_ENTRY_W];

  reg [RDD_SLOT_W-1:0] after0_slot[0:RDD_MAP_ENTRIES-1];
  reg [RDD_SLOT_W-1:0] after1_slot[0:RDD_MAP_ENTRIES-1];
  reg [RDD_MAP_ENTRIES-1:0] after0_written;
  reg [RDD_MAP_ENTRIES-1:0] after1_written;
  reg [RDD_SLOTS-1:0] referenced;

  always @(*) begin : shadow_next
    integer entry;
    integer ckpt;

    after0_written = live_written_q;
    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
      after0_slot[entry] = live_slot_q[entry];
      if (alloc_r2[0] && entry0_r2 == entry[RDD_ENTRY_W-1:0]) begin
        after0_slot[entry] = slot0_r2;
        after0_written[entry] = 1'b1;
      end
    end
    after1_written = after0_written;
    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
      after1_slot[entry] = after0_slot[entry];
      if (alloc_r2[1] && entry1_r2 == entry[RDD_ENTRY_W-1:0]) begin
        after1_slot[entry] = slot1_r2;
        after1_written[entry] = 1'b1;
      end
    end

    referenced = {RDD_SLOTS{1'b0}};
    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
      if (live_written_q[entry]) begin
        referenced[live_slot_q[entry]] = 1'b1;
      end
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        if (ckpt_alive_q[ckpt] && ckpt_written_q[ckpt][entry]) begin
          referenced[ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry]] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : shadow_regs
    integer entry;
    integer ckpt;

    if (!rst_n) begin
      live_written_q <= {RDD_MAP_ENTRIES{1'b0}};
      ckpt_alive_q <= {RDD_CKPTS{1'b0}};
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        ckpt_written_q[ckpt] <= {RDD_MAP_ENTRIES{1'b0}};
      end
    end else begin
      if (restore_live) begin
        live_written_q <= ckpt_written_q[target_ckpt];
        for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
          live_slot_q[entry] <= ckpt_slot_q[target_ckpt*RDD_MAP_ENTRIES+entry];
        end
      end else begin
        live_written_q <= after1_written;
        for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
          live_slot_q[entry] <= after1_slot[entry];
        end
      end
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        if (close_r2 != RDD_CLOSE_NONE && close_ckpt_r2 == ckpt[RDD_CKPT_W-1:0]) begin
          ckpt_alive_q[ckpt] <= 1'b1;
          case (close_r2)
            RDD_CLOSE_L0: ckpt_written_q[ckpt] <= after0_written;
            RDD_CLOSE_L1: ckpt_written_q[ckpt] <= after1_written;
            default: ckpt_written_q[ckpt] <= live_written_q;
          endcase
          for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
            case (close_r2)
              RDD_CLOSE_L0: ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry] <= after0_slot[entry];
              RDD_CLOSE_L1: ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry] <= after1_slot[entry];
              default: ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry] <= live_slot_q[entry];
            endcase
          end
        end else if (free_valid && free_mask[ckpt]) begin
          ckpt_alive_q[ckpt] <= 1'b0;
        end
      end
    end
  end

  // Slots waiting to be queued again

  wire [RDD_BANKS*QCNT_W-1:0] queue_cnt = u_rcm.rdd_rcm_queue_cnt;
  wire [RDD_BANKS*QUEUE_DEPTH*RDD_ROW_W-1:0] queue_entries = u_rcm.rdd_rcm_queue_entries;
  wire [RDD_BANKS-1:0] push = u_rcm.rdd_rcm_push;
  wire [RDD_BANKS*RDD_ROW_W-1:0] push_row = u_rcm.rdd_rcm_push_row;
  wire [RDD_SLOTS-1:0] column = u_rcm.rdd_rcm_live_row | u_rcm.rdd_rcm_alloc_row |
      u_rcm.rdd_rcm_ckpt_rows[0+:RDD_SLOTS] | u_rcm.rdd_rcm_ckpt_rows[RDD_SLOTS+:RDD_SLOTS] |
      u_rcm.rdd_rcm_ckpt_rows[2*RDD_SLOTS+:RDD_SLOTS];

  wire [RDD_SLOTS-1:0] mapped_rows = u_rcm.rdd_rcm_live_row |
      u_rcm.rdd_rcm_ckpt_rows[0+:RDD_SLOTS] | u_rcm.rdd_rcm_ckpt_rows[RDD_SLOTS+:RDD_SLOTS] |
      u_rcm.rdd_rcm_ckpt_rows[2*RDD_SLOTS+:RDD_SLOTS];
  reg [RDD_SLOTS-1:0] queued;
  reg [LIMBO_W-1:0] limbo_cnt_q[0:RDD_SLOTS-1];

  always @(*) begin : queue_lookup
    integer bank;
    integer pos;

    queued = {RDD_SLOTS{1'b0}};
    for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
      for (pos = 0; pos < QUEUE_DEPTH; pos = pos + 1) begin
        if (pos < queue_cnt[bank*QCNT_W+:QCNT_W]) begin
          queued[bank*RDD_BANK_SLOTS+queue_entries[(bank*QUEUE_DEPTH+pos)*RDD_ROW_W+:RDD_ROW_W]]
              = 1'b1;
        end
      end
      if (push[bank]) begin
        queued[bank*RDD_BANK_SLOTS+push_row[bank*RDD_ROW_W+:RDD_ROW_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : limbo_regs
    integer slot;

    if (!rst_n) begin
      for (slot = 0; slot < RDD_SLOTS; slot = slot + 1) begin
        limbo_cnt_q[slot] <= {LIMBO_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < RDD_SLOTS; slot = slot + 1) begin
        if (referenced[slot] || queued[slot]) begin
          limbo_cnt_q[slot] <= {LIMBO_W{1'b0}};
        end else if (limbo_cnt_q[slot] != {LIMBO_W{1'b1}}) begin
          limbo_cnt_q[slot] <= limbo_cnt_q[slot] + 1'b1;
        end
      end
    end
  end

  // Induction invariants

  wire [RDD_SLOTS-1:0] live_after = u_rcm.u_matrix.live_after1;
  wire [RDD_SLOTS-1:0] snap_row = u_rcm.u_matrix.snap_row;
  wire [RDD_SLOTS-1:0] free_vec = u_rcm.rdd_rcm_free_q;
  wire [RDD_SLOTS-1:0] alloc_row = u_rcm.rdd_rcm_alloc_row;
  wire [1:0] new_valid_r3 = u_rcm.rdd_rcm_new_valid_r3;
  wire [2*RDD_SLOT_W-1:0] new_slot_r3 = u_rcm.rdd_rcm_new_slot_r3;
  wire [1:0] close_r3 = u_rcm.rdd_rcm_close_r3;
  wire [RDD_CKPT_W-1:0] close_ckpt_r3 = u_rcm.rdd_rcm_close_ckpt_r3;
  wire [RDD_BANKS-1:0] cand_valid;
  wire [RDD_BANKS*RDD_ROW_W-1:0] cand_row;

  genvar bank_idx;
  generate
    for (bank_idx = 0; bank_idx < RDD_BANKS; bank_idx = bank_idx + 1) begin : g_cand
      assign cand_valid[bank_idx] = u_rcm.g_bank[bank_idx].u_ffs.rdd_rcm_cand_valid_q;
      assign cand_row[bank_idx*RDD_ROW_W+:RDD_ROW_W] =
          u_rcm.g_bank[bank_idx].u_ffs.rdd_rcm_cand_row_q;
    end
  endgenerate

  reg [RDD_SLOTS-1:0] live_refs;
  reg [RDD_SLOTS-1:0] ckpt_refs[0:RDD_CKPTS-1];
  reg [RDD_SLOTS-1:0] in_queue;
  reg [RDD_SLOTS-1:0] new_bits;
  reg [RDD_SLOTS-1:0] cand_bits;
  reg [RDD_CKPTS-1:0] owned;

  always @(*) begin : invariant_sets
    integer entry;
    integer ckpt;
    integer bank;
    integer pos;

    live_refs = {RDD_SLOTS{1'b0}};
    for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
      ckpt_refs[ckpt] = {RDD_SLOTS{1'b0}};
    end
    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
      if (live_written_q[entry]) begin
        live_refs[live_slot_q[entry]] = 1'b1;
      end
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        if (ckpt_written_q[ckpt][entry]) begin
          ckpt_refs[ckpt][ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry]] = 1'b1;
        end
      end
    end

    in_queue  = {RDD_SLOTS{1'b0}};
    cand_bits = {RDD_SLOTS{1'b0}};
    for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
      for (pos = 0; pos < QUEUE_DEPTH; pos = pos + 1) begin
        if (pos < queue_cnt[bank*QCNT_W+:QCNT_W]) begin
          in_queue[bank*RDD_BANK_SLOTS+queue_entries[(bank*QUEUE_DEPTH+pos)*RDD_ROW_W+:RDD_ROW_W]]
              = 1'b1;
        end
      end
      if (cand_valid[bank]) begin
        cand_bits[bank*RDD_BANK_SLOTS+cand_row[bank*RDD_ROW_W+:RDD_ROW_W]] = 1'b1;
      end
    end

    new_bits = {RDD_SLOTS{1'b0}};
    if (new_valid_r3[0]) begin
      new_bits[new_slot_r3[0+:RDD_SLOT_W]] = 1'b1;
    end
    if (new_valid_r3[1]) begin
      new_bits[new_slot_r3[RDD_SLOT_W+:RDD_SLOT_W]] = 1'b1;
    end

    owned = {RDD_CKPTS{1'b0}};
    if (tgt_valid_q) begin
      owned[tgt_q] = 1'b1;
    end
    if (pend_cnt_q != 2'd0) begin
      owned[pend0_q] = 1'b1;
    end
    if (pend_cnt_q == 2'd2) begin
      owned[pend1_q] = 1'b1;
    end
  end

  wire quiet1 = ((phase_q == PHASE_HALT) && (halt_cycles_q >= 3'd1)) ||
      (phase_q == PHASE_DISCARDED);
  wire quiet2 = ((phase_q == PHASE_HALT) && (halt_cycles_q >= 3'd2)) ||
      (phase_q == PHASE_DISCARDED);
  wire quiet3 = ((phase_q == PHASE_HALT) && (halt_cycles_q >= 3'd3)) ||
      (phase_q == PHASE_DISCARDED) || restore_live;

  always @(*) begin : invariants
    integer entry;
    integer other;
    integer ckpt;
    integer bank;
    integer pos;
    integer later;
    reg closing2;
    reg closing3;
    reg freeing;

    if (reset_done) begin
      // Neighbour models
      assert (phase_q != 2'd3);
      assert (halt_cycles_q <= 3'd5);
      assert (pend_cnt_q <= 2'd2);
      assert (target_ckpt == tgt_q);
      assert (free_valid == (free_mask != {RDD_CKPTS{1'b0}}));
      if (tgt_valid_q) begin
        assert (tgt_q < RDD_CKPTS);
      end
      if (pend_cnt_q != 2'd0) begin
        assert (pend0_q < RDD_CKPTS);
        assert (!(tgt_valid_q && tgt_q == pend0_q));
      end
      if (pend_cnt_q == 2'd2) begin
        assert (pend1_q < RDD_CKPTS);
        assert (pend1_q != pend0_q);
        assert (!(tgt_valid_q && tgt_q == pend1_q));
      end
      if (phase_q != PHASE_RUN) begin
        assert (!ready_q);
        assert (tgt_valid_q);
      end
      if (phase_q == PHASE_DISCARDED) begin
        assert (pend_cnt_q == 2'd0);
      end
      if (quiet1 || restore_live) begin
        assert (valid_r1 == 2'b00);
      end
      if (quiet2 || restore_live) begin
        assert (alloc_r2 == 2'b00);
        assert (close_r2 == RDD_CLOSE_NONE);
      end
      if (quiet3) begin
        assert (new_valid_r3 == 2'b00);
        assert (cps_old_valid_r3 == 2'b00);
        assert (close_r3 == RDD_CLOSE_NONE);
      end
      if (restore_live) begin
        assert (phase_q == PHASE_RUN);
        assert (!ready_q);
        assert (tgt_valid_q);
        assert (pend_cnt_q == 2'd0);
        assert (!free_valid);
      end

      // Checkpoint lifetime: alive while owned by the ivl model, and until
      // the registered free lands
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        closing2 = (close_r2 != RDD_CLOSE_NONE) && (close_ckpt_r2 == ckpt[RDD_CKPT_W-1:0]);
        freeing  = free_valid && free_mask[ckpt];
        if (!owned[ckpt]) begin
          assert (ckpt_alive_q[ckpt] == freeing);
          assert (!closing2);
        end else if (closing2) begin
          assert (ckpt_alive_q[ckpt] == freeing);
        end else begin
          assert (ckpt_alive_q[ckpt] && !freeing);
        end
      end

      // cps maps equal the shadow maps
      assert (u_cps.u_maps.rdd_cps_live_written_q == live_written_q);
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        assert (u_cps.u_maps.rdd_cps_ckpt_written_q[ckpt] == ckpt_written_q[ckpt]);
      end
      for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
        if (live_written_q[entry]) begin
          assert (u_cps.u_maps.rdd_cps_live_slot_q[entry] == live_slot_q[entry]);
          assert (live_slot_q[entry][RDD_SLOT_W-1] == entry[0]);
        end
        for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
          if (ckpt_written_q[ckpt][entry]) begin
            assert (u_cps.u_maps.rdd_cps_ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry] ==
                    ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry]);
            assert (ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry][RDD_SLOT_W-1] == entry[0]);
          end
        end
      end

      // No slot twice in one map
      for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
        for (other = entry + 1; other < RDD_MAP_ENTRIES; other = other + 1) begin
          if (live_written_q[entry] && live_written_q[other]) begin
            assert (live_slot_q[entry] != live_slot_q[other]);
          end
          for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
            if (ckpt_written_q[ckpt][entry] && ckpt_written_q[ckpt][other]) begin
              assert (ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry] !=
                      ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+other]);
            end
          end
        end
      end

      // Matrix rows equal the maps, the r3 updates applied
      assert (live_after == live_refs);
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        closing3 = (close_r3 != RDD_CLOSE_NONE) && (close_ckpt_r3 == ckpt[RDD_CKPT_W-1:0]);
        if (closing3) begin
          assert (u_rcm.rdd_rcm_ckpt_rows[ckpt*RDD_SLOTS+:RDD_SLOTS] == {RDD_SLOTS{1'b0}});
          assert (snap_row == ckpt_refs[ckpt]);
        end else if (ckpt_alive_q[ckpt]) begin
          assert (u_rcm.rdd_rcm_ckpt_rows[ckpt*RDD_SLOTS+:RDD_SLOTS] == ckpt_refs[ckpt]);
        end else begin
          assert (u_rcm.rdd_rcm_ckpt_rows[ckpt*RDD_SLOTS+:RDD_SLOTS] == {RDD_SLOTS{1'b0}});
        end
      end

      // Allocation row holds the queues and the slots on their way to the live row
      assert (alloc_row == (in_queue | new_bits));
      assert ((in_queue & new_bits) == {RDD_SLOTS{1'b0}});
      if (new_valid_r3 == 2'b11) begin
        assert (new_slot_r3[0+:RDD_SLOT_W] != new_slot_r3[RDD_SLOT_W+:RDD_SLOT_W]);
      end
      for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin
        assert (queue_cnt[bank*QCNT_W+:QCNT_W] <= QUEUE_DEPTH);
        for (pos = 0; pos < QUEUE_DEPTH; pos = pos + 1) begin
          for (later = pos + 1; later < QUEUE_DEPTH; later = later + 1) begin
            if (later < queue_cnt[bank*QCNT_W+:QCNT_W]) begin
              assert (queue_entries[(bank*QUEUE_DEPTH+pos)*RDD_ROW_W+:RDD_ROW_W] !=
                      queue_entries[(bank*QUEUE_DEPTH+later)*RDD_ROW_W+:RDD_ROW_W]);
            end
          end
        end
      end

      // Free vector and encoder candidates are never in use
      assert ((free_vec & (mapped_rows | new_bits)) == {RDD_SLOTS{1'b0}});
      assert ((cand_bits & column) == {RDD_SLOTS{1'b0}});
    end
  end

  // Cover: a slot handed out a second time, so it was freed in between

  reg [RDD_SLOTS-1:0] given_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      given_q <= {RDD_SLOTS{1'b0}};
    end else begin
      if (alloc_r2[0]) begin
        given_q[slot0_r2] <= 1'b1;
      end
      if (alloc_r2[1]) begin
        given_q[slot1_r2] <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (reset_done) begin
      cover ((alloc_r2[0] && given_q[slot0_r2]) || (alloc_r2[1] && given_q[slot1_r2]));
    end
  end

  // Properties

  always @(*) begin : properties
    integer slot;

    if (reset_done) begin
      // Hand-out
      if (alloc_r2[0]) begin
        assert (!referenced[slot0_r2]);
        assert (slot0_r2[RDD_SLOT_W-1] == entry0_r2[0]);
      end
      if (alloc_r2[1]) begin
        assert (!referenced[slot1_r2]);
        assert (slot1_r2[RDD_SLOT_W-1] == entry1_r2[0]);
      end
      if (alloc_r2 == 2'b11) begin
        assert (slot0_r2 != slot1_r2);
      end
      if (alloc_r2[0]) begin
        assert (in_queue[slot0_r2]);
      end
      if (alloc_r2[1]) begin
        assert (in_queue[slot1_r2]);
      end

      // Exclusive ownership
      assert ((referenced & u_rcm.rdd_rcm_free_q) == {RDD_SLOTS{1'b0}});
      assert ((referenced & queued) == {RDD_SLOTS{1'b0}});
      assert ((u_rcm.rdd_rcm_alloc_row & mapped_rows) == {RDD_SLOTS{1'b0}});

      // Leaks
      for (slot = 0; slot < RDD_SLOTS; slot = slot + 1) begin
        assert (!referenced[slot] || column[slot]);
        assert (limbo_cnt_q[slot] <= LIMBO_MAX);
      end
    end
  end

endmodule
