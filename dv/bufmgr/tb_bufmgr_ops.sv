// ==========================================================================
// tb_bufmgr_ops.sv : operation logic across sequence and tick wrap
// ==========================================================================

module tb_bufmgr_ops;

  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;

  localparam int Checkpoints = 5;

  op_t                           op;
  pointers_t                     pointers;
  checkpoint_t [Checkpoints-1:0] checkpoint;
  ring_cfg_t                     ring;
  logic                          victim_in_flight;
  pointers_t                     pointers_next;
  checkpoint_t [Checkpoints-1:0] checkpoint_next;
  logic        [Checkpoints-1:0] checkpoint_write;
  op_result_t                    result;
  int unsigned                   errors;
  int unsigned                   checks;

  jsn_bufmgr_ops #(
      .NUM_CHECKPOINTS(Checkpoints)
  ) dut (
      .op_i              (op),
      .pointers_i        (pointers),
      .checkpoint_i      (checkpoint),
      .ring_i            (ring),
      .victim_in_flight_i(victim_in_flight),
      .grant_wait_i      (1'b0),
      .probe_hold_i      (1'b0),
      .parity_ok_i       (1'b0),
      .parity_seq_i      ('0),
      .pointers_o        (pointers_next),
      .checkpoint_o      (checkpoint_next),
      .checkpoint_write_o(checkpoint_write),
      .result_o          (result)
  );

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR: %s", message);
  endfunction

  // Sequence numbers as plain integers, so the reference needs no wrap
  function automatic longint unwrap(bit [31:0] value, longint near);
    longint candidate;
    candidate = (near & ~longint'(32'hFFFF_FFFF)) | longint'(value);
    if (candidate - near > 64'sh8000_0000) candidate -= 64'sh1_0000_0000;
    if (near - candidate > 64'sh8000_0000) candidate += 64'sh1_0000_0000;
    return candidate;
  endfunction

  // ========================================================================
  // Serial comparison
  // ========================================================================

  task automatic check_serial();
    bit [31:0] pairs[$];
    pairs = '{
        32'h0,
        32'h1,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'h8000_0001,
        32'hFFFF_FFFE,
        32'hFFFF_FFFF
    };
    for (int trial = 0; trial < 20000; trial++) begin
      bit     [31:0] a;
      bit     [31:0] b;
      longint        distance;
      bit            expected;
      a = (trial < 49) ? pairs[trial/7] : $urandom();
      b = (trial < 49) ?
          pairs[trial%7] : ((trial % 3 == 0) ? a + 32'($urandom_range(8)) - 4 : $urandom());
      distance = (longint'(b) - longint'(a)) % 64'sh1_0000_0000;
      if (distance < 0) distance += 64'sh1_0000_0000;
      expected = (distance >= 1) && (distance <= 64'sh8000_0000);
      checks++;
      if (serial_before(a, b) != expected)
        fail($sformatf("serial_before(%h, %h) = %0d", a, b, serial_before(a, b)));
      if (serial_after(b, a) != expected)
        fail($sformatf("serial_after(%h, %h) = %0d", b, a, serial_after(b, a)));
    end
  endtask

  // ========================================================================
  // Retransmit check and ACK point across the sequence wrap
  // ========================================================================

  task automatic check_retx(bit [31:0] next_seq, bit [31:0] ack_point, bit [31:0] send,
                            bit [31:0] retained);
    longint next_value;
    longint ack_value;
    pointers           = '0;
    pointers.next_seq  = next_seq;
    pointers.ack_point = ack_point;
    pointers.send      = send;
    pointers.tail      = send - retained;
    pointers.commit    = send + 2;
    pointers.head      = send + 3;
    next_value         = longint'(next_seq) + 64'sh1_0000_0000;
    ack_value          = unwrap(ack_point, next_value);
    for (int offset = -40; offset <= 6; offset++) begin
      longint               seq_value;
      grant_status_e        expected;
      bit            [31:0] expected_slot;
      seq_value     = next_value + longint'(offset);
      expected_slot = '0;
      op            = '0;
      op.op         = OpRetx;
      op.value      = 32'(seq_value);
      if (seq_value >= next_value || seq_value < ack_value) expected = GrantBelowAck;
      else if (next_value - seq_value <= longint'(retained)) begin
        expected      = GrantOk;
        expected_slot = send - 32'(next_value - seq_value);
      end else expected = GrantLeftRing;
      #1;
      checks++;
      if (result.status != expected || (expected == GrantOk && result.slot != expected_slot) ||
          result.read_valid != (expected == GrantOk))
        fail($sformatf(
             "retransmit of %h with next %h ack %h: %s slot %h, expected %s slot %h",
             op.value,
             next_seq,
             ack_point,
             result.status.name(),
             result.slot,
             expected.name(),
             expected_slot
             ));
    end
  endtask

  task automatic check_ack(bit [31:0] next_seq, bit [31:0] ack_point, bit [31:0] send,
                           bit [31:0] retained);
    longint next_value;
    longint ack_value;
    next_value = longint'(next_seq) + 64'sh1_0000_0000;
    ack_value  = unwrap(ack_point, next_value);
    for (int offset = -12; offset <= 4; offset++) begin
      longint        point_value;
      bit            taken;
      bit     [31:0] expected_tail;
      pointers           = '0;
      pointers.next_seq  = next_seq;
      pointers.ack_point = ack_point;
      pointers.send      = send;
      pointers.tail      = send - retained;
      pointers.commit    = send;
      pointers.head      = send;
      point_value        = next_value + longint'(offset);
      op                 = '0;
      op.op              = OpAck;
      op.value           = 32'(point_value);
      taken              = (point_value > ack_value) && (point_value <= next_value);
      expected_tail      = pointers.tail;
      if (taken && next_value - point_value < longint'(retained))
        expected_tail = send - 32'(next_value - point_value);
      #1;
      checks++;
      if (pointers_next.ack_point != (taken ? op.value : ack_point) ||
          pointers_next.tail != expected_tail)
        fail($sformatf(
             "ACK %h with next %h ack %h: ack %h tail %h, expected %0d tail %h",
             op.value,
             next_seq,
             ack_point,
             pointers_next.ack_point,
             pointers_next.tail,
             taken,
             expected_tail
             ));
    end
  endtask

  // ========================================================================
  // Release distance of a grant
  // ========================================================================

  task automatic check_grant_distance(bit [31:0] next_seq, bit [31:0] ack_point);
    bit [31:0] distance;
    pointers           = '0;
    pointers.next_seq  = next_seq;
    pointers.ack_point = ack_point;
    pointers.send      = 32'd40;
    pointers.tail      = 32'd40;
    pointers.commit    = 32'd41;
    pointers.head      = 32'd41;
    checkpoint         = '0;
    op                 = '0;
    op.op              = OpGrant;
    distance           = next_seq - ack_point;
    #1;
    checks++;
    if (result.status != GrantOk || result.seq != next_seq ||
        pointers_next.next_seq != next_seq + 1 || pointers_next.ack_point != ack_point)
      fail($sformatf(
           "grant with next %h ack %h (distance %h): %s seq %h",
           next_seq,
           ack_point,
           distance,
           result.status.name(),
           result.seq
           ));
  endtask

  // A grant for a path other than path A answers GrantStale and changes
  // nothing, also after a rewind and with checkpoints queued
  task automatic check_stale(bit [PathW-1:0] path_a, bit [PathW-1:0] path, bit rewound);
    pointers                  = '0;
    pointers.next_seq         = 32'h0000_0100;
    pointers.tail             = 32'd30;
    pointers.send             = 32'd40;
    pointers.commit           = 32'd43;
    pointers.head             = 32'd44;
    pointers.mode.path_a      = path_a;
    pointers.checkpoint_count = 3'd2;
    pointers.discard          = rewound ? DiscardW'(3) : '0;
    pointers.watch            = rewound;
    pointers.number           = 32'h0000_0200;
    checkpoint                = '0;
    checkpoint[0].send        = 32'd32;
    checkpoint[0].tick        = 32'd5;
    checkpoint[1].send        = 32'd36;
    checkpoint[1].tick        = 32'd9;
    ring                      = RingCfgReset;
    ring.slots_log2           = 5'd6;
    ring.retention            = RetentionW'(64);
    ring.quantum              = retention_quantum(RetentionW'(64));
    op                        = '0;
    op.op                     = OpGrant;
    op.path                   = path;
    op.now                    = 32'd1000;
    #1;
    checks++;
    if (result.status != GrantStale || result.read_valid || result.count_granted ||
        result.seq != '0 || result.slot != '0 || result.note_valid || result.event_valid)
      fail($sformatf("grant for path %0d with path A %0d: %s", path, path_a, result.status.name()));
    if (pointers_next != pointers || checkpoint_write != '0 || checkpoint_next != checkpoint)
      fail($sformatf("stale grant for path %0d changed the stream", path));
    op.path = path_a;
    #1;
    checks++;
    if (result.status != GrantOk || pointers_next.send == pointers.send)
      fail($sformatf("grant for path A %0d: %s", path_a, result.status.name()));
    ring = RingCfgReset;
  endtask

  // ========================================================================
  // Release by age across the tick wrap
  // ========================================================================

  // One stream is run with its table word fed back, granted at random and
  // scanned once in every visit interval. Every release must fall between
  // R and 1.25 R ticks after the packet's grant.
  task automatic check_age(int unsigned retention, int unsigned visit_ticks, int unsigned seed);
    pointers_t                     state;
    checkpoint_t [Checkpoints-1:0] queue;
    bit          [           31:0] now;
    bit          [           31:0] next_visit;
    bit          [           31:0] grant_tick [bit [31:0]];
    int unsigned                   released;
    int unsigned                   replaced;
    void'($urandom(seed));
    state        = '0;
    state.commit = 32'hFFFF_FFF0;
    state.head   = 32'hFFFF_FFF0;
    state.send   = 32'hFFFF_FFF0;
    state.tail   = 32'hFFFF_FFF0;
    queue        = '0;
    for (int entry = 0; entry < Checkpoints; entry++) queue[entry].send = state.send;
    ring            = RingCfgReset;
    ring.retention  = RetentionW'(retention);
    ring.quantum    = retention_quantum(RetentionW'(retention));
    ring.slots_log2 = 5'd16;
    now             = 32'hFFFF_FFFF - 32'(retention * 3);
    next_visit      = now + 32'($urandom_range(visit_ticks - 1));
    released        = 0;
    replaced        = 0;
    for (int step = 0; step < int'(retention) * 40; step++) begin
      int unsigned grants;
      int unsigned scan_at;
      bit          sending;
      sending = ((step / int'(retention)) % 3) != 2;
      grants  = sending ? $urandom_range(3) : 0;
      scan_at = $urandom_range(grants);
      for (int event_index = 0; event_index <= int'(grants); event_index++) begin
        bit scan;
        scan = (event_index == int'(scan_at));
        if (scan && now != next_visit) continue;
        op         = '0;
        op.op      = scan ? OpScan : OpGrant;
        op.now     = now;
        pointers   = state;
        checkpoint = queue;
        if (!scan) begin
          pointers.commit = state.send + 1;
          pointers.head   = state.send + 1;
        end
        #1;
        for (int entry = 0; entry < Checkpoints; entry++) begin
          if (checkpoint_next[entry] != queue[entry] && !checkpoint_write[entry])
            fail($sformatf("checkpoint %0d changed without its write flag", entry));
        end
        if (!scan) grant_tick[state.send] = now;
        if (scan && pointers_next.tail != state.tail) begin
          for (bit [31:0] slot = state.tail; slot != pointers_next.tail; slot++) begin
            bit [31:0] age;
            age = now - grant_tick[slot];
            checks++;
            if (age < retention || age > retention + retention / 4)
              fail($sformatf(
                   "R %0d visits every %0d ticks: slot %h released after %0d ticks",
                   retention,
                   visit_ticks,
                   slot,
                   age
                   ));
            grant_tick.delete(slot);
            released++;
          end
        end
        if (!scan && state.checkpoint_count == 3'(Checkpoints) && pointers_next.checkpoint_count ==
            3'(Checkpoints) && checkpoint_next != queue)
          replaced++;
        state = pointers_next;
        queue = checkpoint_next;
        if (scan) next_visit = now + 32'($urandom_range(1, visit_ticks));
      end

      // Nothing may stay retained past 1.25 R
      if (state.tail != state.send && grant_tick.exists(
              state.tail
          ) && now - grant_tick[state.tail] > retention + retention / 4) begin
        fail($sformatf(
             "R %0d: slot %h retained for %0d ticks",
             retention,
             state.tail,
             now - grant_tick[state.tail]
             ));
        break;
      end
      now++;
    end
    if (released == 0) fail($sformatf("R %0d: nothing released", retention));
    if (replaced != 0)
      fail($sformatf("R %0d: checkpoint queue overflowed %0d times", retention, replaced));
  endtask

  // ========================================================================
  // Spacing of the checkpoints
  // ========================================================================

  // For every R from 16 up, with scan visits at most floor(R/64) + 1 ticks
  // apart, the latest release R + Q + D - 1 stays within 1.25 R and a push
  // finds at most four live checkpoints
  task automatic check_spacing();
    for (int unsigned retention = 16; retention < (1 << RetentionW); retention++) begin
      int unsigned quantum;
      int unsigned visits;
      quantum = 32'(retention_quantum(RetentionW'(retention)));
      visits  = retention / 64 + 1;
      if (quantum + visits - 1 > retention / 4 || (retention + visits - 1) / quantum > 4) begin
        fail($sformatf("R %0d: quantum %0d does not meet the bound", retention, quantum));
        break;
      end
    end
    checks++;
  endtask

  initial begin
    errors           = 0;
    checks           = 0;
    victim_in_flight = 1'b0;
    ring             = RingCfgReset;
    op               = '0;
    pointers         = '0;
    checkpoint       = '0;

    check_serial();
    check_spacing();

    check_retx(32'h0000_0003, 32'hFFFF_FFF9, 32'h0000_0010, 32'd8);
    check_retx(32'h0000_0003, 32'hFFFF_FFE0, 32'hFFFF_FFFA, 32'd20);
    check_retx(32'h8000_0002, 32'h7FFF_FFF0, 32'h1234_0000, 32'd5);
    check_retx(32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'd0);
    check_retx(32'h0001_0010, 32'hFFFF_FFFF, 32'h0000_0400, 32'd30);
    check_ack(32'h0000_0005, 32'hFFFF_FFF0, 32'd100, 32'd20);
    check_ack(32'h0000_0002, 32'hFFFF_FFFE, 32'hFFFF_FFFF, 32'd3);
    check_ack(32'h8000_0000, 32'h7FFF_FFF8, 32'd10, 32'd10);
    check_grant_distance(32'h0000_0005, 32'hFFFF_FFF0);
    check_grant_distance(32'h0000_FFFE, 32'hFFFF_FFFF);
    check_grant_distance(32'h0001_0000, 32'h0000_0001);
    check_grant_distance(32'h0001_0000, 32'h0000_0000);
    check_grant_distance(32'h8000_0000, 32'h0000_0000);
    check_stale(5'd0, 5'd1, 1'b0);
    check_stale(5'd3, 5'd0, 1'b1);
    check_stale(5'd31, 5'd30, 1'b1);

    check_age(16, 1, 1);
    check_age(17, 1, 2);
    check_age(19, 1, 3);
    check_age(35, 1, 4);
    check_age(64, 2, 5);
    check_age(100, 2, 6);
    check_age(257, 5, 7);
    check_age(1000, 16, 8);

    $display("%0d checks", checks);
    if (errors == 0) $display("PASS bufmgr_ops");
    else $display("FAIL bufmgr_ops: %0d errors", errors);
    $finish;
  end

endmodule
