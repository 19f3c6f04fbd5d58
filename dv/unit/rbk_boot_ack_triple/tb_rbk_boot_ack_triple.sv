// The bench of unit/rbk_boot_ack in the triple build
`timescale 1ns / 1ps

module tb_rbk_boot_ack_triple;

  tb_rbk_boot_ack u_bench ();

endmodule
