// rdd_rbk with cores that keep the boot halt acknowledge after halt falls, and a new halt
// 1 to 8 cycles after the fall. unit/rbk_boot_ack_triple runs the same bench in the triple build.
`timescale 1ns / 1ps

// One core behind its restore port. It acknowledges a halt halt_delay cycles after it sees it.
// When the boot halt falls it keeps halt_ack for boot_hold more cycles while it already runs,
// and a halt that comes in that time makes it drop halt_ack for at least one cycle first.
// halted is high while halt_ack answers a halt that is still in force.
module tb_rbk_boot_core (
    input  wire  clk,
    input  wire  rst_n,
    input  wire  halt,
    input  wire  resume,
    input  int   halt_delay,
    input  int   restore_delay,
    input  int   boot_hold,
    output logic halt_ack,
    output logic restore_ack,
    output logic halted
);
  typedef enum {
    RUN,
    STOPPING,
    HALTED,
    HOLDING,
    RESTORING
  } state_t;
  state_t state;
  int remaining;

  assign halted = (state == HALTED) && halt_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RUN;
      halt_ack <= 1'b0;
      restore_ack <= 1'b0;
      remaining <= 0;
    end else begin
      restore_ack <= 1'b0;
      case (state)
        RUN:
        if (halt) begin
          remaining <= halt_delay;
          state <= STOPPING;
          if (halt_delay == 1) begin
            halt_ack <= 1'b1;
            state <= HALTED;
          end
        end
        STOPPING:
        if (!halt) state <= RUN;
        else if (remaining <= 2) begin
          halt_ack <= 1'b1;
          state <= HALTED;
        end else remaining <= remaining - 1;
        HALTED:
        if (resume) begin
          remaining <= restore_delay;
          state <= RESTORING;
          if (restore_delay == 1) begin
            restore_ack <= 1'b1;
            halt_ack <= 1'b0;
            state <= RUN;
          end
        end else if (!halt) begin
          remaining <= boot_hold;
          state <= HOLDING;
          if (boot_hold == 0) begin
            halt_ack <= 1'b0;
            state <= RUN;
          end
        end
        HOLDING:
        if (halt) begin
          halt_ack <= 1'b0;
          remaining <= halt_delay + 1;
          state <= STOPPING;
        end else if (remaining <= 1) begin
          halt_ack <= 1'b0;
          state <= RUN;
        end else remaining <= remaining - 1;
        default:
        if (remaining <= 2) begin
          restore_ack <= 1'b1;
          halt_ack <= 1'b0;
          state <= RUN;
        end else remaining <= remaining - 1;
      endcase
    end
  end
endmodule

module tb_rbk_boot_ack;

  `include "rdd_defs.vh"

  localparam int LEN = RDD_PAIRS + RDD_CPS_RD_LAT + 5;
  localparam int CORES = RDD_CORES;
  localparam int TEST_LEN = 12;
  localparam int LOG = 1 << 17;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus
  logic err_rollback_start = 1'b0;
  logic err_resync_start = 1'b0;
  logic stc_st_halt = 1'b0;
  logic stc_boot_done = 1'b0;

  // Acknowledges as rdd_stg registers them
  logic [2:0] halt_ack_q;
  logic [2:0] restore_ack_q;

  wire rbk_halt_req;
  wire rbk_dc_inv;
  wire [1:0] rbk_rst_we;
  wire [3:0] rbk_rst_class;
  wire [9:0] rbk_rst_index;
  wire [2*RDD_XLEN-1:0] rbk_rst_value;
  wire rbk_resume;
  wire [RDD_XLEN-1:0] rbk_resume_pc;
  wire rbk_resume_excl;
  wire rbk_discard;
  wire rbk_rd_valid;
  wire [RDD_PAIR_W-1:0] rbk_rd_pair;
  wire rbk_restore_live;
  wire rbk_rewind;
  wire rbk_busy;
  wire rbk_window;
  wire rbk_halted;
  wire rbk_halt_timeout;
  wire rbk_restore_timeout;
  wire rbk_done;

  logic [RDD_CPS_RD_LAT-1:0] read_valid_pipe;
  logic [RDD_PAIR_W-1:0] read_pair_pipe[RDD_CPS_RD_LAT];
  wire cps_rd_valid = read_valid_pipe[RDD_CPS_RD_LAT-1];
  wire [RDD_PAIR_W-1:0] cps_rd_pair = read_pair_pipe[RDD_CPS_RD_LAT-1];

  rdd_rbk dut (
      .clk(clk),
      .rst_n(rst_n),
      .err_rollback_start(err_rollback_start),
      .err_resync_start(err_resync_start),
      .err_switch_start(1'b0),
      .err_switch_split(1'b0),
      .err_uncorr(1'b0),
      .err_freeze(1'b0),
      .stg_main_halt_ack_q(halt_ack_q[0]),
      .stg_chk_halt_ack_q(halt_ack_q[1]),
      .stg_third_halt_ack_q(halt_ack_q[2]),
      .stg_main_restore_ack_q(restore_ack_q[0]),
      .stg_chk_restore_ack_q(restore_ack_q[1]),
      .stg_third_restore_ack_q(restore_ack_q[2]),
      .stg_core_idle(1'b1),
      .ivl_target_valid(1'b1),
      .ivl_pending_cnt('0),
      .vsb_all_drained(1'b1),
      .cps_wr_idle(1'b1),
      .cps_live_pc(64'h8000_2468),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value('0),
      .rpl_head_excl(1'b0),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .cfg_split_pc('0),
      .rbk_halt_req(rbk_halt_req),
      .rbk_dc_inv(rbk_dc_inv),
      .rbk_rst_we(rbk_rst_we),
      .rbk_rst_class(rbk_rst_class),
      .rbk_rst_index(rbk_rst_index),
      .rbk_rst_value(rbk_rst_value),
      .rbk_resume(rbk_resume),
      .rbk_resume_pc(rbk_resume_pc),
      .rbk_resume_excl(rbk_resume_excl),
      .rbk_discard(rbk_discard),
      .rbk_rd_valid(rbk_rd_valid),
      .rbk_rd_pair(rbk_rd_pair),
      .rbk_restore_live(rbk_restore_live),
      .rbk_rewind(rbk_rewind),
      .rbk_busy(rbk_busy),
      .rbk_window(rbk_window),
      .rbk_halted(rbk_halted),
      .rbk_halt_timeout(rbk_halt_timeout),
      .rbk_restore_timeout(rbk_restore_timeout),
      .rbk_done(rbk_done),
      .rbk_split_q(),
      .rbk_switch_busy(),
      .rbk_switch_done(),
      .rbk_chk_resume_pc(),
      .mode_split()
  );

  // Target map reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_pipe <= '0;
      for (int i = 0; i < RDD_CPS_RD_LAT; i++) read_pair_pipe[i] <= '0;
    end else begin
      read_valid_pipe   <= {read_valid_pipe[RDD_CPS_RD_LAT-2:0], rbk_rd_valid};
      read_pair_pipe[0] <= rbk_rd_pair;
      for (int i = 1; i < RDD_CPS_RD_LAT; i++) read_pair_pipe[i] <= read_pair_pipe[i-1];
    end
  end

  // Bundle and delay lines: the main core sees halt and resume one cycle after rdd_rbk, the
  // checker three and the third core four
  logic [3:0] halt_line;
  logic [3:0] resume_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_line   <= 4'hF;
      resume_line <= '0;
    end else begin
      halt_line   <= {halt_line[2:0], rbk_halt_req};
      resume_line <= {resume_line[2:0], rbk_resume};
    end
  end

  int halt_delay[3];
  int restore_delay[3];
  int boot_hold[3];
  wire [2:0] core_ack;
  wire [2:0] core_restore_ack;
  wire [2:0] core_halted;
  localparam int PORT_LAG[3] = '{0, 2, 3};

  for (genvar c = 0; c < 3; c++) begin : g_core
    tb_rbk_boot_core u_core (
        .clk(clk),
        .rst_n(rst_n),
        .halt(halt_line[PORT_LAG[c]]),
        .resume(resume_line[PORT_LAG[c]]),
        .halt_delay(halt_delay[c]),
        .restore_delay(restore_delay[c]),
        .boot_hold(boot_hold[c]),
        .halt_ack(core_ack[c]),
        .restore_ack(core_restore_ack[c]),
        .halted(core_halted[c])
    );
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_ack_q <= '0;
      restore_ack_q <= '0;
    end else begin
      halt_ack_q <= (CORES == 3) ? core_ack : {1'b0, core_ack[1:0]};
      restore_ack_q <= (CORES == 3) ? core_restore_ack : {1'b0, core_restore_ack[1:0]};
    end
  end

  wire [2:0] live_cores = (CORES == 3) ? 3'b111 : 3'b011;

  // Cycle log
  bit log_halt[LOG];
  bit log_halted[LOG];
  bit log_resume[LOG];
  bit log_discard[LOG];
  bit log_we[LOG];
  bit log_busy[LOG];
  bit [2:0] log_core_halted[LOG];
  bit [2:0] log_ack[LOG];

  always @(posedge clk) begin
    if (cycle < LOG) begin
      log_halt[cycle] <= rbk_halt_req;
      log_halted[cycle] <= rbk_halted;
      log_resume[cycle] <= rbk_resume;
      log_discard[cycle] <= rbk_discard;
      log_we[cycle] <= rbk_rst_we != 2'b00;
      log_busy[cycle] <= rbk_busy;
      log_core_halted[cycle] <= core_halted & live_cores;
      log_ack[cycle] <= core_ack;
    end
  end

  task automatic fail(input string what);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, what);
  endtask

  // The sequencer may report the pair halted, restore it or resume it only with every core
  // halted on a halt that is still in force
  always @(negedge clk) begin
    if (rst_n && (rbk_halted || rbk_discard || rbk_rd_valid || rbk_rst_we != 2'b00 ||
                  rbk_dc_inv || rbk_resume) && (core_halted & live_cores) != live_cores)
      fail($sformatf("sequencer acts with a core not halted (halted %b)", core_halted));
    if (rst_n && (rbk_halt_timeout || rbk_restore_timeout)) fail("acknowledge timeout");
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Reset and boot. With late set the boot acknowledges rise in the first cycle in which halt
  // is low at each core's port, the last one that a core may still use.
  task automatic boot(input bit late, output int fall);
    int start;
    err_rollback_start = 1'b0;
    err_resync_start = 1'b0;
    stc_st_halt = 1'b0;
    stc_boot_done = 1'b0;
    for (int c = 0; c < 3; c++) halt_delay[c] = late ? 23 + PORT_LAG[c] : 3;
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    @(negedge clk);
    start = cycle;
    while (cycle < start + 20) @(negedge clk);
    stc_boot_done = 1'b1;
    while (rbk_halt_req) @(negedge clk);
    fall = cycle;
    if (late) begin
      wait_cycles(8);
      for (int c = 0; c < CORES; c++) begin
        int rise;
        rise = fall + 1 + PORT_LAG[c];
        if (!log_ack[rise][c] || log_ack[rise-1][c]) begin
          int seen;
          seen = -1;
          for (int t = fall - 30; t <= rise + 4; t++) if (log_ack[t][c] && seen < 0) seen = t;
          fail($sformatf("core %0d boot acknowledge rises in %0d, not %0d", c, seen, rise));
        end
      end
    end
  endtask

  // Cycle in which core c is first halted on a halt that rises at rdd_rbk in h, at its port.
  // A core that never saw halt fall is halted from before h.
  function automatic int halted_from(input int c, input int h);
    int t;
    t = h + 1 + PORT_LAG[c];
    if (log_core_halted[t][c]) begin
      while (t > 0 && log_core_halted[t-1][c]) t--;
      return t;
    end
    for (; t <= h + RDD_HALT_ACK_MAX + 8; t++) if (log_core_halted[t][c]) return t;
    return -1;
  endfunction

  // Acknowledges as the interface counts them: one seen a cycle after it is high at the port.
  // Returns E, the end of the halt wait of a recovery started in s.
  function automatic int window_end(input int s);
    int a [3];
    int e;
    for (int c = 0; c < CORES; c++) begin
      a[c] = halted_from(c, s);
      if (a[c] < 0) return -1;
      a[c] += 1;
    end
    e = s + 1;
    if (CORES == 3) begin
      if (a[2] > e) e = a[2];
      if (a[1] + 1 > e) e = a[1] + 1;
      if (a[0] + 3 > e) e = a[0] + 3;
    end else begin
      if (a[1] > e) e = a[1];
      if (a[0] + 2 > e) e = a[0] + 2;
    end
    return e;
  endfunction

  // A requested self-test halt, raised in cycle fall + gap - 1 so that halt is low for `gap`
  // cycles, as rdd_stc holds it: until the pair is halted, then for the test
  task automatic self_test(input int fall, input int gap, input string name);
    int x, a, y, h;
    while (cycle < fall + gap - 1) @(negedge clk);
    stc_st_halt = 1'b1;
    x = cycle + 1;
    h = -1;
    for (int i = 0; i < RDD_HALT_ACK_MAX + 20 && h < 0; i++) begin
      @(negedge clk);
      if (rbk_halted) h = cycle;
    end
    if (h < 0) begin
      fail({name, ": the pair was never reported halted"});
      stc_st_halt = 1'b0;
      return;
    end
    wait_cycles(TEST_LEN);
    stc_st_halt = 1'b0;
    y = cycle;
    wait_cycles(RDD_RESTORE_ACK_MAX + 16);

    // The test starts in L = A + 3, where A is the cycle in which the last core's
    // acknowledge of this halt is high at its port, so halted must rise in A + 2
    a = -1;
    for (int c = 0; c < CORES; c++) begin
      int t;
      t = halted_from(c, x);
      if (t < 0) begin
        fail($sformatf("%s: core %0d never acknowledged the self-test halt", name, c));
        return;
      end
      if (t > a) a = t;
    end
    if (h != a + 2) fail($sformatf("%s: halted rose in %0d, expected %0d", name, h, a + 2));
    for (int t = x; t <= y; t++) if (!log_halt[t]) fail($sformatf("%s: halt low in %0d", name, t));
    if (!log_resume[y+1]) fail($sformatf("%s: no resume in %0d", name, y + 1));
    for (int t = x; t < y + RDD_RESTORE_ACK_MAX; t++) begin
      if (t != y + 1 && log_resume[t]) fail($sformatf("%s: resume in %0d", name, t));
      if (log_busy[t] || log_discard[t] || log_we[t])
        fail($sformatf("%s: rollback step in %0d", name, t));
    end
    $display("tb_rbk_boot_ack: %s: halt low %0d cycles, acknowledged in %0d, halted in %0d", name,
             gap, a, h);
  endtask

  // A rollback or resynchronization started in s = fall + gap - 1. The schedule runs from E,
  // or for a resynchronization from the later of S + 6 and E, and resumes LEN - 1 cycles later.
  task automatic recovery(input int fall, input int gap, input bit resync, input string name);
    int s, e, f, r, d;
    while (cycle < fall + gap - 1) @(negedge clk);
    s = cycle;
    if (resync) err_resync_start = 1'b1;
    else err_rollback_start = 1'b1;
    @(negedge clk);
    err_rollback_start = 1'b0;
    err_resync_start   = 1'b0;
    wait_cycles(RDD_HALT_ACK_MAX + LEN + RDD_RESTORE_ACK_MAX + 20);
    e = window_end(s);
    if (e < 0) begin
      fail({name, ": a core never acknowledged"});
      return;
    end
    f = (resync && s + 6 > e) ? s + 6 : e;
    r = -1;
    d = -1;
    for (int t = s; t < s + RDD_HALT_ACK_MAX + LEN + 16; t++) begin
      if (log_resume[t] && r < 0) r = t;
      if (log_discard[t] && d < 0) d = t;
    end
    if (d != f + 1) fail($sformatf("%s: discard in %0d, expected %0d", name, d, f + 1));
    if (r != f + LEN - 1) fail($sformatf("%s: resume in %0d, expected %0d", name, r, f + LEN - 1));
    $display("tb_rbk_boot_ack: %s: start %0d, halt wait ends %0d, resume %0d", name, s, e, r);
  endtask

  // A later rollback of the same run keeps the fixed length
  task automatic later_rollback(input string name);
    int fall;
    fall = cycle;
    for (int c = 0; c < 3; c++) halt_delay[c] = 2 + 2 * c;
    recovery(fall, 6, 1'b0, {name, ", later rollback"});
  endtask

  initial begin
    int fall;
    int holds[3][3];
    string name;

    // Boot holds: every core still holding at the new halt, some dropping at once, and late
    // boot acknowledges with short holds
    holds = '{'{16, 16, 16}, '{0, 30, 1}, '{5, 0, 9}};
    for (int c = 0; c < 3; c++) restore_delay[c] = 2 + c;

    for (int variant = 0; variant < 3; variant++) begin
      for (int gap = 1; gap <= 8; gap++) begin
        for (int kind = 0; kind < 2 + (CORES == 3); kind++) begin
          for (int c = 0; c < 3; c++) boot_hold[c] = holds[variant][c];
          boot(variant == 2, fall);
          for (int c = 0; c < 3; c++) halt_delay[c] = 1 + c + variant;
          name = $sformatf("variant %0d, gap %0d", variant, gap);
          case (kind)
            0: self_test(fall, gap, {name, ", self-test"});
            1: recovery(fall, gap, 1'b0, {name, ", rollback"});
            default: recovery(fall, gap, 1'b1, {name, ", resynchronization"});
          endcase
          later_rollback(name);
        end
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
