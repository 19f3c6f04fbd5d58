// Two-state models of the two flop cells in the netlist. The PDK models of
// these cells are UDP tables, which Yosys cannot read, so the Verilator build
// takes these instead. QN of the reset-set flop is 1 in reset and 0 in set.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) Q <= D;
endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  wire load_n = RESETN & SETN;

  // One asynchronous load covers both pins, as the Yosys front end takes only one
  always @(posedge CLK or negedge load_n) begin
    if (!load_n) QN <= !RESETN;
    else QN <= ~D;
  end
endmodule
