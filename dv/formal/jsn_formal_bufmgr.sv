// ==========================================================================
// jsn_formal_bufmgr.sv : buffer manager ownership and response checks
// ==========================================================================

module jsn_formal_bufmgr
  import jsn_pkg::*;
#(
    parameter int unsigned FrameBits = $bits(jsn_pkg::frame_req_t),
    parameter int unsigned AllocBits = $bits(jsn_pkg::alloc_rsp_t)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cfg_wr_valid_i,
    input logic                 alloc_rsp_valid_o,
    input logic [AllocBits-1:0] alloc_rsp_o,
    input logic                 grant_req_valid_i,
    input logic                 grant_req_ready_o,
    input logic                 grant_rsp_valid_o,
    input logic                 retx_req_valid_i,
    input logic                 retx_req_ready_o,
    input logic                 retx_rsp_valid_o,
    input logic                 read_req_valid_o,
    input logic [FrameBits-1:0] read_req_o,
    input logic                 read_done_valid_i,
    input logic [ReadTagW-1:0]  read_done_tag_i,
    input logic                 mode_commit_valid_i,
    input logic                 mode_commit_ready_o,
    input logic                 status_req_valid_i,
    input logic                 status_req_ready_o,
    input logic                 status_rsp_valid_o
);

  localparam int unsigned ResponseDelay = 5;
  localparam int unsigned RegisterWait = 32;
  localparam int unsigned WaitW = 6;

  frame_req_t read_req;
  alloc_rsp_t alloc_rsp;

  assign read_req  = frame_req_t'(read_req_o);
  assign alloc_rsp = alloc_rsp_t'(alloc_rsp_o);

  // ========================================================================
  // Tracked read
  // ========================================================================

  // A read is picked at random whenever none is tracked
  logic                choose;
  logic                tracking_q;
  logic [ StreamW-1:0] stream_q;
  logic [AxiAddrW-1:0] addr_q;
  logic [ReadTagW-1:0] tag_q;
  logic                start;
  logic                ends;
  logic                clash;

  // A local LFSR makes the random picks, so the testbench's own random
  // sequence is not disturbed
  logic [15:0] lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lfsr_q <= 16'hACE1;
    else lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
  end

  assign choose = lfsr_q[1:0] == 2'b00;

  assign start = !tracking_q && choose && read_req_valid_o &&
      ((read_req.kind == KindData) || (read_req.kind == KindRetx));
  assign ends = tracking_q && read_done_valid_i && (read_done_tag_i == tag_q);
  assign clash = tracking_q && alloc_rsp_valid_o && (alloc_rsp.stream == stream_q) &&
      (alloc_rsp.addr == addr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else begin
      if (start) tracking_q <= 1'b1;
      if (ends) tracking_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      stream_q <= read_req.stream;
      addr_q   <= read_req.addr;
      tag_q    <= read_req.read_tag;
    end
  end

  // ========================================================================
  // Response delay and register waits
  // ========================================================================

  logic [ResponseDelay-1:0] grant_taken_q;
  logic [ResponseDelay-1:0] retx_taken_q;
  logic [ResponseDelay-1:0] status_taken_q;
  logic [        WaitW-1:0] mode_wait_q;
  logic [        WaitW-1:0] status_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_taken_q  <= '0;
      retx_taken_q   <= '0;
      status_taken_q <= '0;
      mode_wait_q    <= '0;
      status_wait_q  <= '0;
    end else begin
      grant_taken_q  <= {grant_taken_q[ResponseDelay-2:0], grant_req_valid_i && grant_req_ready_o};
      retx_taken_q   <= {retx_taken_q[ResponseDelay-2:0], retx_req_valid_i && retx_req_ready_o};
      status_taken_q <= {status_taken_q[ResponseDelay-2:0],
                         status_req_valid_i && status_req_ready_o};
      if (mode_commit_valid_i && !mode_commit_ready_o) begin
        if (mode_wait_q != '1) mode_wait_q <= mode_wait_q + 1'b1;
      end else begin
        mode_wait_q <= '0;
      end
      if (status_req_valid_i && !status_req_ready_o) begin
        if (status_wait_q != '1) status_wait_q <= status_wait_q + 1'b1;
      end else begin
        status_wait_q <= '0;
      end
    end
  end

  // ========================================================================
  // Properties
  // ========================================================================

  // No alloc hands out the DRAM slot of a read in flight. Grant, retransmit
  // and status responses leave five cycles after their handshake, and a
  // mode commit or status read waits at most 32 cycles for its ready. The
  // whole unit is too large for a proof, so these run in simulation only.

  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_formal_alloc_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tracking_q && alloc_rsp_valid_o && (alloc_rsp.stream == stream_q) |->
                   alloc_rsp.addr != addr_q)
  else $error("jsn_formal_bufmgr: slot at %h handed out with read tag %0d in flight",
              addr_q, tag_q);

  a_formal_grant_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_req_valid_i && grant_req_ready_o |-> ##ResponseDelay grant_rsp_valid_o)
  else $error("jsn_formal_bufmgr: grant response not five cycles after its handshake");

  a_formal_grant_extra :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_rsp_valid_o |-> grant_taken_q[ResponseDelay-1])
  else $error("jsn_formal_bufmgr: grant response without a grant");

  a_formal_retx_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_req_valid_i && retx_req_ready_o |-> ##ResponseDelay retx_rsp_valid_o)
  else $error("jsn_formal_bufmgr: retransmit response not five cycles after its handshake");

  a_formal_retx_extra :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_rsp_valid_o |-> retx_taken_q[ResponseDelay-1])
  else $error("jsn_formal_bufmgr: retransmit response without a check");

  a_formal_status_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   status_req_valid_i && status_req_ready_o |-> ##ResponseDelay status_rsp_valid_o)
  else $error("jsn_formal_bufmgr: status response not five cycles after its handshake");

  a_formal_mode_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mode_commit_valid_i |-> ##[0:RegisterWait-1] mode_commit_ready_o)
  else $error("jsn_formal_bufmgr: mode commit waited %0d cycles", RegisterWait);

  a_formal_status_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   status_req_valid_i |-> ##[0:RegisterWait-1] status_req_ready_o)
  else $error("jsn_formal_bufmgr: status read waited %0d cycles", RegisterWait);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jsn_bufmgr jsn_formal_bufmgr #(
    .FrameBits($bits(frame_req_t)),
    .AllocBits($bits(alloc_rsp_t))
) u_formal_bufmgr (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_wr_valid_i     (cfg_wr_valid_i),
    .alloc_rsp_valid_o  (alloc_rsp_valid_o),
    .alloc_rsp_o        (alloc_rsp_o),
    .grant_req_valid_i  (grant_req_valid_i),
    .grant_req_ready_o  (grant_req_ready_o),
    .grant_rsp_valid_o  (grant_rsp_valid_o),
    .retx_req_valid_i   (retx_req_valid_i),
    .retx_req_ready_o   (retx_req_ready_o),
    .retx_rsp_valid_o   (retx_rsp_valid_o),
    .read_req_valid_o   (read_req_valid_o),
    .read_req_o         (read_req_o),
    .read_done_valid_i  (read_done_valid_i),
    .read_done_tag_i    (read_done_i.read_tag),
    .mode_commit_valid_i(mode_commit_valid_i),
    .mode_commit_ready_o(mode_commit_ready_o),
    .status_req_valid_i (status_req_valid_i),
    .status_req_ready_o (status_req_ready_o),
    .status_rsp_valid_o (status_rsp_valid_o)
);
