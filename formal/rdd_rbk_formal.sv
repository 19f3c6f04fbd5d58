// Proof harness for rdd_rbk on the reduced build
module rdd_rbk_formal (
    input wire clk,
    input wire rollback_pick,
`ifdef RDD_TRIPLE
    input wire resync_pick,
    input wire third_halt_ack_pick,
    input wire third_restore_ack_pick,
    input wire third_hold_pick,
`endif
    input wire self_test_pick,
    input wire boot_done_pick,
    input wire main_halt_ack_pick,
    input wire chk_halt_ack_pick,
    input wire main_restore_ack_pick,
    input wire chk_restore_ack_pick,
    input wire main_hold_pick,
    input wire chk_hold_pick,
    input wire rpl_head_excl,
    input wire [63:0] cps_live_pc,
    input wire [127:0] cps_rd_value
);

  `include "rdd_defs.vh"

  localparam RBK_CYCLES = RDD_PAIRS + RDD_CPS_RD_LAT + 5;
  localparam LENGTH_MAX = 72;
  // Halt at the checker's port three cycles after rdd_rbk, the acknowledge
  // within RDD_HALT_ACK_MAX, one more cycle into the port register
  localparam WAIT_MAX = RDD_HALT_ACK_MAX + 4;
  localparam RUN_MAX = WAIT_MAX + RBK_CYCLES + 2;
  localparam CNT_W = 8;

  // Reset in the first cycle only
  reg reset_done = 1'b0;
  wire rst_n = reset_done;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  wire rbk_halt_req;
  wire rbk_dc_inv;
  wire [1:0] rbk_rst_we;
  wire [3:0] rbk_rst_class;
  wire [9:0] rbk_rst_index;
  wire [2*RDD_XLEN-1:0] rbk_rst_value;
  wire rbk_resume;
  wire [RDD_XLEN-1:0] rbk_resume_pc;
  wire rbk_resume_excl;
  wire rbk_discard;
  wire rbk_rd_valid;
  wire [RDD_PAIR_W-1:0] rbk_rd_pair;
  wire rbk_restore_live;
  wire rbk_rewind;
  wire rbk_busy;
  wire rbk_window;
  wire rbk_halted;
  wire rbk_halt_timeout;
  wire rbk_restore_timeout;
  wire rbk_done;

  reg boot_done_q;
  reg boot_over_q;
  reg main_ack_q;
  reg chk_ack_q;
  reg main_rack_q;
  reg chk_rack_q;
  reg [RDD_CPS_RD_LAT-1:0] rd_valid_pipe;
  reg [RDD_CPS_RD_LAT*RDD_PAIR_W-1:0] rd_pair_pipe;

  wire start_ok = boot_over_q;
  wire test_ok = boot_done_q;

  // rdd_err starts a rollback only while none runs, never before boot
  wire err_rollback_start = rollback_pick && start_ok && !rbk_busy;
`ifdef RDD_TRIPLE
  wire err_resync_start = resync_pick && !rollback_pick && start_ok && !rbk_busy;
  reg third_ack_q;
  reg third_rack_q;
