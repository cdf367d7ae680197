// ==========================================================================
// jsn_pacer_ready.sv : per-path ready lists of released streams
// ==========================================================================

module jsn_pacer_ready
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
    input logic clk,
    input logic rst_n,

    // Push, always taken
    input logic               push_valid_i,
    input logic [StreamW-1:0] push_stream_i,
    input logic [  PathW-1:0] push_path_i,
    input logic [   KeyW-1:0] push_key_i,
    input logic [ FrameW-1:0] push_frame_i,

    // Take the head of a path
    input logic             pop_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // high bits are zero below 32 paths
    input logic [PathW-1:0] pop_path_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Heads
    output logic [Cfg.num_paths-1:0]              head_valid_o,
    output logic [Cfg.num_paths-1:0][StreamW-1:0] head_stream_o,
    output logic [Cfg.num_paths-1:0][   KeyW-1:0] head_key_o,
    output logic [Cfg.num_paths-1:0][ FrameW-1:0] head_frame_o,

    output logic busy_o
);

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam int unsigned NumPaths = Cfg.num_paths;
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned PathIdxW = (NumPaths > 1) ? $clog2(NumPaths) : 1;
  localparam int unsigned WireShift = 5;  // 32 bytes per cycle on the port

  typedef struct packed {
    logic [StreamW-1:0] next;
    logic [KeyW-1:0]    key;
    logic [FrameW-1:0]  frame;
  } node_t;

  localparam int unsigned NodeW = $bits(node_t);

  logic        [NumPaths-1:0] valid;
  logic        [NumPaths-1:0] loading;
  logic        [ StreamW-1:0] head           [NumPaths];
  logic        [ StreamW-1:0] tail           [NumPaths];
  logic        [    KeyW-1:0] head_key       [NumPaths];
  logic        [  FrameW-1:0] head_frame     [NumPaths];

  logic                       pop_single;
  logic                       pop_read;
  logic                       push_link;
  logic                       push_first;
  logic                       push_front;
  logic signed [    KeyW-1:0] front_distance;
  logic                       load_valid;
  logic        [PathIdxW-1:0] load_path;
  logic        [PathIdxW-1:0] push_path;
  logic        [PathIdxW-1:0] pop_path;
  node_t                      node_rd_data;
  node_t                      node_wr_data;

  // ========================================================================
  // Pop and push decisions
  // ========================================================================

  assign push_path = PathIdxW'(push_path_i);
  assign pop_path = PathIdxW'(pop_path_i);

  assign pop_single = pop_valid_i && (head[pop_path] == tail[pop_path]);
  assign pop_read = pop_valid_i && !pop_single;

  // A push onto a list emptied by the pop in the same cycle starts it again
  assign push_first = push_valid_i && (!valid[push_path] || (pop_single && pop_path == push_path));

  // A stream whose frame must finish before the head's goes in front of
  // it, in the port's order of release key plus wire cycles. Lists keep
  // release order behind the head, because a search of the links is not
  // possible in one cycle. A head that is loading or popped is left alone.
  assign front_distance = (push_key_i + KeyW'(push_frame_i >> WireShift))
                        - (head_key[push_path] + KeyW'(head_frame[push_path] >> WireShift));
  assign push_front = push_valid_i && !push_first && !loading[push_path]
                   && !(pop_valid_i && pop_path == push_path) && (front_distance < 0);
  assign push_link = push_valid_i && !push_first && !push_front;

  always_comb begin
    if (push_front) begin
      node_wr_data.next  = head[push_path];
      node_wr_data.key   = head_key[push_path];
      node_wr_data.frame = head_frame[push_path];
    end else begin
      node_wr_data.next  = push_stream_i;
      node_wr_data.key   = push_key_i;
      node_wr_data.frame = push_frame_i;
    end
  end

  // ========================================================================
  // Successor links
  // ========================================================================

  // Each node holds its successor's key and frame, so a pop loads the new
  // head with one read.
  jsn_ram_1r1w #(
      .WIDTH(NodeW),
      .DEPTH(NumStreams)
  ) u_node (
      .clk    (clk),
      .wr_en  (push_link || push_front),
      .wr_addr(push_front ? IndexW'(push_stream_i) : IndexW'(tail[push_path])),
      .wr_mask({NodeW{1'b1}}),
      .wr_data(node_wr_data),
      .rd_en  (pop_read),
      .rd_addr(IndexW'(head[pop_path])),
      .rd_data(node_rd_data)
  );

  // ========================================================================
  // List state
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid      <= '0;
      loading    <= '0;
      load_valid <= 1'b0;
      load_path  <= '0;
      for (int unsigned path = 0; path < NumPaths; path++) begin
        head[path]       <= '0;
        tail[path]       <= '0;
        head_key[path]   <= '0;
        head_frame[path] <= '0;
      end
    end else begin
      load_valid <= pop_read;
      load_path  <= pop_path;

      if (load_valid) begin
        loading[load_path]    <= 1'b0;
        head[load_path]       <= node_rd_data.next;
        head_key[load_path]   <= node_rd_data.key;
        head_frame[load_path] <= node_rd_data.frame;
      end

      if (pop_single) valid[pop_path] <= 1'b0;
      if (pop_read) loading[pop_path] <= 1'b1;

      if (push_first || push_front) begin
        valid[push_path]      <= 1'b1;
        head[push_path]       <= push_stream_i;
        head_key[push_path]   <= push_key_i;
        head_frame[push_path] <= push_frame_i;
      end
      if (push_first || push_link) tail[push_path] <= push_stream_i;
    end
  end

  always_comb begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      head_valid_o[path]  = valid[path] && !loading[path];
      head_stream_o[path] = head[path];
      head_key_o[path]    = head_key[path];
      head_frame_o[path]  = head_frame[path];
    end
  end

  assign busy_o = load_valid;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_pop_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pop_valid_i |-> valid[pop_path] && !loading[pop_path])
  else $error("jsn_pacer_ready: pop of an empty or loading list");

  a_path_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push_valid_i |-> int'(push_path_i) < int'(NumPaths))
  else $error("jsn_pacer_ready: push to path %0d beyond the path count", push_path_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
