// rdd_ivl and rdd_vsb together: runs of back-to-back fence closes, ending in
// a store whose interval never closes or in a doorbell that the idle close sends
`timescale 1ns / 1ps

module tb_ivl_vsb;

  `include "rdd_defs.vh"

  localparam int TW = RDD_TAG_W;
  localparam [RDD_PADDR_W-1:0] STORE_ADDR = 40'h00_8000_4000;
  localparam [RDD_PADDR_W-1:0] DOORBELL_ADDR = 40'h00_1000_0040;
  localparam int LEAD_MAX = (1 << TW) - 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus
  logic [2*RDD_REC_W-1:0] rec_r1;
  logic [15:0] idle_close = 16'hFFFF;
  logic sig_cmp_valid;
  logic [TW-1:0] sig_cmp_tag;

  // Interval controller outputs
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
  wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  wire ivl_special_ok;
  wire ivl_victim_evt;
  wire ivl_close_evt;
  wire ivl_tag_room;

  // Store buffer outputs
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

  rdd_ivl u_ivl (
      .clk(clk),
      .rst_n(rst_n),
      .rbk_split_q(1'b0),
      .stg_main_rec_r1(rec_r1),
      .cfg_ivl_len(11'd1024),
      .cfg_idle_close(idle_close),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(1'b0),
      .sig_cmp_test(1'b0),
      .sig_cmp_tag(sig_cmp_tag),
      .rcm_short(1'b0),
      .cps_ckpt_complete({RDD_CKPTS{1'b1}}),
      .cps_live_complete(1'b1),
      .rcm_slot_ok(1'b1),
      .vsb_space_ok(1'b1),
      .rbk_halt_req(1'b0),
      .stg_main_halt(1'b0),
      .stg_read_held(1'b0),
      .err_freeze(1'b0),
      .rbk_discard(1'b0),
      .rbk_done(1'b0),
      .stc_st_active(1'b0),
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
      .ivl_tag_room(ivl_tag_room),
      .stc_ret_hold(1'b0),
      .ivl_mid_instr()
  );

  rdd_vsb u_vsb (
      .clk(clk),
      .rst_n(rst_n),
      .rbk_split_q(1'b0),
      .rbk_switch_busy(1'b0),
      .stg_main_rec_r1(rec_r1),
      .stg_chk_rec_r1('0),
      .ivl_lane_tag_r2(ivl_lane_tag_r2),
      .ivl_close_r2(ivl_close_r2),
      .ivl_commit_valid(ivl_commit_valid),
      .ivl_commit_tag(ivl_commit_tag),
      .ivl_target_tag(ivl_target_tag),
      .rbk_discard(1'b0),
      .err_uncorr(1'b0),
      .stg_lookup_line({RDD_LINE_W{1'b0}}),
      .stg_lookup_next_line({RDD_LINE_W{1'b0}}),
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
      .stg_rel_ready(1'b1),
      .stg_rel_bvalid(1'b0),
      .stg_rel_berr(1'b0),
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

  // Retirement ready as rdd_stg registers it for the port (ready_q), and the
  // ready of the port cycle whose records are in rec_r1 now (ready_r1)
  logic ready_q;
  logic ready_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= 1'b0;
      ready_r1 <= 1'b0;
    end else begin
      ready_q  <= ivl_tag_room;
      ready_r1 <= ready_q;
    end
  end

  // Records

  function automatic logic [RDD_REC_W-1:0] alu_rec(input int index);
    logic [RDD_REC_W-1:0] word;
    word = '0;
    word[RDD_REC_VALID_BIT] = 1'b1;
    word[RDD_REC_DCLS_LSB+:2] = RDD_DST_INT;
    word[RDD_REC_DIDX_LSB+:5] = 5'(1 + index % RDD_INT_ENTRIES);
    word[RDD_REC_VALUE_LSB+:64] = 64'(index);
    return word;
  endfunction

  function automatic logic [RDD_REC_W-1:0] flag_rec(input int flag);
    logic [RDD_REC_W-1:0] word;
    word = '0;
    word[RDD_REC_VALID_BIT] = 1'b1;
    word[RDD_REC_FLAGS_LSB+flag] = 1'b1;
    return word;
  endfunction

  function automatic logic [RDD_REC_W-1:0] store_rec(
      input logic [RDD_PADDR_W-1:0] addr = STORE_ADDR, input bit device = 1'b0);
    logic [RDD_REC_W-1:0] word;
    word = '0;
    word[RDD_REC_VALID_BIT] = 1'b1;
    word[RDD_REC_STORE_BIT] = 1'b1;
    word[RDD_REC_SADDR_LSB+:RDD_PADDR_W] = addr;
    word[RDD_REC_SDATA_LSB+:64] = 64'h5555_AAAA_0000_FFFF;
    word[RDD_REC_MASK_LSB+:8] = 8'hFF;
    word[RDD_REC_FLAGS_LSB+RDD_FLAG_DEVICE] = device;
    return word;
  endfunction

  // Compares three cycles after each close decision, all matching

  typedef struct {
    int due;
    logic [TW-1:0] tag;
  } compare_t;

  compare_t compares[$];
  int closes;
  int drops;
  int stalls;
  bit store_open;
  int store_cycle;
  bit doorbell_sent;
  int doorbell_lead = 0;

  always @(negedge clk) begin
    sig_cmp_valid = 1'b0;
    sig_cmp_tag   = '0;
    if (!rst_n) begin
      compares.delete();
    end else begin
      if (ivl_close_evt) begin
        compares.push_back('{due: cycle + 2, tag: ivl_close_tag_r2});
        closes++;
      end
      if (ivl_victim_evt) drops++;
      if (compares.size() > 0 && compares[0].due <= cycle) begin
        compare_t next;
        next = compares.pop_front();
        sig_cmp_valid = 1'b1;
        sig_cmp_tag = next.tag;
      end

      // the store's interval is never closed, so nothing of it may leave
      if (store_open && vsb_rel_valid && vsb_rel_addr == STORE_ADDR[RDD_PADDR_W-1:RDD_GRAN_LSB])
      begin
        errors++;
        $display("TEST FAILED: cycle %0d: store retired in %0d released before its interval closed",
                 cycle, store_cycle);
        store_open = 1'b0;
      end
      if (vsb_rel_valid && vsb_rel_addr == DOORBELL_ADDR[RDD_PADDR_W-1:RDD_GRAN_LSB]) begin
        if (!vsb_rel_device) begin
          errors++;
          $display("TEST FAILED: cycle %0d: doorbell released without its device flag", cycle);
        end
        doorbell_sent = 1'b1;
      end
    end
  end

  // Tag-room model. The pending list, target and open interval follow the
  // interval rules, with boundary closes, idle closes and no drop other than by
  // a full list, and give the port ready of three cycles later.

  int model_list[$];
  int model_open;
  int model_target;
  bit model_rec;
  bit model_stores;
  int model_idle;
  int lead_top;
  logic [2:0] ready_due;
  int since_reset;

  function automatic void model_close(input bit matched);
    if (model_list.size() == RDD_PENDING && !matched) void'(model_list.pop_front());
    model_list.push_back(model_open);
    model_open++;
    model_rec = 1'b0;
    model_stores = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_list.delete();
      model_open = 0;
      model_target = -1;
      model_rec = 1'b0;
      model_stores = 1'b0;
      model_idle = 0;
      lead_top = 1;
      ready_due = 3'b111;
      since_reset = 0;
    end else begin
      bit matched;

      if (since_reset > 0 && ready_q != ready_due[0]) begin
        errors++;
        $display("TEST FAILED: cycle %0d: retirement ready %0b, expected %0b", cycle, ready_q,
                 ready_due[0]);
      end
      since_reset++;

      // match before close
      matched = 1'b0;
      if (sig_cmp_valid && model_list.size() > 0 && TW'(model_list[0]) == sig_cmp_tag) begin
        model_target = model_list.pop_front();
        matched = 1'b1;
      end

      // a close after each boundary record, or after an idle stretch behind a buffered store
      if (rec_r1[RDD_REC_VALID_BIT]) begin
        model_idle = 0;
        for (int lane = 0; lane < 2; lane++) begin
          logic [RDD_REC_W-1:0] word;
          word = rec_r1[lane*RDD_REC_W+:RDD_REC_W];
          if (word[RDD_REC_VALID_BIT]) begin
            model_rec = 1'b1;
            if (word[RDD_REC_STORE_BIT]) model_stores = 1'b1;
            if (word[RDD_REC_FLAGS_LSB+RDD_FLAG_BOUNDARY]) model_close(matched);
          end
        end
      end else begin
        model_idle++;
        if (model_idle >= int'(idle_close) && model_rec && model_stores) model_close(matched);
      end

      if (model_open - model_target > lead_top) lead_top = model_open - model_target;
      if (model_open - model_target > LEAD_MAX) begin
        errors++;
        $display("TEST FAILED: cycle %0d: open interval %0d leads the target %0d by more than %0d",
                 cycle, model_open, model_target, LEAD_MAX);
      end

      ready_due = {model_open - model_target <= (1 << TW) - 7, ready_due[2:1]};
    end
  end

  // Helpers

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // One retirement cycle, held back while the port's ready is low
  task automatic retire(input logic [2*RDD_REC_W-1:0] pair);
    @(negedge clk);
    while (!ready_r1) begin
      rec_r1 = '0;
      stalls++;
      @(negedge clk);
    end
    rec_r1 = pair;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    rec_r1 = '0;
    store_open = 1'b0;
    doorbell_sent = 1'b0;
    closes = 0;
    drops = 0;
    stalls = 0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // A target first, then `run` cycles that each retire a fence and the next
  // fence's boundary record, then the store in an interval left open
  task automatic run_fences(input int run);
    int target_closes;
    string outcome;
    do_reset();
    retire({flag_rec(RDD_FLAG_BOUNDARY), alu_rec(1)});
    @(negedge clk);
    rec_r1 = '0;
    wait_cycles(6);
    if (!ivl_target_valid) begin
      errors++;
      $display("TEST FAILED: run %0d: no target before the fences", run);
    end

    target_closes = closes;
    for (int i = 0; i < run; i++) retire({flag_rec(RDD_FLAG_BOUNDARY), flag_rec(RDD_FLAG_FENCE)});
    retire({alu_rec(2), store_rec()});
    store_open  = 1'b1;
    store_cycle = cycle;
    @(negedge clk);
    rec_r1 = '0;
    wait_cycles(20);
    if (ivl_pending_cnt != 0) begin
      errors++;
      $display("TEST FAILED: run %0d: %0d intervals still pending", run, ivl_pending_cnt);
    end
    outcome = store_open ? "kept" : "released";
    $display(
        "tb_ivl_vsb: %0d back-to-back closes, %0d dropped, %0d stall cycles, target tag %0d, open store %s",
        closes - target_closes, drops, stalls, ivl_target_tag, outcome);
    store_open = 1'b0;

    // A close every cycle keeps three intervals pending, so a list of three or
    // more never drops without a mismatch.
    if (RDD_PENDING >= 3 && drops != 0) begin
      errors++;
      $display("TEST FAILED: run %0d: %0d checkpoints dropped without a mismatch", run, drops);
    end

    // The open tag then leads the target by four, far from the tag-room limit
    if (RDD_PENDING >= 3 && stalls != 0) begin
      errors++;
      $display("TEST FAILED: run %0d: retirement ready fell for %0d cycles", run, stalls);
    end

    // Two pending intervals let the target stand still, so a run longer than the
    // tags can count must have stopped retirement at least once
    if (RDD_PENDING < 3 && run >= (1 << TW) && stalls == 0) begin
      errors++;
      $display("TEST FAILED: run %0d: no tag-room stall", run);
    end
  endtask

  // A doorbell after a run of fences: each cycle retires a boundary record and
  // the fence it announces, the last one a device store instead, and then the
  // core waits. The idle close must send the doorbell, and in the reduced build
  // some run ends with the doorbell behind the last close that tag room lets in.
  task automatic run_doorbell(input int run);
    int target_closes;
    int top;
    idle_close = 16'd1;
    do_reset();
    retire({flag_rec(RDD_FLAG_FENCE), flag_rec(RDD_FLAG_BOUNDARY)});
    @(negedge clk);
    rec_r1 = '0;
    wait_cycles(6);
    if (!ivl_target_valid) begin
      errors++;
      $display("TEST FAILED: doorbell run %0d: no target before the fences", run);
    end

    target_closes = closes;
    for (int i = 0; i < run; i++) retire({flag_rec(RDD_FLAG_FENCE), flag_rec(RDD_FLAG_BOUNDARY)});
    retire({store_rec(DOORBELL_ADDR, 1'b1), flag_rec(RDD_FLAG_BOUNDARY)});
    @(negedge clk);
    rec_r1 = '0;
    wait_cycles(20);
    top = lead_top;
    if (top > doorbell_lead) doorbell_lead = top;
    if (!doorbell_sent) begin
      errors++;
      $display("TEST FAILED: doorbell run %0d: doorbell not released", run);
    end
    if (ivl_pending_cnt != 0) begin
      errors++;
      $display("TEST FAILED: doorbell run %0d: %0d intervals still pending", run, ivl_pending_cnt);
    end
    $display(
        "tb_ivl_vsb: doorbell after %0d closes, %0d dropped, %0d stall cycles, largest lead %0d",
        closes - target_closes, drops, stalls, top);
    if (RDD_PENDING >= 3 && (drops != 0 || stalls != 0)) begin
      errors++;
      $display("TEST FAILED: doorbell run %0d: %0d drops and %0d stall cycles", run, drops, stalls);
    end
    idle_close = 16'hFFFF;
  endtask

  initial begin
    for (int run = 8; run < 8 + 2 * (1 << TW); run++) run_fences(run);
    for (int run = 8; run < 8 + (1 << TW); run++) run_doorbell(run);
    // One of the reduced runs must put the idle close on top of the three closes
    if (RDD_PENDING < 3 && doorbell_lead != LEAD_MAX) begin
      errors++;
      $display("TEST FAILED: largest doorbell lead %0d, expected %0d", doorbell_lead, LEAD_MAX);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #100000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
