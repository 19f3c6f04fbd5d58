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

  // Reset in the first cycle only
  reg reset_done = 1'b0;
  wire rst_n = reset_done;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  wire vsb_lookup_hit;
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

  reg [2*RDD_REC_W-1:0] rec_r1;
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
      .rst_n(rst_n),
      .stg_main_rec_r1(rec_r1),
      .ivl_lane_tag_r2(lane_tag_r2),
      .ivl_close_r2(close_r2),
      .ivl_commit_valid(commit_valid),
      .ivl_commit_tag(commit_tag),
      .ivl_target_tag(target_tag),
      .rbk_discard(discard),
      .err_uncorr(1'b0),
      .stg_lookup_line(lookup_line_pick),
      .vsb_lookup_hit(vsb_lookup_hit),
      .vsb_rel_valid(vsb_rel_valid),
      .vsb_rel_addr(vsb_rel_addr),
      .vsb_rel_data(vsb_rel_data),
      .vsb_rel_strb(vsb_rel_strb),
      .vsb_rel_device(vsb_rel_device),
      .stg_rel_ready(rel_ready_pick),
      .stg_rel_bvalid(stg_rel_bvalid),
      .stg_rel_berr(berr_pick),
      .vsb_fence_hold(vsb_fence_hold),
      .vsb_drained(vsb_drained),
      .vsb_space_ok(vsb_space_ok),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr)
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
  reg [RDD_REC_W-1:0] port_rec[0:1];

  always @(*) begin : build_records
    integer lane;

    for (lane = 0; lane < 2; lane = lane + 1) begin
      port_rec[lane] = {RDD_REC_W{1'b0}};
      port_rec[lane][RDD_REC_VALID_BIT] = lane_valid[lane];
      port_rec[lane][RDD_REC_STORE_BIT] = 1'b1;
      port_rec[lane][RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = device_pick[lane];
      port_rec[lane][RDD_REC_FLAGS_LSB+RDD_FLAG_FENCE] = fence_pick[lane];
      port_rec[lane][RDD_REC_MASK_LSB+:8] = mask_pick[lane*8+:8];
      port_rec[lane][RDD_REC_SDATA_LSB+:RDD_XLEN] = data_pick[lane*RDD_XLEN+:RDD_XLEN];
      port_rec[lane][RDD_REC_SADDR_LSB+3] = addr_bit3_pick[lane];
    end
    port_rec[0][RDD_REC_SADDR_LSB+RDD_GRAN_LSB+:SEQ_W] = lane_seq0;
    port_rec[1][RDD_REC_SADDR_LSB+RDD_GRAN_LSB+:SEQ_W] = lane_seq1;
  end

  // ivl model: open tag, up to RDD_PENDING closed intervals, commits in order

  reg [RDD_TAG_W-1:0] open_tag_q;
  reg [1:0] pend_cnt_q;
  reg [2:0] close_age_q;
  wire [1:0] valid_r1 = {rec_r1[RDD_REC_W+RDD_REC_VALID_BIT], rec_r1[RDD_REC_VALID_BIT]};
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
      rec_r1 <= {(2 * RDD_REC_W) {1'b0}};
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
      rec_r1 <= {port_rec[1], port_rec[0]};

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
      r2_store_q <= valid_r1;
      r2_seq_q[0] <= rec_r1[RDD_REC_SADDR_LSB+RDD_GRAN_LSB+:SEQ_W];
      r2_seq_q[1] <= rec_r1[RDD_REC_W+RDD_REC_SADDR_LSB+RDD_GRAN_LSB+:SEQ_W];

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
        seq_tag_q[r2_seq_q[0]] <= lane_tag_r2[0+:RDD_TAG_W];
      end
      if (r2_store_q[1]) begin
        seq_state_q[r2_seq_q[1]] <= SEQ_HELD;
        seq_tag_q[r2_seq_q[1]] <= lane_tag_r2[RDD_TAG_W+:RDD_TAG_W];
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
