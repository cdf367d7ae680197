// ==========================================================================
// jsn_bufmgr_group.sv : parity groups and parity context binding
// ==========================================================================

module jsn_bufmgr_group
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS   = 128,
    parameter  int unsigned NUM_PORTS     = 2,
    parameter  int unsigned NUM_PATHS     = 32,
    parameter  int unsigned NUM_CONTEXTS  = 32,
    parameter  type         group_close_t = jsn_pkg::group_close_t,
    parameter  type         parity_done_t = jsn_pkg::parity_done_t,
    parameter  type         depart_t      = jsn_pkg::depart_t,
    localparam int unsigned IndexW        = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 tick_i,
    input  logic          [           TickW-1:0] ticks_i,
    input  logic                                 cfg_wr_valid_i,
    input  cfg_write_t                           cfg_wr_i,
    input  logic          [NUM_PATHS-1:0][PortW-1:0] path_port_i,
    // Mode commit in its issue cycle
    input  logic                                 mode_take_i,
    input  mode_commit_t                         mode_commit_i,
    output logic                                 mode_refused_o,
    // Pipeline stages 0 to 2
    input  logic                                 s0_valid_i,
    input  op_e                                  s0_op_i,
    input  logic          [          IndexW-1:0] s0_stream_i,
    input  logic                                 s1_valid_i,
    input  op_e                                  s1_op_i,
    input  logic                                 s2_valid_i,
    // Only the operation, stream, slots and tick are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                                  s2_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Template, overflow and IP fields are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mode_t                                s2_mode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  grant_status_e                        s2_status_i,
    input  logic          [            SeqW-1:0] s2_seq_i,
    output logic                                 grant_wait_o,
    output logic                                 parity_ok_o,
    output logic          [            SeqW-1:0] parity_seq_o,
    output member_t                              s3_member_o,
    // Timeout close request to the arbiter
    output logic                                 close_valid_o,
    output logic          [         StreamW-1:0] close_stream_o,
    output logic          [       PathSlots-1:0] close_mask_o,
    input  logic                                 close_take_i,
    // Closes, parity frames done, departures
    output logic                                 group_close_valid_o,
    output group_close_t                         group_close_o,
    input  logic          [       NUM_PORTS-1:0] parity_done_valid_i,
    input  parity_done_t                         parity_done_i        [NUM_PORTS],
    input  logic          [       NUM_PORTS-1:0] depart_valid_i,
    // Port, kind, path, sequence number and time are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  depart_t                              depart_i             [NUM_PORTS],
    /* verilator lint_on UNUSEDSIGNAL */
    // A group of the stream is open or waits for its parity frames
    output logic          [     NUM_STREAMS-1:0] held_o,
    // Walk, binding or close pulse that moves at the next edge
    output logic                                 busy_o
);

  localparam int unsigned Streams = NUM_STREAMS;
  localparam int unsigned Ports = NUM_PORTS;
  localparam int unsigned Contexts = NUM_CONTEXTS;
  localparam int unsigned GroupWordW = $bits(group_word_t);
  localparam int unsigned TimeoutW = 24;
  localparam int unsigned PathIndexW = (NUM_PATHS > 1) ? $clog2(NUM_PATHS) : 1;

  if (Contexts > (1 << CtxW)) begin : g_contexts_range
    $error("jsn_bufmgr_group: %0d contexts do not fit the context field", Contexts);
  end

  // ========================================================================
  // Declarations
  // ========================================================================

  // Per-slot state in flops
  logic         [    Streams-1:0][PathSlots-1:0] open_q;
  logic         [    Streams-1:0][PathSlots-1:0] wait_q;
  logic         [   MembersW-1:0]                outstanding_q       [Streams][PathSlots];
  logic         [    Streams-1:0]                written_q;
  logic         [ TimeoutW-1:0]                  timeout_q;

  // Context binding
  logic         [  PathSlots-1:0][    PortW-1:0] commit_port;
  logic                                          mode_ctx_owned;

  // Stage 1 and 2
  logic                                          group_read_en;
  group_word_t                                   group_read;
  logic                                          s1_written_q;
  group_word_t                                   s2_word_q;
  logic                                          s2_written_q;
  logic         [     IndexW-1:0]                s2_stream;
  logic                                          s2_slot;
  logic         [  PathSlots-1:0]                s2_open;
  logic         [  PathSlots-1:0]                s2_wait;
  logic         [       CtxW-1:0]                mode_ctx;
  logic         [      PathW-1:0]                mode_path;
  logic         [      PortW-1:0]                mode_port;
  logic                                          mode_ctx_busy;
  logic                                          member_grant;
  logic                                          opening;
  logic         [     GroupW-1:0]                number_new;
  logic         [GroupIndexW-1:0]                member_index;
  group_word_t                                   word_next;
  logic         [  PathSlots-1:0]                close_now;
  logic         [  PathSlots-1:0]                open_next;
  member_t                                       member;
  group_close_t                                  close_record        [PathSlots];

  // Stage 3
  logic                                          s3_valid_q;
  logic         [     IndexW-1:0]                s3_stream_q;
  group_word_t                                   s3_word_q;
  group_word_t                                   s3_mask_q;
  logic                                          s3_write_q;
  logic         [  PathSlots-1:0]                s3_close_q;
  logic                                          s3_open_write_q;
  logic         [  PathSlots-1:0]                s3_open_q;
  logic                                          s3_member_q;
  logic                                          s3_member_slot_q;
  logic                                          s3_busy_set_q;
  logic         [      PortW-1:0]                s3_busy_port_q;
  logic         [       CtxW-1:0]                s3_busy_ctx_q;
  logic         [      TickW-1:0]                s3_tick_q;
  group_close_t                                  s3_close_record_q   [PathSlots];
  logic                                          spill_valid_q;
  group_close_t                                  spill_q;

  // Timeout walk
  logic         [    Streams-1:0][PathSlots-1:0] quiet;
  logic                                          group_open;
  logic                                          member_departed;
  logic                                          tick_write;
  logic         [  PathSlots-1:0]                touch_slots;
  logic                                          walk_read;
  logic                                          walk_busy;
  logic                                          binding_ending;

  function automatic logic group_op(input op_e op);
    return (op == OpGrant) || (op == OpParity) || (op == OpMode) || (op == OpClose);
  endfunction

  // Paths and contexts beyond the configured numbers are refused by the
  // register unit, so they map to port 0 and to no binding here
  function automatic logic [PortW-1:0] port_of(input logic [PathW-1:0] path);
    return (32'(path) < NUM_PATHS) ? path_port_i[PathIndexW'(path)] : '0;
  endfunction

  // ========================================================================
  // Configuration snoop
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= '0;
    end else if (cfg_wr_valid_i && (cfg_wr_i.addr == RegGroupTimeout)) begin
      timeout_q <= cfg_wr_i.data[TimeoutW-1:0];
    end
  end

  // ========================================================================
  // Context binding
  // ========================================================================

  assign commit_port[0] = port_of(mode_commit_i.mode.path_a);
  assign commit_port[1] = port_of(mode_commit_i.mode.path_b);

  jsn_bufmgr_bind #(
      .NUM_PORTS    (Ports),
      .NUM_CONTEXTS (Contexts),
      .parity_done_t(parity_done_t)
  ) u_bind (
      .clk                (clk),
      .rst_n              (rst_n),
      .mode_take_i        (mode_take_i),
      .mode_commit_i      (mode_commit_i),
      .commit_port_i      (commit_port),
      .mode_refused_o     (mode_refused_o),
      .open_i             (s3_valid_q && s3_busy_set_q),
      .open_port_i        (s3_busy_port_q),
      .open_ctx_i         (s3_busy_ctx_q),
      .parity_done_valid_i(parity_done_valid_i),
      .parity_done_i      (parity_done_i),
      .query_port_i       (mode_port),
      .query_ctx_i        (mode_ctx),
      .query_stream_i     (s2_op_i.stream),
      .query_busy_o       (mode_ctx_busy),
      .query_owned_o      (mode_ctx_owned),
      .ending_o           (binding_ending)
  );

  // ========================================================================
  // Group RAM
  // ========================================================================

  assign group_read_en = s0_valid_i && group_op(s0_op_i);

  jsn_ram_1r1w #(
      .WIDTH(GroupWordW),
      .DEPTH(Streams)
  ) u_group_ram (
      .clk    (clk),
      .wr_en  (s3_valid_q && s3_write_q),
      .wr_addr(s3_stream_q),
      .wr_mask(s3_mask_q),
      .wr_data(s3_word_q),
      .rd_en  (group_read_en),
      .rd_addr(s0_stream_i),
      .rd_data(group_read)
  );

  // A stream never written since reset reads as zero, last number 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (s3_valid_q && s3_write_q) begin
      written_q[s3_stream_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_read_en) s1_written_q <= written_q[s0_stream_i];
    if (s1_valid_i && group_op(s1_op_i)) begin
      s2_word_q    <= s1_written_q ? group_read : '0;
      s2_written_q <= s1_written_q;
    end
  end

  // ========================================================================
  // Stage 2: membership, parity frames and closes
  // ========================================================================

  assign s2_stream = s2_op_i.stream[IndexW-1:0];
  assign s2_slot = s2_op_i.path_slot;
  assign s2_open = open_q[s2_stream];
  assign s2_wait = wait_q[s2_stream];

  assign mode_ctx = s2_slot ? s2_mode_i.ctx_b : s2_mode_i.ctx_a;
  assign mode_path = s2_slot ? s2_mode_i.path_b : s2_mode_i.path_a;
  assign mode_port = port_of(mode_path);

  // A slot with no open group also waits while the other slot's closed
  // group still holds the context, which a commit can hand from one slot
  // to the other
  assign grant_wait_o = s2_valid_i && (s2_op_i.op == OpGrant) &&
      (s2_wait[s2_slot] || ((s2_mode_i.r != '0) && !s2_open[s2_slot] && mode_ctx_busy));

  assign parity_ok_o = s2_valid_i && (s2_op_i.op == OpParity) && s2_wait[s2_slot] &&
      (s2_word_q.slot[s2_slot].owed != '0);
  assign parity_seq_o = s2_word_q.slot[s2_slot].first_seq;

  // Groups form only with k and r both above zero
  assign member_grant = s2_valid_i && (s2_op_i.op == OpGrant) && (s2_status_i == GrantOk) &&
      (s2_mode_i.r != '0) && (s2_mode_i.k != '0);
  assign opening = member_grant && !s2_open[s2_slot];
  assign number_new = (s2_word_q.last_number == '1) ? GroupW'(1) : s2_word_q.last_number + 1'b1;

  always_comb begin
    word_next    = s2_word_q;
    close_now    = '0;
    open_next    = s2_open;
    member       = '0;
    member_index = s2_word_q.slot[s2_slot].members;

    unique case (s2_op_i.op)
      OpGrant: begin
        member.slot = s2_slot;
        member.path = mode_path;
        if (opening) begin
          word_next.last_number = number_new;
          word_next.slot[s2_slot] = '{
              number: number_new,
              members: '0,
              first_seq: s2_seq_i,
              k: s2_mode_i.k,
              r: s2_mode_i.r,
              ctx: mode_ctx,
              path: mode_path,
              owed: '0
          };
          member_index = '0;
        end
        if (member_grant) begin
          member.number = word_next.slot[s2_slot].number;
          member.index  = member_index;
          member.last   = member_index == GroupIndexW'(word_next.slot[s2_slot].k - 1'b1);
          member.k      = word_next.slot[s2_slot].k;
          member.r      = word_next.slot[s2_slot].r;
          member.ctx    = word_next.slot[s2_slot].ctx;
          word_next.slot[s2_slot].members = member_index + 1'b1;
          open_next[s2_slot] = !member.last;
          if (member.last) begin
            close_now[s2_slot] = 1'b1;
            word_next.slot[s2_slot].owed = word_next.slot[s2_slot].r;
          end
        end
      end

      OpParity: begin
        if (parity_ok_o) begin
          member.number = s2_word_q.slot[s2_slot].number;
          member.index = GroupIndexW'(s2_word_q.slot[s2_slot].k) +
              GroupIndexW'(s2_word_q.slot[s2_slot].r - s2_word_q.slot[s2_slot].owed);
          member.last = s2_word_q.slot[s2_slot].owed == RW'(1);
          member.slot = s2_slot;
          member.k = s2_word_q.slot[s2_slot].k;
          member.r = s2_word_q.slot[s2_slot].r;
          member.ctx = s2_word_q.slot[s2_slot].ctx;
          member.sent = s2_word_q.slot[s2_slot].members;
          member.path = s2_word_q.slot[s2_slot].path;
          word_next.slot[s2_slot].owed = s2_word_q.slot[s2_slot].owed - 1'b1;
        end
      end

      // A taken commit closes both slots short, a timeout close the slots
      // of its request that are still open
      OpMode, OpClose: begin
        for (int slot = 0; slot < PathSlots; slot++) begin
          if (s2_open[slot] && ((s2_op_i.op == OpMode) ||
                                (s2_op_i.close_mask[slot] && (timeout_q != '0)))) begin
            close_now[slot] = 1'b1;
            open_next[slot] = 1'b0;
            word_next.slot[slot].owed = s2_word_q.slot[slot].r;
          end
        end
      end

      default: begin
      end
    endcase
  end

  always_comb begin
    for (int slot = 0; slot < PathSlots; slot++) begin
      close_record[slot].stream = s2_op_i.stream;
      close_record[slot].slot   = 1'(slot);
      close_record[slot].path   = word_next.slot[slot].path;
      close_record[slot].count  = word_next.slot[slot].r;
    end
  end

  // ========================================================================
  // Stage 3: group RAM write, slot flops and close pulses
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_i && group_op(s2_op_i.op);
    end
  end

  // Only the bits that change are written, except in the first write of a
  // stream, which stores the whole word
  always_ff @(posedge clk) begin
    if (s2_valid_i && group_op(s2_op_i.op)) begin
      s3_stream_q      <= s2_stream;
      s3_word_q        <= word_next;
      s3_mask_q        <= s2_written_q ? (word_next ^ s2_word_q) : '1;
      s3_write_q       <= word_next != s2_word_q;
      s3_close_q       <= close_now;
      s3_open_write_q  <= open_next != s2_open;
      s3_open_q        <= open_next;
      s3_member_q      <= member_grant;
      s3_member_slot_q <= s2_slot;
      s3_busy_set_q    <= opening;
      s3_busy_port_q   <= mode_port;
      s3_busy_ctx_q    <= mode_ctx;
      s3_tick_q        <= s2_op_i.now;
      s3_member_o      <= member;
      for (int slot = 0; slot < PathSlots; slot++) begin
        s3_close_record_q[slot] <= close_record[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      wait_q <= '0;
    end else begin
      if (s3_valid_q && s3_open_write_q) open_q[s3_stream_q] <= s3_open_q;
      for (int stream = 0; stream < Streams; stream++) begin
        for (int slot = 0; slot < PathSlots; slot++) begin
          logic done;
          done = 1'b0;
          for (int port = 0; port < Ports; port++) begin
            if (parity_done_valid_i[port] && (32'(parity_done_i[port].stream) == stream) &&
                (32'(parity_done_i[port].slot) == slot)) begin
              done = 1'b1;
            end
          end
          if (s3_valid_q && s3_close_q[slot] && (32'(s3_stream_q) == stream)) begin
            wait_q[stream][slot] <= 1'b1;
          end else if (done) begin
            wait_q[stream][slot] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      held_o[stream] = (open_q[stream] != '0) || (wait_q[stream] != '0);
    end
  end

  // Members granted and not yet departed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < Streams; stream++) begin
        for (int slot = 0; slot < PathSlots; slot++) outstanding_q[stream][slot] <= '0;
      end
    end else begin
      for (int stream = 0; stream < Streams; stream++) begin
        for (int slot = 0; slot < PathSlots; slot++) begin
          logic                increment;
          logic [MembersW-1:0] departed;
          increment = s3_valid_q && s3_member_q && (32'(s3_stream_q) == stream) &&
              (32'(s3_member_slot_q) == slot);
          departed = '0;
          for (int port = 0; port < Ports; port++) begin
            if (depart_valid_i[port] && depart_i[port].in_group &&
                (32'(depart_i[port].stream) == stream) && (32'(depart_i[port].slot) == slot)) begin
              departed = departed + 1'b1;
            end
          end
          if (increment || (departed != '0)) begin
            outstanding_q[stream][slot] <= outstanding_q[stream][slot] + MembersW'(increment) -
                departed;
          end
        end
      end
    end
  end

  // A commit or timeout close of both slots sends slot B one cycle later.
  // The arbiter issues nothing after such an operation, so that cycle has
  // no close of its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_close_valid_o <= 1'b0;
      spill_valid_q       <= 1'b0;
    end else begin
      group_close_valid_o <= (s3_valid_q && (s3_close_q != '0)) || spill_valid_q;
      spill_valid_q       <= s3_valid_q && (s3_close_q == '1);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q && (s3_close_q != '0)) begin
      group_close_o <= s3_close_q[0] ? s3_close_record_q[0] : s3_close_record_q[1];
    end else if (spill_valid_q) begin
      group_close_o <= spill_q;
    end
    if (s3_valid_q && (s3_close_q == '1)) spill_q <= s3_close_record_q[1];
  end

  // ========================================================================
  // Timeout walk
  // ========================================================================

  always_comb begin
    group_open = 1'b0;
    for (int stream = 0; stream < Streams; stream++) begin
      if (open_q[stream] != '0) group_open = 1'b1;
      for (int slot = 0; slot < PathSlots; slot++) begin
        quiet[stream][slot] = open_q[stream][slot] && (outstanding_q[stream][slot] == '0);
      end
    end
    member_departed = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      if (depart_valid_i[port] && depart_i[port].in_group) member_departed = 1'b1;
    end
  end

  assign tick_write  = s3_valid_q && s3_member_q;
  assign touch_slots = s3_close_q | (s3_member_q ? (PathSlots'(1) << s3_member_slot_q) : '0);

  jsn_bufmgr_walk #(
      .NUM_STREAMS(Streams),
      .TimeoutW   (TimeoutW)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .tick_i           (tick_i),
      .ticks_i          (ticks_i),
      .timeout_i        (timeout_q),
      .timeout_write_i  (cfg_wr_valid_i && (cfg_wr_i.addr == RegGroupTimeout)),
      .quiet_i          (quiet),
      .group_open_i     (group_open),
      .member_departed_i(member_departed),
      .member_i         (tick_write),
      .member_stream_i  (s3_stream_q),
      .member_slot_i    (s3_member_slot_q),
      .member_tick_i    (s3_tick_q),
      .touch_valid_i    (s3_valid_q),
      .touch_stream_i   (s3_stream_q),
      .touch_slots_i    (touch_slots),
      .close_valid_o    (close_valid_o),
      .close_stream_o   (close_stream_o),
      .close_mask_o     (close_mask_o),
      .close_take_i     (close_take_i),
      .read_o           (walk_read),
      .busy_o           (walk_busy)
  );

  // ========================================================================
  // Activity
  // ========================================================================

  assign busy_o = walk_busy || binding_ending || s3_valid_q || group_close_valid_o ||
      spill_valid_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_one_close_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(spill_valid_q && s3_valid_q &&
                                                         (s3_close_q != '0)))
  else $error("jsn_bufmgr_group: two group closes in one cycle");

  a_close_count :
  assert property (@(posedge clk) disable iff (!rst_n) group_close_valid_o |-> group_close_o.count != '0)
  else $error("jsn_bufmgr_group: close of stream %0d with no parity frames", group_close_o.stream);

  a_no_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid_i && (s2_op_i.op == OpGrant) && (s2_status_i == GrantOk) |->
                   !s2_wait[s2_slot])
  else $error("jsn_bufmgr_group: stream %0d slot %0d granted while waiting", s2_stream, s2_slot);

  a_close_open_group :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid_q |-> (s3_close_q & wait_q[s3_stream_q]) == '0)
  else $error("jsn_bufmgr_group: stream %0d closed a slot that waits", s3_stream_q);

  a_member_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   opening |-> mode_ctx_owned && !mode_ctx_busy)
  else $error("jsn_bufmgr_group: stream %0d opened a group on a context it does not own",
              s2_stream);

  for (genvar port = 0; port < Ports; port++) begin : g_done_check
    a_parity_done_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
                     parity_done_valid_i[port] |->
                     wait_q[parity_done_i[port].stream[IndexW-1:0]][parity_done_i[port].slot])
    else $error("jsn_bufmgr_group: parity done on port %0d for a slot that does not wait", port);
  end

  // Departures never outnumber the members granted
  logic outstanding_underflow;

  always_comb begin
    outstanding_underflow = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      if (depart_valid_i[port] && depart_i[port].in_group &&
          (outstanding_q[depart_i[port].stream[IndexW-1:0]][depart_i[port].slot] == '0) &&
          !(s3_valid_q && s3_member_q && (s3_stream_q == depart_i[port].stream[IndexW-1:0]) &&
            (s3_member_slot_q == depart_i[port].slot))) begin
        outstanding_underflow = 1'b1;
      end
    end
  end

  a_departures_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !outstanding_underflow)
  else $error("jsn_bufmgr_group: departure of a group member that was not granted");

  a_close_request_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   close_valid_o |-> (close_mask_o & ~open_q[close_stream_o[IndexW-1:0]]) == '0)
  else $error("jsn_bufmgr_group: timeout close request for a slot without an open group");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
