// ==========================================================================
// jsn_bufmgr_bind.sv : parity context binding per port and context
// ==========================================================================

module jsn_bufmgr_bind
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = 2,
    parameter int unsigned NUM_CONTEXTS  = 32,
    parameter type         parity_done_t = jsn_pkg::parity_done_t
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Mode commit in its issue cycle, with the port of each slot's path
    input  logic                                 mode_take_i,
    // Template, overflow, IP and k fields are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mode_commit_t                         mode_commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [PathSlots-1:0][PortW-1:0] commit_port_i,
    output logic                                 mode_refused_o,
    // Group opened on a context in stage 4
    input  logic                                 open_i,
    input  logic          [    PortW-1:0]        open_port_i,
    input  logic          [     CtxW-1:0]        open_ctx_i,
    // Parity frames of a context sent
    input  logic          [NUM_PORTS-1:0]        parity_done_valid_i,
    // Stream, slot and count are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  parity_done_t                         parity_done_i       [NUM_PORTS],
    /* verilator lint_on UNUSEDSIGNAL */
    // Context of a stage 2 grant
    input  logic          [    PortW-1:0]        query_port_i,
    input  logic          [     CtxW-1:0]        query_ctx_i,
    input  logic          [  StreamW-1:0]        query_stream_i,
    output logic                                 query_busy_o,
    output logic                                 query_owned_o,
    output logic                                 ending_o
);

  localparam int unsigned Ports = NUM_PORTS;
  localparam int unsigned Contexts = NUM_CONTEXTS;
  localparam int unsigned CtxIndexW = (Contexts > 1) ? $clog2(Contexts) : 1;

  logic [    Ports-1:0][Contexts-1:0] bound_q;
  logic [    Ports-1:0][Contexts-1:0] named_q;
  logic [    Ports-1:0][Contexts-1:0] busy_q;
  logic [  StreamW-1:0]               owner_q        [Ports][Contexts];
  logic [     CtxW-1:0]               commit_ctx     [PathSlots];
  logic [PathSlots-1:0]               commit_names;
  logic [PathSlots-1:0]               commit_foreign;

  function automatic logic ctx_busy(input logic [PortW-1:0] port, input logic [CtxW-1:0] ctx);
    return (32'(port) < Ports) && (32'(ctx) < Contexts) && busy_q[port][CtxIndexW'(ctx)];
  endfunction

  function automatic logic ctx_foreign(input logic [PortW-1:0] port, input logic [CtxW-1:0] ctx,
                                       input logic [StreamW-1:0] stream);
    return (32'(port) < Ports) && (32'(ctx) < Contexts) && bound_q[port][CtxIndexW'(ctx)] &&
        (owner_q[port][CtxIndexW'(ctx)] != stream);
  endfunction

  function automatic logic ctx_owned(input logic [PortW-1:0] port, input logic [CtxW-1:0] ctx,
                                     input logic [StreamW-1:0] stream);
    return (32'(port) < Ports) && (32'(ctx) < Contexts) && bound_q[port][CtxIndexW'(ctx)] &&
        named_q[port][CtxIndexW'(ctx)] && (owner_q[port][CtxIndexW'(ctx)] == stream);
  endfunction

  // ========================================================================
  // Context binding
  // ========================================================================

  assign commit_ctx[0] = mode_commit_i.mode.ctx_a;
  assign commit_ctx[1] = mode_commit_i.mode.ctx_b;
  assign commit_names[0] = mode_commit_i.mode.r != '0;
  assign commit_names[1] = (mode_commit_i.mode.r != '0) && mode_commit_i.mode.two_path;

  always_comb begin
    for (int slot = 0; slot < PathSlots; slot++) begin
      commit_foreign[slot] = commit_names[slot] &&
          ctx_foreign(commit_port_i[slot], commit_ctx[slot], mode_commit_i.stream);
    end
    mode_refused_o = (commit_foreign != '0) ||
        (mode_commit_i.mode.two_path && (mode_commit_i.mode.path_a == mode_commit_i.mode.path_b)) ||
        ((commit_names == '1) && (commit_port_i[0] == commit_port_i[1]) &&
         (commit_ctx[0] == commit_ctx[1]));
  end

  // A binding ends once the owner's mode no longer names it and no group
  // of the context is open or waiting for its parity frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= '0;
      named_q <= '0;
      busy_q  <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int ctx = 0; ctx < Contexts; ctx++) begin
          logic name;
          logic owned;
          name = 1'b0;
          for (int slot = 0; slot < PathSlots; slot++) begin
            if (commit_names[slot] && (32'(commit_port_i[slot]) == port) &&
                (32'(commit_ctx[slot]) == ctx)) begin
              name = 1'b1;
            end
          end
          owned = bound_q[port][ctx] && (owner_q[port][ctx] == mode_commit_i.stream);
          if (mode_take_i && !mode_refused_o && name) begin
            bound_q[port][ctx] <= 1'b1;
            named_q[port][ctx] <= 1'b1;
          end else if (mode_take_i && !mode_refused_o && owned) begin
            named_q[port][ctx] <= 1'b0;
          end else if (bound_q[port][ctx] && !named_q[port][ctx] && !busy_q[port][ctx]) begin
            bound_q[port][ctx] <= 1'b0;
          end

          if (open_i && (32'(open_port_i) == port) && (32'(open_ctx_i) == ctx)) begin
            busy_q[port][ctx] <= 1'b1;
          end else if (parity_done_valid_i[port] && (32'(parity_done_i[port].ctx) == ctx)) begin
            busy_q[port][ctx] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      for (int ctx = 0; ctx < Contexts; ctx++) begin
        for (int slot = 0; slot < PathSlots; slot++) begin
          if (mode_take_i && !mode_refused_o && commit_names[slot] &&
              (32'(commit_port_i[slot]) == port) && (32'(commit_ctx[slot]) == ctx)) begin
            owner_q[port][ctx] <= mode_commit_i.stream;
          end
        end
      end
    end
  end

  // ========================================================================
  // Queries
  // ========================================================================

  assign query_busy_o  = ctx_busy(query_port_i, query_ctx_i);
  assign query_owned_o = ctx_owned(query_port_i, query_ctx_i, query_stream_i);

  // A binding whose owner no longer names it and whose context is free ends
  // at the next edge without any request
  assign ending_o      = ((bound_q & ~named_q & ~busy_q) != '0);

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_binding_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((named_q & ~bound_q) == '0) && ((busy_q & ~bound_q) == '0))
  else $error("jsn_bufmgr_group: context named or busy without a binding");

  for (genvar port = 0; port < Ports; port++) begin : g_done_check
    a_parity_done_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
                     parity_done_valid_i[port] |-> ctx_busy(PortW'(port), parity_done_i[port].ctx))
    else $error("jsn_bufmgr_group: parity done on port %0d for a context that is not busy", port);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
