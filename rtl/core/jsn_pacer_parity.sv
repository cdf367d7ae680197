// ==========================================================================
// jsn_pacer_parity.sv : owed parity frames, slot waits and length corrections
// ==========================================================================

module jsn_pacer_parity
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      group_close_t = jsn_pkg::group_close_t,
    parameter type      parity_done_t = jsn_pkg::parity_done_t
) (
    input logic clk,
    input logic rst_n,

    // Closed groups from the buffer manager
    input logic         close_valid_i,
    input group_close_t close_i,

    // Responses to parity grants
    input logic               rsp_valid_i,
    input logic               rsp_ok_i,
    input logic [StreamW-1:0] rsp_stream_i,
    input logic               rsp_slot_i,
    input logic [  PortW-1:0] rsp_port_i,
    input logic [ FrameW-1:0] rsp_bytes_i,

    // Last parity frame of a group sent, one per port
    input logic         [Cfg.num_ports-1:0] done_valid_i,
    input parity_done_t                     done_i      [Cfg.num_ports],

    // Per stream and slot
    output logic [Cfg.num_streams-1:0][1:0]           owed_o,
    output logic [Cfg.num_streams-1:0][1:0]           wait_o,
    output logic [Cfg.num_streams-1:0][1:0][PathW-1:0] path_o,

    // Correction of the ideal time
    output logic                  credit_valid_o,
    input  logic                  credit_ready_i,
    output logic [   StreamW-1:0] credit_stream_o,
    output logic                  credit_slot_o,
    output logic [  CorrectW-1:0] credit_bytes_o,

    output logic busy_o
);

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  // Groups whose last parity frame is granted and not yet sent, per port:
  // the frames fetched ahead, the frame on the wire and one in its tlast cycle
  localparam int unsigned RecordDepth = FetchFrames + 2;
  localparam int unsigned DoneDepth = 4;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic               slot;
    logic [FrameW-1:0]  bytes;
  } record_t;

  typedef struct packed {
    record_t          record;
    logic [RW-1:0]    count;
    logic [LenW-1:0]  length;
  } done_t;

  logic    [        RW-1:0] owed       [NumStreams][2];
  logic    [NumStreams-1:0] waiting    [2];
  logic    [     PathW-1:0] group_path [NumStreams][2];

  logic    [  NumPorts-1:0] record_push;
  logic    [  NumPorts-1:0] record_ready;
  logic    [  NumPorts-1:0] record_valid;
  record_t                  record_head[NumPorts];
  record_t                  record_in;
  logic    [  NumPorts-1:0] done_ready;
  logic    [  NumPorts-1:0] done_valid;
  logic    [  NumPorts-1:0] done_take;
  done_t                    done_in    [NumPorts];
  done_t                    done_head  [NumPorts];

  logic                     pick_valid;
  logic    [  PortIdxW-1:0] pick_port;
  logic                     load;
  logic                     credit_pending;
  logic    [   IndexW-1:0]  engine_stream;
  logic                     engine_slot;
  logic    [  CorrectW-1:0] engine_credit;
  logic                     last_grant;
  logic    [   ExcessW-1:0] load_bytes;

  // ========================================================================
  // Owed frames and slot waits
  // ========================================================================

  assign last_grant = rsp_valid_i && rsp_ok_i
                   && (owed[IndexW'(rsp_stream_i)][rsp_slot_i] == RW'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        owed[stream][0] <= '0;
        owed[stream][1] <= '0;
      end
      waiting[0] <= '0;
      waiting[1] <= '0;
    end else begin
      if (close_valid_i) owed[IndexW'(close_i.stream)][close_i.slot] <= close_i.count;

      // An empty answer means the buffer manager owes nothing on the slot
      if (rsp_valid_i) begin
        if (rsp_ok_i) begin
          owed[IndexW'(rsp_stream_i)][rsp_slot_i] <=
              owed[IndexW'(rsp_stream_i)][rsp_slot_i] - 1'b1;
        end else begin
          owed[IndexW'(rsp_stream_i)][rsp_slot_i] <= '0;
        end
      end

      if (last_grant) waiting[rsp_slot_i][IndexW'(rsp_stream_i)] <= 1'b1;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (done_valid_i[port]) waiting[done_i[port].slot][IndexW'(done_i[port].stream)] <= 1'b0;
      end
    end
  end

  // The path of a group is kept for its parity frames, whatever later
  // commits do to the stream's mode
  always_ff @(posedge clk) begin
    if (close_valid_i) group_path[IndexW'(close_i.stream)][close_i.slot] <= close_i.path;
  end

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        owed_o[stream][slot] = (owed[stream][slot] != '0);
        wait_o[stream][slot] = waiting[slot][stream];
        path_o[stream][slot] = group_path[stream][slot];
      end
    end
  end

  // ========================================================================
  // Group records, in the order the port sends the groups
  // ========================================================================

  assign record_in.stream = rsp_stream_i;
  assign record_in.slot   = rsp_slot_i;
  assign record_in.bytes  = rsp_bytes_i;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assign record_push[port] = last_grant && (rsp_port_i == PortW'(port));

    jsn_fifo #(
        .T    (record_t),
        .DEPTH(RecordDepth)
    ) u_record_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (record_push[port]),
        .in_ready (record_ready[port]),
        .in_data  (record_in),
        .out_valid(record_valid[port]),
        .out_ready(done_valid_i[port]),
        .out_data (record_head[port]),
        /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
        .level    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign done_in[port].record = record_head[port];
    assign done_in[port].count  = done_i[port].count;
    assign done_in[port].length = done_i[port].length;

    jsn_fifo #(
        .T    (done_t),
        .DEPTH(DoneDepth)
    ) u_done_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (done_valid_i[port]),
        .in_ready (done_ready[port]),
        .in_data  (done_in[port]),
        .out_valid(done_valid[port]),
        .out_ready(done_take[port]),
        .out_data (done_head[port]),
        /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
        .level    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign done_take[port] = load && (pick_port == PortIdxW'(port));
  end

  // ========================================================================
  // Correction of one group at a time
  // ========================================================================

  jsn_pacer_rr #(
      .WIDTH(NumPorts)
  ) u_done_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .request_i(done_valid),
      .take_i   (load),
      .valid_o  (pick_valid),
      .index_o  (pick_port)
  );

  assign load = pick_valid && !credit_pending;

  // Each parity frame was paced at its maximum. A frame longer than that,
  // possible only after a SEGMENT write, is not corrected.
  always_comb begin
    done_t             head;
    logic [FrameW-1:0] excess;
    head       = done_head[pick_port];
    excess     = (head.record.bytes > FrameW'(head.length)) ?
        head.record.bytes - FrameW'(head.length) : '0;
    load_bytes = ExcessW'(head.count) * ExcessW'(excess);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_pending <= 1'b0;
    end else if (load) begin
      credit_pending <= 1'b1;
    end else begin
      if (credit_ready_i) credit_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      engine_stream <= IndexW'(done_head[pick_port].record.stream);
      engine_slot   <= done_head[pick_port].record.slot;
      engine_credit <= CorrectW'(load_bytes);
    end
  end

  assign credit_valid_o  = credit_pending;
  assign credit_stream_o = StreamW'(engine_stream);
  assign credit_slot_o   = engine_slot;
  assign credit_bytes_o  = engine_credit;

  // Records wait for their parity done with the clock stopped
  assign busy_o = (|done_valid) || credit_pending;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_close_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   close_valid_i |-> owed[IndexW'(close_i.stream)][close_i.slot] == '0
                   && !waiting[close_i.slot][IndexW'(close_i.stream)] && close_i.count != '0)
  else $error("jsn_pacer_parity: close of stream %0d slot %0d while its last group is open",
              close_i.stream, close_i.slot);

  a_grant_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_i && rsp_ok_i |-> owed[IndexW'(rsp_stream_i)][rsp_slot_i] != '0)
  else $error("jsn_pacer_parity: parity grant of stream %0d slot %0d that owes nothing",
              rsp_stream_i, rsp_slot_i);

  a_record_space :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(record_push & ~record_ready)))
  else $error("jsn_pacer_parity: group record queue overflow");

  a_done_space :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(done_valid_i & ~done_ready)))
  else $error("jsn_pacer_parity: parity done queue overflow");

  for (genvar port = 0; port < NumPorts; port++) begin : g_done_checks
    a_done_record :
    assert property (@(posedge clk) disable iff (!rst_n)
                     done_valid_i[port] |-> record_valid[port]
                     && record_head[port].stream == done_i[port].stream
                     && record_head[port].slot == done_i[port].slot)
    else $error("jsn_pacer_parity: port %0d parity done of stream %0d matches no granted group",
                port, done_i[port].stream);

    a_done_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
                     done_valid_i[port] |-> waiting[done_i[port].slot][IndexW'(done_i[port].stream)])
    else $error("jsn_pacer_parity: parity done of stream %0d slot %0d with no wait",
                done_i[port].stream, done_i[port].slot);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
