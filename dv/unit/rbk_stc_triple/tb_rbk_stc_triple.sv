// The bench of unit/rbk_stc in the triple build
`timescale 1ns / 1ps

module tb_rbk_stc_triple;

  tb_rbk_stc u_bench ();

endmodule
