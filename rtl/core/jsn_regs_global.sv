// ==========================================================================
// jsn_regs_global.sv : global configuration registers
// ==========================================================================

module jsn_regs_global
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg    = JsnCfgDefault,
    parameter type      time_t = jsn_pkg::time_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the time of day is read here
    input  time_t                     time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      access_i,
    input  logic                      write_i,
    input  logic  [     ApbAddrW-1:0] addr_i,
    /* verilator lint_off UNUSEDSIGNAL */  // no global field reaches bits 31:24
    input  logic  [     ApbDataW-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  [     ApbDataW-1:0] rdata_o,
    output logic  [NumClockGates-1:0] clock_enable_o
);

  localparam int unsigned GroupTimeoutW = 24;
  localparam int unsigned ProbeIntervalW = 24;

  localparam logic [15:0] TickDivReset = 16'd64;
  localparam logic [15:0] PacerLeadReset = 16'd240;
  localparam logic [15:0] ReportPortReset = 16'h4A53;
  localparam logic [ProbeIntervalW-1:0] ProbeIntervalReset = ProbeIntervalW'(1024);

  logic [ NumClockGates-1:0] clock_enable_q;
  logic [              15:0] tick_div_q;
  logic [              15:0] pacer_lead_q;
  logic [              31:0] tod_high_q;
  logic [              15:0] report_port_q;
  logic [ GroupTimeoutW-1:0] group_timeout_q;
  logic [ProbeIntervalW-1:0] probe_interval_q;
  logic                      write;

  assign write = access_i && write_i;

  // ========================================================================
  // Global registers
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_enable_q   <= '0;
      tick_div_q       <= TickDivReset;
      pacer_lead_q     <= PacerLeadReset;
      report_port_q    <= ReportPortReset;
      group_timeout_q  <= '0;
      probe_interval_q <= ProbeIntervalReset;
    end else if (write) begin
      unique case (addr_i)
        RegClockEnable:   clock_enable_q <= wdata_i[NumClockGates-1:0];
        RegTickDiv:       tick_div_q <= wdata_i[15:0];
        RegPacerLead:     pacer_lead_q <= wdata_i[15:0];
        RegReportPort:    report_port_q <= wdata_i[15:0];
        RegGroupTimeout:  group_timeout_q <= wdata_i[GroupTimeoutW-1:0];
        RegProbeInterval: probe_interval_q <= wdata_i[ProbeIntervalW-1:0];
        default:          ;
      endcase
    end
  end

  // Reading TOD_LO latches the high word, so a 64-bit read is consistent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_high_q <= '0;
    end else if (access_i && !write_i && addr_i == RegTodLo) begin
      tod_high_q <= time_i.tod[63:32];
    end
  end

  // ========================================================================
  // Read data
  // ========================================================================

  always_comb begin
    rdata_o = '0;
    unique case (addr_i)
      RegId:            rdata_o = JsnIdValue;
      RegConfig: begin
        rdata_o[7:0]   = 8'(Cfg.num_streams);
        rdata_o[15:8]  = 8'(Cfg.num_paths);
        rdata_o[23:16] = 8'(Cfg.num_parity_ctx);
      end
      RegClockEnable:   rdata_o[NumClockGates-1:0] = clock_enable_q;
      RegTickDiv:       rdata_o[15:0] = tick_div_q;
      RegPacerLead:     rdata_o[15:0] = pacer_lead_q;
      RegTodLo:         rdata_o = time_i.tod[31:0];
      RegTodHi:         rdata_o = tod_high_q;
      RegReportPort:    rdata_o[15:0] = report_port_q;
      RegGroupTimeout:  rdata_o[GroupTimeoutW-1:0] = group_timeout_q;
      RegProbeInterval: rdata_o[ProbeIntervalW-1:0] = probe_interval_q;
      default:          rdata_o = '0;
    endcase
  end

  assign clock_enable_o = clock_enable_q;

endmodule
