// SECDED value pool in four banks. Retirement writes are registered once and
// routed to their banks in r3. A restore read reads one slot from each group
// and corrects it on the way out.
module rdd_cps_pool (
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
    rd_pc_s1,
    cps_wr_idle,
    cps_rd_valid,
    cps_rd_pair,
    cps_rd_value,
    cps_rd_sbe,
    cps_rd_dbe,
    hold_valid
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
  output reg cps_wr_idle;
  output reg cps_rd_valid;
  output reg [RDD_PAIR_W-1:0] cps_rd_pair;
  output reg [2*RDD_XLEN-1:0] cps_rd_value;
  output reg [1:0] cps_rd_sbe;
  output reg [1:0] cps_rd_dbe;
  output wire [RDD_BANKS-1:0] hold_valid;

  // r3 write stage
  reg [1:0] rdd_cps_wr_valid_r3;
  reg [2*RDD_SLOT_W-1:0] rdd_cps_wr_slot_r3;
  reg [2*RDD_XLEN-1:0] rdd_cps_wr_data_r3;
  reg [15:0] rdd_cps_wr_check_r3;

  // Read stage two
  reg rdd_cps_rd_valid_s2;
  reg [RDD_PAIR_W-1:0] rdd_cps_rd_pair_s2;
  reg [3:0] rdd_cps_rd_bank_s2;
  reg [1:0] rdd_cps_rd_use_s2;
  reg rdd_cps_rd_is_pc_s2;
  reg [RDD_XLEN-1:0] rdd_cps_rd_pc_s2;

  // Banks
  wire [RDD_BANKS-1:0] bank_rd_valid;
  wire [RDD_BANKS*RDD_ROW_W-1:0] bank_rd_row;
  wire [RDD_BANKS*RDD_XLEN-1:0] bank_rd_data_s2;
  wire [RDD_BANKS*8-1:0] bank_rd_check_s2;
  wire [RDD_BANKS-1:0] bank_hold_next;
  wire [1:0] rd_use_s1;

  // Lane decode
  wire [RDD_XLEN-1:0] lane0_data_s2;
  wire [RDD_XLEN-1:0] lane1_data_s2;
  wire [7:0] lane0_check_s2;
  wire [7:0] lane1_check_s2;
  wire [RDD_XLEN-1:0] lane0_fixed;
  wire [RDD_XLEN-1:0] lane1_fixed;
  wire lane0_sbe;
  wire lane0_dbe;
  wire lane1_sbe;
  wire lane1_dbe;

  genvar bank_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_cps_wr_valid_r3 <= 2'b00;
    end else begin
      rdd_cps_wr_valid_r3 <= wr_valid_r2;
    end
  end

  always @(posedge clk) begin
    rdd_cps_wr_slot_r3  <= wr_slot_r2;
    rdd_cps_wr_data_r3  <= wr_data_r2;
    rdd_cps_wr_check_r3 <= wr_check_r2;
  end

  // Unwritten entries read as zero without touching the RAM
  assign rd_use_s1[0] = rd_valid_s1 && rd_written_s1[0];
  assign rd_use_s1[1] = rd_valid_s1 && rd_written_s1[1] && !rd_is_pc_s1;

  generate
    for (bank_idx = 0; bank_idx < RDD_BANKS; bank_idx = bank_idx + 1) begin : g_bank
      wire [1:0] new_valid;

      assign new_valid[0] = rdd_cps_wr_valid_r3[0] &&
          (rdd_cps_wr_slot_r3[RDD_ROW_W+:2] == bank_idx);
      assign new_valid[1] = rdd_cps_wr_valid_r3[1] &&
          (rdd_cps_wr_slot_r3[RDD_SLOT_W+RDD_ROW_W+:2] == bank_idx);
      assign bank_rd_valid[bank_idx] =
          (rd_use_s1[0] && (rd_slot_s1[RDD_ROW_W+:2] == bank_idx)) ||
          (rd_use_s1[1] && (rd_slot_s1[RDD_SLOT_W+RDD_ROW_W+:2] == bank_idx));
      assign bank_rd_row[bank_idx*RDD_ROW_W+:RDD_ROW_W] =
          (rd_use_s1[1] && (rd_slot_s1[RDD_SLOT_W+RDD_ROW_W+:2] == bank_idx)) ?
          rd_slot_s1[RDD_SLOT_W+:RDD_ROW_W] : rd_slot_s1[0+:RDD_ROW_W];

      rdd_cps_bank u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .new_valid(new_valid),
          .new_row({rdd_cps_wr_slot_r3[RDD_SLOT_W+:RDD_ROW_W], rdd_cps_wr_slot_r3[0+:RDD_ROW_W]}),
          .new_data(rdd_cps_wr_data_r3),
          .new_check(rdd_cps_wr_check_r3),
          .rd_valid(bank_rd_valid[bank_idx]),
          .rd_row(bank_rd_row[bank_idx*RDD_ROW_W+:RDD_ROW_W]),
          .rd_data_s2(bank_rd_data_s2[bank_idx*RDD_XLEN+:RDD_XLEN]),
          .rd_check_s2(bank_rd_check_s2[bank_idx*8+:8]),
          .hold_valid(hold_valid[bank_idx]),
          .hold_valid_next(bank_hold_next[bank_idx])
      );
    end
  endgenerate

  // Read stage two registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_cps_rd_valid_s2 <= 1'b0;
      rdd_cps_rd_pair_s2 <= {RDD_PAIR_W{1'b0}};
      rdd_cps_rd_bank_s2 <= 4'd0;
      rdd_cps_rd_use_s2 <= 2'b00;
      rdd_cps_rd_is_pc_s2 <= 1'b0;
      rdd_cps_rd_pc_s2 <= {RDD_XLEN{1'b0}};
      cps_wr_idle <= 1'b1;
    end else begin
      rdd_cps_rd_valid_s2 <= rd_valid_s1;
      rdd_cps_rd_pair_s2 <= rd_pair_s1;
      rdd_cps_rd_bank_s2 <= {rd_slot_s1[RDD_SLOT_W+RDD_ROW_W+:2], rd_slot_s1[RDD_ROW_W+:2]};
      rdd_cps_rd_use_s2 <= rd_use_s1;
      rdd_cps_rd_is_pc_s2 <= rd_valid_s1 && rd_is_pc_s1;
      rdd_cps_rd_pc_s2 <= rd_pc_s1;
      cps_wr_idle <= (wr_valid_r2 == 2'b00) && (bank_hold_next == {RDD_BANKS{1'b0}});
    end
  end

  // Correct and register the result
  assign lane0_data_s2  = bank_rd_data_s2[rdd_cps_rd_bank_s2[1:0]*RDD_XLEN+:RDD_XLEN];
  assign lane1_data_s2  = bank_rd_data_s2[rdd_cps_rd_bank_s2[3:2]*RDD_XLEN+:RDD_XLEN];
  assign lane0_check_s2 = bank_rd_check_s2[rdd_cps_rd_bank_s2[1:0]*8+:8];
  assign lane1_check_s2 = bank_rd_check_s2[rdd_cps_rd_bank_s2[3:2]*8+:8];

  rdd_secded_dec u_dec0 (
      .data(lane0_data_s2),
      .check(lane0_check_s2),
      .data_fixed(lane0_fixed),
      .sbe(lane0_sbe),
      .dbe(lane0_dbe)
  );

  rdd_secded_dec u_dec1 (
      .data(lane1_data_s2),
      .check(lane1_check_s2),
      .data_fixed(lane1_fixed),
      .sbe(lane1_sbe),
      .dbe(lane1_dbe)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cps_rd_valid <= 1'b0;
      cps_rd_pair  <= {RDD_PAIR_W{1'b0}};
      cps_rd_value <= {(2 * RDD_XLEN) {1'b0}};
      cps_rd_sbe   <= 2'b00;
      cps_rd_dbe   <= 2'b00;
    end else begin
      cps_rd_valid <= rdd_cps_rd_valid_s2;
      cps_rd_pair <= rdd_cps_rd_pair_s2;
      cps_rd_value[0+:RDD_XLEN] <= rdd_cps_rd_use_s2[0] ? lane0_fixed : {RDD_XLEN{1'b0}};
      if (rdd_cps_rd_is_pc_s2) begin
        cps_rd_value[RDD_XLEN+:RDD_XLEN] <= rdd_cps_rd_pc_s2;
      end else begin
        cps_rd_value[RDD_XLEN+:RDD_XLEN] <= rdd_cps_rd_use_s2[1] ? lane1_fixed : {RDD_XLEN{1'b0}};
      end
      cps_rd_sbe <= rdd_cps_rd_use_s2 & {lane1_sbe, lane0_sbe};
      cps_rd_dbe <= rdd_cps_rd_use_s2 & {lane1_dbe, lane0_dbe};
    end
  end

endmodule