`else
  wire err_resync_start = 1'b0;
  wire third_ack_q = 1'b0;
  wire third_rack_q = 1'b0;
`endif
  wire start = err_rollback_start || err_resync_start;

  rdd_rbk u_rbk (
      .clk(clk),
      .rst_n(rst_n),
      .err_rollback_start(err_rollback_start),
      .err_resync_start(err_resync_start),
      .err_switch_start(1'b0),
      .err_switch_split(1'b0),
      .err_uncorr(1'b0),
      .err_freeze(1'b0),
      .stg_main_halt_ack_q(main_ack_q),
      .stg_chk_halt_ack_q(chk_ack_q),
      .stg_third_halt_ack_q(third_ack_q),
      .stg_main_restore_ack_q(main_rack_q),
      .stg_chk_restore_ack_q(chk_rack_q),
      .stg_third_restore_ack_q(third_rack_q),
      .stg_core_idle(1'b1),
      .ivl_target_valid(1'b1),
      .ivl_pending_cnt({RDD_PEND_CNT_W{1'b0}}),
      .vsb_all_drained(1'b1),
      .cps_wr_idle(1'b1),
      .cps_live_pc(cps_live_pc),
      .cps_rd_valid(rd_valid_pipe[RDD_CPS_RD_LAT-1]),
      .cps_rd_pair(rd_pair_pipe[(RDD_CPS_RD_LAT-1)*RDD_PAIR_W+:RDD_PAIR_W]),
      .cps_rd_value(cps_rd_value),
      .rpl_head_excl(rpl_head_excl),
      .stc_st_halt(self_test_pick && test_ok),
      .stc_boot_done(boot_done_q),
      .cfg_split_pc({RDD_XLEN{1'b0}}),
      .rbk_halt_req(rbk_halt_req),
      .rbk_dc_inv(rbk_dc_inv),
      .rbk_rst_we(rbk_rst_we),
      .rbk_rst_class(rbk_rst_class),
      .rbk_rst_index(rbk_rst_index),
      .rbk_rst_value(rbk_rst_value),
      .rbk_resume(rbk_resume),
      .rbk_resume_pc(rbk_resume_pc),
      .rbk_resume_excl(rbk_resume_excl),
      .rbk_discard(rbk_discard),
      .rbk_rd_valid(rbk_rd_valid),
      .rbk_rd_pair(rbk_rd_pair),
      .rbk_restore_live(rbk_restore_live),
      .rbk_rewind(rbk_rewind),
      .rbk_busy(rbk_busy),
      .rbk_window(rbk_window),
      .rbk_halted(rbk_halted),
      .rbk_halt_timeout(rbk_halt_timeout),
      .rbk_restore_timeout(rbk_restore_timeout),
      .rbk_done(rbk_done),
      .rbk_split_q(),
      .rbk_switch_busy(),
      .rbk_switch_done(),
      .rbk_chk_resume_pc(),
      .mode_split()
  );

  // Restore reads come back RDD_CPS_RD_LAT cycles later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_pipe <= {RDD_CPS_RD_LAT{1'b0}};
      rd_pair_pipe  <= {(RDD_CPS_RD_LAT * RDD_PAIR_W) {1'b0}};
      boot_done_q   <= 1'b0;
      boot_over_q   <= 1'b0;
    end else begin
      rd_valid_pipe <= {rd_valid_pipe[RDD_CPS_RD_LAT-2:0], rbk_rd_valid};
      rd_pair_pipe  <= {rd_pair_pipe[(RDD_CPS_RD_LAT-1)*RDD_PAIR_W-1:0], rbk_rd_pair};
      boot_done_q   <= boot_done_q || boot_done_pick;
      boot_over_q   <= boot_done_q;
    end
  end

  // Core models behind the bundle: main one cycle after rdd_rbk, the checker
  // three cycles after and the third core four

  reg [3:0] halt_line;
  reg [3:0] resume_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_line   <= 4'b1111;
      resume_line <= 4'b0000;
    end else begin
      halt_line   <= {halt_line[2:0], rbk_halt_req};
      resume_line <= {resume_line[2:0], rbk_resume};
    end
  end

  wire main_halt_ack;
  wire chk_halt_ack;
  wire main_restore_ack;
  wire chk_restore_ack;

  rdd_rbk_formal_core u_main_core (
      .clk(clk),
      .rst_n(rst_n),
      .halt(halt_line[0]),
      .resume(resume_line[0]),
      .ack_pick(main_halt_ack_pick),
      .restore_pick(main_restore_ack_pick),
      .hold_pick(main_hold_pick),
      .halt_ack(main_halt_ack),
      .restore_ack(main_restore_ack)
  );

  rdd_rbk_formal_core u_chk_core (
      .clk(clk),
      .rst_n(rst_n),
      .halt(halt_line[2]),
      .resume(resume_line[2]),
      .ack_pick(chk_halt_ack_pick),
      .restore_pick(chk_restore_ack_pick),
      .hold_pick(chk_hold_pick),
      .halt_ack(chk_halt_ack),
      .restore_ack(chk_restore_ack)
  );

  // Port registers of stg
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_ack_q  <= 1'b0;
      chk_ack_q   <= 1'b0;
      main_rack_q <= 1'b0;
      chk_rack_q  <= 1'b0;
    end else begin
      main_ack_q  <= main_halt_ack;
      chk_ack_q   <= chk_halt_ack;
      main_rack_q <= main_restore_ack;
      chk_rack_q  <= chk_restore_ack;
    end
  end

`ifdef RDD_TRIPLE
  wire third_halt_ack;
  wire third_restore_ack;

  rdd_rbk_formal_core u_third_core (
      .clk(clk),
      .rst_n(rst_n),
      .halt(halt_line[3]),
      .resume(resume_line[3]),
      .ack_pick(third_halt_ack_pick),
      .restore_pick(third_restore_ack_pick),
      .hold_pick(third_hold_pick),
      .halt_ack(third_halt_ack),
      .restore_ack(third_restore_ack)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      third_ack_q  <= 1'b0;
      third_rack_q <= 1'b0;
    end else begin
      third_ack_q  <= third_halt_ack;
      third_rack_q <= third_restore_ack;
    end
  end
`endif

  // Rollback length. S is the start cycle and W the cycles from S until the
  // later halt acknowledge has been seen. The length runs from S to the main
  // core's resume at its port, less W.

  reg active_q;
  reg [CNT_W-1:0] since_start_q;
  reg [CNT_W-1:0] wait_q;
  reg main_seen_q;
  reg chk_seen_q;

  reg main_owed_q;
  reg chk_owed_q;

  // An acknowledge counts only once the core has answered the previous
  // resume, because it may still show the halt acknowledge of a self-test.
  // The boot halt ends without a resume, so once halt has fallen at a core's
  // port, its acknowledge counts only after it has been low at the port in or
  // after that cycle. Until halt first falls the acknowledges count as they are.
  reg fallen_q;
  reg main_port_fallen_q;
  reg chk_port_fallen_q;
  reg main_low_q;
  reg chk_low_q;

  wire held = !fallen_q && rbk_halt_req;
  wire main_fresh = main_ack_q && !main_owed_q && (main_low_q || held);
  wire chk_fresh = chk_ack_q && !chk_owed_q && (chk_low_q || held);
  wire main_seen = main_seen_q || main_fresh;
  wire chk_seen = chk_seen_q || chk_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_owed_q <= 1'b0;
      chk_owed_q <= 1'b0;
      fallen_q <= 1'b0;
      main_port_fallen_q <= 1'b0;
      chk_port_fallen_q <= 1'b0;
      main_low_q <= 1'b0;
      chk_low_q <= 1'b0;
    end else begin
      main_owed_q <= rbk_resume || (main_owed_q && !main_rack_q);
      chk_owed_q <= rbk_resume || (chk_owed_q && !chk_rack_q);
      fallen_q <= fallen_q || !rbk_halt_req;
      main_port_fallen_q <= main_port_fallen_q || !halt_line[0];
      chk_port_fallen_q <= chk_port_fallen_q || !halt_line[2];
      if (main_port_fallen_q && !main_ack_q) main_low_q <= 1'b1;
      if (chk_port_fallen_q && !chk_ack_q) chk_low_q <= 1'b1;
    end
  end
  wire [CNT_W-1:0] length_at_resume = since_start_q + 1'b1 - wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      since_start_q <= {CNT_W{1'b0}};
      wait_q <= {CNT_W{1'b0}};
      main_seen_q <= 1'b0;
      chk_seen_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      since_start_q <= {{(CNT_W - 1) {1'b0}}, 1'b1};
      wait_q <= (main_fresh && chk_fresh) ? {CNT_W{1'b0}} : {{(CNT_W - 1) {1'b0}}, 1'b1};
      main_seen_q <= main_fresh;
      chk_seen_q <= chk_fresh;
    end else if (active_q) begin
      if (rbk_resume) begin
        active_q <= 1'b0;
      end
      if (since_start_q != {CNT_W{1'b1}}) begin
        since_start_q <= since_start_q + 1'b1;
      end
      if (!(main_seen && chk_seen) && wait_q != {CNT_W{1'b1}}) begin
        wait_q <= wait_q + 1'b1;
      end
      main_seen_q <= main_seen;
      chk_seen_q <= chk_seen;
    end
  end

`ifdef RDD_TRIPLE
  // Recovery length of the triple build. E is the first cycle from S + 1 on in
  // which the third core's halt acknowledge has been seen, the checker's for at
  // least two cycles and the main core's for at least four, which is where the
  // three copies meet in one vote. A resynchronization counts from S to the
  // main core's resume at its port, less the cycles by which E comes after
  // S + 6. A rollback counts from E.

  localparam RESYNC_FLOOR = 6;
  localparam RESYNC_CYCLES = RBK_CYCLES + RESYNC_FLOOR;
  localparam RESYNC_MAX = 80;
  localparam WAIT_THIRD_MAX = RDD_HALT_ACK_MAX + 5;
  localparam RUN_THIRD_MAX = WAIT_THIRD_MAX + RBK_CYCLES + 1;

  reg third_owed_q;
  reg [2:0] main_age_q;
  reg [2:0] chk_age_q;
  reg third_seen_q;
  reg resync_q;
  reg settled_q;
  reg [CNT_W-1:0] settled_at_q;
  reg resumed_q;

  reg third_port_fallen_q;
  reg third_low_q;

  wire third_fresh = third_ack_q && !third_owed_q && (third_low_q || held);
  wire [2:0] main_age = !main_fresh ? 3'd0 : (main_age_q == 3'd7) ? 3'd7 : main_age_q + 3'd1;
  wire [2:0] chk_age = !chk_fresh ? 3'd0 : (chk_age_q == 3'd7) ? 3'd7 : chk_age_q + 3'd1;
  wire settled_now = third_fresh && (chk_age >= 3'd2) && (main_age >= 3'd4);
  wire [CNT_W-1:0] settled_at = settled_q ? settled_at_q : since_start_q;
  wire [CNT_W-1:0] span_at_resume = since_start_q + 1'b1;
  wire [CNT_W-1:0] settle_late = (settled_at > RESYNC_FLOOR) ? settled_at - RESYNC_FLOOR :
      {CNT_W{1'b0}};
  wire [CNT_W-1:0] resync_length = span_at_resume - settle_late;
  wire [CNT_W-1:0] rollback_length = span_at_resume - settled_at;
  // The fixed schedule starts after this cycle
  wire [CNT_W-1:0] restore_from = (resync_q && settled_at_q < RESYNC_FLOOR) ? RESYNC_FLOOR :
      settled_at_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      third_owed_q <= 1'b0;
      third_port_fallen_q <= 1'b0;
      third_low_q <= 1'b0;
      main_age_q <= 3'd0;
      chk_age_q <= 3'd0;
      third_seen_q <= 1'b0;
      resync_q <= 1'b0;
      settled_q <= 1'b0;
      settled_at_q <= {CNT_W{1'b0}};
      resumed_q <= 1'b0;
    end else begin
      third_owed_q <= rbk_resume || (third_owed_q && !third_rack_q);
      third_port_fallen_q <= third_port_fallen_q || !halt_line[3];
      if (third_port_fallen_q && !third_ack_q) third_low_q <= 1'b1;
      main_age_q <= main_age;
      chk_age_q <= chk_age;
      third_seen_q <= third_fresh;
      resumed_q <= active_q && rbk_resume;
      if (start) begin
        resync_q  <= err_resync_start;
        settled_q <= 1'b0;
      end else if (active_q && !settled_q && settled_now) begin
        settled_q <= 1'b1;
        settled_at_q <= since_start_q;
      end
    end
  end

  // Covers: a resynchronization whose acknowledges were all in before S + 6,
  // one that waited for them beyond it, a rollback, and a resume after a halt
  // that met a core still holding its boot acknowledge

  reg stale_met_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_met_q <= 1'b0;
    end else if (fallen_q && rbk_halt_req &&
                 (u_main_core.stale_q || u_chk_core.stale_q || u_third_core.stale_q)) begin
      stale_met_q <= 1'b1;
    end
  end

  always @(*) begin
    if (reset_done) begin
      cover (active_q && rbk_resume && resync_q && settled_q && settled_at <= RESYNC_FLOOR);
      cover (active_q && rbk_resume && resync_q && settled_at > RESYNC_FLOOR);
      cover (active_q && rbk_resume && !resync_q);
      cover (rbk_resume && stale_met_q);
    end
  end

  // Properties of the triple build

  always @(*) begin
    if (reset_done) begin
      if (active_q) begin
        assert (since_start_q <= RUN_THIRD_MAX);
        if (rbk_resume) begin
          assert (settled_q);
          if (resync_q) begin
            assert (resync_length == RESYNC_CYCLES);
            assert (resync_length <= RESYNC_MAX);
          end else begin
            assert (rollback_length == RBK_CYCLES);
          end
        end
      end

      // Halt or busy from the start to the main core's resume, so rdd_stg
      // sends no core request in that stretch
      if (start || active_q || resumed_q) begin
        assert (rbk_halt_req || rbk_busy);
      end
    end
  end
`endif

  // Induction invariants

  localparam [3:0] ST_BOOT = 4'd0;
  localparam [3:0] ST_IDLE = 4'd1;
  localparam [3:0] ST_HALT = 4'd2;
  localparam [3:0] ST_RESTORE = 4'd3;
  localparam [3:0] ST_RESUME = 4'd4;
  localparam [3:0] ST_ACK_WAIT = 4'd5;
  localparam [3:0] ST_TEST_HALT = 4'd6;
  localparam [3:0] ST_DEAD = 4'd7;

  wire [3:0] state = u_rbk.rdd_rbk_state_q;
  wire [6:0] halt_timer = u_rbk.rdd_rbk_halt_timer_q;
  wire [6:0] restore_timer = u_rbk.rdd_rbk_restore_timer_q;
  wire halt_wait = (state == ST_HALT) || (state == ST_TEST_HALT);
  wire [CNT_W-1:0] done_part = since_start_q - wait_q;
  wire [CNT_W-1:0] restore_step = u_rbk.rdd_rbk_step_q;

  always @(*) begin
    if (reset_done) begin
      assert (state != ST_DEAD);

      // No switch starts here, so the switch state and the mode stay at reset
      assert (state <= ST_TEST_HALT);
      assert (!u_rbk.rdd_rbk_switch_q && !u_rbk.rdd_rbk_split_q && !u_rbk.rdd_rbk_sw_busy_q);
      assert (!u_rbk.rdd_rbk_mode_p_q && u_rbk.rdd_rbk_mode_n_q);

      // Acknowledges after the first halt fall
      assert ((u_rbk.rdd_rbk_fall_age_q == 3'd0) == !fallen_q);
      assert (main_port_fallen_q == (u_rbk.rdd_rbk_fall_age_q >= 3'd2));
      assert (chk_port_fallen_q == (u_rbk.rdd_rbk_fall_age_q >= 3'd4));
      assert (u_rbk.rdd_rbk_main_low_q == main_low_q);
      assert (u_rbk.rdd_rbk_chk_low_q == chk_low_q);
      if (u_main_core.stale_q) assert (main_port_fallen_q && main_ack_q && !main_low_q);
      if (u_chk_core.stale_q) assert (chk_port_fallen_q && chk_ack_q && !chk_low_q);
      if (u_main_core.stale_q) assert (u_main_core.halt_ack);
      if (u_chk_core.stale_q) assert (u_chk_core.halt_ack);
      if (halt_wait || state == ST_BOOT || state == ST_RESTORE) begin
        if (u_rbk.rdd_rbk_main_seen_q || main_fresh) assert (u_main_core.halted);
        if (u_rbk.rdd_rbk_chk_seen_q || chk_fresh) assert (u_chk_core.halted);
      end
      if (u_main_core.owed_q || main_rack_q) assert (main_owed_q);
      if (u_chk_core.owed_q || chk_rack_q) assert (chk_owed_q);
      if (state == ST_RESTORE) assert (!main_owed_q && !chk_owed_q);
      if (u_rbk.rdd_rbk_main_seen_q) assert (!main_owed_q);
      if (u_rbk.rdd_rbk_chk_seen_q) assert (!chk_owed_q);
      if (state == ST_BOOT) assert (!fallen_q);
      if (main_low_q) assert (main_port_fallen_q);
      if (chk_low_q) assert (chk_port_fallen_q);
      if (!fallen_q) begin
        assert (halt_line == 4'b1111);
        assert (!main_owed_q && !chk_owed_q);
        assert (state != ST_TEST_HALT && state != ST_ACK_WAIT && !u_rbk.rdd_rbk_test_q);
      end
      if (main_port_fallen_q && u_main_core.halted) begin
        assert (halt_line[0] || resume_line[0]);
        assert (main_low_q || !main_ack_q);
      end
      if (chk_port_fallen_q && u_chk_core.halted) begin
        assert (halt_line[2] || resume_line[2]);
        assert (chk_low_q || !chk_ack_q);
      end

      // Core models
      assert (u_main_core.halt_cnt_q <= RDD_HALT_ACK_MAX);
      assert (u_chk_core.halt_cnt_q <= RDD_HALT_ACK_MAX);
      if (!u_main_core.halt_ack) assert (u_main_core.halt_cnt_q < RDD_HALT_ACK_MAX);
      if (!u_chk_core.halt_ack) assert (u_chk_core.halt_cnt_q < RDD_HALT_ACK_MAX);
      if (u_main_core.owed_q) assert (u_main_core.restore_cnt_q < RDD_RESTORE_ACK_MAX);
      if (u_chk_core.owed_q) assert (u_chk_core.restore_cnt_q < RDD_RESTORE_ACK_MAX);

      // Halt acknowledge deadlines against the halt timer
      if (halt_wait && !u_main_core.halt_ack && halt_timer >= 7'd1) begin
        assert ({1'b0, u_main_core.halt_cnt_q} + 8'd1 >= {1'b0, halt_timer});
      end
      if (halt_wait && !u_chk_core.halt_ack && halt_timer >= 7'd3) begin
        assert ({1'b0, u_chk_core.halt_cnt_q} + 8'd3 >= {1'b0, halt_timer});
      end

      // Restore acknowledge deadlines against the restore timer
      if (u_rbk.rdd_rbk_main_owed_q && restore_timer >= 7'd2) begin
        assert (main_rack_q || (u_main_core.owed_q &&
                ({1'b0, u_main_core.restore_cnt_q} + 8'd2 >= {1'b0, restore_timer})));
      end
      if (u_rbk.rdd_rbk_chk_owed_q && restore_timer >= 7'd4) begin
        assert (chk_rack_q || (u_chk_core.owed_q &&
                ({1'b0, u_chk_core.restore_cnt_q} + 8'd4 >= {1'b0, restore_timer})));
      end
      if (halt_wait && (u_rbk.rdd_rbk_main_owed_q || u_rbk.rdd_rbk_chk_owed_q)) begin
        assert (restore_timer > halt_timer);
      end
      assert (main_owed_q == u_rbk.rdd_rbk_main_owed_q);
      assert (chk_owed_q == u_rbk.rdd_rbk_chk_owed_q);

      // Length bookkeeping against the schedule
      assert (active_q == ((state == ST_HALT) || (state == ST_RESTORE) ||
                           ((state == ST_RESUME) && !u_rbk.rdd_rbk_test_q)));
      if (active_q && state == ST_HALT) begin
        assert (since_start_q == {1'b0, halt_timer});
      end
      if (state != ST_RESTORE) begin
        assert (u_rbk.rdd_rbk_step_q == 0);
      end
`ifdef RDD_TRIPLE
      // Third core model
      assert (third_port_fallen_q == (u_rbk.rdd_rbk_fall_age_q >= 3'd5));
      assert (u_rbk.g_triple.third_low_q == third_low_q);
      if (!fallen_q) assert (!third_owed_q);
      if (third_low_q) assert (third_port_fallen_q);
      if (u_third_core.stale_q) assert (third_port_fallen_q && third_ack_q && !third_low_q);
      if (u_third_core.stale_q) assert (u_third_core.halt_ack);
      if (third_port_fallen_q && u_third_core.halted) begin
        assert (halt_line[3] || resume_line[3]);
        assert (third_low_q || !third_ack_q);
      end
      assert (u_third_core.halt_cnt_q <= RDD_HALT_ACK_MAX);
      if (!u_third_core.halt_ack) assert (u_third_core.halt_cnt_q < RDD_HALT_ACK_MAX);
      if (u_third_core.owed_q) assert (u_third_core.restore_cnt_q < RDD_RESTORE_ACK_MAX);
      if (halt_wait && !u_third_core.halt_ack && halt_timer >= 7'd4) begin
        assert ({1'b0, u_third_core.halt_cnt_q} + 8'd4 >= {1'b0, halt_timer});
      end
      if (u_rbk.g_triple.third_owed_q && restore_timer >= 7'd5) begin
        assert (third_rack_q || (u_third_core.owed_q &&
                ({1'b0, u_third_core.restore_cnt_q} + 8'd5 >= {1'b0, restore_timer})));
      end
      if (halt_wait && u_rbk.g_triple.third_owed_q) begin
        assert (restore_timer > halt_timer);
      end
      assert (third_owed_q == u_rbk.g_triple.third_owed_q);
      if (u_third_core.owed_q || third_rack_q) assert (third_owed_q);

      // Acknowledges the sequencer has seen. Every acknowledge stays up through
      // a halt, and the boot halt counts as one while halt has never fallen.
      if (halt_wait || state == ST_BOOT || (state == ST_IDLE && !fallen_q)) begin
        assert (u_rbk.rdd_rbk_main_seen_q == (main_age_q != 3'd0));
        assert (u_rbk.rdd_rbk_main_seen_old_q == (main_age_q >= 3'd2));
        assert (u_rbk.g_triple.main_seen_old2_q == (main_age_q >= 3'd3));
        assert (u_rbk.rdd_rbk_chk_seen_q == (chk_age_q != 3'd0));
        assert (u_rbk.g_triple.third_seen_q == third_seen_q);
        if (main_age_q != 3'd0 && rbk_halt_req) assert (main_fresh);
        if (chk_age_q != 3'd0 && rbk_halt_req) assert (chk_fresh);
        if (third_seen_q && rbk_halt_req) assert (third_fresh);
        if (main_fresh) assert (u_main_core.halted);
        if (chk_fresh) assert (u_chk_core.halted);
        if (third_fresh) assert (u_third_core.halted);
      end
      if (halt_wait) begin
        if (halt_timer > RDD_HALT_ACK_MAX + 2) assert (main_age_q != 3'd0);
        if (halt_timer > RDD_HALT_ACK_MAX + 4) assert (chk_age_q != 3'd0);
        if (halt_timer >= 7'd1) assert (halt_line[0]);
        if (halt_timer >= 7'd2) assert (halt_line[1]);
        if (halt_timer >= 7'd3) assert (halt_line[2]);
        if (halt_timer >= 7'd4) assert (halt_line[3]);
      end
      // Length bookkeeping against the schedule
      assert (halt_timer <= WAIT_THIRD_MAX);
      if (active_q) begin
        assert (since_start_q != 8'd0);
        assert (resync_q == u_rbk.g_triple.resync_q);
      end
      if (active_q && settled_q) begin
        assert (settled_at_q != 8'd0);
        assert (settled_at_q <= WAIT_THIRD_MAX);
        assert (settled_at_q < since_start_q);
      end
      if (active_q && state == ST_HALT) begin
        if (resync_q) begin
          assert (u_rbk.g_triple.age_q == ((since_start_q >= 8'd7) ? 3'd7 : since_start_q[2:0]));
        end
        if (settled_q) begin
          assert (resync_q && settled_at_q < RESYNC_FLOOR && since_start_q <= RESYNC_FLOOR);
        end
      end
      if (state == ST_RESTORE || (active_q && state == ST_RESUME) ||
          (active_q && state == ST_HALT && settled_q)) begin
        assert (!main_owed_q && !chk_owed_q && !third_owed_q);
        assert (!u_main_core.owed_q && !u_chk_core.owed_q && !u_third_core.owed_q);
        assert (!main_rack_q && !chk_rack_q && !third_rack_q);
      end
      if (state == ST_RESTORE) begin
        assert (active_q && settled_q);
        assert (since_start_q == restore_from + restore_step + 1'b1);
      end
      if (active_q && state == ST_RESUME) begin
        assert (settled_q);
        assert (since_start_q == restore_from + RBK_CYCLES - 1);
      end
`else
      if (active_q && state == ST_HALT) begin
        assert (done_part <= 8'd2);
        if (main_seen_q) assert (u_rbk.rdd_rbk_main_seen_q);
        if (chk_seen_q) assert (u_rbk.rdd_rbk_chk_seen_q);
        if (done_part != 8'd0) assert (main_seen_q && chk_seen_q);
        if (done_part == 8'd2) assert (u_rbk.rdd_rbk_main_seen_old_q);
      end
      if (state == ST_RESTORE) begin
        assert (u_rbk.rdd_rbk_step_q <= RBK_CYCLES - 3);
        assert (done_part <= u_rbk.rdd_rbk_step_q + 3);
        assert (since_start_q <= u_rbk.rdd_rbk_step_q + WAIT_MAX + 2);
      end
      if (active_q && state == ST_RESUME) begin
        assert (done_part <= RBK_CYCLES + 1);
        assert (since_start_q <= WAIT_MAX + RBK_CYCLES);
      end
`endif
    end
  end

  // Properties

  always @(*) begin
    if (reset_done) begin
`ifndef RDD_TRIPLE
      if (active_q) begin
        assert (since_start_q <= RUN_MAX);
        if (rbk_resume) begin
          assert (length_at_resume <= LENGTH_MAX);
          assert (length_at_resume <= RBK_CYCLES + 3);
        end
      end
`endif
      assert (!rbk_halt_timeout);
      assert (!rbk_restore_timeout);

      // The pair is reported halted, restored and resumed only with every core
      // halted on a halt still in force
      if (rbk_halted || state == ST_RESTORE || rbk_resume) begin
        assert (u_main_core.halted && u_chk_core.halted);
`ifdef RDD_TRIPLE
        assert (u_third_core.halted);
`endif
      end
    end
  end

endmodule

// Core halt contract: halt_ack rises within RDD_HALT_ACK_MAX cycles of halt
// and stays up until resume, restore_ack pulses once within
// RDD_RESTORE_ACK_MAX cycles of resume.
module rdd_rbk_formal_core (
    input wire clk,
    input wire rst_n,
    input wire halt,
    input wire resume,
    input wire ack_pick,
    input wire restore_pick,
    input wire hold_pick,
    output reg halt_ack,
    output wire restore_ack,
    output wire halted
);

  `include "rdd_defs.vh"

  reg [6:0] halt_cnt_q;
  reg owed_q;
  reg [6:0] restore_cnt_q;
  reg stale_q;

  // Halted on a halt that is still in force
  assign halted = halt_ack && !stale_q;

  wire ack_due = (halt_cnt_q == RDD_HALT_ACK_MAX[6:0] - 7'd1);
  wire restore_due = (restore_cnt_q == RDD_RESTORE_ACK_MAX[6:0] - 7'd1);

  assign restore_ack = owed_q && (restore_pick || restore_due);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_ack <= 1'b0;
      halt_cnt_q <= 7'd0;
      owed_q <= 1'b0;
      restore_cnt_q <= 7'd0;
      stale_q <= 1'b0;
    end else begin
      if (resume) begin
        halt_ack <= 1'b0;
        halt_cnt_q <= 7'd0;
        owed_q <= 1'b1;
        restore_cnt_q <= 7'd0;
        stale_q <= 1'b0;
      end else begin
        // Halt falls without a resume only at the end of the boot halt. The
        // core may then keep its acknowledge while it runs, and drops it for at
        // least one cycle when the next halt comes.
        if (!halt) begin
          halt_cnt_q <= 7'd0;
          if (halt_ack && hold_pick) begin
            stale_q <= 1'b1;
          end else begin
            halt_ack <= 1'b0;
            stale_q  <= 1'b0;
          end
        end else if (stale_q) begin
          halt_ack <= 1'b0;
          stale_q <= 1'b0;
          halt_cnt_q <= halt_cnt_q + 7'd1;
        end else if (!halt_ack) begin
          if (ack_pick || ack_due) begin
            halt_ack <= 1'b1;
          end
          halt_cnt_q <= halt_cnt_q + 7'd1;
        end
        if (restore_ack) begin
          owed_q <= 1'b0;
        end else if (owed_q) begin
          restore_cnt_q <= restore_cnt_q + 7'd1;
        end
      end
    end
  end

endmodule
