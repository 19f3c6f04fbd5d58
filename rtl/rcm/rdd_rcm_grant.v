// Slot guarantee for one parity group. The ready that this feeds takes
// effect two cycles later, so besides the r1 records we must cover the two
// retirement cycles already granted and the one being granted now, each with
// two allocations in this group and without overrunning a bank's single
// write holding register.
module rdd_rcm_grant (
    count_lo,
    count_hi,
    backlog_lo,
    backlog_hi,
    demand_r1,
    granted_prev,
    granted_prev2,
    ok
);

  `include "rdd_defs.vh"

  parameter CNT_W = 4;

  localparam SUM_W = (CNT_W > 4) ? CNT_W : 4;

  input wire [CNT_W-1:0] count_lo;
  input wire [CNT_W-1:0] count_hi;
  input wire [1:0] backlog_lo;
  input wire [1:0] backlog_hi;
  input wire [1:0] demand_r1;
  input wire granted_prev;
  input wire granted_prev2;
  output wire ok;

  // Writes a bank may take in one cycle with the backlog it carries in
  function step_ok;
    input [1:0] backlog;
    input [1:0] writes;
    begin
      step_ok = ({1'b0, backlog} + {1'b0, writes}) <= 3'd2;
    end
  endfunction

  function [1:0] step_next;
    input [1:0] backlog;
    input [1:0] writes;
    reg [2:0] sum;
    begin
      sum = {1'b0, backlog} + {1'b0, writes};
      step_next = (sum == 3'd0) ? 2'd0 : sum[1:0] - 2'd1;
    end
  endfunction

  // Every write of the window lands in one bank
  function one_bank_ok;
    input [1:0] backlog;
    input [1:0] first;
    input [1:0] second;
    input [1:0] third;
    reg [1:0] after1;
    reg [1:0] after2;
    reg [1:0] after3;
    begin
      after1 = step_next(backlog, first);
      after2 = step_next(after1, second);
      after3 = step_next(after2, third);
      one_bank_ok = step_ok(backlog, first) && step_ok(after1, second) && step_ok(after2, third) &&
          step_ok(after3, 2'd2);
    end
  endfunction

  wire [1:0] demand_prev2;
  wire [1:0] demand_prev;
  wire [SUM_W-1:0] cycles;
  wire [SUM_W-1:0] total;
  wire [SUM_W-1:0] count_lo_w;
  wire [SUM_W-1:0] count_hi_w;
  wire balanced;
  wire lo_alone;
  wire hi_alone;

  assign demand_prev2 = granted_prev2 ? 2'd2 : 2'd0;
  assign demand_prev = granted_prev ? 2'd2 : 2'd0;
  assign cycles = {{(SUM_W - 1) {1'b0}}, demand_r1 != 2'd0} +
      {{(SUM_W - 1) {1'b0}}, granted_prev2} + {{(SUM_W - 1) {1'b0}}, granted_prev} +
      {{(SUM_W - 1) {1'b0}}, 1'b1};
  assign total = {{(SUM_W - 2) {1'b0}}, demand_r1} + {{(SUM_W - 2) {1'b0}}, demand_prev2} +
      {{(SUM_W - 2) {1'b0}}, demand_prev} + {{(SUM_W - 2) {1'b0}}, 2'd2};
  assign count_lo_w = {{(SUM_W - CNT_W) {1'b0}}, count_lo};
  assign count_hi_w = {{(SUM_W - CNT_W) {1'b0}}, count_hi};

  // Both queues last the window, so every pair splits across the banks
  assign balanced = (count_lo_w >= cycles) && (count_hi_w >= cycles);

  // One bank serves the whole window on its own
  assign lo_alone = (count_lo_w >= total) && one_bank_ok(
      backlog_lo, demand_r1, demand_prev2, demand_prev
  );
  assign hi_alone = (count_hi_w >= total) && one_bank_ok(
      backlog_hi, demand_r1, demand_prev2, demand_prev
  );

  assign ok = balanced || lo_alone || hi_alone;

endmodule
