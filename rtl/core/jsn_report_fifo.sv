// ==========================================================================
// jsn_report_fifo.sv : accepted reports of all ports, in order
// ==========================================================================

module jsn_report_fifo
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg      = JsnCfgDefault,
    parameter type      report_t = jsn_pkg::report_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic         [Cfg.num_ports-1:0] in_valid_i,
    input  report_t                          in_i       [Cfg.num_ports],
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output report_t                          out_o,
    output count_pulse_t                     count_o,
    output logic                             active_o
);

  // ========================================================================
  // Sizes
  // ========================================================================

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned Depth = Cfg.report_fifo_depth;
  localparam int unsigned LevelW = $clog2(Depth + 1);

  // ========================================================================
  // Arrival order
  // ========================================================================

  // One report enters per cycle. A report that arrives together with a
  // lower port's report waits one cycle in its port's holding register,
  // and held reports go ahead of new ones.
  logic    [NumPorts-1:0] held_valid_q;
  report_t                held_q       [NumPorts];
  logic                   pick_valid;
  logic                   pick_held;
  logic    [PortIdxW-1:0] pick_port;
  report_t                pick_report;
  logic                   push;
  logic                   fifo_ready;
  logic    [  LevelW-1:0] level;
  logic                   through;
  logic                   fifo_valid;
  report_t                fifo_out;

  always_comb begin
    pick_valid = 1'b0;
    pick_held  = 1'b0;
    pick_port  = '0;
    for (int port = NumPorts - 1; port >= 0; port--) begin
      if (in_valid_i[port]) begin
        pick_valid = 1'b1;
        pick_port  = PortIdxW'(port);
      end
    end
    for (int port = NumPorts - 1; port >= 0; port--) begin
      if (held_valid_q[port]) begin
        pick_valid = 1'b1;
        pick_held  = 1'b1;
        pick_port  = PortIdxW'(port);
      end
    end
  end

  assign pick_report = pick_held ? held_q[pick_port] : in_i[pick_port];

  // An empty FIFO shows the picked report in its arrival cycle. It enters
  // the FIFO only when it is not taken at once, and then stays at the
  // output unchanged.
  assign through = pick_valid && fifo_ready && (level == '0);
  assign push = pick_valid && fifo_ready && !(through && out_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (pick_held && (pick_port == PortIdxW'(port))) held_valid_q[port] <= 1'b0;
        if (in_valid_i[port] && !(!pick_held && (pick_port == PortIdxW'(port)))) begin
          held_valid_q[port] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (in_valid_i[port] && !(!pick_held && (pick_port == PortIdxW'(port)))) begin
        held_q[port] <= in_i[port];
      end
    end
  end

  // ========================================================================
  // Storage
  // ========================================================================

  jsn_fifo_ram #(
      .T    (report_t),
      .DEPTH(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_ready),
      .in_data  (pick_report),
      .out_valid(fifo_valid),
      .out_ready(out_ready_i),
      .out_data (fifo_out),
      .level    (level)
  );

  assign out_valid_o = fifo_valid || through;
  assign out_o       = fifo_valid ? fifo_out : pick_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_o <= '0;
    end else begin
      count_o                     <= '0;
      count_o[CntReportFifoDrops] <= pick_valid && !fifo_ready;
    end
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // A report in the FIFO may move from the RAM to the prefetch stage or
  // leave, so any level keeps the gate open. The retransmit scheduler takes
  // a report every 16 cycles, so this costs little. The FIFO's ready is a
  // register that is low in reset, so the first cycle after reset is
  // clocked to raise it.
  assign active_o = (in_valid_i != '0) || (held_valid_q != '0) || (level != '0) ||
      !fifo_ready || (count_o != '0);

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    a_held_room :
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_valid_i[port] && held_valid_q[port] |->
                         pick_held && (pick_port == PortIdxW'(port)))
    else $error("jsn_report_fifo: port %0d report arrived over a held one", port);
  end

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid && !fifo_ready |-> level == LevelW'(Depth))
  else $error("jsn_report_fifo: report dropped below full");

  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid_i != '0) |-> active_o)
  else $error("jsn_report_fifo: report arrived with the clock gate closed");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !active_o |-> !out_valid_o)
  else $error("jsn_report_fifo: output valid with the clock gate closed");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("jsn_report_fifo: output changed before it was taken");

  a_through_order :
  assert property (@(posedge clk) disable iff (!rst_n) through |-> !fifo_valid)
  else $error("jsn_report_fifo: report passed an older one");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
