// Find-first free slot of one bank, feeding its prefetch queue
module rdd_rcm_ffs (
    clk,
    rst_n,
    free_bank,
    alloc_bank,
    queue_room,
    push_valid,
    push_row
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [RDD_BANK_SLOTS-1:0] free_bank;
  input wire [RDD_BANK_SLOTS-1:0] alloc_bank;
  input wire queue_room;
  output wire push_valid;
  output wire [RDD_ROW_W-1:0] push_row;

  reg rdd_rcm_cand_valid_q;
  reg [RDD_ROW_W-1:0] rdd_rcm_cand_row_q;
  reg [RDD_BANK_SLOTS-1:0] pushed_bit;
  reg [RDD_BANK_SLOTS-1:0] avail;
  reg cand_valid_d;
  reg [RDD_ROW_W-1:0] cand_row_d;

  assign push_valid = rdd_rcm_cand_valid_q && queue_room;
  assign push_row   = rdd_rcm_cand_row_q;

  // The free vector lags the matrix by a cycle. Slots pushed before this
  // cycle are already in the allocation row, and the one pushed now is
  // masked here, so no slot is found twice.
  always @(*) begin : mask_pushed
    integer row;

    pushed_bit = {RDD_BANK_SLOTS{1'b0}};
    for (row = 0; row < RDD_BANK_SLOTS; row = row + 1) begin
      if (push_valid && (rdd_rcm_cand_row_q == row[RDD_ROW_W-1:0])) begin
        pushed_bit[row] = 1'b1;
      end
    end
    avail = free_bank & ~alloc_bank & ~pushed_bit;
  end

  // Lowest free row
  always @(*) begin : first_free
    integer row;

    cand_valid_d = 1'b0;
    cand_row_d   = {RDD_ROW_W{1'b0}};
    for (row = RDD_BANK_SLOTS - 1; row >= 0; row = row - 1) begin
      if (avail[row]) begin
        cand_valid_d = 1'b1;
        cand_row_d   = row[RDD_ROW_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_rcm_cand_valid_q <= 1'b0;
      rdd_rcm_cand_row_q   <= {RDD_ROW_W{1'b0}};
    end else begin
      rdd_rcm_cand_valid_q <= cand_valid_d;
      rdd_rcm_cand_row_q   <= cand_row_d;
    end
  end

endmodule
