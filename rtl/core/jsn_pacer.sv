// ==========================================================================
// jsn_pacer.sv : pacing scheduler with timing wheel and port choice
// ==========================================================================

module jsn_pacer
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg             = JsnCfgDefault,
    parameter type      sendable_note_t = jsn_pkg::sendable_note_t,
    parameter type      mode_commit_t   = jsn_pkg::mode_commit_t,
    parameter type      grant_req_t     = jsn_pkg::grant_req_t,
    parameter type      grant_rsp_t     = jsn_pkg::grant_rsp_t,
    parameter type      desc_info_t     = jsn_pkg::desc_info_t,
    parameter type      depart_t        = jsn_pkg::depart_t,
    parameter type      path_debit_t    = jsn_pkg::path_debit_t,
    parameter type      group_close_t   = jsn_pkg::group_close_t,
    parameter type      parity_done_t   = jsn_pkg::parity_done_t
) (
    input logic       clk,
    input logic       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the cycle counter paces
    input time_t      time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       cfg_wr_valid_i,
    input cfg_write_t cfg_wr_i,

    // Buffer manager
    input  logic           [SegUnitsW-1:0] seg_bound_i        [Cfg.num_streams],
    input  logic           sendable_valid_i,
    input  sendable_note_t sendable_i,
    input  logic           mode_commit_valid_i,
    input  logic           mode_commit_ready_i,
    input  mode_commit_t   mode_commit_i,
    output logic           grant_req_valid_o,
    input  logic           grant_req_ready_i,
    output grant_req_t     grant_req_o,
    input  logic           grant_rsp_valid_i,
    input  grant_rsp_t     grant_rsp_i,
    input  logic           group_close_valid_i,
    input  group_close_t   group_close_i,

    // Read engine and framers
    input logic                             desc_valid_i,
    input desc_info_t                       desc_i,
    input logic         [Cfg.num_ports-1:0] depart_valid_i,
    input depart_t                          depart_i           [Cfg.num_ports],
    input logic         [Cfg.num_ports-1:0] parity_done_valid_i,
    input parity_done_t                     parity_done_i      [Cfg.num_ports],

    // Path rate
    output logic                                        charge_valid_o,
    output path_debit_t                                 charge_o,
    input  logic        [Cfg.num_paths-1:0][ PortW-1:0] path_port_i,
    input  logic        [Cfg.num_paths-1:0][TokenW-1:0] path_tokens_i,
    input  logic        [Cfg.num_paths-1:0][ RateW-1:0] path_rate_i,
    output logic        [Cfg.num_paths-1:0][  LenW-1:0] retx_path_tokens_o,

    output count_pulse_t count_o,
    output logic active_o
);

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam int unsigned NumPaths = Cfg.num_paths;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned PathIdxW = (NumPaths > 1) ? $clog2(NumPaths) : 1;
  localparam int unsigned EpochW = IdealIntW - 32;
  localparam int unsigned AgeSpanW = 38;
  localparam int unsigned DescDepth = 4;
  localparam int unsigned OutstandingDepth = 4;

  localparam logic [LeadW-1:0] LeadReset = 16'd240;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [FrameW-1:0]  frame;
  } desc_op_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [FrameW-1:0]  frame;
    logic               requeue;
  } event_op_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [PortW-1:0]   port;
    logic [PathW-1:0]   path;
    logic               parity;
    logic               slot;
    logic [FrameW-1:0]  reserve;
  } outstanding_t;

  // ========================================================================
  // Time
  // ========================================================================

  logic [   EpochW-1:0] epoch;
  logic                 cycle_high;
  logic [IdealIntW-1:0] now;
  logic                 age_tick;
  logic                 cycle_turn;

  // The 32-bit cycle counter is extended so that the slowest rate's
  // inter-frame gap of about 2^37 cycles compares without wrapping.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch      <= '0;
      cycle_high <= 1'b0;
    end else begin
      cycle_high <= time_i.cycle[31];
      if (cycle_high && !time_i.cycle[31]) epoch <= epoch + 1'b1;
    end
  end

`ifdef JSN_TB_TIME_HOOK
  // Testbench preset of the wrap count, added after the register so that
  // the epoch keeps its one driver
  logic [EpochW-1:0] hook_wraps = '0;

  task automatic preset_wraps(input logic [EpochW-1:0] wraps);
    hook_wraps = wraps - epoch;
  endtask

  assign now = {epoch + hook_wraps, time_i.cycle};
`else
  assign now = {epoch, time_i.cycle};
