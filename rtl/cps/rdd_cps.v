// Checkpoint store: live and checkpoint maps in flops and the SECDED value
// pool. Records from r1 are registered once, so the map and the pool write
// line up with the r2 slot choice of the matrix.
module rdd_cps (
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
    rbk_restore_live,
    cps_old_valid_r3,
    cps_old_slot_r3,
    cps_ckpt_complete,
    cps_live_complete,
    cps_live_pc,
    cps_wr_idle,
    cps_rd_valid,
    cps_rd_pair,
    cps_rd_value,
    cps_rd_sbe,
    cps_rd_dbe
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
  output wire [1:0] cps_old_valid_r3;
  output wire [2*RDD_SLOT_W-1:0] cps_old_slot_r3;
  output wire [RDD_CKPTS-1:0] cps_ckpt_complete;
  output wire cps_live_complete;
  output wire [RDD_XLEN-1:0] cps_live_pc;
  output wire cps_wr_idle;
  output wire cps_rd_valid;
  output wire [RDD_PAIR_W-1:0] cps_rd_pair;
  output wire [2*RDD_XLEN-1:0] cps_rd_value;
  output wire [1:0] cps_rd_sbe;
  output wire [1:0] cps_rd_dbe;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_cps_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_cps_rst_n)
  );

  // r2 record fields
  reg [1:0] rdd_cps_valid_r2;
  reg [2*RDD_XLEN-1:0] rdd_cps_value_r2;
  reg [2*RDD_XLEN-1:0] rdd_cps_pc_r2;
  wire [15:0] rdd_cps_check_r2;

  // Restore read, first stage
  wire rdd_cps_rd_valid_s1;
  wire [RDD_PAIR_W-1:0] rdd_cps_rd_pair_s1;
  wire [2*RDD_SLOT_W-1:0] rdd_cps_rd_slot_s1;
  wire [1:0] rdd_cps_rd_written_s1;
  wire rdd_cps_rd_is_pc_s1;
  wire [RDD_XLEN-1:0] rdd_cps_rd_pc_s1;

  // Pool holding state, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDD_BANKS-1:0] rdd_cps_hold_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [RDD_REC_W-1:0] rec0_r1;
  wire [RDD_REC_W-1:0] rec1_r1;

  assign rec0_r1 = stg_main_rec_r1[0+:RDD_REC_W];
  assign rec1_r1 = stg_main_rec_r1[RDD_REC_W+:RDD_REC_W];

  always @(posedge clk or negedge rdd_cps_rst_n) begin
    if (!rdd_cps_rst_n) begin
      rdd_cps_valid_r2 <= 2'b00;
    end else begin
      rdd_cps_valid_r2 <= {rec1_r1[RDD_REC_VALID_BIT], rec0_r1[RDD_REC_VALID_BIT]};
    end
  end

  always @(posedge clk) begin
    rdd_cps_value_r2 <= {
      rec1_r1[RDD_REC_VALUE_LSB+:RDD_XLEN], rec0_r1[RDD_REC_VALUE_LSB+:RDD_XLEN]
    };
    rdd_cps_pc_r2 <= {rec1_r1[RDD_REC_PC_LSB+:RDD_XLEN], rec0_r1[RDD_REC_PC_LSB+:RDD_XLEN]};
  end

  // Check bits
  rdd_secded_enc u_enc0 (
      .data (rdd_cps_value_r2[0+:RDD_XLEN]),
      .check(rdd_cps_check_r2[0+:8])
  );

  rdd_secded_enc u_enc1 (
      .data (rdd_cps_value_r2[RDD_XLEN+:RDD_XLEN]),
      .check(rdd_cps_check_r2[8+:8])
  );

  rdd_cps_maps u_maps (
      .clk(clk),
      .rst_n(rdd_cps_rst_n),
      .alloc_r2(ivl_alloc_r2),
      .entry_r2(ivl_entry_r2),
      .slot_r2(rcm_slot_r2),
      .rec_valid_r2(rdd_cps_valid_r2),
      .rec_pc_r2(rdd_cps_pc_r2),
      .close_r2(ivl_close_r2),
      .close_ckpt_r2(ivl_close_ckpt_r2),
      .target_ckpt(ivl_target_ckpt),
      .restore_live(rbk_restore_live),
      .rd_valid(rbk_rd_valid),
      .rd_pair(rbk_rd_pair),
      .old_valid_r3(cps_old_valid_r3),
      .old_slot_r3(cps_old_slot_r3),
      .ckpt_complete(cps_ckpt_complete),
      .live_complete(cps_live_complete),
      .live_pc(cps_live_pc),
      .rd_valid_s1(rdd_cps_rd_valid_s1),
      .rd_pair_s1(rdd_cps_rd_pair_s1),
      .rd_slot_s1(rdd_cps_rd_slot_s1),
      .rd_written_s1(rdd_cps_rd_written_s1),
      .rd_is_pc_s1(rdd_cps_rd_is_pc_s1),
      .rd_pc_s1(rdd_cps_rd_pc_s1)
  );

  rdd_cps_pool u_pool (
      .clk(clk),
      .rst_n(rdd_cps_rst_n),
      .wr_valid_r2(ivl_alloc_r2),
      .wr_slot_r2(rcm_slot_r2),
      .wr_data_r2(rdd_cps_value_r2),
      .wr_check_r2(rdd_cps_check_r2),
      .rd_valid_s1(rdd_cps_rd_valid_s1),
      .rd_pair_s1(rdd_cps_rd_pair_s1),
      .rd_slot_s1(rdd_cps_rd_slot_s1),
      .rd_written_s1(rdd_cps_rd_written_s1),
      .rd_is_pc_s1(rdd_cps_rd_is_pc_s1),
      .rd_pc_s1(rdd_cps_rd_pc_s1),
      .cps_wr_idle(cps_wr_idle),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value(cps_rd_value),
      .cps_rd_sbe(cps_rd_sbe),
      .cps_rd_dbe(cps_rd_dbe),
      .hold_valid(rdd_cps_hold_valid)
  );

endmodule
