// Fault status bits, dual-rail fault outputs and the fault interrupt
module rdd_err_fault (
    clk,
    rst_n,
    rdd_err_set,
    stc_fault_clear,
    cfg_irq_en,
    err_fault_status,
    fault_recovered,
    fault_uncorr,
    fault_latent,
    fault_irq
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [3:0] rdd_err_set;
  input wire [3:0] stc_fault_clear;
  input wire [3:0] cfg_irq_en;
  output wire [3:0] err_fault_status;
  output wire [1:0] fault_recovered;
  output wire [1:0] fault_uncorr;
  output wire [1:0] fault_latent;
  output wire fault_irq;

  reg [3:0] rdd_err_status_q;
  reg [2:0] rdd_err_rail_p_q;
  reg [2:0] rdd_err_rail_n_q;
  reg rdd_err_irq_q;

  // A set in the cycle of a clear wins
  wire [3:0] rdd_err_status_next = (rdd_err_status_q & ~stc_fault_clear) | rdd_err_set;

  // Each rail has its own flop so that a stuck flop shows as 00 or 11
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_err_status_q <= 4'd0;
      rdd_err_rail_p_q <= 3'b000;
      rdd_err_rail_n_q <= 3'b111;
      rdd_err_irq_q <= 1'b0;
    end else begin
      rdd_err_status_q <= rdd_err_status_next;
      rdd_err_rail_p_q <= rdd_err_status_next[2:0];
      rdd_err_rail_n_q <= ~rdd_err_status_next[2:0];
      rdd_err_irq_q <= |(rdd_err_status_next & cfg_irq_en);
    end
  end

  assign err_fault_status = rdd_err_status_q;
  assign fault_recovered = {
    rdd_err_rail_p_q[RDD_FAULT_RECOVERED], rdd_err_rail_n_q[RDD_FAULT_RECOVERED]
  };
  assign fault_uncorr = {rdd_err_rail_p_q[RDD_FAULT_UNCORR], rdd_err_rail_n_q[RDD_FAULT_UNCORR]};
  assign fault_latent = {rdd_err_rail_p_q[RDD_FAULT_LATENT], rdd_err_rail_n_q[RDD_FAULT_LATENT]};
  assign fault_irq = rdd_err_irq_q;

endmodule
