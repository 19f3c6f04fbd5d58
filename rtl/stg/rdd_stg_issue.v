// Compared core requests on their way to the fabric. Reads queue in order
// and the oldest sits in a slot whose cache line is looked up in the store
// buffer. Device reads, atomics and exclusive stores are special: they wait
// until everything before them has settled, are offered to the replay log,
// and go out alone only if the log did not answer them.
module rdd_stg_issue (
    clk,
    rst_n,
    ar_in_valid,
    ar_in_req,
    aw_in_valid,
    aw_in_req,
    w_in_valid,
    w_in_req,
    ar_hold_cnt,
    aw_hold_cnt,
    w_hold_cnt,
    main_ar_fire,
    main_aw_fire,
    main_w_fire,
    arready_d,
    awready_d,
    wready_d,
    cmp_mismatch_q,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    rbk_halt_req,
    rbk_busy,
    rbk_discard,
    err_uncorr,
    err_resync_start,
    stc_st_active,
    lookup_hit,
    vsb_fence_hold,
    vsb_drained,
    ivl_special_ok,
    rpl_full,
    rpl_ans_valid,
    rpl_ans_match,
    rpl_ans_resp,
    stg_lookup_line,
    stg_lookup_next_line,
    stg_lookup_load,
    stg_read_held,
    stg_rpl_req_valid,
    stg_rpl_req,
    stg_rpl_issue,
    stg_rpl_resp_valid,
    stg_rpl_resp,
    core_ar_valid,
    core_ar_req,
    core_ar_ready,
    core_aw_valid,
    core_aw_req,
    core_w_req,
    core_aw_want,
    core_aw_ready,
    core_idle,
    core_withdraw,
    chk_ar_shown,
    vote_hold,
    rd_room,
    r_space,
    b_space,
    r_core_fire,
    r_core_id,
    r_core_data,
    r_core_resp,
    r_core_last,
    b_core_fire,
    b_core_id,
    b_core_resp,
    ans_r_push,
    ans_r_data,
    ans_b_push,
    ans_b_data
);

  `include "rdd_defs.vh"

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam W_REQ_W = RDD_CMP_W_W - 1;
  localparam R_W = RDD_CORE_ID_W + RDD_AXI_DATA_W + 3;
  localparam B_W = RDD_CORE_ID_W + 2;

  // Fields of the request words, AR {id, addr, len, size, burst, lock, cache,
  // prot} and AW the same followed by user
  localparam AR_CACHE_LSB = 3;
  localparam AR_SIZE_LSB = 10;
  localparam AR_ADDR_LSB = 21;
  localparam AR_ID_LSB = 61;
  localparam AW_SIZE_LSB = 14;
  localparam AW_ADDR_LSB = 25;
  localparam AW_ID_LSB = 65;

  // Reads in flight between the core port and the slot
  localparam RD_CREDITS = 4;
  localparam CNT_W = $clog2(RD_CREDITS + 1);

  localparam [2:0] SP_IDLE = 3'd0;
  localparam [2:0] SP_ASK = 3'd1;
  localparam [2:0] SP_ANS = 3'd2;
  localparam [2:0] SP_SEND = 3'd3;
  localparam [2:0] SP_WAIT = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire ar_in_valid;
  input wire [AR_REQ_W-1:0] ar_in_req;
  input wire aw_in_valid;
  input wire [AW_REQ_W-1:0] aw_in_req;
  input wire w_in_valid;
  input wire [W_REQ_W-1:0] w_in_req;
  input wire [2:0] ar_hold_cnt;
  input wire [2:0] aw_hold_cnt;
  input wire [2:0] w_hold_cnt;
  input wire main_ar_fire;
  input wire main_aw_fire;
  input wire main_w_fire;
  output wire arready_d;
  output wire awready_d;
  output wire wready_d;
  input wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire rbk_halt_req;
  input wire rbk_busy;
  input wire rbk_discard;
  input wire err_uncorr;
  input wire err_resync_start;
  input wire stc_st_active;
  input wire lookup_hit;
  input wire vsb_fence_hold;
  input wire vsb_drained;
  input wire ivl_special_ok;
  input wire rpl_full;
  input wire rpl_ans_valid;
  input wire rpl_ans_match;
  input wire [RDD_RPL_RESP_W-1:0] rpl_ans_resp;
  output wire [RDD_LINE_W-1:0] stg_lookup_line;
  // The line the slot loads when it takes the next queued read, and the load
  output wire [RDD_LINE_W-1:0] stg_lookup_next_line;
  output wire stg_lookup_load;
  output wire stg_read_held;
  output wire stg_rpl_req_valid;
  output wire [RDD_RPL_REQ_W-1:0] stg_rpl_req;
  output wire stg_rpl_issue;
  output wire stg_rpl_resp_valid;
  output wire [RDD_RPL_RESP_W-1:0] stg_rpl_resp;
  output wire core_ar_valid;
  output wire [AR_REQ_W-1:0] core_ar_req;
  input wire core_ar_ready;
  output wire core_aw_valid;
  output wire [AW_REQ_W-1:0] core_aw_req;
  output wire [W_REQ_W-1:0] core_w_req;
  output wire core_aw_want;
  input wire core_aw_ready;
  input wire core_idle;
  input wire core_withdraw;
  input wire chk_ar_shown;
  output wire vote_hold;
  input wire rd_room;
  input wire r_space;
  input wire b_space;
  input wire r_core_fire;
  input wire [RDD_CORE_ID_W-1:0] r_core_id;
  input wire [RDD_AXI_DATA_W-1:0] r_core_data;
  input wire [1:0] r_core_resp;
  input wire r_core_last;
  input wire b_core_fire;
  input wire [RDD_CORE_ID_W-1:0] b_core_id;
  input wire [1:0] b_core_resp;
  output wire ans_r_push;
  output wire [R_W-1:0] ans_r_data;
  output wire ans_b_push;
  output wire [B_W-1:0] ans_b_data;

  wire flush = rbk_halt_req | rbk_discard;

  // Issue block
  wire cmp_dirty = |cmp_mismatch_q;
  wire mismatch_now = (cmp_dirty & !stc_st_active) |
                      (sig_cmp_valid & sig_cmp_mismatch & !sig_cmp_test) | err_resync_start;
  reg block_q;

  // The flag carries a mismatch until the halt or the uncorrectable state
  // that it leads to takes over the block.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= 1'b0;
    end else begin
      block_q <= !(rbk_halt_req | err_uncorr) & (block_q | mismatch_now);
    end
  end

  wire blocked = block_q | mismatch_now | cmp_dirty | rbk_busy | err_uncorr | rbk_halt_req;

  assign vote_hold = mismatch_now;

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
      .push(ar_in_valid),
      .push_data(ar_in_req),
      .pop(rq_pop),
      .pop_data(rq_head),
      .empty(rq_empty),
      .full(rq_full),
      .count(rq_count)
  );

  reg slot_valid_q;
  reg [AR_REQ_W-1:0] slot_q;
  reg [RDD_LINE_W-1:0] lookup_line_q;
  reg read_held_q;

  wire [RDD_CORE_ID_W-1:0] slot_id = slot_q[AR_ID_LSB+:RDD_CORE_ID_W];
  wire [RDD_PADDR_W-1:0] slot_addr = slot_q[AR_ADDR_LSB+:RDD_PADDR_W];
  wire [2:0] slot_size = slot_q[AR_SIZE_LSB+:3];
  wire slot_special = !slot_q[AR_CACHE_LSB+1];

  // Write pair of a special request
  reg wp_aw_valid_q;
  reg wp_w_valid_q;
  reg [AW_REQ_W-1:0] wp_aw_q;
  reg [W_REQ_W-1:0] wp_w_q;

  wire [RDD_CORE_ID_W-1:0] wp_id = wp_aw_q[AW_ID_LSB+:RDD_CORE_ID_W];
  wire [RDD_PADDR_W-1:0] wp_addr = wp_aw_q[AW_ADDR_LSB+:RDD_PADDR_W];
  wire [2:0] wp_size = wp_aw_q[AW_SIZE_LSB+:3];
  wire [RDD_AXI_USER_W-1:0] wp_user = wp_aw_q[RDD_AXI_USER_W-1:0];
  wire [RDD_AXI_DATA_W-1:0] wp_wdata = wp_w_q[W_REQ_W-1-:RDD_AXI_DATA_W];
  wire [RDD_AXI_STRB_W-1:0] wp_wstrb = wp_w_q[RDD_AXI_STRB_W:1];

  wire wp_ready = wp_aw_valid_q & wp_w_valid_q;

  // Special request engine
  reg [2:0] sp_state_q;
  reg sp_wp_q;
  reg sp_cancel_q;
  reg [RDD_CORE_ID_W-1:0] sp_id_q;
  reg sp_need_r_q;
  reg sp_need_b_q;
  reg sp_got_r_q;
  reg sp_got_b_q;
  reg [RDD_AXI_DATA_W-1:0] sp_rdata_q;
  reg [1:0] sp_rresp_q;
  reg [1:0] sp_bresp_q;
  reg rpl_req_valid_q;
  reg [RDD_RPL_REQ_W-1:0] rpl_req_q;
  reg rpl_issue_q;
  reg rpl_resp_valid_q;
  reg [RDD_RPL_RESP_W-1:0] rpl_resp_q;

  wire head_special = wp_ready | (slot_valid_q & slot_special);
  wire [1:0] head_kind = !wp_ready ? RDD_RPL_DEV_READ :
                         (wp_user != RDD_AMO_NONE) ? RDD_RPL_ATOMIC : RDD_RPL_EXCL;
  wire [RDD_RPL_REQ_W-1:0] head_req = wp_ready ?
      {head_kind, wp_id, wp_addr, wp_size, wp_user, wp_wdata, wp_wstrb} :
      {head_kind, slot_id, slot_addr, slot_size, {RDD_AXI_USER_W{1'b0}},
       {RDD_AXI_DATA_W{1'b0}}, {RDD_AXI_STRB_W{1'b0}}};

  // A full log does not hold back the ask, because a replayed request takes
  // its answer from an entry it already has. Only a request that the log did
  // not answer needs a new entry, so it waits in the send state for room.
  wire sp_start = (sp_state_q == SP_IDLE) & head_special & !blocked & !flush & ivl_special_ok &
                  vsb_drained & core_idle & r_space & b_space;
  wire sp_cancel = sp_cancel_q | flush | err_uncorr;
  wire sp_answered = (sp_state_q == SP_ANS) & !sp_cancel & rpl_ans_valid;
  wire sp_send_room = (sp_state_q == SP_SEND) & !rpl_full;
  wire sp_send_ok = sp_send_room & !blocked & !flush;
  wire sp_fire = sp_wp_q ? (core_aw_valid & core_aw_ready) : (core_ar_valid & core_ar_ready);
  wire sp_sent = (sp_state_q == SP_SEND) & sp_fire;

  wire r_hit = (sp_state_q == SP_WAIT) & sp_need_r_q & !sp_got_r_q & r_core_fire &
               (r_core_id == sp_id_q);
  wire b_hit = (sp_state_q == SP_WAIT) & sp_need_b_q & !sp_got_b_q & b_core_fire &
               (b_core_id == sp_id_q);
  wire r_done = !sp_need_r_q | sp_got_r_q | (r_hit & r_core_last);
  wire b_done = !sp_need_b_q | sp_got_b_q | b_hit;
  wire sp_withdrawn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_state_q <= SP_IDLE;
      sp_wp_q <= 1'b0;
      sp_cancel_q <= 1'b0;
      sp_id_q <= {RDD_CORE_ID_W{1'b0}};
      sp_need_r_q <= 1'b0;
      sp_need_b_q <= 1'b0;
      sp_got_r_q <= 1'b0;
      sp_got_b_q <= 1'b0;
      sp_rdata_q <= {RDD_AXI_DATA_W{1'b0}};
      sp_rresp_q <= 2'b00;
      sp_bresp_q <= 2'b00;
      rpl_req_valid_q <= 1'b0;
      rpl_req_q <= {RDD_RPL_REQ_W{1'b0}};
      rpl_issue_q <= 1'b0;
      rpl_resp_valid_q <= 1'b0;
      rpl_resp_q <= {RDD_RPL_RESP_W{1'b0}};
    end else begin
      rpl_req_valid_q  <= 1'b0;
      rpl_issue_q      <= 1'b0;
      rpl_resp_valid_q <= 1'b0;
      case (sp_state_q)
        SP_IDLE: begin
          if (sp_start) begin
            sp_state_q <= SP_ASK;
            sp_wp_q <= wp_ready;
            sp_cancel_q <= 1'b0;
            sp_id_q <= wp_ready ? wp_id : slot_id;
            sp_need_r_q <= (head_kind != RDD_RPL_EXCL);
            sp_need_b_q <= (head_kind != RDD_RPL_DEV_READ);
            rpl_req_valid_q <= 1'b1;
            rpl_req_q <= head_req;
          end
        end
        SP_ASK: begin
          sp_state_q <= SP_ANS;
          if (flush) begin
            sp_cancel_q <= 1'b1;
          end
        end
        SP_ANS: begin
          if (sp_cancel | rpl_ans_valid) begin
            sp_state_q <= SP_IDLE;
          end else begin
            sp_state_q <= SP_SEND;
          end
        end
        SP_SEND: begin
          if (flush | err_uncorr) begin
            sp_state_q <= SP_IDLE;
          end else if (sp_fire) begin
            sp_state_q  <= SP_WAIT;
            sp_got_r_q  <= 1'b0;
            sp_got_b_q  <= 1'b0;
            sp_rdata_q  <= {RDD_AXI_DATA_W{1'b0}};
            sp_rresp_q  <= 2'b00;
            sp_bresp_q  <= 2'b00;
            rpl_issue_q <= 1'b1;
          end
        end
        SP_WAIT: begin
          if (sp_withdrawn) begin
            sp_state_q <= SP_IDLE;
          end
          if (r_hit) begin
            sp_rdata_q <= r_core_data;
            sp_rresp_q <= r_core_resp;
            sp_got_r_q <= r_core_last;
          end
          if (b_hit) begin
            sp_bresp_q <= b_core_resp;
            sp_got_b_q <= 1'b1;
          end
          if (r_done & b_done) begin
            sp_state_q <= SP_IDLE;
            rpl_resp_valid_q <= 1'b1;
            rpl_resp_q <= {
              r_hit ? r_core_data : sp_rdata_q,
              r_hit ? r_core_resp : sp_rresp_q,
              b_hit ? b_core_resp : sp_bresp_q
            };
          end
        end
        default: sp_state_q <= SP_IDLE;
      endcase
    end
  end

  // Log answers go to the core as its response
  assign ans_r_push = sp_answered & rpl_ans_match & sp_need_r_q;
  assign ans_b_push = sp_answered & rpl_ans_match & sp_need_b_q;
  assign ans_r_data = {sp_id_q, rpl_ans_resp[RDD_RPL_RESP_W-1:4], rpl_ans_resp[3:2], 1'b1};
  assign ans_b_data = {sp_id_q, rpl_ans_resp[1:0]};

  // Fabric requests
  wire normal_ok = slot_valid_q & !slot_special & !wp_ready & (sp_state_q == SP_IDLE) & !blocked &
                   !flush & !lookup_hit & !vsb_fence_hold & rd_room;

  assign core_ar_valid = normal_ok | (sp_send_ok & !sp_wp_q);
  assign core_ar_req = slot_q;
  assign core_aw_valid = sp_send_ok & sp_wp_q;
  assign core_aw_req = wp_aw_q;
  assign core_w_req = wp_w_q;
  assign core_aw_want = sp_send_room & sp_wp_q;

  wire sp_done_head = sp_answered | sp_sent;
  wire slot_consume = (normal_ok & core_ar_ready) | (sp_done_head & !sp_wp_q);
  wire wp_consume = sp_done_head & sp_wp_q;
  wire slot_free = !slot_valid_q | slot_consume;

  assign rq_pop = slot_free & !rq_empty & !flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_q <= {AR_REQ_W{1'b0}};
      lookup_line_q <= {RDD_LINE_W{1'b0}};
      read_held_q <= 1'b0;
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
      read_held_q <= slot_valid_q & !slot_special & lookup_hit & !flush;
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
      if (aw_in_valid) begin
        wp_aw_valid_q <= 1'b1;
        wp_aw_q <= aw_in_req;
      end
      if (w_in_valid) begin
        wp_w_valid_q <= 1'b1;
        wp_w_q <= w_in_req;
      end
    end
  end

  // Core-side readies, registered in the bundle, so they count every
  // request that may still arrive before they take effect
  wire [CNT_W:0] rd_inflight = {{(CNT_W - 2) {1'b0}}, ar_hold_cnt} + {1'b0, rq_count} +
                               {{CNT_W{1'b0}}, slot_valid_q} + {{CNT_W{1'b0}}, main_ar_fire};
  wire [3:0] aw_inflight = {1'b0, aw_hold_cnt} + {3'b000, wp_aw_valid_q} + {3'b000, main_aw_fire};
  wire [3:0] w_inflight = {1'b0, w_hold_cnt} + {3'b000, wp_w_valid_q} + {3'b000, main_w_fire};
  wire accept_ok = !rbk_halt_req & !err_uncorr;

  assign arready_d = accept_ok & (rd_inflight < RD_CREDITS);
  assign awready_d = accept_ok & (aw_inflight == 4'd0);
  assign wready_d = accept_ok & (w_inflight == 4'd0);

  assign stg_lookup_line = lookup_line_q;
  assign stg_lookup_next_line = rq_head[AR_ADDR_LSB+RDD_LINE_LSB+:RDD_LINE_W];
  assign stg_lookup_load = rq_pop;
  assign stg_read_held = read_held_q;
  assign stg_rpl_req_valid = rpl_req_valid_q;
  assign stg_rpl_req = rpl_req_q;
  assign stg_rpl_resp_valid = rpl_resp_valid_q;
  assign stg_rpl_resp = rpl_resp_q;

  // Log entry of a special request
  // The fabric master can still withdraw a special request until it shows, so we tell the log in
  // the cycle after it first shows. In split mode a read can wait there behind the checker's.
  reg  rpl_wait_q;
  reg  rpl_shown_q;

  wire rpl_sent = rpl_issue_q | rpl_wait_q;
  wire rpl_behind = !sp_wp_q & chk_ar_shown;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpl_wait_q  <= 1'b0;
      rpl_shown_q <= 1'b0;
    end else begin
      rpl_wait_q  <= rpl_sent & rpl_behind & !vote_hold & !core_withdraw;
      rpl_shown_q <= rpl_sent & !rpl_behind & !vote_hold;
    end
  end

  assign stg_rpl_issue = rpl_shown_q;
  assign sp_withdrawn  = core_withdraw;

endmodule
