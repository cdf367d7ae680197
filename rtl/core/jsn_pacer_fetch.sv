// ==========================================================================
// jsn_pacer_fetch.sv : fetched-ahead frames, path reservations and charges
// ==========================================================================

module jsn_pacer_fetch
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg          = JsnCfgDefault,
    parameter type      desc_info_t  = jsn_pkg::desc_info_t,
    parameter type      depart_t     = jsn_pkg::depart_t,
    parameter type      path_debit_t = jsn_pkg::path_debit_t
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [DeadlineW-1:0] now_i,

    // Picks
    input logic              pick_valid_i,
    input logic [ PortW-1:0] pick_port_i,
    input logic [ PathW-1:0] pick_path_i,
    input logic [FrameW-1:0] pick_frame_i,

    // Grant responses
    input logic               rsp_valid_i,
    input logic               rsp_ok_i,
    input logic               rsp_parity_i,
    input logic [StreamW-1:0] rsp_stream_i,
    input logic [  PortW-1:0] rsp_port_i,
    input logic [  PathW-1:0] rsp_pick_path_i,
    input logic [ FrameW-1:0] rsp_reserve_i,
    input logic [  PathW-1:0] rsp_path_i,
    input logic               rsp_ipv6_i,
    input logic               rsp_vlan_i,
    input logic [ FrameW-1:0] rsp_maximum_i,

    // Read engine and framers
    input logic                           desc_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the path is the one kept from the grant
    input desc_info_t                     desc_i,
    input depart_t                        depart_i      [Cfg.num_ports],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [Cfg.num_ports-1:0] depart_valid_i,

    // Frame lengths and departure charges
    output logic                      frame_valid_o,
    output logic        [StreamW-1:0] frame_stream_o,
    output logic        [ FrameW-1:0] frame_length_o,
    output logic                      charge_valid_o,
    output path_debit_t               charge_o,

    // Budgets
    output logic [Cfg.num_ports-1:0][FetchBytesW-1:0] fetch_bytes_o,
    output logic [Cfg.num_ports-1:0]                  fetch_full_o,
    output logic [Cfg.num_ports-1:0]                  fetch_due_o,
    output logic [Cfg.num_paths-1:0][   ReserveW-1:0] reserved_o,

    output logic busy_o
);

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumPaths = Cfg.num_paths;
  localparam int unsigned DeltaW = FetchBytesW + 2;
  localparam int unsigned ReserveDeltaW = ReserveW + 2;
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned AheadW = FetchBytesW - 5 + 2;
  localparam int unsigned WireShift = 5;  // 32 bytes per cycle on the port

  typedef struct packed {
    logic               described;
    logic [StreamW-1:0] stream;
    logic [PathW-1:0]   path;
    logic               ipv6;
    logic               vlan;
    logic [FrameW-1:0]  length;
  } entry_t;

  typedef struct packed {
    logic              valid;
    logic [PathW-1:0]  path;
    logic [FrameW-1:0] bytes;
  } debit_t;

  // ========================================================================
  // Granted frames per port in departure order
  // ========================================================================

  entry_t                                    entry             [   NumPorts] [FetchFrames];
  logic   [   NumPorts-1:0][FetchFrames-1:0] occupied;
  logic   [FetchIndexW-1:0]                  write_ptr         [   NumPorts];
  logic   [FetchIndexW-1:0]                  read_ptr          [   NumPorts];
  logic   [FetchCountW-1:0]                  frames            [   NumPorts];
  logic   [FetchBytesW-1:0]                  bytes             [   NumPorts];
  logic   [   ReserveW-1:0]                  reserved          [   NumPaths];
  debit_t                                    pending           [   NumPorts];
  logic   [     FrameW-1:0]                  pending_reserved  [   NumPorts];
  debit_t                                    release_line      [ChargeDelay];
  logic   [   NumPorts-1:0]                  wire_busy;
  logic   [  DeadlineW-1:0]                  wire_end          [   NumPorts];

  logic                                      desc_frame;
  logic   [      PortW-1:0]                  desc_port;
  logic   [FetchFrames-1:0]                  desc_match;
  logic                                      desc_hit;
  logic   [FetchIndexW-1:0]                  desc_index;
  logic   [      PathW-1:0]                  desc_path;
  logic   [     FrameW-1:0]                  desc_reserved;
  logic   [     FrameW-1:0]                  desc_length;
  logic   [   NumPorts-1:0]                  pop;
  logic   [     FrameW-1:0]                  pop_length        [   NumPorts];
  logic                                      grant_ok;
  logic   [   NumPorts-1:0]                  pending_valid;
  logic                                      charge_pick_valid;
  logic   [   PortIdxW-1:0]                  charge_port;

  function automatic logic data_kind(input frame_kind_e kind);
    return (kind == KindData) || (kind == KindParity);
  endfunction

  assign grant_ok   = rsp_valid_i && rsp_ok_i;

  // Descriptor match: the one frame of its stream not yet described. A
  // parity frame has no descriptor and counts at its grant length.
  assign desc_frame = desc_valid_i && (desc_i.kind == KindData);
  assign desc_port  = desc_i.port;

  always_comb begin
    desc_index = '0;
    for (int unsigned index = 0; index < FetchFrames; index++) begin
      desc_match[index] = occupied[desc_port][index] && !entry[desc_port][index].described
                       && (entry[desc_port][index].stream == desc_i.stream);
    end
    for (int index = int'(FetchFrames) - 1; index >= 0; index--) begin
      if (desc_match[index]) desc_index = FetchIndexW'(index);
    end
  end

  assign desc_hit = desc_frame && (|desc_match);
  assign desc_path = entry[desc_port][desc_index].path;
  assign desc_reserved = entry[desc_port][desc_index].length;
  assign desc_length = FrameW'(desc_i.length) + header_bytes(
      entry[desc_port][desc_index].ipv6, entry[desc_port][desc_index].vlan
  );

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      pop[port]        = depart_valid_i[port] && data_kind(depart_i[port].kind);
      pop_length[port] = entry[port][read_ptr[port]].length;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied <= '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        write_ptr[port] <= '0;
        read_ptr[port]  <= '0;
      end
    end else begin
      if (grant_ok) begin
        occupied[rsp_port_i][write_ptr[rsp_port_i]] <= 1'b1;
        write_ptr[rsp_port_i] <= write_ptr[rsp_port_i] + 1'b1;
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (pop[port]) begin
          occupied[port][read_ptr[port]] <= 1'b0;
          read_ptr[port] <= read_ptr[port] + 1'b1;
        end
      end
    end
  end

  // Entry fields load only at a grant or a descriptor
  always_ff @(posedge clk) begin
    if (grant_ok) begin
      entry[rsp_port_i][write_ptr[rsp_port_i]] <= '{
          described: rsp_parity_i,
          stream: rsp_stream_i,
          path: rsp_path_i,
          ipv6: rsp_ipv6_i,
          vlan: rsp_vlan_i,
          length: rsp_maximum_i
      };
    end
    if (desc_hit) begin
      entry[desc_port][desc_index].described <= 1'b1;
      entry[desc_port][desc_index].length    <= desc_length;
    end
  end

  // ========================================================================
  // Frame lengths
  // ========================================================================

  assign frame_valid_o  = desc_hit;
  assign frame_stream_o = desc_i.stream;
  assign frame_length_o = desc_length;

  // ========================================================================
  // Port budgets
  // ========================================================================

  // A frame counts at its pick's maximum frame, then at the granted mode's
  // maximum frame, then at its length until its first beat leaves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        frames[port] <= '0;
        bytes[port]  <= '0;
      end
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        logic signed [DeltaW-1:0] delta;
        logic                     add;
        logic                     failed;
        delta  = '0;
        add    = pick_valid_i && (pick_port_i == PortW'(port));
        failed = rsp_valid_i && !rsp_ok_i && (rsp_port_i == PortW'(port));
        if (add) delta = delta + DeltaW'(pick_frame_i);
        if (rsp_valid_i && rsp_port_i == PortW'(port)) begin
          delta = delta - DeltaW'(rsp_reserve_i);
          if (rsp_ok_i) delta = delta + DeltaW'(rsp_maximum_i);
        end
        if (desc_hit && desc_port == PortW'(port)) begin
          delta = delta + DeltaW'(desc_length) - DeltaW'(desc_reserved);
        end
        if (pop[port]) delta = delta - DeltaW'(pop_length[port]);
        if (delta != '0) bytes[port] <= FetchBytesW'(DeltaW'(bytes[port]) + delta);

        // A departure and a failed grant of one port can meet in a cycle
        frames[port] <= frames[port] + FetchCountW'(add) - FetchCountW'(pop[port])
                      - FetchCountW'(failed);
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      fetch_bytes_o[port] = bytes[port];
      fetch_full_o[port]  = (frames[port] >= FetchCountW'(FetchLimit));
    end
  end

  // ========================================================================
  // Pick timing
  // ========================================================================

  // The end of the frame on the wire is kept as a cycle count and compared
  // with the counter, so no clock is needed while a frame leaves. Every
  // clocked cycle clears an end that has passed, and a change of counter
  // bit 31 clocks the unit, so the signed difference never wraps.
  logic signed [DeadlineW-1:0] wire_left[NumPorts];

  function automatic logic [FrameW-1:0] wire_cycles(input logic [FrameW-1:0] length);
    return (length + FrameW'(31)) >> WireShift;
  endfunction

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      wire_left[port] = wire_end[port] - now_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_busy <= '0;
      for (int unsigned port = 0; port < NumPorts; port++) wire_end[port] <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (pop[port]) begin
          wire_busy[port] <= 1'b1;
          wire_end[port]  <= now_i + DeadlineW'(wire_cycles(pop_length[port]));
        end else if (wire_busy[port] && wire_left[port] <= 0) begin
          wire_busy[port] <= 1'b0;
        end
      end
    end
  end

  // The pick checks the value of the previous cycle, which keeps the cycle
  // counter off the pick path. A stale value moves a pick by one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_due_o <= '1;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        logic [AheadW-1:0] ahead;
        ahead = AheadW'(bytes[port] >> WireShift);
        if (wire_busy[port] && wire_left[port] > 0) begin
          ahead = ahead + AheadW'(wire_left[port][FrameW-WireShift:0]);
        end
        fetch_due_o[port] <= (ahead <= AheadW'(PickAhead));
      end
    end
  end

  // ========================================================================
  // Departure charges
  // ========================================================================

  // A departing frame waits here for the single charge port. Both ports can
  // depart in one cycle, but a frame takes at least three cycles on its
  // port, so one register per port and a round-robin pick lose no charge.
  // The charge is the length in the frame's headers, while the release is
  // what the frame reserved, which for a parity frame is its maximum.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NumPorts; port++) pending[port] <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (pop[port]) begin
          pending[port] <= '{
              valid: 1'b1,
              path: entry[port][read_ptr[port]].path,
              bytes: FrameW'(depart_i[port].bytes)
          };
        end else if (charge_pick_valid && charge_port == PortIdxW'(port)) begin
          pending[port].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (pop[port]) pending_reserved[port] <= pop_length[port];
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) pending_valid[port] = pending[port].valid;
  end

  jsn_pacer_rr #(
      .WIDTH(NumPorts)
  ) u_charge_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .request_i(pending_valid),
      .take_i   (1'b1),
      .valid_o  (charge_pick_valid),
      .index_o  (charge_port)
  );

  assign charge_valid_o = charge_pick_valid;
  assign charge_o.path  = pending[charge_port].path;
  assign charge_o.bytes = pending[charge_port].bytes;

  // ========================================================================
  // Path reservations
  // ========================================================================

  // A frame holds its maximum frame against its path from the pick, its
  // length from its descriptor, and keeps it until its departure charge
  // shows in the tokens. The charge takes five cycles in jsn_pathrate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < ChargeDelay; stage++) release_line[stage] <= '0;
    end else begin
      release_line[0].valid <= charge_valid_o;
      if (charge_valid_o) begin
        release_line[0].path  <= charge_o.path;
        release_line[0].bytes <= pending_reserved[charge_port];
      end
      for (int unsigned stage = 1; stage < ChargeDelay; stage++) begin
        release_line[stage].valid <= release_line[stage-1].valid;
        if (release_line[stage-1].valid) begin
          release_line[stage].path  <= release_line[stage-1].path;
          release_line[stage].bytes <= release_line[stage-1].bytes;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned path = 0; path < NumPaths; path++) reserved[path] <= '0;
    end else begin
      for (int unsigned path = 0; path < NumPaths; path++) begin
        logic signed [ReserveDeltaW-1:0] delta;
        delta = '0;

        // Pick
        if (pick_valid_i && pick_path_i == PathW'(path)) begin
          delta = delta + ReserveDeltaW'(pick_frame_i);
        end

        // Grant response, released at once unless granted
        if (rsp_valid_i && rsp_pick_path_i == PathW'(path)) begin
          delta = delta - ReserveDeltaW'(rsp_reserve_i);
          if (rsp_ok_i) delta = delta + ReserveDeltaW'(rsp_maximum_i);
        end

        // Descriptor
        if (desc_hit && desc_path == PathW'(path)) begin
          delta = delta + ReserveDeltaW'(desc_length) - ReserveDeltaW'(desc_reserved);
        end

        // Charge in the tokens
        if (release_line[ChargeDelay-1].valid && release_line[ChargeDelay-1].path == PathW'(path))
        begin
          delta = delta - ReserveDeltaW'(release_line[ChargeDelay-1].bytes);
        end

        if (delta != '0) reserved[path] <= ReserveW'(ReserveDeltaW'(reserved[path]) + delta);
      end
    end
  end

  always_comb begin
    for (int unsigned path = 0; path < NumPaths; path++) reserved_o[path] = reserved[path];
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // Charges waiting for the charge port and reservations still to release
  always_comb begin
    busy_o = |pending_valid;
    for (int unsigned stage = 0; stage < ChargeDelay; stage++) begin
      busy_o = busy_o || release_line[stage].valid;
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_desc_matched :
  assert property (@(posedge clk) disable iff (!rst_n) desc_frame |-> $onehot(desc_match))
  else $error("jsn_pacer_fetch: descriptor of stream %0d matches no granted frame", desc_i.stream);

  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_ok |-> !occupied[rsp_port_i][write_ptr[rsp_port_i]])
  else $error("jsn_pacer_fetch: port %0d granted beyond its fetch-ahead frames", rsp_port_i);

  a_charge_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(|(pop & pending_valid & ~(NumPorts'(charge_pick_valid) << charge_port))))
  else $error("jsn_pacer_fetch: departure charge overwritten before it was sent");

  a_pick_room :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_i |-> !fetch_full_o[pick_port_i])
  else $error("jsn_pacer_fetch: pick on port %0d with every frame in use", pick_port_i);

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_checks
    a_depart_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pop[port] |-> occupied[port][read_ptr[port]]
                     && entry[port][read_ptr[port]].described
                     && entry[port][read_ptr[port]].stream == depart_i[port].stream)
    else
      $error(
          "jsn_pacer_fetch: port %0d departure of stream %0d is not its next described frame",
          port,
          depart_i[port].stream
      );

    a_data_charge :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pop[port] && depart_i[port].kind == KindData
                     |-> FrameW'(depart_i[port].bytes) == pop_length[port])
    else
      $error(
          "jsn_pacer_fetch: port %0d data frame of stream %0d leaves with %0d bytes, described with %0d",
          port,
          depart_i[port].stream,
          depart_i[port].bytes,
          pop_length[port]
      );

    a_bytes_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bytes[port] <= FetchBytesW'(Cfg.egress_buf_beats * BeatBytes + 2 * MaxPayload))
    else $error("jsn_pacer_fetch: port %0d fetch-ahead bytes out of range", port);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
