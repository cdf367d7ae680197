// ==========================================================================
// jsn_reset_sync.sv : reset synchronizer with test bypass
// ==========================================================================

module jsn_reset_sync (
    input  logic clk,
    input  logic rst_n,
    input  logic test_en_i,
    output logic rst_n_o
);

  localparam int STAGES = 2;

  logic [STAGES-1:0] sync_stages;

  // Assert asynchronously, release on the second clock edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_stages <= '0;
    end else begin
      sync_stages <= {sync_stages[STAGES-2:0], 1'b1};
    end
  end

  // Scan test drives the reset straight from the pin
  assign rst_n_o = test_en_i ? rst_n : sync_stages[STAGES-1];

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion only samples rst_n
  a_reset_follows :
  assert property (@(posedge clk) !rst_n |-> !rst_n_o)
  else $error("jsn_reset_sync: output released while reset is asserted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
