// ==========================================================================
// jsn_ingest_skid.sv : ingest port skid buffer with stream samples
// ==========================================================================

module jsn_ingest_skid
  import jsn_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   s_tvalid_i,
    output logic                   s_tready_o,
    input  logic [IngestDataW-1:0] s_tdata_i,
    input  logic [IngestKeepW-1:0] s_tkeep_i,
    input  logic                   s_tlast_i,
    input  logic [    StreamW-1:0] s_tdest_i,
    input  logic [      TimeW-1:0] s_tod_i,
    output logic                   m_tvalid_o,
    input  logic                   m_tready_i,
    output logic [IngestDataW-1:0] m_tdata_o,
    output logic [IngestKeepW-1:0] m_tkeep_o,
    output logic                   m_tlast_o,
    output logic [    StreamW-1:0] m_tdest_o,
    output logic [      TimeW-1:0] m_tod_o,
    output logic                   m_sample_valid_o,
    output logic                   m_sample_enabled_o,
    output logic [  SegUnitsW-1:0] m_sample_segment_o,
    output logic [    StreamW-1:0] lookup_stream_o,
    input  logic                   lookup_enabled_i,
    input  logic [  SegUnitsW-1:0] lookup_segment_i
);

  typedef struct packed {
    logic [IngestDataW-1:0] data;
    logic [IngestKeepW-1:0] keep;
    logic                   last;
    logic [StreamW-1:0]     dest;
    logic [TimeW-1:0]       tod;
  } beat_t;

  typedef struct packed {
    logic                 enabled;
    logic [SegUnitsW-1:0] segment;
  } sample_t;

  // ========================================================================
  // Beat ring
  // ========================================================================

  // Two entries, as jsn_skid with LoadIdle. s_tready_o comes from a flop,
  // and the valid and ready inputs reach only the pointers and the level.
  logic  [1:0] level_q;
  logic        full_q;
  logic        empty_q;
  logic        write_q;
  logic        read_q;
  beat_t       entry_q    [2];

  logic        store;
  logic        drain;
  logic  [1:0] level_next;

  assign s_tready_o = !full_q;
  assign store      = s_tvalid_i && !full_q;
  assign drain      = !empty_q && m_tready_i;
  assign level_next = level_q + 2'(store) - 2'(drain);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      full_q  <= 1'b0;
      empty_q <= 1'b1;
      write_q <= 1'b0;
      read_q  <= 1'b0;
    end else begin
      level_q <= level_next;
      full_q  <= level_next == 2'd2;
      empty_q <= level_next == 2'd0;
      write_q <= write_q ^ store;
      read_q  <= read_q ^ drain;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      if (!full_q && (write_q == 1'(index))) begin
        entry_q[index] <= '{
            data: s_tdata_i,
            keep: s_tkeep_i,
            last: s_tlast_i,
            dest: s_tdest_i,
            tod: s_tod_i
        };
      end
    end
  end

  // ========================================================================
  // Stream samples
  // ========================================================================

  // The ingest table is looked up with the stream of the beat stored in the
  // previous cycle. It then holds every write completed up to the beat's
  // handshake, and none after it. A beat that leaves in that same cycle is
  // read against the live table instead, which holds the same values.
  logic    stored_q;
  logic    stored_index_q;
  logic    sample_valid_q [2];
  sample_t sample_q       [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q       <= 1'b0;
      stored_index_q <= 1'b0;
      for (int index = 0; index < 2; index++) sample_valid_q[index] <= 1'b0;
    end else begin
      stored_q       <= store;
      stored_index_q <= write_q;
      for (int index = 0; index < 2; index++) begin
        if (stored_q && (stored_index_q == 1'(index))) begin
          sample_valid_q[index] <= 1'b1;
        end else if (!full_q && (write_q == 1'(index))) begin
          sample_valid_q[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      if (stored_q && (stored_index_q == 1'(index))) begin
        sample_q[index] <= '{enabled: lookup_enabled_i, segment: lookup_segment_i};
      end
    end
  end

  assign lookup_stream_o = entry_q[stored_index_q].dest;

  // ========================================================================
  // Output
  // ========================================================================

  beat_t   head;
  sample_t head_sample;

  assign head               = entry_q[read_q];
  assign head_sample        = sample_q[read_q];

  assign m_tvalid_o         = !empty_q;
  assign m_tdata_o          = head.data;
  assign m_tkeep_o          = head.keep;
  assign m_tlast_o          = head.last;
  assign m_tdest_o          = head.dest;
  assign m_tod_o            = head.tod;
  assign m_sample_valid_o   = sample_valid_q[read_q];
  assign m_sample_enabled_o = head_sample.enabled;
  assign m_sample_segment_o = head_sample.segment;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the properties sample the reset

  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable(
      head
  ))
  else $error("jsn_ingest_skid: output beat changed before ready");

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n)
                   level_q <= 2'd2 && full_q == (level_q == 2'd2) && empty_q == (level_q == 2'd0))
  else $error("jsn_ingest_skid: level %0d and flags disagree", level_q);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) level_q[0] == (write_q ^ read_q))
  else $error("jsn_ingest_skid: pointers do not match the level");

  // The entry sampled is never the one loading in the same cycle
  a_sample_apart :
  assert property (@(posedge clk) disable iff (!rst_n) stored_q |-> write_q != stored_index_q)
  else $error("jsn_ingest_skid: sample and load meet on one entry");

  // A sample, once taken, holds until its beat leaves
  a_sample_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_tvalid_o && !m_tready_i && m_sample_valid_o |=>
                   m_sample_valid_o && $stable(
      head_sample
  ))
  else $error("jsn_ingest_skid: sample changed while its beat waited");

  // A beat waits at the output for at most one cycle without a sample
  a_sample_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_tvalid_o && !m_tready_i |=> m_sample_valid_o)
  else $error("jsn_ingest_skid: waiting beat has no sample");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
