// One pool bank: data RAM, check-bit flops and a one-entry write holding
// register. The RAM port serves a restore read first, then the held write,
// then a new write, and a second new write in the same cycle is held.
module rdd_cps_bank (
    clk,
    rst_n,
    new_valid,
    new_row,
    new_data,
    new_check,
    rd_valid,
    rd_row,
    rd_data_s2,
    rd_check_s2,
    hold_valid,
    hold_valid_next
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [1:0] new_valid;
  input wire [2*RDD_ROW_W-1:0] new_row;
  input wire [2*RDD_XLEN-1:0] new_data;
  input wire [15:0] new_check;
  input wire rd_valid;
  input wire [RDD_ROW_W-1:0] rd_row;
  output wire [RDD_XLEN-1:0] rd_data_s2;
  output wire [7:0] rd_check_s2;
  output wire hold_valid;
  output reg hold_valid_next;

  // Holding register
  reg rdd_cps_hold_valid_q;
  reg [RDD_ROW_W-1:0] rdd_cps_hold_row_q;
  reg [RDD_XLEN-1:0] rdd_cps_hold_data_q;
  reg [7:0] rdd_cps_hold_check_q;

  // Check bits, one byte per row
  reg [7:0] rdd_cps_check_q[0:RDD_BANK_SLOTS-1];

  // Read stage two
  reg rdd_cps_bypass_s2;
  reg [RDD_XLEN-1:0] rdd_cps_bypass_data_s2;
  reg [7:0] rdd_cps_check_s2;

  // Port schedule
  reg ram_we;
  reg [RDD_ROW_W-1:0] ram_row;
  reg [RDD_XLEN-1:0] ram_data;
  reg [7:0] ram_check;
  reg hold_load;
  reg [RDD_ROW_W-1:0] hold_row_d;
  reg [RDD_XLEN-1:0] hold_data_d;
  reg [7:0] hold_check_d;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RDD_XLEN-1:0] ram_rdata;
  wire ram_ce;
  wire [RDD_ROW_W-1:0] ram_addr;
  reg [7:0] check_rd;

  assign hold_valid = rdd_cps_hold_valid_q;

  always @(*) begin
    ram_we = 1'b0;
    ram_row = rdd_cps_hold_row_q;
    ram_data = rdd_cps_hold_data_q;
    ram_check = rdd_cps_hold_check_q;
    hold_load = 1'b0;
    hold_row_d = new_row[0+:RDD_ROW_W];
    hold_data_d = new_data[0+:RDD_XLEN];
    hold_check_d = new_check[0+:8];
    overflow = 1'b0;

    if (!rd_valid && rdd_cps_hold_valid_q) begin
      // Drain the held write, a new write takes its place
      ram_we = 1'b1;
      hold_load = |new_valid;
      overflow = &new_valid;
      if (!new_valid[0]) begin
        hold_row_d   = new_row[RDD_ROW_W+:RDD_ROW_W];
        hold_data_d  = new_data[RDD_XLEN+:RDD_XLEN];
        hold_check_d = new_check[8+:8];
      end
    end else if (!rd_valid && (|new_valid)) begin
      // Write the older lane, hold the younger
      ram_we = 1'b1;
      if (new_valid[0]) begin
        ram_row   = new_row[0+:RDD_ROW_W];
        ram_data  = new_data[0+:RDD_XLEN];
        ram_check = new_check[0+:8];
      end else begin
        ram_row   = new_row[RDD_ROW_W+:RDD_ROW_W];
        ram_data  = new_data[RDD_XLEN+:RDD_XLEN];
        ram_check = new_check[8+:8];
      end
      hold_load    = &new_valid;
      hold_row_d   = new_row[RDD_ROW_W+:RDD_ROW_W];
      hold_data_d  = new_data[RDD_XLEN+:RDD_XLEN];
      hold_check_d = new_check[8+:8];
    end else if (rd_valid) begin
      // The read owns the port, new writes can only be held
      hold_load = |new_valid;
      overflow  = (&new_valid) || ((|new_valid) && rdd_cps_hold_valid_q);
      if (!new_valid[0]) begin
        hold_row_d   = new_row[RDD_ROW_W+:RDD_ROW_W];
        hold_data_d  = new_data[RDD_XLEN+:RDD_XLEN];
        hold_check_d = new_check[8+:8];
      end
    end

    hold_valid_next = hold_load || (rdd_cps_hold_valid_q && !ram_we);
  end

  assign ram_ce   = rd_valid || ram_we;
  assign ram_addr = rd_valid ? rd_row : ram_row;

  rdd_ram_sp #(
      .DEPTH(RDD_BANK_SLOTS),
      .WIDTH(RDD_XLEN)
  ) u_ram (
      .clk(clk),
      .ce(ram_ce),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_data),
      .rdata(ram_rdata)
  );

  // Check bits move with the data word
  always @(posedge clk) begin : check_write
    integer row;

    if (ram_we) begin
      for (row = 0; row < RDD_BANK_SLOTS; row = row + 1) begin
        if (ram_row == row[RDD_ROW_W-1:0]) begin
          rdd_cps_check_q[row] <= ram_check;
        end
      end
    end
  end

  always @(*) begin : check_read
    integer row;

    check_rd = 8'd0;
    for (row = 0; row < RDD_BANK_SLOTS; row = row + 1) begin
      if (rd_row == row[RDD_ROW_W-1:0]) begin
        check_rd = rdd_cps_check_q[row];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_cps_hold_valid_q <= 1'b0;
      rdd_cps_bypass_s2 <= 1'b0;
    end else begin
      rdd_cps_hold_valid_q <= hold_valid_next;
      rdd_cps_bypass_s2 <= rd_valid && rdd_cps_hold_valid_q && (rdd_cps_hold_row_q == rd_row);
    end
  end

  // A read of the row that sits in the holding register takes the held word.
  always @(posedge clk) begin
    if (hold_load) begin
      rdd_cps_hold_row_q   <= hold_row_d;
      rdd_cps_hold_data_q  <= hold_data_d;
      rdd_cps_hold_check_q <= hold_check_d;
    end
    if (rd_valid) begin
      rdd_cps_bypass_data_s2 <= rdd_cps_hold_data_q;
      rdd_cps_check_s2 <= (rdd_cps_hold_valid_q && (rdd_cps_hold_row_q == rd_row)) ?
          rdd_cps_hold_check_q : check_rd;
    end
  end

  assign rd_data_s2  = rdd_cps_bypass_s2 ? rdd_cps_bypass_data_s2 : ram_rdata;
  assign rd_check_s2 = rdd_cps_check_s2;

endmodule
