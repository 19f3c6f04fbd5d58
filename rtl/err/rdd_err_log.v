// Error records and event counters
module rdd_err_log (
    clk,
    rst_n,
    rdd_err_evt_valid_q,
    rdd_err_evt_first_q,
    rdd_err_evt_info_q,
    rdd_err_evt_addr_q,
    rdd_err_inc_rollback,
    rdd_err_inc_resync_q,
    rdd_err_inc_mismatch_q,
    rdd_err_inc_after_q,
    rdd_err_inc_latent_q,
    rdd_err_inc_wrerr_q,
    ivl_victim_evt,
    ivl_close_evt,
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
    err_cnt_resync
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire rdd_err_evt_valid_q;
  input wire rdd_err_evt_first_q;
  input wire [31:0] rdd_err_evt_info_q;
  input wire [RDD_PADDR_W-1:0] rdd_err_evt_addr_q;
  input wire [1:0] rdd_err_inc_rollback;
  // Resynchronizations exist only in the triple build
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rdd_err_inc_resync_q;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rdd_err_inc_mismatch_q;
  input wire rdd_err_inc_after_q;
  input wire [1:0] rdd_err_inc_latent_q;
  input wire rdd_err_inc_wrerr_q;
  input wire ivl_victim_evt;
  input wire ivl_close_evt;
  output reg [31:0] err_first_info;
  output reg [RDD_PADDR_W-1:0] err_first_addr;
  output reg [31:0] err_last_info;
  output reg [RDD_PADDR_W-1:0] err_last_addr;
  output reg [31:0] err_cnt_rollback;
  output reg [31:0] err_cnt_mismatch;
  output reg [31:0] err_cnt_after;
  output reg [31:0] err_cnt_latent;
  output reg [31:0] err_cnt_wrerr;
  output reg [31:0] err_cnt_victim;
  output reg [31:0] err_cnt_close;
  output wire [31:0] err_cnt_resync;

  localparam [31:0] CNT_MAX = 32'hFFFF_FFFF;

  reg rdd_err_first_valid_q;
  reg rdd_err_victim_q;
  reg rdd_err_close_q;

  // Records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_err_first_valid_q <= 1'b0;
      err_first_info <= 32'd0;
      err_first_addr <= {RDD_PADDR_W{1'b0}};
      err_last_info <= 32'd0;
      err_last_addr <= {RDD_PADDR_W{1'b0}};
    end else begin
      if (rdd_err_evt_first_q & ~rdd_err_first_valid_q) begin
        rdd_err_first_valid_q <= 1'b1;
        err_first_info <= rdd_err_evt_info_q;
        err_first_addr <= rdd_err_evt_addr_q;
      end
      if (rdd_err_evt_valid_q) begin
        err_last_info <= rdd_err_evt_info_q;
        err_last_addr <= rdd_err_evt_addr_q;
      end
    end
  end

  // Saturating counters
  function [31:0] bump;
    input [31:0] count;
    input [1:0] step;
    reg [32:0] sum;
    begin
      sum  = {1'b0, count} + {31'd0, step};
      bump = sum[32] ? CNT_MAX : sum[31:0];
    end
  endfunction

  // Interval events are registered once so that every counter moves two
  // cycles after its event reaches the unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_err_victim_q <= 1'b0;
      rdd_err_close_q  <= 1'b0;
    end else begin
      rdd_err_victim_q <= ivl_victim_evt;
      rdd_err_close_q  <= ivl_close_evt;
    end
  end

  wire [31:0] rdd_err_rollback_next = bump(err_cnt_rollback, rdd_err_inc_rollback);
  wire [31:0] rdd_err_mismatch_next = bump(err_cnt_mismatch, {1'b0, rdd_err_inc_mismatch_q});
  wire [31:0] rdd_err_after_next = bump(err_cnt_after, {1'b0, rdd_err_inc_after_q});
  wire [31:0] rdd_err_latent_next = bump(err_cnt_latent, rdd_err_inc_latent_q);
  wire [31:0] rdd_err_wrerr_next = bump(err_cnt_wrerr, {1'b0, rdd_err_inc_wrerr_q});
  wire [31:0] rdd_err_victim_next = bump(err_cnt_victim, {1'b0, rdd_err_victim_q});
  wire [31:0] rdd_err_close_next = bump(err_cnt_close, {1'b0, rdd_err_close_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_cnt_rollback <= 32'd0;
      err_cnt_mismatch <= 32'd0;
      err_cnt_after <= 32'd0;
      err_cnt_latent <= 32'd0;
      err_cnt_wrerr <= 32'd0;
      err_cnt_victim <= 32'd0;
      err_cnt_close <= 32'd0;
    end else begin
      err_cnt_rollback <= rdd_err_rollback_next;
      err_cnt_mismatch <= rdd_err_mismatch_next;
      err_cnt_after <= rdd_err_after_next;
      err_cnt_latent <= rdd_err_latent_next;
      err_cnt_wrerr <= rdd_err_wrerr_next;
      err_cnt_victim <= rdd_err_victim_next;
      err_cnt_close <= rdd_err_close_next;
    end
  end

  generate
    if (RDD_CORES == 3) begin : g_resync
      reg [31:0] count_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) count_q <= 32'd0;
        else count_q <= bump(count_q, {1'b0, rdd_err_inc_resync_q});
      end
      assign err_cnt_resync = count_q;
    end else begin : g_no_resync
      assign err_cnt_resync = 32'd0;
    end
  endgenerate

endmodule
