// The split-mode test of tb_vsb_split on the reduced build
module tb_vsb_split_reduced;

  tb_vsb_split u_tb ();

endmodule
