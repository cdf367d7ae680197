// ==========================================================================
// jsn_pacer_state.sv : scheduling state and next frame per stream
// ==========================================================================

module jsn_pacer_state
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t    Cfg    = JsnCfgDefault,
    localparam int unsigned IndexW = $clog2(Cfg.num_streams)
) (
    input logic clk,
    input logic rst_n,
    input logic age_tick_i,

    // Schedule starts
    input logic              start_valid_i,
    input logic [IndexW-1:0] start_stream_i,

    // Ideal-time results
    input logic              sched_valid_i,
    input logic [IndexW-1:0] sched_stream_i,
    input logic              sched_go_i,
    input logic              sched_renew_i,

    // Wheel releases
    input logic              release_valid_i,
    input logic [IndexW-1:0] release_stream_i,
    input logic              release_parity_i,
    input logic              release_slot_i,
    input logic              release_park_i,
    input logic              release_hold_i,

    // Picks, grant responses and descriptors
    input logic              pick_valid_i,
    input logic [IndexW-1:0] pick_stream_i,
    input logic              rsp_valid_i,
    input logic [IndexW-1:0] rsp_stream_i,
    input logic              rsp_resched_i,
    input logic              rsp_fail_i,
    input logic              desc_valid_i,
    input logic [IndexW-1:0] desc_stream_i,

    output stream_state_e                       state_o      [Cfg.num_streams],
    output logic          [Cfg.num_streams-1:0] idle_o,
    output logic          [Cfg.num_streams-1:0] fresh_o,
    output logic          [Cfg.num_streams-1:0] next_parity_o,
    output logic          [Cfg.num_streams-1:0] next_slot_o,
    output logic          [Cfg.num_streams-1:0] hold_slot_o
);

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam logic [1:0] AgeStale = 2'd2;

  logic [1:0] age[NumStreams];

  // Every event below moves a stream out of one state only, and no stream
  // is in two states, so the events of one cycle never meet on a stream.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        state_o[stream] <= StIdle;
        age[stream]     <= AgeStale;
      end
      idle_o        <= '1;
      next_parity_o <= '0;
      next_slot_o   <= '0;
      hold_slot_o   <= '0;
    end else begin
      if (age_tick_i) begin
        for (int unsigned stream = 0; stream < NumStreams; stream++) begin
          if (age[stream] != AgeStale) age[stream] <= age[stream] + 1'b1;
        end
      end

      if (start_valid_i) begin
        state_o[start_stream_i] <= StStart;
        idle_o[start_stream_i]  <= 1'b0;
      end

      if (sched_valid_i) begin
        state_o[sched_stream_i] <= sched_go_i ? StWheel : StIdle;
        idle_o[sched_stream_i]  <= !sched_go_i;
        if (sched_renew_i) age[sched_stream_i] <= '0;
      end

      if (release_valid_i) begin
        next_parity_o[release_stream_i] <= release_parity_i;
        next_slot_o[release_stream_i]   <= release_slot_i;
        if (release_park_i) begin
          state_o[release_stream_i] <= StIdle;
          idle_o[release_stream_i]  <= 1'b1;
        end else if (release_hold_i) begin
          state_o[release_stream_i]     <= StHold;
          hold_slot_o[release_stream_i] <= release_slot_i;
        end else begin
          state_o[release_stream_i] <= StReady;
        end
      end

      if (pick_valid_i) state_o[pick_stream_i] <= StFlight;

      // A stale stream keeps its count, so it starts again from idle and
      // is released onto the ready list of its new path
      if (rsp_valid_i) begin
        if (rsp_resched_i) begin
          state_o[rsp_stream_i] <= StSched;
        end else if (rsp_fail_i) begin
          state_o[rsp_stream_i] <= StIdle;
          idle_o[rsp_stream_i]  <= 1'b1;
        end
      end

      if (desc_valid_i) state_o[desc_stream_i] <= StSched;
    end
  end

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      fresh_o[stream] = (age[stream] != AgeStale);
    end
  end

endmodule
