// ==========================================================================
// jsn_framer_align.sv : header beats and payload realignment
// ==========================================================================

module jsn_framer_align
  import jsn_pkg::*;
#(
    parameter type egress_beat_t = jsn_pkg::egress_beat_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                                      hdr_ready_i,
    input  logic           [ MaxHeaderBytes-1:0][7:0] header_i,
    input  header_layout_e                            layout_i,
    input  logic                                      retx_i,
    input  logic                                      probe_i,
    input  logic           [FrameBeatCountW-1:0]      beats_i,
    input  logic           [               15:0]      udp_csum_i,
    output logic                                      release_o,
    output logic                                      start_o,
    output logic                                      depart_o,
    output logic                                      active_o,
    output logic                                      header_busy_o,
    output logic           [FrameBeatCountW-1:0]      remaining_o,
    output logic                                      busy_o,

    input  logic         data_beat_valid_i,
    output logic         data_beat_ready_o,
    input  egress_beat_t data_beat_i,
    input  logic         retx_beat_valid_i,
    output logic         retx_beat_ready_o,
    input  egress_beat_t retx_beat_i,

    output logic                   m_tvalid_o,
    input  logic                   m_tready_i,
    output logic [EgressDataW-1:0] m_tdata_o,
    output logic [EgressKeepW-1:0] m_tkeep_o,
    output logic                   m_tlast_o,
    output logic                   m_tuser_o
);

  localparam int unsigned Bytes = EgressKeepW;

  // Bytes 0 and 1 of the previous payload beat never reach a later beat,
  // because the smallest header tail is 2 bytes
  localparam int unsigned CarryBytes = Bytes - 2;

  typedef logic [Bytes-1:0][7:0] beat_bytes_t;

  // ========================================================================
  // Layout constants
  // ========================================================================

  // Index of the last whole header beat
  function automatic logic [1:0] last_header_beat(input header_layout_e layout);
    return (layout == LayoutV6Vlan) ? 2'd2 : 2'd1;
  endfunction

  // ========================================================================
  // Frame state
  // ========================================================================

  typedef enum logic [1:0] {
    PhaseHeader,
    PhaseBody,
    PhaseFlush
  } phase_e;

  logic                                      reset_beat_q;
  logic                                      active_q;
  phase_e                                    phase_q;
  logic           [                1:0]      beat_q;
  header_layout_e                            layout_q;
  logic                                      retx_q;
  logic                                      probe_q;
  logic                                      first_q;
  logic                                      abort_q;
  logic           [FrameBeatCountW-1:0]      remaining_q;
  logic           [     CarryBytes-1:0][7:0] carry_q;
  logic           [     CarryBytes-1:0]      carry_keep_q;

  logic                                      out_valid_q;
  beat_bytes_t                               out_data_q;
  logic           [    EgressKeepW-1:0]      out_keep_q;
  logic                                      out_last_q;
  logic                                      out_user_q;
  logic                                      out_first_q;

  // ========================================================================
  // Load decisions
  // ========================================================================

  logic                                      load;
  logic                                      in_valid;
  egress_beat_t                              in_beat;
  logic                                      reset_load;
  logic                                      start_load;
  logic                                      header_load;
  logic                                      body_load;
  logic                                      flush_load;
  logic                                      any_load;
  logic                                      overflow;

  // The output register loads when it is empty or its beat is being taken
  assign load              = !out_valid_q || m_tready_i;
  assign in_valid          = retx_q ? retx_beat_valid_i : data_beat_valid_i;
  assign in_beat           = retx_q ? retx_beat_i : data_beat_i;

  assign reset_load        = load && reset_beat_q;
  assign start_load        = load && !reset_beat_q && !active_q && hdr_ready_i;
  assign header_load       = load && active_q && (phase_q == PhaseHeader);
  assign body_load         = load && active_q && (phase_q == PhaseBody) && in_valid;
  assign flush_load        = load && active_q && (phase_q == PhaseFlush);
  assign any_load          = reset_load || start_load || header_load || body_load || flush_load;

  assign data_beat_ready_o = load && active_q && (phase_q == PhaseBody) && !retx_q;
  assign retx_beat_ready_o = load && active_q && (phase_q == PhaseBody) && retx_q;

  assign start_o           = start_load;
  assign depart_o          = out_valid_q && m_tready_i && out_first_q;
  assign release_o         = (body_load || flush_load) && first_q;
  assign active_o          = active_q;
  assign header_busy_o     = active_q && first_q;
  assign remaining_o       = remaining_q;
  assign busy_o            = reset_beat_q || active_q || out_valid_q;

  // ========================================================================
  // Beat contents
  // ========================================================================

  beat_bytes_t             in_bytes;
  beat_bytes_t             header_beat;
  beat_bytes_t             carry;
  logic        [Bytes-1:0] carry_keep;
  beat_bytes_t             merged_data;
  logic        [Bytes-1:0] merged_keep;
  beat_bytes_t             next_data;
  logic        [Bytes-1:0] next_keep;
  logic                    next_last;
  logic                    next_user;

  assign in_bytes = in_beat.data;

  // Header beat, with the UDP checksum taken straight from the adder when it
  // sits in beat 1. That beat is loaded in the cycle beat 0 departs.
  always_comb begin
    unique case ({
      start_load, beat_q
    })
      3'b0_01: header_beat = header_i[Bytes+:Bytes];
      3'b0_10: header_beat = header_i[2*Bytes+:Bytes];
      default: header_beat = header_i[0+:Bytes];
    endcase
    if (header_load && depart_o && beat_q == 2'd1) begin
      unique case (layout_q)
        LayoutV4:     {header_beat[8], header_beat[9]} = udp_csum_i;
        LayoutV4Vlan: {header_beat[12], header_beat[13]} = udp_csum_i;
        LayoutV6:     {header_beat[28], header_beat[29]} = udp_csum_i;
        default:      ;
      endcase
    end
  end

  // Header tail and the bytes carried over from the previous payload beat
  always_comb begin
    carry      = '0;
    carry_keep = '0;
    unique case (layout_q)
      LayoutV4: begin
        carry[9:0]      = first_q ? header_i[73:64] : carry_q[29:20];
        carry_keep[9:0] = first_q ? '1 : carry_keep_q[29:20];
      end
      LayoutV4Vlan: begin
        carry[13:0]      = first_q ? header_i[77:64] : carry_q[29:16];
        carry_keep[13:0] = first_q ? '1 : carry_keep_q[29:16];
      end
      LayoutV6: begin
        carry[29:0]      = first_q ? header_i[93:64] : carry_q[29:0];
        carry_keep[29:0] = first_q ? '1 : carry_keep_q[29:0];
      end
      default: begin
        carry[1:0]      = first_q ? header_i[97:96] : carry_q[29:28];
        carry_keep[1:0] = first_q ? '1 : carry_keep_q[29:28];
      end
    endcase
  end

  // Payload shifted behind the carried bytes. The last payload beat spills
  // into a flush beat when its bytes and the carry exceed one beat.
  always_comb begin
    merged_data = carry;
    merged_keep = carry_keep;
    overflow    = 1'b0;
    unique case (layout_q)
      LayoutV4: begin
        merged_data[31:10] = in_bytes[21:0];
        merged_keep[31:10] = in_beat.keep[21:0];
        overflow           = in_beat.keep[22];
      end
      LayoutV4Vlan: begin
        merged_data[31:14] = in_bytes[17:0];
        merged_keep[31:14] = in_beat.keep[17:0];
        overflow           = in_beat.keep[18];
      end
      LayoutV6: begin
        merged_data[31:30] = in_bytes[1:0];
        merged_keep[31:30] = in_beat.keep[1:0];
        overflow           = in_beat.keep[2];
      end
      default: begin
        merged_data[31:2] = in_bytes[29:0];
        merged_keep[31:2] = in_beat.keep[29:0];
        overflow          = in_beat.keep[30];
      end
    endcase
  end

  // Next output beat
  always_comb begin
    next_data = '0;
    next_keep = '0;
    next_last = 1'b0;
    next_user = 1'b0;
    if (reset_beat_q) begin
      next_keep = Bytes'(1);
      next_last = 1'b1;
      next_user = 1'b1;
    end else if (start_load || header_load) begin
      next_data = header_beat;
      next_keep = '1;
    end else if (phase_q == PhaseBody) begin
      next_data = merged_data;
      next_keep = merged_keep;
      next_last = in_beat.last && !overflow;
      next_user = in_beat.last && !overflow && in_beat.aborted;
    end else begin
      next_data = carry;
      next_keep = carry_keep;
      next_last = 1'b1;
      next_user = abort_q;
    end
  end

  // ========================================================================
  // State update
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_beat_q <= 1'b1;
      active_q     <= 1'b0;
      phase_q      <= PhaseHeader;
      beat_q       <= '0;
      layout_q     <= LayoutV4;
      retx_q       <= 1'b0;
      probe_q      <= 1'b0;
      first_q      <= 1'b0;
      abort_q      <= 1'b0;
      remaining_q  <= '0;
    end else begin
      if (reset_load) reset_beat_q <= 1'b0;

      if (start_load) begin
        active_q    <= 1'b1;
        phase_q     <= PhaseHeader;
        beat_q      <= 2'd1;
        layout_q    <= layout_i;
        retx_q      <= retx_i;
        probe_q     <= probe_i;
        first_q     <= 1'b1;
        abort_q     <= 1'b0;
        remaining_q <= beats_i - 1'b1;
      end else if (header_load || body_load || flush_load) begin
        if (remaining_q != '0) remaining_q <= remaining_q - 1'b1;
      end

      if (header_load) begin
        beat_q <= beat_q + 1'b1;
        // A probe has no payload, so its header tail goes out as the flush beat
        if (beat_q == last_header_beat(layout_q)) phase_q <= probe_q ? PhaseFlush : PhaseBody;
      end

      if (body_load) begin
        first_q <= 1'b0;
        if (in_beat.last) begin
          if (overflow) begin
            phase_q <= PhaseFlush;
            abort_q <= in_beat.aborted;
          end else begin
            active_q <= 1'b0;
          end
        end
      end

      if (flush_load) begin
        active_q <= 1'b0;
        first_q  <= 1'b0;
      end
    end
  end

  // Payload bytes kept for the next beat
  always_ff @(posedge clk) begin
    if (body_load) begin
      carry_q      <= in_bytes[Bytes-1:2];
      carry_keep_q <= in_beat.keep[Bytes-1:2];
    end
  end

  // ========================================================================
  // Output register
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_keep_q  <= '0;
      out_last_q  <= 1'b0;
      out_user_q  <= 1'b0;
    end else if (load) begin
      out_valid_q <= any_load;
      out_first_q <= start_load;
      if (any_load) begin
        out_keep_q <= next_keep;
        out_last_q <= next_last;
        out_user_q <= next_user;
      end
    end
  end

  // Data is not reset, because it counts only with a valid beat
  always_ff @(posedge clk) begin
    if (any_load) out_data_q <= next_data;
  end

  assign m_tvalid_o = out_valid_q;
  assign m_tdata_o  = out_data_q;
  assign m_tkeep_o  = out_keep_q;
  assign m_tlast_o  = out_last_q;
  assign m_tuser_o  = out_user_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  function automatic bit keep_contiguous(input logic [Bytes-1:0] keep);
    return ((keep + 1'b1) & keep) == '0;
  endfunction

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid_o && !m_tready_i |=> m_tvalid_o &&
      $stable(
      m_tdata_o
  ) && $stable(
      m_tkeep_o
  ) && $stable(
      m_tlast_o
  ) && $stable(
      m_tuser_o
  ))
  else $error("jsn_framer_align: egress beat changed before it was taken");

  a_out_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid_o |->
      (m_tlast_o ? (m_tkeep_o[0] && keep_contiguous(
      m_tkeep_o
  )) : (m_tkeep_o == '1)))
  else $error("jsn_framer_align: egress keep %h not contiguous or partial before last", m_tkeep_o);

  a_user_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid_o && m_tuser_o |-> m_tlast_o)
  else $error("jsn_framer_align: tuser without tlast");

  a_in_keep :
  assert property (@(posedge clk) disable iff (!rst_n) body_load |->
      (in_beat.last ? keep_contiguous(
      in_beat.keep
  ) : (in_beat.keep == '1)))
  else
    $error("jsn_framer_align: payload keep %h not contiguous or partial before last", in_beat.keep);

  a_checksum_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) header_load && beat_q == 2'd1 |-> depart_o)
  else $error("jsn_framer_align: header beat 1 loaded before beat 0 departed");

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      (body_load && in_beat.last && !overflow && !in_beat.aborted) ||
      (flush_load && !abort_q) |-> remaining_q == FrameBeatCountW'(1))
  else $error("jsn_framer_align: payload beats do not match the descriptor length");

  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && active_q && (phase_q == PhaseBody) |-> in_valid)
  else $error("jsn_framer_align: payload beat missing inside a frame");

  a_no_beat_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active_q |-> !data_beat_ready_o && !retx_beat_ready_o)
  else $error("jsn_framer_align: payload ready outside a frame");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