`endif

  assign age_tick   = (now[AgeSpanW-1:0] == '0);
  assign cycle_turn = (cycle_high != time_i.cycle[31]);

  // ========================================================================
  // Configuration
  // ========================================================================

  logic              stream_hit;
  logic [IndexW-1:0] cfg_stream;
  logic [       5:0] cfg_offset;
  logic              rate_write;
  logic [ LeadW-1:0] lead;

  assign stream_hit = cfg_wr_valid_i
                   && (cfg_wr_i.addr[ApbAddrW-1:13] == RegStreamBase[ApbAddrW-1:13])
                   && (int'(cfg_wr_i.addr[12:6]) < int'(NumStreams));
  assign cfg_stream = IndexW'(cfg_wr_i.addr[12:6]);
  assign cfg_offset = cfg_wr_i.addr[5:0];
  assign rate_write = stream_hit && (cfg_offset == StrRate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead <= LeadReset;
    end else if (cfg_wr_valid_i && cfg_wr_i.addr == RegPacerLead) begin
      lead <= cfg_wr_i.data[LeadW-1:0];
    end
  end

  // ========================================================================
  // Per-stream state
  // ========================================================================

  stream_state_e                                  state          [NumStreams];
  logic          [     PathW-1:0]                 path           [NumStreams];
  logic          [     PathW-1:0]                 path_b         [NumStreams];
  logic          [NumStreams-1:0]                 two_path;
  logic                                           ipv6           [NumStreams];
  logic                                           vlan           [NumStreams];
  logic          [NumStreams-1:0]                 rate_zero;
  logic          [NumStreams-1:0]                 idle;
  logic          [NumStreams-1:0]                 fresh;
  logic          [NumStreams-1:0]                 has_packets;
  logic          [NumStreams-1:0]                 start_request;
  logic          [NumStreams-1:0]                 next_parity;
  logic          [NumStreams-1:0]                 next_slot;
  logic          [NumStreams-1:0]                 hold_slot;
  logic          [NumStreams-1:0]                 owed_any;
  logic          [NumStreams-1:0]                 split_positive;
  logic          [NumStreams-1:0]                 split_busy;
  logic          [NumStreams-1:0][1:0]            owed;
  logic          [NumStreams-1:0][1:0]            slot_wait;
  logic          [NumStreams-1:0][1:0][PathW-1:0] group_path;
  logic                                           commit_taken;

  assign commit_taken = mode_commit_valid_i && mode_commit_ready_i;

  function automatic logic [FrameW-1:0] stream_max_frame(input logic [IndexW-1:0] stream);
    return max_frame_bytes(seg_bound_i[stream], ipv6[stream], vlan[stream]);
  endfunction

  function automatic logic [PortW-1:0] stream_port(input logic [IndexW-1:0] stream);
    return path_port_i[PathIdxW'(path[stream])];
  endfunction

  jsn_pacer_mode #(
      .Cfg          (Cfg),
      .mode_commit_t(mode_commit_t)
  ) u_mode (
      .clk             (clk),
      .rst_n           (rst_n),
      .commit_valid_i  (commit_taken),
      .commit_i        (mode_commit_i),
      .path_o          (path),
      .path_b_o        (path_b),
      .two_path_o      (two_path),
      .ipv6_o          (ipv6),
      .vlan_o          (vlan)
  );

  // ========================================================================
  // Sendable counts
  // ========================================================================

  outstanding_t              outstanding;
  logic                      outstanding_valid;
  logic                      rsp_valid;
  logic                      rsp_ok;
  logic                      rsp_stale;
  logic                      rsp_wait;
  logic                      rsp_empty;
  logic                      rsp_parity;
  logic         [IndexW-1:0] rsp_stream;
  logic         [IndexW-1:0] sched_index;
  logic                      sched_packets;

  assign rsp_valid  = grant_rsp_valid_i;
  assign rsp_ok     = (grant_rsp_i.status == GrantOk);
  assign rsp_stale  = (grant_rsp_i.status == GrantStale);
  assign rsp_wait   = (grant_rsp_i.status == GrantWait);
  assign rsp_empty  = !rsp_ok && !rsp_stale && !rsp_wait;
  assign rsp_parity = outstanding.parity;
  assign rsp_stream = IndexW'(outstanding.stream);

  jsn_pacer_count #(
      .Cfg(Cfg)
  ) u_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .note_valid_i  (sendable_valid_i),
      .note_stream_i (IndexW'(sendable_i.stream)),
      .note_dropped_i(sendable_i.dropped),
      .rsp_valid_i   (rsp_valid),
      .rsp_stream_i  (rsp_stream),
      .rsp_ok_i      (rsp_ok),
      .rsp_empty_i   (rsp_empty),
      .rsp_parity_i  (rsp_parity),
      .query_stream_i(sched_index),
      .query_more_o  (sched_packets),
      .has_packets_o (has_packets)
  );

  // ========================================================================
  // Reciprocal unit
  // ========================================================================

  logic               recip_valid;
  logic               recip_ready;
  logic [StreamW-1:0] recip_stream;
  logic [ RecipW-1:0] recip_value;
  logic               recip_zero;
  logic               recip_busy;

  jsn_pacer_recip #(
      .Cfg(Cfg)
  ) u_recip (
      .clk             (clk),
      .rst_n           (rst_n),
      .rate_wr_valid_i (rate_write),
      .rate_wr_stream_i(StreamW'(cfg_stream)),
      .rate_wr_value_i (cfg_wr_i.data),
      .recip_valid_o   (recip_valid),
      .recip_ready_i   (recip_ready),
      .recip_stream_o  (recip_stream),
      .recip_o         (recip_value),
      .recip_zero_o    (recip_zero),
      .busy_o          (recip_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_zero <= '1;
    end else if (recip_valid && recip_ready) begin
      rate_zero[IndexW'(recip_stream)] <= recip_zero;
    end
  end

  // ========================================================================
  // Schedule starts
  // ========================================================================

  logic                    start_valid;
  logic                    start_ready;
  logic       [IndexW-1:0] start_index;
  start_req_t              start_req;

  // A stream at rate 0 still runs for the parity frames it owes
  assign start_request = idle & ((has_packets & ~rate_zero) | owed_any);

  jsn_pacer_rr #(
      .WIDTH(NumStreams)
  ) u_start_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .request_i(start_request),
      .take_i   (start_ready),
      .valid_o  (start_valid),
      .index_o  (start_index)
  );

  assign start_req.stream    = StreamW'(start_index);
  assign start_req.max_frame = stream_max_frame(start_index);
  assign start_req.port      = stream_port(start_index);
  assign start_req.fresh     = fresh[start_index];

  // ========================================================================
  // Departure updates
  // ========================================================================

  desc_op_t desc_in;
  desc_op_t desc_out;
  logic     desc_data;
  logic     desc_out_valid;
  logic     desc_out_ready;
  logic     desc_in_ready;

  jsn_fifo #(
      .T    (desc_op_t),
      .DEPTH(DescDepth)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_data),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(desc_out_valid),
      .out_ready(desc_out_ready),
      .out_data (desc_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Parity advances and requeues share a queue, because a response and a
  // descriptor can arrive in one cycle
  event_op_t event_in;
  event_op_t event_out;
  logic      event_push;
  logic      event_out_valid;
  logic      event_out_ready;
  logic      event_in_ready;

  jsn_fifo #(
      .T    (event_op_t),
      .DEPTH(DescDepth)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_push),
      .in_ready (event_in_ready),
      .in_data  (event_in),
      .out_valid(event_out_valid),
      .out_ready(event_out_ready),
      .out_data (event_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ========================================================================
  // Parity groups
  // ========================================================================

  logic                credit_valid;
  logic                credit_ready;
  logic [ StreamW-1:0] credit_stream;
  logic                credit_slot;
  logic [CorrectW-1:0] credit_bytes;
  logic [  FrameW-1:0] rsp_maximum;
  logic                parity_busy;

  jsn_pacer_parity #(
      .Cfg          (Cfg),
      .group_close_t(group_close_t),
      .parity_done_t(parity_done_t)
  ) u_parity (
      .clk            (clk),
      .rst_n          (rst_n),
      .close_valid_i  (group_close_valid_i),
      .close_i        (group_close_i),
      .rsp_valid_i    (rsp_valid && rsp_parity && (rsp_ok || rsp_empty)),
      .rsp_ok_i       (rsp_ok),
      .rsp_stream_i   (outstanding.stream),
      .rsp_slot_i     (outstanding.slot),
      .rsp_port_i     (outstanding.port),
      .rsp_bytes_i    (rsp_maximum),
      .done_valid_i   (parity_done_valid_i),
      .done_i         (parity_done_i),
      .owed_o         (owed),
      .wait_o         (slot_wait),
      .path_o         (group_path),
      .credit_valid_o (credit_valid),
      .credit_ready_i (credit_ready),
      .credit_stream_o(credit_stream),
      .credit_slot_o  (credit_slot),
      .credit_bytes_o (credit_bytes),
      .busy_o         (parity_busy)
  );

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      owed_any[stream] = |owed[stream];
    end
  end

  // ========================================================================
  // Two-path split
  // ========================================================================

  logic              split_update;
  logic [IndexW-1:0] split_stream;
  logic [ RateW-1:0] split_rate;
  logic              split_active;

  // A frame on path A grows the accumulator by its length times the rate of
  // path B, and a frame on path B shrinks it by its length times the rate
  // of path A
  assign split_stream = IndexW'(desc_in.stream);
  assign split_update = desc_data && two_path[split_stream];
  assign split_rate = next_slot[split_stream] ? path_rate_i[PathIdxW'(path[split_stream])]
                                              : path_rate_i[PathIdxW'(path_b[split_stream])];

  jsn_pacer_split #(
      .Cfg(Cfg)
  ) u_split (
      .clk            (clk),
      .rst_n          (rst_n),
      .update_valid_i (split_update),
      .update_stream_i(desc_in.stream),
      .update_slot_i  (next_slot[split_stream]),
      .update_length_i(desc_in.frame),
      .update_rate_i  (split_rate),
      .clear_valid_i  (commit_taken),
      .clear_stream_i (mode_commit_i.stream),
      .positive_o     (split_positive),
      .busy_o         (split_busy),
      .update_busy_o  (split_active)
  );

  // ========================================================================
  // Ideal-time pipeline and phase search
  // ========================================================================

  logic                                            place_req_valid;
  place_req_t                                      place_req;
  logic                                            place_busy;
  logic                                            place_done_valid;
  logic                                            place_done_ready;
  logic        [ StreamW-1:0]                      place_done_stream;
  logic        [  IdealW-1:0]                      place_done_ideal;
  logic                                            sched_valid;
  logic        [ StreamW-1:0]                      sched_stream;
  /* verilator lint_off UNUSEDSIGNAL */  // the wheel works in whole cycles
  logic        [  IdealW-1:0]                      sched_ideal;
  /* verilator lint_on UNUSEDSIGNAL */
  sched_kind_e                                     sched_kind;
  logic                                            sched_slot;
  logic        [ BucketW-1:0]                      wheel_cur;
  logic        [NumPorts-1:0][Cfg.wheel_slots-1:0] wheel_occupancy;
  logic                                            sched_busy;

  jsn_pacer_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .now_i              (now),
      .desc_valid_i       (desc_out_valid),
      .desc_ready_o       (desc_out_ready),
      .desc_stream_i      (desc_out.stream),
      .desc_frame_i       (desc_out.frame),
      .event_valid_i      (event_out_valid),
      .event_ready_o      (event_out_ready),
      .event_stream_i     (event_out.stream),
      .event_frame_i      (event_out.frame),
      .event_requeue_i    (event_out.requeue),
      .credit_valid_i     (credit_valid),
      .credit_ready_o     (credit_ready),
      .credit_stream_i    (credit_stream),
      .credit_slot_i      (credit_slot),
      .credit_bytes_i     (credit_bytes),
      .start_valid_i      (start_valid),
      .start_ready_o      (start_ready),
      .start_i            (start_req),
      .recip_valid_i      (recip_valid),
      .recip_ready_o      (recip_ready),
      .recip_stream_i     (recip_stream),
      .recip_i            (recip_value),
      .recip_zero_i       (recip_zero),
      .place_req_valid_o  (place_req_valid),
      .place_req_o        (place_req),
      .place_busy_i       (place_busy),
      .place_done_valid_i (place_done_valid),
      .place_done_ready_o (place_done_ready),
      .place_done_stream_i(place_done_stream),
      .place_done_ideal_i (place_done_ideal),
      .sched_valid_o      (sched_valid),
      .sched_stream_o     (sched_stream),
      .sched_ideal_o      (sched_ideal),
      .sched_kind_o       (sched_kind),
      .sched_slot_o       (sched_slot),
      .busy_o             (sched_busy)
  );

  jsn_pacer_place #(
      .Cfg(Cfg)
  ) u_place (
      .clk          (clk),
      .rst_n        (rst_n),
      .lead_i       (lead),
      .cur_i        (wheel_cur),
      .occupancy_i  (wheel_occupancy),
      .req_valid_i  (place_req_valid),
      .req_i        (place_req),
      .busy_o       (place_busy),
      .done_valid_o (place_done_valid),
      .done_ready_i (place_done_ready),
      .done_stream_o(place_done_stream),
      .done_ideal_o (place_done_ideal)
  );

  // ========================================================================
  // Wheel insert
  // ========================================================================

  logic                        sched_go;
  logic          [BucketW-1:0] release_tag;
  logic                        insert_valid;
  wheel_insert_t               insert;
  logic                        insert_behind;
  logic          [BucketW-1:0] next_bucket;
  logic signed   [BucketW-1:0] next_distance;

  logic                        sched_more;
  logic                        sched_unhold;

  // An update with nothing left to send parks the stream instead. A
  // correction sends on only the stream it releases from its hold.
  assign sched_index  = IndexW'(sched_stream);
  assign sched_more   = (sched_packets && !rate_zero[sched_index]) || owed_any[sched_index];
  assign sched_unhold = (state[sched_index] == StHold) && (hold_slot[sched_index] == sched_slot);

  always_comb begin
    unique case (sched_kind)
      SchedKeep, SchedPlace: sched_go = 1'b1;
      SchedCredit:           sched_go = sched_unhold && sched_more;
      default:               sched_go = sched_more;
    endcase
  end
  assign release_tag   = BucketW'((sched_ideal[IdealW-1:FracW] - IdealIntW'(lead)) >> BucketShift);

  // The insert is used in the cycle after this one, whose counter is one
  // higher, so whether its bucket has come is decided here
  assign next_bucket   = BucketW'((now + IdealIntW'(1)) >> BucketShift);
  assign next_distance = next_bucket - release_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_valid  <= 1'b0;
      insert        <= '0;
      insert_behind <= 1'b0;
    end else begin
      insert_valid <= sched_valid && sched_go;
      if (sched_valid && sched_go) begin
        insert_behind <= !next_distance[BucketW-1];
        insert.stream <= sched_stream;
        insert.tag    <= release_tag;
        insert.key    <= sched_ideal[FracW+:KeyW];
        insert.port   <= stream_port(sched_index);
      end
    end
  end

  // ========================================================================
  // Wheel and ready lists
  // ========================================================================

  logic                             release_valid;
  logic [ StreamW-1:0]              release_stream;
  logic [    KeyW-1:0]              release_key;
  logic [  IndexW-1:0]              release_index;
  logic                             push_valid;
  logic [NumPaths-1:0]              head_valid;
  logic [NumPaths-1:0][StreamW-1:0] head_stream;
  logic [NumPaths-1:0][   KeyW-1:0] head_key;
  logic [NumPaths-1:0][ FrameW-1:0] head_frame;
  logic                             wheel_busy;
  logic                             ready_busy;

  jsn_pacer_wheel #(
      .Cfg(Cfg)
  ) u_wheel (
      .clk             (clk),
      .rst_n           (rst_n),
      .now_bucket_i    (now[IdealIntW-1:BucketShift]),
      .insert_valid_i  (insert_valid),
      .insert_i        (insert),
      .insert_behind_i (insert_behind),
      .release_valid_o (release_valid),
      .release_stream_o(release_stream),
      .release_key_o   (release_key),
      .cur_o           (wheel_cur),
      .occupancy_o     (wheel_occupancy),
      .busy_o          (wheel_busy)
  );

  // ========================================================================
  // Next frame of a released stream
  // ========================================================================

  logic              release_parity;
  logic              release_slot;
  logic              release_hold;
  logic [ PathW-1:0] release_path;
  logic [FrameW-1:0] release_frame;

  // Owed parity goes first, slot A before slot B. A data frame takes path B
  // of a two-path stream while the accumulator is positive, and waits on a
  // slot whose last group has not had its parity done.
  assign release_index = IndexW'(release_stream);
  assign release_parity = owed_any[release_index];
  assign release_slot   = release_parity ? !owed[release_index][0]
                        : (two_path[release_index] && split_positive[release_index]);
  assign release_hold = !release_parity && slot_wait[release_index][release_slot];

  always_comb begin
    if (release_parity) begin
      release_path = group_path[release_index][release_slot];
      release_frame =
          parity_frame_bytes(seg_bound_i[release_index], ipv6[release_index], vlan[release_index]);
    end else begin
      release_path  = release_slot ? path_b[release_index] : path[release_index];
      release_frame = stream_max_frame(release_index);
    end
  end

  // A stream whose rate went to zero leaves at its release, unless parity
  // frames are owed
  assign push_valid = release_valid && (!rate_zero[release_index] || release_parity)
                   && !release_hold;

  logic               pick_valid;
  logic [  PortW-1:0] pick_port;
  logic [  PathW-1:0] pick_path;
  logic [StreamW-1:0] pick_stream;

  jsn_pacer_ready #(
      .Cfg(Cfg)
  ) u_ready (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_i (push_valid),
      .push_stream_i(release_stream),
      .push_path_i  (release_path),
      .push_key_i   (release_key),
      .push_frame_i (release_frame),
      .pop_valid_i  (pick_valid),
      .pop_path_i   (pick_path),
      .head_valid_o (head_valid),
      .head_stream_o(head_stream),
      .head_key_o   (head_key),
      .head_frame_o (head_frame),
      .busy_o       (ready_busy)
  );

  // ========================================================================
  // Port choice
  // ========================================================================

  logic                                          grant_space;
  logic         [ NumPorts-1:0][FetchBytesW-1:0] fetch_bytes;
  logic         [ NumPorts-1:0]                  fetch_full;
  logic         [ NumPorts-1:0]                  fetch_due;
  logic         [ NumPaths-1:0][   ReserveW-1:0] reserved;
  logic         [   FrameW-1:0]                  pick_frame;
  logic         [DeadlineW-1:0]                  pick_deadline;
  logic                                          req_in_ready;
  logic                                          outstanding_in_ready;
  grant_req_t                                    req_in;
  outstanding_t                                  outstanding_in;
  logic                                          port_busy;

  // Tokens left to a retransmission or probe once the frames picked are
  // covered. A pick of this cycle and every head that this cycle's turn may
  // pick in the next one count as picked, so a check never takes bytes that
  // a pick decided in the same cycle counts on.
  //
  // The pick and the eligible bits arrive late, the first behind the port
  // check of path_port_i and the second behind a compare of the same input
  // tokens. All four remainders are therefore formed from registered claims
  // and the two bits only select one, so the path from path_tokens_i to the
  // output is one subtraction and a select. The select is an AND-OR,
  // because synthesis shares the four subtractions behind a mux and puts
  // the eligible compare in front of the shared one.
  logic         [ NumPaths-1:0]                  port_eligible;

  // A claim above the tokens' range leaves nothing, so the subtraction is
  // only TokenW bits wide. Its upper half is formed for both borrows and
  // picked by the borrow of the lower half. The retransmit scheduler
  // compares with one maximum frame, so a remainder past LenW bits is cut
  // to its top. The halves are joined by an AND-OR for the same reason.
  localparam int unsigned LowW = TokenW / 2;
  localparam int unsigned HighW = TokenW - LowW;

  function automatic logic [LenW-1:0] tokens_left(input logic [TokenW-1:0] tokens,
                                                  input logic [ReserveW+1:0] claimed);
    logic [   LowW:0] low;
    logic [  HighW:0] high;
    logic [  HighW:0] high_borrow;
    logic [TokenW-1:0] left;
    low = {1'b0, tokens[LowW-1:0]} - {1'b0, claimed[LowW-1:0]};
    high = {1'b0, tokens[TokenW-1:LowW]} - {1'b0, claimed[TokenW-1:LowW]};
    high_borrow = {1'b0, tokens[TokenW-1:LowW]} + ~{1'b0, claimed[TokenW-1:LowW]};
    high = ({(HighW + 1) {low[LowW]}} & high_borrow) | ({(HighW + 1) {!low[LowW]}} & high);
    if (claimed[ReserveW+1:TokenW] != '0 || high[HighW]) return '0;
    left = {high[HighW-1:0], low[LowW-1:0]};
    return (left[TokenW-1:LenW] != '0) ? '1 : left[LenW-1:0];
  endfunction

  always_comb begin
    for (int unsigned path_index = 0; path_index < NumPaths; path_index++) begin
      logic [ReserveW+1:0] claimed;
      logic [ReserveW+1:0] claimed_pick;
      logic [    LenW-1:0] left         [4];
      logic                picked;
      claimed = (ReserveW + 2)'(reserved[path_index]);
      claimed_pick = claimed + (ReserveW + 2)'(pick_frame);
      left[0] = tokens_left(path_tokens_i[path_index], claimed);
      left[1] =
          tokens_left(path_tokens_i[path_index], claimed + (ReserveW + 2)'(head_frame[path_index]));
      left[2] = tokens_left(path_tokens_i[path_index], claimed_pick);
      left[3] = tokens_left(path_tokens_i[path_index],
                            claimed_pick + (ReserveW + 2)'(head_frame[path_index]));
      picked = pick_valid && (pick_path == PathW'(path_index));
      retx_path_tokens_o[path_index] =
          ({LenW{!picked && !port_eligible[path_index]}} & left[0])
        | ({LenW{!picked && port_eligible[path_index]}} & left[1])
        | ({LenW{picked && !port_eligible[path_index]}} & left[2])
        | ({LenW{picked && port_eligible[path_index]}} & left[3]);
    end
  end

  jsn_pacer_port #(
      .Cfg(Cfg)
  ) u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .now_i          (time_i.cycle),
      .head_valid_i   (head_valid),
      .head_stream_i  (head_stream),
      .head_key_i     (head_key),
      .head_frame_i   (head_frame),
      .path_port_i    (path_port_i),
      .path_tokens_i  (path_tokens_i),
      .reserved_i     (reserved),
      .fetch_bytes_i  (fetch_bytes),
      .fetch_full_i   (fetch_full),
      .fetch_due_i    (fetch_due),
      .grant_space_i  (grant_space),
      .pick_valid_o   (pick_valid),
      .pick_port_o    (pick_port),
      .pick_path_o    (pick_path),
      .pick_stream_o  (pick_stream),
      .pick_frame_o   (pick_frame),
      .pick_deadline_o(pick_deadline),
      .eligible_o     (port_eligible),
      .busy_o         (port_busy)
  );

  // ========================================================================
  // Grants
  // ========================================================================

  assign grant_space = req_in_ready && outstanding_in_ready;

  logic [IndexW-1:0] pick_index;

  assign pick_index = IndexW'(pick_stream);

  always_comb begin
    req_in          = '0;
    req_in.stream   = pick_stream;
    req_in.port     = pick_port;
    req_in.kind     = next_parity[pick_index] ? KindParity : KindData;
    req_in.path     = pick_path;
    req_in.slot     = next_slot[pick_index];
    req_in.deadline = pick_deadline;
  end

  assign outstanding_in.stream  = pick_stream;
  assign outstanding_in.port    = pick_port;
  assign outstanding_in.path    = pick_path;
  assign outstanding_in.parity  = next_parity[pick_index];
  assign outstanding_in.slot    = next_slot[pick_index];
  assign outstanding_in.reserve = pick_frame;

  jsn_fifo #(
      .T           (grant_req_t),
      .DEPTH       (NumPorts),
      .FALL_THROUGH(1'b0)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pick_valid),
      .in_ready (req_in_ready),
      .in_data  (req_in),
      .out_valid(grant_req_valid_o),
      .out_ready(grant_req_ready_i),
      .out_data (grant_req_o),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  jsn_fifo #(
      .T    (outstanding_t),
      .DEPTH(OutstandingDepth)
  ) u_outstanding_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pick_valid),
      .in_ready (outstanding_in_ready),
      .in_data  (outstanding_in),
      .out_valid(outstanding_valid),
      .out_ready(grant_rsp_valid_i),
      .out_data (outstanding),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A granted frame reserves its maximum on the path until its departure
  // charge, which is the length in its headers
  logic rsp_ipv6;

  assign rsp_ipv6 = (grant_rsp_i.frame.mode.ip_version == IpV6);
  assign rsp_maximum = rsp_parity ? parity_frame_bytes(
      seg_bound_i[rsp_stream], rsp_ipv6, grant_rsp_i.frame.mode.vlan
  ) : max_frame_bytes(
      seg_bound_i[rsp_stream], rsp_ipv6, grant_rsp_i.frame.mode.vlan
  );

  // A wait sends the frame round again, behind the parity frames that the
  // close has since made owed, and it holds at its release until the
  // group's parity done
  assign event_push = rsp_valid && ((rsp_parity && rsp_ok) || rsp_wait);
  assign event_in.stream = outstanding.stream;
  assign event_in.frame = rsp_maximum;
  assign event_in.requeue = rsp_wait;

  // ========================================================================
  // Fetch-ahead frames
  // ========================================================================

  logic fetch_busy;

  jsn_pacer_fetch #(
      .Cfg         (Cfg),
      .desc_info_t (desc_info_t),
      .depart_t    (depart_t),
      .path_debit_t(path_debit_t)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .now_i          (time_i.cycle),
      .pick_valid_i   (pick_valid),
      .pick_port_i    (pick_port),
      .pick_path_i    (pick_path),
      .pick_frame_i   (pick_frame),
      .rsp_valid_i    (rsp_valid),
      .rsp_ok_i       (rsp_ok),
      .rsp_parity_i   (rsp_parity),
      .rsp_stream_i   (outstanding.stream),
      .rsp_port_i     (outstanding.port),
      .rsp_pick_path_i(outstanding.path),
      .rsp_reserve_i  (outstanding.reserve),
      .rsp_path_i     (grant_rsp_i.frame.path),
      .rsp_ipv6_i     (rsp_ipv6),
      .rsp_vlan_i     (grant_rsp_i.frame.mode.vlan),
      .rsp_maximum_i  (rsp_maximum),
      .desc_valid_i   (desc_valid_i),
      .desc_i         (desc_i),
      .depart_valid_i (depart_valid_i),
      .depart_i       (depart_i),
      .frame_valid_o  (desc_data),
      .frame_stream_o (desc_in.stream),
      .frame_length_o (desc_in.frame),
      .charge_valid_o (charge_valid_o),
      .charge_o       (charge_o),
      .fetch_bytes_o  (fetch_bytes),
      .fetch_full_o   (fetch_full),
      .fetch_due_o    (fetch_due),
      .reserved_o     (reserved),
      .busy_o         (fetch_busy)
  );

  // ========================================================================
  // Stream state
  // ========================================================================

  jsn_pacer_state #(
      .Cfg(Cfg)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .age_tick_i      (age_tick),
      .start_valid_i   (start_valid && start_ready),
      .start_stream_i  (start_index),
      .sched_valid_i   (sched_valid && (sched_kind != SchedCredit || sched_unhold)),
      .sched_stream_i  (sched_index),
      .sched_go_i      (sched_go),
      .sched_renew_i   (sched_kind == SchedDesc || sched_kind == SchedPlace),
      .release_valid_i (release_valid),
      .release_stream_i(release_index),
      .release_parity_i(release_parity),
      .release_slot_i  (release_slot),
      .release_park_i  (rate_zero[release_index] && !release_parity),
      .release_hold_i  (release_hold),
      .pick_valid_i    (pick_valid),
      .pick_stream_i   (pick_index),
      .rsp_valid_i     (rsp_valid),
      .rsp_stream_i    (rsp_stream),
      .rsp_resched_i   (rsp_wait || (rsp_ok && rsp_parity)),
      .rsp_fail_i      (!rsp_ok),
      .desc_valid_i    (desc_data),
      .desc_stream_i   (IndexW'(desc_in.stream)),
      .state_o         (state),
      .idle_o          (idle),
      .fresh_o         (fresh),
      .next_parity_o   (next_parity),
      .next_slot_o     (next_slot),
      .hold_slot_o     (hold_slot)
  );

  assign count_o = '0;

  // ========================================================================
  // Activity
  // ========================================================================

  // Streams on the wheel, held on a slot or waiting for a descriptor need
  // no edge. The wheel and the port choice open the gate again from the
  // cycle counter, the tokens and the reservations.
  logic input_valid;

  assign input_valid = cfg_wr_valid_i || sendable_valid_i || mode_commit_valid_i
                    || grant_rsp_valid_i || group_close_valid_i || desc_valid_i
                    || (|depart_valid_i) || (|parity_done_valid_i);

  assign active_o = input_valid || cycle_turn || age_tick || start_valid || recip_busy
                 || desc_out_valid || event_out_valid || sched_busy || place_busy
                 || insert_valid || wheel_busy || ready_busy || port_busy
                 || grant_req_valid_o || outstanding_valid || fetch_busy || parity_busy
                 || split_active;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_grant_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_req_valid_o && !grant_req_ready_i |=> grant_req_valid_o
                   && $stable(
      grant_req_o
  ))
  else $error("jsn_pacer: grant request changed before it was taken");

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) grant_rsp_valid_i |-> outstanding_valid)
  else $error("jsn_pacer: grant response with no request outstanding");

  a_response_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_rsp_valid_i && rsp_ok |-> grant_rsp_i.frame.stream == outstanding.stream
                   && grant_rsp_i.frame.port == outstanding.port)
  else
    $error(
        "jsn_pacer: grant response for stream %0d, request was %0d",
        grant_rsp_i.frame.stream,
        outstanding.stream
    );

  a_response_path :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_rsp_valid_i && rsp_ok |-> grant_rsp_i.frame.path == outstanding.path)
  else
    $error(
        "jsn_pacer: stream %0d granted on path %0d, picked for path %0d",
        outstanding.stream,
        grant_rsp_i.frame.path,
        outstanding.path
    );

  a_response_status :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_rsp_valid_i |-> rsp_ok || rsp_stale || rsp_wait
                   || grant_rsp_i.status == GrantEmpty)
  else $error("jsn_pacer: grant status %0d on a data grant", grant_rsp_i.status);

  a_response_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_rsp_valid_i && rsp_ok |-> (grant_rsp_i.frame.kind == KindParity)
                   == rsp_parity)
  else $error("jsn_pacer: grant of stream %0d answered with another kind", outstanding.stream);

  a_parity_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_rsp_valid_i && rsp_parity |-> !rsp_wait && !rsp_stale)
  else $error("jsn_pacer: parity grant of stream %0d answered wait or stale", outstanding.stream);

  a_event_fifo_space :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_in_ready)
  else $error("jsn_pacer: event queue overflow");

  a_release_settled :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> !split_busy[release_index])
  else $error("jsn_pacer: stream %0d released with its split update in flight", release_index);

  a_update_from_sched :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_valid && (sched_kind == SchedDesc || sched_kind == SchedRequeue)
                   |-> state[sched_index] == StSched)
  else $error("jsn_pacer: update of stream %0d that is not waiting for one", sched_index);

  a_hold_no_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid && release_hold |-> !owed_any[release_index])
  else $error("jsn_pacer: stream %0d held with parity owed", release_index);

  // The wrap count follows the counter one cycle late, so the cycle after a
  // wrap is left out
  a_insert_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   insert_valid && !(cycle_high && !time_i.cycle[31]) |-> insert_behind == !($signed(
      now[IdealIntW-1:BucketShift] - insert.tag
  ) < 0))
  else
    $error("jsn_pacer: precomputed release of stream %0d differs from the counter", insert.stream);

  a_desc_fifo_space :
  assert property (@(posedge clk) disable iff (!rst_n) desc_data |-> desc_in_ready)
  else $error("jsn_pacer: descriptor queue overflow");

  a_desc_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_data |-> state[IndexW'(desc_in.stream)] == StFlight)
  else $error("jsn_pacer: descriptor for stream %0d with no frame in flight", desc_in.stream);

  a_start_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_valid && (sched_kind == SchedKeep || sched_kind == SchedPlace)
                   |-> state[sched_index] == StStart)
  else $error("jsn_pacer: start result for stream %0d not starting", sched_index);

  a_release_from_wheel :
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid |-> state[release_index] == StWheel)
  else $error("jsn_pacer: release of stream %0d not on the wheel", release_index);

  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid |-> state[IndexW'(pick_stream)] == StReady)
  else $error("jsn_pacer: pick of stream %0d not ready", pick_stream);

  a_idle_flag :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> state[start_index] == StIdle)
  else $error("jsn_pacer: start of stream %0d that is not idle", start_index);

  a_empty_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && !rsp_ok |-> state[rsp_stream] == StFlight)
  else $error("jsn_pacer: empty grant for stream %0d not in flight", rsp_stream);

  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) input_valid |-> active_o)
  else $error("jsn_pacer: input valid while the unit is inactive");

  a_active_rams :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rate_write || desc_data || push_valid || pick_valid || insert_valid |-> active_o)
  else $error("jsn_pacer: RAM access while the unit is inactive");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
