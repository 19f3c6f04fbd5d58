// The fence-run test of tb_ivl_vsb on the reduced build
module tb_ivl_vsb_reduced;

  tb_ivl_vsb u_tb ();

endmodule
