// ==========================================================================
// jsn_formal_regs.sv : APB wait-state bounds of the register unit
// ==========================================================================

module jsn_formal_regs
  import jsn_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic                pready_o,
    input logic                mode_commit_valid_o,
    input logic                mode_commit_ready_i
);

  // Commit on a first write to a stream: 1 for the APB input register,
  // 1 + 12 fill cycles + 7, plus the buffer manager's wait of at most 32
  // cycles
  localparam int unsigned CommitLow = 21;
  localparam int unsigned HandshakeWait = 32;
  localparam int unsigned WaitStatesMax = CommitLow + HandshakeWait;
  localparam int unsigned CountW = 7;

  logic [CountW-1:0] low_q;
  logic [CountW-1:0] commit_wait_q;
  logic              commit_access_q;
  logic              setup;

  assign setup = psel_i && !penable_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q           <= '0;
      commit_wait_q   <= '0;
      commit_access_q <= 1'b0;
    end else begin
      // PREADY rests low, so only cycles of an access phase count
      if (pready_o || !(psel_i && penable_i)) begin
        low_q         <= '0;
        commit_wait_q <= '0;
      end else begin
        if (low_q != '1) low_q <= low_q + 1'b1;
        if (mode_commit_valid_o && !mode_commit_ready_i && (commit_wait_q != '1)) begin
          commit_wait_q <= commit_wait_q + 1'b1;
        end
      end
      if (setup) begin
        commit_access_q <= pwrite_i && (paddr_i >= RegStreamBase) &&
            (paddr_i[5:0] == StrCtrl) && pwdata_i[1];
      end
    end
  end

  // ========================================================================
  // Properties
  // ========================================================================

  // An access has at most 53 wait states, and a CTRL write with the commit
  // bit at most 21 beyond the buffer manager's wait for the commit.

`ifdef FORMAL
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (rst_n && !init) begin
      p_pready_bound : assert (low_q <= CountW'(WaitStatesMax));
      p_commit_bound : assert (!(commit_access_q && (low_q > commit_wait_q + CountW'(CommitLow))));
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      c_commit_done : cover (commit_access_q && pready_o && psel_i && penable_i && (low_q != '0));
      c_commit_waited : cover (commit_access_q && pready_o && psel_i && penable_i &&
                               (commit_wait_q > CountW'(2)));
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_formal_pready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) low_q <= CountW'(WaitStatesMax))
  else $error("jsn_formal_regs: access with more than %0d wait states", WaitStatesMax);

  a_formal_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_access_q && !pready_o |-> low_q <= commit_wait_q + CountW'(CommitLow))
  else $error("jsn_formal_regs: commit access low %0d cycles with %0d of commit wait",
              low_q, commit_wait_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind jsn_regs jsn_formal_regs u_formal_regs (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pready_o           (pready_o),
    .mode_commit_valid_o(mode_commit_valid_o),
    .mode_commit_ready_i(mode_commit_ready_i)
);
