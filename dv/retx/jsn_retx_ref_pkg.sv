// ==========================================================================
// jsn_retx_ref_pkg.sv : reference model of the retransmit scheduler
// ==========================================================================

package jsn_retx_ref_pkg;

  import jsn_pkg::*;

  localparam int unsigned Window = 1024;
  localparam int unsigned Records = 12;

  typedef enum int {
    PktIdle,
    PktPending,
    PktRetx,
    PktClosed
  } pkt_state_e;

  typedef struct {
    pkt_state_e state;
    bit         departed;
    bit [31:0]  departure;
    bit         waiting;
    bit [4:0]   path;
  } packet_t;

  function automatic bit seq_before(bit [31:0] a, bit [31:0] b);
    bit [31:0] difference;
    difference = a - b;
    return difference[31];
  endfunction

  function automatic int unsigned header_length(bit ipv6, bit vlan);
    return (ipv6 ? 94 : 74) + (vlan ? 4 : 0);
  endfunction

  // ------------------------------------------------------------------------
  // One stream
  // ------------------------------------------------------------------------

  class stream_model;
    bit          [31:0] ack;
    bit          [31:0] base;
    bit          [31:0] next;
    packet_t            packets[bit      [31:0]];
    bit          [ 4:0] path_a;
    bit                 ipv6;
    bit                 vlan;
    int unsigned        segment;
    bit                 check_out;
    bit          [31:0] check_seq;
    bit          [ 4:0] check_path;
    int unsigned        check_bytes;
    // Pairs of ACK point and base the stream has held, oldest first
    bit          [63:0] history     [$];

    function new();
      segment = 128;
      reset(0);
    endfunction

    function void reset(bit [31:0] value);
      ack  = value;
      base = value;
      next = value;
      packets.delete();
      check_out = 0;
      history   = {{value, value}};
    endfunction

    function int unsigned max_frame();
      return segment * 64 + header_length(ipv6, vlan);
    endfunction

    function int unsigned header();
      return header_length(ipv6, vlan);
    endfunction

    function bit in_window(bit [31:0] seq);
      return ((seq - base) < Window) && seq_before(seq, next);
    endfunction

    function pkt_state_e state_of(bit [31:0] seq);
      if (!in_window(seq) || !packets.exists(seq)) return PktIdle;
      return packets[seq].state;
    endfunction

    function void set_state(bit [31:0] seq, pkt_state_e state);
      packet_t packet;
      packet = '{state: state, departed: 0, departure: 0, waiting: 0, path: 0};
      if (state == PktIdle) packets.delete(seq);
      else packets[seq] = packet;
    endfunction

    // Every sequence number the base passes returns to idle. The base then
    // walks past closed packets, which happens only here, so a packet that a
    // loss map closes at the base waits for the next move.
    function void move_base(bit [31:0] value);
      bit [31:0] seq;
      if (!seq_before(base, value)) return;
      if ((value - base) >= Window) packets.delete();
      else for (seq = base; seq != value; seq++) packets.delete(seq);
      base = value;
      while (state_of(
          base
      ) == PktClosed) begin
        packets.delete(base);
        base++;
      end
    endfunction

    function bit waiting();
      foreach (packets[seq]) if (packets[seq].waiting && in_window(seq)) return 1;
      return 0;
    endfunction

    function int unsigned retransmitted();
      int unsigned count;
      count = 0;
      foreach (packets[seq]) if (in_window(seq) && (packets[seq].state == PktRetx)) count++;
      return count;
    endfunction

    // Oldest pending packet in window order, -1 when there is none
    function longint oldest_pending();
      bit [31:0] seq;
      for (int offset = 0; offset < Window; offset++) begin
        seq = base + offset;
        if (state_of(seq) == PktPending) return longint'(seq);
      end
      return -1;
    endfunction

    function int unsigned pending_count();
      int unsigned count;
      count = 0;
      foreach (packets[seq]) if (in_window(seq) && (packets[seq].state == PktPending)) count++;
      return count;
    endfunction

    function void note_history();
      if (history[$] != {ack, base}) history.push_back({ack, base});
    endfunction
  endclass

  // ------------------------------------------------------------------------
  // Scheduler model
  // ------------------------------------------------------------------------

  class retx_model;
    stream_model streams       [];
    longint      ack_rejected;
    longint      retx_granted;
    longint      unrecoverable;
    longint      probes;

    function new(int unsigned count);
      streams = new[count];
      foreach (streams[index]) streams[index] = new();
      ack_rejected = 0;
      retx_granted = 0;
      unrecoverable = 0;
      probes = 0;
    endfunction

    function void reset_all();
      foreach (streams[index]) begin
        streams[index].reset(0);
        streams[index].segment = 128;
        streams[index].path_a = 0;
        streams[index].ipv6 = 0;
        streams[index].vlan = 0;
      end
    endfunction

    // Section 7.5 and 7.6 of the specification. A retransmission is re-armed
    // or closed only by a report of the path it was granted on.
    function void report(report_t value);
      stream_model stream;
      bit [31:0] seq;
      stream = streams[value.stream];
      if (seq_before(stream.next, value.ack_point)) begin
        ack_rejected++;
      end else if (seq_before(stream.ack, value.ack_point)) begin
        stream.ack = value.ack_point;
        if (seq_before(stream.base, stream.ack)) stream.move_base(stream.ack);
      end
      for (int bit_index = 0; bit_index < LossMapBits; bit_index++) begin
        seq = value.base + bit_index;
        if (!stream.in_window(seq)) continue;
        case (stream.state_of(
            seq
        ))
          PktIdle: if (value.loss_map[bit_index]) stream.set_state(seq, PktPending);
          PktRetx: begin
            if ((value.path == stream.packets[seq].path) && stream.packets[seq].departed &&
                echo_later(
                    value.echo_time, stream.packets[seq].departure
                )) begin
              stream.set_state(seq, value.loss_map[bit_index] ? PktPending : PktClosed);
            end
          end
          default: ;
        endcase
      end
      stream.note_history();
    endfunction

    static function bit echo_later(bit [31:0] echo, bit [31:0] departure);
      bit [31:0] difference;
      difference = echo - departure;
      return (difference != 0) && !difference[31];
    endfunction

    function void grant(int unsigned stream, bit [31:0] seq);
      streams[stream].next = seq + 1;
    endfunction

    // Section 7.7, answers of the buffer manager's check. Only a packet still
    // pending in the window takes its answer.
    function void answer(int unsigned stream_index, bit [31:0] seq, grant_status_e status,
                         bit probe);
      stream_model stream;
      stream = streams[stream_index];
      stream.check_out = 0;
      if (probe) begin
        if (status == GrantOk) probes++;
        return;
      end
      if (status == GrantOk) retx_granted++;
      if (stream.state_of(seq) != PktPending) return;
      case (status)
        GrantOk: begin
          stream.set_state(seq, PktRetx);
          stream.packets[seq].path = stream.check_path;
        end
        GrantBelowAck: stream.set_state(seq, PktIdle);
        GrantLeftRing: stream.packets[seq].waiting = 1;
        default: ;
      endcase
    endfunction

    function void depart(int unsigned stream, bit [31:0] seq, bit [31:0] time_low);
      if (streams[stream].state_of(seq) == PktRetx && !streams[stream].packets[seq].departed) begin
        streams[stream].packets[seq].departed  = 1;
        streams[stream].packets[seq].departure = time_low;
      end
    endfunction

    // An accepted event closes its packet, 0 when the packet was not waiting
    function bit close(int unsigned stream_index, bit [31:0] seq);
      stream_model stream;
      stream = streams[stream_index];
      unrecoverable++;
      if ((stream.state_of(seq) != PktPending) || !stream.packets[seq].waiting) return 0;
      stream.set_state(seq, PktClosed);
      if (seq == stream.base) stream.move_base(stream.base + 1);
      stream.note_history();
      return 1;
    endfunction
  endclass

endpackage
