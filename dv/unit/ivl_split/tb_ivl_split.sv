// Unmarked closes while an instruction has retired only some of its records
module tb_ivl_split;

  `include "rdd_defs.vh"

  localparam TW = RDD_TAG_W;
  localparam CW = RDD_CKPT_W;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  reg [2*RDD_REC_W-1:0] rec_r1;
  reg [15:0] cfg_idle_close;
  reg slot_ok;
  reg stg_read_held;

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
      .rbk_split_q(1'b0),
      .stg_main_rec_r1(rec_r1),
      .cfg_ivl_len(11'(RDD_IVL_LEN_MIN)),
      .cfg_idle_close(cfg_idle_close),
      .sig_cmp_valid(1'b0),
      .sig_cmp_mismatch(1'b0),
      .sig_cmp_test(1'b0),
      .sig_cmp_tag({TW{1'b0}}),
      .rcm_short(1'b0),
      .cps_ckpt_complete({RDD_CKPTS{1'b1}}),
      .cps_live_complete(1'b1),
      .rcm_slot_ok(slot_ok),
      .vsb_space_ok(1'b1),
      .rbk_halt_req(1'b0),
      .stg_main_halt(1'b0),
      .stg_read_held(stg_read_held),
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
      .stc_ret_hold(1'b0),
      .ivl_mid_instr()
  );

  function automatic logic [RDD_REC_W-1:0] record(logic [1:0] cls, logic [4:0] idx, bit cont,
                                                  bit store);
    logic [RDD_REC_W-1:0] word = '0;
    word[RDD_REC_VALID_BIT] = 1'b1;
    word[RDD_REC_FLAGS_LSB+RDD_FLAG_CONT] = cont;
    word[RDD_REC_STORE_BIT] = store;
    word[RDD_REC_SADDR_LSB+:RDD_PADDR_W] = RDD_PADDR_W'('h8000_1000);
    word[RDD_REC_DCLS_LSB+:2] = cls;
    word[RDD_REC_DIDX_LSB+:5] = idx;
    return word;
  endfunction

  // The interface rules put no close between the records of one instruction.
  // We track whether the newest retired record was a continued one and flag
  // every close decided while it was.
  int errors = 0;
  int closes_inside = 0;
  int closes_outside = 0;
  int closes_before;
  bit mid_instruction;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ivl_close_r2 != RDD_CLOSE_NONE) begin
        if (mid_instruction) begin
          closes_inside++;
          $display("close %0d between the records of one instruction at %0t", ivl_close_r2, $time);
        end else closes_outside++;
      end
      if (rec_r1[RDD_REC_W+RDD_REC_VALID_BIT])
        mid_instruction = rec_r1[RDD_REC_W+RDD_REC_FLAGS_LSB+RDD_FLAG_CONT];
      else if (rec_r1[RDD_REC_VALID_BIT]) mid_instruction = rec_r1[RDD_REC_FLAGS_LSB+RDD_FLAG_CONT];
    end
  end

  task automatic retire(logic [RDD_REC_W-1:0] word);
    @(negedge clk);
    rec_r1 = {{RDD_REC_W{1'b0}}, word};
    @(negedge clk);
    rec_r1 = '0;
  endtask

  // A store, then the first record of a CSR instruction with a destination
  task automatic open_instruction();
    retire(record(RDD_DST_INT, 5'd3, 1'b0, 1'b1));
    retire(record(RDD_DST_CSR, 5'd4, 1'b1, 1'b0));
  endtask

  task automatic finish_instruction();
    retire(record(RDD_DST_INT, 5'd6, 1'b0, 1'b0));
    repeat (4) @(negedge clk);
  endtask

  // Once the last record has retired the condition closes the interval
  task automatic expect_one_close(string condition, int start_count);
    if (closes_outside - start_count != 1) begin
      $display("%s: %0d closes after the instruction, expected 1", condition,
               closes_outside - start_count);
      errors++;
    end
  endtask

  initial begin
    rec_r1 = '0;
    cfg_idle_close = 16'd1000;
    slot_ok = 1'b1;
    stg_read_held = 1'b0;
    mid_instruction = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // slot stall with no pending interval
    open_instruction();
    @(negedge clk);
    slot_ok = 1'b0;
    repeat (8) @(negedge clk);
    slot_ok = 1'b1;
    finish_instruction();
    closes_before = closes_outside;
    slot_ok = 1'b0;
    repeat (4) @(negedge clk);
    slot_ok = 1'b1;
    repeat (4) @(negedge clk);
    expect_one_close("stall", closes_before);

    // held read with a buffered store in the open interval
    open_instruction();
    @(negedge clk);
    stg_read_held = 1'b1;
    repeat (8) @(negedge clk);
    closes_before = closes_outside;
    finish_instruction();
    stg_read_held = 1'b0;
    repeat (4) @(negedge clk);
    expect_one_close("held read", closes_before);

    // idle stretch after a buffered store
    cfg_idle_close = 16'd6;
    open_instruction();
    repeat (20) @(negedge clk);
    closes_before = closes_outside;
    finish_instruction();
    repeat (10) @(negedge clk);
    expect_one_close("idle", closes_before);

    $display("closes between the records of one instruction %0d, elsewhere %0d", closes_inside,
             closes_outside);
    if (closes_inside != 0) errors++;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
