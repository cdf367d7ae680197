// ==========================================================================
// jsn_dram_rd.sv : DRAM read engine with per-port egress buffers
// ==========================================================================

module jsn_dram_rd
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      frame_req_t   = jsn_pkg::frame_req_t,
    parameter type      frame_desc_t  = jsn_pkg::frame_desc_t,
    parameter type      egress_beat_t = jsn_pkg::egress_beat_t,
    parameter type      desc_info_t   = jsn_pkg::desc_info_t,
    parameter type      read_done_t   = jsn_pkg::read_done_t
) (
    input logic clk,
    input logic rst_n,

    // Segment bound of every stream, from the buffer manager
    input logic [SegUnitsW-1:0] seg_bound_i[Cfg.num_streams],

    input logic       read_req_valid_i,
    input frame_req_t read_req_i,

    output logic       ar_valid_o,
    input  logic       ar_ready_i,
    output axi_addr_t  ar_o,
    input  logic       r_valid_i,
    output logic       r_ready_o,
    input  axi_rdata_t r_i,

    output logic       read_done_valid_o,
    output read_done_t read_done_o,
    output logic       desc_valid_o,
    output desc_info_t desc_o,

    output logic         [Cfg.num_ports-1:0] data_fd_valid_o,
    input  logic         [Cfg.num_ports-1:0] data_fd_ready_i,
    output frame_desc_t                      data_fd_o        [Cfg.num_ports],
    output logic         [Cfg.num_ports-1:0] data_beat_valid_o,
    input  logic         [Cfg.num_ports-1:0] data_beat_ready_i,
    output egress_beat_t                     data_beat_o      [Cfg.num_ports],
    output logic         [Cfg.num_ports-1:0] retx_fd_valid_o,
    input  logic         [Cfg.num_ports-1:0] retx_fd_ready_i,
    output frame_desc_t                      retx_fd_o        [Cfg.num_ports],
    output logic         [Cfg.num_ports-1:0] retx_beat_valid_o,
    input  logic         [Cfg.num_ports-1:0] retx_beat_ready_i,
    output egress_beat_t                     retx_beat_o      [Cfg.num_ports],

    output count_pulse_t count_o,
    output logic active_o
);

  // Buffer b serves port b/2, data when b is even and retransmissions when odd
  localparam int unsigned Buffers = 2 * Cfg.num_ports;
  localparam int unsigned BufferW = $clog2(Buffers);
  localparam int unsigned DataFrames = 8;
  localparam int unsigned RetxFrames = 4;
  localparam int unsigned FrameW = 3;
  localparam int unsigned RetxLead = 32;
  localparam int unsigned StartMargin = 24;
  localparam int unsigned StreamMargin = 32;
  localparam int unsigned EarlyFloor = 24;
  localparam int unsigned EarlySlack = 6;
  localparam int unsigned EarlyReturn = 25;
  localparam int unsigned EarlyNextBurst = 2 * MaxBurstBeats;
  localparam int unsigned SerialW = 4;
  localparam int unsigned Ids = Cfg.num_read_ids;
  localparam int unsigned IdSlots = 1 << AxiIdW;
  localparam int unsigned IndexW = $clog2(MaxPayload / BeatBytes + 1);
  localparam int unsigned BurstW = $clog2(MaxBurstBeats + 1);
  localparam int unsigned PageLsb = $clog2(BeatBytes);
  localparam int unsigned PageMsb = $clog2(BurstBoundary) - 1;
  localparam int unsigned BoundaryBeats = BurstBoundary / BeatBytes;
  localparam int unsigned StreamIdxW = (Cfg.num_streams > 1) ? $clog2(Cfg.num_streams) : 1;

  logic [StreamIdxW-1:0] request_stream;

  assign request_stream = StreamIdxW'(read_req_i.stream);

  // ========================================================================
  // Request routing
  // ========================================================================

  // The first burst holds the descriptor and at most one segment bound of
  // payload, which covers every packet in the stream's ring
  logic [ BurstW-1:0] first_beats;
  logic [SegUnitsW:0] first_segment_beats;
  logic [ BurstW-1:0] first_to_boundary;
  logic               first_single;
  logic [ IndexW-1:0] segment_beats;

  always_comb begin
    first_segment_beats = {1'b0, seg_bound_i[request_stream]} + 1'b1;
    first_to_boundary   = BurstW'(BoundaryBeats) - BurstW'(read_req_i.addr[PageMsb:PageLsb]);
    first_beats         = BurstW'(MaxBurstBeats);
    if (first_segment_beats < (SegUnitsW + 1)'(first_beats))
      first_beats = BurstW'(first_segment_beats);
    if (first_to_boundary < first_beats) first_beats = first_to_boundary;
    first_single  = ((SegUnitsW + 1)'(first_beats) == first_segment_beats);

    segment_beats = IndexW'(MaxPayload / BeatBytes);
    if ((SegUnitsW + 1)'(seg_bound_i[request_stream]) < (SegUnitsW + 1)'(segment_beats))
      segment_beats = IndexW'(seg_bound_i[request_stream]);
  end

  // Parity frames keep their place among the data frames of their port
  logic [Buffers-1:0] req_valid;
  logic               req_retx;

  assign req_retx = (read_req_i.kind == KindRetx) || (read_req_i.kind == KindProbe);

  always_comb begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      req_valid[buffer] = read_req_valid_i
          && (read_req_i.port == PortW'(buffer >> 1))
          && (req_retx == ((buffer & 1) == 1));
    end
  end

  // ========================================================================
  // Buffers
  // ========================================================================

  logic                       burst_valid       [Buffers];
  logic       [ AxiAddrW-1:0] burst_addr        [Buffers];
  logic       [   BurstW-1:0] burst_beats       [Buffers];
  logic       [   FrameW-1:0] burst_frame       [Buffers];
  logic       [   IndexW-1:0] burst_index       [Buffers];
  logic                       burst_first       [Buffers];
  logic       [  Buffers-1:0] burst_ahead;
  logic       [DeadlineW-1:0] burst_deadline    [Buffers];
  logic       [  Buffers-1:0] burst_take;

  logic       [  Buffers-1:0] beat_valid;
  logic       [   FrameW-1:0] beat_frame;
  logic                       beat_desc;
  logic       [   IndexW-1:0] beat_index;
  logic                       beat_error;

  logic       [  Buffers-1:0] buffer_desc_valid;
  desc_info_t                 buffer_desc       [Buffers];
  logic       [  Buffers-1:0] buffer_done_valid;
  read_done_t                 buffer_done       [Buffers];
  logic       [  Buffers-1:0] buffer_read_error;

  logic       [  Buffers-1:0] buffer_busy;

  // Read beats asked for and not yet returned, over every ID
  localparam int unsigned QueueW = $clog2(Ids * MaxBurstBeats + 1);
  localparam int unsigned RunW = $clog2(Cfg.retx_area_beats + 1);
  localparam int unsigned RoomW = QueueW + 2;
  logic [       QueueW-1:0] queue_q;

  // Lead frame of each retransmit area
  logic [Cfg.num_ports-1:0] lead_ready;
  logic [Cfg.num_ports-1:0] lead_full;
  logic [Cfg.num_ports-1:0] lead_settled;
  logic [Cfg.num_ports-1:0] lead_reach;
  logic [         RunW-1:0] lead_room     [Cfg.num_ports];
  logic [       BurstW-1:0] lead_next     [Cfg.num_ports];
  logic [Cfg.num_ports-1:0] lead_early;
  logic [        RoomW-1:0] early_pool    [Cfg.num_ports];
  logic [Cfg.num_ports-1:0] lead_allowed;
  logic [Cfg.num_ports-1:0] lead_waiting;
  logic [      SerialW-1:0] waiting_serial[Cfg.num_ports];
  logic [      SerialW-1:0] issue_serial  [Cfg.num_ports];
  logic [Cfg.num_ports-1:0] retx_yield;
  logic [      SerialW-1:0] retx_serial_q;
  logic [Cfg.num_ports-1:0] lead_present;
  logic [Cfg.num_ports-1:0] lead_stream;
  logic [Cfg.num_ports-1:0] lead_issued;
  logic [Cfg.num_ports-1:0] lead_after_q;
  logic [Cfg.num_ports-1:0] lead_second;
  logic [Cfg.num_ports-1:0] lead_pair;
  logic [Cfg.num_ports-1:0] lead_hole;
  logic [Cfg.num_ports-1:0] lead_free;
  logic [Cfg.num_ports-1:0] lead_claim;
  logic [Cfg.num_ports-1:0] lead_short;
  logic [         RunW-1:0] lead_limit    [Cfg.num_ports];
  logic [         RunW-1:0] lead_margin   [Cfg.num_ports];
  logic [         RunW-1:0] lead_run      [Cfg.num_ports];
  logic [       QueueW-1:0] lead_pending  [Cfg.num_ports];
  logic [Cfg.num_ports-1:0] lead_own;
  logic [Cfg.num_ports-1:0] lead_busy_q;
  logic [       QueueW-1:0] other_beats   [Cfg.num_ports];
  logic [         RunW-1:0] start_run     [Cfg.num_ports];

  // Early start on fewer than RetxLead words. Any beat outstanding may come
  // ahead of the first missing word, needed 2s + 1 cycles after the start,
  // and so may the beats of own bursts loaded once the reader has freed
  // room for them, from 28 cycles after the load at one beat per cycle. A
  // burst after the next one needs 16 more free words, 32 cycles later.
  logic [        RoomW-1:0] own_reach     [Cfg.num_ports];
  logic [        RoomW-1:0] own_delay     [Cfg.num_ports];
  logic [        RoomW-1:0] own_time      [Cfg.num_ports];
  logic [        RoomW-1:0] own_late      [Cfg.num_ports];

  always_comb begin
    for (int port = 0; port < Cfg.num_ports; port++) begin
      other_beats[port] = queue_q - lead_pending[port];
      own_reach[port]   = (RoomW'(lead_run[port]) + RoomW'(lead_room[port])) << 1;
      own_delay[port]   = (RoomW'(lead_next[port]) << 1) + RoomW'(EarlyReturn);
      own_time[port]    = '0;
      own_late[port]    = '0;
      if (lead_own[port] && (own_reach[port] > own_delay[port])) begin
        own_time[port] = own_reach[port] - own_delay[port];
        own_late[port] = RoomW'(lead_next[port]);
        if (own_time[port] > RoomW'(EarlyNextBurst))
          own_late[port] = own_late[port] + own_time[port] - RoomW'(EarlyNextBurst);
        if (own_time[port] < own_late[port]) own_late[port] = own_time[port];
      end
      early_pool[port] = RoomW'(queue_q) + RoomW'(EarlySlack) + own_late[port];
      lead_early[port] = lead_settled[port] && lead_reach[port]
          && (RoomW'(lead_run[port]) >= RoomW'(EarlyFloor))
          && (RoomW'(other_beats[port]) + RoomW'(StartMargin) <= RoomW'(lead_run[port]))
          && ((RoomW + 3)'(early_pool[port]) * (RoomW + 3)'(5)
              <= (RoomW + 3)'(lead_run[port]) * (RoomW + 3)'(9));
    end
  end

  // ========================================================================
  // Frames in progress at the ports
  // ========================================================================

  // 32-byte payload beats left in the frame that a port's framer has taken
  // and not finished. Probes and parity frames carry length 0 here and their
  // beats do not pass this unit, so they leave the port counted as free.
  localparam int unsigned EgressBytes = EgressDataW / 8;
  localparam int unsigned EgressLsb = $clog2(EgressBytes);
  localparam int unsigned LeftW = $clog2(MaxPayload / EgressBytes + 1);

  logic [Cfg.num_ports-1:0] port_fd_fire;
  logic [        LeftW-1:0] port_fd_beats[Cfg.num_ports];
  logic [Cfg.num_ports-1:0] port_beat_fire;
  logic [Cfg.num_ports-1:0] port_beat_last;
  logic [        LeftW-1:0] port_left_q  [Cfg.num_ports];

  always_comb begin
    for (int port = 0; port < Cfg.num_ports; port++) begin
      port_fd_fire[port]   = (data_fd_valid_o[port] && data_fd_ready_i[port])
          || (retx_fd_valid_o[port] && retx_fd_ready_i[port]);
      port_fd_beats[port]  = LeftW'((32'(retx_fd_o[port].length) + EgressBytes - 1) >> EgressLsb);
      if (data_fd_valid_o[port] && data_fd_ready_i[port])
        port_fd_beats[port] = LeftW'((32'(data_fd_o[port].length) + EgressBytes - 1) >> EgressLsb);
      port_beat_fire[port] = (data_beat_valid_o[port] && data_beat_ready_i[port])
          || (retx_beat_valid_o[port] && retx_beat_ready_i[port]);
      port_beat_last[port] = (data_beat_valid_o[port] && data_beat_ready_i[port]
          && data_beat_o[port].last) || (retx_beat_valid_o[port] && retx_beat_ready_i[port]
          && retx_beat_o[port].last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Cfg.num_ports; port++) port_left_q[port] <= '0;
    end else begin
      for (int port = 0; port < Cfg.num_ports; port++) begin
        if (port_fd_fire[port]) port_left_q[port] <= port_fd_beats[port];
        else if (port_beat_last[port]) port_left_q[port] <= '0;
        else if (port_beat_fire[port] && (port_left_q[port] != '0))
          port_left_q[port] <= port_left_q[port] - 1'b1;
      end
    end
  end

  // Retransmissions of two ports are served in the order in which they can
  // start: the port with fewer beats left in its frame goes first, and
  // between equals the older request. The lead claim, the yield and the
  // retransmit burst choice all use this order.
  function automatic logic serve_before(input logic [LeftW-1:0] left_a,
                                        input logic [SerialW-1:0] serial_a,
                                        input logic [LeftW-1:0] left_b,
                                        input logic [SerialW-1:0] serial_b);
    logic [SerialW-1:0] age_gap;
    age_gap = serial_a - serial_b;
    if (left_a != left_b) return left_a < left_b;
    return age_gap[SerialW-1];
  endfunction

  // A ready frame claims the lead when no waiting frame of another port is
  // served before it, and starts once the beats outstanding for other frames
  // leave it room. Until then other frames load only bursts that keep that
  // room, so the start is not put off by new reads. A frame of another port
  // claims only once the lead frame has issued its last burst, and then
  // starts on either rule while the first frame's run covers every beat
  // that can come ahead of its missing words: 5 (Q + F + SecondSlack) <= 4 s,
  // with F the free words of the second frame's area. While two lead frames
  // read, no other burst is loaded.
  localparam int unsigned SecondSlack = 14;
  localparam int unsigned SecondW = RoomW + 3;

  logic [Cfg.num_ports-1:0] second_ok;

  always_comb begin
    for (int port = 0; port < Cfg.num_ports; port++) begin
      start_run[port]   = lead_run[port];
      if (start_run[port] < RunW'(RetxLead)) start_run[port] = RunW'(RetxLead);
      lead_free[port]   = !lead_stream[port];
      lead_second[port] = 1'b0;
      second_ok[port]   = 1'b1;
      for (int other = 0; other < Cfg.num_ports; other++) begin
        if (other != port && lead_busy_q[other]) begin
          if (lead_after_q[other]) lead_second[port] = 1'b1;
          else lead_free[port] = 1'b0;
          if (lead_hole[other] && ((SecondW'(queue_q) + SecondW'(lead_room[port])
              + SecondW'(SecondSlack)) * SecondW'(5) > SecondW'(lead_run[other]) * SecondW'(4)))
            second_ok[port] = 1'b0;
        end
      end
    end
    for (int port = 0; port < Cfg.num_ports; port++) begin
      lead_claim[port] = lead_ready[port] && lead_free[port];
      for (int other = 0; other < Cfg.num_ports; other++) begin
        if (other != port && lead_waiting[other] && serve_before(
                port_left_q[other], waiting_serial[other], port_left_q[port], waiting_serial[port]
            ))
          lead_claim[port] = 1'b0;
      end
      lead_allowed[port] = lead_claim[port] && second_ok[port] && (lead_early[port]
          || (lead_full[port]
          && (RoomW'(other_beats[port]) + RoomW'(StartMargin) <= RoomW'(start_run[port]))));
    end
  end

  // Room kept for a started frame, or for a claim waiting to start
  always_comb begin
    for (int port = 0; port < Cfg.num_ports; port++) begin
      lead_short[port]  = lead_hole[port] && (lead_present[port] || lead_stream[port]);
      lead_limit[port]  = lead_run[port];
      lead_margin[port] = RunW'(StreamMargin);
      if (!lead_short[port] && lead_hole[port] && lead_claim[port]) begin
        lead_short[port]  = 1'b1;
        lead_limit[port]  = start_run[port];
        lead_margin[port] = RunW'(StartMargin);
        // A claim short of RetxLead words holds every other burst, so that
        // the early start sees every beat that can come ahead of its run
        if (!lead_full[port]) begin
          lead_limit[port]  = '0;
          lead_margin[port] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_busy_q  <= '0;
      lead_after_q <= '0;
    end else begin
      lead_busy_q  <= lead_present | lead_stream;
      lead_after_q <= (lead_present | lead_stream) & lead_issued;
    end
  end

  // Two lead frames at once, each seen from its own port
  always_comb begin
    for (int port = 0; port < Cfg.num_ports; port++) begin
      lead_pair[port] = 1'b0;
      for (int other = 0; other < Cfg.num_ports; other++) begin
        if (other != port && (lead_present[port] || lead_stream[port])
            && (lead_present[other] || lead_stream[other]))
          lead_pair[port] = 1'b1;
      end
    end
  end

  // A retransmit burst that the room of a lead frame would hold is cut to
  // that room, down to CutBeats, so that a frame waiting behind a long one
  // gathers its words while the lead frame streams. Shorter bursts are not
  // cut, to keep the bursts of other frames few against the read IDs.
  localparam int unsigned CutBeats = 8;

  logic [ RoomW-1:0] lead_gap[Cfg.num_ports];
  logic [ RoomW-1:0] gap_need[Cfg.num_ports];
  logic [BurstW-1:0] retx_cap[Cfg.num_ports];

  // Bursts of a lead frame that reads beside another one
  logic [Cfg.num_ports-1:0] pair_own;

  assign pair_own = lead_pair & lead_own;

  always_comb begin
    for (int port = 0; port < Cfg.num_ports; port++) begin
      gap_need[port] = RoomW'(other_beats[port]) + RoomW'(lead_margin[port]);
      lead_gap[port] = '0;
      if (RoomW'(lead_limit[port]) > gap_need[port])
        lead_gap[port] = RoomW'(lead_limit[port]) - gap_need[port];
    end
    for (int area = 0; area < Cfg.num_ports; area++) begin
      retx_cap[area] = BurstW'(MaxBurstBeats);
      for (int port = 0; port < Cfg.num_ports; port++) begin
        if (lead_short[port] && !((area == port) && lead_own[port]) && !pair_own[area]
            && (lead_gap[port] < RoomW'(retx_cap[area]))) begin
          retx_cap[area] = BurstW'(lead_gap[port]);
          if (lead_gap[port] < RoomW'(CutBeats)) retx_cap[area] = BurstW'(CutBeats);
        end
      end
    end
  end

  // A retransmit area yields to a retransmission of the other port that is
  // served before its own, may be long and has not been presented, so that
  // nothing of its own is outstanding when that frame comes to start. Eight
  // frames at most are in the areas, so the serial compares in serial order.
  logic [Cfg.num_ports-1:0] lead_serving;

  always_comb begin
    for (int port = 0; port < Cfg.num_ports; port++) begin
      lead_serving[port] = lead_own[port]
          && (lead_present[port] || lead_stream[port] || lead_claim[port]);
      retx_yield[port] = 1'b0;
      for (int other = 0; other < Cfg.num_ports; other++) begin
        if (other != port && lead_waiting[other] && serve_before(
                port_left_q[other], waiting_serial[other], port_left_q[port], issue_serial[port]
            ))
          retx_yield[port] = 1'b1;
      end
      if (lead_serving[port]) retx_yield[port] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retx_serial_q <= '0;
    else if (read_req_valid_i && req_retx) retx_serial_q <= retx_serial_q + 1'b1;
  end

  for (genvar port = 0; port < Cfg.num_ports; port++) begin : g_port

    jsn_dram_rd_buffer #(
        .Cfg          (Cfg),
        .Depth        (Cfg.egress_buf_beats),
        .Frames       (DataFrames),
        .FrameW       (FrameW),
        .Lead         (0),
        .Port         (PortW'(port)),
        .frame_req_t  (frame_req_t),
        .frame_desc_t (frame_desc_t),
        .egress_beat_t(egress_beat_t),
        .desc_info_t  (desc_info_t),
        .read_done_t  (read_done_t)
    ) u_data (
        .clk                  (clk),
        .rst_n                (rst_n),
        .req_valid_i          (req_valid[2*port]),
        .req_i                (read_req_i),
        .req_first_beats_i    (first_beats),
        .req_single_i         (first_single),
        .req_segment_i        (segment_beats),
        .req_serial_i         ('0),
        .burst_valid_o        (burst_valid[2*port]),
        .burst_addr_o         (burst_addr[2*port]),
        .burst_beats_o        (burst_beats[2*port]),
        .burst_frame_o        (burst_frame[2*port]),
        .burst_index_o        (burst_index[2*port]),
        .burst_first_o        (burst_first[2*port]),
        .burst_ahead_o        (burst_ahead[2*port]),
        .burst_deadline_o     (burst_deadline[2*port]),
        .burst_cap_i          (BurstW'(MaxBurstBeats)),
        .burst_take_i         (burst_take[2*port]),
        .beat_valid_i         (beat_valid[2*port]),
        .beat_frame_i         (beat_frame),
        .beat_desc_i          (beat_desc),
        .beat_index_i         (beat_index),
        .beat_data_i          (r_i.data),
        .beat_error_i         (beat_error),
        .beat_last_i          (r_i.last),
        .desc_valid_o         (buffer_desc_valid[2*port]),
        .desc_o               (buffer_desc[2*port]),
        .read_done_valid_o    (buffer_done_valid[2*port]),
        .read_done_o          (buffer_done[2*port]),
        .read_error_o         (buffer_read_error[2*port]),
        .lead_allowed_i       (1'b0),
        // The data buffer has no lead
        /* verilator lint_off PINCONNECTEMPTY */
        .lead_ready_o         (),
        .lead_full_o          (),
        .lead_settled_o       (),
        .lead_reach_o         (),
        .lead_room_o          (),
        .lead_next_o          (),
        .lead_waiting_o       (),
        .lead_waiting_serial_o(),
        .lead_issue_serial_o  (),
        .lead_present_o       (),
        .lead_stream_o        (),
        .lead_issued_o        (),
        .lead_hole_o          (),
        .lead_run_o           (),
        .lead_pending_o       (),
        .lead_own_o           (),
        /* verilator lint_on PINCONNECTEMPTY */
        .fd_valid_o           (data_fd_valid_o[port]),
        .fd_ready_i           (data_fd_ready_i[port]),
        .fd_o                 (data_fd_o[port]),
        .beat_valid_o         (data_beat_valid_o[port]),
        .beat_ready_i         (data_beat_ready_i[port]),
        .beat_o               (data_beat_o[port]),
        .busy_o               (buffer_busy[2*port])
    );

    jsn_dram_rd_buffer #(
        .Cfg          (Cfg),
        .Depth        (Cfg.retx_area_beats),
        .Frames       (RetxFrames),
        .FrameW       (FrameW),
        .Lead         (RetxLead),
        .Floor        (EarlyFloor),
        .Bypass       (1'b1),
        .ReadAhead    (1'b1),
        .Port         (PortW'(port)),
        .SerialW      (SerialW),
        .frame_req_t  (frame_req_t),
        .frame_desc_t (frame_desc_t),
        .egress_beat_t(egress_beat_t),
        .desc_info_t  (desc_info_t),
        .read_done_t  (read_done_t)
    ) u_retx (
        .clk                  (clk),
        .rst_n                (rst_n),
        .req_valid_i          (req_valid[2*port+1]),
        .req_i                (read_req_i),
        .req_first_beats_i    (first_beats),
        .req_single_i         (first_single),
        .req_segment_i        (segment_beats),
        .req_serial_i         (retx_serial_q),
        .burst_valid_o        (burst_valid[2*port+1]),
        .burst_addr_o         (burst_addr[2*port+1]),
        .burst_beats_o        (burst_beats[2*port+1]),
        .burst_frame_o        (burst_frame[2*port+1]),
        .burst_index_o        (burst_index[2*port+1]),
        .burst_first_o        (burst_first[2*port+1]),
        .burst_ahead_o        (burst_ahead[2*port+1]),
        .burst_deadline_o     (burst_deadline[2*port+1]),
        .burst_cap_i          (retx_cap[port]),
        .burst_take_i         (burst_take[2*port+1]),
        .beat_valid_i         (beat_valid[2*port+1]),
        .beat_frame_i         (beat_frame),
        .beat_desc_i          (beat_desc),
        .beat_index_i         (beat_index),
        .beat_data_i          (r_i.data),
        .beat_error_i         (beat_error),
        .beat_last_i          (r_i.last),
        .desc_valid_o         (buffer_desc_valid[2*port+1]),
        .desc_o               (buffer_desc[2*port+1]),
        .read_done_valid_o    (buffer_done_valid[2*port+1]),
        .read_done_o          (buffer_done[2*port+1]),
        .read_error_o         (buffer_read_error[2*port+1]),
        .lead_allowed_i       (lead_allowed[port]),
        .lead_ready_o         (lead_ready[port]),
        .lead_full_o          (lead_full[port]),
        .lead_settled_o       (lead_settled[port]),
        .lead_reach_o         (lead_reach[port]),
        .lead_room_o          (lead_room[port]),
        .lead_next_o          (lead_next[port]),
        .lead_waiting_o       (lead_waiting[port]),
        .lead_waiting_serial_o(waiting_serial[port]),
        .lead_issue_serial_o  (issue_serial[port]),
        .lead_present_o       (lead_present[port]),
        .lead_stream_o        (lead_stream[port]),
        .lead_issued_o        (lead_issued[port]),
        .lead_hole_o          (lead_hole[port]),
        .lead_run_o           (lead_run[port]),
        .lead_pending_o       (lead_pending[port]),
        .lead_own_o           (lead_own[port]),
        .fd_valid_o           (retx_fd_valid_o[port]),
        .fd_ready_i           (retx_fd_ready_i[port]),
        .fd_o                 (retx_fd_o[port]),
        .beat_valid_o         (retx_beat_valid_o[port]),
        .beat_ready_i         (retx_beat_ready_i[port]),
        .beat_o               (retx_beat_o[port]),
        .busy_o               (buffer_busy[2*port+1])
    );
  end

  // ========================================================================
  // Burst selection
  // ========================================================================

  // Retransmit bursts go first. A new-data burst waits until the read
  // channel, at 9 beats in 10 cycles, has returned every beat asked for
  // before it, retransmit bursts included. A beat weighs 10 in the backlog
  // and the channel takes 9 off it each cycle.
  localparam int unsigned BeatWeight = 10;
  localparam int unsigned ServeWeight = 9;
  localparam int unsigned BacklogW = 12;
  localparam int unsigned DataSlack = 2 * ServeWeight;

  logic [   PortW-1:0] retx_turn_q;
  logic [   PortW-1:0] data_turn_q;
  logic [BacklogW-1:0] backlog_q;
  logic [BacklogW-1:0] backlog_next;
  logic                data_rate_ok;

  logic                pick_valid;
  logic [ BufferW-1:0] pick;
  logic [ Buffers-1:0] burst_open;
  logic                retx_found;
  logic [   PortW-1:0] retx_port;
  logic                data_found;
  logic [   PortW-1:0] data_port;

  // Loaded at most two service steps above zero, so the AR handshake finds
  // less than one beat left
  assign data_rate_ok = (backlog_q <= BacklogW'(DataSlack));

  // Cycles until a channel that returns one beat per cycle, each burst from
  // ReturnCycles after its load, has returned every beat asked for. A burst
  // read ahead of its descriptor waits until its beats would follow those
  // without a pause, so that it never stands ahead of a burst that another
  // frame asks for meanwhile. On such a channel this costs the frame nothing.
  localparam int unsigned ReturnCycles = 28;
  localparam int unsigned HorizonW = $clog2(ReturnCycles + 2 * Ids * MaxBurstBeats + 1);

  logic [HorizonW-1:0] horizon_q;
  logic [HorizonW-1:0] horizon_base;
  logic [  HorizonW:0] horizon_sum;
  logic                ahead_open;

  assign ahead_open = (horizon_q <= HorizonW'(ReturnCycles));

  // While a lead frame is short of data, a burst of any other frame is
  // loaded only if the beats then outstanding for other frames stay a margin
  // below the frame's landed words, whatever order the memory returns them in
  always_comb begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      burst_open[buffer] = burst_valid[buffer];
      if (((buffer & 1) == 1) && retx_yield[buffer>>1]) burst_open[buffer] = 1'b0;
      if (burst_ahead[buffer] && !ahead_open) burst_open[buffer] = 1'b0;
      if ((lead_pair != '0) && !(((buffer & 1) == 1) && pair_own[buffer>>1]))
        burst_open[buffer] = 1'b0;
      for (int port = 0; port < Cfg.num_ports; port++) begin
        if (lead_short[port] && !((buffer == 2 * port + 1) && lead_own[port])
            && !(((buffer & 1) == 1) && pair_own[buffer>>1])
            && (RoomW'(other_beats[port]) + RoomW'(burst_beats[buffer]) + RoomW'(lead_margin[port])
                > RoomW'(lead_limit[port]))) begin
          burst_open[buffer] = 1'b0;
        end
      end
    end
  end

  // Among retransmit bursts those of a lead frame or claim go first, then
  // the frame served first by the port order, and among new-data bursts the
  // frame with the earlier deadline, which starts first. Serials and
  // deadlines compare in serial order, with the round robin breaking ties.
  logic [DeadlineW-1:0] best_deadline;
  logic [DeadlineW-1:0] deadline_gap;
  logic [  SerialW-1:0] best_serial;
  logic [    LeftW-1:0] best_left;
  logic                 best_serving;
  logic                 retx_better;

  always_comb begin
    retx_found    = 1'b0;
    retx_port     = '0;
    data_found    = 1'b0;
    data_port     = '0;
    best_deadline = '0;
    deadline_gap  = '0;
    best_serial   = '0;
    best_left     = '0;
    best_serving  = 1'b0;
    retx_better   = 1'b0;
    for (int offset = 1; offset <= Cfg.num_ports; offset++) begin
      int unsigned retx_candidate;
      int unsigned data_candidate;
      retx_candidate = int'(retx_turn_q) + offset;
      data_candidate = int'(data_turn_q) + offset;
      if (retx_candidate >= Cfg.num_ports) retx_candidate -= Cfg.num_ports;
      if (data_candidate >= Cfg.num_ports) data_candidate -= Cfg.num_ports;
      retx_better = serve_before(port_left_q[retx_candidate], issue_serial[retx_candidate],
                                 best_left, best_serial);
      if (lead_serving[retx_candidate] != best_serving)
        retx_better = lead_serving[retx_candidate];
      if (burst_open[2*retx_candidate+1] && (!retx_found || retx_better)) begin
        retx_found   = 1'b1;
        retx_port    = PortW'(retx_candidate);
        best_serial  = issue_serial[retx_candidate];
        best_left    = port_left_q[retx_candidate];
        best_serving = lead_serving[retx_candidate];
      end
      deadline_gap = burst_deadline[2*data_candidate] - best_deadline;
      if (burst_open[2*data_candidate] && data_rate_ok
          && (!data_found || deadline_gap[DeadlineW-1])) begin
        data_found    = 1'b1;
        data_port     = PortW'(data_candidate);
        best_deadline = burst_deadline[2*data_candidate];
      end
    end

    pick_valid = retx_found || data_found;
    if (retx_found) pick = BufferW'({retx_port, 1'b1});
    else pick = BufferW'({data_port, 1'b0});
  end

  // ========================================================================
  // Read IDs
  // ========================================================================

  // The table covers every AXI ID so that a stray beat on an unused ID
  // reads a defined entry. Only the first Ids are handed out.
  logic [IdSlots-1:0] id_busy_q;
  logic [BufferW-1:0] id_buffer_q   [IdSlots];
  logic [ FrameW-1:0] id_frame_q    [IdSlots];
  logic [ IndexW-1:0] id_index_q    [IdSlots];
  logic [IdSlots-1:0] id_desc_q;
  logic [ BurstW-1:0] id_left_q     [IdSlots];

  logic               id_free_valid;
  logic [ AxiIdW-1:0] id_free;

  always_comb begin
    id_free_valid = 1'b0;
    id_free       = '0;
    for (int id = Ids - 1; id >= 0; id--) begin
      if (!id_busy_q[id]) begin
        id_free_valid = 1'b1;
        id_free       = AxiIdW'(id);
      end
    end
  end

  // ========================================================================
  // Read address channel
  // ========================================================================

  logic                   ar_valid_q;
  axi_addr_t              ar_q;
  logic      [BurstW-1:0] ar_beats_q;
  logic                   ar_load;
  logic                   ar_fire;

  assign ar_load = !ar_valid_q && pick_valid && id_free_valid;

  // Read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic pick_pair_own;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pick_pair_own = pick[0] && pair_own[PortW'(pick>>1)];
  assign ar_fire = ar_valid_q && ar_ready_i;

  // Backlog, saturating at the top of its range
  logic [BacklogW:0] backlog_sum;

  always_comb begin
    backlog_sum = '0;
    if (backlog_q > BacklogW'(ServeWeight)) begin
      backlog_sum = {1'b0, backlog_q - BacklogW'(ServeWeight)};
    end
    if (ar_fire)
      backlog_sum = backlog_sum + (BacklogW + 1)'(ar_beats_q) * (BacklogW + 1)'(BeatWeight);
    backlog_next = backlog_sum[BacklogW] ? '1 : backlog_sum[BacklogW-1:0];
  end

  // Channel horizon, saturating at the top of its range
  always_comb begin
    horizon_base = horizon_q;
    if (horizon_base < HorizonW'(ReturnCycles)) horizon_base = HorizonW'(ReturnCycles);
    horizon_sum = {1'b0, horizon_base} + (HorizonW + 1)'(burst_beats[pick]) - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) horizon_q <= '0;
    else if (ar_load) horizon_q <= horizon_sum[HorizonW] ? '1 : horizon_sum[HorizonW-1:0];
    else if (horizon_q != '0) horizon_q <= horizon_q - 1'b1;
  end

  always_comb begin
    burst_take = '0;
    if (ar_load) burst_take[pick] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q  <= 1'b0;
      retx_turn_q <= '0;
      data_turn_q <= '0;
      backlog_q   <= '0;
    end else begin
      if (ar_fire) ar_valid_q <= 1'b0;
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        if (retx_found) retx_turn_q <= retx_port;
        else data_turn_q <= data_port;
      end
      backlog_q <= backlog_next;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_q.id    <= id_free;
      ar_q.addr  <= burst_addr[pick];
      ar_q.len   <= AxiLenW'(burst_beats[pick] - 1'b1);
      ar_beats_q <= burst_beats[pick];
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // ========================================================================
  // Read data channel
  // ========================================================================

  // Read data is always accepted because every burst has its space reserved
  // when it is issued. rready follows the internal reset directly so that it
  // is high from the first cycle after reset.
  assign r_ready_o  = rst_n;

  // Beats are taken straight from the port register in jsn_top. A beat
  // belongs to a burst only if it arrives after the burst's AR handshake, so
  // a stray beat that meets a newly loaded ID in the same cycle is counted
  // as stray.
  logic [IdSlots-1:0] id_issued_q;
  logic               r_id_busy;
  logic [BufferW-1:0] r_buffer;
  logic               stray_q;

  assign r_id_busy  = r_valid_i && id_issued_q[r_i.id];
  assign r_buffer   = id_buffer_q[r_i.id];
  assign beat_frame = id_frame_q[r_i.id];
  assign beat_desc  = id_desc_q[r_i.id];
  assign beat_index = id_index_q[r_i.id];
  assign beat_error = (r_i.resp != AxiRespOkay);

  always_comb begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      beat_valid[buffer] = r_id_busy && (r_buffer == BufferW'(buffer));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_q     <= 1'b0;
      id_issued_q <= '0;
    end else begin
      stray_q <= r_valid_i && !id_issued_q[r_i.id];
      if (r_valid_i && r_i.last) id_issued_q[r_i.id] <= 1'b0;
      if (ar_fire) id_issued_q[ar_q.id] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
    end else begin
      queue_q <= queue_q + (ar_load ? QueueW'(burst_beats[pick]) : '0) - QueueW'(r_id_busy);
    end
  end

  // ID table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
      id_desc_q <= '0;
    end else begin
      if (r_id_busy) begin
        id_desc_q[r_i.id] <= 1'b0;
        if (r_i.last) id_busy_q[r_i.id] <= 1'b0;
      end
      if (ar_load) begin
        id_busy_q[id_free] <= 1'b1;
        id_desc_q[id_free] <= burst_first[pick];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_id_busy) begin
      if (!id_desc_q[r_i.id]) id_index_q[r_i.id] <= id_index_q[r_i.id] + 1'b1;
      id_left_q[r_i.id] <= id_left_q[r_i.id] - 1'b1;
    end
    if (ar_load) begin
      id_buffer_q[id_free] <= pick;
      id_frame_q[id_free]  <= burst_frame[pick];
      id_index_q[id_free]  <= burst_index[pick];
      id_left_q[id_free]   <= burst_beats[pick];
    end
  end

  // ========================================================================
  // Events and counters
  // ========================================================================

  always_comb begin
    desc_valid_o      = |buffer_desc_valid;
    read_done_valid_o = |buffer_done_valid;
    desc_o            = '0;
    read_done_o       = '0;
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      if (buffer_desc_valid[buffer]) desc_o = buffer_desc[buffer];
      if (buffer_done_valid[buffer]) read_done_o = buffer_done[buffer];
    end

    count_o                   = '0;
    count_o[CntStrayReadResp] = stray_q;
    count_o[CntReadError]     = |buffer_read_error;
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // The gate is open in reset, because a reset held from power-up has no
  // falling edge and is then applied by the clock alone. An outstanding ID
  // keeps the gate open for the whole read, although its beats would open
  // it on their own.
  assign active_o = !rst_n || read_req_valid_i || r_valid_i || stray_q
      || ar_valid_q || (backlog_q != '0) || (id_busy_q != '0) || (buffer_busy != '0);

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n

  initial begin
    assert (Ids <= 2 ** AxiIdW)
    else $fatal(1, "jsn_dram_rd: %0d read IDs do not fit the ID width", Ids);
  end

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ))
  else $error("jsn_dram_rd: AR changed before it was accepted");

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o |-> ar_o.len < AxiLenW'(MaxBurstBeats))
  else $error("jsn_dram_rd: burst of %0d beats", ar_o.len + 1);

  a_ar_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o |-> (ar_o.addr[PageMsb:PageLsb] + {1'b0, ar_o.len[3:0]}) < 5'(BoundaryBeats))
  else $error("jsn_dram_rd: burst at %h crosses a 1 KB boundary", ar_o.addr);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid_o |-> ar_o.addr[PageLsb-1:0] == '0)
  else $error("jsn_dram_rd: burst at %h is not beat aligned", ar_o.addr);

  a_id_free_on_load :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> !id_busy_q[id_free])
  else $error("jsn_dram_rd: ID %0d reused while a burst is outstanding", id_free);

  a_issued_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r_id_busy |-> id_busy_q[r_i.id])
  else $error("jsn_dram_rd: beat on ID %0d after its table entry was freed", r_i.id);

  a_id_busy_on_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid_o |-> id_busy_q[ar_o.id])
  else $error("jsn_dram_rd: AR on ID %0d with no table entry", ar_o.id);

  a_rlast_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_id_busy |-> r_i.last == (id_left_q[r_i.id] == BurstW'(1)))
  else $error("jsn_dram_rd: RLAST on ID %0d does not match the burst length", r_i.id);

  a_rate_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_load && !pick[0] |-> backlog_q <= BacklogW'(DataSlack))
  else $error("jsn_dram_rd: new-data burst ahead of the read rate");

  a_ahead_paced :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_load && burst_ahead[pick] |-> horizon_q <= HorizonW'(ReturnCycles))
  else $error("jsn_dram_rd: read-ahead burst loaded before the channel could return it");

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      buffer_desc_valid
  ) && $onehot0(
      buffer_done_valid
  ) && $onehot0(
      buffer_read_error
  ))
  else $error("jsn_dram_rd: two buffers reported an event in one cycle");

  a_parity_to_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid_i && read_req_i.kind == KindParity |-> $onehot(
      req_valid
  ) && req_valid[2*read_req_i.port])
  else $error("jsn_dram_rd: parity frame not queued with the data frames of its port");

  // Activity, checked whenever the gate is open
  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid_i || r_valid_i |-> active_o)
  else $error("jsn_dram_rd: input valid while inactive");

  a_active_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_busy != '0 |-> active_o)
  else $error("jsn_dram_rd: egress buffer busy while inactive");

  for (genvar port = 0; port < Cfg.num_ports; port++) begin : g_lead_assert
    a_lead_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        ar_load && lead_short[port] && !((int'(pick) == 2 * port + 1) && lead_own[port])
        && !pick_pair_own
        |-> RoomW'(other_beats[port]) + RoomW'(burst_beats[pick]) + RoomW'(lead_margin[port])
        <= RoomW'(lead_limit[port]))
    else
      $error("jsn_dram_rd: burst loaded while the lead frame of port %0d is short of data", port);

    a_claim_uncut :
    assert property (@(posedge clk) disable iff (!rst_n)
        lead_claim[port] && lead_own[port] && !lead_second[port]
        |-> retx_cap[port] == BurstW'(MaxBurstBeats))
    else $error("jsn_dram_rd: burst of the claiming frame of port %0d cut short", port);

    a_second_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        lead_allowed[port] && lead_second[port] |-> second_ok[port])
    else $error("jsn_dram_rd: second lead frame of port %0d started without room", port);

    a_pair_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        ar_load && lead_pair[port] |-> pick_pair_own)
    else $error("jsn_dram_rd: burst of another frame loaded beside two lead frames");

    a_lead_pending :
    assert property (@(posedge clk) disable iff (!rst_n) lead_pending[port] <= queue_q)
    else
      $error(
          "jsn_dram_rd: lead frame of port %0d has more beats outstanding than the channel", port
      );
  end

  a_one_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0((lead_present | lead_stream) & ~lead_issued))
  else $error("jsn_dram_rd: two lead frames with bursts to issue");

  a_port_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid_i |-> int'(read_req_i.port) < Cfg.num_ports)
  else $error("jsn_dram_rd: read request for port %0d", read_req_i.port);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
