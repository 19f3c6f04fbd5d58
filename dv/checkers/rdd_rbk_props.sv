// Rollback length property of rdd_rbk, acknowledge waits excluded
module rdd_rbk_props (
    clk,
    rst_n,
    start,
    abort,
    rbk_resume,
    main_ack,
    chk_ack,
    main_restore_ack,
    chk_restore_ack,
    halt_req
);

  `include "rdd_defs.vh"

  localparam RBK_CYCLES = RDD_PAIRS + RDD_CPS_RD_LAT + 5;
  localparam LENGTH_MAX = 72;
  localparam RUN_MAX = RDD_HALT_ACK_MAX + 4 + RBK_CYCLES + 2;

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic abort;
  input logic rbk_resume;
  input logic main_ack;
  input logic chk_ack;
  input logic main_restore_ack;
  input logic chk_restore_ack;
  input logic halt_req;

  logic active;
  int since_start;
  int wait_cycles;
  logic main_seen_q;
  logic chk_seen_q;
  logic main_owed;
  logic chk_owed;

  // An acknowledge counts once the core has answered the previous resume, and
  // once halt has fallen for the first time since reset, only after it has
  // been low at the core's port in or after the first cycle of low halt there.
  // The main core sees halt one cycle after rdd_rbk and the checker three, and
  // the acknowledges are registered once more.
  logic fallen_q;
  logic [2:0] fallen_line_q;
  logic main_low_q;
  logic chk_low_q;

  wire held = !fallen_q && halt_req;
  wire main_fresh = main_ack && !main_owed && (main_low_q || held);
  wire chk_fresh = chk_ack && !chk_owed && (chk_low_q || held);
  wire main_seen = main_seen_q || main_fresh;
  wire chk_seen = chk_seen_q || chk_fresh;
  wire [31:0] length = since_start + 1 - wait_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      since_start <= 0;
      wait_cycles <= 0;
      main_seen_q <= 1'b0;
      chk_seen_q <= 1'b0;
      main_owed <= 1'b0;
      chk_owed <= 1'b0;
      fallen_q <= 1'b0;
      fallen_line_q <= 3'd0;
      main_low_q <= 1'b0;
      chk_low_q <= 1'b0;
    end else begin
      main_owed <= rbk_resume || (main_owed && !main_restore_ack);
      chk_owed  <= rbk_resume || (chk_owed && !chk_restore_ack);
      fallen_q <= fallen_q || !halt_req;
      fallen_line_q <= {fallen_line_q[1:0], fallen_q};
      if (fallen_line_q[0] && !main_ack) main_low_q <= 1'b1;
      if (fallen_line_q[2] && !chk_ack) chk_low_q <= 1'b1;
      if (abort) begin
        active <= 1'b0;
      end else if (start) begin
        active <= 1'b1;
        since_start <= 1;
        wait_cycles <= (main_fresh && chk_fresh) ? 0 : 1;
        main_seen_q <= main_fresh;
        chk_seen_q <= chk_fresh;
      end else if (active) begin
        if (rbk_resume) active <= 1'b0;
        since_start <= since_start + 1;
        if (!(main_seen && chk_seen)) wait_cycles <= wait_cycles + 1;
        main_seen_q <= main_seen;
        chk_seen_q <= chk_seen;
      end
    end
  end

  // A late acknowledge or an uncorrectable error ends the rollback in the
  // dead state, which the bound does not cover
  a_resume_reached :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> since_start <= RUN_MAX)
  else $error("rdd_rbk_props: no resume %0d cycles after the rollback start", since_start);

  a_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      (active && rbk_resume) |-> (length <= RBK_CYCLES + 3) && (length <= LENGTH_MAX))
  else $error("rdd_rbk_props: rollback took %0d cycles without the acknowledge waits", length);

endmodule

bind rdd_rbk rdd_rbk_props u_rdd_rbk_props (
    .clk(clk),
    // Port reset too, because the stage flop can power up high in simulation
    .rst_n(rst_n && rdd_rbk_rst_n),
    // A switch has waits of its own, rdd_rbk_chk checks its length
    .start(rdd_rbk_enter_halt & ~rdd_rbk_sw_start),
    .abort(err_uncorr | (rdd_rbk_state_next == 4'd7)),
    .rbk_resume(rbk_resume),
    .main_ack(stg_main_halt_ack_q),
    .chk_ack(stg_chk_halt_ack_q),
    .main_restore_ack(stg_main_restore_ack_q),
    .chk_restore_ack(stg_chk_restore_ack_q),
    .halt_req(rbk_halt_req)
);
