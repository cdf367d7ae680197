// ==========================================================================
// jsn_pacer_port.sv : per-port choice of the next data frame
// ==========================================================================

module jsn_pacer_port
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [DeadlineW-1:0] now_i,

    // Ready list heads
    input logic [Cfg.num_paths-1:0]              head_valid_i,
    input logic [Cfg.num_paths-1:0][StreamW-1:0] head_stream_i,
    input logic [Cfg.num_paths-1:0][   KeyW-1:0] head_key_i,
    input logic [Cfg.num_paths-1:0][ FrameW-1:0] head_frame_i,

    // Path binding, buckets and reservations
    input logic [Cfg.num_paths-1:0][   PortW-1:0] path_port_i,
    input logic [Cfg.num_paths-1:0][  TokenW-1:0] path_tokens_i,
    input logic [Cfg.num_paths-1:0][ReserveW-1:0] reserved_i,

    // Fetch-ahead budget
    input logic [Cfg.num_ports-1:0][FetchBytesW-1:0] fetch_bytes_i,
    input logic [Cfg.num_ports-1:0]                  fetch_full_i,
    input logic [Cfg.num_ports-1:0]                  fetch_due_i,
    input logic                                      grant_space_i,

    // Pick
    output logic                 pick_valid_o,
    output logic [    PortW-1:0] pick_port_o,
    output logic [    PathW-1:0] pick_path_o,
    output logic [  StreamW-1:0] pick_stream_o,
    output logic [   FrameW-1:0] pick_frame_o,
    output logic [DeadlineW-1:0] pick_deadline_o,

    // Heads that this cycle's turn may pick in the next cycle
    output logic [Cfg.num_paths-1:0] eligible_o,

    output logic busy_o
);

  localparam int unsigned NumPaths = Cfg.num_paths;
  localparam int unsigned GroupSize = (NumPaths > 8) ? 8 : NumPaths;
  localparam int unsigned NumGroups = (NumPaths + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupPow = 1 << $clog2(GroupSize);
  localparam int unsigned FinalPow = 1 << $clog2(NumGroups);
  localparam int unsigned PathIdxW = (NumPaths > 1) ? $clog2(NumPaths) : 1;
  localparam int unsigned NeedW = ReserveW + 1;
  localparam int unsigned BufBytes = Cfg.egress_buf_beats * BeatBytes;
  localparam int unsigned WireShift = 5;  // 32 bytes per cycle on the port

  typedef struct packed {
    logic                valid;
    logic [PathIdxW-1:0] path;
    logic [StreamW-1:0]  stream;
    logic [KeyW-1:0]     finish;
    logic [FrameW-1:0]   frame;
  } candidate_t;

  logic        [    PortW-1:0] turn;
  logic        [ NumPaths-1:0] covered;
  logic        [ NumPaths-1:0] eligible;
  candidate_t                  group_best   [NumGroups];
  candidate_t                  group_reg    [NumGroups];
  logic                        stage1_valid;
  logic        [    PortW-1:0] stage1_port;
  logic        [DeadlineW-1:0] stage1_now;
  candidate_t                  winner;
  logic                        winner_ok;
  logic                        winner_fits;
  logic                        take;
  logic signed [     KeyW-1:0] slack;

  // ========================================================================
  // Earliest finish
  // ========================================================================

  // Frames are ordered by their ideal time plus their own cycles on the
  // wire. Frames are never interrupted, and ordering on the ideal time
  // alone lets a long frame go ahead of shorter ones due a few cycles later,
  // which then start beyond the bound. Keys are ideal times modulo 2^24 and
  // ties go to the lower path number.
  function automatic logic [KeyW-1:0] wire_cycles(input logic [FrameW-1:0] frame);
    return KeyW'(frame >> WireShift);
  endfunction

  function automatic candidate_t first_of(input candidate_t holder, input candidate_t challenger);
    logic signed [KeyW-1:0] distance;
    distance = challenger.finish - holder.finish;
    return (challenger.valid && (!holder.valid || distance < 0)) ? challenger : holder;
  endfunction

  // ========================================================================
  // Stage 0: eligibility and group minimum
  // ========================================================================

  // A port is offered a pick every other cycle, which leaves one cycle for
  // its budget and the path reservation of a pick to settle. Frames picked
  // and not yet charged at their departure are held back from the tokens.
  always_comb begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      covered[path] = head_valid_i[path]
                   && (NeedW'(path_tokens_i[path])
                       >= NeedW'(reserved_i[path]) + NeedW'(head_frame_i[path]));
      eligible[path] = covered[path] && (path_port_i[path] == turn);
    end
  end

  always_comb begin
    candidate_t level[GroupPow];
    for (int unsigned group = 0; group < NumGroups; group++) begin
      for (int unsigned leaf = 0; leaf < GroupPow; leaf++) begin
        level[leaf] = '0;
        if (leaf < GroupSize && group * GroupSize + leaf < NumPaths) begin
          level[leaf].valid = eligible[group*GroupSize+leaf];
          level[leaf].path = PathIdxW'(group * GroupSize + leaf);
          level[leaf].stream = head_stream_i[group*GroupSize+leaf];
          level[leaf].finish = head_key_i[group*GroupSize+leaf] +
              wire_cycles(head_frame_i[group*GroupSize+leaf]);
          level[leaf].frame = head_frame_i[group*GroupSize+leaf];
        end
      end
      for (int unsigned width = GroupPow; width > 1; width = width / 2) begin
        for (int unsigned pair = 0; pair < width / 2; pair++) begin
          level[pair] = first_of(level[2*pair], level[2*pair+1]);
        end
      end
      group_best[group] = level[0];
    end
  end

  // The group winners load only for a port with a frame free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn         <= '0;
      stage1_valid <= 1'b0;
      stage1_port  <= '0;
      stage1_now   <= '0;
      for (int unsigned group = 0; group < NumGroups; group++) group_reg[group] <= '0;
    end else begin
      turn         <= turn + 1'b1;
      stage1_valid <= !fetch_full_i[turn];
      stage1_port  <= turn;
      if (!fetch_full_i[turn]) begin
        stage1_now <= now_i;
        for (int unsigned group = 0; group < NumGroups; group++) begin
          group_reg[group] <= group_best[group];
        end
      end
    end
  end

  // ========================================================================
  // Stage 1: port winner and issue
  // ========================================================================

  always_comb begin
    candidate_t level[FinalPow];
    for (int unsigned group = 0; group < FinalPow; group++) begin
      level[group] = (group < NumGroups) ? group_reg[group] : '0;
    end
    for (int unsigned width = FinalPow; width > 1; width = width / 2) begin
      for (int unsigned pair = 0; pair < width / 2; pair++) begin
        level[pair] = first_of(level[2*pair], level[2*pair+1]);
      end
    end
    winner = level[0];
  end

  // Only this port pops the paths bound to it, but a stream pushed in front
  // of the head replaces it, and the winner then waits for the next turn.
  // The port check covers a PORT write in between.
  assign winner_ok = winner.valid && head_valid_i[winner.path]
                  && (head_stream_i[winner.path] == winner.stream)
                  && (path_port_i[winner.path] == stage1_port);

  // The earliest frame waits for room rather than let a smaller one pass. A
  // port with nothing fetched takes any frame, because a maximum frame with
  // 8 KB of payload and its headers is longer than the buffer.
  assign winner_fits = (fetch_bytes_i[stage1_port] == '0)
                    || (32'(fetch_bytes_i[stage1_port]) + 32'(winner.frame) <= 32'(BufBytes));
  assign take = stage1_valid && winner_ok && winner_fits && fetch_due_i[stage1_port]
             && grant_space_i;

  // The ideal time lies within 2^23 cycles of now, so its low 32 bits
  // follow from the finish key, the frame cycles and the cycle counter. The
  // counter is the one registered with the group winners, which is always
  // that of the cycle before the pick, so the counter input stays off the
  // grant request.
  assign slack = winner.finish - wire_cycles(winner.frame) - stage1_now[KeyW-1:0];

  assign eligible_o = eligible;

  assign pick_valid_o = take;
  assign pick_port_o = stage1_port;
  assign pick_path_o = PathW'(winner.path);
  assign pick_stream_o = winner.stream;
  assign pick_frame_o = winner.frame;
  assign pick_deadline_o = stage1_now + DeadlineW'(slack) + DeadlineW'(SlotTolerance);

  // ========================================================================
  // Activity
  // ========================================================================

  // A head that its bucket does not cover waits with the clock stopped. The
  // tokens and reservations it waits on are compared live.
  assign busy_o = (|covered) || (stage1_valid && winner.valid);

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_pick_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> !fetch_full_i[stage1_port] && (fetch_bytes_i[stage1_port] == '0
                   || 32'(fetch_bytes_i[stage1_port]) + 32'(winner.frame) <= 32'(BufBytes)))
  else $error("jsn_pacer_port: pick beyond the fetch-ahead budget of port %0d", stage1_port);

  // Cover is judged on the values of stage 0. A departure charge that
  // reaches the tokens in between still counts in the reservations for a
  // few cycles, so the values of stage 1 may show less.
  logic [NumPaths-1:0] eligible_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) eligible_before <= '0;
    else eligible_before <= eligible;
  end

  a_pick_covered :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> eligible_before[winner.path])
  else $error("jsn_pacer_port: pick without bucket cover");

  // The deadline from the counter of the cycle before is the one from the
  // counter of the pick
  logic signed [KeyW-1:0] slack_now;

  assign slack_now = winner.finish - wire_cycles(winner.frame) - now_i[KeyW-1:0];

  a_deadline_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> pick_deadline_o
                   == now_i + DeadlineW'(slack_now) + DeadlineW'(SlotTolerance))
  else $error("jsn_pacer_port: deadline differs from the one at the pick's counter");

  a_frame_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> winner.frame == head_frame_i[winner.path])
  else $error("jsn_pacer_port: picked head changed its maximum frame");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
