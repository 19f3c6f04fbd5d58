// Self-test sequencer for the comparator groups and the signature path.
// A test runs once after reset and again on each software request, which first halts the pair
// and waits for every pending interval to resolve. We then force a difference into one compare
// group at a time and into the signature path, and check that each shows up in exactly the
// expected cycle and nowhere else. The outcome is kept for the status registers, and a miss
// raises one latent-fault pulse when the test ends.
module rdd_stc_test (
    clk,
    rst_n,
    st_request,
    cmp_mismatch_q,
    sig_cmp_valid,
    sig_cmp_mismatch,
    sig_cmp_test,
    ivl_pending_cnt,
    rbk_busy,
    rbk_halted,
    err_rollback_start,
    err_uncorr,
    stc_cmp_inject,
    stc_sig_test,
    stc_st_active,
    stc_st_halt,
    stc_boot_done,
    stc_st_miss,
    stc_st_end,
    st_busy,
    st_done,
    st_pass,
    st_cmp_detect,
    st_sig_detect
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire st_request;
  input wire [RDD_CMP_GROUPS-1:0] cmp_mismatch_q;
  input wire sig_cmp_valid;
  input wire sig_cmp_mismatch;
  input wire sig_cmp_test;
  input wire [RDD_PEND_CNT_W-1:0] ivl_pending_cnt;
  input wire rbk_busy;
  input wire rbk_halted;
  input wire err_rollback_start;
  input wire err_uncorr;
  output reg [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  output reg stc_sig_test;
  output wire stc_st_active;
  output reg stc_st_halt;
  output reg stc_boot_done;
  output reg stc_st_miss;
  output reg stc_st_end;
  output wire st_busy;
  output reg st_done;
  output reg st_pass;
  output reg [RDD_CMP_GROUPS-1:0] st_cmp_detect;
  output reg st_sig_detect;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_LEAD = 3'd2;
  localparam [2:0] ST_CMP = 3'd3;
  localparam [2:0] ST_SIG = 3'd4;
  localparam [2:0] ST_FINISH = 3'd5;

  // Each group gets four cycles: inject, quiet, flag, quiet
  localparam SLOT_W = 2;
  localparam [SLOT_W-1:0] SLOT_FLAG = 2'd2;
  localparam [SLOT_W-1:0] SLOT_LAST = 2'd3;
  localparam GROUP_W = 3;
  localparam [GROUP_W-1:0] GROUP_LAST = RDD_CMP_GROUPS - 1;

  // The signature check runs one cycle past the expected compare
  localparam SIG_CNT_W = 3;
  localparam [SIG_CNT_W-1:0] SIG_FLAG = RDD_SIG_TEST_LAT;
  localparam [SIG_CNT_W-1:0] SIG_LAST = RDD_SIG_TEST_LAT + 1;

  reg [2:0] rdd_stc_state_q;
  reg rdd_stc_boot_q;
  reg rdd_stc_request_q;
  reg [GROUP_W-1:0] rdd_stc_group_q;
  reg [SLOT_W-1:0] rdd_stc_slot_q;
  reg [SIG_CNT_W-1:0] rdd_stc_sig_cnt_q;
  reg rdd_stc_ok_q;
  reg [RDD_CMP_GROUPS-1:0] rdd_stc_cmp_seen_q;
  reg rdd_stc_sig_seen_q;
  reg rdd_stc_active_q;

  wire [RDD_CMP_GROUPS-1:0] rdd_stc_group_bit = {{(RDD_CMP_GROUPS - 1) {1'b0}}, 1'b1} << rdd_stc_group_q;
  wire [RDD_CMP_GROUPS-1:0] rdd_stc_group_next_bit = rdd_stc_group_bit << 1;
  wire rdd_stc_pending_zero = (ivl_pending_cnt == {RDD_PEND_CNT_W{1'b0}});
  wire rdd_stc_ready = rbk_halted & ~rbk_busy & ~err_rollback_start & rdd_stc_pending_zero;

  // Rollback beside a test start
  // rbk_busy is registered after the start pulse, so we look at the pulse
  // itself. A recovered mismatch classified in the cycle we take rdd_stc_ready
  // starts its rollback in the lead cycle. We give the start back and wait for
  // the rollback to resume, and the mask drops in that same cycle so the
  // rollback never sees the test.
  wire rdd_stc_lead_abort = (rdd_stc_state_q == ST_LEAD) & ~rdd_stc_boot_q & err_rollback_start;
  assign stc_st_active = rdd_stc_active_q & ~rdd_stc_lead_abort;

  // Cycle checks
  wire [RDD_CMP_GROUPS-1:0] rdd_stc_cmp_expect = (rdd_stc_slot_q == SLOT_FLAG) ?
      rdd_stc_group_bit : {RDD_CMP_GROUPS{1'b0}};
  wire rdd_stc_cmp_hit = (cmp_mismatch_q == rdd_stc_cmp_expect);
  wire rdd_stc_sig_any = sig_cmp_valid & sig_cmp_test;
  wire rdd_stc_sig_hit = (rdd_stc_sig_cnt_q == SIG_FLAG) ?
      (rdd_stc_sig_any & sig_cmp_mismatch) : ~rdd_stc_sig_any;
  wire rdd_stc_all_seen = (&rdd_stc_cmp_seen_q) & rdd_stc_sig_seen_q;

  assign st_busy = (rdd_stc_state_q != ST_IDLE) | rdd_stc_request_q | rdd_stc_boot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_stc_state_q <= ST_IDLE;
      rdd_stc_boot_q <= 1'b1;
      rdd_stc_request_q <= 1'b0;
      rdd_stc_group_q <= {GROUP_W{1'b0}};
      rdd_stc_slot_q <= {SLOT_W{1'b0}};
      rdd_stc_sig_cnt_q <= {SIG_CNT_W{1'b0}};
      rdd_stc_ok_q <= 1'b0;
      rdd_stc_cmp_seen_q <= {RDD_CMP_GROUPS{1'b0}};
      rdd_stc_sig_seen_q <= 1'b0;
      stc_cmp_inject <= {RDD_CMP_GROUPS{1'b0}};
      stc_sig_test <= 1'b0;
      rdd_stc_active_q <= 1'b0;
      stc_st_halt <= 1'b0;
      stc_boot_done <= 1'b0;
      stc_st_miss <= 1'b0;
      stc_st_end <= 1'b0;
      st_done <= 1'b0;
      st_pass <= 1'b0;
      st_cmp_detect <= {RDD_CMP_GROUPS{1'b0}};
      st_sig_detect <= 1'b0;
    end else begin
      stc_cmp_inject <= {RDD_CMP_GROUPS{1'b0}};
      stc_sig_test <= 1'b0;
      stc_st_miss <= 1'b0;
      stc_st_end <= 1'b0;
      if (st_request) begin
        rdd_stc_request_q <= 1'b1;
      end

      case (rdd_stc_state_q)
        ST_IDLE: begin
          if (rdd_stc_boot_q) begin
            rdd_stc_state_q  <= ST_LEAD;
            rdd_stc_active_q <= 1'b1;
          end else if (rdd_stc_request_q) begin
            // An uncorrectable pair stays halted until reset, so a request then is dropped
            rdd_stc_request_q <= st_request;
            if (!err_uncorr) begin
              rdd_stc_state_q <= ST_WAIT;
              stc_st_halt <= 1'b1;
            end
          end
        end

        ST_WAIT: begin
          if (err_uncorr) begin
            rdd_stc_state_q <= ST_IDLE;
            stc_st_halt <= 1'b0;
          end else if (rdd_stc_ready) begin
            rdd_stc_state_q  <= ST_LEAD;
            rdd_stc_active_q <= 1'b1;
          end
        end

        // One quiet cycle with the mask up before the first injection
        ST_LEAD: begin
          if (rdd_stc_lead_abort) begin
            rdd_stc_state_q  <= ST_WAIT;
            rdd_stc_active_q <= 1'b0;
          end else begin
            rdd_stc_state_q <= ST_CMP;
            rdd_stc_group_q <= {GROUP_W{1'b0}};
            rdd_stc_slot_q <= {SLOT_W{1'b0}};
            rdd_stc_cmp_seen_q <= {RDD_CMP_GROUPS{1'b0}};
            rdd_stc_sig_seen_q <= 1'b0;
            stc_cmp_inject <= {{(RDD_CMP_GROUPS - 1) {1'b0}}, 1'b1};
          end
        end

        ST_CMP: begin
          rdd_stc_slot_q <= rdd_stc_slot_q + 1'b1;
          rdd_stc_ok_q   <= ((rdd_stc_slot_q == {SLOT_W{1'b0}}) | rdd_stc_ok_q) & rdd_stc_cmp_hit;
          if (rdd_stc_slot_q == SLOT_LAST) begin
            rdd_stc_cmp_seen_q <= rdd_stc_cmp_seen_q |
                ((rdd_stc_ok_q & rdd_stc_cmp_hit) ? rdd_stc_group_bit : {RDD_CMP_GROUPS{1'b0}});
            if (rdd_stc_group_q == GROUP_LAST) begin
              rdd_stc_state_q <= ST_SIG;
              rdd_stc_sig_cnt_q <= {SIG_CNT_W{1'b0}};
              stc_sig_test <= 1'b1;
            end else begin
              rdd_stc_group_q <= rdd_stc_group_q + 1'b1;
              stc_cmp_inject  <= rdd_stc_group_next_bit;
            end
          end
        end

        ST_SIG: begin
          rdd_stc_sig_cnt_q <= rdd_stc_sig_cnt_q + 1'b1;
          rdd_stc_ok_q <= ((rdd_stc_sig_cnt_q == {SIG_CNT_W{1'b0}}) | rdd_stc_ok_q) &
              rdd_stc_sig_hit;
          if (rdd_stc_sig_cnt_q == SIG_LAST) begin
            rdd_stc_state_q <= ST_FINISH;
            rdd_stc_sig_seen_q <= rdd_stc_ok_q & rdd_stc_sig_hit;
            rdd_stc_active_q <= 1'b0;
            stc_st_end <= 1'b1;
            stc_st_miss <= ~((&rdd_stc_cmp_seen_q) & rdd_stc_ok_q & rdd_stc_sig_hit);
            if (rdd_stc_boot_q) begin
              stc_boot_done <= 1'b1;
            end else begin
              stc_st_halt <= 1'b0;
            end
          end
        end

        ST_FINISH: begin
          rdd_stc_state_q <= ST_IDLE;
          rdd_stc_boot_q <= 1'b0;
          st_done <= 1'b1;
          st_pass <= rdd_stc_all_seen;
          st_cmp_detect <= rdd_stc_cmp_seen_q;
          st_sig_detect <= rdd_stc_sig_seen_q;
        end

        default: rdd_stc_state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
