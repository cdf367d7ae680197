// ==========================================================================
// jsn_pacer_port.sv : per-port choice of the next data frame
// ==========================================================================

module jsn_pacer_port
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
    input logic            clk,
    input logic            rst_n,
    input logic [KeyW-1:0] now_key_i,

    // Ready list heads
    input logic [Cfg.num_paths-1:0]              head_valid_i,
    input logic [Cfg.num_paths-1:0][StreamW-1:0] head_stream_i,
    input logic [Cfg.num_paths-1:0][   KeyW-1:0] head_key_i,
    input logic [Cfg.num_paths-1:0][ FrameW-1:0] head_frame_i,

    // Path binding and buckets
    input logic [Cfg.num_paths-1:0][PortW-1:0] path_port_i,
    input logic [Cfg.num_paths-1:0][ LenW-1:0] path_tokens_i,

    // Port events
    input  logic [Cfg.num_ports-1:0] frame_start_i,
    input  logic [Cfg.num_ports-1:0] grant_empty_i,
    input  logic                     grant_space_i,
    input  logic [Cfg.num_ports-1:0] retx_pending_i,
    output logic [Cfg.num_ports-1:0] retx_start_o,

    // Pick
    output logic               pick_valid_o,
    output logic [  PortW-1:0] pick_port_o,
    output logic [  PathW-1:0] pick_path_o,
    output logic [StreamW-1:0] pick_stream_o
);

  localparam int unsigned NumPaths = Cfg.num_paths;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned GroupSize = (NumPaths > 8) ? 8 : NumPaths;
  localparam int unsigned NumGroups = (NumPaths + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupPow = 1 << $clog2(GroupSize);
  localparam int unsigned FinalPow = 1 << $clog2(NumGroups);
  localparam int unsigned PathIdxW = (NumPaths > 1) ? $clog2(NumPaths) : 1;

  localparam logic signed [KeyW-1:0] UrgentSlack = KeyW'(MaxFrameCycles);

  typedef struct packed {
    logic                valid;
    logic [PathIdxW-1:0] path;
    logic [KeyW-1:0]     key;
  } candidate_t;

  logic        [NumPorts-1:0] pending;
  logic        [   PortW-1:0] turn;
  logic        [NumPaths-1:0] eligible;
  candidate_t                 group_best   [NumGroups];
  candidate_t                 group_reg    [NumGroups];
  logic                       stage1_valid;
  logic        [   PortW-1:0] stage1_port;
  candidate_t                 winner;
  logic                       winner_ok;
  logic                       data_urgent;
  logic                       take_retx;
  logic                       take_data;
  logic signed [    KeyW-1:0] slack;

  // ========================================================================
  // Earliest ideal time
  // ========================================================================

  // Keys are ideal times modulo 2^24. Ties go to the lower path number.
  function automatic logic earlier(input logic challenger_valid,
                                   input logic [KeyW-1:0] challenger_key, input logic holder_valid,
                                   input logic [KeyW-1:0] holder_key);
    logic signed [KeyW-1:0] distance;
    distance = challenger_key - holder_key;
    return challenger_valid && (!holder_valid || distance < 0);
  endfunction

  // ========================================================================
  // Stage 0: eligibility and group minimum
  // ========================================================================

  // A port is offered a pick every other cycle, which leaves one cycle for
  // its pending flag to settle between two picks.
  always_comb begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      eligible[path] = head_valid_i[path] && (path_port_i[path] == turn)
                    && (path_tokens_i[path] >= head_frame_i[path]);
    end
  end

  always_comb begin
    candidate_t level[GroupPow];
    for (int unsigned group = 0; group < NumGroups; group++) begin
      for (int unsigned leaf = 0; leaf < GroupPow; leaf++) begin
        level[leaf] = '0;
        if (leaf < GroupSize && group * GroupSize + leaf < NumPaths) begin
          level[leaf].valid = eligible[group*GroupSize+leaf];
          level[leaf].path  = PathIdxW'(group * GroupSize + leaf);
          level[leaf].key   = head_key_i[group*GroupSize+leaf];
        end
      end
      for (int unsigned width = GroupPow; width > 1; width = width / 2) begin
        for (int unsigned pair = 0; pair < width / 2; pair++) begin
          level[pair] = earlier(level[2*pair+1].valid, level[2*pair+1].key, level[2*pair].valid,
                                level[2*pair].key) ? level[2*pair+1] : level[2*pair];
        end
      end
      group_best[group] = level[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn         <= '0;
      stage1_valid <= 1'b0;
      stage1_port  <= '0;
      for (int unsigned group = 0; group < NumGroups; group++) group_reg[group] <= '0;
    end else begin
      turn         <= turn + 1'b1;
      stage1_valid <= !pending[turn];
      stage1_port  <= turn;
      for (int unsigned group = 0; group < NumGroups; group++) begin
        group_reg[group] <= group_best[group];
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
        level[pair] = earlier(level[2*pair+1].valid, level[2*pair+1].key, level[2*pair].valid,
                              level[2*pair].key) ? level[2*pair+1] : level[2*pair];
      end
    end
    winner = level[0];
  end

  // The list head cannot change under a winner, because only this port pops
  // the paths bound to it. The check covers a PORT write in between.
  assign winner_ok = winner.valid && head_valid_i[winner.path]
                  && (path_port_i[winner.path] == stage1_port);

  // A waiting retransmission goes first unless the earliest data frame would
  // then miss its slot by more than a frame time.
  assign slack = winner.key - now_key_i;
  assign data_urgent = winner_ok && (slack < UrgentSlack);
  assign take_retx = stage1_valid && retx_pending_i[stage1_port] && !data_urgent;
  assign take_data = stage1_valid && !take_retx && winner_ok && grant_space_i;

  always_comb begin
    retx_start_o              = '0;
    retx_start_o[stage1_port] = take_retx;
  end

  assign pick_valid_o  = take_data;
  assign pick_port_o   = stage1_port;
  assign pick_path_o   = PathW'(winner.path);
  assign pick_stream_o = head_stream_i[winner.path];

  // ========================================================================
  // Fetch-ahead slot per port
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if ((take_data || take_retx) && stage1_port == PortW'(port)) begin
          pending[port] <= 1'b1;
        end else if (frame_start_i[port] || grant_empty_i[port]) begin
          pending[port] <= 1'b0;
        end
      end
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_pick_with_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_data |-> !pending[stage1_port])
  else $error("jsn_pacer_port: second data frame fetched ahead on port %0d", stage1_port);

  a_pick_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_data |-> path_tokens_i[winner.path] >= head_frame_i[winner.path])
  else $error("jsn_pacer_port: pick without bucket cover");

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_checks
    a_no_start_and_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (take_data && stage1_port == PortW'(port)) |-> !frame_start_i[port])
    else $error("jsn_pacer_port: frame start on port %0d in the cycle of its pick", port);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
