// Fabric slave model: memory, scripted device, exclusive monitor, atomics
module rdd_tb_fabric
  import rdd_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic blk_rst_n,
    input longint unsigned cycle,

    input  logic                      fab_awvalid,
    output wire                       fab_awready,
    input  logic [  RDD_FAB_ID_W-1:0] fab_awid,
    input  logic [   RDD_PADDR_W-1:0] fab_awaddr,
    input  logic [ RDD_AXI_LEN_W-1:0] fab_awlen,
    input  logic [               2:0] fab_awsize,
    input  logic [               1:0] fab_awburst,
    input  logic                      fab_awlock,
    input  logic [               3:0] fab_awcache,
    input  logic [               2:0] fab_awprot,
    input  logic [RDD_AXI_USER_W-1:0] fab_awuser,
    input  logic                      fab_wvalid,
    output logic                      fab_wready,
    input  logic [RDD_AXI_DATA_W-1:0] fab_wdata,
    input  logic [RDD_AXI_STRB_W-1:0] fab_wstrb,
    input  logic                      fab_wlast,
    output logic                      fab_bvalid,
    input  logic                      fab_bready,
    output logic [  RDD_FAB_ID_W-1:0] fab_bid,
    output logic [               1:0] fab_bresp,
    input  logic                      fab_arvalid,
    output wire                       fab_arready,
    input  logic [  RDD_FAB_ID_W-1:0] fab_arid,
    input  logic [   RDD_PADDR_W-1:0] fab_araddr,
    input  logic [ RDD_AXI_LEN_W-1:0] fab_arlen,
    input  logic [               2:0] fab_arsize,
    input  logic [               1:0] fab_arburst,
    input  logic                      fab_arlock,
    input  logic [               3:0] fab_arcache,
    input  logic [               2:0] fab_arprot,
    output logic                      fab_rvalid,
    input  logic                      fab_rready,
    output logic [  RDD_FAB_ID_W-1:0] fab_rid,
    output logic [RDD_AXI_DATA_W-1:0] fab_rdata,
    output logic [               1:0] fab_rresp,
    output logic                      fab_rlast,

    output logic                  fab_inv_valid,
    input  logic                  fab_inv_ready,
    output logic [RDD_LINE_W-1:0] fab_inv_addr,
    output logic [           1:0] fab_inv_core
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    logic [RDD_FAB_ID_W-1:0] id;
    logic [RDD_PADDR_W-1:0] addr;
    int unsigned beats;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [RDD_AXI_USER_W-1:0] user;
    bit gated;
    bit slow;
  } request_t;

  typedef struct {
    logic [RDD_FAB_ID_W-1:0] id;
    logic [RDD_AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
    longint unsigned due;
    int bresp_after;  // B to queue once this beat is taken, or -1
    bit gated;
    bit slow;
  } beat_t;

  typedef struct {
    logic [RDD_AXI_DATA_W-1:0] data;
    logic [RDD_AXI_STRB_W-1:0] strb;
    logic last;
  } wbeat_t;

  // Knobs set by the test
  int unsigned ready_pct = 70;
  int unsigned latency_min = 0;
  int unsigned latency_max = 12;
  int unsigned inv_pct = 0;
  logic [RDD_LINE_W-1:0] inv_lines[$];
  int wrerr_store_index = -1;
  int wrerr_core = -1;
  bit watch = 0;
  logic [RDD_PADDR_W-1:0] watch_addr;
  bit quiet = 0;

  // Responses of different IDs may pass each other with reorder set. Each ID keeps its order.
  bit reorder = 0;

  // Invalidation core mask, drawn from a hash of the invalidation count while inv_mask is
  // negative, so the mask changes no other random draw
  int inv_mask = -1;
  int unsigned inv_mask_sent[2][4] = '{default: 0};

  // Device reads of one core answered after a fixed latency, when not negative
  int device_latency[2] = '{-1, -1};
  longint unsigned slow_accepts = 0;
  longint unsigned slow_accept_cycle = 0;
  longint unsigned slow_response_cycle = 0;

  // With b_hold_core set, the next write response of that core's released stores waits until
  // an invalidation is taken after it fell due
  int b_hold_core = -1;
  bit b_hold_active = 0;
  int unsigned b_hold_mark;
  int unsigned b_holds = 0;
  longint unsigned b_hold_cycle = 0;
  longint unsigned b_hold_release_cycle = 0;

  // Request gates set by a test. While ar_gate (aw_gate) is set, arready (awready) follows
  // ar_open (aw_open) alone, and a request accepted there gets gate_latency, when not negative,
  // for its R beats or, for an exclusive store, its B.
  bit ar_gate = 0;
  bit ar_open = 0;
  bit aw_gate = 0;
  bit aw_open = 0;
  int gate_latency = -1;

  // While b_error_gate is set, an error write response waits for b_error_open, so a test can
  // place it in a chosen cycle
  bit b_error_gate = 0;
  bit b_error_open = 0;

  logic ar_ready_q;
  logic aw_ready_q;
  longint unsigned gate_accepts = 0;
  longint unsigned gate_accept_cycle = 0;
  logic [RDD_FAB_ID_W-1:0] gate_accept_id;
  bit gate_accept_write;
  longint unsigned gate_responses = 0;
  longint unsigned gate_response_cycle = 0;

  // Memory and device
  logic [RDD_AXI_DATA_W-1:0] mem[logic [RDD_GRAN_W-1:0]];
  logic [RDD_XLEN-1:0] dev_values[logic [RDD_PADDR_W-1:0]][$];
  bit dev_errors[logic [RDD_PADDR_W-1:0]][$];
  int unsigned dev_reads[logic [RDD_PADDR_W-1:0]];
  int unsigned dev_scripted[logic [RDD_PADDR_W-1:0]];
  logic [RDD_PADDR_W-1:0] dev_write_addr[$];
  logic [RDD_AXI_DATA_W-1:0] dev_write_data[$];
  logic [RDD_AXI_STRB_W-1:0] dev_write_strb[$];
  logic [RDD_GRAN_W-1:0] reservation[logic [RDD_FAB_ID_W-1:0]];

  // Statistics and error bookkeeping
  int unsigned errors = 0;
  int unsigned store_count = 0;
  int unsigned core_store_count[2] = '{0, 0};
  logic [RDD_FAB_ID_W-1:0] wrerr_id;
  int unsigned read_count = 0;
  int unsigned atomic_count = 0;
  int unsigned excl_count = 0;
  int unsigned error_reads = 0;
  int unsigned inv_sent = 0;
  logic [RDD_PADDR_W-1:0] wrerr_addr;
  bit wrerr_given = 0;
  int unsigned outstanding = 0;

  request_t aw_queue[$];
  wbeat_t w_queue[$];
  request_t ar_queue[$];
  beat_t r_queue[$];
  beat_t b_queue[$];
  beat_t b_held[int];
  int b_token = 0;
  longint unsigned ar_due[$];
  int r_pick;
  bit r_in_burst;
  int b_pick;
  int unsigned inv_offered = 0;

  // Set by the testbench while the pair is in split mode, for the invalidation counts
  bit split_now = 0;

  // Image loading
  function automatic logic [RDD_AXI_DATA_W-1:0] read_gran(logic [RDD_GRAN_W-1:0] gran);
    if (mem.exists(gran)) return mem[gran];
    return '0;
  endfunction

  function automatic void write_dword(logic [RDD_PADDR_W-1:0] addr, logic [RDD_XLEN-1:0] data);
    logic [RDD_AXI_DATA_W-1:0] gran_data;
    gran_data = read_gran(addr[RDD_PADDR_W-1:RDD_GRAN_LSB]);
    if (addr[3]) gran_data[127:64] = data;
    else gran_data[63:0] = data;
    mem[addr[RDD_PADDR_W-1:RDD_GRAN_LSB]] = gran_data;
  endfunction

  function automatic logic [RDD_XLEN-1:0] read_dword(logic [RDD_PADDR_W-1:0] addr);
    logic [RDD_AXI_DATA_W-1:0] gran_data;
    gran_data = read_gran(addr[RDD_PADDR_W-1:RDD_GRAN_LSB]);
    return addr[3] ? gran_data[127:64] : gran_data[63:0];
  endfunction

  // Lines of "address data" in hex, one doubleword each
  function automatic int load_image(string file);
    int fd, count;
    logic [63:0] addr, value;
    string line;
    fd = $fopen(file, "r");
    if (fd == 0) return -1;
    count = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h", addr, value) != 2) continue;
      write_dword(addr[RDD_PADDR_W-1:0], value);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // Lines of "address size value", one device read each, in order per address. A read whose
  // line ends in "error" gets SLVERR.
  function automatic int load_device(string file);
    int fd, count;
    logic [63:0] addr, value;
    int size;
    string line, marker;
    fd = $fopen(file, "r");
    if (fd == 0) return -1;
    count = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %d %h", addr, size, value) != 3) continue;
      marker = "";
      void'($sscanf(line, "%h %d %h %s", addr, size, value, marker));
      if (marker != "" && marker != "error") $fatal(1, "fabric: bad device script line: %s", line);
      dev_values[addr[RDD_PADDR_W-1:0]].push_back(value);
      dev_errors[addr[RDD_PADDR_W-1:0]].push_back(marker == "error");
      dev_scripted[addr[RDD_PADDR_W-1:0]] = dev_scripted.exists(addr[RDD_PADDR_W-1:0]) ?
          dev_scripted[addr[RDD_PADDR_W-1:0]] + 1 : 1;
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // Final memory differences against a file of "address data" lines
  function automatic int compare_image(string file);
    int fd, differences;
    logic [63:0] addr, value;
    string line;
    fd = $fopen(file, "r");
    if (fd == 0) return -1;
    differences = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h", addr, value) != 2) continue;
      if (read_dword(addr[RDD_PADDR_W-1:0]) !== value) begin
        if (differences < 10)
          $display(
              "fabric: memory 0x%0h holds %h, expected %h",
              addr,
              read_dword(
                  addr[RDD_PADDR_W-1:0]
              ),
              value
          );
        differences++;
      end
    end
    $fclose(fd);
    return differences;
  endfunction

  // Scripted device reads still owed, summed over addresses
  function automatic int unsigned device_reads_left();
    int unsigned left = 0;
    foreach (dev_values[a]) left += dev_values[a].size();
    return left;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR fabric, cycle %0d: %s", cycle, what);
  endfunction

  // Write side effects
  function automatic void clear_reservations(logic [RDD_GRAN_W-1:0] gran);
    logic [RDD_FAB_ID_W-1:0] ids[$];
    foreach (reservation[id]) if (reservation[id] == gran) ids.push_back(id);
    foreach (ids[i]) reservation.delete(ids[i]);
  endfunction

  function automatic void apply_write(logic [RDD_PADDR_W-1:0] addr, logic [RDD_AXI_DATA_W-1:0] data,
                                      logic [RDD_AXI_STRB_W-1:0] strb);
    logic [RDD_GRAN_W-1:0] gran;
    gran = addr[RDD_PADDR_W-1:RDD_GRAN_LSB];
    if (watch && gran == watch_addr[RDD_PADDR_W-1:RDD_GRAN_LSB])
      $display("fabric, cycle %0d: write 0x%0h data %h strb %h", cycle, addr, data, strb);
    mem[gran] = merge_bytes(read_gran(gran), data, strb);
    clear_reservations(gran);
  endfunction

  function automatic longint unsigned due_time();
    return cycle + 1 + longint'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic longint unsigned gated_due(bit gated);
    if (gated && gate_latency >= 0) return cycle + 1 + longint'(gate_latency);
    return due_time();
  endfunction

  function automatic bit slow_read(request_t req);
    return !req.gated && req.cache[1] == 1'b0 && device_latency[fab_core(req.id)] >= 0;
  endfunction

  function automatic longint unsigned read_due(request_t req);
    if (req.slow) begin
      slow_accepts++;
      slow_accept_cycle = cycle;
      return cycle + 1 + longint'(device_latency[fab_core(req.id)]);
    end
    return gated_due(req.gated);
  endfunction

  // First entry of a response queue that may go next: due, and no older entry of its ID left.
  // Without reorder only the head may go. A read burst is a run of beats and starts only at a
  // beat whose predecessor is a last beat.
  function automatic int ready_beat(ref beat_t queue[$]);
    bit seen[logic [RDD_FAB_ID_W-1:0]];
    if (queue.size() == 0) return -1;
    if (!reorder) return (queue[0].due <= cycle) ? 0 : -1;
    for (int i = 0; i < queue.size(); i++) begin
      if (i > 0 && !queue[i-1].last) continue;
      if (seen.exists(queue[i].id)) continue;
      seen[queue[i].id] = 1;
      if (queue[i].due <= cycle) return i;
    end
    return -1;
  endfunction

  // Next write response, passing a held one of another ID with reorder set
  function automatic int ready_b();
    bit seen[logic [RDD_FAB_ID_W-1:0]];
    if (!reorder) begin
      if (b_queue.size() == 0 || b_queue[0].due > cycle || b_blocked(b_queue[0]) ||
          b_error_held(b_queue[0]))
        return -1;
      return 0;
    end
    foreach (b_queue[i]) begin
      if (seen.exists(b_queue[i].id)) continue;
      seen[b_queue[i].id] = 1;
      if (b_queue[i].due <= cycle && !b_blocked(b_queue[i]) && !b_error_held(b_queue[i])) return i;
    end
    return -1;
  endfunction

  function automatic bit b_error_held(beat_t beat);
    return b_error_gate && !b_error_open && beat.resp[1];
  endfunction

  // Write responses of held stores wait for an invalidation handshake
  function automatic bit b_blocked(beat_t beat);
    if (b_hold_core < 0 || !fab_store_id(beat.id) || fab_core(beat.id) != b_hold_core) return 0;
    if (!b_hold_active) begin
      b_hold_active = 1;
      b_hold_mark = inv_sent;
      b_hold_cycle = cycle;
      b_holds++;
    end
    if (inv_sent == b_hold_mark) return 1;
    b_hold_active = 0;
    b_hold_core = -1;
    b_hold_release_cycle = cycle;
    return 0;
  endfunction

  function automatic void note_gate_accept(logic [RDD_FAB_ID_W-1:0] id, bit write);
    gate_accepts++;
    gate_accept_cycle = cycle;
    gate_accept_id = id;
    gate_accept_write = write;
  endfunction

  function automatic void queue_b(logic [RDD_FAB_ID_W-1:0] id, logic [1:0] resp, bit gated = 0);
    beat_t beat;
    beat.id = id;
    beat.data = '0;
    beat.resp = resp;
    beat.last = 1;
    beat.due = gated_due(gated);
    beat.bresp_after = -1;
    beat.gated = gated;
    beat.slow = 0;
    b_queue.push_back(beat);
  endfunction

  function automatic void execute_write(request_t req, wbeat_t beats[$]);
    logic [RDD_PADDR_W-1:0] write_addr;
    logic [ RDD_GRAN_W-1:0] gran;
    logic [RDD_AXI_DATA_W-1:0] old_data, new_data;
    logic [RDD_XLEN-1:0] old_value, operand, result;
    int unsigned lane_lsb;
    beat_t rbeat;
    logic [1:0] resp;
    gran = req.addr[RDD_PADDR_W-1:RDD_GRAN_LSB];

    if (req.user != RDD_AMO_NONE) begin
      // Atomic: old granule on R with the AW's ID, then B
      atomic_count++;
      if (beats.size() != 1) fail("atomic with more than one W beat");
      old_data  = read_gran(gran);
      lane_lsb  = req.addr[3] ? 64 : 0;
      old_value = old_data[lane_lsb+:64];
      operand   = beats[0].data[lane_lsb+:64];
      if (req.size == 3'd2) begin
        if (req.addr[2]) begin
          old_value = {32'd0, old_value[63:32]};
          operand   = {32'd0, operand[63:32]};
        end
        result = amo_apply(req.user, old_value, operand, 1);
        new_data = old_data;
        new_data[lane_lsb+32*req.addr[2]+:32] = result[31:0];
      end else begin
        result = amo_apply(req.user, old_value, operand, 0);
        new_data = old_data;
        new_data[lane_lsb+:64] = result;
      end
      mem[gran] = new_data;
      clear_reservations(gran);
      rbeat.id = req.id;
      rbeat.data = old_data;
      rbeat.resp = RESP_OKAY;
      rbeat.last = 1;
      rbeat.due = gated_due(req.gated);
      rbeat.bresp_after = b_token;
      rbeat.gated = req.gated;
      rbeat.slow = 0;
      b_held[b_token] = '{
          id: req.id,
          data: '0,
          resp: RESP_OKAY,
          last: 1,
          due: 0,
          bresp_after: -1,
          gated: req.gated,
          slow: 0
      };
      b_token++;
      r_queue.push_back(rbeat);
      outstanding++;
      return;
    end

    if (req.lock) begin
      // Exclusive store: succeeds only on a live reservation of its own ID
      excl_count++;
      if (reservation.exists(req.id) && reservation[req.id] == gran) begin
        foreach (beats[i]) apply_write(req.addr, beats[i].data, beats[i].strb);
        resp = RESP_EXOKAY;
      end else begin
        resp = RESP_OKAY;
      end
      reservation.delete(req.id);
      queue_b(req.id, resp, req.gated);
      return;
    end

    resp = RESP_OKAY;
    for (int i = 0; i < beats.size(); i++) begin
      write_addr = (req.burst == 2'b00) ? req.addr :
          {req.addr[RDD_PADDR_W-1:RDD_GRAN_LSB] + RDD_GRAN_W'(i), 4'b0000};
      if (req.cache[1] == 1'b0) begin
        dev_write_addr.push_back(write_addr);
        dev_write_data.push_back(beats[i].data);
        dev_write_strb.push_back(beats[i].strb);
      end
      apply_write(write_addr, beats[i].data, beats[i].strb);
    end
    if (fab_store_id(req.id)) begin
      if (wrerr_store_index >= 0 && (wrerr_core < 0 ? store_count :
          core_store_count[fab_core(req.id)]) == wrerr_store_index &&
          (wrerr_core < 0 || wrerr_core == fab_core(req.id)) && !wrerr_given) begin
        resp = RESP_SLVERR;
        wrerr_addr = req.addr;
        wrerr_id = req.id;
        wrerr_given = 1;
      end
      store_count++;
      core_store_count[fab_core(req.id)]++;
    end
    queue_b(req.id, resp);
  endfunction

  // Read beats, device reads popping their script
  function automatic void execute_read(request_t req, longint unsigned due);
    beat_t beat;
    logic [RDD_PADDR_W-1:0] beat_addr;
    logic [RDD_PADDR_W-1:0] dword;
    read_count++;
    for (int unsigned i = 0; i < req.beats; i++) begin
      beat_addr = (req.burst == 2'b00) ? req.addr :
          {req.addr[RDD_PADDR_W-1:RDD_GRAN_LSB] + RDD_GRAN_W'(i), 4'b0000};
      beat.id = req.id;
      beat.data = read_gran(beat_addr[RDD_PADDR_W-1:RDD_GRAN_LSB]);
      if (watch && beat_addr[RDD_PADDR_W-1:RDD_GRAN_LSB] == watch_addr[RDD_PADDR_W-1:RDD_GRAN_LSB])
        $display(
            "fabric, cycle %0d: read 0x%0h id %0d gives %h", cycle, beat_addr, req.id, beat.data
        );
      beat.resp = req.lock ? RESP_EXOKAY : RESP_OKAY;
      if (req.cache[1] == 1'b0) begin
        dword = req.addr;
        if (dev_scripted.exists(dword)) begin
          dev_reads[dword] = dev_reads.exists(dword) ? dev_reads[dword] + 1 : 1;
          if (dev_values[dword].size() == 0) begin
            fail($sformatf("device read of 0x%0h past its script", dword));
            beat.data = {2{64'hDEAD_DEAD_DEAD_DEAD}};
          end else begin
            logic [RDD_XLEN-1:0] value;
            value = dev_values[dword].pop_front();
            for (int b = 0; b < (1 << req.size) && b < 8; b++)
            beat.data[8*(dword[3:0]+b)+:8] = value[8*b+:8];
            if (dev_errors[dword].pop_front()) begin
              beat.resp = RESP_SLVERR;
              error_reads++;
            end
          end
        end else begin
          fail($sformatf("device read of 0x%0h, which has no script", dword));
        end
      end
      beat.last = (i == req.beats - 1);
      beat.due = due + i;
      beat.bresp_after = -1;
      beat.gated = req.gated;
      beat.slow = req.slow;
      r_queue.push_back(beat);
    end
    if (req.lock) reservation[req.id] = req.addr[RDD_PADDR_W-1:RDD_GRAN_LSB];
    outstanding++;
  endfunction

  assign fab_arready = ar_gate ? ar_open : ar_ready_q;
  assign fab_awready = aw_gate ? aw_open : aw_ready_q;

  // Channel handshakes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ready_q <= 0;
      fab_wready <= 0;
      ar_ready_q <= 0;
      fab_bvalid <= 0;
      fab_rvalid <= 0;
      fab_inv_valid <= 0;
      fab_bid <= '0;
      fab_bresp <= '0;
      fab_rid <= '0;
      fab_rdata <= '0;
      fab_rresp <= '0;
      fab_rlast <= 0;
      fab_inv_addr <= '0;
      fab_inv_core <= '0;
      r_pick <= 0;
      r_in_burst <= 0;
      b_pick <= 0;
      b_hold_active = 0;
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      r_queue.delete();
      b_queue.delete();
      b_held.delete();
      ar_due.delete();
      reservation.delete();
      outstanding = 0;
    end else begin
      request_t req;

      // Requests
      if (fab_awvalid && fab_awready) begin
        req.id = fab_awid;
        req.addr = fab_awaddr;
        req.beats = int'(fab_awlen) + 1;
        req.size = fab_awsize;
        req.burst = fab_awburst;
        req.lock = fab_awlock;
        req.cache = fab_awcache;
        req.user = fab_awuser;
        req.gated = aw_gate;
        req.slow = 0;
        aw_queue.push_back(req);
        if (aw_gate) note_gate_accept(fab_awid, 1);
      end
      if (fab_wvalid && fab_wready)
        w_queue.push_back('{data: fab_wdata, strb: fab_wstrb, last: fab_wlast});
      if (fab_arvalid && fab_arready) begin
        req.id = fab_arid;
        req.addr = fab_araddr;
        req.beats = int'(fab_arlen) + 1;
        req.size = fab_arsize;
        req.burst = fab_arburst;
        req.lock = fab_arlock;
        req.cache = fab_arcache;
        req.user = '0;
        req.gated = ar_gate;
        req.slow = slow_read(req);
        ar_queue.push_back(req);
        ar_due.push_back(read_due(req));
        if (ar_gate) note_gate_accept(fab_arid, 0);
      end

      // Complete writes in AW order
      while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        wbeat_t beats[$];
        beats.delete();
        for (int unsigned i = 0; i < aw_queue[0].beats; i++) begin
          beats.push_back(w_queue.pop_front());
          if (beats[i].last != (i == aw_queue[0].beats - 1)) fail("WLAST on the wrong beat");
        end
        req = aw_queue.pop_front();
        execute_write(req, beats);
      end

      // Reads leave in request order after their latency, or by ID with reorder
      while (ar_queue.size() > 0 && ar_due[0] <= cycle) begin
        longint unsigned due;
        req = ar_queue.pop_front();
        due = ar_due.pop_front();
        execute_read(req, due);
      end
      if (reorder) begin
        bit waiting[logic [RDD_FAB_ID_W-1:0]];
        for (int i = 0; i < ar_queue.size(); i++) begin
          if (!waiting.exists(ar_queue[i].id) && ar_due[i] <= cycle) begin
            longint unsigned due;
            req = ar_queue[i];
            due = ar_due[i];
            ar_queue.delete(i);
            ar_due.delete(i);
            execute_read(req, due);
            i--;
          end else begin
            waiting[ar_queue[i].id] = 1;
          end
        end
      end

      // R channel
      if (fab_rvalid && fab_rready) begin
        beat_t taken;
        taken = r_queue[r_pick];
        r_queue.delete(r_pick);
        if (taken.slow && taken.last) slow_response_cycle = cycle;
        if (taken.bresp_after >= 0) begin
          beat_t b;
          b = b_held[taken.bresp_after];
          b_held.delete(taken.bresp_after);
          b.due = due_time();
          b_queue.push_back(b);
        end
        if (taken.last) outstanding--;
        if (taken.gated && taken.last && taken.bresp_after < 0) begin
          gate_responses++;
          gate_response_cycle = cycle;
        end
        fab_rvalid <= 0;
      end
      if (!fab_rvalid || fab_rready) begin
        int pick;
        pick = (r_in_burst && r_pick < r_queue.size()) ? r_pick : ready_beat(r_queue);
        if (r_in_burst && r_queue.size() > r_pick && r_queue[r_pick].due > cycle) pick = -1;
        if (pick >= 0) begin
          r_pick <= pick;
          r_in_burst <= !r_queue[pick].last;
          fab_rvalid <= 1;
          fab_rid <= r_queue[pick].id;
          fab_rdata <= r_queue[pick].data;
          fab_rresp <= r_queue[pick].resp;
          fab_rlast <= r_queue[pick].last;
        end
      end

      // B channel
      if (fab_bvalid && fab_bready) begin
        beat_t taken;
        taken = b_queue[b_pick];
        b_queue.delete(b_pick);
        if (taken.gated) begin
          gate_responses++;
          gate_response_cycle = cycle;
        end
        fab_bvalid <= 0;
      end
      if (!fab_bvalid || fab_bready) begin
        int pick;
        pick = ready_b();
        if (pick >= 0) begin
          b_pick <= pick;
          fab_bvalid <= 1;
          fab_bid <= b_queue[pick].id;
          fab_bresp <= b_queue[pick].resp;
        end
      end

      // Random readies
      aw_ready_q  <= ($urandom_range(99, 0) < ready_pct);
      fab_wready  <= ($urandom_range(99, 0) < ready_pct);
      ar_ready_q  <= ($urandom_range(99, 0) < ready_pct);

      // Invalidations
      if (fab_inv_valid && fab_inv_ready) begin
        fab_inv_valid <= 0;
        inv_sent++;
        inv_mask_sent[split_now][fab_inv_core]++;
      end
      if ((!fab_inv_valid || fab_inv_ready) && inv_lines.size() > 0 && $urandom_range(
              99, 0
          ) < inv_pct) begin
        fab_inv_valid <= 1;
        fab_inv_addr  <= inv_lines[$urandom_range(inv_lines.size()-1, 0)];
        fab_inv_core <= (inv_mask >= 0) ? 2'(inv_mask) :
            2'(stream_hash(64'h5EED, int'(inv_offered), 9));
        inv_offered++;
      end
    end
  end

  // Valid stability on AR, AW and W
  // The block drops its valids when it is reset alone, so a wait that the block's reset cuts off
  // is forgotten rather than failed.
  typedef struct packed {
    logic [RDD_FAB_ID_W-1:0] id;
    logic [RDD_PADDR_W-1:0] addr;
    logic [RDD_AXI_LEN_W-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [RDD_AXI_USER_W-1:0] user;
  } address_t;

  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;
  address_t ar_held;
  address_t aw_held;
  wbeat_t w_held;
  int unsigned held_cycles = 0;
  address_t ar_now;
  address_t aw_now;
  assign ar_now = '{fab_arid, fab_araddr, fab_arlen, fab_arsize, fab_arburst, fab_arlock,
                    fab_arcache, fab_arprot, '0};
  assign aw_now = '{fab_awid, fab_awaddr, fab_awlen, fab_awsize, fab_awburst, fab_awlock,
                    fab_awcache, fab_awprot, fab_awuser};

  always @(posedge clk) begin
    if (!rst_n || !blk_rst_n) begin
      ar_waiting <= 0;
      aw_waiting <= 0;
      w_waiting  <= 0;
    end else begin
      if (ar_waiting && !fab_arvalid)
        fail($sformatf("fab_arvalid fell before its handshake (id %0d, 0x%0h)", ar_held.id,
                       ar_held.addr));
      else if (ar_waiting && ar_now != ar_held)
        fail($sformatf("AR payload changed before its handshake (id %0d, 0x%0h to id %0d, 0x%0h)",
                       ar_held.id, ar_held.addr, fab_arid, fab_araddr));
      if (aw_waiting && !fab_awvalid)
        fail($sformatf("fab_awvalid fell before its handshake (id %0d, 0x%0h)", aw_held.id,
                       aw_held.addr));
      else if (aw_waiting && aw_now != aw_held)
        fail($sformatf("AW payload changed before its handshake (id %0d, 0x%0h to id %0d, 0x%0h)",
                       aw_held.id, aw_held.addr, fab_awid, fab_awaddr));
      if (w_waiting && !fab_wvalid) fail("fab_wvalid fell before its handshake");
      else if (w_waiting && (fab_wdata != w_held.data || fab_wstrb != w_held.strb ||
                             fab_wlast != w_held.last))
        fail("W payload changed before its handshake");
      ar_waiting <= fab_arvalid && !fab_arready;
      aw_waiting <= fab_awvalid && !fab_awready;
      w_waiting <= fab_wvalid && !fab_wready;
      ar_held <= ar_now;
      aw_held <= aw_now;
      w_held <= '{data: fab_wdata, strb: fab_wstrb, last: fab_wlast};
      held_cycles <= held_cycles + int'(fab_arvalid && !fab_arready) +
          int'(fab_awvalid && !fab_awready) + int'(fab_wvalid && !fab_wready);
    end
  end

  // Nothing in flight on any channel
  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        r_queue.size() == 0 && b_queue.size() == 0 && b_held.size() == 0 && !fab_rvalid &&
        !fab_bvalid;
  endfunction
endmodule
