// ==========================================================================
// jsn_regs_path.sv : path registers and rate law readback
// ==========================================================================

module jsn_regs_path
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                access_i,
    input  logic                                write_i,
    input  logic [     ApbAddrW-1:0]            addr_i,
    input  logic [     ApbDataW-1:0]            wdata_i,
    input  logic [Cfg.num_paths-1:0][RateW-1:0] path_rate_i,
    input  logic [Cfg.num_paths-1:0][     31:0] path_srtt_i,
    output logic [     ApbDataW-1:0]            rdata_o
);

  localparam int unsigned NumPaths = Cfg.num_paths;
  localparam int unsigned PathEnd = int'(RegPathBase) + NumPaths * PathBlockBytes;
  localparam int unsigned PathBlockShift = $clog2(PathBlockBytes);
  localparam int unsigned PathIndexW = (NumPaths > 1) ? $clog2(NumPaths) : 1;
  localparam int unsigned RetxFractionW = 16;
  localparam int unsigned LossLimitW = 16;
  localparam int unsigned DecreaseShiftW = 4;
  localparam int unsigned RttGainW = 4;
  localparam int unsigned MaxRttGain = 8;

  // SHIFT fields
  localparam int unsigned DecreaseShiftLsb = 0;
  localparam int unsigned RttGainLsb = 8;

  logic [      NumPaths-1:0] port_q;
  logic [         RateW-1:0] rate_q          [NumPaths];
  logic [              31:0] depth_q         [NumPaths];
  logic [ RetxFractionW-1:0] retx_fraction_q [NumPaths];
  logic [         RateW-1:0] floor_q         [NumPaths];
  logic [         RateW-1:0] ceiling_q       [NumPaths];
  logic [    LossLimitW-1:0] loss_limit_q    [NumPaths];
  logic [              31:0] rtt_limit_q     [NumPaths];
  logic [         RateW-1:0] step_q          [NumPaths];
  logic [DecreaseShiftW-1:0] decrease_shift_q[NumPaths];
  logic [      RttGainW-1:0] rtt_gain_q      [NumPaths];

  logic                      hit;
  logic                      write;
  logic [      ApbAddrW-1:0] offset;
  logic [    PathIndexW-1:0] path;
  logic [PathBlockShift-1:0] register;

  assign hit      = (int'(addr_i) >= int'(RegPathBase)) && (int'(addr_i) < PathEnd);
  assign write    = access_i && write_i && hit;
  assign offset   = addr_i - RegPathBase;
  assign path     = PathIndexW'(offset >> PathBlockShift);
  assign register = offset[PathBlockShift-1:0];

  // ========================================================================
  // Registers
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_q <= '0;
      for (int index = 0; index < NumPaths; index++) begin
        rate_q[index]           <= '0;
        depth_q[index]          <= '0;
        retx_fraction_q[index]  <= '0;
        floor_q[index]          <= '0;
        ceiling_q[index]        <= '0;
        loss_limit_q[index]     <= '0;
        rtt_limit_q[index]      <= '0;
        step_q[index]           <= '0;
        decrease_shift_q[index] <= '0;
        rtt_gain_q[index]       <= '0;
      end
    end else if (write) begin
      unique case (register)
        PathPort:      port_q[path] <= wdata_i[0];
        PathRate:      rate_q[path] <= wdata_i;
        PathDepth:     depth_q[path] <= wdata_i;
        PathRetxFrac:  retx_fraction_q[path] <= wdata_i[RetxFractionW-1:0];
        PathFloor:     floor_q[path] <= wdata_i;
        PathCeiling:   ceiling_q[path] <= wdata_i;
        PathLossLimit: loss_limit_q[path] <= wdata_i[LossLimitW-1:0];
        PathRttLimit:  rtt_limit_q[path] <= wdata_i;
        PathStep:      step_q[path] <= wdata_i;
        PathLawShift: begin
          decrease_shift_q[path] <= wdata_i[DecreaseShiftLsb+:DecreaseShiftW];
          rtt_gain_q[path]       <= wdata_i[RttGainLsb+:RttGainW];
        end
        default:       ;
      endcase
    end
  end

  // ========================================================================
  // Read data
  // ========================================================================

  // RATE returns the value written. RATE_NOW and SRTT come from the path
  // rate unit.
  always_comb begin
    rdata_o = '0;
    if (hit) begin
      unique case (register)
        PathPort:      rdata_o[0] = port_q[path];
        PathRate:      rdata_o = rate_q[path];
        PathDepth:     rdata_o = depth_q[path];
        PathRetxFrac:  rdata_o[RetxFractionW-1:0] = retx_fraction_q[path];
        PathFloor:     rdata_o = floor_q[path];
        PathCeiling:   rdata_o = ceiling_q[path];
        PathLossLimit: rdata_o[LossLimitW-1:0] = loss_limit_q[path];
        PathRttLimit:  rdata_o = rtt_limit_q[path];
        PathStep:      rdata_o = step_q[path];
        PathLawShift: begin
          rdata_o[DecreaseShiftLsb+:DecreaseShiftW] = decrease_shift_q[path];
          rdata_o[RttGainLsb+:RttGainW]             = rtt_gain_q[path];
        end
        PathRateNow:   rdata_o = path_rate_i[path];
        PathSrtt:      rdata_o = path_srtt_i[path];
        default:       rdata_o = '0;
      endcase
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (RateW == ApbDataW)
    else $fatal(1, "jsn_regs_path: a %0d-bit rate does not fill a register", RateW);
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_read_only_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write |-> (register != PathRateNow) && (register != PathSrtt))
  else $error("jsn_regs_path: write to RATE_NOW or SRTT of path %0d reached the registers", path);

  a_gain_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && (register == PathLawShift) |->
                   int'(wdata_i[RttGainLsb+:RttGainW]) <= MaxRttGain)
  else
    $error("jsn_regs_path: RTT gain %0d written to path %0d", wdata_i[RttGainLsb+:RttGainW], path);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
