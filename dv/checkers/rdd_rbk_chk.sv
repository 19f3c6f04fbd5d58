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
    input wire rbk_done,
    input wire stg_main_halt_ack_q,
    input wire stg_chk_halt_ack_q,
    input wire stg_third_halt_ack_q,
    input wire stg_main_restore_ack_q,
    input wire stg_chk_restore_ack_q,
    input wire stg_third_restore_ack_q,
    input wire dead_next,
    input wire halt_req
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

  // A recovery holds halt or busy from its start to the main core's resume
  // at its port, which is what keeps rdd_stg from sending core requests
  logic recovery_q;
  logic resumed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovery_q <= 1'b0;
      resumed_q  <= 1'b0;
    end else begin
      if (err_rollback_start || err_resync_start) recovery_q <= 1'b1;
      else if (rbk_resume) recovery_q <= 1'b0;
      resumed_q <= recovery_q && rbk_resume;
    end
  end

  ast_recovery_halts :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_rollback_start || err_resync_start || recovery_q || resumed_q |-> rbk_halt_req || rbk_busy)
  else $error("rdd_rbk: halt and busy both low between a recovery start and the resume");

  // rdd_err starts a recovery only while none runs
  ast_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_rollback_start || err_resync_start |-> !rbk_busy);

  // A rollback discards after its halt wait, at S + 2 at the earliest
  logic [7:0] since_rollback_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_rollback_q <= 8'hFF;
    else if (err_rollback_start) since_rollback_q <= 8'd1;
    else if (since_rollback_q != 8'hFF) since_rollback_q <= since_rollback_q + 8'd1;
  end

  ast_rollback_discard_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbk_discard && since_rollback_q < 8'hFF |-> since_rollback_q >= 8'd2);

`ifdef RDD_TRIPLE
  // Length of a resynchronization and of a rollback of the triple build. E is
  // the first cycle from S + 1 on in which the third core's halt acknowledge has
  // been seen, the checker's for two cycles and the main core's for four. A
  // resynchronization lasts from S to the main core's resume at its port, less
  // the cycles by which E comes after S + 6, and a rollback lasts from E to
  // that resume.
  localparam integer RbkCycles = RDD_PAIRS + RDD_CPS_RD_LAT + 5;
  localparam integer ResyncFloor = 6;

  logic main_owed_q;
  logic chk_owed_q;
  logic third_owed_q;
  logic [2:0] main_age_q;
  logic [2:0] chk_age_q;
  logic timed_q;
  logic timed_resync_q;
  int since_q;
  logic settled_q;
  int settled_at_q;

  // Once halt has fallen for the first time since reset, an acknowledge counts
  // only after it has been low at the core's port in or after the first cycle
  // of low halt there. The ports see halt 1, 3 and 4 cycles after rdd_rbk, and
  // the acknowledges are registered once more.
  logic fallen_q;
  logic [3:0] fallen_line_q;
  logic main_low_q;
  logic chk_low_q;
  logic third_low_q;

  wire held = !fallen_q && halt_req;
  wire main_fresh = stg_main_halt_ack_q && !main_owed_q && (main_low_q || held);
  wire chk_fresh = stg_chk_halt_ack_q && !chk_owed_q && (chk_low_q || held);
  wire third_fresh = stg_third_halt_ack_q && !third_owed_q && (third_low_q || held);
  wire [2:0] main_age = !main_fresh ? 3'd0 : (main_age_q == 3'd7) ? 3'd7 : main_age_q + 3'd1;
  wire [2:0] chk_age = !chk_fresh ? 3'd0 : (chk_age_q == 3'd7) ? 3'd7 : chk_age_q + 3'd1;
  wire settled_now = third_fresh && chk_age >= 3'd2 && main_age >= 3'd4;
  wire abort = err_uncorr || dead_q || dead_next;
  int settled_at;
  int resync_length;
  int rollback_length;

  always_comb begin
    settled_at = settled_q ? settled_at_q : since_q;
    resync_length = since_q + 1 - ((settled_at > ResyncFloor) ? settled_at - ResyncFloor : 0);
    rollback_length = since_q + 1 - settled_at;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_owed_q <= 1'b0;
      chk_owed_q <= 1'b0;
      third_owed_q <= 1'b0;
      fallen_q <= 1'b0;
      fallen_line_q <= 4'd0;
      main_low_q <= 1'b0;
      chk_low_q <= 1'b0;
      third_low_q <= 1'b0;
      main_age_q <= 3'd0;
      chk_age_q <= 3'd0;
      timed_q <= 1'b0;
      timed_resync_q <= 1'b0;
      since_q <= 0;
      settled_q <= 1'b0;
      settled_at_q <= 0;
    end else begin
      main_owed_q <= rbk_resume || (main_owed_q && !stg_main_restore_ack_q);
      chk_owed_q <= rbk_resume || (chk_owed_q && !stg_chk_restore_ack_q);
      third_owed_q <= rbk_resume || (third_owed_q && !stg_third_restore_ack_q);
      fallen_q <= fallen_q || !halt_req;
      fallen_line_q <= {fallen_line_q[2:0], fallen_q};
      if (fallen_line_q[0] && !stg_main_halt_ack_q) main_low_q <= 1'b1;
      if (fallen_line_q[2] && !stg_chk_halt_ack_q) chk_low_q <= 1'b1;
      if (fallen_line_q[3] && !stg_third_halt_ack_q) third_low_q <= 1'b1;
      main_age_q <= main_age;
      chk_age_q  <= chk_age;
      if (err_rollback_start || err_resync_start) begin
        timed_q <= 1'b1;
        timed_resync_q <= err_resync_start;
        since_q <= 1;
        settled_q <= 1'b0;
      end else if (timed_q) begin
        if (rbk_resume || abort) timed_q <= 1'b0;
        since_q <= since_q + 1;
        if (!settled_q && settled_now) begin
          settled_q <= 1'b1;
          settled_at_q <= since_q;
        end
      end
    end
  end

  ast_resync_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      timed_q && timed_resync_q && rbk_resume && !abort |->
      settled_q && resync_length == RbkCycles + ResyncFloor)
  else $error("rdd_rbk: resynchronization took %0d cycles by the interface's count", resync_length);

  ast_triple_rollback_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      timed_q && !timed_resync_q && rbk_resume && !abort |-> settled_q && rollback_length == RbkCycles)
  else $error("rdd_rbk: rollback took %0d cycles after its halt wait", rollback_length);
`endif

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
    .rbk_done(rbk_done),
    .stg_main_halt_ack_q(stg_main_halt_ack_q),
    .stg_chk_halt_ack_q(stg_chk_halt_ack_q),
    .stg_third_halt_ack_q(stg_third_halt_ack_q),
    .stg_main_restore_ack_q(stg_main_restore_ack_q),
    .stg_chk_restore_ack_q(stg_chk_restore_ack_q),
    .stg_third_restore_ack_q(stg_third_restore_ack_q),
    .dead_next(rdd_rbk_state_next == 3'd7),
    .halt_req(rbk_halt_req)
);
