// ==========================================================================
// jsn_retx.sv : retransmit scheduler, selection, checks and probes
// ==========================================================================

module jsn_retx
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      report_t      = jsn_pkg::report_t,
    parameter type      grant_req_t   = jsn_pkg::grant_req_t,
    parameter type      grant_rsp_t   = jsn_pkg::grant_rsp_t,
    parameter type      ack_t         = jsn_pkg::ack_t,
    parameter type      depart_t      = jsn_pkg::depart_t,
    parameter type      rate_sample_t = jsn_pkg::rate_sample_t,
    parameter type      event_t       = jsn_pkg::event_t,
    parameter type      path_debit_t  = jsn_pkg::path_debit_t,
    parameter type      mode_commit_t = jsn_pkg::mode_commit_t
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Only the tick pulse and the low word of the time of day are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  time_t                                       time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        cfg_wr_valid_i,
    input  cfg_write_t                                  cfg_wr_i,
    // Segment bound of every stream, from the buffer manager
    input  logic         [SegUnitsW-1:0]                seg_bound_i        [Cfg.num_streams],
    // Only the stream, path A and the header layout of a mode are used
    input  logic                                        mode_commit_valid_i,
    input  logic                                        mode_commit_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mode_commit_t                                mode_commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        report_valid_i,
    output logic                                        report_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  report_t                                     report_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Data grants, only status, kind, stream and sequence number are used
    input  logic                                        grant_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  grant_rsp_t                                  grant_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                        retx_req_valid_o,
    input  logic                                        retx_req_ready_i,
    output grant_req_t                                  retx_req_o,
    input  logic                                        retx_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  grant_rsp_t                                  retx_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                        ack_valid_o,
    input  logic                                        ack_ready_i,
    output ack_t                                        ack_o,
    input  logic         [Cfg.num_ports-1:0]            depart_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  depart_t                                     depart_i           [Cfg.num_ports],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [Cfg.num_paths-1:0][PortW-1:0] path_port_i,
    input  logic         [Cfg.num_paths-1:0][ LenW-1:0] path_tokens_i,
    input  logic         [Cfg.num_paths-1:0][ LenW-1:0] retx_tokens_i,
    output logic                                        retx_charge_valid_o,
    output path_debit_t                                 retx_charge_o,
    output logic                                        retx_claim_valid_o,
    output path_debit_t                                 retx_claim_o,
    output logic         [Cfg.num_ports-1:0]            retx_release_o,
    output logic                                        rate_sample_valid_o,
    output rate_sample_t                                rate_sample_o,
    output logic                                        unrec_valid_o,
    input  logic                                        unrec_ready_i,
    output event_t                                      unrec_o,
    output count_pulse_t                                count_o,
    output logic                                        active_o
);

  localparam int unsigned Streams = Cfg.num_streams;
  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned Records = Cfg.retx_slots;
  localparam int unsigned StreamIndexW = (Streams > 1) ? $clog2(Streams) : 1;
  localparam int unsigned PortIndexW = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned RecordW = (Records > 1) ? $clog2(Records) : 1;
  localparam logic [SegUnitsW-1:0] SegmentReset = SegUnitsW'(128);
  localparam logic [IntervalW-1:0] IntervalReset = IntervalW'(1024);
  // Data frames of one stream granted and not departed, at most eight per
  // port (the pacer's fetch-ahead frames)
  localparam int unsigned FlightW = 5;

  typedef enum logic [1:0] {
    ArbPick,
    ArbCheck,
    ArbSelect,
    ArbWait
  } arb_state_e;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [SeqW-1:0]    seq;
    logic [RecordW-1:0] record;
    grant_status_e      status;
  } answer_t;

  // Check or probe between its request and its departure on a port
  typedef struct packed {
    logic               busy;
    logic               probe;
    logic               live;
    logic [StreamW-1:0] stream;
    logic [SeqW-1:0]    seq;
    logic [RecordW-1:0] record;
    logic [PathW-1:0]   path;
    logic [LenW-1:0]    bytes;
  } flight_t;

  // ========================================================================
  // Declarations
  // ========================================================================

  // Configuration
  logic [IntervalW-1:0] interval_q;
  logic [PathW-1:0] path_a_q[Streams];
  header_layout_e layout_q[Streams];
  logic cfg_stream_hit;
  logic [StreamIndexW-1:0] cfg_stream;
  logic seqset_valid;
  logic commit_hit;
  logic [StreamIndexW-1:0] commit_stream;
  header_layout_e commit_layout;

  // Probes
  logic [IntervalW-1:0] tick_count_q;
  logic [Streams-1:0] active_q;
  logic [Streams-1:0] due_q;
  logic probe_tick;
  logic epoch;
  logic data_grant;
  logic due_stale;
  logic [FlightW-1:0] data_flight_q[Streams];
  logic [FlightW-1:0] data_flight_next[Streams];
  logic [Streams-1:0] data_flight_range;
  logic [Streams-1:0] data_out;

  // Window engine
  logic select_valid;
  logic select_ready;
  logic select_done;
  logic select_found;
  logic [SeqW-1:0] select_seq;
  logic [RecordW-1:0] select_record;
  logic answer_valid;
  logic answer_ready;
  answer_t answer_head;
  logic [Ports-1:0] stamp_valid;
  logic [StreamIndexW-1:0] stamp_stream[Ports];
  logic [RecordW-1:0] stamp_record[Ports];
  logic [RecordTimeW-1:0] stamp_time[Ports];
  logic record_free_valid;
  logic [StreamIndexW-1:0] record_free_stream;
  logic [Records-1:0] record_free_mask;
  logic [Streams-1:0] pending;
  logic [Streams-1:0] record_full;
  logic [Streams-1:0] waiting;
  logic [Streams-1:0] open;
  logic [SeqW-1:0] probe_seq;
  logic ack_rejected;

  // Selection
  arb_state_e arb_state_q;
  logic [StreamIndexW-1:0] arb_pointer_q;
  logic [StreamIndexW-1:0] candidate_q;
  logic probe_q;
  logic [Streams-1:0] want_retx;
  logic [Streams-1:0] want_probe;
  logic [Streams-1:0] want;
  logic [Streams-1:0] stream_busy_q;
  logic [Ports-1:0] port_busy;
  logic [StreamIndexW-1:0] pick;
  logic [PathW-1:0] candidate_path;
  logic [LenW-1:0] candidate_header;
  logic [SegUnitsW-1:0] candidate_bound;
  logic [LenW-1:0] candidate_frame;
  logic candidate_budget;
  logic [PathW-1:0] candidate_path_next;
  logic [LenW-1:0] candidate_header_next;
  logic [LenW-1:0] candidate_frame_next;
  logic [PathW-1:0] candidate_path_q;
  logic [LenW-1:0] candidate_header_q;
  logic [LenW-1:0] candidate_frame_q;
  logic [PortW-1:0] select_port;
  logic select_want;
  logic select_budget;
  logic select_take;
  logic [PathW-1:0] select_path_q;
  logic [PortW-1:0] select_port_q;
  logic [LenW-1:0] select_frame_q;
  logic issue_retx;
  logic issue_probe;
  logic [PathW-1:0] issue_path;
  logic [PortW-1:0] issue_port;
  logic [LenW-1:0] issue_bytes;

  // Checks in flight
  flight_t flight_q[Ports];
  logic answer_arrive;
  logic [PortIndexW-1:0] answer_port;
  logic answer_ok;
  logic answer_push;
  logic answer_fifo_ready;

  // Activity
  logic wake_q;
  logic window_busy;
  logic window_ram_enable;
  logic request_busy;
  logic select_busy;
  logic output_busy;

  // ========================================================================
  // Configuration snoop
  // ========================================================================

  assign cfg_stream = StreamIndexW'(cfg_wr_i.addr[6+:StreamW]);
  assign cfg_stream_hit = cfg_wr_valid_i &&
      (cfg_wr_i.addr[ApbAddrW-1:6+StreamW] == RegStreamBase[ApbAddrW-1:6+StreamW]) &&
      (int'(cfg_wr_i.addr[6+:StreamW]) < Streams);
  assign seqset_valid = cfg_stream_hit && (cfg_wr_i.addr[5:0] == StrNextSeq);
  assign commit_hit = mode_commit_valid_i && mode_commit_ready_i &&
      (int'(mode_commit_i.stream) < Streams);
  assign commit_stream = StreamIndexW'(mode_commit_i.stream);
  assign commit_layout = header_layout_e'({mode_commit_i.mode.ip_version, mode_commit_i.mode.vlan});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_q <= IntervalReset;
      for (int stream = 0; stream < Streams; stream++) begin
        path_a_q[stream]  <= '0;
        layout_q[stream]  <= LayoutV4;
      end
    end else begin
      if (cfg_wr_valid_i && (cfg_wr_i.addr == RegProbeInterval)) begin
        interval_q <= cfg_wr_i.data[IntervalW-1:0];
      end
      if (commit_hit) begin
        path_a_q[commit_stream] <= mode_commit_i.mode.path_a;
        layout_q[commit_stream] <= commit_layout;
      end
    end
  end

  // ========================================================================
  // Probe scan
  // ========================================================================

  // Every interval a stream without a data grant or probe since the last
  // scan becomes due, so a probe follows one to two intervals after it.
  // The timer counts only while a stream has sequence numbers that are not
  // acknowledged. A stream opens only with a data grant, which marks it
  // active, so the marks and the timer phase left from a closed period
  // cannot make it due early. A data grant also withdraws a due probe.
  assign probe_tick = time_i.tick && (interval_q != '0) && (open != '0);
  assign epoch = probe_tick && (tick_count_q + 1'b1 >= interval_q);
  assign data_grant = grant_rsp_valid_i && (grant_rsp_i.status == GrantOk) &&
      (grant_rsp_i.frame.kind == KindData);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      active_q     <= '0;
      due_q        <= '0;
    end else begin
      logic [Streams-1:0] active;
      logic [Streams-1:0] due;
      active = active_q;
      due    = due_q & open;
      if (interval_q == '0) due = '0;
      if (epoch) begin
        due    = due | (~active & open);
        active = '0;
      end
      if (data_grant) begin
        active[StreamIndexW'(grant_rsp_i.frame.stream)] = 1'b1;
        due[StreamIndexW'(grant_rsp_i.frame.stream)]    = 1'b0;
      end
      if (answer_arrive && answer_ok && flight_q[answer_port].probe) begin
        active[StreamIndexW'(flight_q[answer_port].stream)] = 1'b1;
      end
      if (issue_probe) due[candidate_q] = 1'b0;
      if (seqset_valid) begin
        due[cfg_stream]    = 1'b0;
        active[cfg_stream] = 1'b0;
      end
      active_q <= active;
      due_q    <= due;
      if (probe_tick) tick_count_q <= epoch ? '0 : tick_count_q + 1'b1;
    end
  end

  // Data frames in flight
  //
  // A probe is not selected while a data frame of its stream is granted
  // and has not departed, because the receiver would report that frame
  // missing while it is still on its way. A grant that the scheduler has
  // not seen yet when it takes a probe changes N, and the buffer manager
  // refuses a probe whose N is not its own.
  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      logic [FlightW:0] count;
      count = {1'b0, data_flight_q[stream]};
      if (data_grant && (StreamIndexW'(grant_rsp_i.frame.stream) == StreamIndexW'(stream))) begin
        count = count + 1'b1;
      end
      for (int port = 0; port < Ports; port++) begin
        if (depart_valid_i[port] && (depart_i[port].kind == KindData) &&
            (StreamIndexW'(depart_i[port].stream) == StreamIndexW'(stream))) begin
          count = count - 1'b1;
        end
      end
      data_flight_next[stream]  = count[FlightW-1:0];
      data_flight_range[stream] = !count[FlightW];
      data_out[stream]          = data_flight_q[stream] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < Streams; stream++) data_flight_q[stream] <= '0;
    end else begin
      for (int stream = 0; stream < Streams; stream++) begin
        data_flight_q[stream] <= data_flight_next[stream];
      end
    end
  end

  // ========================================================================
  // Selection
  // ========================================================================

  always_comb begin
    for (int port = 0; port < Ports; port++) port_busy[port] = flight_q[port].busy;
    for (int stream = 0; stream < Streams; stream++) begin
      logic port_free;
      port_free = !port_busy[PortIndexW'(path_port_i[path_a_q[stream]])];
      want_retx[stream] = pending[stream] && !waiting[stream] && !record_full[stream];
      want_probe[stream] = due_q[stream] && open[stream] && !data_out[stream];
      want[stream] = port_free && !stream_busy_q[stream] && (want_retx[stream] || want_probe[stream]);
    end
  end

  always_comb begin
    logic [ 2*Streams-1:0] doubled;
    logic [StreamIndexW:0] index;
    doubled = {want, want} >> arb_pointer_q;
    index   = '0;
    for (int position = Streams - 1; position >= 0; position--) begin
      if (doubled[position]) index = (StreamIndexW + 1)'(position);
    end
    index = index + (StreamIndexW + 1)'(arb_pointer_q);
    if (index >= (StreamIndexW + 1)'(Streams)) index = index - (StreamIndexW + 1)'(Streams);
    pick = index[StreamIndexW-1:0];
  end

  // Budget is compared for the candidate only, one cycle after the pick
  assign candidate_path = path_a_q[candidate_q];
  assign candidate_header = header_bytes(
      ip_version_e'(layout_q[candidate_q][1]), layout_q[candidate_q][0]
  );
  assign candidate_bound = seg_bound_i[candidate_q];
  assign candidate_frame = LenW'({candidate_bound, 6'b0}) + candidate_header;
  assign candidate_budget = (path_tokens_i[candidate_path] >= candidate_frame) &&
      (retx_tokens_i[candidate_path] >= candidate_frame);

  // The candidate's path and lengths are registered during the check and
  // follow commits of the stream, so that the selection offered to the
  // window starts from flops rather than from 128-way multiplexers behind
  // the candidate register. The frame follows a change of the segment bound
  // one cycle late, which is safe because the bound rises only at an alloc
  // and falls only for packets that have left the ring.
  always_comb begin
    header_layout_e layout;
    candidate_path_next = path_a_q[candidate_q];
    layout = layout_q[candidate_q];
    if (commit_hit && (commit_stream == candidate_q)) begin
      candidate_path_next = mode_commit_i.mode.path_a;
      layout = commit_layout;
    end
    candidate_header_next = header_bytes(ip_version_e'(layout[1]), layout[0]);
    candidate_frame_next  = LenW'({candidate_bound, 6'b0}) + candidate_header_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_path_q   <= '0;
      candidate_header_q <= header_bytes(IpV4, 1'b0);
      candidate_frame_q  <= LenW'({SegmentReset, 6'b0}) + header_bytes(IpV4, 1'b0);
    end else begin
      candidate_path_q   <= candidate_path_next;
      candidate_header_q <= candidate_header_next;
      candidate_frame_q  <= candidate_frame_next;
    end
  end

  assign select_port = path_port_i[candidate_path_q];
  assign select_want = !port_busy[PortIndexW'(select_port)] && !stream_busy_q[candidate_q] &&
      (want_retx[candidate_q] || want_probe[candidate_q]);
  assign select_budget = (path_tokens_i[candidate_path_q] >= candidate_frame_q) &&
      (retx_tokens_i[candidate_path_q] >= candidate_frame_q);

  // Budget is compared again while the selection waits for the window. A
  // probe is taken by the window only while the stream is still open,
  // because it carries N of the window's context register.
  assign select_valid = (arb_state_q == ArbSelect) && select_want && select_budget &&
      (!probe_q || want_probe[candidate_q]);
  assign issue_probe = select_valid && select_ready && probe_q;
  assign issue_retx = (arb_state_q != ArbPick) && select_done && select_found;

  // A retransmission keeps the path, port and frame length whose budget and
  // port were compared when the window took the selection. A mode commit
  // while the window reads its words must not move the check to a path and
  // port that were never compared.
  assign select_take = select_valid && select_ready && !probe_q;

  always_ff @(posedge clk) begin
    if (select_take) begin
      select_path_q  <= candidate_path_q;
      select_port_q  <= select_port;
      select_frame_q <= candidate_frame_q;
    end
  end

  assign issue_path  = issue_probe ? candidate_path_q : select_path_q;
  assign issue_port  = issue_probe ? select_port : select_port_q;
  assign issue_bytes = issue_probe ? candidate_header_q : select_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_state_q   <= ArbPick;
      arb_pointer_q <= '0;
      candidate_q   <= '0;
      probe_q       <= 1'b0;
    end else begin
      unique case (arb_state_q)
        ArbPick: begin
          if (!retx_req_valid_o && (want != '0)) begin
            candidate_q <= pick;
            arb_state_q <= ArbCheck;
          end
        end
        ArbCheck: begin
          arb_pointer_q <= candidate_q + 1'b1;
          probe_q       <= !want_retx[candidate_q];
          if (want[candidate_q] && candidate_budget) begin
            arb_state_q <= ArbSelect;
          end else begin
            arb_state_q <= ArbPick;
          end
        end
        ArbSelect: begin
          if (!select_valid) arb_state_q <= ArbPick;
          else if (select_ready) arb_state_q <= (probe_q || select_done) ? ArbPick : ArbWait;
        end
        ArbWait: begin
          if (select_done) arb_state_q <= ArbPick;
        end
        default: arb_state_q <= ArbPick;
      endcase
    end
  end

  // ========================================================================
  // Check request
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_req_valid_o <= 1'b0;
    end else begin
      if (issue_retx || issue_probe) retx_req_valid_o <= 1'b1;
      else if (retx_req_ready_i) retx_req_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_retx || issue_probe) begin
      retx_req_o.stream   <= StreamW'(candidate_q);
      retx_req_o.port     <= issue_port;
      retx_req_o.path     <= issue_path;
      retx_req_o.kind     <= issue_probe ? KindProbe : KindRetx;
      retx_req_o.seq      <= issue_probe ? probe_seq : select_seq;
      retx_req_o.deadline <= '0;
      retx_req_o.slot     <= 1'b0;
    end
  end

  // The budget compared at a selection or probe is claimed on the path at
  // once, and released when the check grants nothing. A selection that ends
  // empty in the cycle it is taken claims nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_claim_valid_o <= 1'b0;
      retx_release_o     <= '0;
    end else begin
      retx_claim_valid_o <= (select_take && !(select_done && !select_found)) || issue_probe;
      for (int port = 0; port < Ports; port++) begin
        retx_release_o[port] <= ((arb_state_q != ArbPick) && !select_take && select_done &&
                                 !select_found && (select_port_q == PortW'(port)))
                             || (answer_arrive && !answer_ok && answer_port == PortIndexW'(port));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_take || issue_probe) begin
      retx_claim_o.path  <= candidate_path_q;
      retx_claim_o.bytes <= issue_probe ? candidate_header_q : candidate_frame_q;
    end
  end

  // ========================================================================
  // Checks in flight
  // ========================================================================

  assign answer_arrive = retx_rsp_valid_i && flight_q[PortIndexW'(retx_rsp_i.frame.port)].busy;
  assign answer_port = PortIndexW'(retx_rsp_i.frame.port);
  assign answer_ok = (retx_rsp_i.status == GrantOk);
  assign answer_push = answer_arrive && !flight_q[answer_port].probe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) flight_q[port] <= '0;
      stream_busy_q <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        flight_t flight;
        flight = flight_q[port];
        if (depart_valid_i[port] && flight.busy &&
            (depart_i[port].stream == flight.stream) &&
            (flight.probe ? (depart_i[port].kind == KindProbe) :
             ((depart_i[port].kind == KindRetx) && (depart_i[port].seq == flight.seq)))) begin
          flight.busy = 1'b0;
        end
        if (answer_arrive && (answer_port == PortIndexW'(port)) && !answer_ok) flight.busy = 1'b0;
        if (record_free_valid && (record_free_stream == StreamIndexW'(flight.stream)) &&
            record_free_mask[flight.record]) begin
          flight.live = 1'b0;
        end
        if ((issue_retx || issue_probe) && (issue_port == PortW'(port))) begin
          flight.busy   = 1'b1;
          flight.probe  = issue_probe;
          flight.live   = issue_retx;
          flight.stream = StreamW'(candidate_q);
          flight.seq    = select_seq;
          flight.record = select_record;
          flight.path   = issue_path;
          flight.bytes  = issue_bytes;
        end
        flight_q[port] <= flight;
      end

      if (answer_arrive) stream_busy_q[StreamIndexW'(retx_rsp_i.frame.stream)] <= 1'b0;
      if (issue_retx || issue_probe) stream_busy_q[candidate_q] <= 1'b1;
    end
  end

  // A retransmission is stamped at its departure unless its record was freed
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      stamp_valid[port] = depart_valid_i[port] && flight_q[port].busy && !flight_q[port].probe &&
          flight_q[port].live && (depart_i[port].kind == KindRetx) &&
          (depart_i[port].stream == flight_q[port].stream) &&
          (depart_i[port].seq == flight_q[port].seq) &&
          !(record_free_valid && (record_free_stream == StreamIndexW'(flight_q[port].stream)) &&
            record_free_mask[flight_q[port].record]);
      stamp_stream[port] = StreamIndexW'(flight_q[port].stream);
      stamp_record[port] = flight_q[port].record;
      stamp_time[port] = depart_i[port].time_low;
    end
  end

  // Two entries hold the answers of both ports while a report runs
  jsn_fifo #(
      .T    (answer_t),
      .DEPTH(2)
  ) u_answers (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(answer_push),
      .in_ready(answer_fifo_ready),
      .in_data({
        retx_rsp_i.frame.stream,
        retx_rsp_i.frame.seq,
        flight_q[answer_port].record,
        retx_rsp_i.status
      }),
      .out_valid(answer_valid),
      .out_ready(answer_ready),
      .out_data(answer_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ========================================================================
  // Window engine
  // ========================================================================

  jsn_retx_window #(
      .Cfg     (Cfg),
      .report_t(report_t),
      .ack_t   (ack_t),
      .event_t (event_t)
  ) u_window (
      .clk                 (clk),
      .rst_n               (rst_n),
      .report_valid_i      (report_valid_i),
      .report_ready_o      (report_ready_o),
      .report_i            (report_i),
      .grant_valid_i       (data_grant),
      .grant_stream_i      (StreamIndexW'(grant_rsp_i.frame.stream)),
      .grant_seq_i         (grant_rsp_i.frame.seq),
      .seqset_valid_i      (seqset_valid),
      .seqset_stream_i     (cfg_stream),
      .seqset_value_i      (cfg_wr_i.data),
      .select_valid_i      (select_valid),
      .select_ready_o      (select_ready),
      .select_stream_i     (candidate_q),
      .select_probe_i      (probe_q),
      .select_path_i       (select_path_q),
      .select_done_o       (select_done),
      .select_found_o      (select_found),
      .select_seq_o        (select_seq),
      .select_record_o     (select_record),
      .answer_valid_i      (answer_valid),
      .answer_ready_o      (answer_ready),
      .answer_stream_i     (StreamIndexW'(answer_head.stream)),
      .answer_seq_i        (answer_head.seq),
      .answer_record_i     (answer_head.record),
      .answer_status_i     (answer_head.status),
      .stamp_valid_i       (stamp_valid),
      .stamp_stream_i      (stamp_stream),
      .stamp_record_i      (stamp_record),
      .stamp_time_i        (stamp_time),
      .record_free_valid_o (record_free_valid),
      .record_free_stream_o(record_free_stream),
      .record_free_mask_o  (record_free_mask),
      .pending_o           (pending),
      .record_full_o       (record_full),
      .waiting_o           (waiting),
      .open_o              (open),
      .probe_seq_o         (probe_seq),
      .ack_valid_o         (ack_valid_o),
      .ack_ready_i         (ack_ready_i),
      .ack_o               (ack_o),
      .unrec_valid_o       (unrec_valid_o),
      .unrec_ready_i       (unrec_ready_i),
      .unrec_o             (unrec_o),
      .ack_rejected_o      (ack_rejected),
      .ram_enable_o        (window_ram_enable),
      .busy_o              (window_busy)
  );

  // ========================================================================
  // Charges, samples and counters
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_charge_valid_o <= 1'b0;
      rate_sample_valid_o <= 1'b0;
      count_o             <= '0;
    end else begin
      retx_charge_valid_o <= answer_arrive && answer_ok;
      rate_sample_valid_o <= report_valid_i && report_ready_o && (report_i.echo_time != '0);
      count_o <= '0;
      count_o[CntAckRejected] <= ack_rejected;
      count_o[CntRetxGranted] <= answer_arrive && answer_ok && !flight_q[answer_port].probe;
      count_o[CntProbes] <= answer_arrive && answer_ok && flight_q[answer_port].probe;
      count_o[CntUnrecoverable] <= unrec_valid_o && unrec_ready_i;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_arrive && answer_ok) begin
      retx_charge_o.path  <= flight_q[answer_port].path;
      retx_charge_o.bytes <= flight_q[answer_port].bytes;
    end
    if (report_valid_i && report_ready_o) begin
      rate_sample_o.path          <= report_i.path;
      rate_sample_o.loss_fraction <= report_i.loss_fraction;
      rate_sample_o.rtt           <= time_i.tod[31:0] - report_i.echo_time;
      rate_sample_o.take_time     <= time_i.tod[31:0];
    end
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // The first edge after reset makes the answer and NEXT_SEQ queues ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wake_q <= 1'b1;
    else wake_q <= 1'b0;
  end

  // A due mark of a stream that closed, or of a timer turned off, is
  // cleared at the next edge
  assign due_stale = ((due_q & ~open) != '0) || ((interval_q == '0) && (due_q != '0));

  assign request_busy = cfg_wr_valid_i || report_valid_i || data_grant || retx_rsp_valid_i ||
      (depart_valid_i != '0) || (mode_commit_valid_i && mode_commit_ready_i);

  // A stream that wants a check or probe keeps the selection polling the
  // budget, which other units change while the gate is closed
  assign select_busy = (want != '0) || (arb_state_q != ArbPick) || probe_tick || due_stale;

  assign output_busy = retx_req_valid_o || retx_charge_valid_o || rate_sample_valid_o ||
      retx_claim_valid_o || (retx_release_o != '0) || (count_o != '0) || answer_valid;

  assign active_o = wake_q || request_busy || select_busy || output_busy || window_busy;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  // Activity, seen only while the gate is open unless CLOCK_ENABLE holds it
  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_wr_valid_i || report_valid_i || data_grant || retx_rsp_valid_i ||
                   (depart_valid_i != '0) || (mode_commit_valid_i && mode_commit_ready_i) |->
                   active_o)
  else $error("jsn_retx: input valid while inactive");

  a_active_rams :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !active_o |-> !window_ram_enable)
  else $error("jsn_retx: RAM enabled while inactive");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_req_valid_o && !retx_req_ready_i |=> retx_req_valid_o && $stable(
      retx_req_o
  ))
  else $error("jsn_retx: check request changed before it was taken");

  a_one_per_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (issue_retx || issue_probe) |-> !port_busy[PortIndexW'(issue_port)])
  else $error("jsn_retx: second check in flight on port %0d", issue_port);

  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> answer_fifo_ready)
  else $error("jsn_retx: check answer lost");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) retx_rsp_valid_i |-> answer_arrive)
  else $error("jsn_retx: check answer on a port with nothing in flight");

  a_candidate_config :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (arb_state_q inside {ArbSelect, ArbWait}) |->
                   (candidate_path_q == candidate_path) && (candidate_header_q == candidate_header) &&
                   ((candidate_frame_q == candidate_frame) ||
                    (candidate_bound != $past(candidate_bound))))
  else $error("jsn_retx: registered configuration differs from the candidate's");

  a_data_flight_range :
  assert property (@(posedge clk) disable iff (!rst_n) data_flight_range == '1)
  else $error("jsn_retx: data departure with no data frame in flight");

  a_probe_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) issue_probe |-> !data_out[candidate_q])
  else $error("jsn_retx: probe of stream %0d with a data frame in flight", candidate_q);

  a_issue_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_retx |-> !waiting[candidate_q] && !stream_busy_q[candidate_q])
  else $error("jsn_retx: check for a stream that is not eligible");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
