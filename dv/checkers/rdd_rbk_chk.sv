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
    input wire halt_req,
    input wire err_switch_start,
    input wire err_switch_split,
    input wire err_freeze,
    input wire stg_core_idle,
    input wire [2:0] ivl_pending_cnt,
    input wire vsb_all_drained,
    input wire [63:0] cfg_split_pc,
    input wire [63:0] rbk_resume_pc,
    input wire [63:0] rbk_chk_resume_pc,
    input wire rbk_split_q,
    input wire rbk_switch_busy,
    input wire rbk_switch_done,
    input wire [1:0] mode_split,
    input wire drain_end,
    input wire stc_st_halt
);

  `include "rdd_defs.vh"

  // Schedule after the halt wait, counted from the discard
  localparam integer AT_INV = 1;
  localparam integer AT_READ = 2;
  localparam integer AT_LIVE = RDD_PAIRS + RDD_CPS_RD_LAT + 2;
  localparam integer AT_RESUME = AT_LIVE + 1;

  reg boot_seen_q;
  reg dead_q;
  // Schedule offsets count from the discard, or from the end of a switch's
  // drain wait when it comes later
  reg [7:0] since_discard_q;
  reg [7:0] since_resync_q;
  // A switch runs from S+1 to its end, in the direction sw_split_q, and waits for the
  // drain from its discard
  logic sw_q;
  logic sw_split_q;
  logic sw_drain_q;
  logic sw_acked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_seen_q <= 1'b0;
      dead_q <= 1'b0;
      since_discard_q <= 8'hFF;
      since_resync_q <= 8'hFF;
    end else begin
      if (err_resync_start && RDD_CORES == 3) since_resync_q <= 8'd1;
      else if (since_resync_q != 8'hFF) since_resync_q <= since_resync_q + 8'd1;
      if (stc_boot_done) boot_seen_q <= 1'b1;
      if (err_uncorr | rbk_halt_timeout | rbk_restore_timeout) dead_q <= 1'b1;
      if (rbk_discard || drain_end) since_discard_q <= 8'd1;
      else if (since_discard_q != 8'hFF) since_discard_q <= since_discard_q + 8'd1;
    end
  end

  wire live = ~err_uncorr & ~dead_q;

  // Halt of a self-test that waited for a rollback or a switch
  // Such a sequence discards before its resume, a self-test never does. The main core sees the
  // resume in R, one cycle after rbk_resume, and a self-test halt present in R+2 must be raised
  // in that cycle whatever the restore acknowledges, so halt leaves us in R+3.
  reg discarded_q;
  reg [1:0] since_resume_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discarded_q <= 1'b0;
      since_resume_q <= 2'd0;
    end else begin
      if (rbk_discard) discarded_q <= 1'b1;
      else if (rbk_resume) discarded_q <= 1'b0;
      if (rbk_resume && discarded_q) since_resume_q <= 2'd1;
      else if (since_resume_q != 2'd0) since_resume_q <= since_resume_q + 2'd1;
    end
  end

  ast_test_halt_after_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
      (since_resume_q == 2'd3 && stc_st_halt && live) |=> rbk_halt_req);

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
      since_discard_q == AT_RESUME && live && rbk_busy && !sw_drain_q |-> rbk_resume);

  // A recovery holds halt or busy from its start to the main core's resume
  // at its port, which is what keeps rdd_stg from sending core requests
  logic recovery_q;
  logic resumed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovery_q <= 1'b0;
      resumed_q  <= 1'b0;
    end else begin
      if (err_rollback_start || err_resync_start || err_switch_start) recovery_q <= 1'b1;
      else if (rbk_resume) recovery_q <= 1'b0;
      resumed_q <= recovery_q && rbk_resume;
    end
  end

  ast_recovery_halts :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_rollback_start || err_resync_start || err_switch_start || recovery_q || resumed_q
      |-> rbk_halt_req || rbk_busy)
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

  // Switches between lockstep and split mode, which the triple build never starts. S is the cycle of err_switch_start, A the last
  // cycle of the halt wait (rbk_window), D the last cycle of the drain wait from A+1 on and R
  // the main core's resume at its port, one cycle after rbk_resume. The length from S to R,
  // less A-S and less D-A-1, is the rollback's.
  localparam integer SwitchCycles = RDD_PAIRS + RDD_CPS_RD_LAT + 5;

  // Halt acknowledges as they count, from the ports. An acknowledge counts once the core has
  // answered the previous resume and, after the first halt fall since reset, once it has been
  // low at the core's port in or after the first cycle of low halt there. The main core sees
  // halt one cycle after rdd_rbk and the checker three, and the acknowledges are registered
  // once more. Each age counts the cycles the acknowledge has counted, saturating at 7.
  logic sw_main_owed_q;
  logic sw_chk_owed_q;
  logic sw_fallen_q;
  logic [3:0] sw_fallen_line_q;
  logic sw_main_low_q;
  logic sw_chk_low_q;
  logic [2:0] sw_main_age_q;
  logic [2:0] sw_chk_age_q;

  wire sw_held = !sw_fallen_q && halt_req;
  wire sw_main_fresh = stg_main_halt_ack_q && !sw_main_owed_q && (sw_main_low_q || sw_held);
  wire sw_chk_fresh = stg_chk_halt_ack_q && !sw_chk_owed_q && (sw_chk_low_q || sw_held);
  wire [2:0] sw_main_age = !sw_main_fresh ? 3'd0 : (sw_main_age_q == 3'd7) ? 3'd7 :
      sw_main_age_q + 3'd1;
  wire [2:0] sw_chk_age = !sw_chk_fresh ? 3'd0 : (sw_chk_age_q == 3'd7) ? 3'd7 :
      sw_chk_age_q + 3'd1;

  // In lockstep the checker's acknowledge is compared with the main core's of two cycles
  // before, in split mode halt reaches both cores in one cycle
  wire sw_acks = (sw_chk_age != 3'd0) && (rbk_split_q ? (sw_main_age != 3'd0) :
      (sw_main_age >= 3'd3));

  logic sw_busy_q;
  logic sw_resumed_q;
  logic mode_q;
  int sw_since_d_q;

  wire sw_results = ivl_pending_cnt == 3'd0 || err_freeze;
  wire sw_idle = sw_split_q || stg_core_idle;
  wire sw_draining = sw_q && (rbk_discard || sw_drain_q);
  wire sw_abort = err_uncorr || dead_q || dead_next;

  // Halt wait bound. Halt reaches the main core's port one cycle after rdd_rbk and a trailing
  // core's port its stagger later, and each acknowledge may rise RDD_HALT_ACK_MAX cycles after
  // halt at its own port and is seen one cycle after that. In split mode halt reaches both cores
  // in one cycle. Nothing bounds the responses that a switch back waits for, so the cycles in
  // which it waits for them alone, with the acknowledges and pending results in, are not counted.
  localparam integer LAST_STAGGER = (RDD_CORES == 3) ? RDD_THIRD_STAGGER : RDD_CHK_STAGGER;
  localparam integer HALT_WAIT_LOCKSTEP = RDD_HALT_ACK_MAX + 2 + LAST_STAGGER;
  localparam integer HALT_WAIT_SPLIT = RDD_HALT_ACK_MAX + 2;

  logic [7:0] window_age_q;

  wire window_responses = sw_q && !sw_split_q && sw_acks && sw_results && !stg_core_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_age_q <= 8'd0;
    else if (!rbk_window) window_age_q <= 8'd0;
    else if (!window_responses) window_age_q <= window_age_q + 8'd1;
  end

  ast_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_age_q <= (rbk_split_q ? HALT_WAIT_SPLIT : HALT_WAIT_LOCKSTEP))
  else $error("rdd_rbk: halt wait of %0d cycles", window_age_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_main_owed_q <= 1'b0;
      sw_chk_owed_q <= 1'b0;
      sw_fallen_q <= 1'b0;
      sw_fallen_line_q <= 4'd0;
      sw_main_low_q <= 1'b0;
      sw_chk_low_q <= 1'b0;
      sw_main_age_q <= 3'd0;
      sw_chk_age_q <= 3'd0;
      sw_q <= 1'b0;
      sw_split_q <= 1'b0;
      sw_drain_q <= 1'b0;
      sw_acked_q <= 1'b0;
      sw_busy_q <= 1'b0;
      sw_resumed_q <= 1'b0;
      mode_q <= 1'b0;
      sw_since_d_q <= 0;
    end else begin
      sw_main_owed_q <= rbk_resume || (sw_main_owed_q && !stg_main_restore_ack_q);
      sw_chk_owed_q <= rbk_resume || (sw_chk_owed_q && !stg_chk_restore_ack_q);
      sw_fallen_q <= sw_fallen_q || !halt_req;
      sw_fallen_line_q <= {sw_fallen_line_q[2:0], sw_fallen_q};
      if (sw_fallen_line_q[0] && !stg_main_halt_ack_q) sw_main_low_q <= 1'b1;
      if (sw_fallen_line_q[2] && !stg_chk_halt_ack_q) sw_chk_low_q <= 1'b1;
      sw_main_age_q <= sw_main_age;
      sw_chk_age_q  <= sw_chk_age;

      if (err_switch_start) begin
        sw_q <= 1'b1;
        sw_split_q <= err_switch_split;
      end else if (rbk_done || sw_abort) begin
        sw_q <= 1'b0;
      end
      sw_drain_q <= sw_draining && !drain_end && !sw_abort;
      if (err_switch_start) sw_acked_q <= 1'b0;
      else if (sw_q && rbk_window && sw_acks) sw_acked_q <= 1'b1;
      sw_resumed_q <= rbk_resume;
      sw_busy_q <= err_switch_start || (sw_busy_q && !sw_resumed_q);
      if (err_switch_start && err_switch_split) mode_q <= 1'b1;
      else if (sw_q && !sw_split_q && rbk_resume) mode_q <= 1'b0;
      if (drain_end) sw_since_d_q <= 1;
      else sw_since_d_q <= sw_since_d_q + 1;
    end
  end

  // Start from an idle sequencer or one waiting for the restore acknowledges of the resume
  // before, towards the other mode
  ast_switch_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) err_switch_start |-> !$past(
      halt_req
  ) && !rbk_switch_busy && !sw_busy_q && !err_uncorr)
  else $error("rdd_rbk: switch start while the pair is halted or a switch runs");
  ast_switch_start_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_switch_start |-> err_switch_split != rbk_split_q);

  // The halt wait ends in the first cycle in which the acknowledges count, no interval is
  // pending or a difference has been classified, and going back to lockstep no core request
  // is outstanding
  ast_switch_wait_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_q && rbk_window && sw_acks && sw_results && sw_idle && !sw_abort |=> rbk_discard || sw_abort)
  else $error("rdd_rbk: switch halt wait went on with everything in");
  ast_switch_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n) sw_q && rbk_discard |-> $past(
      rbk_window && sw_acks && sw_results && sw_idle
  ))
  else $error("rdd_rbk: switch discarded before its waits ended");

  // The drain wait ends in the first cycle from the discard on with the buffer drained, and
  // the mode changes at its end, with both cores halted. Halted means halt held with both
  // acknowledges counted in the halt wait. An acknowledge that drops after A is an output
  // difference for the compare to report, and D does not wait for it.
  ast_switch_drain_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_draining && vsb_all_drained && !sw_abort |-> drain_end);
  ast_switch_drain_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_end |-> sw_draining && vsb_all_drained && rbk_halted && rbk_halt_req);
  ast_mode_change :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && rbk_split_q != $past(
      rbk_split_q
  ) |-> $past(
      drain_end && sw_draining && sw_acked_q && vsb_all_drained && rbk_halted && rbk_halt_req
  ))
  else $error("rdd_rbk: mode changed outside the drain end of a switch with both cores halted");
  ast_mode_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain_end |=> rbk_split_q == sw_split_q);

  // Fixed length: the main core's resume at its port is RDD_PAIRS + RDD_CPS_RD_LAT + 4 cycles
  // after D
  ast_switch_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_q && rbk_resume |-> sw_since_d_q == SwitchCycles - 2)
  else $error("rdd_rbk: switch resumed %0d cycles after its drain end", sw_since_d_q);

  // Resume addresses
  ast_switch_chk_pc :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_q && rbk_resume |-> rbk_chk_resume_pc == (sw_split_q ? cfg_split_pc : rbk_resume_pc));

  // Switch status and the dual-rail mode output
  ast_switch_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rbk_switch_busy == sw_busy_q);
  ast_switch_done :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> rbk_switch_done == $past(
      sw_busy_q && sw_resumed_q
  ));
  ast_mode_rails :
  assert property (@(posedge clk) disable iff (!rst_n) mode_split == 2'b10 || mode_split == 2'b01)
  else $error("rdd_rbk: mode_split rails %b", mode_split);
  ast_mode_split :
  assert property (@(posedge clk) disable iff (!rst_n) mode_split[1] == mode_q);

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
    .dead_next(rdd_rbk_state_next == 4'd7),
    .halt_req(rbk_halt_req),
    .err_switch_start(err_switch_start),
    .err_switch_split(err_switch_split),
    .err_freeze(err_freeze),
    .stg_core_idle(stg_core_idle),
    .ivl_pending_cnt(3'(ivl_pending_cnt)),
    .vsb_all_drained(vsb_all_drained),
    .cfg_split_pc(64'(cfg_split_pc)),
    .rbk_resume_pc(64'(rbk_resume_pc)),
    .rbk_chk_resume_pc(64'(rbk_chk_resume_pc)),
    .rbk_split_q(rbk_split_q),
    .rbk_switch_busy(rbk_switch_busy),
    .rbk_switch_done(rbk_switch_done),
    .mode_split(mode_split),
    .drain_end(rdd_rbk_drain_end),
    .stc_st_halt(stc_st_halt)
);
