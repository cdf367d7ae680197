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
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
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
  logic   [   NumPorts-1:0][FetchFrames-1:0] entry_match;
  logic                                      desc_hit;
  logic   [      PathW-1:0]                  desc_path;
  logic   [     FrameW-1:0]                  desc_header;
  logic   [   ReserveW-1:0]                  desc_offset;
  logic   [     FrameW-1:0]                  desc_length;
  logic   [   NumPorts-1:0]                  pop;
  logic   [     FrameW-1:0]                  pop_length        [   NumPorts];
  logic                                      grant_ok;
  logic   [   NumPorts-1:0]                  pending_valid;
  logic                                      charge_pick_valid;
  logic   [   PortIdxW-1:0]                  charge_port;
  logic   [   ReserveW-1:0]                  desc_delta;
  logic   [   ReserveW-1:0]                  rsp_delta;

  function automatic logic data_kind(input frame_kind_e kind);
    return (kind == KindData) || (kind == KindParity);
  endfunction

  assign grant_ok   = rsp_valid_i && rsp_ok_i;

  // Descriptor match: the one frame of its stream not yet described. A
  // parity frame has no descriptor and counts at its grant length.
  assign desc_frame = desc_valid_i && (desc_i.kind == KindData);
  assign desc_port  = desc_i.port;

  // The match is one-hot, so the matched entry's fields are taken by an
  // AND-OR over both ports. Each entry's header bytes less its reserved
  // length are formed from its flops ahead of the match, which leaves one
  // addition behind it.
  always_comb begin
    desc_path   = '0;
    desc_header = '0;
    desc_offset = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned index = 0; index < FetchFrames; index++) begin
        logic [FrameW-1:0] header;
        header = header_bytes(entry[port][index].ipv6, entry[port][index].vlan);
        entry_match[port][index] = (desc_port == PortW'(port)) && occupied[port][index]
                                && !entry[port][index].described
                                && (entry[port][index].stream == desc_i.stream);
        desc_path = desc_path | ({PathW{entry_match[port][index]}} & entry[port][index].path);
        desc_header = desc_header | ({FrameW{entry_match[port][index]}} & header);
        desc_offset = desc_offset | ({ReserveW{entry_match[port][index]}}
                                     & (ReserveW'(header) - ReserveW'(entry[port][index].length)));
      end
    end
    for (int unsigned index = 0; index < FetchFrames; index++) begin
      desc_match[index] = entry_match[desc_port][index];
    end
  end

  assign desc_hit    = desc_frame && (|desc_match);
  assign desc_length = FrameW'(desc_i.length) + desc_header;
  assign desc_delta  = ReserveW'(desc_i.length) + desc_offset;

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
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned index = 0; index < FetchFrames; index++) begin
        if (desc_frame && entry_match[port][index]) begin
          entry[port][index].described <= 1'b1;
          entry[port][index].length    <= desc_length;
        end
      end
    end
  end

  // ========================================================================
  // Frame lengths
  // ========================================================================

  assign frame_valid_o = desc_hit;
  assign frame_stream_o = desc_i.stream;
  assign frame_length_o = desc_length;

  // ========================================================================
  // Port budgets
  // ========================================================================

  assign rsp_delta = rsp_ok_i ? ReserveW'(rsp_maximum_i) - ReserveW'(rsp_reserve_i)
                              : ReserveW'(0) - ReserveW'(rsp_reserve_i);

  // A frame counts at its pick's maximum frame, then at the granted mode's
  // maximum frame, then at its length until its first beat leaves.
  //
  // The pick arrives last, so the sums with and without it are both formed
  // and an AND-OR takes one. A mux would let synthesis share the two adders
  // and put the pick in front of one of them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        frames[port] <= '0;
        bytes[port]  <= '0;
      end
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        logic                   add;
        logic                   answered;
        logic                   failed;
        logic                   described;
        logic [FetchBytesW-1:0] early;
        logic [FetchBytesW-1:0] late;
        logic [FetchBytesW-1:0] with_pick;
        add = pick_valid_i && (pick_port_i == PortW'(port));
        answered = rsp_valid_i && (rsp_port_i == PortW'(port));
        failed = answered && !rsp_ok_i;
        described = desc_hit && (desc_port == PortW'(port));

        early = bytes[port] + (described ? FetchBytesW'(desc_delta) : '0);
        late = (answered ? FetchBytesW'(rsp_delta) : '0)
             - (pop[port] ? FetchBytesW'(pop_length[port]) : '0);
        with_pick = early + FetchBytesW'(pick_frame_i);
        if (add || answered || described || pop[port]) begin
          bytes[port] <= ({FetchBytesW{add}} & (with_pick + late))
                       | ({FetchBytesW{!add}} & (early + late));
        end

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
  // bit 31 clocks the unit, so the signed difference never wraps. Only the
  // sign of each difference is used, which needs no zero detect.
  logic [NumPorts-1:0] wire_passed;
  logic [NumPorts-1:0] ahead_passed;

  function automatic logic [FrameW-1:0] wire_cycles(input logic [FrameW-1:0] length);
    return (length + FrameW'(31)) >> WireShift;
  endfunction

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      logic [DeadlineW-1:0] since_end;
      since_end = now_i - wire_end[port];
      wire_passed[port] = !since_end[DeadlineW-1];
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
        end else if (wire_busy[port] && wire_passed[port]) begin
          wire_busy[port] <= 1'b0;
        end
      end
    end
  end

  // A port is due once its counted bytes divided by 32 and the rest of the
  // frame on its wire come to at most PickAhead cycles. The rest of the wire
  // is at most PickAhead less the counted cycles once the counter has
  // reached the wire end less that margin, so the margin is taken off the
  // registered end and the counter is compared once.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      logic [DeadlineW-1:0] since_limit;
      since_limit = now_i - (wire_end[port] - DeadlineW'(PickAhead)
                             + DeadlineW'(bytes[port] >> WireShift));
      ahead_passed[port] = !since_limit[DeadlineW-1];
    end
  end

  // The pick checks the value of the previous cycle, which keeps the cycle
  // counter off the pick path. A stale value moves a pick by one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_due_o <= '1;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        fetch_due_o[port] <= ((bytes[port] >> WireShift) <= FetchBytesW'(PickAhead))
                          && (!wire_busy[port] || wire_passed[port] || ahead_passed[port]);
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

  // The pick is added last, as in the port budgets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned path = 0; path < NumPaths; path++) reserved[path] <= '0;
    end else begin
      for (int unsigned path = 0; path < NumPaths; path++) begin
        logic                picked;
        logic                answered;
        logic                described;
        logic                charged;
        logic [ReserveW-1:0] early;
        logic [ReserveW-1:0] with_pick;
        picked = pick_valid_i && (pick_path_i == PathW'(path));
        answered = rsp_valid_i && (rsp_pick_path_i == PathW'(path));
        described = desc_hit && (desc_path == PathW'(path));
        charged   = release_line[ChargeDelay-1].valid
                 && (release_line[ChargeDelay-1].path == PathW'(path));

        early = reserved[path] + (described ? desc_delta : '0)
              - (charged ? ReserveW'(release_line[ChargeDelay-1].bytes) : '0);
        with_pick = early + ReserveW'(pick_frame_i);
        early = early + (answered ? rsp_delta : '0);
        with_pick = with_pick + (answered ? rsp_delta : '0);
        if (picked || answered || described || charged) begin
          reserved[path] <= ({ReserveW{picked}} & with_pick) | ({ReserveW{!picked}} & early);
        end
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
