// Dual build: the unit testbench of rdd_stg with only its mismatch-at-the-head case
module tb_stg_head;

  tb_stg u_tb ();

endmodule
