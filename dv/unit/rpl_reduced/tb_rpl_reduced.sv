// The replay log tests of unit/rpl on the reduced build's 4-entry log
module tb_rpl_reduced;

  tb_rpl u_tb ();

endmodule
