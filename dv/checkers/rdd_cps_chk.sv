// Bound assertions for rdd_cps
module rdd_cps_chk (
    clk,
    rst_n,
    ivl_alloc_r2,
    ivl_entry_r2,
    rcm_slot_r2,
    rbk_rd_valid,
    rbk_rd_pair,
    rbk_restore_live,
    cps_old_valid_r3,
    cps_wr_idle,
    cps_rd_valid,
    cps_rd_pair,
    hold_valid,
    hold_overflow
);

  `include "rdd_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] ivl_alloc_r2;
  input logic [2*RDD_ENTRY_W-1:0] ivl_entry_r2;
  input logic [2*RDD_SLOT_W-1:0] rcm_slot_r2;
  input logic rbk_rd_valid;
  input logic [RDD_PAIR_W-1:0] rbk_rd_pair;
  input logic rbk_restore_live;
  input logic [1:0] cps_old_valid_r3;
  input logic cps_wr_idle;
  input logic cps_rd_valid;
  input logic [RDD_PAIR_W-1:0] cps_rd_pair;
  input logic [RDD_BANKS-1:0] hold_valid;
  input logic [RDD_BANKS-1:0] hold_overflow;

  // Writes
  a_hold_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) hold_overflow == '0)
  else $error("rdd_cps_chk: write holding register overflow in banks %b", hold_overflow);

  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cps_wr_idle |-> (hold_valid == '0))
  else $error("rdd_cps_chk: cps_wr_idle with a held write");

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_slot_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        ivl_alloc_r2[lane] |->
        (rcm_slot_r2[lane*RDD_SLOT_W+RDD_SLOT_W-1] == ivl_entry_r2[lane*RDD_ENTRY_W]) &&
        (ivl_entry_r2[lane*RDD_ENTRY_W+:RDD_ENTRY_W] < RDD_MAP_ENTRIES))
    else
      $error(
          "rdd_cps_chk: lane %0d entry %0d got a slot outside its parity group",
          lane,
          ivl_entry_r2[lane*RDD_ENTRY_W+:RDD_ENTRY_W]
      );

    a_old_follows_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) cps_old_valid_r3[lane] |-> $past(
        ivl_alloc_r2[lane]
    ))
    else $error("rdd_cps_chk: lane %0d reports a replaced slot without a write", lane);
  end

  a_one_entry_per_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ivl_alloc_r2 == 2'b11) |->
      (rcm_slot_r2[0+:RDD_SLOT_W] != rcm_slot_r2[RDD_SLOT_W+:RDD_SLOT_W]))
  else $error("rdd_cps_chk: both lanes write slot %0h", rcm_slot_r2[0+:RDD_SLOT_W]);

  // Restore reads
  a_read_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_rd_valid |-> cps_wr_idle && (ivl_alloc_r2 == 2'b00) && !rbk_restore_live)
  else $error("rdd_cps_chk: restore read while writes are pending");

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_rd_valid |-> ##RDD_CPS_RD_LAT (cps_rd_valid && (cps_rd_pair == $past(
      rbk_rd_pair, RDD_CPS_RD_LAT
  ))))
  else $error("rdd_cps_chk: restore read result missing or late");

  a_read_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) cps_rd_valid |-> $past(
      rbk_rd_valid, RDD_CPS_RD_LAT
  ))
  else $error("rdd_cps_chk: restore read result without a request");

endmodule

bind rdd_cps rdd_cps_chk u_rdd_cps_chk (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_cps_rst_n),
    .ivl_alloc_r2(ivl_alloc_r2),
    .ivl_entry_r2(ivl_entry_r2),
    .rcm_slot_r2(rcm_slot_r2),
    .rbk_rd_valid(rbk_rd_valid),
    .rbk_rd_pair(rbk_rd_pair),
    .rbk_restore_live(rbk_restore_live),
    .cps_old_valid_r3(cps_old_valid_r3),
    .cps_wr_idle(cps_wr_idle),
    .cps_rd_valid(cps_rd_valid),
    .cps_rd_pair(cps_rd_pair),
    .hold_valid(rdd_cps_hold_valid),
    .hold_overflow({
      u_pool.g_bank[3].u_bank.overflow,
      u_pool.g_bank[2].u_bank.overflow,
      u_pool.g_bank[1].u_bank.overflow,
      u_pool.g_bank[0].u_bank.overflow
    })
);
