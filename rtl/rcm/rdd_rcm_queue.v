// Prefetch queue of free rows for one bank, one push and up to two pops a cycle
module rdd_rcm_queue (
    clk,
    rst_n,
    push,
    push_row,
    pop_cnt,
    head0,
    head1,
    count,
    entries
);

  `include "rdd_defs.vh"

  parameter DEPTH = 8;

  localparam CNT_W = $clog2(DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [RDD_ROW_W-1:0] push_row;
  input wire [1:0] pop_cnt;
  output wire [RDD_ROW_W-1:0] head0;
  output wire [RDD_ROW_W-1:0] head1;
  output wire [CNT_W-1:0] count;
  output wire [DEPTH*RDD_ROW_W-1:0] entries;

  reg [RDD_ROW_W-1:0] rdd_rcm_entry_q[0:DEPTH-1];
  reg [CNT_W-1:0] rdd_rcm_count_q;
  reg [RDD_ROW_W-1:0] entry_d[0:DEPTH-1];
  wire [CNT_W-1:0] count_after_pop;

  assign count_after_pop = rdd_rcm_count_q - {{(CNT_W - 2) {1'b0}}, pop_cnt};

  // Shift out the popped rows and append the pushed one
  always @(*) begin : shift_entries
    integer slot;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      case (pop_cnt)
        2'd1: entry_d[slot] = rdd_rcm_entry_q[(slot+1)%DEPTH];
        2'd2: entry_d[slot] = rdd_rcm_entry_q[(slot+2)%DEPTH];
        default: entry_d[slot] = rdd_rcm_entry_q[slot];
      endcase
      if (push && (count_after_pop == slot[CNT_W-1:0])) begin
        entry_d[slot] = push_row;
      end
    end
  end

  // Queue contents are data and need no reset.
  always @(posedge clk) begin : entry_regs
    integer slot;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      rdd_rcm_entry_q[slot] <= entry_d[slot];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_rcm_count_q <= {CNT_W{1'b0}};
    end else begin
      rdd_rcm_count_q <= count_after_pop + {{(CNT_W - 1) {1'b0}}, push};
    end
  end

  genvar idx;
  generate
    for (idx = 0; idx < DEPTH; idx = idx + 1) begin : g_entry
      assign entries[idx*RDD_ROW_W+:RDD_ROW_W] = rdd_rcm_entry_q[idx];
    end
  endgenerate

  assign head0 = rdd_rcm_entry_q[0];
  assign head1 = rdd_rcm_entry_q[1];
  assign count = rdd_rcm_count_q;

endmodule
