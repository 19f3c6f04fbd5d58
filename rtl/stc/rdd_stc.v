// Self-test and APB4 register file
module rdd_stc (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    cmp_mismatch_q,
    cmp_main_out_q,
    cmp_vote_q,
    cmp_vote_core_q,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    sig_cmp_vote,
    sig_cmp_vote_core,
    ivl_target_recoverable,
    ivl_pending_cnt,
    rbk_busy,
    rbk_halted,
    rbk_split_q,
    rbk_switch_busy,
    rbk_switch_done,
    err_rollback_start,
    err_uncorr,
    err_switch_start,
    stg_fabric_idle,
    err_fault_status,
    err_first_info,
    err_first_addr,
    err_last_info,
    err_last_addr,
    err_cnt_rollback,
    err_cnt_mismatch,
    err_cnt_after,
    err_cnt_latent,
    err_cnt_wrerr,
    err_cnt_victim,
    err_cnt_close,
    err_cnt_resync,
    err_mask_valid,
    stg_main_valid_r1,
    stg_main_cont_r1,
    ivl_mid_instr,
    err_mask_core,
    cfg_ivl_len,
    cfg_reserve,
    cfg_idle_close,
    cfg_esc_count,
    cfg_esc_window,
    cfg_irq_en,
    cfg_split_en,
    cfg_split_pc,
    stc_mode_req,
    stc_cmp_inject,
    stc_cmp_inject_core,
    stc_sig_test,
    stc_sig_test_core,
    stc_st_active,
    stc_st_halt,
    stc_boot_done,
    stc_st_miss,
    stc_st_end,
    stc_st_busy,
    stc_ret_hold,
    stc_st_rollback,
    stc_fault_clear,
    stc_switch_irq
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [RDD_APB_ADDR_W-1:0] paddr;
  input wire [RDD_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  // The block has no protection rules, so every pprot value is accepted
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [RDD_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  // Detector outputs under test
  input wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [RDD_CMP_GROUPS-1:0] cmp_main_out_q;
  input wire [1:0] cmp_vote_q;
  input wire [RDD_CORE_W-1:0] cmp_vote_core_q;
  input wire [1:0] sig_cmp_vote;
  input wire [RDD_CORE_W-1:0] sig_cmp_vote_core;
  // Status sources
  input wire ivl_target_recoverable;
  input wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  input wire rbk_busy;
  input wire rbk_halted;
  input wire rbk_split_q;
  input wire rbk_switch_busy;
  input wire rbk_switch_done;
  input wire err_rollback_start;
  input wire err_uncorr;
  input wire err_switch_start;
  input wire stg_fabric_idle;
  input wire [3:0] err_fault_status;
  input wire [31:0] err_first_info;
  input wire [RDD_PADDR_W-1:0] err_first_addr;
  input wire [31:0] err_last_info;
  input wire [RDD_PADDR_W-1:0] err_last_addr;
  input wire [31:0] err_cnt_rollback;
  input wire [31:0] err_cnt_mismatch;
  input wire [31:0] err_cnt_after;
  input wire [31:0] err_cnt_latent;
  input wire [31:0] err_cnt_wrerr;
  input wire [31:0] err_cnt_victim;
  input wire [31:0] err_cnt_close;
  input wire [31:0] err_cnt_resync;
  input wire err_mask_valid;
  input wire [1:0] stg_main_valid_r1;
  input wire [1:0] stg_main_cont_r1;
  input wire ivl_mid_instr;
  input wire [RDD_CORE_W-1:0] err_mask_core;
  // Configuration
  output wire [10:0] cfg_ivl_len;
  output wire [7:0] cfg_reserve;
  output wire [15:0] cfg_idle_close;
  output wire [7:0] cfg_esc_count;
  output wire [31:0] cfg_esc_window;
  output wire [3:0] cfg_irq_en;
  output wire cfg_split_en;
  output wire [RDD_XLEN-1:0] cfg_split_pc;
  output wire stc_mode_req;
  // Self-test
  output wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  output wire [RDD_CORE_W-1:0] stc_cmp_inject_core;
  output wire stc_sig_test;
  output wire [RDD_CORE_W-1:0] stc_sig_test_core;
  output wire stc_st_active;
  output wire stc_st_halt;
  output wire stc_boot_done;
  output wire stc_st_miss;
  output wire stc_st_end;
  output wire stc_st_busy;
  output wire stc_ret_hold;
  output wire stc_st_rollback;
  output wire [3:0] stc_fault_clear;
  output wire stc_switch_irq;

  // Unit reset stage: drives this unit's reset tree (microarchitecture, Reset)
  wire rdd_stc_rst_n;

  rdd_rst_stage u_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rdd_stc_rst_n)
  );

  wire rdd_stc_lock;
  wire rdd_stc_st_request;
  wire rdd_stc_st_busy;
  wire rdd_stc_st_done;
  wire rdd_stc_st_pass;
  wire [RDD_CMP_GROUPS-1:0] rdd_stc_cmp_detect;
  wire rdd_stc_sig_detect;
  wire [RDD_CMP_GROUPS-1:0] rdd_stc_third_cmp_detect;
  wire rdd_stc_third_sig_detect;
  wire [RDD_CMP_GROUPS-1:0] rdd_stc_main_cmp_detect;
  wire rdd_stc_main_sig_detect;

  reg [2:0] rdd_stc_pending;
  reg [RDD_APB_DATA_W-1:0] rdd_stc_status;
  reg [RDD_APB_DATA_W-1:0] rdd_stc_st_result;
  reg [RDD_APB_DATA_W-1:0] rdd_stc_st_vote;

  // Status words
  always @* begin
    rdd_stc_pending = 3'd0;
    rdd_stc_pending[RDD_PEND_CNT_W-1:0] = ivl_pending_cnt;

    rdd_stc_status = {RDD_APB_DATA_W{1'b0}};
    rdd_stc_status[0] = stc_boot_done & ~stc_st_halt & ~rbk_busy & ~rbk_switch_busy & ~err_uncorr;
    rdd_stc_status[1] = rbk_busy | rbk_switch_busy;
    // The request reaches the sequencer a cycle after its write, so it shows here meanwhile. An
    // uncorrectable pair drops requests, and then only a test already injecting shows.
    rdd_stc_status[2] = (rdd_stc_st_busy | rdd_stc_st_request) & (stc_st_active | ~err_uncorr);
    rdd_stc_status[3] = err_uncorr;
    rdd_stc_status[4] = ivl_target_recoverable;
    rdd_stc_status[7:5] = rdd_stc_pending;
    rdd_stc_status[8] = stg_fabric_idle;
    rdd_stc_status[9] = rdd_stc_st_done;
    rdd_stc_status[10] = rdd_stc_st_pass;
    rdd_stc_status[11] = rdd_stc_lock;
    rdd_stc_status[RDD_STATUS_SPLIT] = rbk_split_q;
    // An uncorrectable pair drops a waiting request and never completes a running switch
    rdd_stc_status[RDD_STATUS_SWITCH] = ((stc_mode_req != rbk_split_q) | rbk_switch_busy) &
        ~err_uncorr;

    rdd_stc_st_result = {RDD_APB_DATA_W{1'b0}};
    rdd_stc_st_result[RDD_CMP_GROUPS-1:0] = rdd_stc_cmp_detect;
    rdd_stc_st_result[8] = rdd_stc_sig_detect;

    rdd_stc_st_vote = {RDD_APB_DATA_W{1'b0}};
    rdd_stc_st_vote[RDD_CMP_GROUPS-1:0] = rdd_stc_main_cmp_detect;
    rdd_stc_st_vote[7] = rdd_stc_main_sig_detect;
    rdd_stc_st_vote[8+:RDD_CMP_GROUPS] = rdd_stc_third_cmp_detect;
    rdd_stc_st_vote[15] = rdd_stc_third_sig_detect;
  end

  rdd_stc_regs u_regs (
      .clk(clk),
      .rst_n(rdd_stc_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .status(rdd_stc_status),
      .st_result(rdd_stc_st_result),
      .st_vote(rdd_stc_st_vote),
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
      .err_cnt_resync(err_cnt_resync),
      .err_mask_valid(err_mask_valid),
      .err_mask_core(err_mask_core),
      .ivl_target_recoverable(ivl_target_recoverable),
      .err_uncorr(err_uncorr),
      .rbk_switch_done(rbk_switch_done),
      .cfg_ivl_len(cfg_ivl_len),
      .cfg_reserve(cfg_reserve),
      .cfg_idle_close(cfg_idle_close),
      .cfg_esc_count(cfg_esc_count),
      .cfg_esc_window(cfg_esc_window),
      .cfg_irq_en(cfg_irq_en),
      .cfg_split_en(cfg_split_en),
      .cfg_split_pc(cfg_split_pc),
      .stc_mode_req(stc_mode_req),
      .stc_switch_irq(stc_switch_irq),
      .lock(rdd_stc_lock),
      .st_request(rdd_stc_st_request),
      .fault_clear(stc_fault_clear)
  );

  rdd_stc_test u_test (
      .clk(clk),
      .rst_n(rdd_stc_rst_n),
      .st_request(rdd_stc_st_request),
      .cmp_mismatch_q(cmp_mismatch_q),
      .cmp_main_out_q(cmp_main_out_q),
      .cmp_vote_q(cmp_vote_q),
      .cmp_vote_core_q(cmp_vote_core_q),
      .sig_cmp_valid(sig_cmp_valid),
      .sig_cmp_mismatch(sig_cmp_mismatch),
      .sig_cmp_test(sig_cmp_test),
      .sig_cmp_vote(sig_cmp_vote),
      .sig_cmp_vote_core(sig_cmp_vote_core),
      .ivl_pending_cnt(ivl_pending_cnt),
      .rbk_busy(rbk_busy),
      .rbk_halted(rbk_halted),
      .rbk_split_q(rbk_split_q),
      .rbk_switch_busy(rbk_switch_busy),
      .err_rollback_start(err_rollback_start),
      .err_uncorr(err_uncorr),
      .err_switch_start(err_switch_start),
      .err_mask_valid(err_mask_valid),
      .stg_main_valid_r1(stg_main_valid_r1),
      .stg_main_cont_r1(stg_main_cont_r1),
      .ivl_mid_instr(ivl_mid_instr),
      .ivl_target_recoverable(ivl_target_recoverable),
      .stc_cmp_inject(stc_cmp_inject),
      .stc_cmp_inject_core(stc_cmp_inject_core),
      .stc_sig_test(stc_sig_test),
      .stc_sig_test_core(stc_sig_test_core),
      .stc_st_active(stc_st_active),
      .stc_st_halt(stc_st_halt),
      .stc_boot_done(stc_boot_done),
      .stc_st_miss(stc_st_miss),
      .stc_st_end(stc_st_end),
      .stc_st_busy(stc_st_busy),
      .stc_ret_hold(stc_ret_hold),
      .stc_st_rollback(stc_st_rollback),
      .st_busy(rdd_stc_st_busy),
      .st_done(rdd_stc_st_done),
      .st_pass(rdd_stc_st_pass),
      .st_cmp_detect(rdd_stc_cmp_detect),
      .st_sig_detect(rdd_stc_sig_detect),
      .st_third_cmp_detect(rdd_stc_third_cmp_detect),
      .st_third_sig_detect(rdd_stc_third_sig_detect),
      .st_main_cmp_detect(rdd_stc_main_cmp_detect),
      .st_main_sig_detect(rdd_stc_main_sig_detect)
  );

endmodule
