// Unit test of the rollback and halt sequencer
`timescale 1ns / 1ps

// Core side of one restore port: acknowledges halt after a set delay and
// pulses restore_ack after a set delay from resume. A negative delay never answers.
module tb_rbk_core (
    input  wire  clk,
    input  wire  rst_n,
    input  wire  halt,
    input  wire  resume,
    input  int   halt_delay,
    input  int   restore_delay,
    output logic halt_ack,
    output logic restore_ack
);
  typedef enum {
    RUN,
    STOPPING,
    HALTED,
    RESTORING
  } state_t;
  state_t state;
  int remaining;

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
          if (halt_delay == 1) begin
            halt_ack <= 1'b1;
            state <= HALTED;
          end else begin
            remaining <= halt_delay - 1;
            state <= STOPPING;
          end
        end
        STOPPING:
        if (!halt) state <= RUN;
        else if (remaining == 1) begin
          halt_ack <= 1'b1;
          state <= HALTED;
        end else if (remaining > 1) remaining <= remaining - 1;
        HALTED:
        if (resume) begin
          if (restore_delay == 1) begin
            restore_ack <= 1'b1;
            halt_ack <= 1'b0;
            state <= RUN;
          end else begin
            remaining <= restore_delay - 1;
            state <= RESTORING;
          end
        end else if (!halt) begin
          // boot release, no resume
          halt_ack <= 1'b0;
          state <= RUN;
        end
        default:
        if (remaining == 1) begin
          restore_ack <= 1'b1;
          halt_ack <= 1'b0;
          state <= RUN;
        end else if (remaining > 1) remaining <= remaining - 1;
      endcase
    end
  end
endmodule

module tb_rbk;

  `include "rdd_defs.vh"

  localparam int P = RDD_PAIRS;
  localparam int ENTRIES = RDD_ENTRIES;
  // Length from err_rollback_start to rbk_resume without a halt wait
  localparam int LEN = RDD_PAIRS + 8;
  localparam int HMAX = RDD_HALT_ACK_MAX;
  localparam int RMAX = RDD_RESTORE_ACK_MAX;
  localparam int LOG = 1 << 16;

  logic clk;
  logic rst_n;
  int cyc;
  int errors;

  // DUT inputs
  logic err_rollback_start;
  logic err_uncorr;
  logic stg_main_halt_ack_q;
  logic stg_chk_halt_ack_q;
  logic stg_main_restore_ack_q;
  logic stg_chk_restore_ack_q;
  logic ivl_target_valid;
  logic cps_wr_idle;
  logic [RDD_XLEN-1:0] cps_live_pc;
  logic cps_rd_valid;
  logic [RDD_PAIR_W-1:0] cps_rd_pair;
  logic [2*RDD_XLEN-1:0] cps_rd_value;
  logic rpl_head_excl;
  logic stc_st_halt;
  logic stc_boot_done;

  // DUT outputs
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

  rdd_rbk dut (
      .clk(clk),
      .rst_n(rst_n),
      .err_rollback_start(err_rollback_start),
      .err_resync_start(1'b0),
      .err_switch_start(1'b0),
      .err_switch_split(1'b0),
      .err_uncorr(err_uncorr),
      .err_freeze(1'b0),
      .stg_main_halt_ack_q(stg_main_halt_ack_q),
      .stg_chk_halt_ack_q(stg_chk_halt_ack_q),
      .stg_third_halt_ack_q(1'b0),
      .stg_main_restore_ack_q(stg_main_restore_ack_q),
      .stg_chk_restore_ack_q(stg_chk_restore_ack_q),
      .stg_third_restore_ack_q(1'b0),
      .stg_core_idle(1'b1),
      .ivl_target_valid(ivl_target_valid),
      .ivl_pending_cnt('0),
      .vsb_all_drained(1'b1),
      .cps_wr_idle(cps_wr_idle),
      .cps_live_pc(cps_live_pc),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value(cps_rd_value),
      .rpl_head_excl(rpl_head_excl),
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Bundle register and the checker's two-stage delay line
  logic main_halt;
  logic main_resume;
  logic [1:0] chk_halt_line;
  logic [1:0] chk_resume_line;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_halt <= 1'b1;
      main_resume <= 1'b0;
      chk_halt_line <= 2'b11;
      chk_resume_line <= 2'b00;
    end else begin
      main_halt <= rbk_halt_req;
      main_resume <= rbk_resume;
      chk_halt_line <= {chk_halt_line[0], main_halt};
      chk_resume_line <= {chk_resume_line[0], main_resume};
    end
  end

  int  main_halt_delay;
  int  chk_halt_delay;
  int  main_restore_delay;
  int  chk_restore_delay;
  wire main_halt_ack;
  wire chk_halt_ack;
  wire main_restore_ack;
  wire chk_restore_ack;

  tb_rbk_core u_main (
      .clk(clk),
      .rst_n(rst_n),
      .halt(main_halt),
      .resume(main_resume),
      .halt_delay(main_halt_delay),
      .restore_delay(main_restore_delay),
      .halt_ack(main_halt_ack),
      .restore_ack(main_restore_ack)
  );

  tb_rbk_core u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .halt(chk_halt_line[1]),
      .resume(chk_resume_line[1]),
      .halt_delay(chk_halt_delay),
      .restore_delay(chk_restore_delay),
      .halt_ack(chk_halt_ack),
      .restore_ack(chk_restore_ack)
  );

  // Acknowledge registers at the ports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_main_halt_ack_q <= 1'b0;
      stg_chk_halt_ack_q <= 1'b0;
      stg_main_restore_ack_q <= 1'b0;
      stg_chk_restore_ack_q <= 1'b0;
    end else begin
      stg_main_halt_ack_q <= main_halt_ack;
      stg_chk_halt_ack_q <= chk_halt_ack;
      stg_main_restore_ack_q <= main_restore_ack;
      stg_chk_restore_ack_q <= chk_restore_ack;
    end
  end

  // Target map model, read latency RDD_CPS_RD_LAT
  logic [RDD_XLEN-1:0] target_value[ENTRIES];
  logic [RDD_CPS_RD_LAT-2:0] read_valid_line;
  logic [RDD_PAIR_W-1:0] read_pair_line[RDD_CPS_RD_LAT-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_line <= '0;
      cps_rd_valid <= 1'b0;
      cps_rd_pair <= '0;
      cps_rd_value <= '0;
    end else begin
      read_valid_line[0] <= rbk_rd_valid;
      read_pair_line[0]  <= rbk_rd_pair;
      for (int i = 1; i < RDD_CPS_RD_LAT - 1; i++) begin
        read_valid_line[i] <= read_valid_line[i-1];
        read_pair_line[i]  <= read_pair_line[i-1];
      end
      cps_rd_valid <= read_valid_line[RDD_CPS_RD_LAT-2];
      cps_rd_pair <= read_pair_line[RDD_CPS_RD_LAT-2];
      cps_rd_value <= {
        target_value[2*read_pair_line[RDD_CPS_RD_LAT-2]+1],
        target_value[2*read_pair_line[RDD_CPS_RD_LAT-2]]
      };
    end
  end

  // Cycle log
  bit log_halt[LOG];
  bit log_inv[LOG];
  bit [1:0] log_we[LOG];
  bit [3:0] log_class[LOG];
  bit [9:0] log_index[LOG];
  bit [2*RDD_XLEN-1:0] log_value[LOG];
  bit log_resume[LOG];
  bit [RDD_XLEN-1:0] log_pc[LOG];
  bit log_excl[LOG];
  bit log_discard[LOG];
  bit log_rd[LOG];
  int log_pair[LOG];
  bit log_live[LOG];
  bit log_rewind[LOG];
  bit log_busy[LOG];
  bit log_window[LOG];
  bit log_halted[LOG];
  bit log_halt_to[LOG];
  bit log_restore_to[LOG];
  bit log_done[LOG];
  bit log_start[LOG];
  bit log_main_ack[LOG];
  bit log_chk_ack[LOG];
  bit log_main_rack[LOG];
  bit log_chk_rack[LOG];
  bit log_idle[LOG];

  always @(posedge clk) begin
    log_halt[cyc] <= rbk_halt_req;
    log_inv[cyc] <= rbk_dc_inv;
    log_we[cyc] <= rbk_rst_we;
    log_class[cyc] <= rbk_rst_class;
    log_index[cyc] <= rbk_rst_index;
    log_value[cyc] <= rbk_rst_value;
    log_resume[cyc] <= rbk_resume;
    log_pc[cyc] <= rbk_resume_pc;
    log_excl[cyc] <= rbk_resume_excl;
    log_discard[cyc] <= rbk_discard;
    log_rd[cyc] <= rbk_rd_valid;
    log_pair[cyc] <= int'(rbk_rd_pair);
    log_live[cyc] <= rbk_restore_live;
    log_rewind[cyc] <= rbk_rewind;
    log_busy[cyc] <= rbk_busy;
    log_window[cyc] <= rbk_window;
    log_halted[cyc] <= rbk_halted;
    log_halt_to[cyc] <= rbk_halt_timeout;
    log_restore_to[cyc] <= rbk_restore_timeout;
    log_done[cyc] <= rbk_done;
    log_start[cyc] <= err_rollback_start;
    log_main_ack[cyc] <= stg_main_halt_ack_q;
    log_chk_ack[cyc] <= stg_chk_halt_ack_q;
    log_main_rack[cyc] <= stg_main_restore_ack_q;
    log_chk_rack[cyc] <= stg_chk_restore_ack_q;
    log_idle[cyc] <= cps_wr_idle;
    cyc <= cyc + 1;
  end

  // Checks
  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endtask

  task automatic expect_bit(input string name, input bit got, input bit want, input int at);
    if (got !== want) begin
      errors++;
      $error("%s at cycle %0d is %0b, expected %0b", name, at, got, want);
    end
  endtask

  task automatic tick(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic settle_log();
    // last cycle's log entries land at the next edge
    tick(1);
  endtask

  // First cycle of the acknowledge that answers a halt request in force at
  // cycle from, which may have come before it when the pair was already halted
  function automatic int first_high_main(input int from, input int to);
    int c;
    if (log_main_ack[from]) begin
      c = from;
      while (log_main_ack[c-1] && log_halt[c-1]) c--;
      return c;
    end
    for (c = from; c <= to; c++) if (log_main_ack[c]) return c;
    return -1;
  endfunction

  function automatic int first_high_chk(input int from, input int to);
    int c;
    if (log_chk_ack[from]) begin
      c = from;
      while (log_chk_ack[c-1] && log_halt[c-1]) c--;
      return c;
    end
    for (c = from; c <= to; c++) if (log_chk_ack[c]) return c;
    return -1;
  endfunction

  function automatic int first_high_rack(input bit main, input int from, input int to);
    for (int c = from; c <= to; c++) if (main ? log_main_rack[c] : log_chk_rack[c]) return c;
    return -1;
  endfunction

  // Restore write of one entry as the cores must see it
  function automatic [6:0] entry_write(input int entry);
    if (entry < RDD_FP_BASE) return {RDD_DST_INT, 5'(entry + 1)};
    if (entry < RDD_CSR_BASE) return {RDD_DST_FP, 5'(entry - RDD_FP_BASE)};
    if (entry < RDD_PC_ENTRY) return {RDD_DST_CSR, 5'(entry - RDD_CSR_BASE)};
    return {RDD_DST_NONE, 5'd0};
  endfunction

  task automatic fill_target();
    for (int e = 0; e < ENTRIES; e++) target_value[e] = {$urandom(), $urandom()};
  endtask

  // Full check of one rollback that started in cycle s, returns its resume cycle
  task automatic check_rollback(input int s, input bit excl, output int resume_at,
                                input int qm_given = -1, input int qc_given = -1,
                                input int halted_from = -1);
    int qm, qc, e, r, rm, rc, d, w;
    qm = (qm_given >= 0) ? qm_given : first_high_main(s, s + HMAX + 8);
    qc = (qc_given >= 0) ? qc_given : first_high_chk(s, s + HMAX + 8);
    if (qm < 0 || qc < 0) begin
      fail("halt acknowledge never seen by the testbench");
      resume_at = -1;
      return;
    end
    // halt wait ends once the checker's ack is in and the main core's has been
    // in for two cycles, at the earliest one cycle after the start
    e = (qc > qm + 2) ? qc : qm + 2;
    if (e < s + 1) e = s + 1;
    r = e + P + 7;
    w = e - s - 1;
    resume_at = r;
    if (r - s - w != LEN) fail($sformatf("length %0d, expected %0d", r - s - w, LEN));
    rm = first_high_rack(1'b1, r, r + RMAX + 8);
    rc = first_high_rack(1'b0, r, r + RMAX + 8);
    d  = ((rm > rc) ? rm : rc) + 1;
    for (int c = s; c <= d + 2; c++) begin
      int rel;
      rel = c - e;
      expect_bit("halt_req", log_halt[c], c < r, c);
      expect_bit("window", log_window[c], c > s && c <= e, c);
      expect_bit("busy", log_busy[c], c > s && c <= d, c);
      if (c >= halted_from)
        expect_bit("halted", log_halted[c], c > ((qm > qc) ? qm : qc) && c < r, c);
      expect_bit("discard", log_discard[c], rel == 1, c);
      expect_bit("dc_inv", log_inv[c], rel == 2, c);
      expect_bit("rd_valid", log_rd[c], rel >= 3 && rel < 3 + P, c);
      if (log_rd[c] && log_pair[c] != rel - 3) fail($sformatf("read pair %0d", log_pair[c]));
      expect_bit("rst_we", log_we[c][0], rel >= 6 && rel < 6 + P, c);
      expect_bit("rst_we lane 1", log_we[c][1], rel >= 6 && rel < 6 + P, c);
      if (log_we[c] == 2'b11) begin
        int p;
        logic [6:0] w0, w1;
        p  = rel - 6;
        w0 = entry_write(2 * p);
        w1 = entry_write(2 * p + 1);
        if (log_class[c] != {w1[6:5], w0[6:5]} || log_index[c] != {w1[4:0], w0[4:0]})
          fail($sformatf("pair %0d class %h index %h", p, log_class[c], log_index[c]));
        if (log_value[c] != {target_value[2*p+1], target_value[2*p]})
          fail($sformatf("pair %0d restore value", p));
      end
      expect_bit("restore_live", log_live[c], rel == P + 6, c);
      expect_bit("rewind", log_rewind[c], rel == P + 6, c);
      expect_bit("resume", log_resume[c], c == r, c);
      if (c != r) expect_bit("resume_excl", log_excl[c], 1'b0, c);
      expect_bit("done", log_done[c], c == d, c);
      expect_bit("halt_timeout", log_halt_to[c], 1'b0, c);
      expect_bit("restore_timeout", log_restore_to[c], 1'b0, c);
      if (log_discard[c] && !log_idle[c]) fail("cps_wr_idle low at the discard");
    end
    if (log_pc[r] != target_value[RDD_PC_ENTRY]) fail("resume pc is not the restored pc");
    if (log_excl[r] != excl) fail("resume_excl");
  endtask

  // Stimulus helpers
  task automatic do_reset();
    rst_n = 1'b0;
    err_rollback_start = 1'b0;
    err_uncorr = 1'b0;
    stc_st_halt = 1'b0;
    stc_boot_done = 1'b0;
    tick(3);
    rst_n = 1'b1;
  endtask

  task automatic boot(input int after);
    tick(after);
    stc_boot_done = 1'b1;
    tick(1);
  endtask

  task automatic pulse_start(output int s);
    ivl_target_valid = 1'b1;
    err_rollback_start = 1'b1;
    s = cyc;
    tick(1);
    err_rollback_start = 1'b0;
  endtask

  // Write queue is busy for a few cycles after the start, as after a late retire
  task automatic idle_later(input int n);
    cps_wr_idle = 1'b0;
    fork
      begin
        tick(n);
        cps_wr_idle = 1'b1;
      end
    join_none
  endtask

  task automatic set_delays(input int mh, input int ch, input int mr, input int cr);
    main_halt_delay = mh;
    chk_halt_delay = ch;
    main_restore_delay = mr;
    chk_restore_delay = cr;
  endtask

  // Scenarios
  task automatic test_boot();
    int b;
    set_delays(3, 5, 4, 4);
    do_reset();
    tick(40);
    b = cyc;
    stc_boot_done = 1'b1;
    tick(1);
    tick(20);
    settle_log();
    for (int c = 1; c <= b; c++) expect_bit("boot halt", log_halt[c], 1'b1, c);
    for (int c = b + 1; c < b + 20; c++) begin
      expect_bit("released halt", log_halt[c], 1'b0, c);
      expect_bit("boot halted", log_halted[c], 1'b0, c);
    end
    for (int c = 1; c < b + 20; c++) expect_bit("boot resume", log_resume[c], 1'b0, c);
    if (!log_halted[b]) fail("rbk_halted low with both cores held at boot");
    $display("boot: halt released in cycle %0d, one after stc_boot_done", b + 1);
  endtask

  task automatic test_rollbacks();
    int s, r;
    int delays[8][4] = '{
        '{1, 1, 1, 1},
        '{2, 2, 3, 3},
        '{HMAX, 1, 5, 2},
        '{1, HMAX, 2, 5},
        '{10, 3, RMAX, 1},
        '{3, 10, 1, RMAX},
        '{7, 7, 7, 7},
        '{0, 0, 0, 0}
    };
    for (int i = 0; i < 8; i++) begin
      if (i == 7)
        set_delays($urandom_range(HMAX, 1), $urandom_range(HMAX, 1), $urandom_range(RMAX, 1),
                   $urandom_range(RMAX, 1));
      else set_delays(delays[i][0], delays[i][1], delays[i][2], delays[i][3]);
      fill_target();
      rpl_head_excl = i[0];
      tick($urandom_range(9, 3));
      idle_later(2);
      pulse_start(s);
      tick(HMAX + P + RMAX + 30);
      settle_log();
      check_rollback(s, i[0], r);
      $display("rollback %0d: ack delays %0d/%0d, resume %0d cycles after start", i,
               main_halt_delay, chk_halt_delay, r - s);
    end
  endtask

  task automatic test_self_test();
    int x, y;
    set_delays(4, 6, 3, 5);
    rpl_head_excl = 1'b1;
    cps_live_pc   = 64'h0000_0000_8000_1234;
    tick(5);
    x = cyc;
    stc_st_halt = 1'b1;
    tick(30);
    y = cyc;
    stc_st_halt = 1'b0;
    cps_live_pc = 64'h0000_0000_8000_1238;
    tick(RMAX + 20);
    settle_log();
    expect_bit("test halt, first cycle", log_halt[x], 1'b0, x);
    for (int c = x + 1; c <= y; c++) expect_bit("test halt", log_halt[c], 1'b1, c);
    expect_bit("test resume", log_resume[y+1], 1'b1, y + 1);
    expect_bit("test halt at resume", log_halt[y+1], 1'b0, y + 1);
    expect_bit("test halted", log_halted[y], 1'b1, y);
    expect_bit("test halted at resume", log_halted[y+1], 1'b0, y + 1);
    if (log_pc[y+1] != 64'h0000_0000_8000_1238) fail("self-test resume pc is not the live pc");
    expect_bit("test resume excl", log_excl[y+1], 1'b1, y + 1);
    for (int c = x; c < y + RMAX + 20; c++) begin
      if (c != y + 1) expect_bit("test resume", log_resume[c], 1'b0, c);
      expect_bit("test busy", log_busy[c], 1'b0, c);
      expect_bit("test done", log_done[c], 1'b0, c);
      expect_bit("test we", |log_we[c], 1'b0, c);
      expect_bit("test discard", log_discard[c], 1'b0, c);
      expect_bit("test read", log_rd[c], 1'b0, c);
    end
  endtask

  task automatic test_converted();
    int s, r;
    set_delays(2, 3, 2, 2);
    fill_target();
    rpl_head_excl = 1'b0;
    stc_st_halt   = 1'b1;
    tick(40);
    idle_later(1);
    pulse_start(s);
    stc_st_halt = 1'b0;
    tick(P + RMAX + 30);
    settle_log();
    check_rollback(s, 1'b0, r);
    if (r - s != LEN) fail($sformatf("rollback from a halted pair took %0d cycles", r - s));
    $display("rollback from a halted pair: resume %0d cycles after start", r - s);
  endtask

  // Rollback started in the cycle of a self-test resume: the resume is
  // dropped and the pair, still halted, rolls back without a halt wait
  task automatic test_start_at_test_resume();
    int s, r;
    set_delays(3, 4, 3, 3);
    fill_target();
    stc_st_halt = 1'b1;
    tick(30);
    stc_st_halt = 1'b0;
    tick(1);
    idle_later(1);
    pulse_start(s);
    tick(P + RMAX + 30);
    settle_log();
    check_rollback(s, rpl_head_excl, r, -1, -1, s + 1);
    if (r - s != LEN) fail($sformatf("rollback at a self-test resume took %0d cycles", r - s));
  endtask

  // Rollback started while the restore acknowledges of a self-test resume are
  // outstanding: the halt acknowledges still high from the self-test must not count
  task automatic test_start_in_test_ack_wait(input bit main_late);
    int s, r, y, rm, rc, qm, qc;
    if (main_late) set_delays(3, 4, 16, 6);
    else set_delays(3, 4, 12, 14);
    fill_target();
    stc_st_halt = 1'b1;
    tick(30);
    y = cyc;
    stc_st_halt = 1'b0;
    tick(3);
    idle_later(1);
    pulse_start(s);
    tick(HMAX + P + RMAX + 40);
    settle_log();
    rm = first_high_rack(1'b1, y, s + 40);
    rc = first_high_rack(1'b0, y, s + 40);
    if (rm < s || rc < s) begin
      fail("self-test restore acknowledges came before the rollback start");
      return;
    end
    qm = -1;
    qc = -1;
    for (int c = rm; c < rm + HMAX + 8; c++) if (log_main_ack[c] && qm < 0) qm = c;
    for (int c = rc; c < rc + HMAX + 8; c++) if (log_chk_ack[c] && qc < 0) qc = c;
    check_rollback(s, rpl_head_excl, r, qm, qc);
  endtask

  task automatic test_halt_timeout(input bit main_late, input bit exact);
    int s, t;
    do_reset();
    set_delays(3, 3, 3, 3);
    boot(10);
    tick(5);
    if (main_late) set_delays(exact ? HMAX : HMAX + 1, 2, 3, 3);
    else set_delays(2, exact ? HMAX : HMAX + 1, 3, 3);
    fill_target();
    idle_later(2);
    pulse_start(s);
    tick(HMAX + P + RMAX + 40);
    settle_log();
    if (exact) begin
      int r;
      check_rollback(s, rpl_head_excl, r);
      return;
    end
    t = s + HMAX + (main_late ? 3 : 5);
    for (int c = s; c < s + HMAX + P + 40; c++) begin
      expect_bit("halt timeout", log_halt_to[c], c == t, c);
      expect_bit("halt held", log_halt[c], 1'b1, c);
      expect_bit("no discard after timeout", log_discard[c], 1'b0, c);
      expect_bit("no resume after timeout", log_resume[c], 1'b0, c);
      expect_bit("window after timeout", log_window[c], c > s && c < t, c);
    end
  endtask

  task automatic test_restore_timeout(input bit main_late);
    int s, r, t;
    do_reset();
    set_delays(3, 3, 3, 3);
    boot(10);
    tick(5);
    if (main_late) set_delays(2, 2, -1, 2);
    else set_delays(2, 2, 2, -1);
    fill_target();
    idle_later(2);
    pulse_start(s);
    tick(HMAX + P + RMAX + 40);
    settle_log();
    r = -1;
    for (int c = s; c < s + 200; c++) if (log_resume[c]) r = c;
    if (r < 0) begin
      fail("no resume before the restore timeout");
      return;
    end
    t = r + RMAX + (main_late ? 3 : 5);
    for (int c = r; c < r + RMAX + 20; c++) begin
      expect_bit("restore timeout", log_restore_to[c], c == t, c);
      expect_bit("halt after restore timeout", log_halt[c], c >= t, c);
      expect_bit("done", log_done[c], 1'b0, c);
    end
  endtask

  task automatic test_uncorr_mid_restore();
    int s, u;
    do_reset();
    set_delays(2, 2, 2, 2);
    boot(10);
    tick(5);
    fill_target();
    idle_later(2);
    pulse_start(s);
    tick(30);
    u = cyc;
    err_uncorr = 1'b1;
    tick(200);
    settle_log();
    for (int c = u; c < u + 200; c++) begin
      expect_bit("uncorr halt", log_halt[c], 1'b1, c);
      expect_bit("uncorr we", |log_we[c], 1'b0, c);
      expect_bit("uncorr resume", log_resume[c], 1'b0, c);
      expect_bit("uncorr done", log_done[c], 1'b0, c);
      expect_bit("uncorr inv", log_inv[c], 1'b0, c);
      if (c > u) expect_bit("uncorr read", log_rd[c], 1'b0, c);
    end
    // still halted after the cores acknowledge
    expect_bit("uncorr halted", log_halted[u+100], 1'b1, u + 100);
  endtask

  // Uncorrectable in the invalidate cycle suppresses the invalidate itself
  task automatic test_uncorr_at_inv();
    int s, u;
    do_reset();
    set_delays(2, 2, 2, 2);
    boot(10);
    tick(5);
    fill_target();
    idle_later(2);
    pulse_start(s);
    while (!rbk_discard) tick(1);
    tick(1);
    u = cyc;
    err_uncorr = 1'b1;
    tick(100);
    settle_log();
    for (int c = u; c < u + 100; c++) begin
      expect_bit("inv after uncorr", log_inv[c], 1'b0, c);
      expect_bit("halt after uncorr", log_halt[c], 1'b1, c);
      expect_bit("resume after uncorr", log_resume[c], 1'b0, c);
    end
  endtask

  task automatic test_uncorr_idle();
    int u;
    do_reset();
    set_delays(2, 2, 2, 2);
    boot(10);
    tick(10);
    u = cyc;
    err_uncorr = 1'b1;
    stc_st_halt = 1'b1;
    tick(20);
    stc_st_halt = 1'b0;
    tick(80);
    settle_log();
    for (int c = u; c < u + 100; c++) begin
      expect_bit("uncorr halt", log_halt[c], 1'b1, c);
      expect_bit("uncorr resume", log_resume[c], 1'b0, c);
    end
  endtask

  task automatic test_reset_mid_rollback();
    int s, z;
    set_delays(2, 4, 2, 2);
    fill_target();
    idle_later(2);
    pulse_start(s);
    tick(25);
    z = cyc;
    rst_n = 1'b0;
    stc_boot_done = 1'b0;
    #1;
    if (!rbk_halt_req || rbk_busy || rbk_window || rbk_rd_valid || rbk_rst_we != 2'b00 ||
        rbk_resume || rbk_discard || rbk_done)
      fail("outputs in reset");
    tick(3);
    rst_n = 1'b1;
    tick(15);
    settle_log();
    for (int c = z; c < z + 18; c++) begin
      expect_bit("halt after reset", log_halt[c], 1'b1, c);
      expect_bit("resume after reset", log_resume[c], 1'b0, c);
    end
    boot(2);
    tick(5);
    test_rollbacks_one();
  endtask

  task automatic test_rollbacks_one();
    int s, r;
    set_delays(5, 2, 3, 9);
    fill_target();
    rpl_head_excl = 1'b1;
    idle_later(1);
    pulse_start(s);
    tick(HMAX + P + RMAX + 30);
    settle_log();
    check_rollback(s, 1'b1, r);
  endtask

  task automatic test_self_test_timeout();
    int x, t;
    do_reset();
    set_delays(2, 2, 2, 2);
    boot(10);
    tick(5);
    set_delays(2, -1, 2, 2);
    x = cyc;
    stc_st_halt = 1'b1;
    tick(HMAX + 20);
    stc_st_halt = 1'b0;
    tick(10);
    settle_log();
    t = x + HMAX + 6;
    for (int c = x; c < x + HMAX + 30; c++) begin
      expect_bit("self-test halt timeout", log_halt_to[c], c == t, c);
      expect_bit("self-test resume", log_resume[c], 1'b0, c);
    end
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    void'($urandom(11));
    ivl_target_valid = 1'b1;
    cps_wr_idle = 1'b1;
    cps_live_pc = '0;
    rpl_head_excl = 1'b0;
    fill_target();
    set_delays(3, 3, 3, 3);
    do_reset();

    test_boot();
    test_rollbacks();
    test_self_test();
    test_converted();
    test_start_at_test_resume();
    test_start_in_test_ack_wait(1'b0);
    test_start_in_test_ack_wait(1'b1);
    test_reset_mid_rollback();
    test_halt_timeout(1'b1, 1'b1);
    test_halt_timeout(1'b0, 1'b1);
    test_halt_timeout(1'b1, 1'b0);
    test_halt_timeout(1'b0, 1'b0);
    test_restore_timeout(1'b1);
    test_restore_timeout(1'b0);
    test_self_test_timeout();
    test_uncorr_mid_restore();
    test_uncorr_at_inv();
    test_uncorr_idle();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d check errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
