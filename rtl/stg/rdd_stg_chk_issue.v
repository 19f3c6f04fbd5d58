// Request path of the checker core in split mode. Its reads pass a port
// register and a queue into a slot whose line is looked up in the checker's
// half of the store buffer. A device read, atomic or exclusive store waits
// until every older checker store has its write response and nothing else of
// the checker is outstanding, and then goes out alone. Nothing here is
// compared or logged.
module rdd_stg_chk_issue (
    clk,
    rst_n,
    split,
    ar_fire,
    ar_req,
    aw_fire,
    aw_req,
    w_fire,
    w_req,
    arready_d,
    awready_d,
    wready_d,
    rbk_halt_req,
    rbk_busy,
    rbk_discard,
    err_uncorr,
    lookup_hit,
    vsb_chk_fence_hold,
    vsb_chk_drained,
    stg_chk_lookup_line,
    stg_chk_lookup_next_line,
    stg_chk_lookup_load,
    chk_ar_valid,
    chk_ar_req,
    chk_ar_ready,
    chk_aw_valid,
    chk_aw_req,
    chk_w_req,
    chk_aw_want,
    chk_aw_ready,
    chk_idle,
    chk_rd_room
);

  `include "rdd_defs.vh"

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam W_REQ_W = RDD_CMP_W_W - 1;

  // Fields of the AR request word {id, addr, len, size, burst, lock, cache, prot}
  localparam AR_CACHE_LSB = 3;
  localparam AR_ADDR_LSB = 21;

  // Reads in flight between the core port and the slot
  localparam RD_CREDITS = 4;
  localparam CNT_W = $clog2(RD_CREDITS + 1);

  localparam [1:0] SP_IDLE = 2'd0;
  localparam [1:0] SP_SEND = 2'd1;
  localparam [1:0] SP_WAIT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire split;
  input wire ar_fire;
  input wire [AR_REQ_W-1:0] ar_req;
  input wire aw_fire;
  input wire [AW_REQ_W-1:0] aw_req;
  input wire w_fire;
  input wire [W_REQ_W-1:0] w_req;
  output wire arready_d;
  output wire awready_d;
  output wire wready_d;
  input wire rbk_halt_req;
  input wire rbk_busy;
  input wire rbk_discard;
  input wire err_uncorr;
  input wire lookup_hit;
  input wire vsb_chk_fence_hold;
  input wire vsb_chk_drained;
  output wire [RDD_LINE_W-1:0] stg_chk_lookup_line;
  // The line the slot loads when it takes the next queued read, and the load
  output wire [RDD_LINE_W-1:0] stg_chk_lookup_next_line;
  output wire stg_chk_lookup_load;
  output wire chk_ar_valid;
  output wire [AR_REQ_W-1:0] chk_ar_req;
  input wire chk_ar_ready;
  output wire chk_aw_valid;
  output wire [AW_REQ_W-1:0] chk_aw_req;
  output wire [W_REQ_W-1:0] chk_w_req;
  output wire chk_aw_want;
  input wire chk_aw_ready;
  input wire chk_idle;
  input wire chk_rd_room;

  wire flush = rbk_halt_req | rbk_discard;
  wire blocked = !split | rbk_halt_req | rbk_busy | err_uncorr;

  // Port register
  // A read issued in the cycle of a fence record reaches the slot three
  // cycles later, in the first cycle of the buffer's fence hold.
  reg in_valid_q;
  reg [AR_REQ_W-1:0] in_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= ar_fire & !flush;
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      in_q <= ar_req;
    end
  end

  // Read queue and slot
  wire [AR_REQ_W-1:0] rq_head;
  wire rq_empty;
  // Queue status is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire rq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CNT_W-1:0] rq_count;
  wire rq_pop;

  rdd_fifo #(
      .WIDTH(AR_REQ_W),
      .DEPTH(RD_CREDITS)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .push(in_valid_q),
      .push_data(in_q),
      .pop(rq_pop),
      .pop_data(rq_head),
      .empty(rq_empty),
      .full(rq_full),
      .count(rq_count)
  );

  reg slot_valid_q;
  reg [AR_REQ_W-1:0] slot_q;
  reg [RDD_LINE_W-1:0] lookup_line_q;

  wire slot_special = !slot_q[AR_CACHE_LSB+1];

  // Write pair of an atomic or exclusive store
  reg wp_aw_valid_q;
  reg wp_w_valid_q;
  reg [AW_REQ_W-1:0] wp_aw_q;
  reg [W_REQ_W-1:0] wp_w_q;

  wire wp_ready = wp_aw_valid_q & wp_w_valid_q;

  // Special request engine
  reg [1:0] sp_state_q;
  reg sp_wp_q;

  wire head_special = wp_ready | (slot_valid_q & slot_special);
  wire sp_start = (sp_state_q == SP_IDLE) & head_special & !blocked & !flush & vsb_chk_drained &
                  chk_idle;
  wire sp_send_ok = (sp_state_q == SP_SEND) & !blocked & !flush;
  wire sp_fire = sp_wp_q ? (chk_aw_valid & chk_aw_ready) : (chk_ar_valid & chk_ar_ready);
  wire sp_sent = (sp_state_q == SP_SEND) & sp_fire;

  // The wait ends when the checker has nothing outstanding, which counts
  // every response of the request from the cycle after its send.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_state_q <= SP_IDLE;
      sp_wp_q <= 1'b0;
    end else begin
      case (sp_state_q)
        SP_IDLE: begin
          if (sp_start) begin
            sp_state_q <= SP_SEND;
            sp_wp_q <= wp_ready;
          end
        end
        SP_SEND: begin
          if (flush | err_uncorr) begin
            sp_state_q <= SP_IDLE;
          end else if (sp_fire) begin
            sp_state_q <= SP_WAIT;
          end
        end
        SP_WAIT: begin
          if (flush | chk_idle) begin
            sp_state_q <= SP_IDLE;
          end
        end
        default: sp_state_q <= SP_IDLE;
      endcase
    end
  end

  // Fabric requests
  wire normal_ok = slot_valid_q & !slot_special & !wp_ready & (sp_state_q == SP_IDLE) & !blocked &
                   !flush & !lookup_hit & !vsb_chk_fence_hold & chk_rd_room;

  assign chk_ar_valid = normal_ok | (sp_send_ok & !sp_wp_q);
  assign chk_ar_req = slot_q;
  assign chk_aw_valid = sp_send_ok & sp_wp_q;
  assign chk_aw_req = wp_aw_q;
  assign chk_w_req = wp_w_q;
  assign chk_aw_want = split & (sp_state_q == SP_SEND) & sp_wp_q;

  wire slot_consume = (normal_ok & chk_ar_ready) | (sp_sent & !sp_wp_q);
  wire wp_consume = sp_sent & sp_wp_q;
  wire slot_free = !slot_valid_q | slot_consume;

  assign rq_pop = slot_free & !rq_empty & !flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_q <= {AR_REQ_W{1'b0}};
      lookup_line_q <= {RDD_LINE_W{1'b0}};
    end else begin
      if (flush) begin
        slot_valid_q <= 1'b0;
      end else if (slot_free) begin
        slot_valid_q <= !rq_empty;
      end
      if (rq_pop) begin
        slot_q <= rq_head;
        lookup_line_q <= rq_head[AR_ADDR_LSB+RDD_LINE_LSB+:RDD_LINE_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_aw_valid_q <= 1'b0;
      wp_w_valid_q <= 1'b0;
      wp_aw_q <= {AW_REQ_W{1'b0}};
      wp_w_q <= {W_REQ_W{1'b0}};
    end else if (flush) begin
      wp_aw_valid_q <= 1'b0;
      wp_w_valid_q  <= 1'b0;
    end else begin
      if (wp_consume) begin
        wp_aw_valid_q <= 1'b0;
        wp_w_valid_q  <= 1'b0;
      end
      if (aw_fire) begin
        wp_aw_valid_q <= 1'b1;
        wp_aw_q <= aw_req;
      end
      if (w_fire) begin
        wp_w_valid_q <= 1'b1;
        wp_w_q <= w_req;
      end
    end
  end

  // Core-side readies, registered in the bundle, so they count every
  // request that may still arrive before they take effect
  wire [CNT_W:0] rd_inflight = {{CNT_W{1'b0}}, in_valid_q} + {1'b0, rq_count} +
                               {{CNT_W{1'b0}}, slot_valid_q} + {{CNT_W{1'b0}}, ar_fire};
  wire accept_ok = !rbk_halt_req & !err_uncorr;

  assign arready_d = accept_ok & (rd_inflight < RD_CREDITS);
  assign awready_d = accept_ok & !wp_aw_valid_q & !aw_fire;
  assign wready_d = accept_ok & !wp_w_valid_q & !w_fire;

  assign stg_chk_lookup_line = lookup_line_q;
  assign stg_chk_lookup_next_line = rq_head[AR_ADDR_LSB+RDD_LINE_LSB+:RDD_LINE_W];
  assign stg_chk_lookup_load = rq_pop;

endmodule
