// ==========================================================================
// jsn_tb_mac_sink.sv : egress MAC sink with drops and pcap output
// ==========================================================================

module jsn_tb_mac_sink
  import jsn_tlm_pkg::*;
#(
    parameter int Port = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         engine_rst_n,
    input  logic [ 63:0] tod_ns,
    input  logic [ 63:0] cycle,
    input  logic         tvalid,
    output logic         tready,
    input  logic [255:0] tdata,
    input  logic [ 31:0] tkeep,
    input  logic         tlast,
    input  logic         tuser
);

  // ========================================================================
  // Settings
  // ========================================================================

  ready_mode_e        ready_mode = ReadyAlways;
  int unsigned        ready_percent = 100;
  int unsigned        ready_period = 64;
  int unsigned        ready_low = 16;
  int unsigned        stall_per_mille = 5;
  int unsigned        stall_max = 400;

  drop_mode_e         drop_mode = DropNone;
  int unsigned        drop_per_mille = 20;
  int unsigned        drop_burst_gap = 50;
  int unsigned        drop_burst_len = 3;
  int unsigned        drop_seqs                [$];
  int                 seq_offset = -1;

  // Drops by application header, on top of the mode above. Data frames
  // whose sequence number is in drop_data_seqs lose their first
  // transmission, and each entry of drop_retx_seqs loses one
  // retransmission of its number. A parity frame is lost when its
  // parity_drop_key is in drop_parity. drop_stream limits all three to one
  // stream.
  int                 drop_stream = -1;
  int unsigned        drop_data_seqs           [$];
  int unsigned        drop_retx_seqs           [$];
  int unsigned        drop_parity              [$];
  int                 outage_stream = -1;

  // ========================================================================
  // Captured frames
  // ========================================================================

  egress_frame        frames                   [$];
  int unsigned        frame_count;
  int unsigned        aborted_count;
  int unsigned        dropped_count;
  egress_frame        open_frame;
  logic        [63:0] tod_register;
  int unsigned        stall_left;
  int                 pcap_file;
  int unsigned        pcap_records;
  bit                 after_reset;
  int unsigned        reset_aborts;
  int unsigned        first_beat_errors;
  bit                 in_frame;
  int unsigned        underruns;
  bit                 engine_reset;
  bit                 guard_owed;
  bit                 held_owed;
  bit                 held_first;
  bit                 waiting;
  int unsigned        held_beats;
  int unsigned        guard_ends;
  int unsigned        guard_errors;

  initial begin
    tready            = 1'b0;
    frame_count       = 0;
    aborted_count     = 0;
    dropped_count     = 0;
    reset_aborts      = 0;
    first_beat_errors = 0;
    in_frame          = 1'b0;
    underruns         = 0;
    after_reset       = 1'b0;
    engine_reset      = 1'b0;
    guard_owed        = 1'b0;
    held_owed         = 1'b0;
    held_first        = 1'b0;
    waiting           = 1'b0;
    held_beats        = 0;
    guard_ends        = 0;
    guard_errors      = 0;
    pcap_file         = 0;
    pcap_records      = 0;
    stall_left        = 0;
  end

  // ========================================================================
  // Ready pattern
  // ========================================================================

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        tready <= 1'b0;
        continue;
      end
      case (ready_mode)
        ReadyRandom: tready <= ($urandom % 100) < ready_percent;
        ReadyPeriodic: tready <= (cycle % 64'(ready_period)) >= 64'(ready_low);
        ReadyStalls: begin
          if (stall_left == 0 && ($urandom % 1000) < stall_per_mille)
            stall_left = 1 + $urandom % stall_max;
          tready <= stall_left == 0 && ($urandom % 100) < ready_percent;
          if (stall_left != 0) stall_left--;
        end
        default: tready <= 1'b1;
      endcase
    end
  end

  // ========================================================================
  // Drop decision
  // ========================================================================

  // Frames are dropped as a network would lose them: they stay in the
  // capture queue and the pcap file, marked dropped.
  function automatic bit drop_frame(egress_frame frame);
    int unsigned seq;
    if (drop_by_header(frame)) return 1'b1;
    case (drop_mode)
      DropRandom: return ($urandom % 1000) < drop_per_mille;
      DropBurst: return (frame_count % (drop_burst_gap + drop_burst_len)) >= drop_burst_gap;
      DropSequence: begin
        if (seq_offset < 0 || frame.bytes.size() < seq_offset + 4) return 1'b0;
        seq = {
          frame.bytes[seq_offset],
          frame.bytes[seq_offset+1],
          frame.bytes[seq_offset+2],
          frame.bytes[seq_offset+3]
        };
        foreach (drop_seqs[i]) if (drop_seqs[i] == seq) return 1'b1;
        return 1'b0;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit drop_by_header(egress_frame frame);
    int          app;
    app_header_t header;
    frame_kind_e kind;
    app = app_offset(frame.bytes);
    if (app < 0 || frame.bytes.size() < app + AppHeaderBytes) return 1'b0;
    header = parse_app_header(frame.bytes, app);
    kind   = header_kind(header);
    if (outage_stream >= 0 && int'(header.stream) == outage_stream) return 1'b1;
    if (drop_stream >= 0 && int'(header.stream) != drop_stream) return 1'b0;
    if (kind == FrameData) foreach (drop_data_seqs[i]) if (drop_data_seqs[i] == header.seq) return 1'b1;
    if (kind == FrameParity)
      foreach (drop_parity[i])
        if (drop_parity[i] == parity_drop_key(int'(header.stream), header.group, header.index))
          return 1'b1;
    if (kind == FrameRetx) begin
      foreach (drop_retx_seqs[i]) begin
        if (drop_retx_seqs[i] == header.seq) begin
          drop_retx_seqs.delete(i);
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // ========================================================================
  // Capture
  // ========================================================================

  // The departure time is the time-of-day register when the first beat is
  // accepted, which holds tod_ns of the cycle before.
  // At an engine reset a beat that waited without TREADY at the edge
  // before is held and taken unchanged.
  // A frame still open after it is ended by one guard beat with TLAST,
  // TUSER and TKEEP of 1. A frame cut by the reset is not compared with
  // the model or written to the pcap file. The first beat after every
  // reset must be a lone abort beat.
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        after_reset  = 1'b1;
        in_frame     = 1'b0;
        guard_owed   = 1'b0;
        held_owed    = 1'b0;
        engine_reset = 1'b0;
        open_frame   = null;
      end else if (!engine_rst_n && !engine_reset) begin
        held_first  = after_reset && waiting;
        after_reset = 1'b1;
        held_owed   = waiting;
        guard_owed  = in_frame || waiting;
      end
      engine_reset = rst_n && !engine_rst_n;
      waiting      = rst_n && tvalid && !tready;

      // Once a frame has started TVALID must stay high up to TLAST
      if (rst_n && in_frame && !tvalid) begin
        underruns++;
        tb_fail($sformatf("egress port %0d underrun: TVALID low inside a frame at cycle %0d",
                          Port, cycle));
      end
      if (rst_n && tvalid && tready) in_frame = !tlast;

      if (rst_n && tvalid && tready) begin
        if (open_frame == null) begin
          open_frame               = new();
          open_frame.port          = Port;
          open_frame.first_cycle   = cycle;
          open_frame.departure_tod = tod_register;
        end
        if (held_owed) begin
          held_owed = 1'b0;
          held_beats++;
          guard_owed = !tlast;
          if (held_first) begin
            if (tlast && tuser && tkeep == 32'h1) reset_aborts++;
            else first_beat_errors++;
          end else if (tlast) begin
            guard_ends++;
          end
          open_frame.reset_abort = 1'b1;
        end else if (guard_owed) begin
          if (!(tlast && tuser && tkeep == 32'h1)) begin
            guard_errors++;
            tb_fail($sformatf(
                    "egress port %0d: beat in reset with TLAST %b, TUSER %b, TKEEP %h at cycle %0d",
                    Port, tlast, tuser, tkeep, cycle));
          end
          guard_ends++;
          open_frame.reset_abort = 1'b1;
          guard_owed = 1'b0;
        end else if (!engine_rst_n) begin
          guard_errors++;
          tb_fail($sformatf("egress port %0d: beat in reset with no frame to end, cycle %0d",
                            Port, cycle));
        end else if (after_reset) begin
          if (tlast && tuser && tkeep == 32'h1) begin
            reset_aborts++;
            open_frame.reset_abort = 1'b1;
          end else begin
            first_beat_errors++;
          end
          after_reset = 1'b0;
        end
        for (int i = 0; i < EgressBytes; i++)
        if (tkeep[i]) open_frame.bytes.push_back(tdata[8*i+:8]);
        if (tlast) begin
          open_frame.last_cycle = cycle;
          open_frame.aborted    = tuser;
          if (tuser) begin
            aborted_count++;
          end else if (!open_frame.reset_abort) begin
            open_frame.dropped = drop_frame(open_frame);
            if (open_frame.dropped) dropped_count++;
            pcap_record(open_frame);
          end
          frames.push_back(open_frame);
          frame_count++;
          open_frame = null;
        end
      end
      tod_register <= tod_ns;
    end
  end

  // ========================================================================
  // pcap writer
  // ========================================================================

  function automatic void put32(int value);
    $fwrite(pcap_file, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function automatic void put16(logic [15:0] value);
    $fwrite(pcap_file, "%c%c", value[7:0], value[15:8]);
  endfunction

  // Classic libpcap, microsecond timestamps, LINKTYPE_ETHERNET
  function automatic bit pcap_open(string path);
    pcap_file = $fopen(path, "wb");
    if (pcap_file == 0) return 1'b0;
    put32(32'hA1B2_C3D4);
    put16(16'd2);
    put16(16'd4);
    put32(0);
    put32(0);
    put32(65535);
    put32(1);
    pcap_records = 0;
    return 1'b1;
  endfunction

  function automatic void pcap_record(egress_frame frame);
    longint unsigned ps;
    if (pcap_file == 0) return;
    ps = frame.first_cycle * CyclePs;
    put32(int'(ps / 64'd1_000_000_000_000));
    put32(int'((ps / 64'd1_000_000) % 64'd1_000_000));
    put32(frame.bytes.size());
    put32(frame.bytes.size());
    foreach (frame.bytes[i]) $fwrite(pcap_file, "%c", frame.bytes[i]);
    pcap_records++;
  endfunction

  function automatic void pcap_close();
    if (pcap_file != 0) $fclose(pcap_file);
    pcap_file = 0;
  endfunction

endmodule
