// ==========================================================================
// jsn_tb_axi_mem.sv : LPDDR AXI4 slave memory model
// ==========================================================================

module jsn_tb_axi_mem
  import jsn_tlm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        engine_rst_n,
    input logic [63:0] cycle,

    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,

    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  // ========================================================================
  // Settings
  // ========================================================================

  int unsigned     write_latency = 2;
  int unsigned     read_latency = 2;
  // Above read_latency, each burst's latency is drawn up to this value,
  // or with read_latency_ends set is one of the two bounds
  int unsigned     read_latency_max = 0;
  bit              read_latency_ends = 1'b0;
  // Extra read latency of each ARID, so later bursts on a faster ID overtake
  int unsigned     read_latency_id          [16] = '{default: 0};
  bit              reorder = 1'b0;
  int unsigned     aw_ready_percent = 100;
  int unsigned     w_ready_percent = 100;
  int unsigned     ar_ready_percent = 100;
  int unsigned     r_valid_percent = 100;
  // When set, read data is held back on exactly one cycle in each period,
  // at the given phase, in place of the random RVALID above
  int unsigned     r_gap_period = 0;
  int unsigned     r_gap_phase = 0;
  // With this set, the low cycle is drawn anew in each period
  bit              r_gap_phase_random = 1'b0;
  // ReadNewest returns the newest due burst first. ReadHoldOldest does
  // too, and holds the oldest outstanding burst back as long as every
  // burst can still reach the R handshake of its first beat within
  // read_bound cycles of its AR request (ARVALID first seen), where the
  // channel allows it. A burst that waits for nothing has read_latency + 1
  // cycles by that count. With read_bound set, every burst is due by then.
  read_order_e     read_order = ReadOldest;
  int unsigned     read_bound = 0;
  // ARREADY low on the first ar_hold_cycles of every ar_hold_period
  int unsigned     ar_hold_period = 0;
  int unsigned     ar_hold_cycles = 0;
  longint unsigned write_error_addr         [$];
  longint unsigned write_error_burst        [$];
  // An address here fails the first write burst that covers it only
  longint unsigned write_error_once         [$];
  longint unsigned read_error_addr          [$];
  longint unsigned read_error_burst         [$];
  // An address here fails the first read burst that covers it only
  longint unsigned read_error_once          [$];
  // Random SLVERR on one beat of this share of the read bursts
  int unsigned     read_error_beat_per_mille = 0;
  // Descriptor bursts that fail, keyed by stream x 2^32 + packet number
  bit              write_error_packets      [longint unsigned];
  // Random SLVERR on write bursts that start in [low, high)
  int unsigned     write_error_per_mille = 0;
  longint unsigned write_error_low = 0;
  longint unsigned write_error_high = 0;
  // Rings of this size from write_error_low listed here draw no random error
  longint unsigned write_error_ring_bytes = 0;
  bit              write_error_quiet        [longint unsigned];

  // ========================================================================
  // State and statistics
  // ========================================================================

  typedef struct {
    logic [39:0]     addr;
    logic [7:0]      len;
    logic [3:0]      id;
    logic [2:0]      size;
    logic [1:0]      burst;
    logic [3:0]      cache;
    logic [2:0]      prot;
    longint unsigned ordinal;
    bit              guard;
  } address_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
    bit           guard;
  } wbeat_t;

  typedef struct {
    logic [3:0]      id;
    logic [1:0]      resp;
    longint unsigned due;
    bit              stray;
    bit              guard;
    longint unsigned ordinal;
  } response_t;

  typedef struct {
    logic [3:0]      id;
    logic [39:0]     addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
    longint unsigned issued;
    longint unsigned requested;
    longint unsigned deadline;
    longint unsigned ordinal;
    bit              error;
    int              error_beat;
    bit              stray;
    bit              guard;
  } read_t;

  logic            [511:0] memory               [longint unsigned];
  axi_write_beat_t         write_log            [ $];
  handshake_t              response_log         [ $];
  read_log_t               read_log             [ $];
  read_log_t               read_error_log       [ $];

  // AR handshake and last beat of every read burst
  typedef struct {
    logic [39:0]     addr;
    longint unsigned issued;
    longint unsigned done;
  } read_span_t;
  read_span_t              read_spans           [ $];
  address_t                aw_queue             [ $];
  wbeat_t                  w_queue              [ $];
  response_t               b_queue              [ $];
  read_t                   r_queue              [ $];
  int                      r_current;
  int unsigned             r_gap_phase_now;
  bit                      ar_waiting;
  longint unsigned         ar_requested;
  bit                      in_reset;
  bit                      outstanding_id       [16];

  // engine reset: what the port guard still owes
  bit                      engine_reset;
  bit                      guard_aw_pending;
  bit                      guard_ar_pending;
  bit                      guard_w_held;
  bit                      w_waiting;
  int unsigned             guard_w_owed;
  int unsigned             guard_bursts;
  int unsigned             guard_w_beats;
  int unsigned             guard_w_held_beats;
  int unsigned             guard_b_drained;
  int unsigned             guard_r_drained;
  int unsigned             guard_errors;
  string                   guard_first_error;

  longint unsigned         write_bursts;
  longint unsigned         read_bursts;
  longint unsigned         write_errors;
  longint unsigned         read_errors;
  int unsigned             stray_b_sent;
  int unsigned             stray_r_sent;
  int unsigned             reordered;
  int unsigned             max_reads;
  // first beat of each burst against read_bound
  int unsigned             read_first_worst;
  int unsigned             read_late;
  int unsigned             read_held_cycles;
  longint unsigned         last_activity;
  int unsigned             write_over_read;
  longint unsigned         write_over_read_addr;

  // marks the stray responses below for the protocol checker
  logic                    b_injected;
  logic                    r_injected;

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    bid     = '0;
    bresp   = '0;
    arready = 1'b0;
    rvalid  = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
    b_injected = 1'b0;
    r_injected = 1'b0;
    foreach (outstanding_id[i]) outstanding_id[i] = 1'b0;
    r_current            = -1;
    r_gap_phase_now      = 0;
    ar_waiting           = 1'b0;
    ar_requested         = 0;
    read_first_worst     = 0;
    read_late            = 0;
    read_held_cycles     = 0;
    in_reset             = 1'b0;
    write_bursts         = 0;
    read_bursts          = 0;
    write_errors         = 0;
    read_errors          = 0;
    stray_b_sent         = 0;
    stray_r_sent         = 0;
    reordered            = 0;
    max_reads            = 0;
    last_activity        = 0;
    write_over_read      = 0;
    write_over_read_addr = 0;
    engine_reset         = 1'b0;
    guard_aw_pending     = 1'b0;
    guard_ar_pending     = 1'b0;
    guard_w_held         = 1'b0;
    w_waiting            = 1'b0;
    guard_w_owed         = 0;
    guard_bursts         = 0;
    guard_w_beats        = 0;
    guard_w_held_beats   = 0;
    guard_b_drained      = 0;
    guard_r_drained      = 0;
    guard_errors         = 0;
    guard_first_error    = "";
  end

  // ========================================================================
  // Memory access
  // ========================================================================

  function automatic logic [511:0] peek_beat(longint unsigned addr);
    longint unsigned index;
    index = addr >> 6;
    return memory.exists(index) ? memory[index] : '0;
  endfunction

  function automatic byte unsigned peek_byte(longint unsigned addr);
    logic [511:0] beat;
    beat = peek_beat(addr);
    return beat[8*int'(addr%64)+:8];
  endfunction

  function automatic void poke_beat(longint unsigned addr, logic [511:0] data, logic [63:0] strb);
    logic [511:0] beat;
    beat = peek_beat(addr);
    for (int i = 0; i < 64; i++) if (strb[i]) beat[8*i+:8] = data[8*i+:8];
    memory[addr>>6] = beat;
  endfunction

  function automatic bit covers(longint unsigned list[$], logic [39:0] addr, int unsigned beats);
    foreach (list[i]) begin
      if (list[i] >= longint'(addr) && list[i] < longint'(addr) + 64 * beats) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit covers_once(logic [39:0] addr, int unsigned beats);
    int hit;
    hit = -1;
    foreach (write_error_once[i])
      if (hit < 0 && write_error_once[i] >= longint'(addr) &&
          write_error_once[i] < longint'(addr) + 64 * beats)
        hit = i;
    if (hit < 0) return 1'b0;
    write_error_once.delete(hit);
    return 1'b1;
  endfunction

  function automatic bit listed(longint unsigned list[$], longint unsigned ordinal);
    foreach (list[i]) if (list[i] == ordinal) return 1'b1;
    return 1'b0;
  endfunction

  // A descriptor is a one-beat burst with full strobes and zero bytes from
  // byte 18 on, which random payload does not give
  function automatic bit descriptor_listed(logic [7:0] len, wbeat_t beat);
    longint unsigned key;
    if (write_error_packets.num() == 0 || len != 0 || beat.strb != '1) return 1'b0;
    if (beat.data[511:144] != '0) return 1'b0;
    key = (longint'(beat.data[135:128]) << 32) | longint'(beat.data[127:96]);
    return write_error_packets.exists(key);
  endfunction

  function automatic bit write_error_drawn(logic [39:0] addr);
    if (write_error_per_mille == 0) return 1'b0;
    if (longint'(addr) < write_error_low || longint'(addr) >= write_error_high) return 1'b0;
    if (write_error_ring_bytes != 0 &&
        write_error_quiet.exists((longint'(addr) - write_error_low) / write_error_ring_bytes))
      return 1'b0;
    return $urandom % 1000 < write_error_per_mille;
  endfunction

  function automatic bit stray_pending();
    foreach (b_queue[i]) if (b_queue[i].stray) return 1'b1;
    foreach (r_queue[i]) if (r_queue[i].stray) return 1'b1;
    return 1'b0;
  endfunction

  // An address inside a read burst from its AR handshake until its last
  // beat has been returned
  function automatic bit read_pending(logic [39:0] addr);
    foreach (r_queue[i]) begin
      if (r_queue[i].stray) continue;
      if (longint'(addr) >= longint'(r_queue[i].addr) &&
          longint'(addr) < longint'(r_queue[i].addr) + 64 * longint'(r_queue[i].beats))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Address of the W beat about to be queued, when its AW has been seen
  function automatic bit next_w_address(output logic [39:0] addr);
    int unsigned index;
    index = w_queue.size();
    foreach (aw_queue[i]) begin
      if (index <= int'(aw_queue[i].len)) begin
        addr = aw_queue[i].addr + 40'(64 * index);
        return 1'b1;
      end
      index -= int'(aw_queue[i].len) + 1;
    end
    addr = '0;
    return 1'b0;
  endfunction

  // A ring slot must never be written while a read of it is in flight.
  // The check runs at the W handshake when the address is known and again
  // when the burst completes, so a W beat ahead of its AW is caught too.
  function automatic void check_overwrite(logic [39:0] addr);
    if (!read_pending(addr)) return;
    if (write_over_read == 0) write_over_read_addr = longint'(addr);
    write_over_read++;
    tb_fail($sformatf(
            "DRAM write to 0x%0h while a read burst covering it is in flight, cycle %0d (%0d such beats, first at 0x%0h)",
            addr, cycle, write_over_read, write_over_read_addr));
  endfunction

  function automatic int unsigned pending_writes();
    return b_queue.size() + aw_queue.size();
  endfunction

  function automatic bit chance(int unsigned percent);
    return percent >= 100 || ($urandom % 100) < percent;
  endfunction

  function automatic bit read_beat_allowed();
    if (r_gap_period != 0) return !gap_cycle(cycle);
    return chance(r_valid_percent);
  endfunction

  function automatic bit gap_cycle(longint unsigned at);
    return at % 64'(r_gap_period) == 64'(r_gap_phase_random ? r_gap_phase_now : r_gap_phase);
  endfunction

  // A random pattern cannot be planned, so the first beat of a burst goes
  // out at its deadline whatever the pattern draws
  function automatic bit read_beat_forced();
    if (read_bound == 0 || read_order != ReadHoldOldest || r_current < 0) return 1'b0;
    if (r_gap_period != 0 && !r_gap_phase_random) return 1'b0;
    return r_queue[r_current].sent == 0 && !r_queue[r_current].stray &&
        cycle >= r_queue[r_current].deadline;
  endfunction

  function automatic bit ar_held();
    return ar_hold_period != 0 && cycle % 64'(ar_hold_period) < 64'(ar_hold_cycles);
  endfunction

  // ========================================================================
  // Reset
  // ========================================================================

  // Power-on reset clears the controller with the block
  function automatic void enter_reset();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    r_queue.delete();
    r_current        = -1;
    ar_waiting       = 1'b0;
    engine_reset     = 1'b0;
    guard_aw_pending = 1'b0;
    guard_ar_pending = 1'b0;
    guard_w_held     = 1'b0;
    w_waiting        = 1'b0;
    guard_w_owed     = 0;
  endfunction

  function automatic void guard_error(string text);
    if (guard_errors == 0) guard_first_error = $sformatf("%s at cycle %0d", text, cycle);
    guard_errors++;
  endfunction

  // The controller runs on through an engine reset. Everything presented
  // before it is owed by the port guard, so it is marked here and kept
  // away from the write and response logs. A W beat that waited without
  // WREADY at the edge before is held unchanged, and only the beats after
  // it carry zero strobes.
  function automatic void enter_engine_reset();
    int unsigned due;
    due = 0;
    foreach (aw_queue[i]) begin
      aw_queue[i].guard = 1'b1;
      due += int'(aw_queue[i].len) + 1;
      guard_bursts++;
    end
    foreach (w_queue[i]) w_queue[i].guard = 1'b1;
    foreach (b_queue[i]) b_queue[i].guard = 1'b1;
    foreach (r_queue[i]) if (!r_queue[i].stray) r_queue[i].guard = 1'b1;
    guard_aw_pending = awvalid;
    guard_ar_pending = arvalid;
    guard_w_held     = w_waiting;
    if (awvalid) begin
      due += int'(awlen) + 1;
      guard_bursts++;
    end
    guard_w_owed = due > w_queue.size() ? due - w_queue.size() : 0;
  endfunction

  // Nothing owed by the guard: every burst presented before the engine
  // reset has its beats, and every response and read beat has returned
  function automatic bit guard_done();
    if (guard_aw_pending || guard_ar_pending || guard_w_owed != 0) return 1'b0;
    foreach (aw_queue[i]) if (aw_queue[i].guard) return 1'b0;
    foreach (b_queue[i]) if (b_queue[i].guard) return 1'b0;
    foreach (r_queue[i]) if (r_queue[i].guard) return 1'b0;
    return 1'b1;
  endfunction

  // Responses that a faulty controller sends with nothing outstanding.
  // They go ahead of every queued response except one already presented.
  function automatic void inject_stray(int unsigned writes, int unsigned read_beats);
    for (int i = 0; i < int'(writes); i++) begin
      response_t response;
      response       = '{default: 0};
      response.stray = 1'b1;
      if (bvalid && b_queue.size() != 0) b_queue.insert(1, response);
      else b_queue.push_front(response);
    end
    if (read_beats != 0) begin
      read_t extra;
      extra            = '{default: 0};
      extra.error_beat = -1;
      extra.id         = 4'(5);
      extra.beats = read_beats;
      extra.stray = 1'b1;
      r_queue.push_front(extra);
      if (r_current >= 0) r_current++;
    end
  endfunction

  // ========================================================================
  // Write channels
  // ========================================================================

  task automatic complete_writes();
    while (aw_queue.size() != 0 && w_queue.size() >= int'(aw_queue[0].len) + 1) begin
      address_t  request;
      response_t response;
      bit        error;
      request = aw_queue.pop_front();
      error = !request.guard && (covers_once(request.addr, int'(request.len) + 1) ||
          listed(write_error_burst, request.ordinal) ||
          covers(write_error_addr, request.addr, int'(request.len) + 1) ||
          descriptor_listed(request.len, w_queue[0]) || write_error_drawn(request.addr));
      for (int b = 0; b <= int'(request.len); b++) begin
        wbeat_t          beat;
        axi_write_beat_t entry;
        beat             = w_queue.pop_front();
        entry.burst      = request.ordinal;
        entry.beat       = b;
        entry.burst_addr = request.addr;
        entry.addr       = request.addr + 40'(64 * b);
        entry.len        = request.len;
        entry.id         = request.id;
        entry.size       = request.size;
        entry.burst_type = request.burst;
        entry.cache      = request.cache;
        entry.prot       = request.prot;
        entry.data       = beat.data;
        entry.strb       = beat.strb;
        entry.last       = beat.last;
        entry.resp       = error ? RespSlvErr : RespOkay;
        entry.cycle      = cycle;
        check_overwrite(entry.addr);
        poke_beat(longint'(entry.addr), beat.data, beat.strb);
        if (request.guard) begin
          if (beat.last != (b == int'(request.len)))
            guard_error($sformatf("WLAST %0b on beat %0d of a %0d-beat burst finished in reset",
                                  beat.last, b, request.len + 1));
        end else begin
          if (beat.guard)
            guard_error($sformatf("beat of the burst at 0x%0h sent in reset", request.addr));
          write_log.push_back(entry);
        end
      end
      if (error) write_errors++;
      response.id      = request.id;
      response.resp    = error ? RespSlvErr : RespOkay;
      response.due     = cycle + 64'(write_latency);
      response.stray   = 1'b0;
      response.guard   = request.guard;
      response.ordinal = request.ordinal;
      b_queue.push_back(response);
    end
  endtask

  // ========================================================================
  // Read channels
  // ========================================================================

  function automatic int pick_read();
    int candidates[$];
    foreach (r_queue[i]) begin
      bit older_same_id;
      if (r_queue[i].due > cycle) continue;
      older_same_id = 1'b0;
      for (int j = 0; j < i; j++) if (r_queue[j].id == r_queue[i].id) older_same_id = 1'b1;
      if (!older_same_id) candidates.push_back(i);
    end
    if (read_order != ReadOldest) return pick_adverse(candidates);
    if (candidates.size() == 0) return -1;
    if (!reorder) return candidates[0];
    return candidates[$urandom%candidates.size()];
  endfunction

  // ========================================================================
  // Adverse read order
  // ========================================================================

  // First cycle from at with a beat allowed, for the fixed pattern only
  function automatic longint unsigned beat_start(longint unsigned at);
    if (r_gap_period != 0 && !r_gap_phase_random && gap_cycle(at)) return at + 1;
    return at;
  endfunction

  // Cycle after the last beat of a burst that starts at start. Random
  // patterns are taken at their worst.
  function automatic longint unsigned burst_end(longint unsigned start, int unsigned beats);
    longint unsigned at;
    int unsigned     left;
    int unsigned     cycles;
    if (r_gap_period != 0 && r_gap_phase_random) begin
      cycles = beats + (beats + 8) / 9 + 1;
      return start + 64'(cycles);
    end
    if (r_gap_period == 0) begin
      cycles = r_valid_percent >= 100 ? beats :
          (beats * 100 + r_valid_percent - 1) / r_valid_percent + 2;
      return start + 64'(cycles);
    end
    at   = start;
    left = beats;
    while (left != 0) begin
      if (!gap_cycle(at)) left--;
      at++;
    end
    return at;
  endfunction

  // Whether every outstanding burst still meets its deadline when the
  // burst first goes from start (none when negative) and the others
  // follow by deadline
  function automatic bit plan_fits(int first, longint unsigned start);
    int              order[$];
    longint unsigned at;
    longint unsigned begin_at;
    foreach (r_queue[i]) begin
      int position;
      if (r_queue[i].stray || i == first) continue;
      position = order.size();
      while (position > 0 && r_queue[order[position-1]].deadline > r_queue[i].deadline) position--;
      order.insert(position, i);
    end
    if (first >= 0) order.push_front(first);
    at = start;
    foreach (order[k]) begin
      begin_at = r_queue[order[k]].due > at ? r_queue[order[k]].due : at;
      begin_at = beat_start(begin_at);
      if (begin_at > r_queue[order[k]].deadline) return 1'b0;
      at = burst_end(begin_at, r_queue[order[k]].beats - r_queue[order[k]].sent);
    end
    return 1'b1;
  endfunction

  // Newest due burst. In ReadHoldOldest, the newest due burst that keeps
  // every deadline, else the due burst with the earliest deadline, and the
  // channel idles while the oldest burst is the only one that fits and can
  // still wait a cycle.
  function automatic int pick_adverse(int candidates[$]);
    int oldest;
    int earliest;
    foreach (candidates[k]) if (r_queue[candidates[k]].stray) return candidates[k];
    oldest = -1;
    foreach (r_queue[i])
      if (!r_queue[i].stray && (oldest < 0 || r_queue[i].deadline < r_queue[oldest].deadline))
        oldest = i;
    for (int k = candidates.size() - 1; k >= 0; k--) begin
      if (read_order == ReadHoldOldest && candidates[k] == oldest) continue;
      if (read_order == ReadNewest || read_bound == 0 || plan_fits(candidates[k], cycle))
        return candidates[k];
    end
    if (read_order == ReadHoldOldest && read_bound != 0 && oldest >= 0 && plan_fits(-1, cycle + 1))
    begin
      if (candidates.size() != 0) read_held_cycles++;
      return -1;
    end
    earliest = -1;
    foreach (candidates[k])
      if (earliest < 0 || r_queue[candidates[k]].deadline < r_queue[earliest].deadline)
        earliest = candidates[k];
    return earliest;
  endfunction

  task automatic drive_read_beat();
    read_t request;
    request = r_queue[r_current];
    rvalid <= 1'b1;
    rid    <= request.id;
    rdata  <= request.stray ? '0 : peek_beat(longint'(request.addr) + 64 * request.sent);
    rresp  <= request.error && (request.error_beat < 0 || request.error_beat == int'(request.sent)) ?
        RespSlvErr : RespOkay;
    rlast  <= (request.sent + 1 == request.beats);
    r_injected <= request.stray;
  endtask

  // ========================================================================
  // Clocked behaviour
  // ========================================================================

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        if (!in_reset) enter_reset();
        in_reset = 1'b1;
        engine_reset = 1'b0;
        awready <= 1'b0;
        wready  <= 1'b0;
        bvalid  <= 1'b0;
        arready <= 1'b0;
        rvalid  <= 1'b0;
        rlast   <= 1'b0;
        foreach (outstanding_id[i]) outstanding_id[i] = 1'b0;
      end else begin
        in_reset = 1'b0;
        if (!engine_rst_n && !engine_reset) enter_engine_reset();
        engine_reset = !engine_rst_n;
        if (arvalid && !ar_waiting) begin
          ar_waiting   = 1'b1;
          ar_requested = cycle;
        end

        // address and data handshakes
        if (awvalid && awready) begin
          address_t request;
          request.guard = guard_aw_pending;
          if (!engine_rst_n && !guard_aw_pending)
            guard_error($sformatf("new AW at 0x%0h in reset", awaddr));
          guard_aw_pending = 1'b0;
          request.addr    = awaddr;
          request.len     = awlen;
          request.id      = awid;
          request.size    = awsize;
          request.burst   = awburst;
          request.cache   = awcache;
          request.prot    = awprot;
          request.ordinal = write_bursts;
          write_bursts++;
          aw_queue.push_back(request);
          last_activity = cycle;
        end
        if (wvalid && wready) begin
          wbeat_t      beat;
          logic [39:0] beat_addr;
          if (next_w_address(beat_addr)) check_overwrite(beat_addr);
          beat.data  = wdata;
          beat.strb  = wstrb;
          beat.last  = wlast;
          beat.guard = guard_w_owed != 0;
          if (guard_w_owed != 0) begin
            guard_w_owed--;
            guard_w_beats++;
            if (guard_w_held) guard_w_held_beats++;
            else if (wstrb != '0) guard_error($sformatf("W beat in reset with WSTRB %h", wstrb));
            guard_w_held = 1'b0;
          end else if (!engine_rst_n) begin
            guard_error("W beat in reset beyond the bursts owed");
          end
          w_queue.push_back(beat);
          last_activity = cycle;
        end
        complete_writes();
        w_waiting = wvalid && !wready;

        // write response
        if (bvalid && bready) begin
          response_t done;
          done = b_queue.pop_front();
          if (done.stray) stray_b_sent++;
          else if (done.guard) guard_b_drained++;
          else response_log.push_back('{ordinal: done.ordinal, cycle: cycle});
          last_activity = cycle;
        end
        if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
          bvalid     <= 1'b1;
          bid        <= b_queue[0].id;
          bresp      <= b_queue[0].resp;
          b_injected <= b_queue[0].stray;
        end else begin
          bvalid <= 1'b0;
        end

        // read address
        if (arvalid && arready) begin
          read_t request;
          if (arlen > 8'd15) tb_fail($sformatf("ARLEN %0d at 0x%0h", arlen, araddr));
          if (arsize != 3'd6 || arburst != 2'b01 || arcache != 4'b0011 || arprot != 3'd0)
            tb_fail($sformatf(
                    "AR attributes size %0d burst %0d cache %0h prot %0h at 0x%0h",
                    arsize,
                    arburst,
                    arcache,
                    arprot,
                    araddr
                    ));
          if (araddr[5:0] != 0) tb_fail($sformatf("unaligned read at 0x%0h", araddr));
          if (int'(araddr[9:0]) + (int'(arlen) + 1) * 64 > BoundaryBytes)
            tb_fail($sformatf("read burst at 0x%0h of %0d beats crosses 1 KB", araddr, arlen + 1));
          if (outstanding_id[arid]) tb_fail($sformatf("second read outstanding on ARID %0d", arid));
          outstanding_id[arid] = 1'b1;
          request.id = arid;
          request.addr = araddr;
          request.beats = int'(arlen) + 1;
          request.sent = 0;
          request.due = cycle + 64'(read_latency) + 64'(read_latency_id[arid]);
          request.issued = cycle;
          if (read_latency_max > read_latency) begin
            int unsigned extra;
            if (read_latency_ends) extra = $urandom % 2 == 0 ? 0 : read_latency_max - read_latency;
            else extra = $urandom % (read_latency_max - read_latency + 1);
            request.due += 64'(extra);
          end
          request.requested = ar_requested;
          request.deadline  = read_bound == 0 ? '1 : ar_requested + 64'(read_bound) - 1;
          if (request.due > request.deadline) request.due = request.deadline;
          ar_waiting = 1'b0;
          request.ordinal = read_bursts;
          request.error = listed(read_error_burst, read_bursts) ||
              covers(read_error_addr, araddr, int'(arlen) + 1);
          foreach (read_error_once[i]) begin
            if (read_error_once[i] >= longint'(araddr) &&
                read_error_once[i] < longint'(araddr) + 64 * (longint'(arlen) + 1)) begin
              request.error = 1'b1;
              read_error_once.delete(i);
              break;
            end
          end
          request.error_beat = -1;
          if (!request.error && !guard_ar_pending && read_error_beat_per_mille != 0 &&
              $urandom % 1000 < read_error_beat_per_mille) begin
            request.error      = 1'b1;
            request.error_beat = int'($urandom % request.beats);
          end
          request.stray = 1'b0;
          request.guard = guard_ar_pending;
          if (!engine_rst_n && !guard_ar_pending)
            guard_error($sformatf("new AR at 0x%0h in reset", araddr));
          guard_ar_pending = 1'b0;
          if (request.error) begin
            read_errors++;
            read_error_log.push_back('{addr: araddr, len: arlen, cycle: cycle});
          end
          read_bursts++;
          r_queue.push_back(request);
          read_log.push_back('{addr: araddr, len: arlen, cycle: cycle});
          if (r_queue.size() > max_reads) max_reads = r_queue.size();
          last_activity = cycle;
        end

        // read data
        if (rvalid && rready) begin
          if (r_queue[r_current].sent == 0 && !r_queue[r_current].stray) begin
            int unsigned latency;
            latency = int'(cycle - r_queue[r_current].requested);
            if (latency > read_first_worst) read_first_worst = latency;
            if (read_bound != 0 && latency > read_bound) read_late++;
          end
          if (r_queue[r_current].stray) stray_r_sent++;
          else if (r_queue[r_current].guard) guard_r_drained++;
          r_queue[r_current].sent++;
          if (r_queue[r_current].sent == r_queue[r_current].beats) begin
            if (!r_queue[r_current].stray) begin
              outstanding_id[r_queue[r_current].id] = 1'b0;
              read_spans.push_back('{addr: r_queue[r_current].addr,
                                     issued: r_queue[r_current].issued, done: cycle});
            end
            r_queue.delete(r_current);
            r_current = -1;
          end
          last_activity = cycle;
        end
        if (r_gap_phase_random && r_gap_period != 0 && cycle % 64'(r_gap_period) == 0)
          r_gap_phase_now = $urandom % r_gap_period;
        if (r_current < 0) begin
          r_current = pick_read();
          if (r_current > 0) reordered++;
        end
        if (r_current >= 0 && (read_beat_allowed() || read_beat_forced())) drive_read_beat();
        else if (!(rvalid && !rready)) rvalid <= 1'b0;

        // ready pattern
        awready <= !stray_pending() && aw_queue.size() < 16 && chance(aw_ready_percent);
        wready  <= w_queue.size() < 64 && chance(w_ready_percent);
        arready <= !stray_pending() && chance(ar_ready_percent) && !ar_held();
      end
    end
  end

endmodule
