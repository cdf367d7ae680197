// ==========================================================================
// jsn_bufmgr_void.sv : table of void slots awaiting a skip
// ==========================================================================

module jsn_bufmgr_void
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Search by stream and send counter in stage 1
    input  logic          [   StreamW-1:0] search_stream_i,
    input  logic          [     SlotW-1:0] search_send_i,
    output logic          [ VoidSlots-1:0] hit_o,
    output void_offsets_t                  offset_o,
    output logic          [VoidCountW-1:0] run_o,
    // Free entry for a write-error commit in stage 2
    output logic                           free_o,
    // Update in stage 3
    input  logic                           set_i,
    input  logic          [   StreamW-1:0] set_stream_i,
    input  logic          [     SlotW-1:0] set_slot_i,
    input  logic          [ VoidSlots-1:0] clear_i
);

  logic [VoidSlots-1:0] valid_q;
  logic [  StreamW-1:0] stream_q  [VoidSlots];
  logic [    SlotW-1:0] slot_q    [VoidSlots];
  logic [    SlotW-1:0] distance  [VoidSlots];
  logic [VoidSlots-1:0] at_offset;
  logic [VoidSlots-1:0] free;
  logic [VoidSlots-1:0] set_entry;

  // ========================================================================
  // Parallel search
  // ========================================================================

  // The entries of one stream all lie in [send, commit), so the distance
  // from send is never negative and the first VoidSlots offsets hold every
  // void slot that can form a run at send
  always_comb begin
    for (int entry = 0; entry < VoidSlots; entry++) begin
      distance[entry] = slot_q[entry] - search_send_i;
      hit_o[entry]    = valid_q[entry] && (stream_q[entry] == search_stream_i) &&
          (distance[entry] < SlotW'(VoidSlots));
      offset_o[entry] = distance[entry][VoidOffsetW-1:0];
    end

    for (int offset = 0; offset < VoidSlots; offset++) begin
      at_offset[offset] = 1'b0;
      for (int entry = 0; entry < VoidSlots; entry++) begin
        if (hit_o[entry] && (offset_o[entry] == VoidOffsetW'(offset))) at_offset[offset] = 1'b1;
      end
    end

    run_o = '0;
    for (int offset = 0; offset < VoidSlots; offset++) begin
      if (at_offset[offset] && (run_o == VoidCountW'(offset))) run_o = VoidCountW'(offset + 1);
    end
  end

  // ========================================================================
  // Free entry
  // ========================================================================

  // Commits wait one at a time in the holding register, so an entry set in
  // stage 3 never meets a write-error commit in stage 2
  assign free = ~valid_q;

  always_comb begin
    set_entry = '0;
    for (int entry = VoidSlots - 1; entry >= 0; entry--) begin
      if (free[entry]) set_entry = VoidSlots'(1) << entry;
    end
  end

  assign free_o = free != '0;

  // ========================================================================
  // Entries
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~clear_i) | (set_i ? set_entry : '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < VoidSlots; entry++) begin
      if (set_i && set_entry[entry]) begin
        stream_q[entry] <= set_stream_i;
        slot_q[entry]   <= set_slot_i;
      end
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  logic set_duplicate;

  always_comb begin
    set_duplicate = 1'b0;
    for (int entry = 0; entry < VoidSlots; entry++) begin
      if (valid_q[entry] && !clear_i[entry] && (stream_q[entry] == set_stream_i) &&
          (slot_q[entry] == set_slot_i)) begin
        set_duplicate = 1'b1;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_void_set_free :
  assert property (@(posedge clk) disable iff (!rst_n) set_i |-> free != '0)
  else $error("jsn_bufmgr_void: void slot recorded with the table full");

  a_void_clear_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (clear_i & ~valid_q) == '0)
  else $error("jsn_bufmgr_void: clear of an empty entry");

  a_void_unique :
  assert property (@(posedge clk) disable iff (!rst_n) set_i |-> !set_duplicate)
  else $error("jsn_bufmgr_void: stream %0d slot %0d recorded twice", set_stream_i, set_slot_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
