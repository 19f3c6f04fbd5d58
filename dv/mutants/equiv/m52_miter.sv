// Miter of the SECDED value pool with and without mutant m52
module m52_miter (
    clk,
    rst_n,
    wr_valid_r2,
    wr_slot_r2,
    wr_data_r2,
    wr_check_r2,
    rd_valid_s1,
    rd_pair_s1,
    rd_slot_s1,
    rd_written_s1,
    rd_is_pc_s1,
    rd_pc_s1
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [1:0] wr_valid_r2;
  input wire [2*RDD_SLOT_W-1:0] wr_slot_r2;
  input wire [2*RDD_XLEN-1:0] wr_data_r2;
  input wire [15:0] wr_check_r2;
  input wire rd_valid_s1;
  input wire [RDD_PAIR_W-1:0] rd_pair_s1;
  input wire [2*RDD_SLOT_W-1:0] rd_slot_s1;
  input wire [1:0] rd_written_s1;
  input wire rd_is_pc_s1;
  input wire [RDD_XLEN-1:0] rd_pc_s1;

  wire orig_cps_wr_idle;
  wire orig_cps_rd_valid;
  wire [RDD_PAIR_W-1:0] orig_cps_rd_pair;
  wire [2*RDD_XLEN-1:0] orig_cps_rd_value;
  wire [1:0] orig_cps_rd_sbe;
  wire [1:0] orig_cps_rd_dbe;
  wire [RDD_BANKS-1:0] orig_hold_valid;

  wire mut_cps_wr_idle;
  wire mut_cps_rd_valid;
  wire [RDD_PAIR_W-1:0] mut_cps_rd_pair;
  wire [2*RDD_XLEN-1:0] mut_cps_rd_value;
  wire [1:0] mut_cps_rd_sbe;
  wire [1:0] mut_cps_rd_dbe;
  wire [RDD_BANKS-1:0] mut_hold_valid;

  rdd_cps_pool u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid_r2(wr_valid_r2),
      .wr_slot_r2(wr_slot_r2),
      .wr_data_r2(wr_data_r2),
      .wr_check_r2(wr_check_r2),
      .rd_valid_s1(rd_valid_s1),
      .rd_pair_s1(rd_pair_s1),
      .rd_slot_s1(rd_slot_s1),
      .rd_written_s1(rd_written_s1),
      .rd_is_pc_s1(rd_is_pc_s1),
      .rd_pc_s1(rd_pc_s1),
      .cps_wr_idle(orig_cps_wr_idle),
      .cps_rd_valid(orig_cps_rd_valid),
      .cps_rd_pair(orig_cps_rd_pair),
      .cps_rd_value(orig_cps_rd_value),
      .cps_rd_sbe(orig_cps_rd_sbe),
      .cps_rd_dbe(orig_cps_rd_dbe),
      .hold_valid(orig_hold_valid)
  );

  rdd_cps_pool_m52 u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid_r2(wr_valid_r2),
      .wr_slot_r2(wr_slot_r2),
      .wr_data_r2(wr_data_r2),
      .wr_check_r2(wr_check_r2),
      .rd_valid_s1(rd_valid_s1),
      .rd_pair_s1(rd_pair_s1),
      .rd_slot_s1(rd_slot_s1),
      .rd_written_s1(rd_written_s1),
      .rd_is_pc_s1(rd_is_pc_s1),
      .rd_pc_s1(rd_pc_s1),
      .cps_wr_idle(mut_cps_wr_idle),
      .cps_rd_valid(mut_cps_rd_valid),
      .cps_rd_pair(mut_cps_rd_pair),
      .cps_rd_value(mut_cps_rd_value),
      .cps_rd_sbe(mut_cps_rd_sbe),
      .cps_rd_dbe(mut_cps_rd_dbe),
      .hold_valid(mut_hold_valid)
  );

  // Reset in the first cycle, free after it
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Outputs, the read value where rdd_rbk takes it
  always @(*) begin
    assert (orig_cps_wr_idle == mut_cps_wr_idle);
    assert (orig_cps_rd_valid == mut_cps_rd_valid);
    assert (orig_cps_rd_pair == mut_cps_rd_pair);
    assert (orig_cps_rd_sbe == mut_cps_rd_sbe);
    assert (orig_cps_rd_dbe == mut_cps_rd_dbe);
    assert (orig_hold_valid == mut_hold_valid);
    if (orig_cps_rd_valid) assert (orig_cps_rd_value == mut_cps_rd_value);
  end

  // Unreset registers and storage power up alike in both copies, and every
  // register is asserted equal so that one step of induction is enough.

  // Pool registers
  always @(*) begin
    if (!started) begin
      assume (u_orig.rdd_cps_wr_slot_r3 == u_mut.rdd_cps_wr_slot_r3);
      assume (u_orig.rdd_cps_wr_data_r3 == u_mut.rdd_cps_wr_data_r3);
      assume (u_orig.rdd_cps_wr_check_r3 == u_mut.rdd_cps_wr_check_r3);
    end
    assert (u_orig.rdd_cps_wr_valid_r3 == u_mut.rdd_cps_wr_valid_r3);
    assert (u_orig.rdd_cps_wr_slot_r3 == u_mut.rdd_cps_wr_slot_r3);
    assert (u_orig.rdd_cps_wr_data_r3 == u_mut.rdd_cps_wr_data_r3);
    assert (u_orig.rdd_cps_wr_check_r3 == u_mut.rdd_cps_wr_check_r3);
    assert (u_orig.rdd_cps_rd_valid_s2 == u_mut.rdd_cps_rd_valid_s2);
    assert (u_orig.rdd_cps_rd_pair_s2 == u_mut.rdd_cps_rd_pair_s2);
    assert (u_orig.rdd_cps_rd_bank_s2 == u_mut.rdd_cps_rd_bank_s2);
    assert (u_orig.rdd_cps_rd_use_s2 == u_mut.rdd_cps_rd_use_s2);
    assert (u_orig.rdd_cps_rd_is_pc_s2 == u_mut.rdd_cps_rd_is_pc_s2);
    assert (u_orig.rdd_cps_rd_pc_s2 == u_mut.rdd_cps_rd_pc_s2);
  end

  // Bank registers, check bits and RAM words. In the reduced build the RAM
  // wrapper is built from flops, so its read register holds no X.
  genvar bank;
  genvar row;

  generate
    for (bank = 0; bank < RDD_BANKS; bank = bank + 1) begin : g_bank
      always @(*) begin
        if (!started) begin
          assume (u_orig.g_bank[bank].u_bank.rdd_cps_hold_row_q ==
                  u_mut.g_bank[bank].u_bank.rdd_cps_hold_row_q);
          assume (u_orig.g_bank[bank].u_bank.rdd_cps_hold_data_q ==
                  u_mut.g_bank[bank].u_bank.rdd_cps_hold_data_q);
          assume (u_orig.g_bank[bank].u_bank.rdd_cps_hold_check_q ==
                  u_mut.g_bank[bank].u_bank.rdd_cps_hold_check_q);
          assume (u_orig.g_bank[bank].u_bank.rdd_cps_bypass_data_s2 ==
                  u_mut.g_bank[bank].u_bank.rdd_cps_bypass_data_s2);
          assume (u_orig.g_bank[bank].u_bank.rdd_cps_check_s2 ==
                  u_mut.g_bank[bank].u_bank.rdd_cps_check_s2);
          assume (u_orig.g_bank[bank].u_bank.u_ram.g_flop.rdata_q ==
                  u_mut.g_bank[bank].u_bank.u_ram.g_flop.rdata_q);
        end
        assert (u_orig.g_bank[bank].u_bank.rdd_cps_hold_valid_q ==
                u_mut.g_bank[bank].u_bank.rdd_cps_hold_valid_q);
        assert (u_orig.g_bank[bank].u_bank.rdd_cps_bypass_s2 ==
                u_mut.g_bank[bank].u_bank.rdd_cps_bypass_s2);
        assert (u_orig.g_bank[bank].u_bank.rdd_cps_hold_row_q ==
                u_mut.g_bank[bank].u_bank.rdd_cps_hold_row_q);
        assert (u_orig.g_bank[bank].u_bank.rdd_cps_hold_data_q ==
                u_mut.g_bank[bank].u_bank.rdd_cps_hold_data_q);
        assert (u_orig.g_bank[bank].u_bank.rdd_cps_hold_check_q ==
                u_mut.g_bank[bank].u_bank.rdd_cps_hold_check_q);
        assert (u_orig.g_bank[bank].u_bank.rdd_cps_bypass_data_s2 ==
                u_mut.g_bank[bank].u_bank.rdd_cps_bypass_data_s2);
        assert (u_orig.g_bank[bank].u_bank.rdd_cps_check_s2 ==
                u_mut.g_bank[bank].u_bank.rdd_cps_check_s2);
        assert (u_orig.g_bank[bank].u_bank.u_ram.g_flop.rdata_q ==
                u_mut.g_bank[bank].u_bank.u_ram.g_flop.rdata_q);
      end

      for (row = 0; row < RDD_BANK_SLOTS; row = row + 1) begin : g_row
        always @(*) begin
          if (!started) begin
            assume (u_orig.g_bank[bank].u_bank.rdd_cps_check_q[row] ==
                    u_mut.g_bank[bank].u_bank.rdd_cps_check_q[row]);
            assume (u_orig.g_bank[bank].u_bank.u_ram.g_flop.mem[row] ==
                    u_mut.g_bank[bank].u_bank.u_ram.g_flop.mem[row]);
          end
          assert (u_orig.g_bank[bank].u_bank.rdd_cps_check_q[row] ==
                  u_mut.g_bank[bank].u_bank.rdd_cps_check_q[row]);
          assert (u_orig.g_bank[bank].u_bank.u_ram.g_flop.mem[row] ==
                  u_mut.g_bank[bank].u_bank.u_ram.g_flop.mem[row]);
        end
      end
    end
  endgenerate

endmodule
