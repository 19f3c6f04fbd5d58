// Miter of the checkpoint store with and without mutant m17
module m17_miter (
    clk,
    rst_n,
    stg_main_rec_r1,
    ivl_alloc_r2,
    ivl_entry_r2,
    ivl_close_r2,
    ivl_close_ckpt_r2,
    rcm_slot_r2,
    ivl_target_ckpt,
    rbk_rd_valid,
    rbk_rd_pair,
    rbk_restore_live
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [2*RDD_REC_W-1:0] stg_main_rec_r1;
  input wire [1:0] ivl_alloc_r2;
  input wire [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  input wire [1:0] ivl_close_r2;
  input wire [RDD_CKPT_W-1:0] ivl_close_ckpt_r2;
  input wire [2*RDD_SLOT_W-1:0] rcm_slot_r2;
  input wire [RDD_CKPT_W-1:0] ivl_target_ckpt;
  input wire rbk_rd_valid;
  input wire [RDD_PAIR_W-1:0] rbk_rd_pair;
  input wire rbk_restore_live;

  wire [1:0] orig_cps_old_valid_r3;
  wire [2*RDD_SLOT_W-1:0] orig_cps_old_slot_r3;
  wire [RDD_CKPTS-1:0] orig_cps_ckpt_complete;
  wire orig_cps_live_complete;
  wire [RDD_XLEN-1:0] orig_cps_live_pc;
  wire orig_cps_wr_idle;
  wire orig_cps_rd_valid;
  wire [RDD_PAIR_W-1:0] orig_cps_rd_pair;
  wire [2*RDD_XLEN-1:0] orig_cps_rd_value;
  wire [1:0] orig_cps_rd_sbe;
  wire [1:0] orig_cps_rd_dbe;

  wire [1:0] mut_cps_old_valid_r3;
  wire [2*RDD_SLOT_W-1:0] mut_cps_old_slot_r3;
  wire [RDD_CKPTS-1:0] mut_cps_ckpt_complete;
  wire mut_cps_live_complete;
  wire [RDD_XLEN-1:0] mut_cps_live_pc;
  wire mut_cps_wr_idle;
  wire mut_cps_rd_valid;
  wire [RDD_PAIR_W-1:0] mut_cps_rd_pair;
  wire [2*RDD_XLEN-1:0] mut_cps_rd_value;
  wire [1:0] mut_cps_rd_sbe;
  wire [1:0] mut_cps_rd_dbe;

  rdd_cps u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(stg_main_rec_r1),
      .ivl_alloc_r2(ivl_alloc_r2),
      .ivl_entry_r2(ivl_entry_r2),
      .ivl_close_r2(ivl_close_r2),
      .ivl_close_ckpt_r2(ivl_close_ckpt_r2),
      .rcm_slot_r2(rcm_slot_r2),
      .ivl_target_ckpt(ivl_target_ckpt),
      .rbk_rd_valid(rbk_rd_valid),
      .rbk_rd_pair(rbk_rd_pair),
      .rbk_restore_live(rbk_restore_live),
      .cps_old_valid_r3(orig_cps_old_valid_r3),
      .cps_old_slot_r3(orig_cps_old_slot_r3),
      .cps_ckpt_complete(orig_cps_ckpt_complete),
      .cps_live_complete(orig_cps_live_complete),
      .cps_live_pc(orig_cps_live_pc),
      .cps_wr_idle(orig_cps_wr_idle),
      .cps_rd_valid(orig_cps_rd_valid),
      .cps_rd_pair(orig_cps_rd_pair),
      .cps_rd_value(orig_cps_rd_value),
      .cps_rd_sbe(orig_cps_rd_sbe),
      .cps_rd_dbe(orig_cps_rd_dbe)
  );

  rdd_cps_m17 u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .stg_main_rec_r1(stg_main_rec_r1),
      .ivl_alloc_r2(ivl_alloc_r2),
      .ivl_entry_r2(ivl_entry_r2),
      .ivl_close_r2(ivl_close_r2),
      .ivl_close_ckpt_r2(ivl_close_ckpt_r2),
      .rcm_slot_r2(rcm_slot_r2),
      .ivl_target_ckpt(ivl_target_ckpt),
      .rbk_rd_valid(rbk_rd_valid),
      .rbk_rd_pair(rbk_rd_pair),
      .rbk_restore_live(rbk_restore_live),
      .cps_old_valid_r3(mut_cps_old_valid_r3),
      .cps_old_slot_r3(mut_cps_old_slot_r3),
      .cps_ckpt_complete(mut_cps_ckpt_complete),
      .cps_live_complete(mut_cps_live_complete),
      .cps_live_pc(mut_cps_live_pc),
      .cps_wr_idle(mut_cps_wr_idle),
      .cps_rd_valid(mut_cps_rd_valid),
      .cps_rd_pair(mut_cps_rd_pair),
      .cps_rd_value(mut_cps_rd_value),
      .cps_rd_sbe(mut_cps_rd_sbe),
      .cps_rd_dbe(mut_cps_rd_dbe)
  );

  // Reset in the first cycle, free after it
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @(*) begin
    if (first) assume (!rst_n);
  end

  // Every output in every cycle
  always @(*) begin
    assert (orig_cps_old_valid_r3 == mut_cps_old_valid_r3);
    assert (orig_cps_old_slot_r3 == mut_cps_old_slot_r3);
    assert (orig_cps_ckpt_complete == mut_cps_ckpt_complete);
    assert (orig_cps_live_complete == mut_cps_live_complete);
    assert (orig_cps_live_pc == mut_cps_live_pc);
    assert (orig_cps_wr_idle == mut_cps_wr_idle);
    assert (orig_cps_rd_valid == mut_cps_rd_valid);
    assert (orig_cps_rd_pair == mut_cps_rd_pair);
    assert (orig_cps_rd_value == mut_cps_rd_value);
    assert (orig_cps_rd_sbe == mut_cps_rd_sbe);
    assert (orig_cps_rd_dbe == mut_cps_rd_dbe);
  end

  // Strengthening, proved with the outputs. Every flop of the two copies is equal in every
  // cycle, except the mutated one, which must be equal whenever a restore read is in its stage.
  // Flops without reset power up alike in both copies, which is assumed in the first cycle.
  `define RESET_FLOP(name) assert (u_orig.name == u_mut.name);
  `define DATA_FLOP(name) \
  if (first) assume (u_orig.name == u_mut.name); \
  else assert (u_orig.name == u_mut.name);

  always @(*) begin
    if (u_orig.rdd_cps_rd_valid_s1)
      assert (u_orig.rdd_cps_rd_is_pc_s1 == u_mut.rdd_cps_rd_is_pc_s1);
  end

  // Record stage and maps
  always @(*) begin
    `RESET_FLOP(u_rst_stage.rst_q)
    `RESET_FLOP(rdd_cps_valid_r2)
    `DATA_FLOP(rdd_cps_value_r2)
    `DATA_FLOP(rdd_cps_pc_r2)
    `RESET_FLOP(u_maps.rdd_cps_live_written_q)
    `RESET_FLOP(u_maps.rdd_cps_live_pc_q)
    `RESET_FLOP(u_maps.ckpt_complete)
    `RESET_FLOP(u_maps.live_complete)
    `RESET_FLOP(u_maps.old_valid_r3)
    `RESET_FLOP(u_maps.old_slot_r3)
    `RESET_FLOP(u_maps.rd_valid_s1)
    `RESET_FLOP(u_maps.rd_pair_s1)
    `RESET_FLOP(u_maps.rd_slot_s1)
    `RESET_FLOP(u_maps.rd_written_s1)
    `RESET_FLOP(u_maps.rd_pc_s1)
  end

  genvar entry;
  genvar ckpt;

  generate
    for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin : g_live
      always @(*) begin
        `DATA_FLOP(u_maps.rdd_cps_live_slot_q[entry])
      end
    end

    for (ckpt = 0; ckpt < RDD_CKPTS; ckpt = ckpt + 1) begin : g_ckpt
      always @(*) begin
        `RESET_FLOP(u_maps.rdd_cps_ckpt_written_q[ckpt])
        `RESET_FLOP(u_maps.rdd_cps_ckpt_pc_q[ckpt])
      end

      for (entry = 0; entry < RDD_MAP_ENTRIES; entry = entry + 1) begin : g_entry
        always @(*) begin
          `DATA_FLOP(u_maps.rdd_cps_ckpt_slot_q[ckpt*RDD_MAP_ENTRIES+entry])
        end
      end
    end
  endgenerate

  // Pool write and read stages
  always @(*) begin
    `RESET_FLOP(u_pool.rdd_cps_wr_valid_r3)
    `DATA_FLOP(u_pool.rdd_cps_wr_slot_r3)
    `DATA_FLOP(u_pool.rdd_cps_wr_data_r3)
    `DATA_FLOP(u_pool.rdd_cps_wr_check_r3)
    `RESET_FLOP(u_pool.rdd_cps_rd_valid_s2)
    `RESET_FLOP(u_pool.rdd_cps_rd_pair_s2)
    `RESET_FLOP(u_pool.rdd_cps_rd_bank_s2)
    `RESET_FLOP(u_pool.rdd_cps_rd_use_s2)
    `RESET_FLOP(u_pool.rdd_cps_rd_is_pc_s2)
    `RESET_FLOP(u_pool.rdd_cps_rd_pc_s2)
  end

  // Pool banks, the RAM in flops as the reduced build has it
  genvar bank;
  genvar row;

  generate
    for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin : g_bank
      always @(*) begin
        `RESET_FLOP(u_pool.g_bank[bank].u_bank.rdd_cps_hold_valid_q)
        `RESET_FLOP(u_pool.g_bank[bank].u_bank.rdd_cps_bypass_s2)
        `DATA_FLOP(u_pool.g_bank[bank].u_bank.rdd_cps_hold_row_q)
        `DATA_FLOP(u_pool.g_bank[bank].u_bank.rdd_cps_hold_data_q)
        `DATA_FLOP(u_pool.g_bank[bank].u_bank.rdd_cps_hold_check_q)
        `DATA_FLOP(u_pool.g_bank[bank].u_bank.rdd_cps_bypass_data_s2)
        `DATA_FLOP(u_pool.g_bank[bank].u_bank.rdd_cps_check_s2)
        `DATA_FLOP(u_pool.g_bank[bank].u_bank.u_ram.g_flop.rdata_q)
      end

      for (row = 0; row < RDD_BANK_SLOTS; row = row + 1) begin : g_row
        always @(*) begin
          `DATA_FLOP(u_pool.g_bank[bank].u_bank.rdd_cps_check_q[row])
          `DATA_FLOP(u_pool.g_bank[bank].u_bank.u_ram.g_flop.mem[row])
        end
      end
    end
  endgenerate

  `undef RESET_FLOP
  `undef DATA_FLOP

endmodule
