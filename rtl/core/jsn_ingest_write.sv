// ==========================================================================
// jsn_ingest_write.sv : AXI write master of the ingest segmenter
// ==========================================================================

module jsn_ingest_write
  import jsn_pkg::*;
#(
    parameter int unsigned NumRecords = 16,

    localparam int unsigned RecIdxW    = $clog2(NumRecords),
    localparam int unsigned BeatCountW = $clog2(MaxPayload / BeatBytes + 1),
    localparam int unsigned KeepIndexW = $clog2(IngestKeepW)
) (
    input logic clk,
    input logic rst_n,

    input  logic [     RecIdxW:0] response_ptr_i,
    output logic [   RecIdxW-1:0] schedule_index_o,
    input  logic [BeatCountW-1:0] schedule_beats_i,
    input  logic [  AxiAddrW-1:0] schedule_addr_i,
    input  logic                  schedule_closed_i,

    input  logic [            2:0] stage_count_i,
    input  logic [IngestDataW-1:0] stage_data_i,
    input  logic [ KeepIndexW-1:0] stage_last_byte_i,
    output logic                   stage_pop_o,

    output logic        [RecIdxW-1:0] w_index_o,
    input  descriptor_t               descriptor_i,

    output logic             bresp_done_o,
    output logic             bresp_error_o,
    output logic [RecIdxW:0] bresp_ptr_o,
    output logic             bresp_stray_o,

    output logic       aw_valid_o,
    input  logic       aw_ready_i,
    output axi_addr_t  aw_o,
    output logic       w_valid_o,
    input  logic       w_ready_i,
    output axi_wdata_t w_o,
    input  logic       b_valid_i,
    output logic       b_ready_o,
    input  axi_bresp_t b_i,

    output logic busy_o
);

  localparam int unsigned BurstCountW = 4;
  localparam int unsigned MaxBursts = NumRecords * (MaxPayload / BurstBoundary + 2);
  localparam int unsigned OutstandingW = $clog2(MaxBursts + 1);
  localparam int unsigned BurstLenW = $clog2(MaxBurstBeats + 1);
  localparam int unsigned BoundaryBits = $clog2(BurstBoundary);
  localparam int unsigned BeatBits = $clog2(BeatBytes);
  localparam int unsigned BurstQueue = 4;

  typedef logic [RecIdxW:0] rec_ptr_t;

  typedef struct packed {
    logic               descriptor;
    logic [AxiLenW-1:0] len;
    logic [RecIdxW-1:0] index;
  } burst_t;

  // ========================================================================
  // Record pointers
  // ========================================================================

  // The schedule pointer follows the allocation responses, and the response
  // pointer follows the schedule
  rec_ptr_t                   schedule_ptr;
  rec_ptr_t                   bresp_ptr;
  logic     [BurstCountW-1:0] schedule_bursts;
  logic     [BurstCountW-1:0] rec_bursts          [NumRecords];
  logic                       schedule_descriptor;
  logic                       bresp_last;
  logic                       bresp_take;
  logic                       bresp_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      schedule_ptr <= '0;
      bresp_ptr    <= '0;
      for (int r = 0; r < NumRecords; r++) rec_bursts[r] <= '0;
    end else begin
      if (schedule_descriptor) begin
        schedule_ptr                          <= schedule_ptr + 1'b1;
        rec_bursts[schedule_ptr[RecIdxW-1:0]] <= schedule_bursts + 1'b1;
      end
      if (bresp_take && bresp_last) bresp_ptr <= bresp_ptr + 1'b1;
    end
  end

  assign schedule_index_o = schedule_ptr[RecIdxW-1:0];
  assign bresp_ptr_o      = bresp_ptr;
  assign bresp_done_o     = bresp_take && bresp_last;
  assign bresp_error_o    = bresp_failed;

  // ========================================================================
  // Write burst scheduler
  // ========================================================================

  logic [BeatCountW-1:0] schedule_issued;
  logic [   RecIdxW-1:0] schedule_index;
  logic                  schedule_live;
  logic [BeatCountW-1:0] schedule_pending;
  logic [  AxiAddrW-1:0] payload_addr;
  logic [ BurstLenW-1:0] boundary_room;
  logic                  full_burst;
  logic                  schedule_ready;
  logic                  aw_free;
  logic                  aw_load;
  logic [ BurstLenW-1:0] burst_beats;
  logic                  burst_queue_ready;
  logic                  aw_take;

  assign schedule_index = schedule_ptr[RecIdxW-1:0];
  assign schedule_live = schedule_ptr != response_ptr_i;
  assign schedule_pending = schedule_beats_i - schedule_issued;
  assign payload_addr = schedule_addr_i + (AxiAddrW'(schedule_issued + 1'b1) << BeatBits);
  assign boundary_room =
      BurstLenW'(MaxBurstBeats) - BurstLenW'(payload_addr[BoundaryBits-1:BeatBits]);

  // Full bursts go out as soon as their beats are staged, the last one at close
  assign full_burst = schedule_pending >= BeatCountW'(boundary_room);
  assign burst_beats = full_burst ? boundary_room : BurstLenW'(schedule_pending);
  assign aw_free = !aw_valid_o || aw_ready_i;
  assign schedule_ready = schedule_live && (full_burst || schedule_closed_i);
  assign aw_load = aw_free && burst_queue_ready && schedule_ready;
  assign schedule_descriptor = aw_load && !full_burst && (schedule_pending == '0);
  assign aw_take = aw_valid_o && aw_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      schedule_issued <= '0;
      schedule_bursts <= '0;
      aw_valid_o      <= 1'b0;
    end else begin
      if (schedule_descriptor) begin
        schedule_issued <= '0;
        schedule_bursts <= '0;
      end else if (aw_load) begin
        schedule_issued <= schedule_issued + BeatCountW'(burst_beats);
        schedule_bursts <= schedule_bursts + 1'b1;
      end
      if (aw_load) aw_valid_o <= 1'b1;
      else if (aw_ready_i) aw_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_o.id   <= '0;
      aw_o.addr <= schedule_descriptor ? schedule_addr_i : payload_addr;
      aw_o.len  <= schedule_descriptor ? '0 : AxiLenW'(burst_beats - 1'b1);
    end
  end

  // ========================================================================
  // Write data
  // ========================================================================

  burst_t                            burst_in;
  burst_t                            burst_head;
  logic                              burst_valid;
  logic                              burst_pop;
  logic   [$clog2(BurstQueue+1)-1:0] burst_queue_level;
  logic   [             AxiLenW-1:0] burst_beat;
  logic                              w_advance;
  logic                              stage_next;
  logic                              beat_ready;
  logic                              w_descriptor_q;
  logic                              w_last_q;
  logic   [             RecIdxW-1:0] w_index_q;

  assign burst_in.descriptor = schedule_descriptor;
  assign burst_in.len        = schedule_descriptor ? '0 : AxiLenW'(burst_beats - 1'b1);
  assign burst_in.index      = schedule_index;

  // Queued when the AW is loaded, not when it is taken, because a master
  // must not hold W back waiting for AWREADY
  jsn_fifo #(
      .T           (burst_t),
      .DEPTH       (BurstQueue),
      .FALL_THROUGH(1'b1)
  ) u_burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      .in_ready (burst_queue_ready),
      .in_data  (burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst_head),
      .level    (burst_queue_level)
  );

  // The head of the staging buffer is the W payload data and is popped when
  // the bus takes it, so a payload slot is loaded only when the beat behind
  // the one leaving is already at the head.
  assign w_advance = !w_valid_o || w_ready_i;
  assign stage_pop_o = w_valid_o && w_ready_i && !w_descriptor_q;
  assign stage_next = stage_count_i > 3'(stage_pop_o);
  assign beat_ready = burst_valid && (burst_head.descriptor || stage_next);
  assign burst_pop = w_advance && beat_ready &&
      (burst_head.descriptor || (burst_beat == burst_head.len));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_o      <= 1'b0;
      w_descriptor_q <= 1'b0;
      w_index_q      <= '0;
      burst_beat     <= '0;
      w_last_q       <= 1'b0;
    end else if (w_advance) begin
      w_valid_o <= beat_ready;
      if (beat_ready) begin
        w_descriptor_q <= burst_head.descriptor;
        w_index_q      <= burst_head.index;
        w_last_q       <= burst_pop;
        burst_beat     <= burst_pop ? '0 : burst_beat + 1'b1;
      end
    end
  end

  assign w_index_o = w_index_q;
  assign w_o.data  = w_descriptor_q ? AxiDataW'(descriptor_i) : stage_data_i;
  assign w_o.strb  = w_descriptor_q ? '1 : {IngestKeepW{1'b1}} >> ~stage_last_byte_i;
  assign w_o.last  = w_last_q;

  // ========================================================================
  // Write responses
  // ========================================================================

  logic [OutstandingW-1:0] outstanding;
  logic [ BurstCountW-1:0] bresp_count;
  logic                    bresp_error;
  logic                    bresp_stray;
  logic                    bresp_bad;

  assign b_ready_o = rst_n;
  assign bresp_stray = b_valid_i && b_ready_o && (outstanding == '0);
  assign bresp_stray_o = bresp_stray;
  assign bresp_take = b_valid_i && b_ready_o && !bresp_stray;
  assign bresp_bad = b_i.resp != AxiRespOkay;
  assign bresp_failed = bresp_error || bresp_bad;

  // The descriptor's response is the packet's last, because the ID is shared
  assign bresp_last = (bresp_ptr != schedule_ptr) &&
                      (bresp_count + 1'b1 == rec_bursts[bresp_ptr[RecIdxW-1:0]]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      bresp_count <= '0;
      bresp_error <= 1'b0;
    end else begin
      outstanding <= outstanding + OutstandingW'(aw_take) - OutstandingW'(bresp_take);
      if (bresp_take) begin
        bresp_count <= bresp_last ? '0 : bresp_count + 1'b1;
        bresp_error <= !bresp_last && bresp_failed;
      end
    end
  end

  // ========================================================================
  // Activity
  // ========================================================================

  assign busy_o = schedule_ready || aw_valid_o || burst_valid || w_valid_o || (outstanding != '0);

  logic unused_inputs;
  assign unused_inputs = ^{b_i.id, burst_queue_level};

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n

  // Handshakes
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ))
  else $error("jsn_ingest_write: AW changed before it was taken");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ))
  else $error("jsn_ingest_write: W changed before it was taken");

  a_burst_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> burst_queue_ready)
  else $error("jsn_ingest_write: burst queued into a full queue");

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= MaxBursts)
  else $error("jsn_ingest_write: more write bursts outstanding than records allow");

  // Bursts
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_valid_o |-> aw_o.len < AxiLenW'(MaxBurstBeats))
  else $error("jsn_ingest_write: burst of more than %0d beats", MaxBurstBeats);

  a_aw_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_valid_o |-> (32'(aw_o.addr[BoundaryBits-1:0]) +
                                   ((32'(aw_o.len) + 1) << BeatBits)) <= BurstBoundary)
  else $error("jsn_ingest_write: burst at %h crosses a 1 KB boundary", aw_o.addr);

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid_o |-> aw_o.id == '0)
  else $error("jsn_ingest_write: write ID other than 0");

  a_bursts_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_load |-> schedule_bursts < BurstCountW'((1 << BurstCountW) - 1))
  else $error("jsn_ingest_write: burst count of a packet overflowed");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
