// Merging proof harness for rdd_vsb on the reduced build

// The data task assumes what the control task proves
`ifdef RDD_FORMAL_DATA
`define RDD_CONTROL assume
`else
`define RDD_CONTROL assert
`endif

module rdd_vsb_merge_formal (
    input wire clk,
    input wire [1:0] store_pick,
    input wire [1:0] device_pick,
    input wire [1:0] fence_pick,
    input wire [1:0] addr_bit3_pick,
    input wire [3:0] gran_pick,
    input wire [15:0] mask_pick,
    input wire [127:0] data_pick,
    input wire [3:0] byte_pick,
    input wire stg_other_ok,
    input wire [1:0] close_pick,
    input wire commit_pick,
    input wire commit_both_pick,
    input wire halt_pick,
    input wire discard_pick,
    input wire rel_ready_pick,
    input wire bvalid_pick,
    input wire berr_pick,
    input wire [33:0] lookup_line_pick
);

  `include "rdd_defs.vh"

  localparam SEQ_W = 4;
  localparam SEQS = 1 << SEQ_W;
  localparam GRAN_PICK_W = 2;
  localparam STALL_MAX = 8;
  localparam STAGE_DEPTH = 8;
  localparam STAGE_W = 3;

  localparam [1:0] PHASE_RUN = 2'd0;
  localparam [1:0] PHASE_HALT = 2'd1;

  // Entry states
  localparam [1:0] ENT_FREE = 2'd0;
  localparam [1:0] ENT_HELD = 2'd1;
  localparam [1:0] ENT_VERIFIED = 2'd2;
  localparam [1:0] ENT_SENT = 2'd3;

  // Reset in the first two cycles
  // The unit's port is released after the first cycle and its reset stage holds the unit for
  // one more, so the unit and the models here leave reset together.
  reg  port_reset_done = 1'b0;
  reg  reset_done = 1'b0;
  wire rst_n = reset_done;

  always @(posedge clk) begin
    port_reset_done <= 1'b1;
    reset_done <= port_reset_done;
  end

  // Watched byte lane, fixed from the reset cycle on
  reg [3:0] watch_q;

  always @(posedge clk) begin
    if (!reset_done) begin
      watch_q <= byte_pick;
    end
  end

  wire [6:0] watch_lsb = {watch_q, 3'b000};

  wire vsb_rel_valid;
  wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  wire [RDD_AXI_DATA_W-1:0] vsb_rel_data;
  wire [RDD_AXI_STRB_W-1:0] vsb_rel_strb;
  wire vsb_rel_device;
  wire vsb_fence_hold;
  wire vsb_drained;
  wire vsb_space_ok;
  wire vsb_wr_err_valid;
  wire [RDD_PADDR_W-1:0] vsb_wr_err_addr;

  wire [2*RDD_REC_W-1:0] rec_r1;
  reg [2*RDD_TAG_W-1:0] lane_tag_r2;
  reg [1:0] close_r2;
  reg commit_valid;
  reg [RDD_TAG_W-1:0] commit_tag;
  reg [RDD_TAG_W-1:0] target_tag;
  reg discard;
  reg [3:0] sent_open_q;

  wire stg_rel_bvalid = bvalid_pick && (sent_open_q != 4'd0);

  rdd_vsb u_vsb (
      .clk(clk),
      .rst_n(port_reset_done),
      .rbk_split_q(1'b0),
      .rbk_switch_busy(1'b0),
      .stg_main_rec_r1(rec_r1),
      .stg_chk_rec_r1({(2 * RDD_REC_W) {1'b0}}),
      .ivl_lane_tag_r2(lane_tag_r2),
      .ivl_close_r2(close_r2),
      .ivl_commit_valid(commit_valid),
      .ivl_commit_tag(commit_tag),
      .ivl_target_tag(target_tag),
      .rbk_discard(discard),
      .err_uncorr(1'b0),
      .stg_lookup_line(lookup_line_pick),
      .stg_lookup_next_line(lookup_line_pick),
      .vsb_lookup_keep_hit(),
      .vsb_lookup_next_hit(),
      .stg_chk_lookup_line({RDD_LINE_W{1'b0}}),
      .stg_chk_lookup_next_line({RDD_LINE_W{1'b0}}),
      .vsb_chk_lookup_keep_hit(),
      .vsb_chk_lookup_next_hit(),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .vsb_rel_core(),
      .stg_rel_ready(rel_ready_pick),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(berr_pick),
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

  wire rel_fire = vsb_rel_valid && rel_ready_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_open_q <= 4'd0;
    end else begin
      sent_open_q <= sent_open_q + {3'b000, rel_fire} - {3'b000, stg_rel_bvalid};
    end
  end

  // stg model. Granules come from a set of four, so neighbouring stores
  // often share one and stores to one granule can sit in different entries.

  reg ready_q;
  reg [1:0] phase_q;
  reg [2:0] halt_cycles_q;
  wire [1:0] lane_valid = {store_pick[1] & store_pick[0], store_pick[0]} & {2{ready_q}};

  // Record fields in r1. Only these are registered, so every other record
  // bit is a constant zero in the induction as well.
  reg [1:0] r1_valid_q;
  reg [2*GRAN_PICK_W-1:0] r1_gran_q;
  reg [1:0] r1_device_q;
  reg [1:0] r1_fence_q;
  reg [1:0] r1_addr_bit3_q;
  reg [15:0] r1_mask_q;
  reg [127:0] r1_data_q;
  reg [RDD_REC_W-1:0] rec_lane[0:1];

  always @(*) begin : build_records
    integer lane;

    for (lane = 0; lane < 2; lane = lane + 1) begin
      rec_lane[lane] = {RDD_REC_W{1'b0}};
      rec_lane[lane][RDD_REC_VALID_BIT] = r1_valid_q[lane];
      rec_lane[lane][RDD_REC_STORE_BIT] = 1'b1;
      rec_lane[lane][RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = r1_device_q[lane];
      rec_lane[lane][RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE] = r1_fence_q[lane];
      rec_lane[lane][RDD_REC_MASK_LSB+:8] = r1_mask_q[lane*8+:8];
      rec_lane[lane][RDD_REC_SDATA_LSB+:RDD_XLEN] = r1_data_q[lane*RDD_XLEN+:RDD_XLEN];
      rec_lane[lane][RDD_REC_SADDR_LSB+3] = r1_addr_bit3_q[lane];
      rec_lane[lane][RDD_REC_SADDR_LSB+RDD_GRAN_LSB+:GRAN_PICK_W] =
          r1_gran_q[lane*GRAN_PICK_W+:GRAN_PICK_W];
    end
  end

  assign rec_r1 = {rec_lane[1], rec_lane[0]};

  // ivl model: open tag, up to RDD_PENDING closed intervals, commits in order

  reg [RDD_TAG_W-1:0] open_tag_q;
  reg [1:0] pend_cnt_q;
  reg [2:0] close_age_q;
  wire [1:0] valid_r1 = r1_valid_q;
  reg [1:0] close_r1;

  always @(*) begin
    close_r1 = RDD_CLOSE_NONE;
    if (pend_cnt_q != RDD_PENDING[1:0] && phase_q == PHASE_RUN) begin
      case (close_pick)
        RDD_CLOSE_L0: close_r1 = valid_r1[0] ? RDD_CLOSE_L0 : RDD_CLOSE_NONE;
        RDD_CLOSE_L1: close_r1 = valid_r1[1] ? RDD_CLOSE_L1 : RDD_CLOSE_NONE;
        RDD_CLOSE_EMPTY: close_r1 = (valid_r1 == 2'b00) ? RDD_CLOSE_EMPTY : RDD_CLOSE_NONE;
        default: close_r1 = RDD_CLOSE_NONE;
      endcase
    end
  end

  // A commit covers the oldest pending interval, or both
  wire do_commit = commit_pick && (pend_cnt_q != 2'd0) && (close_age_q >= 3'd2) &&
      (phase_q == PHASE_RUN);
  wire [1:0] commit_cnt = (commit_both_pick && pend_cnt_q == 2'd2) ? 2'd2 : 2'd1;
  wire [RDD_TAG_W-1:0] commit_tag_next = target_tag + {{(RDD_TAG_W - 2) {1'b0}}, commit_cnt};
  wire do_halt = (phase_q == PHASE_RUN) && halt_pick;
  wire do_discard = (phase_q == PHASE_HALT) && (halt_cycles_q >= 3'd4) && discard_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      phase_q <= PHASE_RUN;
      halt_cycles_q <= 3'd0;
      r1_valid_q <= 2'b00;
      lane_tag_r2 <= {(2 * RDD_TAG_W) {1'b0}};
      close_r2 <= RDD_CLOSE_NONE;
      commit_valid <= 1'b0;
      commit_tag <= {RDD_TAG_W{1'b0}};
      target_tag <= {RDD_TAG_W{1'b0}};
      discard <= 1'b0;
      open_tag_q <= {{(RDD_TAG_W - 1) {1'b0}}, 1'b1};
      pend_cnt_q <= 2'd0;
      close_age_q <= 3'd0;
    end else begin
      ready_q <= vsb_space_ok && stg_other_ok && (phase_q == PHASE_RUN) && !do_halt;
      r1_valid_q <= lane_valid;
      r1_gran_q <= gran_pick;
      r1_device_q <= device_pick;
      r1_fence_q <= fence_pick;
      r1_addr_bit3_q <= addr_bit3_pick;
      r1_mask_q <= mask_pick;
      r1_data_q <= data_pick;

      lane_tag_r2 <= {(close_r1 == RDD_CLOSE_L0) ? open_tag_q + 1'b1 : open_tag_q, open_tag_q};
      close_r2 <= close_r1;
      commit_valid <= do_commit;
      commit_tag <= commit_tag_next;
      discard <= do_discard;

      if (close_r1 != RDD_CLOSE_NONE) begin
        open_tag_q  <= open_tag_q + 1'b1;
        close_age_q <= 3'd0;
      end else if (close_age_q != 3'd7) begin
        close_age_q <= close_age_q + 3'd1;
      end
      if (do_commit) begin
        target_tag <= commit_tag_next;
      end
      pend_cnt_q <= pend_cnt_q + {1'b0, close_r1 != RDD_CLOSE_NONE} -
          (do_commit ? commit_cnt : 2'd0);

      // Rollback: retirement stops, then one discard drops every pending
      // interval and the open one restarts after the target
      case (phase_q)
        PHASE_RUN: begin
          if (do_halt) begin
            phase_q <= PHASE_HALT;
            halt_cycles_q <= 3'd0;
          end
        end
        default: begin
          if (halt_cycles_q != 3'd7) begin
            halt_cycles_q <= halt_cycles_q + 3'd1;
          end
          if (do_discard) begin
            phase_q <= PHASE_RUN;
            pend_cnt_q <= 2'd0;
            open_tag_q <= target_tag + 1'b1;
          end
        end
      endcase
    end
  end

  // Stores in r2, as the buffer sees them

  reg [1:0] r2_store_q;
  reg [2*GRAN_PICK_W-1:0] r2_gran_q;
  reg [1:0] r2_device_q;
  reg [1:0] r2_addr_bit3_q;
  reg [15:0] r2_mask_q;
  reg [127:0] r2_data_q;

  always @(posedge clk) begin
    r2_gran_q <= r1_gran_q;
    r2_device_q <= r1_device_q;
    r2_addr_bit3_q <= r1_addr_bit3_q;
    r2_mask_q <= r1_mask_q;
    r2_data_q <= r1_data_q;
  end

  // Granule mask and watched byte of each lane: the doubleword sits in the
  // half that address bit 3 selects
  reg [15:0] lane_strb[0:1];
  reg [ 7:0] lane_byte[0:1];

  always @(*) begin : place_lanes
    integer lane;
    reg [63:0] dword;

    for (lane = 0; lane < 2; lane = lane + 1) begin
      dword = r2_data_q[lane*64+:64];
      if (r2_addr_bit3_q[lane]) begin
        lane_strb[lane] = {r2_mask_q[lane*8+:8], 8'h00};
      end else begin
        lane_strb[lane] = {8'h00, r2_mask_q[lane*8+:8]};
      end
      lane_byte[lane] = dword[watch_lsb[5:0]+:8];
    end
  end

  // Shadow of every buffer entry by sequence number

  reg [1:0] ent_state_q[0:SEQS-1];
  reg [RDD_TAG_W-1:0] ent_tag_q[0:SEQS-1];
  reg [GRAN_PICK_W-1:0] ent_gran_q[0:SEQS-1];
  reg [15:0] ent_strb_q[0:SEQS-1];
  reg [7:0] ent_byte_q[0:SEQS-1];
  reg ent_dev_q[0:SEQS-1];
  reg ent_merged_q[0:SEQS-1];
  reg ent_overlap_q[0:SEQS-1];
  reg [SEQ_W-1:0] ent_next_q;
  reg tail_open_q;
  reg [SEQ_W-1:0] rel_next_q;
  reg [3:0] stall_q;
  reg [SEQ_W-1:0] restart_seq;

  reg [RDD_TAG_W-1:0] old_target_q;
  wire [RDD_TAG_W-1:0] commit_window = commit_tag - old_target_q;
  wire [SEQ_W-1:0] tail_seq = ent_next_q - 1'b1;
  reg verified_waiting;

  always @(*) begin
    verified_waiting = (ent_state_q[rel_next_q] == ENT_VERIFIED);
  end

  // A store merges into the open tail entry of its own granule and interval,
  // and neither store may be a device store. Lane 0 goes first, and a close
  // after lane 0 shuts the tail before lane 1.
  reg merge_a;
  reg [SEQ_W-1:0] seq_a;
  reg [15:0] strb_a;
  reg [7:0] byte_a;
  reg open_a;
  reg [SEQ_W-1:0] next_a;
  reg merge_b;
  reg [SEQ_W-1:0] seq_b;
  reg [15:0] strb_b;
  reg [7:0] byte_b;
  reg open_b;
  reg [SEQ_W-1:0] next_b;
  reg [GRAN_PICK_W-1:0] gran_a;
  reg [RDD_TAG_W-1:0] tag_a;
  reg dev_a;

  always @(*) begin : shadow_merge
    reg [GRAN_PICK_W-1:0] gran0;
    reg [GRAN_PICK_W-1:0] gran1;
    reg [  RDD_TAG_W-1:0] tag0;
    reg [  RDD_TAG_W-1:0] tag1;

    gran0 = r2_gran_q[0+:GRAN_PICK_W];
    gran1 = r2_gran_q[GRAN_PICK_W+:GRAN_PICK_W];
    tag0 = lane_tag_r2[0+:RDD_TAG_W];
    tag1 = lane_tag_r2[RDD_TAG_W+:RDD_TAG_W];

    // Lane 0
    merge_a = r2_store_q[0] && tail_open_q && gran0 == ent_gran_q[tail_seq] &&
        tag0 == ent_tag_q[tail_seq] && !r2_device_q[0] && !ent_dev_q[tail_seq];
    seq_a = tail_seq;
    strb_a = ent_strb_q[tail_seq];
    byte_a = ent_byte_q[tail_seq];
    gran_a = ent_gran_q[tail_seq];
    tag_a = ent_tag_q[tail_seq];
    dev_a = ent_dev_q[tail_seq];
    open_a = tail_open_q;
    next_a = ent_next_q;
    if (r2_store_q[0]) begin
      if (merge_a) begin
        strb_a = strb_a | lane_strb[0];
      end else begin
        seq_a  = ent_next_q;
        next_a = ent_next_q + 1'b1;
        strb_a = lane_strb[0];
        gran_a = gran0;
        tag_a  = tag0;
        dev_a  = r2_device_q[0];
        open_a = 1'b1;
      end
      if (lane_strb[0][watch_q]) begin
        byte_a = lane_byte[0];
      end
    end
    if (close_r2 == RDD_CLOSE_L0) begin
      open_a = 1'b0;
    end

    // Lane 1 against the tail lane 0 left
    merge_b = r2_store_q[1] && open_a && gran1 == gran_a && tag1 == tag_a &&
        !r2_device_q[1] && !dev_a;
    seq_b = seq_a;
    strb_b = strb_a;
    byte_b = byte_a;
    open_b = open_a;
    next_b = next_a;
    if (r2_store_q[1]) begin
      if (merge_b) begin
        strb_b = strb_b | lane_strb[1];
      end else begin
        seq_b  = next_a;
        next_b = next_a + 1'b1;
        strb_b = lane_strb[1];
        byte_b = 8'h00;
        open_b = 1'b1;
      end
      if (lane_strb[1][watch_q]) begin
        byte_b = lane_byte[1];
      end
    end
    if (close_r2 == RDD_CLOSE_L1 || close_r2 == RDD_CLOSE_EMPTY) begin
      open_b = 1'b0;
    end
  end

  // Oldest held entry, where numbering restarts after a discard
  always @(*) begin : first_held
    integer step;
    reg stop;
    reg [SEQ_W-1:0] seq;

    restart_seq = ent_next_q;
    stop = 1'b0;
    for (step = 0; step < SEQS; step = step + 1) begin
      seq = rel_next_q + step[SEQ_W-1:0];
      if (!stop) begin
        if (seq == ent_next_q) begin
          stop = 1'b1;
        end else if (ent_state_q[seq] == ENT_HELD) begin
          restart_seq = seq;
          stop = 1'b1;
        end
      end
    end
  end

  wire [SEQ_W-1:0] rel_seq = rel_next_q;

  always @(posedge clk or negedge rst_n) begin : shadow_regs
    integer seq;

    if (!rst_n) begin
      for (seq = 0; seq < SEQS; seq = seq + 1) begin
        ent_state_q[seq] <= ENT_FREE;
      end
      ent_next_q <= {SEQ_W{1'b0}};
      tail_open_q <= 1'b0;
      rel_next_q <= {SEQ_W{1'b0}};
      old_target_q <= {RDD_TAG_W{1'b0}};
      r2_store_q <= 2'b00;
      stall_q <= 4'd0;
    end else begin
      old_target_q <= target_tag;
      r2_store_q   <= valid_r1 & ~{2{discard}};

      for (seq = 0; seq < SEQS; seq = seq + 1) begin
        // Commit of (target, commit]
        if (commit_valid && ent_state_q[seq] == ENT_HELD &&
            (ent_tag_q[seq] - old_target_q) != {RDD_TAG_W{1'b0}} &&
            (ent_tag_q[seq] - old_target_q) <= commit_window) begin
          ent_state_q[seq] <= ENT_VERIFIED;
        end
        // Discard of everything unverified
        if (discard && ent_state_q[seq] == ENT_HELD) begin
          ent_state_q[seq] <= ENT_FREE;
        end
        if (rel_fire && rel_seq == seq[SEQ_W-1:0]) begin
          ent_state_q[seq] <= ENT_SENT;
        end
      end

      // Stores of r2, merged or in new entries
      if (discard) begin
        ent_next_q  <= restart_seq;
        tail_open_q <= 1'b0;
      end else begin
        ent_next_q  <= next_b;
        tail_open_q <= open_b;
      end
      if (r2_store_q[0] && !discard) begin
        ent_strb_q[seq_a] <= strb_a;
        ent_byte_q[seq_a] <= byte_a;
        if (!merge_a) begin
          ent_state_q[seq_a] <= ENT_HELD;
          ent_tag_q[seq_a] <= lane_tag_r2[0+:RDD_TAG_W];
          ent_gran_q[seq_a] <= r2_gran_q[0+:GRAN_PICK_W];
          ent_dev_q[seq_a] <= r2_device_q[0];
          ent_merged_q[seq_a] <= 1'b0;
          ent_overlap_q[seq_a] <= 1'b0;
        end else begin
          ent_merged_q[seq_a] <= 1'b1;
          if ((ent_strb_q[seq_a] & lane_strb[0]) != 16'h0000) begin
            ent_overlap_q[seq_a] <= 1'b1;
          end
        end
      end
      if (r2_store_q[1] && !discard) begin
        ent_strb_q[seq_b] <= strb_b;
        ent_byte_q[seq_b] <= byte_b;
        if (!merge_b) begin
          ent_state_q[seq_b] <= ENT_HELD;
          ent_tag_q[seq_b] <= lane_tag_r2[RDD_TAG_W+:RDD_TAG_W];
          ent_gran_q[seq_b] <= r2_gran_q[GRAN_PICK_W+:GRAN_PICK_W];
          ent_dev_q[seq_b] <= r2_device_q[1];
          ent_merged_q[seq_b] <= 1'b0;
          ent_overlap_q[seq_b] <= 1'b0;
        end else begin
          ent_merged_q[seq_b] <= 1'b1;
          if ((strb_a & lane_strb[1]) != 16'h0000) begin
            ent_overlap_q[seq_b] <= 1'b1;
          end
        end
      end

      if (rel_fire) begin
        rel_next_q <= rel_next_q + 1'b1;
      end

      if (verified_waiting && !vsb_rel_valid) begin
        if (stall_q != 4'hF) begin
          stall_q <= stall_q + 4'd1;
        end
      end else begin
        stall_q <= 4'd0;
      end
    end
  end

  // Induction invariants

  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;

  wire [PTR_W-1:0] head = u_vsb.rdd_vsb_head_q;
  wire [PTR_W-1:0] tail = u_vsb.rdd_vsb_tail_q;
  wire [PTR_W-1:0] rel_ptr = u_vsb.rdd_vsb_rel_q;
  wire [PTR_W-1:0] sent = u_vsb.rdd_vsb_sent_q;
  wire [PTR_W-1:0] count = tail - head;
  wire [RDD_VSB_ENTRIES-1:0] entry_valid = u_vsb.u_entries.rdd_vsb_valid_q;
  wire [RDD_VSB_ENTRIES-1:0] entry_verified = u_vsb.u_entries.rdd_vsb_verified_q;
  wire [RDD_VSB_ENTRIES-1:0] entry_dev = u_vsb.u_entries.rdd_vsb_dev_q;
  wire read_valid = u_vsb.u_rel.rdd_vsb_read_valid_q;
  wire [RDD_GRAN_W-1:0] read_gran = u_vsb.u_rel.rdd_vsb_read_gran_q;
  wire [15:0] read_mask = u_vsb.u_rel.rdd_vsb_read_mask_q;
  wire read_dev = u_vsb.u_rel.rdd_vsb_read_dev_q;
  wire [127:0] read_data = u_vsb.u_rel.rdd_vsb_read_bypass_q ?
      u_vsb.u_rel.rdd_vsb_read_bypass_data_q : u_vsb.u_data_ram.g_flops.rd_data_q;
  wire [1:0] out_count = u_vsb.u_rel.rdd_vsb_out_count_q;
  wire out_rd = u_vsb.u_rel.rdd_vsb_out_rd_q;
  wire out_wr = u_vsb.u_rel.rdd_vsb_out_wr_q;
  wire [1:0] store_r2 = u_vsb.rdd_vsb_store_r2;
  wire [2*RDD_PADDR_W-1:0] addr_r2 = u_vsb.rdd_vsb_addr_r2;
  wire open_q = u_vsb.u_tail.rdd_vsb_open_q;
  wire open_full = u_vsb.u_tail.rdd_vsb_open_full_q;
  wire [IDX_W-1:0] open_idx = u_vsb.u_tail.rdd_vsb_open_idx_q;
  wire [RDD_GRAN_W-1:0] open_gran = u_vsb.u_tail.rdd_vsb_open_gran_q;
  wire [RDD_TAG_W-1:0] open_entry_tag = u_vsb.u_tail.rdd_vsb_open_tag_q;
  wire open_dev = u_vsb.u_tail.rdd_vsb_open_dev_q;
  wire [127:0] open_data = u_vsb.u_tail.rdd_vsb_open_data_q;
  wire [STAGE_W-1:0] stage_rd = u_vsb.u_tail.rdd_vsb_stage_rd_q;
  wire [STAGE_W-1:0] stage_wr = u_vsb.u_tail.rdd_vsb_stage_wr_q;
  wire [STAGE_W:0] stage_count = u_vsb.u_tail.rdd_vsb_stage_count_q;

  // Sequence number of the head entry
  wire [SEQ_W-1:0] base_seq = rel_next_q - sent[SEQ_W-1:0];
  wire [IDX_W-1:0] last_idx = tail[IDX_W-1:0] - 1'b1;
  wire [PTR_W-1:0] issued = rel_ptr - head;
  wire [3:0] stores_r1 = {3'd0, valid_r1[0]} + {3'd0, valid_r1[1]};
  wire [3:0] stores_r2 = {3'd0, store_r2[0]} + {3'd0, store_r2[1]};
  wire [4:0] space_used = {1'b0, count} + {1'b0, stores_r1} + {1'b0, stores_r2} +
      {3'd0, ready_q, 1'b0} + {3'd0, vsb_space_ok, 1'b0};
  wire [4:0] stage_used = {1'b0, stage_count} + {4'd0, open_full} + {1'b0, stores_r2};
  wire [RDD_TAG_W-1:0] open_span = open_tag_q - old_target_q;
  wire [RDD_TAG_W-1:0] commit_span = target_tag - old_target_q;
  wire [RDD_TAG_W-1:0] lane_step = lane_tag_r2[RDD_TAG_W+:RDD_TAG_W] - lane_tag_r2[0+:RDD_TAG_W];

  function [RDD_GRAN_W-1:0] pick_gran;
    input [GRAN_PICK_W-1:0] gran;
    begin
      pick_gran = {{(RDD_GRAN_W - GRAN_PICK_W) {1'b0}}, gran};
    end
  endfunction

  // Watched byte of every entry outside the tail register: the youngest
  // staged copy, or the RAM word once none is left
  reg [7:0] stage_byte[0:STAGE_DEPTH-1];
  reg [7:0] entry_byte[0:RDD_VSB_ENTRIES-1];

  always @(*) begin : staged_bytes
    integer idx;
    integer k;
    reg [STAGE_W-1:0] slot;

    for (k = 0; k < STAGE_DEPTH; k = k + 1) begin
      stage_byte[k] = u_vsb.u_tail.rdd_vsb_stage_data_q[k][watch_lsb+:8];
    end
    for (idx = 0; idx < RDD_VSB_ENTRIES; idx = idx + 1) begin
      entry_byte[idx] = u_vsb.u_data_ram.g_flops.mem_q[idx][watch_lsb+:8];
      for (k = 0; k < STAGE_DEPTH; k = k + 1) begin
        slot = stage_rd + k[STAGE_W-1:0];
        if (k < stage_count && u_vsb.u_tail.rdd_vsb_stage_idx_q[slot] == idx[IDX_W-1:0]) begin
          entry_byte[idx] = stage_byte[slot];
        end
      end
    end
  end

  // The unit leaves reset together with the models, and the ring stays in
  // its lockstep layout
  always @(*) begin
    `RDD_CONTROL(u_vsb.rdd_vsb_rst_n == reset_done);
    `RDD_CONTROL(u_vsb.rdd_vsb_split_q == 1'b0);
  end

  always @(*) begin : invariants
    integer idx;
    integer seq;
    reg [IDX_W-1:0] pos;
    reg [IDX_W-1:0] next;
    reg [SEQ_W-1:0] entry_seq;
    reg [SEQ_W-1:0] read_seq;
    reg [RDD_TAG_W-1:0] offset;
    reg [RDD_TAG_W-1:0] next_offset;
    reg [SEQ_W-1:0] ahead;

    if (reset_done) begin
      // Neighbour models
      `RDD_CONTROL(phase_q == PHASE_RUN || phase_q == PHASE_HALT);
      `RDD_CONTROL(pend_cnt_q <= RDD_PENDING);
      `RDD_CONTROL(open_tag_q - target_tag == {2'b00, pend_cnt_q} + 1'b1);
      `RDD_CONTROL(u_vsb.rdd_vsb_target_tag_q == old_target_q);
      if (commit_valid) begin
        `RDD_CONTROL(commit_tag == target_tag);
        `RDD_CONTROL(commit_span != {RDD_TAG_W{1'b0}});
        `RDD_CONTROL(commit_span <= 2);
      end else begin
        `RDD_CONTROL(old_target_q == target_tag);
      end
      `RDD_CONTROL(sent_open_q == sent);
      `RDD_CONTROL(!valid_r1[1] || valid_r1[0]);
      `RDD_CONTROL(store_r2 == r2_store_q);
      `RDD_CONTROL(!store_r2[1] || store_r2[0]);
      if (phase_q == PHASE_HALT) begin
        `RDD_CONTROL(!ready_q);
        if (halt_cycles_q >= 3'd1) begin
          `RDD_CONTROL(valid_r1 == 2'b00);
          `RDD_CONTROL(!commit_valid);
        end
        if (halt_cycles_q >= 3'd2) begin
          `RDD_CONTROL(store_r2 == 2'b00);
          `RDD_CONTROL(close_r2 == RDD_CLOSE_NONE);
        end
      end
      if (discard) begin
        `RDD_CONTROL(!ready_q);
        `RDD_CONTROL(valid_r1 == 2'b00);
        `RDD_CONTROL(store_r2 == 2'b00);
        `RDD_CONTROL(close_r2 == RDD_CLOSE_NONE);
        `RDD_CONTROL(!commit_valid);
      end
      if (close_r2 != RDD_CLOSE_NONE) begin
        `RDD_CONTROL(pend_cnt_q != 2'd0);
        `RDD_CONTROL(close_age_q == 3'd0);
      end
      if (close_r2 == RDD_CLOSE_L0) begin
        `RDD_CONTROL(store_r2[0]);
      end
      if (close_r2 == RDD_CLOSE_L1) begin
        `RDD_CONTROL(store_r2[1]);
      end
      if (close_r2 == RDD_CLOSE_EMPTY) begin
        `RDD_CONTROL(store_r2 == 2'b00);
      end

      // Record fields in r2 are the harness copies
      `RDD_CONTROL(addr_r2[RDD_GRAN_LSB+:RDD_GRAN_W] == pick_gran(r2_gran_q[0+:GRAN_PICK_W]));
      `RDD_CONTROL(addr_r2[RDD_PADDR_W+RDD_GRAN_LSB+:RDD_GRAN_W] == pick_gran(
                   r2_gran_q[GRAN_PICK_W+:GRAN_PICK_W]));
      `RDD_CONTROL(addr_r2[3] == r2_addr_bit3_q[0]);
      `RDD_CONTROL(addr_r2[RDD_PADDR_W+3] == r2_addr_bit3_q[1]);
`ifdef RDD_FORMAL_DATA
      assert (u_vsb.rdd_vsb_sdata_r2 == r2_data_q);
`endif
      `RDD_CONTROL(u_vsb.rdd_vsb_smask_r2 == r2_mask_q);
      `RDD_CONTROL(u_vsb.rdd_vsb_dev_r2 == r2_device_q);

      // Buffer occupancy and the space the ready stands for
      `RDD_CONTROL(count <= RDD_VSB_ENTRIES);
      `RDD_CONTROL(space_used <= RDD_VSB_ENTRIES);
      `RDD_CONTROL(issued <= count);
      `RDD_CONTROL({1'b0, issued} == {1'b0, sent} + {3'b000, out_count} + {4'b0000, read_valid});
      `RDD_CONTROL({1'b0, out_count} + {2'b00, read_valid} <= 3'd2);
      `RDD_CONTROL(out_wr == (out_rd ^ out_count[0]));
      `RDD_CONTROL(ent_next_q == base_seq + count[SEQ_W-1:0]);

      // Staging never overflows
      `RDD_CONTROL(stage_count <= STAGE_DEPTH);
      `RDD_CONTROL(stage_wr == stage_rd + stage_count[STAGE_W-1:0]);
      `RDD_CONTROL(stage_used <= 5'd8);
      `RDD_CONTROL(stage_used + {1'b0, stores_r1} + {3'd0, vsb_space_ok, 1'b0} <= 5'd9);
      `RDD_CONTROL(stage_used + {3'd0, vsb_space_ok, 1'b0} <= 5'd8);
      `RDD_CONTROL(stage_used + {3'd0, ready_q, 1'b0} <= 5'd8);

      // Release pipeline carries the next entries
      if (out_count != 2'd0) begin
        `RDD_CONTROL(u_vsb.u_rel.rdd_vsb_out_gran_q[out_rd] == pick_gran(ent_gran_q[rel_next_q]));
        `RDD_CONTROL(u_vsb.u_rel.rdd_vsb_out_mask_q[out_rd] == ent_strb_q[rel_next_q]);
        `RDD_CONTROL(u_vsb.u_rel.rdd_vsb_out_dev_q[out_rd] == ent_dev_q[rel_next_q]);
`ifdef RDD_FORMAL_DATA
        if (ent_strb_q[rel_next_q][watch_q]) begin
          assert (u_vsb.u_rel.rdd_vsb_out_data_q[out_rd][watch_lsb+:8] == ent_byte_q[rel_next_q]);
        end
`endif
      end
      if (out_count == 2'd2) begin
        read_seq = rel_next_q + 1'b1;
        `RDD_CONTROL(u_vsb.u_rel.rdd_vsb_out_gran_q[!out_rd] == pick_gran(ent_gran_q[read_seq]));
        `RDD_CONTROL(u_vsb.u_rel.rdd_vsb_out_mask_q[!out_rd] == ent_strb_q[read_seq]);
        `RDD_CONTROL(u_vsb.u_rel.rdd_vsb_out_dev_q[!out_rd] == ent_dev_q[read_seq]);
`ifdef RDD_FORMAL_DATA
        if (ent_strb_q[read_seq][watch_q]) begin
          assert (u_vsb.u_rel.rdd_vsb_out_data_q[!out_rd][watch_lsb+:8] == ent_byte_q[read_seq]);
        end
`endif
      end
      if (read_valid) begin
        read_seq = rel_next_q + {2'b00, out_count};
        `RDD_CONTROL(read_gran == pick_gran(ent_gran_q[read_seq]));
        `RDD_CONTROL(read_mask == ent_strb_q[read_seq]);
        `RDD_CONTROL(read_dev == ent_dev_q[read_seq]);
`ifdef RDD_FORMAL_DATA
        if (ent_strb_q[read_seq][watch_q]) begin
          assert (read_data[watch_lsb+:8] == ent_byte_q[read_seq]);
        end
`endif
      end

      // Stores on their way in
      if (store_r2[0] && count != {PTR_W{1'b0}} && !entry_verified[last_idx]) begin
        `RDD_CONTROL(
            u_vsb.u_entries.rdd_vsb_tag_q[last_idx] - old_target_q <=
                lane_tag_r2[0+:RDD_TAG_W] - old_target_q);
      end
      if (store_r2[0]) begin
        `RDD_CONTROL(
            lane_tag_r2[0+:RDD_TAG_W] == open_tag_q - {3'b000, close_r2 != RDD_CLOSE_NONE});
      end
      if (store_r2[1]) begin
        `RDD_CONTROL(lane_step == {3'b000, close_r2 == RDD_CLOSE_L0});
      end

      // Open tail granule is the newest entry, and its data waits in the
      // tail register until it is staged
      `RDD_CONTROL(open_q == tail_open_q);
      if (open_q) begin
        `RDD_CONTROL(open_full);
      end
      if (open_full) begin
        `RDD_CONTROL(count != {PTR_W{1'b0}});
        `RDD_CONTROL(open_idx == last_idx);
        `RDD_CONTROL(open_gran == u_vsb.u_entries.rdd_vsb_gran_q[last_idx]);
        `RDD_CONTROL(open_entry_tag == u_vsb.u_entries.rdd_vsb_tag_q[last_idx]);
        `RDD_CONTROL(open_dev == entry_dev[last_idx]);
        `RDD_CONTROL(!entry_verified[last_idx]);
        `RDD_CONTROL(issued != count);
`ifdef RDD_FORMAL_DATA
        if (ent_strb_q[tail_seq][watch_q]) begin
          assert (open_data[watch_lsb+:8] == ent_byte_q[tail_seq]);
        end
`endif
      end
      if (open_full && !open_q) begin
        `RDD_CONTROL(close_age_q <= 3'd1);
        `RDD_CONTROL(!commit_valid);
      end
      if (open_q && !discard) begin
        `RDD_CONTROL(
            open_entry_tag == open_tag_q - {{(RDD_TAG_W - 1) {1'b0}}, close_r2 != RDD_CLOSE_NONE});
      end

      // Every entry against its shadow
      for (idx = 0; idx < RDD_VSB_ENTRIES; idx = idx + 1) begin
        pos = idx[IDX_W-1:0] - head[IDX_W-1:0];
        next = idx[IDX_W-1:0] + 1'b1;
        entry_seq = base_seq + {1'b0, pos};
        offset = u_vsb.u_entries.rdd_vsb_tag_q[idx] - old_target_q;
        next_offset = u_vsb.u_entries.rdd_vsb_tag_q[next] - old_target_q;
        `RDD_CONTROL(entry_valid[idx] == ({1'b0, pos} < count));
        if (entry_valid[idx]) begin
          `RDD_CONTROL(u_vsb.u_entries.rdd_vsb_gran_q[idx] == pick_gran(ent_gran_q[entry_seq]));
          `RDD_CONTROL(ent_tag_q[entry_seq] == u_vsb.u_entries.rdd_vsb_tag_q[idx]);
          `RDD_CONTROL(u_vsb.u_entries.rdd_vsb_mask_q[idx] == ent_strb_q[entry_seq]);
          `RDD_CONTROL(entry_dev[idx] == ent_dev_q[entry_seq]);
          if ({1'b0, pos} < sent) begin
            `RDD_CONTROL(ent_state_q[entry_seq] == ENT_SENT);
          end else begin
            `RDD_CONTROL(ent_state_q[entry_seq] == (entry_verified[idx] ? ENT_VERIFIED : ENT_HELD));
          end
          if ({1'b0, pos} < issued) begin
            `RDD_CONTROL(entry_verified[idx]);
          end
`ifdef RDD_FORMAL_DATA
          if (!(open_full && open_idx == idx[IDX_W-1:0]) && ent_strb_q[entry_seq][watch_q]) begin
            assert (entry_byte[idx] == ent_byte_q[entry_seq]);
          end
`endif
          if (!entry_verified[idx] && !discard) begin
            `RDD_CONTROL(offset != {RDD_TAG_W{1'b0}});
            `RDD_CONTROL(offset <= open_span);
          end
          // Verified entries come first, and tags grow towards the tail
          if ({1'b0, pos} + 1'b1 < count) begin
            if (entry_verified[next]) begin
              `RDD_CONTROL(entry_verified[idx]);
            end
            if (!entry_verified[idx] && !entry_verified[next]) begin
              `RDD_CONTROL(offset <= next_offset);
            end
          end
        end
      end

      // Entries outside the buffer are free or long sent
      for (seq = 0; seq < SEQS; seq = seq + 1) begin
        ahead = seq[SEQ_W-1:0] - base_seq;
        if ({1'b0, ahead} >= {1'b0, count}) begin
          `RDD_CONTROL(ent_state_q[seq] == ENT_FREE || ent_state_q[seq] == ENT_SENT);
        end
      end

      // A waiting verified entry is already on its way out
      `RDD_CONTROL(stall_q <= 4'd2);
      if (stall_q != 4'd0) begin
        `RDD_CONTROL(out_count != 2'd0 || read_valid);
      end
      if (stall_q == 4'd2) begin
        `RDD_CONTROL(out_count != 2'd0);
      end
    end
  end

  // Covers: an entry that took a merge goes out, and one in which a later
  // store overwrote a byte of an earlier one

  always @(*) begin
    if (reset_done) begin
      cover (rel_fire && ent_merged_q[rel_next_q]);
      cover (rel_fire && ent_overlap_q[rel_next_q]);
    end
  end

  // Properties

  always @(*) begin
    if (reset_done) begin
      if (vsb_rel_valid) begin
        // Verified, next in program order, with the merged bytes
        `RDD_CONTROL(ent_state_q[rel_seq] == ENT_VERIFIED);
        `RDD_CONTROL(vsb_rel_addr == pick_gran(ent_gran_q[rel_seq]));
        `RDD_CONTROL(vsb_rel_strb == ent_strb_q[rel_seq]);
        `RDD_CONTROL(vsb_rel_device == ent_dev_q[rel_seq]);
`ifdef RDD_FORMAL_DATA
        if (vsb_rel_strb[watch_q]) begin
          assert (vsb_rel_data[watch_lsb+:8] == ent_byte_q[rel_seq]);
        end
`endif
      end
      // A verified entry at the head goes out
      `RDD_CONTROL(stall_q <= STALL_MAX);
    end
  end

endmodule
