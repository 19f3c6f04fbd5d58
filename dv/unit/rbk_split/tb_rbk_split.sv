// rdd_rbk and rdd_err through the switches between lockstep and split mode
`timescale 1ns / 1ps

// Core side of one restore port: acknowledges halt after a set delay and pulses
// restore_ack after a set delay from resume. A negative delay never answers.
module tb_rbk_split_core (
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

module tb_rbk_split;

  `include "rdd_defs.vh"

  localparam int P = RDD_PAIRS;
  localparam int ENTRIES = RDD_ENTRIES;
  // Rollback length, which every switch has once its waits are taken out
  localparam int LEN = RDD_PAIRS + RDD_CPS_RD_LAT + 5;
  localparam int HMAX = RDD_HALT_ACK_MAX;
  localparam int RMAX = RDD_RESTORE_ACK_MAX;
  localparam int LOG = 1 << 16;
  localparam int PLAN = 64;

  logic clk;
  logic rst_n;
  int   cyc;
  int   errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus
  logic stc_mode_req;
  logic stc_st_halt;
  logic stc_st_active;
  logic stc_boot_done;
  logic stg_core_idle;
  logic vsb_all_drained;
  logic [RDD_XLEN-1:0] split_pc;
  logic [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  logic vsb_wr_err_valid;
  logic vsb_wr_err_core;
  logic [RDD_PADDR_W-1:0] vsb_wr_err_addr;
  logic [7:0] cfg_esc_count;
  int dbe_pair;

  // rdd_rbk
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
  wire rbk_split_q;
  wire rbk_switch_busy;
  wire rbk_switch_done;
  wire [RDD_XLEN-1:0] rbk_chk_resume_pc;
  wire [1:0] mode_split;

  // rdd_err
  wire err_rollback_start;
  wire err_uncorr;
  wire err_freeze;
  wire err_switch_start;
  wire err_switch_split;
  wire [3:0] err_fault_status;
  wire [31:0] err_first_info;
  wire [RDD_PADDR_W-1:0] err_first_addr;
  wire [31:0] err_last_info;
  wire [RDD_PADDR_W-1:0] err_last_addr;
  wire [31:0] cnt_rollback;
  wire [31:0] cnt_mismatch;
  wire [31:0] cnt_after;
  wire [31:0] cnt_latent;
  wire [31:0] cnt_wrerr;
  wire [1:0] fault_recovered;
  wire [1:0] fault_uncorr;
  wire [1:0] fault_latent;
  wire fault_irq;

  // Interval controller stand-in
  // The plan lists closed intervals with the cycle their close counts, the cycle of their
  // compare and its result. A compare retires the oldest pending interval on a match, unless
  // the unit is quiet (err_freeze before the discard, its own freeze after a mismatch, the
  // discard itself), and moves the target to it. The discard drops every pending interval.
  int plan_close[PLAN];
  int plan_cmp[PLAN];
  bit plan_bad[PLAN];
  int plan_n;
  int tag_next;
  int pend_tag[$];
  logic own_freeze_q;
  logic discarded_q;
  logic [RDD_TAG_W-1:0] target_tag_q;
  logic [RDD_TARGET_ID_W-1:0] target_id_q;
  logic [RDD_PEND_CNT_W-1:0] pending_cnt_q;
  logic head_valid_q;
  logic [RDD_TAG_W-1:0] head_tag_q;
  logic sig_cmp_valid;
  logic sig_cmp_mismatch;
  logic [RDD_TAG_W-1:0] sig_cmp_tag;
  logic ivl_push;
  logic [RDD_TAG_W-1:0] push_tag;

  function automatic int plan_tag(input int i);
    return i % (1 << RDD_TAG_W);
  endfunction

  always @* begin
    sig_cmp_valid = 1'b0;
    sig_cmp_mismatch = 1'b0;
    sig_cmp_tag = '0;
    ivl_push = 1'b0;
    push_tag = '0;
    for (int i = 0; i < plan_n; i++) begin
      if (plan_cmp[i] == cyc) begin
        sig_cmp_valid = 1'b1;
        sig_cmp_mismatch = plan_bad[i];
        sig_cmp_tag = RDD_TAG_W'(plan_tag(i));
      end
      if (plan_close[i] == cyc) begin
        ivl_push = 1'b1;
        push_tag = RDD_TAG_W'(plan_tag(i));
      end
    end
  end

  wire ivl_quiet = (err_freeze && !discarded_q) || own_freeze_q || rbk_discard || stc_st_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_tag.delete();
      own_freeze_q <= 1'b0;
      discarded_q <= 1'b0;
      target_tag_q <= '1;
      target_id_q <= '0;
      pending_cnt_q <= '0;
      head_valid_q <= 1'b0;
      head_tag_q <= '0;
    end else begin
      logic frozen;
      logic [RDD_TARGET_ID_W-1:0] id;
      frozen = own_freeze_q;
      id = target_id_q;
      if (rbk_discard) begin
        pend_tag.delete();
        frozen = 1'b0;
      end else begin
        if (sig_cmp_valid && !ivl_quiet) begin
          // rdd_sig reports every close as a match in split mode
          if (sig_cmp_mismatch && !rbk_split_q) begin
            frozen = 1'b1;
          end else if (pend_tag.size() > 0 && pend_tag[0] == int'(sig_cmp_tag)) begin
            void'(pend_tag.pop_front());
            target_tag_q <= sig_cmp_tag;
            id = id + 1'b1;
          end
        end
        if (ivl_push) pend_tag.push_back(int'(push_tag));
      end
      own_freeze_q <= frozen;
      target_id_q  <= id;
      if (rbk_discard) discarded_q <= 1'b1;
      else if (!err_freeze) discarded_q <= 1'b0;
      pending_cnt_q <= RDD_PEND_CNT_W'(pend_tag.size());
      head_valid_q <= pend_tag.size() > 0 && !frozen;
      head_tag_q <= (pend_tag.size() > 0) ? RDD_TAG_W'(pend_tag[0]) : '0;
    end
  end

  // Target map: every entry's value names the target's tag, the PC is 0x8000_0000 plus
  // 256 times the tag. Reads come back RDD_CPS_RD_LAT cycles later.
  function automatic [RDD_XLEN-1:0] target_value(input int tag, input int entry);
    if (entry == RDD_PC_ENTRY) return 64'h8000_0000 + 64'(tag) * 64'h100;
    return {16'hA5C3, 16'(tag), 16'(entry), 16'h5A3C};
  endfunction

  logic [RDD_CPS_RD_LAT-1:0] read_valid_pipe;
  logic [RDD_PAIR_W-1:0] read_pair_pipe[RDD_CPS_RD_LAT];
  wire cps_rd_valid = read_valid_pipe[RDD_CPS_RD_LAT-1];
  wire [RDD_PAIR_W-1:0] cps_rd_pair = read_pair_pipe[RDD_CPS_RD_LAT-1];
  wire [2*RDD_XLEN-1:0] cps_rd_value = {
    target_value(int'(target_tag_q), 2 * int'(cps_rd_pair) + 1),
    target_value(int'(target_tag_q), 2 * int'(cps_rd_pair))
  };
  wire [1:0] cps_rd_dbe = (cps_rd_valid && int'(cps_rd_pair) == dbe_pair) ? 2'b01 : 2'b00;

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

  // Restore ports as rdd_stg forms them. The main core gets the bundle register. In lockstep
  // the checker gets it two cycles later through the delay line, and in split mode it gets
  // its own copy in the main core's cycle.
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

  wire  chk_halt = rbk_split_q ? main_halt : chk_halt_line[1];
  wire  chk_resume = rbk_split_q ? main_resume : chk_resume_line[1];

  int   main_halt_delay;
  int   chk_halt_delay;
  int   main_restore_delay;
  int   chk_restore_delay;
  wire  main_halt_ack;
  wire  chk_halt_ack;
  wire  main_restore_ack;
  wire  chk_restore_ack;
  logic main_halt_ack_q;
  logic chk_halt_ack_q;
  logic main_restore_ack_q;
  logic chk_restore_ack_q;

  tb_rbk_split_core u_main (
      .clk(clk),
      .rst_n(rst_n),
      .halt(main_halt),
      .resume(main_resume),
      .halt_delay(main_halt_delay),
      .restore_delay(main_restore_delay),
      .halt_ack(main_halt_ack),
      .restore_ack(main_restore_ack)
  );

  tb_rbk_split_core u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .halt(chk_halt),
      .resume(chk_resume),
      .halt_delay(chk_halt_delay),
      .restore_delay(chk_restore_delay),
      .halt_ack(chk_halt_ack),
      .restore_ack(chk_restore_ack)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_halt_ack_q <= 1'b0;
      chk_halt_ack_q <= 1'b0;
      main_restore_ack_q <= 1'b0;
      chk_restore_ack_q <= 1'b0;
    end else begin
      main_halt_ack_q <= main_halt_ack;
      chk_halt_ack_q <= chk_halt_ack;
      main_restore_ack_q <= main_restore_ack;
      chk_restore_ack_q <= chk_restore_ack;
    end
  end

  rdd_rbk u_rbk (
      .clk(clk),
      .rst_n(rst_n),
      .err_rollback_start(err_rollback_start),
      .err_resync_start(1'b0),
      .err_switch_start(err_switch_start),
      .err_switch_split(err_switch_split),
      .err_uncorr(err_uncorr),
      .err_freeze(err_freeze),
      .stg_main_halt_ack_q(main_halt_ack_q),
      .stg_chk_halt_ack_q(chk_halt_ack_q),
      .stg_third_halt_ack_q(1'b0),
      .stg_main_restore_ack_q(main_restore_ack_q),
      .stg_chk_restore_ack_q(chk_restore_ack_q),
      .stg_third_restore_ack_q(1'b0),
      .stg_core_idle(stg_core_idle),
      .ivl_target_valid(1'b1),
      .ivl_pending_cnt(pending_cnt_q),
      .vsb_all_drained(vsb_all_drained),
      .cps_wr_idle(1'b1),
      .cps_live_pc(64'h0000_0000_8000_7000),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_value(cps_rd_value),
      .rpl_head_excl(1'b0),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .cfg_split_pc(split_pc),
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
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .rbk_switch_done(rbk_switch_done),
      .rbk_chk_resume_pc(rbk_chk_resume_pc),
      .mode_split(mode_split)
  );

  rdd_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_vote_q(cmp_mismatch_q != '0 ? RDD_VOTE_SPLIT : RDD_VOTE_EQUAL),
      .cmp_vote_core_q(RDD_CORE_MAIN),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(1'b0),
      .sig_cmp_tag(sig_cmp_tag),
      .sig_cmp_vote(sig_cmp_mismatch ? RDD_VOTE_SPLIT : RDD_VOTE_EQUAL),
      .sig_cmp_vote_core(RDD_CORE_MAIN),
      .ivl_target_recoverable(1'b1),
      .ivl_target_tag(target_tag_q),
      .ivl_target_id(target_id_q),
      .ivl_head_valid(head_valid_q),
      .ivl_head_tag(head_tag_q),
      .ivl_head_recoverable(1'b1),
      .ivl_head_id(target_id_q + 1'b1),
      .ivl_head_advance(1'b1),
      .ivl_discarded(discarded_q),
      .ivl_resync_rollback(1'b0),
      .ivl_victim_evt(1'b0),
      .ivl_close_evt(1'b0),
      .rbk_discard(rbk_discard),
      .rbk_busy(rbk_busy),
      .rbk_window(rbk_window),
      .rbk_halted(rbk_halted),
      .rbk_halt_timeout(rbk_halt_timeout),
      .rbk_restore_timeout(rbk_restore_timeout),
      .rbk_done(rbk_done),
      .rbk_resume(rbk_resume),
      .cps_rd_valid(cps_rd_valid),
      .cps_rd_pair(cps_rd_pair),
      .cps_rd_sbe(2'b00),
      .cps_rd_dbe(cps_rd_dbe),
      .rpl_mismatch(1'b0),
      .vsb_wr_err_valid(vsb_wr_err_valid),
      .vsb_wr_err_addr(vsb_wr_err_addr),
      .vsb_wr_err_core(vsb_wr_err_core),
      .stc_st_active(stc_st_active),
      .stc_st_halt(stc_st_halt),
      .stc_st_busy(1'b0),
      .stc_switch_irq(1'b0),
      .stc_st_miss(1'b0),
      .stc_st_rollback(1'b0),
      .stc_fault_clear(4'd0),
      .stc_mode_req(stc_mode_req),
      .cfg_split_en(1'b1),
      .cfg_esc_count(cfg_esc_count),
      .cfg_esc_window(32'h0010_0000),
      .cfg_irq_en(4'hF),
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .err_freeze(err_freeze),
      .err_resync_start(),
      .err_resync_core(),
      .err_mask_valid(),
      .err_vote_mask_valid(),
      .err_mask_core(),
      .err_switch_start(err_switch_start),
      .err_switch_split(err_switch_split),
      .err_fault_status(err_fault_status),
      .err_first_info(err_first_info),
      .err_first_addr(err_first_addr),
      .err_last_info(err_last_info),
      .err_last_addr(err_last_addr),
      .err_cnt_rollback(cnt_rollback),
      .err_cnt_mismatch(cnt_mismatch),
      .err_cnt_after(cnt_after),
      .err_cnt_latent(cnt_latent),
      .err_cnt_wrerr(cnt_wrerr),
      .err_cnt_victim(),
      .err_cnt_close(),
      .err_cnt_resync(),
      .fault_recovered(fault_recovered),
      .fault_uncorr(fault_uncorr),
      .fault_latent(fault_latent),
      .fault_irq(fault_irq)
  );

  // Cycle log
  bit log_halt[LOG];
  bit log_inv[LOG];
  bit [1:0] log_we[LOG];
  bit [2*RDD_XLEN-1:0] log_value[LOG];
  bit log_resume[LOG];
  bit [RDD_XLEN-1:0] log_pc[LOG];
  bit [RDD_XLEN-1:0] log_chk_pc[LOG];
  bit log_discard[LOG];
  bit log_rd[LOG];
  int log_pair[LOG];
  bit log_live[LOG];
  bit log_rewind[LOG];
  bit log_busy[LOG];
  bit log_window[LOG];
  bit log_halt_to[LOG];
  bit log_restore_to[LOG];
  bit log_done[LOG];
  bit log_split[LOG];
  bit log_sw_busy[LOG];
  bit log_sw_done[LOG];
  bit [1:0] log_mode[LOG];
  bit log_sw_start[LOG];
  bit log_sw_split[LOG];
  bit log_rb_start[LOG];
  bit log_uncorr[LOG];
  bit log_freeze[LOG];
  bit log_main_ack[LOG];
  bit log_chk_ack[LOG];
  bit log_main_rack_port[LOG];
  bit log_chk_rack_port[LOG];
  bit log_main_rack[LOG];
  bit log_chk_rack[LOG];
  bit log_main_halt_port[LOG];
  bit log_chk_halt_port[LOG];
  bit log_main_resume_port[LOG];
  bit log_chk_resume_port[LOG];
  bit log_idle[LOG];
  bit log_drained[LOG];

  always @(posedge clk) begin
    log_halt[cyc] <= rbk_halt_req;
    log_inv[cyc] <= rbk_dc_inv;
    log_we[cyc] <= rbk_rst_we;
    log_value[cyc] <= rbk_rst_value;
    log_resume[cyc] <= rbk_resume;
    log_pc[cyc] <= rbk_resume_pc;
    log_chk_pc[cyc] <= rbk_chk_resume_pc;
    log_discard[cyc] <= rbk_discard;
    log_rd[cyc] <= rbk_rd_valid;
    log_pair[cyc] <= int'(rbk_rd_pair);
    log_live[cyc] <= rbk_restore_live;
    log_rewind[cyc] <= rbk_rewind;
    log_busy[cyc] <= rbk_busy;
    log_window[cyc] <= rbk_window;
    log_halt_to[cyc] <= rbk_halt_timeout;
    log_restore_to[cyc] <= rbk_restore_timeout;
    log_done[cyc] <= rbk_done;
    log_split[cyc] <= rbk_split_q;
    log_sw_busy[cyc] <= rbk_switch_busy;
    log_sw_done[cyc] <= rbk_switch_done;
    log_mode[cyc] <= mode_split;
    log_sw_start[cyc] <= err_switch_start;
    log_sw_split[cyc] <= err_switch_split;
    log_rb_start[cyc] <= err_rollback_start;
    log_uncorr[cyc] <= err_uncorr;
    log_freeze[cyc] <= err_freeze;
    log_main_ack[cyc] <= main_halt_ack_q;
    log_chk_ack[cyc] <= chk_halt_ack_q;
    log_main_rack_port[cyc] <= main_restore_ack;
    log_chk_rack_port[cyc] <= chk_restore_ack;
    log_main_rack[cyc] <= main_restore_ack_q;
    log_chk_rack[cyc] <= chk_restore_ack_q;
    log_main_halt_port[cyc] <= main_halt;
    log_chk_halt_port[cyc] <= chk_halt;
    log_main_resume_port[cyc] <= main_resume;
    log_chk_resume_port[cyc] <= chk_resume;
    log_idle[cyc] <= stg_core_idle;
    log_drained[cyc] <= vsb_all_drained;
    cyc <= cyc + 1;
  end

  // Helpers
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

  task automatic expect_eq(input string name, input longint got, input longint want);
    if (got != want) fail($sformatf("%s is %0h, expected %0h", name, got, want));
  endtask

  task automatic tick(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic set_delays(input int mh, input int ch, input int mr, input int cr);
    main_halt_delay = mh;
    chk_halt_delay = ch;
    main_restore_delay = mr;
    chk_restore_delay = cr;
  endtask

  // A planned interval: its close counts in cycle close and its compare comes in cmp
  task automatic plan_interval(input int close, input int cmp, input bit bad, output int index);
    plan_close[plan_n] = close;
    plan_cmp[plan_n] = cmp;
    plan_bad[plan_n] = bad;
    index = plan_n;
    plan_n++;
  endtask

  // One-cycle output difference in compare group 0 (AR) in cycle at
  int cmp_at[$];
  always @* begin
    cmp_mismatch_q = '0;
    foreach (cmp_at[i]) if (cmp_at[i] == cyc) cmp_mismatch_q = 7'b000_0001;
  end

  // Software writes MODE with its access phase in cycle w, so the requested mode changes in
  // w+1 as rdd_stc registers it
  task automatic write_mode(input bit split, output int w);
    w = cyc;
    tick(1);
    stc_mode_req = split;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    stc_mode_req = 1'b0;
    stc_st_halt = 1'b0;
    stc_st_active = 1'b0;
    stc_boot_done = 1'b0;
    stg_core_idle = 1'b1;
    vsb_all_drained = 1'b1;
    vsb_wr_err_valid = 1'b0;
    vsb_wr_err_core = 1'b0;
    vsb_wr_err_addr = '0;
    cfg_esc_count = 8'd4;
    dbe_pair = -1;
    plan_n = 0;
    cmp_at.delete();
    tick(3);
    rst_n = 1'b1;
    tick(10);
    stc_boot_done = 1'b1;
    tick(20);
  endtask

  // Model of the interface
  // A halt acknowledge counts in a cycle when the core's registered acknowledge is high and
  // the core has pulsed restore_ack at its port for every resume that reached it before, at
  // least two cycles earlier (the acknowledge register and the owed flag each take a cycle).
  function automatic bit counts(input bit main, input int c);
    int r;
    bit ack, seen;
    ack = main ? log_main_ack[c] : log_chk_ack[c];
    if (!ack) return 1'b0;
    r = -1;
    for (int k = c - 1; k > 0 && r < 0; k--) begin
      if (main ? log_main_resume_port[k] : log_chk_resume_port[k]) r = k;
    end
    if (r < 0) return 1'b1;
    seen = 1'b0;
    for (int k = r; k <= c - 2; k++)
    if (main ? log_main_rack_port[k] : log_chk_rack_port[k]) seen = 1'b1;
    return seen;
  endfunction

  // End of the halt wait for acknowledges: the checker's counts and, in lockstep, the main
  // core's has counted for the two cycles before as well
  function automatic int ack_end(input int s, input bit split_mode);
    for (int c = s + 1; c < s + HMAX + 20; c++) begin
      if (split_mode) begin
        if (counts(1'b1, c) && counts(1'b0, c)) return c;
      end else if (counts(
              1'b0, c
          ) && counts(
              1'b1, c
          ) && counts(
              1'b1, c - 1
          ) && counts(
              1'b1, c - 2
          )) begin
        return c;
      end
    end
    return -1;
  endfunction

  // Differences the interface classifies, from the cycle from on, in cycle order: output
  // differences and planned compares that mismatch
  function automatic int first_difference(input int from);
    int d;
    d = -1;
    foreach (cmp_at[i]) if (cmp_at[i] >= from && (d < 0 || cmp_at[i] < d)) d = cmp_at[i];
    for (int i = 0; i < plan_n; i++)
    if (plan_bad[i] && plan_cmp[i] >= from && (d < 0 || plan_cmp[i] < d)) d = plan_cmp[i];
    return d;
  endfunction

  // Intervals pending in cycle c: from the cycle after the close through the compare
  function automatic int pending_at(input int c);
    int n;
    n = 0;
    for (int i = 0; i < plan_n; i++) if (plan_close[i] < c && c <= plan_cmp[i]) n++;
    return n;
  endfunction

  // Target after the switch's pending results: the youngest planned interval compared from S
  // on that matched before the first difference and before the discard
  function automatic int expected_target(input int tag_before, input int s, input int d,
                                         input int discard);
    int t;
    t = tag_before;
    for (int i = 0; i < plan_n; i++) begin
      if (!plan_bad[i] && plan_cmp[i] >= s && plan_cmp[i] < discard && (d < 0 || plan_cmp[i] <= d))
        t = plan_tag(i);
    end
    return t;
  endfunction

  typedef struct {
    int s;
    int a;
    int d;
    int r;
    int done;
  } switch_t;

  // Full check of one switch that is expected to start in cycle s towards split when split is
  // set. tag_before is the target's tag at s. Returns the cycles of the switch.
  // When the next switch starts in next_s from the restore acknowledge wait, the check ends
  // before it and no done is expected. A next_s of -2 stands for R+2.
  task automatic check_switch(input int s, input bit split, input int tag_before, output switch_t t,
                              input int next_s = -1);
    int e, p, i, a, d, r, rm, rc, done, dfirst, tag, rel, len, last;
    bit from_split;
    t = '{-1, -1, -1, -1, -1};
    from_split = !split;
    for (int c = s - 3; c <= s + 3; c++) begin
      expect_bit("switch start", log_sw_start[c], c == s, c);
    end
    if (log_sw_split[s] != split) fail("switch direction");

    // Halt at the ports, main core in S+1, the checker in S+3 in lockstep and S+1 in split mode
    expect_bit("main halt port before S+1", log_main_halt_port[s], 1'b0, s);
    expect_bit("main halt port in S+1", log_main_halt_port[s+1], 1'b1, s + 1);
    expect_bit("checker halt port before", log_chk_halt_port[from_split?s : s+2], 1'b0,
               from_split ? s : s + 2);
    expect_bit("checker halt port", log_chk_halt_port[from_split?s+1 : s+3], 1'b1,
               from_split ? s + 1 : s + 3);

    // A: later of the acknowledges, the pending results and (into lockstep) the idle cores
    e = ack_end(s, from_split);
    if (e < 0) begin
      fail("halt acknowledges never counted");
      return;
    end
    dfirst = first_difference(s);
    p = s + 1;
    while (pending_at(p) != 0 && !(dfirst >= 0 && p > dfirst)) p++;
    i = s + 1;
    if (!split) while (!log_idle[i]) i++;
    a = e;
    if (p > a) a = p;
    if (i > a) a = i;
    d = a + 1;
    while (!log_drained[d]) d++;
    r   = d + LEN - 1;  // main core's port resume
    tag = expected_target(tag_before, s, dfirst, a + 1);
    rm  = -1;
    rc  = -1;
    for (int c = r; c < r + RMAX + 8; c++) begin
      if (rm < 0 && log_main_rack[c]) rm = c;
      if (rc < 0 && log_chk_rack[c]) rc = c;
    end
    if (rm < 0 || rc < 0) begin
      fail("restore acknowledges never seen");
      return;
    end
    done = ((rm > rc) ? rm : rc) + 1;
    t = '{s, a, d, r, done};
    last = done + 2;
    if (next_s == -2) next_s = r + 2;
    if (next_s > 0) begin
      done = -1;
      last = next_s - 1;
    end

    len = -1;
    for (int c = s; c < r + 10; c++) if (log_resume[c]) len = c + 1 - s - (a - s) - (d - a - 1);
    if (len != LEN) fail($sformatf("switch length %0d, expected %0d", len, LEN));

    for (int c = s; c <= last; c++) begin
      rel = c - d;
      expect_bit("halt_req", log_halt[c], c < r - 1, c);
      expect_bit("window", log_window[c], c > s && c <= a, c);
      // The sequence before can still wait for its restore acknowledges in S
      if (c > s) expect_bit("busy", log_busy[c], done < 0 || c <= done, c);
      expect_bit("discard", log_discard[c], c == a + 1, c);
      expect_bit("dc_inv", log_inv[c], rel == 1, c);
      expect_bit("rd_valid", log_rd[c], rel >= 2 && rel < 2 + P, c);
      if (log_rd[c] && log_pair[c] != rel - 2) fail($sformatf("read pair %0d", log_pair[c]));
      expect_bit("rst_we", log_we[c][0], rel >= 5 && rel < 5 + P, c);
      if (log_we[c] == 2'b11) begin
        int pr;
        pr = rel - 5;
        if (log_value[c] != {target_value(tag, 2 * pr + 1), target_value(tag, 2 * pr)})
          fail($sformatf("pair %0d restore value not the target's (tag %0d)", pr, tag));
      end
      expect_bit("restore_live", log_live[c], rel == P + 5, c);
      expect_bit("rewind", log_rewind[c], rel == P + 5, c);
      expect_bit("resume", log_resume[c], c == r - 1, c);
      expect_bit("done", log_done[c], c == done, c);
      expect_bit("halt timeout", log_halt_to[c], 1'b0, c);
      expect_bit("restore timeout", log_restore_to[c], 1'b0, c);
      expect_bit("rbk_split_q", log_split[c], (c > d) ? split : from_split, c);
      expect_bit("switch busy", log_sw_busy[c], c > s && c <= r, c);
      expect_bit("switch done", log_sw_done[c], c == r + 1, c);
      expect_eq($sformatf("mode_split in %0d", c), log_mode[c],
                (split ? (c > s) : (c < r)) ? 2'b10 : 2'b01);
      if (c > s) begin
        expect_bit("main resume port", log_main_resume_port[c], c == r, c);
        expect_bit("checker resume port", log_chk_resume_port[c], c == (split ? r : r + 2), c);
      end
      expect_bit("main halt port", log_main_halt_port[c], c > s && c < r, c);
      expect_bit(
          "checker halt port", log_chk_halt_port[c],
          from_split ? (c > s && c < (split ? r : r + 2)) : (c > s + 2 && c < (split ? r : r + 2)),
          c);
      if (c >= s && c <= (dfirst < 0 ? a : dfirst))
        expect_bit("freeze before a difference", log_freeze[c], 1'b0, c);
    end
    expect_eq("resume pc", log_pc[r-1], target_value(tag, RDD_PC_ENTRY));
    expect_eq("checker resume pc", log_chk_pc[r-1], split ? split_pc : target_value(
              tag, RDD_PC_ENTRY));
    $display("switch to %s: S %0d, A S+%0d, D A+%0d, R D+%0d, length %0d, target tag %0d",
             split ? "split" : "lockstep", s, a - s, d - a, r - d, len, tag);
  endtask

  // Counter and record deltas of a scenario
  int base_rollback;
  int base_mismatch;
  int base_after;

  task automatic mark_counters();
    base_rollback = int'(cnt_rollback);
    base_mismatch = int'(cnt_mismatch);
    base_after = int'(cnt_after);
  endtask

  task automatic expect_counts(input string what, input int rollback, input int mismatch,
                               input int after);
    expect_eq({what, ": CNT_ROLLBACK added"}, int'(cnt_rollback) - base_rollback, rollback);
    expect_eq({what, ": CNT_MISMATCH added"}, int'(cnt_mismatch) - base_mismatch, mismatch);
    expect_eq({what, ": CNT_AFTER added"}, int'(cnt_after) - base_after, after);
  endtask

  function automatic [31:0] info(input bit [3:0] cls, input bit [4:0] src, input int tag,
                                 input bit [1:0] core = 2'd0);
    return {6'd0, core, 4'd0, 4'(tag), 3'd0, src, 4'd0, cls};
  endfunction

  // Waits for the next switch start and returns its cycle
  task automatic wait_switch(output int s);
    int guard;
    guard = 0;
    while (!err_switch_start && guard < 400) begin
      tick(1);
      guard++;
    end
    s = cyc;
    if (guard >= 400) begin
      fail("no switch start");
      s = -1;
    end
  endtask

  task automatic settle(input int n);
    tick(n);
  endtask

  // Scenarios

  // Both directions with the acknowledges of delays mh and ch, and the restore ones of mr
  // and cr
  task automatic test_round_trip(input int mh, input int ch, input int mr, input int cr);
    int w, s;
    switch_t t;
    set_delays(mh, ch, mr, cr);
    split_pc = 64'h0000_0000_9000_0000 + 64'(mh * 256 + ch);
    tick(5);
    write_mode(1'b1, w);
    tick(HMAX + LEN + RMAX + 40);
    check_switch(w + 2, 1'b1, int'(target_tag_q), t);
    write_mode(1'b0, w);
    tick(HMAX + LEN + RMAX + 40);
    check_switch(w + 2, 1'b0, int'(target_tag_q), t);
  endtask

  // Pending intervals of a switch to split, compared before and after the second halt
  // acknowledge. With ack_end_at the cycle the acknowledges are in (from the delays), the
  // compares fall at the given offsets from it.
  task automatic test_pending(input int early, input int late);
    int w, s, tag0, e, k;
    switch_t t;
    set_delays(2, 2, 3, 3);
    tag0 = int'(target_tag_q);
    tick(3);
    // main ack at its port in S+3, counted from S+4, the checker's in S+6
    s = cyc + 2;
    e = s + 6;
    plan_interval(s - 2, e + early, 1'b0, k);
    plan_interval(s - 1, e + late, 1'b0, k);
    mark_counters();
    write_mode(1'b1, w);
    tick(HMAX + LEN + RMAX + 60);
    check_switch(s, 1'b1, tag0, t);
    expect_counts("pending matches", 0, 0, 0);
    write_mode(1'b0, w);
    tick(HMAX + LEN + RMAX + 40);
    check_switch(w + 2, 1'b0, int'(target_tag_q), t);
  endtask

  // Review row S4: a pending interval of a switch to split mismatches at offset from the cycle
  // the second halt acknowledge counts. It is recovered whatever the offset, the younger
  // pending interval's result no longer counts, and an output difference that follows before
  // A is an after-effect.
  task automatic test_pending_mismatch(input int offset, input bit after_effect);
    int w, s, e, bad, young, tag0;
    switch_t t;
    set_delays(2, 2, 3, 3);
    tag0 = int'(target_tag_q);
    // Every rollback would be uncorrectable at this count, and the switch must not count as one
    cfg_esc_count = 8'd1;
    tick(3);
    s = cyc + 2;
    e = s + 6;
    plan_interval(s - 2, e + offset, 1'b1, bad);
    plan_interval(s - 1, e + offset + 1, 1'b0, young);
    if (after_effect) cmp_at.push_back((offset < 0) ? e : e + offset + 1);
    mark_counters();
    write_mode(1'b1, w);
    tick(HMAX + LEN + RMAX + 60);
    check_switch(s, 1'b1, tag0, t);
    if (err_uncorr) fail("pending mismatch of a switch made the pair uncorrectable");
    expect_counts("pending mismatch", 1, after_effect ? 2 : 1, after_effect ? 1 : 0);
    if (!err_fault_status[RDD_FAULT_RECOVERED]) fail("FAULT bit 0 not set by the switch");
    if (err_first_info == 32'd0 || err_last_info[3:0] != (after_effect ? RDD_CLS_AFTER : RDD_CLS_RECOVERED))
      fail($sformatf("last record %h", err_last_info));
    if (!after_effect)
      expect_eq("record", err_last_info, info(RDD_CLS_RECOVERED, RDD_SRC_SIG, plan_tag(bad)));
    $display("pending mismatch %0d cycles from the second acknowledge: A is S+%0d", offset,
             t.a - s);
    cfg_esc_count = 8'd4;
    write_mode(1'b0, w);
    tick(HMAX + LEN + RMAX + 40);
    check_switch(w + 2, 1'b0, int'(target_tag_q), t);
  endtask

  // An output difference in S itself is the first of the switch
  task automatic test_difference_in_s();
    int w, s;
    switch_t t;
    set_delays(3, 2, 2, 2);
    tick(3);
    write_mode(1'b1, w);
    s = w + 2;
    cmp_at.push_back(s);
    mark_counters();
    tick(HMAX + LEN + RMAX + 40);
    check_switch(s, 1'b1, int'(target_tag_q), t);
    expect_counts("difference in S", 1, 1, 0);
    expect_eq("record", err_last_info, info(RDD_CLS_RECOVERED, RDD_SRC_CMP_AR, int'(target_tag_q)));
    write_mode(1'b0, w);
    tick(HMAX + LEN + RMAX + 40);
    check_switch(w + 2, 1'b0, int'(target_tag_q), t);
  endtask

  // Drain wait of n cycles after the discard, both directions
  task automatic test_drain(input int n);
    int w, s;
    switch_t t;
    set_delays(4, 3, 2, 5);
    tick(3);
    write_mode(1'b1, w);
    s = w + 2;
    fork
      begin
        while (!rbk_discard) tick(1);
        vsb_all_drained = 1'b0;
        tick(n);
        vsb_all_drained = 1'b1;
      end
    join
    tick(LEN + RMAX + 40);
    check_switch(s, 1'b1, int'(target_tag_q), t);
    write_mode(1'b0, w);
    s = w + 2;
    vsb_all_drained = 1'b0;
    tick(30 + n);
    vsb_all_drained = 1'b1;
    tick(LEN + RMAX + 40);
    check_switch(s, 1'b0, int'(target_tag_q), t);
  endtask

  // Back to lockstep with a core request outstanding until idle_after cycles after S, and the
  // main core's last closes matched after the halt
  task automatic test_outstanding(input int idle_after, input int mh, input int ch);
    int w, s, tag0, k;
    switch_t t;
    set_delays(2, 2, 2, 2);
    tick(3);
    write_mode(1'b1, w);
    tick(HMAX + LEN + RMAX + 40);
    check_switch(w + 2, 1'b1, int'(target_tag_q), t);
    set_delays(mh, ch, 4, 6);
    tag0 = int'(target_tag_q);
    s = cyc + 2;
    // a close from the main core's record in S, matched in S+4 as split mode reports it
    plan_interval(s - 2, s + 1, 1'b0, k);
    plan_interval(s + 1, s + 4, 1'b0, k);
    write_mode(1'b0, w);
    stg_core_idle = 1'b0;
    tick(idle_after);
    stg_core_idle = 1'b1;
    tick(HMAX + LEN + RMAX + 40);
    check_switch(s, 1'b0, tag0, t);
  endtask

  // A difference reported in split mode is not classified
  task automatic test_split_quiet();
    int w, s, k;
    switch_t t;
    set_delays(2, 2, 2, 2);
    tick(3);
    write_mode(1'b1, w);
    tick(HMAX + LEN + RMAX + 40);
    check_switch(w + 2, 1'b1, int'(target_tag_q), t);
    mark_counters();
    cmp_at.push_back(cyc + 2);
    plan_interval(cyc + 1, cyc + 4, 1'b1, k);
    tick(20);
    expect_counts("split-mode differences", 0, 0, 0);
    if (err_uncorr || err_rollback_start || rbk_busy) fail("a split-mode difference was acted on");
    plan_n = 0;
    write_mode(1'b0, w);
    tick(HMAX + LEN + RMAX + 40);
    check_switch(w + 2, 1'b0, int'(target_tag_q), t);
  endtask

  // A difference at offset from the MODE write's access phase W starts a rollback. With
  // offset 1 the rollback starts in W+2 and wins over the switch, with 0 it starts in W+1,
  // and with a negative offset the write falls into the running rollback. The switch starts
  // in the second cycle after that rollback's resume at the main core's port.
  task automatic test_during_rollback(input int offset);
    int w, w0, rb, r, guard, k;
    switch_t t;
    set_delays(3, 2, 9, 4);
    tick(3);
    mark_counters();
    // A match moves the target first, or the repeated-target rule would apply
    plan_interval(cyc + 1, cyc + 4, 1'b0, k);
    w0 = cyc + 20;
    cmp_at.push_back(w0 + offset);
    while (cyc < w0) tick(1);
    write_mode(1'b1, w);
    rb = -1;
    r  = -1;
    for (int c = w0 + offset; c < cyc; c++) if (rb < 0 && log_rb_start[c]) rb = c;
    guard = 0;
    while (r < 0 && guard < 400) begin
      tick(1);
      if (rb < 0 && log_rb_start[cyc-1]) rb = cyc - 1;
      if (rb >= 0 && log_main_resume_port[cyc-1]) r = cyc - 1;
      guard++;
    end
    tick(HMAX + LEN + RMAX + 40);
    if (rb < 0 || r < 0) begin
      fail("rollback never started or never resumed");
      return;
    end
    for (int c = w; c < r + 2; c++)
      expect_bit("switch start during a rollback", log_sw_start[c], 1'b0, c);
    check_switch(r + 2, 1'b1, int'(target_tag_q), t);
    expect_counts("rollback then switch", 1, 1, 0);
    $display("difference at W %0d: rollback start at W %0d, resume at W %0d, switch start at W %0d",
             offset, rb - w, r - w, t.s - w);
    write_mode(1'b0, w);
    tick(HMAX + LEN + RMAX + 40);
    check_switch(w + 2, 1'b0, int'(target_tag_q), t);
  endtask

  // A requested self-test holds the switch off until the second cycle after its resume
  task automatic test_during_self_test();
    int w, x, r, guard;
    switch_t t;
    set_delays(3, 4, 2, 2);
    tick(3);
    stc_st_halt = 1'b1;
    x = cyc;
    tick(4);
    write_mode(1'b1, w);
    tick(20);
    stc_st_active = 1'b1;
    tick(30);
    stc_st_active = 1'b0;
    stc_st_halt = 1'b0;
    r = -1;
    guard = 0;
    while (r < 0 && guard < 100) begin
      tick(1);
      if (log_main_resume_port[cyc-1]) r = cyc - 1;
      guard++;
    end
    tick(HMAX + LEN + RMAX + 40);
    if (r < 0) begin
      fail("self-test never resumed");
      return;
    end
    for (int c = x; c < r + 2; c++)
      expect_bit("switch start during a self-test", log_sw_start[c], 1'b0, c);
    check_switch(r + 2, 1'b1, int'(target_tag_q), t);
    write_mode(1'b0, w);
    tick(HMAX + LEN + RMAX + 40);
    check_switch(w + 2, 1'b0, int'(target_tag_q), t);
  endtask

  // A requested self-test that waits for the switch back (with_rollback 0) or for a rollback
  // started while the pair is halted for it (with_rollback 1). Its halt reaches the main core's
  // port in R+4 and the checker's in R+6, as for a request whose access phase is R-1, and not
  // after the restore acknowledges, which come late here. A halt acknowledge counts only after
  // that core's restore_ack, and rbk_done follows the last restore acknowledge.
  task automatic test_self_test_after(input bit with_rollback);
    int w, r, rm, rc, done, halted, guard, k;
    string what;
    switch_t t;
    what = with_rollback ? "self-test waiting for a rollback" : "self-test waiting for a switch back";
    set_delays(2, 3, 9, 14);
    tick(3);
    if (with_rollback) begin
      // The rollbacks of earlier cases count towards escalation
      cfg_esc_count = 8'd255;
      // A match moves the target first, or the repeated-target rule would apply
      plan_interval(cyc + 1, cyc + 4, 1'b0, k);
      tick(6);
      stc_st_halt = 1'b1;
      tick(12);
      cmp_at.push_back(cyc + 1);
      mark_counters();
    end else begin
      write_mode(1'b1, w);
      tick(HMAX + LEN + RMAX + 40);
      check_switch(w + 2, 1'b1, int'(target_tag_q), t);
      write_mode(1'b0, w);
    end

    // R, the resume at the main core's port
    r = -1;
    guard = 0;
    while (r < 0 && guard < 600) begin
      tick(1);
      if (log_main_resume_port[cyc-1]) r = cyc - 1;
      guard++;
    end
    if (r < 0) begin
      fail({what, ": no resume"});
      stc_st_halt = 1'b0;
      return;
    end

    // rdd_stc raises the halt of a request in R+2 and holds it until the test ends
    while (cyc < r + 2) tick(1);
    stc_st_halt = 1'b1;
    halted = -1;
    guard = 0;
    while (halted < 0 && guard < HMAX + RMAX + 40) begin
      tick(1);
      if (rbk_halted) halted = cyc;
      guard++;
    end
    tick(5);
    stc_st_halt = 1'b0;
    tick(HMAX + RMAX + 40);
    if (!with_rollback) check_switch(w + 2, 1'b0, int'(target_tag_q), t, -2);
    else expect_counts(what, 1, 1, 0);
    cfg_esc_count = 8'd4;

    rm = -1;
    rc = -1;
    for (int c = r; c < r + RMAX + 8; c++) begin
      if (rm < 0 && log_main_rack[c]) rm = c;
      if (rc < 0 && log_chk_rack[c]) rc = c;
    end
    if (rm < 0 || rc < 0 || halted < 0) begin
      fail({what, ": restore acknowledges or the test's halt never seen"});
      return;
    end
    done = ((rm > rc) ? rm : rc) + 1;
    if (done <= r + 6) fail({what, ": restore acknowledges too early for this check"});
    for (int c = r; c <= r + 8; c++) begin
      expect_bit({what, ": main halt port"}, log_main_halt_port[c], c >= r + 4, c);
      expect_bit({what, ": checker halt port"}, log_chk_halt_port[c], c < r + 2 || c >= r + 6, c);
    end
    for (int c = r; c <= done + 2; c++) begin
      expect_bit({what, ": done"}, log_done[c], c == done, c);
      expect_bit({what, ": busy"}, log_busy[c], c <= done, c);
    end
    if (halted <= done)
      fail($sformatf("%s: halt wait ended in %0d, before the restore acknowledges counted", what,
                     halted));
    $display("%s: R %0d, main halt at R+4, restore acknowledges in R+%0d and R+%0d, halted in R+%0d",
             what, r, rm - r, rc - r, halted - r);
  endtask

  // A second MODE write during a switch: the switch back starts two cycles after the resume
  task automatic test_back_to_back();
    int w, w2;
    switch_t t;
    set_delays(2, 3, 12, 8);
    tick(3);
    write_mode(1'b1, w);
    tick(20);
    write_mode(1'b0, w2);
    tick(2 * (HMAX + LEN + RMAX) + 40);
    check_switch(w + 2, 1'b1, int'(target_tag_q), t, -2);
    check_switch(t.r + 2, 1'b0, int'(target_tag_q), t);
  endtask

  // Uncorrectable during a switch: an output difference after A while the mode is still
  // lockstep, or a double-bit error in the restore
  task automatic test_uncorr(input bit dbe, input bit split);
    int w, s, a, u;
    do_reset();
    set_delays(2, 2, 2, 2);
    if (!split) begin
      write_mode(1'b1, w);
      tick(HMAX + LEN + RMAX + 40);
    end
    vsb_all_drained = dbe;
    write_mode(split, w);
    s = w + 2;
    while (!rbk_discard) tick(1);
    a = cyc - 1;
    if (dbe) begin
      dbe_pair = 7;
    end else begin
      cmp_at.push_back(cyc + 3);
    end
    tick(40);
    vsb_all_drained = 1'b1;
    tick(LEN + RMAX + 40);
    u = -1;
    for (int c = s; c < cyc; c++) if (u < 0 && log_uncorr[c]) u = c;
    if (u < 0) begin
      fail("no uncorrectable");
      return;
    end
    // A double-bit error comes in the restore, after the mode has changed
    for (int c = u; c < cyc - 4; c++) begin
      expect_bit("halt after uncorrectable", log_halt[c], 1'b1, c);
      expect_bit("resume after uncorrectable", log_resume[c], 1'b0, c);
      expect_bit("split after uncorrectable", log_split[c], dbe ? split : !split, c);
      expect_bit("switch done after uncorrectable", log_sw_done[c], 1'b0, c);
      expect_eq("mode_split after uncorrectable", log_mode[c], 2'b10);
      expect_bit("checker halt with the main core's", log_chk_halt_port[c+3], 1'b1, c + 3);
    end
    if (!dbe) expect_eq("uncorrectable record", err_last_info[3:0], RDD_CLS_UNCORR);
    if (dbe)
      expect_eq("double-bit record", err_last_info, info(
                RDD_CLS_UNCORR, RDD_SRC_SECDED_DB, int'(target_tag_q)));
    $display("uncorrectable during a switch to %s (%s) in S+%0d, A S+%0d",
             split ? "split" : "lockstep", dbe ? "double-bit error" : "difference after A", u - s,
             a - s);
    tick(10);
    write_mode(!split, w);
    tick(20);
    for (int c = w; c < cyc - 1; c++)
      expect_bit("switch while uncorrectable", log_sw_start[c], 1'b0, c);
  endtask

  // Late acknowledges: a missing halt acknowledge times out at its deadline, which counts
  // from the cycle halt reaches that core, and in split mode the checker's is the main core's
  task automatic test_halt_timeout(input bit split, input bit chk_late);
    int w, s, tmo;
    do_reset();
    set_delays(2, 2, 2, 2);
    if (!split) begin
      write_mode(1'b1, w);
      tick(HMAX + LEN + RMAX + 40);
    end
    if (chk_late) set_delays(2, -1, 2, 2);
    else set_delays(-1, 2, 2, 2);
    write_mode(split, w);
    s = w + 2;
    tick(HMAX + 20);
    // lockstep checker at S+3, the main core and a split-mode checker at S+1
    tmo = s + HMAX + ((chk_late && split) ? 5 : 3);
    for (int c = s; c < s + HMAX + 20; c++) begin
      expect_bit("halt timeout", log_halt_to[c], c == tmo, c);
      expect_bit("discard", log_discard[c], 1'b0, c);
    end
    if (!err_uncorr) fail("halt timeout not uncorrectable");
  endtask

  // Restore acknowledge deadlines after a switch's resume, counted at each core's port
  task automatic test_restore_timeout(input bit split, input bit chk_late);
    int w, s, r, tmo;
    do_reset();
    set_delays(2, 2, 2, 2);
    if (!split) begin
      write_mode(1'b1, w);
      tick(HMAX + LEN + RMAX + 40);
    end
    if (chk_late) set_delays(2, 2, 2, -1);
    else set_delays(2, 2, -1, 2);
    write_mode(split, w);
    s = w + 2;
    tick(HMAX + LEN + RMAX + 40);
    r = -1;
    for (int c = s; c < cyc; c++) if (log_resume[c]) r = c;
    if (r < 0) begin
      fail("no resume");
      return;
    end
    // resume at the checker's port with the main core's into split, two cycles later into lockstep
    tmo = r + RMAX + ((chk_late && !split) ? 5 : 3);
    for (int c = r; c < r + RMAX + 20; c++)
      expect_bit("restore timeout", log_restore_to[c], c == tmo, c);
  endtask

  // A write error names the core of the store in INFO bits [25:24]
  task automatic test_write_error_core();
    for (int core = 0; core < 2; core++) begin
      vsb_wr_err_addr  = 40'h12_3456_7890 + 40'(core);
      vsb_wr_err_core  = core[0];
      vsb_wr_err_valid = 1'b1;
      tick(1);
      vsb_wr_err_valid = 1'b0;
      vsb_wr_err_core  = 1'b0;
      tick(3);
      expect_eq("write error record", err_last_info, info(RDD_CLS_WRERR, RDD_SRC_WRERR, 0, 2'(core)
                ));
      expect_eq("write error address", err_last_addr, 40'h12_3456_7890 + 40'(core));
    end
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    split_pc = 64'h0000_0000_9000_0000;
    set_delays(3, 3, 3, 3);
    do_reset();

    test_round_trip(1, 1, 1, 1);
    test_round_trip(3, 5, 4, 2);
    test_round_trip(HMAX, 1, 2, RMAX);
    test_round_trip(1, HMAX, RMAX, 1);
    test_round_trip(9, 2, 5, 7);
    test_pending(-3, -2);
    test_pending(-2, 4);
    test_pending(3, 9);
    test_pending_mismatch(-3, 1'b0);
    test_pending_mismatch(-1, 1'b1);
    test_pending_mismatch(0, 1'b0);
    test_pending_mismatch(5, 1'b0);
    test_pending_mismatch(7, 1'b1);
    test_difference_in_s();
    test_drain(1);
    test_drain(17);
    test_outstanding(1, 2, 2);
    test_outstanding(30, 2, 2);
    test_outstanding(3, 20, 1);
    test_outstanding(2, 1, 25);
    test_split_quiet();
    test_during_rollback(1);
    test_during_rollback(0);
    test_during_rollback(-10);
    test_during_self_test();
    test_self_test_after(1'b0);
    test_self_test_after(1'b1);
    test_back_to_back();
    test_write_error_core();
    test_uncorr(1'b0, 1'b1);
    test_uncorr(1'b1, 1'b1);
    test_uncorr(1'b1, 1'b0);
    test_halt_timeout(1'b1, 1'b1);
    test_halt_timeout(1'b1, 1'b0);
    test_halt_timeout(1'b0, 1'b1);
    test_halt_timeout(1'b0, 1'b0);
    test_restore_timeout(1'b1, 1'b1);
    test_restore_timeout(1'b0, 1'b1);
    test_restore_timeout(1'b0, 1'b0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d check errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
