// ==========================================================================
// jsn_pacer_place.sv : phase search for a restarting stream
// ==========================================================================

module jsn_pacer_place
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic       [        LeadW-1:0]                      lead_i,
    input  logic       [      BucketW-1:0]                      cur_i,
    input  logic       [Cfg.num_ports-1:0][Cfg.wheel_slots-1:0] occupancy_i,
    input  logic                                                req_valid_i,
    input  place_req_t                                          req_i,
    output logic                                                busy_o,
    output logic                                                done_valid_o,
    input  logic                                                done_ready_i,
    output logic       [      StreamW-1:0]                      done_stream_o,
    output logic       [       IdealW-1:0]                      done_ideal_o
);

  localparam int unsigned Slots = Cfg.wheel_slots;
  localparam int unsigned ChunkW = 8;
  localparam int unsigned ChunkShift = $clog2(ChunkW);
  localparam int unsigned Chunks = Slots / ChunkW;
  localparam int unsigned ChunkIdxW = $clog2(Chunks);
  localparam int unsigned RunW = 6;
  localparam int unsigned LeftW = $clog2(Slots) + 1;

  typedef enum logic [1:0] {
    PlaceIdle,
    PlaceScan,
    PlaceDone
  } place_state_e;

  place_state_e                    state;
  logic         [     StreamW-1:0] stream;
  logic         [       PortW-1:0] port;
  logic         [FrameBucketW-1:0] frame_buckets;
  logic         [        RunW-1:0] need;
  logic         [     BucketW-1:0] position;
  logic         [       LeftW-1:0] left;
  logic         [        RunW-1:0] run;
  logic         [     BucketW-1:0] place;
  logic         [      ChunkW-1:0] chunk_bits;
  logic         [     BucketW-1:0] chunk_base;
  logic         [  ChunkShift-1:0] chunk_offset;
  logic         [        RunW-1:0] chunk_run;
  logic                            chunk_found;
  logic         [  ChunkShift-1:0] chunk_hit;
  logic                            chunk_last;
  logic         [     BucketW-1:0] first_place;
  logic         [     BucketW-1:0] last_place;
  logic         [     BucketW-1:0] horizon_place;
  logic         [       LeftW-1:0] span;
  logic         [   ChunkIdxW-1:0] chunk_index;

  // ========================================================================
  // Window of candidate places
  // ========================================================================

  // A place x fits when no stream of the port is in buckets x - f + 1 to
  // x + f - 1. Candidates start one frame time ahead, so every stream that
  // could sit within a frame time of them is still on the wheel.
  assign first_place = cur_i + BucketW'(req_i.frame_buckets);
  assign horizon_place = cur_i + BucketW'(Slots) - BucketW'(req_i.frame_buckets);
  assign last_place    = (BucketW'(req_i.gap_buckets) > horizon_place - first_place)
                       ? horizon_place : first_place + BucketW'(req_i.gap_buckets);
  assign span = LeftW'(last_place - cur_i) + LeftW'(req_i.frame_buckets) - LeftW'(1);

  // ========================================================================
  // Chunk scan
  // ========================================================================

  assign chunk_base = {position[BucketW-1:ChunkShift], {ChunkShift{1'b0}}};
  assign chunk_offset = position[ChunkShift-1:0];
  assign chunk_index = position[ChunkShift+:ChunkIdxW];
  assign chunk_bits = occupancy_i[port][chunk_index*ChunkW+:ChunkW];

  // Free run length across the chunk, stopping at the first place that fits
  always_comb begin
    chunk_run   = run;
    chunk_found = 1'b0;
    chunk_hit   = '0;
    for (int unsigned index = 0; index < ChunkW; index++) begin
      if (!chunk_found && index >= int'(chunk_offset)
          && LeftW'(index - int'(chunk_offset)) < left) begin
        if (chunk_bits[index]) begin
          chunk_run = '0;
        end else if (chunk_run != {RunW{1'b1}}) begin
          chunk_run = chunk_run + 1'b1;
        end
        if (chunk_run >= need) begin
          chunk_found = 1'b1;
          chunk_hit   = ChunkShift'(index);
        end
      end
    end
  end

  assign chunk_last = (left <= LeftW'(ChunkW) - LeftW'(chunk_offset));

  // ========================================================================
  // Control
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= PlaceIdle;
      stream        <= '0;
      port          <= '0;
      frame_buckets <= '0;
      need          <= '0;
      position      <= '0;
      left          <= '0;
      run           <= '0;
      place         <= '0;
    end else begin
      unique case (state)
        PlaceIdle: begin
          if (req_valid_i) begin
            stream        <= req_i.stream;
            port          <= req_i.port;
            frame_buckets <= req_i.frame_buckets;
            need          <= RunW'({req_i.frame_buckets, 1'b0}) - RunW'(1);
            position      <= cur_i + BucketW'(1);
            left          <= span;
            run           <= '0;
            place         <= first_place;
            state         <= PlaceScan;
          end
        end

        PlaceScan: begin
          run      <= chunk_run;
          position <= chunk_base + BucketW'(ChunkW);
          left     <= left - (LeftW'(ChunkW) - LeftW'(chunk_offset));
          if (chunk_found) begin
            place <= chunk_base + BucketW'(chunk_hit) - BucketW'(frame_buckets) + BucketW'(1);
            state <= PlaceDone;
          end else if (chunk_last) begin
            state <= PlaceDone;
          end
        end

        PlaceDone: begin
          if (done_ready_i) state <= PlaceIdle;
        end

        default: state <= PlaceIdle;
      endcase
    end
  end

  assign busy_o = (state != PlaceIdle);
  assign done_valid_o = (state == PlaceDone);
  assign done_stream_o = stream;
  assign done_ideal_o = {
    IdealIntW'({place, {BucketShift{1'b0}}}) + IdealIntW'(lead_i), {FracW{1'b0}}
  };

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_request_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_i |-> (state == PlaceIdle))
  else $error("jsn_pacer_place: request while a search is running");

  a_need_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid_i |-> (req_i.frame_buckets != '0)
                   && (int'(req_i.frame_buckets) * 2 + 2 < int'(Slots)))
  else $error("jsn_pacer_place: frame longer than the wheel");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
