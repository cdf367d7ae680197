// ==========================================================================
// jsn_bufmgr_hold.sv : alloc, commit and NEXT_SEQ holding registers
// ==========================================================================

module jsn_bufmgr_hold
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter type alloc_req_t  = jsn_pkg::alloc_req_t,
    parameter type commit_req_t = jsn_pkg::commit_req_t
) (
    input  logic                clk,
    input  logic                rst_n,
    // Ingest
    input  logic                alloc_req_valid_i,
    output logic                alloc_req_ready_o,
    input  alloc_req_t          alloc_req_i,
    input  logic                commit_valid_i,
    output logic                commit_ready_o,
    input  commit_req_t         commit_i,
    // NEXT_SEQ write from the configuration bus
    input  logic                seq_write_i,
    input  logic [ StreamW-1:0] seq_write_stream_i,
    input  logic [    SeqW-1:0] seq_write_value_i,
    input  logic                cfg_write_i,
    // Issue, stage 2 outcome and stage 3 wake
    input  logic                issue_valid_i,
    input  op_e                 issue_op_i,
    input  logic                s2_alloc_i,
    input  logic                s2_commit_i,
    input  logic                alloc_done_i,
    input  logic                victim_in_flight_i,
    input  logic [ReadTagW-1:0] victim_tag_i,
    input  logic                s3_valid_i,
    input  op_e                 s3_op_i,
    input  logic [ StreamW-1:0] s3_stream_i,
    input  logic                read_done_valid_i,
    input  logic [ReadTagW-1:0] read_done_tag_i,
    // Held requests to the arbiter
    output logic                alloc_valid_o,
    output logic [ StreamW-1:0] alloc_stream_o,
    output logic                commit_valid_o,
    output commit_req_t         commit_o,
    output logic                seq_valid_o,
    output logic [ StreamW-1:0] seq_stream_o,
    output logic [    SeqW-1:0] seq_value_o,
    output logic                accept_o
);

  logic                alloc_hold_q;
  logic                alloc_blocked_q;
  logic                alloc_issued_q;
  logic                alloc_read_wait_q;
  logic [ReadTagW-1:0] alloc_read_tag_q;
  logic [ StreamW-1:0] alloc_stream_q;
  logic                commit_hold_q;
  logic                commit_issued_q;
  commit_req_t         commit_q;
  logic                seq_hold_q;
  logic [ StreamW-1:0] seq_stream_q;
  logic [    SeqW-1:0] seq_value_q;
  logic                alloc_accept;
  logic                commit_accept;
  logic                alloc_wake;
  logic                victim_read_done;
  logic                seq_take;

  // ========================================================================
  // Alloc and commit
  // ========================================================================

  // An alloc that cannot complete stays here and is issued again only
  // after another operation on its stream or after the read it waits for
  // has returned. A waiting alloc therefore never takes pipeline slots from
  // the operations that free the ring. A commit always completes.
  assign victim_read_done = read_done_valid_i && (read_done_tag_i == victim_tag_i);
  // A commit can set head back, which changes the victim slot, so it also
  // wakes an alloc that waits for a read.
  assign alloc_wake = alloc_read_wait_q ?
      ((read_done_valid_i && (read_done_tag_i == alloc_read_tag_q)) ||
       (s3_valid_i && (s3_op_i == OpCommit) && (s3_stream_i == alloc_stream_q))) :
      (cfg_write_i || (s3_valid_i && (s3_op_i != OpAlloc) && (s3_stream_i == alloc_stream_q)));

  // Readies are forced low in reset, when the holding registers are empty
  assign alloc_accept      = alloc_req_valid_i && !alloc_hold_q;
  assign commit_accept     = commit_valid_i && !commit_hold_q;
  assign alloc_req_ready_o = rst_n && !alloc_hold_q;
  assign commit_ready_o    = rst_n && !commit_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_hold_q      <= 1'b0;
      alloc_blocked_q   <= 1'b0;
      alloc_issued_q    <= 1'b0;
      alloc_read_wait_q <= 1'b0;
      commit_hold_q     <= 1'b0;
      commit_issued_q   <= 1'b0;
    end else begin
      if (alloc_accept) begin
        alloc_hold_q    <= 1'b1;
        alloc_blocked_q <= 1'b0;
      end else if (s2_alloc_i) begin
        alloc_hold_q      <= !alloc_done_i;
        alloc_read_wait_q <= victim_in_flight_i;
        alloc_blocked_q   <= !alloc_done_i && !(victim_in_flight_i && victim_read_done);
      end else if (alloc_wake) begin
        alloc_blocked_q <= 1'b0;
      end
      if (issue_valid_i && (issue_op_i == OpAlloc)) alloc_issued_q <= 1'b1;
      else if (s2_alloc_i) alloc_issued_q <= 1'b0;

      if (commit_accept) begin
        commit_hold_q <= 1'b1;
      end else if (s2_commit_i) begin
        commit_hold_q <= 1'b0;
      end
      if (issue_valid_i && (issue_op_i == OpCommit)) commit_issued_q <= 1'b1;
      else if (s2_commit_i) commit_issued_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_accept) alloc_stream_q <= alloc_req_i.stream;
    if (commit_accept) commit_q <= commit_i;
    if (s2_alloc_i) alloc_read_tag_q <= victim_tag_i;
  end

  // ========================================================================
  // NEXT_SEQ write
  // ========================================================================

  // A NEXT_SEQ write waits here for its turn in the pipeline. It goes ahead
  // of every request but a due scan, so it leaves long before the register
  // unit can forward the next one after its status read.
  assign seq_take = issue_valid_i && (issue_op_i == OpSeq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_hold_q <= 1'b0;
    end else if (seq_write_i) begin
      seq_hold_q <= 1'b1;
    end else if (seq_take) begin
      seq_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_write_i) begin
      seq_stream_q <= seq_write_stream_i;
      seq_value_q  <= seq_write_value_i;
    end
  end

  // ========================================================================
  // Held requests
  // ========================================================================

  assign alloc_valid_o  = alloc_hold_q && !alloc_blocked_q && !alloc_issued_q;
  assign alloc_stream_o = alloc_stream_q;
  assign commit_valid_o = commit_hold_q && !commit_issued_q;
  assign commit_o       = commit_q;
  assign seq_valid_o    = seq_hold_q;
  assign seq_stream_o   = seq_stream_q;
  assign seq_value_o    = seq_value_q;
  assign accept_o       = alloc_accept || commit_accept;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_alloc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_req_valid_i && alloc_hold_q |=>
                   alloc_req_valid_i && $stable(
      alloc_req_i
  ))
  else $error("jsn_bufmgr: alloc request changed before it was taken");

  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_valid_i && commit_hold_q |=> commit_valid_i && $stable(
      commit_i
  ))
  else $error("jsn_bufmgr: commit request changed before it was taken");

  // A NEXT_SEQ write is taken before the next one arrives
  a_seq_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) seq_write_i |-> !seq_hold_q || seq_take)
  else $error("jsn_bufmgr: NEXT_SEQ write of stream %0d lost", seq_write_stream_i);

  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_issued_q |-> alloc_hold_q)
  else $error("jsn_bufmgr: alloc in the pipeline without a holding register");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
