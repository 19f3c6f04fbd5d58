// Proof harness for rdd_vsb on the reduced build
module rdd_vsb_formal (
    input wire clk,
    input wire [1:0] store_pick,
    input wire [1:0] device_pick,
    input wire [1:0] fence_pick,
    input wire [1:0] addr_bit3_pick,
    input wire [15:0] mask_pick,
    input wire [127:0] data_pick,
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
  localparam STALL_MAX = 8;

  localparam [1:0] PHASE_RUN = 2'd0;
  localparam [1:0] PHASE_HALT = 2'd1;

  // Seq states
  localparam [1:0] SEQ_FREE = 2'd0;
  localparam [1:0] SEQ_HELD = 2'd1;
  localparam [1:0] SEQ_VERIFIED = 2'd2;
  localparam [1:0] SEQ_SENT = 2'd3;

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

  // stg model. Every store gets the next sequence number as its granule, so
  // no two stores merge and each release names its store.

  reg ready_q;
  reg [1:0] phase_q;
  reg [2:0] halt_cycles_q;
  reg [SEQ_W-1:0] seq_next_q;
  reg [SEQ_W-1:0] restart_seq;
  wire [1:0] lane_valid = {store_pick[1] & store_pick[0], store_pick[0]} & {2{ready_q}};
  wire [SEQ_W-1:0] lane_seq0 = seq_next_q;
  wire [SEQ_W-1:0] lane_seq1 = seq_next_q + {{(SEQ_W - 1) {1'b0}}, lane_valid[0]};

  // Record fields in r1. Only these are registered, so every other record
  // bit is a constant zero in the induction as well.
  reg [1:0] r1_valid_q;
  reg [2*SEQ_W-1:0] r1_seq_q;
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
      rec_lane[lane][RDD_REC_SADDR_LSB+RDD_GRAN_LSB+:SEQ_W] = r1_seq_q[lane*SEQ_W+:SEQ_W];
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
      seq_next_q <= {SEQ_W{1'b0}};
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
      // A discard hands the dropped sequence numbers out again, so the stores
      // left in the buffer and the new ones stay consecutive
      if (discard) begin
        seq_next_q <= restart_seq;
      end else begin
        seq_next_q <= seq_next_q + {{(SEQ_W - 1) {1'b0}}, lane_valid[0]} +
            {{(SEQ_W - 1) {1'b0}}, lane_valid[1]};
      end
      r1_valid_q <= lane_valid;
      r1_seq_q <= {lane_seq1, lane_seq0};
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

  // Shadow of every store by sequence number

  reg [1:0] seq_state_q[0:SEQS-1];
  reg [RDD_TAG_W-1:0] seq_tag_q[0:SEQS-1];
  reg [SEQ_W-1:0] rel_next_q;
  reg [SEQ_W-1:0] r2_seq_q[0:1];
  reg [1:0] r2_store_q;
  reg [3:0] stall_q;

  wire [SEQ_W-1:0] rel_seq = vsb_rel_addr[SEQ_W-1:0];
  reg [RDD_TAG_W-1:0] old_target_q;
  wire [RDD_TAG_W-1:0] commit_window = commit_tag - old_target_q;
  reg verified_waiting;

  always @(*) begin
    verified_waiting = (seq_state_q[rel_next_q] == SEQ_VERIFIED);
  end

  // Oldest held store, where numbering restarts after a discard
  always @(*) begin : first_held
    integer step;
    reg stop;
    reg [SEQ_W-1:0] seq;

    restart_seq = seq_next_q;
    stop = 1'b0;
    for (step = 0; step < SEQS; step = step + 1) begin
      seq = rel_next_q + step[SEQ_W-1:0];
      if (!stop) begin
        if (seq == seq_next_q) begin
          stop = 1'b1;
        end else if (seq_state_q[seq] == SEQ_HELD) begin
          restart_seq = seq;
          stop = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : shadow_regs
    integer seq;

    if (!rst_n) begin
      for (seq = 0; seq < SEQS; seq = seq + 1) begin
        seq_state_q[seq] <= SEQ_FREE;
      end
      rel_next_q <= {SEQ_W{1'b0}};
      old_target_q <= {RDD_TAG_W{1'b0}};
      r2_store_q <= 2'b00;
      stall_q <= 4'd0;
    end else begin
      old_target_q <= target_tag;
      r2_store_q   <= valid_r1;
      r2_seq_q[0]  <= r1_seq_q[0+:SEQ_W];
      r2_seq_q[1]  <= r1_seq_q[SEQ_W+:SEQ_W];

      for (seq = 0; seq < SEQS; seq = seq + 1) begin
        // Commit of (target, commit]
        if (commit_valid && seq_state_q[seq] == SEQ_HELD &&
            (seq_tag_q[seq] - old_target_q) != {RDD_TAG_W{1'b0}} &&
            (seq_tag_q[seq] - old_target_q) <= commit_window) begin
          seq_state_q[seq] <= SEQ_VERIFIED;
        end
        // Discard of everything unverified
        if (discard && seq_state_q[seq] == SEQ_HELD) begin
          seq_state_q[seq] <= SEQ_FREE;
        end
        if (rel_fire && rel_seq == seq[SEQ_W-1:0]) begin
          seq_state_q[seq] <= SEQ_SENT;
        end
      end
      if (r2_store_q[0]) begin
        seq_state_q[r2_seq_q[0]] <= SEQ_HELD;
        seq_tag_q[r2_seq_q[0]]   <= lane_tag_r2[0+:RDD_TAG_W];
      end
      if (r2_store_q[1]) begin
        seq_state_q[r2_seq_q[1]] <= SEQ_HELD;
        seq_tag_q[r2_seq_q[1]]   <= lane_tag_r2[RDD_TAG_W+:RDD_TAG_W];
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
  wire read_valid = u_vsb.u_rel.rdd_vsb_read_valid_q;
  wire [RDD_GRAN_W-1:0] read_gran = u_vsb.u_rel.rdd_vsb_read_gran_q;
  wire [1:0] out_count = u_vsb.u_rel.rdd_vsb_out_count_q;
  wire out_rd = u_vsb.u_rel.rdd_vsb_out_rd_q;
  wire out_wr = u_vsb.u_rel.rdd_vsb_out_wr_q;
  wire [1:0] store_r2 = u_vsb.rdd_vsb_store_r2;
  wire [2*RDD_PADDR_W-1:0] addr_r2 = u_vsb.rdd_vsb_addr_r2;
  wire open_q = u_vsb.u_tail.rdd_vsb_open_q;
  wire [IDX_W-1:0] open_idx = u_vsb.u_tail.rdd_vsb_open_idx_q;
  wire [RDD_GRAN_W-1:0] open_gran = u_vsb.u_tail.rdd_vsb_open_gran_q;
  wire [RDD_TAG_W-1:0] open_entry_tag = u_vsb.u_tail.rdd_vsb_open_tag_q;

  // Sequence number of the head entry
  wire [SEQ_W-1:0] base_seq = rel_next_q - sent[SEQ_W-1:0];
  wire [SEQ_W-1:0] r2_first = base_seq + count[SEQ_W-1:0];
  wire [SEQ_W-1:0] r1_first = r2_first + {{(SEQ_W - 1) {1'b0}}, store_r2[0]} +
      {{(SEQ_W - 1) {1'b0}}, store_r2[1]};
  wire [IDX_W-1:0] last_idx = tail[IDX_W-1:0] - 1'b1;
  wire [PTR_W-1:0] issued = rel_ptr - head;
  wire [4:0] space_used = {1'b0, count} + {4'd0, valid_r1[0]} + {4'd0, valid_r1[1]} +
      {4'd0, store_r2[0]} + {4'd0, store_r2[1]} + {3'd0, ready_q, 1'b0} +
      {3'd0, vsb_space_ok, 1'b0};
  wire [RDD_TAG_W-1:0] open_span = open_tag_q - old_target_q;
  wire [RDD_TAG_W-1:0] commit_span = target_tag - old_target_q;
  wire [RDD_TAG_W-1:0] lane_step = lane_tag_r2[RDD_TAG_W+:RDD_TAG_W] - lane_tag_r2[0+:RDD_TAG_W];

  function [RDD_GRAN_W-1:0] seq_gran;
    input [SEQ_W-1:0] seq;
    begin
      seq_gran = {{(RDD_GRAN_W - SEQ_W) {1'b0}}, seq};
    end
  endfunction

  // The unit leaves reset together with the models, and the ring stays in
  // its lockstep layout
  always @(*) begin
    assert (u_vsb.rdd_vsb_rst_n == reset_done);
    assert (u_vsb.rdd_vsb_split_q == 1'b0);
  end

  always @(*) begin : invariants
    integer idx;
    integer seq;
    reg [IDX_W-1:0] pos;
    reg [IDX_W-1:0] next;
    reg [SEQ_W-1:0] entry_seq;
    reg [RDD_TAG_W-1:0] offset;
    reg [RDD_TAG_W-1:0] next_offset;
    reg [SEQ_W-1:0] ahead;

    if (reset_done) begin
      // Neighbour models
      assert (phase_q == PHASE_RUN || phase_q == PHASE_HALT);
      assert (pend_cnt_q <= RDD_PENDING);
      assert (open_tag_q - target_tag == {2'b00, pend_cnt_q} + 1'b1);
      assert (u_vsb.rdd_vsb_target_tag_q == old_target_q);
      if (commit_valid) begin
        assert (commit_tag == target_tag);
        assert (commit_span != {RDD_TAG_W{1'b0}});
        assert (commit_span <= 2);
      end else begin
        assert (old_target_q == target_tag);
      end
      assert (sent_open_q == sent);
      assert (!valid_r1[1] || valid_r1[0]);
      assert (store_r2 == r2_store_q);
      assert (!store_r2[1] || store_r2[0]);
      if (phase_q == PHASE_HALT) begin
        assert (!ready_q);
        if (halt_cycles_q >= 3'd1) begin
          assert (valid_r1 == 2'b00);
          assert (!commit_valid);
        end
        if (halt_cycles_q >= 3'd2) begin
          assert (store_r2 == 2'b00);
          assert (close_r2 == RDD_CLOSE_NONE);
        end
      end
      if (discard) begin
        assert (!ready_q);
        assert (valid_r1 == 2'b00);
        assert (store_r2 == 2'b00);
        assert (close_r2 == RDD_CLOSE_NONE);
        assert (!commit_valid);
      end
      if (close_r2 != RDD_CLOSE_NONE) begin
        assert (pend_cnt_q != 2'd0);
        assert (close_age_q == 3'd0);
      end
      if (close_r2 == RDD_CLOSE_L0) begin
        assert (store_r2[0]);
      end
      if (close_r2 == RDD_CLOSE_L1) begin
        assert (store_r2[1]);
      end
      if (close_r2 == RDD_CLOSE_EMPTY) begin
        assert (store_r2 == 2'b00);
      end

      // Buffer occupancy and the space the ready stands for
      assert (count <= RDD_VSB_ENTRIES);
      assert (space_used <= RDD_VSB_ENTRIES);
      assert (issued <= count);
      assert ({1'b0, issued} == {1'b0, sent} + {3'b000, out_count} + {4'b0000, read_valid});
      assert ({1'b0, out_count} + {2'b00, read_valid} <= 3'd2);
      assert (out_wr == (out_rd ^ out_count[0]));

      // Release pipeline carries the next sequence numbers
      if (out_count != 2'd0) begin
        assert (u_vsb.u_rel.rdd_vsb_out_gran_q[out_rd] == seq_gran(rel_next_q));
      end
      if (out_count == 2'd2) begin
        assert (u_vsb.u_rel.rdd_vsb_out_gran_q[!out_rd] == seq_gran(rel_next_q + 1'b1));
      end
      if (read_valid) begin
        assert (read_gran == seq_gran(rel_next_q + {2'b00, out_count}));
      end

      // Stores on their way in
      assert (seq_next_q == r1_first + {{(SEQ_W - 1) {1'b0}}, valid_r1[0]} +
              {{(SEQ_W - 1) {1'b0}}, valid_r1[1]});
      if (valid_r1[0]) begin
        assert (r1_seq_q[0+:SEQ_W] == r1_first);
      end
      if (valid_r1[1]) begin
        assert (r1_seq_q[SEQ_W+:SEQ_W] == r1_first + 1'b1);
      end
      if (store_r2[0]) begin
        assert (r2_seq_q[0] == r2_first);
        assert (addr_r2[RDD_GRAN_LSB+:RDD_GRAN_W] == seq_gran(r2_first));
        assert (lane_tag_r2[0+:RDD_TAG_W] == open_tag_q - {3'b000, close_r2 != RDD_CLOSE_NONE});
      end
      if (store_r2[1]) begin
        assert (r2_seq_q[1] == r2_first + 1'b1);
        assert (addr_r2[RDD_PADDR_W+RDD_GRAN_LSB+:RDD_GRAN_W] == seq_gran(r2_first + 1'b1));
        assert (lane_step == {3'b000, close_r2 == RDD_CLOSE_L0});
      end
      if (store_r2[0] && count != {PTR_W{1'b0}} && !entry_verified[last_idx]) begin
        assert (u_vsb.u_entries.rdd_vsb_tag_q[last_idx] - old_target_q <=
                lane_tag_r2[0+:RDD_TAG_W] - old_target_q);
      end

      // Open tail granule is the newest entry
      if (open_q) begin
        assert (count != {PTR_W{1'b0}});
        assert (open_idx == last_idx);
        assert (open_gran == u_vsb.u_entries.rdd_vsb_gran_q[last_idx]);
        assert (open_entry_tag == u_vsb.u_entries.rdd_vsb_tag_q[last_idx]);
        assert (!entry_verified[last_idx]);
        if (!discard) begin
          assert (open_entry_tag ==
                  open_tag_q - {{(RDD_TAG_W - 1) {1'b0}}, close_r2 != RDD_CLOSE_NONE});
        end
      end

      // Every entry against its shadow store
      for (idx = 0; idx < RDD_VSB_ENTRIES; idx = idx + 1) begin
        pos = idx[IDX_W-1:0] - head[IDX_W-1:0];
        next = idx[IDX_W-1:0] + 1'b1;
        entry_seq = base_seq + {1'b0, pos};
        offset = u_vsb.u_entries.rdd_vsb_tag_q[idx] - old_target_q;
        next_offset = u_vsb.u_entries.rdd_vsb_tag_q[next] - old_target_q;
        assert (entry_valid[idx] == ({1'b0, pos} < count));
        if (entry_valid[idx]) begin
          assert (u_vsb.u_entries.rdd_vsb_gran_q[idx] == seq_gran(entry_seq));
          assert (seq_tag_q[entry_seq] == u_vsb.u_entries.rdd_vsb_tag_q[idx]);
          if ({1'b0, pos} < sent) begin
            assert (seq_state_q[entry_seq] == SEQ_SENT);
          end else begin
            assert (seq_state_q[entry_seq] == (entry_verified[idx] ? SEQ_VERIFIED : SEQ_HELD));
          end
          if ({1'b0, pos} < issued) begin
            assert (entry_verified[idx]);
          end
          if (!entry_verified[idx] && !discard) begin
            assert (offset != {RDD_TAG_W{1'b0}});
            assert (offset <= open_span);
          end
          // Verified entries come first, and tags grow towards the tail
          if ({1'b0, pos} + 1'b1 < count) begin
            if (entry_verified[next]) begin
              assert (entry_verified[idx]);
            end
            if (!entry_verified[idx] && !entry_verified[next]) begin
              assert (offset <= next_offset);
            end
          end
        end
      end

      // Stores outside the buffer are free or long sent
      for (seq = 0; seq < SEQS; seq = seq + 1) begin
        ahead = seq[SEQ_W-1:0] - base_seq;
        if ({1'b0, ahead} >= {1'b0, count}) begin
          assert (seq_state_q[seq] == SEQ_FREE || seq_state_q[seq] == SEQ_SENT);
        end
      end

      // A waiting verified store is already on its way out
      assert (stall_q <= 4'd2);
      if (stall_q != 4'd0) begin
        assert (out_count != 2'd0 || read_valid);
      end
      if (stall_q == 4'd2) begin
        assert (out_count != 2'd0);
      end
    end
  end

  // Cover: the ninth release, where the buffer index wraps, with a younger
  // store still buffered behind it

  reg [3:0] releases_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      releases_q <= 4'd0;
    end else if (rel_fire && releases_q != 4'hF) begin
      releases_q <= releases_q + 4'd1;
    end
  end

  always @(*) begin
    if (reset_done) begin
      cover (rel_fire && releases_q == 4'd8 && count > sent + 1'b1);
    end
  end

  // Properties

  always @(*) begin
    if (reset_done) begin
      if (vsb_rel_valid) begin
        // Verified, next in program order
        assert (rel_seq == rel_next_q);
        assert (seq_state_q[rel_seq] == SEQ_VERIFIED);
      end
      // A verified store at the head goes out
      assert (stall_q <= STALL_MAX);
    end
  end

endmodule
