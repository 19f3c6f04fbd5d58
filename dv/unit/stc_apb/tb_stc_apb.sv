// Back-to-back APB transfers to rdd_stc, with the next setup phase right after each access, and the
// registers of split mode against a register model
`timescale 1ns / 1ps
module tb_stc_apb;

  `include "rdd_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  logic [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  logic sig_cmp_valid;
  logic rbk_halted;
  logic wr_err_valid = 1'b0;
  logic [RDD_PADDR_W-1:0] wr_err_addr = '0;

  // Status sources of split mode, and a difference from the cores outside self-test
  logic target = 1'b0;
  logic split_q = 1'b0;
  logic switch_busy = 1'b0;
  logic switch_done = 1'b0;
  logic core_diff = 1'b0;
  wire cfg_split_en;
  wire [RDD_XLEN-1:0] cfg_split_pc;
  wire stc_mode_req;
  wire stc_st_busy;
  wire stc_switch_irq;

  wire [3:0] err_fault_status;
  wire [31:0] err_first_info;
  wire [RDD_PADDR_W-1:0] err_first_addr;
  wire [31:0] err_last_info;
  wire [RDD_PADDR_W-1:0] err_last_addr;
  wire [31:0] err_cnt_rollback;
  wire [31:0] err_cnt_mismatch;
  wire [31:0] err_cnt_after;
  wire [31:0] err_cnt_latent;
  wire [31:0] err_cnt_wrerr;
  wire [31:0] err_cnt_victim;
  wire [31:0] err_cnt_close;
  wire err_uncorr;
  wire err_rollback_start;
  wire err_freeze;
  wire [1:0] fault_recovered;
  wire [1:0] fault_uncorr;
  wire [1:0] fault_latent;
  wire fault_irq;

  wire [10:0] cfg_ivl_len;
  wire [7:0] cfg_reserve;
  wire [15:0] cfg_idle_close;
  wire [7:0] cfg_esc_count;
  wire [31:0] cfg_esc_window;
  wire [3:0] cfg_irq_en;
  wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  wire stc_sig_test;
  wire stc_st_active;
  wire stc_st_halt;
  wire stc_boot_done;
  wire stc_st_miss;
  wire stc_st_end;
  wire [3:0] stc_fault_clear;
  wire stc_st_rollback;

  rdd_stc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_main_out_q({RDD_CMP_GROUPS{1'b0}}),
      .cmp_vote_q(RDD_VOTE_EQUAL),
      .cmp_vote_core_q(RDD_CORE_MAIN),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_valid),
      .sig_cmp_test(sig_cmp_valid),
      .sig_cmp_vote(RDD_VOTE_EQUAL),
      .sig_cmp_vote_core(RDD_CORE_MAIN),
      .ivl_target_recoverable(target),
      .ivl_pending_cnt({RDD_PEND_CNT_W{1'b0}}),
      .rbk_busy(1'b0),
      .rbk_halted(rbk_halted),
      .rbk_split_q(split_q),
      .rbk_switch_busy(switch_busy),
      .rbk_switch_done(switch_done),
      .err_switch_start(1'b0),
      .cfg_split_en(cfg_split_en),
      .cfg_split_pc(cfg_split_pc),
      .stc_mode_req(stc_mode_req),
      .stc_st_busy(stc_st_busy),
      .stc_switch_irq(stc_switch_irq),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .stg_fabric_idle(1'b1),
      .err_fault_status(err_fault_status),
      .err_first_info(err_first_info),
      .err_first_addr(err_first_addr),
      .err_last_info(err_last_info),
      .err_last_addr(err_last_addr),
      .err_cnt_rollback(err_cnt_rollback),
      .err_cnt_mismatch(err_cnt_mismatch),
      .err_cnt_after(err_cnt_after),
      .err_cnt_latent(err_cnt_latent),
      .err_cnt_wrerr(err_cnt_wrerr),
      .err_cnt_victim(err_cnt_victim),
      .err_cnt_close(err_cnt_close),
      .err_cnt_resync(32'd0),
      .err_mask_valid(1'b0),
      .err_mask_core(RDD_CORE_MAIN),
      .cfg_ivl_len(cfg_ivl_len),
      .cfg_reserve(cfg_reserve),
      .cfg_idle_close(cfg_idle_close),
      .cfg_esc_count(cfg_esc_count),
      .cfg_esc_window(cfg_esc_window),
      .cfg_irq_en(cfg_irq_en),
      .stc_cmp_inject(stc_cmp_inject),
      .stc_cmp_inject_core(),
      .stc_sig_test(stc_sig_test),
      .stc_sig_test_core(),
      .stc_st_active(stc_st_active),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .stc_st_miss(stc_st_miss),
      .stc_st_end(stc_st_end),
      .stc_fault_clear(stc_fault_clear),
      .stg_main_valid_r1(2'b00),
      .stg_main_cont_r1(2'b00),
      .ivl_mid_instr(1'b0),
      .stc_ret_hold(),
      .stc_st_rollback(stc_st_rollback)
  );

  // The error unit holds FAULT, whose clear comes from rdd_stc
  rdd_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_mismatch_q(cmp_mismatch_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_valid),
      .sig_cmp_test(sig_cmp_valid),
      .sig_cmp_tag({RDD_TAG_W{1'b0}}),
      .ivl_target_recoverable(1'b0),
      .ivl_target_tag({RDD_TAG_W{1'b0}}),
      .ivl_target_id({RDD_TARGET_ID_W{1'b0}}),
      .ivl_head_valid(1'b0),
      .ivl_head_tag({RDD_TAG_W{1'b0}}),
      .ivl_head_recoverable(1'b0),
      .ivl_head_id({RDD_TARGET_ID_W{1'b0}}),
      .ivl_head_advance(1'b0),
      .ivl_discarded(1'b0),
      .ivl_victim_evt(1'b0),
      .ivl_close_evt(1'b0),
      .rbk_discard(1'b0),
      .rbk_busy(1'b0),
      .rbk_window(1'b0),
      .rbk_halted(rbk_halted),
      .rbk_halt_timeout(1'b0),
      .rbk_restore_timeout(1'b0),
      .rbk_done(1'b0),
      .cps_rd_valid(1'b0),
      .cps_rd_pair({RDD_PAIR_W{1'b0}}),
      .cps_rd_sbe(2'b00),
      .cps_rd_dbe(2'b00),
      .rpl_mismatch(1'b0),
      .vsb_wr_err_valid(wr_err_valid),
      .vsb_wr_err_addr(wr_err_addr),
      .vsb_wr_err_core(1'b0),
      .stc_st_active(stc_st_active),
      .stc_st_miss(stc_st_miss),
      .stc_st_rollback(stc_st_rollback),
      .stc_st_halt(stc_st_halt),
      .stc_st_busy(stc_st_busy),
      .stc_switch_irq(stc_switch_irq),
      .stc_mode_req(1'b0),
      .cfg_split_en(1'b0),
      .stc_fault_clear(stc_fault_clear),
      .cfg_esc_count(cfg_esc_count),
      .cfg_esc_window(cfg_esc_window),
      .cfg_irq_en(cfg_irq_en),
      .rbk_split_q(1'b0),
      .rbk_switch_busy(1'b0),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .err_freeze(err_freeze),
      .err_switch_start(),
      .err_switch_split(),
      .err_fault_status(err_fault_status),
      .err_first_info(err_first_info),
      .err_first_addr(err_first_addr),
      .err_last_info(err_last_info),
      .err_last_addr(err_last_addr),
      .err_cnt_rollback(err_cnt_rollback),
      .err_cnt_mismatch(err_cnt_mismatch),
      .err_cnt_after(err_cnt_after),
      .err_cnt_latent(err_cnt_latent),
      .err_cnt_wrerr(err_cnt_wrerr),
      .err_cnt_victim(err_cnt_victim),
      .err_cnt_close(err_cnt_close),
      .fault_recovered(fault_recovered),
      .fault_uncorr(fault_uncorr),
      .fault_latent(fault_latent),
      .fault_irq(fault_irq)
  );

  int errors = 0;

  task automatic fail(input string reason);
    errors++;
    $display("ERROR %0t: %s", $time, reason);
  endtask

  // Detectors that always work, and a halt acknowledged a few cycles after the request
  logic [RDD_CMP_GROUPS-1:0] inject_d1;
  logic [7:0] sig_history;
  int halt_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_d1 <= '0;
      cmp_mismatch_q <= '0;
      sig_history <= '0;
      halt_count <= 0;
      rbk_halted <= 1'b0;
    end else begin
      inject_d1 <= stc_cmp_inject;
      cmp_mismatch_q <= inject_d1 | {RDD_CMP_GROUPS{core_diff}};
      sig_history <= {sig_history[6:0], stc_sig_test};
      halt_count <= stc_st_halt ? halt_count + 1 : 0;
      rbk_halted <= stc_st_halt && (halt_count >= 4);
    end
  end

  assign sig_cmp_valid = sig_history[RDD_SIG_TEST_LAT-1];

  // APB host. A transfer starts with its setup phase in the cycle after the
  // previous access, so psel never drops between transfers of one burst.
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } xfer_t;

  typedef struct {
    logic [31:0] rdata;
    bit err;
  } result_t;

  task automatic burst(input xfer_t xfers[$], output result_t results[$]);
    results.delete();
    foreach (xfers[i]) begin
      result_t res;
      int waits = 0;
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = xfers[i].write;
      paddr = xfers[i].addr;
      pwdata = xfers[i].data;
      pstrb = xfers[i].write ? xfers[i].strb : 4'h0;
      @(negedge clk);
      penable = 1'b1;
      #1;
      while (!pready) begin
        @(negedge clk);
        #1;
        if (++waits > 4) fail("pready never rose");
      end
      if (waits != 0) fail($sformatf("transfer %0d took %0d wait states", i, waits));
      res.rdata = prdata;
      res.err   = pslverr;
      results.push_back(res);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  function automatic xfer_t wr(input logic [11:0] addr, input logic [31:0] data);
    return '{1'b1, addr, data, 4'hF};
  endfunction

  function automatic xfer_t wrs(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb);
    return '{1'b1, addr, data, strb};
  endfunction

  function automatic xfer_t rd(input logic [11:0] addr);
    return '{1'b0, addr, 32'h0, 4'h0};
  endfunction

  task automatic expect_ok(input result_t res, input string what);
    if (res.err) fail($sformatf("%s: PSLVERR", what));
  endtask

  task automatic expect_err(input result_t res, input string what);
    if (!res.err) fail($sformatf("%s: accepted, expected PSLVERR", what));
  endtask

  task automatic expect_read(input result_t res, input logic [31:0] mask, input logic [31:0] value,
                             input string what);
    if (res.err) fail($sformatf("%s: PSLVERR", what));
    else if ((res.rdata & mask) !== value)
      fail($sformatf("%s: read %08h, expected %08h under mask %08h", what, res.rdata, value, mask));
  endtask

  task automatic wait_idle(input int limit);
    int cycles = 0;
    while (stc_st_halt || stc_st_active || !stc_boot_done) begin
      @(negedge clk);
      if (++cycles > limit) begin
        fail("self-test did not finish");
        break;
      end
    end
    repeat (2) @(negedge clk);
  endtask

  xfer_t xfers[$];
  result_t results[$];

  // Register model of split mode
  // Written from the register table and the sections on split mode: what each transfer returns
  // and how it changes the registers, for the status sources as they stand in its setup phase.
  // FAULT bits 3:0, the records and the counters of rdd_err stay zero in the phases that use it.
  logic [31:0] m_ivl_len;
  logic [31:0] m_reserve;
  logic [31:0] m_idle_close;
  logic [31:0] m_esc_count;
  logic [31:0] m_esc_window;
  logic [31:0] m_irq_en;
  bit m_lock;
  bit m_split_en;
  logic [31:0] m_pc_lo;
  logic [31:0] m_pc_hi;
  bit m_mode;
  bit m_switch_done;
  logic [31:0] m_cnt_switch;
  int n_model_xfers;
  int n_model_errors;
  int n_mode_split;
  int n_test_refused;

  task automatic model_reset();
    m_ivl_len = RDD_IVL_LEN_RESET;
    m_reserve = RDD_RESERVE_RESET;
    m_idle_close = RDD_IDLE_CLOSE_RESET;
    m_esc_count = RDD_ESC_COUNT_RESET;
    m_esc_window = RDD_ESC_WINDOW_RESET;
    m_irq_en = 32'hF;
    m_lock = 0;
    m_split_en = 0;
    m_pc_lo = 0;
    m_pc_hi = 0;
    m_mode = 0;
    m_switch_done = 0;
    m_cnt_switch = 0;
  endtask

  // Expected response of one transfer, and the model update of an accepted write
  task automatic model_xfer(input xfer_t x, output bit exp_err, output logic [31:0] exp_data,
                            output logic [31:0] exp_mask);
    bit full = (x.strb == 4'hF);
    bit config_reg = 0;
    bit in_range = 1;
    bit known = 1;
    bit read_only = 0;
    exp_data = 0;
    exp_mask = 32'hFFFF_FFFF;
    case (x.addr)
      RDD_REG_ID: begin
        read_only = 1;
        exp_data  = RDD_ID_VALUE;
      end
      RDD_REG_CTRL: exp_data = {30'd0, m_lock, 1'b0};
      RDD_REG_IVL_LEN: begin
        config_reg = 1;
        in_range   = x.data >= RDD_IVL_LEN_MIN && x.data <= RDD_IVL_LEN_MAX;
        exp_data   = m_ivl_len;
      end
      RDD_REG_RESERVE: begin
        config_reg = 1;
        in_range   = x.data <= RDD_RESERVE_MAX;
        exp_data   = m_reserve;
      end
      RDD_REG_IDLE_CLOSE: begin
        config_reg = 1;
        in_range   = x.data >= 1 && x.data <= 32'hFFFF;
        exp_data   = m_idle_close;
      end
      RDD_REG_ESC_COUNT: begin
        config_reg = 1;
        in_range   = x.data >= 1 && x.data <= 32'hFF;
        exp_data   = m_esc_count;
      end
      RDD_REG_ESC_WINDOW: begin
        config_reg = 1;
        in_range   = x.data >= 1;
        exp_data   = m_esc_window;
      end
      RDD_REG_IRQ_EN: begin
        config_reg = 1;
        in_range   = x.data <= 32'h1F;
        exp_data   = m_irq_en;
      end
      RDD_REG_STATUS: begin
        read_only = 1;
        // running, self-test active, done and passed follow the self-test sequencer
        exp_mask = ~32'h0000_0605;
        exp_data[1] = switch_busy;
        exp_data[3] = err_uncorr;
        exp_data[4] = target;
        exp_data[8] = 1'b1;
        exp_data[11] = m_lock;
        exp_data[12] = split_q;
        exp_data[13] = ((m_mode != split_q) || switch_busy) && !err_uncorr;
      end
      RDD_REG_FAULT: exp_data = {27'd0, m_switch_done, 4'd0};
      RDD_REG_ST_RESULT: begin
        read_only = 1;
        exp_data  = 32'h17F;
      end
      RDD_REG_FIRST_INFO, RDD_REG_FIRST_ADDR_LO, RDD_REG_FIRST_ADDR_HI, RDD_REG_LAST_INFO,
          RDD_REG_LAST_ADDR_LO, RDD_REG_LAST_ADDR_HI, RDD_REG_CNT_ROLLBACK, RDD_REG_CNT_MISMATCH,
          RDD_REG_CNT_AFTER, RDD_REG_CNT_LATENT, RDD_REG_CNT_WRERR, RDD_REG_CNT_VICTIM,
          RDD_REG_CNT_CLOSE:
      read_only = 1;
      RDD_REG_SPLIT_CFG: begin
        config_reg = 1;
        in_range   = x.data == 0 || (x.data == 1 && RDD_CORES == 2);
        exp_data   = m_split_en;
      end
      RDD_REG_SPLIT_PC_LO: begin
        config_reg = 1;
        in_range   = !x.data[0];
        exp_data   = m_pc_lo;
      end
      RDD_REG_SPLIT_PC_HI: begin
        config_reg = 1;
        exp_data   = m_pc_hi;
      end
      RDD_REG_MODE: exp_data = m_mode;
      RDD_REG_CNT_SWITCH: begin
        read_only = 1;
        exp_data  = m_cnt_switch;
      end
      default: known = 0;
    endcase

    if (!known) exp_err = 1;
    else if (!x.write) exp_err = 0;
    else if (read_only || !full) exp_err = 1;
    else if (config_reg) exp_err = m_lock || !in_range;
    else if (x.addr == RDD_REG_CTRL) exp_err = (m_lock && x.data[1]) || (m_mode && x.data[0]);
    else if (x.addr == RDD_REG_MODE)
      exp_err = x.data[0] && (RDD_CORES != 2 || !m_split_en || !target);
    else exp_err = 0;
    if (x.write || exp_err) begin
      exp_data = 0;
      exp_mask = x.write ? 32'hFFFF_FFFF : 32'h0;
    end

    n_model_xfers++;
    if (exp_err) n_model_errors++;
    if (x.write && x.addr == RDD_REG_CTRL && x.data[0] && m_mode && full && !(m_lock && x.data[1]))
      n_test_refused++;
    if (x.write && !exp_err) begin
      case (x.addr)
        RDD_REG_CTRL: if (x.data[1]) m_lock = 1;
        RDD_REG_IVL_LEN: m_ivl_len = x.data;
        RDD_REG_RESERVE: m_reserve = x.data;
        RDD_REG_IDLE_CLOSE: m_idle_close = x.data;
        RDD_REG_ESC_COUNT: m_esc_count = x.data;
        RDD_REG_ESC_WINDOW: m_esc_window = x.data;
        RDD_REG_IRQ_EN: m_irq_en = x.data;
        RDD_REG_FAULT: if (x.data[4]) m_switch_done = 0;
        RDD_REG_SPLIT_CFG: m_split_en = x.data[0];
        RDD_REG_SPLIT_PC_LO: m_pc_lo = x.data;
        RDD_REG_SPLIT_PC_HI: m_pc_hi = x.data;
        RDD_REG_MODE: begin
          if (!err_uncorr) m_mode = x.data[0];
          if (x.data[0] && !err_uncorr) n_mode_split++;
        end
        default: ;
      endcase
    end
  endtask

  // A burst against the model, then the outputs that follow the registers
  task automatic model_burst(input xfer_t xs[$], input string what);
    bit exp_err[$];
    logic [31:0] exp_data[$];
    logic [31:0] exp_mask[$];
    result_t res[$];
    foreach (xs[i]) begin
      bit e;
      logic [31:0] d;
      logic [31:0] m;
      model_xfer(xs[i], e, d, m);
      exp_err.push_back(e);
      exp_data.push_back(d);
      exp_mask.push_back(m);
    end
    burst(xs, res);
    foreach (xs[i]) begin
      if (res[i].err != exp_err[i])
        fail($sformatf(
             "%s: %s %03h = %08h strobe %h: PSLVERR %0b, model %0b",
             what,
             xs[i].write ? "write" : "read",
             xs[i].addr,
             xs[i].data,
             xs[i].strb,
             res[i].err,
             exp_err[i]
             ));
      else if ((res[i].rdata & exp_mask[i]) !== (exp_data[i] & exp_mask[i]))
        fail($sformatf(
             "%s: %s %03h read %08h, model %08h under mask %08h",
             what,
             xs[i].write ? "write" : "read",
             xs[i].addr,
             res[i].rdata,
             exp_data[i],
             exp_mask[i]
             ));
    end
    if (cfg_ivl_len != m_ivl_len[10:0] || cfg_reserve != m_reserve[7:0] ||
        cfg_idle_close != m_idle_close[15:0] || cfg_esc_count != m_esc_count[7:0] ||
        cfg_esc_window != m_esc_window || cfg_irq_en != m_irq_en[3:0])
      fail($sformatf("%s: configuration outputs differ from the model", what));
    if (cfg_split_en != m_split_en || cfg_split_pc != {m_pc_hi, m_pc_lo} || stc_mode_req != m_mode)
      fail($sformatf(
           "%s: split outputs %0b %h %0b, model %0b %h %0b",
           what,
           cfg_split_en,
           cfg_split_pc,
           stc_mode_req,
           m_split_en,
           {
             m_pc_hi, m_pc_lo
           },
           m_mode
           ));
    @(negedge clk);
    if (stc_switch_irq != (m_switch_done && m_irq_en[4]))
      fail($sformatf(
           "%s: switch-done interrupt %0b, model %0b",
           what,
           stc_switch_irq,
           m_switch_done && m_irq_en[4]
           ));
  endtask

  task automatic pulse_switch_done(input int delay);
    repeat (delay) @(negedge clk);
    switch_done = 1'b1;
    @(negedge clk);
    switch_done = 1'b0;
  endtask

  // One random transfer over the whole map, values near the edges of each range
  localparam logic [11:0] MAP[31] = '{
      RDD_REG_ID,
      RDD_REG_CTRL,
      RDD_REG_CTRL,
      RDD_REG_CTRL,
      RDD_REG_IVL_LEN,
      RDD_REG_RESERVE,
      RDD_REG_IDLE_CLOSE,
      RDD_REG_ESC_COUNT,
      RDD_REG_ESC_WINDOW,
      RDD_REG_IRQ_EN,
      RDD_REG_STATUS,
      RDD_REG_FAULT,
      RDD_REG_ST_RESULT,
      RDD_REG_FIRST_INFO,
      RDD_REG_LAST_ADDR_HI,
      RDD_REG_CNT_CLOSE,
      RDD_REG_CNT_RESYNC,
      RDD_REG_CORES,
      RDD_REG_ST_VOTE,
      RDD_REG_SPLIT_CFG,
      RDD_REG_SPLIT_PC_LO,
      RDD_REG_SPLIT_PC_HI,
      RDD_REG_MODE,
      RDD_REG_MODE,
      RDD_REG_MODE,
      RDD_REG_CNT_SWITCH,
      RDD_REG_SPLIT_CFG,
      12'h08C,
      12'h07A,
      12'h02C,
      12'hFFC
  };

  function automatic xfer_t random_xfer(input bit allow_lock, input bit allow_test);
    xfer_t x;
    x.addr  = MAP[$urandom%$size(MAP)];
    x.write = ($urandom % 100) < 55;
    x.strb  = x.write ? ((($urandom % 10) == 0) ? 4'($urandom) : 4'hF) : 4'h0;
    case ($urandom % 8)
      0: x.data = $urandom;
      1: x.data = $urandom % 2;
      2: x.data = 32'h1 << ($urandom % 32);
      3: x.data = $urandom % 40;
      4: x.data = 32'hFFFF_FFFF;
      5: x.data = {$urandom, 1'b0};
      default: x.data = $urandom % 4;
    endcase
    if (x.addr == RDD_REG_CTRL) begin
      if (!allow_lock) x.data[1] = 1'b0;
      if (!allow_test) x.data[0] = 1'b0;
    end
    return x;
  endfunction

  // Write-error offsets from the clear's access phase
  localparam int SWEEP_FIRST = -6;
  localparam int SWEEP = 10;
  localparam int SWEEP_LEAD = 4;

  task automatic pulse_write_error(input int delay);
    repeat (delay) @(negedge clk);
    wr_err_valid = 1'b1;
    wr_err_addr  = 40'h00_8000_1240;
    @(negedge clk);
    wr_err_valid = 1'b0;
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_idle(200);

    // A configuration write is seen by the read right behind it
    $display("[%0t] configuration write, then read", $time);
    xfers = '{
        wr(RDD_REG_IVL_LEN, 32'd100),
        rd(RDD_REG_IVL_LEN),
        wr(RDD_REG_RESERVE, 32'd81),
        rd(RDD_REG_RESERVE),
        wr(RDD_REG_IRQ_EN, 32'h5),
        rd(RDD_REG_IRQ_EN),
        wr(RDD_REG_IDLE_CLOSE, 32'h0),
        rd(RDD_REG_IDLE_CLOSE)
    };
    burst(xfers, results);
    expect_ok(results[0], "IVL_LEN write");
    expect_read(results[1], 32'hFFFF_FFFF, 32'd100, "IVL_LEN read after its write");
    expect_err(results[2], "RESERVE write of 81");
    expect_read(results[3], 32'hFFFF_FFFF, RDD_RESERVE_RESET, "RESERVE after a refused write");
    expect_ok(results[4], "IRQ_EN write");
    expect_read(results[5], 32'hFFFF_FFFF, 32'h5, "IRQ_EN read after its write");
    expect_err(results[6], "IDLE_CLOSE write of 0");
    expect_read(results[7], 32'hFFFF_FFFF, RDD_IDLE_CLOSE_RESET,
                "IDLE_CLOSE after a refused write");

    // A self-test request is visible in STATUS bit 2 from the next transfer on, and bit 0 falls
    // with the halt two cycles later
    $display("[%0t] self-test request, then STATUS", $time);
    xfers = '{wr(RDD_REG_CTRL, 32'h1), rd(RDD_REG_STATUS), rd(RDD_REG_STATUS)};
    burst(xfers, results);
    expect_ok(results[0], "self-test request");
    expect_read(results[1], 32'h4, 32'h4, "STATUS right after the self-test request");
    expect_read(results[2], 32'h5, 32'h4, "STATUS two transfers after the self-test request");
    wait_idle(300);

    // Lock, then writes in the very next transfers
    $display("[%0t] lock, then writes", $time);
    xfers = '{
        wr(RDD_REG_CTRL, 32'h2),
        wr(RDD_REG_IVL_LEN, 32'd64),
        rd(RDD_REG_IVL_LEN),
        rd(RDD_REG_STATUS),
        rd(RDD_REG_CTRL),
        wr(RDD_REG_CTRL, 32'hFFFF_FFFC),
        wr(RDD_REG_CTRL, 32'h2),
        wr(RDD_REG_CTRL, 32'h3),
        wr(RDD_REG_FAULT, 32'hF),
        rd(RDD_REG_CTRL)
    };
    burst(xfers, results);
    expect_ok(results[0], "lock write");
    expect_err(results[1], "IVL_LEN write right after the lock");
    expect_read(results[2], 32'hFFFF_FFFF, 32'd100, "IVL_LEN after the refused write");
    expect_read(results[3], 32'h800, 32'h800, "STATUS lock bit right after the lock");
    expect_read(results[4], 32'hFFFF_FFFF, 32'h2, "CTRL right after the lock");
    expect_ok(results[5], "CTRL write of reserved bits only, after the lock");
    expect_err(results[6], "CTRL lock bit written again");
    expect_err(results[7], "CTRL lock bit with a self-test request");
    expect_ok(results[8], "FAULT clear after the lock");
    expect_read(results[9], 32'hFFFF_FFFF, 32'h2, "CTRL after the refused writes");
    repeat (4) @(negedge clk);
    if (stc_st_halt || stc_st_active) fail("a refused or reserved-bit write started a self-test");

    // A self-test request stays allowed under the lock
    $display("[%0t] self-test request under the lock", $time);
    xfers = '{wr(RDD_REG_CTRL, 32'h1), rd(RDD_REG_STATUS)};
    burst(xfers, results);
    expect_ok(results[0], "self-test request under the lock");
    expect_read(results[1], 32'h4, 32'h4, "STATUS right after the request under the lock");
    wait_idle(300);
    if (cfg_ivl_len != 11'd100 || cfg_reserve != RDD_RESERVE_RESET[7:0] || cfg_irq_en != 4'h5)
      fail("configuration outputs changed under the lock");

    // A write error sets FAULT bit 3, and a W1C write clears it for the read right behind it
    $display("[%0t] write error, then FAULT clear and read", $time);
    @(negedge clk);
    wr_err_valid = 1'b1;
    wr_err_addr  = 40'h00_8000_1230;
    @(negedge clk);
    wr_err_valid = 1'b0;
    repeat (4) @(negedge clk);
    xfers = '{rd(RDD_REG_FAULT), wr(RDD_REG_FAULT, 32'h8), rd(RDD_REG_FAULT), rd(RDD_REG_FAULT)};
    burst(xfers, results);
    expect_read(results[0], 32'hF, 32'h8, "FAULT after a write error");
    expect_ok(results[1], "FAULT clear");
    expect_read(results[2], 32'hF, 32'h0, "FAULT right after its clear");
    expect_read(results[3], 32'hF, 32'h0, "FAULT two transfers after its clear");
    if (err_uncorr || err_fault_status[2:0] != 3'b000)
      fail("a self-test or the write error raised another fault");

    // A write error swept across the clear. Early ones are cleared, later ones stay set, and the
    // first one kept must already show in the read right behind the clear (a set on the clear's
    // own edge wins).
    $display("[%0t] write error swept across a FAULT clear", $time);
    begin
      bit right_after[SWEEP];
      bit kept[SWEEP];
      int first_kept = -1;
      for (int k = 0; k < SWEEP; k++) begin
        pulse_write_error(0);
        repeat (6) @(negedge clk);
        xfers = '{wr(RDD_REG_FAULT, 32'h8), rd(RDD_REG_FAULT), rd(RDD_REG_FAULT)};
        // The burst's access phase starts SWEEP_LEAD + 2 negedges after the fork
        fork
          begin
            repeat (SWEEP_LEAD) @(negedge clk);
            burst(xfers, results);
          end
          pulse_write_error(SWEEP_LEAD + 2 + k + SWEEP_FIRST);
        join
        repeat (6) @(negedge clk);
        right_after[k] = results[1].rdata[3];
        xfers = '{rd(RDD_REG_FAULT)};
        burst(xfers, results);
        kept[k] = results[0].rdata[3];
        if (kept[k] && first_kept < 0) first_kept = k;
        $display(
            "  error pulse %0d cycles after the access phase: read behind the clear %0b, later %0b",
            k + SWEEP_FIRST, right_after[k], kept[k]);
      end
      if (first_kept <= 0) fail("no write error in the sweep was cleared");
      for (int k = 0; k < SWEEP; k++) begin
        if (first_kept >= 0 && kept[k] != (k >= first_kept))
          fail($sformatf("write error %0d cycles from the clear kept %0b", k + SWEEP_FIRST, kept[k]
               ));
        if (first_kept >= 0 && k < first_kept && right_after[k])
          fail($sformatf(
               "cleared write error %0d cycles from the clear still read behind it", k + SWEEP_FIRST
               ));
      end
      if (first_kept >= 0 && !right_after[first_kept])
        fail("the write error set on the edge of the clear did not show in the read behind it");
      xfers = '{wr(RDD_REG_FAULT, 32'h8)};
      burst(xfers, results);
    end


    // Split mode, from a fresh reset
    $display("[%0t] split-mode registers after reset", $time);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_idle(200);
    model_reset();
    n_model_xfers = 0;
    n_model_errors = 0;
    n_mode_split = 0;
    n_test_refused = 0;
    xfers = '{
        rd(RDD_REG_SPLIT_CFG),
        rd(RDD_REG_SPLIT_PC_LO),
        rd(RDD_REG_SPLIT_PC_HI),
        rd(RDD_REG_MODE),
        rd(RDD_REG_CNT_SWITCH),
        rd(RDD_REG_IRQ_EN),
        rd(RDD_REG_FAULT),
        rd(RDD_REG_STATUS)
    };
    model_burst(xfers, "reset values");

    // Range, strobe and read-only cases of every new register
    $display("[%0t] split-mode register writes", $time);
    xfers = '{
        wr(RDD_REG_SPLIT_CFG, 32'h2),
        wr(RDD_REG_SPLIT_CFG, 32'hFFFF_FFFF),
        wr(RDD_REG_SPLIT_CFG, 32'h8000_0001),
        wrs(RDD_REG_SPLIT_CFG, 32'h1, 4'h1),
        rd(RDD_REG_SPLIT_CFG),
        wr(RDD_REG_SPLIT_PC_LO, 32'h8000_1001),
        wr(RDD_REG_SPLIT_PC_LO, 32'h8000_1000),
        rd(RDD_REG_SPLIT_PC_LO),
        wrs(RDD_REG_SPLIT_PC_HI, 32'h1234_5678, 4'h7),
        wr(RDD_REG_SPLIT_PC_HI, 32'hDEAD_BEEF),
        rd(RDD_REG_SPLIT_PC_HI),
        wr(RDD_REG_CNT_SWITCH, 32'h0),
        wr(RDD_REG_IRQ_EN, 32'h20),
        wr(RDD_REG_IRQ_EN, 32'h1F),
        rd(RDD_REG_IRQ_EN),
        wrs(RDD_REG_MODE, 32'h0, 4'hE),
        rd(12'h08C),
        wr(12'h08C, 32'h0)
    };
    model_burst(xfers, "split registers");

    // MODE: a write of 1 needs the enable and a target, a write of 0 always passes
    $display("[%0t] MODE requests", $time);
    xfers = '{wr(RDD_REG_MODE, 32'h1), wr(RDD_REG_MODE, 32'h0), rd(RDD_REG_MODE)};
    model_burst(xfers, "MODE without enable or target");
    target = 1'b1;
    xfers  = '{wr(RDD_REG_MODE, 32'h1), rd(RDD_REG_MODE), rd(RDD_REG_STATUS)};
    model_burst(xfers, "MODE with a target but no enable");
    target = 1'b0;
    xfers  = '{wr(RDD_REG_SPLIT_CFG, 32'h1), wr(RDD_REG_MODE, 32'h1), rd(RDD_REG_MODE)};
    model_burst(xfers, "MODE with the enable but no target");
    target = 1'b1;
    xfers = '{
        wr(RDD_REG_MODE, 32'h1),
        rd(RDD_REG_STATUS),
        rd(RDD_REG_MODE),
        wr(RDD_REG_CTRL, 32'h1),
        wr(RDD_REG_CTRL, 32'h0),
        rd(RDD_REG_STATUS),
        wr(RDD_REG_MODE, 32'hFFFF_FFFE),
        rd(RDD_REG_STATUS),
        wr(RDD_REG_CTRL, 32'h1),
        wr(RDD_REG_MODE, 32'hFFFF_FFFF),
        rd(RDD_REG_MODE)
    };
    model_burst(xfers, "MODE requests and the self-test beside them");
    if (n_mode_split != 2 || n_test_refused != 1) fail("MODE requests miscounted");
    wait_idle(300);

    // STATUS bit 13 follows the requested mode against the mode, and a running switch
    $display("[%0t] STATUS bits 12 and 13", $time);
    @(negedge clk);
    split_q = 1'b1;
    xfers   = '{rd(RDD_REG_STATUS), wr(RDD_REG_MODE, 32'h0), rd(RDD_REG_STATUS)};
    model_burst(xfers, "STATUS in split mode");
    switch_busy = 1'b1;
    xfers = '{rd(RDD_REG_STATUS), wr(RDD_REG_MODE, 32'h1), rd(RDD_REG_STATUS)};
    model_burst(xfers, "STATUS during a switch");
    @(negedge clk);
    split_q = 1'b0;
    xfers   = '{rd(RDD_REG_STATUS)};
    model_burst(xfers, "STATUS after the mode change");
    @(negedge clk);
    switch_busy = 1'b0;
    xfers = '{rd(RDD_REG_STATUS), wr(RDD_REG_MODE, 32'h0), rd(RDD_REG_STATUS)};
    model_burst(xfers, "STATUS after the switch");

    // Switch done: FAULT bit 4, CNT_SWITCH and the interrupt
    $display("[%0t] switch done", $time);
    repeat (3) begin
      pulse_switch_done(1);
      m_switch_done = 1;
      m_cnt_switch++;
    end
    xfers = '{
        rd(RDD_REG_FAULT),
        rd(RDD_REG_CNT_SWITCH),
        wr(RDD_REG_FAULT, 32'hF),
        rd(RDD_REG_FAULT)
    };
    model_burst(xfers, "switch done, clear of other bits");
    xfers = '{wr(RDD_REG_FAULT, 32'h10), rd(RDD_REG_FAULT), rd(RDD_REG_CNT_SWITCH)};
    model_burst(xfers, "switch done cleared");
    xfers = '{wr(RDD_REG_IRQ_EN, 32'h10)};
    model_burst(xfers, "switch interrupt enabled");
    pulse_switch_done(2);
    m_switch_done = 1;
    m_cnt_switch++;
    xfers = '{rd(RDD_REG_FAULT)};
    model_burst(xfers, "switch interrupt raised");
    if (!stc_switch_irq) fail("switch-done interrupt low with its enable set");
    if (!fault_irq) fail("fault_irq low with switch done set and enabled");
    xfers = '{wr(RDD_REG_IRQ_EN, 32'h0F), wr(RDD_REG_FAULT, 32'h10)};
    model_burst(xfers, "switch interrupt off");


    // Random transfers against the model, with the status sources changing between bursts
    $display("[%0t] random transfers against the model", $time);
    for (int n = 0; n < 600; n++) begin
      xfer_t xs[$];
      xs.delete();
      for (int k = $urandom % 4; k >= 0; k--) xs.push_back(random_xfer(0, ($urandom % 3) == 0));
      model_burst(xs, $sformatf("random burst %0d", n));
      if (($urandom % 8) == 0) target = ~target;
      if (!stc_st_halt && !stc_st_active && ($urandom % 10) == 0) split_q = ~split_q;
      if (!stc_st_halt && !stc_st_active && ($urandom % 12) == 0) switch_busy = ~switch_busy;
      if (($urandom % 15) == 0) begin
        pulse_switch_done(0);
        m_switch_done = 1;
        if (m_cnt_switch != 32'hFFFF_FFFF) m_cnt_switch++;
      end
    end
    @(negedge clk);
    split_q = 1'b0;
    switch_busy = 1'b0;
    wait_idle(2000);
    $display("  %0d transfers, %0d PSLVERR, %0d split requests, %0d self-tests refused",
             n_model_xfers, n_model_errors, n_mode_split, n_test_refused);
    if (n_mode_split < 10 || n_test_refused < 4) fail("random transfers missed a MODE case");

    // Lock: the configuration registers of split mode are locked, MODE stays writable
    $display("[%0t] lock", $time);
    xfers = '{
        wr(RDD_REG_SPLIT_CFG, 32'h1),
        wr(RDD_REG_SPLIT_PC_LO, 32'h4000),
        wr(RDD_REG_SPLIT_PC_HI, 32'h1),
        wr(RDD_REG_IRQ_EN, 32'h1F),
        wr(RDD_REG_MODE, 32'h0)
    };
    model_burst(xfers, "configuration before the lock");
    target = 1'b1;
    xfers = '{
        wr(RDD_REG_CTRL, 32'h2),
        wr(RDD_REG_SPLIT_CFG, 32'h0),
        wr(RDD_REG_SPLIT_PC_LO, 32'h8000),
        wr(RDD_REG_SPLIT_PC_HI, 32'h2),
        wr(RDD_REG_IRQ_EN, 32'h0),
        rd(RDD_REG_SPLIT_CFG),
        rd(RDD_REG_SPLIT_PC_LO),
        rd(RDD_REG_SPLIT_PC_HI),
        wr(RDD_REG_MODE, 32'h1),
        rd(RDD_REG_MODE),
        wr(RDD_REG_CTRL, 32'h1),
        wr(RDD_REG_CTRL, 32'h3),
        wr(RDD_REG_MODE, 32'h0),
        wr(RDD_REG_CTRL, 32'h1)
    };
    model_burst(xfers, "under the lock");
    wait_idle(300);
    for (int n = 0; n < 200; n++) begin
      xfer_t xs[$];
      xs.delete();
      for (int k = $urandom % 4; k >= 0; k--) xs.push_back(random_xfer(1, ($urandom % 3) == 0));
      model_burst(xs, $sformatf("random burst %0d under the lock", n));
      if (($urandom % 8) == 0) target = ~target;
    end
    wait_idle(2000);

    // Switch done swept across a FAULT clear. The bit is set on the edge that ends the pulse
    // cycle, so a pulse in the clear's access phase is kept and shows in the read behind the clear.
    $display("[%0t] switch done swept across a FAULT clear", $time);
    for (int k = 0; k < SWEEP; k++) begin
      int offset = k + SWEEP_FIRST;
      pulse_switch_done(0);
      m_cnt_switch += 2;
      repeat (4) @(negedge clk);
      xfers = '{wr(RDD_REG_FAULT, 32'h10), rd(RDD_REG_FAULT), rd(RDD_REG_FAULT)};
      fork
        begin
          repeat (SWEEP_LEAD) @(negedge clk);
          burst(xfers, results);
        end
        pulse_switch_done(SWEEP_LEAD + 2 + offset);
      join
      repeat (6) @(negedge clk);
      if (results[1].rdata[4] != (offset == 0))
        fail($sformatf(
             "switch done %0d cycles from the clear: read behind the clear %0b",
             offset,
             results[1].rdata[4]
             ));
      xfers = '{rd(RDD_REG_FAULT)};
      burst(xfers, results);
      if (results[0].rdata[4] != (offset >= 0))
        fail($sformatf(
             "switch done %0d cycles from the clear: kept %0b", offset, results[0].rdata[4]));
    end
    xfers = '{wr(RDD_REG_FAULT, 32'h10)};
    burst(xfers, results);
    m_switch_done = 0;
    xfers = '{rd(RDD_REG_CNT_SWITCH), rd(RDD_REG_FAULT)};
    model_burst(xfers, "CNT_SWITCH after the sweep");

    // Uncorrectable: MODE writes are accepted and change nothing, STATUS bit 13 falls, and the
    // refusals of a write of 1 still hold
    $display("[%0t] MODE while uncorrectable", $time);
    xfers = '{wr(RDD_REG_MODE, 32'h1), rd(RDD_REG_STATUS)};
    model_burst(xfers, "split request before the fault");
    @(negedge clk);
    core_diff = 1'b1;
    @(negedge clk);
    core_diff = 1'b0;
    repeat (4) @(negedge clk);
    if (!err_uncorr) fail("a difference without a target left the pair correctable");
    xfers = '{
        rd(RDD_REG_STATUS),
        wr(RDD_REG_MODE, 32'h0),
        rd(RDD_REG_MODE),
        wr(RDD_REG_MODE, 32'h1),
        rd(RDD_REG_MODE),
        rd(RDD_REG_STATUS)
    };
    model_burst(xfers, "MODE while uncorrectable");
    target = 1'b0;
    xfers  = '{wr(RDD_REG_MODE, 32'h1), wr(RDD_REG_MODE, 32'h0), rd(RDD_REG_MODE)};
    model_burst(xfers, "MODE while uncorrectable without a target");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
