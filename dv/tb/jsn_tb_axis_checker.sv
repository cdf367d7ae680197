// ==========================================================================
// jsn_tb_axis_checker.sv : AXI4-Stream protocol checker for one port
// ==========================================================================

module jsn_tb_axis_checker
  import jsn_tlm_pkg::*;
#(
    parameter string Name      = "egress port 0",
    parameter int    DataBytes = 32,
    parameter int    DestW     = 1,
    // 1 when the block drives TVALID (egress), 0 when it drives TREADY
    parameter bit    Master    = 1'b1
) (
    input logic                   clk,
    input logic                   por_n,
    input logic                   rst_n,
    input logic [           63:0] cycle,
    input logic                   tvalid,
    input logic                   tready,
    input logic [8*DataBytes-1:0] tdata,
    input logic [  DataBytes-1:0] tkeep,
    input logic                   tlast,
    input logic                   tuser,
    input logic [      DestW-1:0] tdest
);

  // ========================================================================
  // Ready in engine reset
  // ========================================================================

  // A port the block receives on may take beats in an engine reset only
  // to finish a transfer that was in progress when the reset came. The
  // window after rst_n rises is checked in tb_top.
  bit          open;
  bit          cut;
  bit          engine_reset;

  initial begin
    open         = 1'b0;
    cut          = 1'b0;
    engine_reset = 1'b0;
  end

  function automatic void violation(string text);
    tb_fail($sformatf("%s %s, cycle %0d", Name, text, cycle));
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (!por_n) begin
        open         = 1'b0;
        cut          = 1'b0;
        engine_reset = 1'b0;
        continue;
      end
      if (!rst_n && !engine_reset) cut = open;
      engine_reset = !rst_n;
      if (!Master && !rst_n && tready && !cut)
        tb_defer($sformatf("%s TREADY high in engine reset with no transfer to finish, cycle %0d",
                           Name, cycle));
      if (tvalid && tready) begin
        open = !tlast;
        if (tlast) cut = 1'b0;
      end
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

  // The handshake rules hold through an engine reset. Only por_n may drop
  // a TVALID.
`ifndef SYNTHESIS
  beat_held :
  assert property (@(posedge clk) disable iff (!por_n)
    tvalid && !tready |=> tvalid && $stable({tdata, tkeep, tlast, tuser, tdest}))
  else violation("TVALID dropped or beat changed before TREADY");

  if (Master) begin : g_master
    // TKEEP is contiguous from byte 0, and full on every beat but the last
    keep_rule :
    assert property (@(posedge clk) disable iff (!por_n)
      tvalid |-> tkeep != '0 && ((tkeep + 1'b1) & tkeep) == '0 && (tlast || tkeep == '1))
    else violation($sformatf("TKEEP %h with TLAST %b", tkeep, tlast));

    quiet :
    assert property (@(posedge clk) !por_n |-> !tvalid)
    else tb_defer($sformatf("%s TVALID high while por_n is low, cycle %0d", Name, cycle));
  end else begin : g_slave
    quiet :
    assert property (@(posedge clk) !por_n |-> !tready)
    else tb_defer($sformatf("%s TREADY high while por_n is low, cycle %0d", Name, cycle));
  end
`endif

endmodule
