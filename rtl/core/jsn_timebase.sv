// ==========================================================================
// jsn_timebase.sv : time of day, cycle counter and timer ticks
// ==========================================================================

module jsn_timebase
  import jsn_pkg::*;
#(
    // Cfg is part of every unit's parameter list and sizes nothing here
    /* verilator lint_off UNUSEDPARAM */
    parameter jsn_cfg_t Cfg         = JsnCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type      cfg_write_t = jsn_pkg::cfg_write_t,
    parameter type      time_t      = jsn_pkg::time_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic       [TimeW-1:0] tod_ns_i,
    input  logic                   cfg_wr_valid_i,
    input  cfg_write_t             cfg_wr_i,
    output time_t                  time_o
);

  localparam int unsigned TickDivW = 16;
  localparam logic [TickDivW-1:0] TickDivReset = TickDivW'(64);

  logic [   TimeW-1:0] tod_q;
  logic [        31:0] cycle_q;
  logic [        31:0] cycle_out;
  logic [TickDivW-1:0] tick_div_q;
  logic [TickDivW-1:0] tick_div_next;
  logic [TickDivW-1:0] remaining_q;
  logic                tick_q;
  logic [   TickW-1:0] ticks_q;
  logic                tick_div_write;

  // ========================================================================
  // Time of day and cycle counter
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_q   <= '0;
      cycle_q <= '0;
    end else begin
      tod_q   <= tod_ns_i;
      cycle_q <= cycle_q + 32'd1;
    end
  end

`ifdef JSN_TB_TIME_HOOK
  // Testbench time preset
  // The testbench moves the counter to a value that simulation cannot reach
  // by counting. The preset is an offset added after the register, so the
  // counter keeps its one driver.
  logic [31:0] hook_shift = '0;

  task automatic preset_cycle(input logic [31:0] value);
    hook_shift = value - cycle_q;
  endtask

  assign cycle_out = cycle_q + hook_shift;
`else
  assign cycle_out = cycle_q;
`endif

  // ========================================================================
  // Tick period
  // ========================================================================

  // A zero period never comes from the register unit, which refuses it, and
  // is ignored here so the down counter cannot wrap.
  assign tick_div_write = cfg_wr_valid_i && (cfg_wr_i.addr == RegTickDiv) &&
                          (cfg_wr_i.data[TickDivW-1:0] != '0);

  // A write in the cycle of the reload already sets the next period
  assign tick_div_next = tick_div_write ? cfg_wr_i.data[TickDivW-1:0] : tick_div_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_div_q <= TickDivReset;
    end else if (tick_div_write) begin
      tick_div_q <= cfg_wr_i.data[TickDivW-1:0];
    end
  end

  // ========================================================================
  // Tick pulse and tick counter
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= TickDivReset - TickDivW'(1);
      tick_q      <= 1'b0;
      ticks_q     <= '0;
    end else if (remaining_q == '0) begin
      remaining_q <= tick_div_next - TickDivW'(1);
      tick_q      <= 1'b1;
      ticks_q     <= ticks_q + TickW'(1);
    end else begin
      remaining_q <= remaining_q - TickDivW'(1);
      tick_q      <= 1'b0;
    end
  end

  always_comb begin
    time_o       = '0;
    time_o.tod   = tod_q;
    time_o.cycle = cycle_out;
    time_o.tick  = tick_q;
    time_o.ticks = ticks_q;
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_tick_counts :
  assert property (@(posedge clk) disable iff (!rst_n) (ticks_q != $past(ticks_q)) == tick_q)
  else $error("jsn_timebase: tick count and tick pulse disagree");

  a_tick_period :
  assert property (@(posedge clk) disable iff (!rst_n) tick_q |-> $past(remaining_q) == '0)
  else $error("jsn_timebase: tick before the period ended");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
