// Close decision of the interval controller. The r1 records are decoded
// against the open interval's instruction and store-entry counts, which picks
// the close position of the cycle, the slot needs of each lane and the tags.
// A cycle without records can still close (RDD_CLOSE_EMPTY) after the last
// record of an instruction, when a held read, an idle stretch or a slot stall
// would otherwise never see another close. In the triple build the start of a
// resynchronization makes one more such close, under halt.
module rdd_ivl_close (
    clk,
    rst_n,
    stg_main_rec_r1,
    cfg_ivl_len,
    cfg_idle_close,
    rcm_slot_ok,
    vsb_space_ok,
    rbk_halt_req,
    stc_ret_hold,
    stg_main_halt,
    stg_read_held,
    rbk_discard,
    err_resync_start,
    rbk_split_q,
    ivl_target_tag,
    track_quiet,
    track_pend_empty,
    track_merged_rec,
    track_merged_stores,
    track_tag_room,
    close_valid_r1,
    close_tag_r1,
    close_bnd_r1,
    close_instr_r1,
    close_stores_r1,
    open_rec_q,
    open_rec_next,
    ivl_close_r2,
    ivl_close_tag_r2,
    ivl_alloc_r2,
    ivl_entry_r2,
    ivl_lane_tag_r2,
    ivl_close_evt,
    ivl_resync_rollback,
    ivl_mid_instr
);

  `include "rdd_defs.vh"

  localparam CNT_W = 12;
  localparam ST_W = 7;
  localparam [ST_W-1:0] ST_MAX = {ST_W{1'b1}};
  localparam IDLE_W = 17;
  localparam [IDLE_W-1:0] IDLE_MAX = {IDLE_W{1'b1}};
  localparam ENTRY_CALC_W = 8;
  localparam GRAN_LSB = RDD_REC_SADDR_LSB + RDD_GRAN_LSB;

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input wire [10:0] cfg_ivl_len;
  input wire [15:0] cfg_idle_close;
  input wire rcm_slot_ok;
  input wire vsb_space_ok;
  input wire rbk_halt_req;
  input wire stc_ret_hold;
  input wire stg_main_halt;
  input wire stg_read_held;
  input wire rbk_discard;
  // Only the triple build resynchronizes
  /* verilator lint_off UNUSEDSIGNAL */
  input wire err_resync_start;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rbk_split_q;
  input wire [RDD_TAG_W-1:0] ivl_target_tag;
  input wire track_quiet;
  input wire track_pend_empty;
  input wire track_merged_rec;
  input wire track_merged_stores;
  input wire track_tag_room;
  output wire close_valid_r1;
  output wire [RDD_TAG_W-1:0] close_tag_r1;
  output wire close_bnd_r1;
  output wire close_instr_r1;
  output wire close_stores_r1;
  output reg open_rec_q;
  output reg open_rec_next;
  output reg [1:0] ivl_close_r2;
  output reg [RDD_TAG_W-1:0] ivl_close_tag_r2;
  output reg [1:0] ivl_alloc_r2;
  output reg [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  output reg [2*RDD_TAG_W-1:0] ivl_lane_tag_r2;
  output reg ivl_close_evt;
  output wire ivl_resync_rollback;
  output wire ivl_mid_instr;

  // Open interval state
  reg [CNT_W-1:0] rdd_ivl_cnt_q;
  reg [ST_W-1:0] rdd_ivl_st_q;
  reg rdd_ivl_last_valid_q;
  reg rdd_ivl_last_dev_q;
  reg [RDD_GRAN_W-1:0] rdd_ivl_last_gran_q;
  reg [RDD_TAG_W-1:0] rdd_ivl_open_tag_q;
  reg [IDLE_W-1:0] rdd_ivl_idle_q;
  reg rdd_ivl_mid_instr_q;

  // Lane fields
  wire [RDD_REC_W-1:0] rdd_ivl_rec0_r1 = stg_main_rec_r1[RDD_REC_W-1:0];
  wire [RDD_REC_W-1:0] rdd_ivl_rec1_r1 = stg_main_rec_r1[2*RDD_REC_W-1:RDD_REC_W];

  wire rdd_ivl_valid0_r1 = rdd_ivl_rec0_r1[RDD_REC_VALID_BIT];
  wire rdd_ivl_valid1_r1 = rdd_ivl_rec1_r1[RDD_REC_VALID_BIT];
  wire [RDD_FLAGS_W-1:0] rdd_ivl_flags0_r1 = rdd_ivl_rec0_r1[RDD_REC_FLAGS_LSB+:RDD_FLAGS_W];
  wire [RDD_FLAGS_W-1:0] rdd_ivl_flags1_r1 = rdd_ivl_rec1_r1[RDD_REC_FLAGS_LSB+:RDD_FLAGS_W];
  wire rdd_ivl_cont0_r1 = rdd_ivl_flags0_r1[RDD_FLAG_CONT];
  wire rdd_ivl_cont1_r1 = rdd_ivl_flags1_r1[RDD_FLAG_CONT];
  wire rdd_ivl_bnd0_r1 = rdd_ivl_valid0_r1 & rdd_ivl_flags0_r1[RDD_FLAG_BOUNDARY];
  wire rdd_ivl_bnd1_r1 = rdd_ivl_valid1_r1 & rdd_ivl_flags1_r1[RDD_FLAG_BOUNDARY];
  wire rdd_ivl_inst0_r1 = rdd_ivl_valid0_r1 & ~rdd_ivl_cont0_r1
      & ~rdd_ivl_flags0_r1[RDD_FLAG_BOUNDARY];
  wire rdd_ivl_inst1_r1 = rdd_ivl_valid1_r1 & ~rdd_ivl_cont1_r1
      & ~rdd_ivl_flags1_r1[RDD_FLAG_BOUNDARY];
  wire rdd_ivl_last0_r1 = rdd_ivl_valid0_r1 & ~rdd_ivl_cont0_r1;
  wire rdd_ivl_last1_r1 = rdd_ivl_valid1_r1 & ~rdd_ivl_cont1_r1;

  // Buffered stores and their granules
  wire rdd_ivl_buf0_r1 = rdd_ivl_valid0_r1 & rdd_ivl_rec0_r1[RDD_REC_STORE_BIT]
      & ~rdd_ivl_flags0_r1[RDD_FLAG_ATOMIC]
      & ~rdd_ivl_flags0_r1[RDD_FLAG_EXCL];
  wire rdd_ivl_buf1_r1 = rdd_ivl_valid1_r1 & rdd_ivl_rec1_r1[RDD_REC_STORE_BIT]
      & ~rdd_ivl_flags1_r1[RDD_FLAG_ATOMIC]
      & ~rdd_ivl_flags1_r1[RDD_FLAG_EXCL];
  wire rdd_ivl_dev0_r1 = rdd_ivl_flags0_r1[RDD_FLAG_DEVICE];
  wire rdd_ivl_dev1_r1 = rdd_ivl_flags1_r1[RDD_FLAG_DEVICE];
  wire [RDD_GRAN_W-1:0] rdd_ivl_gran0_r1 = rdd_ivl_rec0_r1[GRAN_LSB+:RDD_GRAN_W];
  wire [RDD_GRAN_W-1:0] rdd_ivl_gran1_r1 = rdd_ivl_rec1_r1[GRAN_LSB+:RDD_GRAN_W];

  // Store entries opened by each lane
  wire rdd_ivl_same0_r1 = rdd_ivl_last_valid_q & (rdd_ivl_last_gran_q == rdd_ivl_gran0_r1)
      & ~rdd_ivl_last_dev_q & ~rdd_ivl_dev0_r1;
  wire rdd_ivl_new0_r1 = rdd_ivl_buf0_r1 & ~rdd_ivl_same0_r1;
  wire rdd_ivl_prev1_valid_r1 = rdd_ivl_buf0_r1 | rdd_ivl_last_valid_q;
  wire rdd_ivl_prev1_dev_r1 = rdd_ivl_buf0_r1 ? rdd_ivl_dev0_r1 : rdd_ivl_last_dev_q;
  wire [RDD_GRAN_W-1:0] rdd_ivl_prev1_gran_r1 = rdd_ivl_buf0_r1 ? rdd_ivl_gran0_r1
      : rdd_ivl_last_gran_q;
  wire rdd_ivl_same1_r1 = rdd_ivl_prev1_valid_r1 & (rdd_ivl_prev1_gran_r1 == rdd_ivl_gran1_r1)
      & ~rdd_ivl_prev1_dev_r1 & ~rdd_ivl_dev1_r1;
  wire rdd_ivl_new1_r1 = rdd_ivl_buf1_r1 & ~rdd_ivl_same1_r1;

  // Counts after each lane
  wire [CNT_W-1:0] rdd_ivl_cnt0_r1 = rdd_ivl_cnt_q + {{(CNT_W - 1) {1'b0}}, rdd_ivl_inst0_r1};
  wire [CNT_W-1:0] rdd_ivl_cnt1_r1 = rdd_ivl_cnt0_r1 + {{(CNT_W - 1) {1'b0}}, rdd_ivl_inst1_r1};
  wire [ST_W:0] rdd_ivl_st0_r1 = {1'b0, rdd_ivl_st_q} + {{ST_W{1'b0}}, rdd_ivl_new0_r1};
  wire [ST_W:0] rdd_ivl_st1_r1 = rdd_ivl_st0_r1 + {{ST_W{1'b0}}, rdd_ivl_new1_r1};
  wire [CNT_W-1:0] rdd_ivl_len_r1 = {{(CNT_W - 11) {1'b0}}, cfg_ivl_len};

  // Store close, at half the entries in split mode where the main core has half the buffer
  wire rdd_ivl_stores0_r1 = rbk_split_q ? (rdd_ivl_st0_r1 >= RDD_VSB_SPLIT_CLOSE_STORES)
      : (rdd_ivl_st0_r1 >= RDD_VSB_CLOSE_STORES);
  wire rdd_ivl_stores1_r1 = rbk_split_q ? (rdd_ivl_st1_r1 >= RDD_VSB_SPLIT_CLOSE_STORES)
      : (rdd_ivl_st1_r1 >= RDD_VSB_CLOSE_STORES);

  // Close position
  wire rdd_ivl_want0_r1 = rdd_ivl_last0_r1 & (rdd_ivl_bnd0_r1
      | (rdd_ivl_cnt0_r1 >= rdd_ivl_len_r1) | rdd_ivl_stores0_r1);
  wire rdd_ivl_want1_r1 = rdd_ivl_last1_r1 & (rdd_ivl_bnd1_r1
      | (rdd_ivl_cnt1_r1 >= rdd_ivl_len_r1) | rdd_ivl_stores1_r1);
  wire rdd_ivl_close_l0_r1 = ~rbk_discard & rdd_ivl_want0_r1
      & ~(rdd_ivl_bnd1_r1 & ~rdd_ivl_bnd0_r1);
  wire rdd_ivl_close_l1_r1 = ~rbk_discard & ~rdd_ivl_close_l0_r1 & rdd_ivl_want1_r1;

  // Unmarked closes
  wire [IDLE_W-1:0] rdd_ivl_idle_run_r1 = (rdd_ivl_idle_q == IDLE_MAX) ? IDLE_MAX
      : rdd_ivl_idle_q + 1'b1;
  wire rdd_ivl_merged_rec_r1 = open_rec_q | track_merged_rec;
  wire rdd_ivl_merged_stores_r1 = (rdd_ivl_st_q != {ST_W{1'b0}}) | track_merged_stores;
  wire rdd_ivl_held_close_r1 = stg_read_held & rdd_ivl_merged_stores_r1;
  wire rdd_ivl_idle_close_r1 = (rdd_ivl_idle_run_r1 >= {1'b0, cfg_idle_close})
      & rdd_ivl_merged_stores_r1;
  // The terms of the retirement ready before its port register, so a stall for
  // slots, store-buffer space or tag room, or the hold before a self-test's halt, shows at the
  // main port one cycle after this.
  wire rdd_ivl_stall_close_r1 = (~(rcm_slot_ok & vsb_space_ok & track_tag_room) | stc_ret_hold)
      & ~rbk_halt_req & track_pend_empty;
  // No unmarked close falls between the records of one instruction. Waiting is
  // safe because the last record still retires: a slot or tag-room stall cannot
  // last while nothing is pending, and a buffer stall ends as released stores drain.
  wire rdd_ivl_resync_block;
  wire rdd_ivl_resync_close_r1;
  wire rdd_ivl_close_empty_r1 = ~rbk_discard & ~rdd_ivl_valid0_r1 & ~rdd_ivl_valid1_r1
      & ~track_quiet & ~stg_main_halt & rdd_ivl_merged_rec_r1 & ~rdd_ivl_mid_instr_q
      & (rdd_ivl_held_close_r1 | rdd_ivl_idle_close_r1 | rdd_ivl_stall_close_r1)
      & ~rdd_ivl_resync_block
      | rdd_ivl_resync_close_r1;

  // Resynchronization close of the triple build. The start S is registered in
  // rdd_err, main retirement stops in S+1, so in S+2 the r1 record of main cycle
  // S+1 is empty and we close after the main core's last record, whatever the
  // halt, unless that record is continued or nothing retired since the last close.
  generate
    if (RDD_CORES == 3) begin : g_resync
      reg start_r1;
      reg start_r2;
      reg fallback_q;
      wire newest_cont = rdd_ivl_valid1_r1 ? rdd_ivl_cont1_r1 : rdd_ivl_valid0_r1 ? rdd_ivl_cont0_r1
          : rdd_ivl_mid_instr_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          start_r1   <= 1'b0;
          start_r2   <= 1'b0;
          fallback_q <= 1'b0;
        end else begin
          start_r1   <= err_resync_start;
          start_r2   <= start_r1;
          fallback_q <= start_r1 & ~rbk_discard & newest_cont;
        end
      end

      // Unmarked closes wait from main cycle S-1 on, as after a rollback start
      assign rdd_ivl_resync_block = err_resync_start;
      assign rdd_ivl_resync_close_r1 = start_r2 & ~rbk_discard & ~rdd_ivl_valid0_r1
          & ~rdd_ivl_valid1_r1 & rdd_ivl_merged_rec_r1 & ~rdd_ivl_mid_instr_q;
      assign ivl_resync_rollback = fallback_q;
    end else begin : g_no_resync
      assign rdd_ivl_resync_block = 1'b0;
      assign rdd_ivl_resync_close_r1 = 1'b0;
      assign ivl_resync_rollback = 1'b0;
    end
  endgenerate

  assign ivl_mid_instr = rdd_ivl_mid_instr_q;

  assign close_valid_r1 = rdd_ivl_close_l0_r1 | rdd_ivl_close_l1_r1 | rdd_ivl_close_empty_r1;
  assign close_tag_r1 = rdd_ivl_open_tag_q;
  assign close_bnd_r1 = rdd_ivl_close_l0_r1 ? rdd_ivl_bnd0_r1 : (rdd_ivl_close_l1_r1
      & rdd_ivl_bnd1_r1);
  assign close_instr_r1 = (rdd_ivl_cnt_q != {CNT_W{1'b0}}) | rdd_ivl_inst0_r1
      | (rdd_ivl_close_l1_r1 & rdd_ivl_inst1_r1);
  assign close_stores_r1 = (rdd_ivl_st_q != {ST_W{1'b0}}) | rdd_ivl_buf0_r1
      | (rdd_ivl_close_l1_r1 & rdd_ivl_buf1_r1);

  wire [1:0] rdd_ivl_close_pos_r1 = rdd_ivl_close_l0_r1 ? RDD_CLOSE_L0 :
      rdd_ivl_close_l1_r1 ? RDD_CLOSE_L1 : rdd_ivl_close_empty_r1 ? RDD_CLOSE_EMPTY
          : RDD_CLOSE_NONE;

  // Entry numbering
  wire [1:0] rdd_ivl_cls0_r1 = rdd_ivl_rec0_r1[RDD_REC_DCLS_LSB+:2];
  wire [1:0] rdd_ivl_cls1_r1 = rdd_ivl_rec1_r1[RDD_REC_DCLS_LSB+:2];
  wire [4:0] rdd_ivl_idx0_r1 = rdd_ivl_rec0_r1[RDD_REC_DIDX_LSB+:5];
  wire [4:0] rdd_ivl_idx1_r1 = rdd_ivl_rec1_r1[RDD_REC_DIDX_LSB+:5];

  function automatic [ENTRY_CALC_W-1:0] entry_of;
    input [1:0] cls;
    input [4:0] idx;
    begin
      case (cls)
        RDD_DST_INT: entry_of = {3'b000, idx} - 1'b1;
        RDD_DST_FP: entry_of = RDD_FP_BASE[ENTRY_CALC_W-1:0] + {3'b000, idx};
        default: entry_of = RDD_CSR_BASE[ENTRY_CALC_W-1:0] + {3'b000, idx};
      endcase
    end
  endfunction

  wire [ENTRY_CALC_W-1:0] rdd_ivl_entry0_r1 = entry_of(rdd_ivl_cls0_r1, rdd_ivl_idx0_r1);
  wire [ENTRY_CALC_W-1:0] rdd_ivl_entry1_r1 = entry_of(rdd_ivl_cls1_r1, rdd_ivl_idx1_r1);
  wire rdd_ivl_dst0_r1 = rdd_ivl_valid0_r1 & (rdd_ivl_cls0_r1 != RDD_DST_NONE)
      & ~((rdd_ivl_cls0_r1 == RDD_DST_INT) & (rdd_ivl_idx0_r1 == 5'd0))
          & (rdd_ivl_entry0_r1 < RDD_PC_ENTRY);
  wire rdd_ivl_dst1_r1 = rdd_ivl_valid1_r1 & (rdd_ivl_cls1_r1 != RDD_DST_NONE)
      & ~((rdd_ivl_cls1_r1 == RDD_DST_INT) & (rdd_ivl_idx1_r1 == 5'd0))
          & (rdd_ivl_entry1_r1 < RDD_PC_ENTRY);

  // Lane 0's value is dead when lane 1 rewrites its entry in the same interval
  wire rdd_ivl_alloc0_r1 = rdd_ivl_dst0_r1 & ~(rdd_ivl_dst1_r1 & (rdd_ivl_entry0_r1
      == rdd_ivl_entry1_r1) & ~rdd_ivl_close_l0_r1);
  wire rdd_ivl_alloc1_r1 = rdd_ivl_dst1_r1;

  wire [RDD_TAG_W-1:0] rdd_ivl_tag_next_r1 = rdd_ivl_open_tag_q + 1'b1;

  // Open interval update
  always @(*) begin
    open_rec_next = open_rec_q | rdd_ivl_valid0_r1;
    if (rdd_ivl_close_l0_r1) open_rec_next = rdd_ivl_valid1_r1;
    if (rdd_ivl_close_l1_r1 | rdd_ivl_close_empty_r1 | rbk_discard) open_rec_next = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_ivl_cnt_q <= {CNT_W{1'b0}};
      rdd_ivl_st_q <= {ST_W{1'b0}};
      rdd_ivl_last_valid_q <= 1'b0;
      rdd_ivl_last_dev_q <= 1'b0;
      rdd_ivl_last_gran_q <= {RDD_GRAN_W{1'b0}};
      rdd_ivl_open_tag_q <= {RDD_TAG_W{1'b0}};
      rdd_ivl_idle_q <= {IDLE_W{1'b0}};
      rdd_ivl_mid_instr_q <= 1'b0;
      open_rec_q <= 1'b0;
    end else begin
      open_rec_q <= open_rec_next;

      // newest record continued
      if (rbk_discard) rdd_ivl_mid_instr_q <= 1'b0;
      else if (rdd_ivl_valid1_r1) rdd_ivl_mid_instr_q <= rdd_ivl_cont1_r1;
      else if (rdd_ivl_valid0_r1) rdd_ivl_mid_instr_q <= rdd_ivl_cont0_r1;

      // idle run
      if (rdd_ivl_valid0_r1 | rbk_discard) rdd_ivl_idle_q <= {IDLE_W{1'b0}};
      else rdd_ivl_idle_q <= rdd_ivl_idle_run_r1;

      if (rbk_discard) begin
        rdd_ivl_cnt_q <= {CNT_W{1'b0}};
        rdd_ivl_st_q <= {ST_W{1'b0}};
        rdd_ivl_last_valid_q <= 1'b0;
        rdd_ivl_open_tag_q <= ivl_target_tag + 1'b1;
      end else if (rdd_ivl_close_l0_r1) begin
        rdd_ivl_cnt_q <= {{(CNT_W - 1) {1'b0}}, rdd_ivl_inst1_r1};
        rdd_ivl_st_q <= {{(ST_W - 1) {1'b0}}, rdd_ivl_buf1_r1};
        rdd_ivl_last_valid_q <= rdd_ivl_buf1_r1;
        rdd_ivl_last_dev_q <= rdd_ivl_dev1_r1;
        rdd_ivl_last_gran_q <= rdd_ivl_gran1_r1;
        rdd_ivl_open_tag_q <= rdd_ivl_tag_next_r1;
      end else if (rdd_ivl_close_l1_r1 | rdd_ivl_close_empty_r1) begin
        rdd_ivl_cnt_q <= {CNT_W{1'b0}};
        rdd_ivl_st_q <= {ST_W{1'b0}};
        rdd_ivl_last_valid_q <= 1'b0;
        rdd_ivl_open_tag_q <= rdd_ivl_tag_next_r1;
      end else begin
        rdd_ivl_cnt_q <= rdd_ivl_cnt1_r1;
        rdd_ivl_st_q  <= rdd_ivl_st1_r1[ST_W] ? ST_MAX : rdd_ivl_st1_r1[ST_W-1:0];
        if (rdd_ivl_buf1_r1) begin
          rdd_ivl_last_valid_q <= 1'b1;
          rdd_ivl_last_dev_q   <= rdd_ivl_dev1_r1;
          rdd_ivl_last_gran_q  <= rdd_ivl_gran1_r1;
        end else if (rdd_ivl_buf0_r1) begin
          rdd_ivl_last_valid_q <= 1'b1;
          rdd_ivl_last_dev_q   <= rdd_ivl_dev0_r1;
          rdd_ivl_last_gran_q  <= rdd_ivl_gran0_r1;
        end
      end
    end
  end

  // r2 outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ivl_close_r2 <= RDD_CLOSE_NONE;
      ivl_close_tag_r2 <= {RDD_TAG_W{1'b0}};
      ivl_alloc_r2 <= 2'b00;
      ivl_entry_r2 <= {(2 * RDD_ENTRY_W) {1'b0}};
      ivl_lane_tag_r2 <= {(2 * RDD_TAG_W) {1'b0}};
      ivl_close_evt <= 1'b0;
    end else begin
      ivl_close_r2 <= rdd_ivl_close_pos_r1;
      ivl_close_tag_r2 <= rdd_ivl_open_tag_q;
      ivl_alloc_r2 <= {rdd_ivl_alloc1_r1 & ~rbk_discard, rdd_ivl_alloc0_r1 & ~rbk_discard};
      ivl_entry_r2 <= {rdd_ivl_entry1_r1[RDD_ENTRY_W-1:0], rdd_ivl_entry0_r1[RDD_ENTRY_W-1:0]};
      ivl_lane_tag_r2 <= {
        rdd_ivl_close_l0_r1 ? rdd_ivl_tag_next_r1 : rdd_ivl_open_tag_q, rdd_ivl_open_tag_q
      };
      ivl_close_evt <= close_valid_r1;
    end
  end

endmodule
