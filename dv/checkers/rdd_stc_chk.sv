// Bound checker of rdd_stc
module rdd_stc_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    cfg_ivl_len,
    cfg_reserve,
    cfg_idle_close,
    cfg_esc_count,
    cfg_esc_window,
    cfg_irq_en,
    stc_cmp_inject,
    stc_sig_test,
    stc_st_active,
    stc_st_halt,
    stc_boot_done,
    stc_st_miss,
    stc_st_end,
    stc_fault_clear,
    lock
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [RDD_APB_ADDR_W-1:0] paddr;
  input wire [RDD_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [RDD_APB_DATA_W-1:0] prdata;
  input wire pready;
  input wire pslverr;
  input wire [10:0] cfg_ivl_len;
  input wire [7:0] cfg_reserve;
  input wire [15:0] cfg_idle_close;
  input wire [7:0] cfg_esc_count;
  input wire [31:0] cfg_esc_window;
  input wire [3:0] cfg_irq_en;
  input wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  input wire stc_sig_test;
  input wire stc_st_active;
  input wire stc_st_halt;
  input wire stc_boot_done;
  input wire stc_st_miss;
  input wire stc_st_end;
  input wire [3:0] stc_fault_clear;
  input wire lock;

  wire [78:0] config_word = {
    cfg_ivl_len, cfg_reserve, cfg_idle_close, cfg_esc_count, cfg_esc_window, cfg_irq_en
  };
  wire write_done = psel && penable && pready && pwrite;

  // APB host side
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable) |-> $past(
      psel && !(penable && pready)
  ));

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable) |-> ($stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )));

  // APB slave side
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> (rst_n && psel && penable));

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_read_data_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) (prdata != '0) |-> (pready && !pwrite));

  // Lock
  a_lock_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(lock) |-> lock);

  a_config_locked :
  assert property (@(posedge clk) disable iff (!rst_n) $past(lock) |-> $stable(config_word));

  a_config_written :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      config_word
  ) |-> $past(
      write_done && !pslverr
  ));

  a_failed_write_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n) (write_done && pslverr) |=> ($stable(
      config_word
  ) && $stable(
      lock
  )));

  // The clear is driven in the access phase of its own write
  a_fault_clear_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) (stc_fault_clear != 4'd0) |->
      (write_done && !pslverr && paddr == RDD_REG_FAULT && stc_fault_clear == pwdata[3:0]));

  // Self-test outputs
  a_inject_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stc_cmp_inject != '0) |-> (stc_st_active && $onehot(
      stc_cmp_inject
  )));

  a_sig_test_active :
  assert property (@(posedge clk) disable iff (!rst_n) stc_sig_test |-> stc_st_active);

  a_requested_test_halted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stc_st_active && stc_boot_done) |-> stc_st_halt);

  a_end_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_end |-> (!stc_st_active && $past(
      stc_st_active
  )) ##1 !stc_st_end);

  a_miss_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) stc_st_miss |-> stc_st_end);

  a_boot_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(stc_boot_done) |-> stc_boot_done);

endmodule

bind rdd_stc rdd_stc_chk u_rdd_stc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .cfg_ivl_len(cfg_ivl_len),
    .cfg_reserve(cfg_reserve),
    .cfg_idle_close(cfg_idle_close),
    .cfg_esc_count(cfg_esc_count),
    .cfg_esc_window(cfg_esc_window),
    .cfg_irq_en(cfg_irq_en),
    .stc_cmp_inject(stc_cmp_inject),
    .stc_sig_test(stc_sig_test),
    .stc_st_active(stc_st_active),
    .stc_st_halt(stc_st_halt),
    .stc_boot_done(stc_boot_done),
    .stc_st_miss(stc_st_miss),
    .stc_st_end(stc_st_end),
    .stc_fault_clear(stc_fault_clear),
    .lock(rdd_stc_lock)
);
