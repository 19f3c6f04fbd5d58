// Fault collection unit: dual-rail pair checks and assertion cycles
module rdd_tb_fcu
  import rdd_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input longint unsigned cycle,
    input logic [1:0] fault_recovered,
    input logic [1:0] fault_uncorr,
    input logic [1:0] fault_latent,
    input logic fault_irq
);

  localparam int PAIRS = 3;
  localparam int RECOVERED = 0;
  localparam int UNCORR = 1;
  localparam int LATENT = 2;

  int unsigned errors = 0;
  bit armed = 0;
  logic [1:0] previous[PAIRS];
  longint unsigned rises[PAIRS][$];
  longint unsigned falls[PAIRS][$];
  longint unsigned irq_rises[$];
  logic previous_irq;

  function automatic logic [1:0] pair_value(int pair);
    case (pair)
      RECOVERED: return fault_recovered;
      UNCORR: return fault_uncorr;
      default: return fault_latent;
    endcase
  endfunction

  function automatic string pair_name(int pair);
    case (pair)
      RECOVERED: return "recovered";
      UNCORR: return "uncorrectable";
      default: return "latent";
    endcase
  endfunction

  // Checks start with the first reset so power-up X is not flagged
  always @(posedge rst_n) armed <= 1;

  always @(posedge clk) begin
    if (armed) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        logic [1:0] value;
        value = pair_value(pair);
        if (value !== RDD_RAIL_ON && value !== RDD_RAIL_OFF) begin
          errors++;
          if (errors <= 20)
            $display("ERROR fcu: %s pair is %b in cycle %0d", pair_name(pair), value, cycle);
        end
        if (value === RDD_RAIL_ON && previous[pair] !== RDD_RAIL_ON) rises[pair].push_back(cycle);
        if (value === RDD_RAIL_OFF && previous[pair] === RDD_RAIL_ON) falls[pair].push_back(cycle);
        previous[pair] = value;
      end
      if ($isunknown(fault_irq)) begin
        errors++;
        if (errors <= 20) $display("ERROR fcu: fault_irq unknown in cycle %0d", cycle);
      end
      if (fault_irq === 1'b1 && previous_irq !== 1'b1) irq_rises.push_back(cycle);
      previous_irq = fault_irq;
    end
  end

  function automatic int unsigned rise_count(int pair);
    return rises[pair].size();
  endfunction

  function automatic longint last_rise(int pair);
    if (rises[pair].size() == 0) return -1;
    return rises[pair][$];
  endfunction

  function automatic bit asserted(int pair);
    return pair_value(pair) === RDD_RAIL_ON;
  endfunction
endmodule
