// Bound checker of the rollback and halt sequencer
module rdd_rbk_chk (
    input wire clk,
    input wire rst_n,
    input wire err_rollback_start,
    input wire err_resync_start,
    input wire err_uncorr,
    input wire ivl_target_valid,
    input wire cps_wr_idle,
    input wire cps_rd_valid,
    input wire stc_boot_done,
    input wire rbk_halt_req,
    input wire rbk_dc_inv,
    input wire [1:0] rbk_rst_we,
    input wire rbk_resume,
    input wire rbk_discard,
    input wire rbk_rd_valid,
    input wire [5:0] rbk_rd_pair,
    input wire rbk_restore_live,
    input wire rbk_rewind,
    input wire rbk_busy,
    input wire rbk_window,
    input wire rbk_halted,
    input wire rbk_halt_timeout,
    input wire rbk_restore_timeout,
    input wire rbk_done
);

  `include "rdd_defs.vh"

  // Schedule after the halt wait, counted from the discard
  localparam integer AT_INV = 1;
  localparam integer AT_READ = 2;
  localparam integer AT_LIVE = RDD_PAIRS + RDD_CPS_RD_LAT + 2;
  localparam integer AT_RESUME = AT_LIVE + 1;
  localparam integer HALT_WAIT_MAX = RDD_HALT_ACK_MAX + 4;

  reg boot_seen_q;
  reg dead_q;
  reg [7:0] since_discard_q;
  reg [7:0] window_age_q;
  reg [7:0] since_resync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_seen_q <= 1'b0;
      dead_q <= 1'b0;
      since_discard_q <= 8'hFF;
      window_age_q <= 8'd0;
      since_resync_q <= 8'hFF;
    end else begin
      if (err_resync_start && RDD_CORES == 3) since_resync_q <= 8'd1;
      else if (since_resync_q != 8'hFF) since_resync_q <= since_resync_q + 8'd1;
      if (stc_boot_done) boot_seen_q <= 1'b1;
      if (err_uncorr | rbk_halt_timeout | rbk_restore_timeout) dead_q <= 1'b1;
      if (rbk_discard) since_discard_q <= 8'd1;
      else if (since_discard_q != 8'hFF) since_discard_q <= since_discard_q + 8'd1;
      window_age_q <= rbk_window ? window_age_q + 8'd1 : 8'd0;
    end
  end

  wire live = ~err_uncorr & ~dead_q;

  // Boot and uncorrectable halt
  ast_boot_halt :
  assert property (@(posedge clk) disable iff (!rst_n) !boot_seen_q |-> rbk_halt_req);
  ast_uncorr_halt :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_uncorr |-> rbk_halt_req && !rbk_resume && !rbk_dc_inv && rbk_rst_we == 2'b00);
  ast_dead_no_resume :
  assert property (@(posedge clk) disable iff (!rst_n) dead_q |-> rbk_halt_req && !rbk_resume);

  // Halt contract
  ast_start_halts :
  assert property (@(posedge clk) disable iff (!rst_n) err_rollback_start |-> rbk_halt_req);
  ast_start_target :
  assert property (@(posedge clk) disable iff (!rst_n) err_rollback_start |-> ivl_target_valid);
  ast_resume_drops_halt :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_resume |-> !rbk_halt_req && $past(
      rbk_halt_req
  ));
  ast_halted_in_halt :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_halted |-> rbk_halt_req);
  ast_window_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_window |-> rbk_busy);
  ast_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window_age_q <= HALT_WAIT_MAX);

  // Single-cycle steps
  ast_discard_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_discard |=> !rbk_discard);
  ast_inv_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_dc_inv |=> !rbk_dc_inv);
  ast_live_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_restore_live |=> !rbk_restore_live);
  ast_resume_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_resume |=> !rbk_resume);
  ast_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_done |=> !rbk_done);
  ast_live_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_restore_live == rbk_rewind);

  // Fixed schedule
  ast_discard_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_discard |-> cps_wr_idle);
  // A resynchronization whose halt wait ends before S+6 discards in S+7
  ast_discard_after_window :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_discard |-> !rbk_window && ($past(
      rbk_window
  ) || since_resync_q == 8'd7));
  ast_resync_discard_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_discard && since_resync_q < 8'hFF |-> since_resync_q >= 8'd7);
  ast_inv_step :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_dc_inv |-> since_discard_q == AT_INV);
  ast_read_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_rd_valid && rbk_rd_pair == 0 |-> since_discard_q == AT_READ);
  ast_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_rd_valid && rbk_rd_pair != RDD_PAIRS - 1 && live
      |=> rbk_rd_valid && rbk_rd_pair == $past(
      rbk_rd_pair
  ) + 6'd1);
  ast_read_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rbk_rd_valid) |-> rbk_rd_pair == 0);
  ast_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_rst_we != 2'b00 |-> cps_rd_valid);
  ast_live_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_restore_live |-> since_discard_q == AT_LIVE);
  ast_resume_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_discard_q == AT_RESUME && live && rbk_busy |-> rbk_resume);

  // Rollback status
  ast_busy_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_busy && !rbk_done && live
      |=> rbk_busy || dead_q || err_uncorr || rbk_halt_timeout || rbk_restore_timeout);
  ast_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_done |-> rbk_busy);

endmodule

bind rdd_rbk rdd_rbk_chk u_rbk_chk (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_rbk_rst_n),
    .err_rollback_start(err_rollback_start),
    .err_resync_start(err_resync_start),
    .err_uncorr(err_uncorr),
    .ivl_target_valid(ivl_target_valid),
    .cps_wr_idle(cps_wr_idle),
    .cps_rd_valid(cps_rd_valid),
    .stc_boot_done(stc_boot_done),
    .rbk_halt_req(rbk_halt_req),
    .rbk_dc_inv(rbk_dc_inv),
    .rbk_rst_we(rbk_rst_we),
    .rbk_resume(rbk_resume),
    .rbk_discard(rbk_discard),
    .rbk_rd_valid(rbk_rd_valid),
    .rbk_rd_pair(6'(rbk_rd_pair)),
    .rbk_restore_live(rbk_restore_live),
    .rbk_rewind(rbk_rewind),
    .rbk_busy(rbk_busy),
    .rbk_window(rbk_window),
    .rbk_halted(rbk_halted),
    .rbk_halt_timeout(rbk_halt_timeout),
    .rbk_restore_timeout(rbk_restore_timeout),
    .rbk_done(rbk_done)
);
