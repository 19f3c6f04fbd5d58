// Live and checkpoint maps with their PCs. The live map is written in r2 and
// the slot each write replaces goes back to the matrix in r3. A close copies
// the live map as it stands after its closing lane, and restore reads look
// up the target map here before the pool is read.
module rdd_cps_maps (
    clk,
    rst_n,
    alloc_r2,
    entry_r2,
    slot_r2,
    rec_valid_r2,
    rec_pc_r2,
    close_r2,
    close_ckpt_r2,
    target_ckpt,
    restore_live,
    rd_valid,
    rd_pair,
    old_valid_r3,
    old_slot_r3,
    ckpt_complete,
    live_complete,
    live_pc,
    rd_valid_s1,
    rd_pair_s1,
    rd_slot_s1,
    rd_written_s1,
    rd_is_pc_s1,
    rd_pc_s1
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [1:0] alloc_r2;
  input wire [2*RDD_ENTRY_W-1:0] entry_r2;
  input wire [2*RDD_SLOT_W-1:0] slot_r2;
  input wire [1:0] rec_valid_r2;
  input wire [2*RDD_XLEN-1:0] rec_pc_r2;
  input wire [1:0] close_r2;
  input wire [RDD_CKPT_W-1:0] close_ckpt_r2;
  input wire [RDD_CKPT_W-1:0] target_ckpt;
  input wire restore_live;
  input wire rd_valid;
  input wire [RDD_PAIR_W-1:0] rd_pair;
  output reg [1:0] old_valid_r3;
  output reg [2*RDD_SLOT_W-1:0] old_slot_r3;
  output reg [RDD_CKPTS-1:0] ckpt_complete;
  output reg live_complete;
  output wire [RDD_XLEN-1:0] live_pc;
  output reg rd_valid_s1;
  output reg [RDD_PAIR_W-1:0] rd_pair_s1;
  output reg [2*RDD_SLOT_W-1:0] rd_slot_s1;
  output reg [1:0] rd_written_s1;
  output reg rd_is_pc_s1;
  output reg [RDD_XLEN-1:0] rd_pc_s1;

  // Map storage
  reg [RDD_SLOT_W-1:0] rdd_cps_live_slot_q[0:RDD_MAP_ENTRIES-1];
  reg [RDD_MAP_ENTRIES-1:0] rdd_cps_live_written_q;
  reg [RDD_XLEN-1:0] rdd_cps_live_pc_q;
  reg [RDD_SLOT_W-1:0] rdd_cps_ckpt_slot_q[0:RDD_CKPTS*RDD_MAP_ENTRIES-1];
  reg [RDD_MAP_ENTRIES-1:0] rdd_cps_ckpt_written_q[0:RDD_CKPTS-1];
  reg [RDD_XLEN-1:0] rdd_cps_ckpt_pc_q[0:RDD_CKPTS-1];

  // Next state
  reg [RDD_SLOT_W-1:0] after0_slot[0:RDD_MAP_ENTRIES-1];
  reg [RDD_SLOT_W-1:0] after1_slot[0:RDD_MAP_ENTRIES-1];
  reg [RDD_SLOT_W-1:0] target_slot[0:RDD_MAP_ENTRIES-1];
  reg [RDD_SLOT_W-1:0] snap_slot[0:RDD_MAP_ENTRIES-1];
  reg [RDD_MAP_ENTRIES-1:0] hit0;
  reg [RDD_MAP_ENTRIES-1:0] hit1;
  reg [RDD_MAP_ENTRIES-1:0] after0_written;
  reg [RDD_MAP_ENTRIES-1:0] after1_written;
  reg [RDD_MAP_ENTRIES-1:0] target_written;
  reg [RDD_MAP_ENTRIES-1:0] snap_written;
  reg [RDD_MAP_ENTRIES-1:0] live_written_next;
  reg [RDD_MAP_ENTRIES-1:0] ckpt_written_next[0:RDD_CKPTS-1];
  reg [RDD_XLEN-1:0] target_pc;
  reg [RDD_XLEN-1:0] snap_pc;
  reg [RDD_XLEN-1:0] live_pc_next;
  reg [1:0] old_valid_d;
  reg [2*RDD_SLOT_W-1:0] old_slot_d;

  // Restore read lookup
  reg [RDD_SLOT_W-1:0] rd_slot_even;
  reg [RDD_SLOT_W-1:0] rd_slot_odd;
  reg rd_written_even;
  reg rd_written_odd;
  wire [RDD_ENTRY_W-1:0] rd_entry_even;
  wire [RDD_ENTRY_W-1:0] rd_entry_odd;

  wire [RDD_ENTRY_W-1:0] entry0;
  wire [RDD_ENTRY_W-1:0] entry1;
  wire [RDD_SLOT_W-1:0] slot0;
  wire [RDD_SLOT_W-1:0] slot1;
  wire snap;


  assign entry0 = entry_r2[0+:RDD_ENTRY_W];
  assign entry1 = entry_r2[RDD_ENTRY_W+:RDD_ENTRY_W];
  assign slot0 = slot_r2[0+:RDD_SLOT_W];
  assign slot1 = slot_r2[RDD_SLOT_W+:RDD_SLOT_W];
  assign snap = (close_r2 != RDD_CLOSE_NONE);
  assign live_pc = rdd_cps_live_pc_q;

  // Live map after lane 0 and after lane 1
  always @(*) begin : lane_updates
    integer entry;

    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
      hit0[entry] = alloc_r2[0] && (entry0 == entry[RDD_ENTRY_W-1:0]);
      hit1[entry] = alloc_r2[1] && (entry1 == entry[RDD_ENTRY_W-1:0]);
      after0_slot[entry] = hit0[entry] ? slot0 : rdd_cps_live_slot_q[entry];
      after1_slot[entry] = hit1[entry] ? slot1 : after0_slot[entry];
    end
    after0_written = rdd_cps_live_written_q | hit0;
    after1_written = after0_written | hit1;
  end

  // Replaced slots. When both lanes write one entry across a close, lane 1
  // replaces the slot lane 0 took in the same cycle.
  always @(*) begin : replaced_slots
    integer entry;

    old_valid_d = 2'b00;
    old_slot_d  = {(2 * RDD_SLOT_W) {1'b0}};
    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
      if (hit0[entry]) begin
        old_valid_d[0] = rdd_cps_live_written_q[entry];
        old_slot_d[0+:RDD_SLOT_W] = rdd_cps_live_slot_q[entry];
      end
      if (hit1[entry]) begin
        old_valid_d[1] = after0_written[entry];
        old_slot_d[RDD_SLOT_W+:RDD_SLOT_W] = after0_slot[entry];
      end
    end
  end

  // Target map for restore
  always @(*) begin : target_map
    integer entry;
    integer ckpt;

    target_written = {RDD_MAP_ENTRIES{1'b0}};
    target_pc = {RDD_XLEN{1'b0}};
    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
      target_slot[entry] = {RDD_SLOT_W{1'b0}};
    end
    for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
      if (target_ckpt == ckpt[RDD_CKPT_W-1:0]) begin
        target_written = rdd_cps_ckpt_written_q[ckpt];
        target_pc = rdd_cps_ckpt_pc_q[ckpt];
        for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
          target_slot[entry] = rdd_cps_ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry];
        end
      end
    end
  end

  // Snapshot source
  always @(*) begin : snapshot_source
    integer entry;

    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
      case (close_r2)
        RDD_CLOSE_L0: snap_slot[entry] = after0_slot[entry];
        RDD_CLOSE_L1: snap_slot[entry] = after1_slot[entry];
        default: snap_slot[entry] = rdd_cps_live_slot_q[entry];
      endcase
    end
    case (close_r2)
      RDD_CLOSE_L0: begin
        snap_written = after0_written;
        snap_pc = rec_pc_r2[0+:RDD_XLEN];
      end
      RDD_CLOSE_L1: begin
        snap_written = after1_written;
        snap_pc = rec_pc_r2[RDD_XLEN+:RDD_XLEN];
      end
      default: begin
        snap_written = rdd_cps_live_written_q;
        snap_pc = rdd_cps_live_pc_q;
      end
    endcase
  end

  // Written bits and PC of the next cycle
  always @(*) begin : next_state
    integer ckpt;

    live_written_next = restore_live ? target_written : after1_written;
    if (restore_live) begin
      live_pc_next = target_pc;
    end else if (rec_valid_r2[1]) begin
      live_pc_next = rec_pc_r2[RDD_XLEN+:RDD_XLEN];
    end else if (rec_valid_r2[0]) begin
      live_pc_next = rec_pc_r2[0+:RDD_XLEN];
    end else begin
      live_pc_next = rdd_cps_live_pc_q;
    end
    for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
      if (snap && (close_ckpt_r2 == ckpt[RDD_CKPT_W-1:0])) begin
        ckpt_written_next[ckpt] = snap_written;
      end else begin
        ckpt_written_next[ckpt] = rdd_cps_ckpt_written_q[ckpt];
      end
    end
  end

  // Slot indices are data and carry no reset. Only the written bits and the
  // PCs are control state.
  always @(posedge clk) begin : slot_regs
    integer entry;
    integer ckpt;

    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
      if (restore_live) begin
        rdd_cps_live_slot_q[entry] <= target_slot[entry];
      end else begin
        rdd_cps_live_slot_q[entry] <= after1_slot[entry];
      end
    end
    for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
      if (snap && (close_ckpt_r2 == ckpt[RDD_CKPT_W-1:0])) begin
        for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
          rdd_cps_ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry] <= snap_slot[entry];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : control_regs
    integer ckpt;

    if (!rst_n) begin
      rdd_cps_live_written_q <= {RDD_MAP_ENTRIES{1'b0}};
      rdd_cps_live_pc_q <= {RDD_XLEN{1'b0}};
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        rdd_cps_ckpt_written_q[ckpt] <= {RDD_MAP_ENTRIES{1'b0}};
        rdd_cps_ckpt_pc_q[ckpt] <= {RDD_XLEN{1'b0}};
      end
      ckpt_complete <= {RDD_CKPTS{1'b0}};
      live_complete <= 1'b0;
      old_valid_r3  <= 2'b00;
      old_slot_r3   <= {(2 * RDD_SLOT_W) {1'b0}};
    end else begin
      rdd_cps_live_written_q <= live_written_next;
      rdd_cps_live_pc_q <= live_pc_next;
      for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin
        rdd_cps_ckpt_written_q[ckpt] <= ckpt_written_next[ckpt];
        if (snap && (close_ckpt_r2 == ckpt[RDD_CKPT_W-1:0])) begin
          rdd_cps_ckpt_pc_q[ckpt] <= snap_pc;
        end
        ckpt_complete[ckpt] <= &ckpt_written_next[ckpt];
      end
      live_complete <= &live_written_next;
      old_valid_r3  <= old_valid_d;
      old_slot_r3   <= old_slot_d;
    end
  end

  // Restore read, first stage
  assign rd_entry_even = {rd_pair, 1'b0};
  assign rd_entry_odd  = {rd_pair, 1'b1};

  always @(*) begin : read_lookup
    integer entry;

    rd_slot_even = {RDD_SLOT_W{1'b0}};
    rd_slot_odd = {RDD_SLOT_W{1'b0}};
    rd_written_even = 1'b0;
    rd_written_odd = 1'b0;
    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin
      if (rd_entry_even == entry[RDD_ENTRY_W-1:0]) begin
        rd_slot_even = target_slot[entry];
        rd_written_even = target_written[entry];
      end
      if (rd_entry_odd == entry[RDD_ENTRY_W-1:0]) begin
        rd_slot_odd = target_slot[entry];
        rd_written_odd = target_written[entry];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_pair_s1 <= {RDD_PAIR_W{1'b0}};
      rd_slot_s1 <= {(2 * RDD_SLOT_W) {1'b0}};
      rd_written_s1 <= 2'b00;
      rd_is_pc_s1 <= 1'b0;
      rd_pc_s1 <= {RDD_XLEN{1'b0}};
    end else begin
      rd_valid_s1 <= rd_valid;
      if (rd_valid) begin
        rd_pair_s1 <= rd_pair;
        rd_slot_s1 <= {rd_slot_odd, rd_slot_even};
        rd_written_s1 <= {rd_written_odd, rd_written_even};
        rd_is_pc_s1 <= (rd_entry_odd == RDD_PC_ENTRY[RDD_ENTRY_W-1:0]);
        rd_pc_s1 <= target_pc;
      end
    end
  end

endmodule
