// Outstanding core transactions at the fabric, per core and per ID. Each
// core's totals give its idle and read room flags. While the cores are halted
// the per-ID counts mark every outstanding response for dropping, and since
// responses of one ID return in order, the marked ones are exactly the next
// ones to come back for that ID.
module rdd_stg_count (
    clk,
    rst_n,
    dropping,
    ar_load,
    ar_id,
    aw_fire,
    aw_atomic,
    aw_id,
    ar_void,
    ar_void_id,
    head_rd_void,
    head_wr_void,
    head_key,
    r_fire,
    r_last,
    r_key,
    b_fire,
    b_key,
    r_dropped,
    b_dropped,
    core_idle,
    rd_room
);

  `include "rdd_defs.vh"

  // Index 0 is the main core and 1 the checker, also as the top bit of a key
  localparam CORES = 2;
  localparam IDS = 1 << RDD_CORE_ID_W;
  localparam KEY_W = RDD_CORE_ID_W + 1;
  localparam KEYS = CORES * IDS;
  localparam RD_OUT_MAX = 8;
  localparam RD_CNT_W = 4;
  localparam WR_CNT_W = 2;

  input wire clk;
  input wire rst_n;
  input wire dropping;
  input wire [CORES-1:0] ar_load;
  input wire [CORES*RDD_CORE_ID_W-1:0] ar_id;
  input wire [CORES-1:0] aw_fire;
  input wire [CORES-1:0] aw_atomic;
  input wire [CORES*RDD_CORE_ID_W-1:0] aw_id;
  input wire [CORES-1:0] ar_void;
  input wire [CORES*RDD_CORE_ID_W-1:0] ar_void_id;
  input wire head_rd_void;
  input wire head_wr_void;
  input wire [KEY_W-1:0] head_key;
  input wire r_fire;
  input wire r_last;
  input wire [KEY_W-1:0] r_key;
  input wire b_fire;
  input wire [KEY_W-1:0] b_key;
  output wire r_dropped;
  output wire b_dropped;
  output wire [CORES-1:0] core_idle;
  output wire [CORES-1:0] rd_room;

  wire rd_end = r_fire & r_last;

  // Totals of each core
  genvar core;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      reg [RD_CNT_W-1:0] rd_total_q;
      reg [WR_CNT_W-1:0] wr_total_q;

      // An atomic returns its old value on R, so it counts as a read as well
      wire rd_start = ar_load[core] | (aw_fire[core] & aw_atomic[core]);
      wire rd_stop = rd_end & (r_key[KEY_W-1] == core);
      wire rd_head_void = head_rd_void & (head_key[KEY_W-1] == core);
      wire wr_stop = b_fire & (b_key[KEY_W-1] == core);
      wire wr_head_void = head_wr_void & (head_key[KEY_W-1] == core);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_total_q <= {RD_CNT_W{1'b0}};
          wr_total_q <= {WR_CNT_W{1'b0}};
        end else begin
          rd_total_q <= rd_total_q + {{(RD_CNT_W - 1) {1'b0}}, rd_start} -
                        {{(RD_CNT_W - 1) {1'b0}}, rd_stop} -
                        {{(RD_CNT_W - 1) {1'b0}}, ar_void[core]} -
                        {{(RD_CNT_W - 1) {1'b0}}, rd_head_void};
          wr_total_q <= wr_total_q + {{(WR_CNT_W - 1) {1'b0}}, aw_fire[core]} -
                        {{(WR_CNT_W - 1) {1'b0}}, wr_stop} -
                        {{(WR_CNT_W - 1) {1'b0}}, wr_head_void};
        end
      end

      assign core_idle[core] = (rd_total_q == {RD_CNT_W{1'b0}}) & (wr_total_q == {WR_CNT_W{1'b0}});
      assign rd_room[core]   = (rd_total_q < RD_OUT_MAX);
    end
  endgenerate

  // Per-ID counts, the checker's keys above the main core's
  reg [KEYS*RD_CNT_W-1:0] rd_out_q;
  reg [KEYS*RD_CNT_W-1:0] rd_drop_q;
  reg [KEYS*WR_CNT_W-1:0] wr_out_q;
  reg [KEYS*WR_CNT_W-1:0] wr_drop_q;
  wire [KEYS-1:0] rd_drop_nz;
  wire [KEYS-1:0] wr_drop_nz;

  genvar key;
  generate
    for (key = 0; key < KEYS; key = key + 1) begin : g_id
      wire rd_inc = (ar_load[0] & ({1'b0, ar_id[0+:RDD_CORE_ID_W]} == key)) |
                    (aw_fire[0] & aw_atomic[0] & ({1'b0, aw_id[0+:RDD_CORE_ID_W]} == key)) |
                    (ar_load[1] & ({1'b1, ar_id[RDD_CORE_ID_W+:RDD_CORE_ID_W]} == key)) |
                    (aw_fire[1] & aw_atomic[1] &
                     ({1'b1, aw_id[RDD_CORE_ID_W+:RDD_CORE_ID_W]} == key));
      wire rd_dec = rd_end & (r_key == key);
      wire rd_void = (ar_void[0] & ({1'b0, ar_void_id[0+:RDD_CORE_ID_W]} == key)) |
                     (ar_void[1] & ({1'b1, ar_void_id[RDD_CORE_ID_W+:RDD_CORE_ID_W]} == key)) |
                     (head_rd_void & (head_key == key));
      wire wr_inc = (aw_fire[0] & ({1'b0, aw_id[0+:RDD_CORE_ID_W]} == key)) |
                    (aw_fire[1] & ({1'b1, aw_id[RDD_CORE_ID_W+:RDD_CORE_ID_W]} == key));
      wire wr_dec = b_fire & (b_key == key);
      wire wr_void = head_wr_void & (head_key == key);
      wire [RD_CNT_W-1:0] rd_out = rd_out_q[key*RD_CNT_W+:RD_CNT_W];
      wire [RD_CNT_W-1:0] rd_drop = rd_drop_q[key*RD_CNT_W+:RD_CNT_W];
      wire [WR_CNT_W-1:0] wr_out = wr_out_q[key*WR_CNT_W+:WR_CNT_W];
      wire [WR_CNT_W-1:0] wr_drop = wr_drop_q[key*WR_CNT_W+:WR_CNT_W];
      wire [RD_CNT_W-1:0] rd_out_next = rd_out + {{(RD_CNT_W - 1) {1'b0}}, rd_inc} -
                                        {{(RD_CNT_W - 1) {1'b0}}, rd_dec} -
                                        {{(RD_CNT_W - 1) {1'b0}}, rd_void};
      wire [WR_CNT_W-1:0] wr_out_next = wr_out + {{(WR_CNT_W - 1) {1'b0}}, wr_inc} -
                                        {{(WR_CNT_W - 1) {1'b0}}, wr_dec} -
                                        {{(WR_CNT_W - 1) {1'b0}}, wr_void};

      assign rd_drop_nz[key] = (rd_drop != {RD_CNT_W{1'b0}});
      assign wr_drop_nz[key] = (wr_drop != {WR_CNT_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_out_q[key*RD_CNT_W+:RD_CNT_W]  <= {RD_CNT_W{1'b0}};
          rd_drop_q[key*RD_CNT_W+:RD_CNT_W] <= {RD_CNT_W{1'b0}};
          wr_out_q[key*WR_CNT_W+:WR_CNT_W]  <= {WR_CNT_W{1'b0}};
          wr_drop_q[key*WR_CNT_W+:WR_CNT_W] <= {WR_CNT_W{1'b0}};
        end else begin
          rd_out_q[key*RD_CNT_W+:RD_CNT_W] <= rd_out_next;
          wr_out_q[key*WR_CNT_W+:WR_CNT_W] <= wr_out_next;
          if (dropping) begin
            rd_drop_q[key*RD_CNT_W+:RD_CNT_W] <= rd_out_next;
            wr_drop_q[key*WR_CNT_W+:WR_CNT_W] <= wr_out_next;
          end else begin
            rd_drop_q[key*RD_CNT_W+:RD_CNT_W] <= rd_drop -
                {{(RD_CNT_W - 1) {1'b0}}, rd_dec & rd_drop_nz[key]};
            wr_drop_q[key*WR_CNT_W+:WR_CNT_W] <= wr_drop -
                {{(WR_CNT_W - 1) {1'b0}}, wr_dec & wr_drop_nz[key]};
          end
        end
      end
    end
  endgenerate

  assign r_dropped = rd_drop_nz[r_key];
  assign b_dropped = wr_drop_nz[b_key];

endmodule
