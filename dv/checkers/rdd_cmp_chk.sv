// Bound checker of rdd_cmp: group flags exactly two cycles after a difference
module rdd_cmp_chk (
    input logic clk,
    input logic rst_n,
    input logic [288:0] stg_cmp_main_h2,
    input logic [288:0] stg_cmp_chk,
    input logic [6:0] stc_cmp_inject,
    input logic [6:0] cmp_mismatch_q
);

  // Group boundaries of the compare vector
  localparam int GroupLsb[7] = '{0, 66, 136, 282, 284, 286, 288};
  localparam int GroupW[7] = '{66, 70, 146, 2, 2, 2, 1};

  logic [6:0] differ;
  logic [6:0] expect_1;
  logic [6:0] expect_2;

  always_comb begin
    for (int g = 0; g < 7; g++) begin
      logic [145:0] main_group;
      logic [145:0] chk_group;
      main_group = '0;
      chk_group  = '0;
      for (int b = 0; b < GroupW[g]; b++) begin
        main_group[b] = stg_cmp_main_h2[GroupLsb[g]+b];
        chk_group[b]  = stg_cmp_chk[GroupLsb[g]+b];
      end
      chk_group[0] = chk_group[0] ^ stc_cmp_inject[g];
      differ[g] = (main_group != chk_group);
    end
  end

  // Nothing is compared in the first two cycles after reset
  logic [1:0] primed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_1 <= '0;
      expect_2 <= '0;
      primed   <= '0;
    end else begin
      expect_1 <= primed[1] ? differ : '0;
      expect_2 <= expect_1;
      primed   <= {primed[0], 1'b1};
    end
  end

  a_flag_t2 :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_mismatch_q == expect_2)
  else
    $error(
        "rdd_cmp: flags %b, expected %b two cycles after the difference", cmp_mismatch_q, expect_2
    );

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> cmp_mismatch_q == '0);

endmodule

bind rdd_cmp rdd_cmp_chk u_rdd_cmp_chk (.*);
