// ==========================================================================
// jsn_clock_gate.sv : integrated clock gate wrapper
// ==========================================================================

module jsn_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef JSN_SRAM_MACROS

  sg13g2_slgcp_1 u_gate (
      .CLK (clk_i),
      .GATE(en_i),
      .SCE (test_en_i),
      .GCLK(clk_o)
  );

`else

  logic enable_latched;

  // Latch open while the clock is low, so the enable cannot glitch clk_o
  always_latch begin
    if (!clk_i) enable_latched = en_i || test_en_i;
  end

  assign clk_o = clk_i && enable_latched;

`endif

endmodule
