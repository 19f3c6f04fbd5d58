// Registered status of one half of the store buffer: space for the stores
// that may still arrive, the fence hold and drained. In lockstep the space
// rule assumes six more stores and three staging writes. In split mode it
// counts only the port cycles that its own earlier values allowed, and it
// credits fewer staging writes while the other half competes for the RAM.
module rdd_vsb_status (
    clk,
    rst_n,
    rdd_vsb_split,
    rdd_vsb_size,
    rdd_vsb_store_r1,
    rdd_vsb_store_r2,
    rdd_vsb_keep_r2,
    rdd_vsb_fence_r2,
    rdd_vsb_alloc0_r2,
    rdd_vsb_free_head,
    rbk_discard,
    rdd_vsb_count,
    rdd_vsb_count_next,
    rdd_vsb_stage_count,
    rdd_vsb_open_full,
    rdd_vsb_other_quiet,
    rdd_vsb_space_ok,
    rdd_vsb_fence_hold,
    rdd_vsb_drained
);

  `include "rdd_defs.vh"

  parameter STAGE_DEPTH = 8;

  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;
  localparam STAGE_COUNT_W = $clog2(STAGE_DEPTH) + 1;
  localparam SPACE_W = PTR_W + 1;
  // Stores that can reach the port after the space is computed and before
  // the ready it feeds falls: three port cycles of two lanes
  localparam [SPACE_W-1:0] ARRIVAL_STORES = 6;
  // Staging writes guaranteed to drain while those stores come in, alone on
  // the RAM write port and sharing it in round-robin turns with the other half
  localparam [SPACE_W-1:0] STAGE_DRAIN = 3;
  localparam [SPACE_W-1:0] STAGE_DRAIN_SHARED = 2;

  input wire clk;
  input wire rst_n;
  input wire rdd_vsb_split;
  input wire [SPACE_W-1:0] rdd_vsb_size;
  input wire [1:0] rdd_vsb_store_r1;
  input wire [1:0] rdd_vsb_store_r2;
  input wire [1:0] rdd_vsb_keep_r2;
  input wire [1:0] rdd_vsb_fence_r2;
  input wire rdd_vsb_alloc0_r2;
  input wire rdd_vsb_free_head;
  input wire rbk_discard;
  input wire [PTR_W-1:0] rdd_vsb_count;
  input wire [PTR_W-1:0] rdd_vsb_count_next;
  input wire [STAGE_COUNT_W-1:0] rdd_vsb_stage_count;
  input wire rdd_vsb_open_full;
  input wire rdd_vsb_other_quiet;
  output wire rdd_vsb_space_ok;
  output wire rdd_vsb_fence_hold;
  output wire rdd_vsb_drained;

  reg rdd_vsb_fence_hold_q;
  reg rdd_vsb_drained_q;
  reg rdd_vsb_space_ok_q;
  reg rdd_vsb_space_ok_qq;

  // Stores that may still arrive: the port cycle this value allows, and in
  // split mode the two before it only where earlier values allowed them
  wire [SPACE_W-1:0] rdd_vsb_arrivals = rdd_vsb_split ?
      {{(SPACE_W - 2) {1'b0}}, rdd_vsb_space_ok_qq, 1'b0} +
      {{(SPACE_W - 2) {1'b0}}, rdd_vsb_space_ok_q, 1'b0} + {{(SPACE_W - 2) {1'b0}}, 2'd2} :
      ARRIVAL_STORES;
  wire [SPACE_W-1:0] rdd_vsb_drain = (rdd_vsb_split && !rdd_vsb_other_quiet) ?
      STAGE_DRAIN_SHARED : STAGE_DRAIN;

  // Space for the stores that may still arrive
  wire [SPACE_W-1:0] rdd_vsb_inflight = {{(SPACE_W - 1) {1'b0}}, rdd_vsb_store_r1[0]} +
      {{(SPACE_W - 1) {1'b0}}, rdd_vsb_store_r1[1]} + {{(SPACE_W - 1) {1'b0}}, rdd_vsb_keep_r2[0]} +
      {{(SPACE_W - 1) {1'b0}}, rdd_vsb_keep_r2[1]};
  wire [SPACE_W-1:0] rdd_vsb_free_entries = rdd_vsb_size - {1'b0, rdd_vsb_count};
  wire [SPACE_W+1:0] rdd_vsb_stage_need = {{(SPACE_W + 2 - STAGE_COUNT_W) {1'b0}}, rdd_vsb_stage_count} +
      {{(SPACE_W + 1) {1'b0}}, rdd_vsb_open_full} + {2'b00, rdd_vsb_inflight} +
      {2'b00, rdd_vsb_arrivals};
  wire rdd_vsb_space_d = ({1'b0, rdd_vsb_free_entries} >= ({1'b0, rdd_vsb_inflight} + {1'b0, rdd_vsb_arrivals})) &
      (rdd_vsb_stage_need <= STAGE_DEPTH[SPACE_W+1:0] + {2'b00, rdd_vsb_drain});

  // Entries older than the youngest fence still waiting for a response
  reg [PTR_W-1:0] rdd_vsb_fence_count_q;
  reg [PTR_W-1:0] rdd_vsb_fence_count_next;
  wire [PTR_W-1:0] rdd_vsb_fence_base = rdd_vsb_fence_count_q -
      {{IDX_W{1'b0}}, rdd_vsb_free_head & (rdd_vsb_fence_count_q != {PTR_W{1'b0}})};
  wire [PTR_W-1:0] rdd_vsb_older_lane0 = rdd_vsb_count - {{IDX_W{1'b0}}, rdd_vsb_free_head};
  wire [PTR_W-1:0] rdd_vsb_older_lane1 = rdd_vsb_older_lane0 + {{IDX_W{1'b0}}, rdd_vsb_alloc0_r2};

  always @* begin
    if (rbk_discard) begin
      rdd_vsb_fence_count_next = (rdd_vsb_fence_base < rdd_vsb_count_next) ? rdd_vsb_fence_base :
          rdd_vsb_count_next;
    end else if (rdd_vsb_fence_r2[1]) begin
      rdd_vsb_fence_count_next = rdd_vsb_older_lane1;
    end else if (rdd_vsb_fence_r2[0]) begin
      rdd_vsb_fence_count_next = rdd_vsb_older_lane0;
    end else begin
      rdd_vsb_fence_count_next = rdd_vsb_fence_base;
    end
  end

  // Status registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_fence_count_q <= {PTR_W{1'b0}};
      rdd_vsb_fence_hold_q <= 1'b0;
      rdd_vsb_drained_q <= 1'b1;
      rdd_vsb_space_ok_q <= 1'b0;
      rdd_vsb_space_ok_qq <= 1'b0;
    end else begin
      rdd_vsb_fence_count_q <= rdd_vsb_fence_count_next;
      rdd_vsb_fence_hold_q <= rdd_vsb_fence_count_next != {PTR_W{1'b0}};
      rdd_vsb_drained_q <= (rdd_vsb_store_r1 == 2'b00) & (rdd_vsb_store_r2 == 2'b00) &
          (rdd_vsb_count == {PTR_W{1'b0}});
      rdd_vsb_space_ok_q <= rdd_vsb_space_d;
      rdd_vsb_space_ok_qq <= rdd_vsb_space_ok_q;
    end
  end

  assign rdd_vsb_fence_hold = rdd_vsb_fence_hold_q;
  assign rdd_vsb_drained = rdd_vsb_drained_q;
  assign rdd_vsb_space_ok = rdd_vsb_space_ok_q;

endmodule
