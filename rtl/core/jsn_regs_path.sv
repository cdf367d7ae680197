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
    input  logic                                lookup_i,
    input  logic [     ApbAddrW-1:0]            lookup_addr_i,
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

  // Copy RAM of eight words per path. The narrow registers share words 6
  // and 7 through the write mask.
  localparam int unsigned WordsPerPath = 8;
  localparam int unsigned CopyWordW = $clog2(WordsPerPath);
  localparam int unsigned RamDepth = NumPaths * WordsPerPath;
  localparam int unsigned RamAddrW = PathIndexW + CopyWordW;
  localparam int unsigned NumFields = int'(PathLawShift[PathBlockShift-1:2]) + 1;
  localparam int unsigned FieldIndexW = $clog2(NumFields);
  localparam int unsigned PortLsb = 16;
  localparam int unsigned LossLimitLsb = 16;

  localparam logic [ApbDataW-1:0] FullMask = '1;
  localparam logic [ApbDataW-1:0] RetxFractionMask = ApbDataW'(2 ** RetxFractionW - 1);
  localparam logic [ApbDataW-1:0] LossLimitMask = ApbDataW'(2 ** LossLimitW - 1);
  localparam logic [ApbDataW-1:0] ShiftMask =
      (ApbDataW'(2 ** DecreaseShiftW - 1) << DecreaseShiftLsb)
      | (ApbDataW'(2 ** RttGainW - 1) << RttGainLsb);

  // Copy RAM word of each writable register
  function automatic logic [CopyWordW-1:0] copy_word(input logic [PathBlockShift-1:0] register);
    unique case (register)
      PathDepth:                   return CopyWordW'(1);
      PathFloor:                   return CopyWordW'(2);
      PathCeiling:                 return CopyWordW'(3);
      PathRttLimit:                return CopyWordW'(4);
      PathStep:                    return CopyWordW'(5);
      PathRetxFrac, PathLossLimit: return CopyWordW'(6);
      PathPort, PathLawShift:      return CopyWordW'(7);
      default:                     return CopyWordW'(0);
    endcase
  endfunction

  // Position of the register in its word
  function automatic logic [4:0] copy_lsb(input logic [PathBlockShift-1:0] register);
    unique case (register)
      PathLossLimit: return 5'(LossLimitLsb);
      PathPort:      return 5'(PortLsb);
      default:       return 5'd0;
    endcase
  endfunction

  // Writable bits of the register, before the shift to its position
  function automatic logic [ApbDataW-1:0] copy_mask(input logic [PathBlockShift-1:0] register);
    unique case (register)
      PathRetxFrac:  return RetxFractionMask;
      PathLossLimit: return LossLimitMask;
      PathPort:      return ApbDataW'(1);
      PathLawShift:  return ShiftMask;
      default:       return FullMask;
    endcase
  endfunction

  logic                                     hit;
  logic                                     write;
  logic [      ApbAddrW-1:0]                offset;
  logic [    PathIndexW-1:0]                path;
  logic [PathBlockShift-1:0]                register;
  logic [   FieldIndexW-1:0]                field;
  logic [               4:0]                lsb;
  logic [      ApbDataW-1:0]                mask;

  logic                                     lookup_hit;
  logic [      ApbAddrW-1:0]                lookup_offset;
  logic [    PathIndexW-1:0]                lookup_path;
  logic [PathBlockShift-1:0]                lookup_register;
  logic [   FieldIndexW-1:0]                lookup_field;

  logic [      NumPaths-1:0][NumFields-1:0] written_q;
  logic                                     lookup_written_q;

  logic                                     ram_en;
  logic [      RamAddrW-1:0]                ram_addr;
  logic [      ApbDataW-1:0]                ram_wmask;
  logic [      ApbDataW-1:0]                ram_wdata;
  logic [      ApbDataW-1:0]                ram_rdata;

  assign hit = (int'(addr_i) >= int'(RegPathBase)) && (int'(addr_i) < PathEnd);
  assign write = access_i && write_i && hit && (register <= PathLawShift);
  assign offset = addr_i - RegPathBase;
  assign path = PathIndexW'(offset >> PathBlockShift);
  assign register = offset[PathBlockShift-1:0];

  assign lookup_offset = lookup_addr_i - RegPathBase;
  assign lookup_path = PathIndexW'(lookup_offset >> PathBlockShift);
  assign lookup_register = lookup_offset[PathBlockShift-1:0];
  assign lookup_hit      = lookup_i && (int'(lookup_addr_i) >= int'(RegPathBase))
                        && (int'(lookup_addr_i) < PathEnd) && (lookup_register <= PathLawShift);

  assign field = FieldIndexW'(register >> 2);
  assign lsb = copy_lsb(register);
  assign mask = copy_mask(register);
  assign lookup_field = FieldIndexW'(lookup_register >> 2);

  // ========================================================================
  // Copy RAM
  // ========================================================================

  // A read is looked up in the setup phase, so its data is ready in the
  // execute cycle. Writes take the execute cycle, so the two never meet.
  assign ram_en = write || lookup_hit;
  assign ram_addr = write ? {path, copy_word(register)} : {lookup_path, copy_word(lookup_register)};
  assign ram_wmask = mask << lsb;
  assign ram_wdata = (wdata_i & mask) << lsb;

  jsn_ram_sp #(
      .WIDTH(ApbDataW),
      .DEPTH(RamDepth)
  ) u_copy (
      .clk  (clk),
      .en   (ram_en),
      .we   (write),
      .addr (ram_addr),
      .wmask(ram_wmask),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // The RAM has no reset, so a register not written since reset reads zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q        <= '0;
      lookup_written_q <= 1'b0;
    end else begin
      if (write) written_q[path][field] <= 1'b1;
      if (lookup_hit) lookup_written_q <= written_q[lookup_path][lookup_field];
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
        PathRateNow: rdata_o = path_rate_i[path];
        PathSrtt:    rdata_o = path_srtt_i[path];
        default: begin
          if (lookup_written_q) rdata_o = (ram_rdata >> lsb) & mask;
        end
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

  a_lookup_not_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup_i && access_i))
  else $error("jsn_regs_path: lookup and access in one cycle");

  a_read_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n)
                   access_i && !write_i && hit && (register <= PathLawShift) |->
                   $past(
      lookup_hit
  ) && ($past(
      lookup_addr_i
  ) == addr_i))
  else $error("jsn_regs_path: read of path %0d without its lookup", path);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
