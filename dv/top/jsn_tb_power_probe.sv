// ==========================================================================
// jsn_tb_power_probe.sv : RAM access and gated clock edge counters
// ==========================================================================

// The probes are bound into every RAM wrapper and clock gate of the
// design, so this file holds a package and several small modules.
/* verilator lint_off DECLFILENAME */

package jsn_tb_power_pkg;

  typedef enum int {
    ProbeRam  = 0,
    ProbeGate = 1
  } probe_kind_e;

  // ========================================================================
  // Counters, one entry per bound instance
  // ========================================================================

  string probe_names[$];
  probe_kind_e probe_kinds[$];
  int unsigned probe_counts[$];
  int unsigned probe_clocks[$];

  function automatic int probe_register(input string name, input probe_kind_e kind);
    probe_names.push_back(name);
    probe_kinds.push_back(kind);
    probe_counts.push_back(0);
    probe_clocks.push_back(0);
    return probe_names.size() - 1;
  endfunction

  function automatic void probe_count(input int index);
    probe_counts[index]++;
  endfunction

  function automatic void probe_clock(input int index);
    probe_clocks[index]++;
  endfunction

  function automatic void probe_clear();
    foreach (probe_counts[i]) begin
      probe_counts[i] = 0;
      probe_clocks[i] = 0;
    end
  endfunction

  function automatic int probes_of(input probe_kind_e kind);
    int total;
    total = 0;
    foreach (probe_kinds[i]) if (probe_kinds[i] == kind) total++;
    return total;
  endfunction

endpackage

// ==========================================================================
// Single-port RAM: cycles with en high at a rising edge of clk
// ==========================================================================

module jsn_tb_ram_sp_probe (
    input logic clk,
    input logic en
);
  int index;

  initial index = jsn_tb_power_pkg::probe_register($sformatf("%m"), jsn_tb_power_pkg::ProbeRam);

  always @(posedge clk) begin
    jsn_tb_power_pkg::probe_clock(index);
    if (en === 1'b1) jsn_tb_power_pkg::probe_count(index);
  end
endmodule

// ==========================================================================
// Two-port RAM: cycles with either enable high
// ==========================================================================

module jsn_tb_ram_1r1w_probe (
    input logic clk,
    input logic wr_en,
    input logic rd_en
);
  int index;

  initial index = jsn_tb_power_pkg::probe_register($sformatf("%m"), jsn_tb_power_pkg::ProbeRam);

  always @(posedge clk) begin
    jsn_tb_power_pkg::probe_clock(index);
    if (wr_en === 1'b1 || rd_en === 1'b1) jsn_tb_power_pkg::probe_count(index);
  end
endmodule

// ==========================================================================
// Clock gate: rising edges of clk_o against those of clk_i
// ==========================================================================

module jsn_tb_clock_gate_probe (
    input logic clk_i,
    input logic clk_o
);
  int index;

  initial index = jsn_tb_power_pkg::probe_register($sformatf("%m"), jsn_tb_power_pkg::ProbeGate);

  always @(posedge clk_i) jsn_tb_power_pkg::probe_clock(index);
  always @(posedge clk_o) jsn_tb_power_pkg::probe_count(index);
endmodule

// ==========================================================================
// Binds
// ==========================================================================

bind jsn_ram_sp jsn_tb_ram_sp_probe u_power_probe (
    .clk(clk),
    .en (en)
);

bind jsn_ram_1r1w jsn_tb_ram_1r1w_probe u_power_probe (
    .clk  (clk),
    .wr_en(wr_en),
    .rd_en(rd_en)
);

bind jsn_clock_gate jsn_tb_clock_gate_probe u_power_probe (
    .clk_i(clk_i),
    .clk_o(clk_o)
);

/* verilator lint_on DECLFILENAME */
