// ==========================================================================
// jsn_reset_sync.sv : reset synchronizer with test bypass
// ==========================================================================

module jsn_reset_sync #(
    parameter bit SyncAssert = 1'b0
) (
    input  logic clk,
    /* verilator lint_off UNUSEDSIGNAL */  // used with SyncAssert only
    input  logic init_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic rst_n,
    input  logic test_en_i,
    output logic rst_n_o
);

  localparam int STAGES = 2;

  logic [STAGES-1:0] sync_stages;

  if (SyncAssert) begin : g_sync_assert
    // Both edges on the second clock edge. init_n clears the stages.
    always_ff @(posedge clk or negedge init_n) begin
      if (!init_n) begin
        sync_stages <= '0;
      end else begin
        sync_stages <= {sync_stages[STAGES-2:0], rst_n};
      end
    end
  end else begin : g_async_assert
    // Assert asynchronously, release on the second clock edge
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sync_stages <= '0;
      end else begin
        sync_stages <= {sync_stages[STAGES-2:0], 1'b1};
      end
    end
  end

  // Scan test drives the reset straight from the pin
  assign rst_n_o = test_en_i ? rst_n : sync_stages[STAGES-1];

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertions only sample the resets
  if (SyncAssert) begin : g_sync_assert_check
    a_reset_two_edges :
    assert property (@(posedge clk) disable iff (!init_n || test_en_i)
                     ##2 rst_n_o == $past(rst_n, 2))
    else $error("jsn_reset_sync: output is not the input of two edges before");
  end else begin : g_async_assert_check
    a_reset_follows :
    assert property (@(posedge clk) !rst_n |-> !rst_n_o)
    else $error("jsn_reset_sync: output released while reset is asserted");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
