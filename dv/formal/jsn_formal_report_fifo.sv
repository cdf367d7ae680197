// ==========================================================================
// jsn_formal_report_fifo.sv : report FIFO exactly-once properties
// ==========================================================================

module jsn_formal_report_fifo
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t    Cfg        = JsnCfgDefault,
    parameter int unsigned ReportBits = $bits(jsn_pkg::report_t)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                     [Cfg.num_ports-1:0] in_valid_i,
    input logic                     [ ReportBits-1:0]   in_i        [Cfg.num_ports],
    input logic                                         out_valid_o,
    input logic                                         out_ready_i,
    input logic                     [ ReportBits-1:0]   out_o,
    input logic                     [Cfg.num_ports-1:0] held_valid_q,
    input logic                                         pick_valid,
    input logic                                         pick_held,
    input logic    [((Cfg.num_ports > 1) ? $clog2(Cfg.num_ports) : 1)-1:0] pick_port,
    input logic                     [ ReportBits-1:0]   pick_report,
    input logic                                         push,
    input logic                                         through,
    input logic    [$clog2(Cfg.report_fifo_depth+1)-1:0] level,
    input count_pulse_t                                 count_o
);

  typedef logic [ReportBits-1:0] report_t;

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned LevelW = $clog2(Cfg.report_fifo_depth + 1);

  // ========================================================================
  // Choice of the tracked report
  // ========================================================================

  // The proof tracks one report picked by the solver through the free
  // inputs of its environment (u_free). In simulation a report is picked
  // at random whenever none is tracked.
`ifdef FORMAL
  logic                choose;
  logic [PortIdxW-1:0] choose_port;

  assign choose      = u_free.any_seq[0];
  assign choose_port = PortIdxW'(u_free.any_const);
`else
  logic                choose;
  logic [PortIdxW-1:0] choose_port;

  // A local LFSR makes the random picks, so the testbench's own random
  // sequence is not disturbed
  logic [15:0] lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lfsr_q <= 16'hACE1;
    else lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
  end

  assign choose      = lfsr_q[1:0] == 2'b00;
  assign choose_port = PortIdxW'(lfsr_q[2] && (NumPorts > 1));
`endif

  // ========================================================================
  // Tracked report
  // ========================================================================

  // Stages: arrived and not yet picked, in the FIFO, dropped (count due)
  logic                arrived_q;
  logic                arrived_now;
  logic                waited_q;
  logic                inside_q;
  logic                dropped_q;
  logic                done_q;
  logic [PortIdxW-1:0] port_q;
  report_t             data_q;
  logic [  LevelW-1:0] ahead_q;
  logic                pop;
  logic                picked_new;
  logic                picked_held;
  logic                picked;
  logic                passes;
  logic                dropped;
  logic                leaves;
  logic                start;

  assign pop = out_valid_o && out_ready_i;
  assign start = !arrived_q && !inside_q && !dropped_q && !done_q && choose &&
      in_valid_i[choose_port];

  // The report in the arrival cycle is picked straight from the input
  assign arrived_now = start;
  assign picked_new = arrived_now && !pick_held && (pick_port == choose_port);
  assign picked_held = arrived_q && pick_held && (pick_port == port_q);
  assign picked = picked_new || picked_held;
  assign passes = picked && through && out_ready_i;
  assign dropped = picked && !push && !passes;
  assign leaves = inside_q && pop && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= 1'b0;
      waited_q  <= 1'b0;
      inside_q  <= 1'b0;
      dropped_q <= 1'b0;
      done_q    <= 1'b0;
      port_q    <= '0;
      ahead_q   <= '0;
    end else begin
      dropped_q <= 1'b0;
      if (start) port_q <= choose_port;
      if (start && !picked_new) arrived_q <= 1'b1;
      if (arrived_q) waited_q <= 1'b1;
      if (picked_held) arrived_q <= 1'b0;
      if (picked && push) begin
        inside_q <= 1'b1;
        ahead_q  <= level - LevelW'(pop);
      end
      if (dropped) dropped_q <= 1'b1;
      if (inside_q && pop && (ahead_q != '0)) ahead_q <= ahead_q - 1'b1;
      if (leaves) inside_q <= 1'b0;
      if (picked) waited_q <= 1'b0;

`ifdef FORMAL
      // One report per proof
      if (leaves || (picked && !push)) done_q <= 1'b1;
`endif
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (start && (choose_port == PortIdxW'(port))) data_q <= in_i[port];
    end
  end

  // ========================================================================
  // Properties
  // ========================================================================

  // Held at most one cycle, picked with its own data, left at its own pop
  // with its own data or taken in its pick cycle from an empty FIFO,
  // counted when dropped, and inside the FIFO's level while it waits.

`ifdef FORMAL
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (rst_n && !init) begin
      p_held_once : assert (!(waited_q && arrived_q && !picked_held));
      p_pick_data : assert (!(picked_held && (pick_report != data_q)));
      p_leave_data : assert (!(leaves && (out_o != data_q)));
      p_pass_data : assert (!(passes && (out_o != pick_report)));
      p_inside_level : assert (!(inside_q && (ahead_q >= level)));
      p_drop_counted : assert (!(dropped_q && !count_o[CntReportFifoDrops]));
    end
  end

  // Reachability of each case
  always_comb begin
    if (rst_n && !init) begin
      c_leave_behind : cover (leaves && waited_q == 1'b0 && level > LevelW'(1));
      c_leave_held : cover (leaves);
      c_held_enter : cover (picked_held && push);
      c_drop : cover (dropped);
      c_pass : cover (passes);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_formal_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) arrived_q && waited_q |-> picked_held)
  else $error("jsn_formal_report_fifo: report held for more than one cycle");

  a_formal_pick_data :
  assert property (@(posedge clk) disable iff (!rst_n) picked_held |-> pick_report == data_q)
  else $error("jsn_formal_report_fifo: held report changed before it entered");

  a_formal_leave_data :
  assert property (@(posedge clk) disable iff (!rst_n) leaves |-> out_o == data_q)
  else $error("jsn_formal_report_fifo: report left out of order or changed");

  a_formal_inside_level :
  assert property (@(posedge clk) disable iff (!rst_n) inside_q |-> ahead_q < level)
  else $error("jsn_formal_report_fifo: report lost from the FIFO");

  a_formal_pass_data :
  assert property (@(posedge clk) disable iff (!rst_n) passes |-> out_o == pick_report)
  else $error("jsn_formal_report_fifo: report passed with other data");

  a_formal_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) dropped |=> count_o[CntReportFifoDrops])
  else $error("jsn_formal_report_fifo: dropped report not counted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind jsn_report_fifo jsn_formal_report_fifo #(
    .Cfg       (Cfg),
    .ReportBits($bits(report_t))
) u_formal_report_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid_i  (in_valid_i),
    .in_i        (in_i),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_o       (out_o),
    .held_valid_q(held_valid_q),
    .pick_valid  (pick_valid),
    .pick_held   (pick_held),
    .pick_port   (pick_port),
    .pick_report (pick_report),
    .push        (push),
    .through     (through),
    .level       (level),
    .count_o     (count_o)
);
