// ==========================================================================
// jsn_power_trace.sv : unit input traces for power replay
// ==========================================================================

// The recorders are bound into jsn_top and the routed units, so this file
// holds one module and its binds.
/* verilator lint_off DECLFILENAME */

// With +POWER_TRACE=<folder> each bound instance writes the values at its
// inputs as they stand at every rising clock edge, one hex line per cycle,
// under a header that names the inputs from the most significant end.
module jsn_power_trace #(
    parameter int    WIDTH = 1,
    parameter string NAMES = ""
) (
    input logic             clk,
    input logic [WIDTH-1:0] values
);
  int file;

  initial begin
    string folder;
    string name;
    file = 0;
    if ($value$plusargs("POWER_TRACE=%s", folder)) begin
      name = $sformatf("%m");
      file = $fopen({folder, "/", name, ".trace"}, "w");
      if (file == 0) $fatal(1, "jsn_power_trace: cannot write %s/%s.trace", folder, name);
      $fwrite(file, "# %0d %s\n", WIDTH, NAMES);
    end
  end

  always @(posedge clk) begin
    if (file != 0) $fwrite(file, "%h\n", values);
  end

  final begin
    if (file != 0) $fclose(file);
  end
endmodule

// ==========================================================================
// Binds
// ==========================================================================

// Traffic at the pins of jsn_top, used to choose the windows
bind jsn_top jsn_power_trace #(
    .WIDTH(6),
    .NAMES("psel s_ingest_tvalid s_report_tvalid m_egress_tvalid m_axi_arvalid m_axi_awvalid")
) u_power_trace (
    .clk   (clk),
    .values({
      psel, s_ingest_tvalid, |s_report_tvalid, |m_egress_tvalid, m_axi_arvalid, m_axi_awvalid
    })
);

bind jsn_count_merge jsn_power_trace #(
    .WIDTH($bits(rst_n) + $bits(port0_i) + $bits(port1_i)),
    .NAMES("rst_n port0_i port1_i")
) u_power_trace (
    .clk   (clk),
    .values({rst_n, port0_i, port1_i})
);

bind jsn_timebase jsn_power_trace #(
    .WIDTH($bits(rst_n) + $bits(tod_ns_i) + $bits(cfg_wr_valid_i) + $bits(cfg_wr_i)),
    .NAMES("rst_n tod_ns_i cfg_wr_valid_i cfg_wr_i")
) u_power_trace (
    .clk   (clk),
    .values({rst_n, tod_ns_i, cfg_wr_valid_i, cfg_wr_i})
);

/* verilator lint_on DECLFILENAME */
