// ==========================================================================
// jsn_formal_events.sv : event queue exactly-once properties
// ==========================================================================

module jsn_formal_events
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t    Cfg       = JsnCfgDefault,
    parameter int unsigned EventBits = $bits(jsn_pkg::event_t)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    event_valid_i,
    input logic [EventBits-1:0]                    event_i,
    input logic                                    unrec_valid_i,
    input logic                                    unrec_ready_o,
    input logic [EventBits-1:0]                    unrec_i,
    input logic                                    head_valid,
    input logic [EventBits-1:0]                    head,
    input logic                                    pop,
    input logic [$clog2(Cfg.event_depth + 1)-1:0] level_q,
    input logic                                    drop_accept,
    input logic                                    lost,
    input logic [                            31:0] lost_count
);

  localparam int unsigned LevelW = $clog2(Cfg.event_depth + 1);

  // ========================================================================
  // Tracked event
  // ========================================================================

  // The proof follows one event picked by the solver, either an
  // unrecoverable event at its handshake (the close of its packet) or a
  // drop event as it arrives. In simulation an event is picked at random
  // whenever none is tracked.
  logic choose;
  logic choose_drop;

`ifdef FORMAL
  assign choose      = u_free.any_seq[2];
  assign choose_drop = u_free.any_seq[3];
`else
  // A local LFSR makes the random picks, so the testbench's own random
  // sequence is not disturbed
  logic [15:0] lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lfsr_q <= 16'hACE1;
    else lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
  end

  assign choose      = lfsr_q[1:0] == 2'b00;
  assign choose_drop = lfsr_q[3];
`endif

  logic                 unrec_accept;
  logic                 start_unrec;
  logic                 start_drop;
  logic                 inside_q;
  logic                 done_q;
  logic                 lost_q;
  logic [EventBits-1:0] event_q;
  logic [   LevelW-1:0] ahead_q;
  logic                 leaves;
  logic [         31:0] lost_count_q;

  assign unrec_accept = unrec_valid_i && unrec_ready_o;
  assign start_unrec = !inside_q && !done_q && choose && !choose_drop && unrec_accept;
  assign start_drop = !inside_q && !done_q && choose && choose_drop && event_valid_i;
  assign leaves = inside_q && pop && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 1'b0;
      done_q   <= 1'b0;
      lost_q   <= 1'b0;
      ahead_q  <= '0;
    end else begin
      lost_q <= start_drop && !drop_accept;
      if (start_unrec || (start_drop && drop_accept)) begin
        inside_q <= 1'b1;
        ahead_q  <= level_q - LevelW'(pop) + LevelW'(start_drop && unrec_accept);
      end
      if (inside_q && pop && (ahead_q != '0)) ahead_q <= ahead_q - 1'b1;
      if (leaves) inside_q <= 1'b0;
`ifdef FORMAL
      if (leaves || (start_drop && !drop_accept)) done_q <= 1'b1;
`endif
    end
  end

  always_ff @(posedge clk) begin
    if (start_unrec) event_q <= unrec_i;
    if (start_drop) event_q <= event_i;
    lost_count_q <= lost_count;
  end

  // ========================================================================
  // Properties
  // ========================================================================

  // An accepted event stays counted in the level until it is read, is
  // read exactly when the events ahead of it have been, with its own
  // content, and a drop event that is not queued is counted as lost.

`ifdef FORMAL
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (rst_n && !init) begin
      p_inside_level : assert (!(inside_q && (ahead_q >= level_q)));
      p_leave_data : assert (!(leaves && (head != event_q)));
      p_head_valid : assert (!(inside_q && !head_valid));
      p_lost_counted : assert (!(lost_q && (lost_count != lost_count_q + 32'd1)));
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      c_unrec_leaves : cover (leaves && !choose_drop);
      c_drop_behind : cover (start_drop && drop_accept && unrec_accept);
      c_drop_lost : cover (start_drop && !drop_accept);
      c_full_read : cover (leaves && level_q == LevelW'(Cfg.event_depth));
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_formal_inside_level :
  assert property (@(posedge clk) disable iff (!rst_n) inside_q |-> ahead_q < level_q)
  else $error("jsn_formal_events: queued event lost");

  a_formal_leave_data :
  assert property (@(posedge clk) disable iff (!rst_n) leaves |-> head == event_q)
  else $error("jsn_formal_events: event read out of order or changed");

  a_formal_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) inside_q |-> head_valid)
  else $error("jsn_formal_events: queued event not valid at the head of the queue");

  a_formal_lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start_drop && !drop_accept |=> lost_count == $past(lost_count) + 32'd1)
  else $error("jsn_formal_events: drop event neither queued nor counted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind jsn_regs_events jsn_formal_events #(
    .Cfg      (Cfg),
    .EventBits($bits(event_t))
) u_formal_events (
    .clk          (clk),
    .rst_n        (rst_n),
    .event_valid_i(event_valid_i),
    .event_i      (event_i),
    .unrec_valid_i(unrec_valid_i),
    .unrec_ready_o(unrec_ready_o),
    .unrec_i      (unrec_i),
    .head_valid   (head_valid),
    .head         (head),
    .pop          (pop),
    .level_q      (level_q),
    .drop_accept  (drop_accept),
    .lost         (lost),
    .lost_count   (counts_q[CntEventsLost])
);
