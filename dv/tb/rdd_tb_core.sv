// Trace-replay core model, one instance per core of the pair.
//
// What the testbench can use besides the ports:
//   done         output, high once the trace (or the synthetic count) has fully retired and
//                the final registers have been checked
//   final_ok     1 when that check found every entry equal to the trace's final registers
//   errors       count of failed checks (each one is also reported with $error)
//   instret      instructions retired since the last restart point
//   position     next trace record to retire
//   rollbacks    resumes that carried restore writes
//   selftests    resumes that carried none
//   stall_cycles cycles with a record offered while ret_ready was low
//   busy_cycles  cycles with a record offered
//   irq_changes  changes seen on the irq lines
//   bus_errors   error responses taken by accesses that the trace ends with a trap
//   icache_misses      instruction cache misses
//   wrong_path_fills   lines filled by the wrong path of a corrupted record
//   tolerated_responses
//                      wrong responses counted instead of failed in the window opened by
//                      responses_change (below)
// The model never prints TEST PASSED or TEST FAILED. The testbench calls responses_change(lag)
// in the cycle in which it flips the main core's response readies. The block pops the response
// FIFOs of every core with those readies, so from that core's lag on each core may take a
// response stream other than the one its requests asked for, up to its next resume with
// restore writes. Wrong data, IDs, RLAST, unasked beats and early answers are then counted in
// tolerated_responses instead of failed.
//
// Plusargs: +trace=FILE (final registers from FILE with .trace replaced by .regs, or
// +regs=FILE), +seed=N, +corrupt=main|chk, +corrupt_at=N[,N...],
// +corrupt_kind=value|store|pc|axi, +synthetic=1 with +synthetic_count=N, and with
// +burst_pairs=N (N > 0), +burst_body=M and +burst_even the fence-burst stream of rdd_tb_pkg.
// +icache=1 turns on the instruction cache model with +icache_miss=N cycles a miss (20), and
// +icache_keep=main|chk makes that core ignore dc_inv for it. +halt_ack_max=N draws the halt
// acknowledge delay from 1 to N cycles instead of 1 to 40, and +halt_ack_max=0 acknowledges in
// the cycle after the first one with halt at the port. +boot_ack_hold=N makes the core
// acknowledge the boot halt from its first cycle out of reset and hold halt_ack for N cycles after
// the boot halt falls at its port (N = 0 holds it until the core next sees halt).
// +restore_ack_min=N delays every restore_ack to at least N cycles after resume (N up to 40).
// +probe_period=P makes every P-th synthetic record from +probe_base a store to a line of its
// own, followed by +probe_quiet records without a store and then a load of that line (a fill),
// whose data must be the stored value. With +probe_nowrite those records write no register.
// +case_stream=held|doorbell|watermark|fence|csr_run replaces the synthetic stream by a directed
// one (see case_period and run_record), shaped by +case_sweep, +case_fill, +case_stores,
// +case_quiet, +case_tail, +case_pause, +case_len and +case_pairs. With +case_split=1 the
// doorbell record before each pause is the first record of a two-record CSR instruction, whose
// second record is followed by a pause of the same length. With +split_fill=1 the core reads the
// line of its last store at the start of a pause without waiting for the data. A case stream
// retires two records in every cycle with ready high, and +skew=1 makes its first retirement
// cycle after reset take one record, which puts the pairs one record out of step.
//
// Split mode: the checker model (NAME chk) with +split_trace=FILE plays that commit log from its
// first record when a resume with restore writes carries its start PC, and goes back to the
// trace above when a later resume with restore writes carries any other PC, at the instruction
// end whose state equals the restore. +split_synthetic=N plays N synthetic records from
// +split_pc (0x8004_0000) instead, with stores into a region of its own. At the end of the
// split program the core is parked (split_parked) and retires nothing more. +stream_rewind
// restarts a plain synthetic stream after the record whose PC a resume carries. inv_hold holds
// inv_ready low.
module rdd_tb_core #(
    parameter string NAME = "main"
) (
    clk,
    rst_n,
    ret_valid,
    ret_pc,
    ret_dst_class,
    ret_dst_index,
    ret_value,
    ret_store,
    ret_st_addr,
    ret_st_data,
    ret_st_mask,
    ret_flags,
    ret_ready,
    awvalid,
    awready,
    awid,
    awaddr,
    awlen,
    awsize,
    awburst,
    awlock,
    awcache,
    awprot,
    awuser,
    wvalid,
    wready,
    wdata,
    wstrb,
    wlast,
    bvalid,
    bready,
    bid,
    bresp,
    arvalid,
    arready,
    arid,
    araddr,
    arlen,
    arsize,
    arburst,
    arlock,
    arcache,
    arprot,
    rvalid,
    rready,
    rid,
    rdata,
    rresp,
    rlast,
    inv_valid,
    inv_addr,
    inv_ready,
    irq,
    st_drained,
    halt,
    halt_ack,
    dc_inv,
    rst_we,
    rst_class,
    rst_index,
    rst_value,
    resume,
    resume_pc,
    resume_excl,
    restore_ack,
    done
);
  `include "rdd_defs.vh"

  input logic clk;
  input logic rst_n;

  output logic [1:0] ret_valid;
  output logic [2*RDD_XLEN-1:0] ret_pc;
  output logic [3:0] ret_dst_class;
  output logic [9:0] ret_dst_index;
  output logic [2*RDD_XLEN-1:0] ret_value;
  output logic [1:0] ret_store;
  output logic [2*RDD_PADDR_W-1:0] ret_st_addr;
  output logic [2*RDD_XLEN-1:0] ret_st_data;
  output logic [15:0] ret_st_mask;
  output logic [2*RDD_FLAGS_W-1:0] ret_flags;
  input logic ret_ready;

  output logic awvalid;
  input logic awready;
  output logic [RDD_CORE_ID_W-1:0] awid;
  output logic [RDD_PADDR_W-1:0] awaddr;
  output logic [RDD_AXI_LEN_W-1:0] awlen;
  output logic [2:0] awsize;
  output logic [1:0] awburst;
  output logic awlock;
  output logic [3:0] awcache;
  output logic [2:0] awprot;
  output logic [RDD_AXI_USER_W-1:0] awuser;
  output logic wvalid;
  input logic wready;
  output logic [RDD_AXI_DATA_W-1:0] wdata;
  output logic [RDD_AXI_STRB_W-1:0] wstrb;
  output logic wlast;
  input logic bvalid;
  output logic bready;
  input logic [RDD_CORE_ID_W-1:0] bid;
  input logic [1:0] bresp;
  output logic arvalid;
  input logic arready;
  output logic [RDD_CORE_ID_W-1:0] arid;
  output logic [RDD_PADDR_W-1:0] araddr;
  output logic [RDD_AXI_LEN_W-1:0] arlen;
  output logic [2:0] arsize;
  output logic [1:0] arburst;
  output logic arlock;
  output logic [3:0] arcache;
  output logic [2:0] arprot;
  input logic rvalid;
  output logic rready;
  input logic [RDD_CORE_ID_W-1:0] rid;
  input logic [RDD_AXI_DATA_W-1:0] rdata;
  input logic [1:0] rresp;
  input logic rlast;

  input logic inv_valid;
  input logic [RDD_LINE_W-1:0] inv_addr;
  output logic inv_ready;
  input logic [RDD_IRQ_W-1:0] irq;
  input logic st_drained;

  input logic halt;
  output logic halt_ack;
  input logic dc_inv;
  input logic [1:0] rst_we;
  input logic [3:0] rst_class;
  input logic [9:0] rst_index;
  input logic [2*RDD_XLEN-1:0] rst_value;
  input logic resume;
  input logic [RDD_XLEN-1:0] resume_pc;
  input logic resume_excl;
  output logic restore_ack;

  output logic done;

  // Trace fields
  localparam int ACC_NONE = 0;
  localparam int ACC_LOAD = 1;
  localparam int ACC_DEVICE = 2;
  localparam int ACC_LR = 3;
  localparam int ACC_AMO = 4;
  localparam int ACC_SC = 5;
  localparam int SIZE_SIGNED = 4;
  localparam int SIZE_NANBOX = 5;

  // Request IDs on the core AXI port
  localparam logic [RDD_CORE_ID_W-1:0] ID_FILL = 4'd0;
  localparam logic [RDD_CORE_ID_W-1:0] ID_DEVICE = 4'd1;
  localparam logic [RDD_CORE_ID_W-1:0] ID_LR = 4'd2;
  localparam logic [RDD_CORE_ID_W-1:0] ID_AMO = 4'd3;
  localparam logic [RDD_CORE_ID_W-1:0] ID_SC = 4'd2;

  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  // A fence waits this many cycles after the last retired store before it trusts
  // st_drained, because the bundle shows a new store only after the record pipeline.
  localparam int DRAIN_LAG = 8;
  localparam int HALT_DELAY_MAX = 40;
  localparam int RESTORE_DELAY_MAX = 40;
  int restore_ack_min;
  localparam int CACHE_SETS = 64;

  // Instruction cache, 16 direct-mapped lines refilled off the AXI port in icache_miss cycles
  localparam int ICACHE_INDEX_W = 4;
  localparam int ICACHE_SETS = 1 << ICACHE_INDEX_W;
  localparam int WRONG_PATH_LINES = 8;
  // Wrong-path lines land in the half of the cache away from the corrupted record's line
  localparam logic [63:0] WRONG_PATH_OFFSET = 64'h0001_0200;

  typedef enum logic [2:0] {
    BOOT,
    RUN,
    HALTED,
    RESUMING
  } core_state_t;

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_REQ,
    ACC_WAIT,
    ACC_DONE
  } acc_state_t;

  typedef struct {
    logic [63:0] pc;
    logic [1:0] cls;
    logic [4:0] index;
    logic [63:0] value;
    logic store;
    logic [RDD_PADDR_W-1:0] st_addr;
    logic [63:0] st_data;
    logic [7:0] st_mask;
    logic [RDD_FLAGS_W-1:0] flags;
    int acc;
    logic [RDD_PADDR_W-1:0] acc_addr;
    logic [7:0] acc_size;
    logic [63:0] acc_wdata;
    logic [3:0] acc_op;
    logic [63:0] acc_raw;
  } trace_rec_t;

  // Trace and what we derive from it
  trace_rec_t trace[$];
  logic [63:0] old_value[$];
  int inst_before[$];
  logic [63:0] expected[RDD_ENTRIES];
  logic [63:0] start_pc;
  int trace_len;

  // The checker's split-mode program, and the main trace's place while it runs
  trace_rec_t split_trace[$];
  logic [63:0] split_old_value[$];
  int split_inst_before[$];
  logic [63:0] split_expected[RDD_ENTRIES];
  trace_rec_t main_trace[$];
  logic [63:0] main_old_value[$];
  int main_inst_before[$];
  logic [63:0] main_expected[RDD_ENTRIES];
  int main_trace_len;
  int split_trace_len;
  bit split_program;
  int split_synthetic;
  logic [63:0] split_pc;
  bit in_split;
  bit split_parked;
  bit split_final_ok;
  int split_runs;
  int split_instret;
  int saved_position;
  int saved_instret;
  int saved_synthetic_done;
  int saved_synthetic_count;
  logic [63:0] saved_trace_state[RDD_ENTRIES];
  bit stream_rewind;
  bit inv_hold;

  // Options
  bit synthetic;
  bit main_synthetic;
  int synthetic_count;
  int burst_body;
  int burst_pairs;
  bit burst_even;
  longint unsigned stream_seed;
  bit corrupt_me;
  int corrupt_at[$];
  bit corrupt_fired[$];
  string corrupt_kind;
  longint unsigned seed;
  int halt_delay_max;
  bit boot_ack;
  int boot_ack_hold;
  int boot_ack_left;
  bit ack_raised;

  // Architectural state as retired, and as the trace has it at the current position
  logic [63:0] arch[RDD_ENTRIES];
  logic [63:0] trace_state[RDD_ENTRIES];
  logic [63:0] restored[RDD_ENTRIES];
  bit restore_seen;
  logic [63:0] last_pc;
  bit last_continued;

  // Status
  int position;
  int instret;
  int errors;
  bit final_ok;
  int rollbacks;
  int selftests;
  longint unsigned stall_cycles;
  longint unsigned busy_cycles;
  int irq_changes;
  int bus_errors;
  logic [RDD_IRQ_W-1:0] irq_q;
  bit responses_changed;
  int changes_due;
  int tolerated_responses;

  core_state_t state;
  int delay;
  bit halt_waiting;
  int halt_waited;
  bit excl_forced;
  int store_quiet;

  // Outstanding access of the record at the head
  acc_state_t acc_state;
  int acc_index;
  bit acc_got_r;
  bit acc_got_b;
  int acc_beat;
  logic [63:0] acc_result;
  bit aw_done;
  bit w_done;

  // Line tags of the modeled L1
  bit tag_valid[CACHE_SETS];
  logic [RDD_LINE_W-1:0] tag_line[CACHE_SETS];

  // Instruction cache and the wrong path it may see
  bit icache_on;
  bit icache_keep;
  int icache_miss;
  bit itag_valid[ICACHE_SETS];
  logic [63-RDD_LINE_LSB:0] itag_line[ICACHE_SETS];
  int fetch_wait;
  bit wrong_path;
  logic [63:0] wrong_path_pc;
  int icache_misses;
  int wrong_path_fills;

  // Offered lanes, qualified with ret_ready on the way out
  logic [1:0] offer_valid;
  trace_rec_t offer[2];
  int offer_index[2];
  int offer_corrupt[2];
  int synthetic_done;

  // Random words of this cycle
  logic [63:0] draw[4];

  // Probe store and load of the synthetic stream
  typedef enum logic [1:0] {
    PROBE_IDLE,
    PROBE_REQ,
    PROBE_WAIT,
    PROBE_DONE
  } probe_state_t;
  localparam logic [RDD_PADDR_W-1:0] PROBE_AREA = 40'h00_9000_0000;
  // The checker's synthetic stores in split mode, and the granule its probes take in a line
  localparam logic [RDD_PADDR_W-1:0] SPLIT_STORE_AREA = 40'h00_8008_0000;
  localparam logic [RDD_PADDR_W-1:0] SPLIT_PROBE_OFFSET = 40'h20;
  int probe_period;
  int probe_quiet;
  int probe_base;
  int probe_lines;
  bit probe_nowrite;
  probe_state_t probe_state;
  int probe_beat;
  int probe_loads;
  int probe_handshakes;
  logic [63:0] probe_data[int];

  // Directed case streams
  localparam logic [RDD_PADDR_W-1:0] CASE_AREA = 40'h00_8800_0000;
  string case_stream;
  int case_fill;
  int case_stores;
  int case_sweep;
  int case_quiet;
  int case_tail;
  int case_pause;
  int case_len;
  int case_pairs;
  int case_wait;
  int case_pauses;
  int skew;
  int skew_left;
  logic [RDD_PADDR_W-1:0] last_store;
  logic [63:0] last_store_data;
  logic [RDD_PADDR_W-1:0] probe_line;

  // Instructions split by a pause, and the line fill made inside the pause
  bit case_split;
  bit split_fill;
  acc_state_t fill_state;
  int fill_beat;
  logic [RDD_PADDR_W-1:0] fill_addr;
  logic [63:0] fill_data;
  int split_fills;

  assign ret_valid = offer_valid & {2{ret_ready & ~halt}};

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      ret_pc[lane*RDD_XLEN+:RDD_XLEN] = offer[lane].pc;
      ret_dst_class[lane*2+:2] = offer[lane].cls;
      ret_dst_index[lane*5+:5] = offer[lane].index;
      ret_value[lane*RDD_XLEN+:RDD_XLEN] = offer[lane].value;
      ret_store[lane] = offer[lane].store;
      ret_st_addr[lane*RDD_PADDR_W+:RDD_PADDR_W] = offer[lane].st_addr;
      ret_st_data[lane*RDD_XLEN+:RDD_XLEN] = offer[lane].st_data;
      ret_st_mask[lane*8+:8] = offer[lane].st_mask;
      ret_flags[lane*RDD_FLAGS_W+:RDD_FLAGS_W] = offer[lane].flags;
    end
  end

  // Helpers

  function automatic void fail(string what);
    errors++;
    $error("rdd_tb_core(%s): %s", NAME, what);
  endfunction

  // Changed stream from the clock edge that ends main cycle t+1+lag, where t is the cycle of
  // the call. The edge ending t still takes the beat that was valid before the flip.
  function automatic void responses_change(int lag);
    changes_due = lag + 2;
  endfunction

  function automatic void wrong_response(string what);
    if (!responses_changed) begin
      fail(what);
      return;
    end
    tolerated_responses++;
    $display("rdd_tb_core(%s): in a changed response stream, %s", NAME, what);
  endfunction

  function automatic logic [63:0] next_random();
    seed ^= seed << 13;
    seed ^= seed >> 7;
    seed ^= seed << 17;
    return seed * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int entry_of(logic [1:0] cls, logic [4:0] index);
    case (cls)
      RDD_DST_INT: return (index == 0) ? -1 : int'(index) - 1;
      RDD_DST_FP: return RDD_FP_BASE + int'(index);
      RDD_DST_CSR: return RDD_CSR_BASE + int'(index);
      default: return -1;
    endcase
  endfunction

  function automatic bit is_instruction(trace_rec_t rec);
    return !rec.flags[RDD_FLAG_CONT] && !rec.flags[RDD_FLAG_BOUNDARY];
  endfunction

  function automatic trace_rec_t empty_record();
    trace_rec_t rec;
    rec.pc = '0;
    rec.cls = RDD_DST_NONE;
    rec.index = '0;
    rec.value = '0;
    rec.store = 1'b0;
    rec.st_addr = '0;
    rec.st_data = '0;
    rec.st_mask = '0;
    rec.flags = '0;
    rec.acc = ACC_NONE;
    rec.acc_addr = '0;
    rec.acc_size = '0;
    rec.acc_wdata = '0;
    rec.acc_op = '0;
    rec.acc_raw = '0;
    return rec;
  endfunction

  function automatic int icache_set(logic [63:0] pc);
    return int'(pc[RDD_LINE_LSB+:ICACHE_INDEX_W]);
  endfunction

  function automatic bit icache_hit(logic [63:0] pc);
    return itag_valid[icache_set(pc)] && itag_line[icache_set(pc)] == pc[63:RDD_LINE_LSB];
  endfunction

  function automatic void icache_fill(logic [63:0] pc);
    itag_valid[icache_set(pc)] = 1;
    itag_line[icache_set(pc)]  = pc[63:RDD_LINE_LSB];
  endfunction

  function automatic void icache_reset();
    foreach (itag_valid[s]) itag_valid[s] = 0;
    foreach (itag_line[s]) itag_line[s] = '0;
    fetch_wait = 0;
  endfunction

  // A corrupted record sends the core down a wrong path until the halt reaches it. We fill
  // its lines at the halt, so they change no timing before it and the signatures still find
  // the fault.
  function automatic void fill_wrong_path();
    logic [63:0] line = wrong_path_pc ^ WRONG_PATH_OFFSET;
    for (int i = 0; i < WRONG_PATH_LINES; i++) begin
      icache_fill(line + (64'(i) << RDD_LINE_LSB));
      wrong_path_fills++;
    end
    wrong_path = 0;
  endfunction

  function automatic logic [63:0] size_mask(int bytes);
    return (bytes >= 8) ? '1 : ((64'd1 << (8 * bytes)) - 1);
  endfunction

  // Register value of a loaded raw value, extended as the instruction does
  function automatic logic [63:0] extend(logic [63:0] raw, logic [7:0] size_field);
    int bytes = int'(size_field[3:0]);
    logic [63:0] value = raw & size_mask(bytes);
    if (size_field[SIZE_NANBOX]) return {32'hFFFF_FFFF, value[31:0]};
    if (size_field[SIZE_SIGNED] && bytes < 8 && value[8*bytes-1]) value |= ~size_mask(bytes);
    return value;
  endfunction

  function automatic logic [2:0] size_code(int bytes);
    case (bytes)
      1: return 3'd0;
      2: return 3'd1;
      4: return 3'd2;
      default: return 3'd3;
    endcase
  endfunction

  // Trace loading

  function automatic void load_trace(string file);
    int fd, fields, count;
    string line;
    trace_rec_t rec;
    logic [63:0] f[15];
    logic [63:0] state_now[RDD_ENTRIES];
    int entry;

    fd = $fopen(file, "r");
    if (fd == 0) $fatal(1, "rdd_tb_core(%s): cannot open trace %s", NAME, file);
    foreach (state_now[e]) state_now[e] = '0;
    count = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9],
          f[10],
          f[11],
          f[12],
          f[13],
          f[14]
      );
      if (fields != 15) $fatal(1, "rdd_tb_core(%s): bad trace line: %s", NAME, line);
      rec.pc = f[0];
      rec.cls = f[1][1:0];
      rec.index = f[2][4:0];
      rec.value = f[3];
      rec.store = f[4][0];
      rec.st_addr = f[5][RDD_PADDR_W-1:0];
      rec.st_data = f[6];
      rec.st_mask = f[7][7:0];
      rec.flags = f[8][RDD_FLAGS_W-1:0];
      rec.acc = int'(f[9]);
      rec.acc_addr = f[10][RDD_PADDR_W-1:0];
      rec.acc_size = f[11][7:0];
      rec.acc_wdata = f[12];
      rec.acc_op = f[13][3:0];
      rec.acc_raw = f[14];
      entry = entry_of(rec.cls, rec.index);
      old_value.push_back(entry >= 0 ? state_now[entry] : 64'd0);
      if (entry >= 0) state_now[entry] = rec.value;
      inst_before.push_back(count);
      if (is_instruction(rec)) count++;
      trace.push_back(rec);
    end
    inst_before.push_back(count);
    $fclose(fd);
    trace_len = trace.size();
    if (trace_len == 0) $fatal(1, "rdd_tb_core(%s): trace %s is empty", NAME, file);
  endfunction

  function automatic void load_regs(string file);
    int fd;
    string line, name;
    logic [63:0] entry, value;
    int seen = 0;
    fd = $fopen(file, "r");
    if (fd == 0) $fatal(1, "rdd_tb_core(%s): cannot open final registers %s", NAME, file);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %h %s", entry, value, name) < 2) continue;
      if (entry < RDD_ENTRIES) begin
        expected[entry[6:0]] = value;
        seen++;
      end
    end
    $fclose(fd);
    if (seen != RDD_ENTRIES)
      $fatal(1, "rdd_tb_core(%s): %s holds %0d entries, not %0d", NAME, file, seen, RDD_ENTRIES);
  endfunction

  initial begin
    string trace_file, regs_file, list, kind, who;
    int value, start;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stream_seed = seed;
    seed = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    if (!$value$plusargs("synthetic=%d", value)) value = 0;
    synthetic = (value != 0);
    main_synthetic = synthetic;
    if (!$value$plusargs("synthetic_count=%d", synthetic_count)) synthetic_count = 20000;
    if (!$value$plusargs("burst_pairs=%d", burst_pairs)) burst_pairs = 0;
    if (!$value$plusargs("burst_body=%d", burst_body)) burst_body = 60;
    burst_even = $test$plusargs("burst_even");
    if (!$value$plusargs("probe_period=%d", probe_period)) probe_period = 0;
    if (!$value$plusargs("probe_quiet=%d", probe_quiet)) probe_quiet = 40;
    if (!$value$plusargs("probe_base=%d", probe_base)) probe_base = 400;
    if (!$value$plusargs("probe_lines=%d", probe_lines)) probe_lines = 0;
    probe_nowrite = $test$plusargs("probe_nowrite");
    if (!$value$plusargs("case_stream=%s", case_stream)) case_stream = "";
    if (!$value$plusargs("case_fill=%d", case_fill)) case_fill = 8;
    if (!$value$plusargs("case_stores=%d", case_stores)) case_stores = 1;
    if (!$value$plusargs("case_sweep=%h", case_sweep)) case_sweep = '1;
    if (!$value$plusargs("case_quiet=%d", case_quiet)) case_quiet = 6;
    if (!$value$plusargs("case_tail=%d", case_tail)) case_tail = 2;
    if (!$value$plusargs("case_pause=%d", case_pause)) case_pause = 0;
    if (!$value$plusargs("case_len=%d", case_len)) case_len = 32;
    if (!$value$plusargs("case_pairs=%d", case_pairs)) case_pairs = 3;
    if (!$value$plusargs("case_split=%d", value)) value = 0;
    case_split = (value != 0);
    if (!$value$plusargs("split_fill=%d", value)) value = 0;
    split_fill = (value != 0);
    if ((case_split || split_fill) && case_stream != "doorbell")
      $fatal(1, "rdd_tb_core(%s): +case_split and +split_fill need +case_stream=doorbell", NAME);
    if (case_stream != "" && case_stream != "held" && case_stream != "doorbell" &&
        case_stream != "watermark" && case_stream != "fence" && case_stream != "csr_run")
      $fatal(1, "rdd_tb_core(%s): unknown +case_stream=%s", NAME, case_stream);
    if (!$value$plusargs("skew=%d", skew) || skew < 0) skew = 0;
    if (case_stream != "" && case_stream != "csr_run" &&
        ((case_stream == "watermark" || case_stream == "fence") ? case_len : case_fill) <
        RDD_PC_ENTRY)
      $fatal(1, "rdd_tb_core(%s): the first segment must hold the entry sweep", NAME);
    if (case_stream != "" && case_stores < 1)
      $fatal(1, "rdd_tb_core(%s): +case_stores must be at least 1", NAME);
    if (probe_period > 0 && probe_quiet + 2 > probe_period)
      $fatal(1, "rdd_tb_core(%s): +probe_quiet must leave room in +probe_period", NAME);
    if (!$value$plusargs("icache=%d", value)) value = 0;
    icache_on = (value != 0);
    if (!$value$plusargs("icache_miss=%d", icache_miss)) icache_miss = 20;
    if (!$value$plusargs("icache_keep=%s", who)) who = "";
    icache_keep = (who == NAME);
    if (!$value$plusargs("restore_ack_min=%d", restore_ack_min) || restore_ack_min > RESTORE_DELAY_MAX)
      restore_ack_min = 0;
    if (!$value$plusargs("halt_ack_max=%d", halt_delay_max) || halt_delay_max < 0)
      halt_delay_max = HALT_DELAY_MAX;
    boot_ack = $value$plusargs("boot_ack_hold=%d", boot_ack_hold);
    if (boot_ack && boot_ack_hold < 0)
      $fatal(1, "rdd_tb_core(%s): +boot_ack_hold must not be negative", NAME);

    if (!$value$plusargs("corrupt=%s", who)) who = "";
    corrupt_me = (who == NAME);
    if (!$value$plusargs("corrupt_kind=%s", corrupt_kind)) corrupt_kind = "value";
    if (corrupt_kind != "value" && corrupt_kind != "store" && corrupt_kind != "pc" &&
        corrupt_kind != "axi")
      $fatal(1, "rdd_tb_core(%s): unknown +corrupt_kind=%s", NAME, corrupt_kind);
    if ($value$plusargs("corrupt_at=%s", list)) begin
      start = 0;
      for (int i = 0; i <= list.len(); i++) begin
        if (i == list.len() || list[i] == ",") begin
          corrupt_at.push_back(list.substr(start, i - 1).atoi());
          corrupt_fired.push_back(1'b0);
          start = i + 1;
        end
      end
    end

    stream_rewind = $test$plusargs("stream_rewind");
    inv_hold = 0;
    if (!$value$plusargs("split_synthetic=%d", split_synthetic) || NAME != "chk")
      split_synthetic = 0;
    if (!$value$plusargs("split_pc=%h", split_pc)) split_pc = 64'h8004_0000;
    split_program = 0;
    split_trace_len = 0;
    if (NAME == "chk" && split_synthetic == 0 && $value$plusargs("split_trace=%s", trace_file))
    begin
      string split_regs;
      split_regs = {trace_file.substr(0, trace_file.len() - 7), ".regs"};
      load_trace(trace_file);
      load_regs(split_regs);
      split_trace = trace;
      split_old_value = old_value;
      split_inst_before = inst_before;
      split_expected = expected;
      split_trace_len = trace_len;
      split_pc = trace[0].pc;
      split_program = 1;
      trace.delete();
      old_value.delete();
      inst_before.delete();
    end
    if (split_synthetic > 0) split_program = 1;

    trace_len = 0;
    start_pc  = 64'h8000_0000;
    if (!synthetic) begin
      if (!$value$plusargs("trace=%s", trace_file))
        $fatal(1, "rdd_tb_core(%s): give +trace=FILE or +synthetic=1", NAME);
      if (!$value$plusargs("regs=%s", regs_file)) begin
        regs_file = trace_file;
        if (trace_file.len() > 6 && trace_file.substr(
                trace_file.len() - 6, trace_file.len() - 1
            ) == ".trace")
          regs_file = {trace_file.substr(0, trace_file.len() - 7), ".regs"};
        else regs_file = {trace_file, ".regs"};
      end
      load_trace(trace_file);
      load_regs(regs_file);
      start_pc = trace[0].pc;
    end
    main_trace_len = trace_len;
  end

  // Restart point after a rollback. We walk back from the current position, undoing the
  // trace's writes, to the latest instruction end whose PC and state match the restore.
  function automatic int find_restart(logic [63:0] pc);
    logic [63:0] walk[RDD_ENTRIES];
    int entry;
    bit same;
    foreach (walk[e]) walk[e] = trace_state[e];
    for (int k = position - 1; k >= 0; k--) begin
      if (is_instruction(trace[k]) && trace[k].pc == pc) begin
        same = 1;
        for (int e = 0; e < RDD_PC_ENTRY; e++) if (walk[e] !== restored[e]) same = 0;
        if (same) return k + 1;
      end
      entry = entry_of(trace[k].cls, trace[k].index);
      if (entry >= 0) walk[entry] = old_value[k];
    end

    // The checker that comes back from split mode may restart past the point it left
    foreach (walk[e]) walk[e] = trace_state[e];
    for (int k = position; k < trace_len; k++) begin
      entry = entry_of(trace[k].cls, trace[k].index);
      if (entry >= 0) walk[entry] = trace[k].value;
      if (is_instruction(trace[k]) && trace[k].pc == pc) begin
        same = 1;
        for (int e = 0; e < RDD_PC_ENTRY; e++) if (walk[e] !== restored[e]) same = 0;
        if (same) return k + 1;
      end
    end
    return -1;
  endfunction

  // Trace state at a restart point, from the state at the current position
  function automatic void move_trace_state(int restart);
    for (int k = position - 1; k >= restart; k--) begin
      automatic int entry = entry_of(trace[k].cls, trace[k].index);
      if (entry >= 0) trace_state[entry] = old_value[k];
    end
    for (int k = position; k < restart; k++) begin
      automatic int entry = entry_of(trace[k].cls, trace[k].index);
      if (entry >= 0) trace_state[entry] = trace[k].value;
    end
  endfunction

  // The checker leaves the main stream for its split program, or comes back to it
  function automatic void enter_split();
    probe_state = PROBE_IDLE;
    split_runs++;
    in_split = 1;
    split_parked = 0;
    split_instret = 0;
    saved_synthetic_done  = synthetic_done;
    saved_synthetic_count = synthetic_count;
    if (!synthetic) begin
      saved_position = position;
      saved_instret  = instret;
      saved_trace_state = trace_state;
      main_trace = trace;
      main_old_value = old_value;
      main_inst_before = inst_before;
      main_expected = expected;
    end
    synthetic = split_synthetic > 0;
    if (split_synthetic > 0) begin
      synthetic_done = 0;
      synthetic_count = split_synthetic;
    end else begin
      trace = split_trace;
      old_value = split_old_value;
      inst_before = split_inst_before;
      expected = split_expected;
      trace_len = split_trace_len;
      position = 0;
      instret = 0;
      foreach (trace_state[e]) trace_state[e] = '0;
    end
    $display("rdd_tb_core(%s): split program from %h, run %0d", NAME, resume_pc, split_runs);
  endfunction

  function automatic void leave_split();
    probe_state = PROBE_IDLE;
    in_split = 0;
    synthetic = main_synthetic;
    synthetic_done = saved_synthetic_done;
    synthetic_count = saved_synthetic_count;
    if (!synthetic) begin
      trace = main_trace;
      old_value = main_old_value;
      inst_before = main_inst_before;
      expected = main_expected;
      trace_len = main_trace_len;
      position = saved_position;
      instret = saved_instret;
      trace_state = saved_trace_state;
    end
    $display("rdd_tb_core(%s): back to the main stream at %h", NAME, resume_pc);
  endfunction

  function automatic void report_restore_difference(logic [63:0] pc);
    int shown = 0;
    for (int e = 0; e < RDD_PC_ENTRY && shown < 8; e++)
    if (trace_state[e] !== restored[e]) begin
      $display("rdd_tb_core(%s): entry %0d restored %h, trace at position %0d has %h", NAME, e,
               restored[e], position, trace_state[e]);
      shown++;
    end
    $display("rdd_tb_core(%s): resume PC %h, last retired PC %h", NAME, pc, last_pc);
  endfunction

  function automatic void final_check();
    int differences = 0;
    for (int e = 0; e < RDD_ENTRIES; e++) begin
      logic [63:0] have = (e == RDD_PC_ENTRY) ? last_pc : arch[e];
      if (have !== expected[e]) begin
        if (differences < 8)
          $display(
              "rdd_tb_core(%s): final entry %0d is %h, expected %h", NAME, e, have, expected[e]
          );
        differences++;
      end
    end
    final_ok = (differences == 0);
    if (!final_ok) fail($sformatf("%0d final entries differ from the trace", differences));
    else
      $display(
          "rdd_tb_core(%s): trace done, %0d instructions, final registers match", NAME, instret
      );
  endfunction

  // The burst stream is known in full, so its final registers are too
  function automatic void final_check_burst();
    trace_rec_t rec;
    int entry;
    for (int number = 0; number < synthetic_count; number++) begin
      rec   = stream_record(number);
      entry = entry_of(rec.cls, rec.index);
      if (entry >= 0) expected[entry] = rec.value;
      expected[RDD_PC_ENTRY] = rec.pc;
    end
    final_check();
  endfunction

  function automatic trace_rec_t stream_record(int number);
    rdd_tb_pkg::record_t source = rdd_tb_pkg::burst_record(
        stream_seed, number, burst_body, burst_pairs, burst_even
    );
    trace_rec_t rec = empty_record();
    rec.pc = source.pc;
    rec.cls = source.dst_class;
    rec.index = source.dst_index;
    rec.value = source.value;
    rec.store = source.store;
    rec.st_addr = source.st_addr;
    rec.st_data = source.st_data;
    rec.st_mask = source.st_mask;
    rec.flags = source.flags;
    return rec;
  endfunction

  // Corruption armed for the record about to be offered, as an index into corrupt_at
  function automatic int armed_corruption();
    if (!corrupt_me || synthetic) return -1;
    foreach (corrupt_at[i]) if (!corrupt_fired[i] && instret >= corrupt_at[i]) return i;
    return -1;
  endfunction

  // Synthetic records: a sweep over every entry, then random destinations and 30% stores
  function automatic trace_rec_t synthetic_record(int number, logic [63:0] word_a,
                                                  logic [63:0] word_b);
    trace_rec_t rec = empty_record();
    int entry;
    rec.pc = (in_split ? split_pc : 64'h8000_0000) + 64'(number) * 4;
    entry  = (number < RDD_PC_ENTRY) ? number : int'(word_a[6:0]) % RDD_PC_ENTRY;
    if (entry < RDD_FP_BASE) begin
      rec.cls   = RDD_DST_INT;
      rec.index = 5'(entry + 1);
    end else if (entry < RDD_CSR_BASE) begin
      rec.cls   = RDD_DST_FP;
      rec.index = 5'(entry - RDD_FP_BASE);
    end else begin
      rec.cls   = RDD_DST_CSR;
      rec.index = 5'(entry - RDD_CSR_BASE);
    end
    rec.value = word_b;
    if (number >= RDD_PC_ENTRY && word_a[15:8] < 8'd77) begin
      rec.store   = 1'b1;
      rec.st_addr = (in_split ? SPLIT_STORE_AREA : 40'h00_8000_0000) | {24'd0, word_a[28:16], 3'b000};
      rec.st_data = ~word_b;
      rec.st_mask = 8'hFF;
    end
    case (probe_role(number))
      1: begin
        rec.store   = 1'b1;
        rec.st_addr = probe_addr(number);
        rec.st_data = ~word_b;
        rec.st_mask = 8'hFF;
      end
      2: begin
        rec.store = 1'b0;
        if (probe_nowrite) begin
          rec.cls   = RDD_DST_NONE;
          rec.index = '0;
          rec.value = '0;
        end
      end
      3: begin
        rec.store = 1'b0;
        rec.cls   = RDD_DST_NONE;
        rec.index = '0;
        rec.value = '0;
      end
      default: ;
    endcase
    return rec;
  endfunction

  // 1 probe store, 2 no store allowed, 3 probe load
  function automatic int probe_role(int number);
    int phase;
    if (case_stream != "") return case_role(number);
    if (probe_period <= 0 || number < probe_base) return 0;
    phase = (number - probe_base) % probe_period;
    if (phase == 0) return 1;
    if (phase <= probe_quiet) return 2;
    if (phase == probe_quiet + 1) return 3;
    return 0;
  endfunction

  // Probe data of the split program are kept apart from the main stream's
  function automatic int probe_slot(int number);
    return probe_key(number) + (in_split ? (1 << 24) : 0);
  endfunction

  function automatic int probe_key(int number);
    if (case_stream != "") return number / case_period();
    return (number - probe_base) / probe_period;
  endfunction

  function automatic logic [RDD_PADDR_W-1:0] probe_addr(int number);
    logic [RDD_PADDR_W-1:0] line;
    line = PROBE_AREA + RDD_PADDR_W'(probe_lines > 0 ? probe_key(number) % probe_lines :
                                     probe_key(number)) * 64;
    return in_split ? line + SPLIT_PROBE_OFFSET : line;
  endfunction

  // Case streams repeat one segment, each store to a granule of its own:
  //   held       +case_fill records, +case_stores stores (the first a probe store),
  //              +case_quiet records, the probe load, +case_tail records
  //   doorbell   +case_fill records, +case_stores stores, +case_quiet records, then a pause
  //              of +case_pause cycles
  //   watermark  +case_len records, then +case_stores stores
  //   fence      +case_len records, a boundary and its fence, +case_quiet records, then
  //              +case_pairs boundary and fence pairs, with no store at all
  // Only the first records write a register, entry k in record k for the entries set in
  // +case_sweep, so a stream needs no more slots than the sweep holds.
  function automatic int case_period();
    case (case_stream)
      "watermark": return case_len + case_stores;
      "fence": return case_len + 2 + case_quiet + 2 * case_pairs;
      "doorbell": return case_fill + case_stores + case_quiet;
      default: return case_fill + case_stores + case_quiet + 1 + case_tail;
    endcase
  endfunction

  function automatic int case_offset(int number);
    return number % case_period();
  endfunction

  function automatic bit case_store(int number);
    int fill = (case_stream == "watermark") ? case_len : case_fill;
    if (case_stream == "fence") return 0;
    return case_offset(number) >= fill && case_offset(number) < fill + case_stores;
  endfunction

  // 1 probe store, 2 quiet, 3 probe load, 4 last record before a pause, 0 other
  function automatic int case_role(int number);
    int offset = case_offset(number) - case_fill - case_stores;
    if (case_stream == "doorbell" && case_offset(number) == case_period() - 1) return 4;
    if (case_stream == "doorbell" && case_split && number > 0 && case_offset(number) == 0) return 4;
    if (case_stream != "held") return 0;
    if (offset == -case_stores) return 1;
    if (offset >= 0 && offset < case_quiet) return 2;
    if (offset == case_quiet) return 3;
    return 0;
  endfunction

  // Boundary or fence flag of a fence-stream record, -1 for a plain record
  function automatic int case_fence_flag(int number);
    int offset = case_offset(number) - case_len;
    if (case_stream != "fence" || offset < 0) return -1;
    if (offset < 2) return offset[0] ? RDD_FLAG_FENCE : RDD_FLAG_BOUNDARY;
    offset -= 2 + case_quiet;
    if (offset < 0) return -1;
    return offset[0] ? RDD_FLAG_FENCE : RDD_FLAG_BOUNDARY;
  endfunction

  // The CSR run: +case_fill records that write entry k in record k, +case_len instructions of
  // two records each (a CSR write with the continued flag, then an integer destination, as
  // csrrw with a destination retires), then the entries the fill left out and records that
  // write the entries in turn. Both records of an instruction carry its PC.
  function automatic trace_rec_t run_record(int number);
    trace_rec_t rec = empty_record();
    int offset = number - case_fill;
    int entry;
    rec.pc = rdd_tb_pkg::stream_pc(number + 1);
    rec.value = rdd_tb_pkg::stream_hash(stream_seed, number, 1);
    if (offset >= 0 && offset < 2 * case_len) begin
      if (offset % 2 == 0) begin
        rec.cls = RDD_DST_CSR;
        rec.index = 5'((offset / 2) % (RDD_PC_ENTRY - RDD_CSR_BASE - 1));
        rec.flags[RDD_FLAG_CONT] = 1'b1;
        rec.pc = rdd_tb_pkg::stream_pc(number + 2);
      end else begin
        rec.cls   = RDD_DST_INT;
        rec.index = 5'(1 + (offset / 2) % RDD_FP_BASE);
      end
      return rec;
    end
    entry = (offset < 0) ? number : (number - 2 * case_len) % RDD_PC_ENTRY;
    {rec.cls, rec.index} = rdd_tb_pkg::entry_target(entry);
    return rec;
  endfunction

  function automatic trace_rec_t case_record(int number);
    trace_rec_t rec = empty_record();
    int flag = case_fence_flag(number);
    bit split_head = case_split && case_offset(number) == case_period() - 1;
    if (case_stream == "csr_run") return run_record(number);
    rec.pc = rdd_tb_pkg::stream_pc(number + 1);
    if (flag >= 0) begin
      rec.flags[flag] = 1'b1;
      return rec;
    end
    if (number < RDD_PC_ENTRY && case_sweep[number]) begin
      {rec.cls, rec.index} = rdd_tb_pkg::entry_target(number);
      rec.value = rdd_tb_pkg::stream_hash(stream_seed, number, 1);
    end
    if (case_store(number)) begin
      rec.store = 1'b1;
      rec.st_addr = (case_role(number) == 1) ? probe_addr(number) :
          CASE_AREA | {24'd0, 12'(number), 4'd0};
      rec.st_data = ~rdd_tb_pkg::stream_hash(stream_seed, number, 2);
      rec.st_mask = 8'hFF;
    end

    // The next record ends the instruction, so both carry its PC
    if (split_head && number + 1 < synthetic_count) begin
      rec.cls = RDD_DST_CSR;
      rec.index = 5'd4;
      rec.value = rdd_tb_pkg::stream_hash(stream_seed, number, 3);
      rec.flags[RDD_FLAG_CONT] = 1'b1;
      rec.pc = rdd_tb_pkg::stream_pc(number + 2);
    end
    return rec;
  endfunction

  function automatic void final_check_case();
    trace_rec_t rec;
    int entry;
    foreach (expected[e]) expected[e] = '0;
    for (int number = 0; number < synthetic_count; number++) begin
      rec   = case_record(number);
      entry = entry_of(rec.cls, rec.index);
      if (entry >= 0) expected[entry] = rec.value;
      expected[RDD_PC_ENTRY] = rec.pc;
    end
    final_check();
  endfunction

  task automatic probe_launch(int number);
    probe_state = PROBE_REQ;
    probe_beat = 0;
    arvalid <= 1;
    probe_line = probe_addr(number);
    arid <= ID_FILL;
    araddr <= {probe_line[RDD_PADDR_W-1:RDD_LINE_LSB], 6'd0};
    arlen <= 8'd3;
    arsize <= 3'd4;
    arburst <= 2'b01;
    arlock <= 0;
    arcache <= 4'b0011;
    arprot <= 3'b001;
  endtask

  task automatic fill_launch();
    fill_state = ACC_REQ;
    fill_beat  = 0;
    fill_addr  = last_store;
    fill_data  = last_store_data;
    split_fills++;
    arvalid <= 1;
    arid <= ID_FILL;
    araddr <= {last_store[RDD_PADDR_W-1:RDD_LINE_LSB], 6'd0};
    arlen <= 8'd3;
    arsize <= 3'd4;
    arburst <= 2'b01;
    arlock <= 0;
    arcache <= 4'b0011;
    arprot <= 3'b001;
  endtask

  task automatic fill_take_r();
    logic [63:0] word = 64'(rdata >> (64 * int'(fill_addr[3])));
    if (rid != ID_FILL) wrong_response($sformatf("line fill answered with ID %0d", rid));
    if (fill_beat == int'(fill_addr[5:4]) && word !== fill_data)
      wrong_response($sformatf(
           "line fill read %h at %h, the store before it wrote %h", word, fill_addr, fill_data));
    fill_beat++;
    if (rlast != (fill_beat == 4)) wrong_response("line fill RLAST out of place");
    if (rlast) fill_state = ACC_IDLE;
  endtask

  task automatic probe_take_r();
    int key = probe_slot(synthetic_done);
    logic [63:0] raw = 64'(rdata);
    if (rid != ID_FILL) wrong_response($sformatf("probe fill answered with ID %0d", rid));
    // The simulator turns an X constant into a random value, so name a missing store as such
    if (probe_beat == int'(probe_line[5:4]) && !probe_data.exists(key))
      wrong_response($sformatf("probe load %0d read %h, and this core retired no store of it",
                               key, raw));
    else if (probe_beat == int'(probe_line[5:4]) && raw !== probe_data[key])
      wrong_response($sformatf("probe load %0d read %h, its store wrote %h", key, raw,
                               probe_data[key]));
    probe_beat++;
    if (rlast != (probe_beat == 4)) wrong_response("probe fill RLAST out of place");
    if (rlast) probe_state = PROBE_DONE;
  endtask

  // Main loop

  task automatic reset_model();
    state = BOOT;
    position = 0;
    instret = 0;
    errors = 0;
    final_ok = 0;
    rollbacks = 0;
    selftests = 0;
    stall_cycles = 0;
    busy_cycles = 0;
    irq_changes = 0;
    bus_errors = 0;
    responses_changed = 0;
    changes_due = 0;
    tolerated_responses = 0;
    irq_q = '0;
    delay = 0;
    halt_waiting = 0;
    halt_waited = 0;
    excl_forced = 0;
    store_quiet = DRAIN_LAG;
    acc_state = ACC_IDLE;
    acc_index = -1;
    synthetic_done = 0;
    probe_state = PROBE_IDLE;
    probe_beat = 0;
    probe_loads = 0;
    probe_handshakes = 0;
    case_wait = 0;
    case_pauses = 0;
    skew_left = skew;
    fill_state = ACC_IDLE;
    fill_beat = 0;
    split_fills = 0;
    restore_seen = 0;
    if (in_split) leave_split();
    in_split = 0;
    split_parked = 0;
    split_runs = 0;
    last_pc = start_pc;
    last_continued = 0;
    foreach (arch[e]) arch[e] = '0;
    foreach (trace_state[e]) trace_state[e] = '0;
    foreach (restored[e]) restored[e] = '0;
    foreach (tag_valid[s]) tag_valid[s] = 0;
    foreach (corrupt_fired[i]) corrupt_fired[i] = 0;
    icache_reset();
    wrong_path = 0;
    wrong_path_pc = '0;
    icache_misses = 0;
    wrong_path_fills = 0;
    offer_valid <= '0;
    offer[0] <= empty_record();
    offer[1] <= empty_record();
    awvalid <= 0;
    wvalid <= 0;
    arvalid <= 0;
    bready <= 0;
    rready <= 0;
    inv_ready <= 0;
    halt_ack <= 0;
    restore_ack <= 0;
    ack_raised = 0;
    boot_ack_left = 0;
    done <= 0;
    clear_aw();
    clear_ar();
  endtask

  task automatic clear_aw();
    awid <= '0;
    awaddr <= '0;
    awlen <= '0;
    awsize <= '0;
    awburst <= '0;
    awlock <= 0;
    awcache <= '0;
    awprot <= '0;
    awuser <= '0;
    wdata <= '0;
    wstrb <= '0;
    wlast <= 0;
  endtask

  task automatic clear_ar();
    arid <= '0;
    araddr <= '0;
    arlen <= '0;
    arsize <= '0;
    arburst <= '0;
    arlock <= 0;
    arcache <= '0;
    arprot <= '0;
  endtask

  // One lane retired: state, trace position and one-shot corruption bookkeeping
  task automatic retire_lane(int lane);
    trace_rec_t rec = offer[lane];
    int entry = entry_of(rec.cls, rec.index);
    if (entry >= 0) arch[entry] = rec.value;
    last_pc = rec.pc;
    last_continued = rec.flags[RDD_FLAG_CONT];
    if (rec.store) store_quiet = 0;
    if (offer_corrupt[lane] >= 0) begin
      corrupt_fired[offer_corrupt[lane]] = 1;
      if (icache_on) begin
        wrong_path = 1;
        wrong_path_pc = rec.pc;
      end
    end
    if (synthetic) begin
      if (rec.store) begin
        last_store = rec.st_addr;
        last_store_data = rec.st_data;
      end
      case (probe_role(synthetic_done))
        1: probe_data[probe_slot(synthetic_done)] = rec.st_data;
        3: begin
          probe_state = PROBE_IDLE;
          probe_loads++;
        end
        4: begin
          case_wait = case_pause;
          case_pauses++;
        end
        default: ;
      endcase
      synthetic_done++;
      if (is_instruction(rec)) instret++;
      return;
    end
    entry = entry_of(trace[position].cls, trace[position].index);
    if (entry >= 0) trace_state[entry] = trace[position].value;
    if (offer_index[lane] == acc_index) begin
      acc_state = ACC_IDLE;
      acc_index = -1;
    end
    if (is_instruction(trace[position])) instret++;
    position++;
  endtask

  // Response beats for the access at the head; anything else is an error
  task automatic take_r();
    trace_rec_t rec;
    int offset;
    logic [63:0] raw;
    if (state == RUN && fill_state == ACC_WAIT) begin
      fill_take_r();
      return;
    end
    if (state == RUN && synthetic && probe_state == PROBE_WAIT) begin
      probe_take_r();
      return;
    end
    if (state != RUN || acc_index < 0 || acc_state == ACC_DONE) begin
      if (state == RUN) wrong_response($sformatf("R beat with ID %0d and no read outstanding", rid));
      return;
    end
    rec = trace[acc_index];
    offset = int'(rec.acc_addr[3:0]);
    if (rec.acc == ACC_LOAD) begin
      if (rid != ID_FILL) wrong_response($sformatf("line fill answered with ID %0d", rid));
      if (acc_beat == int'(rec.acc_addr[5:4])) begin
        raw = 64'(rdata >> (8 * offset)) & size_mask(int'(rec.acc_size[3:0]));
        if (raw !== rec.acc_raw)
          wrong_response($sformatf(
               "load at %h read %h from the fabric, trace has %h", rec.acc_addr, raw, rec.acc_raw));
      end
      acc_beat++;
      if (rlast != (acc_beat == 4)) wrong_response("line fill RLAST out of place");
      if (rlast) begin
        tag_valid[rec.acc_addr[RDD_LINE_LSB+:6]] = 1;
        tag_line[rec.acc_addr[RDD_LINE_LSB+:6]] = rec.acc_addr[RDD_PADDR_W-1:RDD_LINE_LSB];
        acc_state = ACC_DONE;
      end
      return;
    end
    raw = 64'(rdata >> (8 * offset)) & size_mask(int'(rec.acc_size[3:0]));
    if (!rlast) wrong_response("single-beat read without RLAST");

    // An access that the trace ends with a trap got a bus error, and its data means nothing
    if (rresp[1] != rec.flags[RDD_FLAG_TRAP])
      wrong_response($sformatf(
           "read at %h answered with RRESP %0d, the trace %s",
           rec.acc_addr,
           rresp,
           rec.flags[RDD_FLAG_TRAP] ? "takes a bus error" : "expects no error"
           ));
    else if (rresp[1]) bus_errors++;
    case (rec.acc)
      ACC_DEVICE, ACC_AMO: begin
        acc_result = extend(raw, rec.acc_size);
        if (!rec.flags[RDD_FLAG_TRAP] && raw !== rec.acc_raw)
          wrong_response($sformatf(
               "%s at %h returned %h, trace has %h",
               rec.acc == ACC_AMO ? "atomic" : "device read",
               rec.acc_addr,
               raw,
               rec.acc_raw
               ));
      end
      ACC_LR: begin
        acc_result = rec.value;
        if (raw !== rec.acc_raw)
          wrong_response($sformatf(
               "exclusive load at %h read %h, trace has %h", rec.acc_addr, raw, rec.acc_raw));
      end
      default: begin
        wrong_response($sformatf("R beat for a store-only access at %h", rec.acc_addr));
        return;
      end
    endcase
    acc_got_r = 1;
    if (rec.acc != ACC_AMO || acc_got_b) acc_state = ACC_DONE;
    if (acc_state == ACC_DONE && (arvalid || awvalid || wvalid))
      wrong_response($sformatf("response at %h before its request was accepted", rec.acc_addr));
  endtask

  task automatic take_b();
    trace_rec_t rec;
    if (state != RUN || acc_index < 0 || acc_state == ACC_DONE) begin
      if (state == RUN) wrong_response($sformatf("B with ID %0d and no write outstanding", bid));
      return;
    end
    rec = trace[acc_index];
    if (rec.acc == ACC_SC) begin
      acc_result = (bresp == RESP_EXOKAY) ? 64'd0 : 64'd1;
      if (acc_result != rec.acc_raw)
        wrong_response($sformatf(
             "exclusive store at %h %s, trace says it %s",
             rec.acc_addr,
             acc_result == 0 ? "succeeded" : "failed",
             rec.acc_raw == 0 ? "succeeded" : "failed"
             ));
      acc_state = ACC_DONE;
    end else if (rec.acc == ACC_AMO) begin
      acc_got_b = 1;
      if (acc_got_r) acc_state = ACC_DONE;
    end else fail($sformatf("B for a read at %h", rec.acc_addr));
  endtask

  // Put the head record's request on AXI
  task automatic launch(int index);
    trace_rec_t rec = trace[index];
    int bytes = int'(rec.acc_size[3:0]);
    int offset = int'(rec.acc_addr[3:0]);
    logic [RDD_PADDR_W-1:0] addr = rec.acc_addr;
    int armed = armed_corruption();
    if (armed >= 0 && corrupt_kind == "axi") begin
      addr[RDD_LINE_LSB]   = ~addr[RDD_LINE_LSB];
      corrupt_fired[armed] = 1;
      $display("rdd_tb_core(%s): corrupting the request of instruction %0d", NAME, instret);
    end
    acc_index = index;
    acc_state = ACC_REQ;
    acc_got_r = 0;
    acc_got_b = 0;
    acc_beat = 0;
    aw_done = 0;
    w_done = 0;
    if (rec.acc == ACC_AMO || rec.acc == ACC_SC) begin
      awvalid <= 1;
      awid <= (rec.acc == ACC_AMO) ? ID_AMO : ID_SC;
      awaddr <= addr;
      awlen <= '0;
      awsize <= size_code(bytes);
      awburst <= 2'b01;
      awlock <= (rec.acc == ACC_SC);
      awcache <= 4'b0011;
      awprot <= 3'b001;
      awuser <= (rec.acc == ACC_AMO) ? rec.acc_op : RDD_AMO_NONE;
      wvalid <= 1;
      wdata <= RDD_AXI_DATA_W'(rec.acc_wdata & size_mask(bytes)) << (8 * offset);
      wstrb <= RDD_AXI_STRB_W'((32'd1 << bytes) - 1) << offset;
      wlast <= 1;
      if (rec.acc == ACC_SC && excl_forced) excl_forced = 0;
    end else begin
      arvalid <= 1;
      arprot  <= 3'b001;
      arburst <= 2'b01;
      if (rec.acc == ACC_LOAD) begin
        arid <= ID_FILL;
        araddr <= {addr[RDD_PADDR_W-1:RDD_LINE_LSB], 6'd0};
        arlen <= 8'd3;
        arsize <= 3'd4;
        arlock <= 0;
        arcache <= 4'b0011;
      end else begin
        arid <= (rec.acc == ACC_LR) ? ID_LR : ID_DEVICE;
        araddr <= addr;
        arlen <= '0;
        arsize <= size_code(bytes);
        arlock <= (rec.acc == ACC_LR);
        arcache <= (rec.acc == ACC_DEVICE) ? 4'b0000 : 4'b0011;
      end
    end
  endtask

  // Can trace record index retire in this lane now? Starts its request when needed.
  task automatic record_ready(input int index, input int lane, input logic [63:0] random_word,
                              output bit ready);
    trace_rec_t rec = trace[index];
    logic [5:0] set;
    ready = 0;
    if (rec.flags[RDD_FLAG_BOUNDARY]) ready = 1;
    else if (rec.flags[RDD_FLAG_FENCE])
      ready = lane == 0 && index == position && st_drained && store_quiet >= DRAIN_LAG;
    else if (rec.acc == ACC_NONE) ready = 1;
    else if (lane != 0 || index != position) ready = 0;
    else if (acc_index == index) ready = (acc_state == ACC_DONE);
    else begin
      set = rec.acc_addr[RDD_LINE_LSB+:6];
      // a resident line still misses one time in eight
      if (rec.acc == ACC_LOAD && tag_valid[set] &&
          tag_line[set] == rec.acc_addr[RDD_PADDR_W-1:RDD_LINE_LSB] && random_word[2:0] != 3'd0)
        ready = 1;
      else launch(index);
    end
  endtask

  // Offer for the next cycle
  task automatic plan_offer();
    int rate;
    bit fence;
    int k = position;
    int armed;
    int lanes_open = (skew_left > 0) ? 1 : 2;
    trace_rec_t rec;
    logic [1:0] valid = '0;
    trace_rec_t lanes[2];
    int indices[2];
    int corrupts[2];
    lanes[0] = empty_record();
    lanes[1] = empty_record();
    indices  = '{-1, -1};
    corrupts = '{-1, -1};

    if (synthetic && burst_pairs > 0 && !in_split) begin
      // A fence goes in lane 0 once the stores before it have drained
      for (int lane = 0; lane < 2 && synthetic_done + lane < synthetic_count; lane++) begin
        rec = stream_record(synthetic_done + lane);
        if (rec.flags[RDD_FLAG_FENCE] && !(lane == 0 && st_drained && store_quiet >= DRAIN_LAG))
          break;
        valid[lane] = 1;
        lanes[lane] = rec;
      end
    end else if (synthetic && case_stream != "" && !in_split) begin
      // Nothing is offered during a pause, and a pause record ends the cycle's offer
      if (case_wait > 0) begin
        if (split_fill && case_wait == case_pause && fill_state == ACC_IDLE) fill_launch();
        case_wait--;
      end else
        for (
            int lane = 0; lane < lanes_open && synthetic_done + lane < synthetic_count; lane++
        ) begin
          if (case_role(synthetic_done + lane) == 3) begin
            if (lane != 0 || probe_state == PROBE_REQ || probe_state == PROBE_WAIT) break;
            if (probe_state == PROBE_IDLE) begin
              probe_launch(synthetic_done);
              break;
            end
          end
          fence = case_fence_flag(synthetic_done + lane) == RDD_FLAG_FENCE;
          if (fence && !(lane == 0 && st_drained && store_quiet >= DRAIN_LAG)) break;
          valid[lane] = 1;
          lanes[lane] = case_record(synthetic_done + lane);
          if (case_role(synthetic_done + lane) == 4) break;
        end
    end else if (synthetic) begin
      for (int lane = 0; lane < 2; lane++)
      if (synthetic_done + lane < synthetic_count) begin
        // The probe load retires in lane 0 once its fill has returned
        if (probe_role(synthetic_done + lane) == 3) begin
          if (lane != 0 || probe_state == PROBE_REQ || probe_state == PROBE_WAIT) break;
          if (probe_state == PROBE_IDLE) begin
            probe_launch(synthetic_done);
            break;
          end
        end
        valid[lane] = 1;
        lanes[lane] = synthetic_record(synthetic_done + lane, draw[2*lane], draw[2*lane+1]);
      end
    end else if (icache_on && fetch_wait > 0) begin
      fetch_wait--;
    end else begin
      case (draw[0][1:0])
        2'd0: rate = 0;
        2'd1: rate = 1;
        default: rate = 2;
      endcase
      for (int lane = 0; lane < rate && k < trace_len; lane++) begin
        bit ready;
        // A miss fills the line at once and holds its records for icache_miss cycles
        if (icache_on && !icache_hit(trace[k].pc)) begin
          if (lane == 0) begin
            icache_fill(trace[k].pc);
            fetch_wait = icache_miss;
            icache_misses++;
          end
          break;
        end
        record_ready(k, lane, draw[1] >> (8 * lane), ready);
        if (!ready) break;
        rec = trace[k];
        if ((rec.acc == ACC_DEVICE || rec.acc == ACC_AMO || rec.acc == ACC_SC) &&
            !rec.flags[RDD_FLAG_TRAP])
          rec.value = acc_result;
        armed = armed_corruption();
        if (armed >= 0 && lane == 1 && corrupts[0] == armed) armed = -1;
        if (armed >= 0) begin
          if (corrupt_kind == "value" && rec.cls != RDD_DST_NONE && is_instruction(rec)) begin
            rec.value[0]   = ~rec.value[0];
            corrupts[lane] = armed;
          end else if (corrupt_kind == "store" && rec.store) begin
            rec.st_data[0] = ~rec.st_data[0];
            corrupts[lane] = armed;
          end else if (corrupt_kind == "pc" && is_instruction(rec)) begin
            rec.pc[2] = ~rec.pc[2];
            corrupts[lane] = armed;
          end
        end
        valid[lane]   = 1;
        lanes[lane]   = rec;
        indices[lane] = k;
        k++;
      end
    end
    offer_valid <= valid;
    offer[0] <= lanes[0];
    offer[1] <= lanes[1];
    offer_index   = indices;
    offer_corrupt = corrupts;
  endtask

  // A halt that came before the restore_ack of the last resume has already waited, and the
  // acknowledge must still come within RDD_HALT_ACK_MAX cycles of it
  task automatic start_halt(int waited = 0);
    int limit = RDD_HALT_ACK_MAX - 2 - waited;
    state = HALTED;
    halt_ack <= 0;
    ack_raised = 0;
    boot_ack_left = 0;
    fetch_wait = 0;
    if (wrong_path) fill_wrong_path();
    if (limit > halt_delay_max) limit = halt_delay_max;
    delay = (halt_delay_max == 0) ? 0 : 1 + int'(draw[3][7:0]) % limit;
    if (delay == 0) begin
      halt_ack <= 1;
      ack_raised = 1;
    end
    restore_seen = 0;
    acc_state = ACC_IDLE;
    acc_index = -1;
    if (probe_state != PROBE_DONE) probe_state = PROBE_IDLE;
    fill_state = ACC_IDLE;
    offer_valid <= '0;
    awvalid <= 0;
    wvalid <= 0;
    arvalid <= 0;
    clear_aw();
    clear_ar();
  endtask

  task automatic do_resume();
    int restart;
    if (!restore_seen) begin
      selftests++;
      if (resume_pc !== last_pc)
        fail($sformatf(
             "resume without restore at %h, but the last retired PC is %h", resume_pc, last_pc));
      // Rule 10 restarts the instruction at resume_pc, so records that it already retired would
      // retire again
      if (last_continued)
        fail($sformatf("resume without restore at %h after a continued record of that instruction",
                       resume_pc));
    end else begin
      rollbacks++;
      responses_changed = 0;
      changes_due = 0;
      done <= 0;
      // The checker's split start PC is not the restored PC
      if (split_program && !in_split && resume_pc === split_pc) begin
        enter_split();
        done <= 0;
        foreach (arch[e]) if (e < RDD_PC_ENTRY) arch[e] = restored[e];
        last_pc = resume_pc;
        last_continued = 0;
        excl_forced = resume_excl;
        state = RESUMING;
        delay = restore_delay();
        return;
      end
      if (in_split) leave_split();
      if (restored[RDD_PC_ENTRY] !== resume_pc)
        fail($sformatf("restored PC %h differs from resume_pc %h", restored[RDD_PC_ENTRY], resume_pc
             ));
      if (synthetic) begin
        foreach (arch[e]) if (e < RDD_PC_ENTRY) arch[e] = restored[e];
        last_pc = resume_pc;
        last_continued = 0;
        if (burst_pairs > 0 || case_stream != "")
          synthetic_done = rdd_tb_pkg::stream_restart(resume_pc);
        else if (stream_rewind) synthetic_done = rdd_tb_pkg::stream_restart(resume_pc) + 1;
        if (stream_rewind) probe_state = PROBE_IDLE;
      end else begin
        restart = find_restart(resume_pc);
        if (restart < 0) begin
          report_restore_difference(resume_pc);
          $fatal(1, "rdd_tb_core(%s): no instruction end at or before position %0d has PC %h %s",
                 NAME, position, resume_pc, "and the restored state");
        end
        $display("rdd_tb_core(%s): rollback from position %0d to %0d (instruction %0d)", NAME,
                 position, restart, inst_before[restart]);
        move_trace_state(restart);
        position = restart;
        instret  = inst_before[restart];
        foreach (arch[e]) if (e < RDD_PC_ENTRY) arch[e] = restored[e];
        last_pc = resume_pc;
        last_continued = 0;
      end
    end
    excl_forced = resume_excl;
    state = RESUMING;
    delay = restore_delay();
  endtask

  function automatic int restore_delay();
    int cycles = 1 + int'(draw[3][15:8]) % RESTORE_DELAY_MAX;
    return (cycles < restore_ack_min) ? restore_ack_min : cycles;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      // Random words, drawn from the cycle the core leaves its reset halt
      if (state != BOOT || !halt) foreach (draw[i]) draw[i] = next_random();

      if (changes_due > 0 && --changes_due == 0) responses_changed = 1;

      // Retirement of the cycle that ends now
      for (int lane = 0; lane < 2; lane++) if (ret_valid[lane]) retire_lane(lane);
      if (ret_valid != 0 && skew_left > 0) skew_left--;
      if (ret_valid != 0) busy_cycles++;
      else if (offer_valid[0] && state == RUN && !halt) begin
        busy_cycles++;
        stall_cycles++;
      end
      if (store_quiet < DRAIN_LAG) store_quiet++;

      // AXI handshakes
      if (awvalid && awready) begin
        awvalid <= 0;
        aw_done = 1;
      end
      if (wvalid && wready) begin
        wvalid <= 0;
        w_done = 1;
      end
      if (arvalid && arready) begin
        arvalid <= 0;
        if (acc_state == ACC_REQ) acc_state = ACC_WAIT;
        if (probe_state == PROBE_REQ) begin
          probe_state = PROBE_WAIT;
          probe_handshakes++;
        end
        if (fill_state == ACC_REQ) fill_state = ACC_WAIT;
      end
      if (acc_state == ACC_REQ && aw_done && w_done) acc_state = ACC_WAIT;
      if (rvalid && rready) take_r();
      if (bvalid && bready) take_b();

      // Invalidations and interrupts
      if (inv_valid && inv_ready && tag_valid[inv_addr[5:0]] && tag_line[inv_addr[5:0]] == inv_addr)
        tag_valid[inv_addr[5:0]] = 0;
      if (irq !== irq_q) irq_changes++;
      irq_q = irq;

      // Restore port
      if (dc_inv) begin
        foreach (tag_valid[s]) tag_valid[s] = 0;
        if (!icache_keep) icache_reset();
      end
      for (int lane = 0; lane < 2; lane++)
      if (rst_we[lane]) begin
        automatic int entry = entry_of(rst_class[2*lane+:2], rst_index[5*lane+:5]);
        if (rst_class[2*lane+:2] == RDD_DST_NONE) entry = RDD_PC_ENTRY;
        if (entry < 0) fail("restore write to x0");
        else restored[entry] = rst_value[RDD_XLEN*lane+:RDD_XLEN];
        restore_seen = 1;
      end
      restore_ack <= 0;

      case (state)
        BOOT: begin
          if (!halt) begin
            state = RUN;
            if (boot_ack) begin
              boot_ack_left = (boot_ack_hold == 0) ? -1 : boot_ack_hold - 1;
              if (boot_ack_hold == 1) halt_ack <= 0;
            end
          end else if (boot_ack) begin
            halt_ack <= 1;
          end
        end
        RUN: begin
          if (halt) start_halt();
          else if (boot_ack_left > 0 && --boot_ack_left == 0) halt_ack <= 0;
        end
        HALTED: begin
          if (resume) begin
            if (!ack_raised) fail("resume before this core acknowledged the halt");
            halt_ack <= 0;
            do_resume();
          end else if (!halt) begin
            fail("halt fell without a resume pulse");
            state = RUN;
          end else if (delay > 0) begin
            delay--;
            if (delay == 0) begin
              halt_ack <= 1;
              ack_raised = 1;
            end
          end
        end
        // The restore_ack of a resume is owed even when the next halt comes first
        RESUMING: begin
          if (halt && !halt_waiting) begin
            halt_waiting = 1;
            halt_waited  = 0;
          end
          if (halt_waiting) halt_waited++;
          if (--delay == 0) begin
            restore_ack <= 1;
            if (halt_waiting) start_halt(halt_waited);
            else state = RUN;
            halt_waiting = 0;
          end
        end
        default: state = BOOT;
      endcase

      // Readies, with backpressure that never blocks forever
      rready <= (state != RUN) || draw[2][1:0] != 2'd0;
      bready <= (state != RUN) || draw[2][3:2] != 2'd0;
      inv_ready <= (state != BOOT) && draw[2][5:4] != 2'd0 && !inv_hold;

      // Next cycle's records and requests
      if (state == RUN && !halt) plan_offer();
      else offer_valid <= '0;

      // End of the split program: the core waits there for good
      if (in_split && !split_parked && state == RUN &&
          (synthetic ? synthetic_done >= synthetic_count && fill_state == ACC_IDLE :
           position == trace_len && acc_state == ACC_IDLE)) begin
        split_parked = 1;
        if (!synthetic) begin
          final_check();
          split_final_ok = final_ok;
          final_ok = 0;
        end
        $display("rdd_tb_core(%s): split program parked after %0d instructions", NAME, instret);
      end

      // End of the stream
      if (!done && state == RUN && !in_split) begin
        if (synthetic && synthetic_done >= synthetic_count && fill_state == ACC_IDLE) begin
          if (burst_pairs > 0) final_check_burst();
          else if (case_stream != "") final_check_case();
          done <= 1;
        end
        if (!synthetic && position == trace_len && acc_state == ACC_IDLE) begin
          final_check();
          done <= 1;
        end
      end
    end
  end
endmodule
